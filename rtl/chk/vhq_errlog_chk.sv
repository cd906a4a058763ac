// =============================================================================
// vhq_errlog_chk.sv
// Log FIFO and overflow count assertions
// =============================================================================

module vhq_errlog_chk
  import vhq_pkg::*;
#(
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic                   pop,
    input logic                   push_to_head,
    input logic                   ram_init_done,
    input logic                   ram_rd_en,
    input logic                   ram_wr_en,
    input logic                   read_pending_q,
    input logic                   head_valid_q,
    input logic [    COUNT_W-1:0] count_q,
    input logic [    COUNT_W-1:0] ram_count_q,
    input logic [           15:0] errlog_csr_overflow,
    input logic                   errlog_csr_valid,
    input logic                   csr_errlog_clear_overflow,
    input logic                   csr_errlog_pop,
    input logic [ERR_SOURCES-1:0] hold_valid_q,
    input logic [ERR_SOURCES-1:0] hold_drain
);

  // Occupancy
  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(DEPTH));
  a_count_split :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_q == ram_count_q + COUNT_W'(head_valid_q) + COUNT_W'(read_pending_q));
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && (count_q == COUNT_W'(DEPTH)) |-> pop);
  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0);
  a_valid_shown :
  assert property (@(posedge clk) disable iff (!rst_n) errlog_csr_valid == (count_q != '0));

  // RAM use
  a_ram_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_init_done |-> !ram_rd_en && !ram_wr_en);
  a_ram_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_wr_en |-> ram_count_q < COUNT_W'(DEPTH - 1) || ram_rd_en);
  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_to_head |-> ram_count_q == '0 && (!read_pending_q || pop));
  a_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_valid_q && read_pending_q));

  // Holding registers
  a_drain_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      hold_drain
  ) && ((hold_drain & ~hold_valid_q) == '0));

  // Overflow count
  a_overflow_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    errlog_csr_overflow == 16'hFFFF && !csr_errlog_clear_overflow |=>
      errlog_csr_overflow == 16'hFFFF);
  a_overflow_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
    !csr_errlog_clear_overflow |=> errlog_csr_overflow >= $past(
      errlog_csr_overflow
  ));

  logic unused_pop_request;
  assign unused_pop_request = csr_errlog_pop;

endmodule
