// =============================================================================
// vhq_heap_tree.sv
// Level-pipelined 4-ary tree of heap entries
// =============================================================================

module vhq_heap_tree
  import vhq_pkg::*;
  import vhq_heap_pkg::*;
#(
    parameter int unsigned LEVELS = 5
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    output logic                                                         tree_init_done,
    // passes, at most one a cycle
    input  logic                                                         op_valid,
    output logic                                                         op_ready,
    input  heap_op_t                                                     op,
    input  logic                                                         op_report,
    output logic                                                         tree_busy,
    output logic                                                         tree_busy_choice,
    // an inserted child's pass reaching the root
    output logic                                                         fresh_landed,
    output heap_pos_t                                                    fresh_landed_pos,
    output logic                                                         tree_roots_whole,
    // previous contents of a reported entry
    output logic                                                         old_valid,
    output slot_state_e                                                  old_state,
    output heap_node_t                                                   old_node,
    // clear sweep
    input  logic                                                         clear_start,
    // root minima
    output heap_mins_t                                                   root_mins,
    output heap_mins_t                                                   root_view,
    // waiting minima of the transfer lanes
    output heap_min_t                  [TRANSFER_LANES-1:0]              lane_waiting,
    output logic                       [TRANSFER_LANES-1:0]              lane_written,
    // RAM errors, one flag pair per level RAM
    output logic                       [        LEVELS-1:1]              level_corrected,
    output logic                       [        LEVELS-1:1]              level_lost,
    output logic                       [        LEVELS-1:1][INDEX_W-1:0] level_row,
    output vhq_ram_pkg::scrub_report_t [        LEVELS-1:1]              level_scrub
);

  localparam int unsigned DEEPEST = LEVELS - 1;
  localparam int unsigned STEPS = DEEPEST;
  localparam int unsigned CLEAR_W = (level_rows(DEEPEST) > 1) ? $clog2(level_rows(DEEPEST)) : 1;
  localparam logic [CLEAR_W-1:0] CLEAR_LAST = CLEAR_W'(level_rows(DEEPEST) - 1);
  localparam heap_code_t ROOT_CODE = heap_code_t'(1);

  // root minima that carry a node: eligible, first waiting and bound
  localparam int unsigned KINDS = 3;
  localparam int unsigned KIND_FIRST = 0;
  localparam int unsigned KIND_BOUND = 1;
  localparam int unsigned KIND_ELIGIBLE = 2;

  typedef struct packed {
    heap_op_t   op;
    logic       report;
    heap_keys_t below_node;
    heap_keys_t below_pair;
    heap_keys_t below_single;
  } pass_t;

  typedef struct packed {
    heap_op_t   op;
    logic       report;
    heap_keys_t below;
  } root_pass_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // pass steps, one per RAM level (step 0 is the deepest level)
  logic        [         STEPS-1:0]              step_write_valid;
  logic                                          root_valid_q;
  pass_t                                         root_pass_q;
  logic                                          merge_valid_q;
  root_pass_t                                    merge_pass_q;
  heap_keys_t                                    root_below;
  logic        [         STEPS-1:0]              step_read_valid;
  pass_t       [         STEPS-1:0]              step_read_pass;
  logic        [         STEPS-1:0]              step_out_valid;
  pass_t       [         STEPS-1:0]              step_out_pass;

  // level RAM ports, indexed by level
  logic        [        LEVELS-1:1]              pass_rd_en;
  logic        [        LEVELS-1:1][INDEX_W-1:0] pass_rd_row;
  logic        [        LEVELS-1:1]              level_rd_en;
  logic        [        LEVELS-1:1][INDEX_W-1:0] level_rd_row;
  heap_row_t   [        LEVELS-1:1]              level_rd_data;
  logic        [        LEVELS-1:1]              step_wr_en;
  logic        [        LEVELS-1:1]              step_wr_ahead;
  logic        [        LEVELS-1:1]              level_wr_firm;
  logic        [         STEPS-1:0]              step_read_firm;
  logic        [         STEPS-1:0]              step_write_firm;
  logic                                          root_soft;
  logic                                          merge_soft;
  logic        [        LEVELS-1:1][INDEX_W-1:0] step_wr_row;
  heap_row_t   [        LEVELS-1:1]              step_wr_data;
  logic        [        LEVELS-1:1]              level_wr_en;
  logic        [        LEVELS-1:1][INDEX_W-1:0] level_wr_row;
  heap_row_t   [        LEVELS-1:1]              level_wr_data;
  logic                                          writes_pending;
  logic        [   ROW_ENTRIES-1:0]              lane_pass;
  logic        [ LANE_SUBTREES-1:0]              subtree_pass;
  heap_min_t   [TRANSFER_LANES-1:0]              lane_copy_q;
  logic        [        LEVELS-1:1]              level_init_done;
  logic        [        LEVELS-1:0]              level_old_valid;
  slot_state_e [        LEVELS-1:0]              level_old_state;
  heap_node_t  [        LEVELS-1:0]              level_old_node;

  // root
  heap_entry_t                                   root_q;
  heap_entry_t                                   root_next;

  // nodes behind the root minima
  heap_min_t   [         KINDS-1:0]              root_key;
  heap_min_t   [         KINDS-1:0]              below_key;
  logic        [        LEVELS-1:1]              node_written;
  heap_code_t  [        LEVELS-1:1]              node_written_code;
  heap_code_t  [         KINDS-1:0]              root_code;
  heap_code_t  [         KINDS-1:0]              want_code;
  heap_code_t  [         KINDS-1:0]              held_code_q;
  logic        [         KINDS-1:0]              held_ok_q;
  heap_node_t  [         KINDS-1:0]              held_node_q;
  logic        [         KINDS-1:0]              fetch_valid_q;
  heap_code_t  [         KINDS-1:0]              fetch_code_q;
  heap_node_t  [         KINDS-1:0]              fetch_node;
  logic        [         KINDS-1:0]              fetch_need;
  logic        [         KINDS-1:0]              fetch_issue;
  logic        [        LEVELS-1:1]              fetch_rd_en;
  logic        [        LEVELS-1:1][INDEX_W-1:0] fetch_rd_row;
  logic        [         KINDS-1:0]              root_found;
  logic        [         KINDS-1:0]              root_arriving;
  heap_node_t  [         KINDS-1:0]              root_node;
  logic                                          roots_whole;
  heap_mins_t                                    root_whole_q;
  logic                                          view_ok_q;
  logic                                          firm_merge;

  // clear sweep
  logic                                          clear_busy_q;
  logic        [       CLEAR_W-1:0]              clear_row_q;

  // ---------------------------------------------------------------------------
  // Path helpers
  // ---------------------------------------------------------------------------

  // First step of a pass: the one that reads the children row of its entry,
  // or the entry's own row at the deepest level
  function automatic int unsigned entry_step(input logic [LEVEL_W-1:0] level);
    return (32'(level) + 1 >= DEEPEST) ? 0 : DEEPEST - 32'(level) - 1;
  endfunction

  // Index of the path node at a level at or above the entry
  function automatic logic [INDEX_W-1:0] path_index(input heap_pos_t pos, input int unsigned level);
    return pos.index >> (2 * (int'(pos.level) - int'(level)));
  endfunction

  // ---------------------------------------------------------------------------
  // Pass pipeline
  // ---------------------------------------------------------------------------
  // Step s handles level DEEPEST - s. A pass reads a level's row in the cycle
  // it writes the level below and writes the row in the next cycle, so it
  // climbs one level per cycle. The row address follows from the entry's
  // position alone. A pass one cycle behind reads each row in the cycle this
  // pass writes it and takes the written row by forwarding. A pass enters at
  // the step that reads its entry's children, so a shallow entry reaches the
  // root sooner. It waits while another pass arrives at that step, so passes
  // never share a step and never overtake, and every level sees them in one
  // order.

  logic [STEPS-1:0] op_inject;

  always_comb begin
    op_inject = '0;
    op_ready  = 1'b1;
    for (int step = 0; step < STEPS; step++) begin
      if (32'(entry_step(op.pos.level)) == step) begin
        op_inject[step] = op_valid;
        if ((step > 0) && step_out_valid[step-1]) begin
          op_ready = 1'b0;
        end
      end
    end
  end

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    localparam int unsigned LEVEL = DEEPEST - step;

    logic                      touch_self;
    logic                      touch_children;
    logic        [INDEX_W-1:0] node_index;
    logic        [ LANE_W-1:0] node_lane;
    heap_row_t                 row_in;
    heap_row_t                 row_out;
    heap_entry_t               entry;
    heap_keys_t                children_low;
    heap_keys_t                children_high;
    heap_pos_t                 node_pos;

    logic                      write_valid_q;
    pass_t                     write_pass_q;
    logic        [LEVEL_W-1:0] entry_level;
    logic        [INDEX_W-1:0] read_index;
    logic                      at_entry_q;
    logic                      touch_self_q;
    logic                      touch_children_q;
    logic        [INDEX_W-1:0] node_index_q;
    heap_sides_t               sides;

    if (step == 0) begin : g_first
      assign step_read_valid[step] = op_inject[step];
      always_comb begin
        step_read_pass[step]        = '0;
        step_read_pass[step].op     = op;
        step_read_pass[step].report = op_report;
      end
    end else begin : g_next
      assign step_read_valid[step] = step_out_valid[step-1] || op_inject[step];
      always_comb begin
        if (op_inject[step]) begin
          step_read_pass[step]        = '0;
          step_read_pass[step].op     = op;
          step_read_pass[step].report = op_report;
        end else begin
          step_read_pass[step] = step_out_pass[step-1];
        end
      end
    end

    // read cycle
    assign entry_level = step_read_pass[step].op.pos.level;
    assign pass_rd_en[LEVEL] = step_read_valid[step] && (32'(entry_level) + 1 >= LEVEL);
    assign pass_rd_row[LEVEL] = (32'(entry_level) + 1 == LEVEL) ?
        step_read_pass[step].op.pos.index : (path_index(
        step_read_pass[step].op.pos, LEVEL
    ) >> 2);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_valid_q <= 1'b0;
      end else begin
        write_valid_q <= step_read_valid[step];
      end
    end

    // The position is decoded while the row is read, so the write cycle
    // starts from registered selects.
    assign read_index = path_index(step_read_pass[step].op.pos, LEVEL);

    always_ff @(posedge clk) begin
      if (step_read_valid[step]) begin
        write_pass_q     <= step_read_pass[step];
        at_entry_q       <= 32'(entry_level) == LEVEL;
        touch_self_q     <= 32'(entry_level) >= LEVEL;
        touch_children_q <= 32'(entry_level) + 1 == LEVEL;
        node_index_q     <= read_index;
      end
    end

    // write cycle
    assign touch_self     = touch_self_q;
    assign touch_children = touch_children_q;
    assign node_index     = node_index_q;
    assign node_lane      = node_index[LANE_W-1:0];
    assign row_in         = level_rd_data[LEVEL];

    always_comb begin
      node_pos       = '0;
      node_pos.level = LEVEL_W'(LEVEL);
      node_pos.index = node_index;
    end

    // The entry's own keys and the three minima from below are merged in one
    // compare level.
    always_comb begin
      row_out = row_in;
      entry   = row_in[node_lane];
      if (at_entry_q) begin
        entry.state = op_state(
          write_pass_q.op.ahead,
          write_pass_q.op.state,
          write_pass_q.op.node.start,
          entry.state,
          entry.node.start
        );
        if (write_pass_q.op.write_node) begin
          entry.node = write_pass_q.op.node;
        end
      end
      sides = '0;
      sides[0] = keys_raw(
        entry.state, pos_code(node_pos), entry.node.tier, entry.node.start, entry.node.finish
      );
      sides[1] = write_pass_q.below_node;
      sides[2] = write_pass_q.below_pair;
      sides[3] = write_pass_q.below_single;
      entry.mins = keys_merge4(sides);
      row_out[node_lane] = entry;
    end

    // The siblings travel up as the pair beside the entry's own pair and the
    // entry's partner, one compare level after the read.
    assign children_low = keys_merge4({heap_keys_t'('0), heap_keys_t'('0), row_in[1].mins,
                                       row_in[0].mins});
    assign children_high = keys_merge4({heap_keys_t'('0), heap_keys_t'('0), row_in[3].mins,
                                        row_in[2].mins});

    assign step_wr_en[LEVEL] = write_valid_q && touch_self;
    assign step_wr_ahead[LEVEL] = write_pass_q.op.ahead || write_pass_q.op.fresh;
    assign step_read_firm[step] = step_read_valid[step] &&
        !(step_read_pass[step].op.ahead || step_read_pass[step].op.fresh);
    assign step_write_firm[step] = write_valid_q &&
        !(write_pass_q.op.ahead || write_pass_q.op.fresh);
    assign step_wr_row[LEVEL] = node_index >> 2;
    assign step_wr_data[LEVEL] = row_out;

    assign level_old_valid[LEVEL] = write_valid_q && write_pass_q.report && at_entry_q;
    assign level_old_state[LEVEL] = row_in[node_lane].state;
    assign level_old_node[LEVEL] = row_in[node_lane].node;

    assign step_out_valid[step] = write_valid_q;
    always_comb begin
      step_out_pass[step] = write_pass_q;
      if (touch_self) begin
        step_out_pass[step].below_node   = entry.mins;
        step_out_pass[step].below_pair   = node_lane[1] ? children_low : children_high;
        step_out_pass[step].below_single = row_in[node_lane^LANE_W'(1)].mins;
      end else if (touch_children) begin
        step_out_pass[step].below_node   = children_low;
        step_out_pass[step].below_pair   = children_high;
        step_out_pass[step].below_single = '0;
      end else begin
        step_out_pass[step].below_node   = '0;
        step_out_pass[step].below_pair   = '0;
        step_out_pass[step].below_single = '0;
      end
    end

    assign step_write_valid[step] = write_valid_q;

    // entry of the level-1 row, or of the level-2 row, that a pass writes
    if (LEVEL == 1) begin : g_lane
      always_comb begin
        lane_pass = '0;
        lane_pass[node_lane] = touch_self;
      end
    end
    if (LEVEL == 2) begin : g_subtree
      always_comb begin
        subtree_pass = '0;
        subtree_pass[node_index[2*LANE_W-1:0]] = touch_self;
      end
    end
    assign node_written[LEVEL] = write_valid_q && write_pass_q.op.write_node && at_entry_q;
    assign node_written_code[LEVEL] = pos_code(write_pass_q.op.pos);
  end

  // ---------------------------------------------------------------------------
  // Root
  // ---------------------------------------------------------------------------
  // The step from the level-1 row to the root register takes two cycles: the
  // minima from below are merged into one register, and the root's own merge
  // follows in the next cycle.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid_q  <= 1'b0;
      merge_valid_q <= 1'b0;
    end else begin
      root_valid_q  <= step_out_valid[STEPS-1];
      merge_valid_q <= root_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step_out_valid[STEPS-1]) begin
      root_pass_q <= step_out_pass[STEPS-1];
    end
  end

  assign root_below = keys_merge4({heap_keys_t'('0), root_pass_q.below_single,
                                   root_pass_q.below_pair, root_pass_q.below_node});

  always_ff @(posedge clk) begin
    if (root_valid_q) begin
      merge_pass_q.op     <= root_pass_q.op;
      merge_pass_q.report <= root_pass_q.report;
      merge_pass_q.below  <= root_below;
    end
  end

  always_comb begin
    root_next = root_q;
    if (merge_pass_q.op.pos.level == '0) begin
      root_next.state = op_state(
        merge_pass_q.op.ahead,
        merge_pass_q.op.state,
        merge_pass_q.op.node.start,
        root_q.state,
        root_q.node.start
      );
      if (merge_pass_q.op.write_node) begin
        root_next.node = merge_pass_q.op.node;
      end
    end
    root_next.mins = keys_merge4({
      heap_keys_t'('0),
      heap_keys_t'('0),
      merge_pass_q.below,
      keys_raw(
        root_next.state, ROOT_CODE, root_next.node.tier, root_next.node.start, root_next.node.finish
      )
    });
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_q <= '0;
    end else if (clear_start) begin
      root_q <= '0;
    end else if (merge_valid_q) begin
      root_q <= root_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Nodes behind the root minima
  // ---------------------------------------------------------------------------
  // The node behind each root minimum is read from its own entry and kept in
  // flops until a pass writes a node at its position. The read is issued as
  // soon as a pass merges the winners below the root, so the node is kept by
  // the cycle after the root is written and the choice reads no RAM.

  function automatic heap_min_t kind_min(input heap_min_t eligible, input heap_min_t first,
                                         input heap_min_t bound, input int unsigned kind);
    unique case (kind)
      KIND_FIRST: return first;
      KIND_BOUND: return bound;
      default:    return eligible;
    endcase
  endfunction

  // Root minimum with its node. The key's stamp stands in for the finish.
  function automatic heap_sum_t root_sum(input heap_min_t key, input heap_node_t node);
    heap_sum_t result;
    result = '0;
    if (key.code != '0) begin
      result.valid       = 1'b1;
      result.pos         = code_pos(key.code);
      result.node        = node;
      result.node.tier   = key.tier;
      result.node.finish = key.stamp;
    end
    return result;
  endfunction

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      root_key[kind]  = kind_min(root_q.mins.eligible, root_q.mins.first, root_q.mins.bound, kind);
      below_key[kind] = kind_min(root_below.eligible, root_below.first, root_below.bound, kind);
      root_code[kind] = root_key[kind].code;
    end
  end

  // A node read takes a level RAM's port whenever no pass reads that level,
  // for the newest minima known: those a pass merges from below, then those
  // of the root stage, then the root's own. A read made while passes are in
  // flight may be overtaken by a pass that writes a node at that position,
  // so every node write drops the kept node and any read in flight of that
  // position.
  assign writes_pending = |level_wr_en;

  // A choice may use the last whole roots while moves ahead climb, so the
  // nodes of a pass other than a move ahead are read first.
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      if (root_valid_q && !(root_pass_q.op.ahead && merge_valid_q && !merge_pass_q.op.ahead)) begin
        want_code[kind] = below_key[kind].code;
      end else if (merge_valid_q) begin
        want_code[kind] = kind_min(merge_pass_q.below.eligible, merge_pass_q.below.first,
                                   merge_pass_q.below.bound, kind).code;
      end else begin
        want_code[kind] = root_code[kind];
      end
    end
  end

  function automatic logic code_written(input heap_code_t code);
    for (int level = 1; level < LEVELS; level++) begin
      if (node_written[level] && (node_written_code[level] == code)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // returned nodes
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      heap_pos_t pos;
      pos = code_pos(fetch_code_q[kind]);
      fetch_node[kind] = '0;
      for (int level = 1; level < LEVELS; level++) begin
        if (32'(pos.level) == level) begin
          fetch_node[kind] = level_rd_data[level][pos.index[LANE_W-1:0]].node;
        end
      end
    end
  end

  // A code is found in the root itself or a kept node.
  function automatic logic code_found(input heap_code_t code);
    if ((code == '0) || (code == ROOT_CODE)) begin
      return 1'b1;
    end
    for (int kind = 0; kind < KINDS; kind++) begin
      if (held_ok_q[kind] && (held_code_q[kind] == code)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      root_found[kind] = code_found(root_code[kind]);
      root_node[kind]  = root_q.node;
      for (int other = KINDS - 1; other >= 0; other--) begin
        if (fetch_valid_q[other] && (fetch_code_q[other] == root_code[kind])) begin
          root_node[kind] = fetch_node[other];
        end
      end
      for (int other = KINDS - 1; other >= 0; other--) begin
        if (held_ok_q[other] && (held_code_q[other] == root_code[kind])) begin
          root_node[kind] = held_node_q[other];
        end
      end
      if (root_code[kind] == ROOT_CODE) begin
        root_node[kind] = root_q.node;
      end
    end
  end

  // One read per level RAM a cycle. Kinds that want the same row share it,
  // a kind that wants the row a pass reads takes it from that read, and a
  // kind that wants another row of a busy level waits a cycle. A read
  // whose node is still in flight is not issued again.
  always_comb begin
    fetch_rd_en  = '0;
    fetch_rd_row = '0;
    fetch_issue  = '0;
    for (int kind = 0; kind < KINDS; kind++) begin
      fetch_need[kind] = !clear_busy_q && !code_found(want_code[kind]) &&
          !(fetch_valid_q[kind] && (fetch_code_q[kind] == want_code[kind]));
    end
    for (int kind = 0; kind < KINDS; kind++) begin
      heap_pos_t pos;
      pos = code_pos(want_code[kind]);
      for (int level = 1; level < LEVELS; level++) begin
        if (fetch_need[kind] && (32'(pos.level) == level)) begin
          if (pass_rd_en[level]) begin
            if (pass_rd_row[level] == (pos.index >> 2)) begin
              fetch_issue[kind] = 1'b1;
            end
          end else if (!fetch_rd_en[level]) begin
            fetch_rd_en[level]  = 1'b1;
            fetch_rd_row[level] = pos.index >> 2;
            fetch_issue[kind]   = 1'b1;
          end else if (fetch_rd_row[level] == (pos.index >> 2)) begin
            fetch_issue[kind] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= '0;
      fetch_code_q  <= '0;
    end else begin
      fetch_valid_q <= fetch_issue;
      for (int kind = 0; kind < KINDS; kind++) begin
        if (fetch_issue[kind]) begin
          fetch_code_q[kind] <= want_code[kind];
        end
      end
    end
  end

  // A kind keeps the node it read, or the node of its root minimum once it
  // is found in another kind's flops. The copy is taken while passes are in
  // flight too, because the other kind may load a read of its own in the
  // same cycle and the root minimum would then be read again. A pass that
  // writes a node at a kept position drops it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_code_q <= '0;
      held_ok_q   <= '0;
      held_node_q <= '0;
    end else if (clear_start || clear_busy_q) begin
      held_ok_q <= '0;
    end else begin
      for (int kind = 0; kind < KINDS; kind++) begin
        if (fetch_valid_q[kind]) begin
          held_code_q[kind] <= fetch_code_q[kind];
          held_node_q[kind] <= fetch_node[kind];
          held_ok_q[kind]   <= !code_written(fetch_code_q[kind]);
        end else if (root_found[kind] &&
                     (root_code[kind] != '0) && (root_code[kind] != ROOT_CODE) &&
                     !(held_ok_q[kind] && (held_code_q[kind] == root_code[kind]))) begin
          held_code_q[kind] <= root_code[kind];
          held_node_q[kind] <= root_node[kind];
          held_ok_q[kind]   <= !code_written(root_code[kind]);
        end else if (code_written(held_code_q[kind])) begin
          held_ok_q[kind] <= 1'b0;
        end
      end
    end
  end

  // The order stage registers the nodes beside the keys, so a node that
  // returns now is in time.
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      root_arriving[kind] = 1'b0;
      for (int other = 0; other < KINDS; other++) begin
        if (fetch_valid_q[other] && (fetch_code_q[other] == root_code[kind]) && !code_written(
                root_code[kind]
            )) begin
          root_arriving[kind] = 1'b1;
        end
      end
    end
  end

  assign roots_whole = &(root_found | root_arriving);

  always_comb begin
    root_mins = '0;
    root_mins.eligible = root_sum(root_key[KIND_ELIGIBLE], root_node[KIND_ELIGIBLE]);
    root_mins.first = root_sum(root_key[KIND_FIRST], root_node[KIND_FIRST]);
    root_mins.bound = root_sum(root_key[KIND_BOUND], root_node[KIND_BOUND]);
    root_mins.waiting = min_key(root_q.mins.waiting);
    root_mins.waiting_later = root_q.mins.waiting_later;
  end

  // Last whole roots. A move ahead that reaches the root may leave a node to
  // read, and a choice then takes the roots as they were before it, which
  // no other pass has changed since.
  assign firm_merge = merge_valid_q && !merge_pass_q.op.ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_ok_q <= 1'b0;
    end else if (clear_start || clear_busy_q || firm_merge) begin
      view_ok_q <= 1'b0;
    end else if (roots_whole) begin
      view_ok_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (roots_whole) begin
      root_whole_q <= root_mins;
    end
  end

  assign root_view = roots_whole ? root_mins : root_whole_q;

  assign tree_roots_whole = roots_whole;
  assign fresh_landed = merge_valid_q && merge_pass_q.op.fresh;
  assign fresh_landed_pos = merge_pass_q.op.pos;

  assign level_old_valid[0] = merge_valid_q && merge_pass_q.report &&
      (merge_pass_q.op.pos.level == '0);
  assign level_old_state[0] = root_q.state;
  assign level_old_node[0] = root_q.node;

  // ---------------------------------------------------------------------------
  // Transfer lanes
  // ---------------------------------------------------------------------------
  // The waiting minimum of each level-2 entry, and the own waiting key of
  // each level-1 entry, are copied from every write of their row, with a flag
  // on the entry that the pass wrote, so the transfers need no read.

  function automatic heap_min_t own_waiting(input slot_state_e state, input tier_e tier,
                                            input logic [STAMP_W-1:0] start,
                                            input heap_code_t code);
    heap_min_t result;
    result = '0;
    if (state == SLOT_WAITING) begin
      result.code  = code;
      result.tier  = tier;
      result.stamp = start;
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_copy_q  <= '0;
      lane_written <= '0;
    end else if (clear_start || clear_busy_q) begin
      lane_copy_q  <= '0;
      lane_written <= '0;
    end else begin
      lane_written <= '0;
      if (step_wr_en[2]) begin
        for (int entry = 0; entry < ROW_ENTRIES; entry++) begin
          lane_copy_q[ROW_ENTRIES*step_wr_row[2][LANE_W-1:0]+entry] <=
              step_wr_data[2][entry].mins.waiting;
        end
        lane_written[LANE_SUBTREES-1:0] <= subtree_pass;
      end
      if (step_wr_en[1]) begin
        for (int entry = 0; entry < ROW_ENTRIES; entry++) begin
          heap_pos_t pos;
          pos = '0;
          pos.level = LEVEL_W'(1);
          pos.index = INDEX_W'(entry);
          lane_copy_q[LANE_LEVEL1+entry] <= own_waiting(
              step_wr_data[1][entry].state,
              step_wr_data[1][entry].node.tier,
              step_wr_data[1][entry].node.start,
              pos_code(
                  pos)
          );
        end
        lane_written[LANE_LEVEL1+:ROW_ENTRIES] <= lane_pass;
      end
      lane_written[LANE_ROOT] <= merge_valid_q && (merge_pass_q.op.pos.level == '0);
    end
  end

  // The root entry's own key is read from the root register.
  always_comb begin
    lane_waiting = lane_copy_q;
    lane_waiting[LANE_ROOT] =
        own_waiting(root_q.state, root_q.node.tier, root_q.node.start, ROOT_CODE);
  end

  // ---------------------------------------------------------------------------
  // Reported entry
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_valid <= 1'b0;
    end else begin
      old_valid <= |level_old_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int level = 0; level < LEVELS; level++) begin
      if (level_old_valid[level]) begin
        old_state <= level_old_state[level];
        old_node  <= level_old_node[level];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clear sweep
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_busy_q <= 1'b0;
      clear_row_q  <= '0;
    end else if (clear_start) begin
      clear_busy_q <= 1'b1;
      clear_row_q  <= '0;
    end else if (clear_busy_q) begin
      clear_busy_q <= (clear_row_q != CLEAR_LAST);
      clear_row_q  <= clear_row_q + 1'b1;
    end
  end

  assign tree_busy = (|step_read_valid) || (|step_write_valid) || root_valid_q || merge_valid_q ||
      writes_pending || clear_busy_q || !roots_whole;

  // A choice may be made while moves ahead and an inserted child's pass are
  // still in flight. A move ahead changes no candidate at the V the choice is
  // made with, and the engine holds the inserted child itself.
  assign root_soft = root_pass_q.op.ahead || root_pass_q.op.fresh;
  assign merge_soft = merge_pass_q.op.ahead || merge_pass_q.op.fresh;
  assign tree_busy_choice = (|step_read_firm) || (|step_write_firm) ||
      (root_valid_q && !root_soft) || (merge_valid_q && !merge_soft) || (|level_wr_firm) ||
      clear_busy_q || !(roots_whole || view_ok_q);

  // ---------------------------------------------------------------------------
  // Level RAMs
  // ---------------------------------------------------------------------------

  for (genvar level = 1; level < LEVELS; level++) begin : g_level
    localparam int unsigned ROWS = level_rows(level);
    localparam int unsigned ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    // a node read takes the port only while no pass is in flight
    assign level_rd_en[level]  = pass_rd_en[level] || fetch_rd_en[level];
    assign level_rd_row[level] = pass_rd_en[level] ? pass_rd_row[level] : fetch_rd_row[level];

    logic                    ram_wr_en;
    logic      [ ADDR_W-1:0] ram_wr_addr;
    logic      [  ROW_W-1:0] ram_wr_data;
    logic      [  ROW_W-1:0] ram_rd_data;
    logic      [ ADDR_W-1:0] ram_rd_addr_q;
    logic                    forward_step_q;
    logic                    forward_write_q;
    heap_row_t               forward_row_q;
    logic                    write_valid_q;
    logic                    write_ahead_q;
    logic      [INDEX_W-1:0] write_row_q;
    heap_row_t               write_row_data_q;

    // A step's row is written one cycle later from a register, which keeps
    // the check-bit encoder off the step's path.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_valid_q <= 1'b0;
        write_ahead_q <= 1'b0;
        write_row_q   <= '0;
      end else begin
        write_valid_q <= step_wr_en[level];
        if (step_wr_en[level]) begin
          write_ahead_q <= step_wr_ahead[level];
          write_row_q   <= step_wr_row[level];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (step_wr_en[level]) begin
        write_row_data_q <= step_wr_data[level];
      end
    end

    assign level_wr_en[level]   = write_valid_q;
    assign level_wr_firm[level] = write_valid_q && !write_ahead_q;
    assign level_wr_row[level]  = write_row_q;
    assign level_wr_data[level] = write_row_data_q;

    // A clear sweep writes empty rows over every level at once.
    always_comb begin
      if (clear_busy_q) begin
        ram_wr_en   = 32'(clear_row_q) < ROWS;
        ram_wr_addr = ADDR_W'(clear_row_q);
        ram_wr_data = '0;
      end else begin
        ram_wr_en   = level_wr_en[level];
        ram_wr_addr = ADDR_W'(level_wr_row[level]);
        ram_wr_data = level_wr_data[level];
      end
    end

    vhq_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(ROW_W),
        .SCRUB(1)
    ) u_ram (
        .clk             (clk),
        .rst_n           (rst_n),
        .rd_en           (level_rd_en[level]),
        .rd_addr         (ADDR_W'(level_rd_row[level])),
        .rd_data         (ram_rd_data),
        .rd_corrected    (level_corrected[level]),
        .rd_uncorrectable(level_lost[level]),
        .wr_en           (ram_wr_en),
        .wr_addr         (ram_wr_addr),
        .wr_data         (ram_wr_data),
        .init_done       (level_init_done[level]),
        .scrub_report    (level_scrub[level])
    );

    // A read does not see the step's row of the same cycle, nor the RAM write
    // of the same cycle, so both are forwarded, the step's row first as it is
    // the newer.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        forward_step_q  <= 1'b0;
        forward_write_q <= 1'b0;
      end else begin
        forward_step_q <= level_rd_en[level] && step_wr_en[level] &&
            (step_wr_row[level] == level_rd_row[level]);
        forward_write_q <= level_rd_en[level] && level_wr_en[level] &&
            (level_wr_row[level] == level_rd_row[level]);
      end
    end

    always_ff @(posedge clk) begin
      if (level_rd_en[level] && level_wr_en[level]) begin
        forward_row_q <= level_wr_data[level];
      end
    end

    always_comb begin
      if (forward_step_q) begin
        level_rd_data[level] = write_row_data_q;
      end else if (forward_write_q) begin
        level_rd_data[level] = forward_row_q;
      end else begin
        level_rd_data[level] = heap_row_t'(ram_rd_data);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_rd_addr_q <= '0;
      end else if (level_rd_en[level]) begin
        ram_rd_addr_q <= ADDR_W'(level_rd_row[level]);
      end
    end

    assign level_row[level] = INDEX_W'(ram_rd_addr_q);
  end

  assign tree_init_done = &level_init_done;

endmodule
