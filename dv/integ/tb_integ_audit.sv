// =============================================================================
// tb_integ_audit.sv
// Unit testbench of the structure audit
// =============================================================================

`timescale 1ns / 1ps

module tb_integ_audit;
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
  import vhq_heap_pkg::*;

  localparam int unsigned NUM_SUBS = 64;
  localparam int unsigned NUM_HEAPS = 1;
  localparam int unsigned BLOCKS = NUM_SUBS + BLOCK_SPARE;
  localparam int unsigned POSITIONS = 21;
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned MAP_ROW_W = $clog2(NUM_SUBS);
  localparam logic [GROUP_W-1:0] HEAP_GROUP = GROUP_W'(9);

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                                       clk;
  logic                                       rst_n;
  logic                                       rst_sync_n;
  logic                                       walk_valid;
  logic                       [  GROUP_W-1:0] walk_group;
  logic                       [  BLOCK_W-1:0] walk_block;
  logic                                       walk_foreign;
  logic                       [   BLOCKS-1:0] block_used;
  logic                                       map_rd_en;
  logic                       [MAP_ROW_W-1:0] map_rd_row;
  heap_map_t                                  map_rd_data;
  logic                                       map_wr_en;
  logic                       [MAP_ROW_W-1:0] map_wr_row;
  heap_map_t                                  map_wr_data;
  logic                                       map_init_done;
  logic                                       clearing;
  vhq_ram_pkg::scrub_report_t                 map_scrub;
  logic                                       audit_valid;
  logic                       [  GROUP_W-1:0] audit_group;
  logic                                       unused_ram;

  initial begin
    clk = 1'b0;
    forever #1.176 clk = !clk;
  end

  vhq_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // the map RAM of one heap engine, read and written as the engine does
  vhq_ram_1r1w #(
      .DEPTH(NUM_SUBS),
      .WIDTH(MAP_W),
      .SCRUB(1)
  ) u_map (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rd_en           (map_rd_en),
      .rd_addr         (map_rd_row),
      .rd_data         (map_rd_data),
      .rd_corrected    (),
      .rd_uncorrectable(unused_ram),
      .wr_en           (map_wr_en),
      .wr_addr         (map_wr_row),
      .wr_data         (map_wr_data),
      .init_done       (map_init_done),
      .scrub_report    (map_scrub)
  );

  vhq_integ_audit #(
      .NUM_SUBS (NUM_SUBS),
      .NUM_HEAPS(NUM_HEAPS)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .dwrr_audit_walk_valid (walk_valid),
      .dwrr_audit_walk_group (walk_group),
      .dwrr_audit_walk_block (walk_block),
      .dwrr_audit_block_used (block_used),
      .dwrr_audit_foreign    (walk_foreign),
      .heap_audit_map_scan   (map_init_done && !map_rd_en),
      .heap_audit_map_data   (map_rd_data),
      .heap_audit_map_write  (map_wr_en),
      .heap_audit_map_sub    (SUB_W'(map_wr_row)),
      .heap_audit_map_wr_data(map_wr_data),
      .heap_audit_clearing   (clearing || !map_init_done),
      .heap_audit_group      (HEAP_GROUP),
      .heap_audit_map_scrub  (map_scrub),
      .audit_loc_valid       (audit_valid),
      .audit_loc_group       (audit_group)
  );

  // ---------------------------------------------------------------------------
  // Findings
  // ---------------------------------------------------------------------------

  int errors;
  int findings;
  int last_group;

  always @(posedge clk) begin
    if (audit_valid) begin
      findings++;
      last_group = int'(audit_group);
    end
  end

  task automatic idle();
    walk_valid = 1'b0;
    walk_foreign = 1'b0;
    walk_group = '0;
    walk_block = '0;
    map_rd_en = 1'b0;
    map_rd_row = '0;
    map_wr_en = 1'b0;
    map_wr_row = '0;
    map_wr_data = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Ring walks
  // ---------------------------------------------------------------------------
  // Walks move to blocks that the model hands out and takes back at random,
  // and no finding may follow. A walk to a block that is free must give one
  // finding of its group.

  task automatic test_ring();
    int used[$];
    int free_block;
    int earlier;
    block_used = '0;
    for (int block = 0; block < 16; block++) begin
      block_used[block] = 1'b1;
      used.push_back(block);
    end
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      // A block that a walk has just moved to stays in use for the check
      // in the next cycle, as the engine's pipeline gives.
      if ($urandom_range(3) == 0) begin
        int pick;
        pick = $urandom_range(used.size() - 1);
        while (walk_valid && (used[pick] == int'(walk_block)))
        pick = $urandom_range(used.size() - 1);
        block_used[used[pick]] = 1'b0;
        free_block = $urandom_range(BLOCKS - 1);
        while (block_used[free_block]) free_block = $urandom_range(BLOCKS - 1);
        block_used[free_block] = 1'b1;
        used[pick] = free_block;
      end
      idle();
      walk_valid = $urandom_range(1);
      walk_group = GROUP_W'($urandom_range(255));
      walk_block = BLOCK_W'(used[$urandom_range(used.size()-1)]);
    end
    @(negedge clk);
    idle();
    repeat (4) @(negedge clk);
    if (findings != 0) begin
      errors++;
      $error("%0d findings on walks to blocks in use", findings);
    end

    earlier = findings;
    free_block = 0;
    while (block_used[free_block]) free_block++;
    walk_valid = 1'b1;
    walk_group = GROUP_W'(77);
    walk_block = BLOCK_W'(free_block);
    @(negedge clk);
    idle();
    repeat (4) @(negedge clk);
    if (findings != earlier + 1 || last_group != 77) begin
      errors++;
      $error("walk to free block %0d gave %0d findings, group %0d", free_block, findings - earlier,
             last_group);
    end
  endtask

  // Walks to blocks in use whose owner check answers a cycle later. Only a
  // walk whose check names another owner is a finding, of its own group.
  int owner_expected[$];

  always @(posedge clk) begin
    if (audit_valid && owner_expected.size() != 0) begin
      if (int'(audit_group) != owner_expected[0]) begin
        errors++;
        $error("owner finding of group %0d, expected group %0d", audit_group, owner_expected[0]);
      end
      void'(owner_expected.pop_front());
    end
  end

  task automatic test_owner();
    int flagged;
    int group;
    bit flag;
    block_used = '0;
    for (int block = 0; block < 16; block++) block_used[block] = 1'b1;
    flagged = 0;
    flag    = 1'b0;
    group   = 0;
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      idle();
      walk_foreign = flag;
      if (flag) owner_expected.push_back(group);
      flag = 1'b0;
      if ($urandom_range(1)) begin
        group      = $urandom_range(255);
        walk_valid = 1'b1;
        walk_group = GROUP_W'(group);
        walk_block = BLOCK_W'($urandom_range(15));
        flag       = ($urandom_range(15) == 0);
        flagged += flag ? 1 : 0;
      end
    end
    @(negedge clk);
    idle();
    walk_foreign = flag;
    if (flag) owner_expected.push_back(group);
    @(negedge clk);
    idle();
    repeat (4) @(negedge clk);
    if (flagged == 0 || findings != flagged || owner_expected.size() != 0) begin
      errors++;
      $error("%0d owner checks flagged, %0d findings, %0d not found", flagged, findings,
             owner_expected.size());
    end
    $display("owner checks: %0d flagged, %0d findings", flagged, findings);
  endtask

  // ---------------------------------------------------------------------------
  // Heap maps
  // ---------------------------------------------------------------------------
  // Children are placed at free positions and released at random, with map
  // reads taking the port as activations do, and no finding may follow over
  // many scrub passes. A row copied over another child's row must then be
  // found within one pass.

  heap_pos_t child_pos[ NUM_SUBS];
  bit        child_in [ NUM_SUBS];
  bit        pos_taken[POSITIONS];

  function automatic heap_pos_t pos_of(input int index);
    heap_pos_t pos;
    pos = '0;
    if (index == 0) begin
      pos.level = '0;
    end else if (index < 5) begin
      pos.level = LEVEL_W'(1);
      pos.index = INDEX_W'(index - 1);
    end else begin
      pos.level = LEVEL_W'(2);
      pos.index = INDEX_W'(index - 5);
    end
    return pos;
  endfunction

  task automatic map_write(input int row, input bit present, input heap_pos_t pos);
    map_wr_en           = 1'b1;
    map_wr_row          = MAP_ROW_W'(row);
    map_wr_data         = '0;
    map_wr_data.present = present;
    map_wr_data.pos     = pos;
  endtask

  task automatic test_map();
    int earlier;
    int found_at;
    int start;
    foreach (child_in[sub]) child_in[sub] = 1'b0;
    foreach (pos_taken[index]) pos_taken[index] = 1'b0;
    for (int n = 0; n < CYCLES; n++) begin
      int sub;
      @(negedge clk);
      idle();
      sub = $urandom_range(NUM_SUBS - 1);
      if ($urandom_range(7) == 0) begin
        if (child_in[sub]) begin
          for (int index = 0; index < POSITIONS; index++)
          if (pos_of(index) == child_pos[sub]) pos_taken[index] = 1'b0;
          child_in[sub] = 1'b0;
          map_write(sub, 1'b0, '0);
        end else begin
          int index;
          index = $urandom_range(POSITIONS - 1);
          if (!pos_taken[index]) begin
            pos_taken[index] = 1'b1;
            child_in[sub]    = 1'b1;
            child_pos[sub]   = pos_of(index);
            map_write(sub, 1'b1, pos_of(index));
          end
        end
      end
      if ($urandom_range(5) == 0) begin
        map_rd_en  = 1'b1;
        map_rd_row = MAP_ROW_W'($urandom_range(NUM_SUBS - 1));
      end
    end
    @(negedge clk);
    idle();
    repeat (4) @(negedge clk);
    if (findings != 0) begin
      errors++;
      $error("%0d findings on a consistent map", findings);
    end

    // two children naming one position
    earlier = findings;
    begin
      int from_sub;
      int to_sub;
      from_sub = 0;
      while (!child_in[from_sub]) from_sub++;
      to_sub = (from_sub + 1) % NUM_SUBS;
      map_write(to_sub, 1'b1, child_pos[from_sub]);
    end
    @(negedge clk);
    idle();
    start = 0;
    found_at = -1;
    while (start < 4 * NUM_SUBS && found_at < 0) begin
      @(negedge clk);
      start++;
      if (findings != earlier) found_at = start;
    end
    if (found_at < 0 || last_group != int'(HEAP_GROUP)) begin
      errors++;
      $error("shared position not found within two passes (%0d findings, group %0d)",
             findings - earlier, last_group);
    end else begin
      $display("MEASURE integ_audit_map shared_position_found=%0d cycles target <= %0d", found_at,
               2 * NUM_SUBS);
      if (found_at > 2 * NUM_SUBS) begin
        errors++;
        $error("shared position found after %0d cycles", found_at);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string test;
    int seed;
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset.
    // The synchronizer is held released until then, so its output falls too
    // and resets every register at once, as a reset held low does in silicon.
    force u_rst_sync.sync_q = '1;
    #0.05 rst_n = 1'b1;
    release u_rst_sync.sync_q;
    #0.05;
    if (!$value$plusargs("test=%s", test)) test = "ring";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors     = 0;
    findings   = 0;
    last_group = -1;
    clearing   = 1'b0;
    block_used = '0;
    idle();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (map_init_done);
    @(negedge clk);
    case (test)
      "ring":  test_ring();
      "map":   test_map();
      "owner": test_owner();
      default: begin
        errors++;
        $error("unknown test %s", test);
      end
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
