// =============================================================================
// vhq_ram_1r1w_chk.sv
// Assertions for the RAM wrapper
// =============================================================================

module vhq_ram_1r1w_chk
  import vhq_ram_pkg::*;
#(
    parameter  int unsigned DEPTH   = 2048,
    parameter  int unsigned SLOTS   = 4,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   rd_en,
    input logic          [ADDR_W-1:0]             rd_addr,
    input logic                                   rd_corrected,
    input logic                                   rd_uncorrectable,
    input logic                                   wr_en,
    input logic          [ADDR_W-1:0]             wr_addr,
    input logic                                   init_done,
    input logic                                   scrub_rd_en,
    input logic          [ADDR_W-1:0]             scrub_row,
    input scrub_report_t                          scrub_report,
    input logic          [ SLOTS-1:0]             repair_valid_q,
    input logic          [ SLOTS-1:0][ADDR_W-1:0] repair_addr_q,
    input logic          [ SLOTS-1:0]             repair_fire
);

  logic [COUNT_W-1:0] cycles_since_reset_q;

  // ---------------------------------------------------------------------------
  // Cycles since reset, saturating at DEPTH
  // ---------------------------------------------------------------------------

  // Reset synchronously here, as the assertions sample rst_n at the clock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset_q <= '0;
    end else if (cycles_since_reset_q != COUNT_W'(DEPTH)) begin
      cycles_since_reset_q <= cycles_since_reset_q + 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------

  a_enables_known :
  assert property (!$isunknown({rd_en, wr_en}))
  else $error("read or write enable unknown");

  a_rd_addr_known :
  assert property (rd_en |-> !$isunknown(rd_addr))
  else $error("read address unknown");

  a_wr_addr_known :
  assert property (wr_en |-> !$isunknown(wr_addr))
  else $error("write address unknown");

  // Only a depth below a power of two leaves addresses past the last row.
  if (DEPTH < (1 << ADDR_W)) begin : g_range
    a_rd_addr_range :
    assert property (rd_en |-> rd_addr <= ADDR_W'(DEPTH - 1))
    else $error("read address %0d past the last row", rd_addr);

    a_wr_addr_range :
    assert property (wr_en |-> wr_addr <= ADDR_W'(DEPTH - 1))
    else $error("write address %0d past the last row", wr_addr);
  end

  a_no_access_before_init :
  assert property (!init_done |-> !rd_en && !wr_en)
  else $error("access before init_done");

  // ---------------------------------------------------------------------------
  // Init sweep
  // ---------------------------------------------------------------------------

  a_init_done_known :
  assert property (!$isunknown(init_done))
  else $error("init_done unknown");

  a_init_busy :
  assert property ((cycles_since_reset_q != COUNT_W'(DEPTH)) |-> !init_done)
  else $error("init_done before every row was cleared");

  a_init_done :
  assert property ((cycles_since_reset_q == COUNT_W'(DEPTH)) |-> init_done)
  else $error("init_done late");

  // ---------------------------------------------------------------------------
  // Read flags
  // ---------------------------------------------------------------------------

  a_flags_known :
  assert property (!$isunknown({rd_corrected, rd_uncorrectable}))
  else $error("read flags unknown");

  a_flags_exclusive :
  assert property (!(rd_corrected && rd_uncorrectable))
  else $error("corrected and uncorrectable together");

  a_flags_after_read :
  assert property ((rd_corrected || rd_uncorrectable) |-> $past(rd_en))
  else $error("read flag without a read");

  // ---------------------------------------------------------------------------
  // Scrub
  // ---------------------------------------------------------------------------

  a_scrub_port_idle :
  assert property (scrub_rd_en |-> !rd_en && init_done)
  else $error("scrub read beside a user read or before init_done");

  a_scrub_row_range :
  assert property (scrub_row <= ADDR_W'(DEPTH - 1))
  else $error("scrub row %0d past the last row", scrub_row);

  logic [ADDR_W-1:0] scrub_next;

  assign scrub_next = (scrub_row == ADDR_W'(DEPTH - 1)) ? '0 : scrub_row + 1'b1;

  a_scrub_advance :
  assert property (scrub_rd_en |=> scrub_row == $past(scrub_next))
  else $error("scrub row did not advance by one");

  a_scrub_report_known :
  assert property (!$isunknown(scrub_report))
  else $error("scrub report unknown");

  a_scrub_report_after_read :
  assert property ((scrub_report.corrected || scrub_report.uncorrectable ||
                    scrub_report.pass_done) |-> $past(
      scrub_rd_en, 2
  ) && (scrub_report.row == SCRUB_ROW_W'($past(
      scrub_row, 2
  ))))
  else $error("scrub report without a scrub read of its row");

  a_scrub_pass_done :
  assert property (scrub_report.pass_done |-> scrub_report.row == SCRUB_ROW_W'(DEPTH - 1))
  else $error("scrub pass ended before the last row");

  a_scrub_pass_wrap :
  assert property (scrub_rd_en && (scrub_row == ADDR_W'(DEPTH - 1)) |-> ##2 scrub_report.pass_done)
  else $error("scrub pointer wrapped without pass_done");

  // ---------------------------------------------------------------------------
  // Repair
  // ---------------------------------------------------------------------------

  a_repair_after_init :
  assert property (!init_done |-> repair_valid_q == '0)
  else $error("repair held during the init sweep");

  a_repair_port_free :
  assert property (repair_fire != '0 |-> !wr_en)
  else $error("repair write beside a user write");

  a_repair_one_write :
  assert property ($onehot0(repair_fire))
  else $error("two repairs written at once");

  a_repair_owned :
  assert property ((repair_fire & ~repair_valid_q) == '0)
  else $error("repair written from an empty slot");

  for (genvar first = 0; first < SLOTS; first++) begin : g_first
    for (genvar second = first + 1; second < SLOTS; second++) begin : g_second
      a_repair_rows_distinct :
      assert property (!(repair_valid_q[first] && repair_valid_q[second] &&
                         (repair_addr_q[first] == repair_addr_q[second])))
      else $error("slots %0d and %0d hold one row", first, second);
    end
  end

endmodule
