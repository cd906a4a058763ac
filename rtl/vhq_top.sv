// =============================================================================
// vhq_top.sv
// Vanikoro-HQoS egress scheduler top level
// =============================================================================

module vhq_top
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16,
    parameter int unsigned NUM_SUBS        = 2048,
    parameter int unsigned NUM_CLASSES     = 8,
    parameter int unsigned NUM_HEAPS       = 8,
    parameter int unsigned HEAP_LEVELS     = 5,
    parameter bit          GATES_EN        = 1'b1,
    parameter bit          STATS_EN        = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Enqueue events
    input  logic               enq_valid,
    output logic               enq_ready,
    input  logic [QUEUE_W-1:0] enq_queue,
    input  logic [  LEN_W-1:0] enq_length,

    // Dequeue commands
    output logic               deq_valid,
    input  logic               deq_ready,
    output logic [QUEUE_W-1:0] deq_queue,
    output logic [ PORT_W-1:0] deq_port,
    output logic [  TAG_W-1:0] deq_tag,

    // Queue-manager responses
    input logic               rsp_valid,
    input logic [QUEUE_W-1:0] rsp_queue,
    input logic [  TAG_W-1:0] rsp_tag,
    input logic               rsp_length_valid,
    input logic [  LEN_W-1:0] rsp_length,

    // Pause and time
    input logic [PORTS_MAX-1:0]              port_xoff,
    input logic [PORTS_MAX-1:0][CLASSES-1:0] pfc_pause,
    input logic [    TOD_W-1:0]              tod_ns,

    // AXI4-Lite
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [  AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    input  logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_DATA_W/8-1:0] s_axi_wstrb,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    output logic [             1:0] s_axi_bresp,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    input  logic [  AXI_ADDR_W-1:0] s_axi_araddr,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,
    output logic [  AXI_DATA_W-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp,

    output logic irq
);

  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT;
  localparam int unsigned IND_TAG_W = 4;
  localparam int unsigned IND_DROP_W = 4;
  localparam int unsigned HEAP_COUNT_W = vhq_heap_pkg::COUNT_W;

  // ---------------------------------------------------------------------------
  // Reset and lanes
  // ---------------------------------------------------------------------------

  logic rst_sync_n;
  logic lane_event;
  logic init_done;
  logic qtab_init_done;
  logic csel_init_done;
  logic dwrr_init_done;
  logic reconf_init_done;
  logic [NUM_HEAPS-1:0] heap_init_done;
  logic gate_init_done;
  logic shaper_init_done;
  logic integ_init_done;
  logic rebuild_init_done;
  logic mirror_init_done;

  vhq_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Even cycles belong to the decision lane, odd cycles to the event lane
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      lane_event <= 1'b0;
    end else begin
      lane_event <= !lane_event;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= qtab_init_done && csel_init_done && dwrr_init_done && reconf_init_done &&
          (&heap_init_done) && gate_init_done &&
          shaper_init_done && integ_init_done && rebuild_init_done && mirror_init_done;
    end
  end

  // ---------------------------------------------------------------------------
  // Streams between units
  // ---------------------------------------------------------------------------

  logic port_csel_serve_valid;
  logic port_csel_serve_ready;
  decide_t port_csel_serve;
  logic port_qtab_decide_valid;
  logic port_qtab_decide_ready;
  decide_t port_qtab_decide;
  logic port_qtab_decide_armed;
  logic decide_shaper_charge_ready;
  logic qtab_csel_event_valid;
  logic qtab_csel_event_ready;
  sub_event_t qtab_csel_event;
  queue_ahead_t [CLASSES-1:0] qtab_csel_ahead;
  logic qtab_csel_look_valid;
  look_fill_t qtab_csel_look;
  logic port_csel_reselect_valid;
  logic port_csel_reselect_ready;
  reselect_t port_csel_reselect;
  logic [NUM_PORTS-1:0][CLASSES-1:0] port_csel_allowed;
  logic csel_dwrr_head_valid;
  logic csel_dwrr_head_ready;
  sub_head_t csel_dwrr_head;
  logic csel_out_head_valid;
  logic csel_out_head_ready;
  sub_head_t csel_out_head;
  logic route_dwrr_head_valid;
  logic route_dwrr_head_ready;
  sub_head_t route_dwrr_head;
  logic dwrr_port_head_valid;
  logic dwrr_port_head_ready;
  group_head_t dwrr_port_head;
  logic shaper_answer_valid;
  vhq_shaper_pkg::shaper_answer_t shaper_answer;
  logic shaper_csel_answer_valid;
  vhq_shaper_pkg::shaper_answer_t shaper_csel_answer;
  logic shaper_return_valid;
  logic shaper_return_ready;
  vhq_shaper_pkg::shaper_return_t shaper_return;
  logic shaper_return_group;
  logic shaper_csel_return_ready;
  logic shaper_port_return_ready;
  logic merge_port_head_valid;
  logic merge_port_head_ready;
  group_head_t merge_port_head;
  logic csel_port_backlog_valid;
  logic [GROUP_W-1:0] csel_port_backlog_group;
  logic [CLASS_W-1:0] csel_port_backlog_cls;
  logic csel_port_backlog_up;
  logic csel_charge_valid;
  logic [GROUP_W-1:0] csel_charge_group;
  logic [CLASS_W-1:0] csel_charge_cls;
  logic csel_charge_up;
  logic [SUB_W-1:0] csel_charge_sub;
  logic rebuild_charge_valid;
  logic charge_rebuild_ready;
  logic [SUB_W-1:0] rebuild_charge_sub;
  logic [GROUP_W-1:0] rebuild_charge_group;
  logic charge_rebuild_busy;

  // Configuration
  logic active_bank;
  logic sched_enable;
  logic [LEN_W-1:0] reconcile_length;
  logic [CYCLES_W-1:0] rsp_timeout_cycles;
  logic csel_reconf_subcfg_rd_en;
  logic csel_reconf_subcfg_bank;
  logic [SUB_W-1:0] csel_reconf_subcfg_sub;
  sub_cfg_t reconf_csel_subcfg;
  logic port_reconf_grpcfg_rd_en;
  logic port_reconf_grpcfg_bank;
  logic [GROUP_W-1:0] port_reconf_grpcfg_group;
  group_cfg_t reconf_port_grpcfg;
  class_profile_t [1:0][CLASS_PROFILES-1:0] reconf_class_profile;
  port_cfg_t [1:0][NUM_PORTS-1:0] reconf_port_cfg;
  logic [1:0] port_reconf_bank_busy;

  // Indirect access and errors
  logic csr_ind_valid;
  ind_req_t csr_ind;
  logic ind_csr_valid;
  ind_rsp_t ind_csr;
  logic csr_qtab_ind_valid;
  logic csr_csel_ind_valid;
  logic csr_dwrr_ind_valid;
  logic csr_port_ind_valid;
  logic csr_reconf_ind_valid;
  logic [IND_TAG_W-1:0] csr_ind_tag;
  logic csr_ind_open;
  logic [IND_TAG_W-1:0] ind_csr_tag;
  logic [IND_DROP_W-1:0] ind_csr_dropped;
  logic [15:0] err_dropped_count;
  logic qtab_csr_ind_valid;
  logic csel_csr_ind_valid;
  logic dwrr_csr_ind_valid;
  logic port_csr_ind_valid;
  logic reconf_csr_ind_valid;
  ind_rsp_t qtab_csr_ind;
  ind_rsp_t csel_csr_ind;
  logic [REKEY_COUNT_W-1:0] csel_csr_rekeys;
  ind_rsp_t dwrr_csr_ind;
  ind_rsp_t port_csr_ind;
  ind_rsp_t reconf_csr_ind;
  logic [ERR_SOURCES-1:0] err_valid;
  err_rec_t [ERR_SOURCES-1:0] err_rec;
  logic errlog_csr_valid;
  err_rec_t errlog_csr_rec;
  logic [TOD_W-1:0] errlog_csr_time;
  logic [15:0] errlog_csr_count;
  logic [15:0] errlog_csr_overflow;
  logic errlog_csr_irq_error;
  logic errlog_csr_irq_overflow;
  logic csr_errlog_pop;
  logic csr_errlog_clear_overflow;
  logic csr_reconf_commit;
  logic reconf_csr_commit_busy;
  logic reconf_csr_commit_done;
  logic reconf_csr_commit_refused;
  logic reconf_bind_commit_busy;
  logic reconf_bind_commit_done;
  logic reconf_bind_cfg_valid;
  logic [GROUP_W-1:0] reconf_bind_cfg_group;
  group_mode_e reconf_bind_cfg_mode;
  logic [15:0] bind_refused_count;

  // Unit registers, tables and interrupt causes
  unit_reg_req_t csr_unit_reg;
  unit_reg_rsp_t unit_csr_reg;
  logic [IRQ_CAUSES-1:0] unit_csr_irq;
  logic csr_shaper_ind_valid;
  logic shaper_csr_ind_valid;
  ind_rsp_t shaper_csr_ind;
  logic csr_gate_ind_valid;
  logic gate_csr_ind_valid;
  ind_rsp_t gate_csr_ind;
  logic csr_stats_ind_valid;
  logic stats_csr_ind_valid;
  ind_rsp_t stats_csr_ind;
  logic csr_integ_ind_valid;
  logic integ_csr_ind_valid;
  ind_rsp_t integ_csr_ind;
  logic integ_qtab_scrub_valid;
  logic integ_qtab_scrub_ready;
  logic [SUB_W-1:0] integ_qtab_scrub_row;
  logic csr_mode_ind_valid;
  logic mode_csr_ind_valid;
  ind_rsp_t mode_csr_ind;
  unit_reg_rsp_t stats_csr_reg;
  unit_reg_rsp_t gate_csr_reg;
  unit_reg_rsp_t shaper_csr_reg;
  unit_reg_rsp_t integ_csr_reg;
  unit_reg_rsp_t rebuild_csr_reg;
  unit_reg_rsp_t mode_csr_reg;
  unit_reg_rsp_t loop_csr_reg;
  logic [IRQ_CAUSES-1:0] stats_csr_irq;
  logic [IRQ_CAUSES-1:0] gate_csr_irq;
  logic [IRQ_CAUSES-1:0] shaper_csr_irq;
  logic [IRQ_CAUSES-1:0] integ_csr_irq;
  logic [IRQ_CAUSES-1:0] mode_csr_irq;

  // ---------------------------------------------------------------------------
  // Scrub reports
  // ---------------------------------------------------------------------------

  localparam int unsigned HEAP_SCRUB_FIRST = vhq_integ_pkg::SCRUB_HEAP;
  localparam int unsigned HEAP_SCRUB_RAMS = vhq_integ_pkg::SCRUB_HEAP_RAMS;

  vhq_ram_pkg::scrub_report_t [vhq_integ_pkg::SCRUB_CSEL_RAMS-1:0] csel_integ_scrub;
  vhq_ram_pkg::scrub_report_t [vhq_integ_pkg::SCRUB_DWRR_RAMS-1:0] dwrr_integ_scrub;
  vhq_ram_pkg::scrub_report_t [vhq_integ_pkg::SCRUB_RECONF_RAMS-1:0] reconf_integ_scrub;
  vhq_ram_pkg::scrub_report_t move_integ_scrub;
  vhq_ram_pkg::scrub_report_t [vhq_integ_pkg::SCRUB_SHAPER_RAMS-1:0] shaper_integ_scrub;
  vhq_ram_pkg::scrub_report_t [vhq_integ_pkg::SCRUB_GATE_RAMS-1:0] gate_integ_scrub;
  vhq_ram_pkg::scrub_report_t [vhq_integ_pkg::SCRUB_STATS_RAMS-1:0] stats_integ_scrub;
  vhq_ram_pkg::scrub_report_t errlog_integ_scrub;
  vhq_ram_pkg::scrub_report_t [NUM_HEAPS-1:0][HEAP_LEVELS:0] heap_integ_scrub;
  vhq_ram_pkg::scrub_report_t [vhq_integ_pkg::SCRUB_RAMS-1:0] ram_integ_scrub;

  always_comb begin
    ram_integ_scrub = '0;
    ram_integ_scrub[vhq_integ_pkg::SCRUB_CSEL+:vhq_integ_pkg::SCRUB_CSEL_RAMS] = csel_integ_scrub;
    ram_integ_scrub[vhq_integ_pkg::SCRUB_DWRR+:vhq_integ_pkg::SCRUB_DWRR_RAMS] = dwrr_integ_scrub;
    ram_integ_scrub[vhq_integ_pkg::SCRUB_RECONF+:vhq_integ_pkg::SCRUB_RECONF_RAMS] =
        reconf_integ_scrub;
    ram_integ_scrub[vhq_integ_pkg::SCRUB_MOVE] = move_integ_scrub;
    ram_integ_scrub[vhq_integ_pkg::SCRUB_SHAPER+:vhq_integ_pkg::SCRUB_SHAPER_RAMS] =
        shaper_integ_scrub;
    ram_integ_scrub[vhq_integ_pkg::SCRUB_GATE+:vhq_integ_pkg::SCRUB_GATE_RAMS] = gate_integ_scrub;
    ram_integ_scrub[vhq_integ_pkg::SCRUB_STATS+:vhq_integ_pkg::SCRUB_STATS_RAMS] =
        stats_integ_scrub;
    ram_integ_scrub[vhq_integ_pkg::SCRUB_ERRLOG] = errlog_integ_scrub;
    for (int engine = 0; engine < NUM_HEAPS; engine++) begin
      ram_integ_scrub[HEAP_SCRUB_FIRST+engine*HEAP_SCRUB_RAMS+:HEAP_LEVELS+1] =
          heap_integ_scrub[engine];
    end
  end

  // ---------------------------------------------------------------------------
  // Queue table
  // ---------------------------------------------------------------------------

  enq_t     enq;
  qm_rsp_t  rsp;
  deq_cmd_t deq;

  assign enq.queue        = enq_queue;
  assign enq.length       = enq_length;
  assign rsp.queue        = rsp_queue;
  assign rsp.tag          = rsp_tag;
  assign rsp.length_valid = rsp_length_valid;
  assign rsp.length       = rsp_length;
  assign deq_queue        = deq.queue;
  assign deq_port         = deq.port;
  assign deq_tag          = deq.tag;

  vhq_qtab #(
      .NUM_SUBS(NUM_SUBS)
  ) u_qtab (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .lane_event            (lane_event),
      .init_done             (init_done),
      .qtab_init_done        (qtab_init_done),
      .enq_valid             (enq_valid),
      .enq_ready             (enq_ready),
      .enq                   (enq),
      .rsp_valid             (rsp_valid),
      .rsp                   (rsp),
      .deq_valid             (deq_valid),
      .deq_ready             (deq_ready),
      .deq                   (deq),
      .port_qtab_decide_valid(port_qtab_decide_valid),
      .port_qtab_decide_ready(port_qtab_decide_ready),
      .port_qtab_decide      (port_qtab_decide),
      .port_qtab_decide_armed(port_qtab_decide_armed),
      .shaper_charge_ready   (decide_shaper_charge_ready),
      .qtab_csel_event_valid (qtab_csel_event_valid),
      .qtab_csel_event_ready (qtab_csel_event_ready),
      .qtab_csel_event       (qtab_csel_event),
      .qtab_csel_ahead       (qtab_csel_ahead),
      .qtab_csel_look_valid  (qtab_csel_look_valid),
      .qtab_csel_look        (qtab_csel_look),
      .reconcile_length      (reconcile_length),
      .rsp_timeout_cycles    (rsp_timeout_cycles),
      .integ_qtab_scrub_valid(integ_qtab_scrub_valid),
      .integ_qtab_scrub_ready(integ_qtab_scrub_ready),
      .integ_qtab_scrub_row  (integ_qtab_scrub_row),
      .csr_qtab_ind_valid    (csr_qtab_ind_valid),
      .csr_qtab_ind          (csr_ind),
      .qtab_csr_ind_valid    (qtab_csr_ind_valid),
      .qtab_csr_ind          (qtab_csr_ind),
      .qtab_errlog_valid     (err_valid[int'(SRC_QTAB)]),
      .qtab_errlog_rec       (err_rec[int'(SRC_QTAB)]),
      .qtab_errlog_dropped   (err_dropped_count)
  );

  // ---------------------------------------------------------------------------
  // Class selector
  // ---------------------------------------------------------------------------

  vhq_csel #(
      .NUM_SUBS (NUM_SUBS),
      .NUM_PORTS(NUM_PORTS)
  ) u_csel (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .lane_event              (lane_event),
      .csel_init_done          (csel_init_done),
      .active_bank             (active_bank),
      .qtab_csel_event_valid   (qtab_csel_event_valid),
      .qtab_csel_event_ready   (qtab_csel_event_ready),
      .qtab_csel_event         (qtab_csel_event),
      .qtab_csel_ahead         (qtab_csel_ahead),
      .qtab_csel_look_valid    (qtab_csel_look_valid),
      .qtab_csel_look          (qtab_csel_look),
      .port_csel_serve_valid   (port_csel_serve_valid),
      .port_csel_serve_ready   (port_csel_serve_ready),
      .port_csel_serve         (port_csel_serve),
      .port_csel_reselect_valid(port_csel_reselect_valid),
      .port_csel_reselect_ready(port_csel_reselect_ready),
      .port_csel_reselect      (port_csel_reselect),
      .port_csel_allowed       (port_csel_allowed),
      .csel_reconf_subcfg_rd_en(csel_reconf_subcfg_rd_en),
      .csel_reconf_subcfg_bank (csel_reconf_subcfg_bank),
      .csel_reconf_subcfg_sub  (csel_reconf_subcfg_sub),
      .reconf_csel_subcfg      (reconf_csel_subcfg),
      .reconf_class_profile    (reconf_class_profile),
      .shaper_csel_answer_valid(shaper_csel_answer_valid),
      .shaper_csel_answer      (shaper_csel_answer),
      .shaper_csel_return_valid(shaper_return_valid && !shaper_return_group),
      .shaper_csel_return_ready(shaper_csel_return_ready),
      .shaper_csel_return      (shaper_return),
      .csel_dwrr_head_valid    (csel_out_head_valid),
      .csel_dwrr_head_ready    (csel_out_head_ready),
      .csel_dwrr_head          (csel_out_head),
      .csel_port_backlog_valid (csel_charge_valid),
      .csel_port_backlog_group (csel_charge_group),
      .csel_port_backlog_cls   (csel_charge_cls),
      .csel_port_backlog_up    (csel_charge_up),
      .csel_port_backlog_sub   (csel_charge_sub),
      .csr_csel_ind_valid      (csr_csel_ind_valid),
      .csr_csel_ind            (csr_ind),
      .csel_csr_ind_valid      (csel_csr_ind_valid),
      .csel_csr_ind            (csel_csr_ind),
      .csel_csr_rekeys         (csel_csr_rekeys),
      .csel_errlog_valid       (err_valid[int'(SRC_CSEL)]),
      .csel_errlog_rec         (err_rec[int'(SRC_CSEL)]),
      .csel_integ_scrub        (csel_integ_scrub)
  );

  // ---------------------------------------------------------------------------
  // DWRR engine
  // ---------------------------------------------------------------------------

  logic reconf_dwrr_subcfg_valid;
  logic [SUB_W-1:0] reconf_dwrr_subcfg_sub;
  sub_cfg_t reconf_dwrr_subcfg;
  logic dwrr_reconf_refile_busy;
  logic rebuild_dwrr_flush_valid;
  logic [GROUP_W-1:0] rebuild_dwrr_flush_group;
  logic dwrr_rebuild_flush_done;
  logic rebuild_dwrr_owner_valid;
  logic [vhq_dwrr_pkg::BLOCK_W-1:0] rebuild_dwrr_owner_block;
  logic dwrr_rebuild_owner_valid;
  logic [vhq_dwrr_pkg::OWNER_W-1:0] dwrr_rebuild_owner;
  logic dwrr_rebuild_owner_lost;

  // structure audit
  logic dwrr_audit_walk_valid;
  logic [GROUP_W-1:0] dwrr_audit_walk_group;
  logic [vhq_dwrr_pkg::BLOCK_W-1:0] dwrr_audit_walk_block;
  logic [NUM_SUBS+vhq_dwrr_pkg::BLOCK_SPARE-1:0] dwrr_audit_block_used;
  logic dwrr_audit_foreign;
  logic [NUM_HEAPS-1:0] heap_audit_map_scan;
  vhq_heap_pkg::heap_map_t [NUM_HEAPS-1:0] heap_audit_map_data;
  logic [NUM_HEAPS-1:0] heap_audit_map_write;
  logic [NUM_HEAPS-1:0][SUB_W-1:0] heap_audit_map_sub;
  vhq_heap_pkg::heap_map_t [NUM_HEAPS-1:0] heap_audit_map_wr_data;
  logic [NUM_HEAPS-1:0][GROUP_W-1:0] heap_audit_group;
  vhq_ram_pkg::scrub_report_t [NUM_HEAPS-1:0] heap_audit_map_scrub;
  logic audit_loc_valid;
  logic [GROUP_W-1:0] audit_loc_group;

  // background ring walk
  logic walk_dwrr_valid;
  logic walk_dwrr_block_read;
  logic [GROUP_W-1:0] walk_dwrr_group;
  logic [vhq_dwrr_pkg::BLOCK_W-1:0] walk_dwrr_block;
  logic [vhq_dwrr_pkg::BLOCK_ENTRIES-1:0][SUB_W-1:0] walk_dwrr_gen_sub;
  logic dwrr_walk_grant;
  logic dwrr_walk_busy;
  logic dwrr_walk_rsp_valid;
  logic dwrr_walk_rsp_lost;
  vhq_dwrr_pkg::ring_state_t [1:0] dwrr_walk_rings;
  vhq_dwrr_pkg::ring_entry_t [vhq_dwrr_pkg::BLOCK_ENTRIES-1:0] dwrr_walk_entries;
  logic [vhq_dwrr_pkg::BLOCK_W-1:0] dwrr_walk_link;
  logic [vhq_dwrr_pkg::OWNER_W-1:0] dwrr_walk_owner;
  logic [vhq_dwrr_pkg::BLOCK_ENTRIES-1:0][vhq_dwrr_pkg::GENERATION_W-1:0] dwrr_walk_gen;
  logic walk_loc_rd_valid;
  logic [SUB_W-1:0] walk_loc_rd_sub;
  logic loc_walk_rd_ready;
  logic [GROUP_W-1:0] loc_walk_rd_group;
  sub_loc_e loc_walk_rd_loc;
  logic loc_walk_rd_lost;
  logic walk_audit_fault_valid;
  logic [GROUP_W-1:0] walk_audit_fault_group;
  logic walk_pass_done;
  logic unused_walk_pass;

  // Ring walk passes are not counted
  assign unused_walk_pass = walk_pass_done;

  logic dwrr_repeat_valid;
  err_rec_t dwrr_repeat_rec;

  logic [REKEY_COUNT_W-1:0] dwrr_csr_rekeys;

  vhq_dwrr #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_dwrr (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .dwrr_init_done             (dwrr_init_done),
      .csel_dwrr_head_valid       (route_dwrr_head_valid),
      .csel_dwrr_head_ready       (route_dwrr_head_ready),
      .csel_dwrr_head             (route_dwrr_head),
      .dwrr_port_head_valid       (dwrr_port_head_valid),
      .dwrr_port_head_ready       (dwrr_port_head_ready),
      .dwrr_port_head             (dwrr_port_head),
      .csr_dwrr_ind_valid         (csr_dwrr_ind_valid),
      .csr_dwrr_ind               (csr_ind),
      .dwrr_csr_ind_valid         (dwrr_csr_ind_valid),
      .dwrr_csr_ind               (dwrr_csr_ind),
      .reconf_dwrr_subcfg_valid   (reconf_dwrr_subcfg_valid),
      .reconf_dwrr_subcfg_sub     (reconf_dwrr_subcfg_sub),
      .reconf_dwrr_subcfg         (reconf_dwrr_subcfg),
      .dwrr_reconf_refile_busy    (dwrr_reconf_refile_busy),
      .integ_dwrr_flush_valid     (rebuild_dwrr_flush_valid),
      .integ_dwrr_flush_group     (rebuild_dwrr_flush_group),
      .dwrr_integ_flush_done      (dwrr_rebuild_flush_done),
      .integ_dwrr_owner_valid     (rebuild_dwrr_owner_valid),
      .integ_dwrr_owner_block     (rebuild_dwrr_owner_block),
      .dwrr_integ_owner_valid     (dwrr_rebuild_owner_valid),
      .dwrr_integ_owner           (dwrr_rebuild_owner),
      .dwrr_integ_owner_lost      (dwrr_rebuild_owner_lost),
      .dwrr_integ_walk_valid      (dwrr_audit_walk_valid),
      .dwrr_integ_walk_group      (dwrr_audit_walk_group),
      .dwrr_integ_walk_block      (dwrr_audit_walk_block),
      .dwrr_integ_block_used      (dwrr_audit_block_used),
      .dwrr_integ_walk_foreign    (dwrr_audit_foreign),
      .integ_dwrr_audit_valid     (walk_dwrr_valid),
      .integ_dwrr_audit_block_read(walk_dwrr_block_read),
      .integ_dwrr_audit_group     (walk_dwrr_group),
      .integ_dwrr_audit_block     (walk_dwrr_block),
      .integ_dwrr_audit_gen_sub   (walk_dwrr_gen_sub),
      .dwrr_integ_audit_grant     (dwrr_walk_grant),
      .dwrr_integ_audit_busy      (dwrr_walk_busy),
      .dwrr_integ_audit_rsp_valid (dwrr_walk_rsp_valid),
      .dwrr_integ_audit_rsp_lost  (dwrr_walk_rsp_lost),
      .dwrr_integ_audit_rings     (dwrr_walk_rings),
      .dwrr_integ_audit_entries   (dwrr_walk_entries),
      .dwrr_integ_audit_link      (dwrr_walk_link),
      .dwrr_integ_audit_owner     (dwrr_walk_owner),
      .dwrr_integ_audit_gen       (dwrr_walk_gen),
      .dwrr_errlog_valid          (dwrr_repeat_valid),
      .dwrr_errlog_rec            (dwrr_repeat_rec),
      .dwrr_integ_scrub           (dwrr_integ_scrub),
      .dwrr_csr_rekeys            (dwrr_csr_rekeys)
  );

  // ---------------------------------------------------------------------------
  // Heap engines
  // ---------------------------------------------------------------------------

  logic                                                        bind_route_valid;
  logic                                                        bind_route_ready;
  logic                     [   GROUP_W-1:0]                   bind_route_group;
  logic                                                        bind_route_heap;
  logic                     [    HEAP_W-1:0]                   bind_route_engine;
  logic                     [NUM_GROUPS-1:0]                   route_heap_mode;
  logic                     [NUM_GROUPS-1:0][      HEAP_W-1:0] route_heap_engine;
  logic                     [NUM_GROUPS-1:0]                   route_group_quiet;
  logic                     [NUM_GROUPS-1:0][         SUB_W:0] route_group_active;
  logic                     [ NUM_HEAPS-1:0]                   route_heap_head_valid;
  logic                     [ NUM_HEAPS-1:0]                   route_heap_head_ready;
  sub_head_t                [ NUM_HEAPS-1:0]                   route_heap_head;
  logic                     [ NUM_HEAPS-1:0]                   heap_merge_head_valid;
  logic                     [ NUM_HEAPS-1:0]                   heap_merge_head_ready;
  group_head_t              [ NUM_HEAPS-1:0]                   heap_merge_head;
  logic                                                        merge_route_taken;
  logic                     [   GROUP_W-1:0]                   merge_route_group;
  logic                     [ NUM_HEAPS-1:0]                   reconf_heap_bind_valid;
  logic                     [ NUM_HEAPS-1:0][     GROUP_W-1:0] reconf_heap_bind_group;
  logic                     [ NUM_HEAPS-1:0]                   heap_reconf_clearing;
  logic                     [ NUM_HEAPS-1:0][HEAP_COUNT_W-1:0] heap_reconf_children;
  logic                     [ NUM_HEAPS-1:0]                   heap_quarantine;
  logic                     [ NUM_HEAPS-1:0]                   rebuild_heap_flush;
  logic                     [ NUM_HEAPS-1:0]                   heap_delete_ready;
  logic                     [ NUM_HEAPS-1:0]                   heap_delete_done;
  logic                     [ NUM_HEAPS-1:0]                   heap_delete_found;
  vhq_heap_pkg::heap_node_t [ NUM_HEAPS-1:0]                   heap_delete_node;

  // migration and mode policy
  localparam int unsigned HEAP_ENTRIES = vhq_heap_pkg::heap_entries(HEAP_LEVELS);

  logic                         route_guard_valid;
  logic        [   GROUP_W-1:0] route_guard_group;
  logic        [           8:0] regs_bind_low;
  logic        [           8:0] regs_bind_high;
  logic                         bind_refuse_valid;
  logic        [   GROUP_W-1:0] bind_refuse_group;
  logic                         bind_high_refuse_valid;
  logic                         bind_high_held;
  logic        [NUM_GROUPS-1:0] bind_group_waiting;
  logic        [NUM_GROUPS-1:0] bind_group_wants;
  logic        [NUM_GROUPS-1:0] bind_group_guarded;
  group_mode_e [NUM_GROUPS-1:0] bind_group_mode;
  logic        [ NUM_HEAPS-1:0] bind_engine_bound;
  logic                         route_move_start;
  logic        [   GROUP_W-1:0] route_move_group;
  logic                         route_move_from_heap;
  logic        [    HEAP_W-1:0] route_move_from_engine;
  logic                         route_move_to_heap;
  logic        [    HEAP_W-1:0] route_move_to_engine;
  logic                         route_move_owed_none;
  logic                         route_move_scan;
  logic                         route_move_unfiled;
  logic                         move_busy;
  logic        [   GROUP_W-1:0] move_group;
  logic                         move_divert;
  logic                         move_carried;
  logic                         move_carried_seen;
  logic                         move_from_heap;
  logic        [    HEAP_W-1:0] move_from_engine;
  logic                         move_done;
  logic                         move_to_heap;
  logic        [    HEAP_W-1:0] move_to_engine;
  logic                         move_route_valid;
  logic                         move_route_ready;
  sub_head_t                    move_route_head;
  logic                         move_route_heap;
  logic        [    HEAP_W-1:0] move_route_engine;
  logic                         merge_move_valid;
  group_head_t                  merge_move_head;
  group_head_t                  merge_route_head;
  logic                         move_reconf_rd_en;
  logic                         move_reconf_bank;
  logic        [     SUB_W-1:0] move_reconf_sub;
  logic                         reconf_move_grant;
  logic                         reconf_move_valid;
  sub_cfg_t                     reconf_move_subcfg;
  logic        [          15:0] move_last_cycles;
  logic        [       SUB_W:0] move_last_children;
  logic                         move_errlog_valid;
  err_rec_t                     move_errlog_rec;
  logic                         route_hold_empty;
  logic                         route_mirror_valid;
  sub_head_t                    route_mirror_head;

  // group moves seen by the router and the merge: a migration, or a rebuild
  // that takes the migration's place while it runs
  logic                         rebuild_busy;
  logic        [   GROUP_W-1:0] rebuild_group;
  logic                         rebuild_divert;
  logic                         rebuild_merge_divert;
  logic                         rebuild_hold_off;
  logic                         rebuild_route_reports;
  logic                         rebuild_route_leave;
  logic                         rebuild_handoff_valid;
  sub_head_t                    rebuild_handoff_head;
  logic                         reconf_rebuild_refile_valid;
  logic        [   GROUP_W-1:0] reconf_rebuild_refile_group;
  logic                         rebuild_reconf_refile_busy;
  logic                         port_rebuild_group_busy;
  logic                         port_rebuild_group_head;
  logic                         rebuild_port_withdraw_valid;
  logic        [   GROUP_W-1:0] rebuild_port_withdraw_group;

  // A head dropped by a refile is shown to the location table as a group
  // record without a head, in a cycle the merge leaves free. The refile's
  // next record waits for it, so the table never writes the dropped head
  // back into the old group.
  logic                         loc_withdraw_q;
  logic        [   GROUP_W-1:0] loc_withdraw_group_q;
  group_head_t                  loc_merge_head;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      loc_withdraw_q       <= 1'b0;
      loc_withdraw_group_q <= '0;
    end else if (rebuild_port_withdraw_valid) begin
      loc_withdraw_q       <= 1'b1;
      loc_withdraw_group_q <= rebuild_port_withdraw_group;
    end else if (!merge_route_taken) begin
      loc_withdraw_q <= 1'b0;
    end
  end

  always_comb begin
    loc_merge_head = merge_route_head;
    if (!merge_route_taken) begin
      loc_merge_head       = '0;
      loc_merge_head.kind  = GROUP_EV_SERVED;
      loc_merge_head.group = loc_withdraw_group_q;
    end
  end

  // The merge follows the rebuild's own divert, which ends early in a refile
  logic unused_rebuild_divert;
  assign unused_rebuild_divert = rebuild_divert;

  // Subscribers that a refile moves to another group join the class
  // selector's records ahead of them, as activations of their new groups
  assign csel_dwrr_head_valid  = rebuild_handoff_valid || csel_out_head_valid;
  assign csel_dwrr_head        = rebuild_handoff_valid ? rebuild_handoff_head : csel_out_head;
  assign csel_out_head_ready   = csel_dwrr_head_ready && !rebuild_handoff_valid;
  logic                    rebuild_heap;
  logic      [ HEAP_W-1:0] rebuild_engine;
  logic                    rebuild_route_valid;
  sub_head_t               rebuild_route_head;
  logic                    group_move_busy;
  logic      [GROUP_W-1:0] group_move_group;
  logic                    group_move_divert;
  logic                    group_move_carried;
  logic                    group_move_carried_seen;
  logic                    group_move_done;
  logic                    group_move_from_heap;
  logic      [ HEAP_W-1:0] group_move_from_engine;
  logic                    group_move_to_heap;
  logic      [ HEAP_W-1:0] group_move_to_engine;
  logic                    group_move_route_valid;
  logic                    group_move_route_ready;
  sub_head_t               group_move_route_head;
  logic                    group_move_route_heap;
  logic      [ HEAP_W-1:0] group_move_route_engine;
  logic                    group_move_answer_valid;
  logic                    rebuild_reconf_rd_en;
  logic      [  SUB_W-1:0] rebuild_reconf_sub;
  logic                    group_reconf_rd_en;
  logic      [  SUB_W-1:0] group_reconf_sub;
  logic                    group_reconf_bank;

  assign group_move_busy = move_busy || rebuild_busy;
  assign group_move_group = rebuild_busy ? rebuild_group : move_group;
  assign group_move_divert = rebuild_busy ? rebuild_merge_divert : move_divert;
  assign group_move_carried = !rebuild_busy && move_carried;
  assign group_move_carried_seen = !rebuild_busy && move_carried_seen;
  assign group_move_done = !rebuild_busy && move_done;
  assign group_move_from_heap = rebuild_busy ? rebuild_heap : move_from_heap;
  assign group_move_from_engine = rebuild_busy ? rebuild_engine : move_from_engine;
  assign group_move_to_heap = rebuild_busy ? rebuild_heap : move_to_heap;
  assign group_move_to_engine = rebuild_busy ? rebuild_engine : move_to_engine;
  assign group_move_route_valid  = rebuild_busy ? (rebuild_route_valid && !loc_withdraw_q) :
      move_route_valid;
  assign group_move_route_head = rebuild_busy ? rebuild_route_head : move_route_head;
  assign group_move_route_heap = rebuild_busy ? rebuild_heap : move_route_heap;
  assign group_move_route_engine = rebuild_busy ? rebuild_engine : move_route_engine;
  assign move_route_ready = !rebuild_busy && group_move_route_ready;
  assign merge_move_valid = !rebuild_busy && group_move_answer_valid;
  assign group_reconf_rd_en = rebuild_busy ? rebuild_reconf_rd_en : move_reconf_rd_en;
  assign group_reconf_sub = rebuild_busy ? rebuild_reconf_sub : move_reconf_sub;
  assign group_reconf_bank = rebuild_busy ? active_bank : move_reconf_bank;

  // The engines' child counts are not read
  logic unused_bind;

  assign unused_bind = ^heap_reconf_children;

  vhq_mode_route #(
      .NUM_GROUPS  (NUM_GROUPS),
      .NUM_HEAPS   (NUM_HEAPS),
      .HEAP_ENTRIES(HEAP_ENTRIES)
  ) u_mode_route (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .csel_route_head_valid (csel_dwrr_head_valid),
      .csel_route_head_ready (csel_dwrr_head_ready),
      .csel_route_head       (csel_dwrr_head),
      .route_dwrr_head_valid (route_dwrr_head_valid),
      .route_dwrr_head_ready (route_dwrr_head_ready),
      .route_dwrr_head       (route_dwrr_head),
      .route_heap_head_valid (route_heap_head_valid),
      .route_heap_head_ready (route_heap_head_ready),
      .route_heap_head       (route_heap_head),
      .merge_route_taken     (merge_route_taken),
      .merge_route_group     (merge_route_group),
      .merge_route_reselect  (merge_route_head.kind == GROUP_EV_RESELECT),
      .bind_route_valid      (bind_route_valid),
      .bind_route_ready      (bind_route_ready),
      .bind_route_group      (bind_route_group),
      .bind_route_heap       (bind_route_heap),
      .bind_route_engine     (bind_route_engine),
      .route_move_start      (route_move_start),
      .route_move_group      (route_move_group),
      .route_move_from_heap  (route_move_from_heap),
      .route_move_from_engine(route_move_from_engine),
      .route_move_to_heap    (route_move_to_heap),
      .route_move_to_engine  (route_move_to_engine),
      .route_move_owed_none  (route_move_owed_none),
      .route_move_scan       (route_move_scan),
      .route_move_unfiled    (route_move_unfiled),
      .route_guard_valid     (route_guard_valid),
      .route_guard_group     (route_guard_group),
      .move_busy             (group_move_busy),
      .move_group            (group_move_group),
      .move_carried          (group_move_carried),
      .move_carried_seen     (group_move_carried_seen),
      .move_done             (group_move_done),
      .move_to_heap          (group_move_to_heap),
      .move_to_engine        (group_move_to_engine),
      .move_route_valid      (group_move_route_valid),
      .move_route_ready      (group_move_route_ready),
      .move_route_head       (group_move_route_head),
      .move_route_heap       (group_move_route_heap),
      .move_route_engine     (group_move_route_engine),
      .move_route_reports    (rebuild_busy && rebuild_route_reports),
      .move_leave            (rebuild_busy && rebuild_route_leave),
      .move_hold_off         (rebuild_hold_off),
      .route_heap_mode       (route_heap_mode),
      .route_heap_engine     (route_heap_engine),
      .route_group_quiet     (route_group_quiet),
      .route_group_active    (route_group_active),
      .route_hold_empty      (route_hold_empty),
      .route_mirror_valid    (route_mirror_valid),
      .route_mirror_head     (route_mirror_head)
  );

  // Move scan of the location table and the head-length mirror
  localparam int unsigned MIRROR_ROWS = vhq_integ_rebuild_pkg::mirror_rows(NUM_SUBS);
  localparam int unsigned MIRROR_ROW_W = (MIRROR_ROWS > 1) ? $clog2(MIRROR_ROWS) : 1;

  logic move_loc_rd_valid;
  logic [SUB_W-4:0] move_loc_rd_row;
  sub_loc_e [LOC_ROW_SUBS-1:0] loc_move_rd_data;
  logic move_mirror_rd_en;
  logic [MIRROR_ROW_W-1:0] move_mirror_row;
  vhq_integ_rebuild_pkg::mirror_slot_t [vhq_integ_rebuild_pkg::MIRROR_SLOTS-1:0]
                                          mirror_rebuild_slots;
  logic [vhq_integ_rebuild_pkg::MIRROR_SLOTS-1:0] mirror_rebuild_lost;

  vhq_mode_move #(
      .NUM_GROUPS(NUM_GROUPS),
      .NUM_SUBS  (NUM_SUBS)
  ) u_mode_move (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .active_bank           (active_bank),
      .route_move_start      (route_move_start),
      .route_move_group      (route_move_group),
      .route_move_from_heap  (route_move_from_heap),
      .route_move_from_engine(route_move_from_engine),
      .route_move_to_heap    (route_move_to_heap),
      .route_move_to_engine  (route_move_to_engine),
      .route_move_owed_none  (route_move_owed_none),
      .route_move_scan       (route_move_scan),
      .route_move_unfiled    (route_move_unfiled),
      .move_busy             (move_busy),
      .move_group            (move_group),
      .move_divert           (move_divert),
      .move_carried          (move_carried),
      .move_carried_seen     (move_carried_seen),
      .move_from_heap        (move_from_heap),
      .move_from_engine      (move_from_engine),
      .move_done             (move_done),
      .move_to_heap          (move_to_heap),
      .move_to_engine        (move_to_engine),
      .move_route_valid      (move_route_valid),
      .move_route_ready      (move_route_ready),
      .move_route_head       (move_route_head),
      .move_route_heap       (move_route_heap),
      .move_route_engine     (move_route_engine),
      .merge_move_valid      (merge_move_valid),
      .merge_move_head       (merge_move_head),
      .merge_move_taken      (merge_route_taken),
      .merge_move_taken_head (merge_route_head),
      .move_reconf_rd_en     (move_reconf_rd_en),
      .move_reconf_bank      (move_reconf_bank),
      .move_reconf_sub       (move_reconf_sub),
      .reconf_move_grant     (reconf_move_grant),
      .reconf_move_valid     (reconf_move_valid),
      .reconf_move_subcfg    (reconf_move_subcfg),
      .move_loc_rd_valid     (move_loc_rd_valid),
      .move_loc_rd_row       (move_loc_rd_row),
      .loc_move_rd_data      (loc_move_rd_data),
      .move_mirror_rd_en     (move_mirror_rd_en),
      .move_mirror_row       (move_mirror_row),
      .mirror_move_slots     (mirror_rebuild_slots),
      .mirror_move_lost      (mirror_rebuild_lost),
      .move_last_cycles      (move_last_cycles),
      .move_last_children    (move_last_children),
      .move_errlog_valid     (move_errlog_valid),
      .move_errlog_rec       (move_errlog_rec),
      .move_integ_scrub      (move_integ_scrub)
  );

  // Re-keys applied, counted in REKEYS
  logic [NUM_HEAPS-1:0][REKEY_COUNT_W-1:0] heap_csr_rekeys;

  for (genvar engine = 0; engine < NUM_HEAPS; engine++) begin : g_heap
    vhq_heap #(
        .NUM_SUBS   (NUM_SUBS),
        .HEAP_LEVELS(HEAP_LEVELS),
        .ENGINE     (engine)
    ) u_heap (
        .clk                    (clk),
        .rst_n                  (rst_sync_n),
        .heap_init_done         (heap_init_done[engine]),
        .reconf_heap_bind_valid (reconf_heap_bind_valid[engine]),
        .reconf_heap_bind_group (reconf_heap_bind_group[engine]),
        .heap_reconf_clearing   (heap_reconf_clearing[engine]),
        .heap_reconf_children   (heap_reconf_children[engine]),
        .csel_heap_head_valid   (route_heap_head_valid[engine]),
        .csel_heap_head_ready   (route_heap_head_ready[engine]),
        .csel_heap_head         (route_heap_head[engine]),
        .heap_port_head_valid   (heap_merge_head_valid[engine]),
        .heap_port_head_ready   (heap_merge_head_ready[engine]),
        .heap_port_head         (heap_merge_head[engine]),
        .integ_heap_delete_valid(1'b0),
        .integ_heap_delete_ready(heap_delete_ready[engine]),
        .integ_heap_delete_sub  ('0),
        .heap_integ_delete_done (heap_delete_done[engine]),
        .heap_integ_delete_found(heap_delete_found[engine]),
        .heap_integ_delete_node (heap_delete_node[engine]),
        .heap_integ_quarantine  (heap_quarantine[engine]),
        .heap_integ_map_scan    (heap_audit_map_scan[engine]),
        .heap_integ_map_data    (heap_audit_map_data[engine]),
        .heap_integ_map_write   (heap_audit_map_write[engine]),
        .heap_integ_map_sub     (heap_audit_map_sub[engine]),
        .heap_integ_map_wr_data (heap_audit_map_wr_data[engine]),
        .heap_integ_group       (heap_audit_group[engine]),
        .integ_heap_flush       (rebuild_heap_flush[engine]),
        .heap_errlog_valid      (err_valid[ERR_HEAP_FIRST+engine]),
        .heap_errlog_rec        (err_rec[ERR_HEAP_FIRST+engine]),
        .heap_integ_scrub       (heap_integ_scrub[engine]),
        .heap_csr_rekeys        (heap_csr_rekeys[engine])
    );

    assign heap_audit_map_scrub[engine] = heap_integ_scrub[engine][0];
  end

  for (genvar engine = NUM_HEAPS; engine < HEAPS_MAX; engine++) begin : g_no_heap
    assign err_valid[ERR_HEAP_FIRST+engine] = 1'b0;
    assign err_rec[ERR_HEAP_FIRST+engine]   = '0;
  end

  // Deletions wait for the integrity unit
  logic unused_heap_delete;

  assign unused_heap_delete = ^{heap_delete_ready, heap_delete_done, heap_delete_found,
                                heap_delete_node};

  vhq_head_merge #(
      .NUM_HEAPS(NUM_HEAPS)
  ) u_head_merge (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .dwrr_merge_head_valid(dwrr_port_head_valid),
      .dwrr_merge_head_ready(dwrr_port_head_ready),
      .dwrr_merge_head      (dwrr_port_head),
      .heap_merge_head_valid(heap_merge_head_valid),
      .heap_merge_head_ready(heap_merge_head_ready),
      .heap_merge_head      (heap_merge_head),
      .merge_port_head_valid(merge_port_head_valid),
      .merge_port_head_ready(merge_port_head_ready),
      .merge_port_head      (merge_port_head),
      .merge_route_taken    (merge_route_taken),
      .merge_route_group    (merge_route_group),
      .merge_route_head     (merge_route_head),
      .move_divert          (group_move_divert),
      .move_group           (group_move_group),
      .move_from_heap       (group_move_from_heap),
      .move_from_engine     (group_move_from_engine),
      .move_to_heap         (group_move_to_heap),
      .move_to_engine       (group_move_to_engine),
      .move_carried_seen    (group_move_carried_seen),
      .merge_move_valid     (group_move_answer_valid),
      .merge_move_head      (merge_move_head)
  );

  // ---------------------------------------------------------------------------
  // Group and port stage
  // ---------------------------------------------------------------------------

  // Groups held out of the choice while they are rebuilt
  logic [NUM_GROUPS-1:0] rebuild_port_quarantine;

  // Class backlog changes, each charged to the group its subscriber is
  // counted in, for the port stage and the watchdog
  vhq_reconf_charge #(
      .NUM_SUBS(NUM_SUBS)
  ) u_reconf_charge (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .csel_port_backlog_valid(csel_charge_valid),
      .csel_port_backlog_group(csel_charge_group),
      .csel_port_backlog_cls  (csel_charge_cls),
      .csel_port_backlog_up   (csel_charge_up),
      .csel_port_backlog_sub  (csel_charge_sub),
      .rebuild_charge_valid   (rebuild_charge_valid),
      .charge_rebuild_ready   (charge_rebuild_ready),
      .rebuild_charge_sub     (rebuild_charge_sub),
      .rebuild_charge_group   (rebuild_charge_group),
      .charge_rebuild_busy    (charge_rebuild_busy),
      .charge_valid           (csel_port_backlog_valid),
      .charge_group           (csel_port_backlog_group),
      .charge_cls             (csel_port_backlog_cls),
      .charge_up              (csel_port_backlog_up)
  );

  // Gate nets, driven by the gate unit below
  logic [NUM_PORTS-1:0] gate_port_gated;
  logic [NUM_PORTS-1:0] gate_port_hold;
  logic [NUM_PORTS-1:0] gate_port_shut;
  logic [NUM_PORTS-1:0][CLASSES-1:0] gate_port_preview;
  logic [NUM_PORTS-1:0][CLASSES-1:0] gate_port_open;
  logic [NUM_PORTS-1:0][CLASSES-1:0] gate_port_lead;
  logic [NUM_PORTS-1:0][CLASSES-1:0][vhq_gate_pkg::GTIME_W-1:0] gate_port_open_time;
  logic [NUM_PORTS-1:0][CLASSES-1:0][vhq_gate_pkg::GTIME_W-1:0] gate_port_close_time;
  logic port_gate_fit_valid;
  logic [PORT_W-1:0] port_gate_fit_port;
  logic [CLASS_W-1:0] port_gate_fit_class;
  logic [LEN_W-1:0] port_gate_fit_length;
  rate_e port_gate_fit_rate;
  logic [LATENCY_NS_W-1:0] port_gate_fit_latency;
  logic [vhq_gate_pkg::GTIME_W-1:0] port_gate_fit_now;
  logic gate_port_fit_valid;
  logic gate_port_fit;
  logic [PORT_W-1:0] gate_port_fit_port;
  logic [CLASS_W-1:0] gate_port_fit_class;

  vhq_port #(
      .NUM_PORTS      (NUM_PORTS),
      .GROUPS_PER_PORT(GROUPS_PER_PORT),
      .GATES_EN       (32'(GATES_EN))
  ) u_port (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .sched_enable             (sched_enable),
      .active_bank              (active_bank),
      .tod_ns                   (tod_ns),
      .port_xoff                (port_xoff[NUM_PORTS-1:0]),
      .pfc_pause                (pfc_pause[NUM_PORTS-1:0]),
      .gate_port_gated          (gate_port_gated),
      .gate_port_hold           (gate_port_hold),
      .gate_port_shut           (gate_port_shut),
      .gate_port_preview        (gate_port_preview),
      .gate_port_open           (gate_port_open),
      .gate_port_lead           (gate_port_lead),
      .gate_port_open_time      (gate_port_open_time),
      .gate_port_close_time     (gate_port_close_time),
      .port_gate_fit_valid      (port_gate_fit_valid),
      .port_gate_fit_port       (port_gate_fit_port),
      .port_gate_fit_class      (port_gate_fit_class),
      .port_gate_fit_length     (port_gate_fit_length),
      .port_gate_fit_rate       (port_gate_fit_rate),
      .port_gate_fit_latency    (port_gate_fit_latency),
      .port_gate_fit_now        (port_gate_fit_now),
      .gate_port_fit_valid      (gate_port_fit_valid),
      .gate_port_fit            (gate_port_fit),
      .gate_port_fit_port       (gate_port_fit_port),
      .gate_port_fit_class      (gate_port_fit_class),
      .port_csel_serve_valid    (port_csel_serve_valid),
      .port_csel_serve_ready    (port_csel_serve_ready),
      .port_csel_serve          (port_csel_serve),
      .port_qtab_decide_valid   (port_qtab_decide_valid),
      .port_qtab_decide_ready   (port_qtab_decide_ready),
      .port_qtab_decide         (port_qtab_decide),
      .port_qtab_decide_armed   (port_qtab_decide_armed),
      .port_csel_reselect_valid (port_csel_reselect_valid),
      .port_csel_reselect_ready (port_csel_reselect_ready),
      .port_csel_reselect       (port_csel_reselect),
      .port_csel_allowed        (port_csel_allowed),
      .dwrr_port_head_valid     (merge_port_head_valid),
      .dwrr_port_head_ready     (merge_port_head_ready),
      .dwrr_port_head           (merge_port_head),
      .shaper_port_answer_valid (shaper_answer_valid),
      .shaper_port_mark_valid   (shaper_answer_valid && shaper_answer.group_shaped),
      .shaper_port_mark_group   (shaper_answer.group),
      .shaper_port_return_valid (shaper_return_valid && shaper_return_group),
      .shaper_port_return_ready (shaper_port_return_ready),
      .shaper_port_return_group (GROUP_W'(shaper_return.node)),
      .csel_port_backlog_valid  (csel_port_backlog_valid),
      .csel_port_backlog_group  (csel_port_backlog_group),
      .csel_port_backlog_cls    (csel_port_backlog_cls),
      .csel_port_backlog_up     (csel_port_backlog_up),
      .port_reconf_grpcfg_rd_en (port_reconf_grpcfg_rd_en),
      .port_reconf_grpcfg_bank  (port_reconf_grpcfg_bank),
      .port_reconf_grpcfg_group (port_reconf_grpcfg_group),
      .reconf_port_grpcfg       (reconf_port_grpcfg),
      .reconf_port_cfg          (reconf_port_cfg),
      .port_reconf_bank_busy    (port_reconf_bank_busy),
      .csr_port_ind_valid       (csr_port_ind_valid),
      .csr_port_ind             (csr_ind),
      .port_csr_ind_valid       (port_csr_ind_valid),
      .port_csr_ind             (port_csr_ind),
      .port_errlog_valid        (err_valid[int'(SRC_PORT)]),
      .port_errlog_rec          (err_rec[int'(SRC_PORT)]),
      .integ_port_quarantine    (rebuild_port_quarantine),
      .integ_port_withdraw_valid(rebuild_port_withdraw_valid),
      .integ_port_withdraw_group(rebuild_port_withdraw_group),
      .integ_port_busy_group    (rebuild_group),
      .port_integ_group_busy    (port_rebuild_group_busy),
      .port_integ_group_head    (port_rebuild_group_head)
  );

  // ---------------------------------------------------------------------------
  // Configuration banks
  // ---------------------------------------------------------------------------

  vhq_reconf #(
      .NUM_SUBS       (NUM_SUBS),
      .NUM_PORTS      (NUM_PORTS),
      .GROUPS_PER_PORT(GROUPS_PER_PORT)
  ) u_reconf (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .reconf_init_done           (reconf_init_done),
      .active_bank                (active_bank),
      .csel_reconf_subcfg_rd_en   (csel_reconf_subcfg_rd_en),
      .csel_reconf_subcfg_bank    (csel_reconf_subcfg_bank),
      .csel_reconf_subcfg_sub     (csel_reconf_subcfg_sub),
      .reconf_csel_subcfg         (reconf_csel_subcfg),
      .move_reconf_subcfg_rd_en   (group_reconf_rd_en),
      .move_reconf_subcfg_bank    (group_reconf_bank),
      .move_reconf_subcfg_sub     (group_reconf_sub),
      .reconf_move_subcfg_grant   (reconf_move_grant),
      .reconf_move_subcfg_valid   (reconf_move_valid),
      .reconf_move_subcfg         (reconf_move_subcfg),
      .port_reconf_grpcfg_rd_en   (port_reconf_grpcfg_rd_en),
      .port_reconf_grpcfg_bank    (port_reconf_grpcfg_bank),
      .port_reconf_grpcfg_group   (port_reconf_grpcfg_group),
      .reconf_port_grpcfg         (reconf_port_grpcfg),
      .reconf_bind_cfg_valid      (reconf_bind_cfg_valid),
      .reconf_bind_cfg_group      (reconf_bind_cfg_group),
      .reconf_bind_cfg_mode       (reconf_bind_cfg_mode),
      .reconf_class_profile       (reconf_class_profile),
      .reconf_port_cfg            (reconf_port_cfg),
      .port_reconf_bank_busy      (port_reconf_bank_busy),
      .reconf_dwrr_subcfg_valid   (reconf_dwrr_subcfg_valid),
      .reconf_dwrr_subcfg_sub     (reconf_dwrr_subcfg_sub),
      .reconf_dwrr_subcfg         (reconf_dwrr_subcfg),
      .dwrr_reconf_refile_busy    (dwrr_reconf_refile_busy),
      .reconf_rebuild_refile_valid(reconf_rebuild_refile_valid),
      .reconf_rebuild_refile_group(reconf_rebuild_refile_group),
      .rebuild_reconf_refile_busy (rebuild_reconf_refile_busy),
      .csr_reconf_commit          (csr_reconf_commit),
      .reconf_csr_commit_busy     (reconf_bind_commit_busy),
      .reconf_csr_commit_done     (reconf_bind_commit_done),
      .reconf_csr_commit_refused  (reconf_csr_commit_refused),
      .csr_reconf_ind_valid       (csr_reconf_ind_valid),
      .csr_reconf_ind             (csr_ind),
      .reconf_csr_ind_valid       (reconf_csr_ind_valid),
      .reconf_csr_ind             (reconf_csr_ind),
      .reconf_errlog_valid        (err_valid[int'(SRC_RECONF)]),
      .reconf_errlog_rec          (err_rec[int'(SRC_RECONF)]),
      .reconf_integ_scrub         (reconf_integ_scrub)
  );

  vhq_reconf_bind #(
      .NUM_GROUPS  (NUM_GROUPS),
      .NUM_HEAPS   (NUM_HEAPS),
      .HEAP_ENTRIES(HEAP_ENTRIES)
  ) u_reconf_bind (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .reconf_bind_cfg_valid  (reconf_bind_cfg_valid),
      .reconf_bind_cfg_group  (reconf_bind_cfg_group),
      .reconf_bind_cfg_mode   (reconf_bind_cfg_mode),
      .reconf_bind_commit_busy(reconf_bind_commit_busy),
      .reconf_bind_commit_done(reconf_bind_commit_done),
      .bind_csr_commit_busy   (reconf_csr_commit_busy),
      .bind_csr_commit_done   (reconf_csr_commit_done),
      .bind_route_valid       (bind_route_valid),
      .bind_route_ready       (bind_route_ready),
      .bind_route_group       (bind_route_group),
      .bind_route_heap        (bind_route_heap),
      .bind_route_engine      (bind_route_engine),
      .route_heap_mode        (route_heap_mode),
      .route_heap_engine      (route_heap_engine),
      .route_group_quiet      (route_group_quiet),
      .route_group_active     (route_group_active),
      .route_guard_valid      (route_guard_valid),
      .route_guard_group      (route_guard_group),
      .move_busy              (move_busy),
      .move_to_heap           (move_to_heap),
      .move_to_engine         (move_to_engine),
      .regs_bind_low          (regs_bind_low),
      .regs_bind_high         (regs_bind_high),
      .reconf_heap_bind_valid (reconf_heap_bind_valid),
      .reconf_heap_bind_group (reconf_heap_bind_group),
      .heap_reconf_clearing   (heap_reconf_clearing),
      .bind_refused_count     (bind_refused_count),
      .bind_refuse_valid      (bind_refuse_valid),
      .bind_refuse_group      (bind_refuse_group),
      .bind_high_refuse_valid (bind_high_refuse_valid),
      .bind_high_held         (bind_high_held),
      .bind_group_waiting     (bind_group_waiting),
      .bind_group_wants       (bind_group_wants),
      .bind_group_guarded     (bind_group_guarded),
      .bind_group_mode        (bind_group_mode),
      .bind_engine_bound      (bind_engine_bound),
      .move_errlog_valid      (move_errlog_valid),
      .move_errlog_rec        (move_errlog_rec),
      .bind_errlog_valid      (err_valid[ERR_BIND]),
      .bind_errlog_rec        (err_rec[ERR_BIND])
  );

  // ---------------------------------------------------------------------------
  // Indirect access routing
  // ---------------------------------------------------------------------------

  vhq_ind_route #(
      .IND_TAG_W(IND_TAG_W)
  ) u_ind_route (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .csr_ind_valid       (csr_ind_valid),
      .csr_ind_table       (csr_ind.table_id),
      .csr_ind_tag         (csr_ind_tag),
      .csr_ind_open        (csr_ind_open),
      .ind_csr_valid       (ind_csr_valid),
      .ind_csr             (ind_csr),
      .ind_csr_tag         (ind_csr_tag),
      .ind_csr_dropped     (ind_csr_dropped),
      .csr_qtab_ind_valid  (csr_qtab_ind_valid),
      .qtab_csr_ind_valid  (qtab_csr_ind_valid),
      .qtab_csr_ind        (qtab_csr_ind),
      .csr_csel_ind_valid  (csr_csel_ind_valid),
      .csel_csr_ind_valid  (csel_csr_ind_valid),
      .csel_csr_ind        (csel_csr_ind),
      .csr_dwrr_ind_valid  (csr_dwrr_ind_valid),
      .dwrr_csr_ind_valid  (dwrr_csr_ind_valid),
      .dwrr_csr_ind        (dwrr_csr_ind),
      .csr_port_ind_valid  (csr_port_ind_valid),
      .port_csr_ind_valid  (port_csr_ind_valid),
      .port_csr_ind        (port_csr_ind),
      .csr_reconf_ind_valid(csr_reconf_ind_valid),
      .reconf_csr_ind_valid(reconf_csr_ind_valid),
      .reconf_csr_ind      (reconf_csr_ind),
      .csr_shaper_ind_valid(csr_shaper_ind_valid),
      .shaper_csr_ind_valid(shaper_csr_ind_valid),
      .shaper_csr_ind      (shaper_csr_ind),
      .csr_gate_ind_valid  (csr_gate_ind_valid),
      .gate_csr_ind_valid  (gate_csr_ind_valid),
      .gate_csr_ind        (gate_csr_ind),
      .csr_stats_ind_valid (csr_stats_ind_valid),
      .stats_csr_ind_valid (stats_csr_ind_valid),
      .stats_csr_ind       (stats_csr_ind),
      .csr_integ_ind_valid (csr_integ_ind_valid),
      .integ_csr_ind_valid (integ_csr_ind_valid),
      .integ_csr_ind       (integ_csr_ind),
      .csr_mode_ind_valid  (csr_mode_ind_valid),
      .mode_csr_ind_valid  (mode_csr_ind_valid),
      .mode_csr_ind        (mode_csr_ind)
  );

  // ---------------------------------------------------------------------------
  // Registers and error log
  // ---------------------------------------------------------------------------

  assign err_valid[int'(SRC_CSR)] = 1'b0;
  assign err_rec[int'(SRC_CSR)]   = '0;

  vhq_errlog u_errlog (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .tod_ns                   (tod_ns),
      .src_valid                (err_valid),
      .src_rec                  (err_rec),
      .errlog_csr_valid         (errlog_csr_valid),
      .errlog_csr_rec           (errlog_csr_rec),
      .errlog_csr_time          (errlog_csr_time),
      .errlog_csr_count         (errlog_csr_count),
      .errlog_csr_overflow      (errlog_csr_overflow),
      .errlog_csr_irq_error     (errlog_csr_irq_error),
      .errlog_csr_irq_overflow  (errlog_csr_irq_overflow),
      .csr_errlog_pop           (csr_errlog_pop),
      .csr_errlog_clear_overflow(csr_errlog_clear_overflow),
      .errlog_integ_scrub       (errlog_integ_scrub)
  );

  vhq_csr #(
      .IND_TAG_W (IND_TAG_W),
      .IND_DROP_W(IND_DROP_W),
      .NUM_HEAPS (NUM_HEAPS)
  ) u_csr (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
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
      .csr_unit_reg             (csr_unit_reg),
      .unit_csr_reg             (unit_csr_reg),
      .unit_csr_irq             (unit_csr_irq)
  );

  assign unit_csr_reg = stats_csr_reg | gate_csr_reg | shaper_csr_reg | integ_csr_reg |
      rebuild_csr_reg | mode_csr_reg | loop_csr_reg;
  assign unit_csr_irq = stats_csr_irq | gate_csr_irq | shaper_csr_irq | integ_csr_irq |
      mode_csr_irq;

  // ---------------------------------------------------------------------------
  // Units not in this build
  // ---------------------------------------------------------------------------

  // Statistics
  if (STATS_EN) begin : g_stats
    logic          decide_charge_valid;
    stats_charge_t decide_charge;

    assign decide_charge_valid  = port_qtab_decide_valid && port_qtab_decide_ready;
    assign decide_charge.queue  = {port_qtab_decide.sub, port_qtab_decide.cls};
    assign decide_charge.length = port_qtab_decide.length;

    vhq_stats #(
        .NUM_SUBS(NUM_SUBS)
    ) u_stats (
        .clk                    (clk),
        .rst_n                  (rst_sync_n),
        .port_stats_charge_valid(decide_charge_valid),
        .port_stats_charge      (decide_charge),
        .csr_stats_ind_valid    (csr_stats_ind_valid),
        .csr_stats_ind          (csr_ind),
        .stats_csr_ind_valid    (stats_csr_ind_valid),
        .stats_csr_ind          (stats_csr_ind),
        .csr_stats_reg          (csr_unit_reg),
        .stats_csr_reg          (stats_csr_reg),
        .stats_csr_irq          (stats_csr_irq),
        .stats_errlog_valid     (err_valid[ERR_STATS]),
        .stats_errlog_rec       (err_rec[ERR_STATS]),
        .stats_integ_scrub      (stats_integ_scrub)
    );
  end else begin : g_no_stats
    assign stats_csr_reg        = '0;
    assign stats_csr_irq        = '0;
    assign stats_csr_ind_valid  = 1'b0;
    assign stats_csr_ind        = '0;
    assign err_valid[ERR_STATS] = 1'b0;
    assign err_rec[ERR_STATS]   = '0;
    assign stats_integ_scrub    = '0;
  end

  // Gates
  // The port stage takes the open mask, the lead announcement, the windows
  // and the fit check.

  if (GATES_EN) begin : g_gates
    localparam int unsigned GATE_PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

    vhq_gate #(
        .NUM_PORTS(NUM_PORTS)
    ) u_gate (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .gate_init_done       (gate_init_done),
        .tod_ns               (tod_ns),
        .active_bank          (active_bank),
        .reconf_port_cfg      (reconf_port_cfg),
        .csr_unit_reg         (csr_unit_reg),
        .gate_csr_reg         (gate_csr_reg),
        .gate_csr_irq         (gate_csr_irq),
        .csr_gate_ind_valid   (csr_gate_ind_valid),
        .csr_gate_ind         (csr_ind),
        .gate_csr_ind_valid   (gate_csr_ind_valid),
        .gate_csr_ind         (gate_csr_ind),
        .gate_errlog_valid    (err_valid[ERR_GATE]),
        .gate_errlog_rec      (err_rec[ERR_GATE]),
        .gate_port_gated      (gate_port_gated),
        .gate_port_hold       (gate_port_hold),
        .gate_port_shut       (gate_port_shut),
        .gate_port_preview    (gate_port_preview),
        .gate_port_open       (gate_port_open),
        .gate_port_lead       (gate_port_lead),
        .gate_port_open_time  (gate_port_open_time),
        .gate_port_close_time (gate_port_close_time),
        .port_gate_fit_valid  (port_gate_fit_valid),
        .port_gate_fit_port   (port_gate_fit_port[GATE_PORT_W-1:0]),
        .port_gate_fit_class  (port_gate_fit_class),
        .port_gate_fit_length (port_gate_fit_length),
        .port_gate_fit_rate   (port_gate_fit_rate),
        .port_gate_fit_latency(port_gate_fit_latency),
        .port_gate_fit_now    (port_gate_fit_now),
        .gate_port_fit_valid  (gate_port_fit_valid),
        .gate_port_fit        (gate_port_fit),
        .gate_port_fit_port   (gate_port_fit_port[GATE_PORT_W-1:0]),
        .gate_port_fit_class  (gate_port_fit_class),
        .gate_integ_scrub     (gate_integ_scrub)
    );

    if (GATE_PORT_W < PORT_W) begin : g_fit_port_high
      assign gate_port_fit_port[PORT_W-1:GATE_PORT_W] = '0;
    end
  end else begin : g_no_gates
    assign gate_init_done       = 1'b1;
    assign gate_integ_scrub     = '0;
    assign gate_port_gated      = '0;
    assign gate_port_hold       = '0;
    assign gate_port_shut       = '0;
    assign gate_port_preview    = '0;
    assign gate_port_open       = '1;
    assign gate_port_lead       = '0;
    assign gate_port_open_time  = '0;
    assign gate_port_close_time = '0;
    assign gate_port_fit_valid  = 1'b0;
    assign gate_port_fit        = 1'b0;
    assign gate_port_fit_port   = '0;
    assign gate_port_fit_class  = '0;
    assign gate_csr_reg         = '0;
    assign gate_csr_irq         = '0;
    assign gate_csr_ind_valid   = 1'b0;
    assign gate_csr_ind         = '0;
    assign err_valid[ERR_GATE]  = 1'b0;
    assign err_rec[ERR_GATE]    = '0;

    // No fit requests are answered without gates
    logic unused_fit_request;

    assign unused_fit_request = ^{port_gate_fit_valid, port_gate_fit_port, port_gate_fit_class,
                                  port_gate_fit_length, port_gate_fit_rate, port_gate_fit_latency,
                                  port_gate_fit_now};
  end

  // ---------------------------------------------------------------------------
  // Shaper
  // ---------------------------------------------------------------------------

  // Every decision is charged. The class selector takes the answers worked
  // out from the heads it sends, and the port stage the charge's own answers,
  // which mark a shaped group. Group returns go to the port stage and
  // subscriber returns to the class selector.
  vhq_shaper_pkg::shaper_charge_t decide_shaper_charge;
  vhq_shaper_pkg::shaper_charge_t csel_shaper_head;
  logic                           csr_shaper_cfg_write;
  logic                           unused_shaper;

  assign decide_shaper_charge.group = port_qtab_decide.group;
  assign decide_shaper_charge.port = port_qtab_decide.port;
  assign decide_shaper_charge.sub = port_qtab_decide.sub;
  assign decide_shaper_charge.length = port_qtab_decide.length;
  assign decide_shaper_charge.cfg_bank = port_qtab_decide.cfg_bank;

  assign csel_shaper_head.group = csel_out_head.decide.group;
  assign csel_shaper_head.port = csel_out_head.decide.port;
  assign csel_shaper_head.sub = csel_out_head.decide.sub;
  assign csel_shaper_head.length = csel_out_head.head.length;
  assign csel_shaper_head.cfg_bank = csel_out_head.decide.cfg_bank;

  assign csr_shaper_cfg_write = csr_reconf_ind_valid && csr_ind.write &&
      ((csr_ind.table_id == TBL_SUB_CFG) || (csr_ind.table_id == TBL_GROUP_CFG));

  vhq_shaper #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_shaper (
      .clk(clk),
      .rst_n(rst_sync_n),
      .shaper_init_done(shaper_init_done),
      .tod_ns(tod_ns),
      .active_bank(active_bank),
      .commit_busy(reconf_csr_commit_busy),
      .bank_busy(port_reconf_bank_busy),
      .cfg_write_valid(csr_shaper_cfg_write),
      .cfg_write_group(csr_ind.table_id == TBL_GROUP_CFG),
      .cfg_write_row(SUB_W'(csr_ind.row)),
      .cfg_write_profile(csr_ind.data[SHAPER_PROFILE_W-1:0]),
      .charge_valid(port_qtab_decide_valid && port_qtab_decide_ready),
      .charge_ready(decide_shaper_charge_ready),
      .charge(decide_shaper_charge),
      .answer_valid(shaper_answer_valid),
      .answer(shaper_answer),
      .head_valid          (csel_out_head_valid && csel_out_head_ready &&
                            csel_out_head.head.valid && !csel_out_head.shaped),
      .head(csel_shaper_head),
      .early_answer_valid(shaper_csel_answer_valid),
      .early_answer(shaper_csel_answer),
      .return_valid(shaper_return_valid),
      .return_ready(shaper_return_ready),
      .return_node(shaper_return),
      .csr_shaper_reg(csr_unit_reg),
      .shaper_csr_reg(shaper_csr_reg),
      .shaper_csr_irq(shaper_csr_irq),
      .csr_shaper_ind_valid(csr_shaper_ind_valid),
      .csr_shaper_ind(csr_ind),
      .shaper_csr_ind_valid(shaper_csr_ind_valid),
      .shaper_csr_ind(shaper_csr_ind),
      .shaper_errlog_valid(err_valid[ERR_SHAPER]),
      .shaper_errlog_rec(err_rec[ERR_SHAPER]),
      .shaper_integ_scrub(shaper_integ_scrub)
  );

  assign shaper_return_group = (shaper_return.kind == vhq_shaper_pkg::RETURN_GROUP);
  assign shaper_return_ready = shaper_return_group ? shaper_port_return_ready :
      shaper_csel_return_ready;

  // The charge ready is part of the queue table's decision ready, so every
  // decision taken is charged. The shaper's checker asserts it.
  assign unused_shaper = ^{shaper_answer};

  // Integrity
  logic                                  integ_errlog_valid;
  err_rec_t                              integ_errlog_rec;
  logic                                  rebuild_errlog_valid;
  err_rec_t                              rebuild_errlog_rec;
  logic     [vhq_integ_pkg::LIMIT_W-1:0] integ_loc_limit;
  logic     [             NUM_PORTS-1:0] integ_loc_held;
  logic                                  integ_loc_watch_valid;
  logic     [               GROUP_W-1:0] integ_loc_watch_group;

  vhq_integ #(
      .NUM_SUBS       (NUM_SUBS),
      .NUM_PORTS      (NUM_PORTS),
      .GROUPS_PER_PORT(GROUPS_PER_PORT)
  ) u_integ (
      .clk(clk),
      .rst_n(rst_sync_n),
      .init_done(init_done),
      .integ_init_done(integ_init_done),
      .csr_unit_reg(csr_unit_reg),
      .integ_csr_reg(integ_csr_reg),
      .integ_csr_irq(integ_csr_irq),
      .csr_integ_ind_valid(csr_integ_ind_valid),
      .csr_integ_ind(csr_ind),
      .integ_csr_ind_valid(integ_csr_ind_valid),
      .integ_csr_ind(integ_csr_ind),
      .err_valid(err_valid),
      .err_rec(err_rec),
      .integ_errlog_valid(integ_errlog_valid),
      .integ_errlog_rec(integ_errlog_rec),
      .integ_loc_limit(integ_loc_limit),
      .integ_loc_held(integ_loc_held),
      .integ_loc_watch_valid(integ_loc_watch_valid),
      .integ_loc_watch_group(integ_loc_watch_group),
      .integ_qtab_scrub_valid(integ_qtab_scrub_valid),
      .integ_qtab_scrub_ready(integ_qtab_scrub_ready),
      .integ_qtab_scrub_row(integ_qtab_scrub_row),
      .port_qtab_decide_valid(port_qtab_decide_valid),
      .port_qtab_decide_ready(port_qtab_decide_ready),
      .port_qtab_decide(port_qtab_decide),
      .csel_port_backlog_valid(csel_port_backlog_valid),
      .csel_port_backlog_group(csel_port_backlog_group),
      .csel_port_backlog_cls(csel_port_backlog_cls),
      .csel_port_backlog_up(csel_port_backlog_up),
      .port_xoff(port_xoff[NUM_PORTS-1:0]),
      .pfc_pause(pfc_pause[NUM_PORTS-1:0]),
      .gate_integ_gated(gate_port_gated),
      .gate_integ_open(gate_port_open),
      .shaper_integ_mark_valid(shaper_answer_valid && shaper_answer.group_shaped),
      .shaper_integ_mark_group(shaper_answer.group),
      .shaper_integ_return_valid(shaper_return_valid && shaper_return_group &&
                               shaper_port_return_ready),
      .shaper_integ_return_group(GROUP_W'(shaper_return.node)),
      .ram_integ_scrub(ram_integ_scrub)
  );

  // Rebuild and location records use the integrity unit's slot in cycles it
  // leaves free
  logic     loc_errlog_valid;
  err_rec_t loc_errlog_rec;

  assign err_valid[ERR_INTEG] = integ_errlog_valid || rebuild_errlog_valid || loc_errlog_valid;
  assign err_rec[ERR_INTEG]   = integ_errlog_valid ? integ_errlog_rec :
      rebuild_errlog_valid ? rebuild_errlog_rec : loc_errlog_rec;

  // A lost DWRR row is logged once until its rebuild
  vhq_integ_repeat u_dwrr_repeat (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .source_valid(dwrr_repeat_valid),
      .source_rec  (dwrr_repeat_rec),
      .rebuild_done(rebuild_errlog_valid && (rebuild_errlog_rec.cause == ERR_REBUILD)),
      .repeat_valid(err_valid[int'(SRC_DWRR)]),
      .repeat_rec  (err_rec[int'(SRC_DWRR)])
  );

  // Head-length mirror, written from every record the group structures take
  logic                                                                 rebuild_mirror_rd_en;
  logic                       [                       MIRROR_ROW_W-1:0] rebuild_mirror_row;
  logic                       [vhq_integ_rebuild_pkg::MIRROR_SLOTS-1:0] mirror_rebuild_corrected;
  logic                                                                 unused_mirror;
  vhq_ram_pkg::scrub_report_t [vhq_integ_rebuild_pkg::MIRROR_SLOTS-1:0] mirror_loc_scrub;
  vhq_ram_pkg::scrub_report_t                                           rebuild_loc_scrub;
  vhq_ram_pkg::scrub_report_t                                           rebuild_loc_owed_scrub;

  // Corrected mirror reads are repaired by the RAM wrapper and not reported
  assign unused_mirror = ^mirror_rebuild_corrected;

  vhq_head_mirror #(
      .NUM_SUBS(NUM_SUBS)
  ) u_head_mirror (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .mirror_init_done        (mirror_init_done),
      .route_mirror_valid      (route_mirror_valid),
      .route_mirror_head       (route_mirror_head),
      .rebuild_mirror_rd_en    (rebuild_mirror_rd_en || move_mirror_rd_en),
      .rebuild_mirror_row      (move_mirror_rd_en ? move_mirror_row : rebuild_mirror_row),
      .mirror_rebuild_slots    (mirror_rebuild_slots),
      .mirror_rebuild_lost     (mirror_rebuild_lost),
      .mirror_rebuild_corrected(mirror_rebuild_corrected),
      .mirror_loc_scrub        (mirror_loc_scrub)
  );

  // Subscriber locations, read by the move scan
  logic loc_init_done;

  vhq_integ_loc #(
      .NUM_SUBS (NUM_SUBS),
      .NUM_PORTS(NUM_PORTS)
  ) u_integ_loc (
      .clk(clk),
      .rst_n(rst_sync_n),
      .loc_init_done(loc_init_done),
      .csel_loc_valid(csel_dwrr_head_valid && csel_dwrr_head_ready),
      .csel_loc_head(csel_dwrr_head),
      .merge_loc_valid(merge_route_taken || loc_withdraw_q),
      .merge_loc_head(loc_merge_head),
      .rebuild_busy(rebuild_busy),
      .rebuild_group(rebuild_group),
      .move_busy(move_busy),
      .move_group(move_group),
      .audit_loc_valid(audit_loc_valid),
      .audit_loc_group(audit_loc_group),
      .dwrr_loc_event_valid(err_valid[int'(SRC_DWRR)] &&
                          (err_rec[int'(SRC_DWRR)].cause == ERR_GROUP_EVENT)),
      .dwrr_loc_event_sub(SUB_W'(err_rec[int'(SRC_DWRR)].index)),
      .integ_loc_limit(integ_loc_limit),
      .integ_loc_held(integ_loc_held),
      .integ_loc_watch_valid(integ_loc_watch_valid),
      .integ_loc_watch_group(integ_loc_watch_group),
      .move_loc_rd_valid(move_loc_rd_valid),
      .move_loc_rd_row(move_loc_rd_row),
      .loc_move_rd_data(loc_move_rd_data),
      .walk_loc_rd_valid(walk_loc_rd_valid),
      .walk_loc_rd_sub(walk_loc_rd_sub),
      .loc_walk_rd_ready(loc_walk_rd_ready),
      .loc_walk_rd_group(loc_walk_rd_group),
      .loc_walk_rd_loc(loc_walk_rd_loc),
      .loc_walk_rd_lost(loc_walk_rd_lost),
      .mirror_loc_scrub(mirror_loc_scrub),
      .rebuild_loc_scrub(rebuild_loc_scrub),
      .rebuild_loc_owed_scrub(rebuild_loc_owed_scrub),
      .errlog_slot_free(!integ_errlog_valid && !rebuild_errlog_valid),
      .loc_errlog_valid(loc_errlog_valid),
      .loc_errlog_rec(loc_errlog_rec)
  );

  vhq_integ_audit #(
      .NUM_SUBS (NUM_SUBS),
      .NUM_HEAPS(NUM_HEAPS)
  ) u_integ_audit (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .dwrr_audit_walk_valid (dwrr_audit_walk_valid),
      .dwrr_audit_walk_group (dwrr_audit_walk_group),
      .dwrr_audit_walk_block (dwrr_audit_walk_block),
      .dwrr_audit_block_used (dwrr_audit_block_used),
      .dwrr_audit_foreign    (dwrr_audit_foreign),
      .heap_audit_map_scan   (heap_audit_map_scan),
      .heap_audit_map_data   (heap_audit_map_data),
      .heap_audit_map_write  (heap_audit_map_write),
      .heap_audit_map_sub    (heap_audit_map_sub),
      .heap_audit_map_wr_data(heap_audit_map_wr_data),
      .heap_audit_clearing   (heap_reconf_clearing),
      .heap_audit_group      (heap_audit_group),
      .heap_audit_map_scrub  (heap_audit_map_scrub),
      .walk_audit_fault_valid(walk_audit_fault_valid),
      .walk_audit_fault_group(walk_audit_fault_group),
      .audit_loc_valid       (audit_loc_valid),
      .audit_loc_group       (audit_loc_group)
  );

  vhq_integ_walk #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_integ_walk (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .walk_enable         (loc_init_done && dwrr_init_done),
      .group_heap_mode     (route_heap_mode),
      .rebuild_busy        (rebuild_busy),
      .rebuild_group       (rebuild_group),
      .move_busy           (move_busy),
      .move_group          (move_group),
      .walk_dwrr_valid     (walk_dwrr_valid),
      .walk_dwrr_block_read(walk_dwrr_block_read),
      .walk_dwrr_group     (walk_dwrr_group),
      .walk_dwrr_block     (walk_dwrr_block),
      .walk_dwrr_gen_sub   (walk_dwrr_gen_sub),
      .dwrr_walk_grant     (dwrr_walk_grant),
      .dwrr_walk_busy      (dwrr_walk_busy),
      .dwrr_walk_rsp_valid (dwrr_walk_rsp_valid),
      .dwrr_walk_rsp_lost  (dwrr_walk_rsp_lost),
      .dwrr_walk_rings     (dwrr_walk_rings),
      .dwrr_walk_entries   (dwrr_walk_entries),
      .dwrr_walk_link      (dwrr_walk_link),
      .dwrr_walk_owner     (dwrr_walk_owner),
      .dwrr_walk_gen       (dwrr_walk_gen),
      .walk_loc_rd_valid   (walk_loc_rd_valid),
      .walk_loc_rd_sub     (walk_loc_rd_sub),
      .loc_walk_rd_ready   (loc_walk_rd_ready),
      .loc_walk_rd_group   (loc_walk_rd_group),
      .loc_walk_rd_loc     (loc_walk_rd_loc),
      .loc_walk_rd_lost    (loc_walk_rd_lost),
      .walk_fault_valid    (walk_audit_fault_valid),
      .walk_fault_group    (walk_audit_fault_group),
      .walk_pass_done      (walk_pass_done)
  );

  // Quarantine and rebuild
  vhq_integ_rebuild #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS),
      .NUM_HEAPS (NUM_HEAPS)
  ) u_integ_rebuild (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .active_bank                (active_bank),
      .rebuild_init_done          (rebuild_init_done),
      .csr_unit_reg               (csr_unit_reg),
      .rebuild_csr_reg            (rebuild_csr_reg),
      .err_valid                  (err_valid),
      .err_rec                    (err_rec),
      .integ_errlog_valid         (integ_errlog_valid),
      .rebuild_errlog_valid       (rebuild_errlog_valid),
      .rebuild_errlog_rec         (rebuild_errlog_rec),
      .route_heap_mode            (route_heap_mode),
      .route_heap_engine          (route_heap_engine),
      .reconf_heap_bind_valid     (reconf_heap_bind_valid),
      .reconf_heap_bind_group     (reconf_heap_bind_group),
      .rebuild_port_quarantine    (rebuild_port_quarantine),
      .move_busy                  (move_busy),
      .route_move_start           (route_move_start),
      .route_hold_empty           (route_hold_empty),
      .route_move_owed_none       (route_move_owed_none),
      .rebuild_busy               (rebuild_busy),
      .rebuild_group              (rebuild_group),
      .rebuild_divert             (rebuild_divert),
      .rebuild_heap               (rebuild_heap),
      .rebuild_engine             (rebuild_engine),
      .rebuild_route_valid        (rebuild_route_valid),
      .rebuild_route_ready        (group_move_route_ready),
      .rebuild_route_head         (rebuild_route_head),
      .merge_move_valid           (group_move_answer_valid),
      .merge_move_head            (merge_move_head),
      .merge_route_taken          (merge_route_taken),
      .merge_route_head           (merge_route_head),
      .csel_rebuild_valid         (csel_dwrr_head_valid && csel_dwrr_head_ready),
      .csel_rebuild_head          (csel_dwrr_head),
      .rebuild_reconf_rd_en       (rebuild_reconf_rd_en),
      .rebuild_reconf_sub         (rebuild_reconf_sub),
      .reconf_rebuild_grant       (reconf_move_grant),
      .reconf_rebuild_valid       (reconf_move_valid),
      .reconf_rebuild_subcfg      (reconf_move_subcfg),
      .rebuild_mirror_rd_en       (rebuild_mirror_rd_en),
      .rebuild_mirror_row         (rebuild_mirror_row),
      .mirror_rebuild_slots       (mirror_rebuild_slots),
      .mirror_rebuild_lost        (mirror_rebuild_lost),
      .rebuild_dwrr_flush_valid   (rebuild_dwrr_flush_valid),
      .rebuild_dwrr_flush_group   (rebuild_dwrr_flush_group),
      .dwrr_rebuild_flush_done    (dwrr_rebuild_flush_done),
      .rebuild_dwrr_owner_valid   (rebuild_dwrr_owner_valid),
      .rebuild_dwrr_owner_block   (rebuild_dwrr_owner_block),
      .dwrr_rebuild_owner_valid   (dwrr_rebuild_owner_valid),
      .dwrr_rebuild_owner         (dwrr_rebuild_owner),
      .dwrr_rebuild_owner_lost    (dwrr_rebuild_owner_lost),
      .dwrr_rebuild_block_used    (dwrr_audit_block_used),
      .rebuild_heap_flush         (rebuild_heap_flush),
      .heap_reconf_clearing       (heap_reconf_clearing),
      .rebuild_loc_scrub          (rebuild_loc_scrub),
      .rebuild_loc_owed_scrub     (rebuild_loc_owed_scrub),
      .reconf_rebuild_refile_valid(reconf_rebuild_refile_valid),
      .reconf_rebuild_refile_group(reconf_rebuild_refile_group),
      .rebuild_reconf_refile_busy (rebuild_reconf_refile_busy),
      .port_rebuild_group_busy    (port_rebuild_group_busy),
      .port_rebuild_group_head    (port_rebuild_group_head),
      .rebuild_port_withdraw_valid(rebuild_port_withdraw_valid),
      .rebuild_port_withdraw_group(rebuild_port_withdraw_group),
      .rebuild_merge_divert       (rebuild_merge_divert),
      .rebuild_hold_off           (rebuild_hold_off),
      .rebuild_route_reports      (rebuild_route_reports),
      .rebuild_route_leave        (rebuild_route_leave),
      .rebuild_handoff_valid      (rebuild_handoff_valid),
      .rebuild_handoff_ready      (csel_dwrr_head_ready),
      .rebuild_handoff_head       (rebuild_handoff_head),
      .rebuild_charge_valid       (rebuild_charge_valid),
      .charge_rebuild_ready       (charge_rebuild_ready),
      .rebuild_charge_sub         (rebuild_charge_sub),
      .rebuild_charge_group       (rebuild_charge_group),
      .charge_rebuild_busy        (charge_rebuild_busy)
  );

  // Heap engine tables and mode policy
  vhq_mode_regs #(
      .NUM_GROUPS  (NUM_GROUPS),
      .NUM_HEAPS   (NUM_HEAPS),
      .HEAP_ENTRIES(HEAP_ENTRIES)
  ) u_mode_regs (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .csr_mode_reg          (csr_unit_reg),
      .mode_csr_reg          (mode_csr_reg),
      .mode_csr_irq          (mode_csr_irq),
      .csr_mode_ind_valid    (csr_mode_ind_valid),
      .csr_mode_ind          (csr_ind),
      .mode_csr_ind_valid    (mode_csr_ind_valid),
      .mode_csr_ind          (mode_csr_ind),
      .regs_bind_low         (regs_bind_low),
      .regs_bind_high        (regs_bind_high),
      .bind_route_flip       (bind_route_valid && bind_route_ready),
      .move_done             (move_done),
      .route_guard_valid     (route_guard_valid),
      .bind_refuse_valid     (bind_refuse_valid),
      .bind_refuse_group     (bind_refuse_group),
      .bind_high_refuse_valid(bind_high_refuse_valid),
      .bind_high_held        (bind_high_held),
      .bind_refused_count    (bind_refused_count),
      .bind_group_waiting    (bind_group_waiting),
      .bind_group_wants      (bind_group_wants),
      .bind_group_guarded    (bind_group_guarded),
      .bind_group_mode       (bind_group_mode),
      .bind_engine_bound     (bind_engine_bound),
      .heap_reconf_clearing  (heap_reconf_clearing),
      .heap_quarantine       (heap_quarantine),
      .route_heap_mode       (route_heap_mode),
      .route_heap_engine     (route_heap_engine),
      .route_group_active    (route_group_active),
      .move_busy             (move_busy),
      .move_group            (move_group),
      .move_last_cycles      (move_last_cycles),
      .move_last_children    (move_last_children)
  );

  // Decision path
  assign loop_csr_reg = '0;

  logic unused_unit_requests;

  assign unused_unit_requests = ^{csr_unit_reg, csr_shaper_ind_valid, csr_gate_ind_valid, csr_stats_ind_valid,
                                  csr_integ_ind_valid, csr_mode_ind_valid};

endmodule
