// =============================================================================
// vhq_port_gate.sv
// Fit checks and fit blocks of gated ports
// =============================================================================

module vhq_port_gate
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_PORTS    = 16,
    parameter int unsigned PORT_INDEX_W = 4,
    parameter int unsigned GTIME_W      = 32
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
    input  logic      [   NUM_PORTS-1:0][  GROUP_W-1:0]              cand_group_q,
    input  head_t     [   NUM_PORTS-1:0]                             cand_head_q,
    input  logic                                                     decide_fire,
    input  logic      [PORT_INDEX_W-1:0]                             arb_port,
    // to the decision
    output logic      [   NUM_PORTS-1:0]                             gate_gated_q,
    output logic      [   NUM_PORTS-1:0]                             gate_fit_pass,
    output logic      [   NUM_PORTS-1:0][  CLASSES-1:0]              gate_fit_block_q
);

  // A check is made for a start FIT_AHEAD_NS after the request, and its pass
  // is dropped once the time of day has moved FIT_LIFE_NS, so a decision
  // taken from a pass never starts later than the start that was checked. The
  // difference covers the three cycles by which the age compare lags tod_ns.
  localparam logic [GTIME_W-1:0] FIT_AHEAD_NS = GTIME_W'(64);
  localparam logic [GTIME_W-1:0] FIT_LIFE_NS = GTIME_W'(32);

  typedef enum logic [1:0] {
    FIT_IDLE = 2'd0,
    FIT_WAIT = 2'd1,
    FIT_PASS = 2'd2
  } fit_state_e;

  fit_state_e [NUM_PORTS-1:0]              fit_state_q;
  logic       [NUM_PORTS-1:0][GROUP_W-1:0] fit_group_q;
  head_t      [NUM_PORTS-1:0]              fit_head_q;
  logic       [NUM_PORTS-1:0][GTIME_W-1:0] fit_tod_q;
  logic       [NUM_PORTS-1:0][GTIME_W-1:0] fit_open_q;
  logic       [NUM_PORTS-1:0][GTIME_W-1:0] fit_close_q;
  logic       [NUM_PORTS-1:0][GTIME_W-1:0] fit_age_q;
  logic       [NUM_PORTS-1:0]              fit_same_q;
  logic       [NUM_PORTS-1:0]              fit_pass_q;
  logic       [NUM_PORTS-1:0]              fit_pass_seen_q;
  logic       [NUM_PORTS-1:0]              cand_match;
  logic       [NUM_PORTS-1:0]              pass_lost;
  logic       [NUM_PORTS-1:0]              fit_want;
  logic       [NUM_PORTS-1:0]              fit_grant;
  logic       [NUM_PORTS-1:0]              grant_next_q;
  logic       [  GTIME_W-1:0]              tod_low;

  assign tod_low = tod_ns[GTIME_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_gated_q <= '0;
    end else begin
      gate_gated_q <= gate_port_gated;
    end
  end

  // ---------------------------------------------------------------------------
  // Request arbiter
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cand_match[p] = (cand_group_q[p] == fit_group_q[p]) && (cand_head_q[p] == fit_head_q[p]);
      fit_want[p] = gate_gated_q[p] && cand_ready_q[p] && (fit_state_q[p] == FIT_IDLE) &&
                    !gate_fit_block_q[p][cand_head_q[p].cls];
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

  // ---------------------------------------------------------------------------
  // Fit request
  // ---------------------------------------------------------------------------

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
      port_gate_fit_valid <= fit_want != '0;
      if (fit_want != '0) begin
        port_gate_fit_port    <= PORT_W'(grant_port);
        port_gate_fit_class   <= cand_head_q[grant_port].cls;
        port_gate_fit_length  <= cand_head_q[grant_port].length;
        port_gate_fit_rate    <= reconf_port_cfg[active_bank][grant_port].rate;
        port_gate_fit_latency <= reconf_port_cfg[active_bank][grant_port].tx_latency_ns;
        port_gate_fit_now     <= tod_low + FIT_AHEAD_NS;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Check state per port
  // ---------------------------------------------------------------------------

  logic [NUM_PORTS-1:0] answer_port;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      answer_port[p] = gate_port_fit_valid && (gate_port_fit_port == PORT_W'(p)) &&
                       (fit_state_q[p] == FIT_WAIT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) fit_state_q[p] <= FIT_IDLE;
      fit_group_q <= '0;
      fit_head_q  <= '0;
      fit_tod_q   <= '0;
      fit_open_q  <= '0;
      fit_close_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!gate_gated_q[p]) begin
          fit_state_q[p] <= FIT_IDLE;
        end else if (fit_grant[p]) begin
          fit_state_q[p] <= FIT_WAIT;
        end else if (answer_port[p]) begin
          fit_state_q[p] <= (gate_port_fit && cand_match[p]) ? FIT_PASS : FIT_IDLE;
        end else if ((fit_state_q[p] == FIT_PASS) &&
                     (!cand_match[p] || pass_lost[p] ||
                      (decide_fire && (arb_port == PORT_INDEX_W'(p))))) begin
          fit_state_q[p] <= FIT_IDLE;
        end

        if (fit_grant[p]) begin
          fit_group_q[p] <= cand_group_q[p];
          fit_head_q[p]  <= cand_head_q[p];
          fit_tod_q[p]   <= tod_low;
          fit_open_q[p]  <= gate_port_open_time[p][cand_head_q[p].cls];
          fit_close_q[p] <= gate_port_close_time[p][cand_head_q[p].cls];
        end
      end
    end
  end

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
        fit_age_q[p] <= tod_low - fit_tod_q[p];
        fit_same_q[p] <= gate_port_close_time[p][fit_head_q[p].cls] == fit_close_q[p];
        fit_pass_q[p] <= (fit_state_q[p] == FIT_PASS) && fit_same_q[p] &&
                         (fit_age_q[p] < FIT_LIFE_NS);
      end
    end
  end

  // An expired pass or a changed window sends the port back for a new check
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pass_lost[p] = (fit_state_q[p] == FIT_PASS) && fit_pass_seen_q[p] && !fit_pass_q[p];
    end
  end

  // The candidate compare stays in front of the arbiter, because a pass
  // belongs to the head that was checked and the candidate can change in any
  // cycle.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      gate_fit_pass[p] = !gate_gated_q[p] || (fit_pass_q[p] && cand_match[p] &&
                                              (fit_state_q[p] == FIT_PASS));
    end
  end

  // ---------------------------------------------------------------------------
  // Fit blocks
  // ---------------------------------------------------------------------------
  // A refused class stays out of the choice until its window changes. The
  // window of the request is kept, so a window that changed during the check
  // releases the block at once.

  logic [NUM_PORTS-1:0][CLASSES-1:0][GTIME_W-1:0] block_open_q;
  logic [NUM_PORTS-1:0][CLASSES-1:0][GTIME_W-1:0] block_close_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_fit_block_q <= '0;
      block_open_q     <= '0;
      block_close_q    <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < CLASSES; c++) begin
          if (answer_port[p] && !gate_port_fit && (gate_port_fit_class == CLASS_W'(c))) begin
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

  logic unused_tod;

  assign unused_tod = ^tod_ns[TOD_W-1:GTIME_W];

endmodule
