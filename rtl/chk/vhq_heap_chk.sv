// =============================================================================
// vhq_heap_chk.sv
// Assertions for the heap engine
// =============================================================================

module vhq_heap_chk
  import vhq_pkg::*;
  import vhq_heap_pkg::*;
#(
    parameter int unsigned NUM_SUBS    = 2048,
    parameter int unsigned HEAP_LEVELS = 5
) (
    input logic                                                               clk,
    input logic                                                               rst_n,
    input logic                                                               init_done_q,
    // streams
    input logic                                                               csel_heap_head_valid,
    input logic                                                               csel_heap_head_ready,
    input logic                                                               heap_port_head_valid,
    input logic                                                               heap_port_head_ready,
    input group_head_t                                                        heap_port_head,
    input logic                                                               heap_reconf_clearing,
    // engine state
    input logic                                                               sweep_start,
    input logic                                                               sweep_busy_q,
    input logic                                                               opq_issue,
    input heap_op_t                                                           opq_head,
    input logic                                                               ops_queued,
    input logic                                                               delete_open,
    input logic                                                               head_valid_q,
    input heap_pos_t                                                          head_pos_q,
    input heap_node_t                                                         head_node_q,
    input logic        [                            COUNT_W-1:0]              children_q,
    input logic                                                               map_ram_wr_en,
    input logic        [$clog2(NUM_SUBS > 1 ? NUM_SUBS : 2)-1:0]              map_ram_wr_sub,
    input heap_map_t                                                          map_ram_wr_data,
    // tree
    input logic                                                               tree_busy,
    input logic                                                               fresh_count_full,
    input logic                                                               choice_commit,
    input logic                                                               choice_fresh,
    input logic                                                               fresh_not_head,
    input logic                                                               fresh_kept_counted,
    input logic                                                               ahead_idle_issue,
    input logic                                                               firm_in_flight,
    input logic        [                        HEAP_LEVELS-1:1]              level_wr_en,
    input logic        [                        HEAP_LEVELS-1:1][INDEX_W-1:0] level_wr_row,
    input heap_row_t   [                        HEAP_LEVELS-1:1]              level_wr_data,
    input heap_entry_t                                                        root_q,
    input heap_mins_t                                                         root_mins,
    input logic                                                               heap_integ_quarantine
);

  localparam int unsigned ENTRIES = heap_entries(HEAP_LEVELS);
  localparam int unsigned DEEPEST = HEAP_LEVELS - 1;
  localparam int unsigned INNER = heap_entries(HEAP_LEVELS - 1);

  // ---------------------------------------------------------------------------
  // Stream handshakes
  // ---------------------------------------------------------------------------

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    heap_port_head_valid && !heap_port_head_ready
    |=> heap_port_head_valid && $stable(
      heap_port_head
  ));

  a_no_output_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_q |-> !heap_port_head_valid);

  a_no_input_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n)
    heap_reconf_clearing |-> !(csel_heap_head_valid && csel_heap_head_ready));

  a_output_head_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    heap_port_head_valid && !heap_port_head.head.valid |-> (heap_port_head.head == '0));

  // ---------------------------------------------------------------------------
  // Shadow of the tree, from its level writes
  // ---------------------------------------------------------------------------

  function automatic int unsigned level_base(input int unsigned level);
    return heap_entries(level);
  endfunction

  function automatic int unsigned linear(input heap_pos_t pos);
    return level_base(pos.level) + pos.index;
  endfunction

  heap_entry_t tree_shadow[ENTRIES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        tree_shadow[entry] <= '0;
      end
    end else if (sweep_start) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        tree_shadow[entry] <= '0;
      end
    end else begin
      for (int level = 1; level < HEAP_LEVELS; level++) begin
        if (level_wr_en[level]) begin
          for (int lane = 0; lane < ROW_ENTRIES; lane++) begin
            tree_shadow[level_base(level)+level_wr_row[level]*ROW_ENTRIES+lane] <=
                level_wr_data[level][lane];
          end
        end
      end
    end
  end

  // Keys of a node's minima. Ties may be won by either entry, so the
  // positions behind equal keys are not compared.
  typedef struct packed {
    heap_order_t eligible;
    heap_order_t waiting;
    heap_key_t   waiting_later;
    heap_order_t first;
    heap_order_t bound;
  } mins_key_t;

  function automatic mins_key_t mins_key(input heap_keys_t mins);
    mins_key_t result;
    result.eligible      = min_order(mins.eligible);
    result.waiting       = min_order(mins.waiting);
    result.waiting_later = mins.waiting_later;
    result.first         = min_order(mins.first);
    result.bound         = min_order(mins.bound);
    return result;
  endfunction

  function automatic heap_keys_t entry_keys(input slot_state_e state, input heap_code_t code,
                                            input heap_node_t node);
    return keys_own(state, code, node.tier, node.start, node.finish);
  endfunction

  function automatic heap_entry_t entry_at(input heap_code_t code);
    heap_pos_t pos;
    pos = code_pos(code);
    return (pos.level == '0) ? root_q : tree_shadow[linear(pos)];
  endfunction

  // Heap order at every level: the keys of each node's minima are exactly
  // those of its own entry and its children, so none is above a child's, and
  // each minimum names an entry whose own key it is.
  function automatic logic order_holds();
    for (int level = 0; level < DEEPEST; level++) begin
      for (int index = 0; index < (1 << (2 * level)); index++) begin
        heap_entry_t node;
        heap_row_t   children;
        heap_pos_t   pos;
        heap_keys_t  expect_mins;
        node = (level == 0) ? root_q : tree_shadow[level_base(level)+index];
        for (int lane = 0; lane < ROW_ENTRIES; lane++) begin
          children[lane] = tree_shadow[level_base(level+1)+index*ROW_ENTRIES+lane];
          if (order_less(
                  min_order(children[lane].mins.eligible), min_order(node.mins.eligible)
              ) || order_less(
                  min_order(children[lane].mins.waiting), min_order(node.mins.waiting)
              ) || order_less(
                  min_order(children[lane].mins.bound), min_order(node.mins.bound)
              )) begin
            return 1'b0;
          end
        end
        pos.level = LEVEL_W'(level);
        pos.index = INDEX_W'(index);
        expect_mins =
            keys_merge(entry_keys(node.state, pos_code(pos), node.node), row_keys(children));
        if (mins_key(expect_mins) != mins_key(node.mins)) begin
          return 1'b0;
        end
      end
    end
    for (int index = 0; index < (1 << (2 * DEEPEST)); index++) begin
      heap_entry_t leaf;
      heap_pos_t   pos;
      leaf = tree_shadow[level_base(DEEPEST)+index];
      pos.level = LEVEL_W'(DEEPEST);
      pos.index = INDEX_W'(index);
      if (mins_key(leaf.mins) != mins_key(entry_keys(leaf.state, pos_code(pos), leaf.node))) begin
        return 1'b0;
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      heap_entry_t node;
      heap_keys_t  mins;
      node = (entry == 0) ? root_q : tree_shadow[entry];
      mins = node.mins;
      if (((mins.eligible.code != '0) && (min_order(
              mins.eligible
          ) != min_order(
              entry_keys(
                  entry_at(
                      mins.eligible.code
                  ).state,
                  mins.eligible.code,
                  entry_at(
                      mins.eligible.code
                  ).node).eligible
          ))) || ((mins.waiting.code != '0) && (min_order(
              mins.waiting
          ) != min_order(
              entry_keys(
                  entry_at(
                      mins.waiting.code
                  ).state,
                  mins.waiting.code,
                  entry_at(
                      mins.waiting.code
                  ).node).waiting
          ))) || ((mins.first.code != '0) && (min_order(
              mins.first
          ) != min_order(
              entry_keys(
                  entry_at(
                      mins.first.code
                  ).state,
                  mins.first.code,
                  entry_at(
                      mins.first.code
                  ).node).first
          ))) || ((mins.bound.code != '0) && (min_order(
              mins.bound
          ) != min_order(
              entry_keys(
                  entry_at(
                      mins.bound.code
                  ).state,
                  mins.bound.code,
                  entry_at(
                      mins.bound.code
                  ).node).bound
          )))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The nodes the root gives are those of the entries its minima name.
  function automatic logic roots_hold();
    if (root_mins.eligible.valid && (entry_at(
            root_q.mins.eligible.code
        ).node != root_mins.eligible.node)) begin
      return 1'b0;
    end
    if (root_mins.first.valid && (entry_at(
            root_q.mins.first.code
        ).node != root_mins.first.node)) begin
      return 1'b0;
    end
    if (root_mins.bound.valid && (entry_at(
            root_q.mins.bound.code
        ).node != root_mins.bound.node)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // The order is checked once the tree has settled after a change.
  logic tree_changed_q;
  logic order_check_q;
  logic order_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_changed_q <= 1'b0;
      order_check_q  <= 1'b0;
      order_ok_q     <= 1'b1;
    end else begin
      order_check_q <= 1'b0;
      if (tree_busy || sweep_busy_q) begin
        tree_changed_q <= 1'b1;
      end else if (tree_changed_q) begin
        tree_changed_q <= 1'b0;
        order_check_q  <= 1'b1;
        order_ok_q     <= order_holds();
      end
    end
  end

  // The eligible node may arrive one cycle after the tree settles.
  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= !tree_busy && !sweep_busy_q && !sweep_start;
    end
  end

  // An uncorrectable read lets the engine go on with the data it read, so the
  // tree order is checked only while the engine is not quarantined.
  a_root_nodes :
  assert property (@(posedge clk) disable iff (!rst_n || heap_integ_quarantine)
    settled_q && !tree_busy && !sweep_busy_q |-> roots_hold());

  a_heap_order :
  assert property (@(posedge clk) disable iff (!rst_n || heap_integ_quarantine)
    order_check_q |-> order_ok_q);

  // ---------------------------------------------------------------------------
  // Membership, from the passes the engine issues
  // ---------------------------------------------------------------------------

  slot_state_e slot_state [ ENTRIES];
  int unsigned slot_child [ ENTRIES];
  int unsigned child_slots[NUM_SUBS];
  int unsigned slots_used;
  int unsigned head_slots;
  heap_map_t   map_shadow [NUM_SUBS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || sweep_start) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        slot_state[entry] <= SLOT_EMPTY;
        slot_child[entry] <= 0;
      end
      for (int sub = 0; sub < NUM_SUBS; sub++) begin
        child_slots[sub] <= 0;
      end
      slots_used <= 0;
      head_slots <= 0;
    end else if (opq_issue && !opq_head.ahead) begin
      int unsigned entry;
      int unsigned old_child;
      int unsigned new_child;
      entry     = linear(opq_head.pos);
      old_child = slot_child[entry];
      new_child = opq_head.write_node ? int'(opq_head.node.child) : old_child;
      slot_state[entry] <= opq_head.state;
      slot_child[entry] <= new_child;
      if (slot_state[entry] != SLOT_EMPTY) begin
        child_slots[old_child] <= child_slots[old_child] - 1;
      end
      if (opq_head.state != SLOT_EMPTY) begin
        child_slots[new_child] <= child_slots[new_child] + 1 -
            ((slot_state[entry] != SLOT_EMPTY) && (old_child == new_child));
      end
      slots_used <= slots_used + (opq_head.state != SLOT_EMPTY) - (slot_state[entry] != SLOT_EMPTY);
      head_slots <= head_slots + (opq_head.state == SLOT_HEAD) - (slot_state[entry] == SLOT_HEAD);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sub = 0; sub < NUM_SUBS; sub++) begin
        map_shadow[sub] <= '0;
      end
    end else if (map_ram_wr_en) begin
      map_shadow[map_ram_wr_sub] <= map_ram_wr_data;
    end
  end

  // Each child at most once across both heaps and the head
  logic once_ok;
  always_comb begin
    once_ok = 1'b1;
    if (opq_issue && !opq_head.ahead && (opq_head.state != SLOT_EMPTY) && opq_head.write_node) begin
      once_ok = (child_slots[opq_head.node.child] == 0) ||
          ((slot_state[linear(opq_head.pos)] != SLOT_EMPTY) &&
           (slot_child[linear(opq_head.pos)] == int'(opq_head.node.child)));
    end
  end

  a_child_once :
  assert property (@(posedge clk) disable iff (!rst_n) once_ok);

  a_at_most_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_slots <= 1);

  // ---------------------------------------------------------------------------
  // Moves ahead and inserted children
  // ---------------------------------------------------------------------------

  a_ahead_state_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    opq_issue && opq_head.ahead |-> !opq_head.write_node && !opq_head.fresh);

  a_fresh_is_insert :
  assert property (@(posedge clk) disable iff (!rst_n)
    opq_issue && opq_head.fresh |->
        opq_head.write_node && (opq_head.state inside {SLOT_ELIGIBLE, SLOT_WAITING}));

  a_fresh_count_room :
  assert property (@(posedge clk) disable iff (!rst_n) !fresh_count_full);

  a_fresh_pick_held :
  assert property (@(posedge clk) disable iff (!rst_n) choice_commit && choice_fresh |-> fresh_not_head);

  // Every kept child whose pass has not landed is counted in flight.
  a_fresh_kept :
  assert property (@(posedge clk) disable iff (!rst_n) fresh_kept_counted);

  // A move pushed outside a choice's commit finds no other pass queued and
  // no pass of a choice in the tree.
  a_ahead_idle_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_idle_issue |-> !firm_in_flight);

  // Once every queued pass has issued, the group state, the count and the map
  // agree with the tree. One entry and one map row are checked per cycle.
  logic        settled_view;
  int unsigned scan_entry_q;
  int unsigned scan_sub_q;
  logic        entry_ok;
  logic        sub_ok;
  logic        head_ok;

  assign settled_view = !ops_queued && !delete_open && !sweep_busy_q && !sweep_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_entry_q <= 0;
      scan_sub_q   <= 0;
    end else begin
      scan_entry_q <= (scan_entry_q + 1 == ENTRIES) ? 0 : scan_entry_q + 1;
      scan_sub_q   <= (scan_sub_q + 1 == NUM_SUBS) ? 0 : scan_sub_q + 1;
    end
  end

  always_comb begin
    heap_map_t   row;
    int unsigned child;
    child = slot_child[scan_entry_q];
    row = map_shadow[child];
    entry_ok = (slot_state[scan_entry_q] == SLOT_EMPTY) ||
        (row.present && (linear(row.pos) == scan_entry_q));
    row = map_shadow[scan_sub_q];
    sub_ok = !row.present ||
        ((linear(row.pos) < ENTRIES) && (slot_state[linear(row.pos)] != SLOT_EMPTY) &&
         (slot_child[linear(row.pos)] == scan_sub_q));
    head_ok = (head_valid_q == (head_slots == 1)) &&
        (!head_valid_q || ((slot_state[linear(head_pos_q)] == SLOT_HEAD) &&
                           (slot_child[linear(head_pos_q)] == int'(head_node_q.child))));
  end

  a_map_entry :
  assert property (@(posedge clk) disable iff (!rst_n) settled_view |-> entry_ok);

  a_map_row :
  assert property (@(posedge clk) disable iff (!rst_n) settled_view |-> sub_ok);

  a_head_in_tree :
  assert property (@(posedge clk) disable iff (!rst_n) settled_view |-> head_ok);

  a_children_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled_view |-> (32'(children_q) == slots_used));

endmodule
