// =============================================================================
// vhq_integ_child.sv
// Service audit of filed subscribers against the location table
// =============================================================================

module vhq_integ_child
  import vhq_pkg::*;
  import vhq_integ_pkg::*;
#(
    parameter  int unsigned NUM_SUBS  = 2048,
    parameter  int unsigned NUM_PORTS = 16,
    parameter  int unsigned TOUCHES   = 3,
    localparam int unsigned ROWS      = (NUM_SUBS + LOC_ROW_SUBS - 1) / LOC_ROW_SUBS,
    localparam int unsigned ROW_W     = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic     [     LIMIT_W-1:0]              watchdog_limit,
    input  logic     [   NUM_PORTS-1:0]              port_held,
    // subscribers whose location is written or whose head is taken
    input  logic     [     TOUCHES-1:0]              touch_valid,
    input  logic     [     TOUCHES-1:0][  SUB_W-1:0] touch_sub,
    // group records taken by the port stage
    input  logic                                     head_valid,
    input  logic     [     GROUP_W-1:0]              head_group,
    // groups reported by the starvation watchdog
    input  logic                                     watch_child_valid,
    input  logic     [     GROUP_W-1:0]              watch_child_group,
    // groups taken over by a rebuild or a migration
    input  logic                                     rebuild_busy,
    input  logic     [     GROUP_W-1:0]              rebuild_group,
    input  logic                                     move_busy,
    input  logic     [     GROUP_W-1:0]              move_group,
    // sweep reads of the table, data a cycle after the read
    input  logic                                     child_rd_room,
    output logic                                     child_rd_valid,
    output logic     [       ROW_W-1:0]              child_rd_row,
    input  logic     [LOC_ROW_SUBS-1:0][GROUP_W-1:0] loc_child_group,
    input  sub_loc_e [LOC_ROW_SUBS-1:0]              loc_child_loc,
    input  logic     [LOC_ROW_SUBS-1:0]              loc_child_lost,
    // a starved subscriber's group
    output logic                                     child_fault_valid,
    output logic     [     GROUP_W-1:0]              child_fault_group
);

  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT_MAX;
  localparam int unsigned PORT_SHIFT = $clog2(GROUPS_PER_PORT_MAX);
  localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned SUB_SLOTS = ROWS * LOC_ROW_SUBS;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS - 1);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic                                      enabled;
  logic [     LIMIT_W-1:0]                   epoch_last_q;
  logic [     LIMIT_W-1:0]                   epoch_count_q;
  logic                                      epoch_end;

  logic [   SUB_SLOTS-1:0]                   touch_now;
  logic [   SUB_SLOTS-1:0]                   touched_q;
  logic [   SUB_SLOTS-1:0]                   idle_q;
  logic [  NUM_GROUPS-1:0]                   served_now;
  logic [  NUM_GROUPS-1:0]                   served_q;
  logic [  NUM_GROUPS-1:0]                   served_last_q;
  logic [   NUM_PORTS-1:0]                   held_q;
  logic [   NUM_PORTS-1:0]                   held_last_q;
  logic [  NUM_GROUPS-1:0]                   mended_now;
  logic [  NUM_GROUPS-1:0]                   mended_q;
  logic [  NUM_GROUPS-1:0]                   mended_last_q;

  logic                                      target_pending_q;
  logic [     GROUP_W-1:0]                   target_group_q;
  logic                                      target_start;
  logic                                      sweep_active_q;
  logic                                      sweep_target_q;
  logic [       ROW_W-1:0]                   sweep_row_q;
  logic                                      read_issue;

  logic                                      data_valid_q;
  logic                                      data_target_q;
  logic [       ROW_W-1:0]                   data_row_q;
  logic [LOC_ROW_SUBS-1:0]                   data_idle_q;
  logic                                      judge_valid_q;
  logic                                      judge_target_q;
  logic [LOC_ROW_SUBS-1:0]                   judge_candidate_q;
  logic [       ROW_W-1:0]                   judge_row_q;
  logic [     TOUCHES-1:0]                   touch_valid_q;
  logic [     TOUCHES-1:0][       SUB_W-1:0] touch_sub_q;
  logic [LOC_ROW_SUBS-1:0]                   judge_touched;
  logic [LOC_ROW_SUBS-1:0][     GROUP_W-1:0] judge_group_q;
  logic [LOC_ROW_SUBS-1:0][PORT_INDEX_W-1:0] judge_port;
  logic [LOC_ROW_SUBS-1:0]                   starved;
  logic                                      pick_valid;
  logic [     GROUP_W-1:0]                   pick_group;

  assign enabled = (watchdog_limit != '0);

  // ---------------------------------------------------------------------------
  // Epochs
  // ---------------------------------------------------------------------------
  // An epoch lasts WATCHDOG_LIMIT cycles. A subscriber left untouched for a
  // whole epoch is idle, and is reported in the next epoch's sweep if it is
  // still untouched, so it has waited at least the limit and at most twice
  // the limit plus one sweep.

  // The last count is registered, so the compare is a stage of its own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_last_q <= '0;
    end else begin
      epoch_last_q <= watchdog_limit - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_count_q <= '0;
    end else if (!enabled || epoch_end) begin
      epoch_count_q <= '0;
    end else begin
      epoch_count_q <= epoch_count_q + 1'b1;
    end
  end

  assign epoch_end = enabled && (epoch_count_q >= epoch_last_q);

  // ---------------------------------------------------------------------------
  // Touches, served groups and held ports
  // ---------------------------------------------------------------------------

  always_comb begin
    touch_now = '0;
    for (int source = 0; source < TOUCHES; source++) begin
      if (touch_valid[source] && (32'(touch_sub[source]) < SUB_SLOTS)) begin
        touch_now[touch_sub[source]] = 1'b1;
      end
    end
    served_now = '0;
    if (head_valid) begin
      served_now[head_group] = 1'b1;
    end
    mended_now = '0;
    if (rebuild_busy) begin
      mended_now[rebuild_group] = 1'b1;
    end
    if (move_busy) begin
      mended_now[move_group] = 1'b1;
    end
  end

  // Every flag is cleared while the audit is off, so the first epoch after
  // it is turned on is a whole one. A rebuild or a migration files
  // subscribers without a location write, so their groups are passed over
  // for the epoch that holds one and the next.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched_q     <= '0;
      idle_q        <= '0;
      served_q      <= '0;
      served_last_q <= '0;
      held_q        <= '0;
      held_last_q   <= '0;
      mended_q      <= '0;
      mended_last_q <= '0;
    end else if (!enabled) begin
      touched_q     <= '0;
      idle_q        <= '0;
      served_q      <= '0;
      served_last_q <= '0;
      held_q        <= '0;
      held_last_q   <= '0;
      mended_q      <= '0;
      mended_last_q <= '0;
    end else if (epoch_end) begin
      touched_q     <= touch_now;
      idle_q        <= ~(touched_q | touch_now);
      served_q      <= served_now;
      served_last_q <= served_q | served_now;
      held_q        <= port_held;
      held_last_q   <= held_q | port_held;
      mended_q      <= mended_now;
      mended_last_q <= mended_q | mended_now;
    end else begin
      touched_q <= touched_q | touch_now;
      served_q  <= served_q | served_now;
      held_q    <= held_q | port_held;
      mended_q  <= mended_q | mended_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Sweeps
  // ---------------------------------------------------------------------------
  // One row of eight subscribers is read in each cycle that the head check
  // leaves the table's read port free. Every epoch starts a sweep of all
  // subscribers, and a watchdog report starts one for its group when no
  // sweep runs. An epoch sweep cuts a group sweep short, which then starts
  // again from row 0, and a report that meets a waiting one is dropped.

  assign target_start = target_pending_q && !sweep_active_q && !epoch_end;
  assign read_issue = sweep_active_q && child_rd_room;
  assign child_rd_valid = read_issue;
  assign child_rd_row = sweep_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_pending_q <= 1'b0;
      target_group_q   <= '0;
    end else if (!enabled) begin
      target_pending_q <= 1'b0;
    end else if (!target_pending_q && watch_child_valid) begin
      target_pending_q <= 1'b1;
      target_group_q   <= watch_child_group;
    end else if (read_issue && sweep_target_q && (sweep_row_q == LAST_ROW) && !epoch_end) begin
      target_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b0;
      sweep_target_q <= 1'b0;
      sweep_row_q    <= '0;
    end else if (!enabled) begin
      sweep_active_q <= 1'b0;
      sweep_target_q <= 1'b0;
      sweep_row_q    <= '0;
    end else if (epoch_end || target_start) begin
      sweep_active_q <= 1'b1;
      sweep_target_q <= !epoch_end;
      sweep_row_q    <= '0;
    end else if (read_issue) begin
      sweep_active_q <= (sweep_row_q != LAST_ROW);
      sweep_row_q    <= sweep_row_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q  <= 1'b0;
      judge_valid_q <= 1'b0;
    end else begin
      data_valid_q  <= read_issue && !epoch_end;
      judge_valid_q <= data_valid_q && !epoch_end;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      data_target_q <= sweep_target_q;
      data_row_q    <= sweep_row_q;
      data_idle_q   <= idle_q[sweep_row_q*LOC_ROW_SUBS+:LOC_ROW_SUBS];
    end
  end

  // ---------------------------------------------------------------------------
  // Judgement
  // ---------------------------------------------------------------------------
  // In an epoch sweep, a subscriber filed in its group's structure, idle and
  // untouched since, whose group took a head in the idle epoch on a port
  // that nothing held, is one the structure no longer reaches. In a group
  // sweep every subscriber filed in the reported group is one, because the
  // group has waited past the limit without a decision.

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      judge_target_q <= data_target_q;
      judge_row_q    <= data_row_q;
      for (int slot = 0; slot < LOC_ROW_SUBS; slot++) begin
        judge_candidate_q[slot] <= !loc_child_lost[slot] && (loc_child_loc[slot] == LOC_STRUCT) &&
            (data_target_q ? (loc_child_group[slot] == target_group_q) :
             (data_idle_q[slot] && !touched_q[32'(data_row_q)*LOC_ROW_SUBS+slot]));
        judge_group_q[slot] <= loc_child_group[slot];
      end
    end
  end

  // Touches of the data cycle reach the judgement a cycle late, because the
  // head check's touch arrives late in the cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touch_valid_q <= '0;
      touch_sub_q   <= '0;
    end else begin
      touch_valid_q <= touch_valid;
      touch_sub_q   <= touch_sub;
    end
  end

  always_comb begin
    for (int slot = 0; slot < LOC_ROW_SUBS; slot++) begin
      judge_touched[slot] = 1'b0;
      for (int source = 0; source < TOUCHES; source++) begin
        if (touch_valid_q[source] &&
            (32'(touch_sub_q[source]) == 32'(judge_row_q) * LOC_ROW_SUBS + slot)) begin
          judge_touched[slot] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < LOC_ROW_SUBS; slot++) begin
      judge_port[slot] = PORT_INDEX_W'(judge_group_q[slot] >> PORT_SHIFT);
    end
  end

  always_comb begin
    for (int slot = 0; slot < LOC_ROW_SUBS; slot++) begin
      starved[slot] = judge_valid_q && judge_candidate_q[slot] &&
          !(judge_touched[slot] && !judge_target_q) &&
          (32'(judge_group_q[slot]) < NUM_GROUPS) &&
          (judge_target_q || (served_last_q[judge_group_q[slot]] &&
                              !held_last_q[judge_port[slot]] && !held_q[judge_port[slot]] &&
                              !mended_last_q[judge_group_q[slot]] &&
                              !mended_q[judge_group_q[slot]])) &&
          !(rebuild_busy && (judge_group_q[slot] == rebuild_group)) &&
          !(move_busy && (judge_group_q[slot] == move_group));
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_group = '0;
    for (int slot = LOC_ROW_SUBS - 1; slot >= 0; slot--) begin
      if (starved[slot]) begin
        pick_valid = 1'b1;
        pick_group = judge_group_q[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      child_fault_valid <= 1'b0;
      child_fault_group <= '0;
    end else begin
      child_fault_valid <= pick_valid;
      if (pick_valid) begin
        child_fault_group <= pick_group;
      end
    end
  end

endmodule
