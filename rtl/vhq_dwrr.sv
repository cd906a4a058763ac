// =============================================================================
// vhq_dwrr.sv
// DWRR engine with four-entry ring blocks
// =============================================================================

module vhq_dwrr
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_SUBS   = 2048,
    parameter int unsigned NUM_GROUPS = 256
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        dwrr_init_done,
    input  logic        csel_dwrr_head_valid,
    output logic        csel_dwrr_head_ready,
    input  sub_head_t   csel_dwrr_head,
    output logic        dwrr_port_head_valid,
    input  logic        dwrr_port_head_ready,
    output group_head_t dwrr_port_head,
    // indirect access (TBL_RING)
    input  logic        csr_dwrr_ind_valid,
    input  ind_req_t    csr_dwrr_ind,
    output logic        dwrr_csr_ind_valid,
    output ind_rsp_t    dwrr_csr_ind,
    // errors
    output logic        dwrr_errlog_valid,
    output err_rec_t    dwrr_errlog_rec
);

  import vhq_dwrr_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned RINGS = 2 * NUM_GROUPS;
  localparam int unsigned BLOCKS = NUM_SUBS / BLOCK_ENTRIES + 2 * RINGS + 4;
  localparam int unsigned BLOCK_ADDR_W = $clog2(BLOCKS);
  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STAGES = 6;
  localparam int unsigned PARK_SLOTS = 4;
  localparam logic [ROUND_W-1:0] SKIP_NONE = '1;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // group state and locks
  group_state_t [    NUM_GROUPS-1:0]                     group_state_q;
  logic         [    NUM_GROUPS-1:0]                     group_busy_q;
  logic         [    NUM_GROUPS-1:0][       BLOCK_W-1:0] walk_block_q;
  logic                                                  init_done_q;

  // issue
  logic                                                  issue_event;
  logic                                                  issue_walk;
  logic         [ GROUP_INDEX_W-1:0]                     event_group;
  logic                                                  issue_room;
  logic                                                  issue_park;
  logic                                                  event_direct;
  logic                                                  park_event;
  logic         [ GROUP_INDEX_W-1:0]                     issue_group;

  // block read forwarding
  logic         [ BLOCK_ENTRIES-1:0]                     forward_bank_p1;
  ring_entry_t  [ BLOCK_ENTRIES-1:0]                     forward_entry_p1;
  logic                                                  forward_link_p1;
  logic         [       BLOCK_W-1:0]                     forward_next_p1;
  ring_entry_t  [ BLOCK_ENTRIES-1:0]                     block_entry_p1;
  logic         [       BLOCK_W-1:0]                     block_next_p1;

  // parked events
  logic                                                  park_found;
  logic                                                  park_full;
  dwrr_op_t                                              park_pick_op;
  logic         [    PARK_SLOTS-1:0]                     park_valid;
  logic                                                  park_same_group;
  dwrr_op_t                                              event_op;
  dwrr_op_t                                              walk_op;
  logic         [   OUT_COUNT_W-1:0]                     outq_count;
  logic         [        STAGES-1:0]                     stage_valid;
  logic         [   OUT_COUNT_W+2:0]                     out_reserved;

  // stage 1: plan
  logic                                                  valid_p1;
  dwrr_op_t                                              op_p1;
  group_state_t                                          state_p1;
  logic                                                  served_p1;
  logic                                                  charge_p1;
  tier_e                                                 next_tier_p1;
  logic                                                  committed_waiting_p1;
  logic                                                  tier_blocked_p1;
  logic                                                  alone_p1;
  logic         [         LEN_W-1:0]                     charge_length_p1;
  logic signed  [WORK_DEFICIT_W+2:0]                     stay_margin_p1;
  logic signed  [WORK_DEFICIT_W+2:0]                     credit_margin_p1;
  logic signed  [WORK_DEFICIT_W+1:0]                     remainder_wide_p1;
  logic         [WORK_DEFICIT_W-1:0]                     remainder_p1;
  logic                                                  plan_walk_p1;
  logic                                                  plan_walk_ring_p1;
  logic                                                  plan_append_p1;
  logic                                                  plan_append_ring_p1;
  logic                                                  plan_recirc_p1;
  logic                                                  plan_output_p1;
  head_action_e                                          plan_head_p1;
  ring_entry_t                                           plan_entry_p1;

  // stage 2: block and context
  logic                                                  valid_p2;
  dwrr_op_t                                              op_p2;
  group_state_t                                          state_p2;
  logic                                                  walk_p2;
  logic                                                  walk_ring_p2;
  logic                                                  append_p2;
  logic                                                  append_ring_p2;
  logic                                                  recirc_p2;
  logic                                                  output_p2;
  head_action_e                                          head_action_p2;
  ring_entry_t                                           entry_new_p2;
  logic         [WORK_DEFICIT_W-1:0]                     remainder_p2;
  logic         [           POS_W:0]                     limit_p2;
  ring_entry_t  [ BLOCK_ENTRIES-1:0]                     bank_entry_p2;
  logic         [       BLOCK_W-1:0]                     link_next_p2;
  ring_state_t                                           walk_state_p2;

  // stage 3 context
  logic                                                  valid_p3;
  dwrr_op_t                                              op_p3;
  group_state_t                                          state_p3;
  logic                                                  walk_p3;
  logic                                                  walk_ring_p3;
  logic                                                  append_p3;
  logic                                                  append_ring_p3;
  logic                                                  recirc_p3;
  logic                                                  output_p3;
  head_action_e                                          head_action_p3;
  ring_entry_t                                           entry_new_p3;
  logic         [WORK_DEFICIT_W-1:0]                     remainder_p3;
  logic         [       BLOCK_W-1:0]                     link_next_p3;

  // stage 4 context
  logic                                                  valid_p4;
  dwrr_op_t                                              op_p4;
  group_state_t                                          state_p4;
  logic                                                  walk_p4;
  logic                                                  walk_ring_p4;
  logic                                                  append_p4;
  logic                                                  append_ring_p4;
  logic                                                  recirc_p4;
  logic                                                  output_p4;
  head_action_e                                          head_action_p4;
  ring_entry_t                                           entry_new_p4;
  logic         [WORK_DEFICIT_W-1:0]                     remainder_p4;
  logic         [       BLOCK_W-1:0]                     link_next_p4;

  // stage 5: select
  logic                                                  valid_p5;
  dwrr_op_t                                              op_p5;
  group_state_t                                          state_p5;
  logic                                                  walk_p5;
  logic                                                  walk_ring_p5;
  logic                                                  append_p5;
  logic                                                  append_ring_p5;
  logic                                                  recirc_p5;
  logic                                                  output_p5;
  head_action_e                                          head_action_p5;
  ring_entry_t                                           entry_new_p5;
  logic         [WORK_DEFICIT_W-1:0]                     remainder_p5;
  ring_entry_t  [ BLOCK_ENTRIES-1:0]                     entry_p5;
  logic         [       BLOCK_W-1:0]                     link_next_p5;
  logic         [ BLOCK_ENTRIES-1:0]                     consider_p5;
  logic                                                  wrap_p5;
  logic         [       ROUND_W-1:0]                     step_p5;
  logic         [ BLOCK_ENTRIES-1:0]                     can_send_p5;
  logic         [ BLOCK_ENTRIES-1:0][WORK_DEFICIT_W-1:0] deficit_p5;
  logic         [ BLOCK_ENTRIES-1:0][       ROUND_W-1:0] still_needed_p5;
  logic         [       ROUND_W-1:0]                     still_needed_new_p5;

  logic         [ BLOCK_ENTRIES-1:0]                     sendable_p5;
  logic                                                  found_p5;
  logic         [         POS_W-1:0]                     chosen_p5;
  logic         [ BLOCK_ENTRIES-1:0]                     passed_p5;
  logic         [           POS_W:0]                     pass_count_p5;
  logic         [           POS_W:0]                     consumed_p5;
  logic         [           POS_W:0]                     append_count_p5;
  logic         [       ROUND_W-1:0]                     round_now_p5;
  logic         [       ROUND_W-1:0]                     pass_skip_p5;
  ring_state_t                                           walk_state_p5;
  ring_state_t                                           tail_state_p5;
  logic         [           POS_W:0]                     head_advance_p5;
  logic         [           POS_W:0]                     tail_advance_p5;
  group_state_t                                          state_next_p5;
  logic         [ BLOCK_ENTRIES-1:0]                     bank_wr_en_p5;
  logic         [ BLOCK_ENTRIES-1:0]                     bank_wr_new_p5;
  ring_entry_t  [ BLOCK_ENTRIES-1:0]                     bank_wr_data_p5;
  logic                                                  recirc_next_p5;
  logic                                                  output_next_p5;

  // stage 6: write back
  logic                                                  valid_p6;
  dwrr_op_t                                              op_p6;
  group_state_t                                          state_next_p6;
  logic                                                  walk_ring_p6;
  logic                                                  append_ring_p6;
  logic         [ BLOCK_ENTRIES-1:0]                     bank_wr_en_p6;
  logic         [ BLOCK_ENTRIES-1:0]                     bank_wr_new_p6;
  ring_entry_t  [ BLOCK_ENTRIES-1:0]                     bank_wr_data_p6;
  logic         [       BLOCK_W-1:0]                     tail_block_p6;
  logic                                                  cross_p6;
  logic                                                  leave_p6;
  logic                                                  leave_to_new_p6;
  logic         [       BLOCK_W-1:0]                     leave_block_p6;
  logic         [       BLOCK_W-1:0]                     link_next_p6;
  logic                                                  recirc_p6;
  logic                                                  output_p6;
  group_state_t                                          state_final_p6;
  group_head_t                                           out_head_p6;
  logic                                                  walk_again;
  logic                                                  op_done;

  // free list
  logic                                                  free_init_done;
  logic                                                  free_pop_valid;
  logic         [       BLOCK_W-1:0]                     free_pop_block;
  logic                                                  free_pop;
  logic                                                  free_push;
  logic         [       BLOCK_W-1:0]                     free_push_block;
  logic                                                  free_rd_corrected;
  logic                                                  free_rd_uncorrectable;
  logic         [       BLOCK_W-1:0]                     free_rd_row;

  // RAM ports
  logic                                                  block_rd_en;
  logic         [       BLOCK_W-1:0]                     block_rd_block;
  logic         [ BLOCK_ENTRIES-1:0][       ENTRY_W-1:0] bank_rd_data;
  logic         [ BLOCK_ENTRIES-1:0]                     bank_rd_corrected;
  logic         [ BLOCK_ENTRIES-1:0]                     bank_rd_uncorrectable;
  logic         [ BLOCK_ENTRIES-1:0]                     bank_init_done;
  logic         [ BLOCK_ENTRIES-1:0]                     bank_wr_en;
  logic         [ BLOCK_ENTRIES-1:0][       BLOCK_W-1:0] bank_wr_block;
  logic         [       BLOCK_W-1:0]                     link_rd_data;
  logic                                                  link_rd_corrected;
  logic                                                  link_rd_uncorrectable;
  logic                                                  link_init_done;
  logic                                                  owner_rd_en;
  logic         [       OWNER_W-1:0]                     owner_rd_data;
  logic                                                  owner_rd_corrected;
  logic                                                  owner_rd_uncorrectable;
  logic                                                  owner_init_done;
  logic                                                  owner_wr_en;
  logic         [       OWNER_W-1:0]                     owner_wr_data;
  logic         [       BLOCK_W-1:0]                     block_rd_block_q;

  // indirect access
  logic                                                  ind_pending_q;
  logic         [       BLOCK_W-1:0]                     ind_block_q;
  logic                                                  ind_read;

  // fields this engine does not read
  logic                                                  unused_fields;

  // errors

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic [ROUND_W-1:0] round_min(input logic [ROUND_W-1:0] a,
                                                   input logic [ROUND_W-1:0] b);
    return (a < b) ? a : b;
  endfunction


  // head block of the committed ring while it holds entries, else the excess
  function automatic logic [BLOCK_W-1:0] walk_block(input ring_state_t [1:0] ring);
    return (ring[TIER_COMMITTED].count != '0) ? ring[TIER_COMMITTED].head_block :
        ring[TIER_EXCESS].head_block;
  endfunction


  // ---------------------------------------------------------------------------
  // Initialization
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= (&bank_init_done) && link_init_done && owner_init_done && free_init_done;
    end
  end

  assign dwrr_init_done = init_done_q;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // A walk that found no sender re-enters ahead of everything else, then a
  // parked event, then the input. An event that cannot issue at once is
  // parked, so that a group with an operation in flight does not hold up
  // other groups, and ready depends only on a free parking slot. Nothing
  // issues while an indirect read waits for the bank port, or while the
  // output queue could not hold one record for every operation in flight.

  assign stage_valid = {valid_p6, valid_p5, valid_p4, valid_p3, valid_p2, valid_p1};
  assign out_reserved = (OUT_COUNT_W + 3)'(outq_count) + (OUT_COUNT_W + 3)'($countones(
      stage_valid
  ));
  assign issue_room = init_done_q && !ind_pending_q
      && (out_reserved < (OUT_COUNT_W + 3)'(OUT_DEPTH));
  assign event_group = GROUP_INDEX_W'(csel_dwrr_head.decide.group);
  assign walk_again = valid_p6 && recirc_p6;
  assign issue_walk = walk_again;

  assign issue_park = park_found && !walk_again && issue_room;
  assign event_direct = !walk_again && !issue_park && issue_room && !group_busy_q[event_group]
      && !park_same_group;
  assign csel_dwrr_head_ready = init_done_q && !park_full;
  assign issue_event = csel_dwrr_head_valid && csel_dwrr_head_ready && event_direct;
  assign park_event = csel_dwrr_head_valid && csel_dwrr_head_ready && !event_direct;
  assign issue_group = issue_park ? GROUP_INDEX_W'(park_pick_op.group) : event_group;

  always_comb begin
    event_op = '0;
    unique case (csel_dwrr_head.kind)
      SUB_EV_ACTIVATE: begin
        event_op.kind     = OP_ACTIVATE;
        event_op.out_kind = GROUP_EV_ACTIVATE;
      end
      SUB_EV_RESELECT: begin
        event_op.kind     = OP_RESELECT;
        event_op.out_kind = GROUP_EV_RESELECT;
      end
      default: begin
        event_op.kind     = OP_SERVED;
        event_op.out_kind = GROUP_EV_SERVED;
      end
    endcase
    event_op.group         = csel_dwrr_head.decide.group;
    event_op.cfg_bank      = csel_dwrr_head.decide.cfg_bank;
    event_op.served_length = csel_dwrr_head.decide.length;
    event_op.next          = csel_dwrr_head.head;
    event_op.quantum       = csel_dwrr_head.quantum;
    event_op.quantum_recip = csel_dwrr_head.quantum_recip;

    // A zero quantum is taken as one byte, so that a misconfigured subscriber
    // cannot hold its group in an endless walk.
    if (csel_dwrr_head.quantum == '0) begin
      event_op.quantum       = QUANTUM_W'(1);
      event_op.quantum_recip = '1;
    end
  end

  always_comb begin
    walk_op          = '0;
    walk_op.kind     = OP_WALK;
    walk_op.out_kind = op_p6.out_kind;
    walk_op.group    = op_p6.group;
    walk_op.cfg_bank = op_p6.cfg_bank;
  end

  // ---------------------------------------------------------------------------
  // Parked events
  // ---------------------------------------------------------------------------

  vhq_dwrr_park #(
      .NUM_GROUPS(NUM_GROUPS),
      .SLOTS     (PARK_SLOTS)
  ) u_park (
      .clk             (clk),
      .rst_n           (rst_n),
      .park_push       (park_event),
      .park_push_op    (event_op),
      .park_query_group(event_group),
      .park_holds_group(park_same_group),
      .park_full       (park_full),
      .group_busy_q    (group_busy_q),
      .park_found      (park_found),
      .park_pick_op    (park_pick_op),
      .park_pop        (issue_park),
      .park_valid      (park_valid)
  );

  // ---------------------------------------------------------------------------
  // Stage 1 registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= issue_walk || issue_park || issue_event;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_walk) begin
      op_p1 <= walk_op;
    end else if (issue_park || issue_event) begin
      op_p1 <= issue_park ? park_pick_op : event_op;
    end
  end

  // The group state is read in stage 1. A walk re-entering in the cycle its
  // previous step is written back finds the new state there.
  assign state_p1 = group_state_q[GROUP_INDEX_W'(op_p1.group)];

  // Every operation reads the head block of the ring a walk would take (the
  // committed ring while it holds entries), so that the block is registered
  // before stage 2 looks at it. Operations that do not walk ignore it.
  assign block_rd_en = issue_walk || issue_park || issue_event;
  assign block_rd_block = issue_walk ? walk_block(state_final_p6.ring) : walk_block_q[issue_group];

  // A walk re-enters in the cycle its previous step writes, and a RAM returns
  // the old row on a same-cycle write, so the written entries and link are
  // forwarded into the block read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_bank_p1 <= '0;
      forward_link_p1 <= 1'b0;
    end else begin
      for (int bank = 0; bank < BLOCK_ENTRIES; bank++) begin
        forward_bank_p1[bank] <= bank_wr_en[bank] && (bank_wr_block[bank] == block_rd_block);
      end
      forward_link_p1 <= free_pop && (tail_block_p6 == block_rd_block);
    end
  end

  always_ff @(posedge clk) begin
    forward_entry_p1 <= bank_wr_data_p6;
    forward_next_p1  <= free_pop_block;
  end

  always_comb begin
    for (int bank = 0; bank < BLOCK_ENTRIES; bank++) begin
      block_entry_p1[bank] = forward_bank_p1[bank] ? forward_entry_p1[bank] :
          ring_entry_t'(bank_rd_data[bank]);
    end
    block_next_p1 = forward_link_p1 ? forward_next_p1 : link_rd_data;
  end

  // ---------------------------------------------------------------------------
  // Group locks
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_busy_q <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if ((issue_park || issue_event) && (issue_group == GROUP_INDEX_W'(group))) begin
          group_busy_q[group] <= 1'b1;
        end else if (op_done && (GROUP_INDEX_W'(op_p6.group) == GROUP_INDEX_W'(group))) begin
          group_busy_q[group] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group state
  // ---------------------------------------------------------------------------
  // walk_block_q copies the head block of the ring a walk would take, to keep
  // the ring choice off the path to the bank read address.
  // Every ring starts with its own block (ring number = group * 2 + tier) as
  // its tail block, and the free list hands out the blocks above them.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        group_state_q[group] <= '0;
        for (int tier = 0; tier < 2; tier++) begin
          group_state_q[group].ring[tier].head_block <= BLOCK_W'(2 * group + tier);
          group_state_q[group].ring[tier].tail_block <= BLOCK_W'(2 * group + tier);
          group_state_q[group].ring[tier].skip       <= SKIP_NONE;
        end
      end
    end else if (valid_p6) begin
      group_state_q[GROUP_INDEX_W'(op_p6.group)] <= state_final_p6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        walk_block_q[group] <= BLOCK_W'(2 * group);
      end
    end else if (valid_p6) begin
      walk_block_q[GROUP_INDEX_W'(op_p6.group)] <= walk_block(state_final_p6.ring);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: plan the operation
  // ---------------------------------------------------------------------------

  assign served_p1 = (op_p1.kind == OP_SERVED) || (op_p1.kind == OP_RESELECT);
  assign charge_p1 = (op_p1.kind == OP_SERVED);
  assign charge_length_p1 = charge_p1 ? op_p1.served_length : '0;
  assign next_tier_p1 = op_p1.next.tier;
  assign committed_waiting_p1 = (state_p1.ring[TIER_COMMITTED].count != '0);
  assign tier_blocked_p1 = (next_tier_p1 == TIER_EXCESS) && committed_waiting_p1;
  assign alone_p1 = (state_p1.ring[next_tier_p1].count == '0) && !committed_waiting_p1;

  assign remainder_wide_p1 = $signed(
      {2'b00, state_p1.head_deficit}
  ) - $signed(
      {{(WORK_DEFICIT_W + 2 - LEN_W) {1'b0}}, charge_length_p1}
  );
  assign remainder_p1 = remainder_wide_p1[WORK_DEFICIT_W+1] ? '0 :
      remainder_wide_p1[WORK_DEFICIT_W-1:0];
  assign stay_margin_p1 = $signed(
      {3'b000, state_p1.head_deficit}
  ) - $signed(
      {{(WORK_DEFICIT_W + 3 - LEN_W) {1'b0}}, charge_length_p1}
  ) - $signed(
      {{(WORK_DEFICIT_W + 3 - LEN_W) {1'b0}}, op_p1.next.length}
  );
  assign credit_margin_p1 = stay_margin_p1 + $signed(
      {{(WORK_DEFICIT_W + 3 - QUANTUM_W) {1'b0}}, op_p1.quantum}
  );

  always_comb begin
    plan_walk_p1        = 1'b0;
    plan_walk_ring_p1   = committed_waiting_p1 ? TIER_COMMITTED : TIER_EXCESS;
    plan_append_p1      = 1'b0;
    plan_append_ring_p1 = next_tier_p1;
    plan_recirc_p1      = 1'b0;
    plan_output_p1      = 1'b1;
    plan_head_p1        = HEAD_KEEP;

    unique case (op_p1.kind)
      OP_ACTIVATE: begin
        if (state_p1.head_valid) begin
          plan_append_p1 = 1'b1;
          plan_output_p1 = 1'b0;
        end else if (op_p1.quantum >= QUANTUM_W'(op_p1.next.length)) begin
          plan_head_p1 = HEAD_NEW;
        end else begin
          plan_append_p1 = 1'b1;
          plan_recirc_p1 = 1'b1;
          plan_head_p1   = HEAD_CLEAR;
        end
      end
      OP_WALK: begin
        plan_walk_p1 = (state_p1.ring[TIER_COMMITTED].count != '0)
            || (state_p1.ring[TIER_EXCESS].count != '0);
      end
      default: begin
        if (served_p1 && op_p1.next.valid && state_p1.head_valid) begin
          if (!tier_blocked_p1 && !stay_margin_p1[WORK_DEFICIT_W+2]) begin
            plan_head_p1 = HEAD_STAY;
          end else if (!tier_blocked_p1 && alone_p1 && !credit_margin_p1[WORK_DEFICIT_W+2]) begin
            plan_head_p1 = HEAD_CREDIT;
          end else begin
            // A rotating head joins its ring before the walk, which then walks
            // the same ring. The walk waits one pass when the ring's round has
            // chosen no head yet, so that the skip counts the rotated head.
            plan_head_p1   = HEAD_CLEAR;
            plan_append_p1 = 1'b1;
            if (tier_blocked_p1 || alone_p1 || !state_p1.ring[next_tier_p1].sent) begin
              plan_recirc_p1 = 1'b1;
            end else begin
              plan_walk_p1 = 1'b1;
            end
          end
        end else begin
          plan_head_p1 = HEAD_CLEAR;
          plan_walk_p1 = committed_waiting_p1 || (state_p1.ring[TIER_EXCESS].count != '0);
        end
      end
    endcase

    // passed entries go back to the ring being walked
    if (!plan_append_p1) begin
      plan_append_ring_p1 = plan_walk_ring_p1;
    end
  end

  always_comb begin
    plan_entry_p1        = '0;
    plan_entry_p1.sub    = (op_p1.kind == OP_ACTIVATE) ? op_p1.next.sub : state_p1.head_sub;
    plan_entry_p1.cls    = op_p1.next.cls;
    plan_entry_p1.length = op_p1.next.length;
    if (op_p1.kind == OP_ACTIVATE) begin
      plan_entry_p1.deficit = '0;
    end else if (remainder_p1[WORK_DEFICIT_W-1:DEFICIT_W] != '0) begin
      plan_entry_p1.deficit = '1;
    end else begin
      plan_entry_p1.deficit = remainder_p1[DEFICIT_W-1:0];
    end
    plan_entry_p1.round         = state_p1.ring[plan_append_ring_p1].round;
    plan_entry_p1.quantum       = op_p1.quantum;
    plan_entry_p1.quantum_recip = op_p1.quantum_recip;
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
    end else begin
      valid_p2 <= valid_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      op_p2 <= op_p1;
      state_p2 <= state_p1;
      walk_p2 <= plan_walk_p1;
      walk_ring_p2 <= plan_walk_ring_p1;
      append_p2 <= plan_append_p1;
      append_ring_p2 <= plan_append_ring_p1;
      recirc_p2 <= plan_recirc_p1;
      output_p2 <= plan_output_p1;
      head_action_p2 <= plan_head_p1;
      entry_new_p2 <= plan_entry_p1;
      remainder_p2 <= remainder_p1;
      limit_p2 <= plan_append_p1 ? (POS_W + 1)'(BLOCK_ENTRIES - 1) : (POS_W + 1)'(BLOCK_ENTRIES);
      bank_entry_p2 <= block_entry_p1;
      link_next_p2 <= block_next_p1;
    end
  end

  // ---------------------------------------------------------------------------
  // Ring RAMs
  // ---------------------------------------------------------------------------
  // Bank k holds entry position k of every block, so a block is one access.

  for (genvar bank = 0; bank < BLOCK_ENTRIES; bank++) begin : g_bank
    vhq_ram_1r1w #(
        .DEPTH (BLOCKS),
        .WIDTH (ENTRY_W),
        .MIRROR(0)
    ) u_bank (
        .clk             (clk),
        .rst_n           (rst_n),
        .rd_en           (block_rd_en || ind_read),
        .rd_addr         (BLOCK_ADDR_W'(ind_read ? ind_block_q : block_rd_block)),
        .rd_data         (bank_rd_data[bank]),
        .rd_corrected    (bank_rd_corrected[bank]),
        .rd_uncorrectable(bank_rd_uncorrectable[bank]),
        .wr_en           (bank_wr_en[bank]),
        .wr_addr         (BLOCK_ADDR_W'(bank_wr_block[bank])),
        .wr_data         (bank_wr_data_p6[bank]),
        .init_done       (bank_init_done[bank])
    );
  end

  vhq_ram_1r1w #(
      .DEPTH (BLOCKS),
      .WIDTH (BLOCK_W),
      .MIRROR(0)
  ) u_link (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (block_rd_en || ind_read),
      .rd_addr         (BLOCK_ADDR_W'(ind_read ? ind_block_q : block_rd_block)),
      .rd_data         (link_rd_data),
      .rd_corrected    (link_rd_corrected),
      .rd_uncorrectable(link_rd_uncorrectable),
      .wr_en           (free_pop),
      .wr_addr         (BLOCK_ADDR_W'(tail_block_p6)),
      .wr_data         (free_pop_block),
      .init_done       (link_init_done)
  );

  vhq_ram_1r1w #(
      .DEPTH (BLOCKS),
      .WIDTH (OWNER_W),
      .MIRROR(0)
  ) u_owner (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (owner_rd_en),
      .rd_addr         (BLOCK_ADDR_W'(ind_block_q)),
      .rd_data         (owner_rd_data),
      .rd_corrected    (owner_rd_corrected),
      .rd_uncorrectable(owner_rd_uncorrectable),
      .wr_en           (owner_wr_en),
      .wr_addr         (BLOCK_ADDR_W'(free_pop_block)),
      .wr_data         (owner_wr_data),
      .init_done       (owner_init_done)
  );

  vhq_dwrr_free #(
      .BLOCKS    (BLOCKS),
      .FIRST_FREE(RINGS)
  ) u_free (
      .clk                  (clk),
      .rst_n                (rst_n),
      .free_init_done       (free_init_done),
      .free_pop_valid       (free_pop_valid),
      .free_pop_block       (free_pop_block),
      .free_pop             (free_pop),
      .free_push            (free_push),
      .free_push_block      (free_push_block),
      .free_rd_corrected    (free_rd_corrected),
      .free_rd_uncorrectable(free_rd_uncorrectable),
      .free_rd_row          (free_rd_row)
  );

  always_ff @(posedge clk) begin
    block_rd_block_q <= ind_read ? ind_block_q : block_rd_block;
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 4: credits
  // ---------------------------------------------------------------------------

  assign walk_state_p2 = state_p2.ring[walk_ring_p2];

  vhq_dwrr_credit u_credit (
      .clk                (clk),
      .valid_p2           (valid_p2),
      .walk_p2            (walk_p2),
      .ring_p2            (walk_state_p2),
      .limit_p2           (limit_p2),
      .entry_p2           (bank_entry_p2),
      .entry_new_p2       (entry_new_p2),
      .valid_p3           (valid_p3),
      .valid_p4           (valid_p4),
      .entry_p5           (entry_p5),
      .consider_p5        (consider_p5),
      .wrap_p5            (wrap_p5),
      .step_p5            (step_p5),
      .can_send_p5        (can_send_p5),
      .deficit_p5         (deficit_p5),
      .still_needed_p5    (still_needed_p5),
      .still_needed_new_p5(still_needed_new_p5)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
      valid_p5 <= 1'b0;
    end else begin
      valid_p3 <= valid_p2;
      valid_p4 <= valid_p3;
      valid_p5 <= valid_p4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p2) begin
      op_p3          <= op_p2;
      state_p3       <= state_p2;
      walk_p3        <= walk_p2;
      walk_ring_p3   <= walk_ring_p2;
      append_p3      <= append_p2;
      append_ring_p3 <= append_ring_p2;
      recirc_p3      <= recirc_p2;
      output_p3      <= output_p2;
      head_action_p3 <= head_action_p2;
      entry_new_p3   <= entry_new_p2;
      remainder_p3   <= remainder_p2;
      link_next_p3   <= link_next_p2;
    end
    if (valid_p3) begin
      op_p4          <= op_p3;
      state_p4       <= state_p3;
      walk_p4        <= walk_p3;
      walk_ring_p4   <= walk_ring_p3;
      append_p4      <= append_p3;
      append_ring_p4 <= append_ring_p3;
      recirc_p4      <= recirc_p3;
      output_p4      <= output_p3;
      head_action_p4 <= head_action_p3;
      entry_new_p4   <= entry_new_p3;
      remainder_p4   <= remainder_p3;
      link_next_p4   <= link_next_p3;
    end
    if (valid_p4) begin
      op_p5          <= op_p4;
      state_p5       <= state_p4;
      walk_p5        <= walk_p4;
      walk_ring_p5   <= walk_ring_p4;
      append_p5      <= append_p4;
      append_ring_p5 <= append_ring_p4;
      recirc_p5      <= recirc_p4;
      output_p5      <= output_p4;
      head_action_p5 <= head_action_p4;
      entry_new_p5   <= entry_new_p4;
      remainder_p5   <= remainder_p4;
      link_next_p5   <= link_next_p4;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: choose, pass and append
  // ---------------------------------------------------------------------------

  assign sendable_p5 = consider_p5 & can_send_p5;
  assign found_p5 = |sendable_p5;

  always_comb begin
    chosen_p5 = '0;
    for (int pos = BLOCK_ENTRIES - 1; pos >= 0; pos--) begin
      if (sendable_p5[pos]) begin
        chosen_p5 = POS_W'(pos);
      end
    end
  end

  always_comb begin
    for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
      passed_p5[pos] = consider_p5[pos] && (!found_p5 || (POS_W'(pos) < chosen_p5));
    end
  end

  assign pass_count_p5 = (POS_W + 1)'($countones(passed_p5));
  assign consumed_p5 = pass_count_p5 + (POS_W + 1)'(found_p5);
  assign append_count_p5 = pass_count_p5 + (POS_W + 1)'(append_p5);
  assign walk_state_p5 = state_p5.ring[walk_ring_p5];
  assign tail_state_p5 = state_p5.ring[append_ring_p5];
  assign round_now_p5 = wrap_p5 ? walk_state_p5.round + step_p5 : walk_state_p5.round;
  assign head_advance_p5 = (POS_W + 1)'(walk_state_p5.head_pos) + consumed_p5;
  assign tail_advance_p5 = (POS_W + 1)'(tail_state_p5.tail_pos) + append_count_p5;

  always_comb begin
    pass_skip_p5 = SKIP_NONE;
    for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
      if (passed_p5[pos]) begin
        pass_skip_p5 = round_min(pass_skip_p5, still_needed_p5[pos]);
      end
    end
  end

  // Appended entry k lands in bank (tail_pos + k) mod 4. The rotated head,
  // when there is one, goes first, then the passed entries in ring order.
  always_comb begin
    for (int bank = 0; bank < BLOCK_ENTRIES; bank++) begin
      logic [POS_W-1:0] slot;
      logic [POS_W-1:0] source;
      slot = POS_W'(bank) - tail_state_p5.tail_pos;
      source = walk_state_p5.head_pos + slot - POS_W'(append_p5);
      bank_wr_en_p5[bank] = ((POS_W + 1)'(slot) < append_count_p5);
      bank_wr_new_p5[bank] = ((POS_W + 1)'(tail_state_p5.tail_pos) + (POS_W + 1)'(slot))
          >= (POS_W + 1)'(BLOCK_ENTRIES);
      if (append_p5 && (slot == '0)) begin
        bank_wr_data_p5[bank]      = entry_new_p5;
        bank_wr_data_p5[bank].need = LEN_W'(still_needed_new_p5);
      end else begin
        bank_wr_data_p5[bank]         = entry_p5[source];
        bank_wr_data_p5[bank].deficit = deficit_p5[source][DEFICIT_W-1:0];
        bank_wr_data_p5[bank].round   = round_now_p5;
        bank_wr_data_p5[bank].need    = LEN_W'(still_needed_p5[source]);
      end
    end
  end

  always_comb begin
    state_next_p5 = state_p5;

    // head decided before the walk
    unique case (head_action_p5)
      HEAD_STAY, HEAD_CREDIT, HEAD_NEW: begin
        state_next_p5.head_valid = 1'b1;
        state_next_p5.head_sub = (head_action_p5 == HEAD_NEW) ? op_p5.next.sub : state_p5.head_sub;
        state_next_p5.head_cls = op_p5.next.cls;
        state_next_p5.head_length = op_p5.next.length;
        state_next_p5.head_tier = op_p5.next.tier;
        unique case (head_action_p5)
          HEAD_STAY:   state_next_p5.head_deficit = remainder_p5;
          HEAD_CREDIT: state_next_p5.head_deficit = remainder_p5 + WORK_DEFICIT_W'(op_p5.quantum);
          default:     state_next_p5.head_deficit = WORK_DEFICIT_W'(op_p5.quantum);
        endcase
        if (head_action_p5 == HEAD_NEW) begin
          state_next_p5.ring[op_p5.next.tier].sent = 1'b1;
        end
      end
      HEAD_CLEAR: begin
        state_next_p5.head_valid   = 1'b0;
        state_next_p5.head_deficit = '0;
      end
      default: ;
    endcase

    // walk
    if (walk_p5) begin
      state_next_p5.ring[walk_ring_p5].head_pos = head_advance_p5[POS_W-1:0];
      state_next_p5.ring[walk_ring_p5].count = walk_state_p5.count - COUNT_W'(consumed_p5);
      if (wrap_p5) begin
        state_next_p5.ring[walk_ring_p5].round = round_now_p5;
        state_next_p5.ring[walk_ring_p5].skip  = pass_skip_p5;
        state_next_p5.ring[walk_ring_p5].sent  = found_p5;
      end else begin
        state_next_p5.ring[walk_ring_p5].skip = round_min(walk_state_p5.skip, pass_skip_p5);
        state_next_p5.ring[walk_ring_p5].sent = walk_state_p5.sent || found_p5;
      end
      if (found_p5) begin
        state_next_p5.head_valid   = 1'b1;
        state_next_p5.head_sub     = entry_p5[chosen_p5].sub;
        state_next_p5.head_cls     = entry_p5[chosen_p5].cls;
        state_next_p5.head_length  = entry_p5[chosen_p5].length;
        state_next_p5.head_tier    = tier_e'(walk_ring_p5);
        state_next_p5.head_deficit = deficit_p5[chosen_p5];
      end
    end

    // append
    state_next_p5.ring[append_ring_p5].tail_pos = tail_advance_p5[POS_W-1:0];
    state_next_p5.ring[append_ring_p5].count =
        state_next_p5.ring[append_ring_p5].count + COUNT_W'(append_count_p5);
    if (append_p5) begin
      state_next_p5.ring[append_ring_p5].skip =
          round_min(state_next_p5.ring[append_ring_p5].skip, still_needed_new_p5);
    end
  end

  assign recirc_next_p5 = recirc_p5 || (walk_p5 && !found_p5);
  assign output_next_p5 = output_p5 && !recirc_next_p5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p6 <= 1'b0;
    end else begin
      valid_p6 <= valid_p5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p5) begin
      op_p6 <= op_p5;
      state_next_p6 <= state_next_p5;
      walk_ring_p6 <= walk_ring_p5;
      append_ring_p6 <= append_ring_p5;
      bank_wr_en_p6 <= bank_wr_en_p5;
      bank_wr_new_p6 <= bank_wr_new_p5;
      bank_wr_data_p6 <= bank_wr_data_p5;
      tail_block_p6 <= tail_state_p5.tail_block;
      cross_p6 <= tail_advance_p5 >= (POS_W + 1)'(BLOCK_ENTRIES);
      leave_p6 <= walk_p5 && (head_advance_p5 >= (POS_W + 1)'(BLOCK_ENTRIES));
      leave_to_new_p6 <= (append_ring_p5 == walk_ring_p5)
          && (tail_state_p5.tail_block == walk_state_p5.head_block);
      leave_block_p6 <= walk_state_p5.head_block;
      link_next_p6 <= link_next_p5;
      recirc_p6 <= recirc_next_p5;
      output_p6 <= output_next_p5;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: write back
  // ---------------------------------------------------------------------------

  for (genvar bank = 0; bank < BLOCK_ENTRIES; bank++) begin : g_write
    assign bank_wr_en[bank] = valid_p6 && bank_wr_en_p6[bank];
    assign bank_wr_block[bank] = bank_wr_new_p6[bank] ? free_pop_block : tail_block_p6;
  end

  assign free_pop = valid_p6 && cross_p6;
  assign owner_wr_en = free_pop;
  assign owner_wr_data = {op_p6.group, append_ring_p6};
  assign free_push = valid_p6 && leave_p6;
  assign free_push_block = leave_block_p6;

  always_comb begin
    state_final_p6 = state_next_p6;
    if (cross_p6) begin
      state_final_p6.ring[append_ring_p6].tail_block = free_pop_block;
    end
    if (leave_p6) begin
      state_final_p6.ring[walk_ring_p6].head_block = (cross_p6 && leave_to_new_p6) ?
          free_pop_block : link_next_p6;
    end
  end

  assign op_done = valid_p6 && !recirc_p6;

  always_comb begin
    out_head_p6          = '0;
    out_head_p6.kind     = op_p6.out_kind;
    out_head_p6.group    = op_p6.group;
    out_head_p6.cfg_bank = op_p6.cfg_bank;
    if (state_next_p6.head_valid) begin
      out_head_p6.head.valid  = 1'b1;
      out_head_p6.head.sub    = state_next_p6.head_sub;
      out_head_p6.head.cls    = state_next_p6.head_cls;
      out_head_p6.head.length = state_next_p6.head_length;
      out_head_p6.head.tier   = state_next_p6.head_tier;
    end
  end

  vhq_dwrr_outq #(
      .DEPTH(OUT_DEPTH)
  ) u_outq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .outq_push           (valid_p6 && output_p6),
      .outq_push_head      (out_head_p6),
      .outq_count          (outq_count),
      .dwrr_port_head_valid(dwrr_port_head_valid),
      .dwrr_port_head_ready(dwrr_port_head_ready),
      .dwrr_port_head      (dwrr_port_head)
  );

  // ---------------------------------------------------------------------------
  // Indirect access and errors
  // ---------------------------------------------------------------------------

  vhq_dwrr_report #(
      .BLOCKS(BLOCKS)
  ) u_report (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_dwrr_ind_valid    (csr_dwrr_ind_valid),
      .csr_dwrr_ind          (csr_dwrr_ind),
      .dwrr_csr_ind_valid    (dwrr_csr_ind_valid),
      .dwrr_csr_ind          (dwrr_csr_ind),
      .block_rd_en           (block_rd_en),
      .ind_pending_q         (ind_pending_q),
      .ind_read              (ind_read),
      .ind_block_q           (ind_block_q),
      .bank_rd_data          (bank_rd_data),
      .link_rd_data          (link_rd_data),
      .owner_rd_data         (owner_rd_data),
      .block_rd_block_q      (block_rd_block_q),
      .bank_rd_corrected     (bank_rd_corrected),
      .bank_rd_uncorrectable (bank_rd_uncorrectable),
      .link_rd_corrected     (link_rd_corrected),
      .link_rd_uncorrectable (link_rd_uncorrectable),
      .owner_rd_corrected    (owner_rd_corrected),
      .owner_rd_uncorrectable(owner_rd_uncorrectable),
      .free_rd_corrected     (free_rd_corrected),
      .free_rd_uncorrectable (free_rd_uncorrectable),
      .free_rd_row           (free_rd_row),
      .dwrr_errlog_valid     (dwrr_errlog_valid),
      .dwrr_errlog_rec       (dwrr_errlog_rec)
  );

  assign owner_rd_en = ind_read;

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------
  // The free list is sized so that it never runs dry. The checker watches
  // free_pop_valid and the parking slots.

  assign unused_fields = ^{csel_dwrr_head.stamps, csel_dwrr_head.recip_weight, csel_dwrr_head.decide.port,
                           csel_dwrr_head.decide.sub, csel_dwrr_head.decide.cls,
                           csel_dwrr_head.decide.tier, walk_state_p2,
                           walk_state_p5, tail_state_p5, op_p6,
                           free_pop_valid,
                           park_valid};

endmodule
