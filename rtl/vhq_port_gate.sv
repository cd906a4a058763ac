// =============================================================================
// vhq_port_gate.sv
// Fit checks and fit blocks of gated ports
// =============================================================================

module vhq_port_gate
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16,
    parameter int unsigned PORT_INDEX_W    = 4,
    parameter int unsigned GTIME_W         = 32,
    parameter int unsigned FRAME_W         = LEN_W + 1,
    parameter int unsigned NUM_GROUPS      = NUM_PORTS * GROUPS_PER_PORT
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic      [       TOD_W-1:0]                             tod_ns,
    input  logic                                                     active_bank,
    input  port_cfg_t [             1:0][NUM_PORTS-1:0]              reconf_port_cfg,
    // gate unit windows
    input  logic      [   NUM_PORTS-1:0]                             gate_port_gated,
    input  logic      [   NUM_PORTS-1:0][  CLASSES-1:0][GTIME_W-1:0] gate_port_open_time,
    input  logic      [   NUM_PORTS-1:0][  CLASSES-1:0][GTIME_W-1:0] gate_port_close_time,
    // fit request and answer
    output logic                                                     port_gate_fit_valid,
    output logic      [      PORT_W-1:0]                             port_gate_fit_port,
    output logic      [     CLASS_W-1:0]                             port_gate_fit_class,
    output logic      [       LEN_W-1:0]                             port_gate_fit_length,
    output rate_e                                                    port_gate_fit_rate,
    output logic      [LATENCY_NS_W-1:0]                             port_gate_fit_latency,
    output logic      [     GTIME_W-1:0]                             port_gate_fit_now,
    input  logic                                                     gate_port_fit_valid,
    input  logic                                                     gate_port_fit,
    input  logic      [      PORT_W-1:0]                             gate_port_fit_port,
    input  logic      [     CLASS_W-1:0]                             gate_port_fit_class,
    // candidates and decisions
    input  logic      [   NUM_PORTS-1:0]                             cand_ready_q,
    input  logic      [   NUM_PORTS-1:0]                             cand_valid_q,
    input  logic      [   NUM_PORTS-1:0][  GROUP_W-1:0]              cand_group_q,
    input  head_t     [   NUM_PORTS-1:0]                             cand_head_q,
    input  logic      [   NUM_PORTS-1:0][  FRAME_W-1:0]              cand_bytes_q,
    input  logic      [   NUM_PORTS-1:0]                             cand_jump_q,
    input  logic      [   NUM_PORTS-1:0][  STAMP_W-1:0]              cand_target_q,
    input  logic                                                     decide_fire,
    input  logic      [PORT_INDEX_W-1:0]                             arb_port,
    // port state at the opening
    input  logic      [   NUM_PORTS-1:0][  CLASSES-1:0]              gate_open_q,
    input  logic      [   NUM_PORTS-1:0][  CLASSES-1:0]              gate_lead_q,
    input  logic      [   NUM_PORTS-1:0]                             gate_hold_q,
    input  logic      [   NUM_PORTS-1:0]                             gate_shut_q,
    input  logic      [   NUM_PORTS-1:0][  CLASSES-1:0]              gate_port_preview,
    input  logic      [   NUM_PORTS-1:0][  CLASSES-1:0]              pfc_pause_q,
    input  logic      [   NUM_PORTS-1:0]                             port_xoff,
    input  logic      [   NUM_PORTS-1:0]                             pace_port_open,
    // to the decision
    output logic      [   NUM_PORTS-1:0]                             gate_gated_q,
    output logic      [   NUM_PORTS-1:0]                             gate_fit_pass,
    output logic      [  NUM_GROUPS-1:0]                             group_fit_block_q,
    output logic      [  NUM_GROUPS-1:0][  CLASS_W-1:0]              group_fit_cls_q,
    output logic      [   NUM_PORTS-1:0][  CLASSES-1:0]              gate_yield_q,
    // armed commands
    output logic      [   NUM_PORTS-1:0]                             arm_lock,
    output logic      [   NUM_PORTS-1:0]                             arm_release,
    output logic      [   NUM_PORTS-1:0]                             arm_held,
    output logic      [   NUM_PORTS-1:0]                             arm_ready_q,
    output logic      [   NUM_PORTS-1:0][  GROUP_W-1:0]              arm_group_q,
    output head_t     [   NUM_PORTS-1:0]                             arm_head_q,
    output logic      [   NUM_PORTS-1:0][  FRAME_W-1:0]              arm_bytes_q,
    output logic      [   NUM_PORTS-1:0]                             arm_jump_q,
    output logic      [   NUM_PORTS-1:0][  STAMP_W-1:0]              arm_target_q
);

  // A check is made for a start FIT_AHEAD_NS after the request, and its pass
  // is dropped once the time of day has moved FIT_LIFE_NS, so a decision
  // taken from a pass never starts later than the start that was checked. The
  // difference covers the four cycles by which the age compare lags tod_ns.
  localparam logic [GTIME_W-1:0] FIT_AHEAD_NS = GTIME_W'(64);
  localparam logic [GTIME_W-1:0] FIT_LIFE_NS = GTIME_W'(32);

  // The age of a pass is kept in AGE_W bits. It is compared in every cycle
  // while the pass lasts and grows by at most 3 ns a cycle, so it cannot wrap
  // before the pass is dropped.
  localparam int unsigned AGE_W = 8;

  // An armed frame is checked for a start ARM_SLACK_NS after its opening, and
  // it is withdrawn once the time of day passes its issue time by
  // ARM_LATE_NS. The gap covers the two cycles by which the compare lags
  // tod_ns. The late limit lets the sixteenth of sixteen ports opening
  // together issue at one command per cycle.
  //
  // The armed decision is taken ARM_EARLY_NS before the issue time. The
  // compare lags tod_ns by two cycles (at least 4 ns) and a decision reaches
  // the dequeue output three cycles (7 ns) later at the earliest, so the
  // command never leaves before the opening and usually leaves within a
  // cycle of it.
  localparam logic [LATENCY_NS_W-1:0] ARM_SLACK_NS = LATENCY_NS_W'(64);
  localparam logic [GTIME_W-1:0] ARM_EARLY_NS = GTIME_W'(10);
  localparam logic [GTIME_W-1:0] ARM_LATE_NS = GTIME_W'(56);

  typedef enum logic [1:0] {
    FIT_IDLE  = 2'd0,
    FIT_WAIT  = 2'd1,
    FIT_PASS  = 2'd2,
    FIT_ARMED = 2'd3
  } fit_state_e;

  fit_state_e [   NUM_PORTS-1:0]                   fit_state_q;
  logic       [   NUM_PORTS-1:0]                   fit_arming_q;
  logic       [   NUM_PORTS-1:0][     GROUP_W-1:0] fit_group_q;
  head_t      [   NUM_PORTS-1:0]                   fit_head_q;
  logic       [   NUM_PORTS-1:0][     FRAME_W-1:0] fit_bytes_q;
  rate_e      [   NUM_PORTS-1:0]                   fit_rate_q;
  logic       [   NUM_PORTS-1:0][LATENCY_NS_W-1:0] fit_latency_q;
  logic       [   NUM_PORTS-1:0][       AGE_W-1:0] fit_tod_q;
  logic       [   NUM_PORTS-1:0][     GTIME_W-1:0] fit_open_q;
  logic       [   NUM_PORTS-1:0][     GTIME_W-1:0] fit_close_q;
  logic       [   NUM_PORTS-1:0][       AGE_W-1:0] fit_age_q;
  logic       [   NUM_PORTS-1:0]                   fit_same_q;
  logic       [   NUM_PORTS-1:0]                   fit_pass_q;
  logic       [   NUM_PORTS-1:0]                   fit_pass_seen_q;
  logic       [   NUM_PORTS-1:0]                   cand_match;
  logic       [   NUM_PORTS-1:0]                   cand_arming;
  logic       [   NUM_PORTS-1:0]                   cand_blocked_q;
  logic       [   NUM_PORTS-1:0]                   refused_q;
  logic       [   NUM_PORTS-1:0]                   pass_lost;
  logic       [   NUM_PORTS-1:0]                   fit_want;
  logic       [   NUM_PORTS-1:0]                   fit_grant;
  logic       [   NUM_PORTS-1:0]                   grant_next_q;
  logic       [   NUM_PORTS-1:0][     GTIME_W-1:0] cand_open_time;
  logic       [     GTIME_W-1:0]                   tod_low;
  logic       [     GTIME_W-1:0]                   tod_low_q;
  logic       [   NUM_PORTS-1:0]                   room_want;
  logic       [   NUM_PORTS-1:0]                   room_grant;
  logic       [   NUM_PORTS-1:0]                   room_wait_q;
  logic       [   NUM_PORTS-1:0]                   room_cover;
  logic       [PORT_INDEX_W-1:0]                   room_port;
  logic       [   NUM_PORTS-1:0]                   room_rate_q;
  logic       [   NUM_PORTS-1:0]                   room_fail_q;
  logic       [   NUM_PORTS-1:0][     CLASS_W-1:0] room_cls_q;
  logic       [   NUM_PORTS-1:0]                   probe_want;
  logic       [   NUM_PORTS-1:0]                   probe_done_q;

  assign tod_low = tod_ns[GTIME_W-1:0];

  // The age and arming compares take a registered copy of the time of day,
  // because the time of day arrives late in the cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_gated_q <= '0;
      tod_low_q    <= '0;
    end else begin
      gate_gated_q <= gate_port_gated;
      tod_low_q    <= tod_low;
    end
  end

  // A step of the time of day by FIT_LIFE_NS or more in one cycle would let
  // an age wrap, so every pass and armed command is dropped in the cycle
  // the age compares first see it. Answers to checks asked before the step
  // arrive up to JUMP_VOID_CYCLES later and pass nothing.
  localparam int unsigned JUMP_VOID_CYCLES = 6;

  logic [                   TOD_W-1:0] tod_full_q;
  logic [                   TOD_W-1:0] tod_prev_q;
  logic                                tod_jump_q;
  logic [$clog2(JUMP_VOID_CYCLES)-1:0] jump_void_q;
  logic                                jump_void;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_full_q  <= '0;
      tod_prev_q  <= '0;
      tod_jump_q  <= 1'b0;
      jump_void_q <= '0;
    end else begin
      tod_full_q <= tod_ns;
      tod_prev_q <= tod_full_q;
      tod_jump_q <= (tod_full_q - tod_prev_q) >= TOD_W'(FIT_LIFE_NS);
      if (tod_jump_q) begin
        jump_void_q <= ($clog2(JUMP_VOID_CYCLES))'(JUMP_VOID_CYCLES - 1);
      end else if (jump_void_q != '0) begin
        jump_void_q <= jump_void_q - 1'b1;
      end
    end
  end

  assign jump_void = tod_jump_q || (jump_void_q != '0);

  // ---------------------------------------------------------------------------
  // Request arbiter
  // ---------------------------------------------------------------------------
  // A candidate whose class is not open yet holds a head of a class in its
  // lead, and its check is asked for the opening to arm the port. Arming
  // does not wait for the wire, which must be free by the opening. A paused
  // class or an XOFF port is not armed, because the command would be dropped
  // when due.
  //
  // No check is asked while the gate unit moves the port's list after a time
  // step, because its windows read empty until the move. The preview of the
  // moved open mask is taken straight from the gate unit, a cycle ahead of
  // the registered mask, because the check must pass before the gates open. A candidate arms
  // only in a class whose lead is announced, because a head chosen before
  // the move can still stand for a cycle after it.
  //
  // At 1 Gb/s and 100 Mb/s a candidate in an open class is also checked once
  // while its wire is busy, and so is one at 10 and 25 Gb/s once the room
  // check of its class has been refused. A refusal then holds for the later
  // start too, so a head that no longer fits before its close leaves the
  // choice in time for the group to arm the next opening.

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cand_match[p] = (cand_group_q[p] == fit_group_q[p]) && (cand_head_q[p] == fit_head_q[p]);
      cand_arming[p] = !gate_open_q[p][cand_head_q[p].cls] &&
                       !gate_port_preview[p][cand_head_q[p].cls];
      cand_open_time[p] = gate_port_open_time[p][cand_head_q[p].cls];
      probe_want[p] = cand_valid_q[p] && !cand_ready_q[p] && !probe_done_q[p] &&
                      (!room_rate_q[p] || (room_fail_q[p] && (room_cls_q[p] == cand_head_q[p].cls)));
      fit_want[p] = gate_gated_q[p] && (!gate_hold_q[p] || (gate_port_preview[p] != '0)) &&
                    (cand_arming[p] ? (cand_valid_q[p] && gate_lead_q[p][cand_head_q[p].cls] &&
                                       !pfc_pause_q[p][cand_head_q[p].cls] &&
                                       !port_xoff[p]) : (cand_ready_q[p] || probe_want[p])) &&
                    (fit_state_q[p] == FIT_IDLE) && !cand_blocked_q[p] && !refused_q[p] &&
                    !room_wait_q[p] && !(room_cover[p] && !cand_arming[p]);
    end
  end

  // Round robin from the port after the last grant
  logic [2*NUM_PORTS-1:0] want_wrap;
  logic [2*NUM_PORTS-1:0] want_first;

  assign want_wrap  = {fit_want, fit_want & ~(grant_next_q - NUM_PORTS'(1))};
  assign want_first = want_wrap & (~want_wrap + 1'b1);
  assign fit_grant  = want_first[NUM_PORTS-1:0] | want_first[2*NUM_PORTS-1:NUM_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_next_q <= NUM_PORTS'(1);
    end else if (fit_want != '0) begin
      grant_next_q <= {fit_grant[NUM_PORTS-2:0], fit_grant[NUM_PORTS-1]};
    end
  end

  // One check per candidate while the wire is busy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_done_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (fit_grant[p] && !cand_arming[p] && !cand_ready_q[p]) begin
          probe_done_q[p] <= 1'b1;
        end else if (cand_ready_q[p] || !cand_valid_q[p] || !cand_match[p]) begin
          probe_done_q[p] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fit request
  // ---------------------------------------------------------------------------
  // An arming check sends the opening as its time and the slack as its
  // latency, so the gate unit checks a start ARM_SLACK_NS after the opening
  // without an add here.

  logic [PORT_INDEX_W-1:0] grant_port;

  always_comb begin
    grant_port = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (fit_grant[p]) grant_port = grant_port | PORT_INDEX_W'(p);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_gate_fit_valid   <= 1'b0;
      port_gate_fit_port    <= '0;
      port_gate_fit_class   <= '0;
      port_gate_fit_length  <= '0;
      port_gate_fit_rate    <= RATE_100M;
      port_gate_fit_latency <= '0;
      port_gate_fit_now     <= '0;
    end else begin
      port_gate_fit_valid <= (fit_want != '0) || (room_want != '0);
      if ((fit_want == '0) && (room_want != '0)) begin
        port_gate_fit_port    <= PORT_W'(room_port);
        port_gate_fit_class   <= cand_head_q[room_port].cls;
        port_gate_fit_length  <= LEN_MAX;
        port_gate_fit_rate    <= reconf_port_cfg[active_bank][room_port].rate;
        port_gate_fit_latency <= reconf_port_cfg[active_bank][room_port].tx_latency_ns;
        port_gate_fit_now     <= tod_low + FIT_AHEAD_NS;
      end
      if (fit_want != '0) begin
        port_gate_fit_port   <= PORT_W'(grant_port);
        port_gate_fit_class  <= cand_head_q[grant_port].cls;
        port_gate_fit_length <= cand_head_q[grant_port].length;
        port_gate_fit_rate   <= reconf_port_cfg[active_bank][grant_port].rate;
        if (cand_arming[grant_port]) begin
          port_gate_fit_latency <= ARM_SLACK_NS;
          port_gate_fit_now     <= cand_open_time[grant_port];
        end else begin
          port_gate_fit_latency <= reconf_port_cfg[active_bank][grant_port].tx_latency_ns;
          port_gate_fit_now     <= tod_low + FIT_AHEAD_NS;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Check state per port
  // ---------------------------------------------------------------------------

  logic [NUM_PORTS-1:0] answer_port;
  logic [NUM_PORTS-1:0] fit_void_q;
  logic [NUM_PORTS-1:0] fit_void;
  logic [NUM_PORTS-1:0] arm_keep_q;
  logic [NUM_PORTS-1:0] arm_drop_q;
  logic [NUM_PORTS-1:0] decide_port;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      answer_port[p] = gate_port_fit_valid && (gate_port_fit_port == PORT_W'(p)) &&
                       (fit_state_q[p] == FIT_WAIT) && !room_wait_q[p];
      decide_port[p] = decide_fire && (arb_port == PORT_INDEX_W'(p));
      arm_lock[p] = answer_port[p] && fit_arming_q[p] && gate_port_fit && cand_match[p] &&
                    cand_valid_q[p] && gate_gated_q[p] && !fit_void[p];
      arm_held[p] = fit_state_q[p] == FIT_ARMED;
      arm_release[p] = arm_held[p] && (!arm_keep_q[p] || arm_drop_q[p]);
    end
  end

  // A check whose port was held by a list move while it was in flight may
  // have seen the empty windows of the move, so its answer neither passes
  // nor blocks, and the port asks again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_void_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        fit_void_q[p] <= !fit_grant[p] && fit_void[p];
      end
    end
  end

  assign fit_void = fit_void_q | gate_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) fit_state_q[p] <= FIT_IDLE;
      fit_arming_q  <= '0;
      fit_group_q   <= '0;
      fit_head_q    <= '0;
      fit_bytes_q   <= '0;
      fit_rate_q    <= '0;
      fit_latency_q <= '0;
      fit_tod_q     <= '0;
      fit_open_q    <= '0;
      fit_close_q   <= '0;
      arm_jump_q    <= '0;
      arm_target_q  <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (fit_state_q[p] == FIT_ARMED) begin
          if (decide_port[p] || arm_release[p]) fit_state_q[p] <= FIT_IDLE;
        end else if (!gate_gated_q[p]) begin
          fit_state_q[p] <= FIT_IDLE;
        end else if (fit_grant[p]) begin
          fit_state_q[p] <= FIT_WAIT;
        end else if (arm_lock[p]) begin
          fit_state_q[p] <= FIT_ARMED;
        end else if (answer_port[p]) begin
          fit_state_q[p] <= (gate_port_fit && cand_match[p] && !fit_arming_q[p] && !jump_void &&
                             !fit_void[p]) ?
              FIT_PASS : FIT_IDLE;
        end else if ((fit_state_q[p] == FIT_PASS) &&
                     (!cand_match[p] || pass_lost[p] || decide_port[p])) begin
          fit_state_q[p] <= FIT_IDLE;
        end

        if (fit_grant[p]) begin
          fit_arming_q[p]  <= cand_arming[p];
          fit_group_q[p]   <= cand_group_q[p];
          fit_head_q[p]    <= cand_head_q[p];
          fit_bytes_q[p]   <= cand_bytes_q[p];
          fit_rate_q[p]    <= reconf_port_cfg[active_bank][p].rate;
          fit_latency_q[p] <= reconf_port_cfg[active_bank][p].tx_latency_ns;
          fit_tod_q[p]     <= tod_low[AGE_W-1:0];
          fit_open_q[p]    <= cand_open_time[p];
          fit_close_q[p]   <= gate_port_close_time[p][cand_head_q[p].cls];
        end

        if (arm_lock[p]) begin
          arm_jump_q[p]   <= cand_jump_q[p];
          arm_target_q[p] <= cand_target_q[p];
        end
      end
    end
  end

  assign arm_group_q = fit_group_q;
  assign arm_head_q  = fit_head_q;
  assign arm_bytes_q = fit_bytes_q;

  // ---------------------------------------------------------------------------
  // Pass
  // ---------------------------------------------------------------------------
  // The age and the window compare are registered, so a pass ends two cycles
  // after its window changes. A close only moves later while its window is
  // open, or changes at the close itself, and the frame was checked to end
  // before the close it had.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_age_q       <= '0;
      fit_same_q      <= '0;
      fit_pass_q      <= '0;
      fit_pass_seen_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        fit_pass_seen_q[p] <= fit_state_q[p] == FIT_PASS;
        fit_age_q[p] <= tod_low_q[AGE_W-1:0] - fit_tod_q[p];
        fit_same_q[p] <= gate_port_close_time[p][fit_head_q[p].cls] == fit_close_q[p];
        fit_pass_q[p] <= (fit_state_q[p] == FIT_PASS) && fit_same_q[p] && !tod_jump_q &&
                         (fit_age_q[p] < AGE_W'(FIT_LIFE_NS));
      end
    end
  end

  // An expired pass or a changed window sends the port back for a new check
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pass_lost[p] = (fit_state_q[p] == FIT_PASS) && fit_pass_seen_q[p] && !fit_pass_q[p];
    end
  end

  // A pass is used from its first cycle in the pass state, a cycle ahead of
  // its registered copy, on the same registered age and window terms.
  logic [NUM_PORTS-1:0] fit_live;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      fit_live[p] = (fit_state_q[p] == FIT_PASS) && fit_same_q[p] && !tod_jump_q &&
                    (fit_age_q[p] < AGE_W'(FIT_LIFE_NS));
    end
  end

  // The candidate compare stays in front of the arbiter, because a pass
  // belongs to the head that was checked and the candidate can change in any
  // cycle. A port shut after a time step keeps its pass but decides nothing.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      gate_fit_pass[p] = !gate_gated_q[p] ||
                         (!gate_shut_q[p] && (room_cover[p] ||
                          (fit_live[p] && cand_match[p])));
    end
  end

  // ---------------------------------------------------------------------------
  // Window room
  // ---------------------------------------------------------------------------
  // A gated port keeps a check of the longest frame (LEN_MAX) in the class of
  // its candidate. While it passes, every head of that class fits, so the
  // candidate is decided without waiting for a check of its own, which keeps
  // the fit answer out of the head-choice loop inside a long window. Near the
  // close the room check fails and each head is checked as before. A room
  // check takes only request slots that no head check wants, and a port has
  // one check of either kind in flight. The pass has the age and window rules
  // of a head's pass, and a refused room check blocks nothing. Room checks
  // are made at 10 and 25 Gb/s only. At 1 Gb/s a 64-byte frame lasts 672 ns,
  // far longer than a check, and a LEN_MAX frame outlasts most windows.

  localparam logic [GTIME_W-1:0] ROOM_REFRESH_NS = GTIME_W'(12);

  logic [NUM_PORTS-1:0]              room_pass_q;
  logic [NUM_PORTS-1:0][GTIME_W-1:0] room_close_q;
  logic [NUM_PORTS-1:0][  AGE_W-1:0] room_tod_q;
  logic [NUM_PORTS-1:0][  AGE_W-1:0] room_age_q;
  logic [NUM_PORTS-1:0]              room_same_q;
  logic [NUM_PORTS-1:0]              room_live_q;
  logic [NUM_PORTS-1:0]              room_fresh_q;
  logic [NUM_PORTS-1:0]              room_answer;
  logic [NUM_PORTS-1:0]              room_next_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      room_answer[p] = gate_port_fit_valid && (gate_port_fit_port == PORT_W'(p)) && room_wait_q[p];
      room_cover[p] = room_live_q[p] && (room_cls_q[p] == cand_head_q[p].cls) &&
                      (cand_head_q[p].length <= LEN_MAX);
      room_want[p] = gate_gated_q[p] && room_rate_q[p] && cand_valid_q[p] &&
                     gate_open_q[p][cand_head_q[p].cls] &&
                     (fit_state_q[p] != FIT_WAIT) && !room_wait_q[p] &&
                     !((room_cls_q[p] == cand_head_q[p].cls) && room_fresh_q[p]);
    end
  end

  // Round robin from the port after the last room grant
  logic [2*NUM_PORTS-1:0] room_wrap;
  logic [2*NUM_PORTS-1:0] room_first;

  assign room_wrap = {room_want, room_want & ~(room_next_q - NUM_PORTS'(1))};
  assign room_first = room_wrap & (~room_wrap + 1'b1);
  assign room_grant = (fit_want != '0) ? '0 :
      (room_first[NUM_PORTS-1:0] | room_first[2*NUM_PORTS-1:NUM_PORTS]);

  always_comb begin
    room_port = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (room_grant[p]) room_port = room_port | PORT_INDEX_W'(p);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_rate_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        room_rate_q[p] <= (reconf_port_cfg[active_bank][p].rate == RATE_10G) ||
                          (reconf_port_cfg[active_bank][p].rate == RATE_25G);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_next_q  <= NUM_PORTS'(1);
      room_wait_q  <= '0;
      room_pass_q  <= '0;
      room_fail_q  <= '0;
      room_cls_q   <= '0;
      room_close_q <= '0;
      room_tod_q   <= '0;
    end else begin
      if (room_grant != '0) begin
        room_next_q <= {room_grant[NUM_PORTS-2:0], room_grant[NUM_PORTS-1]};
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (room_grant[p]) begin
          room_wait_q[p]  <= 1'b1;
          room_pass_q[p]  <= 1'b0;
          room_fail_q[p]  <= 1'b0;
          room_cls_q[p]   <= cand_head_q[p].cls;
          room_close_q[p] <= gate_port_close_time[p][cand_head_q[p].cls];
          room_tod_q[p]   <= tod_low[AGE_W-1:0];
        end else if (room_answer[p]) begin
          room_wait_q[p] <= 1'b0;
          room_pass_q[p] <= gate_port_fit && gate_gated_q[p] && !jump_void;
          room_fail_q[p] <= !gate_port_fit && gate_gated_q[p];
        end else if (!gate_gated_q[p] || tod_jump_q) begin
          room_pass_q[p] <= 1'b0;
          room_fail_q[p] <= 1'b0;
        end
      end
    end
  end

  // The pass is registered like a head's pass. A room check is asked again
  // once its age reaches ROOM_REFRESH_NS, so a new pass is in place before
  // the old one lapses at FIT_LIFE_NS. A refused room check is not asked
  // again until the close of its class changes, because the room only
  // shrinks as time passes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_age_q   <= '0;
      room_same_q  <= '0;
      room_live_q  <= '0;
      room_fresh_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        room_age_q[p] <= tod_low_q[AGE_W-1:0] - room_tod_q[p];
        room_same_q[p] <= gate_port_close_time[p][room_cls_q[p]] == room_close_q[p];
        room_live_q[p] <= room_pass_q[p] && !room_grant[p] && !room_answer[p] && room_same_q[p] &&
                          (room_age_q[p] < AGE_W'(FIT_LIFE_NS));
        room_fresh_q[p] <= room_wait_q[p] ||
                           (room_fail_q[p] && room_same_q[p]) ||
                           (room_pass_q[p] && room_same_q[p] &&
                            (room_age_q[p] < AGE_W'(ROOM_REFRESH_NS)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head-choice look-ahead
  // ---------------------------------------------------------------------------
  // An open class yields the head choice to a class of the port in its lead
  // once a minimum frame started YIELD_AHEAD_NS after the wire time would
  // cross its close. A group holding a head of a strict-priority class would
  // otherwise leave it only when that head is refused at the close, and the
  // reselect and arming check that follow land after the opening. The ahead
  // time covers a served record already on its way with a head of the
  // yielding class, the reselect behind it, the arming check and the
  // registers behind tod_ns, about 45 cycles in all.

  localparam logic [GTIME_W-1:0] YIELD_AHEAD_NS = GTIME_W'(128);

  localparam int unsigned MIN_WIRE_BYTES = 32'(LEN_MIN) + WIRE_OVERHEAD_BYTES;

  function automatic logic [GTIME_W-1:0] min_frame_ns(input rate_e rate);
    return GTIME_W'((MIN_WIRE_BYTES * rate_byte_ps(rate) + 999) / 1000);
  endfunction

  localparam logic [GTIME_W-1:0] MIN_FRAME_100M_NS = min_frame_ns(RATE_100M);
  localparam logic [GTIME_W-1:0] MIN_FRAME_1G_NS = min_frame_ns(RATE_1G);
  localparam logic [GTIME_W-1:0] MIN_FRAME_10G_NS = min_frame_ns(RATE_10G);
  localparam logic [GTIME_W-1:0] MIN_FRAME_25G_NS = min_frame_ns(RATE_25G);

  function automatic logic [GTIME_W-1:0] yield_frame_ns(input rate_e rate);
    unique case (rate)
      RATE_100M: return YIELD_AHEAD_NS + MIN_FRAME_100M_NS;
      RATE_1G:   return YIELD_AHEAD_NS + MIN_FRAME_1G_NS;
      RATE_10G:  return YIELD_AHEAD_NS + MIN_FRAME_10G_NS;
      default:   return YIELD_AHEAD_NS + MIN_FRAME_25G_NS;
    endcase
  endfunction

  logic [NUM_PORTS-1:0][GTIME_W-1:0] yield_span_q;
  logic [NUM_PORTS-1:0][GTIME_W-1:0] yield_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      yield_span_q <= '0;
      yield_time_q <= '0;
      gate_yield_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rate_e               rate;
        logic  [GTIME_W-1:0] latency;

        rate = reconf_port_cfg[active_bank][p].rate;
        latency = GTIME_W'(reconf_port_cfg[active_bank][p].tx_latency_ns);
        yield_span_q[p] <= latency + yield_frame_ns(rate);
        yield_time_q[p] <= tod_low_q + yield_span_q[p];
        for (int c = 0; c < CLASSES; c++) begin
          gate_yield_q[p][c] <= gate_gated_q[p] && !gate_hold_q[p] &&
                                ((gate_lead_q[p] & ~(CLASSES'(1) << c)) != '0) &&
                                stamp_before(gate_port_close_time[p][c], yield_time_q[p]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Armed commands
  // ---------------------------------------------------------------------------
  // The issue time is the opening less the port's transmit latency. The
  // command holds while its window, rate and latency are those it was checked
  // with and the time of day has not passed the issue time by ARM_LATE_NS.
  // A command whose class is paused, or whose port is XOFF when it is due, is
  // dropped at once, so its group can reselect into another class before the
  // opening. Only a busy wire is waited for. Issue and withdrawal are decided from the same
  // registered terms, so a command that issues is never withdrawn in the
  // same cycle.

  logic [NUM_PORTS-1:0][GTIME_W-1:0] arm_ahead_q;
  logic [NUM_PORTS-1:0][GTIME_W-1:0] arm_fire_time_q;
  logic [NUM_PORTS-1:0][GTIME_W-1:0] arm_late_time_q;
  logic [NUM_PORTS-1:0]              arm_window_same_q;
  logic [NUM_PORTS-1:0]              arm_cfg_same_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_ahead_q       <= '0;
      arm_fire_time_q   <= '0;
      arm_late_time_q   <= '0;
      arm_window_same_q <= '0;
      arm_cfg_same_q    <= '0;
      arm_keep_q        <= '0;
      arm_drop_q        <= '0;
      arm_ready_q       <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic keep;
        logic due;
        logic stopped;

        arm_ahead_q[p] <= GTIME_W'(fit_latency_q[p]) + ARM_EARLY_NS;
        arm_fire_time_q[p] <= fit_open_q[p] - arm_ahead_q[p];
        arm_late_time_q[p] <= arm_fire_time_q[p] + ARM_EARLY_NS + ARM_LATE_NS;
        arm_window_same_q[p] <=
            (gate_port_open_time[p][fit_head_q[p].cls] == fit_open_q[p]) &&
            (gate_port_close_time[p][fit_head_q[p].cls] == fit_close_q[p]);
        arm_cfg_same_q[p] <= (reconf_port_cfg[active_bank][p].rate == fit_rate_q[p]) &&
                             (reconf_port_cfg[active_bank][p].tx_latency_ns == fit_latency_q[p]);

        keep = gate_gated_q[p] && arm_window_same_q[p] && arm_cfg_same_q[p] && !tod_jump_q &&
            !stamp_before(arm_late_time_q[p], tod_low_q);
        due = stamp_not_after(arm_fire_time_q[p], tod_low_q);
        stopped = pfc_pause_q[p][fit_head_q[p].cls] || port_xoff[p];
        arm_keep_q[p] <= keep;
        arm_drop_q[p] <= (fit_state_q[p] == FIT_ARMED) && !arm_release[p] && !decide_port[p] &&
                         (pfc_pause_q[p][fit_head_q[p].cls] || (due && port_xoff[p]));
        arm_ready_q[p] <= (fit_state_q[p] == FIT_ARMED) && !arm_release[p] && !decide_port[p] &&
                          keep && due && !stopped && pace_port_open[p] && !gate_shut_q[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fit blocks
  // ---------------------------------------------------------------------------
  // A refused head blocks its class in its own group until the class window
  // of the port changes. The window of the request is kept per port and
  // class, so a window that changed during the check releases the block at
  // once, and every group blocked in one window is released together.

  localparam int unsigned LOCAL_W = $clog2(GROUPS_PER_PORT);

  logic [NUM_PORTS-1:0][CLASSES-1:0]              gate_fit_block_q;
  logic [NUM_PORTS-1:0][CLASSES-1:0][GTIME_W-1:0] block_open_q;
  logic [NUM_PORTS-1:0][CLASSES-1:0][GTIME_W-1:0] block_close_q;
  logic [NUM_PORTS-1:0]                           refused;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      refused[p] = answer_port[p] && !gate_port_fit && !fit_void[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_fit_block_q <= '0;
      block_open_q     <= '0;
      block_close_q    <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < CLASSES; c++) begin
          if (refused[p] && (gate_port_fit_class == CLASS_W'(c))) begin
            gate_fit_block_q[p][c] <= 1'b1;
            block_open_q[p][c]     <= fit_open_q[p];
            block_close_q[p][c]    <= fit_close_q[p];
          end else if (!gate_gated_q[p] ||
                       (gate_port_open_time[p][c] != block_open_q[p][c]) ||
                       (gate_port_close_time[p][c] != block_close_q[p][c])) begin
            gate_fit_block_q[p][c] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_fit_block_q <= '0;
      group_fit_cls_q   <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (refused[g/GROUPS_PER_PORT] && (fit_group_q[g/GROUPS_PER_PORT] == GROUP_W'(g))) begin
          group_fit_block_q[g] <= 1'b1;
          group_fit_cls_q[g]   <= fit_head_q[g/GROUPS_PER_PORT].cls;
        end else if (!gate_fit_block_q[g/GROUPS_PER_PORT][group_fit_cls_q[g]]) begin
          group_fit_block_q[g] <= 1'b0;
        end
      end
    end
  end

  // A refused candidate is not asked again while the block reaches the
  // trees. The look-up is registered to keep it off the request arbiter, and
  // the refusal itself covers the cycle before the look-up sees the block.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_blocked_q <= '0;
      refused_q      <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        int unsigned row;

        row = p * GROUPS_PER_PORT + 32'(cand_group_q[p][LOCAL_W-1:0]);
        cand_blocked_q[p] <= group_fit_block_q[row] && (group_fit_cls_q[row] == cand_head_q[p].cls);
        refused_q[p] <= refused[p];
      end
    end
  end

endmodule
