// =============================================================================
// vhq_tb_tod.sv
// Time-of-day counter model
// =============================================================================

module vhq_tb_tod
  import vhq_pkg::*;
#(
    parameter longint unsigned PERIOD_PS = 2353
) (
    input  logic             clk,
    output logic [TOD_W-1:0] tod_ns
);

  // Whole nanoseconds and the picoseconds past them are kept apart, so the
  // count never drifts and a time near 2^64 ns does not overflow.
  longint unsigned time_ns;
  int unsigned     fraction_ps;

  task automatic set_time_ns(input longint unsigned start_ns);
    time_ns     = start_ns;
    fraction_ps = 0;
    tod_ns      = start_ns;
  endtask

  initial begin
    longint unsigned start_ns;
    if (!$value$plusargs("tod_start=%d", start_ns)) start_ns = 64'd1_000_000_007;
    set_time_ns(start_ns);
  end

  always @(posedge clk) begin
    fraction_ps = fraction_ps + PERIOD_PS;
    time_ns     = time_ns + fraction_ps / 1000;
    fraction_ps = fraction_ps % 1000;
    tod_ns <= time_ns;
  end

  function automatic longint unsigned now_ps();
    return time_ns * 1000 + fraction_ps;
  endfunction

endmodule
