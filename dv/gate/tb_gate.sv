// =============================================================================
// tb_gate.sv
// Gate unit testbench
// =============================================================================

module tb_gate;
  import vhq_pkg::*;
  import vhq_gate_pkg::*;
  import vhq_gate_model_pkg::gate_model;

  parameter int unsigned NUM_PORTS = 4;

  localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int TOD_STEP = 2;
  localparam int TOD_LAG = 2;
  localparam int FIT_LATENCY = 6;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic                                                         gate_init_done;
  logic          [       TOD_W-1:0]                             tod_ns;
  port_cfg_t     [             1:0][NUM_PORTS-1:0]              reconf_port_cfg;
  unit_reg_req_t                                                csr_unit_reg;
  unit_reg_rsp_t                                                gate_csr_reg;
  logic          [  IRQ_CAUSES-1:0]                             gate_csr_irq;
  logic                                                         csr_gate_ind_valid;
  ind_req_t                                                     csr_gate_ind;
  logic                                                         gate_csr_ind_valid;
  ind_rsp_t                                                     gate_csr_ind;
  logic                                                         gate_errlog_valid;
  err_rec_t                                                     gate_errlog_rec;
  logic          [   NUM_PORTS-1:0]                             gate_port_gated;
  logic          [   NUM_PORTS-1:0][  CLASSES-1:0]              gate_port_open;
  logic          [   NUM_PORTS-1:0][  CLASSES-1:0]              gate_port_lead;
  logic          [   NUM_PORTS-1:0]                             gate_port_shut;
  logic          [   NUM_PORTS-1:0][  CLASSES-1:0]              gate_port_preview;
  logic          [   NUM_PORTS-1:0][  CLASSES-1:0][GTIME_W-1:0] gate_port_open_time;
  logic          [   NUM_PORTS-1:0][  CLASSES-1:0][GTIME_W-1:0] gate_port_close_time;
  logic                                                         port_gate_fit_valid;
  logic          [  PORT_IDX_W-1:0]                             port_gate_fit_port;
  logic          [     CLASS_W-1:0]                             port_gate_fit_class;
  logic          [       LEN_W-1:0]                             port_gate_fit_length;
  rate_e                                                        port_gate_fit_rate;
  logic          [LATENCY_NS_W-1:0]                             port_gate_fit_latency;
  logic          [     GTIME_W-1:0]                             port_gate_fit_now;
  logic                                                         gate_port_fit_valid;
  logic                                                         gate_port_fit;
  logic          [  PORT_IDX_W-1:0]                             gate_port_fit_port;
  logic          [     CLASS_W-1:0]                             gate_port_fit_class;

  vhq_gate #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .gate_init_done       (gate_init_done),
      .tod_ns               (tod_ns),
      .active_bank          (1'b0),
      .reconf_port_cfg      (reconf_port_cfg),
      .csr_unit_reg         (csr_unit_reg),
      .gate_csr_reg         (gate_csr_reg),
      .gate_csr_irq         (gate_csr_irq),
      .csr_gate_ind_valid   (csr_gate_ind_valid),
      .csr_gate_ind         (csr_gate_ind),
      .gate_csr_ind_valid   (gate_csr_ind_valid),
      .gate_csr_ind         (gate_csr_ind),
      .gate_errlog_valid    (gate_errlog_valid),
      .gate_errlog_rec      (gate_errlog_rec),
      .gate_port_gated      (gate_port_gated),
      .gate_port_open       (gate_port_open),
      .gate_port_lead       (gate_port_lead),
      .gate_port_shut       (gate_port_shut),
      .gate_port_preview    (gate_port_preview),
      .gate_port_open_time  (gate_port_open_time),
      .gate_port_close_time (gate_port_close_time),
      .port_gate_fit_valid  (port_gate_fit_valid),
      .port_gate_fit_port   (port_gate_fit_port),
      .port_gate_fit_class  (port_gate_fit_class),
      .port_gate_fit_length (port_gate_fit_length),
      .port_gate_fit_rate   (port_gate_fit_rate),
      .port_gate_fit_latency(port_gate_fit_latency),
      .port_gate_fit_now    (port_gate_fit_now),
      .gate_port_fit_valid  (gate_port_fit_valid),
      .gate_port_fit        (gate_port_fit),
      .gate_port_fit_port   (gate_port_fit_port),
      .gate_port_fit_class  (gate_port_fit_class)
  );

  // ---------------------------------------------------------------------------
  // State of the test
  // ---------------------------------------------------------------------------

  gate_model model;
  string     test_name;
  int        errors;
  longint    tod_seen           [        $];
  int        latency            [NUM_PORTS];
  int        lead_ns;
  int        horizon_ns;
  bit        check_on;
  bit        loose              [NUM_PORTS];
  longint    cycle_count;
  longint    strict_from        [NUM_PORTS];
  longint    preview_from       [NUM_PORTS];
  longint    preview_until      [NUM_PORTS];
  int        count_preview_checks;
  longint    tod_jump;
  bit        fit_random;
  int        fit_rate_of        [NUM_PORTS];

  longint    count_open_checks;
  longint    count_close_exact;
  longint    count_next_exact;
  longint    count_lead_checks;
  longint    count_lead_unknown;
  longint    count_fit_yes;
  longint    count_fit_no;
  longint    count_fit_exact;
  longint    count_fit_cautious;
  int        irq_switch_count;
  int        irq_error_count;
  err_rec_t  errlog             [        $];

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Time of day
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    tod_seen.push_back(longint'(tod_ns));
    if (tod_seen.size() > 16) void'(tod_seen.pop_front());
    tod_ns <= tod_ns + TOD_STEP + tod_jump;
    tod_jump = 0;
    cycle_count++;
  end

  function automatic longint now_ns();
    return longint'(tod_ns);
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      if (gate_csr_irq[IRQ_CAUSE_GATE_SWITCH]) irq_switch_count++;
      if (gate_csr_irq[IRQ_CAUSE_GATE_ERROR]) irq_error_count++;
      if ((gate_csr_irq & ~((IRQ_CAUSES'(1) << IRQ_CAUSE_GATE_SWITCH) |
                            (IRQ_CAUSES'(1) << IRQ_CAUSE_GATE_ERROR))) != '0)
        fail("interrupt cause outside the gate unit's own bits");
      if (gate_errlog_valid) begin
        errlog.push_back(gate_errlog_rec);
        if (gate_errlog_rec.source != SRC_GATE) fail("error record with a foreign source");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window checks against the model
  // ---------------------------------------------------------------------------

  function automatic bit time_before(input logic [GTIME_W-1:0] a, input logic [GTIME_W-1:0] b);
    return stamp_before(a, b);
  endfunction

  // A port is checked only for gates open outside the list while it is loose,
  // or until a set cycle after a step of the time of day
  function automatic bit port_loose(input int port);
    return loose[port] || (cycle_count < strict_from[port]);
  endfunction

  always @(negedge clk) begin
    if (rst_n && check_on && tod_seen.size() > TOD_LAG) begin
      longint seen;
      seen = tod_seen[tod_seen.size()-1-TOD_LAG];
      for (int port = 0; port < NUM_PORTS; port++) begin
        longint wire_at;
        wire_at = seen + latency[port];
        if (!gate_port_gated[port]) begin
          if (gate_port_open[port] != '1) fail($sformatf("port %0d without a list not open", port));
          continue;
        end
        for (int cls = 0; cls < CLASSES; cls++) begin
          bit           model_open;
          bit           rtl_open;
          gate_window_t window;
          longint       model_next;
          longint       model_close;
          bit           model_lead;

          model_open = model.is_open(port, cls, wire_at);
          rtl_open   = gate_port_open[port][cls];
          window     = u_dut.gate_port_window[port][cls];
          count_open_checks++;
          if (rtl_open && !model_open) begin
            fail($sformatf("port %0d class %0d open at %0d, closed in the model", port, cls, wire_at
                 ));
          end else if (!port_loose(port) && rtl_open != model_open) begin
            fail($sformatf("port %0d class %0d closed at %0d, open in the model", port, cls, wire_at
                 ));
          end
          // Shut after a move, the preview follows the list
          if (cycle_count >= preview_from[port] && cycle_count < strict_from[port] &&
              preview_until[port] == strict_from[port]) begin
            count_preview_checks++;
            if (rtl_open) fail($sformatf("port %0d class %0d open before N", port, cls));
            if (gate_port_preview[port][cls] != model_open)
              fail($sformatf(
                   "port %0d class %0d preview %0b at %0d, the model gives %0b",
                   port,
                   cls,
                   gate_port_preview[port][cls],
                   wire_at,
                   model_open
                   ));
          end
          if (port_loose(port)) continue;

          if (rtl_open) begin
            model_close = model.next_change(port, cls, wire_at, 1'b0);
            if (model_close >= 0) begin
              if (time_before(GTIME_W'(model_close), window.close_time))
                fail($sformatf(
                     "port %0d class %0d close %0d after the model's %0d",
                     port,
                     cls,
                     window.close_time,
                     GTIME_W'(model_close)
                     ));
              if (window.close_known) begin
                count_close_exact++;
                if (window.close_time != GTIME_W'(model_close))
                  fail($sformatf(
                       "port %0d class %0d known close %0d, model %0d",
                       port,
                       cls,
                       window.close_time,
                       GTIME_W'(model_close)
                       ));
              end
            end
          end

          if (!model_open) begin
            model_next = model.next_change(port, cls, wire_at, 1'b1);
            model_lead = (model_next >= 0) && (model_next - wire_at <= lead_ns);
            if (window.valid && time_before(GTIME_W'(wire_at), window.open_time)) begin
              count_next_exact++;
              if (window.open_time != GTIME_W'(model_next))
                fail($sformatf(
                     "port %0d class %0d next opening %0d, model %0d",
                     port,
                     cls,
                     window.open_time,
                     GTIME_W'(model_next)
                     ));
              if (window.close_known && window.close_time != GTIME_W'(model.next_change(
                      port, cls, model_next, 1'b0
                  )))
                fail($sformatf(
                     "port %0d class %0d next close %0d differs from the model",
                     port,
                     cls,
                     window.close_time
                     ));
            end
            count_lead_checks++;
            if (gate_port_lead[port][cls] && !model_lead)
              fail($sformatf(
                   "port %0d class %0d announced at %0d, model opens at %0d",
                   port,
                   cls,
                   wire_at,
                   model_next
                   ));
            if (!gate_port_lead[port][cls] && model_lead) begin
              if (window.valid && time_before(GTIME_W'(wire_at), window.open_time))
                fail($sformatf(
                     "port %0d class %0d not announced at %0d, opens at %0d",
                     port,
                     cls,
                     wire_at,
                     model_next
                     ));
              else count_lead_unknown++;
            end
          end else if (gate_port_lead[port][cls]) begin
            fail($sformatf("port %0d class %0d announced while open", port, cls));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fit requests
  // ---------------------------------------------------------------------------

  typedef struct {
    int           port;
    int           cls;
    int           length;
    int           rate;
    longint       wire_now;
    bit           gated;
    bit           loose;
    gate_window_t window;
  } fit_ask_t;

  fit_ask_t fit_asked[$];

  task automatic fit_send(input int port, input int cls, input int length, input int rate,
                          input longint now_time);
    fit_ask_t ask;
    @(negedge clk);
    port_gate_fit_valid   = 1'b1;
    port_gate_fit_port    = PORT_IDX_W'(port);
    port_gate_fit_class   = CLASS_W'(cls);
    port_gate_fit_length  = LEN_W'(length);
    port_gate_fit_rate    = rate_e'(rate);
    port_gate_fit_latency = LATENCY_NS_W'(latency[port]);
    port_gate_fit_now     = GTIME_W'(now_time);
    ask.port              = port;
    ask.cls               = cls;
    ask.length            = length;
    ask.rate              = rate;
    ask.wire_now          = now_time + latency[port];
    ask.gated             = gate_port_gated[port];
    ask.loose             = port_loose(port);
    ask.window            = u_dut.gate_port_window[port][cls];
    fit_asked.push_back(ask);
    @(negedge clk);
    port_gate_fit_valid = 1'b0;
  endtask

  bit     fit_last;
  longint fit_answers;

  always @(negedge clk) begin
    if (rst_n && gate_port_fit_valid) begin
      fit_ask_t ask;
      bit       expect_fit;
      if (fit_asked.size() == 0) begin
        fail("fit answer without a request");
      end else begin
        ask = fit_asked.pop_front();
        fit_answers++;
        fit_last = gate_port_fit;
        if (gate_port_fit_port != PORT_IDX_W'(ask.port) || gate_port_fit_class != CLASS_W'(ask.cls))
          fail("fit answer for another port or class");
        expect_fit = !ask.gated ||
            model.fits(ask.port, ask.cls, ask.wire_now, ask.length, ask.rate);
        if (ask.loose) expect_fit = gate_port_fit;
        if (gate_port_fit) count_fit_yes++;
        else count_fit_no++;
        if (gate_port_fit && !expect_fit) begin
          longint start;
          longint close;
          void'(model.window_for(ask.port, ask.cls, ask.wire_now, start, close));
          fail($sformatf(
               "port %0d class %0d length %0d rate %0d fits at %0d, window %0d to %0d",
               ask.port,
               ask.cls,
               ask.length,
               ask.rate,
               ask.wire_now,
               start,
               close
               ));
        end else if (!gate_port_fit && expect_fit) begin
          longint start;
          longint close;
          if (ask.gated && ask.window.valid && ask.window.close_known && model.window_for(
                  ask.port, ask.cls, ask.wire_now, start, close
              ) && ask.window.close_time == GTIME_W'(close) &&
                  ask.window.open_time == GTIME_W'(start))
            fail($sformatf(
                 "port %0d class %0d length %0d refused in a known window",
                 ask.port,
                 ask.cls,
                 ask.length
                 ));
          else count_fit_cautious++;
        end else if (ask.gated) begin
          count_fit_exact++;
        end
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && fit_random && ($urandom_range(3) == 0)) begin
        int port;
        port = $urandom_range(NUM_PORTS - 1);
        fit_send(port, $urandom_range(CLASSES - 1), $urandom_range(9216, 64), fit_rate_of[port],
                 now_ns());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register and table access
  // ---------------------------------------------------------------------------

  task automatic reg_write(input logic [UNIT_REG_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_hit = 1'b1);
    @(negedge clk);
    csr_unit_reg.write_valid = 1'b1;
    csr_unit_reg.write_addr  = addr;
    csr_unit_reg.write_data  = data;
    csr_unit_reg.write_strb  = strb;
    #1;
    if (gate_csr_reg.write_hit != expect_hit)
      fail($sformatf("write of word %0d hit %0d", addr, gate_csr_reg.write_hit));
    @(negedge clk);
    csr_unit_reg.write_valid = 1'b0;
  endtask

  task automatic reg_read(input logic [UNIT_REG_W-1:0] addr, output logic [31:0] data,
                          input bit expect_hit = 1'b1);
    @(negedge clk);
    csr_unit_reg.read_addr = addr;
    #1;
    if (gate_csr_reg.read_hit != expect_hit)
      fail($sformatf("read of word %0d hit %0d", addr, gate_csr_reg.read_hit));
    data = gate_csr_reg.read_data;
  endtask

  task automatic ind_access(input table_e table_id, input int row, input bit write,
                            input logic [IND_DATA_W-1:0] data, output ind_rsp_t answer);
    int waited;
    @(negedge clk);
    csr_gate_ind_valid    = 1'b1;
    csr_gate_ind.table_id = table_id;
    csr_gate_ind.row      = IND_ROW_W'(row);
    csr_gate_ind.write    = write;
    csr_gate_ind.data     = data;
    @(negedge clk);
    csr_gate_ind_valid = 1'b0;
    waited = 0;
    while (!gate_csr_ind_valid && waited < 300) begin
      @(negedge clk);
      waited++;
    end
    if (!gate_csr_ind_valid) fail($sformatf("table %0d row %0d not answered", table_id, row));
    answer = gate_csr_ind;
  endtask

  task automatic list_write(input int port, input int entry, input byte gates,
                            input longint interval, input bit expect_error = 1'b0);
    ind_rsp_t answer;
    ind_access(TBL_GATE_LIST, port * GATE_ENTRIES + entry, 1'b1, IND_DATA_W'({32'(interval), gates
               }), answer);
    if (answer.error != expect_error)
      fail($sformatf("list write port %0d entry %0d error %0d", port, entry, answer.error));
  endtask

  task automatic port_write(input int port, input longint base, input longint cycle_time,
                            input int length, input bit expect_error = 1'b0);
    ind_rsp_t answer;
    ind_access(TBL_GATE_PORT, port, 1'b1, IND_DATA_W'({9'(length), 32'(cycle_time), 64'(base)}),
               answer);
    if (answer.error != expect_error)
      fail($sformatf("port row %0d write error %0d", port, answer.error));
  endtask

  task automatic port_read(input int port, output logic [IND_DATA_W-1:0] row);
    ind_rsp_t answer;
    ind_access(TBL_GATE_PORT, port, 1'b0, '0, answer);
    if (answer.error) fail($sformatf("port row %0d read failed", port));
    row = answer.data;
  endtask

  // ---------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------

  typedef struct {
    byte    gates[$];
    longint interval[$];
    longint cycle_time;
  } list_t;

  // Cycle time equal to, longer than or shorter than the sum of intervals
  function automatic list_t make_list(input int length, input int shortest, input int longest);
    list_t  list;
    longint total;
    int     shape;
    total = 0;
    for (int entry = 0; entry < length; entry++) begin
      list.gates.push_back(byte'($urandom()));
      list.interval.push_back(longint'($urandom_range(longest, shortest)));
      total += list.interval[entry];
    end
    shape = $urandom_range(2);
    if (shape == 1) list.cycle_time = total + $urandom_range(longest, 1);
    else if (shape == 2 && length > 1)
      list.cycle_time = total - $urandom_range(list.interval[length-1], 1);
    else list.cycle_time = total;
    return list;
  endfunction

  task automatic load_list(input int port, input list_t list);
    foreach (list.gates[entry]) list_write(port, entry, list.gates[entry], list.interval[entry]);
  endtask

  // Loads a list into the shadow, names its base time and asks for it
  task automatic schedule(input int port, input list_t list, input longint base,
                          output longint take);
    load_list(port, list);
    port_write(port, base, list.cycle_time, list.gates.size());
    reg_write(GREG_CHANGE, 32'(1) << port);
    take = model.request(port, base, list.cycle_time, list.gates.size(), list.gates, list.interval);
  endtask

  task automatic wait_until(input longint time_ns);
    while (now_ns() < time_ns) @(negedge clk);
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------

  task automatic start_unit();
    logic [31:0] data;
    rst_n  = 1'b0;
    tod_ns = 64'(1_000_000 + $urandom_range(1000));
    if (test_name == "far_base") tod_ns = (64'(1) << 32) - 64'(40_000 + $urandom_range(1000));
    csr_unit_reg          = '0;
    csr_gate_ind_valid    = 1'b0;
    csr_gate_ind          = '0;
    port_gate_fit_valid   = 1'b0;
    port_gate_fit_port    = '0;
    port_gate_fit_class   = '0;
    port_gate_fit_length  = '0;
    port_gate_fit_rate    = RATE_1G;
    port_gate_fit_latency = '0;
    port_gate_fit_now     = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      reconf_port_cfg[0][port] = '0;
      reconf_port_cfg[0][port].tx_latency_ns = LATENCY_NS_W'(latency[port]);
      reconf_port_cfg[0][port].rate = rate_e'(fit_rate_of[port]);
      reconf_port_cfg[1][port] = reconf_port_cfg[0][port];
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!gate_init_done) @(negedge clk);
    reg_write(GREG_HORIZON, 32'(horizon_ns));
    reg_write(GREG_LEAD, 32'(lead_ns));
    reg_read(GREG_HORIZON, data);
    if (data != 32'(horizon_ns)) fail("horizon register does not hold its value");
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Several random lists walked over many cycles, with fit requests
  task automatic test_walk();
    longint take;
    longint last_take;
    last_take = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      list_t list;
      list = make_list($urandom_range(12, 1), 150, 1500);
      schedule(port, list, now_ns() + horizon_ns + 2000 + $urandom_range(500), take);
      if (take > last_take) last_take = take;
    end
    check_on   = 1'b1;
    fit_random = 1'b1;
    wait_until(last_take + 60_000);
  endtask

  // Lists replaced at base times while they run, several times per port
  task automatic test_swap();
    longint                    take       [NUM_PORTS];
    longint                    first_take;
    logic     [IND_DATA_W-1:0] row;
    logic     [          31:0] data;
    int                        swaps;
    list_t                     lists      [NUM_PORTS];
    ind_rsp_t                  answer;

    for (int port = 0; port < NUM_PORTS; port++) begin
      lists[port] = make_list($urandom_range(10, 2), 200, 1200);
      schedule(port, lists[port], now_ns() + horizon_ns + 1000, take[port]);
    end
    check_on   = 1'b1;
    fit_random = 1'b1;
    first_take = take[NUM_PORTS-1];
    wait_until(first_take + 20_000);
    swaps = 0;

    for (int round = 0; round < 3; round++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        longint base;
        lists[port] = make_list($urandom_range(16, 1), 200, 1500);
        base = now_ns() + horizon_ns + 3000 + $urandom_range(20_000);
        schedule(port, lists[port], base, take[port]);
        swaps++;

        // Shadow rows belong to the change until it takes over
        reg_read(GREG_PENDING, data);
        if (!data[port]) fail($sformatf("port %0d change not pending", port));
        list_write(port, 0, 8'h00, 100, 1'b1);
        port_write(port, base, 1000, 1, 1'b1);
        ind_access(TBL_GATE_LIST_ACT, port * GATE_ENTRIES, 1'b1, '0, answer);
        if (!answer.error) fail("write of a running list accepted");
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        wait_until(take[port] + 2000);
        port_read(port, row);
        if (row[191:128] != 64'(take[port]))
          fail($sformatf("port %0d took over at %0d, model %0d", port, row[191:128], take[port]));
        if (row[240]) fail($sformatf("port %0d change still pending after its takeover", port));
        ind_access(TBL_GATE_LIST_ACT, port * GATE_ENTRIES, 1'b0, '0, answer);
        if (answer.error || answer.data[GATE_ENTRY_W-1:0] !=
            GATE_ENTRY_W'({32'(lists[port].interval[0]), lists[port].gates[0]}))
          fail($sformatf("port %0d running list does not read back", port));
      end
      wait_cycles(2000);
    end
    wait_until(now_ns() + 100_000);
    if (irq_switch_count == 0) fail("no switch interrupt");
    $display("swap: %0d changes, %0d switch interrupts", swaps + NUM_PORTS, irq_switch_count);
  endtask

  // The reference document's worked example at both rates, and the exact edge
  task automatic test_fit_example();
    list_t list[3];
    longint take[3];
    longint opening[3];
    longint window_ns[3];
    window_ns = '{15_000, 12_336, 12_335};
    for (int port = 0; port < 3; port++) begin
      list[port].gates.push_back(8'h80);
      list[port].interval.push_back(window_ns[port]);
      list[port].gates.push_back(8'h00);
      list[port].interval.push_back(5_000);
      list[port].cycle_time = window_ns[port] + 5_000;
      schedule(port, list[port], now_ns() + horizon_ns + 1000, take[port]);
    end
    check_on = 1'b1;

    // Ask at the second opening of each port, from just before it
    for (int port = 0; port < 3; port++) begin
      opening[port] = take[port] + list[port].cycle_time;
      wait_until(opening[port] - latency[port] - 200);
      fit_send(port, 7, 1522, int'(RATE_1G), opening[port] - latency[port]);
      wait_cycles(FIT_LATENCY + 2);
      $display("fit %0d ns window at 1 Gb/s: %s, %0d ns spare", window_ns[port],
               fit_last ? "fits" : "refused", window_ns[port] - 12_336);
      if (fit_last != (port < 2)) fail($sformatf("1 Gb/s fit in a %0d ns window", window_ns[port]));
      fit_send(port, 7, 1522, int'(RATE_100M), opening[port] - latency[port]);
      wait_cycles(FIT_LATENCY + 2);
      $display("fit %0d ns window at 100 Mb/s: %s, short by %0d ns", window_ns[port],
               fit_last ? "fits" : "refused", 123_360 - window_ns[port]);
      if (fit_last) fail($sformatf("100 Mb/s fit in a %0d ns window", window_ns[port]));
    end

    // Later in the window the same frame no longer fits at 1 Gb/s
    wait_until(opening[0] + 2_000 - latency[0]);
    fit_send(0, 7, 1522, int'(RATE_1G), opening[0] + 2_664 - latency[0]);
    wait_cycles(FIT_LATENCY + 2);
    if (!fit_last) fail("frame ending exactly at the close refused");
    fit_send(0, 7, 1522, int'(RATE_1G), opening[0] + 2_665 - latency[0]);
    wait_cycles(FIT_LATENCY + 2);
    if (fit_last) fail("frame ending 1 ns after the close admitted");
    fit_send(0, 3, 64, int'(RATE_25G), now_ns());
    wait_cycles(FIT_LATENCY + 2);
    if (fit_last) fail("frame of a class that never opens admitted");
  endtask

  // Entries of the smallest interval, among long ones and alone
  task automatic test_min_interval();
    list_t         mixed;
    list_t         dense;
    longint        take      [2];
    logic   [31:0] data;
    bit            late_seen;

    for (int entry = 0; entry < 24; entry++) begin
      case (entry % 4)
        0: begin
          mixed.gates.push_back(8'h01);
          mixed.interval.push_back(1);
        end
        1: begin
          mixed.gates.push_back(8'h02);
          mixed.interval.push_back(0);
        end
        2: begin
          mixed.gates.push_back(8'h06);
          mixed.interval.push_back(700);
        end
        default: begin
          mixed.gates.push_back(byte'($urandom()) & 8'hF8);
          mixed.interval.push_back(1);
        end
      endcase
    end
    mixed.cycle_time = 24 * 700 / 4 + 6 * 2;
    for (int entry = 0; entry < 256; entry++) begin
      dense.gates.push_back(byte'(entry));
      dense.interval.push_back(1);
    end
    dense.cycle_time = 256;

    schedule(0, mixed, now_ns() + horizon_ns + 1000, take[0]);
    schedule(1, dense, now_ns() + horizon_ns + 1000, take[1]);
    loose[1]   = 1'b1;
    check_on   = 1'b1;
    fit_random = 1'b1;
    wait_until(take[1] + 60_000);

    reg_read(GREG_LATE, data);
    if (!data[1]) fail("a list of 1 ns entries did not set LATE");
    if (data[0]) fail("a list with 700 ns entries set LATE");
    late_seen = 1'b0;
    foreach (errlog[i])
      if (errlog[i].cause == ERR_GATE_LATE && errlog[i].index[ENTRY_W+:PORT_W] == 1)
        late_seen = 1'b1;
    if (!late_seen) fail("no late record");
    if (irq_error_count == 0) fail("no error interrupt for the late list");
    reg_write(GREG_LATE, 32'h2);
    wait_cycles(2);
    reg_read(GREG_LATE, data);
    $display("min_interval: LATE after clear 0x%0h", data);
  endtask

  // Registers, refused requests and table limits
  task automatic test_regs();
    logic     [31:0] data;
    ind_rsp_t        answer;
    list_t           list;
    longint          take;

    reg_write(GREG_LEAD, 32'h1234_5678, 4'b0011);
    reg_read(GREG_LEAD, data);
    if (data != 32'(lead_ns & 32'hFFFF_0000) + 32'h5678)
      fail($sformatf("LEAD byte strobes give 0x%08h", data));
    reg_write(GREG_LEAD, 32'(lead_ns));
    reg_read(GREG_CHANGE, data);
    if (data != 0) fail("CHANGE reads back");
    for (int word = 0; word < OPEN_WORDS; word++) begin
      reg_read(GREG_OPEN + UNIT_REG_W'(word), data);
      if (word * 4 < NUM_PORTS && data[7:0] != 8'hFF) fail("port without a list not open");
    end
    reg_read(GREG_OPEN + UNIT_REG_W'(OPEN_WORDS), data, 1'b0);
    reg_read(UREG_GATE_BASE + 7'd31, data, 1'b0);
    reg_read(UREG_SHAPER_BASE, data, 1'b0);
    reg_write(UREG_GATE_BASE + 7'd31, 32'h1, 4'hF, 1'b0);

    // A row that cannot run is refused
    port_write(0, now_ns() + horizon_ns + 1000, 1000, 0);
    reg_write(GREG_CHANGE, 32'h1);
    wait_cycles(40);
    reg_read(GREG_PENDING, data);
    if (data[0]) fail("request with length 0 pending");
    if (errlog.size() == 0 || errlog[$].cause != ERR_GATE_LIST || errlog[$].ram != GATE_RAM_PORT)
      fail("request with length 0 not reported");

    // A base time in the past is refused on a port without a list
    list.gates.push_back(8'h01);
    list.interval.push_back(100);
    list.cycle_time = 100;
    load_list(0, list);
    port_write(0, now_ns() - 10_000, 100, 1);
    reg_write(GREG_CHANGE, 32'h1);
    wait_cycles(40);
    reg_read(GREG_PENDING, data);
    if (data[0]) fail("request with a past base time pending");
    reg_read(GREG_ACTIVE, data);
    if (data[0]) fail("request with a past base time taken");

    // Rows beyond the tables and unknown tables
    ind_access(TBL_GATE_LIST, NUM_PORTS * GATE_ENTRIES, 1'b0, '0, answer);
    if (!answer.error) fail("list row beyond the table answered");
    ind_access(TBL_GATE_PORT, NUM_PORTS, 1'b0, '0, answer);
    if (!answer.error) fail("port row beyond the table answered");
    ind_access(TBL_STATS, 0, 1'b0, '0, answer);
    if (!answer.error) fail("foreign table answered");
    ind_access(TBL_GATE_LIST, 5, 1'b1, IND_DATA_W'(40'hAB_CDEF_0123), answer);
    ind_access(TBL_GATE_LIST, 5, 1'b0, '0, answer);
    if (answer.error || answer.data[GATE_ENTRY_W-1:0] != 40'hAB_CDEF_0123)
      fail("list row does not read back");

    // A good request then runs
    schedule(0, list, now_ns() + horizon_ns + 500, take);
    check_on = 1'b1;
    wait_until(take + 5_000);
    reg_read(GREG_ACTIVE, data);
    if (!data[0]) fail("list not running");
    reg_read(GREG_OPEN, data);
    $display("regs: OPEN word 0 reads 0x%08h", data);
  endtask

  // A list row that cannot be corrected stops its port, and a corrected one
  // does not
  task automatic test_halt();
    list_t         list           [NUM_PORTS];
    list_t         again;
    longint        take           [NUM_PORTS];
    longint        last_take;
    longint        restart_base;
    logic   [31:0] data;
    int            errors_before;
    bit            seen_list;
    bit            seen_corrected;

    last_take = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      list[port] = make_list($urandom_range(6, 3), 300, 1200);
      schedule(port, list[port], now_ns() + horizon_ns + 1000, take[port]);
      if (take[port] > last_take) last_take = take[port];
    end
    check_on   = 1'b1;
    fit_random = 1'b1;
    wait_until(last_take + 20_000);

    // two bits of port 0's second entry, one bit of port 1's first
    errors_before = irq_error_count;
    loose[0] = 1'b1;
    flip(u_dut.wire_bank_q[0], 0 * GATE_ENTRIES + 1, 0);
    flip(u_dut.wire_bank_q[0], 0 * GATE_ENTRIES + 1, 1);
    flip(u_dut.wire_bank_q[1], 1 * GATE_ENTRIES + 0, 3);
    wait_until(now_ns() + 2 * (list[0].cycle_time + list[1].cycle_time) + horizon_ns);

    reg_read(GREG_HALTED, data);
    if (data[NUM_PORTS-1:0] != NUM_PORTS'(1)) fail($sformatf("GATE_HALTED reads 0x%0h", data));
    if (gate_port_open[0] != '0) fail("a stopped port has an open gate");
    seen_list      = 1'b0;
    seen_corrected = 1'b0;
    foreach (errlog[i]) begin
      if (errlog[i].cause == ERR_GATE_LIST && errlog[i].ram == GATE_RAM_LIST &&
          errlog[i].index == QUEUE_W'(1))
        seen_list = 1'b1;
      if (errlog[i].cause == ERR_RAM_CORRECTED && errlog[i].index == QUEUE_W'(256))
        seen_corrected = 1'b1;
    end
    if (!seen_list) fail("no GATE_LIST record for the bad row");
    if (!seen_corrected) fail("no RAM_CORRECTED record for the corrected row");
    if (irq_error_count == errors_before) fail("no error interrupt for the bad row");

    // a new list restarts the stopped port at its base time
    again        = make_list(3, 400, 900);
    restart_base = now_ns() + horizon_ns + 2000;
    load_list(0, again);
    port_write(0, restart_base, again.cycle_time, again.gates.size());
    reg_write(GREG_CHANGE, 32'h1);
    model.restart(0, restart_base, again.cycle_time, again.gates.size(), again.gates,
                  again.interval);
    wait_until(restart_base + 1000);
    loose[0] = 1'b0;
    wait_until(restart_base + 40_000);
    reg_read(GREG_HALTED, data);
    if (data != 0) fail($sformatf("GATE_HALTED reads 0x%0h after the restart", data));
  endtask

  // The time of day crosses 2^32 ns, a base time lies 2^33 ns ahead, and a
  // list is replaced across the crossing
  task automatic test_far_base();
    list_t         list       [3];
    list_t         next;
    longint        take       [3];
    longint        swap_take;
    longint        later_take;
    logic   [31:0] data;

    for (int port = 0; port < 3; port++) list[port] = make_list($urandom_range(6, 2), 300, 1500);
    schedule(0, list[0], now_ns() + (longint'(1) << 33), take[0]);
    schedule(1, list[1], (longint'(1) << 32) + 5_000, take[1]);
    schedule(2, list[2], now_ns() + horizon_ns + 500, take[2]);
    check_on   = 1'b1;
    fit_random = 1'b1;
    wait_until(take[2] + 5_000);

    next = make_list($urandom_range(5, 1), 300, 1500);
    schedule(2, next, (longint'(1) << 32) + 12_000, swap_take);
    wait_until(swap_take + 30_000);

    // A list is taken only once its base time is within the horizon
    schedule(3, list[2], now_ns() + 20 * horizon_ns, later_take);
    wait_cycles(200);
    reg_read(GREG_ACTIVE, data);
    if (data[3]) fail("a list was taken before its base time came within the horizon");

    reg_read(GREG_ACTIVE, data);
    if (data[2:0] != 3'b110) fail($sformatf("GATE_ACTIVE reads 0x%0h", data));
    reg_read(GREG_PENDING, data);
    if (data[2:0] != 3'b001) fail($sformatf("GATE_PENDING reads 0x%0h", data));
    wait_until(later_take + 5_000);
    reg_read(GREG_ACTIVE, data);
    if (!data[3]) fail("a list was not taken at its base time");
    if (gate_port_open[0] != '1) fail("a port waiting for a far base time has a closed gate");
  endtask

  // Reset while lists run and fit requests flow, an access in the first cycle
  // after it, and new lists after it
  task automatic test_reset();
    list_t                     list;
    longint                    take;
    longint                    last_take;
    logic     [          31:0] data;
    ind_rsp_t                  answer;
    logic     [IND_DATA_W-1:0] row;

    last_take = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      list = make_list($urandom_range(8, 1), 200, 1500);
      schedule(port, list, now_ns() + horizon_ns + 1000, take);
      if (take > last_take) last_take = take;
    end
    check_on   = 1'b1;
    fit_random = 1'b1;
    wait_until(last_take + 20_000);

    check_on   = 1'b0;
    fit_random = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    fit_asked.delete();
    rst_n = 1'b1;
    reg_read(GREG_HORIZON, data);
    if (data != 32'(HORIZON_RESET)) fail($sformatf("GATE_HORIZON reads 0x%08h after reset", data));
    reg_read(GREG_ACTIVE, data);
    if (data != 0) fail("a list runs after reset");
    if (gate_port_open != '1 || gate_port_gated != '0) fail("gates not open after reset");
    ind_access(TBL_GATE_PORT, 1, 1'b0, '0, answer);
    if (answer.error || answer.data != '0) fail("port row not cleared by reset");
    while (!gate_init_done) @(negedge clk);

    model = new(NUM_PORTS);
    reg_write(GREG_HORIZON, 32'(horizon_ns));
    reg_write(GREG_LEAD, 32'(lead_ns));
    last_take = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      list = make_list($urandom_range(8, 1), 200, 1500);
      schedule(port, list, now_ns() + horizon_ns + 1000, take);
      if (take > last_take) last_take = take;
    end
    check_on   = 1'b1;
    fit_random = 1'b1;
    wait_until(last_take + 40_000);
    port_read(0, row);
    if (row[243:242] != 2'd1) fail("port 0 not running after the new list");
  endtask

  // ---------------------------------------------------------------------------
  // RAM backdoor
  // ---------------------------------------------------------------------------

  // The lists of four ports sit in 128-row register files
  localparam int unsigned TILE_ROWS = 128;
  localparam int unsigned ROW_TILES = NUM_PORTS * GATE_ENTRIES / TILE_ROWS;

  event        flip_event;
  int unsigned flip_bank;
  int unsigned flip_row;
  int unsigned flip_bit;

  for (genvar bank = 0; bank < 2; bank++) begin : g_backdoor
    for (genvar tile = 0; tile < ROW_TILES; tile++) begin : g_tile
      always @(flip_event) begin
        if (flip_bank == bank && flip_row / TILE_ROWS == tile) begin
          u_dut.g_bank[bank].u_list_ram.g_copy[0].u_array.g_tiles.g_row[tile].g_col[0].g_macro.u_macro.mem[
              flip_row%TILE_ROWS][flip_bit] ^= 1'b1;
        end
      end
    end
  end

  task automatic flip(input int unsigned bank, input int unsigned row,
                      input int unsigned bit_index);
    flip_bank = bank;
    flip_row  = row;
    flip_bit  = bit_index;
    ->flip_event;
    #1ps;
  endtask

  // ---------------------------------------------------------------------------
  // Forward steps of the time of day
  // ---------------------------------------------------------------------------

  // Each class is open in one run of entries, so it has one window a cycle
  function automatic list_t make_runs_list(input int length);
    list_t list;
    int    first[CLASSES];
    int    last [CLASSES];
    list = make_list(length, 300, 1500);
    for (int cls = 0; cls < CLASSES; cls++) begin
      first[cls] = $urandom_range(length - 1);
      last[cls]  = $urandom_range(length - 1, first[cls]);
      if ($urandom_range(3) == 0) last[cls] = first[cls] - 1;
    end
    foreach (list.gates[entry]) begin
      list.gates[entry] = 8'h00;
      for (int cls = 0; cls < CLASSES; cls++)
      if (entry >= first[cls] && entry <= last[cls]) list.gates[entry] |= 8'(1 << cls);
    end
    return list;
  endfunction

  function automatic int bit_length(input longint unsigned value);
    int bits;
    bits = 0;
    while (value != 0) begin
      bits++;
      value >>= 1;
    end
    return bits;
  endfunction

  // Cycles from a step of tod_ns until the gates follow the list again
  // (interface specification, Section 2)
  function automatic int step_bound(input longint unsigned step, input longint unsigned cycle_time);
    int bits;
    bits = bit_length(step) - bit_length(cycle_time) + 1;
    return 8 + ((bits > 0) ? (bits + 1) / 2 : 0);
  endfunction

  // Cycles of the bound in which the list has been moved and the gates are
  // still shut, half of the two-bit steps of the move
  function automatic int shut_cycles(input longint unsigned step,
                                     input longint unsigned cycle_time);
    int bits;
    bits = bit_length(step) - bit_length(cycle_time) + 1;
    return ((bits > 0) ? (bits + 1) / 2 : 0) / 2;
  endfunction

  // The bound is taken for the whole move, which adds up steps that come
  // before it has been made
  task automatic tod_step_apply(input longint step, input longint moved,
                                input longint cycle_time[NUM_PORTS]);
    @(negedge clk);
    tod_jump = step;
    for (int port = 0; port < NUM_PORTS; port++) begin
      longint from;
      from = cycle_count + 1 + step_bound(moved + TOD_STEP, cycle_time[port]);
      if (from > strict_from[port]) strict_from[port] = from;
      preview_from[port]  = from - shut_cycles(moved + TOD_STEP, cycle_time[port]);
      preview_until[port] = from;
    end
    $display("step of %0d ns in cycle %0d at %0d ns", step, cycle_count, now_ns());
  endtask

  // Lists on ports 0 to 2 and none on port 3. The time of day steps forward by
  // 1 ms, 3 ms, 2.5 s, 2^33 ns and 70 us, and twice within a move. Port 2
  // has a change decided by the walker and passed by one step, which takes
  // over at once on the grid of its takeover time.
  task automatic test_tod_step();
    list_t                   list         [NUM_PORTS];
    list_t                   next;
    longint                  take         [NUM_PORTS];
    longint                  swap_take;
    longint                  cycle_time   [NUM_PORTS];
    longint                  steps        [        $];
    longint                  last_take;
    int                      late_records;
    logic   [IND_DATA_W-1:0] row;

    steps = '{
        64'd1_000_000,
        64'd3_000_000,
        64'd2_500_000_000,
        (64'd1 << 33) + 64'd123_457,
        64'd70_000
    };
    last_take = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cycle_time[port] = 1;
      if (port == 3) continue;
      list[port] = make_runs_list($urandom_range(6, 2));
      schedule(port, list[port], now_ns() + horizon_ns + 1000 + $urandom_range(500), take[port]);
      cycle_time[port] = list[port].cycle_time;
      if (take[port] > last_take) last_take = take[port];
    end
    check_on   = 1'b1;
    fit_random = 1'b1;
    wait_until(last_take + 20_000);

    foreach (steps[index]) begin
      // The walker has decided the change and its takeover is still ahead
      if (index == 2) begin
        next = make_runs_list($urandom_range(6, 2));
        schedule(2, next, now_ns() + horizon_ns + 2000, swap_take);
        do begin
          wait_cycles(20);
          port_read(2, row);
          if (now_ns() + latency[2] + 200 > swap_take)
            fail("the walker did not reach the takeover before the wire");
        end while (row[245] == row[241] && now_ns() + latency[2] + 200 <= swap_take);
        cycle_time[2]  = next.cycle_time;
        strict_from[2] = cycle_count + (horizon_ns + 2 * 12_000) / TOD_STEP;
      end
      tod_step_apply(steps[index], steps[index], cycle_time);
      wait_cycles(((index == 2) ? 24_000 : 6000) + $urandom_range(2000));
    end

    // a second step before the first has moved the lists
    tod_step_apply(64'd1_000_000, 64'd1_000_000, cycle_time);
    wait_cycles(5);
    tod_step_apply(64'd2_000_000, 64'd3_000_000 + 6 * TOD_STEP, cycle_time);
    wait_cycles(6000);

    if (count_preview_checks == 0) fail("no preview was checked while the gates were shut");
    $display("preview checks while shut: %0d", count_preview_checks);

    late_records = 0;
    foreach (errlog[index]) if (errlog[index].cause == ERR_GATE_LATE) late_records++;
    if (late_records != 0) fail($sformatf("%0d GATE_LATE records after steps", late_records));
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset
    #0.05 rst_n = 1'b1;
    #0.05;
    if (!$value$plusargs("test=%s", test_name)) test_name = "walk";
    errors     = 0;
    check_on   = 1'b0;
    fit_random = 1'b0;
    lead_ns    = 400;
    horizon_ns = 12_000;
    model      = new(NUM_PORTS);
    for (int port = 0; port < NUM_PORTS; port++) begin
      latency[port]     = (test_name == "fit_example") ? 0 : $urandom_range(300);
      fit_rate_of[port] = $urandom_range(3);
      loose[port]       = 1'b0;
      strict_from[port] = 0;
      preview_from[port] = 0;
      preview_until[port] = -1;
    end
    tod_jump = 0;
    if (test_name == "fit_example") horizon_ns = 40_000;
    if (test_name == "tod_step") horizon_ns = 20_000;

    start_unit();
    case (test_name)
      "walk":         test_walk();
      "swap":         test_swap();
      "fit_example":  test_fit_example();
      "min_interval": test_min_interval();
      "regs":         test_regs();
      "halt":         test_halt();
      "far_base":     test_far_base();
      "reset":        test_reset();
      "tod_step":     test_tod_step();
      default:        fail($sformatf("unknown test %s", test_name));
    endcase

    fit_random = 1'b0;
    wait_cycles(20);
    check_on = 1'b0;
    $display("checks: open %0d, known closes %0d, next openings %0d, leads %0d (unknown %0d)",
             count_open_checks, count_close_exact, count_next_exact, count_lead_checks,
             count_lead_unknown);
    $display("fits: %0d fit, %0d refused, %0d matched exactly, %0d refused cautiously",
             count_fit_yes, count_fit_no, count_fit_exact, count_fit_cautious);
    if (test_name != "regs" && count_open_checks == 0) fail("no window was checked");
    if (test_name == "walk" || test_name == "swap") begin
      if (count_close_exact == 0 || count_next_exact == 0 || count_fit_exact == 0)
        fail("a check never ran on a known window");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
