// =============================================================================
// tb_top.sv
// Top-level testbench of the scheduler
// =============================================================================

`timescale 1ns / 1ps

module tb_top
  import vhq_pkg::*;
  import vhq_tb_pkg::*;
  import vhq_tb_regs_pkg::*;
#(
    parameter int unsigned NUM_SUBS = 2048,
    parameter bit          GATES_EN = 1'b1,
    parameter bit          STATS_EN = 1'b1
);

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever begin
      #1.176 clk = 1'b1;
      #1.177 clk = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Design ports
  // ---------------------------------------------------------------------------

  logic                                 enq_valid;
  logic                                 enq_ready;
  logic [     QUEUE_W-1:0]              enq_queue;
  logic [       LEN_W-1:0]              enq_length;
  logic                                 deq_valid;
  logic                                 deq_ready;
  logic [     QUEUE_W-1:0]              deq_queue;
  logic [      PORT_W-1:0]              deq_port;
  logic [       TAG_W-1:0]              deq_tag;
  logic                                 rsp_valid;
  logic [     QUEUE_W-1:0]              rsp_queue;
  logic [       TAG_W-1:0]              rsp_tag;
  logic                                 rsp_length_valid;
  logic [       LEN_W-1:0]              rsp_length;
  logic [   PORTS_MAX-1:0]              port_xoff;
  logic [   PORTS_MAX-1:0][CLASSES-1:0] pfc_pause;
  logic [       TOD_W-1:0]              tod_ns;
  logic                                 awvalid;
  logic                                 awready;
  logic [  AXI_ADDR_W-1:0]              awaddr;
  logic                                 wvalid;
  logic                                 wready;
  logic [  AXI_DATA_W-1:0]              wdata;
  logic [AXI_DATA_W/8-1:0]              wstrb;
  logic                                 bvalid;
  logic                                 bready;
  logic [             1:0]              bresp;
  logic                                 arvalid;
  logic                                 arready;
  logic [  AXI_ADDR_W-1:0]              araddr;
  logic                                 rvalid;
  logic                                 rready;
  logic [  AXI_DATA_W-1:0]              rdata;
  logic [             1:0]              rresp;
  logic                                 irq;

  vhq_top #(
      .NUM_SUBS(NUM_SUBS),
      .GATES_EN(GATES_EN),
      .STATS_EN(STATS_EN)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq_queue       (enq_queue),
      .enq_length      (enq_length),
      .deq_valid       (deq_valid),
      .deq_ready       (deq_ready),
      .deq_queue       (deq_queue),
      .deq_port        (deq_port),
      .deq_tag         (deq_tag),
      .rsp_valid       (rsp_valid),
      .rsp_queue       (rsp_queue),
      .rsp_tag         (rsp_tag),
      .rsp_length_valid(rsp_length_valid),
      .rsp_length      (rsp_length),
      .port_xoff       (port_xoff),
      .pfc_pause       (pfc_pause),
      .tod_ns          (tod_ns),
      .s_axi_awvalid   (awvalid),
      .s_axi_awready   (awready),
      .s_axi_awaddr    (awaddr),
      .s_axi_wvalid    (wvalid),
      .s_axi_wready    (wready),
      .s_axi_wdata     (wdata),
      .s_axi_wstrb     (wstrb),
      .s_axi_bvalid    (bvalid),
      .s_axi_bready    (bready),
      .s_axi_bresp     (bresp),
      .s_axi_arvalid   (arvalid),
      .s_axi_arready   (arready),
      .s_axi_araddr    (araddr),
      .s_axi_rvalid    (rvalid),
      .s_axi_rready    (rready),
      .s_axi_rdata     (rdata),
      .s_axi_rresp     (rresp),
      .irq             (irq)
  );

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------

  vhq_tb_tod u_tod (
      .clk   (clk),
      .tod_ns(tod_ns)
  );

  vhq_tb_qm #(
      .NUM_QUEUES(NUM_SUBS * CLASSES)
  ) u_qm (
      .clk             (clk),
      .rst_n           (rst_n),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq_queue       (enq_queue),
      .enq_length      (enq_length),
      .deq_valid       (deq_valid),
      .deq_ready       (deq_ready),
      .deq_queue       (deq_queue),
      .deq_tag         (deq_tag),
      .rsp_valid       (rsp_valid),
      .rsp_queue       (rsp_queue),
      .rsp_tag         (rsp_tag),
      .rsp_length_valid(rsp_length_valid),
      .rsp_length      (rsp_length)
  );

  vhq_tb_mac u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_xoff(port_xoff),
      .pfc_pause(pfc_pause)
  );

  vhq_tb_axi u_axi (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (rresp)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  typedef struct {
    longint cycle;
    int     queue;
    int     port;
    int     group;
    int     length;
  } decision_t;

  vhq_ref_model ref_model;
  string        test_name;
  string        out_dir;
  int           tb_errors;
  longint       cycle;
  longint       tod_epoch_ns;
  decision_t    decisions        [         $];
  bit           keep_decisions;
  bit           run_fairness;
  string        fairness_args;
  string        eligibility_args;
  int           measures;
  int           errlog_count     [        32];
  int           errlog_overflows;
  bit           errlog_stop;
  longint       group_bytes      [GROUPS_MAX];
  longint       sub_bytes        [  SUBS_MAX];

  function automatic void tb_fail(input string message);
    tb_errors++;
    $error("TB %0s cycle %0d: %0s", test_name, cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Port monitor
  // ---------------------------------------------------------------------------

  bit                 deq_shown;
  bit                 init_seen;
  int                 trace_port;
  logic [  CLASSES:0] trace_levels;
  logic [QUEUE_W-1:0] deq_queue_held;
  logic [ PORT_W-1:0] deq_port_held;
  logic [  TAG_W-1:0] deq_tag_held;

  initial begin
    cycle        = 0;
    tod_epoch_ns = 0;
    deq_shown    = 1'b0;
    init_seen    = 1'b0;
    trace_levels = '0;
    if (!$value$plusargs("trace_port=%d", trace_port)) trace_port = -1;
  end

  always @(posedge clk) begin
    cycle++;
    if (ref_model != null) begin
      ref_model.cycle  = cycle;
      ref_model.tod_ps = (longint'(tod_ns) - tod_epoch_ns) * 1000;
      u_mac.set_time(ref_model.tod_ps);
      if (!rst_n) begin
        if (enq_ready || deq_valid || irq || awready || wready || bvalid || arready || rvalid)
          tb_fail("an output is high during reset");
        deq_shown = 1'b0;
      end else begin
        ref_model.sample_pause(port_xoff, pfc_pause, deq_valid && !deq_ready);

        // pause levels and commands of one port, for debugging
        if (trace_port >= 0) begin
          if ({port_xoff[trace_port], pfc_pause[trace_port]} != trace_levels)
            $display(
                "TRACE cycle %0d port %0d xoff %0b pause %08b",
                cycle,
                trace_port,
                port_xoff[trace_port],
                pfc_pause[trace_port]
            );
          trace_levels = {port_xoff[trace_port], pfc_pause[trace_port]};
          if (deq_valid && !deq_shown && int'(deq_port) == trace_port)
            $display(
                "TRACE cycle %0d port %0d command queue %0d tag 0x%02h",
                cycle,
                trace_port,
                deq_queue,
                deq_tag
            );
          if (deq_valid && !deq_ready)
            $display("TRACE cycle %0d held command of port %0d", cycle, deq_port);
        end

        // responses first, then decisions, then enqueues
        if (rsp_valid && init_seen)
          ref_model.on_response(int'(rsp_queue), int'(rsp_tag), rsp_length_valid);

        if (deq_valid) begin
          if (!deq_shown) begin
            int length;
            int group;
            ref_model.on_command(int'(deq_queue), int'(deq_port), int'(deq_tag), length, group);
            u_mac.transmit(int'(deq_port), length, ref_model.tod_ps);
            if (group >= 0) begin
              group_bytes[group] += length;
              sub_bytes[int'(deq_queue)/CLASSES] += length;
            end
            if (keep_decisions)
              decisions.push_back('{cycle: cycle, queue: int'(deq_queue), port: int'(deq_port),
                                  group: group, length: length});
            deq_queue_held = deq_queue;
            deq_port_held  = deq_port;
            deq_tag_held   = deq_tag;
          end else if (deq_queue != deq_queue_held || deq_port != deq_port_held ||
                       deq_tag != deq_tag_held) begin
            tb_fail("dequeue command changed before it was accepted");
          end
          if (deq_ready) ref_model.on_transfer(int'(deq_tag));
          deq_shown = !deq_ready;
        end else begin
          if (deq_shown) tb_fail("deq_valid fell before the command was accepted");
          deq_shown = 1'b0;
        end

        if (enq_valid && enq_ready) ref_model.on_enqueue(int'(enq_queue), int'(enq_length));
        if (enq_valid && !enq_ready) ref_model.hit("enqueue_held");
        if (deq_valid && !deq_ready) ref_model.hit("dequeue_held");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    u_axi.write(addr, data, resp);
    if (resp != AXI_RESP_OKAY) tb_fail($sformatf("write 0x%04h answered %0d", addr, resp));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    u_axi.read(addr, data, resp);
    if (resp != AXI_RESP_OKAY) tb_fail($sformatf("read 0x%04h answered %0d", addr, resp));
  endtask

  task automatic wait_init_done(input int limit = 20000);
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      reg_read(REG_STATUS, status);
      polls++;
    end while (!status[STATUS_INIT_DONE] && polls < limit / 8);
    if (!status[STATUS_INIT_DONE]) tb_fail("STATUS.INIT_DONE never rose");
    init_seen = 1'b1;
  endtask

  task automatic table_access(input table_e table_id, input int row,
                              input logic [IND_DATA_W-1:0] data, input int words, input bit write,
                              output logic [IND_DATA_W-1:0] read_data);
    logic [31:0] status;
    int          polls;
    if (write) for (int w = 0; w < words; w++) reg_write(REG_IND_DATA + 16'(4 * w), data[32*w+:32]);
    reg_write(REG_IND_ADDR, (32'(table_id) << IND_ADDR_TABLE_LSB) | 32'(row[15:0]));
    reg_write(REG_IND_CMD, write ? (32'(1) << IND_CMD_WRITE) : (32'(1) << IND_CMD_READ));
    polls = 0;
    do begin
      reg_read(REG_IND_CMD, status);
      polls++;
    end while (status[IND_CMD_BUSY] && polls < 2000);
    if (status[IND_CMD_BUSY] || status[IND_CMD_ERROR] || !status[IND_CMD_DONE])
      tb_fail($sformatf("table %0d row %0d access ended with IND_CMD 0x%08h", table_id, row, status
              ));
    read_data = '0;
    if (!write)
      for (int w = 0; w < words; w++) reg_read(REG_IND_DATA + 16'(4 * w), read_data[32*w+:32]);
  endtask

  task automatic table_write(input table_e table_id, input int row,
                             input logic [IND_DATA_W-1:0] data, input int bits);
    logic [IND_DATA_W-1:0] unused;
    table_access(table_id, row, data, (bits + 31) / 32, 1'b1, unused);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  // The register map names the field without its scale; this follows the
  // DWRR engine's own description.
  function automatic int quantum_reciprocal(input int quantum);
    if (quantum <= 0) return 0;
    return ((1 << QRECIP_W) - 1) / quantum;
  endfunction

  task automatic cfg_sub(input int sub, input int group, input int quantum, input int profile = 0,
                         input int recip = 256);
    sub_cfg_t row;
    row                = '0;
    row.group          = GROUP_W'(group);
    row.recip_weight   = RECIP_W'(recip);
    row.quantum        = QUANTUM_W'(quantum);
    row.quantum_recip  = QRECIP_W'(quantum_reciprocal(quantum));
    row.class_profile  = PROFILE_W'(profile);
    row.shaper_profile = '0;
    table_write(TBL_SUB_CFG, sub, IND_DATA_W'(row), $bits(sub_cfg_t));
    ref_model.set_sub(sub, group, recip, quantum, profile);
  endtask

  task automatic cfg_group(input int group, input int recip, input bit wf2q = 1'b0,
                           input int heap = 0);
    group_cfg_t row;
    row              = '0;
    row.mode         = wf2q ? MODE_WF2QP : MODE_DWRR;
    row.heap         = HEAP_W'(heap);
    row.recip_weight = RECIP_W'(recip);
    table_write(TBL_GROUP_CFG, group, IND_DATA_W'(row), $bits(group_cfg_t));
    ref_model.set_group(group, recip, wf2q, heap);
  endtask

  // Rows that differ only in their number share one load of IND_DATA, which
  // a write access leaves as it was.
  task automatic cfg_sub_range(input int first, input int count, input int group, input int quantum,
                               input int profile = 0, input int recip = 256);
    sub_cfg_t           row;
    logic        [31:0] status;
    int                 polls;
    int unsigned        skew;
    int unsigned        hold;

    // long tables go in without random AXI delays
    skew               = u_axi.skew_max;
    hold               = u_axi.hold_percent;
    u_axi.skew_max     = 0;
    u_axi.hold_percent = 0;
    row                = '0;
    row.group          = GROUP_W'(group);
    row.recip_weight   = RECIP_W'(recip);
    row.quantum        = QUANTUM_W'(quantum);
    row.quantum_recip  = QRECIP_W'(quantum_reciprocal(quantum));
    row.class_profile  = PROFILE_W'(profile);
    for (int w = 0; w < ($bits(sub_cfg_t) + 31) / 32; w++)
      reg_write(REG_IND_DATA + 16'(4 * w), 32'(IND_DATA_W'(row) >> (32 * w)));
    for (int sub = first; sub < first + count; sub++) begin
      reg_write(REG_IND_ADDR, (32'(TBL_SUB_CFG) << IND_ADDR_TABLE_LSB) | 32'(sub));
      reg_write(REG_IND_CMD, 32'(1) << IND_CMD_WRITE);
      polls = 0;
      do begin
        reg_read(REG_IND_CMD, status);
        polls++;
      end while (status[IND_CMD_BUSY] && polls < 2000);
      if (status[IND_CMD_BUSY] || status[IND_CMD_ERROR] || !status[IND_CMD_DONE])
        tb_fail($sformatf("subscriber row %0d write ended with IND_CMD 0x%08h", sub, status));
      ref_model.set_sub(sub, group, recip, quantum, profile);
    end
    u_axi.skew_max = skew;
    u_axi.hold_percent = hold;
  endtask

  task automatic cfg_profile(input int profile, input int recip[FAIR_CLASSES]);
    class_profile_t row;
    for (int c = 0; c < FAIR_CLASSES; c++) begin
      row.recip_weight[c] = RECIP_W'(recip[c]);
      ref_model.set_profile(profile, c, recip[c]);
    end
    table_write(TBL_CLASS_PROFILE, profile, IND_DATA_W'(row), $bits(class_profile_t));
  endtask

  task automatic cfg_port(input int port, input rate_e rate, input int lead_ns);
    port_cfg_t row;
    row                = '0;
    row.rate           = rate;
    row.lead_window_ns = LATENCY_NS_W'(lead_ns);
    row.tx_latency_ns  = '0;
    table_write(TBL_PORT_CFG, port, IND_DATA_W'(row), $bits(port_cfg_t));
    ref_model.set_port(port, rate, lead_ns);
  endtask

  task automatic commit();
    logic [31:0] status;
    logic [31:0] irq_status;
    int          polls;
    ref_model.commit_begin(cycle);
    reg_write(REG_COMMIT, 32'(1) << COMMIT_START);
    polls = 0;
    do begin
      reg_read(REG_IRQ_STATUS, irq_status);
      polls++;
    end while (!irq_status[IRQ_COMMIT_DONE] && !irq_status[IRQ_COMMIT_REFUSED] && polls < 4000);
    reg_read(REG_STATUS, status);
    if (!irq_status[IRQ_COMMIT_DONE] || status[STATUS_COMMIT_BUSY])
      tb_fail($sformatf(
              "commit never finished (IRQ_STATUS 0x%08h, STATUS 0x%08h)", irq_status, status));
    if (irq_status[IRQ_COMMIT_REFUSED] || status[STATUS_COMMIT_REFUSED]) tb_fail("commit refused");
    reg_write(REG_IRQ_STATUS, (32'(1) << IRQ_COMMIT_DONE) | (32'(1) << IRQ_COMMIT_REFUSED));
    ref_model.commit_finish(cycle);
  endtask

  task automatic sched_enable(input bit enable);
    reg_write(REG_CTRL, 32'(enable) << CTRL_SCHED_ENABLE);
  endtask

  task automatic set_rsp_timeout(input int cycles);
    reg_write(REG_RSP_TIMEOUT, 32'(cycles));
    ref_model.rsp_timeout = cycles;
  endtask

  task automatic set_reconcile_len(input int length);
    reg_write(REG_RECONCILE_LEN, 32'(length));
    ref_model.reconcile_len = length;
  endtask

  // Equal shares of the six fair classes
  task automatic cfg_equal_profile(input int profile);
    int recip[FAIR_CLASSES];
    foreach (recip[c]) recip[c] = 256 * FAIR_CLASSES;
    cfg_profile(profile, recip);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and start
  // ---------------------------------------------------------------------------

  task automatic apply_reset(input int cycles = 8);
    #0.3 rst_n = 1'b0;
    init_seen = 1'b0;
    repeat (cycles) @(posedge clk);
    ref_model.reset_state();
    foreach (errlog_count[c]) errlog_count[c] = 0;
    errlog_overflows = 0;
    foreach (group_bytes[g]) group_bytes[g] = 0;
    foreach (sub_bytes[s]) sub_bytes[s] = 0;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic start_block();
    apply_reset();
    wait_init_done();
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  function automatic int draw_length(input int length_min, input int length_max);
    return length_min + int'($urandom % (length_max - length_min + 1));
  endfunction

  // Store frames for the given classes of a list of subscribers, round robin
  // over the queues so every queue fills at the same pace.
  task automatic load_frames(input int subs[$], input logic [CLASSES-1:0] classes,
                             input int per_queue, input int length_min, input int length_max);
    for (int n = 0; n < per_queue; n++)
      foreach (subs[i])
        for (int c = 0; c < CLASSES; c++)
          if (classes[c]) u_qm.store(subs[i] * CLASSES + c, draw_length(length_min, length_max));
  endtask

  // Keep every listed queue holding at least `depth` frames until `total`
  // frames have been stored.
  task automatic refill(input int queues[$], input int depth, input longint total,
                        input int length_min, input int length_max);
    longint stored;
    int     backlog[];
    stored  = 0;
    backlog = new[queues.size()];
    while (stored < total) begin
      @(posedge clk);
      if (u_qm.waiting() > 8) continue;
      foreach (queues[i]) begin
        if (u_qm.held(queues[i]) + count_waiting(queues[i]) < depth && stored < total) begin
          u_qm.store(queues[i], draw_length(length_min, length_max));
          stored++;
          if (u_qm.waiting() > 8) break;
        end
      end
    end
  endtask

  function automatic int count_waiting(input int queue);
    int n = 0;
    foreach (u_qm.pending[i]) if (u_qm.pending[i].queue == queue) n++;
    return n;
  endfunction

  task automatic wait_drain(input longint limit);
    longint waited;
    waited = 0;
    while (!(u_qm.idle() && ref_model.backlog() == 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      tb_fail($sformatf(
              "traffic did not drain in %0d cycles: %0d frames held, %0d waiting",
              limit,
              u_qm.total_held(),
              u_qm.waiting()
              ));
  endtask

  task automatic wait_decisions(input longint count, input longint limit);
    longint target;
    longint waited;
    target = ref_model.dequeued + count;
    waited = 0;
    while (ref_model.dequeued < target && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      tb_fail($sformatf(
              "only %0d of %0d decisions in %0d cycles",
              count - (target - ref_model.dequeued),
              count,
              limit
              ));
  endtask

  // ---------------------------------------------------------------------------
  // Checks at the end
  // ---------------------------------------------------------------------------

  task automatic measure(input string what, input real value, input string unit,
                         input string target);
    $display("MEASURE %0s %0s=%0.4f %0s target %0s", test_name, what, value, unit, target);
    measures++;
  endtask

  task automatic finish_test();
    int rc;
    repeat (64) @(posedge clk);
    ref_model.final_check();
    ref_model.report_cover();
    ref_model.write_config(out_dir);
    ref_model.close_logs();
    if (run_fairness) begin
      rc = $system($sformatf("python3 dv/analysis/fairness.py %0s %0s", out_dir, fairness_args));
      if (rc != 0) tb_fail($sformatf("fairness analysis failed (status %0d)", rc));
    end
    if (eligibility_args != "") begin
      rc = $system(
          $sformatf("python3 dv/analysis/wf2q_check.py %0s %0s", out_dir, eligibility_args));
      if (rc != 0) tb_fail($sformatf("WF2Q+ replay failed (status %0d)", rc));
    end
    if (u_qm.errors != 0) tb_fail($sformatf("%0d queue-manager errors", u_qm.errors));
    if (u_axi.errors != 0) tb_fail($sformatf("%0d AXI errors", u_axi.errors));
    $display(
        "SUMMARY %0s: enqueued %0d dequeued %0d responses %0d lost %0d late %0d duplicated %0d stripped %0d",
        test_name, ref_model.enqueued, ref_model.dequeued, ref_model.responses, u_qm.count_lost,
        u_qm.count_late, u_qm.count_duplicated, u_qm.count_stripped);
    if (ref_model.fail_count == 0 && tb_errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d model errors, %0d testbench errors", ref_model.fail_count,
               tb_errors);
      $error("%0s failed", test_name);
    end
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Common set-ups
  // ---------------------------------------------------------------------------

  // Subscribers sub_first.. placed round robin over the groups of each listed
  // port, groups_per_port groups on a port.
  task automatic spread_subs(input int ports[$], input int groups_per_port,
                             input int subs_per_group, input int quantum, output int subs[$],
                             input int first_sub = 0);
    int sub;
    sub = first_sub;
    subs.delete();
    foreach (ports[i]) begin
      for (int g = 0; g < groups_per_port; g++) begin
        cfg_group(ports[i] * GROUPS_PER_PORT_MAX + g, 256 * groups_per_port);
        for (int k = 0; k < subs_per_group; k++) begin
          cfg_sub(sub, ports[i] * GROUPS_PER_PORT_MAX + g, quantum);
          subs.push_back(sub);
          sub++;
        end
      end
    end
  endtask

  function automatic void clear_counts();
    foreach (group_bytes[g]) group_bytes[g] = 0;
    foreach (sub_bytes[s]) sub_bytes[s] = 0;
  endfunction

  // A netlist run takes the tests of tb_top_tests.svh alone, because the
  // other files reach into the RTL hierarchy, which a netlist lacks.
`ifdef VHQ_NETLIST
  `include "tb_top_tests.svh"
`else
  `include "tb_top_tests_reconf.svh"
  `include "tb_top_tests_stats.svh"
  `include "tb_top_tests_gate.svh"
  `include "tb_top_tests_shaper.svh"
  `include "tb_top_tests_integ.svh"
  `include "tb_top_tests.svh"
  `include "tb_top_tests_verify.svh"
  `include "tb_top_tests_order.svh"
  `include "tb_top_tests_rate.svh"
  `include "tb_top_tests_verify_b.svh"
  `include "tb_top_tests_loop_wf.svh"
  `include "tb_top_tests_heap_mass.svh"
  `include "tb_top_tests_lone.svh"
  `include "tb_top_tests_vgate.svh"
  `include "tb_top_tests_vheap.svh"
  `include "tb_top_tests_loop_empty.svh"
  `include "tb_top_tests_vport.svh"
  `include "tb_top_tests_vclose.svh"
`endif

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    tb_errors        = 0;
    measures         = 0;
    keep_decisions   = 1'b0;
    run_fairness     = 1'b0;
    fairness_args    = "";
    eligibility_args = "";
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = {"build/top/", test_name};
    ref_model = new(test_name, NUM_SUBS);
    ref_model.open_logs(out_dir);
    clear_counts();
    foreach (errlog_count[c]) errlog_count[c] = 0;
    errlog_overflows = 0;
    errlog_stop      = 1'b0;

    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset.
    // The synchronizer is held released until then, so its output falls too
    // and resets every register at once, as a reset held low does in silicon.
`ifdef VHQ_NETLIST
    // A netlist has no synchronizer scope to force. Its registers start
    // unknown, and the first reset of the test sets them.
    #0.05 rst_n = 1'b1;
`else
    force u_dut.u_rst_sync.sync_q = '1;
    #0.05 rst_n = 1'b1;
    release u_dut.u_rst_sync.sync_q;
`endif
    #0.05;
    run_test(test_name);
    check_error_log();
    finish_test();
  end

endmodule
