// =============================================================================
// vhq_stats.sv
// Per-queue dequeued byte and packet counters
// =============================================================================

module vhq_stats
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_SUBS = 2048
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // charges, one per decision
    input  logic                                        port_stats_charge_valid,
    input  stats_charge_t                               port_stats_charge,
    // table access
    input  logic                                        csr_stats_ind_valid,
    input  ind_req_t                                    csr_stats_ind,
    output logic                                        stats_csr_ind_valid,
    output ind_rsp_t                                    stats_csr_ind,
    // unit registers
    input  unit_reg_req_t                               csr_stats_reg,
    output unit_reg_rsp_t                               stats_csr_reg,
    output logic                       [IRQ_CAUSES-1:0] stats_csr_irq,
    // errors
    output logic                                        stats_errlog_valid,
    output err_rec_t                                    stats_errlog_rec,
    output vhq_ram_pkg::scrub_report_t [   CLASSES-1:0] stats_integ_scrub
);

  localparam int unsigned ROW_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned QUEUES = NUM_SUBS * CLASSES;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned COUNTER_W = 2 * HALF_W;
  localparam int unsigned ENTRY_W = 2 * COUNTER_W;

  typedef enum logic [1:0] {
    OP_CHARGE = 2'd0,
    OP_READ   = 2'd1,
    OP_LOAD   = 2'd2
  } stats_op_e;

  // One queue's row: bytes in bits 63:0, packets in bits 127:64
  typedef struct packed {
    logic [COUNTER_W-1:0] packets;
    logic [COUNTER_W-1:0] bytes;
  } stats_entry_t;

  typedef struct packed {
    logic [HALF_W-1:0] packets;
    logic [HALF_W-1:0] bytes;
  } stats_half_t;

  typedef struct packed {
    logic [ROW_W-1:0]   row;
    logic [CLASS_W-1:0] cls;
  } stats_queue_t;

  typedef struct packed {
    stats_op_e        kind;
    logic             clear;
    stats_queue_t     target;
    logic [LEN_W-1:0] length;
  } stats_op_t;

  typedef struct packed {
    logic low_chain;
    logic low_forward;
    logic low_ram;
    logic high_forward;
    logic high_ram;
  } stage2_pick_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // control
  logic                                    init_done_q;
  logic         [CLASSES-1:0]              ram_init_done;
  logic                                    count_enable;
  logic                                    clear_on_read;
  logic         [       15:0]              cleared_count_q;

  // charges and requests
  logic                                    charge_take;
  logic                                    charge_valid_q;
  stats_op_t                               charge_q;
  logic                                    request_bad;
  logic                                    refuse_q;
  logic                                    sw_pending_q;
  stats_op_t                               sw_op_q;
  stats_entry_t                            sw_data_q;
  logic                                    issue_sw;

  // pipeline
  logic                                    valid0_q;
  logic                                    valid1_q;
  logic                                    valid2_q;
  logic                                    valid3_q;
  logic                                    valid4_q;
  logic                                    valid5_q;
  stats_op_t                               op0_q;
  stats_op_t                               op1_q;
  stats_op_t                               op2_q;
  stats_op_e                               kind3_q;
  logic                                    clear3_q;
  stats_queue_t                            queue3_q;
  stats_queue_t                            queue4_q;
  stats_queue_t                            queue5_q;
  stats_entry_t                            entry2_q;
  logic                                    lost2_q;
  logic                                    forward2_q;
  logic                                    chain2_q;
  stage2_pick_t [        1:0]              pick2_q;
  stats_half_t                             low3_q;
  stats_half_t                             before_low3_q;
  stats_half_t                             high_in3_q;
  logic         [        1:0]              carry3_q;
  logic                                    chain3_q;
  logic                                    lost3_q;
  stats_entry_t                            entry4_q;
  stats_entry_t                            entry5_q;

  // RAMs
  logic         [CLASSES-1:0]              ram_rd_en;
  logic         [CLASSES-1:0]              ram_wr_en;
  logic         [CLASSES-1:0][ENTRY_W-1:0] ram_rd_data;
  logic         [CLASSES-1:0]              ram_rd_uncorrectable;
  logic         [CLASSES-1:0]              ram_rd_corrected;

  // stage logic
  stats_entry_t                            read_entry;
  logic                                    read_lost;
  logic                                    forward1_from4;
  logic                                    forward1_from5;
  stats_entry_t                            entry1;
  logic                                    forward2_from4;
  logic                                    chain2;
  logic                                    lost2;
  logic                                    forward1_from3;
  logic                                    chain1_from2;
  logic                                    lost1;
  stats_half_t                             low_in2;
  stats_half_t                             high_in2;
  stats_half_t                             low2;
  logic         [        1:0]              carry2;
  stats_half_t                             high_in3;
  stats_half_t                             high3;
  stats_entry_t                            entry3;

  // answers and reports
  logic                                    answer_valid_q;
  ind_rsp_t                                answer_q;
  logic                                    report_q;
  logic         [QUEUE_W-1:0]              report_queue_q;

  // ---------------------------------------------------------------------------
  // RAMs, one per class
  // ---------------------------------------------------------------------------
  // Each class has its own RAM of one row per subscriber, so the sweep after
  // reset takes NUM_SUBS cycles and ends with the other units' sweeps.

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_ram
    assign ram_rd_en[cls] = valid0_q && (op0_q.target.cls == CLASS_W'(cls));
    assign ram_wr_en[cls] = valid4_q && (queue4_q.cls == CLASS_W'(cls));

    vhq_ram_1r1w #(
        .DEPTH (NUM_SUBS),
        .WIDTH (ENTRY_W),
        .MIRROR(0),
        .SCRUB (1)
    ) u_ram (
        .clk             (clk),
        .rst_n           (rst_n),
        .rd_en           (ram_rd_en[cls]),
        .rd_addr         (op0_q.target.row),
        .rd_data         (ram_rd_data[cls]),
        .rd_corrected    (ram_rd_corrected[cls]),
        .rd_uncorrectable(ram_rd_uncorrectable[cls]),
        .wr_en           (ram_wr_en[cls]),
        .wr_addr         (queue4_q.row),
        .wr_data         (entry4_q),
        .init_done       (ram_init_done[cls]),
        .scrub_report    (stats_integ_scrub[cls])
    );
  end

  // The wrapper writes corrected rows back by itself
  logic unused_corrected;
  assign unused_corrected = ^ram_rd_corrected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &ram_init_done;
    end
  end

  // ---------------------------------------------------------------------------
  // Charges
  // ---------------------------------------------------------------------------

  assign charge_take = port_stats_charge_valid && count_enable && init_done_q &&
      (32'(port_stats_charge.queue) < QUEUES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_q <= 1'b0;
    end else begin
      charge_valid_q <= charge_take;
    end
  end

  always_ff @(posedge clk) begin
    if (charge_take) begin
      charge_q.kind       <= OP_CHARGE;
      charge_q.clear      <= 1'b0;
      charge_q.target.row <= ROW_W'(port_stats_charge.queue >> CLASS_W);
      charge_q.target.cls <= port_stats_charge.queue[CLASS_W-1:0];
      charge_q.length     <= port_stats_charge.length;
    end
  end

  // ---------------------------------------------------------------------------
  // Table requests
  // ---------------------------------------------------------------------------
  // A request takes the next cycle without a charge. Charges come at most
  // every second cycle, so it waits one cycle at most.

  assign request_bad = (csr_stats_ind.table_id != TBL_STATS) || (32'(csr_stats_ind.row) >= QUEUES);

  assign issue_sw = sw_pending_q && !charge_valid_q && init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_pending_q <= 1'b0;
      refuse_q     <= 1'b0;
    end else begin
      refuse_q <= csr_stats_ind_valid && request_bad;
      if (csr_stats_ind_valid && !request_bad) begin
        sw_pending_q <= 1'b1;
      end else if (issue_sw) begin
        sw_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (csr_stats_ind_valid) begin
      sw_op_q.kind       <= csr_stats_ind.write ? OP_LOAD : OP_READ;
      sw_op_q.clear      <= !csr_stats_ind.write && clear_on_read;
      sw_op_q.target.row <= ROW_W'(csr_stats_ind.row >> CLASS_W);
      sw_op_q.target.cls <= csr_stats_ind.row[CLASS_W-1:0];
      sw_op_q.length     <= '0;
      sw_data_q          <= csr_stats_ind.data[ENTRY_W-1:0];
    end
  end

  logic unused_request_data;
  assign unused_request_data = ^csr_stats_ind.data[IND_DATA_W-1:ENTRY_W];

  // ---------------------------------------------------------------------------
  // Stage 0: issue and RAM read
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid0_q <= 1'b0;
    end else begin
      valid0_q <= charge_valid_q || issue_sw;
    end
  end

  always_ff @(posedge clk) begin
    if (charge_valid_q) begin
      op0_q <= charge_q;
    end else if (issue_sw) begin
      op0_q <= sw_op_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: read data and older writes
  // ---------------------------------------------------------------------------
  // A read misses the writes of the four operations ahead of it. The two that
  // are writing or have just written are forwarded here, the other two in the
  // adder stages.

  assign read_entry     = ram_rd_data[op1_q.target.cls];
  assign read_lost      = ram_rd_uncorrectable[op1_q.target.cls];
  assign forward1_from4 = valid4_q && (queue4_q == op1_q.target);
  assign forward1_from5 = valid5_q && (queue5_q == op1_q.target);

  always_comb begin
    if (forward1_from4) begin
      entry1 = entry4_q;
    end else if (forward1_from5) begin
      entry1 = entry5_q;
    end else begin
      entry1 = read_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
    end else begin
      valid1_q <= valid0_q;
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid0_q) begin
      op1_q <= op0_q;
    end
  end

  assign lost1 = read_lost && !forward1_from4 && !forward1_from5 && (op1_q.kind != OP_LOAD);
  assign forward1_from3 = valid3_q && (queue3_q == op1_q.target);
  assign chain1_from2 = valid2_q && (op2_q.target == op1_q.target);

  // The stage 2 selects are one-hot, with a copy for bytes and one for
  // packets, because they fan out to the 64-bit inputs of the adders.
  always_ff @(posedge clk) begin
    if (valid1_q) begin
      op2_q      <= op1_q;
      entry2_q   <= entry1;
      lost2_q    <= lost1;
      forward2_q <= forward1_from3;
      chain2_q   <= chain1_from2;
      for (int counter = 0; counter < 2; counter++) begin
        pick2_q[counter].low_chain    <= chain1_from2;
        pick2_q[counter].low_forward  <= !chain1_from2 && forward1_from3;
        pick2_q[counter].low_ram      <= !chain1_from2 && !forward1_from3 && !lost1;
        pick2_q[counter].high_forward <= forward1_from3;
        pick2_q[counter].high_ram     <= !forward1_from3 && !(lost1 && !chain1_from2);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: low halves
  // ---------------------------------------------------------------------------
  // A row that could not be corrected counts from zero, unless a newer value
  // of the queue reaches this stage and replaces it anyway.

  // The matches with the two operations ahead are taken a cycle early, off
  // the path into the adders.
  assign forward2_from4 = forward2_q;
  assign chain2         = chain2_q;
  assign lost2          = lost2_q && !forward2_from4 && !chain2;

  always_comb begin
    low_in2.bytes = ({HALF_W{pick2_q[0].low_chain}} & low3_q.bytes) |
        ({HALF_W{pick2_q[0].low_forward}} & entry4_q.bytes[HALF_W-1:0]) |
        ({HALF_W{pick2_q[0].low_ram}} & entry2_q.bytes[HALF_W-1:0]);
    low_in2.packets = ({HALF_W{pick2_q[1].low_chain}} & low3_q.packets) |
        ({HALF_W{pick2_q[1].low_forward}} & entry4_q.packets[HALF_W-1:0]) |
        ({HALF_W{pick2_q[1].low_ram}} & entry2_q.packets[HALF_W-1:0]);
    high_in2.bytes = ({HALF_W{pick2_q[0].high_forward}} & entry4_q.bytes[COUNTER_W-1:HALF_W]) |
        ({HALF_W{pick2_q[0].high_ram}} & entry2_q.bytes[COUNTER_W-1:HALF_W]);
    high_in2.packets = ({HALF_W{pick2_q[1].high_forward}} & entry4_q.packets[COUNTER_W-1:HALF_W]) |
        ({HALF_W{pick2_q[1].high_ram}} & entry2_q.packets[COUNTER_W-1:HALF_W]);
  end

  always_comb begin
    low2   = low_in2;
    carry2 = '0;
    unique case (op2_q.kind)
      OP_CHARGE: begin
        {carry2[0], low2.bytes}   = {1'b0, low_in2.bytes} + (HALF_W + 1)'(op2_q.length);
        {carry2[1], low2.packets} = {1'b0, low_in2.packets} + (HALF_W + 1)'(1);
      end
      OP_READ: begin
        if (op2_q.clear) begin
          low2 = '0;
        end
      end
      default: begin
        low2.bytes   = sw_data_q.bytes[HALF_W-1:0];
        low2.packets = sw_data_q.packets[HALF_W-1:0];
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid2_q) begin
      kind3_q       <= op2_q.kind;
      clear3_q      <= op2_q.clear;
      queue3_q      <= op2_q.target;
      low3_q        <= low2;
      before_low3_q <= low_in2;
      carry3_q      <= carry2;
      chain3_q      <= chain2;
      lost3_q       <= lost2;
      high_in3_q    <= high_in2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: high halves
  // ---------------------------------------------------------------------------

  always_comb begin
    if (chain3_q) begin
      high_in3.bytes   = entry4_q.bytes[COUNTER_W-1:HALF_W];
      high_in3.packets = entry4_q.packets[COUNTER_W-1:HALF_W];
    end else begin
      high_in3 = high_in3_q;
    end
  end

  always_comb begin
    high3 = high_in3;
    unique case (kind3_q)
      OP_CHARGE: begin
        high3.bytes   = high_in3.bytes + HALF_W'(carry3_q[0]);
        high3.packets = high_in3.packets + HALF_W'(carry3_q[1]);
      end
      OP_READ: begin
        if (clear3_q) begin
          high3 = '0;
        end
      end
      default: begin
        high3.bytes   = sw_data_q.bytes[COUNTER_W-1:HALF_W];
        high3.packets = sw_data_q.packets[COUNTER_W-1:HALF_W];
      end
    endcase
  end

  assign entry3.bytes   = {high3.bytes, low3_q.bytes};
  assign entry3.packets = {high3.packets, low3_q.packets};

  // ---------------------------------------------------------------------------
  // Stage 4: RAM write, then one cycle more for the read beside it
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid4_q <= 1'b0;
      valid5_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
      valid5_q <= valid4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid3_q) begin
      queue4_q <= queue3_q;
      entry4_q <= entry3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid4_q) begin
      queue5_q <= queue4_q;
      entry5_q <= entry4_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------------

  logic answer_take;
  assign answer_take = valid3_q && (kind3_q != OP_CHARGE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= refuse_q || answer_take;
    end
  end

  always_ff @(posedge clk) begin
    if (refuse_q) begin
      answer_q.error <= 1'b1;
      answer_q.data  <= '0;
    end else if (answer_take) begin
      answer_q.error <= lost3_q;
      answer_q.data  <= '0;
      if (kind3_q == OP_READ && !lost3_q) begin
        answer_q.data[ENTRY_W-1:0] <= {
          high_in3.packets, before_low3_q.packets, high_in3.bytes, before_low3_q.bytes
        };
      end
    end
  end

  assign stats_csr_ind_valid = answer_valid_q;
  assign stats_csr_ind       = answer_q;

  // ---------------------------------------------------------------------------
  // Cleared rows
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= 1'b0;
    end else begin
      report_q <= valid3_q && lost3_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_queue_q <= '0;
    end else if (valid3_q && lost3_q) begin
      report_queue_q <= QUEUE_W'(queue3_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_count_q <= '0;
    end else if (report_q && (cleared_count_q != '1)) begin
      cleared_count_q <= cleared_count_q + 1'b1;
    end
  end

  assign stats_errlog_valid      = report_q;
  assign stats_errlog_rec.cause  = ERR_STATS_CLEARED;
  assign stats_errlog_rec.source = SRC_STATS;
  assign stats_errlog_rec.ram    = '0;
  assign stats_errlog_rec.index  = report_queue_q;

  always_comb begin
    stats_csr_irq                  = '0;
    stats_csr_irq[IRQ_CAUSE_STATS] = report_q;
  end

  // ---------------------------------------------------------------------------
  // Unit registers
  // ---------------------------------------------------------------------------

  vhq_stats_regs #(
      .QUEUES(QUEUES)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_stats_reg(csr_stats_reg),
      .stats_csr_reg(stats_csr_reg),
      .cleared_count(cleared_count_q),
      .count_enable (count_enable),
      .clear_on_read(clear_on_read)
  );

endmodule
