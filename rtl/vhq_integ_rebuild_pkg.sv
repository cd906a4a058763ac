// =============================================================================
// vhq_integ_rebuild_pkg.sv
// Rebuild registers, mirror slot and record codes
// =============================================================================

package vhq_integ_rebuild_pkg;

  import vhq_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers, word index in the unit window
  // ---------------------------------------------------------------------------

  localparam logic [UNIT_REG_W-1:0] RREG_CTRL = UREG_INTEG_BASE + 7'd16;
  localparam logic [UNIT_REG_W-1:0] RREG_START = UREG_INTEG_BASE + 7'd17;
  localparam logic [UNIT_REG_W-1:0] RREG_LAST = UREG_INTEG_BASE + 7'd18;
  localparam logic [UNIT_REG_W-1:0] RREG_CYCLES = UREG_INTEG_BASE + 7'd19;
  localparam logic [UNIT_REG_W-1:0] RREG_COUNT = UREG_INTEG_BASE + 7'd20;
  localparam logic [UNIT_REG_W-1:0] RREG_CHILDREN = UREG_INTEG_BASE + 7'd21;

  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_WATCHDOG = 1;
  localparam int unsigned START_REQUEST = 31;
  localparam int unsigned LAST_HEADLESS = 30;
  localparam int unsigned LAST_SEEN = 31;

  localparam int unsigned REBUILD_CYCLES_W = 20;
  localparam int unsigned REBUILD_COUNT_W = 16;
  localparam int unsigned CHILDREN_W = 12;

  // ---------------------------------------------------------------------------
  // RAM field of the rebuild's records (source INTEG)
  // ---------------------------------------------------------------------------

  localparam logic [3:0] IRAM_REBUILD = 4'd4;
  localparam logic [3:0] IRAM_MIRROR = 4'd5;
  localparam logic [3:0] IRAM_LAST_HEAD = 4'd6;
  localparam logic [3:0] IRAM_OWED = 4'd8;

  // ---------------------------------------------------------------------------
  // Head-length mirror
  // ---------------------------------------------------------------------------

  localparam int unsigned MIRROR_SLOTS = 8;

  typedef struct packed {
    logic               member;
    logic [GROUP_W-1:0] group;
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0]   length;
    tier_e              tier;
  } mirror_slot_t;

  function automatic int unsigned mirror_rows(input int unsigned subs);
    int unsigned rows;
    rows = (subs + MIRROR_SLOTS - 1) / MIRROR_SLOTS;
    return (rows < 2) ? 2 : rows;
  endfunction

endpackage
