// =============================================================================
// vhq_ram_1r1w.sv
// One-read one-write RAM with SECDED and optional mirror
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
    // read port
    input  logic                       rd_en,
    input  logic          [ADDR_W-1:0] rd_addr,
    output logic          [ WIDTH-1:0] rd_data,
    output logic                       rd_corrected,
    output logic                       rd_uncorrectable,
    // write port
    input  logic                       wr_en,
    input  logic          [ADDR_W-1:0] wr_addr,
    input  logic          [ WIDTH-1:0] wr_data,
    // status
    output logic                       init_done,
    output scrub_report_t              scrub_report
);

  localparam int unsigned SEGMENTS = segment_count(WIDTH);
  localparam int unsigned STORED_W = stored_width(WIDTH);
  localparam int unsigned COPIES = (MIRROR != 0) ? 2 : 1;
  localparam logic [ADDR_W-1:0] LAST_ROW = ADDR_W'(DEPTH - 1);
  localparam int unsigned REPAIR_SLOTS = 4;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // init sweep
  logic                                  init_done_q;
  logic [      ADDR_W-1:0]               init_row_q;

  // write port
  logic                                  store_wr_en;
  logic [      ADDR_W-1:0]               store_wr_addr;
  logic [       WIDTH-1:0]               store_wr_data;
  logic [    STORED_W-1:0]               store_wr_word;

  // read pipeline
  logic                                  array_rd_en;
  logic [      ADDR_W-1:0]               array_rd_addr;
  logic                                  rd_valid_q;
  logic                                  read_valid_q;
  logic [      ADDR_W-1:0]               rd_addr_q;
  logic                                  rd_collide;
  logic                                  wr_en_q;
  logic [      ADDR_W-1:0]               wr_addr_q;
  logic [      COPIES-1:0][STORED_W-1:0] copy_rd_word;
  logic [      COPIES-1:0][   WIDTH-1:0] copy_rd_data;
  logic [      COPIES-1:0][SEGMENTS-1:0] copy_corrected;
  logic [      COPIES-1:0][SEGMENTS-1:0] copy_uncorrectable;
  logic [    SEGMENTS-1:0]               segment_error;
  logic [    SEGMENTS-1:0]               segment_lost;
  logic [    SEGMENTS-1:0]               segment_repaired;
  logic                                  word_error;
  logic                                  word_lost;
  logic                                  word_repaired;
  logic                                  read_corrected;

  // scrub
  logic                                  scrub_rd_en;
  logic [      ADDR_W-1:0]               scrub_row;
  logic                                  scrub_valid_q;
  logic                                  scrub_last_q;

  // repair
  logic [REPAIR_SLOTS-1:0]               repair_valid_q;
  logic [REPAIR_SLOTS-1:0][  ADDR_W-1:0] repair_addr_q;
  logic [REPAIR_SLOTS-1:0][   WIDTH-1:0] repair_data_q;
  logic [REPAIR_SLOTS-1:0]               repair_first;
  logic [REPAIR_SLOTS-1:0]               repair_empty;
  logic [REPAIR_SLOTS-1:0]               repair_fire;
  logic [REPAIR_SLOTS-1:0]               repair_cancel;
  logic [REPAIR_SLOTS-1:0]               repair_held;
  logic [REPAIR_SLOTS-1:0]               repair_capture;
  logic                                  repair_request;
  logic [      ADDR_W-1:0]               repair_wr_addr;
  logic [       WIDTH-1:0]               repair_wr_data;

  // ---------------------------------------------------------------------------
  // Init sweep
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_done_q <= (init_row_q == LAST_ROW);
      init_row_q  <= init_row_q + 1'b1;
    end
  end

  assign init_done   = init_done_q;

  // ---------------------------------------------------------------------------
  // Write select and encode
  // ---------------------------------------------------------------------------

  // A repair takes the write port only in a cycle without a user write.
  assign repair_fire = wr_en ? '0 : repair_first;

  always_comb begin
    if (!init_done_q) begin
      store_wr_en   = 1'b1;
      store_wr_addr = init_row_q;
      store_wr_data = '0;
    end else if (wr_en) begin
      store_wr_en   = 1'b1;
      store_wr_addr = wr_addr;
      store_wr_data = wr_data;
    end else begin
      store_wr_en   = |repair_fire;
      store_wr_addr = repair_wr_addr;
      store_wr_data = repair_wr_data;
    end
  end

  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_enc
    localparam int unsigned DATA_LSB = segment_data_lsb(WIDTH, segment);
    localparam int unsigned DATA_W = segment_data_width(WIDTH, segment);
    localparam int unsigned CHECK_LSB = segment_check_lsb(WIDTH, segment);
    localparam int unsigned CHECK_W = segment_check_width(WIDTH, segment);

    assign store_wr_word[DATA_LSB+:DATA_W] = store_wr_data[DATA_LSB+:DATA_W];

    vhq_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data (store_wr_data[DATA_LSB+:DATA_W]),
        .check(store_wr_word[CHECK_LSB+:CHECK_W])
    );
  end

  // ---------------------------------------------------------------------------
  // Storage and decode
  // ---------------------------------------------------------------------------

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    vhq_ram_array #(
        .DEPTH(DEPTH),
        .WIDTH(STORED_W)
    ) u_array (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (array_rd_en),
        .rd_addr(array_rd_addr),
        .rd_data(copy_rd_word[copy]),
        .wr_en  (store_wr_en),
        .wr_addr(store_wr_addr),
        .wr_data(store_wr_word)
    );

    for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_dec
      localparam int unsigned DATA_LSB = segment_data_lsb(WIDTH, segment);
      localparam int unsigned DATA_W = segment_data_width(WIDTH, segment);
      localparam int unsigned CHECK_LSB = segment_check_lsb(WIDTH, segment);
      localparam int unsigned CHECK_W = segment_check_width(WIDTH, segment);

      vhq_secded_dec #(
          .DATA_W(DATA_W)
      ) u_dec (
          .data_in      (copy_rd_word[copy][DATA_LSB+:DATA_W]),
          .check_in     (copy_rd_word[copy][CHECK_LSB+:CHECK_W]),
          .data_out     (copy_rd_data[copy][DATA_LSB+:DATA_W]),
          .corrected    (copy_corrected[copy][segment]),
          .uncorrectable(copy_uncorrectable[copy][segment])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Copy select and flags
  // ---------------------------------------------------------------------------

  // Each segment takes copy B only where copy A cannot be corrected and B can.
  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_select
    localparam int unsigned DATA_LSB = segment_data_lsb(WIDTH, segment);
    localparam int unsigned DATA_W = segment_data_width(WIDTH, segment);

    if (MIRROR != 0) begin : g_mirror
      logic use_b;

      assign use_b = copy_uncorrectable[0][segment] && !copy_uncorrectable[1][segment];
      assign segment_lost[segment] = copy_uncorrectable[0][segment] &&
          copy_uncorrectable[1][segment];
      assign segment_repaired[segment] = copy_uncorrectable[0][segment] ^
          copy_uncorrectable[1][segment];
      assign segment_error[segment] = copy_corrected[0][segment] ||
          copy_corrected[1][segment] || copy_uncorrectable[0][segment] ||
          copy_uncorrectable[1][segment];
      assign rd_data[DATA_LSB+:DATA_W] = use_b ?
          copy_rd_data[1][DATA_LSB+:DATA_W] : copy_rd_data[0][DATA_LSB+:DATA_W];
    end else begin : g_single
      assign segment_lost[segment] = copy_uncorrectable[0][segment];
      assign segment_repaired[segment] = 1'b0;
      assign segment_error[segment] = copy_corrected[0][segment] || copy_uncorrectable[0][segment];
      assign rd_data[DATA_LSB+:DATA_W] = copy_rd_data[0][DATA_LSB+:DATA_W];
    end
  end

  // The user flags follow user reads only. Scrub reads feed the repair slots
  // and the scrub counts.
  assign word_error       = |segment_error;
  assign word_lost        = |segment_lost;
  assign word_repaired    = |segment_repaired;
  assign read_valid_q     = rd_valid_q || scrub_valid_q;
  assign read_corrected   = read_valid_q && word_error && !word_lost;
  assign rd_corrected     = rd_valid_q && word_error && !word_lost;
  assign rd_uncorrectable = rd_valid_q && word_lost;

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      wr_en_q    <= 1'b0;
    end else begin
      rd_valid_q <= rd_en;
      wr_en_q    <= wr_en;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_addr_q <= '0;
    end else if (array_rd_en) begin
      rd_addr_q <= array_rd_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      wr_addr_q <= wr_addr;
    end
  end

  // Write in the read's cycle, compared a cycle late between flops because
  // the read address arrives late from the requesters' arbiter
  assign rd_collide = read_valid_q && wr_en_q && (wr_addr_q == rd_addr_q);

  // ---------------------------------------------------------------------------
  // Background scrub
  // ---------------------------------------------------------------------------

  if (SCRUB != 0) begin : g_scrub
    logic [ADDR_W-1:0] scrub_row_q;

    // Scrub reads take the read port in every cycle the user leaves it idle
    assign scrub_rd_en   = init_done_q && !rd_en;
    assign scrub_row     = scrub_row_q;
    assign array_rd_en   = rd_en || scrub_rd_en;
    assign array_rd_addr = rd_en ? rd_addr : scrub_row_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_row_q   <= '0;
        scrub_valid_q <= 1'b0;
        scrub_last_q  <= 1'b0;
      end else begin
        scrub_valid_q <= scrub_rd_en;
        scrub_last_q  <= scrub_rd_en && (scrub_row_q == LAST_ROW);
        if (scrub_rd_en) begin
          scrub_row_q <= (scrub_row_q == LAST_ROW) ? '0 : scrub_row_q + 1'b1;
        end
      end
    end

    // Report of the row read back, registered because it crosses the block to
    // the integrity unit. A mirrored segment lost in one copy sets both flags:
    // it is taken from the other copy and repaired like a corrected row.
    scrub_report_t scrub_report_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_report_q <= '0;
      end else begin
        scrub_report_q.corrected     <= scrub_valid_q && word_error && !word_lost;
        scrub_report_q.uncorrectable <= scrub_valid_q && (word_lost || word_repaired);
        scrub_report_q.pass_done     <= scrub_last_q;
        scrub_report_q.row           <= SCRUB_ROW_W'(rd_addr_q);
      end
    end

    assign scrub_report = scrub_report_q;

    // the bound checker follows scrub_row
    logic unused_scrub_row;
    assign unused_scrub_row = ^scrub_row;

  end else begin : g_no_scrub
    assign scrub_rd_en   = 1'b0;
    assign scrub_row     = '0;
    assign scrub_valid_q = 1'b0;
    assign scrub_last_q  = 1'b0;
    assign array_rd_en   = rd_en;
    assign array_rd_addr = rd_addr;
    assign scrub_report  = '0;

    logic unused_scrub;
    assign unused_scrub = scrub_rd_en ^ (^scrub_row) ^ scrub_last_q ^ word_repaired;
  end

  // ---------------------------------------------------------------------------
  // Repair slots
  // ---------------------------------------------------------------------------

  // A corrected word, from a user or a scrub read, is kept unless a user
  // write to the row has landed since the read sampled it, a slot already
  // holds the row, or every slot is full. The slots hold different rows, so
  // their order is free and the lowest goes first.
  assign repair_first = repair_valid_q & (~repair_valid_q + 1'b1);
  assign repair_empty = ~repair_valid_q & (repair_valid_q + 1'b1);

  always_comb begin
    for (int slot = 0; slot < REPAIR_SLOTS; slot++) begin
      repair_cancel[slot] = repair_valid_q[slot] && wr_en && (wr_addr == repair_addr_q[slot]);
      repair_held[slot]   = repair_valid_q[slot] && (repair_addr_q[slot] == rd_addr_q);
    end
  end

  assign repair_request = read_corrected && !rd_collide && !(wr_en && (wr_addr == rd_addr_q)) &&
      !(|repair_held);
  assign repair_capture = repair_request ? repair_empty : '0;

  always_comb begin
    repair_wr_addr = '0;
    repair_wr_data = '0;
    for (int slot = 0; slot < REPAIR_SLOTS; slot++) begin
      if (repair_first[slot]) begin
        repair_wr_addr = repair_wr_addr | repair_addr_q[slot];
        repair_wr_data = repair_wr_data | repair_data_q[slot];
      end
    end
  end

  for (genvar slot = 0; slot < REPAIR_SLOTS; slot++) begin : g_repair
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        repair_valid_q[slot] <= 1'b0;
      end else if (repair_capture[slot]) begin
        repair_valid_q[slot] <= 1'b1;
      end else if (repair_fire[slot] || repair_cancel[slot]) begin
        repair_valid_q[slot] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        repair_addr_q[slot] <= '0;
      end else if (repair_capture[slot]) begin
        repair_addr_q[slot] <= rd_addr_q;
      end
    end

    always_ff @(posedge clk) begin
      if (repair_capture[slot]) begin
        repair_data_q[slot] <= rd_data;
      end
    end
  end

endmodule
