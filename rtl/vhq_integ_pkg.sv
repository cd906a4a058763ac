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

  localparam logic [3:0] IRAM_ERRLOG = 4'd3;

  // ---------------------------------------------------------------------------
  // Scrubbed RAMs, in the order of the report vector
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SCRUB_INDEX_ROW    = 2'd0,
    SCRUB_INDEX_ENGINE = 2'd1,
    SCRUB_INDEX_CLASS  = 2'd2
  } scrub_index_e;

  // engine holds the heap engine or the statistics class
  typedef struct packed {
    err_source_e  source;
    logic [3:0]   ram;
    logic [2:0]   engine;
    scrub_index_e index;
  } scrub_origin_t;

  localparam int unsigned SCRUB_CSEL = 0;
  localparam int unsigned SCRUB_CSEL_RAMS = 3;
  localparam int unsigned SCRUB_DWRR = SCRUB_CSEL + SCRUB_CSEL_RAMS;
  localparam int unsigned SCRUB_DWRR_RAMS = 9;
  localparam int unsigned SCRUB_RECONF = SCRUB_DWRR + SCRUB_DWRR_RAMS;
  localparam int unsigned SCRUB_RECONF_RAMS = 4;
  localparam int unsigned SCRUB_MOVE = SCRUB_RECONF + SCRUB_RECONF_RAMS;
  localparam int unsigned SCRUB_SHAPER = SCRUB_MOVE + 1;
  localparam int unsigned SCRUB_SHAPER_RAMS = 8;
  localparam int unsigned SCRUB_GATE = SCRUB_SHAPER + SCRUB_SHAPER_RAMS;
  localparam int unsigned SCRUB_GATE_RAMS = 2;
  localparam int unsigned SCRUB_STATS = SCRUB_GATE + SCRUB_GATE_RAMS;
  localparam int unsigned SCRUB_STATS_RAMS = CLASSES;
  localparam int unsigned SCRUB_ERRLOG = SCRUB_STATS + SCRUB_STATS_RAMS;
  localparam int unsigned SCRUB_INTEG = SCRUB_ERRLOG + 1;
  localparam int unsigned SCRUB_INTEG_RAMS = 2;
  localparam int unsigned SCRUB_HEAP = SCRUB_INTEG + SCRUB_INTEG_RAMS;
  localparam int unsigned SCRUB_HEAP_RAMS = HEAP_LEVELS_MAX + 1;
  localparam int unsigned SCRUB_RAMS = SCRUB_HEAP + HEAPS_MAX * SCRUB_HEAP_RAMS;

  // Cycles between two scrub records, at least the sources of the error log
  localparam int unsigned SCRUB_RECORD_GAP = 32;

  function automatic scrub_origin_t scrub_origin(input int unsigned ram);
    scrub_origin_t origin;
    origin = '{source: SRC_INTEG, ram: 4'd0, engine: 3'd0, index: SCRUB_INDEX_ROW};
    if (ram < SCRUB_DWRR) begin
      origin.source = SRC_CSEL;
      origin.ram    = 4'(ram - SCRUB_CSEL);
    end else if (ram < SCRUB_RECONF) begin
      origin.source = SRC_DWRR;
      origin.ram    = 4'(ram - SCRUB_DWRR);
    end else if (ram < SCRUB_MOVE) begin
      // RECONF codes: bit 2 the bank, bits 1:0 the table
      origin.source = SRC_RECONF;
      origin.ram    = {1'b0, 1'((ram - SCRUB_RECONF) % 2), 2'((ram - SCRUB_RECONF) / 2)};
    end else if (ram < SCRUB_SHAPER) begin
      origin.source = SRC_RECONF;
      origin.ram    = 4'd9;
    end else if (ram < SCRUB_GATE) begin
      origin.source = SRC_SHAPER;
      origin.ram    = 4'(ram - SCRUB_SHAPER);
    end else if (ram < SCRUB_STATS) begin
      origin.source = SRC_GATE;
      origin.ram    = 4'(2 + ram - SCRUB_GATE);
    end else if (ram < SCRUB_ERRLOG) begin
      origin.source = SRC_STATS;
      origin.engine = 3'(ram - SCRUB_STATS);
      origin.index  = SCRUB_INDEX_CLASS;
    end else if (ram < SCRUB_INTEG) begin
      origin.ram = IRAM_ERRLOG;
    end else if (ram < SCRUB_HEAP) begin
      origin.ram = 4'(1 + ram - SCRUB_INTEG);
    end else begin
      origin.source = SRC_HEAP;
      origin.ram    = 4'((ram - SCRUB_HEAP) % SCRUB_HEAP_RAMS);
      origin.engine = 3'((ram - SCRUB_HEAP) / SCRUB_HEAP_RAMS);
      origin.index  = SCRUB_INDEX_ENGINE;
    end
    return origin;
  endfunction

  function automatic scrub_origin_t [SCRUB_RAMS-1:0] scrub_origins();
    scrub_origin_t [SCRUB_RAMS-1:0] origins;
    for (int unsigned ram = 0; ram < SCRUB_RAMS; ram++) begin
      origins[ram] = scrub_origin(ram);
    end
    return origins;
  endfunction

  localparam scrub_origin_t [SCRUB_RAMS-1:0] SCRUB_ORIGIN = scrub_origins();

endpackage
