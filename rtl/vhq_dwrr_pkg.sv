// =============================================================================
// vhq_dwrr_pkg.sv
// DWRR engine wheel entries, group state and operations
// =============================================================================

package vhq_dwrr_pkg;

  import vhq_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Fields are sized for the full build, as in vhq_pkg. A stack of n entries
  // spans at most ceil(n / 4) + 1 blocks, and only the slot being walked has a
  // partly taken head block, so NUM_SUBS blocks and one per ring hold every
  // entry. The spare blocks cover those on their way back through the free
  // list.

  localparam int unsigned BLOCK_ENTRIES = 4;
  localparam int unsigned POS_W = $clog2(BLOCK_ENTRIES);
  localparam int unsigned BLOCK_SPARE = 8;
  localparam int unsigned BLOCKS_MAX = SUBS_MAX + BLOCK_SPARE;
  localparam int unsigned BLOCK_W = $clog2(BLOCKS_MAX + 1);
  localparam int unsigned COUNT_W = $clog2(SUBS_MAX + 1);
  localparam int unsigned WORK_DEFICIT_W = DEFICIT_W + 1;
  localparam int unsigned OWNER_W = GROUP_W + 1;
  localparam int unsigned PRODUCT_W = 2 * QUANTUM_W;
  localparam int unsigned RECIP_HALF_W = QRECIP_W / 2;
  localparam int unsigned HALF_PRODUCT_W = LEN_W + RECIP_HALF_W;

  // Generations of a subscriber's entries. A subscriber has at most one
  // stale entry on the wheel, and the spare generations cover stale entries
  // that a flush removed.
  localparam int unsigned GENERATION_W = 2;
  localparam int unsigned GENERATIONS = 1 << GENERATION_W;


  // Wheel: 16 fine slots of one round each for the current period, and 16
  // coarse slots of one period (16 rounds) each for the next 16 periods
  localparam int unsigned WHEEL_SLOTS = 16;
  localparam int unsigned WHEEL_INDEX_W = $clog2(WHEEL_SLOTS);
  localparam int unsigned STACKS = 2 * WHEEL_SLOTS;
  localparam int unsigned STACK_W = $clog2(STACKS);
  localparam int unsigned PERIOD_W = ROUND_W - WHEEL_INDEX_W;

  // RAM numbers in error records
  localparam int unsigned RAM_ID_BANK0 = 0;
  localparam int unsigned RAM_ID_LINK = 4;
  localparam int unsigned RAM_ID_OWNER = 5;
  localparam int unsigned RAM_ID_FREE = 6;
  localparam int unsigned RAM_ID_GROUP = 7;
  localparam int unsigned RAM_ID_QUANTA = 8;
  localparam int unsigned RAM_ID_SAVED = 9;

  // ---------------------------------------------------------------------------
  // Wheel entry, one per bank row
  // ---------------------------------------------------------------------------
  // An entry filed with deficit d is credited lag x quantum when it is taken
  // in round due. An entry whose generation differs from its subscriber's was
  // left behind by a re-key and is dropped when the walk meets it.

  typedef struct packed {
    logic [SUB_W-1:0]        sub;
    logic [CLASS_W-1:0]      cls;
    logic [LEN_W-1:0]        length;
    logic [DEFICIT_W-1:0]    deficit;
    logic [ROUND_W-1:0]      due;
    logic [ROUND_W-1:0]      lag;
    logic [QUANTUM_W-1:0]    quantum;
    logic [QRECIP_W-1:0]     quantum_recip;
    logic [GENERATION_W-1:0] generation;
  } ring_entry_t;

  localparam int unsigned ENTRY_W = $bits(ring_entry_t);

  // Deficit kept for a subscriber that the shaper holds off the wheels
  typedef struct packed {
    logic                 valid;
    logic [DEFICIT_W-1:0] deficit;
  } saved_deficit_t;

  localparam int unsigned SAVED_W = $bits(saved_deficit_t);

  // Head and deficit of a subscriber that waits for its stale excess entry
  typedef struct packed {
    logic [CLASS_W-1:0]   cls;
    logic [LEN_W-1:0]     length;
    logic [DEFICIT_W-1:0] deficit;
  } waiting_head_t;

  localparam int unsigned WAITING_W = $bits(waiting_head_t);

  // ---------------------------------------------------------------------------
  // Group state, one row of the group RAM
  // ---------------------------------------------------------------------------
  // A slot is a list of blocks in filing order, from its head entry to its
  // tail entry. Slots 0 to 15 are the fine slots and 16 to 31 the coarse
  // slots. A coarse slot keeps the earliest due round of its entries, and
  // whether they are all due in that round.

  typedef struct packed {
    logic [BLOCK_W-1:0] head_block;
    logic [POS_W-1:0]   head_pos;
    logic [BLOCK_W-1:0] tail_block;
    logic [POS_W-1:0]   tail_pos;
  } slot_list_t;

  typedef struct packed {
    logic [ROUND_W-1:0]                  round;
    logic [COUNT_W-1:0]                  count;
    logic                                cascading;
    logic [STACKS-1:0]                   map;
    logic [WHEEL_SLOTS-1:0]              uniform;
    logic [WHEEL_SLOTS-1:0][ROUND_W-1:0] first_due;
    slot_list_t [STACKS-1:0]             lists;
  } ring_state_t;

  // Entry that becomes the head when the current head gives way
  typedef struct packed {
    logic               valid;
    tier_e              ring;
    logic [SUB_W-1:0]   sub;
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0]   length;
  } candidate_t;

  // The current candidate is the first entry after the head that can send in
  // the head's round. The next candidate is the first entry of the round
  // after the current one of its ring, and can send there. A drained flag
  // is set while the current round of its ring holds no entry.
  typedef struct packed {
    logic                      head_valid;
    logic [SUB_W-1:0]          head_sub;
    logic [CLASS_W-1:0]        head_cls;
    logic [LEN_W-1:0]          head_length;
    tier_e                     head_tier;
    logic [WORK_DEFICIT_W-1:0] head_deficit;
    candidate_t                current;
    candidate_t                next;
    logic [1:0]                drained;
    ring_state_t [1:0]         ring;
  } group_state_t;

  localparam int unsigned GROUP_STATE_W = $bits(group_state_t);

  // ---------------------------------------------------------------------------
  // Engine operations
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    OP_SERVED   = 2'd0,
    OP_ACTIVATE = 2'd1,
    OP_RESELECT = 2'd2,
    OP_WALK     = 2'd3
  } op_kind_e;

  typedef struct packed {
    op_kind_e             kind;
    group_event_kind_e    out_kind;
    logic [GROUP_W-1:0]   group;
    logic                 cfg_bank;
    logic [LEN_W-1:0]     served_length;
    head_t                next;
    logic [QUANTUM_W-1:0] quantum;
    logic [QRECIP_W-1:0]  quantum_recip;
    logic                 rekey;
    logic                 shaped;
    logic                 refile;
    logic                 refile_pop;
    logic                 refile_file;
    tier_e                refile_ring;
    logic [STACK_W-1:0]   refile_stack;
    logic [SUB_W-1:0]     named_sub;
    logic                 misnamed;
    logic                 answered;
    logic                 followable;
  } dwrr_op_t;

  // An activation that files its subscriber beside a kept head
  function automatic logic file_only(input dwrr_op_t op, input logic head_valid);
    return (op.kind == OP_ACTIVATE) && !op.rekey && !op.shaped && !op.refile && head_valid;
  endfunction

  // Group head changes decided before the walk
  typedef enum logic [2:0] {
    HEAD_KEEP   = 3'd0,
    HEAD_STAY   = 3'd1,
    HEAD_CREDIT = 3'd2,
    HEAD_NEW    = 3'd3,
    HEAD_CLEAR  = 3'd4,
    HEAD_TIER   = 3'd5
  } head_action_e;

  // What the walk does on its ring
  typedef enum logic [2:0] {
    WALK_NONE    = 3'd0,
    WALK_FINE    = 3'd1,
    WALK_SPLICE  = 3'd2,
    WALK_CASCADE = 3'd3,
    WALK_SKIP    = 3'd4,
    WALK_REFILE  = 3'd5
  } walk_mode_e;

  // Quantum of a subscriber as last committed, kept for the refile
  typedef struct packed {
    logic [GROUP_W-1:0]   group;
    logic [QUANTUM_W-1:0] quantum;
    logic [QRECIP_W-1:0]  quantum_recip;
  } refile_quantum_t;

  // ---------------------------------------------------------------------------
  // Wheel helpers
  // ---------------------------------------------------------------------------

  // Slot that takes an entry due in round due while the ring is in round
  // round. An entry more than 16 periods ahead waits in the farthest coarse
  // slot and is filed again when that slot is cascaded.
  function automatic logic [STACK_W-1:0] stack_for(input logic [PERIOD_W-1:0] period,
                                                   input logic [ROUND_W-1:0] due);
    logic [PERIOD_W-1:0] ahead;
    ahead = due[ROUND_W-1:WHEEL_INDEX_W] - period;
    if (ahead == '0) begin
      return {1'b0, due[WHEEL_INDEX_W-1:0]};
    end else if (ahead <= PERIOD_W'(WHEEL_SLOTS)) begin
      return {1'b1, due[WHEEL_INDEX_W+:WHEEL_INDEX_W]};
    end
    return {1'b1, period[WHEEL_INDEX_W-1:0]};
  endfunction

  // Distance from start to the first set bit of map, found flag on top. With
  // wrap the search continues below start.
  function automatic logic [WHEEL_INDEX_W:0] first_from(
      input logic [WHEEL_SLOTS-1:0] map, input logic [WHEEL_INDEX_W-1:0] start, input logic wrap);
    logic [WHEEL_SLOTS-1:0] rotated;
    rotated = wrap ? ((map >> start) | (map << (WHEEL_INDEX_W'(WHEEL_SLOTS) - start))) :
        (map >> start);
    if (start == '0) begin
      rotated = map;
    end
    for (int index = 0; index < WHEEL_SLOTS; index++) begin
      if (rotated[index]) begin
        return {1'b1, WHEEL_INDEX_W'(index)};
      end
    end
    return '0;
  endfunction

  // Coarse slot whose entries are all due at least 16 periods after the
  // period it stands for, so that it can stand for the period 16 later
  function automatic logic far_slot(input logic [PERIOD_W-1:0] first_period,
                                    input logic [PERIOD_W-1:0] period);
    logic [PERIOD_W-1:0] ahead;
    ahead = first_period - period;
    return (ahead >= PERIOD_W'(WHEEL_SLOTS)) && !ahead[PERIOD_W-1];
  endfunction

endpackage
