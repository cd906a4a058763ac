// =============================================================================
// vhq_csr.sv
// AXI4-Lite register file and indirect table access
// =============================================================================

module vhq_csr
  import vhq_pkg::*;
#(
    parameter int unsigned IND_TAG_W  = 4,
    parameter int unsigned IND_DROP_W = 3,
    parameter int unsigned NUM_HEAPS  = 8
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // AXI4-Lite slave
    input  logic                                                 s_axi_awvalid,
    output logic                                                 s_axi_awready,
    input  logic          [   AXI_ADDR_W-1:0]                    s_axi_awaddr,
    input  logic                                                 s_axi_wvalid,
    output logic                                                 s_axi_wready,
    input  logic          [   AXI_DATA_W-1:0]                    s_axi_wdata,
    input  logic          [              3:0]                    s_axi_wstrb,
    output logic                                                 s_axi_bvalid,
    input  logic                                                 s_axi_bready,
    output logic          [              1:0]                    s_axi_bresp,
    input  logic                                                 s_axi_arvalid,
    output logic                                                 s_axi_arready,
    input  logic          [   AXI_ADDR_W-1:0]                    s_axi_araddr,
    output logic                                                 s_axi_rvalid,
    input  logic                                                 s_axi_rready,
    output logic          [   AXI_DATA_W-1:0]                    s_axi_rdata,
    output logic          [              1:0]                    s_axi_rresp,
    output logic                                                 irq,
    // block status
    input  logic                                                 init_done,
    output logic                                                 sched_enable,
    output logic          [        LEN_W-1:0]                    reconcile_length,
    output logic          [     CYCLES_W-1:0]                    rsp_timeout_cycles,
    // commit
    output logic                                                 csr_reconf_commit,
    input  logic                                                 reconf_csr_commit_busy,
    input  logic                                                 reconf_csr_commit_done,
    input  logic                                                 reconf_csr_commit_refused,
    input  logic                                                 active_bank,
    // indirect access, one request outstanding, routed by table
    output logic                                                 csr_ind_valid,
    output ind_req_t                                             csr_ind,
    output logic          [    IND_TAG_W-1:0]                    csr_ind_tag,
    output logic                                                 csr_ind_open,
    input  logic                                                 ind_csr_valid,
    input  ind_rsp_t                                             ind_csr,
    input  logic          [    IND_TAG_W-1:0]                    ind_csr_tag,
    input  logic          [   IND_DROP_W-1:0]                    ind_csr_dropped,
    // error records lost by the queue table before the log
    input  logic          [             15:0]                    err_dropped_count,
    // error log read side
    input  logic                                                 errlog_csr_valid,
    input  err_rec_t                                             errlog_csr_rec,
    input  logic          [        TOD_W-1:0]                    errlog_csr_time,
    input  logic          [             15:0]                    errlog_csr_count,
    input  logic          [             15:0]                    errlog_csr_overflow,
    input  logic                                                 errlog_csr_irq_error,
    input  logic                                                 errlog_csr_irq_overflow,
    output logic                                                 csr_errlog_pop,
    output logic                                                 csr_errlog_clear_overflow,
    // re-keys applied by the class selector and the group structures
    input  logic          [REKEY_COUNT_W-1:0]                    csel_csr_rekeys,
    input  logic          [REKEY_COUNT_W-1:0]                    dwrr_csr_rekeys,
    input  logic          [    NUM_HEAPS-1:0][REKEY_COUNT_W-1:0] heap_csr_rekeys,
    // registers decoded by the units, and their interrupt causes
    output unit_reg_req_t                                        csr_unit_reg,
    input  unit_reg_rsp_t                                        unit_csr_reg,
    input  logic          [   IRQ_CAUSES-1:0]                    unit_csr_irq
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam logic [AXI_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CTRL = 16'h0004;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STATUS = 16'h0008;
  localparam logic [AXI_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h000C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0010;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COMMIT = 16'h0014;
  localparam logic [AXI_ADDR_W-1:0] ADDR_RECONCILE_LEN = 16'h0018;
  localparam logic [AXI_ADDR_W-1:0] ADDR_RSP_TIMEOUT = 16'h001C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_ERRLOG_STATUS = 16'h0030;
  localparam logic [AXI_ADDR_W-1:0] ADDR_ERRLOG_POP = 16'h0034;
  localparam logic [AXI_ADDR_W-1:0] ADDR_ERRLOG_REC = 16'h0038;
  localparam logic [AXI_ADDR_W-1:0] ADDR_ERRLOG_TIME_LO = 16'h003C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_ERRLOG_TIME_HI = 16'h0040;
  localparam logic [AXI_ADDR_W-1:0] ADDR_ERRLOG_DROPPED = 16'h0044;
  localparam logic [AXI_ADDR_W-1:0] ADDR_IND_ADDR = 16'h0080;
  localparam logic [AXI_ADDR_W-1:0] ADDR_IND_CMD = 16'h0084;
  localparam logic [AXI_ADDR_W-1:0] ADDR_IND_STALE = 16'h0088;
  localparam logic [AXI_ADDR_W-1:0] ADDR_IND_DATA = 16'h0100;
  localparam logic [AXI_ADDR_W-1:0] ADDR_UNIT = 16'h0200;
  localparam logic [AXI_ADDR_W-1:0] ADDR_REKEYS = 16'h03C0;

  localparam logic [AXI_DATA_W-1:0] ID_VALUE = 32'h5648_5101;

  localparam int unsigned WORD_SEL_W = $clog2(IND_WORDS);
  localparam int unsigned IND_DATA_SPAN = IND_WORDS * AXI_DATA_W / 8;
  localparam int unsigned UNIT_SPAN = 4 << UNIT_REG_W;
  localparam int unsigned IND_TIMER_W = 8;
  localparam int unsigned TABLE_W = $bits(table_e);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned REKEY_SOURCES = NUM_HEAPS + 2;
  localparam int unsigned REKEY_LEVELS = $clog2(REKEY_SOURCES);
  localparam int unsigned REKEY_SUM_W = AXI_DATA_W + REKEY_LEVELS;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_COMMIT,
    REG_RECONCILE_LEN,
    REG_RSP_TIMEOUT,
    REG_ERRLOG_STATUS,
    REG_ERRLOG_POP,
    REG_ERRLOG_REC,
    REG_ERRLOG_TIME_LO,
    REG_ERRLOG_TIME_HI,
    REG_ERRLOG_DROPPED,
    REG_IND_ADDR,
    REG_IND_CMD,
    REG_IND_STALE,
    REG_IND_DATA,
    REG_REKEYS,
    REG_UNIT
  } reg_e;

  typedef logic [IRQ_CAUSES-1:0] irq_bits_t;

  // Bits [1:0] of an address are ignored
  function automatic reg_e decode(input logic [AXI_ADDR_W-1:2] address);
    logic [AXI_ADDR_W-1:0] word;
    word = {address, 2'b00};
    if (word == ADDR_REKEYS) begin
      return REG_REKEYS;
    end
    if (word >= ADDR_UNIT && word < ADDR_UNIT + AXI_ADDR_W'(UNIT_SPAN)) begin
      return REG_UNIT;
    end
    if (word >= ADDR_IND_DATA && word < ADDR_IND_DATA + AXI_ADDR_W'(IND_DATA_SPAN)) begin
      return REG_IND_DATA;
    end
    unique case (word)
      ADDR_ID:             return REG_ID;
      ADDR_CTRL:           return REG_CTRL;
      ADDR_STATUS:         return REG_STATUS;
      ADDR_IRQ_STATUS:     return REG_IRQ_STATUS;
      ADDR_IRQ_ENABLE:     return REG_IRQ_ENABLE;
      ADDR_COMMIT:         return REG_COMMIT;
      ADDR_RECONCILE_LEN:  return REG_RECONCILE_LEN;
      ADDR_RSP_TIMEOUT:    return REG_RSP_TIMEOUT;
      ADDR_ERRLOG_STATUS:  return REG_ERRLOG_STATUS;
      ADDR_ERRLOG_POP:     return REG_ERRLOG_POP;
      ADDR_ERRLOG_REC:     return REG_ERRLOG_REC;
      ADDR_ERRLOG_TIME_LO: return REG_ERRLOG_TIME_LO;
      ADDR_ERRLOG_TIME_HI: return REG_ERRLOG_TIME_HI;
      ADDR_ERRLOG_DROPPED: return REG_ERRLOG_DROPPED;
      ADDR_IND_ADDR:       return REG_IND_ADDR;
      ADDR_IND_CMD:        return REG_IND_CMD;
      ADDR_IND_STALE:      return REG_IND_STALE;
      default:             return REG_NONE;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Channel enable
  // ---------------------------------------------------------------------------
  // The ready outputs come up one cycle after reset is released, so no
  // transfer is taken while reset is asserted.

  logic axi_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_enable_q <= 1'b0;
    end else begin
      axi_enable_q <= 1'b1;
    end
  end

  // Byte offsets within a word are ignored
  logic unused_byte_offsets;
  assign unused_byte_offsets = ^{s_axi_awaddr[1:0], s_axi_araddr[1:0]};

  // ---------------------------------------------------------------------------
  // Write channels
  // ---------------------------------------------------------------------------

  logic                  aw_held_q;
  logic [AXI_ADDR_W-1:2] aw_addr_q;
  logic                  w_held_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [           3:0] w_strb_q;
  logic                  b_valid_q;
  logic [           1:0] b_resp_q;
  logic                  aw_take;
  logic                  w_take;
  logic                  write_fire;
  reg_e                  write_reg;
  logic [AXI_DATA_W-1:0] write_mask;
  logic [AXI_DATA_W-1:0] write_bits;

  assign s_axi_awready = axi_enable_q && !aw_held_q && !b_valid_q;
  assign s_axi_wready  = axi_enable_q && !w_held_q && !b_valid_q;
  assign aw_take       = s_axi_awvalid && s_axi_awready;
  assign w_take        = s_axi_wvalid && s_axi_wready;
  assign write_fire    = aw_held_q && w_held_q;
  assign write_reg     = decode(aw_addr_q);

  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      write_mask[byte_index*8+:8] = {8{w_strb_q[byte_index]}};
    end
  end
  assign write_bits = w_data_q & write_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
      end else if (write_fire) begin
        aw_held_q <= 1'b0;
      end

      if (w_take) begin
        w_held_q <= 1'b1;
      end else if (write_fire) begin
        w_held_q <= 1'b0;
      end

      if (write_fire) begin
        b_valid_q <= 1'b1;
      end else if (s_axi_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= s_axi_awaddr[AXI_ADDR_W-1:2];
    end
    if (w_take) begin
      w_data_q <= s_axi_wdata;
      w_strb_q <= s_axi_wstrb;
    end
    if (write_fire) begin
      b_resp_q <= (write_reg == REG_NONE || (write_reg == REG_UNIT && !unit_csr_reg.write_hit)) ?
          AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  assign s_axi_bvalid = b_valid_q;
  assign s_axi_bresp  = b_resp_q;

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------

  logic write_ctrl;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_commit;
  logic write_reconcile;
  logic write_timeout;
  logic write_errlog_pop;
  logic write_ind_addr;
  logic write_ind_cmd;
  logic write_ind_data;
  logic [WORD_SEL_W-1:0] write_word;

  assign write_ctrl       = write_fire && (write_reg == REG_CTRL);
  assign write_irq_status = write_fire && (write_reg == REG_IRQ_STATUS);
  assign write_irq_enable = write_fire && (write_reg == REG_IRQ_ENABLE);
  assign write_commit     = write_fire && (write_reg == REG_COMMIT);
  assign write_reconcile  = write_fire && (write_reg == REG_RECONCILE_LEN);
  assign write_timeout    = write_fire && (write_reg == REG_RSP_TIMEOUT);
  assign write_errlog_pop = write_fire && (write_reg == REG_ERRLOG_POP);
  assign write_ind_addr   = write_fire && (write_reg == REG_IND_ADDR);
  assign write_ind_cmd    = write_fire && (write_reg == REG_IND_CMD);
  assign write_ind_data   = write_fire && (write_reg == REG_IND_DATA);
  assign write_word       = aw_addr_q[2+:WORD_SEL_W];

  // Control registers
  logic                     sched_enable_q;
  logic      [   LEN_W-1:0] reconcile_length_q;
  logic      [CYCLES_W-1:0] rsp_timeout_q;
  irq_bits_t                irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_enable_q     <= 1'b0;
      reconcile_length_q <= LEN_MIN;
      rsp_timeout_q      <= CYCLES_W'(RSP_TIMEOUT_RESET);
      irq_enable_q       <= '0;
    end else begin
      if (write_ctrl && w_strb_q[0]) begin
        sched_enable_q <= w_data_q[0];
      end
      if (write_reconcile) begin
        reconcile_length_q <= (reconcile_length_q & ~write_mask[LEN_W-1:0]) | write_bits[LEN_W-1:0];
      end
      if (write_timeout) begin
        rsp_timeout_q <= (rsp_timeout_q & ~write_mask[CYCLES_W-1:0]) | write_bits[CYCLES_W-1:0];
      end
      if (write_irq_enable) begin
        irq_enable_q <= (irq_enable_q & ~write_mask[IRQ_CAUSES-1:0]) | write_bits[IRQ_CAUSES-1:0];
      end
    end
  end

  assign sched_enable       = sched_enable_q;
  assign reconcile_length   = reconcile_length_q;
  assign rsp_timeout_cycles = rsp_timeout_q;

  // ---------------------------------------------------------------------------
  // Commit and error-log commands
  // ---------------------------------------------------------------------------

  logic commit_q;
  logic errlog_pop_q;
  logic errlog_clear_q;
  logic commit_refused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q         <= 1'b0;
      errlog_pop_q     <= 1'b0;
      errlog_clear_q   <= 1'b0;
      commit_refused_q <= 1'b0;
    end else begin
      commit_q       <= write_commit && write_bits[0];
      errlog_pop_q   <= write_errlog_pop && write_bits[0];
      errlog_clear_q <= write_errlog_pop && write_bits[1];

      if (reconf_csr_commit_refused) begin
        commit_refused_q <= 1'b1;
      end else if (reconf_csr_commit_done) begin
        commit_refused_q <= 1'b0;
      end
    end
  end

  assign csr_reconf_commit         = commit_q;
  assign csr_errlog_pop            = errlog_pop_q;
  assign csr_errlog_clear_overflow = errlog_clear_q;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  // A cause that is raised in the cycle software clears it stays set.

  irq_bits_t irq_status_q;
  irq_bits_t irq_raise;
  irq_bits_t irq_clear;

  always_comb begin
    irq_raise                            = unit_csr_irq;
    irq_raise[IRQ_CAUSE_ERROR]           = errlog_csr_irq_error;
    irq_raise[IRQ_CAUSE_ERRLOG_OVERFLOW] = errlog_csr_irq_overflow;
    irq_raise[IRQ_CAUSE_COMMIT_DONE]     = reconf_csr_commit_done;
    irq_raise[IRQ_CAUSE_COMMIT_REFUSED]  = reconf_csr_commit_refused;
  end
  assign irq_clear = write_irq_status ? irq_bits_t'(write_bits[IRQ_CAUSES-1:0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_raise;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // ---------------------------------------------------------------------------
  // Indirect access
  // ---------------------------------------------------------------------------

  logic [  IND_ROW_W-1:0] ind_row_q;
  logic [    TABLE_W-1:0] ind_table_q;
  logic [ AXI_DATA_W-1:0] ind_data_q       [IND_WORDS];
  logic                   ind_busy_q;
  logic                   ind_done_q;
  logic                   ind_error_q;
  logic                   ind_write_q;
  logic                   ind_waiting_q;
  logic                   ind_valid_q;
  logic [IND_TIMER_W-1:0] ind_timer_q;
  logic [  IND_TAG_W-1:0] ind_tag_q;
  logic [    COUNT_W-1:0] ind_stale_q;
  logic                   ind_open;
  logic                   ind_current;
  logic [ IND_DROP_W-1:0] ind_stale;
  logic [ IND_DROP_W-1:0] ind_stale_add_q;
  logic [      COUNT_W:0] ind_stale_sum;
  logic                   ind_busy;
  logic                   ind_start;
  logic                   ind_command;
  logic                   ind_shadow_write;
  logic                   ind_hold;
  logic                   ind_issue;
  logic                   ind_timeout;
  logic                   ind_response;

  // Busy also covers the initialization sweep
  assign ind_busy = ind_busy_q || !init_done;
  assign ind_command = write_ind_cmd && (write_bits[0] || write_bits[1]);
  assign ind_start = ind_command && !ind_busy;

  // Writes of a shadow table wait here while a commit runs, so the time-out
  // only counts once the request has left.
  assign ind_shadow_write = ind_write_q && (ind_table_q <= TABLE_W'(TBL_PORT_CFG));
  assign ind_hold = ind_shadow_write && reconf_csr_commit_busy;
  assign ind_issue = ind_waiting_q && !ind_hold;

  // Every access has its own tag, and only an answer that carries it ends
  // the access. Any other answer belongs to an access that timed out.
  assign ind_open = ind_busy_q && !ind_waiting_q;
  assign ind_current = (ind_csr_tag == ind_tag_q);
  assign ind_response = ind_csr_valid && ind_open && ind_current;
  assign ind_timeout = ind_open && !ind_response && (ind_timer_q == {IND_TIMER_W{1'b1}});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_row_q     <= '0;
      ind_table_q   <= '0;
      ind_busy_q    <= 1'b0;
      ind_done_q    <= 1'b0;
      ind_error_q   <= 1'b0;
      ind_write_q   <= 1'b0;
      ind_waiting_q <= 1'b0;
      ind_valid_q   <= 1'b0;
      ind_timer_q   <= '0;
      ind_tag_q     <= '0;
    end else begin
      if (write_ind_addr) begin
        if (w_strb_q[0]) ind_row_q[7:0] <= w_data_q[7:0];
        if (w_strb_q[1]) ind_row_q[15:8] <= w_data_q[15:8];
        if (w_strb_q[2]) ind_table_q <= w_data_q[16+:TABLE_W];
      end

      ind_valid_q <= ind_issue;

      if (ind_start) begin
        ind_busy_q    <= 1'b1;
        ind_done_q    <= 1'b0;
        ind_error_q   <= 1'b0;
        ind_write_q   <= write_bits[1];
        ind_waiting_q <= 1'b1;
        ind_tag_q     <= ind_tag_q + 1'b1;
      end else begin
        if (ind_response || ind_timeout) begin
          ind_busy_q  <= 1'b0;
          ind_done_q  <= 1'b1;
          ind_error_q <= ind_timeout || ind_csr.error;
        end
        if (ind_command) begin
          ind_error_q <= 1'b1;
        end
      end

      if (ind_issue) begin
        ind_waiting_q <= 1'b0;
      end

      if (ind_issue) begin
        ind_timer_q <= '0;
      end else if (ind_busy_q && !ind_waiting_q) begin
        ind_timer_q <= ind_timer_q + 1'b1;
      end
    end
  end

  // Indirect data words, loaded by software and by read responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int word = 0; word < IND_WORDS; word++) begin
        ind_data_q[word] <= '0;
      end
    end else begin
      for (int word = 0; word < IND_WORDS; word++) begin
        if (ind_response && !ind_write_q) begin
          ind_data_q[word] <= ind_csr.data[word*AXI_DATA_W+:AXI_DATA_W];
        end else if (write_ind_data && (write_word == WORD_SEL_W'(word))) begin
          ind_data_q[word] <= (ind_data_q[word] & ~write_mask) | write_bits;
        end
      end
    end
  end

  always_comb begin
    csr_ind.table_id = table_e'(ind_table_q);
    csr_ind.row      = ind_row_q;
    csr_ind.write    = ind_write_q;
    for (int word = 0; word < IND_WORDS; word++) begin
      csr_ind.data[word*AXI_DATA_W+:AXI_DATA_W] = ind_data_q[word];
    end
  end
  assign csr_ind_valid = ind_valid_q;
  assign csr_ind_tag = ind_tag_q;
  assign csr_ind_open = ind_open;

  // Stale answers, dropped here or by the routing, saturating. They are
  // counted a cycle after they arrive, which keeps the answer path of the
  // routing out of the count adder.
  assign ind_stale = ind_csr_dropped + IND_DROP_W'(ind_csr_valid && !ind_response);
  assign ind_stale_sum = {1'b0, ind_stale_q} + (COUNT_W + 1)'(ind_stale_add_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_stale_add_q <= '0;
      ind_stale_q     <= '0;
    end else begin
      ind_stale_add_q <= ind_stale;
      if (ind_stale_add_q != '0) begin
        ind_stale_q <= ind_stale_sum[COUNT_W] ? '1 : ind_stale_sum[COUNT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Re-key count
  // ---------------------------------------------------------------------------

  // The class selector and the engines export saturating counts, which are
  // summed pairwise in a tree of one add per stage. A saturated count is at
  // least 0xFFFFFFFF on its own, so the sum saturates with it.
  logic [REKEY_LEVELS:0][REKEY_SOURCES-1:0][REKEY_SUM_W-1:0] rekey_tree_q;
  logic [AXI_DATA_W-1:0]                                     rekeys_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rekey_tree_q <= '0;
    end else begin
      rekey_tree_q[0][0] <= REKEY_SUM_W'(dwrr_csr_rekeys);
      for (int engine = 0; engine < NUM_HEAPS; engine++) begin
        rekey_tree_q[0][engine+1] <= REKEY_SUM_W'(heap_csr_rekeys[engine]);
      end
      rekey_tree_q[0][NUM_HEAPS+1] <= REKEY_SUM_W'(csel_csr_rekeys);
      for (int level = 1; level <= REKEY_LEVELS; level++) begin
        for (int node = 0; node < REKEY_SOURCES; node++) begin
          if (2 * node + 1 < REKEY_SOURCES) begin
            rekey_tree_q[level][node] <= rekey_tree_q[level-1][2*node] +
                rekey_tree_q[level-1][2*node+1];
          end else if (2 * node < REKEY_SOURCES) begin
            rekey_tree_q[level][node] <= rekey_tree_q[level-1][2*node];
          end else begin
            rekey_tree_q[level][node] <= '0;
          end
        end
      end
    end
  end

  // saturating total
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rekeys_q <= '0;
    end else begin
      rekeys_q <= (rekey_tree_q[REKEY_LEVELS][0][REKEY_SUM_W-1:AXI_DATA_W] != '0) ? '1 :
          rekey_tree_q[REKEY_LEVELS][0][AXI_DATA_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------

  logic                  ar_held_q;
  logic                  ar_unit_q;
  logic [AXI_ADDR_W-1:2] ar_addr_q;
  logic                  r_valid_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic [           1:0] r_resp_q;
  logic                  ar_take;
  reg_e                  read_reg;
  logic [AXI_DATA_W-1:0] read_data;
  logic [WORD_SEL_W-1:0] read_word;

  assign s_axi_arready = axi_enable_q && !ar_held_q && !r_valid_q;
  assign ar_take       = s_axi_arvalid && s_axi_arready;
  assign read_reg      = decode(ar_addr_q);
  assign read_word     = ar_addr_q[2+:WORD_SEL_W];

  always_comb begin
    read_data = '0;
    unique case (read_reg)
      REG_ID:             read_data = ID_VALUE;
      REG_CTRL:           read_data[0] = sched_enable_q;
      REG_STATUS: begin
        read_data[0] = init_done;
        read_data[1] = active_bank;
        read_data[2] = reconf_csr_commit_busy;
        read_data[3] = commit_refused_q;
        read_data[4] = errlog_csr_valid;
      end
      REG_IRQ_STATUS:     read_data[IRQ_CAUSES-1:0] = irq_status_q;
      REG_IRQ_ENABLE:     read_data[IRQ_CAUSES-1:0] = irq_enable_q;
      REG_RECONCILE_LEN:  read_data[LEN_W-1:0] = reconcile_length_q;
      REG_RSP_TIMEOUT:    read_data[CYCLES_W-1:0] = rsp_timeout_q;
      REG_ERRLOG_STATUS:  read_data = {errlog_csr_overflow, errlog_csr_count};
      REG_ERRLOG_REC: begin
        if (errlog_csr_valid) begin
          read_data[4:0]   = errlog_csr_rec.cause;
          read_data[11:8]  = errlog_csr_rec.source;
          read_data[15:12] = errlog_csr_rec.ram;
          read_data[29:16] = errlog_csr_rec.index;
          read_data[31]    = 1'b1;
        end
      end
      REG_ERRLOG_TIME_LO: begin
        if (errlog_csr_valid) read_data = errlog_csr_time[31:0];
      end
      REG_ERRLOG_TIME_HI: begin
        if (errlog_csr_valid) read_data = errlog_csr_time[63:32];
      end
      REG_IND_ADDR: begin
        read_data[15:0]        = ind_row_q;
        read_data[16+:TABLE_W] = ind_table_q;
      end
      REG_IND_CMD: begin
        read_data[0] = ind_busy;
        read_data[1] = ind_done_q;
        read_data[2] = ind_error_q;
      end
      REG_IND_STALE:      read_data[COUNT_W-1:0] = ind_stale_q;
      REG_ERRLOG_DROPPED: read_data[COUNT_W-1:0] = err_dropped_count;
      REG_IND_DATA:       read_data = ind_data_q[read_word];
      REG_REKEYS:         read_data = rekeys_q;
      default:            read_data = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if (ar_take) begin
        ar_held_q <= 1'b1;
      end else if (ar_held_q) begin
        ar_held_q <= 1'b0;
      end

      if (ar_held_q) begin
        r_valid_q <= 1'b1;
      end else if (s_axi_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // A unit answer is chosen by a select decoded at the address transfer, so
  // the answers, which can carry time of day, meet only the last multiplexer.
  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_addr_q <= s_axi_araddr[AXI_ADDR_W-1:2];
      ar_unit_q <= (decode(s_axi_araddr[AXI_ADDR_W-1:2]) == REG_UNIT);
    end
    if (ar_held_q) begin
      r_data_q <= ar_unit_q ? unit_csr_reg.read_data : read_data;
      r_resp_q <= (read_reg == REG_NONE || (ar_unit_q && !unit_csr_reg.read_hit)) ?
          AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit register window
  // ---------------------------------------------------------------------------
  // A unit sees a write in the cycle it fires and decodes a read address
  // while the read is held, answering in the same cycle.

  assign csr_unit_reg.write_valid = write_fire && (write_reg == REG_UNIT);
  assign csr_unit_reg.write_addr = aw_addr_q[2+:UNIT_REG_W];
  assign csr_unit_reg.write_data = w_data_q;
  assign csr_unit_reg.write_strb = w_strb_q;
  assign csr_unit_reg.read_addr = ar_addr_q[2+:UNIT_REG_W];

  assign s_axi_rvalid = r_valid_q;
  assign s_axi_rdata = r_data_q;
  assign s_axi_rresp = r_resp_q;

endmodule
