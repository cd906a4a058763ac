// =============================================================================
// tb_top_tests_vclose.svh
// Top-level tests of gated openings and unequal port groups
// =============================================================================

task automatic run_test_vclose(input string name, output bit found);
  found = 1'b1;
  case (name)
    "gate_sp_close":    test_gate_sp_close();
    "port_rate_shares": test_port_rate_shares();
    default:            found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Openings at the close of a strict-priority window
// -----------------------------------------------------------------------------

localparam longint VCLOSE_CYCLE_NS = 10_000;
localparam int VCLOSE_LIST_CYCLES = 32;
localparam int VCLOSE_REPORTED_FAILS = 16;

typedef struct {
  int     port;
  int     cls;
  int     after;
  longint open_ns;
  longint open_cycle;
  int     delay;
  bit     missed;
  longint last_cycle;
  int     last_queue;
} vclose_start_t;

// The class whose gate closed at the instant of an opening, or -1 for a
// gap. The watch sees an opening up to 3 ns after its edge, so the gates are
// read 10 ns before it.
function automatic int vclose_closed_class(input tstart_port_t port, input longint base_ns,
                                           input longint open_ns, input byte opened);
  byte earlier;
  bit  near;
  earlier = gate_states_at(port.list, base_ns, open_ns - 10, near) & ~opened;
  for (int c = 0; c < CLASSES; c++) if (earlier[c]) return c;
  return -1;
endfunction

// First command of class cls on a port from two cycles before the opening,
// because tod_ns counts whole nanoseconds, and the port's last command ahead
// of that
function automatic void vclose_first(input int port, input int cls, input longint open_cycle,
                                     output int delay, output bit missed, output longint last_cycle,
                                     output int last_queue);
  delay      = 0;
  missed     = 1'b1;
  last_cycle = -1;
  last_queue = -1;
  foreach (decisions[d]) begin
    if (decisions[d].port != port) continue;
    if (decisions[d].cycle < open_cycle - 2) begin
      last_cycle = decisions[d].cycle;
      last_queue = decisions[d].queue;
      continue;
    end
    if (decisions[d].queue % CLASSES != cls) continue;
    delay  = int'(decisions[d].cycle - open_cycle);
    delay  = (delay < 0) ? 0 : delay;
    missed = 1'b0;
    return;
  end
endfunction

// Every port runs its own list from one base time with one group of one
// subscriber, every listed class kept at three frames of 64 to 200 bytes,
// and no step of the time of day. The watch of the step tests marks each
// opening, and those it owes (GATE_LEAD covering the longest frame of the
// class open before, a head that fits, no pause or stall nearby) must show
// the class's first command within 8 cycles.
task automatic vclose_gate_run(input tstart_port_t ports[$], input longint watch_ns);
  int                     queues          [      $];
  tstart_step_t           steps           [      $];
  tstart_opening_t        openings        [      $];
  tstart_done_t           done            [      $];
  vclose_start_t          starts          [      $];
  longint                 base_ns;
  longint                 last_step_cycle;
  int                     beside;
  int                     lead_short;
  int                     head_short;
  int                     unowed;
  int                     failures;
  int                     counted         [CLASSES] [CLASSES+1];
  int                     late            [CLASSES] [CLASSES+1];
  int                     worst           [CLASSES] [CLASSES+1];
  logic            [31:0] mask;
  logic            [31:0] pending;
  int                     polls;
  longint                 fit_held;

  // set-up
  start_block();
  keep_decisions = 1'b1;
  ref_model.max_len = TSTART_LENGTH_MAX;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.gate_start_check_en = 1'b1;
  cfg_equal_profile(0);
  foreach (ports[i]) begin
    int  p;
    int  group;
    byte classes;
    int  port_subs  [$];
    int  port_queues[$];
    p       = ports[i].port;
    group   = p * GROUPS_PER_PORT_MAX;
    classes = tstart_classes(ports[i].list);
    order_cfg_port(p, ports[i].rate, TSTART_LEAD_NS, TSTART_LATENCY_NS);
    cfg_group(group, 256, ports[i].wf2q, ports[i].wf2q ? i % HEAPS_MAX : 0);
    cfg_sub(p * 8, group, 1500);
    port_subs.push_back(p * 8);
    queues_of(port_subs, classes, port_queues);
    foreach (port_queues[q]) queues.push_back(port_queues[q]);
    measure($sformatf("port%0d_wf2q", p), real'(ports[i].wf2q), "", $sformatf(
            "reported only, %0s, classes 0x%02h", ports[i].rate.name(), classes));
  end
  commit();
  reg_write(UC3_REG_GATE_LEAD, 32'(TSTART_GATE_LEAD_NS));

  // lists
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

  // traffic and watch
  last_step_cycle = -1;
  beside          = 0;
  lead_short      = 0;
  head_short      = 0;
  fork
    begin
      fork
        refill(queues, 3, 64'd1 << 40, 64, TSTART_LENGTH_MAX);
        begin
          while (longint'(tod_ns) + TSTART_LATENCY_NS < base_ns) @(posedge clk);
          tstart_watch(ports, base_ns, steps, watch_ns, openings, done, last_step_cycle, beside,
                       lead_short, head_short);
        end
      join_any
      disable fork;
    end
  join
  wait_drain(100000);

  // starts of owed openings, one per opened class
  unowed = 0;
  foreach (openings[o]) begin
    tstart_port_t port;
    if (!openings[o].owed) begin
      if (openings[o].opened != 8'h00) unowed++;
      continue;
    end
    foreach (ports[i]) if (ports[i].port == openings[o].port) port = ports[i];
    for (int c = 0; c < CLASSES; c++) begin
      vclose_start_t start;
      if (!openings[o].opened[c]) continue;
      start.port = openings[o].port;
      start.cls = c;
      start.after = vclose_closed_class(port, base_ns, openings[o].open_ns, openings[o].opened);
      start.open_ns = openings[o].open_ns;
      start.open_cycle = openings[o].open_cycle;
      vclose_first(start.port, c, start.open_cycle, start.delay, start.missed, start.last_cycle,
                   start.last_queue);
      starts.push_back(start);
    end
  end

  if (starts.size() == 0) tb_fail("no opening was owed a start");
  failures = 0;
  foreach (starts[k]) begin
    if (!starts[k].missed && starts[k].delay <= GATE_START_CYCLES) continue;
    if (failures++ >= VCLOSE_REPORTED_FAILS) continue;
    tb_fail($sformatf(
            "port %0d started class %0d %0s after its opening at wire time %0d ns (cycle %0d), class %0d closing then, bound %0d, last command before it queue %0d at cycle %0d",
            starts[k].port,
            starts[k].cls,
            starts[k].missed ? "never" : $sformatf(
                "%0d cycles", starts[k].delay
            ),
            starts[k].open_ns,
            starts[k].open_cycle,
            starts[k].after,
            GATE_START_CYCLES,
            starts[k].last_queue,
            starts[k].last_cycle
            ));
  end

  // figures per opening class and the class closed before it
  for (int c = 0; c < CLASSES; c++) begin
    for (int k = 0; k <= CLASSES; k++) begin
      counted[c][k] = 0;
      late[c][k]    = 0;
      worst[c][k]   = 0;
    end
  end
  foreach (starts[k]) begin
    int c;
    int a;
    c = starts[k].cls;
    a = starts[k].after + 1;
    counted[c][a]++;
    if (starts[k].missed || starts[k].delay > GATE_START_CYCLES) late[c][a]++;
    if (starts[k].missed) worst[c][a] = 1 << 30;
    else if (starts[k].delay > worst[c][a]) worst[c][a] = starts[k].delay;
  end
  for (int c = 0; c < CLASSES; c++) begin
    for (int a = 0; a <= CLASSES; a++) begin
      string what;
      if (counted[c][a] == 0) continue;
      what = (a == 0) ? $sformatf("class%0d_after_gap", c) :
          $sformatf("class%0d_after_class%0d", c, a - 1);
      measure({what, "_openings"}, real'(counted[c][a]), "openings", "> 0");
      measure({what, "_worst_start"}, real'(worst[c][a]), "cycles", $sformatf(
              "<= %0d", GATE_START_CYCLES));
      measure({what, "_late_starts"}, real'(late[c][a]), "openings", "0");
    end
  end
  foreach (ports[i]) begin
    int port_worst;
    int port_counted;
    port_worst   = 0;
    port_counted = 0;
    foreach (starts[k]) begin
      if (starts[k].port != ports[i].port) continue;
      port_counted++;
      if (starts[k].missed) port_worst = 1 << 30;
      else if (starts[k].delay > port_worst) port_worst = starts[k].delay;
    end
    measure($sformatf("port%0d_worst_start", ports[i].port), real'(port_worst), "cycles", $sformatf(
            "<= %0d over %0d openings", GATE_START_CYCLES, port_counted));
  end

  measure("openings_beside_open_class", real'(beside), "untimed", "reported only");
  measure("openings_lead_short", real'(lead_short), "untimed", "reported only");
  measure("openings_head_short", real'(head_short), "untimed", "reported only");
  measure("openings_not_owed", real'(unowed), "untimed", "reported only");
  fit_held = 0;
  if (ref_model.cover_count.exists("gate_fit_held"))
    fit_held = ref_model.cover_count["gate_fit_held"];
  measure("fit_checked_commands", real'(fit_held), "commands", "> 0");
  if (fit_held == 0) tb_fail("the model held no gated command to its close");
endtask

// Ports at 25 and 10 Gb/s in both group modes run lists of a 10 us cycle.
// The first list opens class 3 for 4 us and then strict class 0 for 6 us,
// so class 3 opens at the close of class 0. The others open strict class 1
// for 3 us, one WF2Q+ class for 3 us and the other for 4 us, so one WF2Q+
// class opens at the close of class 1 and the other takes over from it,
// class 2 first on one port and class 3 first on the other. They start 2 us
// into their cycle, so no opening of them meets one of the first list.
// GATE_LEAD of 300 ns covers the 176 ns of a 200-byte frame at 10 Gb/s, and
// every window holds a frame, so every opening of a class with a visible
// head is owed its start.
function automatic gate_list_t vclose_strict1(input byte first);
  gate_list_t list;
  byte        second;
  second          = 8'h0C & ~first;
  list.gates      = '{second, 8'h02, first, second};
  list.interval   = '{2_000, 3_000, 3_000, 2_000};
  list.cycle_time = VCLOSE_CYCLE_NS;
  return list;
endfunction

task automatic test_gate_sp_close();
  tstart_port_t ports   [$];
  gate_list_t   strict0;
  byte          first;
  strict0.gates      = '{8'h08, 8'h01};
  strict0.interval   = '{4_000, 6_000};
  strict0.cycle_time = VCLOSE_CYCLE_NS;
  first              = ($urandom % 2 == 0) ? 8'h04 : 8'h08;
  ports.push_back(vgate_port(0, RATE_25G, 1'b1, strict0));
  ports.push_back(vgate_port(1, RATE_10G, 1'b0, strict0));
  ports.push_back(vgate_port(2, RATE_25G, 1'b0, vclose_strict1(first)));
  ports.push_back(vgate_port(3, RATE_10G, 1'b1, vclose_strict1(8'h0C & ~first)));
  vclose_gate_run(ports, longint'(VCLOSE_LIST_CYCLES) * VCLOSE_CYCLE_NS);
endtask

// -----------------------------------------------------------------------------
// Ports of unequal groups
// -----------------------------------------------------------------------------

localparam int VSHARE_PORTS = 4;
localparam int VSHARE_LIGHT_MAX = 4;
localparam int VSHARE_LEAD_MAX = 2000;

// Per port a heavy group of share 256 / 512 (1/2) to 256 / 273 (15/16), one
// to four equal lighter groups that share the rest, rounded up, a mode per
// group and a lead window. The WF2Q+ groups take the heap engines in turn
// until all eight are bound, and the groups after that run DWRR.
function automatic void vshare_draw(output prate_group_t groups[$], output int leads[$]);
  int heaps;
  groups.delete();
  leads.delete();
  heaps = 0;
  for (int p = 0; p < VSHARE_PORTS; p++) begin
    int heavy;
    int lights;
    int light;
    heavy  = PRATE_RECIP_15_16 + int'($urandom % (PRATE_RECIP_HALF - PRATE_RECIP_15_16 + 1));
    lights = 1 + int'($urandom % VSHARE_LIGHT_MAX);
    light  = prate_light_recip(heavy, lights);
    leads.push_back(int'($urandom % (VSHARE_LEAD_MAX + 1)));
    for (int g = 0; g <= lights; g++) begin
      bit wf2q;
      wf2q = ($urandom % 2 == 1) && heaps < HEAPS_MAX;
      if (wf2q) heaps++;
      groups.push_back('{port: p, group: p * GROUPS_PER_PORT_MAX + g,
                       recip: (g == 0) ? heavy : light, wf2q: wf2q});
    end
  end
endfunction

// As the port-rate tests, with the groups and lead window drawn per port:
// every port's decisions are spaced at its wire time after its own warm-up,
// and every group stays within the GPS bound at its port.
task automatic test_port_rate_shares();
  prate_group_t groups     [$];
  int           leads      [$];
  int           queues     [$];
  int           port_groups[$];
  int           warm       [$];
  int           needed     [$];
  int           most;
  int           heap;
  bit           running;
  longint       waited;
  bit           done;

  vshare_draw(groups, leads);
  most = 0;
  for (int p = 0; p < VSHARE_PORTS; p++) begin
    string modes;
    int    lights;
    real   share;
    warm.push_back(prate_warm(leads[p]));
    needed.push_back(warm[p] + PRATE_COUNT + 1);
    if (needed[p] > most) most = needed[p];
    modes  = "";
    lights = -1;
    share  = 0.0;
    foreach (groups[i]) begin
      if (groups[i].port != p) continue;
      if (lights < 0) share = 256.0 / real'(groups[i].recip);
      modes = {modes, groups[i].wf2q ? "W" : "D"};
      lights++;
    end
    measure($sformatf("port%0d_heavy_share", p), share, "", $sformatf(
            "reported only, %0d lighter, modes %0s, lead %0d ns", lights, modes, leads[p]));
  end

  // set-up
  start_block();
  cfg_equal_profile(0);
  for (int p = 0; p < VSHARE_PORTS; p++) cfg_port(p, RATE_25G, leads[p]);
  heap = 0;
  foreach (groups[i]) begin
    cfg_group(groups[i].group, groups[i].recip, groups[i].wf2q, groups[i].wf2q ? heap : 0);
    if (groups[i].wf2q) heap++;
    cfg_sub(i, groups[i].group, PRATE_QUANTUM);
    queues.push_back(i * CLASSES + PRATE_CLASS);
  end
  commit();
  measure("groups", real'(groups.size()), "", "reported only");
  measure("wf2q_groups", real'(heap), "", "reported only");

  // model
  keep_decisions = 1'b1;
  ref_model.max_len = PRATE_LENGTH;
  for (int p = 0; p < VSHARE_PORTS; p++) begin
    port_groups.delete();
    foreach (groups[i]) if (groups[i].port == p) port_groups.push_back(groups[i].group);
    ref_model.gps_add(p, port_groups);
  end
  foreach (groups[i]) ref_model.replay_add(groups[i].group, queues[i]);

  // traffic
  for (int n = 0; n < PRATE_PRELOAD; n++) foreach (queues[i]) u_qm.store(queues[i], PRATE_LENGTH);
  order_wait_stored();
  if (ref_model.dequeued != 0) tb_fail("a command came before SCHED_ENABLE");
  sched_enable(1'b1);

  running = 1'b1;
  fork
    prate_keep(queues, 0, running);
    begin
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        done = 1'b1;
        for (int p = 0; p < VSHARE_PORTS; p++)
        if (ref_model.port_decisions[p] < longint'(needed[p])) done = 1'b0;
      end while (!done && waited < longint'(most) * 80 + 20000);
      if (!done) tb_fail("the ports did not reach their decision counts");
      running = 1'b0;
    end
  join
  wait_drain(400000);

  // checks
  for (int p = 0; p < VSHARE_PORTS; p++) begin
    prate_check_rate(p, warm[p], leads[p] > 0);
    prate_check_gps(p, groups, needed[p]);
  end
  measure("replay_errors", real'(ref_model.replay_errors), "", "0");
endtask
