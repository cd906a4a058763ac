// =============================================================================
// vhq_shaper_pkg.sv
// Shaper formats, streams and wheel geometry
// =============================================================================

package vhq_shaper_pkg;

  import vhq_pkg::*;

  // ---------------------------------------------------------------------------
  // Profiles
  // ---------------------------------------------------------------------------

  localparam int unsigned SHAPER_PROFILES = 1 << SHAPER_PROFILE_W;
  localparam int unsigned BYTE_TIME_W = 28;
  localparam int unsigned BYTE_FRAC_W = 12;
  localparam int unsigned BURST_W = 24;
  localparam int unsigned TAU_W = 30;
  localparam int unsigned TAU_PRODUCT_W = BURST_W + BYTE_TIME_W - BYTE_FRAC_W;

  // Burst times saturate at 2^29 ns. With the largest frame cost (0.6 s) a
  // conforming bucket then stays below the 1.61 s lead at which charges stop.
  localparam logic [TAU_W-1:0] TAU_MAX = TAU_W'(1 << 29);

  typedef struct packed {
    logic [BURST_W-1:0]     burst;
    logic [BYTE_TIME_W-1:0] byte_time;
  } bucket_cfg_t;

  typedef struct packed {
    bucket_cfg_t peak;
    bucket_cfg_t committed;
  } shaper_profile_t;

  typedef struct packed {
    logic [TAU_W-1:0]       tau;
    logic [BYTE_TIME_W-1:0] byte_time;
  } bucket_rate_t;

  typedef struct packed {
    bucket_rate_t peak;
    bucket_rate_t committed;
  } profile_rate_t;

  localparam int unsigned PROFILE_ROW_W = $bits(shaper_profile_t);

  // ---------------------------------------------------------------------------
  // Buckets
  // ---------------------------------------------------------------------------

  localparam int unsigned NOW_W = 32;
  localparam int unsigned TAT_W = NOW_W + BYTE_FRAC_W;

  // A forward step of the time of day by this much or more leaves every
  // bucket and every wheel node behind it, since none runs further ahead
  // than 0x6000_0000 ns plus one frame. It is also short enough of 2^31 ns
  // that a smaller step keeps every wrapped compare valid.
  localparam logic [NOW_W-1:0] STEP_NS = 32'h7000_0000;
  localparam int unsigned COST_W = LEN_W + BYTE_TIME_W;

  typedef struct packed {
    logic [TAT_W-1:0] peak;
    logic [TAT_W-1:0] committed;
  } sub_bucket_t;

  typedef enum logic [1:0] {
    OP_CHARGE = 2'd0,
    OP_CHECK  = 2'd1,
    OP_READ   = 2'd2,
    OP_EARLY  = 2'd3
  } bucket_op_e;

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SHAPER_TIER_COMMITTED = 2'd0,
    SHAPER_TIER_EXCESS    = 2'd1,
    SHAPER_TIER_SHAPED    = 2'd2
  } shaper_tier_e;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [PORT_W-1:0]  port;
    logic [SUB_W-1:0]   sub;
    logic [LEN_W-1:0]   length;
    logic               cfg_bank;
  } shaper_charge_t;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [PORT_W-1:0]  port;
    logic [SUB_W-1:0]   sub;
    shaper_tier_e       tier;
    logic               group_shaped;
    logic [NOW_W-1:0]   peak_ready_ns;
    logic [NOW_W-1:0]   committed_ready_ns;
    logic [NOW_W-1:0]   group_ready_ns;
  } shaper_answer_t;

  // Early answer of a subscriber's head, kept until its decision is charged
  typedef enum logic [2:0] {
    EARLY_NONE      = 3'd0,
    EARLY_WAIT      = 3'd1,
    EARLY_COMMITTED = 3'd4,
    EARLY_EXCESS    = 3'd5,
    EARLY_SHAPED    = 3'd6
  } early_state_e;

  typedef struct packed {
    logic [SUB_W-1:0] sub;
    logic             generation;
    shaper_tier_e     tier;
  } early_done_t;

  function automatic early_state_e early_of(input shaper_tier_e tier);
    return early_state_e'({1'b1, tier});
  endfunction

  function automatic logic early_known(input early_state_e state);
    return (state == EARLY_COMMITTED) || (state == EARLY_EXCESS) || (state == EARLY_SHAPED);
  endfunction

  typedef enum logic [1:0] {
    RETURN_SUB_COMMITTED = 2'd0,
    RETURN_SUB_UNSHAPED  = 2'd1,
    RETURN_GROUP         = 2'd2
  } shaper_return_kind_e;

  typedef struct packed {
    shaper_return_kind_e kind;
    logic [SUB_W-1:0]    node;
    tier_e               tier;
  } shaper_return_t;

  // ---------------------------------------------------------------------------
  // Timing wheel
  // ---------------------------------------------------------------------------

  localparam int unsigned WHEEL_SLOTS = 1024;
  localparam int unsigned WHEEL_INDEX_W = $clog2(WHEEL_SLOTS);
  localparam int unsigned SLOT_SHIFT = 9;
  localparam int unsigned DUE_W = NOW_W - SLOT_SHIFT;

  typedef enum logic [1:0] {
    ELEM_SUB_COMMITTED = 2'd0,
    ELEM_SUB_UNSHAPED  = 2'd1,
    ELEM_GROUP         = 2'd2
  } elem_kind_e;

  typedef struct packed {
    elem_kind_e       kind;
    logic [SUB_W-1:0] node;
    logic [DUE_W-1:0] due;
    tier_e            tier;
    logic             later_valid;
    logic [DUE_W-1:0] later_due;
  } wheel_filing_t;

  // Slot numbers compare by the sign of their difference
  function automatic logic due_before(input logic [DUE_W-1:0] a, input logic [DUE_W-1:0] b);
    logic [DUE_W-1:0] difference;
    difference = a - b;
    return difference[DUE_W-1];
  endfunction

  function automatic logic now_before(input logic [NOW_W-1:0] a, input logic [NOW_W-1:0] b);
    logic [NOW_W-1:0] difference;
    difference = a - b;
    return difference[NOW_W-1];
  endfunction

endpackage
