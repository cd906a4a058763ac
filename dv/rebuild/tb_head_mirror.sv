// =============================================================================
// tb_head_mirror.sv
// Unit testbench of the head-length mirror
// =============================================================================

`timescale 1ns / 1ps

module tb_head_mirror;
  import vhq_pkg::*;
  import vhq_integ_rebuild_pkg::*;

  localparam int unsigned NUM_SUBS = 64;
  localparam int unsigned ROWS = mirror_rows(NUM_SUBS);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned RECORDS = 20000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                            clk;
  logic                            rst_n;
  logic                            rst_sync_n;
  logic                            mirror_init_done;
  logic                            record_valid;
  sub_head_t                       record;
  logic                            read_en;
  logic         [       ROW_W-1:0] read_row;
  mirror_slot_t [MIRROR_SLOTS-1:0] read_slots;
  logic         [MIRROR_SLOTS-1:0] read_lost;
  logic         [MIRROR_SLOTS-1:0] read_corrected;

  initial begin
    clk = 1'b0;
    forever #1.176 clk = !clk;
  end

  vhq_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  vhq_ram_pkg::scrub_report_t [MIRROR_SLOTS-1:0] mirror_scrub;

  vhq_head_mirror #(
      .NUM_SUBS(NUM_SUBS)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .mirror_init_done        (mirror_init_done),
      .route_mirror_valid      (record_valid),
      .route_mirror_head       (record),
      .rebuild_mirror_rd_en    (read_en),
      .rebuild_mirror_row      (read_row),
      .mirror_rebuild_slots    (read_slots),
      .mirror_rebuild_lost     (read_lost),
      .mirror_rebuild_corrected(read_corrected),
      .mirror_loc_scrub        (mirror_scrub)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // Each slot as the last record of its subscriber left it. A read returns
  // the slots as they stood before the cycle of the read.

  mirror_slot_t model         [    NUM_SUBS];
  mirror_slot_t snapshot      [MIRROR_SLOTS];
  bit           read_q;
  int           errors;
  int           reads_checked;
  int           members_seen;
  bit           expect_lost   [MIRROR_SLOTS];
  bit           expect_fixed;

  function automatic mirror_slot_t slot_of(input sub_head_t head, input mirror_slot_t old,
                                           output bit write);
    mirror_slot_t slot;
    slot        = '0;
    slot.group  = head.decide.group;
    slot.cls    = head.head.cls;
    slot.length = head.head.length;
    slot.tier   = head.head.tier;
    write       = 1'b1;
    case (head.kind)
      SUB_EV_ACTIVATE: slot.member = !head.shaped;
      SUB_EV_SERVED:   slot.member = head.head.valid && !head.shaped;
      SUB_EV_RESELECT: slot.member = head.head.valid;
      default: begin
        write = 1'b0;
        slot  = old;
      end
    endcase
    return slot;
  endfunction

  // The row read at a rising edge is compared at the next falling edge.
  always @(posedge clk) begin
    read_q <= read_en;
    if (read_en) begin
      for (int slot = 0; slot < MIRROR_SLOTS; slot++)
      snapshot[slot] = model[int'(read_row)*MIRROR_SLOTS+slot];
    end
    if (record_valid) begin
      bit write;
      mirror_slot_t slot;
      slot = slot_of(record, model[int'(record.decide.sub)], write);
      if (write) model[int'(record.decide.sub)] = slot;
    end
  end

  always @(negedge clk) begin
    if (read_q) begin
      for (int slot = 0; slot < MIRROR_SLOTS; slot++) begin
        if (read_lost[slot] != expect_lost[slot]) begin
          errors++;
          $error("slot %0d: lost %0b, expected %0b", slot, read_lost[slot], expect_lost[slot]);
        end else if (!read_lost[slot] && read_slots[slot] != snapshot[slot]) begin
          errors++;
          $error("slot %0d reads %p, expected %p", slot, read_slots[slot], snapshot[slot]);
        end
        if (read_slots[slot].member) members_seen++;
      end
      reads_checked++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic random_record();
    record               = '0;
    record.kind          = sub_event_kind_e'($urandom_range(3));
    record.decide.sub    = SUB_W'($urandom_range(NUM_SUBS - 1));
    record.decide.group  = GROUP_W'($urandom_range(7));
    record.decide.length = LEN_W'($urandom);
    record.shaped        = ($urandom_range(9) == 0);
    record.head.valid    = ($urandom_range(3) != 0);
    record.head.sub      = record.decide.sub;
    record.head.cls      = CLASS_W'($urandom);
    record.head.length   = LEN_W'($urandom_range(64, 9216));
    record.head.tier     = tier_e'($urandom_range(1));
    record.stamps        = {$urandom, $urandom};
    record.quantum       = QUANTUM_W'($urandom);
  endtask

  task automatic traffic(input int count);
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      record_valid = ($urandom_range(3) != 0);
      random_record();
      read_en  = ($urandom_range(2) == 0);
      read_row = ROW_W'($urandom_range(ROWS - 1));
    end
    @(negedge clk);
    record_valid = 1'b0;
    read_en      = 1'b0;
  endtask

  task automatic read_row_once(input int row);
    @(negedge clk);
    read_en  = 1'b1;
    read_row = ROW_W'(row);
    @(negedge clk);
    read_en = 1'b0;
    @(negedge clk);
  endtask

  // The rows are kept in flops at this size
  `define MIRROR_FLIP(SLOT, COPY) \
    u_dut.g_slot[SLOT].u_ram.g_copy[COPY].u_array.g_flops.u_flops.mem[row][bit_index] ^= 1'b1

  task automatic flip(input int slot, input int copy, input int row, input int bit_index);
    case ({
      slot, copy
    })
      {32'd0, 32'd0} : `MIRROR_FLIP(0, 0);
      {32'd1, 32'd1} : `MIRROR_FLIP(1, 1);
      {32'd5, 32'd0} : `MIRROR_FLIP(5, 0);
      {32'd5, 32'd1} : `MIRROR_FLIP(5, 1);
      default: begin
        errors++;
        $error("no flip path for slot %0d copy %0d", slot, copy);
      end
    endcase
  endtask

  `undef MIRROR_FLIP

  task automatic test_errors();
    traffic(3000);

    // one bit in one copy, then two bits in one copy, are read back right
    flip(0, 0, 2, 4);
    read_row_once(2);
    flip(1, 1, 3, 5);
    flip(1, 1, 3, 9);
    read_row_once(3);
    read_row_once(3);

    // two bits in both copies spoil that slot only
    flip(5, 0, 4, 1);
    flip(5, 0, 4, 2);
    flip(5, 1, 4, 1);
    flip(5, 1, 4, 2);
    expect_lost[5] = 1'b1;
    read_row_once(4);
    expect_lost[5] = 1'b0;

    // a write over the slot clears the fault
    @(negedge clk);
    record_valid = 1'b1;
    random_record();
    record.kind       = SUB_EV_ACTIVATE;
    record.decide.sub = SUB_W'(4 * MIRROR_SLOTS + 5);
    @(negedge clk);
    record_valid = 1'b0;
    read_row_once(4);
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    string test;
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset.
    // The synchronizer is held released until then, so its output falls too
    // and resets every register at once, as a reset held low does in silicon.
    force u_rst_sync.sync_q = '1;
    #0.05 rst_n = 1'b1;
    release u_rst_sync.sync_q;
    #0.05;
    if (!$value$plusargs("test=%s", test)) test = "random";
    errors        = 0;
    reads_checked = 0;
    members_seen  = 0;
    read_q        = 1'b0;
    foreach (expect_lost[i]) expect_lost[i] = 1'b0;
    foreach (model[s]) model[s] = '0;
    record_valid = 1'b0;
    record       = '0;
    read_en      = 1'b0;
    read_row     = '0;
    rst_n        = 1'b0;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    while (!mirror_init_done) @(posedge clk);

    case (test)
      "random": traffic(RECORDS);
      "errors": test_errors();
      default: begin
        errors++;
        $error("unknown test %0s", test);
      end
    endcase
    repeat (4) @(posedge clk);

    $display("MIRROR %0s: %0d reads checked, %0d held slots read", test, reads_checked,
             members_seen);
    if (reads_checked < 100 && test == "random") errors++;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
