// =============================================================================
// vhq_gate_pkg.sv
// Gate list, window and register definitions
// =============================================================================

package vhq_gate_pkg;

  import vhq_pkg::*;

  // ---------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------

  localparam int unsigned GATE_ENTRIES = 256;
  localparam int unsigned ENTRY_W = $clog2(GATE_ENTRIES);
  localparam int unsigned LIST_LEN_W = ENTRY_W + 1;
  localparam int unsigned INTERVAL_W = 32;
  localparam int unsigned GTIME_W = 32;
  localparam int unsigned HORIZON_W = 30;

  // A forward step of the time of day by 2^STEP_NS_LOG ns or more between two
  // cycles clears every window and moves each running list to its place
  // in the cycle that holds the new time.
  localparam int unsigned STEP_NS_LOG = 16;

  typedef struct packed {
    logic [INTERVAL_W-1:0] interval;
    logic [CLASSES-1:0]    gates;
  } gate_entry_t;

  localparam int unsigned GATE_ENTRY_W = $bits(gate_entry_t);

  // ---------------------------------------------------------------------------
  // Windows
  // ---------------------------------------------------------------------------

  // Times are the low 32 bits of nanoseconds at the wire and compare by the
  // sign of their difference.
  typedef struct packed {
    logic               valid;
    logic               close_known;
    logic [GTIME_W-1:0] open_time;
    logic [GTIME_W-1:0] close_time;
  } gate_window_t;

  typedef enum logic [1:0] {
    WIN_NONE  = 2'd0,
    WIN_ENTRY = 2'd1,
    WIN_START = 2'd2,
    WIN_CLEAR = 2'd3
  } win_cmd_e;

  typedef struct packed {
    win_cmd_e           cmd;
    logic [GTIME_W-1:0] start_time;
    logic [GTIME_W-1:0] end_time;
    logic [CLASSES-1:0] gates;
  } win_update_t;

  // ---------------------------------------------------------------------------
  // Port list state
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    LIST_FREE = 2'd0,
    LIST_RUN  = 2'd1,
    LIST_HALT = 2'd2
  } list_state_e;

  typedef struct packed {
    logic [TOD_W-1:0]      base_time;
    logic [INTERVAL_W-1:0] cycle_time;
    logic [LIST_LEN_W-1:0] length;
  } gate_shadow_t;

  // ---------------------------------------------------------------------------
  // Errors and registers
  // ---------------------------------------------------------------------------

  localparam logic [3:0] GATE_RAM_LIST = 4'd0;
  localparam logic [3:0] GATE_RAM_PORT = 4'd1;

  localparam logic [UNIT_REG_W-1:0] GREG_LEAD = UREG_GATE_BASE + 7'd0;
  localparam logic [UNIT_REG_W-1:0] GREG_HORIZON = UREG_GATE_BASE + 7'd1;
  localparam logic [UNIT_REG_W-1:0] GREG_CHANGE = UREG_GATE_BASE + 7'd2;
  localparam logic [UNIT_REG_W-1:0] GREG_PENDING = UREG_GATE_BASE + 7'd3;
  localparam logic [UNIT_REG_W-1:0] GREG_BANK = UREG_GATE_BASE + 7'd4;
  localparam logic [UNIT_REG_W-1:0] GREG_ACTIVE = UREG_GATE_BASE + 7'd5;
  localparam logic [UNIT_REG_W-1:0] GREG_LATE = UREG_GATE_BASE + 7'd6;
  localparam logic [UNIT_REG_W-1:0] GREG_HALTED = UREG_GATE_BASE + 7'd7;
  localparam logic [UNIT_REG_W-1:0] GREG_OPEN = UREG_GATE_BASE + 7'd8;

  localparam int unsigned OPEN_WORDS = PORTS_MAX * CLASSES / AXI_DATA_W;

  localparam logic [HORIZON_W-1:0] HORIZON_RESET = HORIZON_W'(1 << 20);

endpackage
