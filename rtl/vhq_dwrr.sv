// =============================================================================
// vhq_dwrr.sv
// DWRR engine with a round wheel per ring
// =============================================================================

module vhq_dwrr
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_SUBS   = 2048,
    parameter int unsigned NUM_GROUPS = 256
) (
    input logic clk,
    input logic rst_n,
    output logic dwrr_init_done,
    input logic csel_dwrr_head_valid,
    output logic csel_dwrr_head_ready,
    input sub_head_t csel_dwrr_head,
    output logic dwrr_port_head_valid,
    input logic dwrr_port_head_ready,
    output group_head_t dwrr_port_head,
    // indirect access (TBL_RING)
    input logic csr_dwrr_ind_valid,
    input ind_req_t csr_dwrr_ind,
    output logic dwrr_csr_ind_valid,
    output ind_rsp_t dwrr_csr_ind,
    // subscriber rows copied by a commit
    input logic reconf_dwrr_subcfg_valid = 1'b0,
    input logic [SUB_W-1:0] reconf_dwrr_subcfg_sub = '0,
    input sub_cfg_t reconf_dwrr_subcfg = '0,
    output logic dwrr_reconf_refile_busy,
    // rebuild: group flush and block owner lookup
    input logic integ_dwrr_flush_valid = 1'b0,
    input logic [GROUP_W-1:0] integ_dwrr_flush_group = '0,
    output logic dwrr_integ_flush_done,
    input logic integ_dwrr_owner_valid = 1'b0,
    input logic [vhq_dwrr_pkg::BLOCK_W-1:0] integ_dwrr_owner_block = '0,
    output logic dwrr_integ_owner_valid,
    output logic [vhq_dwrr_pkg::OWNER_W-1:0] dwrr_integ_owner,
    output logic dwrr_integ_owner_lost,
    // structure audit: next walk block and the blocks in use
    output logic dwrr_integ_walk_valid,
    output logic [GROUP_W-1:0] dwrr_integ_walk_group,
    output logic [vhq_dwrr_pkg::BLOCK_W-1:0] dwrr_integ_walk_block,
    output logic [NUM_SUBS+vhq_dwrr_pkg::BLOCK_SPARE-1:0] dwrr_integ_block_used,
    output logic dwrr_integ_walk_foreign,
    // background ring walk: group rows and blocks read in idle slots
    input logic integ_dwrr_audit_valid = 1'b0,
    input logic integ_dwrr_audit_block_read = 1'b0,
    input logic [GROUP_W-1:0] integ_dwrr_audit_group = '0,
    input logic [vhq_dwrr_pkg::BLOCK_W-1:0] integ_dwrr_audit_block = '0,
    input logic [vhq_dwrr_pkg::BLOCK_ENTRIES-1:0][SUB_W-1:0] integ_dwrr_audit_gen_sub = '0,
    output logic dwrr_integ_audit_grant,
    output logic dwrr_integ_audit_busy,
    output logic dwrr_integ_audit_rsp_valid,
    output logic dwrr_integ_audit_rsp_lost,
    output vhq_dwrr_pkg::ring_state_t [1:0] dwrr_integ_audit_rings,
    output vhq_dwrr_pkg::ring_entry_t [vhq_dwrr_pkg::BLOCK_ENTRIES-1:0] dwrr_integ_audit_entries,
    output logic [vhq_dwrr_pkg::BLOCK_W-1:0] dwrr_integ_audit_link,
    output logic [vhq_dwrr_pkg::OWNER_W-1:0] dwrr_integ_audit_owner,
    output logic [vhq_dwrr_pkg::BLOCK_ENTRIES-1:0][vhq_dwrr_pkg::GENERATION_W-1:0] dwrr_integ_audit_gen,
    // errors
    output logic dwrr_errlog_valid,
    output err_rec_t dwrr_errlog_rec,
    output vhq_ram_pkg::scrub_report_t [8:0] dwrr_integ_scrub,
    // re-keys applied, saturating
    output logic [REKEY_COUNT_W-1:0] dwrr_csr_rekeys
);

  import vhq_dwrr_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned BLOCKS = NUM_SUBS + BLOCK_SPARE;
  localparam int unsigned BLOCK_ADDR_W = $clog2(BLOCKS);
  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned SUB_INDEX_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STAGES = 6;
  localparam int unsigned PARK_SLOTS = 4;
  localparam int unsigned OPS_W = $clog2(STAGES + 1);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // locks and walk blocks
  logic [NUM_GROUPS-1:0] group_busy_q;
  logic [NUM_GROUPS-1:0][BLOCK_W-1:0] walk_block_q;
  logic init_done_q;
  logic [NUM_GROUPS-1:0][OPS_W-1:0] group_ops_q;
  logic [NUM_GROUPS-1:0] group_filing_q;
  logic [NUM_GROUPS-1:0] group_head_q;
  logic [NUM_GROUPS-1:0] group_file_open;
  logic event_files;
  logic issue_files;
  logic issue_counted;
  group_state_t state_fwd_p5;
  logic [5:1] written_pipe;

  // issue
  logic issue_event;
  logic issue_walk;
  logic [GROUP_INDEX_W-1:0] event_group;
  logic issue_room;
  logic issue_park;
  logic event_direct;
  logic park_event;
  logic [GROUP_INDEX_W-1:0] issue_group;
  logic [GROUP_INDEX_W-1:0] group_rd_group;

  // read forwarding
  logic [BLOCK_ENTRIES-1:0] forward_bank_p1;
  ring_entry_t [BLOCK_ENTRIES-1:0] forward_entry_p1;
  logic forward_link_p1;
  logic [BLOCK_W-1:0] forward_next_p1;
  logic forward_group_p1;
  group_state_t forward_state_p1;
  ring_entry_t [BLOCK_ENTRIES-1:0] block_entry_p1;
  logic [BLOCK_W-1:0] block_next_p1;
  logic [BLOCK_W-1:0] block_addr_p1;

  // parked events
  logic park_found;
  logic park_full;
  dwrr_op_t park_pick_op;
  logic [PARK_SLOTS-1:0] park_valid;
  logic park_same_group;
  dwrr_op_t event_op;
  dwrr_op_t walk_op;
  logic [OUT_COUNT_W-1:0] outq_count;
  logic [STAGES-1:0] stage_valid;
  logic [OUT_COUNT_W+2:0] out_reserved;

  // stage 1: plan
  logic valid_p1;
  dwrr_op_t op_p1;
  group_state_t state_p1;
  logic [WORK_DEFICIT_W-1:0] remainder_p1;
  logic plan_walk_p1;
  logic plan_file_p1;
  logic plan_output_p1;
  head_action_e plan_head_p1;
  ring_entry_t plan_entry_p1;
  logic plan_misnamed_p1;
  logic plan_file_sends_p1;
  logic plan_answer_p1;
  head_t plan_answer_head_p1;
  logic answer_push;
  group_head_t answer_head_p1;
  logic answer_push_p2;
  logic [NUM_GROUPS-1:0] group_follow_open;
  logic [6:4] follow_hit;
  group_state_t state_view_p1;
  head_t older_next_p1;
  head_action_e head_action_p6;
  logic [6:2][ROUND_W-1:0] after_round_pipe;
  logic [6:3][WORK_DEFICIT_W-1:0] after_deficit_pipe;
  group_head_t answer_head_p2;

  // stages 2 to 4: context
  logic [4:2] valid_pipe;
  dwrr_op_t [4:2] op_pipe;
  group_state_t [4:2] state_pipe;
  logic [4:2] walk_pipe;
  logic [4:2] file_pipe;
  logic [4:2] sends_pipe;
  logic [4:2] output_pipe;
  head_action_e [4:2] head_action_pipe;
  ring_entry_t [4:2] entry_new_pipe;
  logic [4:2][WORK_DEFICIT_W-1:0] remainder_pipe;
  logic [4:2][BLOCK_W-1:0] link_next_pipe;
  logic [4:2][BLOCK_W-1:0] block_addr_pipe;
  ring_entry_t [BLOCK_ENTRIES-1:0] bank_entry_p2;

  // stage 5: wheel
  logic valid_p5;
  dwrr_op_t op_p5;
  group_state_t state_p5;
  logic walk_p5;
  logic file_p5;
  logic file_sends_p5;
  logic output_p5;
  head_action_e head_action_p5;
  ring_entry_t entry_new_p5;
  logic [WORK_DEFICIT_W-1:0] remainder_p5;
  logic [BLOCK_W-1:0] link_next_p5;
  logic [BLOCK_W-1:0] block_addr_p5;
  ring_entry_t [BLOCK_ENTRIES-1:0] entry_p5;
  logic [BLOCK_ENTRIES-1:0] can_send_p5;
  logic [BLOCK_ENTRIES-1:0][WORK_DEFICIT_W-1:0] deficit_p5;
  logic [ROUND_W-1:0] lag_new_p5;
  logic [ROUND_W-1:0] due_new_p5;
  tier_e walk_ring_p4;
  walk_mode_e walk_mode_p4;
  logic [STACK_W-1:0] walk_source_p4;
  logic [ROUND_W-1:0] round_next_p4;
  slot_list_t walk_top_p4;
  logic [STACK_W-1:0] pass_stack_p4;
  logic pass_empty_p4;
  tier_e walk_ring_p5;
  walk_mode_e walk_mode_p5;
  logic [STACK_W-1:0] walk_source_p5;
  logic [ROUND_W-1:0] round_next_p5;
  slot_list_t walk_top_p5;
  logic [STACK_W-1:0] pass_stack_p5;
  logic pass_empty_p5;
  group_state_t state_next_p5;
  logic recirc_next_p5;
  logic push_valid_p5;
  tier_e push_ring_p5;
  logic [STACK_W-1:0] push_stack_p5;
  logic push_new_p5;
  logic [BLOCK_W-1:0] push_block_p5;
  logic push_empty_p5;
  logic head_new_p5;
  logic [BLOCK_ENTRIES-1:0] bank_wr_en_p5;
  logic [BLOCK_ENTRIES-1:0] bank_wr_new_p5;
  ring_entry_t [BLOCK_ENTRIES-1:0] bank_wr_data_p5;
  logic [BLOCK_ENTRIES-1:0] pop_mask_p5;
  logic pop_free_p5;

  // stage 6: write back
  logic valid_p6;
  dwrr_op_t op_p6;
  group_state_t state_next_p6;
  logic recirc_p6;
  logic output_p6;
  logic push_valid_p6;
  tier_e push_ring_p6;
  logic [STACK_W-1:0] push_stack_p6;
  logic push_new_p6;
  logic [BLOCK_W-1:0] push_block_p6;
  logic push_empty_p6;
  logic head_new_p6;
  logic link_wr_en;
  logic [BLOCK_ENTRIES-1:0] bank_wr_en_p6;
  logic [BLOCK_ENTRIES-1:0] bank_wr_new_p6;
  ring_entry_t [BLOCK_ENTRIES-1:0] bank_wr_data_p6;
  logic [BLOCK_ENTRIES-1:0] pop_mask_p6;
  logic pop_free_p6;
  logic [BLOCK_W-1:0] pop_block_p6;
  group_state_t state_final_p6;
  logic [BLOCK_W-1:0] walk_block_p6;
  ring_state_t walk_ring_p6;
  logic [WHEEL_INDEX_W-1:0] walk_period_p6;
  logic [WHEEL_INDEX_W:0] walk_fine_p6;
  logic [WHEEL_INDEX_W:0] walk_coarse_p6;
  group_head_t out_head_p6;
  logic walk_again;
  logic op_done;

  // free list
  logic free_init_done;
  logic free_pop_valid;
  logic [BLOCK_W-1:0] free_pop_block;
  logic free_pop;
  logic free_push;
  logic [BLOCK_W-1:0] free_push_block;
  logic free_rd_corrected;
  logic free_rd_uncorrectable;
  logic [BLOCK_W-1:0] free_rd_row;

  // RAM ports
  logic block_rd_en;
  logic [BLOCK_W-1:0] block_rd_block;
  logic [BLOCK_ENTRIES-1:0][ENTRY_W-1:0] bank_rd_data;
  logic [BLOCK_ENTRIES-1:0] bank_rd_corrected;
  logic [BLOCK_ENTRIES-1:0] bank_rd_uncorrectable;
  logic [BLOCK_ENTRIES-1:0] bank_init_done;
  logic [BLOCK_ENTRIES-1:0] bank_wr_en;
  logic [BLOCK_ENTRIES-1:0][BLOCK_W-1:0] bank_wr_block;
  logic [BLOCK_W-1:0] link_rd_data;
  logic link_rd_corrected;
  logic link_rd_uncorrectable;
  logic link_init_done;
  logic owner_rd_en;
  logic [OWNER_W-1:0] owner_rd_data;
  logic owner_rd_corrected;
  logic owner_rd_uncorrectable;
  logic owner_init_done;
  logic [OWNER_W-1:0] owner_wr_data;
  logic [BLOCK_W-1:0] block_rd_block_q;
  logic group_rd_en;
  logic [GROUP_STATE_W-1:0] group_rd_data;
  logic audit_read;
  logic audit_group_read;
  logic audit_block_read;
  logic audit_read_q;
  logic audit_block_read_q;
  logic audit_changed;
  logic cross_read;
  logic cross_read_q;
  logic [OWNER_W-1:0] cross_owner_q;
  logic owner_port_busy;
  logic [GROUP_INDEX_W-1:0] audit_group_index;
  logic [BLOCK_W-1:0] block_port_addr;
  logic group_rd_corrected;
  logic group_rd_uncorrectable;
  logic group_init_done;
  logic [GROUP_INDEX_W-1:0] group_rd_row_q;

  // indirect access
  logic ind_pending_q;
  logic [BLOCK_W-1:0] ind_block_q;
  logic ind_read;

  // rebuild flush
  logic [NUM_GROUPS-1:0] flush_hold;
  logic flush_group_clear;
  logic [GROUP_INDEX_W-1:0] flush_group_index;
  logic flush_owner_rd_en;
  logic [BLOCK_W-1:0] flush_owner_block;
  logic flush_owner_read_q;
  logic flush_push;
  logic [BLOCK_W-1:0] flush_push_block;
  logic engine_push;

  // refile
  logic refile_init_done;
  logic refile_request;
  logic issue_refile;
  dwrr_op_t refile_op;
  logic [BLOCK_W-1:0] refile_block;
  logic [NUM_GROUPS-1:0] refile_hold;
  logic [NUM_GROUPS-1:0] group_held;
  ring_entry_t refile_entry_p1;
  logic [POS_W-1:0] refile_pos_p1;
  ring_state_t refile_ring_p1;
  logic [ROUND_W-1:0] refile_round_p2;
  ring_entry_t refile_source_p2;
  logic [ROUND_W-1:0] refile_credited_p2;
  logic [ROUND_W-1:0] refile_before_p2;
  logic [ROUND_W-1:0] refile_behind_p2;
  logic [ROUND_W-1:0] refile_base_p2;
  ring_entry_t [BLOCK_ENTRIES-1:0] credit_entry_p2;
  logic [5:2][POS_W-1:0] refile_pos_pipe;
  logic [5:3][ROUND_W-1:0] refile_base_pipe;
  logic [WORK_DEFICIT_W-1:0] refile_deficit_p5;
  ring_entry_t refile_taken_p6;
  logic [POS_W-1:0] refile_taken_pos_p6;
  tier_e target_ring_p4;
  walk_mode_e target_mode_p4;
  logic [STACK_W-1:0] target_source_p4;
  logic [ROUND_W-1:0] target_round_p4;
  slot_list_t target_top_p4;

  // shaping: per-subscriber wheel marks and saved deficits
  logic [NUM_SUBS-1:0] sub_excess_q;
  logic [NUM_SUBS-1:0][GENERATIONS-1:0] sub_stale_q;
  logic [NUM_SUBS-1:0][GENERATION_W-1:0] sub_generation_q;
  logic [GENERATIONS-1:0] generation_free_p1;
  logic [GENERATIONS-1:0] generation_free_p2;
  logic [GENERATION_W-1:0] generation_new_p2;
  logic [GENERATION_W-1:0] file_generation_p6;
  logic [BLOCK_ENTRIES-1:0][GENERATION_W-1:0] drop_generation_p6;
  logic rekey_applied_p6;
  logic [REKEY_COUNT_W-1:0] rekeys_q;
  logic [SUB_INDEX_W-1:0] issue_sub;
  logic saved_rd_en;
  logic [SAVED_W-1:0] saved_rd_data;
  logic saved_rd_corrected;
  logic saved_rd_uncorrectable;
  logic [SUB_INDEX_W-1:0] saved_rd_row_q;
  logic quanta_rd_corrected;
  logic quanta_rd_uncorrectable;
  logic [SUB_W-1:0] quanta_rd_row;
  logic saved_init_done;
  vhq_ram_pkg::scrub_report_t saved_scrub;
  logic saved_wr_en;
  saved_deficit_t saved_wr_data;
  saved_deficit_t saved_p1;
  logic rekey_files_p1;
  logic rekey_moves_p1;
  logic [5:2] moves_pipe;
  logic moves_p6;
  logic [BLOCK_ENTRIES-1:0] stale_p2;
  logic [5:3][BLOCK_ENTRIES-1:0] stale_pipe;

  // shaping: subscribers that wait for their stale excess entry
  logic [NUM_SUBS-1:0] sub_waiting_q;
  logic wait_p1;
  logic [5:2] wait_pipe;
  logic wait_p6;
  logic [BLOCK_ENTRIES-1:0] keep_p2;
  logic [5:3][BLOCK_ENTRIES-1:0] keep_pipe;
  logic [4:3][BLOCK_ENTRIES-1:0][SUB_W-1:0] sub_pipe;
  logic [BLOCK_ENTRIES-1:0] considered_p4;
  logic [BLOCK_ENTRIES-1:0] revive_mask_p4;
  logic [POS_W-1:0] revive_pos_p4;
  logic revive_p5;
  logic [POS_W-1:0] revive_pos_p5;
  ring_entry_t revive_entry_p5;
  logic revive_own_p5;
  logic revived_p5;
  logic revived_p6;
  logic [SUB_W-1:0] revive_sub_p6;
  logic [GENERATION_W-1:0] revive_generation_p6;
  logic waiting_rd_en;
  logic [WAITING_W-1:0] waiting_rd_data;
  logic waiting_rd_corrected;
  logic waiting_rd_uncorrectable;
  logic waiting_init_done;
  vhq_ram_pkg::scrub_report_t waiting_scrub;
  waiting_head_t waiting_head_p5;
  waiting_head_t waiting_wr_data_p6;
  logic [BLOCK_ENTRIES-1:0] drop_mask_p5;
  logic [BLOCK_ENTRIES-1:0] drop_mask_p6;
  logic [BLOCK_ENTRIES-1:0][SUB_W-1:0] drop_sub_p6;
  logic file_p6;
  logic [SUB_W-1:0] file_sub_p6;
  tier_e file_ring_p6;
  logic [WORK_DEFICIT_W-1:0] remainder_p6;

  // fields this engine does not read
  logic unused_fields;

  // ---------------------------------------------------------------------------
  // Initialization
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= (&bank_init_done) && link_init_done && owner_init_done && free_init_done
          && group_init_done && refile_init_done && saved_init_done && waiting_init_done;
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

  assign stage_valid = {valid_p6, valid_p5, valid_pipe, valid_p1};
  assign out_reserved = (OUT_COUNT_W + 3)'(outq_count) + (OUT_COUNT_W + 3)'($countones(
      stage_valid
  ));

  // Scrub slot: once in 16 cycles nothing but a returning walk issues until
  // the block and group RAMs have had an idle read, which their wrapper scrub
  // takes.
  logic [3:0] scrub_turn_q;
  logic       scrub_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_turn_q <= '0;
      scrub_owed_q <= 1'b0;
    end else begin
      scrub_turn_q <= scrub_turn_q + 1'b1;
      if (scrub_turn_q == '1) begin
        scrub_owed_q <= 1'b1;
      end else if (!block_rd_en && !ind_read) begin
        scrub_owed_q <= 1'b0;
      end
    end
  end

  assign issue_room = init_done_q && !ind_pending_q && !scrub_owed_q
      && (out_reserved < (OUT_COUNT_W + 3)'(OUT_DEPTH));

  assign event_group = GROUP_INDEX_W'(csel_dwrr_head.decide.group);
  assign walk_again = valid_p6 && recirc_p6;
  assign issue_walk = walk_again;

  assign issue_refile = refile_request && !walk_again && issue_room;
  assign issue_park = park_found && !walk_again && !issue_refile && issue_room;
  assign event_direct = !walk_again && !issue_refile && !issue_park && issue_room
      && (!group_held[event_group] || group_follow_open[event_group]
      || (event_files && group_file_open[event_group]))
      && !park_same_group;
  assign group_held = group_busy_q | refile_hold | flush_hold;

  // An activation of a group that keeps its head only files its subscriber,
  // so it may follow other such activations of its group one per cycle. Their
  // stage 5 takes the group row from the write-back of the one ahead.
  assign event_files = file_only(event_op, group_head_q[event_group]);
  assign group_file_open = group_filing_q & group_head_q & ~refile_hold & ~flush_hold;
  assign csel_dwrr_head_ready = init_done_q && !park_full;
  assign issue_event = csel_dwrr_head_valid && csel_dwrr_head_ready && event_direct;
  assign park_event = csel_dwrr_head_valid && csel_dwrr_head_ready && !event_direct;
  always_comb begin
    if (issue_refile) begin
      issue_group = GROUP_INDEX_W'(refile_op.group);
    end else if (issue_park) begin
      issue_group = GROUP_INDEX_W'(park_pick_op.group);
    end else begin
      issue_group = event_group;
    end
  end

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
      SUB_EV_REKEY: begin
        event_op.kind     = OP_ACTIVATE;
        event_op.out_kind = GROUP_EV_ACTIVATE;
        event_op.rekey    = 1'b1;
      end
      default: begin
        event_op.kind     = OP_SERVED;
        event_op.out_kind = GROUP_EV_SERVED;
      end
    endcase
    event_op.group         = csel_dwrr_head.decide.group;
    event_op.named_sub     = csel_dwrr_head.decide.sub;
    event_op.cfg_bank      = csel_dwrr_head.decide.cfg_bank;
    event_op.served_length = csel_dwrr_head.decide.length;
    event_op.next          = csel_dwrr_head.head;
    event_op.quantum       = csel_dwrr_head.quantum;
    event_op.quantum_recip = csel_dwrr_head.quantum_recip;
    event_op.shaped        = csel_dwrr_head.shaped;
    if (csel_dwrr_head.kind == SUB_EV_REKEY) begin
      event_op.next.tier = TIER_COMMITTED;
      event_op.shaped    = 1'b0;
    end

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
    walk_op.answered = op_p6.answered;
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
      .group_busy_q    (group_held & ~group_follow_open),
      .group_file_open (group_file_open),
      .group_head_q    (group_head_q),
      .park_found      (park_found),
      .park_pick_op    (park_pick_op),
      .park_pop        (issue_park),
      .park_valid      (park_valid)
  );

  // ---------------------------------------------------------------------------
  // Stage 1 registers and group locks
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= issue_walk || issue_refile || issue_park || issue_event;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_walk) begin
      op_p1 <= walk_op;
    end else if (issue_refile) begin
      op_p1 <= refile_op;
    end else if (issue_park || issue_event) begin
      op_p1 <= issue_park ? park_pick_op : event_op;
    end
  end

  // operations in flight per group
  assign issue_counted = issue_refile || issue_park || issue_event;
  always_comb begin
    if (issue_refile) begin
      issue_files = 1'b0;
    end else if (issue_park) begin
      issue_files = file_only(park_pick_op, group_head_q[issue_group]);
    end else begin
      issue_files = event_files;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_ops_q    <= '0;
      group_filing_q <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (issue_counted && (issue_group == GROUP_INDEX_W'(group))) begin
          if (!(op_done && (GROUP_INDEX_W'(op_p6.group) == GROUP_INDEX_W'(group)))) begin
            group_ops_q[group] <= group_ops_q[group] + 1'b1;
          end
          if (!group_busy_q[group]) begin
            group_filing_q[group] <= issue_files;
          end
        end else if (op_done && (GROUP_INDEX_W'(op_p6.group) == GROUP_INDEX_W'(group))) begin
          group_ops_q[group] <= group_ops_q[group] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      group_busy_q[group] = (group_ops_q[group] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Operations that follow an answered head
  // ---------------------------------------------------------------------------
  // An operation answered in stage 1 that keeps its head (stay, or a credit
  // inside a period) changes only the head fields, the deficit, and for a
  // credit the round of its ring. Another event of the group may issue once
  // every operation of the group in flight is of that kind and has reached
  // stage 3. Its stage 1 takes those fields from the older operation, and its
  // row is replaced by the older write-back before stage 4 reads the wheel.
  // The walk block does not move in such an operation.

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      logic [OPS_W-1:0] followers;
      followers = (OPS_W)'(valid_pipe[3] && op_pipe[3].followable
          && (GROUP_INDEX_W'(op_pipe[3].group) == GROUP_INDEX_W'(group)))
          + (OPS_W)'(valid_pipe[4] && op_pipe[4].followable
          && (GROUP_INDEX_W'(op_pipe[4].group) == GROUP_INDEX_W'(group)))
          + (OPS_W)'(valid_p5 && op_p5.followable
          && (GROUP_INDEX_W'(op_p5.group) == GROUP_INDEX_W'(group)))
          + (OPS_W)'(valid_p6 && op_p6.followable
          && (GROUP_INDEX_W'(op_p6.group) == GROUP_INDEX_W'(group)));
      group_follow_open[group] = group_busy_q[group] && (followers == group_ops_q[group])
          && !refile_hold[group] && !flush_hold[group];
    end
  end

  assign follow_hit[4] = valid_pipe[4] && op_pipe[4].followable && (op_pipe[4].group == op_p1.group);
  assign follow_hit[5] = valid_p5 && op_p5.followable && (op_p5.group == op_p1.group);
  assign follow_hit[6] = valid_p6 && op_p6.followable && (op_p6.group == op_p1.group);

  always_comb begin
    head_action_e                      older_action;
    logic         [       ROUND_W-1:0] older_round;
    logic         [WORK_DEFICIT_W-1:0] older_deficit;
    older_next_p1 = op_p6.next;
    older_action  = head_action_p6;
    older_round   = after_round_pipe[6];
    older_deficit = after_deficit_pipe[6];
    if (follow_hit[4]) begin
      older_next_p1 = op_pipe[4].next;
      older_action  = head_action_pipe[4];
      older_round   = after_round_pipe[4];
      older_deficit = after_deficit_pipe[4];
    end else if (follow_hit[5]) begin
      older_next_p1 = op_p5.next;
      older_action  = head_action_p5;
      older_round   = after_round_pipe[5];
      older_deficit = after_deficit_pipe[5];
    end
    state_view_p1 = state_p1;
    if (|follow_hit) begin
      state_view_p1.head_cls     = older_next_p1.cls;
      state_view_p1.head_length  = older_next_p1.length;
      state_view_p1.head_tier    = older_next_p1.tier;
      state_view_p1.head_deficit = older_deficit;
      if (older_action == HEAD_CREDIT) begin
        state_view_p1.ring[older_next_p1.tier].round = older_round;
        state_view_p1.drained[older_next_p1.tier]    = 1'b1;
        state_view_p1.current.valid                  = 1'b0;
        state_view_p1.next.valid                     = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_head_q <= '0;
    end else begin
      if (valid_p6) begin
        group_head_q[GROUP_INDEX_W'(op_p6.group)] <= state_final_p6.head_valid;
      end
      if (flush_group_clear) begin
        group_head_q[flush_group_index] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group RAM and block read
  // ---------------------------------------------------------------------------
  // Every operation reads its group row and the block that the group's next
  // walk takes. A walk re-enters in the cycle its previous step writes, and a
  // RAM returns the old row on a same-cycle write, so the written row, entries
  // and link are forwarded into the reads.

  assign group_rd_en = issue_walk || issue_refile || issue_park || issue_event;
  assign group_rd_group = issue_walk ? GROUP_INDEX_W'(op_p6.group) : issue_group;
  assign block_rd_en = group_rd_en;

  // Background walk reads
  // The auditor takes a read slot that no operation, indirect read or owed
  // scrub wants. A block read also needs the owner port, which the flush
  // takes first.
  assign audit_read = integ_dwrr_audit_valid && !group_rd_en && !ind_read && !scrub_owed_q &&
      !(integ_dwrr_audit_block_read && (flush_owner_rd_en || cross_read));
  assign audit_group_read = audit_read && !integ_dwrr_audit_block_read;
  assign audit_block_read = audit_read && integ_dwrr_audit_block_read;
  assign audit_group_index = GROUP_INDEX_W'(integ_dwrr_audit_group);
  assign dwrr_integ_audit_grant = audit_read;

  // An operation that keeps its head writes only the head fields, deficit and
  // round of the row, none of which the walk reads, so only a write-back that
  // can move an entry, a list or a block ends a walk of its group.
  assign audit_changed = valid_p6 && (GROUP_INDEX_W'(op_p6.group) == audit_group_index) &&
      (!op_p6.followable || (|bank_wr_en) || link_wr_en || free_pop || engine_push);
  assign dwrr_integ_audit_busy = audit_changed || refile_hold[audit_group_index] ||
      flush_hold[audit_group_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      audit_read_q       <= 1'b0;
      audit_block_read_q <= 1'b0;
    end else begin
      audit_read_q       <= audit_read;
      audit_block_read_q <= audit_block_read;
    end
  end

  group_state_t audit_state;

  assign audit_state = group_state_t'(group_rd_data);

  always_comb begin
    dwrr_integ_audit_rsp_valid = audit_read_q;
    dwrr_integ_audit_rings     = audit_state.ring;
    dwrr_integ_audit_link      = link_rd_data;
    dwrr_integ_audit_owner     = owner_rd_data;
    for (int bank = 0; bank < BLOCK_ENTRIES; bank++) begin
      dwrr_integ_audit_entries[bank] = ring_entry_t'(bank_rd_data[bank]);
      dwrr_integ_audit_gen[bank] = sub_generation_q[SUB_INDEX_W'(integ_dwrr_audit_gen_sub[bank])];
    end
    dwrr_integ_audit_rsp_lost = audit_block_read_q ?
        ((|bank_rd_uncorrectable) || link_rd_uncorrectable || owner_rd_uncorrectable) :
        group_rd_uncorrectable;
  end
  always_comb begin
    if (issue_walk) begin
      block_rd_block = walk_block_p6;
    end else if (issue_refile) begin
      block_rd_block = refile_block;
    end else begin
      block_rd_block = walk_block_q[issue_group];
    end
  end

  vhq_ram_1r1w #(
      .DEPTH (NUM_GROUPS),
      .WIDTH (GROUP_STATE_W),
      .MIRROR(0),
      .SCRUB (1)
  ) u_group (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (group_rd_en || audit_group_read),
      .rd_addr         (audit_group_read ? audit_group_index : group_rd_group),
      .rd_data         (group_rd_data),
      .rd_corrected    (group_rd_corrected),
      .rd_uncorrectable(group_rd_uncorrectable),
      .wr_en           (valid_p6 || flush_group_clear),
      .wr_addr         (flush_group_clear ? flush_group_index : GROUP_INDEX_W'(op_p6.group)),
      .wr_data         (flush_group_clear ? '0 : state_final_p6),
      .init_done       (group_init_done),
      .scrub_report    (dwrr_integ_scrub[RAM_ID_GROUP])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_bank_p1  <= '0;
      forward_link_p1  <= 1'b0;
      forward_group_p1 <= 1'b0;
    end else begin
      for (int bank = 0; bank < BLOCK_ENTRIES; bank++) begin
        forward_bank_p1[bank] <= bank_wr_en[bank] && (bank_wr_block[bank] == block_rd_block);
      end
      forward_link_p1  <= link_wr_en && (push_block_p6 == block_rd_block);
      forward_group_p1 <= valid_p6 && (GROUP_INDEX_W'(op_p6.group) == group_rd_group);
    end
  end

  always_ff @(posedge clk) begin
    forward_entry_p1 <= bank_wr_data_p6;
    forward_next_p1  <= free_pop_block;
    forward_state_p1 <= state_final_p6;
    block_addr_p1    <= block_rd_block;
    group_rd_row_q   <= audit_group_read ? audit_group_index : group_rd_group;
  end

  always_comb begin
    for (int bank = 0; bank < BLOCK_ENTRIES; bank++) begin
      block_entry_p1[bank] = forward_bank_p1[bank] ? forward_entry_p1[bank] :
          ring_entry_t'(bank_rd_data[bank]);
    end
    block_next_p1 = forward_link_p1 ? forward_next_p1 : link_rd_data;
  end

  assign state_p1 = forward_group_p1 ? forward_state_p1 : group_state_t'(group_rd_data);

  // ---------------------------------------------------------------------------
  // Stage 1: plan the operation
  // ---------------------------------------------------------------------------

  vhq_dwrr_plan u_plan (
      .op_p1              (op_p1),
      .state_p1           (state_view_p1),
      .refile_entry_p1    (refile_entry_p1),
      .saved_p1           (saved_p1),
      .rekey_files_p1     (rekey_files_p1),
      .plan_walk_p1       (plan_walk_p1),
      .plan_file_p1       (plan_file_p1),
      .plan_output_p1     (plan_output_p1),
      .plan_head_p1       (plan_head_p1),
      .plan_entry_p1      (plan_entry_p1),
      .plan_misnamed_p1   (plan_misnamed_p1),
      .remainder_p1       (remainder_p1),
      .plan_file_sends_p1 (plan_file_sends_p1),
      .plan_answer_p1     (plan_answer_p1),
      .plan_answer_head_p1(plan_answer_head_p1)
  );

  // The record of an operation answered in stage 1 leaves from a register,
  // which keeps the group RAM and the plan off the port stage's input. Its
  // group has nothing else in flight, so no record of that group is
  // overtaken.
  assign answer_push = valid_p1 && plan_answer_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_push_p2 <= 1'b0;
    end else begin
      answer_push_p2 <= answer_push;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_push) begin
      answer_head_p2 <= answer_head_p1;
    end
  end

  always_comb begin
    answer_head_p1          = '0;
    answer_head_p1.kind     = op_p1.rekey ? GROUP_EV_RESELECT : op_p1.out_kind;
    answer_head_p1.group    = op_p1.group;
    answer_head_p1.cfg_bank = op_p1.cfg_bank;
    answer_head_p1.head     = plan_answer_head_p1;
  end

  // ---------------------------------------------------------------------------
  // Refile of a changed group
  // ---------------------------------------------------------------------------
  // A refile step takes the head entry of one slot and files the entry that
  // the step before took. The taken entry is credited at its old quantum for
  // the rounds before the current one that it has not been credited yet, and
  // is then filed as credited up to the round before the current one, so the
  // rounds from the current one on are credited at the new quantum. A head
  // that gave way in the current round has had its credit for it, and keeps
  // its credited round.

  vhq_dwrr_refile #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_refile (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .refile_init_done        (refile_init_done),
      .reconf_dwrr_subcfg_valid(reconf_dwrr_subcfg_valid),
      .reconf_dwrr_subcfg_sub  (reconf_dwrr_subcfg_sub),
      .reconf_dwrr_subcfg      (reconf_dwrr_subcfg),
      .dwrr_reconf_refile_busy (dwrr_reconf_refile_busy),
      .group_busy_q            (group_busy_q),
      .refile_request          (refile_request),
      .refile_issue            (issue_refile),
      .refile_op               (refile_op),
      .refile_block            (refile_block),
      .refile_hold             (refile_hold),
      .refile_entry_p1         (refile_entry_p1),
      .refile_done_p6          (valid_p6 && op_p6.refile),
      .op_p6                   (op_p6),
      .state_final_p6          (state_final_p6),
      .refile_taken_p6         (refile_taken_p6),
      .refile_taken_block_p6   (pop_block_p6),
      .refile_taken_pos_p6     (refile_taken_pos_p6),
      .refile_scrub            (dwrr_integ_scrub[8]),
      .refile_rd_corrected     (quanta_rd_corrected),
      .refile_rd_uncorrectable (quanta_rd_uncorrectable),
      .refile_rd_row           (quanta_rd_row)
  );

  assign refile_ring_p1 = state_p1.ring[op_p1.refile_ring];
  assign refile_pos_p1  = refile_ring_p1.lists[op_p1.refile_stack].head_pos;

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      refile_pos_pipe[2] <= refile_pos_p1;
      refile_round_p2    <= refile_ring_p1.round;
    end
  end

  // Round - 1 - (due - lag) rounds are owed, none when it is negative. The sum
  // wraps with the round counters, and its top bit is the sign because lags
  // and waits stay below 2^15 rounds (9,216 at a one-byte quantum).
  assign refile_source_p2 = bank_entry_p2[refile_pos_pipe[2]];
  assign refile_behind_p2 = refile_round_p2 + refile_source_p2.lag - refile_source_p2.due - 1'b1;
  assign refile_credited_p2 = refile_source_p2.due - refile_source_p2.lag;
  assign refile_before_p2 = refile_round_p2 - 1'b1;
  assign refile_base_p2 = refile_behind_p2[ROUND_W-1] ? refile_credited_p2 : refile_before_p2;

  always_comb begin
    credit_entry_p2 = bank_entry_p2;
    if (op_pipe[2].refile) begin
      credit_entry_p2[refile_pos_pipe[2]].lag = refile_behind_p2[ROUND_W-1] ? '0 : refile_behind_p2;
    end
  end

  assign refile_deficit_p5 = deficit_p5[refile_pos_pipe[5]];

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      refile_pos_pipe[3]  <= refile_pos_pipe[2];
      refile_base_pipe[3] <= refile_base_p2;
    end
    if (valid_pipe[3]) begin
      refile_pos_pipe[4]  <= refile_pos_pipe[3];
      refile_base_pipe[4] <= refile_base_pipe[3];
    end
    if (valid_pipe[4]) begin
      refile_pos_pipe[5]  <= refile_pos_pipe[4];
      refile_base_pipe[5] <= refile_base_pipe[4];
    end
    if (valid_p5) begin
      refile_taken_pos_p6 <= refile_pos_pipe[5];
      refile_taken_p6 <= entry_p5[refile_pos_pipe[5]];
      refile_taken_p6.deficit <= refile_deficit_p5[WORK_DEFICIT_W-1:DEFICIT_W] != '0 ? '1 :
          refile_deficit_p5[DEFICIT_W-1:0];
      refile_taken_p6.due <= refile_base_pipe[5];
      refile_taken_p6.lag <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      valid_p5   <= 1'b0;
    end else begin
      valid_pipe <= {valid_pipe[3:2], valid_p1};
      valid_p5   <= valid_pipe[4];
    end
  end

  // Rows written back while an operation of the same group is on its way
  // replace the row it read.
  assign written_pipe[1] = valid_p6 && (op_p6.group == op_p1.group);
  assign written_pipe[2] = valid_p6 && (op_p6.group == op_pipe[2].group);
  assign written_pipe[3] = valid_p6 && (op_p6.group == op_pipe[3].group);
  assign written_pipe[4] = valid_p6 && (op_p6.group == op_pipe[4].group);
  assign written_pipe[5] = valid_p6 && (op_p6.group == op_p5.group);

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      op_pipe[2] <= op_p1;
      op_pipe[2].misnamed <= plan_misnamed_p1;
      op_pipe[2].answered <= op_p1.answered || plan_answer_p1;
      op_pipe[2].followable <= plan_answer_p1 && ((plan_head_p1 == HEAD_STAY)
          || ((plan_head_p1 == HEAD_CREDIT)
          && (state_view_p1.ring[op_p1.next.tier].round[WHEEL_INDEX_W-1:0] != '1)));
      after_round_pipe[2] <= state_view_p1.ring[op_p1.next.tier].round + 1'b1;
      sends_pipe[2] <= plan_file_sends_p1;
      state_pipe[2] <= written_pipe[1] ? state_final_p6 : state_p1;
      walk_pipe[2] <= plan_walk_p1;
      file_pipe[2] <= plan_file_p1;
      wait_pipe[2] <= wait_p1;
      moves_pipe[2] <= op_p1.rekey && rekey_moves_p1;
      output_pipe[2] <= plan_output_p1;
      head_action_pipe[2] <= plan_head_p1;
      entry_new_pipe[2] <= plan_entry_p1;
      remainder_pipe[2] <= remainder_p1;
      link_next_pipe[2] <= block_next_p1;
      block_addr_pipe[2] <= block_addr_p1;
      bank_entry_p2 <= block_entry_p1;
    end
    if (valid_pipe[2]) begin
      after_round_pipe[3] <= after_round_pipe[2];
      after_deficit_pipe[3] <= (head_action_pipe[2] == HEAD_STAY) ? remainder_pipe[2] :
          remainder_pipe[2] + WORK_DEFICIT_W'(op_pipe[2].quantum);
    end
    if (valid_pipe[3]) begin
      after_round_pipe[4]   <= after_round_pipe[3];
      after_deficit_pipe[4] <= after_deficit_pipe[3];
    end
    if (valid_pipe[4]) begin
      after_round_pipe[5]   <= after_round_pipe[4];
      after_deficit_pipe[5] <= after_deficit_pipe[4];
    end
    if (valid_p5) begin
      after_round_pipe[6]   <= after_round_pipe[5];
      after_deficit_pipe[6] <= after_deficit_pipe[5];
    end
    for (int stage = 3; stage <= 4; stage++) begin
      if (valid_pipe[stage-1]) begin
        op_pipe[stage]          <= op_pipe[stage-1];
        state_pipe[stage]       <= written_pipe[stage-1] ? state_final_p6 : state_pipe[stage-1];
        walk_pipe[stage]        <= walk_pipe[stage-1];
        file_pipe[stage]        <= file_pipe[stage-1];
        wait_pipe[stage]        <= wait_pipe[stage-1];
        moves_pipe[stage]       <= moves_pipe[stage-1];
        sends_pipe[stage]       <= sends_pipe[stage-1];
        output_pipe[stage]      <= output_pipe[stage-1];
        head_action_pipe[stage] <= head_action_pipe[stage-1];
        entry_new_pipe[stage]   <= entry_new_pipe[stage-1];
        remainder_pipe[stage]   <= remainder_pipe[stage-1];
        link_next_pipe[stage]   <= link_next_pipe[stage-1];
        block_addr_pipe[stage]  <= block_addr_pipe[stage-1];
      end
    end

    // A filed entry takes its subscriber's generation, and a re-key a free
    // one. A refiled entry keeps its own.
    if (valid_pipe[2] && !op_pipe[2].refile) begin
      entry_new_pipe[3].generation <= moves_pipe[2] ? generation_new_p2 :
          sub_generation_q[SUB_INDEX_W'(entry_new_pipe[2].sub)];
    end
    if (valid_pipe[2]) begin
      stale_pipe[3] <= stale_p2;
      keep_pipe[3]  <= keep_p2;
      for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
        sub_pipe[3][pos] <= bank_entry_p2[pos].sub;
      end
    end
    if (valid_pipe[3]) begin
      stale_pipe[4] <= stale_pipe[3];
      keep_pipe[4]  <= keep_pipe[3];
      sub_pipe[4]   <= sub_pipe[3];
    end
    if (valid_pipe[4]) begin
      stale_pipe[5] <= stale_pipe[4];
      keep_pipe[5]  <= keep_pipe[4];
      revive_p5     <= |revive_mask_p4;
      revive_pos_p5 <= revive_pos_p4;
    end
    if (valid_pipe[4]) begin
      op_p5          <= op_pipe[4];
      state_p5       <= written_pipe[4] ? state_final_p6 : state_pipe[4];
      walk_p5        <= walk_pipe[4];
      file_p5        <= file_pipe[4];
      wait_pipe[5]   <= wait_pipe[4];
      moves_pipe[5]  <= moves_pipe[4];
      file_sends_p5  <= sends_pipe[4];
      output_p5      <= output_pipe[4];
      head_action_p5 <= head_action_pipe[4];
      entry_new_p5   <= entry_new_pipe[4];
      remainder_p5   <= remainder_pipe[4];
      link_next_p5   <= link_next_pipe[4];
      block_addr_p5  <= block_addr_pipe[4];
    end
  end

  // ---------------------------------------------------------------------------
  // Block RAMs
  // ---------------------------------------------------------------------------
  // Bank k holds entry position k of every block, so a block is one access.

  for (genvar bank = 0; bank < BLOCK_ENTRIES; bank++) begin : g_bank
    vhq_ram_1r1w #(
        .DEPTH (BLOCKS),
        .WIDTH (ENTRY_W),
        .MIRROR(0),
        .SCRUB (1)
    ) u_bank (
        .clk             (clk),
        .rst_n           (rst_n),
        .rd_en           (block_rd_en || ind_read || audit_block_read),
        .rd_addr         (BLOCK_ADDR_W'(block_port_addr)),
        .rd_data         (bank_rd_data[bank]),
        .rd_corrected    (bank_rd_corrected[bank]),
        .rd_uncorrectable(bank_rd_uncorrectable[bank]),
        .wr_en           (bank_wr_en[bank] || flush_push),
        .wr_addr         (BLOCK_ADDR_W'(flush_push ? flush_push_block : bank_wr_block[bank])),
        .wr_data         (flush_push ? '0 : bank_wr_data_p6[bank]),
        .init_done       (bank_init_done[bank]),
        .scrub_report    (dwrr_integ_scrub[bank])
    );
  end

  vhq_ram_1r1w #(
      .DEPTH (BLOCKS),
      .WIDTH (BLOCK_W),
      .MIRROR(0),
      .SCRUB (1)
  ) u_link (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (block_rd_en || ind_read || audit_block_read),
      .rd_addr         (BLOCK_ADDR_W'(block_port_addr)),
      .rd_data         (link_rd_data),
      .rd_corrected    (link_rd_corrected),
      .rd_uncorrectable(link_rd_uncorrectable),
      .wr_en           (link_wr_en || flush_push),
      .wr_addr         (BLOCK_ADDR_W'(flush_push ? flush_push_block : push_block_p6)),
      .wr_data         (flush_push ? '0 : free_pop_block),
      .init_done       (link_init_done),
      .scrub_report    (dwrr_integ_scrub[RAM_ID_LINK])
  );

  vhq_ram_1r1w #(
      .DEPTH (BLOCKS),
      .WIDTH (OWNER_W),
      .MIRROR(0),
      .SCRUB (1)
  ) u_owner (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(owner_rd_en || cross_read || flush_owner_rd_en || audit_block_read),
      .rd_addr         (BLOCK_ADDR_W'(ind_read ? ind_block_q :
                                      cross_read ? walk_block_p6 :
                                      audit_block_read ? integ_dwrr_audit_block :
                                      flush_owner_block)),
      .rd_data(owner_rd_data),
      .rd_corrected(owner_rd_corrected),
      .rd_uncorrectable(owner_rd_uncorrectable),
      .wr_en(free_pop),
      .wr_addr(BLOCK_ADDR_W'(free_pop_block)),
      .wr_data(owner_wr_data),
      .init_done(owner_init_done),
      .scrub_report(dwrr_integ_scrub[RAM_ID_OWNER])
  );

  vhq_dwrr_free #(
      .BLOCKS    (BLOCKS),
      .FIRST_FREE(0)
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
      .free_rd_row          (free_rd_row),
      .free_scrub           (dwrr_integ_scrub[RAM_ID_FREE])
  );

  always_comb begin
    if (ind_read) begin
      block_port_addr = ind_block_q;
    end else if (audit_block_read) begin
      block_port_addr = integ_dwrr_audit_block;
    end else begin
      block_port_addr = block_rd_block;
    end
  end

  always_ff @(posedge clk) begin
    block_rd_block_q <= block_port_addr;
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 4: credits
  // ---------------------------------------------------------------------------

  vhq_dwrr_credit u_credit (
      .clk         (clk),
      .valid_p2    (valid_pipe[2]),
      .entry_p2    (credit_entry_p2),
      .entry_new_p2(entry_new_pipe[2]),
      .valid_p3    (valid_pipe[3]),
      .valid_p4    (valid_pipe[4]),
      .base_new_p4 (entry_new_pipe[4].due),
      .entry_p5    (entry_p5),
      .can_send_p5 (can_send_p5),
      .deficit_p5  (deficit_p5),
      .lag_new_p5  (lag_new_p5),
      .due_new_p5  (due_new_p5)
  );

  // ---------------------------------------------------------------------------
  // Stage 4: walk target
  // ---------------------------------------------------------------------------

  vhq_dwrr_target u_target (
      .rings     (state_pipe[4].ring),
      .file      (file_pipe[4]),
      .file_ring (op_pipe[4].next.tier),
      .walk_ring (target_ring_p4),
      .mode      (target_mode_p4),
      .source    (target_source_p4),
      .round_next(target_round_p4),
      .top       (target_top_p4),
      .pass_stack(pass_stack_p4),
      .pass_empty(pass_empty_p4)
  );

  // a refile step takes the slot its controller names
  always_comb begin
    walk_ring_p4   = target_ring_p4;
    walk_mode_p4   = target_mode_p4;
    walk_source_p4 = target_source_p4;
    round_next_p4  = target_round_p4;
    walk_top_p4    = target_top_p4;
    if (op_pipe[4].refile) begin
      walk_ring_p4   = op_pipe[4].refile_ring;
      walk_mode_p4   = op_pipe[4].refile_pop ? WALK_REFILE : WALK_NONE;
      walk_source_p4 = op_pipe[4].refile_stack;
      round_next_p4  = state_pipe[4].ring[op_pipe[4].refile_ring].round;
      walk_top_p4    = state_pipe[4].ring[op_pipe[4].refile_ring].lists[op_pipe[4].refile_stack];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[4]) begin
      walk_ring_p5   <= walk_ring_p4;
      walk_mode_p5   <= walk_mode_p4;
      walk_source_p5 <= walk_source_p4;
      round_next_p5  <= round_next_p4;
      walk_top_p5    <= walk_top_p4;
      pass_stack_p5  <= pass_stack_p4;
      pass_empty_p5  <= pass_empty_p4;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: wheel update
  // ---------------------------------------------------------------------------

  assign state_fwd_p5 = written_pipe[5] ? state_final_p6 : state_p5;

  vhq_dwrr_wheel u_wheel (
      .op          (op_p5),
      .state       (state_fwd_p5),
      .head_action (head_action_p5),
      .remainder   (remainder_p5),
      .file        (file_p5 && !wait_pipe[5]),
      .file_ring   (op_p5.next.tier),
      .file_entry  (entry_new_p5),
      .file_due    (due_new_p5),
      .file_lag    (lag_new_p5),
      .file_sends  (file_sends_p5),
      .walk        (walk_p5),
      .walk_ring   (walk_ring_p5),
      .mode        (walk_mode_p5),
      .source      (walk_source_p5),
      .round_next  (round_next_p5),
      .top         (walk_top_p5),
      .pass_stack  (pass_stack_p5),
      .pass_empty  (pass_empty_p5),
      .block       (block_addr_p5),
      .link_next   (link_next_p5),
      .entry       (entry_p5),
      .can_send    (can_send_p5),
      .stale       (stale_pipe[5]),
      .kept        (keep_pipe[5]),
      .revive      (revive_p5),
      .revive_pos  (revive_pos_p5),
      .revive_entry(revive_entry_p5),
      .deficit     (deficit_p5),
      .state_next  (state_next_p5),
      .recirc      (recirc_next_p5),
      .push_valid  (push_valid_p5),
      .push_ring   (push_ring_p5),
      .push_stack  (push_stack_p5),
      .push_new    (push_new_p5),
      .push_empty  (push_empty_p5),
      .push_block  (push_block_p5),
      .head_new    (head_new_p5),
      .bank_wr_en  (bank_wr_en_p5),
      .bank_wr_new (bank_wr_new_p5),
      .bank_wr_data(bank_wr_data_p5),
      .pop_mask    (pop_mask_p5),
      .drop_mask   (drop_mask_p5),
      .pop_free    (pop_free_p5),
      .revived     (revived_p5)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p6 <= 1'b0;
    end else begin
      valid_p6 <= valid_p5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p5) begin
      op_p6                      <= op_p5;
      state_next_p6              <= state_next_p5;
      recirc_p6                  <= recirc_next_p5;
      output_p6                  <= output_p5 && !recirc_next_p5 && !op_p5.answered;
      push_valid_p6              <= push_valid_p5;
      push_ring_p6               <= push_ring_p5;
      push_stack_p6              <= push_stack_p5;
      push_new_p6                <= push_new_p5;
      push_block_p6              <= push_block_p5;
      push_empty_p6              <= push_empty_p5;
      head_new_p6                <= head_new_p5;
      head_action_p6             <= head_action_p5;
      bank_wr_en_p6              <= bank_wr_en_p5;
      bank_wr_new_p6             <= bank_wr_new_p5;
      bank_wr_data_p6            <= bank_wr_data_p5;
      pop_mask_p6                <= pop_mask_p5;
      pop_free_p6                <= pop_free_p5;
      pop_block_p6               <= block_addr_p5;
      drop_mask_p6               <= drop_mask_p5;
      file_p6                    <= file_p5 && !op_p5.refile && !wait_pipe[5];
      wait_p6                    <= wait_pipe[5];
      moves_p6                   <= moves_pipe[5];
      revived_p6                 <= revived_p5;
      revive_sub_p6              <= entry_p5[revive_pos_p5].sub;
      revive_generation_p6       <= entry_p5[revive_pos_p5].generation;
      waiting_wr_data_p6.cls     <= entry_new_p5.cls;
      waiting_wr_data_p6.length  <= entry_new_p5.length;
      waiting_wr_data_p6.deficit <= entry_new_p5.deficit;
      file_sub_p6                <= entry_new_p5.sub;
      file_generation_p6         <= entry_new_p5.generation;
      file_ring_p6               <= op_p5.next.tier;
      remainder_p6               <= remainder_p5;
      for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
        drop_sub_p6[pos] <= entry_p5[pos].sub;
        drop_generation_p6[pos] <= entry_p5[pos].generation;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: write back
  // ---------------------------------------------------------------------------

  for (genvar bank = 0; bank < BLOCK_ENTRIES; bank++) begin : g_write
    assign bank_wr_en[bank] = valid_p6 && bank_wr_en_p6[bank];
    assign bank_wr_block[bank] = bank_wr_new_p6[bank] ? free_pop_block : push_block_p6;
  end

  assign free_pop = valid_p6 && push_valid_p6 && push_new_p6;
  assign link_wr_en = free_pop && !push_empty_p6;
  assign owner_wr_data = {op_p6.group, push_ring_p6};
  assign engine_push = valid_p6 && pop_free_p6;
  assign free_push = engine_push || flush_push;
  assign free_push_block = engine_push ? pop_block_p6 : flush_push_block;

  always_comb begin
    state_final_p6 = state_next_p6;
    if (push_valid_p6 && push_new_p6) begin
      state_final_p6.ring[push_ring_p6].lists[push_stack_p6].tail_block = free_pop_block;
      if (push_empty_p6 || head_new_p6) begin
        state_final_p6.ring[push_ring_p6].lists[push_stack_p6].head_block = free_pop_block;
      end
    end
  end

  // Head block of the slot that the group's next walk reads: the slot being
  // cascaded, the first occupied fine slot from the current round, or the
  // next occupied coarse slot. The committed ring goes first.
  assign walk_ring_p6 = (state_final_p6.ring[TIER_COMMITTED].count != '0) ?
      state_final_p6.ring[TIER_COMMITTED] : state_final_p6.ring[TIER_EXCESS];
  assign walk_period_p6 = walk_ring_p6.round[WHEEL_INDEX_W+:WHEEL_INDEX_W];
  assign walk_fine_p6 = first_from(
      walk_ring_p6.map[WHEEL_SLOTS-1:0], walk_ring_p6.round[WHEEL_INDEX_W-1:0], 1'b0
  );
  assign walk_coarse_p6 = first_from(
      walk_ring_p6.map[STACKS-1:WHEEL_SLOTS], walk_period_p6 + 1'b1, 1'b1
  );

  always_comb begin
    if (walk_ring_p6.cascading) begin
      walk_block_p6 = walk_ring_p6.lists[{1'b1, walk_period_p6}].head_block;
    end else if (walk_fine_p6[WHEEL_INDEX_W]) begin
      walk_block_p6 = walk_ring_p6.lists[{
        1'b0, walk_ring_p6.round[WHEEL_INDEX_W-1:0]+walk_fine_p6[WHEEL_INDEX_W-1:0]
      }].head_block;
    end else begin
      walk_block_p6 = walk_ring_p6.lists[{
        1'b1, walk_period_p6+1'b1+walk_coarse_p6[WHEEL_INDEX_W-1:0]
      }].head_block;
    end
  end
  assign op_done = valid_p6 && !recirc_p6;

  assign dwrr_integ_walk_valid = valid_p6 && (walk_ring_p6.count != '0);
  assign dwrr_integ_walk_group = op_p6.group;
  assign dwrr_integ_walk_block = walk_block_p6;

  // Crossing check
  // A walk block that an operation moves to is read from the owner RAM in
  // stage 6, so a link broken into a block of another group or ring is found
  // before the group's next operation takes an entry from it. A block handed
  // out in the same write-back is skipped, because its owner is being
  // written. The check takes the owner port ahead of the flush, the
  // indirect read and the background walk.
  assign cross_read = dwrr_integ_walk_valid &&
      (walk_block_p6 != walk_block_q[GROUP_INDEX_W'(op_p6.group)]) &&
      !(free_pop && (free_pop_block == walk_block_p6));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_read_q  <= 1'b0;
      cross_owner_q <= '0;
    end else begin
      cross_read_q <= cross_read;
      if (cross_read) begin
        cross_owner_q <= {
          op_p6.group,
          (state_final_p6.ring[TIER_COMMITTED].count != '0) ? TIER_COMMITTED : TIER_EXCESS
        };
      end
    end
  end

  // answered a cycle after the walk block it checks
  assign dwrr_integ_walk_foreign = cross_read_q && !owner_rd_uncorrectable &&
      (owner_rd_data != cross_owner_q);
  assign owner_port_busy = ind_read || cross_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_block_q <= '0;
    end else if (valid_p6) begin
      walk_block_q[GROUP_INDEX_W'(op_p6.group)] <= walk_block_p6;
    end else if (flush_group_clear) begin
      walk_block_q[flush_group_index] <= '0;
    end
  end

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
      .outq_answer_push    (answer_push_p2),
      .outq_answer_head    (answer_head_p2),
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
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csr_dwrr_ind_valid     (csr_dwrr_ind_valid),
      .csr_dwrr_ind           (csr_dwrr_ind),
      .dwrr_csr_ind_valid     (dwrr_csr_ind_valid),
      .dwrr_csr_ind           (dwrr_csr_ind),
      .block_rd_en            (block_rd_en || cross_read),
      .ind_pending_q          (ind_pending_q),
      .ind_read               (ind_read),
      .ind_block_q            (ind_block_q),
      .bank_rd_data           (bank_rd_data),
      .link_rd_data           (link_rd_data),
      .owner_rd_data          (owner_rd_data),
      .block_rd_block_q       (block_rd_block_q),
      .bank_rd_corrected      (bank_rd_corrected),
      .bank_rd_uncorrectable  (bank_rd_uncorrectable),
      .link_rd_corrected      (link_rd_corrected),
      .link_rd_uncorrectable  (link_rd_uncorrectable),
      .owner_rd_corrected     (owner_rd_corrected && !flush_owner_read_q && !cross_read_q),
      .owner_rd_uncorrectable (owner_rd_uncorrectable && !flush_owner_read_q && !cross_read_q),
      .free_rd_corrected      (free_rd_corrected),
      .free_rd_uncorrectable  (free_rd_uncorrectable),
      .free_rd_row            (free_rd_row),
      .group_rd_corrected     (group_rd_corrected),
      .group_rd_uncorrectable (group_rd_uncorrectable),
      .group_rd_row           (BLOCK_W'(group_rd_row_q)),
      .quanta_rd_corrected    (quanta_rd_corrected),
      .quanta_rd_uncorrectable(quanta_rd_uncorrectable),
      .quanta_rd_row          (quanta_rd_row),
      .saved_rd_corrected     (saved_rd_corrected),
      .saved_rd_uncorrectable (saved_rd_uncorrectable),
      .saved_rd_row           (SUB_W'(saved_rd_row_q)),
      .misnamed_valid         (valid_p6 && op_p6.misnamed),
      .misnamed_sub           (op_p6.named_sub),
      .dwrr_errlog_valid      (dwrr_errlog_valid),
      .dwrr_errlog_rec        (dwrr_errlog_rec)
  );

  assign owner_rd_en = ind_read;

  // ---------------------------------------------------------------------------
  // Shaping
  // ---------------------------------------------------------------------------
  // A subscriber marked shaped leaves the wheels, and its deficit waits in the
  // saved RAM until its activation. A re-key files a subscriber held in the
  // excess ring on the committed ring at once and leaves its old entry
  // behind as stale: the subscriber takes a free generation, and the walk
  // drops the entry when it meets it and frees its generation. A subscriber
  // that is to be filed in the excess ring while its stale entry is still
  // there waits off the wheels instead, with its head in the waiting RAM,
  // and the walk revives the stale entry with that head. Its next re-key
  // files it on the committed ring. So every subscriber has at most one
  // stale entry, however many re-keys arrive.

  assign issue_sub = issue_park ? SUB_INDEX_W'(park_pick_op.next.sub) :
      SUB_INDEX_W'(csel_dwrr_head.head.sub);
  assign saved_rd_en = issue_park || issue_event;

  vhq_ram_1r1w #(
      .DEPTH (NUM_SUBS),
      .WIDTH (SAVED_W),
      .MIRROR(0)
  ) u_saved (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (saved_rd_en),
      .rd_addr         (issue_sub),
      .rd_data         (saved_rd_data),
      .rd_corrected    (saved_rd_corrected),
      .rd_uncorrectable(saved_rd_uncorrectable),
      .wr_en           (saved_wr_en),
      .wr_addr         (SUB_INDEX_W'(op_p6.next.sub)),
      .wr_data         (saved_wr_data),
      .init_done       (saved_init_done),
      .scrub_report    (saved_scrub)
  );

  always_ff @(posedge clk) begin
    if (saved_rd_en) begin
      saved_rd_row_q <= issue_sub;
    end
  end

  // An uncorrectable row is taken as no saved deficit.
  assign saved_p1 = saved_rd_uncorrectable ? '0 : saved_deficit_t'(saved_rd_data);
  always_comb begin
    generation_free_p1 = ~sub_stale_q[SUB_INDEX_W'(op_p1.next.sub)];
    generation_free_p1[sub_generation_q[SUB_INDEX_W'(op_p1.next.sub)]] = 1'b0;
  end
  assign rekey_moves_p1 = sub_excess_q[SUB_INDEX_W'(op_p1.next.sub)] && (|generation_free_p1);
  assign rekey_files_p1 = rekey_moves_p1 || sub_waiting_q[SUB_INDEX_W'(op_p1.next.sub)];

  // A filing in the excess ring waits while the subscriber's stale entry is
  // there to be revived.
  assign wait_p1 = plan_file_p1 && !op_p1.refile && !op_p1.rekey && (op_p1.kind != OP_WALK)
      && (op_p1.next.tier == TIER_EXCESS)
      && (|sub_stale_q[SUB_INDEX_W'(plan_entry_p1.sub)])
      && (state_view_p1.ring[TIER_EXCESS].count != '0);

  // The re-keyed entry takes the lowest free generation. The group is held
  // from the re-key's issue to its write-back, so the marks of the subscriber
  // can only gain free generations meanwhile.
  always_ff @(posedge clk) begin
    if (valid_p1) begin
      generation_free_p2 <= generation_free_p1;
    end
  end

  always_comb begin
    generation_new_p2 = '0;
    for (int generation = GENERATIONS - 1; generation >= 0; generation--) begin
      if (generation_free_p2[generation]) begin
        generation_new_p2 = GENERATION_W'(generation);
      end
    end
  end

  // A shaped service saves the remainder, and an activation takes it back.
  always_comb begin
    saved_wr_en   = 1'b0;
    saved_wr_data = '0;
    if (valid_p6 && (op_p6.kind == OP_SERVED) && op_p6.shaped && op_p6.next.valid
        && !op_p6.misnamed) begin
      saved_wr_en = 1'b1;
      saved_wr_data.valid = 1'b1;
      saved_wr_data.deficit = (remainder_p6[WORK_DEFICIT_W-1:DEFICIT_W] != '0) ? '1 :
          remainder_p6[DEFICIT_W-1:0];
    end else if (valid_p6 && (op_p6.kind == OP_ACTIVATE) && !op_p6.shaped) begin
      saved_wr_en = 1'b1;
    end
  end

  // A stale entry is kept for its subscriber while the subscriber waits for
  // it, or starts to wait in this operation.
  always_comb begin
    for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
      keep_p2[pos] = stale_p2[pos] && (sub_waiting_q[SUB_INDEX_W'(bank_entry_p2[pos].sub)]
          || (wait_pipe[2] && (bank_entry_p2[pos].sub == entry_new_pipe[2].sub)));
    end
  end

  // The first kept entry that the walk considers reads its waiting head
  always_comb begin
    for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
      considered_p4[pos] = (POS_W'(pos) >= walk_top_p4.head_pos)
          && ((walk_top_p4.head_block != walk_top_p4.tail_block)
          || (POS_W'(pos) <= walk_top_p4.tail_pos));
    end
    revive_mask_p4 = considered_p4 & keep_pipe[4];
    revive_pos_p4  = '0;
    for (int pos = BLOCK_ENTRIES - 1; pos >= 0; pos--) begin
      if (revive_mask_p4[pos]) begin
        revive_pos_p4 = POS_W'(pos);
      end
    end
  end

  assign waiting_rd_en = valid_pipe[4] && (|revive_mask_p4);

  vhq_ram_1r1w #(
      .DEPTH (NUM_SUBS),
      .WIDTH (WAITING_W),
      .MIRROR(0)
  ) u_waiting (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (waiting_rd_en),
      .rd_addr         (SUB_INDEX_W'(sub_pipe[4][revive_pos_p4])),
      .rd_data         (waiting_rd_data),
      .rd_corrected    (waiting_rd_corrected),
      .rd_uncorrectable(waiting_rd_uncorrectable),
      .wr_en           (valid_p6 && wait_p6),
      .wr_addr         (SUB_INDEX_W'(file_sub_p6)),
      .wr_data         (WAITING_W'(waiting_wr_data_p6)),
      .init_done       (waiting_init_done),
      .scrub_report    (waiting_scrub)
  );

  // The operation that starts the wait revives with its own entry. An
  // uncorrectable row leaves the stale entry's class and length, without a
  // deficit.
  assign revive_own_p5 = wait_pipe[5] && (entry_p5[revive_pos_p5].sub == entry_new_p5.sub);

  always_comb begin
    waiting_head_p5 = waiting_head_t'(waiting_rd_data);
    if (revive_own_p5) begin
      waiting_head_p5.cls     = entry_new_p5.cls;
      waiting_head_p5.length  = entry_new_p5.length;
      waiting_head_p5.deficit = entry_new_p5.deficit;
    end else if (waiting_rd_uncorrectable) begin
      waiting_head_p5.cls     = entry_p5[revive_pos_p5].cls;
      waiting_head_p5.length  = entry_p5[revive_pos_p5].length;
      waiting_head_p5.deficit = '0;
    end
    revive_entry_p5            = entry_p5[revive_pos_p5];
    revive_entry_p5.cls        = waiting_head_p5.cls;
    revive_entry_p5.length     = waiting_head_p5.length;
    revive_entry_p5.deficit    = waiting_head_p5.deficit;
    revive_entry_p5.generation = sub_generation_q[SUB_INDEX_W'(entry_p5[revive_pos_p5].sub)];
  end

  always_comb begin
    for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
      stale_p2[pos] = bank_entry_p2[pos].generation
          != sub_generation_q[SUB_INDEX_W'(bank_entry_p2[pos].sub)];
    end
  end

  // Marks follow the write-back. A filed subscriber is held in the ring it
  // was filed in, and the head is held in neither. A flush empties a group
  // whose subscribers are not known here, so every excess mark is cleared,
  // and a re-key then finds its subscriber committed until its next filing.
  // Waiting and stale marks are kept, because a waiting subscriber of
  // another group would be lost, and a stale entry of another group that
  // matched its subscriber's generation again would be served twice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_excess_q     <= '0;
      sub_waiting_q    <= '0;
      sub_stale_q      <= '0;
      sub_generation_q <= '0;
    end else begin
      if (flush_group_clear) begin
        sub_excess_q <= '0;
      end
      if (valid_p6) begin
        for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
          if (drop_mask_p6[pos]) begin
            sub_stale_q[SUB_INDEX_W'(drop_sub_p6[pos])][drop_generation_p6[pos]] <= 1'b0;
          end
        end
        if (file_p6 && moves_p6) begin
          sub_stale_q[SUB_INDEX_W'(file_sub_p6)][sub_generation_q[SUB_INDEX_W'(file_sub_p6)]] <=
              1'b1;
          sub_generation_q[SUB_INDEX_W'(file_sub_p6)] <= file_generation_p6;
        end
        if (wait_p6) begin
          sub_waiting_q[SUB_INDEX_W'(file_sub_p6)] <= 1'b1;
        end
        if (file_p6) begin
          sub_excess_q[SUB_INDEX_W'(file_sub_p6)]  <= (file_ring_p6 == TIER_EXCESS);
          sub_waiting_q[SUB_INDEX_W'(file_sub_p6)] <= 1'b0;
        end
        if (revived_p6) begin
          sub_stale_q[SUB_INDEX_W'(revive_sub_p6)][revive_generation_p6] <= 1'b0;
          sub_excess_q[SUB_INDEX_W'(revive_sub_p6)] <= 1'b1;
          sub_waiting_q[SUB_INDEX_W'(revive_sub_p6)] <= 1'b0;
        end
        if (state_next_p6.head_valid) begin
          sub_excess_q[SUB_INDEX_W'(state_next_p6.head_sub)]  <= 1'b0;
          sub_waiting_q[SUB_INDEX_W'(state_next_p6.head_sub)] <= 1'b0;
        end
      end
    end
  end

  // Every re-key is applied: it moves or files its subscriber, sets the tier
  // of the head, or finds the subscriber committed already.
  assign rekey_applied_p6 = valid_p6 && op_p6.rekey && !op_p6.refile;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rekeys_q <= '0;
    end else if (rekey_applied_p6 && (rekeys_q != '1)) begin
      rekeys_q <= rekeys_q + 1'b1;
    end
  end

  assign dwrr_csr_rekeys = rekeys_q;

  // ---------------------------------------------------------------------------
  // Rebuild flush
  // ---------------------------------------------------------------------------

  vhq_dwrr_flush #(
      .NUM_GROUPS(NUM_GROUPS),
      .BLOCKS    (BLOCKS),
      .PARK_SLOTS(PARK_SLOTS)
  ) u_flush (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .integ_dwrr_flush_valid(integ_dwrr_flush_valid),
      .integ_dwrr_flush_group(integ_dwrr_flush_group),
      .dwrr_integ_flush_done (dwrr_integ_flush_done),
      .integ_dwrr_owner_valid(integ_dwrr_owner_valid),
      .integ_dwrr_owner_block(integ_dwrr_owner_block),
      .dwrr_integ_owner_valid(dwrr_integ_owner_valid),
      .dwrr_integ_owner      (dwrr_integ_owner),
      .dwrr_integ_owner_lost (dwrr_integ_owner_lost),
      .group_busy            (group_busy_q),
      .park_valid            (park_valid),
      .flush_hold            (flush_hold),
      .group_write_busy      (valid_p6),
      .flush_group_clear     (flush_group_clear),
      .flush_group_index     (flush_group_index),
      .owner_port_busy       (owner_port_busy),
      .flush_owner_rd_en     (flush_owner_rd_en),
      .flush_owner_block     (flush_owner_block),
      .owner_rd_data         (owner_rd_data),
      .owner_rd_uncorrectable(owner_rd_uncorrectable),
      .free_pop              (free_pop),
      .free_pop_block        (free_pop_block),
      .free_push_engine      (engine_push),
      .free_push_engine_block(pop_block_p6),
      .flush_push            (flush_push),
      .flush_push_block      (flush_push_block),
      .flush_block_used      (dwrr_integ_block_used)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_owner_read_q <= 1'b0;
    end else begin
      flush_owner_read_q <= flush_owner_rd_en && !owner_port_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------
  // The free list is sized so that it never runs dry. The checker watches
  // free_pop_valid and the parking slots.

  assign unused_fields = ^{csel_dwrr_head.stamps, csel_dwrr_head.recip_weight, csel_dwrr_head.decide.port,
                           csel_dwrr_head.decide.sub, csel_dwrr_head.decide.cls,
                           csel_dwrr_head.decide.tier, free_pop_valid, park_valid,
                           pop_mask_p6, push_stack_p6, walk_ring_p6, walk_coarse_p6,
                           op_p6, refile_source_p2, refile_ring_p1,
                           saved_scrub, older_next_p1.valid, older_next_p1.sub,
                           waiting_scrub, waiting_rd_corrected, audit_state};

endmodule
