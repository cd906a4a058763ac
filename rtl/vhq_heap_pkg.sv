// =============================================================================
// vhq_heap_pkg.sv
// Heap engine entries, summaries and key order
// =============================================================================

package vhq_heap_pkg;

  import vhq_pkg::*;
  import vhq_stamp_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------

  localparam int unsigned ROW_ENTRIES = 4;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned LEVEL_W = 3;
  localparam int unsigned INDEX_W = 2 * (HEAP_LEVELS_MAX - 1);
  localparam int unsigned HEAP_ENTRIES_MAX = 341;
  localparam int unsigned COUNT_W = $clog2(HEAP_ENTRIES_MAX + 1);

  // Entries of a heap with the given number of levels
  function automatic int unsigned heap_entries(input int unsigned levels);
    int unsigned total;
    total = 0;
    for (int unsigned level = 0; level < levels; level++) begin
      total += 1 << (2 * level);
    end
    return total;
  endfunction

  // Rows of one level RAM (level 0 is the root register)
  function automatic int unsigned level_rows(input int unsigned level);
    return (level == 0) ? 1 : (1 << (2 * (level - 1)));
  endfunction

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [LEVEL_W-1:0] level;
    logic [INDEX_W-1:0] index;
  } heap_pos_t;

  // A child and its head, as stored in a heap entry
  typedef struct packed {
    logic [SUB_W-1:0]   child;
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0]   length;
    tier_e              tier;
    logic [STAMP_W-1:0] start;
    logic [STAMP_W-1:0] finish;
  } heap_node_t;

  typedef enum logic [1:0] {
    SLOT_EMPTY    = 2'd0,
    SLOT_HEAD     = 2'd1,
    SLOT_ELIGIBLE = 2'd2,
    SLOT_WAITING  = 2'd3
  } slot_state_e;

  // Best entry of a subtree
  typedef struct packed {
    logic       valid;
    heap_pos_t  pos;
    heap_node_t node;
  } heap_sum_t;

  // Order key of the second waiting entry
  typedef struct packed {
    logic               valid;
    tier_e              tier;
    logic [STAMP_W-1:0] start;
  } heap_key_t;

  // Subtree minima: eligible by (tier, finish), waiting by (tier, start) with
  // the key of the next waiting entry, and the waiting bound by (tier, finish)
  typedef struct packed {
    heap_sum_t eligible;
    heap_sum_t waiting;
    heap_key_t waiting_next;
    heap_sum_t bound;
  } heap_mins_t;

  typedef struct packed {
    slot_state_e state;
    heap_node_t  node;
    heap_mins_t  mins;
  } heap_entry_t;

  localparam int unsigned ENTRY_W = $bits(heap_entry_t);
  localparam int unsigned ROW_W = ROW_ENTRIES * ENTRY_W;

  typedef heap_entry_t [ROW_ENTRIES-1:0] heap_row_t;

  // One pass of the tree: write the node and state, or the state alone
  typedef struct packed {
    heap_pos_t   pos;
    logic        write_node;
    slot_state_e state;
    heap_node_t  node;
  } heap_op_t;

  // ---------------------------------------------------------------------------
  // Map row, one per subscriber
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic       present;
    heap_pos_t  pos;
    logic       known;
    ext_stamp_t last;
  } heap_map_t;

  localparam int unsigned MAP_W = $bits(heap_map_t);

  // ---------------------------------------------------------------------------
  // Key order
  // ---------------------------------------------------------------------------
  // Ties keep the left operand, so every minimum below is deterministic.

  typedef struct packed {
    logic               valid;
    tier_e              tier;
    logic [STAMP_W-1:0] stamp;
  } heap_order_t;

  function automatic logic order_less(input heap_order_t a, input heap_order_t b);
    if (!a.valid) begin
      return 1'b0;
    end
    if (!b.valid) begin
      return 1'b1;
    end
    if (a.tier != b.tier) begin
      return a.tier == TIER_COMMITTED;
    end
    return stamp_before(a.stamp, b.stamp);
  endfunction

  function automatic heap_sum_t finish_min(input heap_sum_t a, input heap_sum_t b);
    heap_order_t a_order;
    heap_order_t b_order;
    a_order = '{valid: a.valid, tier: a.node.tier, stamp: a.node.finish};
    b_order = '{valid: b.valid, tier: b.node.tier, stamp: b.node.finish};
    return order_less(b_order, a_order) ? b : a;
  endfunction

  function automatic heap_sum_t start_min(input heap_sum_t a, input heap_sum_t b);
    heap_order_t a_order;
    heap_order_t b_order;
    a_order = '{valid: a.valid, tier: a.node.tier, stamp: a.node.start};
    b_order = '{valid: b.valid, tier: b.node.tier, stamp: b.node.start};
    return order_less(b_order, a_order) ? b : a;
  endfunction

  function automatic heap_key_t key_min(input heap_key_t a, input heap_key_t b);
    heap_order_t a_order;
    heap_order_t b_order;
    a_order = '{valid: a.valid, tier: a.tier, stamp: a.start};
    b_order = '{valid: b.valid, tier: b.tier, stamp: b.start};
    return order_less(b_order, a_order) ? b : a;
  endfunction

  // The two smallest waiting keys of both sides: the loser of the first
  // compare meets the winner's own second.
  function automatic heap_mins_t mins_merge(input heap_mins_t a, input heap_mins_t b);
    heap_mins_t result;
    heap_key_t  a_key;
    heap_key_t  b_key;
    result.eligible = finish_min(a.eligible, b.eligible);
    result.bound = finish_min(a.bound, b.bound);
    a_key = '{valid: a.waiting.valid, tier: a.waiting.node.tier, start: a.waiting.node.start};
    b_key = '{valid: b.waiting.valid, tier: b.waiting.node.tier, start: b.waiting.node.start};
    if (start_min(a.waiting, b.waiting) != a.waiting) begin
      result.waiting      = b.waiting;
      result.waiting_next = key_min(a_key, b.waiting_next);
    end else begin
      result.waiting      = a.waiting;
      result.waiting_next = key_min(a.waiting_next, b_key);
    end
    return result;
  endfunction

  // Minima of one entry alone. A minimum that is not valid is all zero, so
  // every merge of such minima is all zero too.
  function automatic heap_mins_t mins_own(input slot_state_e state, input heap_pos_t pos,
                                          input heap_node_t node);
    heap_mins_t result;
    result = '0;
    if (state == SLOT_ELIGIBLE) begin
      result.eligible.valid = 1'b1;
      result.eligible.pos   = pos;
      result.eligible.node  = node;
    end
    if (state == SLOT_WAITING) begin
      result.waiting.valid = 1'b1;
      result.waiting.pos   = pos;
      result.waiting.node  = node;
      result.bound         = result.waiting;
    end
    return result;
  endfunction

  function automatic heap_mins_t row_mins(input heap_row_t row);
    return mins_merge(mins_merge(row[0].mins, row[1].mins), mins_merge(row[2].mins, row[3].mins));
  endfunction

  // ---------------------------------------------------------------------------
  // Extended stamps near a base
  // ---------------------------------------------------------------------------
  // Extends a 32-bit stamp that lies within 2^31 of the base, ahead or behind.

  function automatic ext_stamp_t ext_near(input ext_stamp_t base, input logic [STAMP_W-1:0] value);
    ext_stamp_t result;
    result.value = value;
    if (stamp_before(value, base.value)) begin
      result.epoch = base.epoch - EPOCH_W'(value > base.value);
    end else begin
      result.epoch = base.epoch + EPOCH_W'(value < base.value);
    end
    return result;
  endfunction

endpackage
