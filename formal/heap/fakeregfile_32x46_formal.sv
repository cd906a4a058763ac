// =============================================================================
// fakeregfile_32x46_formal.sv
// Register file model with the rows the tiny build uses
// =============================================================================

// The register files are hard macros. The proofs model them with the four
// rows that the tiny build addresses, so that the unused rows add no state.
module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  localparam int unsigned ROWS = 4;
  localparam int unsigned COLS = 46;

  logic [ROWS-1:0][COLS-1:0] mem;

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (raddr_in < ROWS) ? mem[raddr_in[1:0]] : '0;
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in && (waddr_in < ROWS)) begin
      mem[waddr_in[1:0]] <= (wdata_in & wmask_in) | (mem[waddr_in[1:0]] & ~wmask_in);
    end
  end

endmodule
