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
    // answered in stage 1
    input  logic                      outq_answer_push,
    input  group_head_t               outq_answer_head,
    output logic        [COUNT_W-1:0] outq_count,
    // to the port stage
    output logic                      dwrr_port_head_valid,
    input  logic                      dwrr_port_head_ready,
    output group_head_t               dwrr_port_head
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic        [  DEPTH-1:0][$bits(group_head_t)-1:0] slot_q;
  logic        [  PTR_W-1:0]                          rd_ptr_q;
  logic        [  PTR_W-1:0]                          wr_ptr_q;
  logic        [  PTR_W-1:0]                          wr_ptr_second;
  logic        [COUNT_W-1:0]                          count_q;
  logic                                               bypass;
  logic                                               take;
  logic                                               bypass_taken;
  logic        [        1:0]                          pushes;
  group_head_t [        1:0]                          push_head;
  logic        [        1:0]                          store;

  // Two records can arrive in one cycle, from different groups, so their
  // order is free. They are gathered with the write-back record first.
  always_comb begin
    pushes    = '0;
    push_head = '0;
    if (outq_push) begin
      pushes[0]    = 1'b1;
      push_head[0] = outq_push_head;
      if (outq_answer_push) begin
        pushes[1]    = 1'b1;
        push_head[1] = outq_answer_head;
      end
    end else if (outq_answer_push) begin
      pushes[0]    = 1'b1;
      push_head[0] = outq_answer_head;
    end
  end

  // A record pushed into an empty queue is offered in the same cycle and is
  // stored only if the port stage does not take it.
  assign bypass = (count_q == '0);
  assign dwrr_port_head_valid = !bypass || pushes[0];
  assign dwrr_port_head = bypass ? push_head[0] : group_head_t'(slot_q[rd_ptr_q]);
  assign take = dwrr_port_head_valid && dwrr_port_head_ready && !bypass;
  assign bypass_taken = bypass && dwrr_port_head_ready;
  assign store[0] = pushes[0] && !bypass_taken;
  assign store[1] = pushes[1];
  assign outq_count = count_q;
  assign wr_ptr_second = store[0] ? ((wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1) :
      wr_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(store[0]) + COUNT_W'(store[1]) - COUNT_W'(take);
      if (take) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (store[1]) begin
        wr_ptr_q <= (wr_ptr_second == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_second + 1'b1;
      end else if (store[0]) begin
        wr_ptr_q <= wr_ptr_second;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store[0]) begin
      slot_q[wr_ptr_q] <= push_head[0];
    end
    if (store[1]) begin
      slot_q[wr_ptr_second] <= push_head[1];
    end
  end

endmodule
