// =============================================================================
// vhq_integ_count.sv
// Error counters and interrupt causes from log records
// =============================================================================

module vhq_integ_count
  import vhq_pkg::*;
  import vhq_integ_pkg::*;
#(
    localparam int unsigned INC_W = $clog2(ERR_SOURCES + 1)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // records entering the error log
    input  logic     [ERR_SOURCES-1:0]              err_valid,
    input  err_rec_t [ERR_SOURCES-1:0]              err_rec,
    // counters
    input  logic     [   COUNTERS-1:0]              count_clear,
    output logic     [   COUNTERS-1:0][COUNT_W-1:0] count_value,
    output logic     [   COUNTERS-1:0]              count_saturated,
    // interrupt causes, one-cycle pulses
    output logic     [ IRQ_CAUSES-1:0]              count_irq
);

  // ---------------------------------------------------------------------------
  // Stage 1: cause match per source
  // ---------------------------------------------------------------------------

  logic [   COUNTERS-1:0][ERR_SOURCES-1:0] match_q;
  logic [ERR_SOURCES-1:0]                  rebuild_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q   <= '0;
      rebuild_q <= '0;
    end else begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        for (int source = 0; source < ERR_SOURCES; source++) begin
          match_q[counter][source] <= err_valid[source] &&
              (err_rec[source].cause == COUNTER_CAUSE[counter]);
        end
      end
      for (int source = 0; source < ERR_SOURCES; source++) begin
        rebuild_q[source] <= err_valid[source] && (err_rec[source].cause == ERR_REBUILD);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt causes
  // ---------------------------------------------------------------------------

  always_comb begin
    count_irq = '0;
    count_irq[IRQ_CAUSE_CORRECTED] = |{match_q[CNT_CORRECTED], match_q[CNT_REPAIRED]};
    count_irq[IRQ_CAUSE_UNCORRECTED] = |match_q[CNT_UNCORRECTED];
    count_irq[IRQ_CAUSE_AUDIT] = |match_q[CNT_AUDIT];
    count_irq[IRQ_CAUSE_WATCHDOG] = |match_q[CNT_WATCHDOG];
    count_irq[IRQ_CAUSE_PROTOCOL]    = |{match_q[CNT_UNMATCHED], match_q[CNT_TIMEOUT],
                                         match_q[CNT_RSP_LENGTH]};
    count_irq[IRQ_CAUSE_REBUILT] = |rebuild_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: records per counter
  // ---------------------------------------------------------------------------

  logic [COUNTERS-1:0][INC_W-1:0] increment_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment_q <= '0;
    end else begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        increment_q[counter] <= INC_W'($countones(match_q[counter]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: saturating counts
  // ---------------------------------------------------------------------------
  // A clear and new records in one cycle restart the count from the records.

  logic [COUNTERS-1:0][COUNT_W-1:0] count_q;
  logic [COUNTERS-1:0]              saturated_q;

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    logic [COUNT_W-1:0] base;
    logic [  COUNT_W:0] sum;

    assign base = count_clear[counter] ? '0 : count_q[counter];
    assign sum  = {1'b0, base} + (COUNT_W + 1)'(increment_q[counter]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[counter]     <= '0;
        saturated_q[counter] <= 1'b0;
      end else begin
        count_q[counter] <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
        if (count_clear[counter]) begin
          saturated_q[counter] <= sum[COUNT_W];
        end else if (sum[COUNT_W]) begin
          saturated_q[counter] <= 1'b1;
        end
      end
    end
  end

  assign count_value     = count_q;
  assign count_saturated = saturated_q;

endmodule
