// =============================================================================
// tb_regs.sv
// Register file, error log and configuration bank testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_regs
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_SUBS        = 32,
    parameter int unsigned NUM_PORTS       = 4,
    parameter int unsigned GROUPS_PER_PORT = 16
);

  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT;
  localparam int unsigned SUB_BITS = $bits(sub_cfg_t);
  localparam int unsigned GROUP_BITS = $bits(group_cfg_t);
  localparam int unsigned PROFILE_BITS = $bits(class_profile_t);
  localparam int unsigned PORT_BITS = $bits(port_cfg_t);
  localparam int unsigned ROW_WORDS = (PROFILE_BITS + 31) / 32;
  localparam int unsigned ROW_BITS = ROW_WORDS * 32;
  localparam int unsigned UNIT_SOURCES = 5;
  localparam int unsigned IND_TAG_W = 4;
  localparam int unsigned IND_DROP_W = 4;
  localparam int unsigned REKEY_HEAPS = 8;

  // Register offsets
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] CTRL = 16'h0004;
  localparam logic [15:0] STATUS = 16'h0008;
  localparam logic [15:0] IRQ_STATUS = 16'h000C;
  localparam logic [15:0] IRQ_ENABLE = 16'h0010;
  localparam logic [15:0] COMMIT = 16'h0014;
  localparam logic [15:0] RECONCILE_LEN = 16'h0018;
  localparam logic [15:0] RSP_TIMEOUT = 16'h001C;
  localparam logic [15:0] ERRLOG_STATUS = 16'h0030;
  localparam logic [15:0] ERRLOG_POP = 16'h0034;
  localparam logic [15:0] ERRLOG_REC = 16'h0038;
  localparam logic [15:0] ERRLOG_TIME_LO = 16'h003C;
  localparam logic [15:0] ERRLOG_TIME_HI = 16'h0040;
  localparam logic [15:0] ERRLOG_DROPPED = 16'h0044;
  localparam logic [15:0] IND_ADDR = 16'h0080;
  localparam logic [15:0] IND_CMD = 16'h0084;
  localparam logic [15:0] IND_STALE = 16'h0088;
  localparam logic [15:0] IND_DATA = 16'h0100;
  localparam logic [15:0] REKEYS = 16'h03C0;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // ---------------------------------------------------------------------------
  // Clock, reset and time of day
  // ---------------------------------------------------------------------------

  logic             clk;
  logic             rst_n;
  logic [TOD_W-1:0] tod_ns;
  int               errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_ns <= 64'h0000_0001_FFFF_FF00;
    end else begin
      tod_ns <= tod_ns + 64'd3;
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic                                                  s_axi_awvalid;
  logic                                                  s_axi_awready;
  logic           [  AXI_ADDR_W-1:0]                     s_axi_awaddr;
  logic                                                  s_axi_wvalid;
  logic                                                  s_axi_wready;
  logic           [  AXI_DATA_W-1:0]                     s_axi_wdata;
  logic           [             3:0]                     s_axi_wstrb;
  logic                                                  s_axi_bvalid;
  logic                                                  s_axi_bready;
  logic           [             1:0]                     s_axi_bresp;
  logic                                                  s_axi_arvalid;
  logic                                                  s_axi_arready;
  logic           [  AXI_ADDR_W-1:0]                     s_axi_araddr;
  logic                                                  s_axi_rvalid;
  logic                                                  s_axi_rready;
  logic           [  AXI_DATA_W-1:0]                     s_axi_rdata;
  logic           [             1:0]                     s_axi_rresp;
  logic                                                  irq;

  logic                                                  init_done;
  logic                                                  sched_enable;
  logic           [       LEN_W-1:0]                     reconcile_length;
  logic           [    CYCLES_W-1:0]                     rsp_timeout_cycles;
  logic                                                  csr_reconf_commit;
  logic                                                  reconf_csr_commit_busy;
  logic                                                  reconf_csr_commit_done;
  logic                                                  reconf_csr_commit_refused;
  logic                                                  active_bank;
  logic                                                  csr_ind_valid;
  ind_req_t                                              csr_ind;
  logic           [   IND_TAG_W-1:0]                     csr_ind_tag;
  logic                                                  csr_ind_open;
  logic           [   IND_TAG_W-1:0]                     ind_csr_tag;
  logic           [  IND_DROP_W-1:0]                     ind_csr_dropped;
  logic           [            15:0]                     err_dropped_count;
  logic           [            31:0]                     csel_csr_rekeys;
  logic           [            31:0]                     dwrr_csr_rekeys;
  logic           [ REKEY_HEAPS-1:0][              31:0] heap_csr_rekeys;
  logic                                                  csr_qtab_ind_valid;
  logic                                                  csr_csel_ind_valid;
  logic                                                  csr_dwrr_ind_valid;
  logic                                                  csr_port_ind_valid;
  logic                                                  ind_csr_valid;
  ind_rsp_t                                              ind_csr;
  logic                                                  errlog_csr_valid;
  err_rec_t                                              errlog_csr_rec;
  logic           [       TOD_W-1:0]                     errlog_csr_time;
  logic           [            15:0]                     errlog_csr_count;
  logic           [            15:0]                     errlog_csr_overflow;
  logic                                                  errlog_csr_irq_error;
  logic                                                  errlog_csr_irq_overflow;
  logic                                                  csr_errlog_pop;
  logic                                                  csr_errlog_clear_overflow;

  logic                                                  csel_reconf_subcfg_rd_en;
  logic                                                  csel_reconf_subcfg_bank;
  logic           [       SUB_W-1:0]                     csel_reconf_subcfg_sub;
  sub_cfg_t                                              reconf_csel_subcfg;
  logic                                                  port_reconf_grpcfg_rd_en;
  logic                                                  port_reconf_grpcfg_bank;
  logic           [     GROUP_W-1:0]                     port_reconf_grpcfg_group;
  group_cfg_t                                            reconf_port_grpcfg;
  class_profile_t [             1:0][CLASS_PROFILES-1:0] reconf_class_profile;
  port_cfg_t      [             1:0][     NUM_PORTS-1:0] reconf_port_cfg;
  logic           [             1:0]                     port_reconf_bank_busy;
  logic                                                  csr_reconf_ind_valid;
  logic                                                  reconf_csr_ind_valid;
  ind_rsp_t                                              reconf_csr_ind;
  logic                                                  reconf_errlog_valid;
  err_rec_t                                              reconf_errlog_rec;
  logic                                                  reconf_init_done;

  logic           [ ERR_SOURCES-1:0]                     src_valid;
  err_rec_t       [ ERR_SOURCES-1:0]                     src_rec;
  logic           [UNIT_SOURCES-1:0]                     tb_src_valid;
  err_rec_t       [UNIT_SOURCES-1:0]                     tb_src_rec;

  vhq_csr #(
      .IND_TAG_W (IND_TAG_W),
      .IND_DROP_W(IND_DROP_W),
      .NUM_HEAPS (REKEY_HEAPS)
  ) u_csr (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axi_awvalid            (s_axi_awvalid),
      .s_axi_awready            (s_axi_awready),
      .s_axi_awaddr             (s_axi_awaddr),
      .s_axi_wvalid             (s_axi_wvalid),
      .s_axi_wready             (s_axi_wready),
      .s_axi_wdata              (s_axi_wdata),
      .s_axi_wstrb              (s_axi_wstrb),
      .s_axi_bvalid             (s_axi_bvalid),
      .s_axi_bready             (s_axi_bready),
      .s_axi_bresp              (s_axi_bresp),
      .s_axi_arvalid            (s_axi_arvalid),
      .s_axi_arready            (s_axi_arready),
      .s_axi_araddr             (s_axi_araddr),
      .s_axi_rvalid             (s_axi_rvalid),
      .s_axi_rready             (s_axi_rready),
      .s_axi_rdata              (s_axi_rdata),
      .s_axi_rresp              (s_axi_rresp),
      .irq                      (irq),
      .init_done                (init_done),
      .sched_enable             (sched_enable),
      .reconcile_length         (reconcile_length),
      .rsp_timeout_cycles       (rsp_timeout_cycles),
      .csr_reconf_commit        (csr_reconf_commit),
      .reconf_csr_commit_busy   (reconf_csr_commit_busy),
      .reconf_csr_commit_done   (reconf_csr_commit_done),
      .reconf_csr_commit_refused(reconf_csr_commit_refused),
      .active_bank              (active_bank),
      .csr_ind_valid            (csr_ind_valid),
      .csr_ind                  (csr_ind),
      .csr_ind_tag              (csr_ind_tag),
      .csr_ind_open             (csr_ind_open),
      .ind_csr_valid            (ind_csr_valid),
      .ind_csr                  (ind_csr),
      .ind_csr_tag              (ind_csr_tag),
      .ind_csr_dropped          (ind_csr_dropped),
      .err_dropped_count        (err_dropped_count),
      .errlog_csr_valid         (errlog_csr_valid),
      .errlog_csr_rec           (errlog_csr_rec),
      .errlog_csr_time          (errlog_csr_time),
      .errlog_csr_count         (errlog_csr_count),
      .errlog_csr_overflow      (errlog_csr_overflow),
      .errlog_csr_irq_error     (errlog_csr_irq_error),
      .errlog_csr_irq_overflow  (errlog_csr_irq_overflow),
      .csr_errlog_pop           (csr_errlog_pop),
      .csr_errlog_clear_overflow(csr_errlog_clear_overflow),
      .csel_csr_rekeys          (csel_csr_rekeys),
      .dwrr_csr_rekeys          (dwrr_csr_rekeys),
      .heap_csr_rekeys          (heap_csr_rekeys),
      .csr_unit_reg             (),
      .unit_csr_reg             ('0),
      .unit_csr_irq             ('0)
  );

  vhq_errlog u_errlog (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tod_ns                   (tod_ns),
      .src_valid                (src_valid),
      .src_rec                  (src_rec),
      .errlog_csr_valid         (errlog_csr_valid),
      .errlog_csr_rec           (errlog_csr_rec),
      .errlog_csr_time          (errlog_csr_time),
      .errlog_csr_count         (errlog_csr_count),
      .errlog_csr_overflow      (errlog_csr_overflow),
      .errlog_csr_irq_error     (errlog_csr_irq_error),
      .errlog_csr_irq_overflow  (errlog_csr_irq_overflow),
      .csr_errlog_pop           (csr_errlog_pop),
      .csr_errlog_clear_overflow(csr_errlog_clear_overflow)
  );

  vhq_reconf #(
      .NUM_SUBS       (NUM_SUBS),
      .NUM_PORTS      (NUM_PORTS),
      .GROUPS_PER_PORT(GROUPS_PER_PORT)
  ) u_reconf (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .reconf_init_done         (reconf_init_done),
      .active_bank              (active_bank),
      .csel_reconf_subcfg_rd_en (csel_reconf_subcfg_rd_en),
      .csel_reconf_subcfg_bank  (csel_reconf_subcfg_bank),
      .csel_reconf_subcfg_sub   (csel_reconf_subcfg_sub),
      .reconf_csel_subcfg       (reconf_csel_subcfg),
      .port_reconf_grpcfg_rd_en (port_reconf_grpcfg_rd_en),
      .port_reconf_grpcfg_bank  (port_reconf_grpcfg_bank),
      .port_reconf_grpcfg_group (port_reconf_grpcfg_group),
      .reconf_port_grpcfg       (reconf_port_grpcfg),
      .reconf_class_profile     (reconf_class_profile),
      .reconf_port_cfg          (reconf_port_cfg),
      .port_reconf_bank_busy    (port_reconf_bank_busy),
      .csr_reconf_commit        (csr_reconf_commit),
      .reconf_csr_commit_busy   (reconf_csr_commit_busy),
      .reconf_csr_commit_done   (reconf_csr_commit_done),
      .reconf_csr_commit_refused(reconf_csr_commit_refused),
      .csr_reconf_ind_valid     (csr_reconf_ind_valid),
      .csr_reconf_ind           (csr_ind),
      .reconf_csr_ind_valid     (reconf_csr_ind_valid),
      .reconf_csr_ind           (reconf_csr_ind),
      .reconf_errlog_valid      (reconf_errlog_valid),
      .reconf_errlog_rec        (reconf_errlog_rec)
  );

  assign init_done = reconf_init_done;

  always_comb begin
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (source == int'(SRC_RECONF)) begin
        src_valid[source] = reconf_errlog_valid;
        src_rec[source]   = reconf_errlog_rec;
      end else begin
        src_valid[source] = tb_src_valid[(source>int'(SRC_RECONF))?source-1 : source];
        src_rec[source]   = tb_src_rec[(source>int'(SRC_RECONF))?source-1 : source];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Indirect routing and stand-in units
  // ---------------------------------------------------------------------------
  // The queue table (TBL_COUNTS to TBL_TRACKER) and the class selector
  // (TBL_CLASS_ROW) are stand-ins that answer after a set delay, or when
  // released. The DWRR engine and the port stage never answer, so their
  // tables time out. Tables past TBL_GROUP_STATE have no unit.

  localparam logic [IND_DATA_W-1:0] STUB_PATTERN = {IND_WORDS{32'hC0DE_5A5A}};
  localparam int STUBS = 2;
  localparam int STUB_QTAB = 0;
  localparam int STUB_CSEL = 1;
  localparam int STUB_WEDGED = -1;

  logic     [STUBS-1:0] stub_req;
  logic     [STUBS-1:0] stub_busy_q;
  logic     [STUBS-1:0] stub_rsp_valid;
  ind_rsp_t [STUBS-1:0] stub_rsp;
  int                   stub_due_q     [STUBS];
  ind_req_t             stub_req_q     [STUBS];
  // Delay in cycles, or STUB_WEDGED to wait for stub_release
  int                   stub_delay     [STUBS];
  // Answer at this cycle instead, when it is later than the delay
  int                   stub_due_at    [STUBS];
  logic     [STUBS-1:0] stub_release;
  int                   stub_answers   [STUBS];
  int                   cycle_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
    end else begin
      cycle_count <= cycle_count + 1;
    end
  end

  function automatic logic [IND_DATA_W-1:0] stub_data(input int stub, input int row);
    return STUB_PATTERN ^ IND_DATA_W'(row) ^ (IND_DATA_W'(stub + 1) << 24);
  endfunction

  assign stub_req[STUB_QTAB] = csr_qtab_ind_valid;
  assign stub_req[STUB_CSEL] = csr_csel_ind_valid;

  for (genvar stub = 0; stub < STUBS; stub++) begin : g_stub
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stub_busy_q[stub]    <= 1'b0;
        stub_rsp_valid[stub] <= 1'b0;
        stub_answers[stub]   <= 0;
      end else begin
        stub_rsp_valid[stub] <= 1'b0;
        if (stub_req[stub]) begin
          if (stub_busy_q[stub]) fail($sformatf("stand-in %0d given a request while busy", stub));
          stub_busy_q[stub] <= 1'b1;
          stub_req_q[stub]  <= csr_ind;
          if (stub_delay[stub] == STUB_WEDGED) begin
            stub_due_q[stub] <= -1;
          end else begin
            stub_due_q[stub] <= (stub_due_at[stub] > cycle_count + stub_delay[stub]) ?
                stub_due_at[stub] : cycle_count + stub_delay[stub];
          end
        end else if (stub_busy_q[stub] && (stub_release[stub] || stub_due_q[stub] == cycle_count)) begin
          stub_busy_q[stub] <= 1'b0;
          stub_rsp_valid[stub] <= 1'b1;
          stub_answers[stub] <= stub_answers[stub] + 1;
          stub_rsp[stub].error <= 1'b0;
          stub_rsp[stub].data <= stub_req_q[stub].write ? '0 : stub_data(
              stub, int'(stub_req_q[stub].row)
          );
        end
      end
    end
  end

  vhq_ind_route #(
      .IND_TAG_W(IND_TAG_W)
  ) u_route (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_ind_valid       (csr_ind_valid),
      .csr_ind_table       (csr_ind.table_id),
      .csr_ind_tag         (csr_ind_tag),
      .csr_ind_open        (csr_ind_open),
      .ind_csr_valid       (ind_csr_valid),
      .ind_csr             (ind_csr),
      .ind_csr_tag         (ind_csr_tag),
      .ind_csr_dropped     (ind_csr_dropped),
      .csr_qtab_ind_valid  (csr_qtab_ind_valid),
      .qtab_csr_ind_valid  (stub_rsp_valid[STUB_QTAB]),
      .qtab_csr_ind        (stub_rsp[STUB_QTAB]),
      .csr_csel_ind_valid  (csr_csel_ind_valid),
      .csel_csr_ind_valid  (stub_rsp_valid[STUB_CSEL]),
      .csel_csr_ind        (stub_rsp[STUB_CSEL]),
      .csr_dwrr_ind_valid  (csr_dwrr_ind_valid),
      .dwrr_csr_ind_valid  (1'b0),
      .dwrr_csr_ind        ('0),
      .csr_port_ind_valid  (csr_port_ind_valid),
      .port_csr_ind_valid  (1'b0),
      .port_csr_ind        ('0),
      .csr_reconf_ind_valid(csr_reconf_ind_valid),
      .reconf_csr_ind_valid(reconf_csr_ind_valid),
      .reconf_csr_ind      (reconf_csr_ind),
      .csr_shaper_ind_valid(),
      .shaper_csr_ind_valid(1'b0),
      .shaper_csr_ind      ('0),
      .csr_gate_ind_valid  (),
      .gate_csr_ind_valid  (1'b0),
      .gate_csr_ind        ('0),
      .csr_stats_ind_valid (),
      .stats_csr_ind_valid (1'b0),
      .stats_csr_ind       ('0),
      .csr_integ_ind_valid (),
      .integ_csr_ind_valid (1'b0),
      .integ_csr_ind       ('0),
      .csr_mode_ind_valid  (),
      .mode_csr_ind_valid  (1'b0),
      .mode_csr_ind        ('0)
  );

  // ---------------------------------------------------------------------------
  // Reference tables, indexed by physical bank
  // ---------------------------------------------------------------------------

  logic [    SUB_BITS-1:0] ref_sub    [2][      NUM_SUBS];
  logic [  GROUP_BITS-1:0] ref_group  [2][    NUM_GROUPS];
  logic [PROFILE_BITS-1:0] ref_profile[2][CLASS_PROFILES];
  logic [   PORT_BITS-1:0] ref_port   [2][     NUM_PORTS];

  function automatic int unsigned table_rows(input table_e table_id);
    unique case (table_id)
      TBL_SUB_CFG, TBL_SUB_CFG_ACT:          return NUM_SUBS;
      TBL_GROUP_CFG, TBL_GROUP_CFG_ACT:      return NUM_GROUPS;
      TBL_CLASS_PROFILE, TBL_CLASS_PROF_ACT: return CLASS_PROFILES;
      default:                               return NUM_PORTS;
    endcase
  endfunction

  function automatic int unsigned table_bits(input table_e table_id);
    unique case (table_id)
      TBL_SUB_CFG, TBL_SUB_CFG_ACT:          return SUB_BITS;
      TBL_GROUP_CFG, TBL_GROUP_CFG_ACT:      return GROUP_BITS;
      TBL_CLASS_PROFILE, TBL_CLASS_PROF_ACT: return PROFILE_BITS;
      default:                               return PORT_BITS;
    endcase
  endfunction

  function automatic logic [ROW_BITS-1:0] ref_row(input int bank, input table_e table_id,
                                                  input int row);
    unique case (table_id)
      TBL_SUB_CFG, TBL_SUB_CFG_ACT:          return ROW_BITS'(ref_sub[bank][row]);
      TBL_GROUP_CFG, TBL_GROUP_CFG_ACT:      return ROW_BITS'(ref_group[bank][row]);
      TBL_CLASS_PROFILE, TBL_CLASS_PROF_ACT: return ROW_BITS'(ref_profile[bank][row]);
      default:                               return ROW_BITS'(ref_port[bank][row]);
    endcase
  endfunction

  task automatic ref_store(input int bank, input table_e table_id, input int row,
                           input logic [ROW_BITS-1:0] value);
    unique case (table_id)
      TBL_SUB_CFG:       ref_sub[bank][row] = value[SUB_BITS-1:0];
      TBL_GROUP_CFG:     ref_group[bank][row] = value[GROUP_BITS-1:0];
      TBL_CLASS_PROFILE: ref_profile[bank][row] = value[PROFILE_BITS-1:0];
      default:           ref_port[bank][row] = value[PORT_BITS-1:0];
    endcase
  endtask

  task automatic ref_clear();
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < NUM_SUBS; row++) ref_sub[bank][row] = '0;
      for (int row = 0; row < NUM_GROUPS; row++) ref_group[bank][row] = '0;
      for (int row = 0; row < CLASS_PROFILES; row++) ref_profile[bank][row] = '0;
      for (int row = 0; row < NUM_PORTS; row++) ref_port[bank][row] = '0;
    end
  endtask

  // After a commit completes, the new shadow holds the new active bank
  task automatic ref_copy(input int active);
    for (int row = 0; row < NUM_SUBS; row++) ref_sub[1-active][row] = ref_sub[active][row];
    for (int row = 0; row < NUM_GROUPS; row++) ref_group[1-active][row] = ref_group[active][row];
    for (int row = 0; row < CLASS_PROFILES; row++) begin
      ref_profile[1-active][row] = ref_profile[active][row];
    end
    for (int row = 0; row < NUM_PORTS; row++) ref_port[1-active][row] = ref_port[active][row];
  endtask

  function automatic logic [ROW_BITS-1:0] random_row(input int unsigned bits);
    logic [ROW_BITS-1:0] value;
    for (int word = 0; word < ROW_WORDS; word++) value[word*32+:32] = $urandom;
    return value & ((ROW_BITS'(1) << bits) - 1'b1);
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  task automatic fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endtask

  task automatic expect_eq(input string what, input logic [63:0] seen, input logic [63:0] want);
    if (seen !== want) fail($sformatf("%s: got %h, expected %h", what, seen, want));
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Lite master
  // ---------------------------------------------------------------------------
  // Driven at the falling edge. A handshake seen there completes at the next
  // rising edge.

  int max_delay = 2;

  task automatic idle_master();
    s_axi_awvalid = 1'b0;
    s_axi_awaddr  = '0;
    s_axi_wvalid  = 1'b0;
    s_axi_wdata   = '0;
    s_axi_wstrb   = '0;
    s_axi_bready  = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_araddr  = '0;
    s_axi_rready  = 1'b0;
  endtask

  task automatic send_aw(input logic [15:0] addr, input int delay);
    repeat (delay) @(negedge clk);
    s_axi_awvalid = 1'b1;
    s_axi_awaddr  = addr;
    while (!s_axi_awready) @(negedge clk);
    @(negedge clk);
    s_axi_awvalid = 1'b0;
    s_axi_awaddr  = 16'($urandom);
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input int delay);
    repeat (delay) @(negedge clk);
    s_axi_wvalid = 1'b1;
    s_axi_wdata  = data;
    s_axi_wstrb  = strb;
    while (!s_axi_wready) @(negedge clk);
    @(negedge clk);
    s_axi_wvalid = 1'b0;
    s_axi_wdata  = $urandom;
  endtask

  task automatic take_b(output logic [1:0] resp, input int delay);
    while (!s_axi_bvalid) @(negedge clk);
    repeat (delay) @(negedge clk);
    s_axi_bready = 1'b1;
    resp = s_axi_bresp;
    @(negedge clk);
    s_axi_bready = 1'b0;
  endtask

  task automatic axi_write_full(input logic [15:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, input int aw_delay, input int w_delay,
                                input int b_delay, output logic [1:0] resp);
    fork
      send_aw(addr, aw_delay);
      send_w(data, strb, w_delay);
      take_b(resp, b_delay);
    join
  endtask

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input logic [1:0] want = OKAY);
    logic [1:0] resp;
    axi_write_full(addr, data, strb, $urandom_range(max_delay), $urandom_range(max_delay),
                   $urandom_range(max_delay), resp);
    expect_eq($sformatf("bresp %h", addr), 64'(resp), 64'(want));
  endtask

  task automatic axi_read_full(input logic [15:0] addr, input int ar_delay, input int r_delay,
                               output logic [31:0] data, output logic [1:0] resp);
    repeat (ar_delay) @(negedge clk);
    s_axi_arvalid = 1'b1;
    s_axi_araddr  = addr;
    while (!s_axi_arready) @(negedge clk);
    @(negedge clk);
    s_axi_arvalid = 1'b0;
    s_axi_araddr  = 16'($urandom);
    while (!s_axi_rvalid) @(negedge clk);
    repeat (r_delay) @(negedge clk);
    s_axi_rready = 1'b1;
    data = s_axi_rdata;
    resp = s_axi_rresp;
    @(negedge clk);
    s_axi_rready = 1'b0;
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          input logic [1:0] want = OKAY);
    logic [1:0] resp;
    axi_read_full(addr, $urandom_range(max_delay), $urandom_range(max_delay), data, resp);
    expect_eq($sformatf("rresp %h", addr), 64'(resp), 64'(want));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] want);
    logic [31:0] data;
    axi_read(addr, data);
    expect_eq($sformatf("read %h", addr), 64'(data), 64'(want));
  endtask

  // ---------------------------------------------------------------------------
  // Indirect access
  // ---------------------------------------------------------------------------

  task automatic ind_wait(output logic error);
    logic [31:0] cmd;
    do axi_read(IND_CMD, cmd); while (cmd[0]);
    if (!cmd[1]) fail("indirect access ended without DONE");
    error = cmd[2];
  endtask

  task automatic ind_write(input table_e table_id, input int row, input logic [ROW_BITS-1:0] value,
                           output logic error);
    for (int word = 0; word < ROW_WORDS; word++)
      axi_write(IND_DATA + 16'(4 * word), value[word*32+:32]);
    axi_write(IND_ADDR, {11'd0, table_id, 16'(row)});
    axi_write(IND_CMD, 32'h2);
    ind_wait(error);
  endtask

  task automatic ind_read(input table_e table_id, input int row, output logic [ROW_BITS-1:0] value,
                          output logic error);
    logic [31:0] data;
    axi_write(IND_ADDR, {11'd0, table_id, 16'(row)});
    axi_write(IND_CMD, 32'h1);
    ind_wait(error);
    for (int word = 0; word < ROW_WORDS; word++) begin
      axi_read(IND_DATA + 16'(4 * word), data);
      value[word*32+:32] = data;
    end
  endtask

  // Shadow write that also updates the reference
  // Rows staged since the last clear, which differ between the banks
  bit sub_staged  [  NUM_SUBS];
  bit group_staged[NUM_GROUPS];

  task automatic stage(input table_e table_id, input int row, input logic [ROW_BITS-1:0] value);
    logic error;
    ind_write(table_id, row, value, error);
    if (error) fail($sformatf("staging table %0d row %0d answered ERROR", table_id, row));
    ref_store(1 - int'(active_bank), table_id, row, value);
    if (table_id == TBL_SUB_CFG) sub_staged[row] = 1'b1;
    if (table_id == TBL_GROUP_CFG) group_staged[row] = 1'b1;
  endtask

  task automatic check_row(input table_e table_id, input int row);
    logic [ROW_BITS-1:0] value;
    logic                error;
    int                  bank;
    bank = (table_id >= TBL_SUB_CFG_ACT) ? int'(active_bank) : 1 - int'(active_bank);
    ind_read(table_id, row, value, error);
    if (error) fail($sformatf("read of table %0d row %0d answered ERROR", table_id, row));
    expect_eq($sformatf("table %0d row %0d low", table_id, row), value[63:0], ref_row(
              bank, table_id, row) [63:0]);
    expect_eq($sformatf("table %0d row %0d high", table_id, row), 64'(value >> 64), 64'(ref_row(
              bank, table_id, row) >> 64));
  endtask

  // ---------------------------------------------------------------------------
  // Unit read ports and operations in flight
  // ---------------------------------------------------------------------------
  // Each stand-in operation captures the active bank when it starts and reads
  // with it until it ends. Reads come at most every other cycle.

  localparam int OPS = 8;

  logic           units_on = 1'b0;
  // Stand-ins stay idle until the first reset has been applied
  logic           models_on = 1'b0;
  // Keeps a bank marked in use, as a long operation on it would
  logic [    1:0] hold_bank_busy = '0;
  logic [OPS-1:0] op_live;
  logic [OPS-1:0] op_bank;
  int             op_left             [OPS];
  logic           lane;
  logic           csel_check_q;
  logic           csel_bank_q;
  int             csel_row_q;
  logic           port_check_q;
  logic           port_bank_q;
  int             port_row_q;
  int             unit_reads;

  always @(negedge clk) begin
    int pick;
    if (!rst_n || !models_on) begin
      op_live = '0;
      lane = 1'b0;
      csel_reconf_subcfg_rd_en = 1'b0;
      port_reconf_grpcfg_rd_en = 1'b0;
      csel_check_q = 1'b0;
      port_check_q = 1'b0;
    end else begin
      // Check last cycle's reads
      if (csel_check_q) begin
        expect_eq("subscriber read port", 64'(reconf_csel_subcfg),
                  64'(ref_sub[csel_bank_q][csel_row_q]));
        expect_eq("subscriber read port high", 64'(reconf_csel_subcfg >> 64),
                  64'(ref_sub[csel_bank_q][csel_row_q] >> 64));
        unit_reads++;
      end
      if (port_check_q) begin
        expect_eq("group read port", 64'(reconf_port_grpcfg),
                  64'(ref_group[port_bank_q][port_row_q]));
      end

      // Operations
      for (int op = 0; op < OPS; op++) begin
        if (op_live[op]) begin
          op_left[op]--;
          if (op_left[op] <= 0) op_live[op] = 1'b0;
        end else if (units_on && init_done && $urandom_range(7) == 0) begin
          op_live[op] = 1'b1;
          op_bank[op] = active_bank;
          op_left[op] = $urandom_range(40, 4);
        end
      end

      // Reads on alternate cycles, for a live operation's bank
      lane = !lane;
      csel_reconf_subcfg_rd_en = 1'b0;
      port_reconf_grpcfg_rd_en = 1'b0;
      csel_check_q = 1'b0;
      port_check_q = 1'b0;
      pick = $urandom_range(OPS - 1);
      if (lane && op_live[pick]) begin
        if ($urandom_range(3) != 0) begin
          csel_reconf_subcfg_rd_en = 1'b1;
          csel_reconf_subcfg_bank = op_bank[pick];
          csel_row_q = $urandom_range(NUM_SUBS - 1);
          csel_reconf_subcfg_sub = SUB_W'(csel_row_q);
          csel_bank_q = op_bank[pick];
          csel_check_q = 1'b1;
        end
        if ($urandom_range(3) != 0) begin
          port_reconf_grpcfg_rd_en = 1'b1;
          port_reconf_grpcfg_bank = op_bank[pick];
          port_row_q = $urandom_range(NUM_GROUPS - 1);
          port_reconf_grpcfg_group = GROUP_W'(port_row_q);
          port_bank_q = op_bank[pick];
          port_check_q = 1'b1;
        end
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      port_reconf_bank_busy[bank] = hold_bank_busy[bank];
      for (int op = 0; op < OPS; op++) begin
        if (op_live[op] && op_bank[op] == bank[0]) port_reconf_bank_busy[bank] = 1'b1;
      end
    end
  end

  // Flat tables of the active bank match the reference at all times
  logic flat_check_on = 1'b0;

  always @(negedge clk) begin
    if (rst_n && init_done && flat_check_on) begin
      for (int row = 0; row < CLASS_PROFILES; row++) begin
        if (reconf_class_profile[active_bank][row] !== ref_profile[active_bank][row]) begin
          fail($sformatf("active class profile %0d differs", row));
        end
      end
      for (int row = 0; row < NUM_PORTS; row++) begin
        if (reconf_port_cfg[active_bank][row] !== ref_port[active_bank][row]) begin
          fail($sformatf("active port configuration %0d differs", row));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error sources
  // ---------------------------------------------------------------------------

  task automatic clear_sources();
    tb_src_valid = '0;
    for (int source = 0; source < UNIT_SOURCES; source++) tb_src_rec[source] = '0;
  endtask

  function automatic int source_slot(input err_source_e source);
    return (source > SRC_RECONF) ? int'(source) - 1 : int'(source);
  endfunction

  function automatic err_rec_t random_rec(input err_source_e source);
    err_rec_t rec;
    rec.cause  = err_cause_e'($urandom_range(9, 1));
    rec.source = source;
    rec.ram    = 4'($urandom);
    rec.index  = QUEUE_W'($urandom);
    return rec;
  endfunction

  // Pulses one record and returns the time of day it is stamped with
  task automatic raise(input err_source_e source, input err_rec_t rec,
                       output logic [TOD_W-1:0] stamp);
    tb_src_valid[source_slot(source)] = 1'b1;
    tb_src_rec[source_slot(source)] = rec;
    stamp = tod_ns;
    @(negedge clk);
    tb_src_valid[source_slot(source)] = 1'b0;
  endtask

  function automatic logic [31:0] rec_word(input err_rec_t rec);
    logic [31:0] word;
    word        = '0;
    word[4:0]   = rec.cause;
    word[11:8]  = rec.source;
    word[15:12] = rec.ram;
    word[29:16] = rec.index;
    word[31]    = 1'b1;
    return word;
  endfunction

  task automatic expect_head(input err_rec_t rec, input logic [TOD_W-1:0] stamp);
    expect_read(ERRLOG_REC, rec_word(rec));
    expect_read(ERRLOG_TIME_LO, stamp[31:0]);
    expect_read(ERRLOG_TIME_HI, stamp[63:32]);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and start
  // ---------------------------------------------------------------------------

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_master();
    clear_sources();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    ref_clear();
  endtask

  task automatic wait_init();
    logic [31:0] status;
    do axi_read(STATUS, status); while (!status[0]);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Reset values, read and write, W1C, read-only and write-only behaviour
  task automatic test_registers();
    logic [31:0] data;
    logic [1:0] resp;
    logic [15:0] unmapped[10] = '{
        16'h0020,
        16'h002C,
        16'h0048,
        16'h007C,
        16'h008C,
        16'h00FC,
        16'h0180,
        16'h0200,
        16'h8000,
        16'hFFFC
    };

    // Reset values
    expect_read(ID, 32'h5648_5101);
    expect_read(CTRL, 32'h0);
    expect_read(IRQ_STATUS, 32'h0);
    expect_read(IRQ_ENABLE, 32'h0);
    expect_read(COMMIT, 32'h0);
    expect_read(RECONCILE_LEN, 32'd64);
    expect_read(RSP_TIMEOUT, 32'd1024);
    expect_read(ERRLOG_STATUS, 32'h0);
    expect_read(ERRLOG_POP, 32'h0);
    expect_read(ERRLOG_REC, 32'h0);
    expect_read(ERRLOG_TIME_LO, 32'h0);
    expect_read(ERRLOG_TIME_HI, 32'h0);
    expect_read(ERRLOG_DROPPED, 32'h0);
    expect_read(IND_ADDR, 32'h0);
    expect_read(IND_STALE, 32'h0);
    for (int word = 0; word < IND_WORDS; word++) expect_read(IND_DATA + 16'(4 * word), 32'h0);
    wait_init();
    expect_read(STATUS, 32'h1);
    expect_read(IND_CMD, 32'h0);

    // Read and write registers keep only their defined bits
    axi_write(CTRL, 32'hFFFF_FFFF);
    expect_read(CTRL, 32'h1);
    if (!sched_enable) fail("sched_enable not driven");
    axi_write(CTRL, 32'h0);
    expect_read(CTRL, 32'h0);
    axi_write(IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_read(IRQ_ENABLE, 32'hFFFF);
    axi_write(IRQ_ENABLE, 32'h0);
    axi_write(RECONCILE_LEN, 32'hFFFF_FFFF);
    expect_read(RECONCILE_LEN, 32'h3FFF);
    expect_eq("reconcile_length", 64'(reconcile_length), 64'h3FFF);
    axi_write(RECONCILE_LEN, 32'd1500);
    expect_read(RECONCILE_LEN, 32'd1500);
    axi_write(RSP_TIMEOUT, 32'hABCD_1234);
    expect_read(RSP_TIMEOUT, 32'h1234);
    expect_eq("rsp_timeout_cycles", 64'(rsp_timeout_cycles), 64'h1234);
    axi_write(IND_ADDR, 32'hFFFF_FFFF);
    expect_read(IND_ADDR, 32'h001F_FFFF);
    for (int word = 0; word < IND_WORDS; word++) begin
      axi_write(IND_DATA + 16'(4 * word), 32'h1000_0001 * (word + 1));
    end
    for (int word = 0; word < IND_WORDS; word++) begin
      expect_read(IND_DATA + 16'(4 * word), 32'h1000_0001 * (word + 1));
    end

    // Partial strobes write only their bytes
    axi_write(RSP_TIMEOUT, 32'h0000_5600, 4'b0010);
    expect_read(RSP_TIMEOUT, 32'h5634);
    axi_write(IND_DATA, 32'hAABB_CCDD, 4'b1010);
    expect_read(IND_DATA, 32'hAA00_CC01);
    axi_write(CTRL, 32'h1, 4'b0000);
    expect_read(CTRL, 32'h0);

    // Read-only registers ignore writes
    axi_write(ID, 32'h0);
    expect_read(ID, 32'h5648_5101);
    axi_write(STATUS, 32'hFFFF_FFFF);
    expect_read(STATUS, 32'h1);
    axi_write(ERRLOG_STATUS, 32'hFFFF_FFFF);
    expect_read(ERRLOG_STATUS, 32'h0);
    axi_write(ERRLOG_REC, 32'hFFFF_FFFF);
    axi_write(ERRLOG_TIME_LO, 32'hFFFF_FFFF);
    axi_write(ERRLOG_TIME_HI, 32'hFFFF_FFFF);
    expect_read(ERRLOG_REC, 32'h0);
    axi_write(IND_STALE, 32'hFFFF_FFFF);
    expect_read(IND_STALE, 32'h0);

    // The queue table's count of lost records is passed through
    err_dropped_count = 16'hA5C3;
    expect_read(ERRLOG_DROPPED, 32'hA5C3);
    axi_write(ERRLOG_DROPPED, 32'h0);
    expect_read(ERRLOG_DROPPED, 32'hA5C3);
    err_dropped_count = 16'hFFFF;
    expect_read(ERRLOG_DROPPED, 32'hFFFF);
    err_dropped_count = '0;

    // The re-key counts of the class selector and the engines are summed,
    // saturating
    dwrr_csr_rekeys = 32'd5;
    heap_csr_rekeys[REKEY_HEAPS-1] = 32'd7;
    csel_csr_rekeys = 32'd3;
    repeat (8) @(negedge clk);
    expect_read(REKEYS, 32'd15);
    axi_write(REKEYS, 32'h0);
    expect_read(REKEYS, 32'd15);
    heap_csr_rekeys[0] = 32'hFFFF_FFF5;
    repeat (8) @(negedge clk);
    expect_read(REKEYS, 32'hFFFF_FFFF);
    csel_csr_rekeys = '0;
    dwrr_csr_rekeys = '0;
    heap_csr_rekeys = '0;

    // Write-only registers read zero
    axi_write(ERRLOG_POP, 32'h0);
    expect_read(ERRLOG_POP, 32'h0);
    expect_read(COMMIT, 32'h0);

    // W1C: set causes by the error log, clear them one at a time
    axi_write(IRQ_ENABLE, 32'h1);
    begin
      logic [TOD_W-1:0] stamp;
      raise(SRC_QTAB, random_rec(SRC_QTAB), stamp);
    end
    repeat (4) @(negedge clk);
    if (!irq) fail("irq low with ERROR enabled and set");
    expect_read(IRQ_STATUS, 32'h1);
    axi_write(IRQ_STATUS, 32'h0);
    expect_read(IRQ_STATUS, 32'h1);
    axi_write(IRQ_STATUS, 32'h1, 4'b0000);
    expect_read(IRQ_STATUS, 32'h1);
    axi_write(IRQ_ENABLE, 32'h0);
    @(negedge clk);
    if (irq) fail("irq high with causes disabled");
    axi_write(IRQ_ENABLE, 32'h1);
    axi_write(IRQ_STATUS, 32'hFFFF_FFFE);
    expect_read(IRQ_STATUS, 32'h1);
    axi_write(IRQ_STATUS, 32'h1);
    expect_read(IRQ_STATUS, 32'h0);
    @(negedge clk);
    if (irq) fail("irq high after W1C");
    axi_write(ERRLOG_POP, 32'h1);
    expect_read(ERRLOG_STATUS, 32'h0);

    // Unmapped addresses
    foreach (unmapped[index]) begin
      logic [15:0] addr;
      addr = unmapped[index];
      axi_read(addr, data, SLVERR);
      expect_eq("unmapped read data", 64'(data), 64'h0);
      axi_write(addr, 32'hFFFF_FFFF, 4'hF, SLVERR);
    end
    expect_read(CTRL, 32'h0);

    // Byte offsets inside a word address the word
    expect_read(ID + 16'h2, 32'h5648_5101);
    resp = OKAY;
  endtask

  // Channel orders, backpressure and overlapping read and write
  task automatic test_axi();
    logic [31:0] data;
    logic [ 1:0] resp;
    wait_init();
    for (int trial = 0; trial < 60; trial++) begin
      int          aw_delay;
      int          w_delay;
      logic [31:0] value;
      unique case (trial % 3)
        0: begin
          aw_delay = 0;
          w_delay  = 0;
        end
        1: begin
          aw_delay = 0;
          w_delay  = $urandom_range(5, 1);
        end
        default: begin
          aw_delay = $urandom_range(5, 1);
          w_delay  = 0;
        end
      endcase
      value = $urandom;
      axi_write_full(IND_DATA + 16'(4 * (trial % IND_WORDS)), value, 4'hF, aw_delay, w_delay,
                     $urandom_range(6), resp);
      expect_eq("bresp", 64'(resp), 64'(OKAY));
      axi_read_full(IND_DATA + 16'(4 * (trial % IND_WORDS)), $urandom_range(3), $urandom_range(6),
                    data, resp);
      expect_eq("read back", 64'(data), 64'(value));
    end

    // A read and a write in progress together, each with backpressure
    for (int trial = 0; trial < 40; trial++) begin
      logic [31:0] old_value;
      logic [31:0] new_value;
      logic [31:0] seen;
      logic [ 1:0] write_resp;
      logic [ 1:0] read_resp;
      axi_read(RECONCILE_LEN, old_value);
      new_value = 32'($urandom_range(16383));
      fork
        axi_write_full(RECONCILE_LEN, new_value, 4'hF, $urandom_range(3), $urandom_range(3),
                       $urandom_range(8), write_resp);
        axi_read_full(RSP_TIMEOUT, $urandom_range(3), $urandom_range(8), seen, read_resp);
      join
      expect_eq("parallel bresp", 64'(write_resp), 64'(OKAY));
      expect_eq("parallel rresp", 64'(read_resp), 64'(OKAY));
      expect_read(RECONCILE_LEN, new_value);
    end

    // Read and write of one register in the same cycle return the old value
    for (int trial = 0; trial < 8; trial++) begin
      logic [31:0] seen;
      logic [ 1:0] write_resp;
      logic [ 1:0] read_resp;
      axi_write(RSP_TIMEOUT, 32'h1111 * trial);
      fork
        axi_write_full(RSP_TIMEOUT, 32'h2222, 4'hF, 0, 0, 0, write_resp);
        axi_read_full(RSP_TIMEOUT, 0, 0, seen, read_resp);
      join
      expect_eq("same-cycle read", 64'(seen), 64'(32'h1111 * trial));
      expect_read(RSP_TIMEOUT, 32'h2222);
    end
  endtask

  // Indirect access to every configuration table and to other units
  task automatic test_indirect();
    logic [ROW_BITS-1:0] value;
    logic error;
    logic [31:0] cmd;
    table_e shadow_tables[4] = '{TBL_SUB_CFG, TBL_GROUP_CFG, TBL_CLASS_PROFILE, TBL_PORT_CFG};

    // Busy until initialization ends, and a command then is refused
    axi_read(IND_CMD, cmd);
    if (!init_done) begin
      expect_eq("busy before init", 64'(cmd[0]), 64'h1);
      axi_write(IND_CMD, 32'h1);
      axi_read(IND_CMD, cmd);
      if (!init_done) expect_eq("command before init", 64'(cmd[2:0]), 64'h5);
    end
    wait_init();
    units_on = 1'b1;

    foreach (shadow_tables[index]) begin
      table_e table_id;
      int     rows;
      table_id = shadow_tables[index];
      rows = table_rows(table_id);
      for (int trial = 0; trial < 6; trial++) begin
        int row;
        row = (trial == 0) ? 0 : (trial == 1) ? rows - 1 : $urandom_range(rows - 1);
        stage(table_id, row, random_row(table_bits(table_id)));
        check_row(table_id, row);
        check_row(table_e'(table_id + 4), row);
      end

      // Write to the active table, and rows out of range
      ind_write(table_e'(table_id + 4), 0, '1, error);
      expect_eq("write to active table", 64'(error), 64'h1);
      check_row(table_e'(table_id + 4), 0);
      ind_write(table_id, rows, '1, error);
      expect_eq("write past the last row", 64'(error), 64'h1);
      ind_read(table_id, rows, value, error);
      expect_eq("read past the last row", 64'(error), 64'h1);
    end

    // Another unit's table answers with its own data
    ind_read(TBL_COUNTS, 5, value, error);
    expect_eq("unit table error", 64'(error), 64'h0);
    expect_eq("unit table data", value[63:0], 64'(stub_data(STUB_QTAB, 5)));

    // A table without a unit times out with ERROR
    begin
      int start;
      axi_write(IND_ADDR, {11'd0, TBL_GROUP_STATE, 16'd1});
      start = $time;
      axi_write(IND_CMD, 32'h1);
      ind_wait(error);
      expect_eq("time-out error", 64'(error), 64'h1);
      if (($time - start) / 10 < 256) fail("time-out came early");
    end

    // A command while busy is ignored and sets ERROR
    axi_write(IND_ADDR, {11'd0, TBL_GROUP_STATE, 16'd1});
    axi_write(IND_CMD, 32'h1);
    axi_write(IND_CMD, 32'h2);
    axi_read(IND_CMD, cmd);
    expect_eq("command while busy", 64'(cmd[2:0]), 64'h5);
    ind_wait(error);
    expect_eq("error kept", 64'(error), 64'h1);
    check_row(TBL_SUB_CFG, 0);
    units_on = 1'b0;
  endtask

  // Error log order, stamps, pop, overflow and interrupts
  task automatic test_errlog();
    err_rec_t                recs   [$];
    logic        [TOD_W-1:0] stamps [$];
    logic        [     31:0] data;
    logic        [TOD_W-1:0] stamp;
    err_rec_t                rec;
    err_source_e             sources[5] = '{SRC_QTAB, SRC_CSEL, SRC_DWRR, SRC_PORT, SRC_CSR};

    // A record in the first cycle after reset waits for the log to clear
    rec = random_rec(SRC_CSEL);
    raise(SRC_CSEL, rec, stamp);
    recs.push_back(rec);
    stamps.push_back(stamp);
    wait_init();
    axi_write(IRQ_ENABLE, 32'h3);

    // Records from all sources, spaced, come out in arrival order
    for (int count = 1; count < 20; count++) begin
      err_source_e source;
      source = sources[$urandom_range(4)];
      rec = random_rec(source);
      raise(source, rec, stamp);
      recs.push_back(rec);
      stamps.push_back(stamp);
      repeat ($urandom_range(3)) @(negedge clk);
    end
    repeat (4) @(negedge clk);
    expect_read(ERRLOG_STATUS, 32'd20);
    expect_read(STATUS, {27'd0, 1'b1, 3'd0, 1'b1} | (32'(active_bank) << 1));
    expect_read(IRQ_STATUS, 32'h1);
    if (!irq) fail("irq low after records");
    while (recs.size() > 0) begin
      expect_head(recs.pop_front(), stamps.pop_front());
      axi_write(ERRLOG_POP, 32'h1);
    end
    expect_read(ERRLOG_STATUS, 32'd0);
    expect_read(ERRLOG_REC, 32'd0);
    axi_write(ERRLOG_POP, 32'h1);
    expect_read(ERRLOG_STATUS, 32'd0);

    // Pops meeting reads of the head: a read returns the old or the new head
    for (int count = 0; count < 12; count++) begin
      rec = random_rec(SRC_PORT);
      raise(SRC_PORT, rec, stamp);
      recs.push_back(rec);
      stamps.push_back(stamp);
    end
    repeat (4) @(negedge clk);
    for (int count = 0; count < 11; count++) begin
      logic [31:0] seen;
      logic [ 1:0] write_resp;
      logic [ 1:0] read_resp;
      fork
        axi_write_full(ERRLOG_POP, 32'h1, 4'hF, 0, 0, 0, write_resp);
        axi_read_full(ERRLOG_REC, $urandom_range(3), 0, seen, read_resp);
      join
      if (seen != rec_word(recs[0]) && seen != rec_word(recs[1])) begin
        fail($sformatf("head read during pop: %h", seen));
      end
      void'(recs.pop_front());
      void'(stamps.pop_front());
    end
    expect_head(recs.pop_front(), stamps.pop_front());
    axi_write(ERRLOG_POP, 32'h1);
    expect_read(ERRLOG_STATUS, 32'd0);

    // Records raised in one cycle are all kept
    for (int source = 0; source < UNIT_SOURCES; source++) begin
      tb_src_valid[source] = 1'b1;
      tb_src_rec[source]   = random_rec(sources[source]);
    end
    @(negedge clk);
    clear_sources();
    repeat (8) @(negedge clk);
    expect_read(ERRLOG_STATUS, 32'd5);
    begin
      logic [UNIT_SOURCES-1:0] seen;
      seen = '0;
      repeat (5) begin
        axi_read(ERRLOG_REC, data);
        for (int source = 0; source < UNIT_SOURCES; source++) begin
          if (data[11:8] == sources[source]) seen[source] = 1'b1;
        end
        axi_write(ERRLOG_POP, 32'h1);
      end
      expect_eq("one record per source", 64'(seen), 64'h1F);
    end

    // Fill the log, then overflow the holding registers
    axi_write(IRQ_STATUS, 32'hF);
    for (int count = 0; count < 32; count++) begin
      rec = random_rec(SRC_DWRR);
      raise(SRC_DWRR, rec, stamp);
      recs.push_back(rec);
      stamps.push_back(stamp);
    end
    repeat (3) @(negedge clk);
    expect_read(ERRLOG_STATUS, 32'd32);
    expect_read(IRQ_STATUS, 32'h1);
    rec = random_rec(SRC_DWRR);
    raise(SRC_DWRR, rec, stamp);
    recs.push_back(rec);
    stamps.push_back(stamp);
    raise(SRC_DWRR, random_rec(SRC_DWRR), stamp);
    tb_src_valid = '1;
    @(negedge clk);
    tb_src_valid = '0;
    @(negedge clk);
    expect_read(ERRLOG_STATUS, {16'd2, 16'd32});
    expect_read(IRQ_STATUS, 32'h3);

    // Held records follow the others once there is room
    while (recs.size() > 1) begin
      expect_head(recs.pop_front(), stamps.pop_front());
      axi_write(ERRLOG_POP, 32'h1);
    end
    axi_read(ERRLOG_STATUS, data);
    expect_eq("entries after drain", 64'(data[15:0]), 64'd5);
    expect_eq("overflow after drain", 64'(data[31:16]), 64'd2);
    begin
      logic found;
      found = 1'b0;
      repeat (5) begin
        axi_read(ERRLOG_REC, data);
        if (data == rec_word(recs[0])) begin
          found = 1'b1;
          expect_read(ERRLOG_TIME_LO, stamps[0][31:0]);
        end
        axi_write(ERRLOG_POP, 32'h1);
      end
      if (!found) fail("held record lost");
      void'(recs.pop_front());
      void'(stamps.pop_front());
    end

    // Clear the count, then saturate it
    axi_write(ERRLOG_POP, 32'h2);
    expect_read(ERRLOG_STATUS, 32'd0);
    for (int count = 0; count < 32; count++) raise(SRC_QTAB, random_rec(SRC_QTAB), stamp);
    tb_src_valid = '1;
    repeat (13200) @(negedge clk);
    tb_src_valid = '0;
    @(negedge clk);
    expect_read(ERRLOG_STATUS, {16'hFFFF, 16'd32});
    axi_write(ERRLOG_POP, 32'h3);
    expect_read(ERRLOG_STATUS, {16'h0, 16'd32});
    axi_write(IRQ_STATUS, 32'hF);
    axi_write(IRQ_ENABLE, 32'h0);
  endtask

  // Stage, commit under register traffic, check banks after the copy
  task automatic commit_and_wait(input logic expect_refused, input logic traffic = 1'b0);
    logic [31:0] data;
    int          old_bank;
    old_bank = int'(active_bank);
    axi_write(COMMIT, 32'h1);
    fork
      begin
        do axi_read(STATUS, data); while (data[2]);
      end
      begin
        // Register writes while the commit runs
        if (traffic) begin
          for (int count = 0; count < 20; count++) begin
            axi_write(RECONCILE_LEN, 32'(64 + count));
            axi_write(IND_DATA + 16'(4 * (count % IND_WORDS)), $urandom);
          end
        end
      end
    join
    axi_read(IRQ_STATUS, data);
    if (expect_refused) begin
      expect_eq("refused cause", 64'(data[3:2]), 64'h2);
      expect_eq("bank kept", 64'(active_bank), 64'(old_bank));
    end else begin
      expect_eq("done cause", 64'(data[3:2]), 64'h1);
      expect_eq("bank swapped", 64'(active_bank), 64'(1 - old_bank));
      ref_copy(int'(active_bank));
    end
    axi_read(STATUS, data);
    expect_eq("COMMIT_REFUSED status", 64'(data[3]), 64'(expect_refused));
    axi_write(IRQ_STATUS, 32'hC);
  endtask

  task automatic stage_random(input int count);
    table_e shadow_tables[4] = '{TBL_SUB_CFG, TBL_GROUP_CFG, TBL_CLASS_PROFILE, TBL_PORT_CFG};
    repeat (count) begin
      table_e table_id;
      table_id = shadow_tables[$urandom_range(3)];
      stage(table_id, $urandom_range(table_rows(table_id) - 1), random_row(table_bits(table_id)));
    end
  endtask

  // Large tables are sampled
  localparam int SUB_STEP = (NUM_SUBS > 64) ? NUM_SUBS / 32 + 1 : 1;

  task automatic check_all_rows();
    for (int row = 0; row < NUM_SUBS; row += SUB_STEP) begin
      check_row(TBL_SUB_CFG_ACT, row);
      check_row(TBL_SUB_CFG, row);
    end
    for (int row = 0; row < NUM_GROUPS; row += 3) begin
      check_row(TBL_GROUP_CFG_ACT, row);
      check_row(TBL_GROUP_CFG, row);
    end
    for (int row = 0; row < CLASS_PROFILES; row++) begin
      check_row(TBL_CLASS_PROF_ACT, row);
      check_row(TBL_CLASS_PROFILE, row);
    end
    for (int row = 0; row < NUM_PORTS; row++) begin
      check_row(TBL_PORT_CFG_ACT, row);
      check_row(TBL_PORT_CFG, row);
    end
  endtask

  task automatic test_commit();
    logic [31:0] data;
    logic        error;
    wait_init();
    units_on      = 1'b1;
    flat_check_on = 1'b1;
    axi_write(IRQ_ENABLE, 32'h4);

    for (int round = 0; round < 4; round++) begin
      stage_random(30);

      // Commit while other registers are written and read
      commit_and_wait(1'b0, 1'b1);
      expect_read(RECONCILE_LEN, 32'd83);
      check_all_rows();
    end

    // Indirect reads of rows that both banks agree on, during a commit
    for (int round = 0; round < 3; round++) begin
      int reads;
      sub_staged   = '{default: 1'b0};
      group_staged = '{default: 1'b0};
      stage_random(12);
      axi_write(COMMIT, 32'h1);
      reads = 0;
      do begin
        int     row;
        table_e table_id;
        if ($urandom_range(1) == 0) begin
          table_id = ($urandom_range(1) == 0) ? TBL_SUB_CFG : TBL_SUB_CFG_ACT;
          row = $urandom_range(NUM_SUBS - 1);
          if (!sub_staged[row]) check_row(table_id, row);
        end else begin
          table_id = ($urandom_range(1) == 0) ? TBL_GROUP_CFG : TBL_GROUP_CFG_ACT;
          row = $urandom_range(NUM_GROUPS - 1);
          if (!group_staged[row]) check_row(table_id, row);
        end
        reads++;
        axi_read(STATUS, data);
      end while (data[2]);
      ref_copy(int'(active_bank));
      axi_write(IRQ_STATUS, 32'hF);
      check_all_rows();
    end

    // A shadow write during a commit is held until the copy ends
    begin
      logic [ROW_BITS-1:0] value;
      int                  row;
      row   = $urandom_range(NUM_SUBS - 1);
      value = random_row(SUB_BITS);
      axi_write(IND_DATA, value[31:0]);
      axi_write(IND_DATA + 16'd4, value[63:32]);
      axi_write(IND_DATA + 16'd8, value[95:64]);
      axi_write(IND_ADDR, {11'd0, TBL_SUB_CFG, 16'(row)});
      axi_write(COMMIT, 32'h1);
      axi_write(IND_CMD, 32'h2);
      axi_read(STATUS, data);
      if (data[2]) begin
        axi_read(IND_CMD, data);
        expect_eq("held write busy", 64'(data[0]), 64'h1);
      end
      ind_wait(error);
      expect_eq("held write error", 64'(error), 64'h0);
      axi_read(STATUS, data);
      expect_eq("commit over", 64'(data[2]), 64'h0);
      ref_copy(int'(active_bank));
      ref_store(1 - int'(active_bank), TBL_SUB_CFG, row, value);
      axi_write(IRQ_STATUS, 32'hF);
      check_row(TBL_SUB_CFG, row);
      check_row(TBL_SUB_CFG_ACT, row);
    end

    if (unit_reads == 0) fail("no unit reads were checked");
    units_on = 1'b0;
  endtask

  // Backdoor damage to both copies of a row. Tables small enough for flops
  // are reached through the flop model's mem.
  localparam bit BACKDOOR = (NUM_SUBS * 96 <= 4096) && (NUM_GROUPS * 41 <= 4096);

  if (BACKDOOR) begin : g_backdoor
    task automatic flip_sub(input int bank, input int row);
      for (int copy = 0; copy < 2; copy++) begin
        int bit0;
        bit0 = $urandom_range(39);
        if (bank == 0) begin
          if (copy == 0) begin
            u_reconf.u_sub_ram.g_bank[0].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[row][bit0] ^= 1'b1;
            u_reconf.u_sub_ram.g_bank[0].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[row][bit0+1] ^= 1'b1;
          end else begin
            u_reconf.u_sub_ram.g_bank[0].u_ram.g_copy[1].u_array.g_flops.u_flops.mem[row][bit0] ^= 1'b1;
            u_reconf.u_sub_ram.g_bank[0].u_ram.g_copy[1].u_array.g_flops.u_flops.mem[row][bit0+1] ^= 1'b1;
          end
        end else begin
          if (copy == 0) begin
            u_reconf.u_sub_ram.g_bank[1].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[row][bit0] ^= 1'b1;
            u_reconf.u_sub_ram.g_bank[1].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[row][bit0+1] ^= 1'b1;
          end else begin
            u_reconf.u_sub_ram.g_bank[1].u_ram.g_copy[1].u_array.g_flops.u_flops.mem[row][bit0] ^= 1'b1;
            u_reconf.u_sub_ram.g_bank[1].u_ram.g_copy[1].u_array.g_flops.u_flops.mem[row][bit0+1] ^= 1'b1;
          end
        end
      end
    endtask

    task automatic flip_group(input int bank, input int row);
      int bit0;
      bit0 = $urandom_range(30);
      if (bank == 0) begin
        u_reconf.u_group_ram.g_bank[0].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[row][bit0+:2] ^= 2'b11;
        u_reconf.u_group_ram.g_bank[0].u_ram.g_copy[1].u_array.g_flops.u_flops.mem[row][bit0+:2] ^= 2'b11;
      end else begin
        u_reconf.u_group_ram.g_bank[1].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[row][bit0+:2] ^= 2'b11;
        u_reconf.u_group_ram.g_bank[1].u_ram.g_copy[1].u_array.g_flops.u_flops.mem[row][bit0+:2] ^= 2'b11;
      end
    endtask
    task automatic flip_sub_once(input int bank, input int row);
      if (bank == 0)
        u_reconf.u_sub_ram.g_bank[0].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[row][7] ^= 1'b1;
      else u_reconf.u_sub_ram.g_bank[1].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[row][7] ^= 1'b1;
    endtask
  end else begin : g_backdoor
    task automatic flip_sub_once(input int bank, input int row);
      fail($sformatf("no backdoor for bank %0d row %0d at this size", bank, row));
    endtask
    task automatic flip_sub(input int bank, input int row);
      fail($sformatf("no backdoor for bank %0d row %0d at this size", bank, row));
    endtask
    task automatic flip_group(input int bank, input int row);
      fail($sformatf("no backdoor for bank %0d row %0d at this size", bank, row));
    endtask
  end

  // Empties the log and looks for one record of the configuration banks
  // A bank of -1 matches either physical bank
  task automatic expect_record(input err_cause_e cause, input int kind, input int row,
                               input int bank = -1);
    logic [31:0] data;
    logic        found;
    found = 1'b0;
    axi_read(ERRLOG_STATUS, data);
    repeat (data[15:0]) begin
      axi_read(ERRLOG_REC, data);
      if (data[4:0] == cause && data[11:8] == SRC_RECONF && data[13:12] == 2'(kind) &&
          data[29:16] == 14'(row) && (bank < 0 || data[14] == bank[0])) begin
        found = 1'b1;
      end
      axi_write(ERRLOG_POP, 32'h1);
    end
    if (!found) fail($sformatf("no record of cause %0d for table %0d row %0d", cause, kind, row));
  endtask

  task automatic expect_shadow_bad(input int kind, input int row);
    expect_record(ERR_CFG_SHADOW_BAD, kind, row);
  endtask

  task automatic test_refuse();
    logic [ROW_BITS-1:0] value;
    logic                error;
    int                  row;
    wait_init();
    units_on      = 1'b1;
    flat_check_on = 1'b1;
    axi_write(IRQ_ENABLE, 32'h8);
    stage_random(10);
    commit_and_wait(1'b0);

    // One flipped bit in an active row is corrected and logged
    row = $urandom_range(NUM_SUBS - 1);
    g_backdoor.flip_sub_once(int'(active_bank), row);
    check_row(TBL_SUB_CFG_ACT, row);
    expect_record(ERR_RAM_CORRECTED, 0, row);
    check_row(TBL_SUB_CFG_ACT, row);

    // Subscriber row
    row = $urandom_range(NUM_SUBS - 1);
    g_backdoor.flip_sub(1 - int'(active_bank), row);
    commit_and_wait(1'b1);
    expect_shadow_bad(0, row);
    commit_and_wait(1'b1);
    expect_shadow_bad(0, row);
    stage(TBL_SUB_CFG, row, random_row(SUB_BITS));
    commit_and_wait(1'b0);
    check_all_rows();

    // Group row
    row = $urandom_range(NUM_GROUPS - 1);
    g_backdoor.flip_group(1 - int'(active_bank), row);
    ind_read(TBL_GROUP_CFG, row, value, error);
    expect_eq("unreadable row error", 64'(error), 64'h1);
    commit_and_wait(1'b1);
    expect_shadow_bad(1, row);
    stage(TBL_GROUP_CFG, row, random_row(GROUP_BITS));
    commit_and_wait(1'b0);

    // Class profile row, both copies
    row = $urandom_range(CLASS_PROFILES - 1);
    if (active_bank) begin
      u_reconf.u_profile_flops.word_q[0][0][row].parity ^= 1'b1;
      u_reconf.u_profile_flops.word_q[0][1][row].parity ^= 1'b1;
    end else begin
      u_reconf.u_profile_flops.word_q[1][0][row].parity ^= 1'b1;
      u_reconf.u_profile_flops.word_q[1][1][row].parity ^= 1'b1;
    end
    commit_and_wait(1'b1);
    expect_shadow_bad(2, row);
    stage(TBL_CLASS_PROFILE, row, random_row(PROFILE_BITS));
    commit_and_wait(1'b0);

    // One copy of a port row is repaired from the other
    row = $urandom_range(NUM_PORTS - 1);
    if (active_bank) u_reconf.u_port_flops.word_q[1][0][row].data[3] ^= 1'b1;
    else u_reconf.u_port_flops.word_q[0][1][row].data[3] ^= 1'b1;
    repeat (3) @(negedge clk);
    expect_record(ERR_RAM_CORRECTED, 3, row);
    commit_and_wait(1'b0);
    check_all_rows();
    units_on = 1'b0;
  endtask

  // Reset in mid-access and an access in the first cycle after it
  task automatic test_reset();
    logic [31:0] data;
    logic [ 1:0] resp;
    wait_init();
    units_on = 1'b1;
    stage_random(6);
    axi_write(CTRL, 32'h1);
    axi_write(RECONCILE_LEN, 32'd100);

    for (int trial = 0; trial < 6; trial++) begin
      // Start accesses and cut them with reset
      if (trial == 4) begin
        stub_delay[STUB_QTAB] = 100;
        ind_command(TBL_COUNTS, 3);
        while (!stub_busy_q[STUB_QTAB]) @(negedge clk);
        repeat ($urandom_range(40)) @(negedge clk);
      end
      if (trial == 5) begin
        axi_write(COMMIT, 32'h1);
        while (!reconf_csr_commit_busy) @(negedge clk);
        repeat ($urandom_range(40)) @(negedge clk);
      end
      fork
        begin
          fork
            axi_write_full(IRQ_ENABLE, 32'hF, 4'hF, trial % 2, (trial + 1) % 2, 3, resp);
            axi_read_full(RECONCILE_LEN, 0, 4, data, resp);
          join
        end
        begin
          repeat (trial + 1) @(negedge clk);
        end
      join_any
      disable fork;
      rst_n = 1'b0;
      idle_master();
      repeat (2) begin
        @(negedge clk);
        if (s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid || s_axi_rvalid) begin
          fail("AXI active during reset");
        end
      end
      rst_n = 1'b1;
      ref_clear();

      // First cycle after reset. Both requests are taken in the second cycle,
      // so R and B rise in the third.
      fork
        axi_read_full(RECONCILE_LEN, 0, 0, data, resp);
        axi_write_full(RSP_TIMEOUT, 32'd77, 4'hF, 0, 0, 0, resp);
        begin
          int edges;
          edges = 0;
          while (!s_axi_rvalid && edges < 8) begin
            @(posedge clk);
            #1;
            edges++;
          end
          expect_eq("R after reset, cycles", 64'(edges), 64'd3);
        end
        begin
          int edges;
          edges = 0;
          while (!s_axi_bvalid && edges < 8) begin
            @(posedge clk);
            #1;
            edges++;
          end
          expect_eq("B after reset, cycles", 64'(edges), 64'd3);
        end
      join
      expect_eq("first read after reset", 64'(data), 64'd64);
      expect_read(RSP_TIMEOUT, 32'd77);
      expect_read(CTRL, 32'h0);
      expect_read(IRQ_ENABLE, 32'h0);
      axi_read(STATUS, data);
      expect_eq("status after reset", 64'(data[31:1]), 64'h0);
      axi_write(RSP_TIMEOUT, 32'd1024);
      wait_init();
      expect_eq("bank after reset", 64'(active_bank), 64'h0);
      check_row(TBL_SUB_CFG_ACT, 0);
      stub_delay[STUB_QTAB] = 5;
      expect_stub_row(STUB_QTAB, TBL_COUNTS, trial);
      expect_stale(0);
      stage_random(2);
    end
    commit_and_wait(1'b0);
    check_all_rows();
    units_on = 1'b0;
  endtask

  // Stale indirect answers

  int stub_answer_cycle[STUBS];
  int stub_requests    [STUBS];
  int request_cycle;

  always @(posedge clk) begin
    for (int stub = 0; stub < STUBS; stub++) begin
      if (stub_rsp_valid[stub]) stub_answer_cycle[stub] = cycle_count;
      if (stub_req[stub]) stub_requests[stub]++;
    end
    if (csr_ind_valid) request_cycle = cycle_count;
  end

  task automatic ind_command(input table_e table_id, input int row);
    axi_write(IND_ADDR, {11'd0, table_id, 16'(row)});
    axi_write(IND_CMD, 32'h1);
  endtask

  task automatic expect_timeout(input table_e table_id, input int row);
    logic [ROW_BITS-1:0] value;
    logic                error;
    int                  start;
    start = cycle_count;
    ind_read(table_id, row, value, error);
    expect_eq($sformatf("time-out of table %0d row %0d", table_id, row), 64'(error), 64'h1);
    if (cycle_count - start < 256) fail("time-out came early");
  endtask

  task automatic expect_stub_row(input int stub, input table_e table_id, input int row);
    logic [ROW_BITS-1:0] value;
    logic                error;
    ind_read(table_id, row, value, error);
    expect_eq($sformatf("error of table %0d row %0d", table_id, row), 64'(error), 64'h0);
    for (int word = 0; word < ROW_WORDS; word++) begin
      expect_eq($sformatf("table %0d row %0d word %0d", table_id, row, word),
                64'(value[word*32+:32]), 64'(32'(stub_data(stub, row) >> (32 * word))));
    end
  endtask

  task automatic release_stub(input int stub);
    @(negedge clk);
    stub_release[stub] = 1'b1;
    @(negedge clk);
    stub_release[stub] = 1'b0;
  endtask

  task automatic expect_stale(input int count);
    expect_read(IND_STALE, 32'(count));
  endtask

  task automatic test_stale();
    logic [ROW_BITS-1:0] staged;
    logic [ROW_BITS-1:0] value;
    logic                error;
    int                  stale;
    int                  csel_start;
    int                  requests;

    wait_init();
    stale  = 0;
    staged = random_row(SUB_BITS);
    stage(TBL_SUB_CFG, 1, staged);

    // Late answer while another unit's access is open
    stub_delay[STUB_QTAB] = 400;
    expect_timeout(TBL_COUNTS, 3);
    stub_delay[STUB_CSEL] = 200;
    stub_delay[STUB_QTAB] = 5;
    expect_stub_row(STUB_CSEL, TBL_CLASS_ROW, 4);
    if (!(stub_answer_cycle[STUB_QTAB] > request_cycle &&
          stub_answer_cycle[STUB_QTAB] < stub_answer_cycle[STUB_CSEL])) begin
      fail("late answer did not arrive during the next access");
    end
    stale++;
    expect_stale(stale);

    // The next access to the same unit waits for the late answer
    stub_delay[STUB_QTAB] = 400;
    expect_timeout(TBL_COUNTS, 5);
    stub_delay[STUB_QTAB] = 5;
    expect_stub_row(STUB_QTAB, TBL_COUNTS, 6);
    stale++;
    expect_stale(stale);

    // Late answer while no access is open
    stub_delay[STUB_QTAB] = 300;
    expect_timeout(TBL_COUNTS, 7);
    while (stub_busy_q[STUB_QTAB]) @(negedge clk);
    repeat (2) @(negedge clk);
    stale++;
    expect_stale(stale);
    stub_delay[STUB_QTAB] = 5;
    check_row(TBL_SUB_CFG, 1);
    expect_stub_row(STUB_QTAB, TBL_COUNTS, 8);

    // Late answer in the cycle of the current one
    stub_delay[STUB_QTAB] = 400;
    expect_timeout(TBL_COUNTS, 9);
    stub_due_at[STUB_CSEL] = stub_due_q[STUB_QTAB];
    stub_delay[STUB_CSEL]  = 1;
    expect_stub_row(STUB_CSEL, TBL_CLASS_ROW, 10);
    expect_eq("answers in one cycle", 64'(stub_answer_cycle[STUB_QTAB]),
              64'(stub_answer_cycle[STUB_CSEL]));
    stub_due_at[STUB_CSEL] = 0;
    stale++;
    expect_stale(stale);

    // A held request whose own access times out is never sent
    stub_delay[STUB_QTAB] = STUB_WEDGED;
    expect_timeout(TBL_COUNTS, 11);
    requests = stub_requests[STUB_QTAB];
    expect_timeout(TBL_COUNTS, 12);
    release_stub(STUB_QTAB);
    repeat (4) @(negedge clk);
    expect_eq("held request sent", 64'(stub_requests[STUB_QTAB]), 64'(requests));
    stale++;
    expect_stale(stale);
    stub_delay[STUB_QTAB] = 5;
    expect_stub_row(STUB_QTAB, TBL_COUNTS, 13);

    // An answer kept past a full turn of the tags
    stub_delay[STUB_QTAB] = STUB_WEDGED;
    expect_timeout(TBL_COUNTS, 14);
    for (int access = 1; access < (1 << IND_TAG_W); access ++) check_row(TBL_SUB_CFG, 1);
    stub_delay[STUB_CSEL] = 100;
    ind_command(TBL_CLASS_ROW, 15);
    while (!stub_busy_q[STUB_CSEL]) @(negedge clk);
    csel_start = cycle_count;
    release_stub(STUB_QTAB);
    ind_wait(error);
    expect_eq("wrapped tag error", 64'(error), 64'h0);
    for (int word = 0; word < ROW_WORDS; word++) begin
      logic [31:0] data;
      axi_read(IND_DATA + 16'(4 * word), data);
      value[word*32+:32] = data;
    end
    expect_eq("wrapped tag data", value[63:0], 64'(stub_data(STUB_CSEL, 15)));
    if (!(stub_answer_cycle[STUB_QTAB] > csel_start &&
          stub_answer_cycle[STUB_QTAB] < stub_answer_cycle[STUB_CSEL])) begin
      fail("wedged answer did not arrive during the wrapped access");
    end
    stale++;
    expect_stale(stale);

    // Counts stop at 0xFFFF
    stub_delay[STUB_QTAB] = 5;
    stub_delay[STUB_CSEL] = 5;
    @(negedge clk);
    force u_csr.ind_stale_q = 16'hFFFE;
    @(negedge clk);
    release u_csr.ind_stale_q;
    stub_delay[STUB_QTAB] = 300;
    expect_timeout(TBL_COUNTS, 16);
    stub_delay[STUB_QTAB] = 5;
    expect_stub_row(STUB_QTAB, TBL_COUNTS, 17);
    stub_delay[STUB_QTAB] = 300;
    expect_timeout(TBL_COUNTS, 18);
    stub_delay[STUB_QTAB] = 5;
    expect_stub_row(STUB_QTAB, TBL_COUNTS, 19);
    expect_stale(32'hFFFF);
    check_row(TBL_SUB_CFG, 1);
  endtask

  // Bank copy that meets an unreadable active row
  task automatic test_copy_unreadable();
    logic [ROW_BITS-1:0] old_value;
    logic [ROW_BITS-1:0] new_value;
    logic [        31:0] data;
    int                  row;
    int                  other_row;
    int                  old_bank;
    int                  new_bank;
    int                  cycles;

    wait_init();
    flat_check_on = 1'b1;
    axi_write(IRQ_ENABLE, 32'hC);

    // Both banks agree on the row, then the shadow gets a new value
    row       = $urandom_range(NUM_SUBS - 1);
    other_row = (row + 1 + $urandom_range(NUM_SUBS - 2)) % NUM_SUBS;
    old_value = random_row(SUB_BITS);
    stage_random(8);
    stage(TBL_SUB_CFG, row, old_value);
    commit_and_wait(1'b0);
    do new_value = random_row(SUB_BITS); while (new_value == old_value);
    stage(TBL_SUB_CFG, row, new_value);

    // Damage the row of the new active bank after the swap, while the copy
    // still waits for the old bank to go quiet
    old_bank = int'(active_bank);
    new_bank = 1 - old_bank;
    hold_bank_busy[old_bank] = 1'b1;
    axi_write(COMMIT, 32'h1);
    cycles = 0;
    while (int'(active_bank) == old_bank && cycles < 4 * (NUM_SUBS + NUM_GROUPS) + 100) begin
      @(negedge clk);
      cycles++;
    end
    if (int'(active_bank) == old_bank) fail("banks did not swap");
    repeat (8) @(negedge clk);
    axi_read(STATUS, data);
    expect_eq("copy waits for the old bank", 64'(data[2]), 64'h1);
    g_backdoor.flip_sub(new_bank, row);
    hold_bank_busy[old_bank] = 1'b0;
    do axi_read(STATUS, data); while (data[2]);
    axi_read(IRQ_STATUS, data);
    expect_eq("cause after the copy", 64'(data[3:2]), 64'h1);
    axi_read(STATUS, data);
    expect_eq("COMMIT_REFUSED after the copy", 64'(data[3]), 64'h0);
    axi_write(IRQ_STATUS, 32'hC);
    ref_copy(new_bank);
    ref_sub[old_bank][row] = old_value[SUB_BITS-1:0];

    // The shadow row keeps its old value and the failed read is logged
    check_row(TBL_SUB_CFG, row);
    expect_record(ERR_RAM_UNCORRECTED, 0, row, new_bank);

    // Commits are refused until software writes that very row
    commit_and_wait(1'b1);
    expect_record(ERR_CFG_SHADOW_BAD, 0, row, old_bank);
    stage(TBL_SUB_CFG, other_row, random_row(SUB_BITS));
    commit_and_wait(1'b1);
    expect_record(ERR_CFG_SHADOW_BAD, 0, row, old_bank);
    stage(TBL_SUB_CFG, row, random_row(SUB_BITS));
    commit_and_wait(1'b0);
    check_all_rows();
  endtask

  // ---------------------------------------------------------------------------
  // Error log turns
  // ---------------------------------------------------------------------------

  localparam int BURST_CYCLES = 20;

  err_source_e unit_sources[UNIT_SOURCES] = '{SRC_QTAB, SRC_CSEL, SRC_DWRR, SRC_PORT, SRC_CSR};
  int          burst_kept  [UNIT_SOURCES];
  int          burst_lost  [UNIT_SOURCES];
  int          burst_order [           $];

  // Each slot with a nonzero gap reports from cycle 0 on, every gap_low to
  // gap_high cycles. The log is then emptied and matched against what was sent.
  task automatic errlog_burst(input int gap_low[UNIT_SOURCES], input int gap_high[UNIT_SOURCES],
                              input int cycles);
    err_rec_t             sent       [UNIT_SOURCES] [$];
    logic     [TOD_W-1:0] sent_stamp [UNIT_SOURCES] [$];
    int                   next_cycle [UNIT_SOURCES];
    int                   serial;
    int                   entries;
    int                   overflows;
    int                   lost_total;
    logic     [     31:0] data;
    logic     [     31:0] time_low;
    logic     [     31:0] time_high;

    // Empty log, cleared count
    axi_write(ERRLOG_POP, 32'h2);
    expect_read(ERRLOG_STATUS, 32'h0);
    burst_order.delete();
    serial = 0;
    for (int slot = 0; slot < UNIT_SOURCES; slot++) begin
      burst_kept[slot] = 0;
      burst_lost[slot] = 0;
      next_cycle[slot] = 0;
    end

    // Raise
    for (int cycle = 0; cycle < cycles; cycle++) begin
      for (int slot = 0; slot < UNIT_SOURCES; slot++) begin
        tb_src_valid[slot] = 1'b0;
        if (gap_low[slot] != 0 && cycle == next_cycle[slot]) begin
          err_rec_t rec;
          rec       = random_rec(unit_sources[slot]);
          rec.index = QUEUE_W'(serial);
          serial++;
          tb_src_valid[slot] = 1'b1;
          tb_src_rec[slot]   = rec;
          sent[slot].push_back(rec);
          sent_stamp[slot].push_back(tod_ns);
          next_cycle[slot] += $urandom_range(gap_high[slot], gap_low[slot]);
        end
      end
      @(negedge clk);
    end
    clear_sources();
    repeat (2 * ERR_SOURCES) @(negedge clk);

    // Count
    axi_read(ERRLOG_STATUS, data);
    entries   = int'(data[15:0]);
    overflows = int'(data[31:16]);
    expect_eq("records kept and lost", 64'(entries + overflows), 64'(serial));
    if (entries >= 32) fail($sformatf("log filled during the burst (%0d records)", entries));

    // Match the log against each source's records in the order sent
    repeat (entries) begin
      int   slot;
      logic found;
      axi_read(ERRLOG_REC, data);
      axi_read(ERRLOG_TIME_LO, time_low);
      axi_read(ERRLOG_TIME_HI, time_high);
      axi_write(ERRLOG_POP, 32'h1);
      slot = -1;
      for (int source = 0; source < UNIT_SOURCES; source++) begin
        if (data[11:8] == unit_sources[source]) slot = source;
      end
      found = 1'b0;
      if (slot >= 0) begin
        burst_order.push_back(slot);
        while (!found && sent[slot].size() > 0) begin
          if (rec_word(sent[slot][0]) == data) begin
            found = 1'b1;
            expect_eq($sformatf("stamp of record %h", data), {time_high, time_low},
                      sent_stamp[slot][0]);
            burst_kept[slot]++;
          end else begin
            burst_lost[slot]++;
          end
          void'(sent[slot].pop_front());
          void'(sent_stamp[slot].pop_front());
        end
      end
      if (!found) fail($sformatf("record %h is unknown or out of its source's order", data));
    end

    lost_total = 0;
    for (int slot = 0; slot < UNIT_SOURCES; slot++) begin
      burst_lost[slot] += sent[slot].size();
      lost_total += burst_lost[slot];
    end
    expect_eq("records missing against OVERFLOWS", 64'(lost_total), 64'(overflows));
    axi_write(ERRLOG_POP, 32'h2);
    axi_write(IRQ_STATUS, 32'h3);
    for (int slot = 0; slot < UNIT_SOURCES; slot++) begin
      if (gap_low[slot] != 0) begin
        $display("%0t: %0s kept %0d, lost %0d", $time, unit_sources[slot].name(), burst_kept[slot],
                 burst_lost[slot]);
      end
    end
  endtask

  task automatic test_errlog_rotation();
    int gap_low [UNIT_SOURCES];
    int gap_high[UNIT_SOURCES];
    wait_init();

    // Sources below a sparse one report every cycle, and the sparse one at
    // least as many cycles apart as there are sources reporting. The sparse
    // source has the highest number, so only the rotation serves it in time.
    for (int trial = 0; trial < 8; trial++) begin
      logic [UNIT_SOURCES-1:0] busy;
      int                      sparse_slot;
      int                      sources;
      sparse_slot = $urandom_range(UNIT_SOURCES - 1, 1);
      if (trial < 4) begin
        busy = UNIT_SOURCES'(1) << $urandom_range(sparse_slot - 1);
      end else begin
        do begin
          busy = UNIT_SOURCES'($urandom) & ((UNIT_SOURCES'(1) << sparse_slot) - 1'b1);
        end while (busy == '0);
      end
      sources = $countones(busy) + 1;
      for (int slot = 0; slot < UNIT_SOURCES; slot++) begin
        gap_low[slot]  = busy[slot] ? 1 : 0;
        gap_high[slot] = gap_low[slot];
      end
      gap_low[sparse_slot]  = sources;
      gap_high[sparse_slot] = sources + 2;
      errlog_burst(gap_low, gap_high, BURST_CYCLES + 4);
      if (burst_lost[sparse_slot] != 0) begin
        fail($sformatf(
             "source %0s lost %0d records beside %0d busy sources",
             unit_sources[sparse_slot].name(),
             burst_lost[sparse_slot],
             sources - 1
             ));
      end

      // A lone busy source loses a record only in a cycle the sparse one moved
      for (int slot = 0; slot < UNIT_SOURCES; slot++) begin
        if (sources == 2 && busy[slot] && burst_lost[slot] > burst_kept[sparse_slot]) begin
          fail($sformatf(
               "source %0s lost %0d records for %0d turns of %0s",
               unit_sources[slot].name(),
               burst_lost[slot],
               burst_kept[sparse_slot],
               unit_sources[sparse_slot].name()
               ));
        end
      end
    end

    // Sets of sources that all report every cycle, ending with all of them
    for (int trial = 0; trial < 4; trial++) begin
      logic [UNIT_SOURCES-1:0] members;
      int                      size;
      if (trial == 3) members = '1;
      else do members = UNIT_SOURCES'($urandom); while ($countones(members) < 2);
      size = $countones(members);
      for (int slot = 0; slot < UNIT_SOURCES; slot++) begin
        gap_low[slot]  = members[slot] ? 1 : 0;
        gap_high[slot] = gap_low[slot];
      end
      errlog_burst(gap_low, gap_high, BURST_CYCLES);
      for (int slot = 0; slot < UNIT_SOURCES; slot++) begin
        if (members[slot] && burst_kept[slot] < BURST_CYCLES / size) begin
          fail($sformatf(
               "source %0s kept %0d of %0d records against %0d others",
               unit_sources[slot].name(),
               burst_kept[slot],
               BURST_CYCLES,
               size - 1
               ));
        end
      end

      // Every run of as many records as there are sources holds each of them
      for (int first = 0; first + size <= burst_order.size(); first++) begin
        logic [UNIT_SOURCES-1:0] seen;
        seen = '0;
        for (int offset = 0; offset < size; offset++) seen[burst_order[first+offset]] = 1'b1;
        if (seen != members) begin
          fail($sformatf(
               "log records %0d to %0d skip a turn (sources %b of %b)",
               first,
               first + size - 1,
               seen,
               members
               ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string test;
    errors            = 0;
    unit_reads        = 0;
    units_on          = 1'b0;
    flat_check_on     = 1'b0;
    err_dropped_count = '0;
    csel_csr_rekeys   = '0;
    dwrr_csr_rekeys   = '0;
    heap_csr_rekeys   = '0;
    stub_delay        = '{5, 5};
    stub_due_at       = '{0, 0};
    stub_release      = '0;
    // Give the asynchronous reset a falling edge at the start
    rst_n             = 1'b1;
    #1 rst_n = 1'b0;
    idle_master();
    clear_sources();
    csel_reconf_subcfg_rd_en = 1'b0;
    csel_reconf_subcfg_bank  = 1'b0;
    csel_reconf_subcfg_sub   = '0;
    port_reconf_grpcfg_rd_en = 1'b0;
    port_reconf_grpcfg_bank  = 1'b0;
    port_reconf_grpcfg_group = '0;
    port_reconf_bank_busy    = '0;
    if (!$value$plusargs("test=%s", test)) test = "registers";
    $display("test %s: %0d subscribers, %0d ports, %0d groups per port", test, NUM_SUBS, NUM_PORTS,
             GROUPS_PER_PORT);
    apply_reset(3);
    models_on = 1'b1;

    unique case (test)
      "registers":       test_registers();
      "axi":             test_axi();
      "indirect":        test_indirect();
      "errlog":          test_errlog();
      "commit":          test_commit();
      "refuse":          test_refuse();
      "reset":           test_reset();
      "copy_unreadable": test_copy_unreadable();
      "errlog_rotation": test_errlog_rotation();
      "stale":           test_stale();
      default:           fail($sformatf("unknown test %s", test));
    endcase

    repeat (10) @(negedge clk);
    $display("%0d unit reads checked, ended at %0t", unit_reads, $time);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "TEST FAILED (watchdog)");
  end

endmodule
