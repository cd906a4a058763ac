// =============================================================================
// tb_top_tests_gate.svh
// Top-level tests of the time-aware gates
// =============================================================================

task automatic run_test_gate(input string name, output bit found);
  found = 1'b1;
  case (name)
    "uc3_gate_fit":  test_uc3_gate_fit();
    "uc3_six_ports": test_uc3_six_ports();
    "gate_swap_traffic": test_gate_swap_traffic();
    "uc3_pfc_gate":  test_uc3_pfc_gate();
    default: found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Use case 3: gate windows at the top level
// -----------------------------------------------------------------------------

localparam logic [15:0] UC3_REG_GATE_LEAD    = 16'h0240;
localparam logic [15:0] UC3_REG_GATE_HORIZON = 16'h0244;
localparam logic [15:0] UC3_REG_GATE_CHANGE  = 16'h0248;
localparam logic [15:0] UC3_REG_GATE_PENDING = 16'h024C;
localparam logic [15:0] UC3_REG_GATE_ACTIVE  = 16'h0254;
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
longint uc3_command_ps  [$];
rate_e  uc3_command_rate[$];
bit     uc3_watch_on;

task automatic uc3_watch();
  while (uc3_watch_on) begin
    @(negedge clk);
    while (uc3_command_ps.size() < decisions.size()) begin
      int    port;
      rate_e rate;
      port = decisions[uc3_command_ps.size()].port;
      rate = ref_model.port_active[port].rate;
      if (ref_model.in_commit_window(ref_model.cycle) &&
          rate_byte_ps(ref_model.port_old[port].rate) < rate_byte_ps(rate))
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
  uc3_entry_t            entries[$];
  logic [IND_DATA_W-1:0] row;
  logic [31:0]           active;
  logic [31:0]           pending;
  logic [31:0]           mask;
  int                    polls;
  uc3_list(entries);
  mask = '0;
  foreach (ports[i]) begin
    foreach (entries[e]) begin
      row        = '0;
      row[7:0]   = entries[e].gates;
      row[39:8]  = 32'(entries[e].interval_ns);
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
    tb_fail($sformatf("GATE_PENDING 0x%04h and GATE_ACTIVE 0x%04h after the base time, 0x%04h requested",
                      pending[15:0], active[15:0], mask[15:0]));
  if (longint'(tod_ns) < base_ns)
    tb_fail($sformatf("the lists took over at %0d ns, before their base time %0d ns", tod_ns,
                      base_ns));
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
    open_ns  += UC3_CYCLE_NS;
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
  int     subs [$];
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
            "<= %0.1f (%0d cycles)", real'(UC3_START_CYCLES * CLOCK_PS) / 1000.0,
            UC3_START_CYCLES));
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
  int     ports   [$];
  int     subs    [$];
  int     queues  [$];
  int     gated   [$];
  int     turns;
  int     checked;
  longint base_ns;
  longint worst[PORTS_MAX];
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
        tb_fail($sformatf("port %0d sent no gated frame in the window opening at %0d ns",
                          ports[i], open_ns));
        continue;
      end
      if (delay_ns > worst[ports[i]]) worst[ports[i]] = delay_ns;
    end
  end
  foreach (ports[i]) begin
    measure($sformatf("port%0d_worst_start_after_opening", ports[i]), real'(worst[ports[i]]),
            "ns", $sformatf("<= %0.1f (%0d cycles)", real'(UC3_START_CYCLES * CLOCK_PS) / 1000.0,
                            UC3_START_CYCLES));
    if (worst[ports[i]] * 1000 > UC3_START_CYCLES * CLOCK_PS)
      tb_fail($sformatf("port %0d started a gated frame %0d ns after its window opened",
                        ports[i], worst[ports[i]]));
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
  int     subs    [$];
  int     gated   [$];
  int     others  [$];
  int     turns;
  int     checked;
  int     in_flight;
  longint base_ns;
  longint open_ns;
  longint commit_ns;
  logic [PORTS_MAX-1:0][CLASSES-1:0] pauses;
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
          measure("commit_before_opening", real'(open_ns - commit_ns), "ns",
                  $sformatf("<= %0d", UC3_COMMIT_AHEAD_NS + 3));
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
function automatic byte gate_states_at(input gate_list_t list, input longint take,
                                       input longint t, output bit near_edge);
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
  int          subs [$];
  gate_list_t  first;
  gate_list_t  second;
  longint      base [4];
  longint      take [4];
  longint      read_take;
  longint      last_take;
  logic [31:0] value;
  int          samples;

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

  first.gates      = '{8'hFF, 8'h0F, 8'hF0};
  first.interval   = '{2000, 1500, 1000};
  first.cycle_time = 4500;
  second.gates     = '{8'h01, 8'hFE};
  second.interval  = '{1400, 1800};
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
          tb_fail($sformatf("port %0d gates 0x%02h between %0d and %0d, list gives 0x%02h", port,
                            value[8*port+:8], before_ns, after_ns, states));
      end
    end
  end
  if (samples == 0) tb_fail("no gate sample away from an edge");
  wait_drain(400000);
endtask
