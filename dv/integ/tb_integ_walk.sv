// =============================================================================
// tb_integ_walk.sv
// Unit testbench of the background ring walk
// =============================================================================

`timescale 1ns / 1ps

module tb_integ_walk;
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;

  localparam int unsigned NUM_SUBS = 64;
  localparam int unsigned NUM_GROUPS = 8;
  localparam int unsigned BLOCKS = NUM_SUBS + BLOCK_SPARE;
  localparam int unsigned CONFIRM_GAP = 256;
  // cycles allowed from a fault to its report, the scrub pass of the
  // requirement
  localparam int unsigned FIND_LIMIT = 65536;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                                              clk;
  logic                                              rst_n;
  logic                                              rst_sync_n;
  logic                                              enable;
  logic        [   NUM_GROUPS-1:0]                   heap_mode;
  logic                                              rebuild_busy;
  logic        [      GROUP_W-1:0]                   rebuild_group;
  logic                                              walk_dwrr_valid;
  logic                                              walk_dwrr_block_read;
  logic        [      GROUP_W-1:0]                   walk_dwrr_group;
  logic        [      BLOCK_W-1:0]                   walk_dwrr_block;
  logic        [BLOCK_ENTRIES-1:0][       SUB_W-1:0] walk_dwrr_gen_sub;
  logic                                              dwrr_walk_grant;
  logic                                              dwrr_walk_busy;
  logic                                              dwrr_walk_rsp_valid;
  logic                                              dwrr_walk_rsp_lost;
  ring_state_t [              1:0]                   dwrr_walk_rings;
  ring_entry_t [BLOCK_ENTRIES-1:0]                   dwrr_walk_entries;
  logic        [      BLOCK_W-1:0]                   dwrr_walk_link;
  logic        [      OWNER_W-1:0]                   dwrr_walk_owner;
  logic        [BLOCK_ENTRIES-1:0][GENERATION_W-1:0] dwrr_walk_gen;
  logic                                              walk_loc_rd_valid;
  logic        [        SUB_W-1:0]                   walk_loc_rd_sub;
  logic                                              loc_walk_rd_ready;
  logic        [      GROUP_W-1:0]                   loc_walk_rd_group;
  sub_loc_e                                          loc_walk_rd_loc;
  logic                                              loc_walk_rd_lost;
  logic                                              fault_valid;
  logic        [      GROUP_W-1:0]                   fault_group;
  logic                                              pass_done;

  initial begin
    clk = 1'b0;
    forever #1.176 clk = !clk;
  end

  vhq_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  vhq_integ_walk #(
      .NUM_SUBS   (NUM_SUBS),
      .NUM_GROUPS (NUM_GROUPS),
      .CONFIRM_GAP(CONFIRM_GAP)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .walk_enable         (enable),
      .group_heap_mode     (heap_mode),
      .rebuild_busy        (rebuild_busy),
      .rebuild_group       (rebuild_group),
      .move_busy           (1'b0),
      .move_group          ('0),
      .walk_dwrr_valid     (walk_dwrr_valid),
      .walk_dwrr_block_read(walk_dwrr_block_read),
      .walk_dwrr_group     (walk_dwrr_group),
      .walk_dwrr_block     (walk_dwrr_block),
      .walk_dwrr_gen_sub   (walk_dwrr_gen_sub),
      .dwrr_walk_grant     (dwrr_walk_grant),
      .dwrr_walk_busy      (dwrr_walk_busy),
      .dwrr_walk_rsp_valid (dwrr_walk_rsp_valid),
      .dwrr_walk_rsp_lost  (dwrr_walk_rsp_lost),
      .dwrr_walk_rings     (dwrr_walk_rings),
      .dwrr_walk_entries   (dwrr_walk_entries),
      .dwrr_walk_link      (dwrr_walk_link),
      .dwrr_walk_owner     (dwrr_walk_owner),
      .dwrr_walk_gen       (dwrr_walk_gen),
      .walk_loc_rd_valid   (walk_loc_rd_valid),
      .walk_loc_rd_sub     (walk_loc_rd_sub),
      .loc_walk_rd_ready   (loc_walk_rd_ready),
      .loc_walk_rd_group   (loc_walk_rd_group),
      .loc_walk_rd_loc     (loc_walk_rd_loc),
      .loc_walk_rd_lost    (loc_walk_rd_lost),
      .walk_fault_valid    (fault_valid),
      .walk_fault_group    (fault_group),
      .walk_pass_done      (pass_done)
  );

  // ---------------------------------------------------------------------------
  // Structure model
  // ---------------------------------------------------------------------------
  // Group rows, blocks, owners, generations and locations as the DWRR engine
  // and the location table hold them. Group g files 3 + g subscribers in
  // ring g % 2, split over a fine and a coarse slot, with its first list
  // starting at position g % 4 of its block.

  ring_state_t                     rows       [NUM_GROUPS] [2];
  ring_entry_t [BLOCK_ENTRIES-1:0] bank       [    BLOCKS];
  logic        [      BLOCK_W-1:0] link       [    BLOCKS];
  logic        [      OWNER_W-1:0] owner      [    BLOCKS];
  logic        [ GENERATION_W-1:0] generation [  NUM_SUBS];
  logic        [      GROUP_W-1:0] loc_group  [  NUM_SUBS];
  sub_loc_e                        loc_place  [  NUM_SUBS];
  int                              next_block;
  int                              next_sub;
  int                              list_blocks[NUM_GROUPS] [$];

  function automatic ring_entry_t make_entry(input int sub);
    ring_entry_t entry;
    entry            = '0;
    entry.sub        = SUB_W'(sub);
    entry.length     = LEN_W'(64 + sub);
    entry.quantum    = QUANTUM_W'(256);
    entry.generation = generation[sub];
    return entry;
  endfunction

  // One list of subs in a fresh run of blocks, starting at position first
  task automatic file_list(input int group, input int ring, input int stack, input int first,
                           input int subs[$]);
    int block;
    int pos;
    block = next_block++;
    pos = first;
    owner[block] = {GROUP_W'(group), 1'(ring)};
    list_blocks[group].push_back(block);
    rows[group][ring].lists[stack].head_block = BLOCK_W'(block);
    rows[group][ring].lists[stack].head_pos = POS_W'(first);
    rows[group][ring].map[stack] = 1'b1;
    foreach (subs[index]) begin
      if (pos == BLOCK_ENTRIES) begin
        link[block] = BLOCK_W'(next_block);
        block = next_block++;
        owner[block] = {GROUP_W'(group), 1'(ring)};
        list_blocks[group].push_back(block);
        pos = 0;
      end
      bank[block][pos] = make_entry(subs[index]);
      rows[group][ring].lists[stack].tail_block = BLOCK_W'(block);
      rows[group][ring].lists[stack].tail_pos = POS_W'(pos);
      rows[group][ring].count++;
      pos++;
    end
  endtask

  task automatic build();
    next_block = 0;
    next_sub   = 0;
    for (int block = 0; block < BLOCKS; block++) begin
      bank[block]  = '0;
      link[block]  = '0;
      owner[block] = '1;
    end
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      generation[sub] = GENERATION_W'($urandom_range(GENERATIONS - 1));
      loc_group[sub]  = '0;
      loc_place[sub]  = LOC_UNFILED;
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      int subs  [$];
      int fine  [$];
      int coarse[$];
      rows[group][0] = '0;
      rows[group][1] = '0;
      list_blocks[group].delete();
      for (int index = 0; index < 3 + group; index++) begin
        subs.push_back(next_sub);
        loc_group[next_sub] = GROUP_W'(group);
        loc_place[next_sub] = (index == 0) ? LOC_HEAD : LOC_STRUCT;
        next_sub++;
      end
      foreach (subs[index]) begin
        if (index < (subs.size() + 1) / 2) fine.push_back(subs[index]);
        else coarse.push_back(subs[index]);
      end
      file_list(group, group % 2, group, group % 4, fine);
      file_list(group, group % 2, WHEEL_SLOTS + group, 0, coarse);
    end

    // A stale entry of a subscriber filed again in the same group is passed
    begin
      ring_entry_t stale;
      stale = bank[list_blocks[6][0]][2];
      stale.generation = stale.generation + 1'b1;
      bank[list_blocks[6][$]][3] = stale;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Engine and location ports
  // ---------------------------------------------------------------------------
  // Slots are granted at random, and a group can be held by operations.

  int grant_percent;
  int busy_group;
  int busy_percent;
  bit busy_now;
  int strike_group;
  bit struck;
  bit loc_free;
  bit grant_now;
  int read_block_q;
  int read_group_q;
  bit read_kind_q;
  int loc_sub_q;

  always @(negedge clk) begin
    busy_now  = (busy_group >= 0) && ($urandom_range(99) < busy_percent);
    loc_free  = ($urandom_range(3) != 0);
    grant_now = ($urandom_range(99) < grant_percent);
  end

  // One operation of strike_group lands on the first block read of every
  // visit of the walk to that group
  logic strike_now;

  assign strike_now = (strike_group >= 0) && !struck && walk_dwrr_block_read &&
      (int'(walk_dwrr_group) == strike_group);

  always @(posedge clk) begin
    if (int'(walk_dwrr_group) != strike_group) struck <= 1'b0;
    else if (strike_now) struck <= 1'b1;
  end

  assign dwrr_walk_busy = (busy_now && (int'(walk_dwrr_group) == busy_group)) || strike_now;
  assign dwrr_walk_grant = walk_dwrr_valid && grant_now;
  assign loc_walk_rd_ready = loc_free;

  always @(posedge clk) begin
    dwrr_walk_rsp_valid <= rst_sync_n && dwrr_walk_grant;
    read_block_q        <= int'(walk_dwrr_block);
    read_group_q        <= int'(walk_dwrr_group);
    read_kind_q         <= walk_dwrr_block_read;
    loc_sub_q           <= int'(walk_loc_rd_sub);
  end

  always_comb begin
    dwrr_walk_rsp_lost = 1'b0;
    dwrr_walk_rings    = {rows[read_group_q%NUM_GROUPS][1], rows[read_group_q%NUM_GROUPS][0]};
    dwrr_walk_entries  = bank[read_block_q%BLOCKS];
    dwrr_walk_link     = link[read_block_q%BLOCKS];
    dwrr_walk_owner    = owner[read_block_q%BLOCKS];
    for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
      dwrr_walk_gen[pos] = generation[int'(walk_dwrr_gen_sub[pos])%NUM_SUBS];
    end
    loc_walk_rd_group = loc_group[loc_sub_q%NUM_SUBS];
    loc_walk_rd_loc   = loc_place[loc_sub_q%NUM_SUBS];
    loc_walk_rd_lost  = 1'b0;
  end

  logic unused_kind;
  assign unused_kind = read_kind_q;

  // ---------------------------------------------------------------------------
  // Findings
  // ---------------------------------------------------------------------------

  int errors;
  int findings;
  int last_group;
  int passes;
  longint cycle;

  always @(posedge clk) begin
    cycle++;
    if (fault_valid) begin
      findings++;
      last_group = int'(fault_group);
    end
    if (pass_done) passes++;
  end

  task automatic expect_clean(input int cycles, input string what);
    int earlier;
    int start_passes;
    earlier = findings;
    start_passes = passes;
    repeat (cycles) @(negedge clk);
    if (findings != earlier) begin
      errors++;
      $error("%s: %0d findings, last of group %0d", what, findings - earlier, last_group);
    end
    if (passes - start_passes < 2) begin
      errors++;
      $error("%s: %0d passes in %0d cycles", what, passes - start_passes, cycles);
    end
  endtask

  // Wait for the finding of one group, with no finding of another
  task automatic expect_found(input int group, input string what);
    longint started;
    started = cycle;
    while ((findings == 0) && (cycle - started < FIND_LIMIT)) @(negedge clk);
    if (findings == 0) begin
      errors++;
      $error("%s: not found within %0d cycles", what, FIND_LIMIT);
    end else if (findings != 1 || last_group != group) begin
      errors++;
      $error("%s: %0d findings, last of group %0d, expected group %0d", what, findings, last_group,
             group);
    end else begin
      $display("%s: group %0d found after %0d cycles", what, group, cycle - started);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_clean();
    expect_clean(40000, "clean rings");
  endtask

  // A subscriber filed twice in one group, both entries current
  task automatic test_twice();
    bank[list_blocks[3][$]][1] = bank[list_blocks[3][0]][3];
    expect_found(3, "subscriber twice");
  endtask

  // The last block of a list links back to the list's first block and the
  // list's tail is never met
  task automatic test_loop();
    int first;
    int last;
    first = rows[5][1].lists[5].head_block;
    last = list_blocks[5][1];
    rows[5][1].lists[5].tail_block = BLOCK_W'(BLOCKS - 1);
    link[last] = BLOCK_W'(first);
    expect_found(5, "ring loop");
  endtask

  // A block owned by another ring, in another group
  task automatic test_owner();
    owner[list_blocks[2][1]] = {GROUP_W'(6), 1'b0};
    expect_found(2, "block of another ring");
  endtask

  // A ring whose count is one more than its entries
  task automatic test_count();
    rows[4][0].count++;
    expect_found(4, "wrong count");
  endtask

  // A subscriber that the location table places in another group
  task automatic test_place();
    int sub;
    sub = int'(bank[list_blocks[1][0]][2].sub);
    loc_group[sub] = GROUP_W'(7);
    expect_found(1, "subscriber of another group");
  endtask

  // A location written late: it is wrong when the walk first reads it and
  // right before the confirming walk, so nothing is reported
  task automatic test_late();
    int sub;
    sub = int'(bank[list_blocks[7][0]][3].sub);
    loc_place[sub] = LOC_DEFERRED;
    wait (u_dut.suspect_q);
    loc_place[sub] = LOC_STRUCT;
    expect_clean(40000, "late location write");
  endtask

  // A group that an operation holds most of the time is abandoned without a
  // finding, and the other groups are still walked. Once it is left alone
  // its fault is found.
  task automatic test_held();
    busy_group = 0;
    busy_percent = 50;
    bank[list_blocks[0][0]][0] = bank[list_blocks[0][$]][0];
    repeat (40000) @(negedge clk);
    if (findings != 0) begin
      errors++;
      $error("held group: %0d findings, last of group %0d", findings, last_group);
    end
    if (passes < 2) begin
      errors++;
      $error("held group: %0d passes", passes);
    end
    busy_group = -1;
    expect_found(0, "held group released");
  endtask

  // An operation that lands in the first walk of every visit of a group does
  // not keep its fault from being found
  task automatic test_retry();
    strike_group = 0;
    bank[list_blocks[0][0]][0] = bank[list_blocks[0][$]][0];
    expect_found(0, "group struck once per visit");
  endtask

  // Heap groups and a group under rebuild are not walked
  task automatic test_skip();
    rows[2][0].count++;
    rows[3][1].count++;
    heap_mode[2]  = 1'b1;
    rebuild_busy  = 1'b1;
    rebuild_group = GROUP_W'(3);
    expect_clean(40000, "skipped groups");
  endtask

  initial begin
    string test;
    int seed;
    // Reset rises after time zero and falls 50 ps later, as in the other
    // unit benches.
    force u_rst_sync.sync_q = '1;
    #0.05 rst_n = 1'b1;
    release u_rst_sync.sync_q;
    #0.05;
    if (!$value$plusargs("test=%s", test)) test = "clean";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors        = 0;
    findings      = 0;
    last_group    = -1;
    passes        = 0;
    cycle         = 0;
    grant_percent = 40;
    busy_group    = -1;
    busy_percent  = 0;
    strike_group  = -1;
    struck        = 1'b0;
    heap_mode     = '0;
    rebuild_busy  = 1'b0;
    rebuild_group = '0;
    enable        = 1'b0;
    build();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    enable = 1'b1;
    case (test)
      "clean": test_clean();
      "twice": test_twice();
      "loop":  test_loop();
      "owner": test_owner();
      "count": test_count();
      "place": test_place();
      "late":  test_late();
      "held":  test_held();
      "skip":  test_skip();
      "retry": test_retry();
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
