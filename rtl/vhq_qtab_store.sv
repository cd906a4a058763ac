// =============================================================================
// vhq_qtab_store.sv
// Queue-table RAMs with write ports and read forwarding
// =============================================================================

module vhq_qtab_store
  import vhq_pkg::*;
#(
    parameter  int unsigned NUM_SUBS = 2048,
    localparam int unsigned BANKS    = CLASSES * HEAD_SLOTS,
    localparam int unsigned BANK_W   = $clog2(BANKS),
    localparam int unsigned ROW_W    = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1,
    localparam int unsigned BL_ROWS  = (NUM_SUBS + CLASSES - 1) / CLASSES,
    localparam int unsigned BL_ROW_W = (BL_ROWS > 1) ? $clog2(BL_ROWS) : 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    output logic                         init_done,
    // read, all three RAMs at once
    input  logic                         rd_en,
    input  logic          [   ROW_W-1:0] rd_row,
    input  logic          [BL_ROW_W-1:0] rd_backlog_row,
    // rows of the read issued in the cycle before, with writes forwarded
    input  logic                         capture_valid,
    input  logic          [   ROW_W-1:0] capture_row,
    input  logic          [BL_ROW_W-1:0] capture_backlog_row,
    output queue_counts_t [ CLASSES-1:0] capture_counts,
    output head_slot_t    [   BANKS-1:0] capture_head,
    output logic          [ CLASSES-1:0] capture_backlog,
    // what the RAMs corrected in that read, one cycle later
    output logic          [         2:0] flags_corrected,
    output logic          [         2:0] flags_uncorrectable,
    // counts and backlog writes
    input  logic                         counts_wr_en,
    input  logic          [   ROW_W-1:0] counts_wr_row,
    input  queue_counts_t [ CLASSES-1:0] counts_wr_data,
    input  logic                         backlog_wr_en,
    input  logic          [BL_ROW_W-1:0] backlog_wr_row,
    input  logic          [ CLASSES-1:0] backlog_wr_data,
    // head-cache writes: the lane write and a tracker fill on another bank
    input  logic                         lane_wr_any,
    input  logic          [   ROW_W-1:0] lane_wr_row,
    input  logic          [  BANK_W-1:0] lane_wr_bank,
    input  head_slot_t                   lane_wr_data,
    input  logic                         fill_wr_any,
    input  logic          [   ROW_W-1:0] fill_wr_row,
    input  logic          [  BANK_W-1:0] fill_wr_bank,
    input  head_slot_t                   fill_wr_data
);

  localparam int unsigned COUNTS_W = CLASSES * $bits(queue_counts_t);
  localparam int unsigned SLOT_DATA_W = $bits(head_slot_t);

  logic                                                 counts_init_done;
  logic                                                 backlog_init_done;
  logic                       [   BANKS-1:0]            head_init_done;
  queue_counts_t              [ CLASSES-1:0]            rd_counts;
  head_slot_t                 [   BANKS-1:0]            rd_head;
  logic                       [ CLASSES-1:0]            rd_backlog;
  logic                       [   BANKS-1:0]            head_corrected;
  logic                       [   BANKS-1:0]            head_wr_en;
  logic                       [   BANKS-1:0][ROW_W-1:0] head_wr_row;
  head_slot_t                 [   BANKS-1:0]            head_wr_data;
  logic                       [   BANKS-1:0]            head_uncorrectable;
  logic                                                 counts_corrected;
  logic                                                 counts_uncorrectable;
  logic                                                 backlog_corrected;
  logic                                                 backlog_uncorrectable;
  logic                                                 counts_corrected_q;
  logic                                                 counts_uncorrectable_q;
  logic                                                 backlog_corrected_q;
  logic                                                 backlog_uncorrectable_q;
  logic                       [   BANKS-1:0]            head_corrected_q;
  logic                       [   BANKS-1:0]            head_uncorrectable_q;

  // last write, for forwarding
  logic                                                 last_counts_valid_q;
  logic                       [   ROW_W-1:0]            last_counts_row_q;
  queue_counts_t              [ CLASSES-1:0]            last_counts_q;
  logic                                                 last_backlog_valid_q;
  logic                       [BL_ROW_W-1:0]            last_backlog_row_q;
  logic                       [ CLASSES-1:0]            last_backlog_q;
  logic                                                 last_fill_valid_q;
  logic                       [   ROW_W-1:0]            last_fill_row_q;
  logic                       [  BANK_W-1:0]            last_fill_bank_q;
  head_slot_t                                           last_fill_data_q;

  // The scrub port of the integrity unit covers these RAMs, so their wrappers
  // run without a scrub of their own.
  vhq_ram_pkg::scrub_report_t [   BANKS+1:0]            unused_scrub_report;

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
      .rd_corrected    (counts_corrected),
      .rd_uncorrectable(counts_uncorrectable),
      .wr_en           (counts_wr_en),
      .wr_addr         (counts_wr_row),
      .wr_data         (counts_wr_data),
      .init_done       (counts_init_done),
      .scrub_report    (unused_scrub_report[BANKS])
  );

  // ---------------------------------------------------------------------------
  // Head cache, one RAM per class and slot
  // ---------------------------------------------------------------------------

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_head_wr
    always_comb begin
      head_wr_en[bank]   = 1'b0;
      head_wr_row[bank]  = lane_wr_row;
      head_wr_data[bank] = lane_wr_data;
      if (lane_wr_any && (lane_wr_bank == BANK_W'(bank))) begin
        head_wr_en[bank] = 1'b1;
      end else if (fill_wr_any && (fill_wr_bank == BANK_W'(bank))) begin
        head_wr_en[bank]   = 1'b1;
        head_wr_row[bank]  = fill_wr_row;
        head_wr_data[bank] = fill_wr_data;
      end
    end
  end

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
        .init_done       (head_init_done[bank]),
        .scrub_report    (unused_scrub_report[bank])
    );
  end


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
      .rd_corrected    (backlog_corrected),
      .rd_uncorrectable(backlog_uncorrectable),
      .wr_en           (backlog_wr_en),
      .wr_addr         (backlog_wr_row),
      .wr_data         (backlog_wr_data),
      .init_done       (backlog_init_done),
      .scrub_report    (unused_scrub_report[BANKS+1])
  );

  // ---------------------------------------------------------------------------
  // Last writes
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_counts_valid_q  <= 1'b0;
      last_backlog_valid_q <= 1'b0;
      last_fill_valid_q    <= 1'b0;
    end else begin
      last_counts_valid_q  <= counts_wr_en;
      last_backlog_valid_q <= backlog_wr_en;
      last_fill_valid_q    <= fill_wr_any;
    end
  end

  always_ff @(posedge clk) begin
    if (counts_wr_en) begin
      last_counts_row_q <= counts_wr_row;
      last_counts_q     <= counts_wr_data;
    end
    if (backlog_wr_en) begin
      last_backlog_row_q <= backlog_wr_row;
      last_backlog_q     <= backlog_wr_data;
    end
    if (fill_wr_any) begin
      last_fill_row_q  <= fill_wr_row;
      last_fill_bank_q <= fill_wr_bank;
      last_fill_data_q <= fill_wr_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Read flags
  // ---------------------------------------------------------------------------

  // The flags come late in the read cycle, so they are registered before the
  // head-cache banks are merged and the error record is built.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts_corrected_q      <= 1'b0;
      counts_uncorrectable_q  <= 1'b0;
      head_corrected_q        <= '0;
      head_uncorrectable_q    <= '0;
      backlog_corrected_q     <= 1'b0;
      backlog_uncorrectable_q <= 1'b0;
    end else if (capture_valid) begin
      counts_corrected_q      <= counts_corrected;
      counts_uncorrectable_q  <= counts_uncorrectable;
      head_corrected_q        <= head_corrected;
      head_uncorrectable_q    <= head_uncorrectable;
      backlog_corrected_q     <= backlog_corrected;
      backlog_uncorrectable_q <= backlog_uncorrectable;
    end
  end

  assign flags_corrected = {backlog_corrected_q, |head_corrected_q, counts_corrected_q};
  assign flags_uncorrectable = {
    backlog_uncorrectable_q, |head_uncorrectable_q, counts_uncorrectable_q
  };

  // ---------------------------------------------------------------------------
  // Read forwarding
  // ---------------------------------------------------------------------------

  // A read misses the write of its own cycle, now in the last-write register,
  // and the write of the cycle after, which is on the write port now.
  always_comb begin
    if (counts_wr_en && (counts_wr_row == capture_row)) begin
      capture_counts = counts_wr_data;
    end else if (last_counts_valid_q && (last_counts_row_q == capture_row)) begin
      capture_counts = last_counts_q;
    end else begin
      capture_counts = rd_counts;
    end
    if (backlog_wr_en && (backlog_wr_row == capture_backlog_row)) begin
      capture_backlog = backlog_wr_data;
    end else if (last_backlog_valid_q && (last_backlog_row_q == capture_backlog_row)) begin
      capture_backlog = last_backlog_q;
    end else begin
      capture_backlog = rd_backlog;
    end
  end

  // A fill written in this cycle is added to the row just read, and so is a
  // fill written in the cycle of the read, which the RAM did not return.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_head_capture
    always_comb begin
      if (head_wr_en[bank] && (head_wr_row[bank] == capture_row)) begin
        capture_head[bank] = head_wr_data[bank];
      end else if (last_fill_valid_q && (last_fill_bank_q == BANK_W'(bank)) &&
                   (last_fill_row_q == capture_row)) begin
        capture_head[bank] = last_fill_data_q;
      end else begin
        capture_head[bank] = rd_head[bank];
      end
    end
  end

endmodule
