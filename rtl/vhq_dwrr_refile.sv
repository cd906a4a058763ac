// =============================================================================
// vhq_dwrr_refile.sv
// Wheel refile of groups whose quanta changed
// =============================================================================

module vhq_dwrr_refile
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
#(
    parameter  int unsigned NUM_SUBS      = 2048,
    parameter  int unsigned NUM_GROUPS    = 256,
    localparam int unsigned SUB_ADDR_W    = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1,
    localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    output logic                                        refile_init_done,
    // subscriber rows copied by a commit
    input  logic                                        reconf_dwrr_subcfg_valid,
    input  logic                       [     SUB_W-1:0] reconf_dwrr_subcfg_sub,
    input  sub_cfg_t                                    reconf_dwrr_subcfg,
    output logic                                        dwrr_reconf_refile_busy,
    // issue
    input  logic                       [NUM_GROUPS-1:0] group_busy_q,
    output logic                                        refile_request,
    input  logic                                        refile_issue,
    output dwrr_op_t                                    refile_op,
    output logic                       [   BLOCK_W-1:0] refile_block,
    output logic                       [NUM_GROUPS-1:0] refile_hold,
    // stage 1: the entry filed again, with its new quantum
    output ring_entry_t                                 refile_entry_p1,
    // stage 6: result of a refile operation
    input  logic                                        refile_done_p6,
    input  dwrr_op_t                                    op_p6,
    input  group_state_t                                state_final_p6,
    input  ring_entry_t                                 refile_taken_p6,
    input  logic                       [   BLOCK_W-1:0] refile_taken_block_p6,
    input  logic                       [     POS_W-1:0] refile_taken_pos_p6,
    output vhq_ram_pkg::scrub_report_t                  refile_scrub,
    // quanta RAM read errors
    output logic                                        refile_rd_corrected,
    output logic                                        refile_rd_uncorrectable,
    output logic                       [     SUB_W-1:0] refile_rd_row
);

  localparam int unsigned ROW_W = $bits(refile_quantum_t);
  localparam int unsigned WALK_SLOTS = 2 * STACKS;
  localparam int unsigned WALK_SLOT_W = $clog2(WALK_SLOTS);
  localparam int unsigned LEAF_W = 4;
  localparam int unsigned LEAF_SIZE = 1 << LEAF_W;
  localparam int unsigned LEAVES = (NUM_GROUPS + LEAF_SIZE - 1) / LEAF_SIZE;
  localparam int unsigned LEAF_GROUPS = LEAVES * LEAF_SIZE;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic                                            stream_valid_q;
  logic            [   SUB_ADDR_W-1:0]             stream_sub_q;
  refile_quantum_t                                 stream_row_q;
  refile_quantum_t                                 stream_row;
  logic                                            quantum_rd_en;
  logic            [   SUB_ADDR_W-1:0]             quantum_rd_addr;
  logic            [        ROW_W-1:0]             quantum_rd_data;
  logic                                            quantum_rd_corrected;
  logic                                            quantum_rd_uncorrectable;
  refile_quantum_t                                 quantum_old;
  logic            [   SUB_ADDR_W-1:0]             quantum_rd_row_q;
  logic                                            quantum_changed;

  logic            [   NUM_GROUPS-1:0]             pending_q;
  logic            [   NUM_GROUPS-1:0]             startable;
  logic            [  LEAF_GROUPS-1:0]             leaf_startable;
  logic            [       LEAVES-1:0]             leaf_found_q;
  logic            [       LEAVES-1:0][LEAF_W-1:0] leaf_group_q;
  logic                                            start_found_q;
  logic            [GROUP_INDEX_W-1:0]             start_group_q;
  logic                                            start_ready;

  logic                                            active_q;
  logic            [GROUP_INDEX_W-1:0]             group_q;
  logic                                            waiting_q;
  logic                                            slot_valid_q;
  logic            [  WALK_SLOT_W-1:0]             slot_q;
  logic            [      BLOCK_W-1:0]             block_q;
  logic            [      BLOCK_W-1:0]             marker_block_q;
  logic            [        POS_W-1:0]             marker_pos_q;
  logic                                            held_valid_q;
  ring_entry_t                                     held_q;
  tier_e                                           held_ring_q;

  logic            [   WALK_SLOTS-1:0]             slot_map_p6;
  logic            [   WALK_SLOTS-1:0]             slot_after_p6;
  logic                                            slot_found_p6;
  logic            [  WALK_SLOT_W-1:0]             slot_next_p6;
  slot_list_t                                      list_next_p6;
  slot_list_t                                      list_same_p6;
  logic                                            probe_p6;
  logic                                            marker_p6;
  logic                                            slot_over_p6;
  logic                                            finished;

  // ---------------------------------------------------------------------------
  // Committed quanta
  // ---------------------------------------------------------------------------
  // Every copied subscriber row is compared with the quantum last committed
  // for it. A change marks the subscriber's new group and its old one, since
  // an entry stays on the wheel of the group it was filed in. A row that reads
  // back uncorrectable counts as changed.

  assign stream_row = '{
          group: reconf_dwrr_subcfg.group,
          quantum: reconf_dwrr_subcfg.quantum,
          quantum_recip: reconf_dwrr_subcfg.quantum_recip
      };

  assign quantum_rd_en = reconf_dwrr_subcfg_valid || (refile_issue && refile_op.refile_file);
  assign quantum_rd_addr = reconf_dwrr_subcfg_valid ? SUB_ADDR_W'(reconf_dwrr_subcfg_sub) :
      SUB_ADDR_W'(held_q.sub);

  vhq_ram_1r1w #(
      .DEPTH (NUM_SUBS),
      .WIDTH (ROW_W),
      .MIRROR(0),
      .SCRUB (1)
  ) u_quantum (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (quantum_rd_en),
      .rd_addr         (quantum_rd_addr),
      .rd_data         (quantum_rd_data),
      .rd_corrected    (quantum_rd_corrected),
      .rd_uncorrectable(quantum_rd_uncorrectable),
      .wr_en           (stream_valid_q),
      .wr_addr         (stream_sub_q),
      .wr_data         (stream_row_q),
      .init_done       (refile_init_done),
      .scrub_report    (refile_scrub)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_q <= 1'b0;
    end else begin
      stream_valid_q <= reconf_dwrr_subcfg_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (quantum_rd_en) begin
      quantum_rd_row_q <= quantum_rd_addr;
    end
  end

  assign refile_rd_corrected     = quantum_rd_corrected;
  assign refile_rd_uncorrectable = quantum_rd_uncorrectable;
  assign refile_rd_row           = SUB_W'(quantum_rd_row_q);

  always_ff @(posedge clk) begin
    if (reconf_dwrr_subcfg_valid) begin
      stream_sub_q <= SUB_ADDR_W'(reconf_dwrr_subcfg_sub);
      stream_row_q <= stream_row;
    end
  end

  assign quantum_old = refile_quantum_t'(quantum_rd_data);
  assign quantum_changed = stream_valid_q && (quantum_rd_uncorrectable
      || (quantum_old.quantum != stream_row_q.quantum)
      || (quantum_old.quantum_recip != stream_row_q.quantum_recip));

  // ---------------------------------------------------------------------------
  // Group choice
  // ---------------------------------------------------------------------------
  // One group is refiled at a time, the lowest marked one without an
  // operation in flight. It is held from its first refile operation to its
  // last, so its events wait in the parking slots. The search takes two
  // registered levels of 16 groups each, so the choice is two cycles old, and
  // is checked again against the group's lock when it issues.

  assign startable = pending_q & ~group_busy_q;
  assign leaf_startable = LEAF_GROUPS'(startable);

  // lowest startable group of each leaf
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_found_q <= '0;
      leaf_group_q <= '0;
    end else begin
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        leaf_found_q[leaf] <= |leaf_startable[leaf*LEAF_SIZE+:LEAF_SIZE];
        leaf_group_q[leaf] <= '0;
        for (int index = LEAF_SIZE - 1; index >= 0; index--) begin
          if (leaf_startable[leaf*LEAF_SIZE+index]) begin
            leaf_group_q[leaf] <= LEAF_W'(index);
          end
        end
      end
    end
  end

  // lowest leaf with a startable group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_found_q <= 1'b0;
      start_group_q <= '0;
    end else begin
      start_found_q <= |leaf_found_q;
      start_group_q <= '0;
      for (int leaf = LEAVES - 1; leaf >= 0; leaf--) begin
        if (leaf_found_q[leaf]) begin
          start_group_q <= GROUP_INDEX_W'(leaf * LEAF_SIZE + int'(leaf_group_q[leaf]));
        end
      end
    end
  end

  assign start_ready = start_found_q && pending_q[start_group_q] && !group_busy_q[start_group_q];

  assign finished = active_q && !waiting_q && !slot_valid_q && !held_valid_q;

  // A quantum read by an arriving row takes the RAM port, so no refile
  // operation issues in that cycle.
  assign refile_request = !reconf_dwrr_subcfg_valid && refile_init_done && (active_q ?
      (!waiting_q && (slot_valid_q || held_valid_q)) : start_ready);

  always_comb begin
    refile_op              = '0;
    refile_op.kind         = OP_WALK;
    refile_op.out_kind     = GROUP_EV_SERVED;
    refile_op.group        = GROUP_W'(active_q ? group_q : start_group_q);
    refile_op.refile       = 1'b1;
    refile_op.refile_pop   = active_q && slot_valid_q;
    refile_op.refile_file  = active_q && held_valid_q;
    refile_op.refile_ring  = tier_e'(slot_q[WALK_SLOT_W-1]);
    refile_op.refile_stack = slot_q[STACK_W-1:0];
    refile_op.next.tier    = held_ring_q;
  end

  // The opening step reads no block, and block_q is not loaded before it.
  assign refile_block = active_q ? block_q : '0;

  always_comb begin
    refile_hold = '0;
    if (active_q) begin
      refile_hold[group_q] = 1'b1;
    end
  end

  assign dwrr_reconf_refile_busy = stream_valid_q || active_q || (|pending_q);

  // ---------------------------------------------------------------------------
  // Entry filed again
  // ---------------------------------------------------------------------------
  // The held entry is credited up to its due field, and the file path adds
  // the rounds it needs at the new quantum. A zero quantum is taken as one
  // byte, as for events.

  always_comb begin
    refile_entry_p1               = held_q;
    refile_entry_p1.lag           = '0;
    refile_entry_p1.quantum       = quantum_old.quantum;
    refile_entry_p1.quantum_recip = quantum_old.quantum_recip;
    if (quantum_old.quantum == '0) begin
      refile_entry_p1.quantum       = QUANTUM_W'(1);
      refile_entry_p1.quantum_recip = '1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot walk
  // ---------------------------------------------------------------------------
  // Slots are visited from committed slot 0 to excess slot 31. The tail of a
  // slot when the walk reaches it marks its last entry, so entries filed back
  // into it are not taken again. An entry filed into a later slot is taken
  // once more, which leaves it where it is, because the group's rounds do not
  // move while it is held.

  assign slot_map_p6 = {
    state_final_p6.ring[TIER_EXCESS].map, state_final_p6.ring[TIER_COMMITTED].map
  };

  always_comb begin
    slot_after_p6 = slot_map_p6;
    if (marker_p6) begin
      for (int slot = 0; slot < WALK_SLOTS; slot++) begin
        if (WALK_SLOT_W'(slot) <= slot_q) begin
          slot_after_p6[slot] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    slot_found_p6 = 1'b0;
    slot_next_p6  = '0;
    for (int slot = WALK_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_after_p6[slot]) begin
        slot_found_p6 = 1'b1;
        slot_next_p6  = WALK_SLOT_W'(slot);
      end
    end
  end

  assign list_next_p6 = state_final_p6.ring[slot_next_p6[WALK_SLOT_W-1]].lists[slot_next_p6[STACK_W-1:0]];
  assign list_same_p6 = state_final_p6.ring[slot_q[WALK_SLOT_W-1]].lists[slot_q[STACK_W-1:0]];
  assign probe_p6 = !op_p6.refile_pop && !op_p6.refile_file;
  assign marker_p6 = op_p6.refile_pop && (refile_taken_block_p6 == marker_block_q)
      && (refile_taken_pos_p6 == marker_pos_q);
  assign slot_over_p6 = probe_p6 || marker_p6;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= '0;
      active_q     <= 1'b0;
      group_q      <= '0;
      waiting_q    <= 1'b0;
      slot_valid_q <= 1'b0;
      slot_q       <= '0;
      held_valid_q <= 1'b0;
      held_ring_q  <= TIER_COMMITTED;
    end else begin
      if (refile_issue && !active_q) begin
        pending_q[start_group_q] <= 1'b0;
        active_q                 <= 1'b1;
        group_q                  <= start_group_q;
      end
      if (quantum_changed) begin
        pending_q[GROUP_INDEX_W'(stream_row_q.group)] <= 1'b1;
        pending_q[GROUP_INDEX_W'(quantum_old.group)]  <= 1'b1;
      end

      if (refile_issue) begin
        waiting_q <= 1'b1;
      end else if (refile_done_p6) begin
        waiting_q <= 1'b0;
      end

      if (refile_done_p6) begin
        if (op_p6.refile_pop) begin
          held_valid_q <= 1'b1;
          held_ring_q  <= op_p6.refile_ring;
        end else if (op_p6.refile_file) begin
          held_valid_q <= 1'b0;
        end
        if (slot_over_p6) begin
          slot_valid_q <= slot_found_p6;
          slot_q       <= slot_next_p6;
        end
      end

      if (finished) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (refile_done_p6) begin
      if (op_p6.refile_pop) begin
        held_q <= refile_taken_p6;
      end
      if (slot_over_p6) begin
        block_q        <= list_next_p6.head_block;
        marker_block_q <= list_next_p6.tail_block;
        marker_pos_q   <= list_next_p6.tail_pos;
      end else if (op_p6.refile_pop) begin
        block_q <= list_same_p6.head_block;
      end
    end
  end

  // Read errors of this RAM are not reported, see the datasheet limits.
  logic unused_fields;
  assign unused_fields = ^{reconf_dwrr_subcfg.recip_weight,
                           reconf_dwrr_subcfg.class_profile, reconf_dwrr_subcfg.shaper_profile,
                           op_p6, state_final_p6, list_next_p6, list_same_p6};

endmodule
