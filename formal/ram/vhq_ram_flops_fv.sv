// =============================================================================
// vhq_ram_flops_fv.sv
// Flop array model with one-bit read faults for proofs
// =============================================================================

module vhq_ram_flops #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  // The proof script cuts fault loose, so the solver picks it for every read.
  // At most one stored bit is wrong, in data or check bits.
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] fault;

  assign fault = '0;

  always_comb assume ((fault & (fault - 1'b1)) == '0);

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr] ^ fault;
    end
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

endmodule
