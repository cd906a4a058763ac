// =============================================================================
// vhq_csel_outq.sv
// Subscriber head queue with empty bypass
// =============================================================================

module vhq_csel_outq #(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  logic [  DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [INDEX_W-1:0]            head_q;
  logic [INDEX_W-1:0]            tail_q;
  logic [COUNT_W-1:0]            count_q;
  logic                          empty;
  logic                          store;
  logic                          take;

  // ---------------------------------------------------------------------------
  // Output and bypass
  // ---------------------------------------------------------------------------

  assign empty     = (count_q == '0);
  assign out_valid = !empty || in_valid;
  assign out_data  = empty ? in_data : entry_q[head_q];
  assign count     = count_q;

  assign store     = in_valid && !(empty && out_ready);
  assign take      = !empty && out_ready;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (store) begin
        tail_q <= (tail_q == INDEX_W'(DEPTH - 1)) ? '0 : tail_q + 1'b1;
      end
      if (take) begin
        head_q <= (head_q == INDEX_W'(DEPTH - 1)) ? '0 : head_q + 1'b1;
      end
      if (store != take) begin
        count_q <= store ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (store) begin
      entry_q[tail_q] <= in_data;
    end
  end

endmodule
