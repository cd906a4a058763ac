// =============================================================================
// vhq_ram_1r1w_fv.sv
// Behavioural RAM wrapper model for proofs
// =============================================================================

module vhq_ram_1r1w
  import vhq_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned MIRROR = 0,
    parameter  int unsigned SCRUB  = 0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       rd_en,
    input  logic          [ADDR_W-1:0] rd_addr,
    output logic          [ WIDTH-1:0] rd_data,
    output logic                       rd_corrected,
    output logic                       rd_uncorrectable,
    input  logic                       wr_en,
    input  logic          [ADDR_W-1:0] wr_addr,
    input  logic          [ WIDTH-1:0] wr_data,
    output logic                       init_done,
    output scrub_report_t              scrub_report
);

  // The rows are cleared by the reset, as the wrapper's sweep leaves them, and
  // a read returns the old row on a same-cycle write, as the wrapper does.
  // Error correction and the scrub are left out, since no bit is flipped here.
  logic [DEPTH-1:0][WIDTH-1:0] row_q;
  logic                        init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q       <= '0;
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
      if (wr_en && (32'(wr_addr) < DEPTH)) begin
        row_q[wr_addr] <= wr_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= (32'(rd_addr) < DEPTH) ? row_q[rd_addr] : '0;
    end
  end

  assign init_done        = init_done_q;
  assign rd_corrected     = 1'b0;
  assign rd_uncorrectable = 1'b0;
  assign scrub_report     = '0;

  logic unused_mirror;
  assign unused_mirror = (MIRROR != 0) || (SCRUB != 0);

endmodule
