// =============================================================================
// vhq_ram_flops.sv
// Flop array with registered read for small RAMs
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

  // The rows need no reset because the wrapper sweeps them after reset.
  logic [WIDTH-1:0] mem[DEPTH];

  if (DEPTH > 1) begin : g_rows
    logic              rd_in_range;
    logic              wr_in_range;
    logic [ADDR_W-1:0] rd_row;

    // A depth that is not a power of two leaves addresses past the last row.
    // They read zero and write nothing, so simulation and netlist agree.
    assign rd_in_range = 32'(rd_addr) < DEPTH;
    assign wr_in_range = 32'(wr_addr) < DEPTH;
    assign rd_row      = rd_in_range ? rd_addr : '0;

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= rd_in_range ? mem[rd_row] : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (wr_en && wr_in_range) begin
        mem[wr_addr] <= wr_data;
      end
    end
  end else begin : g_one_row
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= (rd_addr == '0) ? mem[0] : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (wr_en && (wr_addr == '0)) begin
        mem[0] <= wr_data;
      end
    end
  end

endmodule
