// =============================================================================
// vhq_port_chk.sv
// Assertions for the group and port stage
// =============================================================================

module vhq_port_chk
  import vhq_pkg::*;
  import vhq_stamp_pkg::*;
  import vhq_port_pkg::*;
#(
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic         [                NUM_PORTS-1:0]                port_xoff,
    input logic                                                        sched_enable,
    input logic                                                        port_csel_serve_valid,
    input logic                                                        port_csel_serve_ready,
    input decide_t                                                     port_csel_serve,
    input logic                                                        port_qtab_decide_valid,
    input logic                                                        port_qtab_decide_ready,
    input decide_t                                                     port_qtab_decide,
    input logic                                                        port_csel_reselect_valid,
    input logic                                                        port_csel_reselect_ready,
    input reselect_t                                                   port_csel_reselect,
    input logic                                                        dwrr_port_head_valid,
    input logic                                                        dwrr_port_head_ready,
    input group_head_t                                                 dwrr_port_head,
    input logic                                                        record_valid,
    input group_head_t                                                 record,
    input logic                                                        update_start_s0,
    input logic                                                        update_error_s0,
    input logic                                                        update_valid_s4,
    input update_t                                                     update_s4,
    input logic                                                        decide_fire,
    input logic         [        $clog2(NUM_PORTS)-1:0]                arb_port,
    input logic         [                NUM_PORTS-1:0][  GROUP_W-1:0] decide_group,
    input head_t        [                NUM_PORTS-1:0]                decide_head,
    input logic         [                NUM_PORTS-1:0]                arm_held,
    input logic                                                        port_qtab_decide_armed,
    input logic         [                NUM_PORTS-1:0][  CLASSES-1:0] gate_open_q,
    input logic         [                NUM_PORTS-1:0][  CLASSES-1:0] gate_lead_q,
    input logic         [                NUM_PORTS-1:0][  CLASSES-1:0] gate_yield_q,
    input logic         [                NUM_PORTS-1:0]                gate_gated_q,
    input logic         [                NUM_PORTS-1:0]                gate_shut_q,
    input group_state_t [NUM_PORTS*GROUPS_PER_PORT-1:0]                group_q,
    input logic         [                NUM_PORTS-1:0][  VTIME_W-1:0] port_vtime_q,
    input logic         [                    TOD_W-1:0]                tod_ns,
    input logic                                                        active_bank,
    input port_cfg_t    [                          1:0][NUM_PORTS-1:0] reconf_port_cfg,
    input logic         [                NUM_PORTS-1:0][         31:0] pace_port_time_q,
    input logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]                group_fit_block_q,
    input logic         [NUM_PORTS*GROUPS_PER_PORT-1:0][  CLASS_W-1:0] group_fit_cls_q,
    input logic                                                        port_gate_fit_valid,
    input logic         [                   PORT_W-1:0]                port_gate_fit_port,
    input logic                                                        gate_port_fit_valid,
    input logic         [                   PORT_W-1:0]                gate_port_fit_port,
    input logic                                                        shaper_port_answer_valid,
    input logic         [                  GROUP_W-1:0]                shaper_port_mark_group,
    input logic         [NUM_PORTS*GROUPS_PER_PORT-1:0][          2:0] answer_owed_q,
    input logic         [                NUM_PORTS-1:0]                early_lead_take,
    input logic         [                NUM_PORTS-1:0][  GROUP_W-1:0] early_lead_group,
    input logic         [                NUM_PORTS-1:0][  STAMP_W-1:0] select_best_finish,
    input logic                                                        update_kept_s4,
    input logic         [                  STAMP_W-1:0]                update_finish_s4
);

  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT;
  localparam int unsigned LOCAL_W = $clog2(GROUPS_PER_PORT);

  logic decide_transfer;
  logic serve_transfer;
  logic served_taken;

  assign decide_transfer = port_qtab_decide_valid && port_qtab_decide_ready;
  assign serve_transfer  = port_csel_serve_valid && port_csel_serve_ready;
  assign served_taken    = update_start_s0 && (record.kind == GROUP_EV_SERVED);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  property stream_holds(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  decide_hold :
  assert property (stream_holds(port_qtab_decide_valid, port_qtab_decide_ready, port_qtab_decide));

  serve_hold :
  assert property (stream_holds(port_csel_serve_valid, port_csel_serve_ready, port_csel_serve));

  reselect_hold :
  assert property (stream_holds(
      port_csel_reselect_valid, port_csel_reselect_ready, port_csel_reselect
  ));

  head_hold :
  assume property (stream_holds(dwrr_port_head_valid, dwrr_port_head_ready, dwrr_port_head));

  // The input buffer presents a record until it is taken
  record_hold :
  assert property (stream_holds(record_valid, update_start_s0 || update_error_s0, record));

  // ---------------------------------------------------------------------------
  // Decision rules
  // ---------------------------------------------------------------------------

  // Armed commands of ports opening together follow each other
  decide_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_transfer |=> !decide_transfer || port_qtab_decide_armed);

  serve_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    serve_transfer |=> !serve_transfer || port_qtab_decide_armed);

  // ---------------------------------------------------------------------------
  // Order of the two streams
  // ---------------------------------------------------------------------------
  // Each decision is taken once by each stream, by the class selector first
  // or in the same cycle.

  logic [1:0] serve_ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serve_ahead_q <= '0;
    end else begin
      serve_ahead_q <= serve_ahead_q + 2'(serve_transfer) - 2'(decide_transfer);
    end
  end

  view_after_serve :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_transfer |-> (serve_ahead_q == 2'd1) || ((serve_ahead_q == 2'd0) && serve_transfer));

  serve_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) serve_transfer |-> serve_ahead_q == 2'd0);

  same_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_qtab_decide_valid && port_csel_serve_valid |-> port_qtab_decide == port_csel_serve);

  decide_fire_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_fire |=> !decide_fire || arm_held[arb_port]);

  decide_not_xoff :
  assert property (@(posedge clk) disable iff (!rst_n) decide_fire |-> !port_xoff[arb_port]);

  decide_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) decide_fire |-> sched_enable);

  // The candidate was registered before the last decision locked its group,
  // so this holds only through the two-cycle spacing. An armed command holds
  // the lock of its group from the arming.
  decide_group_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_fire |-> !group_q[decide_group[arb_port]].locked || arm_held[arb_port]);

  // ---------------------------------------------------------------------------
  // Re-heads
  // ---------------------------------------------------------------------------
  // A RESELECT record that reaches the table write of a locked group is a
  // re-head met by a decision, and leaves the head and finish of that
  // decision in place.

  logic                       rehead_locked;
  logic                       rehead_locked_q;
  logic         [GROUP_W-1:0] rehead_group_q;
  group_state_t               rehead_state_q;

  assign rehead_locked = update_valid_s4 && (update_s4.kind == GROUP_EV_RESELECT) &&
                         group_q[update_s4.group].locked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rehead_locked_q <= 1'b0;
      rehead_group_q  <= '0;
      rehead_state_q  <= '0;
    end else begin
      rehead_locked_q <= rehead_locked;
      if (rehead_locked) begin
        rehead_group_q <= update_s4.group;
        rehead_state_q <= group_q[update_s4.group];
      end
    end
  end

  rehead_locked_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    rehead_locked_q |-> (group_q[rehead_group_q].head == rehead_state_q.head) &&
                        (group_q[rehead_group_q].finish == rehead_state_q.finish) &&
                        (group_q[rehead_group_q].start == rehead_state_q.start));

  decide_port_of_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_qtab_decide_valid |->
      (32'(port_qtab_decide.group >> LOCAL_W) == 32'(port_qtab_decide.port)) &&
      (32'(port_qtab_decide.group) < 32'(NUM_GROUPS)));

  // ---------------------------------------------------------------------------
  // Lead window
  // ---------------------------------------------------------------------------
  // The window reaches the compare a few cycles after a change, so the
  // largest window of the last LEAD_CYCLES cycles is allowed.

  localparam int unsigned LEAD_CYCLES = 5;
  localparam int unsigned PACE_W = 32;

  logic [LEAD_CYCLES-1:0][NUM_PORTS-1:0][LATENCY_NS_W-1:0] lead_hist_q;
  logic [NUM_PORTS-1:0][LATENCY_NS_W-1:0] lead_largest;
  logic [PACE_W-1:0] lead_limit_ps;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_hist_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        lead_hist_q[0][p] <= reconf_port_cfg[active_bank][p].lead_window_ns;
      end
      for (int k = 1; k < LEAD_CYCLES; k++) begin
        lead_hist_q[k] <= lead_hist_q[k-1];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      lead_largest[p] = reconf_port_cfg[active_bank][p].lead_window_ns;
      for (int k = 0; k < LEAD_CYCLES; k++) begin
        if (lead_hist_q[k][p] > lead_largest[p]) lead_largest[p] = lead_hist_q[k][p];
      end
    end
    lead_limit_ps = PACE_W'(tod_ns * 64'd1000) + PACE_W'(lead_largest[arb_port]) * PACE_W'(1000);
  end

  // A paced time left behind by a step of tod_ns is more than 2^31 ps behind
  // until the port is pulled up, so the check skips the few cycles after a
  // step of 2^20 ns or more. Such a paced time is behind tod_ns in any case.
  localparam int unsigned STEP_CYCLES = 8;
  localparam int unsigned STEP_NS_LOG = 20;

  logic [      TOD_W-1:0] step_tod_q;
  logic [STEP_CYCLES-1:0] step_hist_q;
  logic [      TOD_W-1:0] step_advance;
  logic                   step_now;

  assign step_advance = tod_ns - step_tod_q;
  assign step_now     = |step_advance[TOD_W-1:STEP_NS_LOG];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_tod_q  <= '0;
      step_hist_q <= '0;
    end else begin
      step_tod_q  <= tod_ns;
      step_hist_q <= {step_hist_q[STEP_CYCLES-2:0], step_now};
    end
  end

  // The paced time before the new frame is within the window of tod_ns
  decide_within_lead :
  assert property (@(posedge clk) disable iff (!rst_n) decide_fire && !step_now && (step_hist_q == '0) |->
      stamp_not_after(
      pace_port_time_q[arb_port], lead_limit_ps
  ));

  // ---------------------------------------------------------------------------
  // One decision in flight per group
  // ---------------------------------------------------------------------------

  logic [NUM_GROUPS-1:0] group_in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_in_flight_q <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (decide_fire && (32'(decide_group[arb_port]) == 32'(g))) begin
          group_in_flight_q[g] <= 1'b1;
        end else if (served_taken && (32'(record.group) == 32'(g))) begin
          group_in_flight_q[g] <= 1'b0;
        end
      end
    end
  end

  decide_group_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_fire |-> !group_in_flight_q[decide_group[arb_port]]);

  // ---------------------------------------------------------------------------
  // Gates
  // ---------------------------------------------------------------------------

  decide_not_fit_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_fire |-> !(group_fit_block_q[decide_group[arb_port]] &&
                      (group_fit_cls_q[decide_group[arb_port]] == decide_head[arb_port].cls)));

  // Only an open class is decided, armed or not
  decide_class_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_fire |-> gate_open_q[arb_port][decide_head[arb_port].cls] || arm_held[arb_port]);

  // A port shut after a time step decides nothing
  decide_not_shut :
  assert property (@(posedge clk) disable iff (!rst_n) decide_fire |-> !gate_shut_q[arb_port]);

  // An armed port decides nothing but its armed command
  decide_armed_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_fire && arm_held[arb_port] |-> group_q[decide_group[arb_port]].locked);

  // A class yields the head choice only on a gated port, to another class
  // of the port in its lead
  logic [NUM_PORTS-1:0][CLASSES-1:0] yield_allowed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      yield_allowed_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < CLASSES; c++) begin
          yield_allowed_q[p][c] <= gate_gated_q[p] && ((gate_lead_q[p] & ~(CLASSES'(1) << c)) != '0);
        end
      end
    end
  end

  yield_to_lead :
  assert property (@(posedge clk) disable iff (!rst_n) (gate_yield_q & ~yield_allowed_q) == '0);

  // One fit check per port at a time, and no answer without its request
  logic [NUM_PORTS-1:0] fit_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_open_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_gate_fit_valid && (32'(port_gate_fit_port) == 32'(p))) begin
          fit_open_q[p] <= 1'b1;
        end else if (gate_port_fit_valid && (32'(gate_port_fit_port) == 32'(p))) begin
          fit_open_q[p] <= 1'b0;
        end
      end
    end
  end

  fit_request_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_gate_fit_valid |-> !fit_open_q[port_gate_fit_port]);

  fit_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    gate_port_fit_valid |-> fit_open_q[gate_port_fit_port]);

  // ---------------------------------------------------------------------------
  // Virtual time
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_vtime
    vtime_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n) !ext_before(
        port_vtime_q[p], $past(port_vtime_q[p])
    ));
  end

  // ---------------------------------------------------------------------------
  // Early group taken by the lead of its span
  // ---------------------------------------------------------------------------
  // Its record is written one to three cycles later, and the finish it is
  // given must order strictly before the best eligible finish it was taken
  // over. A group has one record in the stamp pipeline at a time.

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_lead
    property lead_exact;
      logic [GROUP_W-1:0] group
      ;
      logic [STAMP_W-1:0] best;
      @(posedge clk) disable iff (!rst_n) (early_lead_take[p],
      group = early_lead_group[p]
      ,
      best = select_best_finish[p]
      ) |-> ##[1:3] (update_kept_s4 && (update_s4.group == group) && stamp_before(
          update_finish_s4, best
      ));
    endproperty

    early_lead_exact :
    assert property (lead_exact)
    else $error("port %0d took an early group whose finish does not lead the best eligible one", p);
  end

  // ---------------------------------------------------------------------------
  // Shaper answers owed
  // ---------------------------------------------------------------------------

  answer_owed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   port_qtab_decide_valid && port_qtab_decide_ready |->
                   answer_owed_q[port_qtab_decide.group] != '1)
  else $error("answers owed to group %0d overflow", $sampled(port_qtab_decide.group));

  answer_owed_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   shaper_port_answer_valid |-> answer_owed_q[shaper_port_mark_group] != '0 ||
                   (port_qtab_decide_valid && port_qtab_decide_ready &&
                    (port_qtab_decide.group == shaper_port_mark_group)))
  else $error("answer for group %0d with no decision owed", $sampled(shaper_port_mark_group));

endmodule
