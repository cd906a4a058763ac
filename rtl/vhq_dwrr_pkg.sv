// =============================================================================
// vhq_dwrr_pkg.sv
// DWRR engine ring entries, group state and operations
// =============================================================================

package vhq_dwrr_pkg;

  import vhq_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Fields are sized for the full build, as in vhq_pkg. Every ring keeps its
  // tail block allocated, and a ring of n entries spans at most n/4 + 2 blocks.

  localparam int unsigned BLOCK_ENTRIES = 4;
  localparam int unsigned POS_W = $clog2(BLOCK_ENTRIES);
  localparam int unsigned RINGS_MAX = 2 * GROUPS_MAX;
  localparam int unsigned BLOCKS_MAX = SUBS_MAX / BLOCK_ENTRIES + 2 * RINGS_MAX + 4;
  localparam int unsigned BLOCK_W = $clog2(BLOCKS_MAX);
  localparam int unsigned COUNT_W = $clog2(SUBS_MAX + 1);
  localparam int unsigned WORK_DEFICIT_W = DEFICIT_W + 1;
  localparam int unsigned OWNER_W = GROUP_W + 1;
  localparam int unsigned PRODUCT_W = 2 * QUANTUM_W;
  localparam int unsigned RECIP_HALF_W = QRECIP_W / 2;
  localparam int unsigned HALF_PRODUCT_W = LEN_W + RECIP_HALF_W;

  // RAM numbers in error records
  localparam int unsigned RAM_ID_BANK0 = 0;
  localparam int unsigned RAM_ID_LINK = 4;
  localparam int unsigned RAM_ID_OWNER = 5;
  localparam int unsigned RAM_ID_FREE = 6;

  // ---------------------------------------------------------------------------
  // Ring entry, one per bank row
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [SUB_W-1:0]     sub;
    logic [CLASS_W-1:0]   cls;
    logic [LEN_W-1:0]     length;
    logic [DEFICIT_W-1:0] deficit;
    logic [ROUND_W-1:0]   round;
    logic [LEN_W-1:0]     need;
    logic [QUANTUM_W-1:0] quantum;
    logic [QRECIP_W-1:0]  quantum_recip;
  } ring_entry_t;

  localparam int unsigned ENTRY_W = $bits(ring_entry_t);

  // ---------------------------------------------------------------------------
  // Group state
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [BLOCK_W-1:0] head_block;
    logic [POS_W-1:0]   head_pos;
    logic [BLOCK_W-1:0] tail_block;
    logic [POS_W-1:0]   tail_pos;
    logic [COUNT_W-1:0] count;
    logic [ROUND_W-1:0] round;
    logic [ROUND_W-1:0] skip;
    logic               sent;
  } ring_state_t;

  typedef struct packed {
    logic                      head_valid;
    logic [SUB_W-1:0]          head_sub;
    logic [CLASS_W-1:0]        head_cls;
    logic [LEN_W-1:0]          head_length;
    tier_e                     head_tier;
    logic [WORK_DEFICIT_W-1:0] head_deficit;
    ring_state_t [1:0]         ring;
  } group_state_t;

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
  } dwrr_op_t;

  // Group head changes decided before the walk
  typedef enum logic [2:0] {
    HEAD_KEEP   = 3'd0,
    HEAD_STAY   = 3'd1,
    HEAD_CREDIT = 3'd2,
    HEAD_NEW    = 3'd3,
    HEAD_CLEAR  = 3'd4
  } head_action_e;

endpackage
