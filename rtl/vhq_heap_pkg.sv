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

  // Transfer lanes: the level-2 subtrees, the level-1 entries and the root
  localparam int unsigned LANE_SUBTREES = ROW_ENTRIES * ROW_ENTRIES;
  localparam int unsigned LANE_LEVEL1 = LANE_SUBTREES;
  localparam int unsigned LANE_ROOT = LANE_SUBTREES + ROW_ENTRIES;
  localparam int unsigned TRANSFER_LANES = LANE_ROOT + 1;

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

  // Best entry of a subtree, with its whole node, as the root gives it
  typedef struct packed {
    logic       valid;
    heap_pos_t  pos;
    heap_node_t node;
  } heap_sum_t;

  // Order key of a waiting entry
  typedef struct packed {
    logic               valid;
    tier_e              tier;
    logic [STAMP_W-1:0] start;
  } heap_key_t;

  // Root minima: eligible by (tier, finish), the waiting key by (tier, start)
  // with the next larger waiting key, the smallest (tier, finish) among the
  // waiting entries of the smallest key, and the waiting bound by (tier,
  // finish)
  typedef struct packed {
    heap_sum_t eligible;
    heap_key_t waiting;
    heap_key_t waiting_later;
    heap_sum_t first;
    heap_sum_t bound;
  } heap_mins_t;

  // ---------------------------------------------------------------------------
  // Stored minima
  // ---------------------------------------------------------------------------
  // A stored minimum holds its key and the code of its entry's position: a
  // marker bit at 2 x level with the index below it, zero when there is no
  // minimum. The node behind a minimum is read from its own entry.

  localparam int unsigned CODE_W = 2 * (HEAP_LEVELS_MAX - 1) + 1;

  typedef logic [CODE_W-1:0] heap_code_t;

  typedef struct packed {
    heap_code_t         code;
    tier_e              tier;
    logic [STAMP_W-1:0] stamp;
  } heap_min_t;

  typedef struct packed {
    heap_min_t eligible;
    heap_min_t waiting;
    heap_key_t waiting_later;
    heap_min_t first;
    heap_min_t bound;
  } heap_keys_t;

  typedef struct packed {
    slot_state_e state;
    heap_node_t  node;
    heap_keys_t  mins;
  } heap_entry_t;

  localparam int unsigned ENTRY_W = $bits(heap_entry_t);
  localparam int unsigned ROW_W = ROW_ENTRIES * ENTRY_W;

  typedef heap_entry_t [ROW_ENTRIES-1:0] heap_row_t;

  function automatic heap_code_t pos_code(input heap_pos_t pos);
    return heap_code_t'((CODE_W + INDEX_W)'(1) << (2 * pos.level)) | heap_code_t'(pos.index);
  endfunction

  function automatic heap_pos_t code_pos(input heap_code_t code);
    heap_pos_t result;
    result = '0;
    for (int unsigned level = 0; level < HEAP_LEVELS_MAX; level++) begin
      if (code[2*level] && ((code >> (2 * level + 1)) == '0)) begin
        result.level = LEVEL_W'(level);
        result.index = INDEX_W'(code & ((CODE_W'(1) << (2 * level)) - 1'b1));
      end
    end
    return result;
  endfunction

  // One pass of the tree: write the node and state, or the state alone. A
  // move ahead writes nothing but turns a waiting entry eligible when its
  // start has reached node.start, the threshold it carries.
  typedef struct packed {
    heap_pos_t   pos;
    logic        ahead;
    logic        fresh;
    logic        write_node;
    slot_state_e state;
    heap_node_t  node;
  } heap_op_t;

  // State of an entry after a pass that names it. A move ahead carries its
  // bound in place of the node's start.
  function automatic slot_state_e op_state(
      input logic ahead, input slot_state_e write_state, input logic [STAMP_W-1:0] bound,
      input slot_state_e state, input logic [STAMP_W-1:0] start);
    if (!ahead) begin
      return write_state;
    end
    if ((state == SLOT_WAITING) && !stamp_before(bound, start)) begin
      return SLOT_ELIGIBLE;
    end
    return state;
  endfunction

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
  // Fast adders
  // ---------------------------------------------------------------------------
  // The stamp sums and compares are built as prefix networks, since a ripple
  // adder of 32 bits alone takes most of the clock.

  // Sign of a + b + carry_in, from a tree of generate and propagate pairs
  function automatic logic sum_sign(input logic [STAMP_W-1:0] a, input logic [STAMP_W-1:0] b,
                                    input logic carry_in);
    logic [STAMP_W-1:0] generate_bits;
    logic [STAMP_W-1:0] propagate_bits;
    generate_bits  = {a[STAMP_W-2:0] & b[STAMP_W-2:0], carry_in};
    propagate_bits = {a[STAMP_W-2:0] ^ b[STAMP_W-2:0], 1'b0};
    for (int width = STAMP_W; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        generate_bits[i] = generate_bits[2*i+1] | (propagate_bits[2*i+1] & generate_bits[2*i]);
        propagate_bits[i] = propagate_bits[2*i+1] & propagate_bits[2*i];
      end
    end
    return a[STAMP_W-1] ^ b[STAMP_W-1] ^ generate_bits[0];
  endfunction

  // a + b + carry_in with its carry out, by a Kogge-Stone network
  function automatic logic [STAMP_W:0] fast_add(input logic [STAMP_W-1:0] a,
                                                input logic [STAMP_W-1:0] b,
                                                input logic carry_in);
    logic [STAMP_W-1:0] generate_bits;
    logic [STAMP_W-1:0] propagate_bits;
    logic [STAMP_W-1:0] generate_next;
    logic [STAMP_W-1:0] propagate_next;
    logic [STAMP_W-1:0] carries;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int span = 1; span < STAMP_W; span = span * 2) begin
      generate_next  = generate_bits;
      propagate_next = propagate_bits;
      for (int i = span; i < STAMP_W; i++) begin
        generate_next[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_next[i] = propagate_bits[i] & propagate_bits[i-span];
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    carries = {generate_bits[STAMP_W-2:0], carry_in};
    return {generate_bits[STAMP_W-1], a ^ b ^ carries};
  endfunction

  // a before b by the sign of their difference, as stamp_before
  function automatic logic stamp_less(input logic [STAMP_W-1:0] a, input logic [STAMP_W-1:0] b);
    return sum_sign(a, ~b, 1'b1);
  endfunction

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

  function automatic heap_order_t min_order(input heap_min_t value);
    return '{valid: |value.code, tier: value.tier, stamp: value.stamp};
  endfunction

  function automatic heap_order_t key_order(input heap_key_t value);
    return '{valid: value.valid, tier: value.tier, stamp: value.start};
  endfunction

  function automatic heap_min_t min_pick(input heap_min_t a, input heap_min_t b);
    return order_less(min_order(b), min_order(a)) ? b : a;
  endfunction

  function automatic heap_key_t key_min(input heap_key_t a, input heap_key_t b);
    return order_less(key_order(b), key_order(a)) ? b : a;
  endfunction

  function automatic heap_key_t min_key(input heap_min_t value);
    return '{valid: |value.code, tier: value.tier, start: value.stamp};
  endfunction

  // Waiting keys that are equal pool their first minima, and the later key
  // is the smallest key above the winner's.
  function automatic heap_keys_t keys_merge(input heap_keys_t a, input heap_keys_t b);
    heap_keys_t result;
    logic       b_less_a;
    logic       a_less_b;
    result.eligible = min_pick(a.eligible, b.eligible);
    result.bound    = min_pick(a.bound, b.bound);
    b_less_a = order_less(min_order(b.waiting), min_order(a.waiting));
    a_less_b = order_less(min_order(a.waiting), min_order(b.waiting));
    if (b_less_a) begin
      result.waiting       = b.waiting;
      result.first         = b.first;
      result.waiting_later = key_min(min_key(a.waiting), b.waiting_later);
    end else if (a_less_b) begin
      result.waiting       = a.waiting;
      result.first         = a.first;
      result.waiting_later = key_min(a.waiting_later, min_key(b.waiting));
    end else begin
      result.waiting       = a.waiting;
      result.first         = min_pick(a.first, b.first);
      result.waiting_later = key_min(a.waiting_later, b.waiting_later);
    end
    return result;
  endfunction

  // The smallest of three, with every compare made at once. Ties keep the
  // leftmost operand.
  function automatic heap_min_t min_pick3(input heap_min_t a, input heap_min_t b,
                                          input heap_min_t c);
    logic b_less_a;
    logic c_less_a;
    logic c_less_b;
    b_less_a = order_less(min_order(b), min_order(a));
    c_less_a = order_less(min_order(c), min_order(a));
    c_less_b = order_less(min_order(c), min_order(b));
    if (b_less_a ? c_less_b : c_less_a) begin
      return c;
    end
    return b_less_a ? b : a;
  endfunction

  function automatic heap_key_t key_min3(input heap_key_t a, input heap_key_t b,
                                         input heap_key_t c);
    logic b_less_a;
    logic c_less_a;
    logic c_less_b;
    b_less_a = order_less(key_order(b), key_order(a));
    c_less_a = order_less(key_order(c), key_order(a));
    c_less_b = order_less(key_order(c), key_order(b));
    if (b_less_a ? c_less_b : c_less_a) begin
      return c;
    end
    return b_less_a ? b : a;
  endfunction

  // Merge of three sets of minima in one compare level. Each side whose
  // waiting key ties the winner's gives its first minimum and its later key,
  // and every other side gives its own waiting key as a later key.
  function automatic heap_keys_t keys_merge3(input heap_keys_t a, input heap_keys_t b,
                                             input heap_keys_t c);
    heap_keys_t result;
    logic       b_less_a;
    logic       c_less_a;
    logic       c_less_b;
    logic       a_less_b;
    logic       a_less_c;
    logic       b_less_c;
    logic       win_a;
    logic       win_b;
    logic       win_c;
    logic       tie_a;
    logic       tie_b;
    logic       tie_c;
    heap_key_t  later_a;
    heap_key_t  later_b;
    heap_key_t  later_c;
    result.eligible = min_pick3(a.eligible, b.eligible, c.eligible);
    result.bound = min_pick3(a.bound, b.bound, c.bound);
    b_less_a = order_less(min_order(b.waiting), min_order(a.waiting));
    c_less_a = order_less(min_order(c.waiting), min_order(a.waiting));
    c_less_b = order_less(min_order(c.waiting), min_order(b.waiting));
    a_less_b = order_less(min_order(a.waiting), min_order(b.waiting));
    a_less_c = order_less(min_order(a.waiting), min_order(c.waiting));
    b_less_c = order_less(min_order(b.waiting), min_order(c.waiting));
    win_c = b_less_a ? c_less_b : c_less_a;
    win_b = !win_c && b_less_a;
    win_a = !win_c && !b_less_a;

    // A later side wins only by a smaller key, so only sides right of the
    // winner can be level with it.
    tie_a = win_a;
    tie_b = win_b || (win_a && !b_less_a && !a_less_b);
    tie_c = win_c || (win_a && !c_less_a && !a_less_c) || (win_b && !c_less_b && !b_less_c);

    result.waiting = win_c ? c.waiting : (win_b ? b.waiting : a.waiting);
    result.first = min_pick3(tie_a ? a.first : '0, tie_b ? b.first : '0, tie_c ? c.first : '0);
    later_a = tie_a ? a.waiting_later : min_key(a.waiting);
    later_b = tie_b ? b.waiting_later : min_key(b.waiting);
    later_c = tie_c ? c.waiting_later : min_key(c.waiting);
    result.waiting_later = key_min3(later_a, later_b, later_c);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Merge of four sides in one compare level
  // ---------------------------------------------------------------------------
  // Every key of every side is compared with every other before anything is
  // selected, so a merge costs one subtraction and a few levels of select
  // logic. The sides are taken left to right and ties keep the leftmost, as
  // keys_merge(a, keys_merge3(b, c, d)) does. A side's stamps may be left
  // raw where its key is not valid, because validity is applied after the
  // subtraction and an empty result is cleared.

  localparam int unsigned MERGE_SIDES = 4;

  typedef heap_keys_t [MERGE_SIDES-1:0] heap_sides_t;
  typedef logic [MERGE_SIDES-1:0][MERGE_SIDES-1:0] merge_less_t;

  // Both orders of a pair from one subtraction: {a before b, b before a}
  function automatic logic [1:0] order_pair(input heap_order_t a, input heap_order_t b);
    logic [STAMP_W-1:0] apart;
    logic               stamp_a_first;
    logic               stamp_b_first;
    logic               a_less_b;
    logic               b_less_a;
    // b - a is negative when a - b is positive, or exactly 2^31
    apart         = a.stamp ^ b.stamp;
    stamp_a_first = stamp_less(a.stamp, b.stamp);
    stamp_b_first = (apart != '0) &&
        (!stamp_a_first || (apart == {1'b1, {(STAMP_W - 1) {1'b0}}}));
    a_less_b = a.valid && (!b.valid ||
        ((a.tier != b.tier) ? (a.tier == TIER_COMMITTED) : stamp_a_first));
    b_less_a = b.valid && (!a.valid ||
        ((a.tier != b.tier) ? (b.tier == TIER_COMMITTED) : stamp_b_first));
    return {a_less_b, b_less_a};
  endfunction

  // less[i][j] is set when side i orders strictly before side j
  function automatic merge_less_t less_matrix(input heap_order_t [MERGE_SIDES-1:0] keys);
    merge_less_t result;
    result = '0;
    for (int i = 0; i < MERGE_SIDES; i++) begin
      for (int j = i + 1; j < MERGE_SIDES; j++) begin
        {result[i][j], result[j][i]} = order_pair(keys[i], keys[j]);
      end
    end
    return result;
  endfunction

  // Leftmost side of the mask that no other side of the mask orders before
  function automatic logic [MERGE_SIDES-1:0] least_side(input merge_less_t less,
                                                        input logic [MERGE_SIDES-1:0] mask);
    logic [MERGE_SIDES-1:0] least;
    logic [MERGE_SIDES-1:0] result;
    logic                   taken;
    for (int i = 0; i < MERGE_SIDES; i++) begin
      least[i] = mask[i];
      for (int j = 0; j < MERGE_SIDES; j++) begin
        if ((j < i) && mask[j] && !less[i][j]) begin
          least[i] = 1'b0;
        end
        if ((j > i) && mask[j] && less[j][i]) begin
          least[i] = 1'b0;
        end
      end
    end
    result = '0;
    taken  = 1'b0;
    for (int i = 0; i < MERGE_SIDES; i++) begin
      result[i] = least[i] && !taken;
      taken     = taken || least[i];
    end
    return result;
  endfunction

  function automatic heap_min_t min_select(input heap_min_t [MERGE_SIDES-1:0] values,
                                           input logic [MERGE_SIDES-1:0] pick);
    heap_min_t result;
    result = '0;
    for (int i = 0; i < MERGE_SIDES; i++) begin
      result = heap_min_t'(result | (pick[i] ? values[i] : '0));
    end
    return (result.code != '0) ? result : '0;
  endfunction

  function automatic heap_keys_t keys_merge4(input heap_sides_t sides);
    heap_keys_t                         result;
    heap_min_t   [MERGE_SIDES-1:0]      eligible;
    heap_min_t   [MERGE_SIDES-1:0]      waiting;
    heap_min_t   [MERGE_SIDES-1:0]      first;
    heap_min_t   [MERGE_SIDES-1:0]      bound;
    heap_order_t [MERGE_SIDES-1:0]      eligible_order;
    heap_order_t [MERGE_SIDES-1:0]      waiting_order;
    heap_order_t [MERGE_SIDES-1:0]      first_order;
    heap_order_t [MERGE_SIDES-1:0]      bound_order;
    heap_order_t [MERGE_SIDES-1:0]      later_order;
    merge_less_t                        eligible_less;
    merge_less_t                        waiting_less;
    merge_less_t                        first_less;
    merge_less_t                        bound_less;
    merge_less_t                        later_later;
    merge_less_t                        later_waiting;
    merge_less_t                        waiting_later;
    merge_less_t                        candidate_less;
    logic        [MERGE_SIDES-1:0]      tie;
    logic        [MERGE_SIDES-1:0]      later_pick;
    heap_key_t                          later;

    for (int i = 0; i < MERGE_SIDES; i++) begin
      eligible[i]       = sides[i].eligible;
      waiting[i]        = sides[i].waiting;
      first[i]          = sides[i].first;
      bound[i]          = sides[i].bound;
      eligible_order[i] = min_order(sides[i].eligible);
      waiting_order[i]  = min_order(sides[i].waiting);
      first_order[i]    = min_order(sides[i].first);
      bound_order[i]    = min_order(sides[i].bound);
      later_order[i]    = key_order(sides[i].waiting_later);
    end

    eligible_less = less_matrix(eligible_order);
    waiting_less  = less_matrix(waiting_order);
    first_less    = less_matrix(first_order);
    bound_less    = less_matrix(bound_order);
    later_later   = less_matrix(later_order);

    // later key of one side against the waiting key of another
    later_waiting = '0;
    waiting_later = '0;
    for (int i = 0; i < MERGE_SIDES; i++) begin
      for (int j = 0; j < MERGE_SIDES; j++) begin
        if (i != j) begin
          {later_waiting[i][j], waiting_later[j][i]} =
              order_pair(later_order[i], waiting_order[j]);
        end
      end
    end

    result.eligible = min_select(eligible, least_side(eligible_less, '1));
    result.bound    = min_select(bound, least_side(bound_less, '1));
    result.waiting  = min_select(waiting, least_side(waiting_less, '1));

    // Sides level with the smallest waiting key pool their first minima and
    // give their later keys, and every other side gives its waiting key.
    for (int i = 0; i < MERGE_SIDES; i++) begin
      tie[i] = 1'b1;
      for (int j = 0; j < MERGE_SIDES; j++) begin
        if ((j != i) && waiting_less[j][i]) begin
          tie[i] = 1'b0;
        end
      end
    end
    result.first = min_select(first, least_side(first_less, tie));

    for (int i = 0; i < MERGE_SIDES; i++) begin
      for (int j = 0; j < MERGE_SIDES; j++) begin
        unique case ({tie[i], tie[j]})
          2'b11:   candidate_less[i][j] = later_later[i][j];
          2'b10:   candidate_less[i][j] = later_waiting[i][j];
          2'b01:   candidate_less[i][j] = waiting_later[i][j];
          default: candidate_less[i][j] = waiting_less[i][j];
        endcase
      end
    end
    later_pick = least_side(candidate_less, '1);
    later = '0;
    for (int i = 0; i < MERGE_SIDES; i++) begin
      if (later_pick[i]) begin
        later = heap_key_t'(later | (tie[i] ? sides[i].waiting_later : min_key(sides[i].waiting)));
      end
    end
    result.waiting_later = later.valid ? later : '0;
    return result;
  endfunction

  // Own minima of an entry with raw stamps, for keys_merge4. Only the codes
  // depend on the state.
  function automatic heap_keys_t keys_raw(input slot_state_e state, input heap_code_t code,
                                          input tier_e tier, input logic [STAMP_W-1:0] start,
                                          input logic [STAMP_W-1:0] finish);
    heap_keys_t result;
    heap_code_t eligible_code;
    heap_code_t waiting_code;
    eligible_code        = (state == SLOT_ELIGIBLE) ? code : '0;
    waiting_code         = (state == SLOT_WAITING) ? code : '0;
    result.eligible      = '{code: eligible_code, tier: tier, stamp: finish};
    result.waiting       = '{code: waiting_code, tier: tier, stamp: start};
    result.waiting_later = '0;
    result.first         = '{code: waiting_code, tier: tier, stamp: finish};
    result.bound         = '{code: waiting_code, tier: tier, stamp: finish};
    return result;
  endfunction

  // Minima of one entry alone. A minimum that is not valid is all zero, so
  // every merge of such minima is all zero too.
  function automatic heap_keys_t keys_own(input slot_state_e state, input heap_code_t code,
                                          input tier_e tier, input logic [STAMP_W-1:0] start,
                                          input logic [STAMP_W-1:0] finish);
    heap_keys_t result;
    result = '0;
    if (state == SLOT_ELIGIBLE) begin
      result.eligible = '{code: code, tier: tier, stamp: finish};
    end
    if (state == SLOT_WAITING) begin
      result.waiting = '{code: code, tier: tier, stamp: start};
      result.first   = '{code: code, tier: tier, stamp: finish};
      result.bound   = '{code: code, tier: tier, stamp: finish};
    end
    return result;
  endfunction

  function automatic heap_keys_t row_keys(input heap_row_t row);
    return keys_merge(keys_merge(row[0].mins, row[1].mins), keys_merge(row[2].mins, row[3].mins));
  endfunction

  // ---------------------------------------------------------------------------
  // Stamp sums
  // ---------------------------------------------------------------------------
  // A base plus the service of a record (its finish less its start), with one
  // carry-save level ahead of the adder.

  function automatic logic [STAMP_W-1:0] stamp_plus_service(input logic [STAMP_W-1:0] base,
                                                            input logic [STAMP_W-1:0] finish,
                                                            input logic [STAMP_W-1:0] start);
    logic [STAMP_W-1:0] partial_sum;
    logic [STAMP_W-1:0] partial_carry;
    partial_sum = base ^ finish ^ ~start;
    partial_carry = {
      (base[STAMP_W-2:0] & finish[STAMP_W-2:0]) | (base[STAMP_W-2:0] & ~start[STAMP_W-2:0]) |
          (finish[STAMP_W-2:0] & ~start[STAMP_W-2:0]),
      1'b1
    };
    return fast_add(partial_sum, partial_carry, 1'b0)[STAMP_W-1:0];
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
