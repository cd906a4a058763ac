// =============================================================================
// vhq_dwrr_outq.sv
// Group head output queue with bypass
// =============================================================================

module vhq_dwrr_outq
  import vhq_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // from the write-back stage
    input  logic                      outq_push,
    input  group_head_t               outq_push_head,
    output logic        [COUNT_W-1:0] outq_count,
    // to the port stage
    output logic                      dwrr_port_head_valid,
    input  logic                      dwrr_port_head_ready,
    output group_head_t               dwrr_port_head
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [  DEPTH-1:0][$bits(group_head_t)-1:0] slot_q;
  logic [  PTR_W-1:0]                          rd_ptr_q;
  logic [  PTR_W-1:0]                          wr_ptr_q;
  logic [COUNT_W-1:0]                          count_q;
  logic                                        bypass;
  logic                                        store;
  logic                                        take;

  // A record pushed into an empty queue is offered in the same cycle and is
  // stored only if the port stage does not take it.
  assign bypass = (count_q == '0);
  assign dwrr_port_head_valid = !bypass || outq_push;
  assign dwrr_port_head = bypass ? outq_push_head : group_head_t'(slot_q[rd_ptr_q]);
  assign take = dwrr_port_head_valid && dwrr_port_head_ready && !bypass;
  assign store = outq_push && !(bypass && dwrr_port_head_ready);
  assign outq_count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(store) - COUNT_W'(take);
      if (take) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (store) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      slot_q[wr_ptr_q] <= outq_push_head;
    end
  end

endmodule
