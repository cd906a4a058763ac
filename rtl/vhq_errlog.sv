// =============================================================================
// vhq_errlog.sv
// Error record collection, time stamps and log FIFO
// =============================================================================

module vhq_errlog
  import vhq_pkg::*;
  import vhq_ram_pkg::*;
#(
    parameter int unsigned DEPTH = 32
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic          [      TOD_W-1:0] tod_ns,
    // record inputs, one per source
    input  logic          [ERR_SOURCES-1:0] src_valid,
    input  err_rec_t      [ERR_SOURCES-1:0] src_rec,
    // register file
    output logic                            errlog_csr_valid,
    output err_rec_t                        errlog_csr_rec,
    output logic          [      TOD_W-1:0] errlog_csr_time,
    output logic          [           15:0] errlog_csr_count,
    output logic          [           15:0] errlog_csr_overflow,
    output logic                            errlog_csr_irq_error,
    output logic                            errlog_csr_irq_overflow,
    input  logic                            csr_errlog_pop,
    input  logic                            csr_errlog_clear_overflow,
    // scrub report of the log RAM
    output scrub_report_t                   errlog_integ_scrub
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned SOURCE_W = $clog2(ERR_SOURCES);
  localparam int unsigned OVERFLOW_W = 16;

  typedef struct packed {
    err_rec_t         rec;
    logic [TOD_W-1:0] time_ns;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Holding registers
  // ---------------------------------------------------------------------------

  logic   [ERR_SOURCES-1:0] hold_valid_q;
  entry_t [ERR_SOURCES-1:0] hold_entry_q;
  logic   [ERR_SOURCES-1:0] hold_drain;
  logic   [ERR_SOURCES-1:0] hold_overflow;

  // Round-robin choice of the next register to drain
  logic   [ERR_SOURCES-1:0] turn_q;
  logic   [ERR_SOURCES-1:0] at_or_after_turn;
  logic   [ERR_SOURCES-1:0] grant;
  logic                     grant_any;
  logic                     push;
  logic                     pop;
  logic   [    COUNT_W-1:0] count_q;
  entry_t                   grant_entry;

  // turn_q is one-hot, and the first full register at or after it wins
  always_comb begin
    logic seen;
    logic found;
    seen  = 1'b0;
    found = 1'b0;
    grant = '0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      seen = seen || turn_q[source];
      at_or_after_turn[source] = seen;
    end
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (!found && hold_valid_q[source] && at_or_after_turn[source]) begin
        grant[source] = 1'b1;
        found = 1'b1;
      end
    end
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (!found && hold_valid_q[source]) begin
        grant[source] = 1'b1;
        found = 1'b1;
      end
    end
    grant_any = found;
  end

  always_comb begin
    grant_entry = '0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      grant_entry |= hold_entry_q[source] & {$bits(entry_t) {grant[source]}};
    end
  end

  assign hold_overflow = src_valid & hold_valid_q & ~hold_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
      turn_q       <= ERR_SOURCES'(1);
    end else begin
      for (int source = 0; source < ERR_SOURCES; source++) begin
        if (src_valid[source]) begin
          hold_valid_q[source] <= 1'b1;
        end else if (hold_drain[source]) begin
          hold_valid_q[source] <= 1'b0;
        end
      end
      if (push) begin
        turn_q <= {grant[ERR_SOURCES-2:0], grant[ERR_SOURCES-1]};
      end
    end
  end

  // A record that finds its register full is dropped and counted
  always_ff @(posedge clk) begin
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (src_valid[source] && !hold_overflow[source]) begin
        hold_entry_q[source].rec     <= src_rec[source];
        hold_entry_q[source].time_ns <= tod_ns;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Log FIFO
  // ---------------------------------------------------------------------------
  // The oldest record sits in a head register and the others in the RAM. A
  // record goes straight to the head when nothing older is waiting. In the
  // cycle a RAM read returns, the head is taken from the read data, so the log
  // never shows empty while it holds records.

  localparam int unsigned ENTRY_W = $bits(entry_t);

  logic                 ram_init_done;
  logic                 ram_rd_en;
  logic   [ENTRY_W-1:0] ram_rd_data;
  logic                 ram_rd_corrected;
  logic                 ram_rd_uncorrectable;
  logic                 ram_wr_en;
  logic   [  PTR_W-1:0] rd_ptr_q;
  logic   [  PTR_W-1:0] wr_ptr_q;
  logic   [COUNT_W-1:0] ram_count_q;
  logic                 read_pending_q;
  logic                 head_valid_q;
  entry_t               head_q;
  logic                 head_out_valid;
  entry_t               head_out;
  logic                 head_free;
  logic                 push_to_head;

  assign head_out_valid = head_valid_q || read_pending_q;
  assign head_out       = head_valid_q ? head_q : entry_t'(ram_rd_data);
  assign pop            = csr_errlog_pop && head_out_valid;
  assign push           = grant_any && ram_init_done && ((count_q != COUNT_W'(DEPTH)) || pop);
  assign hold_drain     = push ? grant : '0;

  assign head_free      = !head_out_valid || pop;
  assign ram_rd_en      = (ram_count_q != '0) && head_free;
  assign push_to_head   = push && head_free && (ram_count_q == '0);
  assign ram_wr_en      = push && !push_to_head;

  vhq_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (ENTRY_W),
      .MIRROR(0),
      .SCRUB (1)
  ) u_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (ram_rd_en),
      .rd_addr         (rd_ptr_q),
      .rd_data         (ram_rd_data),
      .rd_corrected    (ram_rd_corrected),
      .rd_uncorrectable(ram_rd_uncorrectable),
      .wr_en           (ram_wr_en),
      .wr_addr         (wr_ptr_q),
      .wr_data         (grant_entry),
      .init_done       (ram_init_done),
      .scrub_report    (errlog_integ_scrub)
  );

  // The log keeps no record of its own RAM errors
  logic unused_ram_flags;
  assign unused_ram_flags = ram_rd_corrected ^ ram_rd_uncorrectable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q       <= '0;
      wr_ptr_q       <= '0;
      ram_count_q    <= '0;
      count_q        <= '0;
      read_pending_q <= 1'b0;
      head_valid_q   <= 1'b0;
    end else begin
      read_pending_q <= ram_rd_en;

      if (ram_rd_en) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (ram_wr_en) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_wr_en && !ram_rd_en) begin
        ram_count_q <= ram_count_q + 1'b1;
      end else if (ram_rd_en && !ram_wr_en) begin
        ram_count_q <= ram_count_q - 1'b1;
      end

      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end

      if (push_to_head || (read_pending_q && !pop)) begin
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_to_head) begin
      head_q <= grant_entry;
    end else if (read_pending_q && !pop) begin
      head_q <= entry_t'(ram_rd_data);
    end
  end

  assign errlog_csr_valid = head_out_valid;
  assign errlog_csr_rec   = head_out.rec;
  assign errlog_csr_time  = head_out.time_ns;
  assign errlog_csr_count = 16'(count_q);

  // ---------------------------------------------------------------------------
  // Overflow count and interrupt causes
  // ---------------------------------------------------------------------------

  logic [OVERFLOW_W-1:0] overflow_q;
  logic [    SOURCE_W:0] overflow_new;
  logic [  OVERFLOW_W:0] overflow_sum;
  logic [OVERFLOW_W-1:0] overflow_base;
  logic                  irq_error_q;
  logic                  irq_overflow_q;

  always_comb begin
    overflow_new = '0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      overflow_new = overflow_new + (SOURCE_W + 1)'(hold_overflow[source]);
    end
  end

  assign overflow_base = csr_errlog_clear_overflow ? '0 : overflow_q;
  assign overflow_sum  = {1'b0, overflow_base} + (OVERFLOW_W + 1)'(overflow_new);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q     <= '0;
      irq_error_q    <= 1'b0;
      irq_overflow_q <= 1'b0;
    end else begin
      overflow_q     <= overflow_sum[OVERFLOW_W] ? '1 : overflow_sum[OVERFLOW_W-1:0];
      irq_error_q    <= push;
      irq_overflow_q <= |hold_overflow;
    end
  end

  assign errlog_csr_overflow     = overflow_q;
  assign errlog_csr_irq_error    = irq_error_q;
  assign errlog_csr_irq_overflow = irq_overflow_q;

endmodule
