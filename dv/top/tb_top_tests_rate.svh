// =============================================================================
// tb_top_tests_rate.svh
// Top-level tests of lone-group line rate and shaped rates
// =============================================================================

task automatic run_test_rate(input string name, output bit found);
  found = 1'b1;
  case (name)
    "loop_dwrr_pair64":      test_loop_dwrr_pair64();
    "loop_dwrr_sixteen":     test_loop_dwrr_sixteen();
    "loop_dwrr_tiny_quanta": test_loop_dwrr_tiny_quanta();
    "loop_dwrr_1024":        test_loop_dwrr_1024();
    "loop_heap_96":          test_loop_heap_96();
    "shaped_heap_audit":     test_shaped_heap_audit();
    "dwrr_rekey_committed":  test_dwrr_rekey_committed();
    "shaped_drain":          test_shaped_drain();
    default:                 found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------

localparam int RATE_WARM_CYCLES = 2500;
localparam int RATE_WINDOW_CYCLES = 12000;
localparam real RATE_TOLERANCE = 0.01;
localparam int RATE_FRAME_MIN = 64;
localparam int RATE_FRAME_MAX = 160;
localparam real LOOP_IDLE_ALLOWED = 0.001;

// Tops each listed queue up to `high` frames once it holds fewer than `low`,
// until the time of day passes until_ns or the decisions reach until_dequeued
task automatic rate_keep(input int queues[$], input int low, input int high, input longint until_ns,
                         input longint until_dequeued, input int length_min, input int length_max);
  while (longint'(tod_ns) < until_ns && ref_model.dequeued < until_dequeued) begin
    @(posedge clk);
    if (u_qm.waiting() > 8) continue;
    foreach (queues[i]) begin
      int level;
      level = u_qm.held(queues[i]) + count_waiting(queues[i]);
      if (level < low)
        repeat (high - level) u_qm.store(queues[i], draw_length(length_min, length_max));
    end
  end
endtask

// Rate of one subscriber (or of every subscriber with group >= 0) over the
// decisions between two cycles, in Gb/s. As in the shaping analysis, the
// bits of every frame but the last are taken over the time from the first
// command to the last.
function automatic real rate_gbps(input int sub, input int group, input longint from_cycle,
                                  input longint to_cycle);
  longint first_cycle;
  longint last_cycle;
  longint bits;
  longint last_bits;
  first_cycle = -1;
  last_cycle  = -1;
  bits        = 0;
  last_bits   = 0;
  foreach (decisions[i]) begin
    if (decisions[i].cycle < from_cycle || decisions[i].cycle >= to_cycle) continue;
    if (group >= 0 ? decisions[i].group != group : decisions[i].queue / CLASSES != sub) continue;
    if (first_cycle < 0) first_cycle = decisions[i].cycle;
    last_cycle = decisions[i].cycle;
    last_bits  = 8 * longint'(decisions[i].length + WIRE_OVERHEAD_BYTES);
    bits += last_bits;
  end
  if (last_cycle <= first_cycle) return 0.0;
  return real'(bits - last_bits) / (real'(last_cycle - first_cycle) * real'(CLOCK_PS)) * 1000.0;
endfunction

// Share of the wire of one port left idle over `count` of its decisions
// after index `first`. The wire is rebuilt from the command cycles by the
// pacing rule: a frame starts at the end of the frame before it, or at its
// own command when the wire was already free.
function automatic real loop_wire_idle(input int port, input int first, input int count,
                                       input rate_e rate, output int taken, output longint span_ps);
  longint start_ps;
  longint wire_end_ps;
  longint idle_ps;
  longint command_ps;
  taken       = 0;
  start_ps    = -1;
  wire_end_ps = 0;
  idle_ps     = 0;
  for (int i = first; i < decisions.size() && taken < count; i++) begin
    if (decisions[i].port != port) continue;
    command_ps = decisions[i].cycle * CLOCK_PS;
    if (start_ps < 0) begin
      start_ps    = command_ps;
      wire_end_ps = command_ps;
    end
    if (command_ps > wire_end_ps) begin
      idle_ps += command_ps - wire_end_ps;
      wire_end_ps = command_ps;
    end
    wire_end_ps += wire_ps(decisions[i].length, rate);
    taken++;
  end
  span_ps = wire_end_ps - start_ps;
  if (span_ps <= 0) return 1.0;
  return real'(idle_ps) / real'(span_ps);
endfunction

// The wire of a lone backlogged group must never wait for a decision. The
// check starts at the group's first command, because the first decisions
// from idle must keep the line rate as well.
task automatic loop_check_wire(input int port, input int first, input int count, input string what);
  int     taken;
  longint span_ps;
  real    idle;
  idle = loop_wire_idle(port, first, count, RATE_25G, taken, span_ps);
  if (taken > 0)
    measure($sformatf("%0s_wire_cycles_per_decision", what),
            real'(span_ps) / real'(taken) / real'(CLOCK_PS), "cycles",
            "none, the idle share decides");
  measure($sformatf("%0s_wire_idle", what), idle, "of the wire", $sformatf(
          "<= %0.3f over %0d decisions", LOOP_IDLE_ALLOWED, count));
  if (taken < count || idle > LOOP_IDLE_ALLOWED)
    tb_fail($sformatf(
            "port %0d wire idle %0.4f over %0d decisions while backlogged", port, idle, taken));
endtask

// No AUDIT and no REBUILD record, with no fault planted
task automatic rate_check_no_audit();
  errlog_collect();
  measure("audit_records", real'(errlog_count[ERR_AUDIT]), "records", "0");
  measure("rebuild_records", real'(errlog_count[ERR_REBUILD]), "records", "0");
  if (errlog_count[ERR_AUDIT] != 0 || errlog_count[ERR_REBUILD] != 0)
    tb_fail($sformatf(
            "%0d AUDIT and %0d REBUILD records with no fault planted",
            errlog_count[ERR_AUDIT],
            errlog_count[ERR_REBUILD]
            ));
endtask

// -----------------------------------------------------------------------------
// Lone DWRR groups at line rate
// -----------------------------------------------------------------------------

// One DWRR group alone on port 0 at 25 Gb/s, class 2 of every subscriber
// preloaded with 64-byte frames
task automatic loop_dwrr_preloaded(input int subs_in_group, input int quantum, input int lead_ns,
                                   input int count);
  int subs[$];
  int per_queue;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, lead_ns);
  cfg_group(0, 256);
  cfg_sub_range(0, subs_in_group, 0, quantum);
  for (int s = 0; s < subs_in_group; s++) subs.push_back(s);
  commit();

  keep_decisions = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.max_len = 64;
  per_queue = (count + 2 * subs_in_group) / subs_in_group + 8;
  load_frames(subs, 8'h04, per_queue, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_decisions(count + 2, longint'(count) * 40 + 20000);
  check_line_rate(0, 0, count, "port0");
  loop_check_wire(0, 0, count, "port0");
  wait_drain(longint'(per_queue) * subs_in_group * 40 + 10000);
  run_fairness  = 1'b1;
  fairness_args = "--dwrr --dwrr-rounds --wf2q-classes";
endtask

// Two subscribers with a quantum of one frame: every turn ends in a walk
task automatic test_loop_dwrr_pair64();
  loop_dwrr_preloaded(2, 64, 32, plusarg_int("decisions", 200));
endtask

// Sixteen subscribers of quantum 300 with queues kept at 6 to 10 frames and
// slow responses, so heads come back at random cycles during the walks
task automatic test_loop_dwrr_sixteen();
  int subs  [$];
  int queues[$];
  int count;
  count = plusarg_int("decisions", 500);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 32);
  cfg_group(0, 256);
  cfg_sub_range(0, 16, 0, 300);
  for (int s = 0; s < 16; s++) subs.push_back(s);
  commit();

  keep_decisions = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.max_len = 64;
  u_qm.latency_min = 1;
  u_qm.latency_max = 24;
  queues_of(subs, 8'h04, queues);
  load_frames(subs, 8'h04, 10, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  fork
    rate_keep(queues, 6, 10, 64'd1 << 62, ref_model.dequeued + count + 100, 64, 64);
    wait_decisions(count + 2, longint'(count) * 40 + 20000);
  join
  check_line_rate(0, 0, count, "port0");
  loop_check_wire(0, 0, count, "port0");
  wait_drain(400000);
  run_fairness  = 1'b1;
  fairness_args = "--dwrr --dwrr-rounds";
endtask

// A quantum of zero is taken as one byte, so its row carries the reciprocal
// of one byte and the model is given one byte.
task automatic loop_tiny_sub(input int sub, input int quantum);
  sub_cfg_t row;
  row               = '0;
  row.group         = GROUP_W'(0);
  row.recip_weight  = RECIP_W'(256);
  row.quantum       = QUANTUM_W'(quantum);
  row.quantum_recip = QRECIP_W'(quantum_reciprocal(1));
  table_write(TBL_SUB_CFG, sub, IND_DATA_W'(row), $bits(sub_cfg_t));
  ref_model.set_sub(sub, 0, 256, 1, 0);
endtask

// Quanta of 0 and 1 byte with frames of 64 to 1,518 bytes. A lone group
// decides faster than any of these frames leaves the wire, and the port is
// ready 32 ns before its wire is free, so the pacing rule leaves no idle
// wire. LOOP_IDLE_ALLOWED covers the rounding of the lead window to whole
// nanoseconds.
task automatic test_loop_dwrr_tiny_quanta();
  int subs[$];
  int count;
  int per_queue;
  count = plusarg_int("decisions", 400);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 32);
  cfg_group(0, 256);
  for (int s = 0; s < 4; s++) begin
    loop_tiny_sub(s, s / 2);
    subs.push_back(s);
  end
  commit();

  // The model's deficit check credits one quantum a round and has no rule
  // for the empty rounds a quantum below the frame skips, so it stays off.
  keep_decisions = 1'b1;
  ref_model.max_len = 1518;
  per_queue = count / 4 + 8;
  load_frames(subs, 8'h04, per_queue, 64, 1518);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_decisions(count + 2, longint'(count) * 800 + 20000);
  loop_check_wire(0, 0, count, "port0");
  wait_drain(longint'(per_queue) * 4 * 800 + 20000);
endtask

// 1,023 subscribers of one 9,216-byte frame each and a sender of 64-byte
// frames activated last, all of quantum 64. The large senders need 144
// rounds before any can send, so the sender has the port for its first 100
// frames but for the head already chosen. The lead window is the largest, so
// the large head's wire time does not hold the decisions behind it.
localparam int LOOP_1024_SENDER = 1023;

task automatic test_loop_dwrr_1024();
  int     count;
  int     first;
  int     sender_queue;
  int     jumbo_before;
  int     jumbo_during;
  int     taken;
  longint waited;
  count = plusarg_int("decisions", 100);
  sender_queue = LOOP_1024_SENDER * CLASSES + 2;
  start_block();
  cfg_equal_profile(0);
  cfg_port(0, RATE_25G, 65535);
  cfg_group(0, 256);
  cfg_sub_range(0, LOOP_1024_SENDER + 1, 0, 64);
  commit();
  keep_decisions = 1'b1;

  for (int s = 0; s < LOOP_1024_SENDER; s++) u_qm.store(s * CLASSES + 2, 9216);
  while (u_qm.waiting() != 0) @(posedge clk);
  repeat (40) @(posedge clk);
  for (int n = 0; n < count + 40; n++) u_qm.store(sender_queue, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  repeat (40) @(posedge clk);
  sched_enable(1'b1);

  waited = 0;
  while (ref_model.port_decisions[0] < count + 2 && waited < longint'(count) * 60 + 20000) begin
    @(posedge clk);
    waited++;
  end

  first = -1;
  jumbo_before = 0;
  jumbo_during = 0;
  taken = 0;
  foreach (decisions[i]) begin
    if (decisions[i].port != 0) continue;
    if (decisions[i].queue == sender_queue) begin
      if (first < 0) first = i;
      taken++;
    end else if (first < 0) jumbo_before++;
    else if (taken < count) jumbo_during++;
  end
  measure("large_frames_before_sender", real'(jumbo_before), "frames", "<= 1");
  measure("large_frames_among_sender_frames", real'(jumbo_during), "frames", "0");
  if (first < 0) tb_fail("the sender was never served");
  else begin
    if (jumbo_before > 1)
      tb_fail($sformatf("%0d large frames went ahead of the sender", jumbo_before));
    if (jumbo_during != 0)
      tb_fail($sformatf("%0d large frames among the sender's first %0d", jumbo_during, count));
    check_line_rate(0, first, count, "sender");
  end

  // the large frames would take 3 ms to drain
  sched_enable(1'b0);
  repeat (200) @(posedge clk);
  apply_reset();
  wait_init_done();
endtask

// -----------------------------------------------------------------------------
// Lone WF2Q+ group of many children
// -----------------------------------------------------------------------------

// 96 subscribers of weights 1, 2 and 4 in turn, six 64-byte frames each
task automatic test_loop_heap_96();
  int recips[$];
  for (int s = 0; s < 96; s++) recips.push_back(uc1_large_recip(s, 96));
  heap_line_rate_case(recips, plusarg_int("frames", 6), 32, 1'b1);
endtask

// -----------------------------------------------------------------------------
// Shaped subscribers in a WF2Q+ group
// -----------------------------------------------------------------------------

// Port 2 at 10 Gb/s holds WF2Q+ group 32 of subscriber 16 (committed 8 Gb/s,
// no peak limit) and subscriber 17 (always excess), weights 512 each. The
// committed subscriber must receive at least 8 Gb/s and the port must stay
// busy, with no AUDIT record.
task automatic test_shaped_heap_audit();
  int     subs       [$];
  int     queues     [$];
  longint enabled;
  longint from_cycle;
  longint to_cycle;
  real    committed;
  real    port_rate;
  subs = '{16, 17};
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{2}, RATE_10G, 200);
  shape_profile(1, 8000, 2000, 0, 0);
  shape_profile(2, 0, 0, 0, 0);
  shape_group(2 * GROUPS_PER_PORT_MAX, 256, 1'b1, 0);
  shape_sub(16, 2 * GROUPS_PER_PORT_MAX, 512, 2048, 1);
  shape_sub(17, 2 * GROUPS_PER_PORT_MAX, 512, 2048, 2);
  commit();

  keep_decisions = 1'b1;
  ref_model.shaper_check_en = 1'b1;
  ref_model.max_len = RATE_FRAME_MAX;
  queues_of(subs, 8'h24, queues);
  sched_enable(1'b1);
  enabled    = cycle;
  from_cycle = enabled + RATE_WARM_CYCLES;
  to_cycle   = from_cycle + RATE_WINDOW_CYCLES;
  fork
    rate_keep(queues, 4, 6, 64'd1 << 62, 64'd1 << 62, RATE_FRAME_MIN, RATE_FRAME_MAX);
    errlog_poll(2000);
    while (cycle < to_cycle) @(posedge clk);
  join_any
  disable fork;
  wait_drain(100000);

  committed = rate_gbps(16, -1, from_cycle, to_cycle);
  port_rate = rate_gbps(-1, 2 * GROUPS_PER_PORT_MAX, from_cycle, to_cycle);
  measure("sub16_rate", committed, "Gb/s", $sformatf(">= %0.2f", 8.0 * (1.0 - RATE_TOLERANCE)));
  measure("sub17_rate", rate_gbps(17, -1, from_cycle, to_cycle), "Gb/s", "the rest of the port");
  measure("port2_rate", port_rate, "Gb/s", $sformatf(">= %0.2f", 10.0 * (1.0 - RATE_TOLERANCE)));
  if (committed < 8.0 * (1.0 - RATE_TOLERANCE))
    tb_fail($sformatf("subscriber 16 received %0.3f Gb/s against its committed 8", committed));
  if (port_rate < 10.0 * (1.0 - RATE_TOLERANCE))
    tb_fail($sformatf("port 2 ran at %0.3f Gb/s while both subscribers were backlogged", port_rate
            ));
  rate_check_no_audit();
  shape_report_tiers();
endtask

// -----------------------------------------------------------------------------
// Re-keys in DWRR groups and the drain of shaped subscribers
// -----------------------------------------------------------------------------

// Port 2 at 25 Gb/s holds DWRR group 32 of subscriber 16 (committed 1 Gb/s,
// peak 2 Gb/s) and unshaped subscriber 17, quantum 1,500 each. Subscriber 17
// is always committed, so subscriber 16 receives its committed rate and no
// excess.
task automatic test_dwrr_rekey_committed();
  int     subs      [$];
  int     queues    [$];
  int     nodes     [$];
  longint rates     [$];
  string  kinds     [$];
  longint start_ns;
  longint end_ns;
  int     window_us;
  subs = '{16, 17};
  window_us = plusarg_int("window_us", 28);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{2}, RATE_25G, 200);
  shape_profile(1, 1000, 4000, 2000, 4000);
  shape_group(2 * GROUPS_PER_PORT_MAX, 256, 1'b0, 0);
  shape_sub(16, 2 * GROUPS_PER_PORT_MAX, 256, 1500, 1);
  shape_sub(17, 2 * GROUPS_PER_PORT_MAX, 256, 1500, 0);
  commit();

  keep_decisions = 1'b1;
  ref_model.shaper_check_en = 1'b1;
  ref_model.max_len = RATE_FRAME_MAX;
  queues_of(subs, 8'h24, queues);
  sched_enable(1'b1);
  start_ns = longint'(tod_ns) + (longint'(RATE_WARM_CYCLES) * CLOCK_PS) / 1000;
  end_ns   = start_ns + longint'(window_us) * 1000;
  fork
    rate_keep(queues, 4, 6, end_ns + 1000, 64'd1 << 62, RATE_FRAME_MIN, RATE_FRAME_MAX);
    errlog_poll(2000);
  join_any
  disable fork;
  wait_drain(100000);

  nodes = '{16};
  rates = '{1000};
  kinds = '{"committed"};
  shape_targets(nodes, rates, kinds);
  shape_measure(start_ns, end_ns, window_us);
  shape_report_tiers();
  r2_4_rekey_counts();
endtask

// Five 25 Gb/s ports with shaped DWRR and WF2Q+ groups. Every shaped node
// has a peak (or committed) rate well below its port, so each must receive
// it within 1% while backlogged:
//   port 0: DWRR group 0, subscribers 0 (peak 2) and 1 (peak 5)
//   port 1: WF2Q+ group 16, subscribers 8 (peak 2) and 9 (peak 5)
//   port 2: DWRR group 32, subscriber 16 (committed 1) beside unshaped 17
//   port 3: DWRR group 48 of peak 4, subscribers 24 and 25
//   port 4: DWRR group 64, subscribers 32 (peak 3) and 33 (committed 2, no
//           peak limit)
// Once the traffic stops every frame must be commanded within the time its
// node needs at its own limit for what it holds, plus RATE_DRAIN_SLACK_NS
// for wheel slots and walks.
localparam longint RATE_DRAIN_SLACK_NS = 2000;
localparam int RATE_DRAIN_LIMIT = 30000;

task automatic test_shaped_drain();
  int     subs       [$];
  int     queues     [$];
  int     nodes      [$];
  longint rates      [$];
  string  kinds      [$];
  int     drain_nodes[9] [$];
  int     drain_mbps [9];
  longint start_ns;
  longint end_ns;
  longint stop_ns;
  longint bound_ns;
  longint drained_ns;
  longint waited;
  int     window_us;
  subs = '{0, 1, 8, 9, 16, 17, 24, 25, 32, 33};
  window_us = plusarg_int("window_us", 38);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3, 4}, RATE_25G, 200);
  shape_profile(1, 1000, 4000, 2000, 4000);
  shape_profile(2, 2000, 4000, 5000, 4000);
  shape_profile(3, 0, 0, 4000, 4000);
  shape_profile(4, 0, 0, 3000, 4000);
  shape_profile(5, 2000, 4000, 0, 0);

  shape_group(0, 256, 1'b0, 0);
  shape_sub(0, 0, 256, 1500, 1);
  shape_sub(1, 0, 256, 1500, 2);
  shape_group(GROUPS_PER_PORT_MAX, 256, 1'b1, 0);
  shape_sub(8, GROUPS_PER_PORT_MAX, 512, 1500, 1);
  shape_sub(9, GROUPS_PER_PORT_MAX, 512, 1500, 2);
  shape_group(2 * GROUPS_PER_PORT_MAX, 256, 1'b0, 0);
  shape_sub(16, 2 * GROUPS_PER_PORT_MAX, 256, 1500, 1);
  shape_sub(17, 2 * GROUPS_PER_PORT_MAX, 256, 1500, 0);
  shape_group(3 * GROUPS_PER_PORT_MAX, 256, 1'b0, 3);
  shape_sub(24, 3 * GROUPS_PER_PORT_MAX, 256, 1500, 0);
  shape_sub(25, 3 * GROUPS_PER_PORT_MAX, 256, 1500, 0);
  shape_group(4 * GROUPS_PER_PORT_MAX, 256, 1'b0, 0);
  shape_sub(32, 4 * GROUPS_PER_PORT_MAX, 256, 1500, 4);
  shape_sub(33, 4 * GROUPS_PER_PORT_MAX, 256, 1500, 5);
  commit();

  keep_decisions = 1'b1;
  ref_model.shaper_check_en = 1'b1;
  ref_model.max_len = RATE_FRAME_MAX;
  queues_of(subs, 8'h24, queues);
  sched_enable(1'b1);
  start_ns = longint'(tod_ns) + (longint'(RATE_WARM_CYCLES) * CLOCK_PS) / 1000;
  end_ns   = start_ns + longint'(window_us) * 1000;
  fork
    rate_keep(queues, 4, 6, end_ns + 2000, 64'd1 << 62, RATE_FRAME_MIN, RATE_FRAME_MAX);
    errlog_poll(2000);
  join_any
  disable fork;
  while (u_qm.waiting() != 0) @(posedge clk);
  stop_ns = longint'(tod_ns);

  // drain bound from what each node holds at the stop, at its own limit
  drain_nodes = '{'{0}, '{1}, '{8}, '{9}, '{16}, '{17}, '{24, 25}, '{32}, '{33}};
  drain_mbps  = '{2000, 5000, 2000, 5000, 2000, 25000, 4000, 3000, 25000};
  bound_ns    = 0;
  foreach (drain_nodes[n]) begin
    longint held_bits;
    held_bits = 0;
    for (int k = 0; k < drain_nodes[n].size(); k++)
    for (int c = 0; c < CLASSES; c++)
    held_bits += 8 * longint'(u_qm.held(
        drain_nodes[n][k] * CLASSES + c
    )) * (RATE_FRAME_MAX + WIRE_OVERHEAD_BYTES);
    if (held_bits * 1000 / drain_mbps[n] > bound_ns) bound_ns = held_bits * 1000 / drain_mbps[n];
  end
  bound_ns += RATE_DRAIN_SLACK_NS;

  waited = 0;
  while (u_qm.total_held() != 0 && waited < RATE_DRAIN_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  drained_ns = longint'(tod_ns) - stop_ns;
  measure("drain_time", real'(drained_ns), "ns", $sformatf("<= %0d", bound_ns));
  if (u_qm.total_held() != 0) begin
    for (int q = 0; q < NUM_SUBS * CLASSES; q++)
    if (u_qm.held(q) != 0)
      $display(
          "DRAIN %0s queue %0d holds %0d frames %0d ns after the stop",
          test_name,
          q,
          u_qm.held(
              q
          ),
          drained_ns
      );
    tb_fail($sformatf(
            "%0d frames never commanded in %0d cycles after the traffic stopped",
            u_qm.total_held(),
            RATE_DRAIN_LIMIT
            ));
    r2_4_rekey_counts();
    sched_enable(1'b0);
    repeat (200) @(posedge clk);
    apply_reset();
    wait_init_done();
    return;
  end
  if (drained_ns > bound_ns)
    tb_fail($sformatf(
            "the last frame was commanded %0d ns after the stop, bound %0d ns", drained_ns, bound_ns
            ));
  wait_drain(100000);

  nodes = '{0, 1, 8, 9, 16, 3 * GROUPS_PER_PORT_MAX, 32};
  rates = '{2000, 5000, 2000, 5000, 1000, 4000, 3000};
  kinds = '{"peak", "peak", "peak", "peak", "committed", "group_peak", "peak"};
  shape_targets(nodes, rates, kinds);
  shape_measure(start_ns, end_ns, window_us);
  shape_report_tiers();
  r2_4_rekey_counts();
endtask
