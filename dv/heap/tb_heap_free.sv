// =============================================================================
// tb_heap_free.sv
// Unit testbench of the free-position list
// =============================================================================

module tb_heap_free;
  import vhq_pkg::*;
  import vhq_heap_pkg::*;

  parameter int unsigned LEVELS = 5;

  localparam realtime HALF_PERIOD = 1.176ns;
  localparam int unsigned ENTRIES = heap_entries(LEVELS);
  localparam int unsigned ADDR_W = $clog2(ENTRIES);

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                   clk;
  logic                   rst_n;
  logic                   free_init_done;
  logic                   free_clear;
  logic                   free_alloc_valid;
  heap_pos_t              free_alloc_pos;
  logic                   free_alloc;
  logic                   free_release;
  heap_pos_t              free_release_pos;
  logic                   free_corrected;
  logic                   free_lost;
  logic      [ADDR_W-1:0] free_row;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  vhq_heap_free #(
      .LEVELS(LEVELS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_init_done  (free_init_done),
      .free_clear      (free_clear),
      .free_alloc_valid(free_alloc_valid),
      .free_alloc_pos  (free_alloc_pos),
      .free_alloc      (free_alloc),
      .free_release    (free_release),
      .free_release_pos(free_release_pos),
      .free_corrected  (free_corrected),
      .free_lost       (free_lost),
      .free_row        (free_row)
  );

  // ---------------------------------------------------------------------------
  // Model: the set of positions handed out
  // ---------------------------------------------------------------------------

  int        errors;
  longint    cycle;
  heap_pos_t held           [$];
  bit        allocated_last;
  int        wait_cycles;

  function automatic bit is_held(heap_pos_t pos);
    foreach (held[index]) begin
      if (held[index] == pos) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit in_tree(heap_pos_t pos);
    return (32'(pos.level) < LEVELS) && (32'(pos.index) < (1 << (2 * pos.level)));
  endfunction

  // Allocations at most every two cycles, releases in any cycle, as the
  // module's ports allow.
  task automatic step(int unsigned alloc_percent, int unsigned release_percent);
    bit want_alloc;
    bit want_release;
    int pick;
    @(negedge clk);
    want_alloc   = free_alloc_valid && !allocated_last && (($urandom % 100) < alloc_percent);
    want_release = (held.size() != 0) && (($urandom % 100) < release_percent);
    free_alloc   = want_alloc;
    free_release = want_release;
    if (want_release) begin
      pick = $urandom % held.size();
      free_release_pos = held[pick];
      held.delete(pick);
    end
    if (want_alloc) begin
      if (!in_tree(
              free_alloc_pos
          ) || is_held(
              free_alloc_pos
          ) || (want_release && (free_release_pos == free_alloc_pos))) begin
        $display("TEST FAILED: cycle %0d position %0d.%0d handed out twice", cycle,
                 free_alloc_pos.level, free_alloc_pos.index);
        errors++;
      end
      held.push_back(free_alloc_pos);
    end
    allocated_last = want_alloc;
    // a position is free within three cycles whenever fewer than all are held
    if (!free_alloc_valid && (held.size() + 1 < ENTRIES)) begin
      wait_cycles++;
      if (wait_cycles > 3) begin
        $display("TEST FAILED: cycle %0d no position with %0d of %0d held", cycle, held.size(),
                 ENTRIES);
        errors++;
      end
    end else begin
      wait_cycles = 0;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && (free_corrected || free_lost)) begin
      $display("TEST FAILED: RAM error without a flip");
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset
    #0.05 rst_n = 1'b1;
    #0.05;
    rst_n            = 1'b0;
    free_clear       = 1'b0;
    free_alloc       = 1'b0;
    free_release     = 1'b0;
    free_release_pos = '0;
    errors           = 0;
    cycle            = 0;
    allocated_last   = 1'b0;
    wait_cycles      = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (free_init_done);

    // random traffic, with phases that drain and refill the list
    for (int phase = 0; phase < 12; phase++) begin
      int unsigned alloc_percent;
      int unsigned release_percent;
      alloc_percent   = (phase % 3 == 0) ? 90 : ((phase % 3 == 1) ? 50 : 15);
      release_percent = (phase % 3 == 0) ? 20 : ((phase % 3 == 1) ? 50 : 90);
      repeat (2000) step(alloc_percent, release_percent);
    end

    // every position can still be handed out
    repeat (4 * ENTRIES) step(100, 0);
    if (held.size() != ENTRIES) begin
      $display("TEST FAILED: %0d of %0d positions reachable", held.size(), ENTRIES);
      errors++;
    end

    @(negedge clk);
    free_alloc   = 1'b0;
    free_release = 1'b0;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
