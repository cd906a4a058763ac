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

  // Time is kept in picoseconds so the nanosecond count never drifts.
  longint unsigned time_ps;

  task automatic set_time_ns(input longint unsigned start_ns);
    time_ps = start_ns * 1000;
    tod_ns  = start_ns;
  endtask

  initial begin
    longint unsigned start_ns;
    if (!$value$plusargs("tod_start=%d", start_ns)) start_ns = 64'd1_000_000_007;
    set_time_ns(start_ns);
  end

  always @(posedge clk) begin
    time_ps = time_ps + PERIOD_PS;
    tod_ns <= time_ps / 1000;
  end

  function automatic longint unsigned now_ps();
    return time_ps;
  endfunction

endmodule
