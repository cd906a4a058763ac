// =============================================================================
// vhq_qtab_store.sv
// Counts, head-cache and backlog RAMs of the queue table
// =============================================================================

module vhq_qtab_store
  import vhq_pkg::*;
#(
    parameter  int unsigned NUM_SUBS = 2048,
    localparam int unsigned BANKS    = CLASSES * HEAD_SLOTS,
    localparam int unsigned ROW_W    = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1,
    localparam int unsigned BL_ROWS  = (NUM_SUBS + CLASSES - 1) / CLASSES,
    localparam int unsigned BL_ROW_W = (BL_ROWS > 1) ? $clog2(BL_ROWS) : 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    output logic                                    init_done,
    // read, all three RAMs at once
    input  logic                                    rd_en,
    input  logic          [   ROW_W-1:0]            rd_row,
    input  logic          [BL_ROW_W-1:0]            rd_backlog_row,
    output queue_counts_t [ CLASSES-1:0]            rd_counts,
    output head_slot_t    [   BANKS-1:0]            rd_head,
    output logic          [ CLASSES-1:0]            rd_backlog,
    output logic          [         2:0]            rd_corrected,
    output logic          [         2:0]            rd_uncorrectable,
    // counts and backlog writes
    input  logic                                    counts_wr_en,
    input  logic          [   ROW_W-1:0]            counts_wr_row,
    input  queue_counts_t [ CLASSES-1:0]            counts_wr_data,
    input  logic                                    backlog_wr_en,
    input  logic          [BL_ROW_W-1:0]            backlog_wr_row,
    input  logic          [ CLASSES-1:0]            backlog_wr_data,
    // head-cache write, a row of its own per bank
    input  logic          [   BANKS-1:0]            head_wr_en,
    input  logic          [   BANKS-1:0][ROW_W-1:0] head_wr_row,
    input  head_slot_t    [   BANKS-1:0]            head_wr_data
);

  localparam int unsigned COUNTS_W = CLASSES * $bits(queue_counts_t);
  localparam int unsigned SLOT_DATA_W = $bits(head_slot_t);

  logic [BANKS-1:0] head_init_done;
  logic [BANKS-1:0] head_corrected;
  logic [BANKS-1:0] head_uncorrectable;
  logic             counts_init_done;
  logic             backlog_init_done;

  assign init_done = counts_init_done && backlog_init_done && (&head_init_done);

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  vhq_ram_1r1w #(
      .DEPTH (NUM_SUBS),
      .WIDTH (COUNTS_W),
      .MIRROR(1)
  ) u_counts (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (rd_en),
      .rd_addr         (rd_row),
      .rd_data         (rd_counts),
      .rd_corrected    (rd_corrected[0]),
      .rd_uncorrectable(rd_uncorrectable[0]),
      .wr_en           (counts_wr_en),
      .wr_addr         (counts_wr_row),
      .wr_data         (counts_wr_data),
      .init_done       (counts_init_done)
  );

  // ---------------------------------------------------------------------------
  // Head cache, one RAM per class and slot
  // ---------------------------------------------------------------------------

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_head
    vhq_ram_1r1w #(
        .DEPTH (NUM_SUBS),
        .WIDTH (SLOT_DATA_W),
        .MIRROR(1)
    ) u_head (
        .clk             (clk),
        .rst_n           (rst_n),
        .rd_en           (rd_en),
        .rd_addr         (rd_row),
        .rd_data         (rd_head[bank]),
        .rd_corrected    (head_corrected[bank]),
        .rd_uncorrectable(head_uncorrectable[bank]),
        .wr_en           (head_wr_en[bank]),
        .wr_addr         (head_wr_row[bank]),
        .wr_data         (head_wr_data[bank]),
        .init_done       (head_init_done[bank])
    );
  end

  assign rd_corrected[1]     = |head_corrected;
  assign rd_uncorrectable[1] = |head_uncorrectable;

  // ---------------------------------------------------------------------------
  // Class backlog
  // ---------------------------------------------------------------------------

  vhq_ram_1r1w #(
      .DEPTH (BL_ROWS),
      .WIDTH (CLASSES),
      .MIRROR(1)
  ) u_backlog (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (rd_en),
      .rd_addr         (rd_backlog_row),
      .rd_data         (rd_backlog),
      .rd_corrected    (rd_corrected[2]),
      .rd_uncorrectable(rd_uncorrectable[2]),
      .wr_en           (backlog_wr_en),
      .wr_addr         (backlog_wr_row),
      .wr_data         (backlog_wr_data),
      .init_done       (backlog_init_done)
  );

endmodule
