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
  logic                                  op_ready;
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
      .op_ready       (op_ready),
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

  // Passes start after the RAMs are cleared, only when the tree takes them,
  // and name a position of the tree.
  // Stamps take eight values, which covers every order of up to 21 entries
  // with ties, and keeps the wrap-safe order a total order. The fields that
  // no compare reads are held at zero to keep the problem small.
  always_comb begin
    if (!rst_n || !tree_init_done || !op_ready) begin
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
  // own minima. The first waiting minimum covers every side whose waiting key
  // ties the node's, and the later key covers the waiting key of every other
  // side and the later key of every side.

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

  function automatic heap_keys_t entry_keys(input slot_state_e state, input heap_code_t code,
                                            input heap_node_t node);
    return keys_own(state, code, node.tier, node.start, node.finish);
  endfunction

  function automatic heap_entry_t entry_at(input heap_code_t code);
    heap_pos_t pos;
    pos = code_pos(code);
    return tree[heap_entries(32'(pos.level))+32'(pos.index)];
  endfunction

  function automatic logic keys_level(input heap_key_t a, input heap_key_t b);
    return !order_less(key_order(a), key_order(b)) && !order_less(key_order(b), key_order(a));
  endfunction

  function automatic logic side_covered(input heap_keys_t above, input heap_keys_t side);
    if (order_less(key_order(side.waiting_later), key_order(above.waiting_later))) begin
      return 1'b0;
    end
    if (keys_level(min_key(side.waiting), min_key(above.waiting))) begin
      return !order_less(min_order(side.first), min_order(above.first));
    end
    return !order_less(key_order(min_key(side.waiting)), key_order(above.waiting_later));
  endfunction

  logic order_ok;
  logic roots_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      heap_keys_t own;
      own = entry_keys(tree[entry].state, heap_code_t'(1), tree[entry].node);
      if (!side_covered(tree[entry].mins, own)) begin
        order_ok = 1'b0;
      end
      if (order_less(
              min_order(own.eligible), min_order(tree[entry].mins.eligible)
          ) || order_less(
              min_order(own.waiting), min_order(tree[entry].mins.waiting)
          ) || order_less(
              min_order(own.bound), min_order(tree[entry].mins.bound)
          )) begin
        order_ok = 1'b0;
      end
    end
    for (int parent = 0; parent < 5; parent++) begin
      for (int lane = 0; lane < ROW_ENTRIES; lane++) begin
        heap_keys_t above;
        heap_keys_t below;
        above = tree[parent].mins;
        below = tree[4*parent+1+lane].mins;
        if (!side_covered(above, below)) begin
          order_ok = 1'b0;
        end
        if (order_less(
                min_order(below.eligible), min_order(above.eligible)
            ) || order_less(
                min_order(below.waiting), min_order(above.waiting)
            ) || order_less(
                min_order(below.bound), min_order(above.bound)
            )) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  // The root gives the node of the entry that each of its minima names.
  always_comb begin
    roots_ok = 1'b1;
    if (root_mins.eligible.valid && (entry_at(
            tree[0].mins.eligible.code
        ).node != root_mins.eligible.node)) begin
      roots_ok = 1'b0;
    end
    if (root_mins.first.valid && (entry_at(
            tree[0].mins.first.code
        ).node != root_mins.first.node)) begin
      roots_ok = 1'b0;
    end
    if (root_mins.bound.valid && (entry_at(
            tree[0].mins.bound.code
        ).node != root_mins.bound.node)) begin
      roots_ok = 1'b0;
    end
  end

  // A node read issued in the cycle the tree settles returns in the next.
  logic settled_q = 1'b0;

  always_ff @(posedge clk) begin
    settled_q <= rst_n && tree_init_done && !tree_busy;
  end

  always_ff @(posedge clk) begin
    if (rst_n && tree_init_done && !tree_busy) begin
      assert (order_ok);
    end
    if (settled_q && !tree_busy) begin
      assert (roots_ok);
    end
  end

endmodule
