// =============================================================================
// vhq_qtab_errmux.sv
// Merges the queue table's error records into one stream
// =============================================================================

module vhq_qtab_errmux
  import vhq_pkg::*;
#(
    parameter int unsigned SOURCES = 6,
    parameter int unsigned DEPTH   = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic     [SOURCES-1:0] source_valid,
    input  err_rec_t [SOURCES-1:0] source_rec,
    output logic     [SOURCES-1:0] source_dropped,
    output logic                   errlog_valid,
    output err_rec_t               errlog_rec
);

  localparam int unsigned REC_W = $bits(err_rec_t);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  logic     [ SOURCES-1:0]              queue_valid;
  logic     [ SOURCES-1:0]              queue_pop;
  logic     [ SOURCES-1:0]              queue_push;
  err_rec_t [ SOURCES-1:0]              queue_rec;
  logic     [ SOURCES-1:0][COUNT_W-1:0] queue_count;
  logic     [SOURCE_W-1:0]              turn_q;
  logic                                 grant_found;
  logic     [   REC_W-1:0]              granted_rec;
  logic     [SOURCE_W-1:0]              grant;

  // ---------------------------------------------------------------------------
  // Source queues
  // ---------------------------------------------------------------------------

  // A record that finds its queue full is dropped and flagged to the checker.
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    assign queue_push[source] = source_valid[source] && (queue_count[source] != COUNT_W'(DEPTH));
    assign source_dropped[source] = source_valid[source] && !queue_push[source];

    vhq_qtab_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(REC_W)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (queue_push[source]),
        .push_data(source_rec[source]),
        .pop_valid(queue_valid[source]),
        .pop_ready(queue_pop[source]),
        .pop_data (queue_rec[source]),
        .count    (queue_count[source])
    );
  end

  // ---------------------------------------------------------------------------
  // Round robin
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [SOURCE_W-1:0] index;
    grant_found = 1'b0;
    grant       = '0;
    for (int step = SOURCES - 1; step >= 0; step--) begin
      index = SOURCE_W'((int'(turn_q) + step) % SOURCES);
      if (queue_valid[index]) begin
        grant_found = 1'b1;
        grant       = index;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else if (grant_found) begin
      turn_q <= (int'(grant) == SOURCES - 1) ? '0 : grant + 1'b1;
    end
  end

  for (genvar source = 0; source < SOURCES; source++) begin : g_pop
    assign queue_pop[source] = grant_found && (grant == SOURCE_W'(source));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errlog_valid <= 1'b0;
    end else begin
      errlog_valid <= grant_found;
    end
  end

  always_comb begin
    granted_rec = '0;
    for (int source = 0; source < SOURCES; source++) begin
      granted_rec |= queue_rec[source] & {REC_W{queue_pop[source]}};
    end
  end

  always_ff @(posedge clk) begin
    if (grant_found) begin
      errlog_rec <= granted_rec;
    end
  end

endmodule
