// =============================================================================
// vhq_integ_audit.sv
// Ring walk and heap map audit of the group structures
// =============================================================================

module vhq_integ_audit
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
  import vhq_heap_pkg::*;
#(
    parameter  int unsigned NUM_SUBS  = 2048,
    parameter  int unsigned NUM_HEAPS = 8,
    localparam int unsigned BLOCKS    = NUM_SUBS + BLOCK_SPARE,
    localparam int unsigned CODES     = 1 << CODE_W
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // next walk block of each DWRR operation
    input  logic                                                    dwrr_audit_walk_valid,
    input  logic                       [  GROUP_W-1:0]              dwrr_audit_walk_group,
    input  logic                       [  BLOCK_W-1:0]              dwrr_audit_walk_block,
    input  logic                       [   BLOCKS-1:0]              dwrr_audit_block_used,
    // owner check of that block, a cycle later
    input  logic                                                    dwrr_audit_foreign = 1'b0,
    // map RAM of each heap engine
    input  logic                       [NUM_HEAPS-1:0]              heap_audit_map_scan,
    input  heap_map_t                  [NUM_HEAPS-1:0]              heap_audit_map_data,
    input  logic                       [NUM_HEAPS-1:0]              heap_audit_map_write,
    input  logic                       [NUM_HEAPS-1:0][  SUB_W-1:0] heap_audit_map_sub,
    input  heap_map_t                  [NUM_HEAPS-1:0]              heap_audit_map_wr_data,
    input  logic                       [NUM_HEAPS-1:0]              heap_audit_clearing,
    input  logic                       [NUM_HEAPS-1:0][GROUP_W-1:0] heap_audit_group,
    input  vhq_ram_pkg::scrub_report_t [NUM_HEAPS-1:0]              heap_audit_map_scrub,
    // confirmed faults of the background ring walk
    input  logic                                                    walk_audit_fault_valid = 1'b0,
    input  logic                       [  GROUP_W-1:0]              walk_audit_fault_group = '0,
    // findings, one a cycle
    output logic                                                    audit_loc_valid,
    output logic                       [  GROUP_W-1:0]              audit_loc_group
);

  localparam int unsigned SOURCES = NUM_HEAPS + 2;

  // ---------------------------------------------------------------------------
  // Ring walk
  // ---------------------------------------------------------------------------
  // Every DWRR operation leaves its group the block that the next walk of the
  // group reads. While the group's ring holds entries, that block must be in
  // use. The check runs a cycle later, so a block handed out in the
  // operation's own write-back already counts as used. A block that the walk
  // has just moved to must also belong to the group's walk ring, which the
  // engine reads from its owner RAM in that cycle.

  logic               walk_valid_q;
  logic [GROUP_W-1:0] walk_group_q;
  logic [BLOCK_W-1:0] walk_block_q;
  logic               walk_fault;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
    end else begin
      walk_valid_q <= dwrr_audit_walk_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dwrr_audit_walk_valid) begin
      walk_group_q <= dwrr_audit_walk_group;
      walk_block_q <= dwrr_audit_walk_block;
    end
  end

  assign walk_fault = walk_valid_q &&
      ((32'(walk_block_q) >= BLOCKS) || !dwrr_audit_block_used[walk_block_q] ||
       dwrr_audit_foreign);

  // ---------------------------------------------------------------------------
  // Heap maps
  // ---------------------------------------------------------------------------
  // Each map row that the background scrub reads marks the position it
  // names. A second row naming a marked position is a broken map. A map
  // write that places a child clears the mark of its position, since the
  // child that held it before has left. A row written in its read cycle or
  // the cycle after is not used, because a release could land before its
  // mark. The marks start again at the end of every pass and while the
  // engine is cleared.

  logic [NUM_HEAPS-1:0] map_fault;

  for (genvar engine = 0; engine < NUM_HEAPS; engine++) begin : g_map
    logic                              scan_valid_q;
    logic                              scan_valid_q2;
    logic                              scan_present_q2;
    heap_pos_t                         scan_pos_q2;
    logic       [      1:0]            write_valid_q;
    logic       [      1:0][SUB_W-1:0] write_sub_q;
    logic       [CODES-1:0]            mark_q;
    heap_code_t                        scan_code;
    heap_code_t                        place_code;
    logic                              scan_raced;
    logic                              scan_use;
    logic                              place;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scan_valid_q  <= 1'b0;
        scan_valid_q2 <= 1'b0;
        write_valid_q <= '0;
      end else begin
        scan_valid_q  <= heap_audit_map_scan[engine];
        scan_valid_q2 <= scan_valid_q;
        write_valid_q <= {write_valid_q[0], heap_audit_map_write[engine]};
      end
    end

    always_ff @(posedge clk) begin
      if (scan_valid_q) begin
        scan_present_q2 <= heap_audit_map_data[engine].present;
        scan_pos_q2     <= heap_audit_map_data[engine].pos;
      end
      write_sub_q <= {write_sub_q[0], heap_audit_map_sub[engine]};
    end

    // the scrub report of the row comes with the data registered above
    assign scan_raced = (write_valid_q[0] &&
                         (write_sub_q[0] == SUB_W'(heap_audit_map_scrub[engine].row))) ||
        (write_valid_q[1] && (write_sub_q[1] == SUB_W'(heap_audit_map_scrub[engine].row)));
    assign scan_use = scan_valid_q2 && scan_present_q2 && !scan_raced &&
        !heap_audit_map_scrub[engine].uncorrectable && !heap_audit_clearing[engine];
    assign scan_code = pos_code(scan_pos_q2);

    assign place = heap_audit_map_write[engine] && heap_audit_map_wr_data[engine].present;
    assign place_code = pos_code(heap_audit_map_wr_data[engine].pos);

    assign map_fault[engine] = scan_use && mark_q[scan_code];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_q <= '0;
      end else if (heap_audit_clearing[engine] ||
                   (scan_valid_q2 && heap_audit_map_scrub[engine].pass_done)) begin
        mark_q <= '0;
      end else begin
        if (scan_use) begin
          mark_q[scan_code] <= 1'b1;
        end
        if (place) begin
          mark_q[place_code] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Findings
  // ---------------------------------------------------------------------------
  // The lowest source wins a cycle. A fault that loses is found again on
  // the group's next walk, the engine's next pass or the next ring walk.

  logic [SOURCES-1:0]              fault;
  logic [SOURCES-1:0][GROUP_W-1:0] fault_group;
  logic                            pick_valid;
  logic [GROUP_W-1:0]              pick_group;

  assign fault[0]       = walk_fault;
  assign fault_group[0] = walk_group_q;
  for (genvar engine = 0; engine < NUM_HEAPS; engine++) begin : g_source
    assign fault[engine+1]       = map_fault[engine];
    assign fault_group[engine+1] = heap_audit_group[engine];
  end
  assign fault[SOURCES-1]       = walk_audit_fault_valid;
  assign fault_group[SOURCES-1] = walk_audit_fault_group;

  always_comb begin
    pick_valid = 1'b0;
    pick_group = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (fault[source]) begin
        pick_valid = 1'b1;
        pick_group = fault_group[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      audit_loc_valid <= 1'b0;
      audit_loc_group <= '0;
    end else begin
      audit_loc_valid <= pick_valid;
      if (pick_valid) begin
        audit_loc_group <= pick_group;
      end
    end
  end

endmodule
