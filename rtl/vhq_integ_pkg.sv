// =============================================================================
// vhq_integ_pkg.sv
// Integrity unit registers, counters and record codes
// =============================================================================

package vhq_integ_pkg;

  import vhq_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers, word index in the unit window
  // ---------------------------------------------------------------------------

  localparam logic [UNIT_REG_W-1:0] IREG_CTRL = UREG_INTEG_BASE + 7'd0;
  localparam logic [UNIT_REG_W-1:0] IREG_WATCHDOG_LIMIT = UREG_INTEG_BASE + 7'd1;
  localparam logic [UNIT_REG_W-1:0] IREG_QTAB_SCRUB = UREG_INTEG_BASE + 7'd2;
  localparam logic [UNIT_REG_W-1:0] IREG_WATCHDOG_LAST = UREG_INTEG_BASE + 7'd3;
  localparam logic [UNIT_REG_W-1:0] IREG_RECORDS_LOST = UREG_INTEG_BASE + 7'd4;
  localparam logic [UNIT_REG_W-1:0] IREG_COUNT_FIRST = UREG_INTEG_BASE + 7'd8;

  localparam int unsigned CTRL_QTAB_SCRUB = 0;
  localparam int unsigned COUNT_SATURATED = 31;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  localparam int unsigned COUNTERS = 8;
  localparam int unsigned COUNT_W = 24;
  localparam int unsigned LIMIT_W = 23;
  localparam int unsigned LOST_W = 16;

  localparam int unsigned CNT_CORRECTED = 0;
  localparam int unsigned CNT_UNCORRECTED = 1;
  localparam int unsigned CNT_REPAIRED = 2;
  localparam int unsigned CNT_UNMATCHED = 3;
  localparam int unsigned CNT_TIMEOUT = 4;
  localparam int unsigned CNT_RSP_LENGTH = 5;
  localparam int unsigned CNT_WATCHDOG = 6;
  localparam int unsigned CNT_AUDIT = 7;

  localparam err_cause_e COUNTER_CAUSE[COUNTERS] = '{
      ERR_RAM_CORRECTED,
      ERR_RAM_UNCORRECTED,
      ERR_RAM_REPAIRED,
      ERR_RSP_UNMATCHED,
      ERR_RSP_TIMEOUT,
      ERR_RSP_LENGTH,
      ERR_WATCHDOG,
      ERR_AUDIT
  };

  // ---------------------------------------------------------------------------
  // RAM field of the unit's own records
  // ---------------------------------------------------------------------------

  localparam logic [3:0] IRAM_NONE = 4'd0;
  localparam logic [3:0] IRAM_BACKLOG = 4'd1;
  localparam logic [3:0] IRAM_AGE = 4'd2;

endpackage
