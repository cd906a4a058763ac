// =============================================================================
// vhq_csel_outq_chk.sv
// Assertions for the class selector output queue
// =============================================================================

module vhq_csel_outq_chk #(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [COUNT_W-1:0] count_q,
    input logic               empty_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_empty_flag :
  assert property (empty_q == (count_q == '0))
  else $error("output queue empty flag %0b against count %0d", empty_q, count_q);

  a_count_bounded :
  assert property (count_q <= COUNT_W'(DEPTH))
  else $error("output queue holds %0d entries", count_q);

endmodule
