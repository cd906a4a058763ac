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
    // state seen by the arbiter
    output logic      [   NUM_PORTS-1:0]                pace_port_open,
    output logic      [   NUM_PORTS-1:0][NUM_PORTS-1:0] pace_port_earlier_q,
    output logic      [   NUM_PORTS-1:0][   PACE_W-1:0] pace_port_time_q
);

  localparam int unsigned BYTE_PS_W = 17;
  localparam int unsigned BYTE_PS_LOW_W = 9;
  localparam int unsigned BYTE_PS_HIGH_W = BYTE_PS_W - BYTE_PS_LOW_W;
  localparam int unsigned WIRE_W = FRAME_W + BYTE_PS_W;
  localparam int unsigned LEAD_W = LATENCY_NS_W + 10;
  localparam int unsigned START_CYCLES = 4;

  // ---------------------------------------------------------------------------
  // Time of day in picoseconds
  // ---------------------------------------------------------------------------
  // Pacing runs in picoseconds because the 25 Gb/s byte time (320 ps) is not
  // a whole number of nanoseconds. Only the low 32 bits are kept and compared
  // by sign, which holds while a port is paced less than 2 ms ahead.

  logic [PACE_W-1:0] tod_coarse_q;
  logic [PACE_W-1:0] tod_fine_q;
  logic [PACE_W-1:0] tod_ps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_coarse_q <= '0;
      tod_fine_q   <= '0;
      tod_ps_q     <= '0;
    end else begin
      tod_coarse_q <= (PACE_W'(tod_ns) << 10) - (PACE_W'(tod_ns) << 4);
      tod_fine_q   <= PACE_W'(tod_ns) << 3;
      tod_ps_q     <= tod_coarse_q - tod_fine_q;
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

  logic                              wire_s1_valid_q;
  logic [          PORT_INDEX_W-1:0] wire_s1_port_q;
  logic [               FRAME_W-1:0] wire_s1_bytes_q;
  logic [             BYTE_PS_W-1:0] wire_s1_byte_ps_q;
  logic                              wire_s2_valid_q;
  logic [          PORT_INDEX_W-1:0] wire_s2_port_q;
  logic [FRAME_W+BYTE_PS_HIGH_W-1:0] wire_s2_high_q;
  logic [ FRAME_W+BYTE_PS_LOW_W-1:0] wire_s2_low_q;
  logic                              wire_s3_valid_q;
  logic [          PORT_INDEX_W-1:0] wire_s3_port_q;
  logic [                WIRE_W-1:0] wire_s3_ps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_s1_valid_q   <= 1'b0;
      wire_s1_port_q    <= '0;
      wire_s1_bytes_q   <= '0;
      wire_s1_byte_ps_q <= '0;
    end else begin
      wire_s1_valid_q <= decide_pace_fire;
      if (decide_pace_fire) begin
        wire_s1_port_q    <= decide_pace_port;
        wire_s1_bytes_q   <= decide_pace_bytes;
        wire_s1_byte_ps_q <= rate_byte_ps(reconf_port_cfg[active_bank][decide_pace_port].rate);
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
    end else begin
      wire_s2_valid_q <= wire_s1_valid_q;
      if (wire_s1_valid_q) begin
        wire_s2_port_q <= wire_s1_port_q;
        wire_s2_high_q <= wire_s1_bytes_q * wire_s1_byte_ps_q[BYTE_PS_W-1:BYTE_PS_LOW_W];
        wire_s2_low_q  <= wire_s1_bytes_q * wire_s1_byte_ps_q[BYTE_PS_LOW_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_s3_valid_q <= 1'b0;
      wire_s3_port_q  <= '0;
      wire_s3_ps_q    <= '0;
    end else begin
      wire_s3_valid_q <= wire_s2_valid_q;
      if (wire_s2_valid_q) begin
        wire_s3_port_q <= wire_s2_port_q;
        wire_s3_ps_q   <= (WIRE_W'(wire_s2_high_q) << BYTE_PS_LOW_W) + WIRE_W'(wire_s2_low_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Paced wire time
  // ---------------------------------------------------------------------------
  // An idle port is pulled up to the time of day every cycle, so the next
  // frame is paced from max(paced, now). The port stays closed from its
  // decision until the new time and the order below have both settled.

  logic [NUM_PORTS-1:0] pace_busy_q;
  logic [START_CYCLES-1:0] start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '1;
    end else begin
      start_q <= start_q >> 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_busy_q      <= '0;
      pace_port_time_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (decide_pace_fire && (decide_pace_port == PORT_INDEX_W'(p))) begin
          pace_busy_q[p] <= 1'b1;
        end else if (wire_s3_valid_q && (wire_s3_port_q == PORT_INDEX_W'(p))) begin
          pace_busy_q[p] <= 1'b0;
        end

        if (start_q[0]) begin
          pace_port_time_q[p] <= tod_ps_q;
        end else if (wire_s3_valid_q && (wire_s3_port_q == PORT_INDEX_W'(p))) begin
          pace_port_time_q[p] <= pace_port_time_q[p] + PACE_W'(wire_s3_ps_q);
        end else if (!pace_busy_q[p] && stamp_before(pace_port_time_q[p], tod_ps_q)) begin
          pace_port_time_q[p] <= tod_ps_q;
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

  // Only the low bits of the time of day are paced against
  logic unused_tod;

  assign unused_tod = ^tod_ns[TOD_W-1:PACE_W];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pace_port_open[p] = !pace_busy_q[p] && !start_q[0] &&
          stamp_not_after(pace_port_time_q[p], limit_ps_q[p]);
    end
  end

endmodule
