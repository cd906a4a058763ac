// =============================================================================
// vhq_qtab_errmux.sv
// Error records of the queue table, merged into one stream
// =============================================================================

module vhq_qtab_errmux
  import vhq_pkg::*;
#(
    parameter  int unsigned ROW_W   = 11,
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned DROP_W  = 16,
    localparam int unsigned SOURCES = 6
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // enqueue input
    input  logic                     enq_error_valid,
    input  logic                     enq_error_range,
    input  logic       [QUEUE_W-1:0] enq_error_queue,
    // count overflow
    input  logic                     overflow_valid,
    input  logic       [QUEUE_W-1:0] overflow_queue,
    // responses and time-outs
    input  logic                     rsp_error_valid,
    input  err_cause_e               rsp_error_cause,
    input  logic       [QUEUE_W-1:0] rsp_error_queue,
    input  logic                     timeout_error_valid,
    input  logic       [QUEUE_W-1:0] timeout_error_queue,
    // RAM read flags
    input  logic                     ram_read_valid,
    input  logic                     ram_read_decide,
    input  logic       [  ROW_W-1:0] ram_read_row,
    input  logic       [        2:0] ram_corrected,
    input  logic       [        2:0] ram_uncorrectable,
    // merged stream
    output logic       [SOURCES-1:0] source_dropped,
    output logic       [ DROP_W-1:0] dropped_count,
    output logic                     errlog_valid,
    output err_rec_t                 errlog_rec
);

  localparam int unsigned REC_W = $bits(err_rec_t);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SOURCE_W = $clog2(SOURCES);

  localparam int unsigned SRC_ENQ_INPUT = 0;
  localparam int unsigned SRC_ENQ_COUNT = 1;
  localparam int unsigned SRC_RESPONSE = 2;
  localparam int unsigned SRC_TIMEOUT = 3;
  localparam int unsigned SRC_RAM_DECIDE = 4;
  localparam int unsigned SRC_RAM_EVENT = 5;

  localparam logic [3:0] RAM_COUNTS = 4'd0;
  localparam logic [3:0] RAM_HEAD = 4'd1;
  localparam logic [3:0] RAM_BACKLOG = 4'd2;

  logic     [ SOURCES-1:0]              source_valid;
  err_rec_t [ SOURCES-1:0]              source_rec;
  logic                                 ram_error;
  err_rec_t                             ram_error_rec;
  logic     [ SOURCES-1:0]              queue_valid;
  logic     [ SOURCES-1:0]              queue_pop;
  logic     [ SOURCES-1:0]              queue_push;
  err_rec_t [ SOURCES-1:0]              queue_rec;
  logic     [ SOURCES-1:0][COUNT_W-1:0] queue_count;
  logic     [SOURCE_W-1:0]              turn_q;
  logic                                 grant_found;
  logic     [   REC_W-1:0]              granted_rec;
  logic     [SOURCE_W-1:0]              grant;
  logic     [ SOURCES-1:0]              dropped_q;
  logic     [SOURCE_W-1:0]              dropped_now;
  logic     [    DROP_W:0]              dropped_sum;
  logic     [  DROP_W-1:0]              dropped_count_q;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  assign source_valid[SRC_ENQ_INPUT] = enq_error_valid;
  assign source_rec[SRC_ENQ_INPUT] = '{
          cause: enq_error_range ? ERR_QUEUE_RANGE : ERR_LEN_INVALID,
          source: SRC_QTAB,
          ram: '0,
          index: enq_error_queue
      };

  assign source_valid[SRC_ENQ_COUNT] = overflow_valid;
  assign source_rec[SRC_ENQ_COUNT] = '{
          cause: ERR_COUNT_OVERFLOW,
          source: SRC_QTAB,
          ram: '0,
          index: overflow_queue
      };

  assign source_valid[SRC_RESPONSE] = rsp_error_valid;
  assign source_rec[SRC_RESPONSE] = '{
          cause: rsp_error_cause,
          source: SRC_QTAB,
          ram: '0,
          index: rsp_error_queue
      };

  assign source_valid[SRC_TIMEOUT] = timeout_error_valid;
  assign source_rec[SRC_TIMEOUT] = '{
          cause: ERR_RSP_TIMEOUT,
          source: SRC_QTAB,
          ram: '0,
          index: timeout_error_queue
      };

  // The first failing RAM names the record when several fail in one read.
  always_comb begin
    ram_error_rec = '{
        cause: ERR_RAM_CORRECTED,
        source: SRC_QTAB,
        ram: RAM_COUNTS,
        index: QUEUE_W'(ram_read_row)
    };
    if (|ram_uncorrectable) begin
      ram_error_rec.cause = ERR_RAM_UNCORRECTED;
      ram_error_rec.ram = ram_uncorrectable[0] ? RAM_COUNTS :
          ram_uncorrectable[1] ? RAM_HEAD : RAM_BACKLOG;
    end else begin
      ram_error_rec.ram = ram_corrected[0] ? RAM_COUNTS : ram_corrected[1] ? RAM_HEAD : RAM_BACKLOG;
    end
  end

  assign ram_error = ram_read_valid && (|{ram_corrected, ram_uncorrectable});

  assign source_valid[SRC_RAM_DECIDE] = ram_error && ram_read_decide;
  assign source_rec[SRC_RAM_DECIDE] = ram_error_rec;
  assign source_valid[SRC_RAM_EVENT] = ram_error && !ram_read_decide;
  assign source_rec[SRC_RAM_EVENT] = ram_error_rec;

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
  // Lost records
  // ---------------------------------------------------------------------------

  // The flags are registered first, because an overflowing enqueue raises
  // its record late in the update cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= source_dropped;
    end
  end

  always_comb begin
    dropped_now = '0;
    for (int source = 0; source < SOURCES; source++) begin
      dropped_now = dropped_now + SOURCE_W'(dropped_q[source]);
    end
  end

  assign dropped_sum = {1'b0, dropped_count_q} + (DROP_W + 1)'(dropped_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_count_q <= '0;
    end else if (|dropped_q) begin
      dropped_count_q <= dropped_sum[DROP_W] ? '1 : dropped_sum[DROP_W-1:0];
    end
  end

  assign dropped_count = dropped_count_q;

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
