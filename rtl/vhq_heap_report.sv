// =============================================================================
// vhq_heap_report.sv
// Error records and quarantine of a heap engine
// =============================================================================

module vhq_heap_report
  import vhq_pkg::*;
  import vhq_heap_pkg::*;
#(
    parameter int unsigned SOURCES = 6,
    parameter int unsigned ENGINE  = 0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    // RAM reads, map first, then the free positions and the levels
    input  logic     [SOURCES-1:0]       source_corrected,
    input  logic     [SOURCES-1:0]       source_lost,
    input  logic     [SOURCES-1:0][10:0] source_row,
    // refused records
    input  logic                         event_refused,
    input  logic     [  SUB_W-1:0]       event_sub,
    // outputs
    output logic                         heap_errlog_valid,
    output err_rec_t                     heap_errlog_rec,
    output logic                         heap_integ_quarantine
);

  logic     error_found;
  err_rec_t error_next;
  logic     quarantine_q;

  // ---------------------------------------------------------------------------
  // Record select
  // ---------------------------------------------------------------------------
  // One record per cycle: an uncorrectable read first, then the lowest RAM,
  // then a refused record.

  always_comb begin
    error_found = 1'b0;
    error_next = '0;
    error_next.source = SRC_HEAP;
    for (int source = 0; source < SOURCES; source++) begin
      if (!error_found && source_lost[source]) begin
        error_found      = 1'b1;
        error_next.cause = ERR_RAM_UNCORRECTED;
        error_next.ram   = 4'(source);
        error_next.index = {3'(ENGINE), source_row[source]};
      end
    end
    for (int source = 0; source < SOURCES; source++) begin
      if (!error_found && source_corrected[source]) begin
        error_found      = 1'b1;
        error_next.cause = ERR_RAM_CORRECTED;
        error_next.ram   = 4'(source);
        error_next.index = {3'(ENGINE), source_row[source]};
      end
    end
    if (!error_found && event_refused) begin
      error_found      = 1'b1;
      error_next.cause = ERR_GROUP_EVENT;
      error_next.ram   = '0;
      error_next.index = {3'(ENGINE), event_sub};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heap_errlog_valid <= 1'b0;
      heap_errlog_rec   <= '0;
    end else begin
      heap_errlog_valid <= error_found;
      if (error_found) begin
        heap_errlog_rec <= error_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Quarantine
  // ---------------------------------------------------------------------------
  // Any uncorrectable read quarantines the bound group until it is rebound.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarantine_q <= 1'b0;
    end else if (clear) begin
      quarantine_q <= 1'b0;
    end else if (|source_lost) begin
      quarantine_q <= 1'b1;
    end
  end

  assign heap_integ_quarantine = quarantine_q;

endmodule
