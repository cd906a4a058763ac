// =============================================================================
// vhq_port.sv
// Group table, port virtual times and decisions
// =============================================================================

module vhq_port
  import vhq_pkg::*;
  import vhq_stamp_pkg::*;
  import vhq_port_pkg::*;
#(
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16,
    parameter int unsigned GATES_EN        = 1,
    parameter int unsigned GATE_TIME_W     = 32
) (
    input logic clk,
    input logic rst_n,
    input logic sched_enable,
    input logic active_bank,
    input logic [TOD_W-1:0] tod_ns,
    input logic [NUM_PORTS-1:0] port_xoff,
    input logic [NUM_PORTS-1:0][CLASSES-1:0] pfc_pause,
    // gates
    input logic [NUM_PORTS-1:0] gate_port_gated,
    input logic [NUM_PORTS-1:0] gate_port_hold,
    input logic [NUM_PORTS-1:0] gate_port_shut,
    input logic [NUM_PORTS-1:0][CLASSES-1:0] gate_port_preview,
    input logic [NUM_PORTS-1:0][CLASSES-1:0] gate_port_open,
    input logic [NUM_PORTS-1:0][CLASSES-1:0] gate_port_lead,
    input logic [NUM_PORTS-1:0][CLASSES-1:0][GATE_TIME_W-1:0] gate_port_open_time,
    input logic [NUM_PORTS-1:0][CLASSES-1:0][GATE_TIME_W-1:0] gate_port_close_time,
    output logic port_gate_fit_valid,
    output logic [PORT_W-1:0] port_gate_fit_port,
    output logic [CLASS_W-1:0] port_gate_fit_class,
    output logic [LEN_W-1:0] port_gate_fit_length,
    output rate_e port_gate_fit_rate,
    output logic [LATENCY_NS_W-1:0] port_gate_fit_latency,
    output logic [GATE_TIME_W-1:0] port_gate_fit_now,
    input logic gate_port_fit_valid,
    input logic gate_port_fit,
    input logic [PORT_W-1:0] gate_port_fit_port,
    input logic [CLASS_W-1:0] gate_port_fit_class,
    // decisions, to the class selector for the head-choice loop and to the
    // queue table for the command and the view
    output logic port_csel_serve_valid,
    input logic port_csel_serve_ready,
    output decide_t port_csel_serve,
    output logic port_qtab_decide_valid,
    input logic port_qtab_decide_ready,
    output decide_t port_qtab_decide,
    output logic port_qtab_decide_armed,
    // reselects
    output logic port_csel_reselect_valid,
    input logic port_csel_reselect_ready,
    output reselect_t port_csel_reselect,
    output logic [NUM_PORTS-1:0][CLASSES-1:0] port_csel_allowed,
    // group heads
    input logic dwrr_port_head_valid,
    output logic dwrr_port_head_ready,
    input group_head_t dwrr_port_head,
    // shaped groups
    input logic shaper_port_answer_valid,
    input logic shaper_port_mark_valid,
    input logic [GROUP_W-1:0] shaper_port_mark_group,
    input logic shaper_port_return_valid,
    output logic shaper_port_return_ready,
    input logic [GROUP_W-1:0] shaper_port_return_group,
    // class backlog changes
    input logic csel_port_backlog_valid,
    input logic [GROUP_W-1:0] csel_port_backlog_group,
    input logic [CLASS_W-1:0] csel_port_backlog_cls,
    input logic csel_port_backlog_up,
    // configuration
    output logic port_reconf_grpcfg_rd_en,
    output logic port_reconf_grpcfg_bank,
    output logic [GROUP_W-1:0] port_reconf_grpcfg_group,
    input group_cfg_t reconf_port_grpcfg,
    input port_cfg_t [1:0][NUM_PORTS-1:0] reconf_port_cfg,
    output logic [1:0] port_reconf_bank_busy,
    // indirect access (TBL_GROUP_STATE)
    input logic csr_port_ind_valid,
    input ind_req_t csr_port_ind,
    output logic port_csr_ind_valid,
    output ind_rsp_t port_csr_ind,
    // errors
    output logic port_errlog_valid,
    output err_rec_t port_errlog_rec,
    // groups held out of the choice while they are rebuilt
    input logic [NUM_PORTS*GROUPS_PER_PORT-1:0] integ_port_quarantine = '0,
    // head dropped by a refile, and whether a group has a record in flight
    input logic integ_port_withdraw_valid = 1'b0,
    input logic [GROUP_W-1:0] integ_port_withdraw_group = '0,
    input logic [GROUP_W-1:0] integ_port_busy_group = '0,
    output logic port_integ_group_busy,
    output logic port_integ_group_head
);

  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT;
  localparam int unsigned LOCAL_W = $clog2(GROUPS_PER_PORT);
  localparam int unsigned PORT_INDEX_W = $clog2(NUM_PORTS);
  localparam int unsigned ROW_W = $clog2(NUM_GROUPS);
  localparam int unsigned PACE_W = 32;
  localparam int unsigned ANSWER_OWED_W = 3;
  localparam int unsigned FRAME_W = LEN_W + 1;

  function automatic logic [PORT_INDEX_W-1:0] port_of(input logic [GROUP_W-1:0] group);
    return PORT_INDEX_W'(group >> LOCAL_W);
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input logic [GROUP_W-1:0] group);
    return ROW_W'(group);
  endfunction

  // ---------------------------------------------------------------------------
  // Group table
  // ---------------------------------------------------------------------------

  group_state_t [NUM_GROUPS-1:0]                    group_q;
  logic         [NUM_GROUPS-1:0]                    group_update_pending_q;
  logic         [NUM_GROUPS-1:0][      CLASSES-1:0] group_backlog_mask;
  logic         [NUM_GROUPS-1:0]                    group_blocked;
  logic         [NUM_GROUPS-1:0]                    group_settled;
  logic         [NUM_GROUPS-1:0]                    group_unsettled;
  logic         [NUM_GROUPS-1:0]                    group_idle_free;
  logic         [NUM_GROUPS-1:0]                    group_servable;
  logic         [NUM_GROUPS-1:0]                    group_upcoming;
  logic         [NUM_GROUPS-1:0]                    group_selectable;
  logic         [NUM_GROUPS-1:0]                    group_reselect_need;
  logic         [NUM_GROUPS-1:0]                    select_finish_reached;
  logic         [ NUM_PORTS-1:0][      VTIME_W-1:0] port_vtime_q;
  logic         [NUM_GROUPS-1:0]                    shaped_mark;
  logic         [NUM_GROUPS-1:0]                    shaped_clear;
  logic         [NUM_GROUPS-1:0]                    restart_write;
  logic         [   STAMP_W-1:0]                    restart_start;
  logic         [   STAMP_W-1:0]                    restart_finish;
  logic         [NUM_GROUPS-1:0]                    group_shaped_q;
  logic                                             table_group_busy;

  logic         [NUM_GROUPS-1:0]                    update_write;
  logic         [NUM_GROUPS-1:0]                    decide_lock;
  logic         [NUM_GROUPS-1:0]                    table_lock;
  logic         [NUM_GROUPS-1:0]                    table_unlock;
  logic         [NUM_GROUPS-1:0]                    reselect_issue;
  logic         [NUM_GROUPS-1:0]                    sweep_write;
  logic         [   VTIME_W-1:0]                    sweep_s1_vtime_q;
  logic                                             update_valid_s4;
  logic                                             update_drop_s4;
  logic                                             update_kept_s4;
  logic         [   STAMP_W-1:0]                    update_finish_s4;
  update_t                                          update_s4;
  logic         [   STAMP_W-1:0]                    update_start_s4;

  logic                                             record_valid;
  group_head_t                                      record;
  logic         [           1:0]                    buffer_bank_busy;
  logic         [   GROUP_W-1:0]                    head_group;
  logic                                             update_start_s0;
  logic         [   STAMP_W-1:0]                    update_head_start_s0;
  logic                                             update_eligible_s0;
  logic                                             update_error_s0;
  logic                                             update_error_range_s0;
  logic                                             update_activate_s1;
  logic         [   GROUP_W-1:0]                    update_group_s1;
  head_t                                            update_head_s1;
  logic         [   STAMP_W-1:0]                    update_start_s1;
  logic                                             update_eligible_s1;
  logic                                             update_valid_s1;
  logic                                             update_profiled_s1;
  logic                                             update_valid_s2;
  logic         [   GROUP_W-1:0]                    update_group_s2;
  logic                                             update_bank_s2;
  logic         [   RECIP_W-1:0]                    update_recip_s2;

  // shaper answers owed
  logic         [NUM_GROUPS-1:0]                    group_profiled_q;
  logic         [NUM_GROUPS-1:0][ANSWER_OWED_W-1:0] answer_owed_q;
  logic         [NUM_GROUPS-1:0]                    answer_hold;
  logic         [NUM_GROUPS-1:0]                    shaped_or_held;

  // ---------------------------------------------------------------------------
  // Allowed classes
  // ---------------------------------------------------------------------------
  // The open mask is registered like the pause, so a gate and a pause both
  // act two cycles after they change. A class in the lead of its opening
  // counts as allowed, so the heads, reselects and restores that the opening
  // needs are made before it. A gated port decides only heads whose class is
  // open, and a head of a class in its lead arms the port instead. An open
  // class that can no longer take a frame chosen now gives way to a class in
  // its lead, so a strict-priority head moves before the opening.
  //
  // While the gate unit moves a list after a time step, the gates of the port
  // read closed but the port keeps the classes it allowed before the step.
  // Its heads then stay in place, so a head whose class the step lands in
  // needs no reselect once the gates follow the list again. After the move
  // the gates stay shut for a few cycles, and the port takes the classes open
  // at the new time as open meanwhile, so its heads are chosen and checked
  // before the gates open. Nothing is decided on the port while it is shut.
  //
  // A refused fit blocks the class only in the refused group. The group's
  // reselect carries the class as excluded, so the class selector never
  // hands the refused head back, and other groups keep the class.

  logic         [ NUM_PORTS-1:0][      CLASSES-1:0] pfc_pause_q;
  logic         [ NUM_PORTS-1:0][      CLASSES-1:0] gate_open_q;
  logic         [ NUM_PORTS-1:0][      CLASSES-1:0] gate_lead_q;
  logic         [ NUM_PORTS-1:0][      CLASSES-1:0] gate_yield_q;
  logic         [ NUM_PORTS-1:0]                    gate_hold_q;
  logic         [ NUM_PORTS-1:0]                    gate_shut_q;
  logic         [ NUM_PORTS-1:0][      CLASSES-1:0] gate_kept_q;
  logic         [ NUM_PORTS-1:0][      CLASSES-1:0] gate_allowed;
  logic         [NUM_GROUPS-1:0]                    group_fit_block_q;
  logic         [NUM_GROUPS-1:0][      CLASS_W-1:0] group_fit_cls_q;
  logic         [ NUM_PORTS-1:0]                    gate_gated_q;
  logic         [ NUM_PORTS-1:0]                    gate_fit_pass;
  logic         [ NUM_PORTS-1:0][      CLASSES-1:0] port_allowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfc_pause_q <= '0;
    end else begin
      pfc_pause_q <= pfc_pause;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      gate_allowed[p] = gate_hold_q[p] ? gate_kept_q[p] :
                                         ((gate_open_q[p] & ~gate_yield_q[p]) | gate_lead_q[p]);
    end
  end

  assign port_allowed      = ~pfc_pause_q & gate_allowed;
  assign port_csel_allowed = port_allowed;

  // ---------------------------------------------------------------------------
  // Group table
  // ---------------------------------------------------------------------------

  vhq_port_table #(
      .NUM_PORTS      (NUM_PORTS),
      .GROUPS_PER_PORT(GROUPS_PER_PORT)
  ) u_table (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .active_bank           (active_bank),
      .port_allowed          (port_allowed),
      .group_fit_block_q     (group_fit_block_q),
      .group_fit_cls_q       (group_fit_cls_q),
      .group_backlog_mask    (group_backlog_mask),
      .group_quarantine      (integ_port_quarantine),
      .withdraw_valid        (integ_port_withdraw_valid),
      .withdraw_group        (integ_port_withdraw_group),
      .busy_group            (integ_port_busy_group),
      .busy_group_busy       (table_group_busy),
      .busy_group_head       (port_integ_group_head),
      .update_start_s0       (update_start_s0),
      .update_group_s0       (head_group),
      .update_kind_s0        (record.kind),
      .update_bank_s0        (record.cfg_bank),
      .update_valid_s4       (update_valid_s4),
      .update_kind_s4        (update_s4.kind),
      .update_group_s4       (update_s4.group),
      .update_head_s4        (update_s4.head),
      .update_idle_finish_s4 (update_s4.idle_finish),
      .update_start_s4       (update_start_s4),
      .update_finish_s4      (update_finish_s4),
      .decide_lock           (table_lock),
      .arm_unlock            (table_unlock),
      .reselect_issue        (reselect_issue),
      .sweep_write           (sweep_write),
      .sweep_vtime           (sweep_s1_vtime_q),
      .buffer_bank_busy      (buffer_bank_busy),
      .group_q               (group_q),
      .group_update_pending_q(group_update_pending_q),
      .update_write          (update_write),
      .update_drop_s4        (update_drop_s4),
      .group_blocked         (group_blocked),
      .group_settled         (group_settled),
      .group_unsettled       (group_unsettled),
      .group_idle_free       (group_idle_free),
      .group_servable        (group_servable),
      .group_upcoming        (group_upcoming),
      .group_selectable      (group_selectable),
      .group_reselect_need   (group_reselect_need),
      .shaped_mark           (shaped_mark),
      .shaped_clear          (shaped_clear),
      .restart_write         (restart_write),
      .restart_start         (restart_start),
      .restart_finish        (restart_finish),
      .group_shaped_q        (group_shaped_q),
      .group_answer_hold     (answer_hold),
      .port_reconf_bank_busy (port_reconf_bank_busy)
  );


  // ---------------------------------------------------------------------------
  // Class backlog counts
  // ---------------------------------------------------------------------------

  logic               backlog_error;
  logic [GROUP_W-1:0] backlog_error_group;
  logic               backlog_in_range;

  vhq_port_backlog #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_backlog (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csel_port_backlog_valid(csel_port_backlog_valid),
      .csel_port_backlog_group(csel_port_backlog_group),
      .csel_port_backlog_cls  (csel_port_backlog_cls),
      .csel_port_backlog_up   (csel_port_backlog_up),
      .backlog_group_mask     (group_backlog_mask),
      .backlog_error          (backlog_error),
      .backlog_error_group    (backlog_error_group),
      .backlog_in_range       (backlog_in_range)
  );

  // ---------------------------------------------------------------------------
  // Update pass end
  // ---------------------------------------------------------------------------

  vhq_port_update #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_update (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dwrr_port_head_valid    (dwrr_port_head_valid),
      .dwrr_port_head_ready    (dwrr_port_head_ready),
      .dwrr_port_head          (dwrr_port_head),
      .record_valid            (record_valid),
      .record                  (record),
      .buffer_bank_busy        (buffer_bank_busy),
      .head_group              (head_group),
      .head_state              (group_q[row_of(head_group)]),
      .head_update_pending     (group_update_pending_q[row_of(head_group)]),
      .head_finish_reached     (select_finish_reached[row_of(head_group)]),
      .head_vtime              (port_vtime_q[port_of(head_group)]),
      .port_reconf_grpcfg_rd_en(port_reconf_grpcfg_rd_en),
      .port_reconf_grpcfg_bank (port_reconf_grpcfg_bank),
      .port_reconf_grpcfg_group(port_reconf_grpcfg_group),
      .reconf_port_grpcfg      (reconf_port_grpcfg),
      .update_start_s0         (update_start_s0),
      .update_head_start_s0    (update_head_start_s0),
      .update_eligible_s0      (update_eligible_s0),
      .update_activate_s1      (update_activate_s1),
      .update_group_s1         (update_group_s1),
      .update_head_s1          (update_head_s1),
      .update_start_s1         (update_start_s1),
      .update_eligible_s1      (update_eligible_s1),
      .update_valid_s1         (update_valid_s1),
      .update_profiled_s1      (update_profiled_s1),
      .update_valid_s2         (update_valid_s2),
      .update_group_s2         (update_group_s2),
      .update_bank_s2          (update_bank_s2),
      .update_recip_s2         (update_recip_s2),
      .update_valid_s4         (update_valid_s4),
      .update_s4               (update_s4),
      .update_start_s4         (update_start_s4),
      .update_finish_s4        (update_finish_s4),
      .update_error_s0         (update_error_s0),
      .update_error_range_s0   (update_error_range_s0)
  );

  // ---------------------------------------------------------------------------
  // Idle finish aging
  // ---------------------------------------------------------------------------
  // One idle group per cycle has a last finish behind its port's virtual time
  // raised to it. This keeps every stored finish within one epoch of V, which
  // the activation compare needs, and does not change any activation result.

  logic [GROUP_W-1:0] sweep_index_q;
  logic               sweep_s1_valid_q;
  logic [GROUP_W-1:0] sweep_s1_index_q;
  logic               sweep_s1_behind_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index_q     <= '0;
      sweep_s1_valid_q  <= 1'b0;
      sweep_s1_index_q  <= '0;
      sweep_s1_behind_q <= 1'b0;
      sweep_s1_vtime_q  <= '0;
    end else begin
      sweep_index_q <= (sweep_index_q == GROUP_W'(NUM_GROUPS - 1)) ? '0 : sweep_index_q + 1'b1;
      sweep_s1_valid_q <= !update_write[row_of(sweep_index_q)];
      sweep_s1_index_q <= sweep_index_q;
      sweep_s1_vtime_q <= port_vtime_q[port_of(sweep_index_q)];
      sweep_s1_behind_q <= ext_before(
          group_q[row_of(sweep_index_q)].last_finish, port_vtime_q[port_of(sweep_index_q)]
      );
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      sweep_write[g] = sweep_s1_valid_q && sweep_s1_behind_q && (sweep_s1_index_q == GROUP_W'(g)) &&
                       !group_q[g].backlogged && !group_q[g].locked &&
                       !group_update_pending_q[g] && !update_write[g];
    end
  end

  // ---------------------------------------------------------------------------
  // Shaper answers owed
  // ---------------------------------------------------------------------------
  // The class selector sends the record of an unshaped subscriber without
  // waiting for its answer, so a group record can arrive before the answer
  // that marks the group shaped. A group with a shaper profile is therefore
  // held out of the choice, as if locked, until the answers of its decisions
  // are in. Every decision taken by the queue table is charged and answered
  // in order.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_profiled_q <= '0;
      answer_owed_q    <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        logic up;
        logic down;
        if (update_valid_s1 && (update_group_s1 == GROUP_W'(g))) begin
          group_profiled_q[g] <= update_profiled_s1;
        end
        up   = port_qtab_decide_valid && port_qtab_decide_ready &&
            (port_qtab_decide.group == GROUP_W'(g));
        down = shaper_port_answer_valid && (shaper_port_mark_group == GROUP_W'(g));
        if (up && !down) begin
          answer_owed_q[g] <= answer_owed_q[g] + 1'b1;
        end else if (down && !up && (answer_owed_q[g] != '0)) begin
          answer_owed_q[g] <= answer_owed_q[g] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      answer_hold[g]    = group_profiled_q[g] && (answer_owed_q[g] != '0);
      shaped_or_held[g] = group_shaped_q[g] || answer_hold[g];
    end
  end

  // ---------------------------------------------------------------------------
  // Shaped groups
  // ---------------------------------------------------------------------------
  // A group answered shaped leaves the choice until the shaper returns it. A
  // return for an unmarked group is dropped. A backlogged group restarts at
  // max(start, V) with its finish moved by the same amount, so it neither
  // catches up on the service it missed nor keeps a start far behind V. The
  // mark is cleared with that write, two cycles after the return, so the
  // trees never see the old start.
  //
  // V can move by 2^31 or more while a group is held, so the start is
  // compared with its epoch. The epoch is taken against V when the start is
  // written, while the start still lies within 2^30 of V.

  logic                               restart_s1_valid_q;
  logic [   GROUP_W-1:0]              restart_s1_group_q;
  logic [NUM_GROUPS-1:0]              restart_s1_hit_q;
  logic                               restart_s1_written;
  logic                               restart_s2_valid_q;
  logic                               restart_s2_move_q;
  logic [   GROUP_W-1:0]              restart_s2_group_q;
  logic [   VTIME_W-1:0]              restart_s2_vtime_q;
  logic [   STAMP_W-1:0]              restart_s2_delta_q;
  logic [   STAMP_W-1:0]              restart_s2_finish_q;
  logic                               restart_s1_backlogged;
  logic [   STAMP_W-1:0]              restart_s1_start;
  logic [   STAMP_W-1:0]              restart_s1_finish;
  logic [   VTIME_W-1:0]              restart_s1_vtime;
  logic [   VTIME_W-1:0]              restart_s1_start_ext;
  logic [NUM_GROUPS-1:0][EPOCH_W-1:0] start_epoch_q;
  logic [   VTIME_W-1:0]              update_start_ext_s4;
  logic                               unused_start_low;

  assign shaper_port_return_ready = 1'b1;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      shaped_mark[g]  = shaper_port_mark_valid && (shaper_port_mark_group == GROUP_W'(g));
      shaped_clear[g] = restart_s2_valid_q && (restart_s2_group_q == GROUP_W'(g));
    end
  end

  // The returned group is held one-hot, so the row read is an AND-OR of
  // the table instead of a mux whose select fans out to every row.
  always_comb begin
    restart_s1_backlogged = 1'b0;
    restart_s1_written    = 1'b0;
    restart_s1_start      = '0;
    restart_s1_finish     = '0;
    restart_s1_start_ext  = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (restart_s1_hit_q[g]) begin
        restart_s1_backlogged = restart_s1_backlogged |
            (group_q[g].backlogged && group_q[g].head.valid);
        restart_s1_written = restart_s1_written | update_write[g];
        restart_s1_start = restart_s1_start | group_q[g].start;
        restart_s1_finish = restart_s1_finish | group_q[g].finish;
        restart_s1_start_ext = restart_s1_start_ext | {start_epoch_q[g], group_q[g].start};
      end
    end
  end

  assign restart_s1_vtime = port_vtime_q[port_of(restart_s1_group_q)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_s1_valid_q <= 1'b0;
      restart_s2_valid_q <= 1'b0;
      restart_s2_move_q  <= 1'b0;
    end else begin
      restart_s1_valid_q <= shaper_port_return_valid && group_shaped_q[row_of(
          shaper_port_return_group
      )];
      restart_s2_valid_q <= restart_s1_valid_q;
      restart_s2_move_q <= restart_s1_valid_q && restart_s1_backlogged && !restart_s1_written &&
          ext_before(
          ext_stamp_t'(restart_s1_start_ext), ext_stamp_t'(restart_s1_vtime)
      );
    end
  end

  always_ff @(posedge clk) begin
    if (shaper_port_return_valid) begin
      restart_s1_group_q <= shaper_port_return_group;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        restart_s1_hit_q[g] <= (shaper_port_return_group == GROUP_W'(g));
      end
    end
    if (restart_s1_valid_q) begin
      restart_s2_group_q  <= restart_s1_group_q;
      restart_s2_vtime_q  <= restart_s1_vtime;
      restart_s2_delta_q  <= restart_s1_vtime[STAMP_W-1:0] - restart_s1_start;
      restart_s2_finish_q <= restart_s1_finish;
    end
  end

  // Epoch of each start, taken against V when the start is written
  assign update_start_ext_s4 = vtime_extend(
      update_start_s4, port_vtime_q[port_of(update_s4.group)]
  );
  assign unused_start_low = ^update_start_ext_s4[STAMP_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_epoch_q <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (restart_write[g]) begin
          start_epoch_q[g] <= restart_s2_vtime_q[VTIME_W-1:STAMP_W];
        end else if (update_write[g] && (update_s4.kind != GROUP_EV_RESELECT)) begin
          start_epoch_q[g] <= update_start_ext_s4[VTIME_W-1:STAMP_W];
        end
      end
    end
  end

  // A group that was written or decided meanwhile keeps what it has
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      restart_write[g] = restart_s2_move_q && (restart_s2_group_q == GROUP_W'(g)) &&
          !update_write[g] && !group_q[g].locked && !group_update_pending_q[g] &&
          !decide_lock[g];
    end
  end

  assign restart_start  = restart_s2_vtime_q[STAMP_W-1:0];
  assign restart_finish = restart_s2_finish_q + restart_s2_delta_q;

  // ---------------------------------------------------------------------------
  // Per-port selection trees
  // ---------------------------------------------------------------------------

  logic  [NUM_PORTS-1:0]              select_best_valid;
  logic  [NUM_PORTS-1:0][LOCAL_W-1:0] select_best_index;
  tier_e [NUM_PORTS-1:0]              select_best_tier;
  logic  [NUM_PORTS-1:0][STAMP_W-1:0] select_best_finish;
  logic  [NUM_PORTS-1:0]              select_busy_valid;
  logic  [NUM_PORTS-1:0][LOCAL_W-1:0] select_busy_index;
  tier_e [NUM_PORTS-1:0]              select_busy_tier;
  logic  [NUM_PORTS-1:0][STAMP_W-1:0] select_busy_finish;
  logic  [NUM_PORTS-1:0]              select_first_valid;
  logic  [NUM_PORTS-1:0][LOCAL_W-1:0] select_first_index;
  tier_e [NUM_PORTS-1:0]              select_first_tier;
  logic  [NUM_PORTS-1:0][STAMP_W-1:0] select_first_start;
  logic  [NUM_PORTS-1:0]              select_first_tie;
  logic  [NUM_PORTS-1:0][        1:0] select_tier_eligible;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_select
    tier_e [GROUPS_PER_PORT-1:0]              tier;
    logic  [GROUPS_PER_PORT-1:0][STAMP_W-1:0] start;
    logic  [GROUPS_PER_PORT-1:0][STAMP_W-1:0] finish;

    always_comb begin
      for (int i = 0; i < GROUPS_PER_PORT; i++) begin
        tier[i]   = group_q[p*GROUPS_PER_PORT+i].head.tier;
        start[i]  = group_q[p*GROUPS_PER_PORT+i].start;
        finish[i] = group_q[p*GROUPS_PER_PORT+i].finish;
      end
    end

    vhq_port_select #(
        .GROUPS (GROUPS_PER_PORT),
        .INDEX_W(LOCAL_W)
    ) u_select (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .port_vtime             (port_vtime_q[p][STAMP_W-1:0]),
        .group_servable         (group_servable[p*GROUPS_PER_PORT+:GROUPS_PER_PORT]),
        .group_upcoming         (group_upcoming[p*GROUPS_PER_PORT+:GROUPS_PER_PORT]),
        .group_tier             (tier),
        .group_start            (start),
        .group_finish           (finish),
        .select_best_valid_q    (select_best_valid[p]),
        .select_best_index_q    (select_best_index[p]),
        .select_best_tier_q     (select_best_tier[p]),
        .select_best_finish_q   (select_best_finish[p]),
        .select_busy_valid_q    (select_busy_valid[p]),
        .select_busy_index_q    (select_busy_index[p]),
        .select_busy_tier_q     (select_busy_tier[p]),
        .select_busy_finish_q   (select_busy_finish[p]),
        .select_first_valid_q   (select_first_valid[p]),
        .select_first_index_q   (select_first_index[p]),
        .select_first_tier_q    (select_first_tier[p]),
        .select_first_start_q   (select_first_start[p]),
        .select_first_tie_q     (select_first_tie[p]),
        .select_tier_eligible_q (select_tier_eligible[p]),
        .select_finish_reached_q(select_finish_reached[p*GROUPS_PER_PORT+:GROUPS_PER_PORT])
    );
  end

  // ---------------------------------------------------------------------------
  // Port virtual time
  // ---------------------------------------------------------------------------
  // V advances by the served length one cycle after the decision. When the
  // groups of the lowest backlogged tier are all ineligible by start, V jumps
  // to their smallest start, so V = max(V + L, smallest start) with committed
  // groups taken first. A locked group counts with its finish, which is its
  // next start, and a blocked group does not count. The jump is made by the
  // decision that serves the group with that start, or on its own when the
  // port is not chosen, so a lone group does not wait for a second pass of
  // the trees.

  logic                    vtime_add_valid_q;
  logic [PORT_INDEX_W-1:0] vtime_add_port_q;
  logic [       LEN_W-1:0] vtime_add_length_q;
  logic                    vtime_add_jump_q;
  logic [     STAMP_W-1:0] vtime_add_target_q;
  logic [     VTIME_W-1:0] vtime_add_end;

  // The jump end is added here beside V + length. Formed any earlier, it
  // would sit behind the port select of the arbiter.
  assign vtime_add_end = vtime_add_length(VTIME_W'(vtime_add_target_q), vtime_add_length_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_vtime_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [EPOCH_W-1:0] epoch;
        logic [EPOCH_W-1:0] epoch_next;
        logic [EPOCH_W-1:0] epoch_same;
        logic [EPOCH_W-1:0] epoch_up;
        logic [STAMP_W-1:0] value;
        logic [STAMP_W-1:0] target;
        logic               jump_now;
        logic [VTIME_W-1:0] advanced;

        advanced = vtime_add_length(port_vtime_q[p], vtime_add_length_q);
        epoch = port_vtime_q[p][VTIME_W-1:STAMP_W];
        value = port_vtime_q[p][STAMP_W-1:0];
        epoch_same = epoch + EPOCH_W'(vtime_add_end[STAMP_W]);
        epoch_up = epoch + 1'b1 + EPOCH_W'(vtime_add_end[STAMP_W]);
        if (vtime_add_valid_q && (vtime_add_port_q == PORT_INDEX_W'(p))) begin
          target = vtime_add_target_q;
          jump_now = vtime_add_jump_q && stamp_before(value, target);
          epoch_next = (target < value) ? epoch_up : epoch_same;
          port_vtime_q[p] <= jump_now ? {epoch_next, vtime_add_end[STAMP_W-1:0]} : advanced;
        end else begin
          target = select_first_start[p];
          jump_now = select_first_valid[p] && !select_tier_eligible[p][select_first_tier[p]] &&
                     stamp_before(value, target);
          epoch_next = (target < value) ? epoch + 1'b1 : epoch;
          if (jump_now) begin
            port_vtime_q[p] <= {epoch_next, target};
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tree results behind V
  // ---------------------------------------------------------------------------
  // A tree result is formed from V of five cycles before (the eligibility
  // stage and four levels), so after every move of V the results of the next
  // LOCAL_W + 1 cycles are stale. A group that the move made eligible would
  // be missing from them. Only choices that do not depend on V are taken
  // meanwhile.

  logic [NUM_PORTS-1:0]            vtime_move;
  logic [NUM_PORTS-1:0][LOCAL_W:0] vtime_moved_q;
  logic [NUM_PORTS-1:0]            vtime_stale;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      vtime_move[p] = (vtime_add_valid_q && (vtime_add_port_q == PORT_INDEX_W'(p))) ||
          (select_first_valid[p] && !select_tier_eligible[p][select_first_tier[p]] &&
           stamp_before(port_vtime_q[p][STAMP_W-1:0], select_first_start[p]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vtime_moved_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        vtime_moved_q[p] <= {vtime_moved_q[p][LOCAL_W-1:0], vtime_move[p]};
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      vtime_stale[p] = vtime_moved_q[p] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Recent groups and decision candidates
  // ---------------------------------------------------------------------------

  logic                                 early_present;
  logic                                 early_load;
  logic  [NUM_PORTS-1:0]                pace_port_open;
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] pace_port_earlier_q;
  logic  [NUM_PORTS-1:0][   PACE_W-1:0] pace_port_time_q;
  logic  [NUM_PORTS-1:0]                cand_ready_q;
  logic  [NUM_PORTS-1:0]                cand_valid_q;
  logic  [NUM_PORTS-1:0][  GROUP_W-1:0] cand_group_q;
  head_t [NUM_PORTS-1:0]                cand_head_q;
  logic  [NUM_PORTS-1:0][  FRAME_W-1:0] cand_bytes_q;
  logic  [NUM_PORTS-1:0]                cand_jump_q;
  logic  [NUM_PORTS-1:0][  STAMP_W-1:0] cand_target_q;
  logic  [NUM_PORTS-1:0]                direct_ready;
  logic  [NUM_PORTS-1:0]                early_lead_take;
  logic  [NUM_PORTS-1:0][  GROUP_W-1:0] early_lead_group;
  logic                                 unused_lead_take;
  logic  [  GROUP_W-1:0]                direct_group;
  head_t                                direct_head;
  logic  [  FRAME_W-1:0]                direct_bytes;
  logic                                 direct_jump;
  logic  [  STAMP_W-1:0]                direct_target;

  assign early_present = record_valid && record.head.valid && (record.kind == GROUP_EV_SERVED);

  // A registered candidate of the group can still be decided or armed in
  // this cycle, although the quarantine keeps it out of the next choice
  assign port_integ_group_busy = table_group_busy || (cand_valid_q[port_of(
      integ_port_busy_group
  )] && (cand_group_q[port_of(
      integ_port_busy_group
  )] == integ_port_busy_group));
  assign early_load = early_present && update_start_s0 && !update_error_s0;

  // Read only by the bound checker
  assign unused_lead_take = ^{early_lead_take, early_lead_group};

  // A dropped re-head never becomes the fresh group
  assign update_kept_s4 = update_valid_s4 && !update_drop_s4;

  vhq_port_recent #(
      .NUM_PORTS      (NUM_PORTS),
      .GROUPS_PER_PORT(GROUPS_PER_PORT),
      .LOCAL_W        (LOCAL_W),
      .FRAME_W        (FRAME_W)
  ) u_recent (
      .clk                 (clk),
      .rst_n               (rst_n),
      .port_vtime          (port_vtime_q),
      .port_vtime_stale    (vtime_stale),
      .group_settled       (group_settled),
      .update_write        (update_write),
      .update_present_s0   (early_present),
      .update_early_s0     (early_load),
      .update_group_s0     (head_group),
      .update_head_s0      (record.head),
      .update_bank_s0      (record.cfg_bank),
      .update_start_s0     (update_head_start_s0),
      .update_eligible_s0  (update_eligible_s0),
      .update_activate_s1  (update_activate_s1),
      .update_group_s1     (update_group_s1),
      .update_head_s1      (update_head_s1),
      .update_start_s1     (update_start_s1),
      .update_eligible_s1  (update_eligible_s1),
      .update_valid_s2     (update_valid_s2),
      .update_group_s2     (update_group_s2),
      .update_bank_s2      (update_bank_s2),
      .update_recip_s2     (update_recip_s2),
      .active_bank         (active_bank),
      .bank_busy           (port_reconf_bank_busy),
      .update_valid_s4     (update_kept_s4),
      .update_s4           (update_s4),
      .update_start_s4     (update_start_s4),
      .update_finish_s4    (update_finish_s4),
      .port_allowed        (port_allowed),
      .port_open           (pace_port_open),
      .select_best_valid   (select_best_valid),
      .select_best_index   (select_best_index),
      .select_best_tier    (select_best_tier),
      .select_best_finish  (select_best_finish),
      .select_busy_valid   (select_busy_valid),
      .select_busy_index   (select_busy_index),
      .select_busy_tier    (select_busy_tier),
      .select_busy_finish  (select_busy_finish),
      .select_first_valid  (select_first_valid),
      .select_first_index  (select_first_index),
      .select_first_tier   (select_first_tier),
      .select_first_start  (select_first_start),
      .select_first_tie    (select_first_tie),
      .select_tier_eligible(select_tier_eligible),
      .table_state         (group_q),
      .table_update_pending(group_update_pending_q),
      .table_idle_free     (group_idle_free),
      .table_servable      (group_servable),
      .table_upcoming      (group_upcoming),
      .table_unsettled     (group_unsettled),
      .table_selectable    (group_selectable),
      .table_shaped        (shaped_or_held),
      .table_quarantine    (integ_port_quarantine),
      .cand_ready_q        (cand_ready_q),
      .cand_valid_q        (cand_valid_q),
      .cand_group_q        (cand_group_q),
      .cand_head_q         (cand_head_q),
      .cand_bytes_q        (cand_bytes_q),
      .cand_jump_q         (cand_jump_q),
      .cand_target_q       (cand_target_q),
      .early_lead_take     (early_lead_take),
      .early_lead_group    (early_lead_group),
      .direct_ready        (direct_ready),
      .direct_group        (direct_group),
      .direct_head         (direct_head),
      .direct_bytes        (direct_bytes),
      .direct_jump         (direct_jump),
      .direct_target       (direct_target)
  );

  // ---------------------------------------------------------------------------
  // Port arbiter and decision
  // ---------------------------------------------------------------------------

  logic                                  decide_fire;
  logic  [PORT_INDEX_W-1:0]              arb_port;
  logic  [   NUM_PORTS-1:0]              decide_ready;
  logic  [   NUM_PORTS-1:0][GROUP_W-1:0] decide_group;
  head_t [   NUM_PORTS-1:0]              decide_head;
  logic  [   NUM_PORTS-1:0][FRAME_W-1:0] decide_bytes;
  logic  [   NUM_PORTS-1:0]              decide_jump;
  logic  [   NUM_PORTS-1:0][STAMP_W-1:0] decide_target;
  logic  [   NUM_PORTS-1:0]              arm_lock;
  logic  [   NUM_PORTS-1:0]              arm_release;
  logic  [   NUM_PORTS-1:0]              arm_held;
  logic  [   NUM_PORTS-1:0]              arm_ready_q;
  logic  [   NUM_PORTS-1:0][GROUP_W-1:0] arm_group_q;
  head_t [   NUM_PORTS-1:0]              arm_head_q;
  logic  [   NUM_PORTS-1:0][FRAME_W-1:0] arm_bytes_q;
  logic  [   NUM_PORTS-1:0]              arm_jump_q;
  logic  [   NUM_PORTS-1:0][STAMP_W-1:0] arm_target_q;

  logic  [   NUM_PORTS-1:0]              direct_take;

  // Armed commands go ahead of every other decision. The direct early group
  // is taken only on an ungated port with no candidate registered, so that
  // neither the fit check nor the arming ever sees it.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      direct_take[p] = direct_ready[p] && !cand_ready_q[p] && !gate_gated_q[p] && !arm_held[p];
      if (arm_ready_q != '0) begin
        decide_ready[p] = arm_ready_q[p];
      end else begin
        decide_ready[p] = (cand_ready_q[p] && gate_fit_pass[p] && !arm_held[p]) || direct_take[p];
      end
      decide_group[p]  = arm_held[p] ? arm_group_q[p] : direct_take[p] ? direct_group : cand_group_q[p];
      decide_head[p] = arm_held[p] ? arm_head_q[p] : direct_take[p] ? direct_head : cand_head_q[p];
      decide_bytes[p]  = arm_held[p] ? arm_bytes_q[p] : direct_take[p] ? direct_bytes : cand_bytes_q[p];
      decide_jump[p] = arm_held[p] ? arm_jump_q[p] : direct_take[p] ? direct_jump : cand_jump_q[p];
      decide_target[p] = arm_held[p] ? arm_target_q[p] :
          direct_take[p] ? direct_target : cand_target_q[p];
    end
  end

  // Arming locks the group and withdrawal unlocks it
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [PORT_INDEX_W-1:0] port;

      port = port_of(GROUP_W'(g));
      table_lock[g] = decide_lock[g] || (arm_lock[port] && (arm_group_q[port] == GROUP_W'(g)));
      table_unlock[g] = arm_release[port] && (arm_group_q[port] == GROUP_W'(g));
    end
  end

  vhq_port_decide #(
      .NUM_PORTS      (NUM_PORTS),
      .GROUPS_PER_PORT(GROUPS_PER_PORT),
      .PORT_INDEX_W   (PORT_INDEX_W)
  ) u_decide (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_enable          (sched_enable),
      .active_bank           (active_bank),
      .port_xoff             (port_xoff),
      .cand_ready_q          (decide_ready),
      .cand_group_q          (decide_group),
      .cand_head_q           (decide_head),
      .cand_jump_q           (decide_jump),
      .cand_target_q         (decide_target),
      .pace_port_earlier_q   (pace_port_earlier_q),
      .decide_armed          (arm_ready_q != '0),
      .decide_fire           (decide_fire),
      .arb_port              (arb_port),
      .decide_lock           (decide_lock),
      .vtime_add_valid_q     (vtime_add_valid_q),
      .vtime_add_port_q      (vtime_add_port_q),
      .vtime_add_length_q    (vtime_add_length_q),
      .vtime_add_jump_q      (vtime_add_jump_q),
      .vtime_add_target_q    (vtime_add_target_q),
      .port_csel_serve_valid (port_csel_serve_valid),
      .port_csel_serve_ready (port_csel_serve_ready),
      .port_csel_serve       (port_csel_serve),
      .port_qtab_decide_valid(port_qtab_decide_valid),
      .port_qtab_decide_ready(port_qtab_decide_ready),
      .port_qtab_decide      (port_qtab_decide),
      .port_qtab_decide_armed(port_qtab_decide_armed)
  );

  // ---------------------------------------------------------------------------
  // Pacing
  // ---------------------------------------------------------------------------

  logic [NUM_PORTS-1:0] port_waiting;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_waiting[p] = 1'b0;
      for (int i = 0; i < GROUPS_PER_PORT; i++) begin
        port_waiting[p] |= group_q[p*GROUPS_PER_PORT+i].backlogged;
      end
    end
  end

  vhq_port_pace #(
      .NUM_PORTS   (NUM_PORTS),
      .PORT_INDEX_W(PORT_INDEX_W),
      .PACE_W      (PACE_W),
      .FRAME_W     (FRAME_W)
  ) u_pace (
      .clk                (clk),
      .rst_n              (rst_n),
      .tod_ns             (tod_ns),
      .active_bank        (active_bank),
      .reconf_port_cfg    (reconf_port_cfg),
      .decide_pace_fire   (decide_fire),
      .decide_pace_port   (arb_port),
      .decide_pace_bytes  (decide_bytes[arb_port]),
      .pace_port_gated    (gate_gated_q),
      .pace_port_waiting  (port_waiting),
      .pace_port_open     (pace_port_open),
      .pace_port_earlier_q(pace_port_earlier_q),
      .pace_port_time_q   (pace_port_time_q)
  );

  // ---------------------------------------------------------------------------
  // Gates
  // ---------------------------------------------------------------------------

  if (GATES_EN != 0) begin : g_gates
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gate_open_q <= '1;
        gate_lead_q <= '0;
        gate_hold_q <= '0;
        gate_shut_q <= '0;
        gate_kept_q <= '1;
      end else begin
        gate_open_q <= gate_port_open | gate_port_preview;
        gate_lead_q <= gate_port_lead;
        gate_hold_q <= gate_port_hold;
        gate_shut_q <= gate_port_shut;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (!gate_hold_q[p]) gate_kept_q[p] <= gate_open_q[p] | gate_lead_q[p];
        end
      end
    end

    vhq_port_gate #(
        .NUM_PORTS      (NUM_PORTS),
        .GROUPS_PER_PORT(GROUPS_PER_PORT),
        .PORT_INDEX_W   (PORT_INDEX_W),
        .GTIME_W        (GATE_TIME_W),
        .FRAME_W        (FRAME_W)
    ) u_gate (
        .clk                  (clk),
        .rst_n                (rst_n),
        .tod_ns               (tod_ns),
        .active_bank          (active_bank),
        .reconf_port_cfg      (reconf_port_cfg),
        .gate_port_gated      (gate_port_gated),
        .gate_port_open_time  (gate_port_open_time),
        .gate_port_close_time (gate_port_close_time),
        .port_gate_fit_valid  (port_gate_fit_valid),
        .port_gate_fit_port   (port_gate_fit_port),
        .port_gate_fit_class  (port_gate_fit_class),
        .port_gate_fit_length (port_gate_fit_length),
        .port_gate_fit_rate   (port_gate_fit_rate),
        .port_gate_fit_latency(port_gate_fit_latency),
        .port_gate_fit_now    (port_gate_fit_now),
        .gate_port_fit_valid  (gate_port_fit_valid),
        .gate_port_fit        (gate_port_fit),
        .gate_port_fit_port   (gate_port_fit_port),
        .gate_port_fit_class  (gate_port_fit_class),
        .cand_ready_q         (cand_ready_q),
        .cand_valid_q         (cand_valid_q),
        .cand_group_q         (cand_group_q),
        .cand_head_q          (cand_head_q),
        .cand_bytes_q         (cand_bytes_q),
        .cand_jump_q          (cand_jump_q),
        .cand_target_q        (cand_target_q),
        .decide_fire          (decide_fire),
        .arb_port             (arb_port),
        .gate_open_q          (gate_open_q),
        .gate_lead_q          (gate_lead_q),
        .gate_hold_q          (gate_hold_q),
        .gate_shut_q          (gate_shut_q),
        .gate_port_preview    (gate_port_preview),
        .pfc_pause_q          (pfc_pause_q),
        .port_xoff            (port_xoff),
        .pace_port_open       (pace_port_open),
        .gate_gated_q         (gate_gated_q),
        .gate_fit_pass        (gate_fit_pass),
        .group_fit_block_q    (group_fit_block_q),
        .group_fit_cls_q      (group_fit_cls_q),
        .gate_yield_q         (gate_yield_q),
        .arm_lock             (arm_lock),
        .arm_release          (arm_release),
        .arm_held             (arm_held),
        .arm_ready_q          (arm_ready_q),
        .arm_group_q          (arm_group_q),
        .arm_head_q           (arm_head_q),
        .arm_bytes_q          (arm_bytes_q),
        .arm_jump_q           (arm_jump_q),
        .arm_target_q         (arm_target_q)
    );
  end else begin : g_no_gates
    logic unused_gates;

    assign gate_open_q = '1;
    assign gate_lead_q = '0;
    assign gate_yield_q = '0;
    assign gate_hold_q = '0;
    assign gate_shut_q = '0;
    assign gate_kept_q = '1;
    assign gate_gated_q = '0;
    assign arm_lock = '0;
    assign arm_release = '0;
    assign arm_held = '0;
    assign arm_ready_q = '0;
    assign arm_group_q = '0;
    assign arm_head_q = '0;
    assign arm_bytes_q = '0;
    assign arm_jump_q = '0;
    assign arm_target_q = '0;
    assign gate_fit_pass = '1;
    assign group_fit_block_q = '0;
    assign group_fit_cls_q = '0;
    assign port_gate_fit_valid = 1'b0;
    assign port_gate_fit_port = '0;
    assign port_gate_fit_class = '0;
    assign port_gate_fit_length = '0;
    assign port_gate_fit_rate = RATE_100M;
    assign port_gate_fit_latency = '0;
    assign port_gate_fit_now = '0;
    assign unused_gates = ^{cand_valid_q, gate_port_gated, gate_port_hold, gate_port_shut,
                            gate_port_preview, gate_port_open, gate_port_lead, gate_port_open_time,
                            gate_port_close_time, gate_port_fit_valid, gate_port_fit,
                            gate_port_fit_port, gate_port_fit_class, gate_shut_q};
  end

  // ---------------------------------------------------------------------------
  // Reselects
  // ---------------------------------------------------------------------------

  logic [GROUP_W-1:0] reselect_group;
  logic [CLASSES-1:0] reselect_excluded;

  // A reselect of a group whose head was refused leaves out the refused class
  assign reselect_excluded = group_fit_block_q[row_of(
      reselect_group
  )] ? CLASSES'(1) << group_fit_cls_q[row_of(
      reselect_group
  )] : '0;

  vhq_port_reselect #(
      .NUM_PORTS      (NUM_PORTS),
      .GROUPS_PER_PORT(GROUPS_PER_PORT)
  ) u_reselect (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .active_bank             (active_bank),
      .group_reselect_need     (group_reselect_need),
      .cand_ready              (cand_ready_q),
      .cand_group              (cand_group_q),
      .port_allowed            (port_allowed),
      .reselect_excluded       (reselect_excluded),
      .reselect_sub            (group_q[row_of(reselect_group)].head.sub),
      .reselect_group          (reselect_group),
      .reselect_issue          (reselect_issue),
      .port_csel_reselect_valid(port_csel_reselect_valid),
      .port_csel_reselect_ready(port_csel_reselect_ready),
      .port_csel_reselect      (port_csel_reselect)
  );

  // ---------------------------------------------------------------------------
  // Group state readout
  // ---------------------------------------------------------------------------

  vhq_port_readout #(
      .NUM_PORTS      (NUM_PORTS),
      .GROUPS_PER_PORT(GROUPS_PER_PORT),
      .PACE_W         (PACE_W)
  ) u_readout (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_port_ind_valid    (csr_port_ind_valid),
      .csr_port_ind          (csr_port_ind),
      .group_q               (group_q),
      .group_backlog_mask    (group_backlog_mask),
      .group_blocked         (group_blocked),
      .group_update_pending_q(group_update_pending_q),
      .group_settled         (group_settled),
      .port_vtime_q          (port_vtime_q),
      .pace_port_time_q      (pace_port_time_q),
      .port_csr_ind_valid    (port_csr_ind_valid),
      .port_csr_ind          (port_csr_ind)
  );

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_errlog_valid <= 1'b0;
      port_errlog_rec   <= '0;
    end else begin
      port_errlog_valid      <= update_error_s0 || backlog_error;
      port_errlog_rec.source <= SRC_PORT;
      port_errlog_rec.ram    <= '0;
      if (update_error_s0) begin
        port_errlog_rec.cause <= update_error_range_s0 ? ERR_QUEUE_RANGE : ERR_GROUP_EVENT;
        port_errlog_rec.index <= QUEUE_W'(record.group);
      end else begin
        port_errlog_rec.cause <= backlog_in_range ? ERR_COUNT_OVERFLOW : ERR_QUEUE_RANGE;
        port_errlog_rec.index <= QUEUE_W'(backlog_error_group);
      end
    end
  end

endmodule
