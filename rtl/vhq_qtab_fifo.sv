// =============================================================================
// vhq_qtab_fifo.sv
// Small flop FIFO with registered output
// =============================================================================

module vhq_qtab_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [  DEPTH-1:0][WIDTH-1:0] slot_q;
  logic [  PTR_W-1:0]            write_pointer_q;
  logic [  PTR_W-1:0]            read_pointer_q;
  logic [COUNT_W-1:0]            count_q;
  logic                          pop;

  assign pop       = pop_valid && pop_ready;
  assign pop_valid = (count_q != '0);
  assign pop_data  = slot_q[read_pointer_q];
  assign count     = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LAST) ? '0 : write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q == LAST) ? '0 : read_pointer_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // The free slot under the write pointer takes the data in every cycle, so
  // the slots do not wait for a late push. Only the pointers follow it.
  always_ff @(posedge clk) begin
    if (count_q != COUNT_W'(DEPTH)) begin
      slot_q[write_pointer_q] <= push_data;
    end
  end

endmodule
