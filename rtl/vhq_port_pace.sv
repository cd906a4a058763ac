// =============================================================================
// vhq_port_pace.sv
// Port wire-time pacing and arbitration order
// =============================================================================

module vhq_port_pace
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_PORTS    = 16,
    parameter int unsigned PORT_INDEX_W = 4,
    parameter int unsigned PACE_W       = 32,
    parameter int unsigned FRAME_W      = LEN_W + 1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic      [       TOD_W-1:0]                tod_ns,
    input  logic                                        active_bank,
    input  port_cfg_t [             1:0][NUM_PORTS-1:0] reconf_port_cfg,
    // decision taken this cycle
    input  logic                                        decide_pace_fire,
    input  logic      [PORT_INDEX_W-1:0]                decide_pace_port,
    input  logic      [     FRAME_W-1:0]                decide_pace_bytes,
    input  logic      [   NUM_PORTS-1:0]                pace_port_gated,
    // port has a backlogged group
    input  logic      [   NUM_PORTS-1:0]                pace_port_waiting,
    // state seen by the arbiter
    output logic      [   NUM_PORTS-1:0]                pace_port_open,
    output logic      [   NUM_PORTS-1:0][NUM_PORTS-1:0] pace_port_earlier_q,
    output logic      [   NUM_PORTS-1:0][   PACE_W-1:0] pace_port_time_q
);

  localparam int unsigned BYTE_PS_W = 17;
  localparam int unsigned ODD_W = 10;
  localparam int unsigned ODD_LOW_W = 5;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned PART_W = FRAME_W + ODD_LOW_W;
  localparam int unsigned WIRE_W = FRAME_W + BYTE_PS_W;
  localparam int unsigned HALF_W = PACE_W / 2;

  // Every byte time is an odd factor of at most 10 bits times a power of two
  // (80,000 ps = 625 << 7), so the multiplier takes only the odd factor.
  function automatic logic [ODD_W-1:0] rate_byte_odd(input rate_e rate);
    unique case (rate)
      RATE_100M: return ODD_W'(625);
      RATE_1G:   return ODD_W'(125);
      RATE_10G:  return ODD_W'(25);
      default:   return ODD_W'(5);
    endcase
  endfunction

  function automatic logic [SHIFT_W-1:0] rate_byte_shift(input rate_e rate);
    unique case (rate)
      RATE_100M: return SHIFT_W'(7);
      RATE_1G:   return SHIFT_W'(6);
      RATE_10G:  return SHIFT_W'(5);
      default:   return SHIFT_W'(6);
    endcase
  endfunction

  // Split add of the wire time to a paced time, with the upper half formed
  // for both carries
  function automatic logic [PACE_W-1:0] pace_add(input logic [PACE_W-1:0] paced,
                                                 input logic [PACE_W-1:0] wire_ps);
    logic [  HALF_W:0] low;
    logic [HALF_W-1:0] high_same;
    logic [HALF_W-1:0] high_carry;
    low        = {1'b0, paced[HALF_W-1:0]} + {1'b0, wire_ps[HALF_W-1:0]};
    high_same  = paced[PACE_W-1:HALF_W] + wire_ps[PACE_W-1:HALF_W];
    high_carry = paced[PACE_W-1:HALF_W] + wire_ps[PACE_W-1:HALF_W] + 1'b1;
    return {low[HALF_W] ? high_carry : high_same, low[HALF_W-1:0]};
  endfunction
  localparam int unsigned LEAD_W = LATENCY_NS_W + 10;
  localparam int unsigned START_CYCLES = 4;
  localparam int unsigned STEP_NS_LOG = 20;
  localparam logic [PACE_W-1:0] FLOOR_PS = PACE_W'(1) << (PACE_W - 2);

  // ---------------------------------------------------------------------------
  // Time of day in picoseconds
  // ---------------------------------------------------------------------------
  // Pacing runs in picoseconds because the 25 Gb/s byte time (320 ps) is not
  // a whole number of nanoseconds. Only the low 32 bits are kept and compared
  // by sign. Every paced time is held between the floor (2^30 ps behind the
  // time of day) and the lead plus one frame ahead of it, which keeps every
  // compare within 2^31 ps.

  // The input is registered before the conversion, which is one three-input
  // sum, to keep the input delay of tod_ns off the adder.
  logic [ TOD_W-1:0] tod_ns_q;
  logic [ TOD_W-1:0] tod_prev_q;
  logic [PACE_W-1:0] tod_ps_q;
  logic [PACE_W-1:0] floor_ps_q;
  logic [ TOD_W-1:0] tod_advance;
  logic              tod_step_q;
  logic              unused_advance;

  assign tod_advance    = tod_ns_q - tod_prev_q;
  assign unused_advance = ^tod_advance[STEP_NS_LOG-1:0];

  // A step of 2^20 ns or more is flagged with the converted time it moved.
  // It is larger than any lead a port can hold (lead window plus the longest
  // frame at 100 Mb/s, 804 us), so every paced time is behind the time of day
  // after it, and it is too large for the sign compare to show.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_ns_q   <= '0;
      tod_prev_q <= '0;
      tod_ps_q   <= '0;
      floor_ps_q <= '0;
      tod_step_q <= 1'b0;
    end else begin
      tod_ns_q <= tod_ns;
      tod_prev_q <= tod_ns_q;
      tod_ps_q   <= (tod_ns_q[PACE_W-1:0] << 10) - (tod_ns_q[PACE_W-1:0] << 4) -
                    (tod_ns_q[PACE_W-1:0] << 3);
      floor_ps_q <= tod_ps_q - FLOOR_PS;
      tod_step_q <= |tod_advance[TOD_W-1:STEP_NS_LOG];
    end
  end

  // ---------------------------------------------------------------------------
  // Lead window limit per port
  // ---------------------------------------------------------------------------

  logic [NUM_PORTS-1:0][LEAD_W-1:0] lead_coarse_q;
  logic [NUM_PORTS-1:0][LEAD_W-1:0] lead_fine_q;
  logic [NUM_PORTS-1:0][LEAD_W-1:0] lead_ps_q;
  logic [NUM_PORTS-1:0][PACE_W-1:0] limit_ps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_coarse_q <= '0;
      lead_fine_q   <= '0;
      lead_ps_q     <= '0;
      limit_ps_q    <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        lead_coarse_q[p] <= (LEAD_W'(reconf_port_cfg[active_bank][p].lead_window_ns) << 10) -
                            (LEAD_W'(reconf_port_cfg[active_bank][p].lead_window_ns) << 4);
        lead_fine_q[p] <= LEAD_W'(reconf_port_cfg[active_bank][p].lead_window_ns) << 3;
        lead_ps_q[p] <= lead_coarse_q[p] - lead_fine_q[p];
        limit_ps_q[p] <= tod_ps_q + PACE_W'(lead_ps_q[p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wire time of the decided frame
  // ---------------------------------------------------------------------------
  // The rate is read from the active bank when the decision is taken and is
  // never stored with a head, so a rate change applies to the next decision.

  logic                    wire_s1_valid_q;
  logic [PORT_INDEX_W-1:0] wire_s1_port_q;
  logic [     FRAME_W-1:0] wire_s1_bytes_q;
  logic [       ODD_W-1:0] wire_s1_odd_q;
  logic [     SHIFT_W-1:0] wire_s1_shift_q;
  logic                    wire_s2_valid_q;
  logic [PORT_INDEX_W-1:0] wire_s2_port_q;
  logic [      PART_W-1:0] wire_s2_high_q;
  logic [      PART_W-1:0] wire_s2_low_q;
  logic [     SHIFT_W-1:0] wire_s2_shift_q;
  logic [      WIRE_W-1:0] wire_s2_sum;
  logic                    wire_s3_valid_q;
  logic [PORT_INDEX_W-1:0] wire_s3_port_q;
  logic [      WIRE_W-1:0] wire_s3_ps_q;
  logic [      PACE_W-1:0] start_s2_paced;
  logic [      PACE_W-1:0] start_s3_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_s1_valid_q <= 1'b0;
      wire_s1_port_q  <= '0;
      wire_s1_bytes_q <= '0;
      wire_s1_odd_q   <= '0;
      wire_s1_shift_q <= '0;
    end else begin
      wire_s1_valid_q <= decide_pace_fire;
      if (decide_pace_fire) begin
        wire_s1_port_q  <= decide_pace_port;
        wire_s1_bytes_q <= decide_pace_bytes;
        wire_s1_odd_q   <= rate_byte_odd(reconf_port_cfg[active_bank][decide_pace_port].rate);
        wire_s1_shift_q <= rate_byte_shift(reconf_port_cfg[active_bank][decide_pace_port].rate);
      end
    end
  end

  // Split multiply
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_s2_valid_q <= 1'b0;
      wire_s2_port_q  <= '0;
      wire_s2_high_q  <= '0;
      wire_s2_low_q   <= '0;
      wire_s2_shift_q <= '0;
    end else begin
      wire_s2_valid_q <= wire_s1_valid_q;
      if (wire_s1_valid_q) begin
        wire_s2_port_q  <= wire_s1_port_q;
        wire_s2_high_q  <= PART_W'(wire_s1_bytes_q) * PART_W'(wire_s1_odd_q[ODD_W-1:ODD_LOW_W]);
        wire_s2_low_q   <= PART_W'(wire_s1_bytes_q) * PART_W'(wire_s1_odd_q[ODD_LOW_W-1:0]);
        wire_s2_shift_q <= wire_s1_shift_q;
      end
    end
  end

  assign wire_s2_sum = (WIRE_W'(wire_s2_high_q) << ODD_LOW_W) + WIRE_W'(wire_s2_low_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_s3_valid_q <= 1'b0;
      wire_s3_port_q  <= '0;
      wire_s3_ps_q    <= '0;
    end else begin
      wire_s3_valid_q <= wire_s2_valid_q;
      if (wire_s2_valid_q) begin
        wire_s3_port_q <= wire_s2_port_q;
        wire_s3_ps_q   <= wire_s2_sum << wire_s2_shift_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Start of the decided frame
  // ---------------------------------------------------------------------------
  // The converted time of day is two cycles behind tod_ns, so in stage 2 it
  // holds the time of day of the decision cycle. A port that fell behind
  // therefore restarts from tod_ns at its decision. The paced time of the
  // port is stable from the cycle after its decision.

  logic [NUM_PORTS-1:0] pace_far_q;
  logic [NUM_PORTS-1:0] pace_far_now;

  assign pace_far_now = pace_far_q | {NUM_PORTS{tod_step_q}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s3_base_q <= '0;
    end else if (wire_s2_valid_q) begin
      start_s3_base_q <= (pace_far_now[wire_s2_port_q] || stamp_before(start_s2_paced, tod_ps_q)) ?
          tod_ps_q : start_s2_paced;
    end
  end

  assign start_s2_paced = pace_port_time_q[wire_s2_port_q];

  // ---------------------------------------------------------------------------
  // Paced wire time
  // ---------------------------------------------------------------------------
  // An idle port is pulled up to the time of day. A port with a backlogged
  // group keeps its paced time, and so its place in the arbitration order,
  // until it falls to the floor, where it is held. A port pulled up while it
  // waits would lose the order to the ports of lower index. The port stays
  // closed from its decision until the new time and the order below have
  // both settled.

  logic [NUM_PORTS-1:0]    pace_busy_q;
  logic [NUM_PORTS-1:0]    pace_behind_q;
  logic [NUM_PORTS-1:0]    pace_waiting_q;
  logic [NUM_PORTS-1:0]    pace_write;
  logic [NUM_PORTS-1:0]    pace_lift;
  logic [NUM_PORTS-1:0]    pace_hold;
  logic [NUM_PORTS-1:0]    wire_add;
  logic [   PACE_W-1:0]    pace_next;
  logic [START_CYCLES-1:0] start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '1;
    end else begin
      start_q <= start_q >> 1;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      wire_add[p]   = wire_s3_valid_q && (wire_s3_port_q == PORT_INDEX_W'(p));
      pace_lift[p]  = !wire_add[p] && !pace_busy_q[p] && !pace_waiting_q[p] && pace_behind_q[p];
      pace_hold[p]  = !wire_add[p] && !pace_busy_q[p] && pace_waiting_q[p] && pace_far_q[p];
      pace_write[p] = start_q[0] || wire_add[p] || pace_lift[p] || pace_hold[p];
    end
  end

  assign pace_next = pace_add(start_s3_base_q, PACE_W'(wire_s3_ps_q));

  // The compares with the time of day are registered, to keep them off the
  // add below. A port is then pulled up or held one cycle later than it falls
  // behind, and never in the cycle after its wire time was added. The far
  // flag of a step is set even in a cycle that writes the paced time, since
  // the value written was formed before the step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_busy_q      <= '0;
      pace_behind_q    <= '0;
      pace_far_q       <= '0;
      pace_waiting_q   <= '0;
      pace_port_time_q <= '0;
    end else begin
      pace_waiting_q <= pace_port_waiting;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (decide_pace_fire && (decide_pace_port == PORT_INDEX_W'(p))) begin
          pace_busy_q[p] <= 1'b1;
        end else if (wire_add[p]) begin
          pace_busy_q[p] <= 1'b0;
        end

        pace_behind_q[p] <= !wire_add[p] && (pace_far_now[p] || stamp_before(
            pace_port_time_q[p], tod_ps_q
        ));
        pace_far_q[p] <= tod_step_q || (!pace_write[p] && (pace_far_q[p] || stamp_before(
            pace_port_time_q[p], floor_ps_q
        )));

        if (start_q[0]) begin
          pace_port_time_q[p] <= tod_ps_q;
        end else if (wire_add[p]) begin
          pace_port_time_q[p] <= pace_next;
        end else if (pace_lift[p]) begin
          pace_port_time_q[p] <= tod_ps_q;
        end else if (pace_hold[p]) begin
          pace_port_time_q[p] <= floor_ps_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arbitration order
  // ---------------------------------------------------------------------------
  // earlier[i][j] for i < j is set when port i is paced no later than port j.
  // The lower triangle is its complement, so the order is total.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_port_earlier_q <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (i < j) begin
            pace_port_earlier_q[i][j] <= stamp_not_after(pace_port_time_q[i], pace_port_time_q[j]);
          end else if (i > j) begin
            pace_port_earlier_q[i][j] <= !stamp_not_after(pace_port_time_q[j], pace_port_time_q[i]);
          end else begin
            pace_port_earlier_q[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  // A gated port is decided only once its wire is free, so its frame starts at
  // the wire time that the fit check was asked for.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pace_port_open[p] = !pace_busy_q[p] && !start_q[0] &&
          (pace_far_now[p] ||
           stamp_not_after(pace_port_time_q[p], pace_port_gated[p] ? tod_ps_q : limit_ps_q[p]));
    end
  end

endmodule
