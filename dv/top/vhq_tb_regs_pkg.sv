// =============================================================================
// vhq_tb_regs_pkg.sv
// Register addresses and fields used by the testbench
// =============================================================================

package vhq_tb_regs_pkg;

  // ---------------------------------------------------------------------------
  // Direct registers
  // ---------------------------------------------------------------------------

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CTRL = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h000C;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0010;
  localparam logic [15:0] REG_COMMIT = 16'h0014;
  localparam logic [15:0] REG_RECONCILE_LEN = 16'h0018;
  localparam logic [15:0] REG_RSP_TIMEOUT = 16'h001C;
  localparam logic [15:0] REG_ERRLOG_STATUS = 16'h0030;
  localparam logic [15:0] REG_ERRLOG_POP = 16'h0034;
  localparam logic [15:0] REG_ERRLOG_REC = 16'h0038;
  localparam logic [15:0] REG_ERRLOG_TIME_LO = 16'h003C;
  localparam logic [15:0] REG_ERRLOG_TIME_HI = 16'h0040;
  localparam logic [15:0] REG_ERRLOG_DROPPED = 16'h0044;
  localparam logic [15:0] REG_IND_ADDR = 16'h0080;
  localparam logic [15:0] REG_IND_CMD = 16'h0084;
  localparam logic [15:0] REG_IND_DATA = 16'h0100;
  localparam logic [15:0] REG_SHAPER_REKEYS = 16'h02E4;
  localparam logic [15:0] REG_REKEYS = 16'h03C0;
  localparam logic [15:0] REG_UNMAPPED = 16'h0020;
  localparam logic [15:0] REG_UNMAPPED_HIGH = 16'hFFF0;

  localparam logic [31:0] ID_VALUE = 32'h5648_5101;

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------

  localparam int CTRL_SCHED_ENABLE = 0;
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_ACTIVE_BANK = 1;
  localparam int STATUS_COMMIT_BUSY = 2;
  localparam int STATUS_COMMIT_REFUSED = 3;
  localparam int STATUS_ERRLOG_NONEMPTY = 4;
  localparam int IRQ_ERROR = 0;
  localparam int IRQ_ERRLOG_OVERFLOW = 1;
  localparam int IRQ_COMMIT_DONE = 2;
  localparam int IRQ_COMMIT_REFUSED = 3;
  localparam int IRQ_CORRECTED = 4;
  localparam int IRQ_UNCORRECTED = 5;
  localparam int IRQ_AUDIT = 6;
  localparam int IRQ_WATCHDOG = 7;
  localparam int IRQ_PROTOCOL = 8;
  localparam int IRQ_REBUILT = 9;
  localparam int IRQ_GATE_SWITCH = 10;
  localparam int IRQ_GATE_ERROR = 11;
  localparam int IRQ_SHAPER = 12;
  localparam int IRQ_MODE_MOVED = 13;
  localparam int IRQ_MODE_REFUSED = 14;
  localparam int IRQ_STATS = 15;
  localparam int COMMIT_START = 0;
  localparam int ERRLOG_POP_POP = 0;
  localparam int ERRLOG_POP_CLEAR = 1;
  localparam int IND_ADDR_TABLE_LSB = 16;
  localparam int IND_CMD_READ = 0;
  localparam int IND_CMD_WRITE = 1;
  localparam int IND_CMD_BUSY = 0;
  localparam int IND_CMD_DONE = 1;
  localparam int IND_CMD_ERROR = 2;
  localparam int ERRLOG_DEPTH = 32;

  localparam logic [31:0] RECONCILE_LEN_MASK = 32'h0000_3FFF;
  localparam logic [31:0] RSP_TIMEOUT_MASK = 32'h0000_FFFF;

endpackage
