// =============================================================================
// vhq_gate_resync.sv
// Cycle position of running lists after a time step
// =============================================================================

module vhq_gate_resync
  import vhq_pkg::*;
  import vhq_gate_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 16,
    localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  tod_step,
    input  logic [     TOD_W-1:0]                 tod_q,
    input  logic [ NUM_PORTS-1:0]                 port_running,
    input  logic [ NUM_PORTS-1:0][     TOD_W-1:0] cycle_start_q,
    input  logic [ NUM_PORTS-1:0][INTERVAL_W-1:0] run_cycle_q,
    input  logic [ NUM_PORTS-1:0][     TOD_W-1:0] take_time_q,
    output logic [ NUM_PORTS-1:0]                 resync_busy,
    output logic                                  resync_done,
    output logic [PORT_IDX_W-1:0]                 resync_port,
    output logic                                  resync_move,
    output logic                                  resync_taken,
    output logic [     TOD_W-1:0]                 resync_start,
    output logic [     TOD_W-1:0]                 resync_end
);

  localparam int unsigned COUNT_W = $clog2(TOD_W + 1);

  // Visits to the port that were issued before its move are still in the
  // walker's pipeline for this many cycles, and must stay void.
  localparam int unsigned SETTLE_CYCLES = 5;

  typedef enum logic [2:0] {
    RESYNC_IDLE,
    RESYNC_LOAD,
    RESYNC_DIVIDE,
    RESYNC_START,
    RESYNC_END,
    RESYNC_SETTLE
  } resync_state_e;

  resync_state_e                  state_q;
  logic          [ NUM_PORTS-1:0] waiting_q;
  logic          [PORT_IDX_W-1:0] port_q;
  logic                           pick_valid;
  logic          [PORT_IDX_W-1:0] pick_port;
  logic          [     TOD_W-1:0] now_q;
  logic          [     TOD_W-1:0] elapsed_q;
  logic          [INTERVAL_W-1:0] divisor_q;
  logic          [  INTERVAL_W:0] rest_q;
  logic          [  INTERVAL_W:0] rest_shift;
  logic          [   COUNT_W-1:0] count_q;
  logic                           ahead_q;
  logic                           taken_q;
  logic          [     TOD_W-1:0] start_q;

  // Lowest waiting port
  always_comb begin
    pick_valid = 1'b0;
    pick_port  = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (waiting_q[port]) begin
        pick_valid = 1'b1;
        pick_port  = PORT_IDX_W'(port);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Remainder of the time since the cycle start, one bit per cycle
  // ---------------------------------------------------------------------------
  // A new step restarts the port under way, so every result is taken from a
  // time of day after the last step.

  assign rest_shift = {rest_q[INTERVAL_W-1:0], elapsed_q[TOD_W-1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= RESYNC_IDLE;
      waiting_q <= '0;
      port_q    <= '0;
      now_q     <= '0;
      elapsed_q <= '0;
      divisor_q <= '0;
      rest_q    <= '0;
      count_q   <= '0;
      ahead_q   <= 1'b0;
      taken_q   <= 1'b0;
      start_q   <= '0;
    end else if (tod_step) begin
      state_q   <= RESYNC_IDLE;
      waiting_q <= waiting_q | port_running;
    end else begin
      unique case (state_q)
        RESYNC_IDLE: begin
          if (pick_valid) begin
            state_q   <= RESYNC_LOAD;
            port_q    <= pick_port;
            now_q     <= tod_q;
            divisor_q <= run_cycle_q[pick_port];
          end
        end
        RESYNC_LOAD: begin
          state_q   <= RESYNC_DIVIDE;
          elapsed_q <= now_q - cycle_start_q[port_q];
          ahead_q   <= stamp64_before(now_q, cycle_start_q[port_q]);
          taken_q   <= !stamp64_before(now_q, take_time_q[port_q]);
          rest_q    <= '0;
          count_q   <= COUNT_W'(TOD_W);
        end
        RESYNC_DIVIDE: begin
          elapsed_q <= elapsed_q << 1;
          rest_q <= (rest_shift >= {1'b0, divisor_q}) ? rest_shift - {1'b0, divisor_q} : rest_shift;
          count_q <= count_q - 1'b1;
          if (count_q == COUNT_W'(1)) begin
            state_q <= RESYNC_START;
          end
        end
        RESYNC_START: begin
          state_q <= RESYNC_END;
          start_q <= now_q - TOD_W'(rest_q);
        end
        RESYNC_END: begin
          state_q <= RESYNC_SETTLE;
          count_q <= COUNT_W'(SETTLE_CYCLES);
        end
        default: begin
          count_q <= count_q - 1'b1;
          if (count_q == COUNT_W'(1)) begin
            state_q <= RESYNC_IDLE;
            waiting_q[port_q] <= 1'b0;
          end
        end
      endcase
    end
  end

  function automatic logic stamp64_before(input logic [TOD_W-1:0] a, input logic [TOD_W-1:0] b);
    logic [TOD_W-1:0] difference;
    difference = a - b;
    return difference[TOD_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  // A list whose cycle has not yet started keeps its position.

  assign resync_busy  = waiting_q;
  assign resync_done  = (state_q == RESYNC_END) && !tod_step;
  assign resync_port  = port_q;
  assign resync_move  = !ahead_q;
  assign resync_taken = taken_q;
  assign resync_start = start_q;
  assign resync_end   = start_q + TOD_W'(divisor_q);

endmodule
