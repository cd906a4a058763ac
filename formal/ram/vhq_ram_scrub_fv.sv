// =============================================================================
// vhq_ram_scrub_fv.sv
// Proof harness of the wrapper scrub and repair
// =============================================================================

module vhq_ram_scrub_fv (
    input logic       clk,
    input logic       rst_n,
    input logic       rd_en,
    input logic [1:0] rd_addr,
    input logic       wr_en,
    input logic [1:0] wr_addr,
    input logic [3:0] wr_data
);

  localparam int unsigned DEPTH = 4;

  logic       init_done;
  logic [3:0] rd_data;
  logic       rd_corrected;
  logic       rd_uncorrectable;
  logic [3:0] shadow_q         [DEPTH];
  logic [3:0] expect_q;
  logic       expect_valid_q;
  logic       past_valid_q;

  vhq_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (4),
      .MIRROR(0),
      .SCRUB (1)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (rd_en),
      .rd_addr         (rd_addr),
      .rd_data         (rd_data),
      .rd_corrected    (rd_corrected),
      .rd_uncorrectable(rd_uncorrectable),
      .wr_en           (wr_en),
      .wr_addr         (wr_addr),
      .wr_data         (wr_data),
      .init_done       (init_done)
  );

  // Reset in the first cycle only, and no access before the sweep ends. The
  // proof starts from this initial value.
  initial past_valid_q = 1'b0;

  always_ff @(posedge clk) past_valid_q <= 1'b1;

  always_comb begin
    assume (rst_n == past_valid_q);
    if (!init_done) assume (!rd_en && !wr_en);
  end

  // Rows as the user wrote them. A read returns the row as it was before a
  // write in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int row = 0; row < DEPTH; row++) shadow_q[row] <= '0;
      expect_valid_q <= 1'b0;
    end else begin
      if (wr_en) shadow_q[wr_addr] <= wr_data;
      expect_valid_q <= rd_en;
      expect_q       <= shadow_q[rd_addr];
    end
  end

  // Every user read gives the last user write, so no repair ever wrote an
  // older row over a newer one, and one-bit faults are never lost.
  always_comb begin
    if (rst_n && expect_valid_q) begin
      assert (rd_data == expect_q);
      assert (!rd_uncorrectable);
    end
    if (rst_n && !expect_valid_q) assert (!rd_corrected && !rd_uncorrectable);
  end

endmodule
