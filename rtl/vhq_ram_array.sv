// =============================================================================
// vhq_ram_array.sv
// One RAM copy as flops or tiled register files
// =============================================================================

module vhq_ram_array
  import vhq_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  localparam store_kind_e KIND = store_kind(DEPTH, WIDTH);

  if (KIND == STORE_FLOPS) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------

    vhq_ram_flops #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_flops (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

    logic unused_rst_n;
    assign unused_rst_n = rst_n;

  end else begin : g_tiles

    // -------------------------------------------------------------------------
    // Tile grid
    // -------------------------------------------------------------------------

    localparam int unsigned TILE_ROWS = store_rows(KIND);
    localparam int unsigned TILE_COLS = store_cols(KIND);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_ROWS);
    localparam int unsigned ROW_TILES = ceil_div(DEPTH, TILE_ROWS);
    localparam int unsigned COL_TILES = ceil_div(WIDTH, TILE_COLS);
    localparam int unsigned PADDED_W = COL_TILES * TILE_COLS;

    logic [TILE_ADDR_W-1:0]               rd_row;
    logic [TILE_ADDR_W-1:0]               wr_row;
    logic [  ROW_TILES-1:0]               rd_tile;
    logic [  ROW_TILES-1:0]               wr_tile;
    logic [  ROW_TILES-1:0]               tile_rd_en;
    logic [  ROW_TILES-1:0]               tile_wr_en;
    logic [  ROW_TILES-1:0]               rd_tile_q;
    logic [   PADDED_W-1:0]               wr_data_padded;
    logic [   PADDED_W-1:0]               rd_data_padded;
    logic [  ROW_TILES-1:0][PADDED_W-1:0] tile_rd_data;

    // Row and tile select
    if (ADDR_W > TILE_ADDR_W) begin : g_deep
      localparam int unsigned TILE_SEL_W = ADDR_W - TILE_ADDR_W;

      assign rd_row = rd_addr[TILE_ADDR_W-1:0];
      assign wr_row = wr_addr[TILE_ADDR_W-1:0];

      for (genvar tile = 0; tile < ROW_TILES; tile++) begin : g_sel
        assign rd_tile[tile] = (rd_addr[ADDR_W-1:TILE_ADDR_W] == TILE_SEL_W'(tile));
        assign wr_tile[tile] = (wr_addr[ADDR_W-1:TILE_ADDR_W] == TILE_SEL_W'(tile));
      end
    end else begin : g_shallow
      assign rd_row  = TILE_ADDR_W'(rd_addr);
      assign wr_row  = TILE_ADDR_W'(wr_addr);
      assign rd_tile = 1'b1;
      assign wr_tile = 1'b1;
    end

    assign tile_rd_en = rd_tile & {ROW_TILES{rd_en}};
    assign tile_wr_en = wr_tile & {ROW_TILES{wr_en}};
    assign wr_data_padded = PADDED_W'(wr_data);

    // Macros
    for (genvar row_tile = 0; row_tile < ROW_TILES; row_tile++) begin : g_row
      for (genvar col_tile = 0; col_tile < COL_TILES; col_tile++) begin : g_col
        localparam int unsigned LSB = col_tile * TILE_COLS;

        if (KIND == STORE_RF_32X46) begin : g_macro
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en[row_tile]),
              .raddr_in (rd_row),
              .rdata_out(tile_rd_data[row_tile][LSB+:TILE_COLS]),
              .wclk     (clk),
              .wen_in   (tile_wr_en[row_tile]),
              .waddr_in (wr_row),
              .wdata_in (wr_data_padded[LSB+:TILE_COLS]),
              .wmask_in ({TILE_COLS{1'b1}})
          );
        end else begin : g_macro
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en[row_tile]),
              .raddr_in (rd_row),
              .rdata_out(tile_rd_data[row_tile][LSB+:TILE_COLS]),
              .wclk     (clk),
              .wen_in   (tile_wr_en[row_tile]),
              .waddr_in (wr_row),
              .wdata_in (wr_data_padded[LSB+:TILE_COLS]),
              .wmask_in ({TILE_COLS{1'b1}})
          );
        end
      end
    end

    // Read tile, one-hot and held until the next read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_tile_q <= '0;
      end else if (rd_en) begin
        rd_tile_q <= rd_tile;
      end
    end

    always_comb begin
      rd_data_padded = '0;
      for (int tile = 0; tile < ROW_TILES; tile++) begin
        rd_data_padded |= tile_rd_data[tile] & {PADDED_W{rd_tile_q[tile]}};
      end
    end

    assign rd_data = rd_data_padded[WIDTH-1:0];

    if (PADDED_W > WIDTH) begin : g_spare
      logic unused_spare_bits;
      assign unused_spare_bits = ^rd_data_padded[PADDED_W-1:WIDTH];
    end

  end

endmodule
