// =============================================================================
// vhq_port_table.sv
// Group state table and group status
// =============================================================================

module vhq_port_table
  import vhq_pkg::*;
  import vhq_port_pkg::*;
#(
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           active_bank,
    input  logic              [                NUM_PORTS-1:0][CLASSES-1:0] port_allowed,
    input  logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_fit_block_q,
    input  logic              [NUM_PORTS*GROUPS_PER_PORT-1:0][CLASS_W-1:0] group_fit_cls_q,
    input  logic              [NUM_PORTS*GROUPS_PER_PORT-1:0][CLASSES-1:0] group_backlog_mask,
    input  logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_quarantine,
    // head of a quarantined group dropped by a refile, and the group's state
    input  logic                                                           withdraw_valid,
    input  logic              [                  GROUP_W-1:0]              withdraw_group,
    input  logic              [                  GROUP_W-1:0]              busy_group,
    output logic                                                           busy_group_busy,
    output logic                                                           busy_group_head,
    // record taken by the update pass
    input  logic                                                           update_start_s0,
    input  logic              [                  GROUP_W-1:0]              update_group_s0,
    input  group_event_kind_e                                              update_kind_s0,
    input  logic                                                           update_bank_s0,
    // table write
    input  logic                                                           update_valid_s4,
    input  group_event_kind_e                                              update_kind_s4,
    input  logic              [                  GROUP_W-1:0]              update_group_s4,
    input  head_t                                                          update_head_s4,
    input  logic              [                  VTIME_W-1:0]              update_idle_finish_s4,
    input  logic              [                  STAMP_W-1:0]              update_start_s4,
    input  logic              [                  STAMP_W-1:0]              update_finish_s4,
    // flag changes
    input  logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              decide_lock,
    input  logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              arm_unlock,
    input  logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              reselect_issue,
    input  logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              sweep_write,
    input  logic              [                  VTIME_W-1:0]              sweep_vtime,
    input  logic              [                          1:0]              buffer_bank_busy,
    // shaped groups
    input  logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              shaped_mark,
    input  logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              shaped_clear,
    input  logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              restart_write,
    input  logic              [                  STAMP_W-1:0]              restart_start,
    input  logic              [                  STAMP_W-1:0]              restart_finish,
    output logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_shaped_q,
    // shaped profile with the answer of its last decision still out
    input  logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_answer_hold,
    // table and status
    output group_state_t      [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_q,
    output logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_update_pending_q,
    output logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              update_write,
    output logic                                                           update_drop_s4,
    output logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_blocked,
    output logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_settled,
    output logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_unsettled,
    output logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_idle_free,
    output logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_servable,
    output logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_upcoming,
    output logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_selectable,
    output logic              [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_reselect_need,
    output logic              [                          1:0]              port_reconf_bank_busy
);

  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT;
  localparam int unsigned LOCAL_W = $clog2(GROUPS_PER_PORT);
  localparam int unsigned ROW_W = $clog2(NUM_GROUPS);
  localparam int unsigned HOLD_CYCLES = LOCAL_W + 1;
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES + 1);

  logic [NUM_GROUPS-1:0][HOLD_W-1:0] group_hold_q;
  logic [NUM_GROUPS-1:0]             group_update_bank_q;
  logic [NUM_GROUPS-1:0]             group_fit_refused;

  // ---------------------------------------------------------------------------
  // Group status
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_fit_refused[g] = group_fit_block_q[g] && (group_fit_cls_q[g] == group_q[g].head.cls);
      group_blocked[g] = !port_allowed[g/GROUPS_PER_PORT][group_q[g].head.cls] ||
                         group_fit_refused[g];
      group_settled[g] = group_hold_q[g] == '0;
      group_unsettled[g] = !group_settled[g] || group_update_pending_q[g];
      group_idle_free[g] = group_q[g].backlogged && group_q[g].head.valid && !group_q[g].locked &&
                  !group_q[g].reselect_pending && !group_update_pending_q[g] && !group_shaped_q[g] &&
                  !group_answer_hold[g] &&
                  !group_quarantine[g];
      group_servable[g] = group_idle_free[g] && !group_blocked[g];
      group_upcoming[g] = group_q[g].backlogged && group_q[g].head.valid && !group_q[g].reselect_pending &&
                          (group_q[g].locked || group_update_pending_q[g] || group_answer_hold[g]) &&
                          !group_shaped_q[g] && !group_quarantine[g];
      group_selectable[g] = group_servable[g] && group_settled[g];
      group_reselect_need[g] = group_idle_free[g] && group_settled[g] && group_blocked[g] &&
                               ((group_backlog_mask[g] & port_allowed[g/GROUPS_PER_PORT] &
                                 ~(group_fit_block_q[g] ? CLASSES'(1) << group_fit_cls_q[g] : '0)) != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Group table
  // ---------------------------------------------------------------------------

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_q[g]      <= '0;
        group_hold_q[g] <= '0;
      end else begin
        // The refile drops the head only once the group has nothing in flight
        if (withdraw_valid && (withdraw_group == GROUP_W'(g))) begin
          group_q[g].head.valid <= 1'b0;
          group_q[g].backlogged <= 1'b0;
        end

        if (update_write[g]) begin
          unique case (update_kind_s4)
            GROUP_EV_SERVED: begin
              if (update_head_s4.valid) begin
                group_q[g].head   <= update_head_s4;
                group_q[g].start  <= update_start_s4;
                group_q[g].finish <= update_finish_s4;
              end else begin
                group_q[g].head.valid  <= 1'b0;
                group_q[g].backlogged  <= 1'b0;
                group_q[g].last_finish <= update_idle_finish_s4;
              end
            end
            GROUP_EV_ACTIVATE: begin
              group_q[g].head       <= update_head_s4;
              group_q[g].start      <= update_start_s4;
              group_q[g].finish     <= update_finish_s4;
              group_q[g].backlogged <= 1'b1;
            end
            default: begin
              group_q[g].reselect_pending <= 1'b0;
              if (update_drop_s4) begin
                // re-head of a locked group
              end else if (update_head_s4.valid) begin
                group_q[g].head   <= update_head_s4;
                group_q[g].finish <= update_finish_s4;
              end else begin
                // An answer without a head means the deferral emptied the
                // group structure. The group goes idle with its start as last
                // finish, so the activation of a restored subscriber is taken.
                group_q[g].head.valid  <= 1'b0;
                group_q[g].backlogged  <= 1'b0;
                group_q[g].last_finish <= update_idle_finish_s4;
              end
            end
          endcase
        end

        // The lock is released when the SERVED record is taken. The update
        // pending flag keeps the group out of the trees until it is written,
        // and the early candidate may lock it again before that.
        if (update_start_s0 && (update_group_s0 == GROUP_W'(g)) &&
            (update_kind_s0 == GROUP_EV_SERVED)) begin
          group_q[g].locked <= 1'b0;
        end

        // A withdrawn armed command had no side effect, so its group is
        // simply unlocked
        if (arm_unlock[g]) begin
          group_q[g].locked <= 1'b0;
        end

        if (decide_lock[g]) begin
          group_q[g].locked    <= 1'b1;
          group_q[g].lock_bank <= active_bank;
        end

        if (reselect_issue[g]) begin
          group_q[g].reselect_pending <= 1'b1;
        end

        if (sweep_write[g]) begin
          group_q[g].last_finish <= sweep_vtime;
        end

        if (restart_write[g]) begin
          group_q[g].start  <= restart_start;
          group_q[g].finish <= restart_finish;
        end

        // Results of the trees still in flight predate the write
        if (update_write[g] || restart_write[g] ||
            (withdraw_valid && (withdraw_group == GROUP_W'(g)))) begin
          group_hold_q[g] <= HOLD_W'(HOLD_CYCLES);
        end else if (group_hold_q[g] != '0) begin
          group_hold_q[g] <= group_hold_q[g] - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shaped groups
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_shaped_q <= '0;
    end else begin
      group_shaped_q <= (group_shaped_q | shaped_mark) & ~shaped_clear;
    end
  end

  always_comb begin
    busy_group_busy = 1'b0;
    busy_group_head = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (busy_group == GROUP_W'(g)) begin
        busy_group_head = group_q[g].backlogged && group_q[g].head.valid;
        busy_group_busy = group_q[g].locked || group_q[g].reselect_pending ||
            group_update_pending_q[g];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Update pending
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      update_write[g] = update_valid_s4 && (update_group_s4 == GROUP_W'(g));
    end
  end

  // A group decided while its re-head was in the stamp pipeline keeps the
  // head and finish of that decision, so the re-head is dropped here. The
  // lock holds until the SERVED record, which waits for this write.
  assign update_drop_s4 = update_valid_s4 && (update_kind_s4 == GROUP_EV_RESELECT) &&
                          group_q[ROW_W'(update_group_s4)].locked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_update_pending_q <= '0;
      group_update_bank_q    <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (update_start_s0 && (update_group_s0 == GROUP_W'(g))) begin
          group_update_pending_q[g] <= 1'b1;
          group_update_bank_q[g]    <= update_bank_s0;
        end else if (update_write[g]) begin
          group_update_pending_q[g] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration bank in use
  // ---------------------------------------------------------------------------

  always_comb begin
    port_reconf_bank_busy = buffer_bank_busy;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (group_q[g].locked) port_reconf_bank_busy[group_q[g].lock_bank] = 1'b1;
      if (group_update_pending_q[g]) port_reconf_bank_busy[group_update_bank_q[g]] = 1'b1;
    end
  end

endmodule
