// =============================================================================
// vhq_qtab_fifo.sv
// Small flop FIFO, output optionally from a register
// =============================================================================

module vhq_qtab_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned OUT_REG = 0,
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
  logic                          slot_push;
  logic                          slot_pop;
  logic                          slot_free;

  assign pop   = pop_valid && pop_ready;
  assign count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (slot_push) begin
        write_pointer_q <= (write_pointer_q == LAST) ? '0 : write_pointer_q + 1'b1;
      end
      if (slot_pop) begin
        read_pointer_q <= (read_pointer_q == LAST) ? '0 : read_pointer_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // The free slot under the write pointer takes the data in every cycle, so
  // the slots do not wait for a late push. Only the pointers follow it.
  always_ff @(posedge clk) begin
    if (slot_free) begin
      slot_q[write_pointer_q] <= push_data;
    end
  end

  if (OUT_REG == 0) begin : g_direct

    assign slot_free = (count_q != COUNT_W'(DEPTH));
    assign slot_push = push;
    assign slot_pop  = pop;
    assign pop_valid = (count_q != '0);
    assign pop_data  = slot_q[read_pointer_q];

  end else begin : g_out_reg

    // ---------------------------------------------------------------------------
    // Output register
    // ---------------------------------------------------------------------------
    // The oldest entry is held in its own register and the slots keep the
    // rest, so the reader sees only flops. An entry pushed into an empty
    // FIFO, or behind a popped last entry, goes straight to the register,
    // which keeps the latency of the direct form.

    logic [COUNT_W-1:0] stored_q;
    logic               out_valid_q;
    logic [  WIDTH-1:0] out_data_q;
    logic               out_direct;
    logic               out_refill;

    assign out_direct = push && (!out_valid_q || (pop && (stored_q == '0)));
    assign out_refill = pop && (stored_q != '0);
    assign slot_free  = (stored_q != COUNT_W'(DEPTH));
    assign slot_push  = push && !out_direct;
    assign slot_pop   = out_refill;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored_q    <= '0;
        out_valid_q <= 1'b0;
      end else begin
        stored_q    <= stored_q + COUNT_W'(slot_push) - COUNT_W'(slot_pop);
        out_valid_q <= (out_valid_q && !pop) || push || (stored_q != '0);
      end
    end

    always_ff @(posedge clk) begin
      if (out_refill) begin
        out_data_q <= slot_q[read_pointer_q];
      end else if (out_direct) begin
        out_data_q <= push_data;
      end
    end

    assign pop_valid = out_valid_q;
    assign pop_data  = out_data_q;

  end

endmodule
