// =============================================================================
// vhq_heap_tree_formal.sv
// Formal harness of the tiny heap tree for heap order
// =============================================================================

module vhq_heap_tree_formal
  import vhq_pkg::*;
  import vhq_heap_pkg::*;
#(
    parameter int unsigned LEVELS = 3
) (
    input logic     clk,
    input logic     op_valid,
    input heap_op_t op
);

  localparam int unsigned ENTRIES = heap_entries(LEVELS);
  localparam int unsigned DEEPEST = LEVELS - 1;

  // ---------------------------------------------------------------------------
  // Reset and passes
  // ---------------------------------------------------------------------------

  logic       rst_n;
  logic [1:0] reset_count_q = '0;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) begin
      reset_count_q <= reset_count_q + 1'b1;
    end
  end

  assign rst_n = reset_count_q == 2'd3;

  logic                                  tree_init_done;
  logic                                  tree_busy;
  logic                                  old_valid;
  slot_state_e                           old_state;
  heap_node_t                            old_node;
  heap_mins_t                            root_mins;
  logic        [LEVELS-1:0]              level_corrected;
  logic        [LEVELS-1:0]              level_lost;
  logic        [LEVELS-1:0][INDEX_W-1:0] level_row;

  vhq_heap_tree #(
      .LEVELS(LEVELS)
  ) u_tree (
      .clk            (clk),
      .rst_n          (rst_n),
      .tree_init_done (tree_init_done),
      .op_valid       (op_valid),
      .op             (op),
      .op_report      (1'b0),
      .tree_busy      (tree_busy),
      .old_valid      (old_valid),
      .old_state      (old_state),
      .old_node       (old_node),
      .clear_start    (1'b0),
      .root_mins      (root_mins),
      .level_corrected(level_corrected),
      .level_lost     (level_lost),
      .level_row      (level_row)
  );

  // Passes start after the RAMs are cleared and name a position of the tree.
  // Stamps take eight values, which covers every order of up to 21 entries
  // with ties, and keeps the wrap-safe order a total order. The fields that
  // no compare reads are held at zero to keep the problem small.
  always_comb begin
    if (!rst_n || !tree_init_done) begin
      assume (!op_valid);
    end
    if (op_valid) begin
      assume (32'(op.pos.level) < LEVELS);
      assume (32'(op.pos.index) < (1 << (2 * op.pos.level)));
      assume (op.node.start < 8);
      assume (op.node.finish < 8);
      assume (op.node.child < 4);
      assume (op.node.cls == '0);
      assume (op.node.length == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Heap order at every level, once no pass is in flight
  // ---------------------------------------------------------------------------
  // The rows are read from the level RAMs. A node's minima must never order
  // after a child's, and an eligible or waiting entry must be covered by its
  // own minima.

  heap_entry_t [ENTRIES-1:0] tree;

  always_comb begin
    tree[0] = u_tree.root_q;
    for (int index = 0; index < 4; index++) begin
      tree[1+index] = u_tree.g_level[1].u_ram.row_q[0][index*ENTRY_W+:ENTRY_W];
    end
    for (int row = 0; row < 4; row++) begin
      for (int index = 0; index < 4; index++) begin
        tree[5+4*row+index] = u_tree.g_level[2].u_ram.row_q[row][index*ENTRY_W+:ENTRY_W];
      end
    end
  end

  function automatic heap_order_t finish_order(input heap_sum_t sum);
    return '{valid: sum.valid, tier: sum.node.tier, stamp: sum.node.finish};
  endfunction

  function automatic heap_order_t start_order(input heap_sum_t sum);
    return '{valid: sum.valid, tier: sum.node.tier, stamp: sum.node.start};
  endfunction

  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      heap_sum_t own;
      own.valid = 1'b1;
      own.pos   = '0;
      own.node  = tree[entry].node;
      if ((tree[entry].state == SLOT_ELIGIBLE) && order_less(
              finish_order(own), finish_order(tree[entry].mins.eligible)
          )) begin
        order_ok = 1'b0;
      end
      if ((tree[entry].state == SLOT_WAITING) && (order_less(
              start_order(own), start_order(tree[entry].mins.waiting)
          ) || order_less(
              finish_order(own), finish_order(tree[entry].mins.bound)
          ))) begin
        order_ok = 1'b0;
      end
    end
    for (int parent = 0; parent < 5; parent++) begin
      for (int lane = 0; lane < ROW_ENTRIES; lane++) begin
        heap_mins_t above;
        heap_mins_t below;
        above = tree[parent].mins;
        below = tree[4*parent+1+lane].mins;
        if (order_less(
                finish_order(below.eligible), finish_order(above.eligible)
            ) || order_less(
                start_order(below.waiting), start_order(above.waiting)
            ) || order_less(
                finish_order(below.bound), finish_order(above.bound)
            )) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && tree_init_done && !tree_busy) begin
      assert (order_ok);
    end
  end

endmodule
