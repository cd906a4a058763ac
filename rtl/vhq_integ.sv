// =============================================================================
// vhq_integ.sv
// Integrity unit with scrub requests, counters and registers
// =============================================================================

module vhq_integ
  import vhq_pkg::*;
  import vhq_ram_pkg::*;
  import vhq_integ_pkg::*;
#(
    parameter int unsigned NUM_SUBS        = 2048,
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         init_done,
    output logic                                         integ_init_done,
    // registers and interrupts
    input  unit_reg_req_t                                csr_unit_reg,
    output unit_reg_rsp_t                                integ_csr_reg,
    output logic          [ IRQ_CAUSES-1:0]              integ_csr_irq,
    // indirect tables
    input  logic                                         csr_integ_ind_valid,
    input  ind_req_t                                     csr_integ_ind,
    output logic                                         integ_csr_ind_valid,
    output ind_rsp_t                                     integ_csr_ind,
    // records entering the error log, and the unit's own
    input  logic          [ERR_SOURCES-1:0]              err_valid,
    input  err_rec_t      [ERR_SOURCES-1:0]              err_rec,
    output logic                                         integ_errlog_valid,
    output err_rec_t                                     integ_errlog_rec,
    // service audit of the location table
    output logic          [    LIMIT_W-1:0]              integ_loc_limit,
    output logic          [  NUM_PORTS-1:0]              integ_loc_held,
    output logic                                         integ_loc_watch_valid,
    output logic          [    GROUP_W-1:0]              integ_loc_watch_group,
    // scrub reports of every state RAM
    input  scrub_report_t [ SCRUB_RAMS-1:0]              ram_integ_scrub,
    // queue table scrub
    output logic                                         integ_qtab_scrub_valid,
    input  logic                                         integ_qtab_scrub_ready,
    output logic          [      SUB_W-1:0]              integ_qtab_scrub_row,
    // watchdog inputs
    input  logic                                         port_qtab_decide_valid,
    input  logic                                         port_qtab_decide_ready,
    input  decide_t                                      port_qtab_decide,
    input  logic                                         csel_port_backlog_valid,
    input  logic          [    GROUP_W-1:0]              csel_port_backlog_group,
    input  logic          [    CLASS_W-1:0]              csel_port_backlog_cls,
    input  logic                                         csel_port_backlog_up,
    input  logic          [  NUM_PORTS-1:0]              port_xoff,
    input  logic          [  NUM_PORTS-1:0][CLASSES-1:0] pfc_pause,
    // gates and shaped groups, for the watchdog
    input  logic          [  NUM_PORTS-1:0]              gate_integ_gated = '0,
    input  logic          [  NUM_PORTS-1:0][CLASSES-1:0] gate_integ_open = '0,
    input  logic                                         shaper_integ_mark_valid = 1'b0,
    input  logic          [    GROUP_W-1:0]              shaper_integ_mark_group = '0,
    input  logic                                         shaper_integ_return_valid = 1'b0,
    input  logic          [    GROUP_W-1:0]              shaper_integ_return_group = '0
);

  localparam int unsigned PASSES_W = 16;
  localparam logic [SUB_W-1:0] LAST_SUB = SUB_W'(NUM_SUBS - 1);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // registers
  logic                                              scrub_enable_q;
  logic          [         LIMIT_W-1:0]              limit_q;
  logic          [        PASSES_W-1:0]              scrub_passes_q;
  logic          [           SUB_W-1:0]              scrub_row_q;
  logic                                              scrub_valid_q;
  logic                                              last_seen_q;
  logic          [         GROUP_W-1:0]              last_group_q;
  logic          [          LOST_W-1:0]              records_lost_q;
  logic          [        COUNTERS-1:0]              count_clear_write;
  logic          [        COUNTERS-1:0]              count_clear;
  logic          [        COUNTERS-1:0][COUNT_W-1:0] count_value;
  logic          [        COUNTERS-1:0]              count_saturated;
  logic          [      AXI_DATA_W-1:0]              write_mask;
  logic                                              write_ctrl;
  logic                                              write_limit;

  // watchdog
  logic                                              watch_init_done;
  logic                                              watch_report_valid;
  err_rec_t                                          watch_report_rec;
  logic                                              backlog_ram_valid;
  err_rec_t                                          backlog_ram_rec;
  logic                                              age_ram_valid;
  err_rec_t                                          age_ram_rec;
  logic          [                 1:0]              records_dropped;
  scrub_report_t [      SCRUB_RAMS-1:0]              scrub_report;
  scrub_report_t [SCRUB_INTEG_RAMS-1:0]              watch_scrub;
  logic                                              scrub_rec_valid;
  err_rec_t                                          scrub_rec;
  logic                                              scrub_rec_taken;
  logic                                              scrub_dropped;
  logic          [                 2:0]              records_lost_add;

  assign integ_init_done = watch_init_done;

  // ---------------------------------------------------------------------------
  // Queue table scrub requests
  // ---------------------------------------------------------------------------
  // A request stays up with its row until it is taken. Clearing the enable
  // stops the requests after the one that is waiting.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_valid_q  <= 1'b0;
      scrub_row_q    <= '0;
      scrub_passes_q <= '0;
    end else begin
      if (!scrub_valid_q || integ_qtab_scrub_ready) begin
        scrub_valid_q <= scrub_enable_q && init_done;
      end
      if (scrub_valid_q && integ_qtab_scrub_ready) begin
        scrub_row_q <= (scrub_row_q == LAST_SUB) ? '0 : scrub_row_q + 1'b1;
        if ((scrub_row_q == LAST_SUB) && (scrub_passes_q != '1)) begin
          scrub_passes_q <= scrub_passes_q + 1'b1;
        end
      end
    end
  end

  assign integ_qtab_scrub_valid = scrub_valid_q;
  assign integ_qtab_scrub_row   = scrub_row_q;

  // ---------------------------------------------------------------------------
  // Counters and interrupt causes
  // ---------------------------------------------------------------------------

  vhq_integ_count u_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .err_valid      (err_valid),
      .err_rec        (err_rec),
      .count_clear    (count_clear),
      .count_value    (count_value),
      .count_saturated(count_saturated),
      .count_irq      (integ_csr_irq)
  );

  // ---------------------------------------------------------------------------
  // Service audit inputs
  // ---------------------------------------------------------------------------
  // A port is held in a cycle with XOFF, any PFC pause or any gate closed.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_loc_held <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        integ_loc_held[port] <= port_xoff[port] || (|pfc_pause[port]) ||
            (gate_integ_gated[port] && !(&gate_integ_open[port]));
      end
    end
  end

  assign integ_loc_limit       = limit_q;
  assign integ_loc_watch_valid = watch_report_valid;
  assign integ_loc_watch_group = GROUP_W'(watch_report_rec.index);

  // ---------------------------------------------------------------------------
  // Starvation watchdog
  // ---------------------------------------------------------------------------

  vhq_integ_watch #(
      .NUM_PORTS      (NUM_PORTS),
      .GROUPS_PER_PORT(GROUPS_PER_PORT)
  ) u_watch (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .watch_init_done          (watch_init_done),
      .watchdog_limit           (limit_q),
      .decide_valid             (port_qtab_decide_valid && port_qtab_decide_ready),
      .decide_group             (port_qtab_decide.group),
      .csel_port_backlog_valid  (csel_port_backlog_valid),
      .csel_port_backlog_group  (csel_port_backlog_group),
      .csel_port_backlog_cls    (csel_port_backlog_cls),
      .csel_port_backlog_up     (csel_port_backlog_up),
      .port_xoff                (port_xoff),
      .pfc_pause                (pfc_pause),
      .gate_integ_gated         (gate_integ_gated),
      .gate_integ_open          (gate_integ_open),
      .shaper_integ_mark_valid  (shaper_integ_mark_valid),
      .shaper_integ_mark_group  (shaper_integ_mark_group),
      .shaper_integ_return_valid(shaper_integ_return_valid),
      .shaper_integ_return_group(shaper_integ_return_group),
      .watch_report_valid       (watch_report_valid),
      .watch_report_rec         (watch_report_rec),
      .backlog_ram_valid        (backlog_ram_valid),
      .backlog_ram_rec          (backlog_ram_rec),
      .age_ram_valid            (age_ram_valid),
      .age_ram_rec              (age_ram_rec),
      .watch_scrub              (watch_scrub)
  );

  logic unused_decide;
  assign unused_decide = ^{port_qtab_decide.port, port_qtab_decide.sub, port_qtab_decide.cls,
                           port_qtab_decide.length, port_qtab_decide.tier,
                           port_qtab_decide.cfg_bank};

  // ---------------------------------------------------------------------------
  // Scrub reports
  // ---------------------------------------------------------------------------

  // The unit's own RAMs report here, not through the input vector
  always_comb begin
    scrub_report = ram_integ_scrub;
    scrub_report[SCRUB_INTEG+:SCRUB_INTEG_RAMS] = watch_scrub;
  end

  logic unused_own_scrub;
  assign unused_own_scrub = ^ram_integ_scrub[SCRUB_INTEG+:SCRUB_INTEG_RAMS];

  vhq_integ_scrub u_scrub (
      .clk            (clk),
      .rst_n          (rst_n),
      .ram_scrub      (scrub_report),
      .scrub_rec_valid(scrub_rec_valid),
      .scrub_rec      (scrub_rec),
      .scrub_rec_taken(scrub_rec_taken),
      .scrub_dropped  (scrub_dropped)
  );

  // ---------------------------------------------------------------------------
  // Records of the unit
  // ---------------------------------------------------------------------------
  // One record per cycle: a watchdog report first, then the age RAM, then the
  // backlog RAM. A record that loses is counted in RECORDS_LOST. A scrub
  // record waits for a cycle without the others.

  always_comb begin
    integ_errlog_valid = watch_report_valid || age_ram_valid || backlog_ram_valid ||
        scrub_rec_valid;
    if (watch_report_valid) begin
      integ_errlog_rec = watch_report_rec;
    end else if (age_ram_valid) begin
      integ_errlog_rec = age_ram_rec;
    end else if (backlog_ram_valid) begin
      integ_errlog_rec = backlog_ram_rec;
    end else begin
      integ_errlog_rec = scrub_rec;
    end
  end

  assign scrub_rec_taken = scrub_rec_valid && !watch_report_valid && !age_ram_valid &&
      !backlog_ram_valid;

  assign records_dropped = 2'(watch_report_valid) + 2'(age_ram_valid) + 2'(backlog_ram_valid);
  assign records_lost_add = ((records_dropped > 2'd1) ? 3'(records_dropped - 2'd1) : 3'd0) +
      3'(scrub_dropped);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_lost_q <= '0;
      last_seen_q    <= 1'b0;
      last_group_q   <= '0;
    end else begin
      if ((records_lost_add != '0) && (records_lost_q != '1)) begin
        records_lost_q <= records_lost_q + LOST_W'(records_lost_add);
      end
      if (watch_report_valid) begin
        last_seen_q  <= 1'b1;
        last_group_q <= GROUP_W'(watch_report_rec.index);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Indirect tables
  // ---------------------------------------------------------------------------
  // The head-length mirror and the location bits are not built, so every
  // access to tables 22 and 23 ends with an error in the next cycle.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_csr_ind_valid <= 1'b0;
    end else begin
      integ_csr_ind_valid <= csr_integ_ind_valid;
    end
  end

  assign integ_csr_ind.error = 1'b1;
  assign integ_csr_ind.data  = '0;

  logic unused_ind;
  assign unused_ind = ^csr_integ_ind;

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------

  for (genvar byte_index = 0; byte_index < AXI_DATA_W / 8; byte_index++) begin : g_strb
    assign write_mask[8*byte_index+:8] = {8{csr_unit_reg.write_strb[byte_index]}};
  end

  assign write_ctrl = csr_unit_reg.write_valid && (csr_unit_reg.write_addr == IREG_CTRL);
  assign write_limit = csr_unit_reg.write_valid && (csr_unit_reg.write_addr == IREG_WATCHDOG_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable_q <= 1'b1;
      limit_q        <= '0;
    end else begin
      if (write_ctrl && write_mask[CTRL_QTAB_SCRUB]) begin
        scrub_enable_q <= csr_unit_reg.write_data[CTRL_QTAB_SCRUB];
      end
      if (write_limit) begin
        limit_q <= (limit_q & ~write_mask[LIMIT_W-1:0]) |
            (csr_unit_reg.write_data[LIMIT_W-1:0] & write_mask[LIMIT_W-1:0]);
      end
    end
  end

  // Writing SATURATED as 1 clears the counter and its flag. The clear is
  // registered, so the write decode stays off the counter adders.
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_clear
    assign count_clear_write[counter] = csr_unit_reg.write_valid &&
        (csr_unit_reg.write_addr == IREG_COUNT_FIRST + UNIT_REG_W'(counter)) &&
        write_mask[COUNT_SATURATED] && csr_unit_reg.write_data[COUNT_SATURATED];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_clear <= '0;
    end else begin
      count_clear <= count_clear_write;
    end
  end

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------

  function automatic logic known_register(input logic [UNIT_REG_W-1:0] address);
    return (address >= IREG_CTRL && address <= IREG_RECORDS_LOST) ||
        (address >= IREG_COUNT_FIRST && address < IREG_COUNT_FIRST + UNIT_REG_W'(COUNTERS));
  endfunction

  always_comb begin
    integ_csr_reg.write_hit = csr_unit_reg.write_valid && known_register(csr_unit_reg.write_addr);
    integ_csr_reg.read_hit  = known_register(csr_unit_reg.read_addr);
    integ_csr_reg.read_data = '0;
    unique case (csr_unit_reg.read_addr)
      IREG_CTRL:           integ_csr_reg.read_data[CTRL_QTAB_SCRUB] = scrub_enable_q;
      IREG_WATCHDOG_LIMIT: integ_csr_reg.read_data[LIMIT_W-1:0] = limit_q;
      IREG_QTAB_SCRUB: begin
        integ_csr_reg.read_data[PASSES_W-1:0] = scrub_passes_q;
        integ_csr_reg.read_data[16+:SUB_W]    = scrub_row_q;
      end
      IREG_WATCHDOG_LAST: begin
        integ_csr_reg.read_data[GROUP_W-1:0] = last_group_q;
        integ_csr_reg.read_data[31]          = last_seen_q;
      end
      IREG_RECORDS_LOST:   integ_csr_reg.read_data[LOST_W-1:0] = records_lost_q;
      default: begin
        for (int counter = 0; counter < COUNTERS; counter++) begin
          if (csr_unit_reg.read_addr == IREG_COUNT_FIRST + UNIT_REG_W'(counter)) begin
            integ_csr_reg.read_data[COUNT_W-1:0]    = count_value[counter];
            integ_csr_reg.read_data[COUNT_SATURATED] = count_saturated[counter];
          end
        end
      end
    endcase
  end

endmodule
