// =============================================================================
// tb_ram.sv
// Directed and random tests of the RAM wrapper
// =============================================================================

module tb_ram;
  import vhq_ram_pkg::*;

  parameter int unsigned DEPTH = 32;
  parameter int unsigned WIDTH = 40;
  parameter int unsigned MIRROR = 0;
  parameter int unsigned SCRUB = 0;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned SEGMENTS = segment_count(WIDTH);
  localparam int unsigned STORED_W = stored_width(WIDTH);
  localparam int unsigned COPIES = (MIRROR != 0) ? 2 : 1;
  localparam store_kind_e KIND = store_kind(DEPTH, STORED_W);
  localparam int unsigned TILE_ROWS = store_rows(KIND);
  localparam int unsigned TILE_COLS = store_cols(KIND);
  localparam int unsigned ROW_TILES = ceil_div(DEPTH, TILE_ROWS);
  localparam int unsigned COL_TILES = ceil_div(STORED_W, TILE_COLS);
  localparam realtime HALF_PERIOD = 1.176ns;
  localparam int unsigned REPAIR_WAIT = 3;
  localparam int unsigned REPAIR_SLOTS_TB = 4;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  logic rd_en;
  addr_t rd_addr;
  word_t rd_data;
  logic rd_corrected;
  logic rd_uncorrectable;
  logic wr_en;
  addr_t wr_addr;
  word_t wr_data;
  logic init_done;
  scrub_report_t scrub_report;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  vhq_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  vhq_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .MIRROR(MIRROR),
      .SCRUB (SCRUB)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rd_en           (rd_en),
      .rd_addr         (rd_addr),
      .rd_data         (rd_data),
      .rd_corrected    (rd_corrected),
      .rd_uncorrectable(rd_uncorrectable),
      .wr_en           (wr_en),
      .wr_addr         (wr_addr),
      .wr_data         (wr_data),
      .init_done       (init_done),
      .scrub_report    (scrub_report)
  );

  // ---------------------------------------------------------------------------
  // Backdoor bit flips
  // ---------------------------------------------------------------------------

  event        flip_event;
  int unsigned flip_copy;
  int unsigned flip_row;
  int unsigned flip_bit;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_backdoor
    if (KIND == STORE_FLOPS) begin : g_flops
      always @(flip_event) begin
        if (flip_copy == copy) begin
          dut.g_copy[copy].u_array.g_flops.u_flops.mem[flip_row][flip_bit] ^= 1'b1;
        end
      end
    end else begin : g_tiles
      for (genvar row_tile = 0; row_tile < ROW_TILES; row_tile++) begin : g_row
        for (genvar col_tile = 0; col_tile < COL_TILES; col_tile++) begin : g_col
          always @(flip_event) begin
            if ((flip_copy == copy) && (flip_row / TILE_ROWS == row_tile) &&
                (flip_bit / TILE_COLS == col_tile)) begin
              dut.g_copy[copy].u_array.g_tiles.g_row[row_tile].g_col[col_tile].g_macro.u_macro.mem[
                  flip_row%TILE_ROWS][flip_bit%TILE_COLS] ^= 1'b1;
            end
          end
        end
      end
    end
  end

  task automatic flip(input int unsigned copy, input int unsigned row,
                      input int unsigned bit_index);
    flip_copy = copy;
    flip_row  = row;
    flip_bit  = bit_index;
    ->flip_event;
    #1ps;
  endtask

  // ---------------------------------------------------------------------------
  // Reference rows and checks
  // ---------------------------------------------------------------------------

  word_t       model             [DEPTH];
  logic        damaged           [DEPTH];
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned reads_corrected;

  int unsigned slots_full_cycles;
  int unsigned repairs_cancelled;

  always @(posedge clk) begin
    if (init_done) begin
      slots_full_cycles += (&dut.repair_valid_q);
      repairs_cancelled += $countones(dut.repair_cancel);
    end
  end

  logic  pending_valid;
  addr_t pending_addr;
  word_t pending_data;
  logic  pending_check_data;
  logic  pending_corrected;
  logic  pending_corrected_free;
  logic  pending_uncorrectable;

  function automatic word_t random_word();
    word_t value;
    value = '0;
    for (int unsigned lsb = 0; lsb < WIDTH; lsb += 32) begin
      value = (value << 32) | word_t'($urandom());
    end
    return value;
  endfunction

  function automatic addr_t random_addr();
    return addr_t'($urandom_range(DEPTH - 1));
  endfunction

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  // Compare the read issued in the cycle before
  task automatic check_pending();
    if (pending_valid) begin
      reads_checked++;
      reads_corrected += rd_corrected;
      if (pending_check_data && (rd_data !== pending_data)) begin
        fail($sformatf("row %0d read %h, expected %h", pending_addr, rd_data, pending_data));
      end
      if (pending_corrected_free ? $isunknown(
              rd_corrected
          ) : (rd_corrected !== pending_corrected)) begin
        fail($sformatf(
             "row %0d rd_corrected %b, expected %b", pending_addr, rd_corrected, pending_corrected
             ));
      end
      if (rd_uncorrectable !== pending_uncorrectable) begin
        fail($sformatf(
             "row %0d rd_uncorrectable %b, expected %b",
             pending_addr,
             rd_uncorrectable,
             pending_uncorrectable
             ));
      end
    end else if (rd_corrected || rd_uncorrectable) begin
      fail("read flag without a read");
    end
  endtask

  // One cycle, driven at the falling edge
  task automatic cycle(input logic do_read, input addr_t read_addr, input logic do_write,
                       input addr_t write_addr, input word_t write_data,
                       input logic expect_corrected = 1'b0,
                       input logic expect_uncorrectable = 1'b0);
    rd_en = do_read;
    rd_addr = do_read ? read_addr : 'x;
    wr_en = do_write;
    wr_addr = do_write ? write_addr : 'x;
    wr_data = do_write ? write_data : 'x;
    pending_valid = do_read;
    pending_addr = read_addr;
    pending_data = model[read_addr];
    pending_check_data = !expect_uncorrectable;
    pending_corrected = expect_corrected;
    pending_corrected_free = do_read && damaged[read_addr] && !expect_uncorrectable;
    pending_uncorrectable = expect_uncorrectable;
    if (do_write) begin
      model[write_addr]   = write_data;
      damaged[write_addr] = 1'b0;
    end
    @(negedge clk);
    check_pending();
  endtask

  task automatic read_row(input addr_t addr, input logic expect_corrected = 1'b0,
                          input logic expect_uncorrectable = 1'b0);
    cycle(1'b1, addr, 1'b0, '0, '0, expect_corrected, expect_uncorrectable);
  endtask

  task automatic write_row(input addr_t addr, input word_t data);
    cycle(1'b0, '0, 1'b1, addr, data);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) cycle(1'b0, '0, 1'b0, '0, '0);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and init sweep
  // ---------------------------------------------------------------------------

  // Count rising edges from the release of the synchronized reset.
  task automatic reset_and_init(input int unsigned hold_cycles);
    int unsigned edges;
    rd_en = 1'b0;
    wr_en = 1'b0;
    pending_valid = 1'b0;
    rst_n = 1'b0;
    repeat (hold_cycles) @(negedge clk);
    rst_n = 1'b1;
    @(posedge rst_sync_n);
    edges = 0;
    while (!init_done) begin
      @(posedge clk);
      #1ps;
      edges++;
      if (edges > DEPTH + 1) begin
        break;
      end
    end
    if (edges != DEPTH) begin
      fail($sformatf("init_done after %0d cycles, expected %0d", edges, DEPTH));
    end
    @(negedge clk);
    for (int unsigned row = 0; row < DEPTH; row++) begin
      model[row]   = '0;
      damaged[row] = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_init();
    word_t data;
    addr_t addr;

    // First cycle after init_done: same-cycle read and write of one row
    addr = random_addr();
    data = random_word();
    cycle(1'b1, addr, 1'b1, addr, data);
    read_row(addr);

    for (int unsigned row = 0; row < DEPTH; row++) begin
      read_row(addr_t'(row));
    end
    idle(1);
  endtask

  task automatic test_rw(input int unsigned cycles);
    addr_t hot[4];
    addr_t read_addr;
    addr_t write_addr;
    logic do_read;
    logic do_write;

    for (int index = 0; index < 4; index++) begin
      hot[index] = random_addr();
    end

    // Same-cycle read and write of one row, then back-to-back
    for (int index = 0; index < 4; index++) begin
      cycle(1'b1, hot[index], 1'b1, hot[index], random_word());
      cycle(1'b1, hot[index], 1'b1, hot[index], random_word());
      read_row(hot[index]);
    end

    // Random traffic, with a few hot rows for collisions
    repeat (cycles) begin
      do_read = ($urandom_range(3) != 0);
      do_write = ($urandom_range(2) != 0);
      read_addr = ($urandom_range(1) != 0) ? hot[$urandom_range(3)] : random_addr();
      write_addr = ($urandom_range(1) != 0) ? hot[$urandom_range(3)] : random_addr();
      cycle(do_read, read_addr, do_write, write_addr, random_word());
    end
    idle(1);
  endtask

  // Single flips in every segment, in data and check bits, in every copy
  task automatic test_single();
    addr_t       addr;
    int unsigned data_lsb;
    int unsigned data_width;
    int unsigned check_lsb;
    int unsigned check_width;

    for (int unsigned copy = 0; copy < COPIES; copy++) begin
      for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
        data_lsb = segment_data_lsb(WIDTH, segment);
        data_width = segment_data_width(WIDTH, segment);
        check_lsb = segment_check_lsb(WIDTH, segment);
        check_width = segment_check_width(WIDTH, segment);

        // Data bit, repaired after the first read
        addr = random_addr();
        write_row(addr, random_word());
        flip(copy, addr, data_lsb + $urandom_range(data_width - 1));
        read_row(addr, 1'b1);
        idle(REPAIR_WAIT);
        read_row(addr);

        // Check bit
        addr = random_addr();
        write_row(addr, random_word());
        flip(copy, addr, check_lsb + $urandom_range(check_width - 1));
        read_row(addr, 1'b1);
        idle(REPAIR_WAIT);
        read_row(addr);

        // Every data bit of the segment on one row, one at a time
        addr = random_addr();
        write_row(addr, random_word());
        for (int unsigned bit_index = 0; bit_index < data_width; bit_index++) begin
          flip(copy, addr, data_lsb + bit_index);
          read_row(addr, 1'b1);
          idle(REPAIR_WAIT);
        end
        read_row(addr);
      end
    end
  endtask

  // Two flips in one segment
  task automatic test_double();
    addr_t       addr;
    int unsigned first;
    int unsigned second;
    int unsigned other;

    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      for (int unsigned copy = 0; copy < COPIES; copy++) begin
        addr = random_addr();
        write_row(addr, random_word());
        first = segment_data_lsb(WIDTH, segment) +
            $urandom_range(segment_data_width(WIDTH, segment) - 1);
        second = segment_check_lsb(WIDTH, segment) +
            $urandom_range(segment_check_width(WIDTH, segment) - 1);
        flip(copy, addr, first);
        flip(copy, addr, second);
        if (MIRROR != 0) begin
          // The other copy supplies the row and the bad copy is repaired.
          read_row(addr, 1'b1);
          idle(REPAIR_WAIT);
          read_row(addr);
        end else begin
          read_row(addr, 1'b0, 1'b1);
          read_row(addr, 1'b0, 1'b1);
          write_row(addr, random_word());
          read_row(addr);
        end
      end

      // Two data bits of the segment in every copy
      addr = random_addr();
      write_row(addr, random_word());
      first  = segment_data_lsb(WIDTH, segment);
      second = first + segment_data_width(WIDTH, segment) - 1;
      for (int unsigned copy = 0; copy < COPIES; copy++) begin
        flip(copy, addr, first);
        flip(copy, addr, second);
      end
      read_row(addr, 1'b0, 1'b1);
      idle(REPAIR_WAIT);
      read_row(addr, 1'b0, 1'b1);
      write_row(addr, random_word());
      read_row(addr);

      // Copy A lost in this segment, copy B in another
      if ((MIRROR != 0) && (SEGMENTS > 1)) begin
        other = (segment + 1) % SEGMENTS;
        addr  = random_addr();
        write_row(addr, random_word());
        flip(0, addr, segment_data_lsb(WIDTH, segment));
        flip(0, addr, segment_check_lsb(WIDTH, segment));
        flip(1, addr, segment_data_lsb(WIDTH, other));
        flip(1, addr, segment_check_lsb(WIDTH, other));
        read_row(addr, 1'b1);
        idle(REPAIR_WAIT);
        read_row(addr);
      end
    end
  endtask

  // Corrupt one row so that a read of it is corrected
  task automatic damage(input addr_t addr);
    if (MIRROR != 0) begin
      flip(0, addr, 0);
      flip(0, addr, WIDTH - 1);
    end else begin
      flip(0, addr, $urandom_range(WIDTH - 1));
    end
  endtask

  task automatic test_repair();
    addr_t row_one;
    addr_t busy_addr;
    addr_t queued   [6];
    word_t data;

    row_one   = addr_t'(0);
    busy_addr = addr_t'(DEPTH / 2);

    // Held while the write port is busy, written once it is free
    write_row(row_one, random_word());
    damage(row_one);
    read_row(row_one, 1'b1);
    repeat (20) cycle(1'b0, '0, 1'b1, busy_addr, random_word());
    read_row(row_one, 1'b1);
    idle(REPAIR_WAIT);
    read_row(row_one);

    // A user write in the cycle after the read wins
    write_row(row_one, random_word());
    damage(row_one);
    read_row(row_one, 1'b1);
    write_row(row_one, random_word());
    idle(REPAIR_WAIT);
    read_row(row_one);

    // A user write in the cycle of the read wins
    write_row(row_one, random_word());
    damage(row_one);
    data = random_word();
    cycle(1'b1, row_one, 1'b1, row_one, data, 1'b1);
    idle(REPAIR_WAIT);
    read_row(row_one);

    // A user write while the repair is held cancels it
    write_row(row_one, random_word());
    damage(row_one);
    read_row(row_one, 1'b1);
    cycle(1'b0, '0, 1'b1, busy_addr, random_word());
    cycle(1'b0, '0, 1'b1, row_one, random_word());
    idle(REPAIR_WAIT);
    read_row(row_one);

    // A read in the cycle of the repair write still sees the old word
    write_row(row_one, random_word());
    damage(row_one);
    read_row(row_one, 1'b1);
    idle(1);
    read_row(row_one, 1'b1);
    idle(REPAIR_WAIT);
    read_row(row_one);

    // Corrected rows wait in four slots while the write port is busy. A row
    // read again takes no second slot, a fifth row finds them full and is
    // repaired by its next read, and a user write empties the slot of its row.
    for (int index = 0; index < 6; index++) begin
      queued[index] = addr_t'(index + 1);
      write_row(queued[index], random_word());
      damage(queued[index]);
    end
    cycle(1'b1, queued[0], 1'b1, busy_addr, random_word(), 1'b1);
    cycle(1'b1, queued[1], 1'b1, busy_addr, random_word(), 1'b1);
    cycle(1'b1, queued[0], 1'b1, busy_addr, random_word(), 1'b1);
    cycle(1'b1, queued[2], 1'b1, busy_addr, random_word(), 1'b1);
    cycle(1'b1, queued[3], 1'b1, busy_addr, random_word(), 1'b1);
    cycle(1'b1, queued[4], 1'b1, busy_addr, random_word(), 1'b1);
    repeat (10) cycle(1'b0, '0, 1'b1, busy_addr, random_word());
    cycle(1'b0, '0, 1'b1, queued[2], random_word());
    cycle(1'b1, queued[5], 1'b1, busy_addr, random_word(), 1'b1);
    idle(REPAIR_WAIT + 4);
    for (int index = 0; index < 6; index++) begin
      read_row(queued[index], index == 4);
    end
    idle(REPAIR_WAIT);
    read_row(queued[4]);

    // Each cycle without a user write drains one slot
    for (int index = 0; index < 4; index++) begin
      write_row(queued[index], random_word());
      damage(queued[index]);
    end
    for (int index = 0; index < 4; index++) begin
      cycle(1'b1, queued[index], 1'b1, busy_addr, random_word(), 1'b1);
    end
    repeat (4) begin
      cycle(1'b0, '0, 1'b1, busy_addr, random_word());
      idle(1);
    end
    for (int index = 0; index < 4; index++) begin
      cycle(1'b1, queued[index], 1'b1, busy_addr, random_word());
    end
  endtask

  // Random traffic with bit flips that stay correctable. A flipped row may
  // be flagged until it is written, and its data must always read back. With
  // busy set, user writes take seven cycles in eight, so repairs fill their
  // slots and meet writes to their rows.
  task automatic test_stress(input int unsigned cycles, input logic busy = 1'b0);
    addr_t       recent    [4];
    addr_t       row;
    addr_t       read_addr;
    int unsigned copy;
    int unsigned segment;
    int unsigned lsb;

    for (int index = 0; index < 4; index++) begin
      recent[index] = random_addr();
    end

    repeat (cycles) begin
      if ($urandom_range(busy ? 3 : 7) == 0) begin
        row = random_addr();
        if (!damaged[row]) begin
          damaged[row] = 1'b1;
          recent[$urandom_range(3)] = row;
          copy = $urandom_range(COPIES - 1);
          segment = $urandom_range(SEGMENTS - 1);
          lsb = segment_data_lsb(WIDTH, segment);
          if ((MIRROR != 0) && ($urandom_range(1) != 0)) begin
            flip(copy, row, lsb);
            flip(copy, row, segment_check_lsb(WIDTH, segment));
          end else begin
            flip(copy, row, $urandom_range(STORED_W - 1));
          end
        end
      end
      read_addr = ($urandom_range(1) != 0) ? recent[$urandom_range(3)] : random_addr();
      cycle($urandom_range(3) != 0, read_addr, busy ? ($urandom_range(7) != 0) : ($urandom_range(2
            ) == 0), ($urandom_range(3) == 0) ? recent[$urandom_range(3)] : random_addr(),
            random_word());
    end
    idle(1);
  endtask

  // Reset in mid-traffic, then a full sweep and an access in the first cycle
  task automatic test_reset();
    test_rw(200);
    repeat ($urandom_range(5)) cycle(1'b1, random_addr(), 1'b1, random_addr(), random_word());
    #($urandom_range(2000) * 1ps);
    reset_and_init(3);
    test_init();
  endtask


  // ---------------------------------------------------------------------------
  // Background scrub
  // ---------------------------------------------------------------------------

  int unsigned scrub_passes;
  int unsigned scrub_corrected;
  int unsigned scrub_repaired;
  int unsigned scrub_lost;
  addr_t       scrub_lost_row;
  addr_t       scrub_repaired_rows[$];

  // Counts from the report port
  initial begin
    scrub_passes    = 0;
    scrub_corrected = 0;
    scrub_repaired  = 0;
    scrub_lost      = 0;
    scrub_lost_row  = '0;
  end

  always @(posedge clk) begin
    if (!rst_sync_n) begin
      scrub_passes    <= 0;
      scrub_corrected <= 0;
      scrub_repaired  <= 0;
      scrub_lost      <= 0;
    end else begin
      if ($isunknown(scrub_report)) fail("scrub report unknown");
      if (SCRUB == 0 && scrub_report != '0) fail("scrub report without SCRUB");
      if (scrub_report.row >= DEPTH && scrub_report != '0) begin
        fail($sformatf("scrub report of row %0d", scrub_report.row));
      end
      scrub_passes <= scrub_passes + scrub_report.pass_done;
      if (scrub_report.corrected) scrub_corrected <= scrub_corrected + 1;
      if (scrub_report.corrected && scrub_report.uncorrectable) begin
        scrub_repaired <= scrub_repaired + 1;
        scrub_repaired_rows.push_back(addr_t'(scrub_report.row));
        if (MIRROR == 0) fail("repair from the other copy reported without a mirror");
      end
      if (scrub_report.uncorrectable && !scrub_report.corrected) begin
        scrub_lost     <= scrub_lost + 1;
        scrub_lost_row <= addr_t'(scrub_report.row);
      end
    end
  end

  function automatic logic repair_holds(input addr_t addr);
    for (int slot = 0; slot < REPAIR_SLOTS_TB; slot++) begin
      if (dut.repair_valid_q[slot] && (dut.repair_addr_q[slot] == addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Single flips and double flips on distinct rows, found by the scrub alone
  // with the read port idle, then read back through the port.
  task automatic scrub_idle_pass();
    addr_t       rows             [$];
    addr_t       row;
    int unsigned singles;
    int unsigned doubles;
    int unsigned passes_before;
    int unsigned corrected_before;
    int unsigned lost_before;
    int unsigned repaired_before;
    int unsigned segment;
    int unsigned lost_last;
    addr_t       lost_rows        [$];

    singles = (DEPTH >= 32) ? 8 : DEPTH / 4;
    doubles = (DEPTH >= 32) ? 4 : DEPTH / 8;
    while (rows.size() < singles + doubles) begin
      row = random_addr();
      if (!(row inside {rows})) rows.push_back(row);
    end
    foreach (rows[index]) write_row(rows[index], random_word());
    idle(REPAIR_WAIT);

    passes_before    = scrub_passes;
    corrected_before = scrub_corrected;
    lost_before      = scrub_lost;
    lost_last        = scrub_lost;
    repaired_before  = scrub_repaired;
    scrub_repaired_rows.delete();

    foreach (rows[index]) begin
      if (index < singles) begin
        flip($urandom_range(COPIES - 1), rows[index], $urandom_range(STORED_W - 1));
      end else begin
        segment = $urandom_range(SEGMENTS - 1);
        flip(0, rows[index], segment_data_lsb(WIDTH, segment));
        flip(0, rows[index], segment_check_lsb(WIDTH, segment));
      end
    end

    // One whole pass and its write-backs, with no user access at all
    repeat (DEPTH + REPAIR_WAIT + 1) begin
      cycle(1'b0, '0, 1'b0, '0, '0);
      if (scrub_lost != lost_last) begin
        lost_rows.push_back(scrub_lost_row);
        lost_last = scrub_lost;
      end
    end

    if (scrub_passes == passes_before) fail("no scrub pass in DEPTH idle cycles");
    if (scrub_corrected - corrected_before != singles + ((MIRROR != 0) ? doubles : 0)) begin
      fail($sformatf(
           "scrub corrected %0d rows, expected %0d",
           scrub_corrected - corrected_before,
           singles + ((MIRROR != 0) ? doubles : 0)
           ));
    end
    // Doubles of a mirrored RAM lie in one copy and come back as repaired
    if (scrub_repaired - repaired_before != ((MIRROR != 0) ? doubles : 0)) begin
      fail($sformatf(
           "scrub repaired %0d rows from the other copy, expected %0d",
           scrub_repaired - repaired_before,
           (MIRROR != 0) ? doubles : 0
           ));
    end
    foreach (scrub_repaired_rows[index]) begin
      if (!(scrub_repaired_rows[index] inside {rows[singles:$]})) begin
        fail($sformatf("scrub reported row %0d as repaired", scrub_repaired_rows[index]));
      end
    end
    // A lost row next to the pointer is read twice in DEPTH + 4 cycles
    if ((scrub_lost - lost_before) < ((MIRROR != 0) ? 0 : doubles)) begin
      fail($sformatf("scrub lost %0d rows, expected %0d", scrub_lost - lost_before, doubles));
    end
    foreach (lost_rows[index]) begin
      if ((MIRROR != 0) || !(lost_rows[index] inside {rows[singles:$]})) begin
        fail($sformatf("scrub reported row %0d as lost", lost_rows[index]));
      end
    end

    foreach (rows[index]) begin
      if ((index < singles) || (MIRROR != 0)) begin
        read_row(rows[index]);
      end else begin
        read_row(rows[index], 1'b0, 1'b1);
        if (!(rows[index] inside {lost_rows})) begin
          fail($sformatf("row %0d not reported as lost", rows[index]));
        end
        write_row(rows[index], random_word());
        read_row(rows[index]);
      end
    end
  endtask

  // User reads in three cycles of four leave the scrub one read in four, so a
  // pass takes 4 DEPTH cycles.
  task automatic scrub_busy_pass();
    int unsigned first;
    longint      start_time;
    longint      pass_cycles;
    longint      waited;

    first  = scrub_passes;
    waited = 0;
    while ((scrub_passes == first) && (waited < 8 * DEPTH)) begin
      cycle(waited % 4 != 0, random_addr(), $urandom_range(1) != 0, random_addr(), random_word());
      waited++;
    end
    start_time = waited;
    first = scrub_passes;
    while ((scrub_passes == first) && (waited < 16 * DEPTH)) begin
      cycle(waited % 4 != 0, random_addr(), $urandom_range(1) != 0, random_addr(), random_word());
      waited++;
    end
    pass_cycles = waited - start_time;
    $display("tb_ram: scrub pass of %0d rows took %0d cycles with reads in 3 cycles of 4", DEPTH,
             pass_cycles);
    if ((pass_cycles < 4 * DEPTH - 4) || (pass_cycles > 4 * DEPTH + 4)) begin
      fail($sformatf("scrub pass took %0d cycles, expected %0d", pass_cycles, 4 * DEPTH));
    end
  endtask

  // A repair held behind user writes is dropped when the row is written.
  task automatic scrub_repair_vs_write();
    addr_t  row;
    addr_t  busy_addr;
    longint waited;

    row = random_addr();
    busy_addr = (row == 0) ? addr_t'(DEPTH - 1) : addr_t'(0);
    write_row(row, random_word());
    damage(row);
    waited = 0;
    while (!repair_holds(
        row
    ) && (waited < 2 * DEPTH + 4)) begin
      cycle(1'b0, '0, 1'b1, busy_addr, random_word());
      waited++;
    end
    if (!repair_holds(row)) fail($sformatf("scrub never queued a repair of row %0d", row));
    repeat (3) cycle(1'b0, '0, 1'b1, busy_addr, random_word());
    write_row(row, random_word());
    idle(REPAIR_WAIT);
    read_row(row);
  endtask

  task automatic test_scrub();
    if (SCRUB == 0) fail("the scrub test needs SCRUB=1");
    scrub_idle_pass();
    scrub_repair_vs_write();
    scrub_busy_pass();
    scrub_idle_pass();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string test_name;

    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset.
    // The synchronizer is held released until then, so its output falls too
    // and resets every register at once, as a reset held low does in silicon.
    force u_rst_sync.sync_q = '1;
    #0.05 rst_n = 1'b1;
    release u_rst_sync.sync_q;
    #0.05;
    errors = 0;
    slots_full_cycles = 0;
    repairs_cancelled = 0;
    reads_checked = 0;
    reads_corrected = 0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    pending_valid = 1'b0;
    pending_corrected_free = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "rw";
    end
    $display("tb_ram: %0d x %0d, mirror %0d, %0d segments, stored width %0d", DEPTH, WIDTH, MIRROR,
             SEGMENTS, STORED_W);
    if (KIND != STORE_FLOPS) begin
      $display("tb_ram: %s, %0d deep, %0d wide", KIND.name(), ROW_TILES, COL_TILES);
    end

    reset_and_init(4);

    case (test_name)
      "init":   test_init();
      "rw":     test_rw(4000);
      "single": test_single();
      "double": test_double();
      "repair": test_repair();
      "scrub":  test_scrub();
      "reset":  test_reset();
      "stress": test_stress(6000);
      "busy": begin
        test_stress(6000, 1'b1);
        if (slots_full_cycles == 0) fail("the repair slots never filled");
        if (repairs_cancelled == 0) fail("no held repair met a user write");
      end
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    idle(2);
    $display("tb_ram: %0d reads checked, %0d corrected", reads_checked, reads_corrected);
    $display("tb_ram: repair slots full in %0d cycles, %0d repairs cancelled", slots_full_cycles,
             repairs_cancelled);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(50ms);
    $display("TEST FAILED");
    $fatal(1, "timeout");
  end

endmodule
