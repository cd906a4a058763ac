// =============================================================================
// tb_stats.sv
// Unit testbench of the statistics counters
// =============================================================================

`timescale 1ns / 1ps

module tb_stats;
  import vhq_pkg::*;
  import vhq_ram_pkg::*;

  parameter int unsigned NUM_SUBS = 2048;

  localparam int unsigned QUEUES = NUM_SUBS * CLASSES;
  localparam int unsigned ENTRY_W = 128;
  localparam int unsigned STORED_W = stored_width(ENTRY_W);
  localparam store_kind_e KIND = store_kind(NUM_SUBS, STORED_W);
  localparam int unsigned TILE_ROWS = store_rows(KIND);
  localparam int unsigned TILE_COLS = store_cols(KIND);
  localparam int unsigned ROW_TILES = ceil_div(NUM_SUBS, TILE_ROWS);
  localparam int unsigned COL_TILES = ceil_div(STORED_W, TILE_COLS);
  localparam realtime HALF_PERIOD = 1.176ns;

  localparam logic [UNIT_REG_W-1:0] WORD_CTRL = 7'd0;
  localparam logic [UNIT_REG_W-1:0] WORD_CLEARED = 7'd1;
  localparam logic [UNIT_REG_W-1:0] WORD_QUEUES = 7'd2;

  typedef longint unsigned counter_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                           clk;
  logic                           rst_n;
  logic                           rst_sync_n;
  logic                           charge_valid;
  stats_charge_t                  charge;
  logic                           ind_valid;
  ind_req_t                       ind;
  logic                           ind_rsp_valid;
  ind_rsp_t                       ind_rsp;
  unit_reg_req_t                  reg_req;
  unit_reg_rsp_t                  reg_rsp;
  logic          [IRQ_CAUSES-1:0] irq;
  logic                           err_valid;
  err_rec_t                       err_rec;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  vhq_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  vhq_stats #(
      .NUM_SUBS(NUM_SUBS)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .port_stats_charge_valid(charge_valid),
      .port_stats_charge      (charge),
      .csr_stats_ind_valid    (ind_valid),
      .csr_stats_ind          (ind),
      .stats_csr_ind_valid    (ind_rsp_valid),
      .stats_csr_ind          (ind_rsp),
      .csr_stats_reg          (reg_req),
      .stats_csr_reg          (reg_rsp),
      .stats_csr_irq          (irq),
      .stats_errlog_valid     (err_valid),
      .stats_errlog_rec       (err_rec)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  string    test_name;
  int       errors;
  longint   cycle;

  // reference counters
  counter_t model_bytes        [QUEUES];
  counter_t model_packets      [QUEUES];
  bit       model_lost         [QUEUES];
  bit       touched            [QUEUES];
  bit       model_enable;
  bit       model_clear_read;
  int       model_cleared;

  // ordering of charges and table accesses, as the unit takes them
  bit       charge_held;
  int       charge_held_queue;
  int       charge_held_length;
  bit       request_held;
  ind_req_t request;
  bit       request_clear;

  // expected answers and records
  ind_rsp_t answers_expected   [     $];
  int       records_expected   [     $];
  int       answers_seen;
  int       records_seen;

  // coverage
  int       hit_forward1_from4;
  int       hit_forward1_from5;
  int       hit_forward2_from4;
  int       hit_chain;
  int       hit_carry;
  int       hit_wrap64;

  function automatic void fail(input string message);
    errors++;
    $error("TB %0s cycle %0d: %0s", test_name, cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Backdoor bit flips
  // ---------------------------------------------------------------------------

  event        flip_event;
  int unsigned flip_cls;
  int unsigned flip_row;
  int unsigned flip_bit;

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_backdoor
    if (KIND == STORE_FLOPS) begin : g_flops
      always @(flip_event) begin
        if (flip_cls == cls) begin
          dut.g_ram[cls].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[flip_row][flip_bit] ^= 1'b1;
        end
      end
    end else begin : g_tiles
      for (genvar row_tile = 0; row_tile < ROW_TILES; row_tile++) begin : g_row
        for (genvar col_tile = 0; col_tile < COL_TILES; col_tile++) begin : g_col
          always @(flip_event) begin
            if ((flip_cls == cls) && (flip_row / TILE_ROWS == row_tile) &&
                (flip_bit / TILE_COLS == col_tile)) begin
              dut.g_ram[cls].u_ram.g_copy[0].u_array.g_tiles.g_row[row_tile].g_col[col_tile]
                  .g_macro.u_macro.mem[flip_row%TILE_ROWS][flip_bit%TILE_COLS] ^= 1'b1;
            end
          end
        end
      end
    end
  end

  task automatic flip(input int queue, input int unsigned bit_index);
    flip_cls = queue % CLASSES;
    flip_row = queue / CLASSES;
    flip_bit = bit_index;
    ->flip_event;
    #0;
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Charges enter the pipeline the cycle after they are presented. A table
  // access takes the next cycle without a charge once it has been held for a
  // cycle. The model applies both in that order at each clock edge.

  function automatic void apply_charge(input int queue, input int length);
    counter_t low_before;
    if (model_lost[queue]) begin
      model_bytes[queue]   = 0;
      model_packets[queue] = 0;
      model_lost[queue]    = 1'b0;
      records_expected.push_back(queue);
      model_cleared++;
    end
    low_before = model_bytes[queue] & 64'hFFFF_FFFF;
    if (low_before + counter_t'(length) > 64'hFFFF_FFFF) hit_carry++;
    if ((model_packets[queue] & 64'hFFFF_FFFF) == 64'hFFFF_FFFF) hit_carry++;
    if (model_bytes[queue] + counter_t'(length) < model_bytes[queue]) hit_wrap64++;
    model_bytes[queue] += counter_t'(length);
    model_packets[queue] += 1;
    touched[queue] = 1'b1;
  endfunction

  function automatic void apply_request(input ind_req_t req, input bit clear);
    ind_rsp_t answer;
    int       queue;
    queue  = int'(req.row);
    answer = '0;
    if (req.write) begin
      model_bytes[queue]   = req.data[63:0];
      model_packets[queue] = req.data[127:64];
      model_lost[queue]    = 1'b0;
    end else if (model_lost[queue]) begin
      answer.error         = 1'b1;
      model_bytes[queue]   = 0;
      model_packets[queue] = 0;
      model_lost[queue]    = 1'b0;
      records_expected.push_back(queue);
      model_cleared++;
    end else begin
      answer.data[63:0]   = model_bytes[queue];
      answer.data[127:64] = model_packets[queue];
      if (clear) begin
        model_bytes[queue]   = 0;
        model_packets[queue] = 0;
      end
    end
    touched[queue] = 1'b1;
    answers_expected.push_back(answer);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_sync_n) begin
      charge_held  = 1'b0;
      request_held = 1'b0;
    end else begin
      if (charge_held) begin
        apply_charge(charge_held_queue, charge_held_length);
      end else if (request_held && dut.init_done_q) begin
        apply_request(request, request_clear);
        request_held = 1'b0;
      end
      charge_held = charge_valid && model_enable && dut.init_done_q;
      if (charge_held) begin
        charge_held_queue  = int'(charge.queue);
        charge_held_length = int'(charge.length);
      end
      if (ind_valid) begin
        if (32'(ind.row) >= QUEUES) begin
          answers_expected.push_back('{error: 1'b1, data: '0});
        end else begin
          request_held  = 1'b1;
          request       = ind;
          request_clear = model_clear_read;
        end
      end
    end
  end

  // answers and records against the model
  always @(posedge clk) begin
    if (rst_sync_n && ind_rsp_valid) begin
      answers_seen++;
      if (answers_expected.size() == 0) begin
        fail("answer without a request");
      end else begin
        ind_rsp_t expected;
        expected = answers_expected.pop_front();
        if (ind_rsp !== expected)
          fail($sformatf(
               "answer error %0b bytes %0d packets %0d, expected error %0b bytes %0d packets %0d",
               ind_rsp.error,
               ind_rsp.data[63:0],
               ind_rsp.data[127:64],
               expected.error,
               expected.data[63:0],
               expected.data[127:64]
               ));
      end
    end
    if (rst_sync_n && err_valid) begin
      records_seen++;
      if (records_expected.size() == 0) begin
        fail($sformatf("error record for queue %0d not expected", err_rec.index));
      end else begin
        int queue;
        queue = records_expected.pop_front();
        if (err_rec.cause != ERR_STATS_CLEARED || err_rec.source != SRC_STATS ||
            int'(err_rec.index) != queue)
          fail($sformatf(
               "error record cause %0d source %0d index %0d, expected queue %0d",
               err_rec.cause,
               err_rec.source,
               err_rec.index,
               queue
               ));
      end
      if (!irq[IRQ_CAUSE_STATS]) fail("record without its interrupt cause");
    end
  end

  // forwarding paths taken
  always @(posedge clk) begin
    if (rst_sync_n) begin
      if (dut.valid1_q && dut.forward1_from4) hit_forward1_from4++;
      if (dut.valid1_q && !dut.forward1_from4 && dut.forward1_from5) hit_forward1_from5++;
      if (dut.valid2_q && dut.forward2_from4 && !dut.chain2) hit_forward2_from4++;
      if (dut.valid2_q && dut.chain2) hit_chain++;
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drive_charge(input int queue, input int length);
    charge_valid  <= 1'b1;
    charge.queue  <= QUEUE_W'(queue);
    charge.length <= LEN_W'(length);
    @(posedge clk);
    charge_valid <= 1'b0;
  endtask

  // One access at a time, answered before the next
  task automatic table_access(input int row, input bit write, input counter_t bytes,
                              input counter_t packets, output ind_rsp_t answer);
    int waited;
    ind.table_id     <= TBL_STATS;
    ind.row          <= IND_ROW_W'(row);
    ind.write        <= write;
    ind.data         <= '0;
    ind.data[63:0]   <= bytes;
    ind.data[127:64] <= packets;
    ind_valid        <= 1'b1;
    @(posedge clk);
    ind_valid <= 1'b0;
    waited = 0;
    while (!ind_rsp_valid && waited < 64) begin
      @(posedge clk);
      waited++;
    end
    if (!ind_rsp_valid) fail($sformatf("row %0d not answered", row));
    answer = ind_rsp;
    @(posedge clk);
  endtask

  task automatic table_read(input int row, output ind_rsp_t answer);
    table_access(row, 1'b0, 0, 0, answer);
  endtask

  task automatic table_load(input int row, input counter_t bytes, input counter_t packets);
    ind_rsp_t answer;
    table_access(row, 1'b1, bytes, packets, answer);
  endtask

  task automatic reg_write(input logic [UNIT_REG_W-1:0] word, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    reg_req.write_valid <= 1'b1;
    reg_req.write_addr  <= word;
    reg_req.write_data  <= data;
    reg_req.write_strb  <= strb;
    #0.1;
    if (!reg_rsp.write_hit) fail($sformatf("write of word %0d missed", word));
    @(posedge clk);
    reg_req.write_valid <= 1'b0;
    if (word == WORD_CTRL && strb[0]) begin
      model_enable     = data[0];
      model_clear_read = data[1];
    end
    @(posedge clk);
  endtask

  task automatic reg_read(input logic [UNIT_REG_W-1:0] word, output logic [31:0] data,
                          output logic hit);
    reg_req.read_addr <= word;
    @(negedge clk);
    data = reg_rsp.read_data;
    hit  = reg_rsp.read_hit;
  endtask

  task automatic start();
    rst_n            = 1'b0;
    charge_valid     = 1'b0;
    charge           = '0;
    ind_valid        = 1'b0;
    ind              = '0;
    reg_req          = '0;
    model_enable     = 1'b1;
    model_clear_read = 1'b0;
    model_cleared    = 0;
    foreach (model_bytes[q]) begin
      model_bytes[q]   = 0;
      model_packets[q] = 0;
      model_lost[q]    = 1'b0;
      touched[q]       = 1'b0;
    end
    idle(4);
    rst_n <= 1'b1;
    while (!dut.init_done_q) @(posedge clk);
    idle(2);
  endtask

  // Charges every gap cycles or more, spaced at least two apart
  task automatic charge_stream(input int count, input int queues[$], input int gap_max,
                               input int length_min = 64, input int length_max = 9216);
    for (int n = 0; n < count; n++) begin
      drive_charge(queues[$urandom_range(queues.size()-1)], $urandom_range(length_max, length_min));
      idle($urandom_range(gap_max - 1, 1));
    end
  endtask

  // Reads of random listed queues until stopped
  bit reads_stop;

  task automatic read_stream(input int queues[$], input int gap_max);
    ind_rsp_t answer;
    while (!reads_stop) begin
      table_read(queues[$urandom_range(queues.size()-1)], answer);
      idle($urandom_range(gap_max, 0));
    end
  endtask

  // Every touched queue read back and compared by the model
  task automatic check_all();
    ind_rsp_t answer;
    bit       clear;
    clear = model_clear_read;
    if (clear) reg_write(WORD_CTRL, 32'h1);
    idle(8);
    foreach (touched[q]) if (touched[q]) table_read(q, answer);
    if (clear) reg_write(WORD_CTRL, 32'h3);
  endtask

  // Distinct random queues
  function automatic void hot_queues(input int count, output int queues[$]);
    queues.delete();
    while (queues.size() < count) begin
      int pick;
      pick = $urandom_range(QUEUES - 1);
      if (!(pick inside {queues})) queues.push_back(pick);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // One queue charged at the full decision rate, with reads in the free cycles
  task automatic test_back_to_back();
    int queues[$];
    int pair  [$];
    queues = '{$urandom_range(QUEUES - 1)};
    charge_stream(2000, queues, 2);
    reads_stop = 1'b0;
    fork
      charge_stream(4000, queues, 2);
      read_stream(queues, 0);
    join_any
    reads_stop = 1'b1;
    wait fork;
    hot_queues(2, pair);
    reads_stop = 1'b0;
    fork
      charge_stream(4000, pair, 4);
      read_stream(pair, 2);
    join_any
    reads_stop = 1'b1;
    wait fork;
    check_all();
    if (hit_forward1_from4 == 0 || hit_forward1_from5 == 0 || hit_forward2_from4 == 0 ||
        hit_chain == 0)
      fail("a forwarding path was never taken");
  endtask

  // Low halves loaded just below 2^32 so their carries reach the high halves
  task automatic test_wrap();
    int queues[$];
    hot_queues(6, queues);
    foreach (queues[i]) begin
      counter_t start_bytes;
      counter_t start_packets;
      start_bytes   = (i == 5) ? 64'hFFFF_FFFF_FFFF_0000 : 64'h0000_0000_FFFF_0000 +
                      (counter_t'(i) << 32);
      start_packets = (i == 5) ? 64'hFFFF_FFFF_FFFF_FFFD : 64'h0000_0000_FFFF_FFF0 +
                      (counter_t'(i) << 32);
      table_load(queues[i], start_bytes, start_packets);
    end
    charge_stream(600, queues, 3);
    check_all();
    if (hit_carry == 0 || hit_wrap64 == 0) fail("no carry or no 64-bit wrap was made");
  endtask

  // Snapshots under traffic, with and without clear on read
  task automatic test_snapshot();
    int queues[$];
    hot_queues(12, queues);
    for (int phase = 0; phase < 2; phase++) begin
      reg_write(WORD_CTRL, phase == 0 ? 32'h1 : 32'h3);
      reads_stop = 1'b0;
      fork
        charge_stream(6000, queues, 3);
        read_stream(queues, 3);
      join_any
      reads_stop = 1'b1;
      wait fork;
    end
    reg_write(WORD_CTRL, 32'h1);
    check_all();
  endtask

  // Rows cleared or loaded by table writes under traffic
  task automatic test_clear();
    int queues[$];
    bit stop;
    hot_queues(4, queues);
    charge_stream(500, queues, 2);
    stop = 1'b0;
    fork
      charge_stream(4000, queues, 3);
      begin
        while (!stop) begin
          int pick;
          pick = $urandom_range(queues.size() - 1);
          if ($urandom_range(1)) table_load(queues[pick], 0, 0);
          else table_load(queues[pick], {$urandom, $urandom}, {$urandom, $urandom});
          idle($urandom_range(6));
        end
      end
    join_any
    stop = 1'b1;
    wait fork;
    check_all();
  endtask

  // Rows that lose two bits of one segment are cleared and reported
  task automatic test_uncorrectable();
    int              queues [$];
    int              single [$];
    ind_rsp_t        answer;
    logic     [31:0] data;
    logic            hit;
    hot_queues(6, queues);
    charge_stream(300, queues, 3);
    idle(10);

    // charge of a damaged row counts from zero
    flip(queues[0], 3);
    flip(queues[0], 40);
    model_lost[queues[0]] = 1'b1;
    drive_charge(queues[0], 100);
    idle(10);

    // read of a damaged row fails and clears it
    flip(queues[1], 70);
    flip(queues[1], ENTRY_W + 9);
    model_lost[queues[1]] = 1'b1;
    table_read(queues[1], answer);
    idle(4);

    // one bit per segment is corrected and changes nothing
    flip(queues[2], 5);
    flip(queues[2], 100);
    drive_charge(queues[2], 64);
    idle(6);

    // damaged row met under traffic
    flip(queues[3], 0);
    flip(queues[3], 1);
    model_lost[queues[3]] = 1'b1;
    charge_stream(300, queues, 3);
    idle(10);

    // damaged row charged at the full rate, alone and with reads in between
    flip(queues[4], 64);
    flip(queues[4], 65);
    model_lost[queues[4]] = 1'b1;
    single = '{queues[4]};
    charge_stream(40, single, 2);
    idle(10);
    flip(queues[4], 64);
    flip(queues[4], 65);
    model_lost[queues[4]] = 1'b1;
    reads_stop = 1'b0;
    fork
      charge_stream(40, single, 2);
      read_stream(single, 0);
    join_any
    reads_stop = 1'b1;
    wait fork;
    idle(10);

    reg_read(WORD_CLEARED, data, hit);
    if (!hit || int'(data) != model_cleared)
      fail($sformatf("STATS_CLEARED reads %0d, expected %0d", data, model_cleared));
    if (records_seen != model_cleared || records_seen != 5)
      fail($sformatf("%0d records for %0d cleared rows", records_seen, model_cleared));
    check_all();
  endtask

  // Window registers, counting enable and refused rows
  task automatic test_regs();
    logic     [31:0] data;
    logic            hit;
    ind_rsp_t        answer;
    int              queues [$];

    reg_read(WORD_CTRL, data, hit);
    if (!hit || data != 32'h1) fail($sformatf("STATS_CTRL reset value 0x%08h", data));
    reg_read(WORD_QUEUES, data, hit);
    if (!hit || data != QUEUES) fail($sformatf("STATS_QUEUES reads %0d", data));
    reg_read(WORD_CLEARED, data, hit);
    if (!hit || data != 0) fail($sformatf("STATS_CLEARED reads %0d after reset", data));
    for (int word = 3; word < 128; word++) begin
      reg_read(UNIT_REG_W'(word), data, hit);
      if (hit || data != 0) fail($sformatf("word %0d answered", word));
    end

    // counting off and on
    hot_queues(3, queues);
    charge_stream(50, queues, 3);
    reg_write(WORD_CTRL, 32'h0);
    charge_stream(50, queues, 3);
    reg_write(WORD_CTRL, 32'h1);
    charge_stream(50, queues, 3);

    // a write with byte 0 off leaves the control as it was
    reg_write(WORD_CTRL, 32'h0, 4'hE);
    reg_read(WORD_CTRL, data, hit);
    if (data != 32'h1) fail("STATS_CTRL changed by a write without byte 0");

    // read-only words take writes and keep their values
    reg_write(WORD_QUEUES, 32'h5);
    reg_read(WORD_QUEUES, data, hit);
    if (data != QUEUES) fail("STATS_QUEUES changed by a write");

    // rows past the last queue fail
    table_read(QUEUES, answer);
    table_read(16'hFFFF, answer);
    table_load(QUEUES, 1, 1);
    check_all();
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset.
    // The synchronizer is held released until then, so its output falls too
    // and resets every register at once, as a reset held low does in silicon.
    force u_rst_sync.sync_q = '1;
    #0.05 rst_n = 1'b1;
    release u_rst_sync.sync_q;
    #0.05;
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    start();
    case (test_name)
      "back_to_back":  test_back_to_back();
      "wrap":          test_wrap();
      "snapshot":      test_snapshot();
      "clear":         test_clear();
      "uncorrectable": test_uncorrectable();
      "regs":          test_regs();
      default:         fail($sformatf("unknown test %0s", test_name));
    endcase
    idle(16);
    if (answers_expected.size() != 0)
      fail($sformatf("%0d answers missing", answers_expected.size()));
    if (records_expected.size() != 0)
      fail($sformatf("%0d error records missing", records_expected.size()));
    $display("COVER forward1_from4=%0d forward1_from5=%0d forward2_from4=%0d chain=%0d",
             hit_forward1_from4, hit_forward1_from5, hit_forward2_from4, hit_chain);
    $display("COVER carries=%0d wraps=%0d answers=%0d records=%0d", hit_carry, hit_wrap64,
             answers_seen, records_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
