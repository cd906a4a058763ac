// =============================================================================
// tb_top_tests_order.svh
// Top-level tests of command order, ports and starts
// =============================================================================

task automatic run_test_order(input string name, output bit found);
  found = 1'b1;
  case (name)
    "qtab_full_tracker_hold": test_qtab_full_tracker_hold();
    "enable_after_enqueue":   test_enable_after_enqueue();
    "commit_group_move":      test_commit_group_move();
    "tod_step":               test_tod_step();
    "port_share_pullup":      test_port_share_pullup();
    "port_stale_vtime":       test_port_stale_vtime();
    "gate_sixteen_charge":    test_gate_sixteen_charge();
    "gate_six_enqueues":      test_gate_six_enqueues();
    default:                  run_test_verify_a(name, found);
  endcase
endtask

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------

task automatic order_cfg_port(input int port, input rate_e rate, input int lead_ns,
                              input int latency_ns);
  port_cfg_t row;
  row                = '0;
  row.rate           = rate;
  row.lead_window_ns = LATENCY_NS_W'(lead_ns);
  row.tx_latency_ns  = LATENCY_NS_W'(latency_ns);
  table_write(TBL_PORT_CFG, port, IND_DATA_W'(row), $bits(port_cfg_t));
  ref_model.set_port(port, rate, lead_ns, latency_ns);
endtask

// A queue the port could serve now: a head visible for a full event latency
// and fewer than four commands outstanding
function automatic bit order_queue_servable(input int queue);
  if (ref_model.frames[queue].size() == 0) return 1'b0;
  if (ref_model.head_visible(queue) + EVENT_LATENCY > cycle) return 1'b0;
  return ref_model.count_open_queue(queue) < INFLIGHT_PER_QUEUE;
endfunction

// -----------------------------------------------------------------------------
// Served records meeting a full tracker
// -----------------------------------------------------------------------------

localparam int ORDER_FAST_CYCLES = 4000;
localparam int ORDER_SLOW_MIN = 200;
localparam int ORDER_SLOW_MAX = 400;
localparam int ORDER_SLOW_CYCLES = 16000;

// A queue that has run empty gets a burst of one to four frames, so queues
// keep running dry while their last commands wait for tracker entries.
task automatic qtab_bursts(input int queues[$], input int length_min, input int length_max);
  forever begin
    int queue;
    @(posedge clk);
    if (u_qm.waiting() >= 4) continue;
    queue = queues[$urandom%queues.size()];
    if (u_qm.held(queue) + count_waiting(queue) != 0) continue;
    repeat (1 + $urandom % 4) u_qm.store(queue, draw_length(length_min, length_max));
  end
endtask

// Sixteen 25 Gb/s ports, one DWRR group of two subscribers each, classes 0,
// 2 and 5 fed in bursts of 64 to 300 bytes. After 4,000 cycles the queue
// manager answers in 200 to 400 cycles, so the 64-entry tracker stays full
// and decisions wait for free entries. The model fails any command for a
// queue that holds no frame, and so does the queue-manager model.
task automatic test_qtab_full_tracker_hold();
  int ports [$];
  int subs  [$];
  int queues[$];
  for (int p = 0; p < PORTS_MAX; p++) ports.push_back(p);
  start_block();
  cfg_equal_profile(0);
  cfg_ports(ports, RATE_25G, 500);
  spread_subs(ports, 1, 2, 1500, subs);
  commit();
  queues_of(subs, 8'h25, queues);
  sched_enable(1'b1);

  fork
    begin
      fork
        qtab_bursts(queues, 64, 300);
        begin
          repeat (ORDER_FAST_CYCLES) @(posedge clk);
          u_qm.latency_min = ORDER_SLOW_MIN;
          u_qm.latency_max = ORDER_SLOW_MAX;
          repeat (ORDER_SLOW_CYCLES) @(posedge clk);
        end
      join_any
      disable fork;
    end
  join
  measure("tracker_full_decisions", real'(ref_model.cover_count.exists("tracker_full"
          ) ? ref_model.cover_count["tracker_full"] : 0), "commands", "> 0");
  if (!ref_model.cover_count.exists("tracker_full")) tb_fail("the tracker never ran full");
  wait_drain(200000);
endtask

// -----------------------------------------------------------------------------
// Frames enqueued before the configuration
// -----------------------------------------------------------------------------

localparam int ORDER_QUIET_CYCLES = 256;

// Two 200-byte frames on class 0 of subscribers 0 to 2 are stored while
// every table holds zero. The configuration then places subscriber s in
// group 16 (s + 1) + 1, on port s + 1, and the scheduler is enabled after
// the commit. No command may come before the enable.
task automatic test_enable_after_enqueue();
  int recip[FAIR_CLASSES];
  int port_of[3];
  start_block();
  keep_decisions = 1'b1;
  for (int s = 0; s < 3; s++) for (int n = 0; n < 2; n++) u_qm.store(s * CLASSES, 200);
  while (u_qm.waiting() != 0 || enq_valid) @(posedge clk);
  repeat (100) @(posedge clk);

  foreach (recip[c]) recip[c] = 1536;
  cfg_profile(0, recip);
  for (int s = 0; s < 3; s++) begin
    cfg_port(s + 1, RATE_25G, 500);
    cfg_group(16 * (s + 1) + 1, 256);
    cfg_sub(s, 16 * (s + 1) + 1, 1000);
    port_of[s] = s + 1;
  end
  commit();
  repeat (ORDER_QUIET_CYCLES) @(posedge clk);
  if (decisions.size() != 0)
    tb_fail($sformatf("%0d commands before SCHED_ENABLE rose", decisions.size()));
  sched_enable(1'b1);
  wait_drain(20000);

  foreach (decisions[d]) begin
    int sub;
    sub = decisions[d].queue / CLASSES;
    if (sub < 3 && decisions[d].port != port_of[sub])
      tb_fail($sformatf(
              "queue %0d commanded on port %0d, expected port %0d",
              decisions[d].queue,
              decisions[d].port,
              port_of[sub]
              ));
  end
  if (decisions.size() != 6) tb_fail($sformatf("%0d commands for 6 frames", decisions.size()));
endtask

// -----------------------------------------------------------------------------
// Commit moving a backlogged subscriber
// -----------------------------------------------------------------------------

localparam int MOVE_SUB = 0;
localparam int MOVE_TO_GROUP = 16;

// The interface gives no bound for a backlogged subscriber that a commit
// moves to reach its new group, so its commands are held to the new port
// from this many cycles after COMMIT_DONE.
localparam int MOVE_BOUND_CYCLES = 4096;

// Ports 0 and 1 at 25 Gb/s. Subscribers 0 and 1 share group 0 on port 0 and
// subscriber 2 is alone in group 16 on port 1, class 2 of each kept at four
// frames. Under traffic a commit moves subscriber 0 to group 16. Every
// command of it decided more than the bound after COMMIT_DONE must name
// port 1, and every frame must be commanded exactly once.
task automatic test_commit_group_move();
  int     queues   [$];
  longint moved_at;
  int     after;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_25G, 500);
  cfg_group(0, 256);
  cfg_group(MOVE_TO_GROUP, 256);
  cfg_sub(0, 0, 1500);
  cfg_sub(1, 0, 1500);
  cfg_sub(2, MOVE_TO_GROUP, 1500);
  commit();
  keep_decisions = 1'b1;
  queues_of('{0, 1, 2}, 8'h04, queues);
  sched_enable(1'b1);

  fork
    begin
      fork
        refill(queues, 4, 64'd1 << 40, 64, 1500);
        begin
          repeat (3000) @(posedge clk);
          cfg_sub(MOVE_SUB, MOVE_TO_GROUP, 1500);
          commit();
          moved_at = cycle + MOVE_BOUND_CYCLES + DECIDE_LATENCY;
          ref_model.allow_port_until(MOVE_SUB, 0, moved_at);
          repeat (MOVE_BOUND_CYCLES + 4000) @(posedge clk);
        end
      join_any
      disable fork;
    end
  join
  wait_drain(100000);

  after = 0;
  foreach (decisions[d]) begin
    if (decisions[d].queue / CLASSES != MOVE_SUB || decisions[d].cycle <= moved_at) continue;
    after++;
    if (decisions[d].port != MOVE_TO_GROUP / GROUPS_PER_PORT_MAX)
      tb_fail($sformatf(
              "moved queue %0d commanded on port %0d at cycle %0d",
              decisions[d].queue,
              decisions[d].port,
              decisions[d].cycle
              ));
  end
  measure("moved_sub_commands", real'(after), "commands", "> 0, all on port 1");
  if (after == 0) tb_fail("the moved subscriber was never served after the bound");
  if (u_qm.count_enqueued != u_qm.count_dequeued)
    tb_fail($sformatf("%0d frames enqueued, %0d dequeued", u_qm.count_enqueued, u_qm.count_dequeued
            ));
endtask

// -----------------------------------------------------------------------------
// Forward steps of the time of day
// -----------------------------------------------------------------------------

// A port that was decided just before a step may still be in its update
// pass, which Section 4.3 of the interface bounds by the 11.42-cycle line
// rate (12 cycles). Four ready ports then share one decision every two
// cycles (8), and the command leaves within 6 cycles of the decision.
localparam int STEP_PORTS = 4;
localparam int STEP_BOUND_CYCLES = 12 + 2 * STEP_PORTS + DECIDE_LATENCY;
localparam int STEP_WATCH_CYCLES = 3000;

task automatic tod_step_watch(input longint step_ns, input int queues[$], output int worst);
  longint earlier    [STEP_PORTS];
  int     owed       [STEP_PORTS];
  int     taken      [STEP_PORTS];
  int     pending;
  longint step_cycle;
  @(negedge clk);
  u_tod.set_time_ns(u_tod.now_ps() / 1000 + step_ns);
  step_cycle = cycle;
  for (int p = 0; p < STEP_PORTS; p++) begin
    earlier[p] = ref_model.port_decisions[p];
    owed[p] = 0;
    taken[p] = -1;
  end
  pending = STEP_PORTS;
  for (int n = 0; n < STEP_WATCH_CYCLES && pending > 0; n++) begin
    @(negedge clk);
    for (int p = 0; p < STEP_PORTS; p++) begin
      bit servable;
      if (taken[p] >= 0) continue;
      if (ref_model.port_decisions[p] != earlier[p]) begin
        taken[p] = int'(cycle - step_cycle);
        pending--;
        continue;
      end
      servable = 1'b0;
      foreach (queues[i])
      if (queues[i] / CLASSES / 2 == p && order_queue_servable(queues[i])) servable = 1'b1;
      if (servable) owed[p]++;
    end
  end

  worst = 0;
  for (int p = 0; p < STEP_PORTS; p++) begin
    if (taken[p] < 0)
      tb_fail($sformatf(
              "port %0d: no decision in %0d cycles after a %0d ns step, backlogged for %0d of them",
              p,
              STEP_WATCH_CYCLES,
              step_ns,
              owed[p]
              ));
    else if (owed[p] > STEP_BOUND_CYCLES)
      tb_fail($sformatf(
              "port %0d: first decision %0d cycles after a %0d ns step, servable for %0d, bound %0d",
              p,
              taken[p],
              step_ns,
              owed[p],
              STEP_BOUND_CYCLES
              ));
    if (taken[p] < 0) worst = STEP_WATCH_CYCLES;
    else if (taken[p] > worst) worst = taken[p];
  end
endtask

// Ports 0 to 3 at 25 Gb/s, lead window 500 ns, one group of two subscribers
// on each (DWRR on even ports, WF2Q+ on odd ones), class 2 of every
// subscriber kept at four frames of 64 to 1,500 bytes. The time of day steps
// forward by 1 ms, 3 ms and 2.5 s, 3,000 cycles apart.
task automatic test_tod_step();
  int     subs  [$];
  int     queues[$];
  longint steps [3] = '{64'd1_000_000, 64'd3_000_000, 64'd2_500_000_000};
  int     worst;
  start_block();
  cfg_equal_profile(0);
  for (int p = 0; p < STEP_PORTS; p++) begin
    cfg_port(p, RATE_25G, 500);
    cfg_group(p * GROUPS_PER_PORT_MAX, 256, p % 2 == 1, p);
    for (int k = 0; k < 2; k++) begin
      cfg_sub(2 * p + k, p * GROUPS_PER_PORT_MAX, 1500, 0, 512);
      subs.push_back(2 * p + k);
    end
  end
  commit();
  queues_of(subs, 8'h04, queues);
  sched_enable(1'b1);

  fork
    begin
      fork
        refill(queues, 4, 64'd1 << 40, 64, 1500);
        begin
          repeat (2000) @(posedge clk);
          foreach (steps[i]) begin
            tod_step_watch(steps[i], queues, worst);
            measure($sformatf("step%0d_first_decision", i + 1), real'(worst), "cycles", $sformatf(
                    "<= %0d while servable", STEP_BOUND_CYCLES));
            repeat (STEP_WATCH_CYCLES) @(posedge clk);
          end
        end
      join_any
      disable fork;
    end
  join
  wait_drain(200000);
endtask

// -----------------------------------------------------------------------------
// Port shares
// -----------------------------------------------------------------------------

localparam int SHARE_WINDOW = 2000;
localparam int SHARE_FRAMES = 64;
localparam real SHARE_FLOOR = 0.75;

// All 16 ports at 25 Gb/s with a 2,000 ns lead window, one DWRR group of two
// subscribers each, 64 frames of 64 bytes preloaded in class 2 of every
// queue. Every port stays backlogged and within its lead window, so each
// must get at least three quarters of an equal share of the decisions.
task automatic test_port_share_pullup();
  int     ports      [        $];
  int     subs       [        $];
  int     counts     [PORTS_MAX];
  longint bytes;
  longint from_cycle;
  int     total;
  for (int p = 0; p < PORTS_MAX; p++) ports.push_back(p);
  start_block();
  cfg_equal_profile(0);
  cfg_ports(ports, RATE_25G, 2000);
  spread_subs(ports, 1, 2, 1500, subs);
  commit();
  keep_decisions = 1'b1;
  load_frames(subs, 8'h04, SHARE_FRAMES, 64, 64);
  while (u_qm.waiting() != 0 || enq_valid) @(posedge clk);
  sched_enable(1'b1);
  wait_decisions(1, 2000);
  from_cycle = cycle;
  repeat (SHARE_WINDOW) @(posedge clk);

  total = 0;
  foreach (ports[i]) begin
    counts[i] = decisions_between(ports[i], from_cycle, from_cycle + SHARE_WINDOW, bytes);
    total += counts[i];
  end
  measure("decisions_per_cycle", real'(total) / SHARE_WINDOW, "", "0.5");
  foreach (ports[i]) begin
    measure($sformatf("port%0d_decisions", ports[i]), real'(counts[i]), "", $sformatf(
            ">= %0.1f", SHARE_FLOOR * total / PORTS_MAX));
    if (real'(counts[i]) < SHARE_FLOOR * total / PORTS_MAX)
      tb_fail($sformatf(
              "port %0d got %0d of %0d decisions in %0d cycles while ready",
              ports[i],
              counts[i],
              total,
              SHARE_WINDOW
              ));
  end
  wait_drain(200000);
endtask

// Port 0 at 25 Gb/s with the widest lead window. Group A (reciprocal weight
// 512) holds a 3,010-byte frame and then 100-byte frames, groups B and C
// (1,024 each) hold 150-byte frames, one subscriber and one queue each, all
// stored before the scheduler starts. The model replays the port's WF2Q+
// choice of every decision.
task automatic test_port_stale_vtime();
  int groups[3] = '{0, 1, 2};
  int recips[3] = '{512, 1024, 1024};
  start_block();
  cfg_equal_profile(0);
  cfg_port(0, RATE_25G, 65535);
  foreach (groups[i]) begin
    cfg_group(groups[i], recips[i]);
    cfg_sub(i, groups[i], 10000);
  end
  commit();
  foreach (groups[i]) ref_model.replay_add(groups[i], i * CLASSES + 2);
  keep_decisions = 1'b1;
  fast_responses();
  u_qm.store(2, 3010);
  for (int n = 0; n < 60; n++) u_qm.store(2, 100);
  for (int n = 0; n < 40; n++) begin
    u_qm.store(CLASSES + 2, 150);
    u_qm.store(2 * CLASSES + 2, 150);
  end
  while (u_qm.waiting() != 0 || enq_valid) @(posedge clk);
  sched_enable(1'b1);
  wait_drain(100000);
  measure("port0_replayed_decisions", real'(ref_model.replay_count[0]), "", "141");
  measure("port0_replay_errors", real'(ref_model.replay_errors), "", "0");
  if (ref_model.replay_count[0] != 141)
    tb_fail($sformatf("%0d decisions replayed, 141 frames sent", ref_model.replay_count[0]));
endtask

// -----------------------------------------------------------------------------
// Gated openings
// -----------------------------------------------------------------------------

localparam int OPEN_LEAD_NS = 100;
localparam int OPEN_LATENCY_NS = 100;
localparam int OPEN_GATE_LEAD_NS = 300;
localparam longint OPEN_CYCLE_NS = 2000;
localparam logic [15:0] OPEN_REG_CHARGES = 16'h02DC;

// Every port runs one list from one base time: class 3 open for 1 us, then
// every class closed for 1 us. Class 3 of every subscriber is kept at two
// 200-byte frames. SHAPER_CHARGES must equal the decisions counted by the
// model, and the shaper's checker must stay silent.
task automatic test_gate_sixteen_charge();
  int                ports   [$];
  int                subs    [$];
  int                queues  [$];
  int                turns;
  gate_list_t        list;
  longint            base_ns;
  logic       [31:0] charges;
  turns = plusarg_int("turns", 6);
  for (int p = 0; p < PORTS_MAX; p++) ports.push_back(p);
  start_block();
  cfg_equal_profile(0);
  foreach (ports[i]) order_cfg_port(ports[i], RATE_25G, OPEN_LEAD_NS, OPEN_LATENCY_NS);
  spread_subs(ports, 1, 1, 1500, subs);
  commit();
  keep_decisions = 1'b1;
  queues_of(subs, 8'h08, queues);
  reg_write(UC3_REG_GATE_LEAD, 32'(OPEN_GATE_LEAD_NS));
  list.gates      = '{8'h08, 8'h00};
  list.interval   = '{1000, 1000};
  list.cycle_time = OPEN_CYCLE_NS;
  base_ns         = many_base_ns(ports.size());
  sched_enable(1'b1);

  // traffic runs before the lists take over, so every port is backlogged at
  // the takeover and at the first opening
  fork
    begin
      fork
        refill(queues, 2, 64'd1 << 40, 200, 200);
        begin
          gate_start_ports(ports, list, base_ns);
          while (longint'(tod_ns) < base_ns + turns * OPEN_CYCLE_NS) @(posedge clk);
        end
      join_any
      disable fork;
    end
  join
  wait_drain(100000);
  repeat (64) @(posedge clk);

  reg_read(OPEN_REG_CHARGES, charges);
  measure("shaper_charges", real'(charges), "", $sformatf("%0d decisions", ref_model.dequeued));
  if (longint'(charges) != ref_model.dequeued)
    tb_fail($sformatf("SHAPER_CHARGES %0d for %0d decisions", charges, ref_model.dequeued));
endtask

// Ports 0 to 5 at 25 Gb/s run one list from one base time: class 3 open for
// 1 us, class 4 for 0.6 us, every class closed for 0.4 us. One group per
// port (DWRR and WF2Q+ in turn) of one subscriber, classes 3 and 4 kept at
// three frames of 64 to 1,500 bytes. Around every opening 64-byte frames are
// offered one a cycle to two ports held by XOFF, so the enqueue lane is full
// while the six classes start. Each class must start within 8 cycles of the
// first cycle in which the time of day plus the transmit latency has reached
// its opening.
localparam int SIX_PORTS = 6;
localparam int SIX_FILL_PORTS = 2;
localparam longint SIX_CLASS4_NS = 1000;
localparam longint SIX_FILL_AHEAD_NS = 60;
localparam longint SIX_FILL_AFTER_NS = 40;

typedef struct {
  longint open_ns;
  longint open_cycle;
  int     cls;
  bit     owed[SIX_PORTS];
} six_opening_t;

task automatic six_fill(input int fill[$], input longint base_ns, input int turns);
  for (int turn = 1; turn <= turns; turn++) begin
    for (int half = 0; half < 2; half++) begin
      longint open_ns;
      int     n;
      open_ns = base_ns + turn * OPEN_CYCLE_NS + half * SIX_CLASS4_NS;
      while (longint'(tod_ns) + OPEN_LATENCY_NS < open_ns - SIX_FILL_AHEAD_NS) @(negedge clk);
      for (int p = 0; p < SIX_FILL_PORTS; p++) u_mac.xoff_force[SIX_PORTS+p] = 1'b1;
      n = 0;
      while (longint'(tod_ns) + OPEN_LATENCY_NS < open_ns + SIX_FILL_AFTER_NS) begin
        if (u_qm.waiting() < 2) u_qm.store(fill[n%fill.size()], 64);
        n++;
        @(negedge clk);
      end
      for (int p = 0; p < SIX_FILL_PORTS; p++) u_mac.xoff_force[SIX_PORTS+p] = 1'b0;
    end
  end
endtask

task automatic six_watch(input longint base_ns, input int turns, input int queues[$],
                         ref six_opening_t openings[$]);
  for (int turn = 1; turn <= turns; turn++) begin
    for (int half = 0; half < 2; half++) begin
      six_opening_t o;
      o.open_ns = base_ns + turn * OPEN_CYCLE_NS + half * SIX_CLASS4_NS;
      o.cls     = half ? 4 : 3;
      while (longint'(tod_ns) + OPEN_LATENCY_NS < o.open_ns) @(negedge clk);
      o.open_cycle = cycle;
      for (int p = 0; p < SIX_PORTS; p++) o.owed[p] = order_queue_servable(p * CLASSES + o.cls);
      openings.push_back(o);
    end
  end
endtask

task automatic test_gate_six_enqueues();
  int           ports   [$];
  int           subs    [$];
  int           queues  [$];
  int           fill    [$];
  int           turns;
  int           checked;
  int           worst;
  gate_list_t   list;
  longint       base_ns;
  six_opening_t openings[$];
  turns = plusarg_int("turns", 12);
  for (int p = 0; p < SIX_PORTS; p++) ports.push_back(p);
  start_block();
  cfg_equal_profile(0);
  foreach (ports[i]) begin
    order_cfg_port(ports[i], RATE_25G, OPEN_LEAD_NS, OPEN_LATENCY_NS);
    cfg_group(ports[i] * GROUPS_PER_PORT_MAX, 256, i % 2 == 1, i);
    cfg_sub(ports[i], ports[i] * GROUPS_PER_PORT_MAX, 1500);
    subs.push_back(ports[i]);
  end
  for (int p = 0; p < SIX_FILL_PORTS; p++) begin
    cfg_port(SIX_PORTS + p, RATE_25G, 500);
    cfg_group((SIX_PORTS + p) * GROUPS_PER_PORT_MAX, 256);
    cfg_sub(SIX_PORTS + p, (SIX_PORTS + p) * GROUPS_PER_PORT_MAX, 1500);
    fill.push_back((SIX_PORTS + p) * CLASSES + 2);
  end
  commit();
  keep_decisions = 1'b1;
  queues_of(subs, 8'h18, queues);
  ref_model.gate_start_check_en = 1'b1;
  reg_write(UC3_REG_GATE_LEAD, 32'(OPEN_GATE_LEAD_NS));
  list.gates      = '{8'h08, 8'h10, 8'h00};
  list.interval   = '{1000, 600, 400};
  list.cycle_time = OPEN_CYCLE_NS;
  base_ns         = many_base_ns(ports.size());
  gate_start_ports(ports, list, base_ns);
  sched_enable(1'b1);

  fork
    begin
      fork
        refill(queues, 3, 64'd1 << 40, 64, 1500);
        begin
          fork
            six_fill(fill, base_ns, turns);
            six_watch(base_ns, turns, queues, openings);
          join
          while (longint'(tod_ns) < base_ns + (turns + 1) * OPEN_CYCLE_NS) @(posedge clk);
        end
      join_any
      disable fork;
    end
  join
  for (int p = 0; p < SIX_FILL_PORTS; p++) u_mac.xoff_force[SIX_PORTS+p] = 1'b0;
  wait_drain(200000);

  // first command of the class on each port after its opening
  checked = 0;
  worst   = 0;
  foreach (openings[o]) begin
    for (int p = 0; p < SIX_PORTS; p++) begin
      int delay;
      if (!openings[o].owed[p]) continue;
      delay = -1;
      foreach (decisions[d]) begin
        if (decisions[d].port != p || decisions[d].queue % CLASSES != openings[o].cls) continue;
        if (decisions[d].cycle < openings[o].open_cycle - 2) continue;
        delay = int'(decisions[d].cycle - openings[o].open_cycle);
        break;
      end
      checked++;
      if (delay < 0 || delay > GATE_START_CYCLES) begin
        tb_fail($sformatf(
                "port %0d started class %0d %0d cycles after its opening at %0d ns, bound %0d",
                p,
                openings[o].cls,
                delay,
                openings[o].open_ns,
                GATE_START_CYCLES
                ));
      end
      if (delay < 0) worst = 1 << 30;
      else if (delay > worst) worst = delay;
    end
  end
  measure("starts_checked", real'(checked), "starts", "> 0");
  measure("worst_start_after_opening", real'(worst), "cycles", $sformatf("<= %0d", GATE_START_CYCLES
          ));
  if (checked == 0) tb_fail("no start was owed at any opening");
endtask

`include "tb_top_tests_verify_a.svh"
