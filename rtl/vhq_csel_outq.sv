// =============================================================================
// vhq_csel_outq.sv
// Subscriber head queue with reservations and empty bypass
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
    output logic [COUNT_W-1:0] count,
    // reservations
    input  logic               reserve,
    input  logic               unreserve,
    output logic               reserve_free,
    output logic [COUNT_W-1:0] reserved
);

  logic [  DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [INDEX_W-1:0]            head_q;
  logic [INDEX_W-1:0]            tail_q;
  logic [COUNT_W-1:0]            count_q;
  logic                          empty;
  logic                          empty_q;
  logic                          store;
  logic                          take;
  logic                          leave;
  logic [COUNT_W-1:0]            reserved_q;

  // ---------------------------------------------------------------------------
  // Output and bypass
  // ---------------------------------------------------------------------------

  // The empty flag has its own flop because it selects the bypass for every
  // bit of the head, which starts the shaper's answer match.
  assign empty     = empty_q;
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
      empty_q <= 1'b1;
    end else begin
      if (store) begin
        tail_q <= (tail_q == INDEX_W'(DEPTH - 1)) ? '0 : tail_q + 1'b1;
      end
      if (take) begin
        head_q <= (head_q == INDEX_W'(DEPTH - 1)) ? '0 : head_q + 1'b1;
      end
      if (store != take) begin
        count_q <= store ? count_q + 1'b1 : count_q - 1'b1;
        empty_q <= !store && (count_q == COUNT_W'(1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reservations
  // ---------------------------------------------------------------------------

  // Every record that can produce a head reserves an entry when it is taken,
  // so the queue never overflows. A record that sends nothing returns its
  // entry, and an entry that leaves the queue returns its own.
  assign leave        = out_valid && out_ready;
  assign reserve_free = (reserved_q < COUNT_W'(DEPTH));
  assign reserved     = reserved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (reserve || unreserve || leave) begin
      reserved_q <= reserved_q + COUNT_W'(reserve) - COUNT_W'(unreserve) - COUNT_W'(leave);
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
