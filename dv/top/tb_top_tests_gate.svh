// =============================================================================
// tb_top_tests_gate.svh
// Top-level tests of the time-aware gates
// =============================================================================

task automatic run_test_gate(input string name, output bit found);
  found = 1'b1;
  case (name)
    "uc3_gate_fit": test_uc3_gate_fit();
    "uc3_six_ports": test_uc3_six_ports();
    "gate_swap_traffic": test_gate_swap_traffic();
    "uc3_pfc_gate": test_uc3_pfc_gate();
    "r2_1_gate_fit": test_r2_1_gate_fit();
    "gate_close_in_flight": test_gate_close_in_flight();
    "gate_pfc_rules": test_gate_pfc_rules();
    "gate_rate_commit_opening": test_gate_rate_commit_opening();
    "uc3_sixteen_ports": test_uc3_sixteen_ports();
    "gate_dr24_armed_paused": test_gate_dr24_armed_paused();
    "gate_line_rate": test_gate_line_rate();
    "gate_opening_burst": test_gate_opening_burst();
    "gate_response_burst": test_gate_response_burst();
    default: found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Use case 3: gate windows at the top level
// -----------------------------------------------------------------------------

localparam logic [15:0] UC3_REG_GATE_LEAD = 16'h0240;
localparam logic [15:0] UC3_REG_GATE_HORIZON = 16'h0244;
localparam logic [15:0] UC3_REG_GATE_CHANGE = 16'h0248;
localparam logic [15:0] UC3_REG_GATE_PENDING = 16'h024C;
localparam logic [15:0] UC3_REG_GATE_ACTIVE = 16'h0254;
localparam int UC3_GATED_CLASS = 7;
localparam int UC3_TAGGED_FRAME = 1522;
localparam longint UC3_CYCLE_NS = 50_000;
localparam int UC3_GATE_ROW_BITS = 40;
localparam int UC3_PORT_ROW_BITS = 246;
localparam int UC3_START_CYCLES = 8;

typedef struct {
  logic [7:0] gates;
  int         interval_ns;
} uc3_entry_t;

// Change requests and the horizon, told to the model as they are written
task automatic gate_request(input logic [31:0] mask);
  reg_write(UC3_REG_GATE_CHANGE, mask);
  ref_model.gate_change(mask[PORTS_MAX-1:0]);
endtask

task automatic gate_set_horizon(input longint horizon_ns);
  reg_write(UC3_REG_GATE_HORIZON, 32'(horizon_ns));
  ref_model.gate_horizon_ns = horizon_ns;
endtask

// Command times of the decision list, in ps of the time of day the decision
// saw, and the port's active rate then. The model takes the time at the
// rising edge, so it is read back at the falling edge that follows.
longint uc3_command_ps[$];
rate_e uc3_command_rate[$];
bit uc3_watch_on;

task automatic uc3_watch();
  while (uc3_watch_on) begin
    @(negedge clk);
    while (uc3_command_ps.size() < decisions.size()) begin
      int    port;
      rate_e rate;
      port = decisions[uc3_command_ps.size()].port;
      rate = ref_model.port_active[port].rate;
      if (ref_model.in_commit_window(
              ref_model.cycle
          ) && rate_byte_ps(
              ref_model.port_old[port].rate
          ) < rate_byte_ps(
              rate
          ))
        rate = ref_model.port_old[port].rate;
      uc3_command_rate.push_back(rate);
      uc3_command_ps.push_back(ref_model.tod_ps);
    end
  end
endtask

// Every port gets the same list: classes 0 to 6 open for 20 µs, a 5 µs guard
// band with every gate closed, the gated class alone for 15 µs, and classes 0
// to 6 again to the end of the 50 µs cycle.
function automatic void uc3_list(output uc3_entry_t entries[$]);
  entries.delete();
  entries.push_back('{gates: 8'h7F, interval_ns: 20_000});
  entries.push_back('{gates: 8'h00, interval_ns: 5_000});
  entries.push_back('{gates: 8'h80, interval_ns: 15_000});
  entries.push_back('{gates: 8'h7F, interval_ns: 10_000});
endfunction

localparam longint UC3_OPEN_OFFSET_NS = 25_000;
localparam longint UC3_CLOSE_OFFSET_NS = 40_000;

task automatic uc3_start_lists(input int ports[$], input longint base_ns);
  uc3_entry_t                  entries [$];
  logic       [IND_DATA_W-1:0] row;
  logic       [          31:0] active;
  logic       [          31:0] pending;
  logic       [          31:0] mask;
  int                          polls;
  uc3_list(entries);
  mask = '0;
  foreach (ports[i]) begin
    foreach (entries[e]) begin
      row       = '0;
      row[7:0]  = entries[e].gates;
      row[39:8] = 32'(entries[e].interval_ns);
      table_write(TBL_GATE_LIST, ports[i] * 256 + e, row, UC3_GATE_ROW_BITS);
      ref_model.gate_list_write(ports[i], e, entries[e].gates, entries[e].interval_ns);
    end
    row         = '0;
    row[63:0]   = 64'(base_ns);
    row[95:64]  = 32'(UC3_CYCLE_NS);
    row[104:96] = 9'(entries.size());
    table_write(TBL_GATE_PORT, ports[i], row, UC3_PORT_ROW_BITS);
    ref_model.gate_port_write(ports[i], base_ns, UC3_CYCLE_NS, entries.size());
    mask[ports[i]] = 1'b1;
  end
  gate_request(mask);

  // the lists take over at their base time, when the change stops pending
  polls = 0;
  do begin
    reg_read(UC3_REG_GATE_PENDING, pending);
    polls++;
  end while ((pending & mask) != 0 && polls < 100000);
  reg_read(UC3_REG_GATE_ACTIVE, active);
  if ((pending & mask) != 0 || (active & mask) != mask)
    tb_fail($sformatf(
            "GATE_PENDING 0x%04h and GATE_ACTIVE 0x%04h after the base time, 0x%04h requested",
            pending[15:0],
            active[15:0],
            mask[15:0]
            ));
  if (longint'(tod_ns) < base_ns)
    tb_fail($sformatf(
            "the lists took over at %0d ns, before their base time %0d ns", tod_ns, base_ns));
endtask

// Opening and close of the gated class's window that holds or follows a time
function automatic void uc3_window(input longint base_ns, input longint at_ns,
                                   output longint open_ns, output longint close_ns);
  longint turn;
  turn = (at_ns - base_ns) / UC3_CYCLE_NS;
  if (at_ns - base_ns < 0) turn = 0;
  open_ns  = base_ns + turn * UC3_CYCLE_NS + UC3_OPEN_OFFSET_NS;
  close_ns = base_ns + turn * UC3_CYCLE_NS + UC3_CLOSE_OFFSET_NS;
  if (at_ns >= close_ns) begin
    open_ns += UC3_CYCLE_NS;
    close_ns += UC3_CYCLE_NS;
  end
endfunction

// Every command of the gated class must come inside its window and leave the
// wire by the close. The decision can be DECIDE_LATENCY cycles older than the
// command, so the start is taken as early as that allows.
task automatic uc3_check_fit(input int first, input longint base_ns, output int checked);
  checked = 0;
  for (int i = first; i < decisions.size() && i < uc3_command_ps.size(); i++) begin
    longint command_ns;
    longint start_ns;
    longint end_ns;
    longint open_ns;
    longint close_ns;
    rate_e  rate;
    if (decisions[i].queue % CLASSES != UC3_GATED_CLASS) continue;
    command_ns = uc3_command_ps[i] / 1000;
    rate       = uc3_command_rate[i];
    uc3_window(base_ns, command_ns - 3, open_ns, close_ns);
    start_ns = command_ns - (DECIDE_LATENCY * CLOCK_PS) / 1000;
    if (start_ns < open_ns) start_ns = open_ns;
    end_ns = start_ns + wire_ps(decisions[i].length, rate) / 1000;
    checked++;
    if (command_ns < open_ns - 3)
      tb_fail($sformatf(
              "port %0d sent gated queue %0d at %0d ns, before its window opened at %0d ns",
              decisions[i].port,
              decisions[i].queue,
              command_ns,
              open_ns
              ));
    else if (end_ns > close_ns)
      tb_fail($sformatf(
              "port %0d sent a %0d-byte frame of the gated class at %0d ns that ends at %0d ns, after the close at %0d ns",
              decisions[i].port,
              decisions[i].length,
              command_ns,
              end_ns,
              close_ns
              ));
  end
endtask

// The 1,522-byte tagged frame takes 12,336 ns with its preamble and gap at
// 1 Gb/s and fits the 15 µs window. At 100 Mb/s it takes 123,360 ns and is
// refused in every window, until the port is set back to 1 Gb/s and it leaves
// at the next opening.
task automatic test_uc3_gate_fit();
  int     subs     [$];
  int     queue;
  int     mark;
  int     checked;
  longint base_ns;
  longint open_ns;
  longint close_ns;
  longint delay_ns;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_1G, 2000);
  spread_subs('{0}, 1, 1, 16000, subs);
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = UC3_TAGGED_FRAME;
  fast_responses();
  ref_model.gate_start_check_en = 1'b1;
  queue = subs[0] * CLASSES + UC3_GATED_CLASS;
  reg_write(UC3_REG_GATE_LEAD, 32'd2000);
  base_ns = longint'(tod_ns) + 100_000;
  uc3_command_ps.delete();
  uc3_command_rate.delete();
  uc3_watch_on = 1'b1;
  fork
    uc3_watch();
  join_none
  uc3_start_lists('{0}, base_ns);
  sched_enable(1'b1);

  // 1 Gb/s: stored while the class is closed, sent at the opening
  uc3_window(base_ns, longint'(tod_ns), open_ns, close_ns);
  if (open_ns - longint'(tod_ns) < 5_000) begin
    open_ns += UC3_CYCLE_NS;
    close_ns += UC3_CYCLE_NS;
  end
  while (longint'(tod_ns) < open_ns - 5_000) @(posedge clk);
  mark = decisions.size();
  u_qm.store(queue, UC3_TAGGED_FRAME);
  while (decisions.size() == mark && longint'(tod_ns) < close_ns + UC3_CYCLE_NS) @(posedge clk);
  repeat (2) @(negedge clk);
  if (decisions.size() == mark) begin
    tb_fail("the tagged frame was not sent at 1 Gb/s");
  end else begin
    delay_ns = uc3_command_ps[mark] / 1000 - open_ns;
    measure("start_after_opening_1g", real'(delay_ns), "ns", $sformatf(
            "<= %0.1f (%0d cycles)", real'(UC3_START_CYCLES * CLOCK_PS) / 1000.0, UC3_START_CYCLES
            ));
    if (delay_ns * 1000 > UC3_START_CYCLES * CLOCK_PS)
      tb_fail($sformatf("the tagged frame left %0d ns after its window opened", delay_ns));
  end

  // 100 Mb/s: refused in three windows
  cfg_port(0, RATE_100M, 2000);
  commit();
  mark = decisions.size();
  u_qm.store(queue, UC3_TAGGED_FRAME);
  uc3_window(base_ns, longint'(tod_ns), open_ns, close_ns);
  while (longint'(tod_ns) < close_ns + 2 * UC3_CYCLE_NS) @(posedge clk);
  measure("frames_sent_at_100m", real'(decisions.size() - mark), "frames", "0");
  if (decisions.size() != mark)
    tb_fail("the tagged frame was sent into a 15 us window at 100 Mb/s");

  // back to 1 Gb/s: it leaves at the next opening
  cfg_port(0, RATE_1G, 2000);
  commit();
  uc3_window(base_ns, longint'(tod_ns), open_ns, close_ns);
  while (decisions.size() == mark && longint'(tod_ns) < close_ns + UC3_CYCLE_NS) @(posedge clk);
  if (decisions.size() == mark) tb_fail("the tagged frame was not sent after the return to 1 Gb/s");
  wait_drain(200000);
  repeat (4) @(posedge clk);
  uc3_watch_on = 1'b0;
  uc3_check_fit(0, base_ns, checked);
  measure("gated_frames_checked", real'(checked), "frames", "2");
  if (checked != 2) tb_fail($sformatf("%0d frames of the gated class, 2 sent", checked));
endtask

// Six 10 Gb/s ports run the same list from one base time, so their gated
// windows open at the same instant. Each port has one subscriber with a
// backlog of 1,522-byte frames in the gated class and one with frames of 64
// to 1,518 bytes in class 2. At every opening each port's first gated frame
// must start within 8 cycles.
task automatic test_uc3_six_ports();
  int     ports   [        $];
  int     subs    [        $];
  int     queues  [        $];
  int     gated   [        $];
  int     turns;
  int     checked;
  longint base_ns;
  longint worst   [PORTS_MAX];
  ports = '{0, 1, 2, 3, 4, 5};
  turns = plusarg_int("turns", 4);
  start_block();
  cfg_equal_profile(0);
  cfg_ports(ports, RATE_10G, 2000);
  spread_subs(ports, 1, 2, 16000, subs);
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = UC3_TAGGED_FRAME;
  fast_responses();
  foreach (ports[i]) begin
    gated.push_back(subs[2*i] * CLASSES + UC3_GATED_CLASS);
    queues.push_back(subs[2*i+1] * CLASSES + 2);
  end
  ref_model.gate_start_check_en = 1'b1;
  reg_write(UC3_REG_GATE_LEAD, 32'd2000);
  base_ns = longint'(tod_ns) + 100_000;
  uc3_command_ps.delete();
  uc3_command_rate.delete();
  uc3_watch_on = 1'b1;
  fork
    uc3_watch();
  join_none
  uc3_start_lists(ports, base_ns);
  sched_enable(1'b1);

  // the inner fork keeps the command watch out of the disable
  fork
    begin
      fork
        refill(queues, 4, 64'd1 << 40, 64, 1518);
        refill(gated, 16, 64'd1 << 40, UC3_TAGGED_FRAME, UC3_TAGGED_FRAME);
        while (longint'(tod_ns) < base_ns + (turns + 1) * UC3_CYCLE_NS) @(posedge clk);
      join_any
      disable fork;
    end
  join
  wait_drain(800000);
  repeat (4) @(posedge clk);
  uc3_watch_on = 1'b0;
  @(negedge clk);

  // first gated command of each port after each opening
  foreach (worst[p]) worst[p] = -1;
  for (int turn = 1; turn <= turns; turn++) begin
    longint open_ns;
    open_ns = base_ns + turn * UC3_CYCLE_NS + UC3_OPEN_OFFSET_NS;
    foreach (ports[i]) begin
      longint delay_ns;
      delay_ns = -1;
      for (int d = 0; d < decisions.size() && d < uc3_command_ps.size(); d++) begin
        if (decisions[d].port != ports[i] || decisions[d].queue % CLASSES != UC3_GATED_CLASS)
          continue;
        if (uc3_command_ps[d] / 1000 < open_ns - 3) continue;
        delay_ns = uc3_command_ps[d] / 1000 - open_ns;
        break;
      end
      if (delay_ns < 0 || delay_ns > UC3_CYCLE_NS / 2) begin
        tb_fail($sformatf(
                "port %0d sent no gated frame in the window opening at %0d ns", ports[i], open_ns));
        continue;
      end
      if (delay_ns > worst[ports[i]]) worst[ports[i]] = delay_ns;
    end
  end
  foreach (ports[i]) begin
    measure($sformatf("port%0d_worst_start_after_opening", ports[i]), real'(worst[ports[i]]), "ns",
            $sformatf(
            "<= %0.1f (%0d cycles)", real'(UC3_START_CYCLES * CLOCK_PS) / 1000.0, UC3_START_CYCLES
            ));
    if (worst[ports[i]] * 1000 > UC3_START_CYCLES * CLOCK_PS)
      tb_fail(
          $sformatf(
          "port %0d started a gated frame %0d ns after its window opened", ports[i], worst[ports[i]]
          ));
  end
  uc3_check_fit(0, base_ns, checked);
  measure("gated_frames_checked", real'(checked), "frames", "> 0");
endtask

// -----------------------------------------------------------------------------
// Use case 3: PFC and gates together
// -----------------------------------------------------------------------------

localparam int UC3_RSP_LATENCY_MIN = 1100;
localparam int UC3_RSP_LATENCY_MAX = 1600;
localparam int UC3_RSP_TIMEOUT = 4000;
localparam longint UC3_COMMIT_AHEAD_NS = 10;

// Port 0 runs the use-case list at 10 Gb/s with two subscribers in one DWRR
// group: one holds a deep backlog of 1,522-byte frames in the gated class,
// the other frames of 64 to 1,518 bytes in classes 0 and 2. PFC pauses
// toggle on classes 2 and 7 throughout. Responses take 1,100 to 1,600
// cycles, longer than two gated frames at 10 Gb/s, so the last gated command
// of every window still waits for its length response when its class closes.
// At one opening the port is committed from 10 Gb/s to 1 Gb/s.
task automatic test_uc3_pfc_gate();
  int                                  subs      [$];
  int                                  gated     [$];
  int                                  others    [$];
  int                                  turns;
  int                                  checked;
  int                                  in_flight;
  longint                              base_ns;
  longint                              open_ns;
  longint                              commit_ns;
  logic   [PORTS_MAX-1:0][CLASSES-1:0] pauses;
  turns = plusarg_int("turns", 4);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_10G, 2000);
  spread_subs('{0}, 1, 2, 16000, subs);
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = UC3_TAGGED_FRAME;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.gate_start_check_en = 1'b1;
  set_rsp_timeout(UC3_RSP_TIMEOUT);
  u_qm.latency_min = UC3_RSP_LATENCY_MIN;
  u_qm.latency_max = UC3_RSP_LATENCY_MAX;
  gated.push_back(subs[0] * CLASSES + UC3_GATED_CLASS);
  others.push_back(subs[1] * CLASSES + 0);
  others.push_back(subs[1] * CLASSES + 2);
  reg_write(UC3_REG_GATE_LEAD, 32'd2000);
  base_ns = longint'(tod_ns) + 100_000;
  uc3_command_ps.delete();
  uc3_command_rate.delete();
  uc3_watch_on = 1'b1;
  fork
    uc3_watch();
  join_none
  uc3_start_lists('{0}, base_ns);
  pauses = '0;
  pauses[0][2] = 1'b1;
  pauses[0][UC3_GATED_CLASS] = 1'b1;
  u_mac.configure('0, pauses, 50, 400, 200, 2000);
  sched_enable(1'b1);

  fork
    begin
      fork
        refill(others, 4, 64'd1 << 40, 64, 1518);
        refill(gated, 8, 64'd1 << 40, UC3_TAGGED_FRAME, UC3_TAGGED_FRAME);
        begin
          // rate commit landing on the gated opening of the second turn
          cfg_port(0, RATE_1G, 2000);
          open_ns = base_ns + 2 * UC3_CYCLE_NS + UC3_OPEN_OFFSET_NS;
          while (longint'(tod_ns) < open_ns - UC3_COMMIT_AHEAD_NS) @(posedge clk);
          commit_ns = longint'(tod_ns);
          commit();
          measure("commit_before_opening", real'(open_ns - commit_ns), "ns", $sformatf(
                  "<= %0d", UC3_COMMIT_AHEAD_NS + 3));
          while (longint'(tod_ns) < base_ns + (turns + 1) * UC3_CYCLE_NS) @(posedge clk);
        end
      join_any
      disable fork;
    end
  join
  u_mac.stop();
  wait_drain(800000);
  repeat (4) @(posedge clk);
  uc3_watch_on = 1'b0;
  @(negedge clk);

  // gated commands whose length response was still due at the close
  in_flight = 0;
  for (int d = 0; d < decisions.size() && d < uc3_command_ps.size(); d++) begin
    longint command_ns;
    longint window_open_ns;
    longint close_ns;
    if (decisions[d].queue % CLASSES != UC3_GATED_CLASS) continue;
    command_ns = uc3_command_ps[d] / 1000;
    uc3_window(base_ns, command_ns - 3, window_open_ns, close_ns);
    if (close_ns - command_ns < (UC3_RSP_LATENCY_MIN * CLOCK_PS) / 1000) in_flight++;
  end
  measure("gated_responses_due_at_close", real'(in_flight), "commands", "> 0");
  if (in_flight == 0) tb_fail("no gated command had its response due at a close");
  uc3_check_fit(0, base_ns, checked);
  measure("gated_frames_checked", real'(checked), "frames", "> 0");
  if (checked == 0) tb_fail("no frame of the gated class was sent");
endtask

// -----------------------------------------------------------------------------
// Use case 5: lists replaced at base times under traffic
// -----------------------------------------------------------------------------

localparam logic [15:0] GATE_REG_HORIZON = 16'h0244;
localparam logic [15:0] GATE_REG_BANK = 16'h0250;
localparam logic [15:0] GATE_REG_OPEN = 16'h0260;
localparam int GATE_IRQ_SWITCH_BIT = 10;

typedef struct {
  byte    gates[$];
  longint interval[$];
  longint cycle_time;
} gate_list_t;

task automatic gate_load(input int port, input gate_list_t list, input longint base);
  logic [IND_DATA_W-1:0] row;
  foreach (list.gates[entry]) begin
    row = IND_DATA_W'({32'(list.interval[entry]), list.gates[entry]});
    table_write(TBL_GATE_LIST, port * 256 + entry, row, UC3_GATE_ROW_BITS);
    ref_model.gate_list_write(port, entry, list.gates[entry], list.interval[entry]);
  end
  row = IND_DATA_W'({9'(list.gates.size()), 32'(list.cycle_time), 64'(base)});
  table_write(TBL_GATE_PORT, port, row, UC3_PORT_ROW_BITS);
  ref_model.gate_port_write(port, base, list.cycle_time, list.gates.size());
endtask

task automatic gate_take_time(input int port, output longint take);
  logic [IND_DATA_W-1:0] row;
  table_access(TBL_GATE_PORT, port, '0, 8, 1'b0, row);
  take = longint'(row[191:128]);
endtask

// Gate states of a list at time t, for a list that took over at take
function automatic byte gate_states_at(input gate_list_t list, input longint take, input longint t,
                                       output bit near_edge);
  longint offset;
  longint start;
  byte    states;
  offset    = (t - take) % list.cycle_time;
  start     = 0;
  states    = 0;
  near_edge = (list.cycle_time - offset < 20);
  foreach (list.gates[entry]) begin
    longint stop;
    stop = (entry == list.gates.size() - 1) ? list.cycle_time : start + list.interval[entry];
    if (offset >= start && offset < stop) states = list.gates[entry];
    if (offset >= start && offset - start < 20) near_edge = 1'b1;
    start = stop;
  end
  return states;
endfunction

// Traffic of every class runs while the lists start and are replaced, and
// the model holds each command to the list running at its wire time.
task automatic test_gate_swap_traffic();
  int                subs      [$];
  gate_list_t        first;
  gate_list_t        second;
  longint            base      [4];
  longint            take      [4];
  longint            read_take;
  longint            last_take;
  logic       [31:0] value;
  int                samples;

  start_block();
  if (!u_dut.GATES_EN) tb_fail("the build has no gate unit");
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_10G, 4000);
  spread_subs('{0, 1, 2, 3}, 1, 2, 10000, subs);
  commit();
  sched_enable(1'b1);
  ref_model.dwrr_check_en = 1'b1;
  fast_responses();
  gate_set_horizon(20000);

  first.gates       = '{8'hFF, 8'h0F, 8'hF0};
  first.interval    = '{2000, 1500, 1000};
  first.cycle_time  = 4500;
  second.gates      = '{8'h01, 8'hFE};
  second.interval   = '{1400, 1800};
  second.cycle_time = 3200;

  for (int port = 0; port < 4; port++) begin
    base[port] = longint'(tod_ns) + 40_000 + port * 100;
    gate_load(port, first, base[port]);
  end
  gate_request(32'hF);
  load_frames(subs, 8'hFF, 6, 64, 1518);
  while (longint'(tod_ns) < base[3] + 10_000) @(posedge clk);
  reg_read(UC3_REG_GATE_ACTIVE, value);
  if (value[3:0] != 4'hF) tb_fail($sformatf("GATE_ACTIVE reads 0x%08h", value));
  reg_read(REG_IRQ_STATUS, value);
  if (!value[GATE_IRQ_SWITCH_BIT]) tb_fail("no GATE_SWITCH after the first lists");
  reg_write(REG_IRQ_STATUS, 32'(1) << GATE_IRQ_SWITCH_BIT);

  // every list replaced while it runs and traffic flows
  last_take = 0;
  for (int port = 0; port < 4; port++) begin
    longint new_base;
    new_base = longint'(tod_ns) + 30_000 + port * 333;
    gate_load(port, second, new_base);
    take[port] = base[port] +
        ((new_base - base[port] + first.cycle_time - 1) / first.cycle_time) * first.cycle_time;
    if (take[port] > last_take) last_take = take[port];
  end
  gate_request(32'hF);
  reg_read(UC3_REG_GATE_PENDING, value);
  if (value[3:0] != 4'hF) tb_fail($sformatf("GATE_PENDING reads 0x%08h", value));
  load_frames(subs, 8'hFF, 6, 64, 1518);
  while (longint'(tod_ns) < last_take + 5_000) @(posedge clk);

  for (int port = 0; port < 4; port++) begin
    gate_take_time(port, read_take);
    if (read_take != take[port])
      tb_fail($sformatf("port %0d took over at %0d, expected %0d", port, read_take, take[port]));
  end
  reg_read(UC3_REG_GATE_PENDING, value);
  if (value[3:0] != 0) tb_fail($sformatf("GATE_PENDING reads 0x%08h after the takeover", value));
  reg_read(GATE_REG_BANK, value);
  if (value[3:0] != 0) tb_fail($sformatf("GATE_BANK reads 0x%08h after two lists", value));
  reg_read(REG_IRQ_STATUS, value);
  if (!value[GATE_IRQ_SWITCH_BIT]) tb_fail("no GATE_SWITCH after the replacement");

  // the open mask follows the new lists, read while no port changes state
  samples = 0;
  repeat (300) begin
    longint before_ns;
    longint after_ns;
    before_ns = longint'(tod_ns) - 20;
    reg_read(GATE_REG_OPEN, value);
    after_ns = longint'(tod_ns);
    for (int port = 0; port < 4; port++) begin
      bit  near_edge;
      byte states;
      byte states_after;
      states       = gate_states_at(second, take[port], before_ns, near_edge);
      states_after = gate_states_at(second, take[port], after_ns, near_edge);
      if (states == states_after && after_ns - before_ns < 700) begin
        samples++;
        if (value[8*port+:8] != states)
          tb_fail($sformatf(
                  "port %0d gates 0x%02h between %0d and %0d, list gives 0x%02h",
                  port,
                  value[8*port+:8],
                  before_ns,
                  after_ns,
                  states
                  ));
      end
    end
  end
  if (samples == 0) tb_fail("no gate sample away from an edge");
  wait_drain(400000);
endtask

// -----------------------------------------------------------------------------
// Refused fit beside other groups and ports (second review R2-1)
// -----------------------------------------------------------------------------

localparam longint R2_1_CYCLE_NS = 50_000;
localparam longint R2_1_GATED_NS = 15_000;
localparam int R2_1_GATED_CLASS = 3;
localparam real R2_1_LINE_SHARE = 0.95;

// Port 0 runs at 100 Mb/s with class 3 alone open for 15 us and every other
// class for the remaining 35 us of each 50 us cycle. Group 0 holds a class-3
// head of 1,522 bytes, which needs 123 us and is refused in every window.
// Group 2 on the same port sends class-3 frames of 64 to 100 bytes, which
// fit, and must be served inside every class-3 window in which the long
// frame is refused. Group 1 sends class-2 frames of 64 to 150 bytes and must
// be served in every class-2 window. Ports 1 to 3 run at 25 Gb/s with a
// backlog of class-2 frames and must keep their line rate. Port 0 then moves
// to 1 Gb/s so that the held frame leaves.
task automatic test_r2_1_gate_fit();
  int                subs         [$];
  int                others       [$];
  int                queues       [$];
  int                fitting      [$];
  int                fitting_gated[$];
  gate_list_t        list;
  longint            base_ns;
  longint            until_ns;
  logic       [31:0] pending;
  int                first;
  int                last;
  int                turns;
  int                missed;
  int                missed_gated;
  int                polls;
  turns = plusarg_int("turns", 8);
  start_block();
  cfg_equal_profile(0);
  cfg_port(0, RATE_100M, 2000);
  cfg_ports('{1, 2, 3}, RATE_25G, 2000);
  cfg_group(0, 256);
  cfg_group(1, 256);
  cfg_group(2, 256);
  cfg_sub(0, 0, 16000);
  cfg_sub(1, 1, 16000);
  cfg_sub(2, 2, 16000);
  spread_subs('{1, 2, 3}, 1, 2, 16000, others, 3);
  commit();

  keep_decisions = 1'b1;
  ref_model.max_len = UC3_TAGGED_FRAME;
  fast_responses();
  list.gates      = '{8'(1 << R2_1_GATED_CLASS), ~8'(1 << R2_1_GATED_CLASS)};
  list.interval   = '{R2_1_GATED_NS, R2_1_CYCLE_NS - R2_1_GATED_NS};
  list.cycle_time = R2_1_CYCLE_NS;
  base_ns         = longint'(tod_ns) + 100_000;
  gate_load(0, list, base_ns);
  gate_request(32'h1);
  polls = 0;
  do begin
    reg_read(UC3_REG_GATE_PENDING, pending);
    polls++;
  end while (pending[0] && polls < 100000);
  if (pending[0]) tb_fail("the list of port 0 never took over");

  u_qm.store(0 * CLASSES + R2_1_GATED_CLASS, UC3_TAGGED_FRAME);
  fitting.push_back(1 * CLASSES + 2);
  fitting_gated.push_back(2 * CLASSES + R2_1_GATED_CLASS);
  queues_of(others, 8'h04, queues);
  load_frames(others, 8'h04, 4, 64, 1518);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  first = decisions.size();
  until_ns = base_ns + longint'(turns + 1) * R2_1_CYCLE_NS;
  fork
    refill(queues, 4, 64'd1 << 40, 64, 1518);
    refill(fitting, 4, 64'd1 << 40, 64, 150);
    refill(fitting_gated, 2, 64'd1 << 40, 64, 100);
    while (longint'(tod_ns) < until_ns) @(posedge clk);
  join_any
  disable fork;
  last   = decisions.size() - 1;

  // group 1 in every class-2 window of the run
  missed = 0;
  for (int turn = 1; turn <= turns; turn++) begin
    longint open_cycle;
    longint close_cycle;
    int     served;
    open_cycle  = cycle - (longint'(tod_ns) - (base_ns + turn * R2_1_CYCLE_NS + R2_1_GATED_NS)) *
        1000 / CLOCK_PS;
    close_cycle = open_cycle + (R2_1_CYCLE_NS - R2_1_GATED_NS) * 1000 / CLOCK_PS;
    served = 0;
    for (int i = first; i <= last; i++)
    if (decisions[i].group == 1 && decisions[i].cycle >= open_cycle &&
          decisions[i].cycle < close_cycle)
      served++;
    if (served == 0) missed++;
  end
  measure("class2_windows_without_group1", real'(missed), "windows", $sformatf("0 of %0d", turns));
  if (missed != 0) tb_fail($sformatf("group 1 was not served in %0d class-2 windows", missed));

  // group 2 in every class-3 window, beside the refused head of group 0
  missed_gated = 0;
  for (int turn = 1; turn <= turns; turn++) begin
    longint open_cycle;
    longint close_cycle;
    int     served;
    open_cycle = cycle - (longint'(tod_ns) - (base_ns + turn * R2_1_CYCLE_NS)) * 1000 / CLOCK_PS;
    close_cycle = open_cycle + R2_1_GATED_NS * 1000 / CLOCK_PS;
    served = 0;
    for (int i = first; i <= last; i++)
    if (decisions[i].group == 2 && decisions[i].cycle >= open_cycle &&
          decisions[i].cycle < close_cycle)
      served++;
    if (served == 0) missed_gated++;
  end
  measure("class3_windows_without_group2", real'(missed_gated), "windows", $sformatf(
          "0 of %0d", turns));
  if (missed_gated != 0)
    tb_fail(
        $sformatf(
        "group 2 was not served in %0d class-3 windows with the long frame refused", missed_gated));
  for (int i = first; i <= last; i++)
    if (decisions[i].group == 0) tb_fail("the 1,522-byte class-3 frame was sent at 100 Mb/s");

  for (int p = 1; p <= 3; p++) begin
    real used;
    used = port_utilisation(p, first, last, RATE_25G);
    measure($sformatf("port%0d_utilisation", p), used, "of line rate", $sformatf(
            ">= %0.2f", R2_1_LINE_SHARE));
    if (used < R2_1_LINE_SHARE) tb_fail($sformatf("port %0d used %0.3f of line rate", p, used));
  end

  // the held frame leaves once it fits
  cfg_port(0, RATE_1G, 2000);
  commit();
  wait_drain(800000);
endtask

// -----------------------------------------------------------------------------
// Gate closing while a length response is in flight
// -----------------------------------------------------------------------------

localparam int GATE_FLIGHT_LATENCY_MIN = 1100;
localparam int GATE_FLIGHT_LATENCY_MAX = 1600;
localparam longint GATE_FLIGHT_HOLD_NS = 5_000;

// Port 0 (10 Gb/s) runs the use-case list. Subscriber 0 holds 60 frames of
// 64 to 1,522 bytes in the gated class, stored before the run so every head
// past the fourth waits for its length from a response. Responses take 1,100
// to 1,600 cycles, and the queue manager holds them over the last 5 us of
// each gated window and releases them at the close. The queue sends the
// heads it knows and then waits for a length, so the class closes while the
// head's length is in flight. The held responses stay within the time-out.
// No head may be served before its length is known, and no gated frame may
// cross the close.
task automatic test_gate_close_in_flight();
  int     subs          [$];
  int     checked;
  int     due;
  int     awaited;
  int     queue;
  longint base_ns;
  longint last_close_ns;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_10G, 2000);
  spread_subs('{0}, 1, 2, 16000, subs);
  commit();

  keep_decisions = 1'b1;
  ref_model.max_len = UC3_TAGGED_FRAME;
  ref_model.head_known_check_en = 1'b1;
  set_rsp_timeout(UC3_RSP_TIMEOUT);
  u_qm.latency_min = GATE_FLIGHT_LATENCY_MIN;
  u_qm.latency_max = GATE_FLIGHT_LATENCY_MAX;
  queue = subs[0] * CLASSES + UC3_GATED_CLASS;
  for (int n = 0; n < 60; n++) u_qm.store(queue, draw_length(64, UC3_TAGGED_FRAME));
  load_frames('{subs[1]}, 8'h04, 40, 64, 1518);
  while (u_qm.waiting() != 0) @(posedge clk);

  base_ns = longint'(tod_ns) + 100_000;
  uc3_command_ps.delete();
  uc3_command_rate.delete();
  uc3_watch_on = 1'b1;
  fork
    uc3_watch();
  join_none
  uc3_start_lists('{0}, base_ns);
  sched_enable(1'b1);

  // responses held into each close, and heads still awaited there
  awaited = 0;
  due = 0;
  last_close_ns = base_ns + UC3_CLOSE_OFFSET_NS;
  while (!(u_qm.idle() && ref_model.backlog() == 0) &&
         longint'(tod_ns) < base_ns + 40 * UC3_CYCLE_NS) begin
    @(negedge clk);
    if (longint'(tod_ns) >= last_close_ns - GATE_FLIGHT_HOLD_NS) u_qm.rsp_hold = 1'b1;
    if (longint'(tod_ns) >= last_close_ns) begin
      if (ref_model.frames[queue].size() != 0 && ref_model.frames[queue][0].known_cycle == NEVER)
        awaited++;
      due += ref_model.count_open_queue(queue);
      u_qm.rsp_hold = 1'b0;
      last_close_ns += UC3_CYCLE_NS;
    end
  end
  u_qm.rsp_hold = 1'b0;
  wait_drain(800000);
  repeat (4) @(posedge clk);
  uc3_watch_on = 1'b0;
  @(negedge clk);

  measure("gated_responses_outstanding_at_close", real'(due), "commands", "> 0");
  measure("closes_with_head_awaited", real'(awaited), "closes", "> 0");
  if (due == 0) tb_fail("no gated command had its response outstanding at a close");
  if (awaited == 0) tb_fail("no close found the gated head waiting for its length");
  uc3_check_fit(0, base_ns, checked);
  measure("gated_frames_checked", real'(checked), "frames", "60");
  if (checked != 60) tb_fail($sformatf("%0d gated frames sent of 60", checked));
endtask

// -----------------------------------------------------------------------------
// PFC and gates together
// -----------------------------------------------------------------------------

// Ports 0 and 1 (10 Gb/s) each hold a subscriber with a backlog of large
// frames and one with classes 0 and 2. Port 0 runs the use-case list, with
// the large frames in the gated class, and port 1 runs none, with them in
// class 6. PFC pauses toggle on those classes and on class 2. The model
// holds every decision to the pause rule, the gate state and the fit, with no
// rate change and no start-time bound, so the verdict rests on the rules
// alone.
task automatic test_gate_pfc_rules();
  int                                  subs    [$];
  int                                  gated   [$];
  int                                  others  [$];
  int                                  turns;
  int                                  checked;
  longint                              base_ns;
  logic   [PORTS_MAX-1:0][CLASSES-1:0] pauses;
  turns = plusarg_int("turns", 6);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_10G, 2000);
  spread_subs('{0, 1}, 1, 2, 16000, subs);
  commit();

  keep_decisions = 1'b1;
  ref_model.max_len = UC3_TAGGED_FRAME;
  fast_responses();
  gated.push_back(subs[0] * CLASSES + UC3_GATED_CLASS);
  gated.push_back(subs[2] * CLASSES + 6);
  for (int p = 0; p < 2; p++) begin
    others.push_back(subs[2*p+1] * CLASSES + 0);
    others.push_back(subs[2*p+1] * CLASSES + 2);
  end
  base_ns = longint'(tod_ns) + 100_000;
  uc3_command_ps.delete();
  uc3_command_rate.delete();
  uc3_watch_on = 1'b1;
  fork
    uc3_watch();
  join_none
  uc3_start_lists('{0}, base_ns);
  pauses = '0;
  pauses[0][2] = 1'b1;
  pauses[0][UC3_GATED_CLASS] = 1'b1;
  pauses[1][2] = 1'b1;
  pauses[1][6] = 1'b1;
  u_mac.configure('0, pauses, 50, 400, 200, 2000);
  sched_enable(1'b1);

  fork
    begin
      fork
        refill(others, 4, 64'd1 << 40, 64, 1518);
        refill(gated, 8, 64'd1 << 40, 64, UC3_TAGGED_FRAME);
        while (longint'(tod_ns) < base_ns + (turns + 1) * UC3_CYCLE_NS) @(posedge clk);
      join_any
      disable fork;
    end
  join
  u_mac.stop();
  wait_drain(800000);
  repeat (4) @(posedge clk);
  uc3_watch_on = 1'b0;
  @(negedge clk);

  uc3_check_fit(0, base_ns, checked);
  measure("gated_frames_checked", real'(checked), "frames", "> 0");
  if (checked == 0) tb_fail("no frame of the gated class was sent");
  if (!ref_model.cover_count.exists(
          "decision_near_pause"
      ) || !ref_model.cover_count.exists(
          "gate_fit_held"
      ))
    tb_fail("no decision was taken near a pause on a gated port");
endtask

// -----------------------------------------------------------------------------
// Port rate committed at a gate opening
// -----------------------------------------------------------------------------

// Port 0 runs the use-case list at 100 Mb/s with a backlog of 1,522-byte
// frames in the gated class, which only fit at 1 Gb/s, and short frames in
// class 2. A commit to 1 Gb/s is timed so that its bank swap falls at the
// opening of turn 2, and the gated frame must then leave in that window. A
// commit back to 100 Mb/s is timed the same way at the opening of turn 4,
// after which no gated frame may leave until the port returns to 1 Gb/s at
// turn 6. The build has 256 subscribers so that a commit takes well under a
// window.
task automatic test_gate_rate_commit_opening();
  int     subs         [$];
  int     fitting      [$];
  int     queue;
  int     checked;
  int     sent;
  longint base_ns;
  longint open_ns;
  longint close_ns;
  longint begin_ns;
  longint commit_ns;
  longint done_ns;
  longint down_done_ns;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_100M, 2000);
  spread_subs('{0}, 1, 2, 16000, subs);
  begin_ns = longint'(tod_ns);
  commit();
  commit_ns = longint'(tod_ns) - begin_ns;
  measure("commit_time", real'(commit_ns), "ns", "none");

  keep_decisions = 1'b1;
  ref_model.max_len = UC3_TAGGED_FRAME;
  fast_responses();
  queue = subs[0] * CLASSES + UC3_GATED_CLASS;
  fitting.push_back(subs[1] * CLASSES + 2);
  for (int n = 0; n < 4; n++) u_qm.store(queue, UC3_TAGGED_FRAME);
  base_ns = longint'(tod_ns) + 100_000;
  uc3_command_ps.delete();
  uc3_command_rate.delete();
  uc3_watch_on = 1'b1;
  fork
    uc3_watch();
  join_none
  uc3_start_lists('{0}, base_ns);
  sched_enable(1'b1);

  fork
    begin
      fork
        refill(fitting, 4, 64'd1 << 40, 64, 100);
        begin
          // up at the opening of turn 2, down at the opening of turn 4
          for (int turn = 2; turn <= 4; turn += 2) begin
            open_ns = base_ns + turn * UC3_CYCLE_NS + UC3_OPEN_OFFSET_NS;
            cfg_port(0, (turn == 2) ? RATE_1G : RATE_100M, 2000);
            while (longint'(tod_ns) < open_ns - commit_ns / 2) @(posedge clk);
            begin_ns = longint'(tod_ns);
            commit();
            done_ns = longint'(tod_ns);
            measure($sformatf("turn%0d_commit_start_before_opening", turn),
                    real'(open_ns - begin_ns), "ns", "> 0");
            measure($sformatf("turn%0d_commit_done_after_opening", turn), real'(done_ns - open_ns),
                    "ns", "> 0");
            if (begin_ns > open_ns || done_ns < open_ns)
              tb_fail($sformatf(
                      "the commit of turn %0d ran from %0d to %0d ns, not across the opening at %0d ns",
                      turn,
                      begin_ns,
                      done_ns,
                      open_ns
                      ));
            if (turn == 4) down_done_ns = done_ns;
          end
          while (longint'(tod_ns) < base_ns + 6 * UC3_CYCLE_NS) @(posedge clk);
          cfg_port(0, RATE_1G, 2000);
          commit();
          while (longint'(tod_ns) < base_ns + 8 * UC3_CYCLE_NS) @(posedge clk);
        end
      join_any
      disable fork;
    end
  join
  wait_drain(800000);
  repeat (4) @(posedge clk);
  uc3_watch_on = 1'b0;
  @(negedge clk);

  // one gated frame in the window of turn 2, none from the down commit to turn 6
  open_ns = base_ns + 2 * UC3_CYCLE_NS + UC3_OPEN_OFFSET_NS;
  close_ns = base_ns + 2 * UC3_CYCLE_NS + UC3_CLOSE_OFFSET_NS;
  sent = 0;
  for (int d = 0; d < decisions.size() && d < uc3_command_ps.size(); d++) begin
    longint command_ns;
    if (decisions[d].queue != queue) continue;
    command_ns = uc3_command_ps[d] / 1000;
    if (command_ns >= open_ns - 3 && command_ns <= close_ns) sent++;
    if (command_ns > down_done_ns && command_ns < base_ns + 6 * UC3_CYCLE_NS)
      tb_fail($sformatf("a gated frame left at %0d ns while port 0 ran at 100 Mb/s", command_ns));
  end
  measure("gated_frames_after_rate_up", real'(sent), "frames", "1");
  if (sent != 1) tb_fail($sformatf("%0d gated frames in the window of the commit to 1 Gb/s", sent));
  uc3_check_fit(0, base_ns, checked);
  measure("gated_frames_checked", real'(checked), "frames", "4");
  if (checked != 4) tb_fail($sformatf("%0d gated frames sent of 4", checked));
endtask

// -----------------------------------------------------------------------------
// Openings on many ports
// -----------------------------------------------------------------------------

localparam longint MANY_CYCLE_NS = 8_000;
localparam longint MANY_OPEN_OFFSET_NS = 5_000;
localparam int MANY_LEAD_NS = 2000;
localparam longint MANY_BASE_FIXED_NS = 8_000;
localparam longint MANY_BASE_PER_PORT_NS = 2_000;

// Classes 0 to 6 open for 3 us, a 2 us guard band with every gate closed and
// the gated class alone for the last 3 us of the 8 us cycle
function automatic void many_list(output gate_list_t list);
  list.gates      = '{8'h7F, 8'h00, 8'(1 << UC3_GATED_CLASS)};
  list.interval   = '{3_000, 2_000, 3_000};
  list.cycle_time = MANY_CYCLE_NS;
endfunction

// Base time far enough ahead for the lists of the given number of ports
function automatic longint many_base_ns(input int ports);
  return longint'(tod_ns) + MANY_BASE_FIXED_NS + longint'(ports) * MANY_BASE_PER_PORT_NS;
endfunction

// Loads one list on every listed port and waits for the takeover. Long
// tables go in without random AXI delays.
task automatic gate_start_ports(input int ports[$], input gate_list_t list, input longint base_ns);
  logic        [31:0] mask;
  logic        [31:0] pending;
  int unsigned        skew;
  int unsigned        hold;
  int                 polls;
  skew = u_axi.skew_max;
  hold = u_axi.hold_percent;
  u_axi.skew_max = 0;
  u_axi.hold_percent = 0;
  mask = '0;
  foreach (ports[i]) begin
    gate_load(ports[i], list, base_ns);
    mask[ports[i]] = 1'b1;
  end
  u_axi.skew_max = skew;
  u_axi.hold_percent = hold;
  if (longint'(tod_ns) >= base_ns)
    tb_fail($sformatf("lists written by %0d ns, after their base time %0d ns", tod_ns, base_ns));
  gate_request(mask);
  polls = 0;
  do begin
    reg_read(UC3_REG_GATE_PENDING, pending);
    polls++;
  end while ((pending & mask) != 0 && polls < 100000);
  if ((pending & mask) != 0)
    tb_fail($sformatf("GATE_PENDING 0x%04h after the base time", pending[15:0]));
endtask

// First command of a class on a port at or after an opening, in ns after it,
// or -1 when none came within the window
function automatic longint first_start_ns(input int port, input int cls, input longint open_ns,
                                          input longint window_ns);
  for (int d = 0; d < decisions.size() && d < uc3_command_ps.size(); d++) begin
    if (decisions[d].port != port || decisions[d].queue % CLASSES != cls) continue;
    if (uc3_command_ps[d] / 1000 < open_ns - GATE_EDGE_SLACK_NS) continue;
    if (uc3_command_ps[d] / 1000 > open_ns + window_ns) return -1;
    return uc3_command_ps[d] / 1000 - open_ns;
  end
  return -1;
endfunction

// Sixteen 10 Gb/s ports run one list from one base time, so their gated
// windows open at the same instant. Each port has a subscriber with a
// backlog of 1,522-byte frames in the gated class and one with frames of 64
// to 1,518 bytes in class 2. At every opening the first six ports to start
// must do so within 8 cycles and every further port one cycle later than the
// port before it, so the sixteenth starts within 18 cycles.
task automatic test_uc3_sixteen_ports();
  int         ports   [        $];
  int         subs    [        $];
  int         queues  [        $];
  int         gated   [        $];
  int         turns;
  int         checked;
  gate_list_t list;
  longint     base_ns;
  longint     worst   [PORTS_MAX];
  turns = plusarg_int("turns", 3);
  for (int p = 0; p < PORTS_MAX; p++) ports.push_back(p);
  start_block();
  cfg_equal_profile(0);
  cfg_ports(ports, RATE_10G, MANY_LEAD_NS);
  spread_subs(ports, 1, 2, 16000, subs);
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = UC3_TAGGED_FRAME;
  fast_responses();
  foreach (ports[i]) begin
    gated.push_back(subs[2*i] * CLASSES + UC3_GATED_CLASS);
    queues.push_back(subs[2*i+1] * CLASSES + 2);
  end
  ref_model.gate_start_check_en = 1'b1;
  reg_write(UC3_REG_GATE_LEAD, 32'(MANY_LEAD_NS));
  base_ns = many_base_ns(ports.size());
  uc3_command_ps.delete();
  uc3_command_rate.delete();
  uc3_watch_on = 1'b1;
  fork
    uc3_watch();
  join_none
  many_list(list);
  gate_start_ports(ports, list, base_ns);
  sched_enable(1'b1);

  // the inner fork keeps the command watch out of the disable
  fork
    begin
      fork
        refill(queues, 4, 64'd1 << 40, 64, 1518);
        refill(gated, 3, 64'd1 << 40, UC3_TAGGED_FRAME, UC3_TAGGED_FRAME);
        while (longint'(tod_ns) < base_ns + (turns + 1) * MANY_CYCLE_NS) @(posedge clk);
      join_any
      disable fork;
    end
  join
  wait_drain(400000);
  repeat (4) @(posedge clk);
  uc3_watch_on = 1'b0;
  @(negedge clk);

  // k-th port to start after each opening, against its own bound
  foreach (worst[k]) worst[k] = -1;
  for (int turn = 1; turn <= turns; turn++) begin
    longint open_ns;
    longint delays  [$];
    open_ns = base_ns + turn * MANY_CYCLE_NS + MANY_OPEN_OFFSET_NS;
    foreach (ports[i]) begin
      longint delay_ns;
      delay_ns = first_start_ns(ports[i], UC3_GATED_CLASS, open_ns, MANY_CYCLE_NS / 4);
      if (delay_ns < 0)
        tb_fail($sformatf(
                "port %0d sent no gated frame in the window opening at %0d ns", ports[i], open_ns));
      else delays.push_back(delay_ns);
    end
    delays.sort();
    foreach (delays[k]) begin
      if (delays[k] > worst[k]) worst[k] = delays[k];
      if (delays[k] * 1000 > ref_model.gate_start_bound(k + 1) * CLOCK_PS)
        tb_fail($sformatf(
                "start %0d of the opening at %0d ns came %0d ns after it, bound %0d cycles",
                k + 1,
                open_ns,
                delays[k],
                ref_model.gate_start_bound(
                    k + 1
                )
                ));
    end
  end
  foreach (ports[k])
    measure($sformatf("start%0d_worst_after_opening", k + 1), real'(worst[k]), "ns", $sformatf(
            "<= %0.1f (%0d cycles)",
            real'(ref_model.gate_start_bound(
                k + 1
            ) * CLOCK_PS) / 1000.0,
            ref_model.gate_start_bound(
                k + 1
            )
            ));

  // the model holds every command to its window and fit
  checked = 0;
  foreach (decisions[d]) if (decisions[d].queue % CLASSES == UC3_GATED_CLASS) checked++;
  measure("gated_frames_checked", real'(checked), "frames", "> 0");
  if (checked == 0) tb_fail("no frame of the gated class was sent");
endtask

// -----------------------------------------------------------------------------
// Armed class paused at the opening (DR-24)
// -----------------------------------------------------------------------------

localparam longint DR24_CYCLE_NS = 10_000;
localparam longint DR24_CLOSED_NS = 5_000;
localparam longint DR24_PAUSE_AHEAD_NS = 300;
localparam longint DR24_PAUSE_HELD_NS = 1_500;
localparam int DR24_OTHER_CLASS = 2;

// Port 0 (10 Gb/s) runs a list in which classes 2 and 7 open together after
// 5 us with every gate closed. In each turn a 1,522-byte class-7 frame is
// stored first while the gates are closed, so it is the committed head of
// its subscriber and group and the port is armed with it in the lead. Short
// class-2 frames follow, on the same subscriber in the odd turns and on a
// second subscriber of the group in the even ones. PFC pauses class 7 after
// the arming and releases it 1.5 us after the opening. The armed command
// must be withdrawn and the group served in class 2, whose gate has just
// opened, within 8 cycles of the opening.
task automatic test_gate_dr24_armed_paused();
  int         subs     [$];
  int         turns;
  int         late;
  gate_list_t list;
  longint     base_ns;
  longint     worst_ns;
  turns = plusarg_int("turns", 4);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_10G, MANY_LEAD_NS);
  spread_subs('{0}, 1, 2, 16000, subs);
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = UC3_TAGGED_FRAME;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.gate_start_check_en = 1'b1;
  fast_responses();
  reg_write(UC3_REG_GATE_LEAD, 32'(MANY_LEAD_NS));
  list.gates      = '{8'h00, 8'((1 << UC3_GATED_CLASS) | (1 << DR24_OTHER_CLASS))};
  list.interval   = '{DR24_CLOSED_NS, DR24_CYCLE_NS - DR24_CLOSED_NS};
  list.cycle_time = DR24_CYCLE_NS;
  base_ns         = many_base_ns(1);
  uc3_command_ps.delete();
  uc3_command_rate.delete();
  uc3_watch_on = 1'b1;
  fork
    uc3_watch();
  join_none
  gate_start_ports('{0}, list, base_ns);
  sched_enable(1'b1);

  worst_ns = -1;
  late = 0;
  for (int turn = 1; turn <= turns; turn++) begin
    longint closed_ns;
    longint open_ns;
    longint delay_ns;
    int     other;
    closed_ns = base_ns + turn * DR24_CYCLE_NS;
    open_ns   = closed_ns + DR24_CLOSED_NS;
    other     = (turn % 2 == 1) ? subs[0] : subs[1];

    // class 7 first, then class 2, both while every gate is closed
    while (longint'(tod_ns) < closed_ns + 200) @(posedge clk);
    if (ref_model.backlog() != 0)
      tb_fail($sformatf("%0d frames left from the turn before", ref_model.backlog()));
    u_qm.store(subs[0] * CLASSES + UC3_GATED_CLASS, UC3_TAGGED_FRAME);
    repeat (200) @(posedge clk);
    for (int n = 0; n < 4; n++)
    u_qm.store(other * CLASSES + DR24_OTHER_CLASS, draw_length(64, 256));

    // pause after the arming, release after the opening
    while (longint'(tod_ns) < open_ns - DR24_PAUSE_AHEAD_NS) @(posedge clk);
    @(negedge clk);
    u_mac.pause_force[0][UC3_GATED_CLASS] = 1'b1;
    while (longint'(tod_ns) < open_ns + DR24_PAUSE_HELD_NS) @(posedge clk);
    @(negedge clk);
    u_mac.pause_force[0][UC3_GATED_CLASS] = 1'b0;
    repeat (2) @(negedge clk);

    delay_ns = first_start_ns(0, DR24_OTHER_CLASS, open_ns, DR24_PAUSE_HELD_NS);
    if (delay_ns < 0) begin
      tb_fail($sformatf(
              "turn %0d: class %0d was not served before the pause ended", turn, DR24_OTHER_CLASS));
      late++;
      continue;
    end
    if (delay_ns > worst_ns) worst_ns = delay_ns;
    if (delay_ns * 1000 > UC3_START_CYCLES * CLOCK_PS) begin
      tb_fail($sformatf(
              "turn %0d: class %0d started %0d ns after the opening at %0d ns",
              turn,
              DR24_OTHER_CLASS,
              delay_ns,
              open_ns
              ));
      late++;
    end
  end
  wait_drain(200000);
  repeat (4) @(posedge clk);
  uc3_watch_on = 1'b0;
  measure("other_class_worst_start_after_opening", real'(worst_ns), "ns", $sformatf(
          "<= %0.1f (%0d cycles)", real'(UC3_START_CYCLES * CLOCK_PS) / 1000.0, UC3_START_CYCLES));
  measure("late_turns", real'(late), "turns", $sformatf("0 of %0d", turns));
endtask

// -----------------------------------------------------------------------------
// Gated class at line rate
// -----------------------------------------------------------------------------

localparam longint LINE_GATED_CLOSED_NS = 10_000;
localparam longint LINE_GATED_OPEN_NS = 30_000;
localparam int LINE_GATED_WARM = 20;

// Port 0 runs at 25 Gb/s with class 7 open for 30 us of every 40 us. One
// DWRR group of eight subscribers holds 64-byte frames in class 7, stored
// while the class is closed, and the port must decide them at line rate,
// one every 11.42 cycles, inside the window. The spacing is taken over the
// decisions of the window after the first 20.
task automatic test_gate_line_rate();
  int         subs        [$];
  int         count;
  int         last;
  int         per_queue;
  gate_list_t list;
  longint     base_ns;
  longint     open_ns;
  longint     close_cycle;
  real        spacing;
  real        limit;
  count = plusarg_int("decisions", 500);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, MANY_LEAD_NS);
  cfg_group(0, 256);
  cfg_sub_range(0, 8, 0, 256);
  for (int s = 0; s < 8; s++) subs.push_back(s);
  commit();
  keep_decisions = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.gate_start_check_en = 1'b1;
  ref_model.max_len = 64;
  reg_write(UC3_REG_GATE_LEAD, 32'(MANY_LEAD_NS));
  list.gates      = '{8'h00, 8'(1 << UC3_GATED_CLASS)};
  list.interval   = '{LINE_GATED_CLOSED_NS, LINE_GATED_OPEN_NS};
  list.cycle_time = LINE_GATED_CLOSED_NS + LINE_GATED_OPEN_NS;
  base_ns         = many_base_ns(1);
  open_ns         = base_ns + LINE_GATED_CLOSED_NS;
  gate_start_ports('{0}, list, base_ns);

  // stored while the class is closed
  per_queue = (count + 3 * LINE_GATED_WARM) / subs.size() + 1;
  load_frames(subs, 8'(1 << UC3_GATED_CLASS), per_queue, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  if (longint'(tod_ns) >= open_ns) tb_fail("the frames were stored after the opening");
  sched_enable(1'b1);
  while (longint'(tod_ns) < open_ns) @(posedge clk);
  if (decisions.size() != 0) tb_fail("a frame of the closed class was sent");
  while (longint'(tod_ns) < open_ns + LINE_GATED_OPEN_NS) @(posedge clk);
  close_cycle = cycle;

  // spacing inside the window
  last = -1;
  foreach (decisions[i]) if (decisions[i].cycle < close_cycle) last = i;
  limit   = line_rate_cycles(64);
  spacing = 0.0;
  if (last - LINE_GATED_WARM > 0)
    spacing = real'(decisions[last].cycle - decisions[LINE_GATED_WARM].cycle) /
        real'(last - LINE_GATED_WARM);
  measure("gated_port0_cycles_per_decision", spacing, "cycles", $sformatf(
          "<= %0.2f over at least %0d decisions", limit, count));
  measure("decisions_in_window", real'(last + 1), "decisions", $sformatf(">= %0d", count));
  if (last - LINE_GATED_WARM < count)
    tb_fail($sformatf("%0d decisions in the 30 us window, %0d needed", last + 1, count));
  // the pacer rounds the lead window to whole nanoseconds
  if (spacing == 0.0 || spacing > limit * 1.001)
    tb_fail($sformatf(
            "gated decisions %0.3f cycles apart, line rate is one every %0.3f", spacing, limit));
  wait_drain(200000);
endtask

// -----------------------------------------------------------------------------
// Queue-manager traffic across a six-port opening
// -----------------------------------------------------------------------------

localparam longint BURST_HOLD_NS = 150;
localparam longint BURST_RELEASE_NS = 4;
localparam longint BURST_ENQ_AHEAD_NS = 60;
localparam longint BURST_SPAN_NS = 30;
localparam int BURST_ENQUEUES = 64;
localparam int BURST_LOSE_PERCENT = 10;
localparam int BURST_MIN_EVENTS = 8;
localparam int SCRUB_CYCLES_PER_ROW = 16;

// Six 10 Gb/s ports open their gated windows at one instant as in
// top_uc3_sixteen_ports, while ten ungated 25 Gb/s ports send 64-byte
// frames. Before each opening the queue manager holds its responses for
// 150 ns and releases them 4 ns before the opening, so a burst of responses,
// one a cycle, falls on the cycles of the armed commands. A batch of 64
// enqueues is stored just before the opening, and a tenth of the commands
// taken during the hold lose their response. Every enqueue and response
// must be taken in time, every lost response must time out and be logged,
// and the queue-table scrub must keep its rate of one row per 16 cycles.
task automatic test_gate_opening_burst();
  int                gated_ports   [$];
  int                plain_ports   [$];
  int                subs          [$];
  int                plain_subs    [$];
  int                queues        [$];
  int                gated         [$];
  int                plain         [$];
  int                turns;
  int                responses_seen[$];
  int                enqueues_seen [$];
  gate_list_t        list;
  longint            base_ns;
  logic       [31:0] scrub_before;
  logic       [31:0] scrub_after;
  longint            scrub_from;
  longint            scrub_to;
  longint            rows;
  longint            rows_owed;
  turns = plusarg_int("turns", 3);
  for (int p = 0; p < 6; p++) gated_ports.push_back(p);
  for (int p = 6; p < PORTS_MAX; p++) plain_ports.push_back(p);
  start_block();
  cfg_equal_profile(0);
  cfg_ports(gated_ports, RATE_10G, MANY_LEAD_NS);
  cfg_ports(plain_ports, RATE_25G, MANY_LEAD_NS);
  spread_subs(gated_ports, 1, 2, 16000, subs);
  spread_subs(plain_ports, 1, 2, 16000, plain_subs, subs.size());
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = UC3_TAGGED_FRAME;
  u_qm.latency_min = 8;
  u_qm.latency_max = 24;
  foreach (gated_ports[i]) begin
    gated.push_back(subs[2*i] * CLASSES + UC3_GATED_CLASS);
    queues.push_back(subs[2*i+1] * CLASSES + 2);
  end
  queues_of(plain_subs, 8'h04, plain);
  reg_write(UC3_REG_GATE_LEAD, 32'(MANY_LEAD_NS));
  base_ns = many_base_ns(gated_ports.size());
  many_list(list);
  gate_start_ports(gated_ports, list, base_ns);
  sched_enable(1'b1);

  fork
    begin
      fork
        refill(queues, 4, 64'd1 << 40, 64, 1518);
        refill(gated, 3, 64'd1 << 40, UC3_TAGGED_FRAME, UC3_TAGGED_FRAME);
        refill(plain, 4, 64'd1 << 40, 64, 64);
        begin
          while (longint'(tod_ns) < base_ns + MANY_CYCLE_NS) @(posedge clk);
          reg_read(integ_reg(vhq_integ_pkg::IREG_QTAB_SCRUB), scrub_before);
          scrub_from = cycle;
          for (int turn = 1; turn <= turns; turn++) begin
            longint open_ns;
            int     responses;
            int     enqueues;
            open_ns = base_ns + turn * MANY_CYCLE_NS + MANY_OPEN_OFFSET_NS;

            // responses held, then released onto the opening
            while (longint'(tod_ns) < open_ns - BURST_HOLD_NS) @(posedge clk);
            @(negedge clk);
            u_qm.rsp_hold = 1'b1;
            u_qm.lose_percent = BURST_LOSE_PERCENT;
            while (longint'(tod_ns) < open_ns - BURST_ENQ_AHEAD_NS) @(negedge clk);
            for (int n = 0; n < BURST_ENQUEUES; n++) u_qm.store(plain[n%plain.size()], 64);
            while (longint'(tod_ns) < open_ns - BURST_RELEASE_NS) @(negedge clk);
            u_qm.rsp_hold = 1'b0;
            u_qm.lose_percent = 0;

            // events seen in the cycles of the armed commands
            responses = 0;
            enqueues = 0;
            while (longint'(tod_ns) < open_ns + BURST_SPAN_NS) begin
              @(negedge clk);
              if (rsp_valid) responses++;
              if (enq_valid) enqueues++;
            end
            responses_seen.push_back(responses);
            enqueues_seen.push_back(enqueues);
          end
          reg_read(integ_reg(vhq_integ_pkg::IREG_QTAB_SCRUB), scrub_after);
          scrub_to = cycle;
          while (longint'(tod_ns) < base_ns + (turns + 1) * MANY_CYCLE_NS) @(posedge clk);
        end
      join_any
      disable fork;
    end
  join
  u_qm.rsp_hold = 1'b0;
  u_qm.lose_percent = 0;
  wait_drain(400000);

  // the stimulus must land on the openings
  foreach (responses_seen[t]) begin
    measure($sformatf("turn%0d_responses_at_opening", t + 1), real'(responses_seen[t]), "responses",
            $sformatf(">= %0d", BURST_MIN_EVENTS));
    measure($sformatf("turn%0d_enqueues_at_opening", t + 1), real'(enqueues_seen[t]), "cycles",
            $sformatf(">= %0d", BURST_MIN_EVENTS));
    if (responses_seen[t] < BURST_MIN_EVENTS || enqueues_seen[t] < BURST_MIN_EVENTS)
      tb_fail($sformatf(
              "turn %0d: %0d responses and %0d enqueue cycles at the opening",
              t + 1,
              responses_seen[t],
              enqueues_seen[t]
              ));
  end
  measure("responses_lost", real'(u_qm.count_lost), "responses", "> 0, each timed out");
  if (u_qm.count_lost == 0) tb_fail("no response was lost at an opening");

  // scrub rate across the openings, less one row for the reads
  rows = longint'(scrub_after[15:0] - scrub_before[15:0]) * NUM_SUBS +
      longint'(scrub_after[26:16]) - longint'(scrub_before[26:16]);
  rows_owed = (scrub_to - scrub_from) / SCRUB_CYCLES_PER_ROW - 1;
  measure("scrub_rows", real'(rows), "rows", $sformatf(
          ">= %0d in %0d cycles", rows_owed, scrub_to - scrub_from));
  if (rows < rows_owed)
    tb_fail($sformatf(
            "the queue-table scrub advanced %0d rows in %0d cycles", rows, scrub_to - scrub_from));
endtask

// -----------------------------------------------------------------------------
// Responses on the armed commands of a six-port opening
// -----------------------------------------------------------------------------

localparam longint RBURST_HOLD_AHEAD_NS = 500;
localparam longint RBURST_RELEASE_NS = 4;
localparam longint RBURST_ENQ_AHEAD_NS = 20;
localparam longint RBURST_WATCH_NS = 80;
localparam longint RBURST_OPEN_SLACK_NS = 10;
localparam int RBURST_ENQUEUES = 48;
localparam int RBURST_LOSE_PERCENT = 20;
localparam int RBURST_TIMEOUT = 2048;
localparam int RBURST_MIN_IN_SPAN = 4;
localparam int RBURST_LOG_SLACK = 16;

typedef struct {
  longint time_ns;
  int     queue;
  bit     used;
} rburst_record_t;

typedef struct {
  longint time_ns;
  bit     response;
  bit     enqueue_offered;
  bit     enqueue_taken;
  int     armed_port;
} rburst_cycle_t;

// Error log records popped with their time, counted as errlog_collect does
task automatic rburst_collect(ref rburst_record_t records[$]);
  logic [31:0] status;
  logic [31:0] record;
  logic [31:0] time_lo;
  logic [31:0] time_hi;
  reg_read(REG_ERRLOG_STATUS, status);
  errlog_overflows += int'(status[31:16]);
  if (status[31:16] != 0) reg_write(REG_ERRLOG_POP, 32'(1) << ERRLOG_POP_CLEAR);
  for (int n = 0; n < int'(status[15:0]); n++) begin
    reg_read(REG_ERRLOG_REC, record);
    reg_read(REG_ERRLOG_TIME_LO, time_lo);
    reg_read(REG_ERRLOG_TIME_HI, time_hi);
    if (!record[31]) begin
      tb_fail($sformatf("ERRLOG_REC 0x%08h not valid with %0d entries", record, status[15:0]));
      break;
    end
    errlog_count[record[4:0]]++;
    if (record[4:0] == ERR_RSP_TIMEOUT && record[11:8] == SRC_QTAB)
      records.push_back('{time_ns: longint'({time_hi, time_lo}), queue: int'(record[29:16]),
                        used: 1'b0});
    reg_write(REG_ERRLOG_POP, 32'(1) << ERRLOG_POP_POP);
  end
endtask

// Events of every cycle around one opening
task automatic rburst_watch(input longint open_ns, input int ports, ref rburst_cycle_t trace[$]);
  trace.delete();
  while (longint'(tod_ns) < open_ns - RBURST_OPEN_SLACK_NS) @(negedge clk);
  while (longint'(tod_ns) < open_ns + RBURST_WATCH_NS) begin
    rburst_cycle_t c;
    @(negedge clk);
    c.time_ns         = longint'(tod_ns);
    c.response        = rsp_valid;
    c.enqueue_offered = enq_valid;
    c.enqueue_taken   = enq_valid && enq_ready;
    c.armed_port      = -1;
    if (deq_valid && deq_ready && int'(deq_port) < ports &&
        int'(deq_queue) % CLASSES == UC3_GATED_CLASS)
      c.armed_port = int'(deq_port);
    trace.push_back(c);
  end
endtask

// Six 10 Gb/s ports run the list of top_uc3_sixteen_ports from one base
// time, so their gated windows open at one instant and six armed commands
// take the event lane's cycles. Each port has a subscriber with a backlog of
// 1,522-byte frames in the gated class and one with frames of 64 to 256
// bytes in classes 0 to 6. From 500 ns before classes 0 to 6 close until 4 ns
// before the gated opening the queue manager holds its responses, and a
// fifth of the commands taken then lose theirs. The held responses leave one
// a cycle onto the armed commands, and 48 enqueues are offered from 20 ns
// before the opening. At each opening every port must send its armed
// command, with responses and enqueues offered in the cycles between the
// first and the last of them. The response time-out is 2,048 cycles, so the
// held responses come well within it. Every lost response must be logged as
// a time-out within its time-out plus 8 cycles and the log's path of its
// transfer, no held response may time out, the queue-table scrub must keep
// one row per 16 cycles, and the model checks that no frame is lost or sent
// twice and no head is sent before its length is known.
task automatic test_gate_response_burst();
  int                    gated_ports  [$];
  int                    subs         [$];
  int                    gated        [$];
  int                    burst_subs   [$];
  int                    plain        [$];
  int                    turns;
  gate_list_t            list;
  longint                base_ns;
  rburst_record_t        records      [$];
  rburst_cycle_t         trace        [$];
  logic           [31:0] scrub_before;
  logic           [31:0] scrub_after;
  longint                scrub_from;
  longint                scrub_to;
  longint                rows;
  longint                rows_owed;
  longint                held_lost;
  longint                slowest;
  longint                fastest;
  int                    short_turns;
  turns = plusarg_int("turns", 3);
  for (int p = 0; p < 6; p++) gated_ports.push_back(p);
  start_block();
  cfg_equal_profile(0);
  cfg_ports(gated_ports, RATE_10G, MANY_LEAD_NS);
  spread_subs(gated_ports, 1, 2, 16000, subs);
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = UC3_TAGGED_FRAME;
  ref_model.head_known_check_en = 1'b1;
  set_rsp_timeout(RBURST_TIMEOUT);
  u_qm.latency_min = 8;
  u_qm.latency_max = 24;
  foreach (gated_ports[i]) begin
    gated.push_back(subs[2*i] * CLASSES + UC3_GATED_CLASS);
    burst_subs.push_back(subs[2*i+1]);
  end
  queues_of(burst_subs, 8'h7F, plain);
  reg_write(UC3_REG_GATE_LEAD, 32'(MANY_LEAD_NS));
  base_ns = many_base_ns(gated_ports.size());
  many_list(list);
  gate_start_ports(gated_ports, list, base_ns);
  sched_enable(1'b1);

  short_turns = 0;
  fork
    begin
      fork
        refill(plain, 6, 64'd1 << 40, 64, 256);
        refill(gated, 3, 64'd1 << 40, UC3_TAGGED_FRAME, UC3_TAGGED_FRAME);
        begin
          while (longint'(tod_ns) < base_ns + MANY_CYCLE_NS) @(posedge clk);
          reg_read(integ_reg(vhq_integ_pkg::IREG_QTAB_SCRUB), scrub_before);
          scrub_from = cycle;
          for (int turn = 1; turn <= turns; turn++) begin
            longint open_ns;
            longint first_ns;
            longint last_ns;
            bit     armed       [6];
            int     armed_ports;
            int     responses;
            int     offered;
            int     taken;
            open_ns = base_ns + turn * MANY_CYCLE_NS + MANY_OPEN_OFFSET_NS;

            // responses held from the end of classes 0 to 6 to the opening
            while (longint'(tod_ns) < open_ns - 2_000 - RBURST_HOLD_AHEAD_NS) @(negedge clk);
            u_qm.rsp_hold = 1'b1;
            u_qm.lose_percent = RBURST_LOSE_PERCENT;
            while (longint'(tod_ns) < open_ns - RBURST_ENQ_AHEAD_NS) @(negedge clk);
            u_qm.lose_percent = 0;
            for (int n = 0; n < RBURST_ENQUEUES; n++) u_qm.store(plain[n%plain.size()], 64);
            fork
              rburst_watch(open_ns, gated_ports.size(), trace);
              begin
                while (longint'(tod_ns) < open_ns - RBURST_RELEASE_NS) @(negedge clk);
                u_qm.rsp_hold = 1'b0;
              end
            join

            // span of the armed commands, and events inside it
            foreach (armed[p]) armed[p] = 1'b0;
            armed_ports = 0;
            first_ns = -1;
            last_ns = -1;
            foreach (trace[i]) begin
              if (trace[i].armed_port < 0 || armed[trace[i].armed_port]) continue;
              armed[trace[i].armed_port] = 1'b1;
              armed_ports++;
              if (first_ns < 0) first_ns = trace[i].time_ns;
              last_ns = trace[i].time_ns;
            end
            responses = 0;
            offered = 0;
            taken = 0;
            foreach (trace[i]) begin
              if (trace[i].time_ns < first_ns || trace[i].time_ns > last_ns) continue;
              if (trace[i].response) responses++;
              if (trace[i].enqueue_offered) offered++;
              if (trace[i].enqueue_taken) taken++;
            end
            $display(
                "RBURST %0s turn %0d: %0d ports armed from %0d to %0d ns after the opening, %0d responses, %0d enqueues offered and %0d taken in that span",
                test_name, turn, armed_ports, first_ns - open_ns, last_ns - open_ns, responses,
                offered, taken);
            measure($sformatf("turn%0d_ports_armed", turn), real'(armed_ports), "ports", "6");
            measure($sformatf("turn%0d_responses_on_armed", turn), real'(responses), "cycles",
                    $sformatf(">= %0d", RBURST_MIN_IN_SPAN));
            measure($sformatf("turn%0d_enqueues_on_armed", turn), real'(offered), "cycles",
                    $sformatf(">= %0d", RBURST_MIN_IN_SPAN));
            if (armed_ports != gated_ports.size())
              tb_fail($sformatf(
                      "turn %0d: %0d ports sent an armed command at the opening", turn, armed_ports
                      ));
            if (responses < RBURST_MIN_IN_SPAN || offered < RBURST_MIN_IN_SPAN) short_turns++;
            rburst_collect(records);
          end
          reg_read(integ_reg(vhq_integ_pkg::IREG_QTAB_SCRUB), scrub_after);
          scrub_to = cycle;
          repeat (RBURST_TIMEOUT + 64) @(posedge clk);
        end
      join_any
      disable fork;
    end
  join
  u_qm.rsp_hold = 1'b0;
  u_qm.lose_percent = 0;
  wait_drain(400000);
  if (short_turns != 0)
    tb_fail($sformatf(
            "%0d openings without %0d responses and enqueues on the armed commands",
            short_turns,
            RBURST_MIN_IN_SPAN
            ));

  // every lost response timed out and was logged in time, and no other
  ref_model.retire_timeouts(cycle, 0);
  rburst_collect(records);
  held_lost = u_qm.count_lost;
  measure("responses_lost", real'(held_lost), "responses", "> 0");
  measure("commands_timed_out", real'(ref_model.timed_out.size()), "commands", $sformatf(
          "%0d", held_lost));
  if (held_lost == 0) tb_fail("no response was lost at an opening");
  if (ref_model.timed_out.size() != held_lost)
    tb_fail($sformatf(
            "%0d commands timed out, %0d responses lost", ref_model.timed_out.size(), held_lost));
  slowest = -1;
  fastest = -1;
  foreach (ref_model.timed_out[k]) begin
    longint xfer_ns;
    longint low_ns;
    longint high_ns;
    int     found;
    xfer_ns = ref_model.cycle_ns(ref_model.timed_out[k].xfer_cycle);
    low_ns = xfer_ns + (longint'(RBURST_TIMEOUT - 1) * CLOCK_PS) / 1000;
    high_ns = xfer_ns + (longint'(RBURST_TIMEOUT + TIMEOUT_SLACK + RBURST_LOG_SLACK) * CLOCK_PS
        + 999) / 1000;
    found = -1;
    foreach (records[r]) begin
      if (records[r].used || records[r].queue != ref_model.timed_out[k].queue) continue;
      if (records[r].time_ns < low_ns || records[r].time_ns > high_ns) continue;
      found = r;
      break;
    end
    if (found < 0) begin
      tb_fail($sformatf(
              "no RSP_TIMEOUT record of queue %0d between %0d and %0d ns (transfer at %0d ns)",
              ref_model.timed_out[k].queue,
              low_ns,
              high_ns,
              xfer_ns
              ));
      continue;
    end
    records[found].used = 1'b1;
    if (slowest < 0 || records[found].time_ns - xfer_ns > slowest)
      slowest = records[found].time_ns - xfer_ns;
    if (fastest < 0 || records[found].time_ns - xfer_ns < fastest)
      fastest = records[found].time_ns - xfer_ns;
  end
  measure("timeout_logged_first", real'(fastest * 1000 / CLOCK_PS), "cycles", $sformatf(
          ">= %0d after the transfer", RBURST_TIMEOUT - 1));
  measure("timeout_logged_last", real'(slowest * 1000 / CLOCK_PS), "cycles", $sformatf(
          "<= %0d after the transfer", RBURST_TIMEOUT + TIMEOUT_SLACK + RBURST_LOG_SLACK));
  foreach (records[r])
    if (!records[r].used)
      tb_fail($sformatf(
              "RSP_TIMEOUT record of queue %0d at %0d ns matches no lost response",
              records[r].queue,
              records[r].time_ns
              ));

  // scrub rate across the openings, less one row for the reads
  rows = longint'(scrub_after[15:0] - scrub_before[15:0]) * NUM_SUBS +
      longint'(scrub_after[26:16]) - longint'(scrub_before[26:16]);
  rows_owed = (scrub_to - scrub_from) / SCRUB_CYCLES_PER_ROW - 1;
  measure("scrub_rows", real'(rows), "rows", $sformatf(
          ">= %0d in %0d cycles", rows_owed, scrub_to - scrub_from));
  if (rows < rows_owed)
    tb_fail($sformatf(
            "the queue-table scrub advanced %0d rows in %0d cycles", rows, scrub_to - scrub_from));
endtask

// -----------------------------------------------------------------------------
// Gate starts after forward steps of the time of day
// -----------------------------------------------------------------------------

localparam logic [15:0] TSTART_REG_LATE = 16'h0258;
localparam int TSTART_LATENCY_NS = 100;
localparam int TSTART_LEAD_NS = 100;
localparam int TSTART_GATE_LEAD_NS = 300;
localparam int TSTART_LENGTH_MAX = 200;
localparam int TSTART_CLOSED_MAX = 40;

// Cycles from a step to the first command that a decision taken after the
// step can show: two cycles for a closed gate to hold, and up to four more
// to the command.
localparam int TSTART_CLOSED_FROM = 6;

// Landing of a step, as an offset into the cycle of one port's list
typedef enum int {
  TSTART_LAND_EXACT,
  TSTART_LAND_INSIDE,
  TSTART_LAND_NEAR_OPEN,
  TSTART_LAND_GAP
} tstart_land_e;

typedef struct {
  int         port;
  rate_e      rate;
  bit         wf2q;
  gate_list_t list;
} tstart_port_t;

typedef struct {
  longint       step_ns;
  longint       wait_ns;
  tstart_land_e land;
  int           land_port;
  longint       land_offset;
} tstart_step_t;

typedef struct {
  int     port;
  byte    opened;
  int     step;
  bit     stepped;
  longint open_ns;
  longint open_cycle;
  longint step_cycle;
  longint start_ns;
  int     bound;
  bit     owed;
} tstart_opening_t;

typedef struct {
  longint cycle;
  longint step_ns;
  longint landed_offset;
  int     closed[PORTS_MAX];
  bit     tracker_free;
} tstart_done_t;

function automatic int tstart_bits(input longint value);
  int bits;
  bits = 0;
  while (value > 0) begin
    bits++;
    value = value >> 1;
  end
  return bits;
endfunction

// N of the interface specification (Section 2) for a step of 2^16 ns or more
function automatic int tstart_closed_cycles(input longint step_ns, input longint cycle_ns);
  int extra;
  extra = tstart_bits(step_ns) - tstart_bits(cycle_ns) + 1;
  extra = (extra <= 0) ? 0 : (extra + 1) / 2;
  return (8 + extra > TSTART_CLOSED_MAX) ? TSTART_CLOSED_MAX : 8 + extra;
endfunction

// Whole multiple of every list cycle that brings a time after a far step
// back to 2^30 ns past the time before it, as the model sees it
localparam longint TSTART_EPOCH_FROM_NS = 64'd1 << 52;

function automatic longint tstart_epoch(input tstart_port_t ports[$], input longint before_ns,
                                        input longint after_ns);
  longint span;
  span = 1;
  foreach (ports[i]) begin
    longint a;
    longint b;
    a = span;
    b = ports[i].list.cycle_time;
    while (b != 0) begin
      longint r;
      r = a % b;
      a = b;
      b = r;
    end
    span = span / a * ports[i].list.cycle_time;
  end
  return (after_ns - before_ns - (64'd1 << 30)) / span * span;
endfunction

function automatic longint tstart_offset(input gate_list_t list, input longint base_ns,
                                         input longint t);
  return (t - base_ns) % list.cycle_time;
endfunction

// Gated classes of a list, those open in any of its entries
function automatic byte tstart_classes(input gate_list_t list);
  byte classes;
  classes = 8'h00;
  foreach (list.gates[e]) classes |= list.gates[e];
  return classes;
endfunction

// An offset of the list for the landing kind: inside a window of a gated
// class, a few cycles before an opening, or where every gate is closed
function automatic longint tstart_pick_offset(input gate_list_t list, input tstart_land_e land);
  longint starts[$];
  longint stops [$];
  longint start;
  int     pick;
  int     tries;
  start = 0;
  foreach (list.gates[e]) begin
    longint stop;
    stop = (e == list.gates.size() - 1) ? list.cycle_time : start + list.interval[e];
    starts.push_back(start);
    stops.push_back(stop);
    start = stop;
  end
  for (tries = 0; tries < 64; tries++) begin
    pick = $urandom % starts.size();
    case (land)
      TSTART_LAND_INSIDE:
      if (list.gates[pick] != 8'h00)
        return starts[pick] + 40 + longint'($urandom % (stops[pick] - starts[pick] - 80));
      TSTART_LAND_NEAR_OPEN: begin
        int previous;
        previous = (pick == 0) ? starts.size() - 1 : pick - 1;
        if ((list.gates[pick] & ~list.gates[previous]) != 8'h00)
          return (starts[pick] - 3 - longint'($urandom % 12) + list.cycle_time) % list.cycle_time;
      end
      TSTART_LAND_GAP:
      if (list.gates[pick] == 8'h00)
        return starts[pick] + 40 + longint'($urandom % (stops[pick] - starts[pick] - 80));
      default: return longint'($urandom % list.cycle_time);
    endcase
  end
  tb_fail($sformatf(
          "list of cycle %0d ns has no offset for landing %0s", list.cycle_time, land.name()));
  return 0;
endfunction

// Section 4.8 gives the 8-cycle start only where GATE_LEAD covers the
// longest frame of a class open before the opening, or where every class of
// the list closes at least that long before it.
function automatic bit tstart_lead_covers(input tstart_port_t port, input longint base_ns,
                                          input longint open_ns, input byte opened);
  longint reach_ns;
  byte    classes;
  reach_ns = (wire_ps(TSTART_LENGTH_MAX, port.rate) + 999) / 1000;
  if (longint'(TSTART_GATE_LEAD_NS) >= reach_ns) return 1'b1;
  classes = tstart_classes(port.list) & ~opened;
  for (longint t = open_ns - reach_ns; t < open_ns; t++) begin
    bit near;
    if ((gate_states_at(port.list, base_ns, t, near) & classes) != 8'h00) return 1'b0;
  end
  return 1'b1;
endfunction

// A head that fails the fit blocks its class in its whole group, and the
// reselect that follows has no start bound of its own, so a start is owed
// only where every head of an opened class fits its window at the start.
function automatic bit tstart_heads_fit(input int port, input byte opened, input longint start_ns);
  for (int s = 0; s < ref_model.num_subs; s++) begin
    if (ref_model.sub_active[s].quantum == 0 && ref_model.sub_active[s].recip == 0) continue;
    if (ref_model.sub_active[s].group / GROUPS_PER_PORT_MAX != port) continue;
    for (int c = 0; c < CLASSES; c++) begin
      int     q;
      longint open_at;
      longint close_at;
      q = s * CLASSES + c;
      if (!opened[c] || ref_model.frames[q].size() == 0) continue;
      ref_model.gate_window(port, c, start_ns, open_at, close_at);
      if (close_at < NEVER && (close_at - open_at) * 1000 < wire_ps(
              ref_model.frames[q][0].length, ref_model.port_active[port].rate
          ) + 4 * CLOCK_PS)
        return 1'b0;
    end
  end
  return 1'b1;
endfunction

// Steps the time of day as planned and records every opening of a gated
// class at the wire, including a window that a step lands in, which counts
// as opened in the cycle of the step. A window that a step lands in or that
// opens within N cycles of it must start within N + 8 cycles of the step,
// and is owed only if the model owes a start where the gates open again and
// the head fits what is left of the window 8 cycles later. Every other
// opening must start within 8 cycles.
task automatic tstart_watch(
    input tstart_port_t ports[$], input longint base_ns, input tstart_step_t steps[$],
    input longint tail_ns, ref tstart_opening_t openings[$], ref tstart_done_t done[$],
    ref longint last_step_cycle, ref int beside, ref int lead_short, ref int head_short);
  byte             open_before  [PORTS_MAX];
  int              closed_cycles[PORTS_MAX];
  tstart_opening_t deferred     [        $];
  longint          step_cycle;
  int              next;
  longint          from_ns;
  step_cycle = -1;
  next       = 0;
  foreach (open_before[p]) open_before[p] = 8'hFF;
  foreach (closed_cycles[p]) closed_cycles[p] = 0;
  from_ns = longint'(tod_ns);
  forever begin
    bit     stepped;
    longint wire_ns;
    @(negedge clk);
    stepped = 1'b0;
    wire_ns = longint'(tod_ns) + TSTART_LATENCY_NS;
    if (next == steps.size() && longint'(tod_ns) >= from_ns + tail_ns) break;
    if (next < steps.size() && longint'(tod_ns) >= from_ns + steps[next].wait_ns) begin
      tstart_step_t plan;
      gate_list_t   land_list;
      longint       step_ns;
      longint       landed;
      bit           go;
      plan      = steps[next];
      land_list = ports[plan.land_port].list;
      step_ns   = plan.step_ns;
      if (plan.land == TSTART_LAND_EXACT) begin
        // the step is kept and its moment chosen
        landed = tstart_offset(land_list, base_ns, wire_ns + step_ns);
        go     = landed >= plan.land_offset && landed < plan.land_offset + 3;
      end else begin
        // the moment is kept and the step moved onto the offset
        landed  = tstart_offset(land_list, base_ns, wire_ns + step_ns);
        step_ns = step_ns - landed + plan.land_offset;
        if (plan.land_offset < landed) step_ns += land_list.cycle_time;
        go = 1'b1;
      end
      if (go) begin
        tstart_done_t record;
        longint       before_ns;
        if (step_ns < 64'd1 << 16) tb_fail("a step below 2^16 ns has no stepped bound");
        before_ns = longint'(tod_ns) - tod_epoch_ns;
        u_tod.set_time_ns(longint'(tod_ns) + step_ns);

        // The model counts picoseconds in 64 bits, so far out it runs on the
        // time less a whole number of list cycles, which keeps every window.
        if (longint'(tod_ns) - tod_epoch_ns >= TSTART_EPOCH_FROM_NS)
          tod_epoch_ns = tstart_epoch(ports, before_ns, longint'(tod_ns));
        wire_ns = longint'(tod_ns) + TSTART_LATENCY_NS;
        stepped = 1'b1;
        step_cycle = cycle;
        last_step_cycle = cycle;
        record.cycle = cycle;
        record.step_ns = step_ns;
        record.landed_offset = tstart_offset(land_list, base_ns, wire_ns);
        record.tracker_free = ref_model.open_cmds.size() + 2 * INFLIGHT_PER_QUEUE < TRACKER_ENTRIES;
        foreach (record.closed[p]) record.closed[p] = 0;
        foreach (ports[i]) begin
          closed_cycles[i] = tstart_closed_cycles(step_ns, ports[i].list.cycle_time);
          record.closed[i] = closed_cycles[i];
        end
        done.push_back(record);
        $display(
            "TSTART %0s: step %0d of %0d ns at cycle %0d lands %0d ns into the list of port %0d",
            test_name, next + 1, step_ns, cycle, record.landed_offset, ports[plan.land_port].port);
        next++;
        from_ns = longint'(tod_ns);
      end
    end

    // A stepped start is owed where a fitting head can be seen once the
    // gates open again, because the step may come just after a command of
    // the class, while the next head is still on its way.
    for (int k = deferred.size() - 1; k >= 0; k--) begin
      if (deferred[k].step_cycle + deferred[k].bound - GATE_START_CYCLES > cycle) continue;
      deferred[k].owed = ref_model.gate_start_owed(deferred[k].port, deferred[k].opened,
                                                   deferred[k].start_ns - tod_epoch_ns);
      if (deferred[k].owed && !tstart_heads_fit(
              deferred[k].port, deferred[k].opened, deferred[k].start_ns - tod_epoch_ns
          )) begin
        deferred[k].owed = 1'b0;
        head_short++;
      end
      openings.push_back(deferred[k]);
      deferred.delete(k);
    end

    foreach (ports[i]) begin
      byte states;
      byte classes;
      byte opened;
      bit  near_edge;
      states  = gate_states_at(ports[i].list, base_ns, wire_ns, near_edge);
      classes = tstart_classes(ports[i].list);
      opened  = states & classes & (stepped ? 8'hFF : ~open_before[i]);

      // A class that opens beside one that stays open may wait behind it
      // by priority, so only openings with no listed class held over are timed.
      if (!stepped && (states & classes & open_before[i]) != 8'h00 && opened != 8'h00) begin
        beside++;
        opened = 8'h00;
      end
      if (opened != 8'h00 && !(step_cycle >= 0 && cycle - step_cycle <= closed_cycles[i]) &&
          !tstart_lead_covers(
              ports[i], base_ns, wire_ns, opened
          )) begin
        lead_short++;
        opened = 8'h00;
      end
      if (opened != 8'h00) begin
        bit              near_step;
        longint          start_ns;
        bit              near_start;
        byte             start_states;
        tstart_opening_t o;
        near_step = step_cycle >= 0 && cycle - step_cycle <= closed_cycles[i];
        start_ns  = wire_ns;
        if (near_step)
          start_ns = wire_ns + (step_cycle + closed_cycles[i] + GATE_START_CYCLES - cycle) *
              CLOCK_PS / 1000;
        start_states = gate_states_at(ports[i].list, base_ns, start_ns, near_start);
        o.port       = ports[i].port;
        o.opened     = opened & start_states;
        o.step       = next;
        o.stepped    = near_step;
        o.open_ns    = wire_ns;
        o.open_cycle = cycle;
        o.step_cycle = step_cycle;
        o.bound      = near_step ? closed_cycles[i] + GATE_START_CYCLES : GATE_START_CYCLES;
        o.start_ns   = start_ns;
        o.owed       = 1'b0;
        if (o.opened == 8'h00) openings.push_back(o);
        else if (near_step) deferred.push_back(o);
        else begin
          o.owed = ref_model.gate_start_owed(ports[i].port, o.opened, start_ns - tod_epoch_ns);
          if (o.owed && !tstart_heads_fit(ports[i].port, o.opened, start_ns - tod_epoch_ns)) begin
            o.owed = 1'b0;
            head_short++;
          end
          openings.push_back(o);
        end
      end
      open_before[i] = states;
    end
  end
endtask

// The open mask read from GATE_OPEN must match the lists at the wire time,
// read where no gate of the ports changes around the read and no step is
// near.
task automatic tstart_sample(input tstart_port_t ports[$], input longint base_ns, ref bit sampling,
                             ref longint last_step_cycle, ref int samples, ref int mismatches);
  while (sampling) begin
    logic   [31:0] value;
    longint        before_ns;
    longint        after_ns;
    longint        cycle_before;
    bit            quiet;
    repeat (50 + $urandom % 200) @(posedge clk);
    if (!sampling) break;
    cycle_before = cycle;
    before_ns    = longint'(tod_ns) + TSTART_LATENCY_NS - 20;
    reg_read(GATE_REG_OPEN, value);
    after_ns = longint'(tod_ns) + TSTART_LATENCY_NS + 20;
    if ((after_ns - before_ns) * 1000 > (cycle - cycle_before + 20) * CLOCK_PS) continue;
    if (last_step_cycle >= 0 && cycle_before - last_step_cycle < 2 * TSTART_CLOSED_MAX) continue;
    quiet = 1'b1;
    foreach (ports[i]) begin
      bit near_before;
      bit near_after;
      if (gate_states_at(
              ports[i].list, base_ns, before_ns, near_before
          ) != gate_states_at(
              ports[i].list, base_ns, after_ns, near_after
          ) || near_before || near_after)
        quiet = 1'b0;
    end
    if (!quiet) continue;
    foreach (ports[i]) begin
      bit  near;
      byte states;
      int  p;
      p      = ports[i].port;
      states = gate_states_at(ports[i].list, base_ns, before_ns, near);
      samples++;
      if (value[8*p+:8] != states) begin
        mismatches++;
        if (mismatches <= 8)
          tb_fail($sformatf(
                  "port %0d gates 0x%02h at wire time %0d to %0d ns, the list gives 0x%02h",
                  p,
                  value[8*p+:8],
                  before_ns,
                  after_ns,
                  states
                  ));
      end
    end
  end
endtask

// Every port takes its own list at one base time, with one group of the
// given subscribers, whose gated classes are kept at three frames of 64 to
// 200 bytes. The steps run as planned, and then the starts are held to
// N + 8 cycles of a step and 8 cycles of every other opening. No command
// may come from a decision taken while the gates are closed after a step,
// beyond one armed before it, and the model holds every command to its
// window and its close.
task automatic tstart_run(input tstart_port_t ports[$], input int subs_per_port,
                          input tstart_step_t steps[$], input longint tail_ns);
  int                     subs            [$];
  int                     queues          [$];
  longint                 base_ns;
  tstart_opening_t        openings        [$];
  tstart_done_t           done            [$];
  longint                 last_step_cycle;
  int                     beside;
  int                     lead_short;
  int                     head_short;
  int                     samples;
  int                     mismatches;
  bit                     sampling;
  bit                     sampled;
  int                     checked         [$];
  int                     late            [$];
  int                     worst           [$];
  int                     stepped_checked [$];
  int                     stepped_late    [$];
  int                     stepped_worst   [$];
  int                     closed_commands;
  int                     closed_worst;
  int                     failures;
  logic            [31:0] late_ports;
  logic            [31:0] mask;
  logic            [31:0] pending;
  int                     polls;

  start_block();
  keep_decisions = 1'b1;
  ref_model.max_len = TSTART_LENGTH_MAX;
  cfg_equal_profile(0);
  foreach (ports[i]) begin
    int p;
    int group;
    int port_subs  [$];
    int port_queues[$];
    p     = ports[i].port;
    group = p * GROUPS_PER_PORT_MAX;
    order_cfg_port(p, ports[i].rate, TSTART_LEAD_NS, TSTART_LATENCY_NS);
    cfg_group(group, 256, ports[i].wf2q, ports[i].wf2q ? i % HEAPS_MAX : 0);
    for (int k = 0; k < subs_per_port; k++) begin
      cfg_sub(p * 8 + k, group, 1500);
      port_subs.push_back(p * 8 + k);
    end
    queues_of(port_subs, tstart_classes(ports[i].list), port_queues);
    foreach (port_queues[q]) queues.push_back(port_queues[q]);
  end
  commit();
  reg_write(UC3_REG_GATE_LEAD, 32'(TSTART_GATE_LEAD_NS));

  // lists, one per port, taken at one base time
  base_ns = longint'(tod_ns) + 20_000;
  mask    = '0;
  foreach (ports[i]) begin
    gate_load(ports[i].port, ports[i].list, base_ns);
    mask[ports[i].port] = 1'b1;
  end
  if (longint'(tod_ns) >= base_ns)
    tb_fail($sformatf("lists written by %0d ns, after their base time %0d ns", tod_ns, base_ns));
  gate_request(mask);
  sched_enable(1'b1);
  polls = 0;
  do begin
    reg_read(UC3_REG_GATE_PENDING, pending);
    polls++;
  end while ((pending & mask) != 0 && polls < 100000);
  if ((pending & mask) != 0)
    tb_fail($sformatf("GATE_PENDING 0x%04h after the base time", pending[15:0]));

  samples         = 0;
  mismatches      = 0;
  sampling        = 1'b1;
  sampled         = 1'b0;
  last_step_cycle = -1;
  beside          = 0;
  lead_short      = 0;
  head_short      = 0;
  fork
    begin
      fork
        refill(queues, 3, 64'd1 << 40, 64, TSTART_LENGTH_MAX);
        begin
          tstart_sample(ports, base_ns, sampling, last_step_cycle, samples, mismatches);
          sampled = 1'b1;
        end
        begin
          while (longint'(tod_ns) + TSTART_LATENCY_NS < base_ns) @(posedge clk);
          tstart_watch(ports, base_ns, steps, tail_ns, openings, done, last_step_cycle, beside,
                       lead_short, head_short);

          // A read cut off by the disable below would keep the AXI read lock.
          sampling = 1'b0;
          wait (sampled);
        end
      join_any
      disable fork;
    end
  join
  wait_drain(100000);
  if (done.size() != steps.size())
    tb_fail($sformatf("%0d of %0d steps were taken", done.size(), steps.size()));

  // first command of the class on the port after each owed opening, timed
  // from the step for a stepped start and from the opening otherwise
  for (int s = 0; s <= steps.size(); s++) begin
    checked.push_back(0);
    late.push_back(0);
    worst.push_back(0);
    stepped_checked.push_back(0);
    stepped_late.push_back(0);
    stepped_worst.push_back(0);
  end
  failures = 0;
  foreach (openings[o]) begin
    int     delay;
    longint from_cycle;
    int     s;
    bit     missed;
    if (!openings[o].owed) continue;
    s          = openings[o].step;
    from_cycle = openings[o].stepped ? openings[o].step_cycle : openings[o].open_cycle;
    delay      = 0;
    missed     = 1'b1;

    // A command up to two cycles ahead of the wire-time opening is taken as
    // started at it, because tod_ns counts whole nanoseconds.
    foreach (decisions[d]) begin
      if (decisions[d].port != openings[o].port || !openings[o].opened[decisions[d].queue%CLASSES])
        continue;
      if (decisions[d].cycle < openings[o].open_cycle - (openings[o].stepped ? 0 : 2)) continue;
      delay  = int'(decisions[d].cycle - from_cycle);
      delay  = (delay < 0) ? 0 : delay;
      missed = 1'b0;
      break;
    end
    if (openings[o].stepped) begin
      stepped_checked[s]++;
      if (missed || delay > openings[o].bound) stepped_late[s]++;
      if (missed) stepped_worst[s] = 1 << 30;
      else if (delay > stepped_worst[s]) stepped_worst[s] = delay;
    end else begin
      checked[s]++;
      if (missed || delay > openings[o].bound) late[s]++;
      if (missed) worst[s] = 1 << 30;
      else if (delay > worst[s]) worst[s] = delay;
    end
    if ((missed || delay > openings[o].bound) && failures < 12) begin
      failures++;
      tb_fail($sformatf(
              "after step %0d: port %0d started classes 0x%02h %0s after their %0s at %0d ns, bound %0d",
              s,
              openings[o].port,
              openings[o].opened,
              missed ? "never" : $sformatf(
                  "%0d cycles", delay
              ),
              openings[o].stepped ? "step, their windows holding the new time or opening within N cycles of it" :
                  "opening",
              openings[o].open_ns,
              openings[o].bound
              ));
    end
  end

  // commands from decisions taken while the gates were closed after a step
  closed_commands = 0;
  closed_worst    = 0;
  foreach (done[s]) begin
    if (!done[s].tracker_free) continue;
    foreach (ports[i]) begin
      int seen;
      seen = 0;
      foreach (decisions[d])
      if (decisions[d].port == ports[i].port &&
          decisions[d].cycle >= done[s].cycle + TSTART_CLOSED_FROM + 2 &&
          decisions[d].cycle <= done[s].cycle + done[s].closed[i] + 2)
        seen++;
      if (seen > closed_worst) closed_worst = seen;
      if (seen > 1) begin
        closed_commands += seen - 1;
        tb_fail($sformatf(
                "port %0d issued %0d commands in cycles %0d to %0d after step %0d, its gates closed for %0d cycles",
                ports[i].port,
                seen,
                TSTART_CLOSED_FROM + 2,
                done[s].closed[i] + 2,
                s + 1,
                done[s].closed[i]
                ));
      end
    end
  end

  for (int s = 0; s <= steps.size(); s++) begin
    string what;
    int    bound;
    what = (s == 0) ? "before_steps" : $sformatf("after_step%0d", s);
    measure({what, "_starts_checked"}, real'(checked[s]), "starts", "> 0");
    measure({what, "_late_starts"}, real'(late[s]), "starts", "0");
    measure({what, "_worst_start"}, real'(worst[s]), "cycles", $sformatf("<= %0d", GATE_START_CYCLES
            ));
    if (checked[s] + stepped_checked[s] == 0) tb_fail({what, ": no start was owed"});
    if (s == 0 || s > done.size()) continue;
    bound = 0;
    foreach (ports[i]) if (done[s-1].closed[i] > bound) bound = done[s-1].closed[i];
    measure({what, "_stepped_starts_checked"}, real'(stepped_checked[s]), "starts",
            "reported only");
    measure({what, "_stepped_late_starts"}, real'(stepped_late[s]), "starts", "0");
    measure({what, "_stepped_worst_start"}, real'(stepped_worst[s]), "cycles after the step",
            $sformatf("<= N + 8, at most %0d", bound + GATE_START_CYCLES));
  end
  begin
    int stepped_total;
    stepped_total = 0;
    foreach (stepped_checked[s]) stepped_total += stepped_checked[s];
    if (stepped_total == 0) tb_fail("no step left an owed start within N cycles of it");
  end
  measure("openings_beside_open_class", real'(beside), "untimed", "reported only");
  measure("openings_lead_short", real'(lead_short), "untimed", "reported only");
  measure("openings_head_short", real'(head_short), "untimed", "reported only");
  measure("closed_span_commands", real'(closed_worst), "commands per port and step", "<= 1");
  measure("gate_open_samples", real'(samples), "", "> 0");
  measure("gate_open_mismatches", real'(mismatches), "", "0");
  if (samples == 0) tb_fail("GATE_OPEN was never read away from an edge");

  // A step makes the walker meet entries whose end has passed, which the
  // register map reports as GATE_LATE, so those records are counted apart.
  reg_read(TSTART_REG_LATE, late_ports);
  errlog_collect();
  measure("gate_late_ports", real'($countones(late_ports)), "", "reported only");
  measure("gate_late_records", real'(errlog_count[ERR_GATE_LATE]), "", "reported only");
  errlog_count[ERR_GATE_LATE] = 0;
endtask
