// =============================================================================
// vhq_dwrr_chk.sv
// Assertions for the DWRR engine
// =============================================================================

module vhq_dwrr_chk
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
#(
    parameter int unsigned NUM_SUBS   = 2048,
    parameter int unsigned NUM_GROUPS = 256
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          init_done_q,
    input logic                                          csel_dwrr_head_valid,
    input logic                                          csel_dwrr_head_ready,
    input sub_head_t                                     csel_dwrr_head,
    input logic                                          dwrr_port_head_valid,
    input logic                                          dwrr_port_head_ready,
    input group_head_t                                   dwrr_port_head,
    input logic                                          valid_p6,
    input logic                                          recirc_p6,
    input dwrr_op_t                                      op_p6,
    input group_state_t                                  state_final_p6,
    input logic                                          push_valid_p6,
    input tier_e                                         push_ring_p6,
    input logic         [BLOCK_ENTRIES-1:0]              pop_mask_p6,
    input logic         [      BLOCK_W-1:0]              pop_block_p6,
    input logic         [BLOCK_ENTRIES-1:0]              bank_wr_en,
    input logic         [BLOCK_ENTRIES-1:0][BLOCK_W-1:0] bank_wr_block,
    input ring_entry_t  [BLOCK_ENTRIES-1:0]              bank_wr_data_p6,
    input logic                                          free_pop,
    input logic                                          free_pop_valid,
    input logic         [      BLOCK_W-1:0]              free_pop_block,
    input logic                                          free_push,
    input logic         [      BLOCK_W-1:0]              free_push_block,
    input logic         [              3:0]              park_valid,
    input logic                                          park_event,
    input logic         [              3:0]              outq_count,
    input logic         [   NUM_GROUPS-1:0]              refile_hold,
    input logic         [      BLOCK_W-1:0]              block_addr_p5,
    input walk_mode_e                                    walk_mode_p5,
    input slot_list_t                                    walk_top_p5,
    input logic                                          valid_p5,
    input logic                                          answer_push_p2,
    input group_head_t                                   answer_head_p2,
    input logic         [     NUM_SUBS-1:0]              sub_waiting_q
);

  localparam int unsigned BLOCKS = NUM_SUBS + BLOCK_SPARE;
  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam logic [OWNER_W:0] OWNER_FREE = {1'b1, {OWNER_W{1'b0}}};

  // ---------------------------------------------------------------------------
  // Stream handshakes
  // ---------------------------------------------------------------------------

  a_head_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    csel_dwrr_head_valid && !csel_dwrr_head_ready
    |=> csel_dwrr_head_valid && $stable(
      csel_dwrr_head
  ));

  a_head_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dwrr_port_head_valid && !dwrr_port_head_ready
    |=> dwrr_port_head_valid && $stable(
      dwrr_port_head
  ));

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) csel_dwrr_head_ready |-> init_done_q);

  a_no_output_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_q |-> !dwrr_port_head_valid);

  // ---------------------------------------------------------------------------
  // Parked events and output queue
  // ---------------------------------------------------------------------------

  a_park_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!park_valid[3] || park_valid[2]) && (!park_valid[2] || park_valid[1])
    && (!park_valid[1] || park_valid[0]));

  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_event |-> !park_valid[3]);

  a_outq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outq_count <= 4'd8);

  // ---------------------------------------------------------------------------
  // One GROUP_EV_SERVED per SUB_EV_SERVED
  // ---------------------------------------------------------------------------

  logic [   NUM_GROUPS-1:0] served_open_q;
  logic                     served_in;
  logic                     served_out;
  logic [GROUP_INDEX_W-1:0] served_in_group;
  logic [GROUP_INDEX_W-1:0] served_out_group;

  assign served_in = csel_dwrr_head_valid && csel_dwrr_head_ready
      && (csel_dwrr_head.kind == SUB_EV_SERVED);
  assign served_out = dwrr_port_head_valid && dwrr_port_head_ready
      && (dwrr_port_head.kind == GROUP_EV_SERVED);
  assign served_in_group = GROUP_INDEX_W'(csel_dwrr_head.decide.group);
  assign served_out_group = GROUP_INDEX_W'(dwrr_port_head.group);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_open_q <= '0;
    end else begin
      if (served_out) begin
        served_open_q[served_out_group] <= 1'b0;
      end
      // a dropped record closes its service
      if (valid_p6 && op_p6.misnamed && (op_p6.kind == OP_SERVED)) begin
        served_open_q[GROUP_INDEX_W'(op_p6.group)] <= 1'b0;
      end
      if (served_in) begin
        served_open_q[served_in_group] <= 1'b1;
      end
    end
  end

  a_served_once_in :
  assert property (@(posedge clk) disable iff (!rst_n)
    served_in |-> !served_open_q[served_in_group]);

  a_served_once_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    served_out |-> served_open_q[served_out_group]);

  // ---------------------------------------------------------------------------
  // Records answered in stage 1
  // ---------------------------------------------------------------------------
  // The walk behind an answered record must end on the head it named. Two
  // answered operations of one group can be in flight when the second
  // follows the first, so the answers wait in a queue of two per group.

  logic  [   NUM_GROUPS-1:0][1:0] answer_count_q;
  head_t [   NUM_GROUPS-1:0][1:0] answer_head_q;
  logic                           answer_done;
  head_t                          written_head;
  logic  [GROUP_INDEX_W-1:0]      done_answer_group;
  logic  [GROUP_INDEX_W-1:0]      push_answer_group;

  assign answer_done = valid_p6 && !recirc_p6 && op_p6.answered;
  assign done_answer_group = GROUP_INDEX_W'(op_p6.group);
  assign push_answer_group = GROUP_INDEX_W'(answer_head_p2.group);

  always_comb begin
    written_head = '0;
    if (state_final_p6.head_valid) begin
      written_head.valid  = 1'b1;
      written_head.sub    = state_final_p6.head_sub;
      written_head.cls    = state_final_p6.head_cls;
      written_head.length = state_final_p6.head_length;
      written_head.tier   = state_final_p6.head_tier;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_count_q <= '0;
      answer_head_q  <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        automatic logic pop = answer_done && (done_answer_group == GROUP_INDEX_W'(group));
        automatic logic push = answer_push_p2 && (push_answer_group == GROUP_INDEX_W'(group));
        automatic logic [1:0] count = answer_count_q[group];
        automatic head_t [1:0] heads = answer_head_q[group];
        if (pop) begin
          heads[0] = heads[1];
          count = count - 1'b1;
        end
        if (push) begin
          heads[count[0]] = answer_head_p2.head;
          count = count + 1'b1;
        end
        answer_count_q[group] <= count;
        answer_head_q[group]  <= heads;
      end
    end
  end

  a_answer_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    answer_done |-> (answer_count_q[done_answer_group] != '0)
        && (written_head == answer_head_q[done_answer_group][0]));

  a_answer_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_p6 && !op_p6.answered |-> (answer_count_q[done_answer_group] == '0));

  a_answer_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    answer_push_p2 |-> (answer_count_q[push_answer_group] != 2'd2)
        || (answer_done && (done_answer_group == push_answer_group)));

  // ---------------------------------------------------------------------------
  // Wheel membership and block ownership
  // ---------------------------------------------------------------------------
  // Shadow copies of the subscriber in every block position and of the owner
  // of every block follow the write-back stage. A subscriber is active from
  // its SUB_EV_ACTIVATE until an event leaves it without a head or shaped.
  // While no event of its group is in the engine, an active subscriber is
  // exactly once in its group's wheel or its group's head, and an idle one in
  // neither, except that an active subscriber may wait off the wheels for
  // its stale entry. An entry whose generation is not its subscriber's is
  // stale: a re-key leaves one behind, in the excess ring, and at most one
  // stale entry of a subscriber carries each generation.

  logic  [       BLOCKS-1:0][BLOCK_ENTRIES-1:0][       SUB_W-1:0] slot_sub_q;
  logic  [       BLOCKS-1:0][BLOCK_ENTRIES-1:0][GENERATION_W-1:0] slot_generation_q;
  logic  [     NUM_SUBS-1:0][ GENERATION_W-1:0]                   generation_q;
  logic  [     NUM_SUBS-1:0][ GENERATION_W-1:0]                   generation_next;
  logic  [     NUM_SUBS-1:0][  GENERATIONS-1:0]                   stale_q;
  logic  [     NUM_SUBS-1:0][  GENERATIONS-1:0]                   stale_next;
  tier_e [     NUM_SUBS-1:0]                                      wheel_ring_q;
  tier_e [     NUM_SUBS-1:0]                                      wheel_ring_next;
  logic  [       BLOCKS-1:0][        OWNER_W:0]                   owner_q;
  logic  [     NUM_SUBS-1:0]                                      in_wheel_q;
  logic  [     NUM_SUBS-1:0]                                      in_wheel_next;
  logic  [     NUM_SUBS-1:0][GROUP_INDEX_W-1:0]                   wheel_group_q;
  logic  [     NUM_SUBS-1:0][GROUP_INDEX_W-1:0]                   wheel_group_next;
  logic  [       BLOCKS-1:0][        OWNER_W:0]                   owner_next;
  logic  [   NUM_GROUPS-1:0]                                      head_valid_q;
  logic  [   NUM_GROUPS-1:0][        SUB_W-1:0]                   head_sub_q;
  logic  [     NUM_SUBS-1:0]                                      active_q;
  logic  [     NUM_SUBS-1:0][GROUP_INDEX_W-1:0]                   active_group_q;
  logic  [   NUM_GROUPS-1:0][              3:0]                   pending_q;
  logic  [        OWNER_W:0]                                      push_owner;
  logic  [        OWNER_W:0]                                      pop_owner;
  logic                                                           membership_error;
  logic                                                           ownership_error;
  logic                                                           presence_error;
  logic                                                           event_in;
  logic  [GROUP_INDEX_W-1:0]                                      event_group;
  logic  [GROUP_INDEX_W-1:0]                                      done_group;
  logic                                                           op_done;

  assign push_owner = {1'b0, op_p6.group, push_ring_p6};
  assign event_in = csel_dwrr_head_valid && csel_dwrr_head_ready;
  assign event_group = GROUP_INDEX_W'(csel_dwrr_head.decide.group);
  assign done_group = GROUP_INDEX_W'(op_p6.group);
  assign op_done = valid_p6 && !recirc_p6 && !op_p6.refile;

  always_comb begin
    in_wheel_next    = in_wheel_q;
    wheel_group_next = wheel_group_q;
    wheel_ring_next  = wheel_ring_q;
    generation_next  = generation_q;
    stale_next       = stale_q;
    owner_next       = owner_q;
    membership_error = 1'b0;
    ownership_error  = 1'b0;
    pop_owner        = owner_q[pop_block_p6];
    if (valid_p6) begin
      for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
        if (pop_mask_p6[pos]) begin
          automatic logic [SUB_W-1:0] sub = slot_sub_q[pop_block_p6][pos];
          automatic logic [GENERATION_W-1:0] generation = slot_generation_q[pop_block_p6][pos];
          if (generation != generation_next[sub]) begin
            if (!stale_next[sub][generation]) begin
              membership_error = 1'b1;
            end
            stale_next[sub][generation] = 1'b0;
          end else begin
            if (!in_wheel_next[sub] || (wheel_group_next[sub] != done_group)) begin
              membership_error = 1'b1;
            end
            in_wheel_next[sub] = 1'b0;
          end
        end
      end
      if (free_pop) begin
        if (!free_pop_valid || (owner_next[free_pop_block] != OWNER_FREE)) begin
          ownership_error = 1'b1;
        end
        owner_next[free_pop_block] = push_owner;
      end
      for (int bank = 0; bank < BLOCK_ENTRIES; bank++) begin
        if (bank_wr_en[bank]) begin
          automatic logic [SUB_W-1:0] sub = bank_wr_data_p6[bank].sub;
          automatic logic [GENERATION_W-1:0] generation = bank_wr_data_p6[bank].generation;
          if (op_p6.rekey && (sub == op_p6.next.sub) && (generation != generation_next[sub])) begin
            // the held excess entry turns stale and the subscriber moves on
            if (!in_wheel_next[sub] || (wheel_ring_next[sub] != TIER_EXCESS)
                || stale_next[sub][generation] || (generation == generation_next[sub])
                || (push_ring_p6 != TIER_COMMITTED)) begin
              membership_error = 1'b1;
            end
            stale_next[sub][generation_next[sub]] = 1'b1;
            generation_next[sub] = generation;
          end else if (generation != generation_next[sub]) begin
            if (stale_next[sub][generation]) begin
              membership_error = 1'b1;
            end
            stale_next[sub][generation] = 1'b1;
          end else if (in_wheel_next[sub]) begin
            membership_error = 1'b1;
          end
          if (generation == generation_next[sub]) begin
            in_wheel_next[sub]   = 1'b1;
            wheel_ring_next[sub] = push_ring_p6;
          end
          wheel_group_next[sub] = done_group;
          if (owner_next[bank_wr_block[bank]] != push_owner) begin
            ownership_error = 1'b1;
          end
        end
      end
      if (free_push) begin
        if (owner_q[free_push_block][OWNER_W:1] != {1'b0, op_p6.group}) begin
          ownership_error = 1'b1;
        end
        owner_next[free_push_block] = OWNER_FREE;
      end
      if (state_final_p6.head_valid && in_wheel_next[state_final_p6.head_sub]) begin
        membership_error = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wheel_q    <= '0;
      wheel_group_q <= '0;
      wheel_ring_q  <= '0;
      generation_q  <= '0;
      stale_q       <= '0;
      head_valid_q  <= '0;
      head_sub_q    <= '0;
      for (int block = 0; block < BLOCKS; block++) begin
        owner_q[block] <= OWNER_FREE;
      end
    end else begin
      in_wheel_q    <= in_wheel_next;
      wheel_group_q <= wheel_group_next;
      wheel_ring_q  <= wheel_ring_next;
      generation_q  <= generation_next;
      stale_q       <= stale_next;
      owner_q       <= owner_next;
      if (valid_p6) begin
        head_valid_q[done_group] <= state_final_p6.head_valid;
        head_sub_q[done_group]   <= state_final_p6.head_sub;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BLOCK_ENTRIES; bank++) begin
      if (bank_wr_en[bank]) begin
        slot_sub_q[bank_wr_block[bank]][bank]        <= bank_wr_data_p6[bank].sub;
        slot_generation_q[bank_wr_block[bank]][bank] <= bank_wr_data_p6[bank].generation;
      end
    end
  end

  // Activity and events in the engine per group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= '0;
      active_group_q <= '0;
      pending_q      <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        pending_q[group] <= pending_q[group]
            + 4'(event_in && (event_group == GROUP_INDEX_W'(group)))
            - 4'(op_done && (done_group == GROUP_INDEX_W'(group)));
      end
      if (event_in) begin
        if (csel_dwrr_head.kind == SUB_EV_ACTIVATE) begin
          if (!csel_dwrr_head.shaped) begin
            active_q[csel_dwrr_head.head.sub]       <= 1'b1;
            active_group_q[csel_dwrr_head.head.sub] <= event_group;
          end
        end else if ((csel_dwrr_head.kind != SUB_EV_REKEY)
            && (!csel_dwrr_head.head.valid || csel_dwrr_head.shaped)) begin
          active_q[csel_dwrr_head.decide.sub] <= 1'b0;
        end
      end
      // a re-key files a subscriber that waited or was shaped
      if (op_done && op_p6.rekey && (push_valid_p6 || (!head_valid_q[done_group]
          && state_final_p6.head_valid && (state_final_p6.head_sub == op_p6.next.sub)))) begin
        active_q[op_p6.next.sub]       <= 1'b1;
        active_group_q[op_p6.next.sub] <= done_group;
      end
    end
  end

  always_comb begin
    presence_error = 1'b0;
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      automatic
      logic [GROUP_INDEX_W-1:0]
      group = active_q[sub] ? active_group_q[sub] : wheel_group_q[sub];
      automatic logic as_head = head_valid_q[group] && (head_sub_q[group] == SUB_W'(sub));
      if ((pending_q[group] == '0) && !refile_hold[group]
          && (active_q[sub] != (in_wheel_q[sub] || as_head || sub_waiting_q[sub]))) begin
        presence_error = 1'b1;
      end
      if (active_q[sub] && in_wheel_q[sub] && (wheel_group_q[sub] != active_group_q[sub])) begin
        presence_error = 1'b1;
      end
    end
  end

  a_one_wheel_position :
  assert property (@(posedge clk) disable iff (!rst_n) !membership_error);

  a_active_present_once :
  assert property (@(posedge clk) disable iff (!rst_n) !presence_error);

  a_block_ownership :
  assert property (@(posedge clk) disable iff (!rst_n) !ownership_error);

  a_activate_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    event_in && (csel_dwrr_head.kind == SUB_EV_ACTIVATE) |-> !active_q[csel_dwrr_head.head.sub]);

  // A group without a head holds no entries once its events are done
  logic headless_with_entries;

  always_comb begin
    headless_with_entries = 1'b0;
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      if (in_wheel_q[sub] && (pending_q[wheel_group_q[sub]] == '0)
          && !refile_hold[wheel_group_q[sub]] && !head_valid_q[wheel_group_q[sub]]) begin
        headless_with_entries = 1'b1;
      end
    end
  end

  a_head_while_backlogged :
  assert property (@(posedge clk) disable iff (!rst_n) !headless_with_entries);

  // A refile step reads the head block of the slot it takes from
  a_refile_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_p5 && (walk_mode_p5 == WALK_REFILE) |-> block_addr_p5 == walk_top_p5.head_block);

  // ---------------------------------------------------------------------------
  // Service of a waiting subscriber
  // ---------------------------------------------------------------------------
  // Every completed pass gets a sequence number. A committed subscriber whose
  // quantum covers its head waits from the pass that files it until it is
  // made head again. Meanwhile no other subscriber of its group starts a
  // second visit, even one that left the group and joined again, and the
  // visit under way when the wait begins counts as the first. A refile of the
  // group ends every wait in it unchecked, because it may credit again. A
  // shaped head leaves the group, and a re-key that files its subscriber on
  // the committed wheel starts a wait as an activation does.

  logic [          31:0]       pass_seq_q;
  logic [NUM_GROUPS-1:0][31:0] refile_epoch_q;
  logic [  NUM_SUBS-1:0]       waiting_q;
  logic [  NUM_SUBS-1:0][31:0] wait_start_q;
  logic [  NUM_SUBS-1:0][31:0] wait_epoch_q;
  logic [  NUM_SUBS-1:0][31:0] visit_end_q;
  logic                        pass_done;
  logic                        old_head_valid;
  logic [     SUB_W-1:0]       old_head_sub;
  logic                        head_event;
  logic                        head_leaves;
  logic                        head_ends;
  logic                        new_visit;
  logic                        joiner_waits;
  logic                        covered;
  logic                        visit_error;

  assign pass_done = valid_p6 && !op_p6.refile;
  assign old_head_valid = head_valid_q[done_group];
  assign old_head_sub = head_sub_q[done_group];
  assign head_event = (op_p6.kind == OP_SERVED) || (op_p6.kind == OP_RESELECT);
  assign head_leaves = head_event && (!op_p6.next.valid || op_p6.shaped);
  assign head_ends = old_head_valid
      && (!state_final_p6.head_valid || (state_final_p6.head_sub != old_head_sub));
  assign new_visit = state_final_p6.head_valid
      && (!old_head_valid || (state_final_p6.head_sub != old_head_sub));
  assign joiner_waits = (op_p6.kind == OP_ACTIVATE) && !op_p6.shaped
      && (!op_p6.rekey || push_valid_p6)
      && !(state_final_p6.head_valid && (state_final_p6.head_sub == op_p6.next.sub));
  assign covered = (op_p6.next.tier == TIER_COMMITTED)
      && (op_p6.quantum >= QUANTUM_W'(op_p6.next.length));

  always_comb begin
    visit_error = 1'b0;
    if (pass_done && new_visit) begin
      for (int sub = 0; sub < NUM_SUBS; sub++) begin
        if (waiting_q[sub] && (SUB_W'(sub) != state_final_p6.head_sub)
            && (active_group_q[sub] == done_group)
            && (wait_epoch_q[sub] == refile_epoch_q[done_group])
            && (wait_start_q[sub] < visit_end_q[state_final_p6.head_sub])) begin
          visit_error = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_seq_q     <= 32'd1;
      refile_epoch_q <= '0;
      waiting_q      <= '0;
      wait_start_q   <= '0;
      wait_epoch_q   <= '0;
      visit_end_q    <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (refile_hold[group]) begin
          refile_epoch_q[group] <= refile_epoch_q[group] + 1'b1;
        end
      end
      if (pass_done) begin
        pass_seq_q <= pass_seq_q + 1'b1;
        if (head_ends) begin
          visit_end_q[old_head_sub] <= pass_seq_q;
          if (head_event && !head_leaves) begin
            waiting_q[old_head_sub]    <= covered;
            wait_start_q[old_head_sub] <= pass_seq_q;
            wait_epoch_q[old_head_sub] <= refile_epoch_q[done_group];
          end
        end
        if (joiner_waits) begin
          waiting_q[op_p6.next.sub]    <= covered;
          wait_start_q[op_p6.next.sub] <= pass_seq_q;
          wait_epoch_q[op_p6.next.sub] <= refile_epoch_q[done_group];
        end
        if (new_visit) begin
          waiting_q[state_final_p6.head_sub] <= 1'b0;
        end
      end
    end
  end

  a_waiting_served :
  assert property (@(posedge clk) disable iff (!rst_n) !visit_error);

  logic unused_fields;
  assign unused_fields = ^{op_p6, state_final_p6, pop_owner};

endmodule
