// =============================================================================
// vhq_gate_resync.sv
// Cycle position of one running list after a time step
// =============================================================================

module vhq_gate_resync
  import vhq_pkg::*;
  import vhq_gate_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  tod_step,
    input  logic [     TOD_W-1:0] step_ns,
    input  logic [     TOD_W-1:0] tod_q,
    input  logic                  port_running,
    input  logic [     TOD_W-1:0] cycle_start_q,
    input  logic [     TOD_W-1:0] cycle_end_q,
    input  logic [INTERVAL_W-1:0] run_cycle_q,
    input  logic                  take_valid_q,
    input  logic [     TOD_W-1:0] take_time_q,
    output logic                  resync_busy,
    output logic                  resync_hold,
    output logic                  resync_shut,
    output logic                  resync_done,
    output logic                  resync_move,
    output logic                  resync_clear,
    output logic                  resync_taken,
    output logic [     TOD_W-1:0] resync_start,
    output logic [     TOD_W-1:0] resync_end,
    output logic [   GTIME_W-1:0] resync_shift_ns
);

  localparam int unsigned HALF_W = TOD_W / 2;
  localparam int unsigned COUNT_W = $clog2(TOD_W + 2);
  localparam int unsigned SKIP_W = $clog2(INTERVAL_W);
  localparam int unsigned DIGIT_W = 4;
  localparam int unsigned DIGITS = 1 << DIGIT_W;
  localparam int unsigned ODD_MULTIPLES = DIGITS / 2;
  localparam int unsigned MULTIPLE_W = INTERVAL_W + DIGIT_W;

  // Visits to the port that were issued before its move are still in the
  // walker's pipeline for this many cycles, and must stay void.
  localparam int unsigned SETTLE_CYCLES = 5;

  // The gates stay shut after the move for as many cycles as it saved by
  // taking four bits a cycle, so they open N cycles after the step as with
  // two bits a cycle. The port stage uses the gap to choose and check its
  // heads against the moved windows.
  localparam int unsigned SHUT_W = COUNT_W;

  typedef enum logic [2:0] {
    RESYNC_IDLE,
    RESYNC_NORM,
    RESYNC_LOAD,
    RESYNC_DIVIDE,
    RESYNC_SUM_LO,
    RESYNC_SUM_HI,
    RESYNC_SETTLE
  } resync_state_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  resync_state_e                                     state_q;
  logic          [        TOD_W-1:0]                 now_q;
  logic          [        TOD_W-1:0]                 total_q;
  logic          [   INTERVAL_W-1:0]                 divisor_q;
  logic          [ODD_MULTIPLES-1:1][MULTIPLE_W-1:0] odd_multiple_q;
  logic          [        TOD_W-1:0]                 stream_q;
  logic          [      COUNT_W-1:0]                 bits_q;
  logic          [       SKIP_W-1:0]                 skip_q;
  logic          [   INTERVAL_W-1:0]                 rest_q;
  logic          [      COUNT_W-1:0]                 count_q;
  logic                                              take_seen_q;
  logic          [        TOD_W-1:0]                 take_at_q;
  logic                                              taken_q;
  logic                                              keep_q;
  logic          [       SHUT_W-1:0]                 saved_q;
  logic          [       SHUT_W-1:0]                 shut_q;

  // cycle start and end plus the step, then less the remainder
  logic          [       HALF_W-1:0]                 start_sum_lo_q;
  logic          [       HALF_W-1:0]                 end_sum_lo_q;
  logic                                              start_sum_carry_q;
  logic                                              end_sum_carry_q;
  logic          [       HALF_W-1:0]                 start_sum_hi_q;
  logic          [       HALF_W-1:0]                 end_sum_hi_q;
  logic          [       HALF_W-1:0]                 start_lo_q;
  logic          [       HALF_W-1:0]                 end_lo_q;
  logic                                              start_borrow_q;
  logic                                              end_borrow_q;
  logic          [      GTIME_W-1:0]                 shift_q;

  logic          [      COUNT_W-1:0]                 total_zeros;
  logic          [       SKIP_W-1:0]                 cycle_skip;
  logic                                              move_owed;
  logic          [      COUNT_W-1:0]                 load_bits;
  logic          [TOD_W+DIGIT_W-2:0]                 stream_pad;
  logic          [      COUNT_W-1:0]                 pad_load_bits;
  logic          [       DIGITS-1:0][MULTIPLE_W-1:0] multiple;
  logic          [   MULTIPLE_W-1:0]                 shifted;
  logic          [       DIGITS-1:1][  MULTIPLE_W:0] difference;
  logic          [         DIGITS:1]                 fits;
  logic          [   INTERVAL_W-1:0]                 rest_next;

  // ---------------------------------------------------------------------------
  // Step total and operand widths
  // ---------------------------------------------------------------------------
  // The list moves by the largest multiple of its cycle time within the step,
  // which keeps it on its own grid of cycle boundaries. Steps that arrive
  // before the move add up, and a step after it counts alone. The port's
  // change is sampled at the step, before the new time can take it at the
  // wire.

  assign move_owed = (state_q != RESYNC_IDLE) && (state_q != RESYNC_SUM_HI) &&
      (state_q != RESYNC_SETTLE);

  always_comb begin
    total_zeros = COUNT_W'(TOD_W);
    for (int bit_index = 0; bit_index < TOD_W; bit_index++) begin
      if (total_q[bit_index]) begin
        total_zeros = COUNT_W'(TOD_W - 1 - bit_index);
      end
    end
  end

  // Bits of the cycle time below its top bit
  always_comb begin
    cycle_skip = '0;
    for (int bit_index = 0; bit_index < INTERVAL_W; bit_index++) begin
      if (divisor_q[bit_index]) begin
        cycle_skip = SKIP_W'(bit_index);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Remainder of the step by the cycle time
  // ---------------------------------------------------------------------------
  // The step is left-aligned and its top bits below the width of the cycle
  // time are loaded at once. The rest are taken four bits per cycle, against
  // every multiple of the cycle time up to fifteen in parallel, so that one
  // subtraction lies between two registers. Zeros are put in front of the
  // step so that the bits left are a whole number of digits.

  assign load_bits = (((bits_q - COUNT_W'(skip_q)) & COUNT_W'(1)) != '0) ? COUNT_W'(skip_q) :
      COUNT_W'(skip_q) + 1'b1;

  assign stream_pad = {(DIGIT_W - 1)'(0), stream_q};
  assign pad_load_bits = COUNT_W'(skip_q) + COUNT_W'(DIGIT_W - 1) -
      ((COUNT_W'(skip_q) - bits_q) & COUNT_W'(DIGIT_W - 1));

  // Multiples of the cycle time
  always_comb begin
    multiple[0] = '0;
    multiple[1] = MULTIPLE_W'(divisor_q);
    for (int factor = 2; factor < DIGITS; factor++) begin
      if ((factor % 2) == 1) begin
        multiple[factor] = odd_multiple_q[factor/2];
      end else begin
        multiple[factor] = multiple[factor/2] << 1;
      end
    end
  end

  // One digit
  assign shifted = {rest_q, stream_q[TOD_W-1-:DIGIT_W]};

  always_comb begin
    for (int factor = 1; factor < DIGITS; factor++) begin
      difference[factor] = {1'b0, shifted} - {1'b0, multiple[factor]};
      fits[factor]       = !difference[factor][MULTIPLE_W];
    end
    fits[DIGITS] = 1'b0;
  end

  // The multiples that fit form a run from one, so the largest is the last of
  // that run.
  always_comb begin
    rest_next = fits[1] ? '0 : INTERVAL_W'(shifted);
    for (int factor = 1; factor < DIGITS; factor++) begin
      if (fits[factor] && !fits[factor+1]) begin
        rest_next |= INTERVAL_W'(difference[factor]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= RESYNC_IDLE;
      now_q             <= '0;
      total_q           <= '0;
      divisor_q         <= '0;
      odd_multiple_q    <= '0;
      stream_q          <= '0;
      bits_q            <= '0;
      skip_q            <= '0;
      rest_q            <= '0;
      count_q           <= '0;
      take_seen_q       <= 1'b0;
      take_at_q         <= '0;
      taken_q           <= 1'b0;
      keep_q            <= 1'b0;
      saved_q           <= '0;
      start_sum_lo_q    <= '0;
      end_sum_lo_q      <= '0;
      start_sum_carry_q <= 1'b0;
      end_sum_carry_q   <= 1'b0;
      start_sum_hi_q    <= '0;
      end_sum_hi_q      <= '0;
      start_lo_q        <= '0;
      end_lo_q          <= '0;
      start_borrow_q    <= 1'b0;
      end_borrow_q      <= 1'b0;
      shift_q           <= '0;
    end else if (tod_step && port_running) begin
      state_q   <= RESYNC_NORM;
      now_q     <= tod_q;
      total_q   <= move_owed ? total_q + step_ns : step_ns;
      divisor_q <= run_cycle_q;
      if (!move_owed) begin
        take_seen_q <= take_valid_q;
        take_at_q   <= take_time_q;
      end
    end else begin
      unique case (state_q)
        RESYNC_NORM: begin
          state_q <= RESYNC_LOAD;
          stream_q <= total_q << total_zeros;
          bits_q <= COUNT_W'(TOD_W) - total_zeros;
          skip_q <= cycle_skip;
          odd_multiple_q[1] <= multiple[2] + multiple[1];
          odd_multiple_q[2] <= multiple[4] + multiple[1];
          odd_multiple_q[3] <= multiple[8] - multiple[1];
          odd_multiple_q[4] <= multiple[8] + multiple[1];
          odd_multiple_q[5] <= multiple[8] + multiple[2] + multiple[1];
          odd_multiple_q[6] <= multiple[8] + multiple[4] + multiple[1];
          odd_multiple_q[7] <= (multiple[8] << 1) - multiple[1];
          taken_q <= take_seen_q && !stamp64_before(now_q, take_at_q);
          keep_q <= stamp64_before(
              now_q, cycle_start_q
          ) || (take_seen_q && stamp64_before(
              now_q, take_at_q
          ));
          {start_sum_carry_q, start_sum_lo_q} <= {1'b0, cycle_start_q[HALF_W-1:0]} +
              {1'b0, total_q[HALF_W-1:0]};
          {end_sum_carry_q, end_sum_lo_q} <= {1'b0, cycle_end_q[HALF_W-1:0]} +
              {1'b0, total_q[HALF_W-1:0]};
        end
        RESYNC_LOAD: begin
          start_sum_hi_q <= cycle_start_q[TOD_W-1:HALF_W] + total_q[TOD_W-1:HALF_W] +
              HALF_W'(start_sum_carry_q);
          end_sum_hi_q <= cycle_end_q[TOD_W-1:HALF_W] + total_q[TOD_W-1:HALF_W] +
              HALF_W'(end_sum_carry_q);
          if (bits_q <= COUNT_W'(skip_q)) begin
            state_q <= RESYNC_SUM_LO;
            rest_q  <= total_q[INTERVAL_W-1:0];
            saved_q <= '0;
          end else begin
            state_q  <= RESYNC_DIVIDE;
            rest_q   <= INTERVAL_W'(stream_pad >> (TOD_W + DIGIT_W - 1 - 32'(pad_load_bits)));
            stream_q <= TOD_W'((stream_pad << pad_load_bits) >> (DIGIT_W - 1));
            count_q  <= (bits_q + COUNT_W'(DIGIT_W - 1) - pad_load_bits) >> 2;
            saved_q  <= (bits_q + 1'b1 - load_bits) >> 2;
          end
        end
        RESYNC_DIVIDE: begin
          rest_q   <= rest_next;
          stream_q <= stream_q << DIGIT_W;
          count_q  <= count_q - 1'b1;
          if (count_q == COUNT_W'(1)) begin
            state_q <= RESYNC_SUM_LO;
          end
        end
        RESYNC_SUM_LO: begin
          state_q <= RESYNC_SUM_HI;
          shift_q <= total_q[GTIME_W-1:0] - rest_q;
          {start_borrow_q, start_lo_q} <= {1'b0, start_sum_lo_q} - {1'b0, rest_q};
          {end_borrow_q, end_lo_q} <= {1'b0, end_sum_lo_q} - {1'b0, rest_q};
        end
        RESYNC_SUM_HI: begin
          state_q <= RESYNC_SETTLE;
          count_q <= COUNT_W'(SETTLE_CYCLES);
        end
        RESYNC_SETTLE: begin
          count_q <= count_q - 1'b1;
          if (count_q == COUNT_W'(1)) begin
            state_q <= RESYNC_IDLE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Shut after the move
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shut_q <= '0;
    end else if (tod_step && port_running) begin
      shut_q <= '0;
    end else if (state_q == RESYNC_SUM_HI) begin
      shut_q <= saved_q;
    end else if (shut_q != '0) begin
      shut_q <= shut_q - 1'b1;
    end
  end

  function automatic logic stamp64_before(input logic [TOD_W-1:0] a, input logic [TOD_W-1:0] b);
    logic [TOD_W-1:0] gap;
    gap = a - b;
    return gap[TOD_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  // The walker and the windows take the move at the end of the done cycle, so
  // the gates stay held through it. A list whose cycle has not started, or
  // whose change is still ahead of the new time, keeps its position and its
  // windows. A change that the step passed is taken at once, and the windows
  // of its port are cleared, because they mix the two lists.

  assign resync_done = (state_q == RESYNC_SUM_HI);
  assign resync_hold = (tod_step && port_running) || move_owed || resync_done;
  assign resync_shut = (shut_q != '0) && !resync_hold;
  assign resync_busy = resync_hold || (state_q == RESYNC_SETTLE);
  assign resync_move = !keep_q;
  assign resync_clear = !keep_q && taken_q;
  assign resync_taken = taken_q;
  assign resync_start = {start_sum_hi_q - HALF_W'(start_borrow_q), start_lo_q};
  assign resync_end = {end_sum_hi_q - HALF_W'(end_borrow_q), end_lo_q};
  assign resync_shift_ns = shift_q;

endmodule
