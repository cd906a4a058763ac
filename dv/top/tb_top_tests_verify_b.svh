// =============================================================================
// tb_top_tests_verify_b.svh
// Top-level tests of shaped groups, steps and withdrawals
// =============================================================================

task automatic run_test_verify_b(input string name, output bit found);
  found = 1'b1;
  case (name)
    "shaped_heap_pair":     test_shaped_heap_pair();
    "dwrr_rekey_no_head":   test_dwrr_rekey_no_head();
    "gate_withdraw_rehead": test_gate_withdraw_rehead();
    "shaped_accounting":    test_shaped_accounting();
    "uc4_heap_pair_200us":  test_uc4_heap_pair_200us();
    "tod_step_dwrr_shaped": test_tod_step_dwrr_shaped();
    "tod_step_gate_lists":  test_tod_step_gate_lists();
    "audit_ring_twice":     test_integ_uc2(UC2_RING_TWICE);
    "audit_ring_loop":      test_integ_uc2(UC2_RING_LOOP);
    "audit_ring_cross":     test_integ_uc2(UC2_RING_CROSS);
    "audit_heap_order":     test_integ_uc2(UC2_HEAP_KEYS);
    default:                found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Two shaped subscribers in a WF2Q+ group
// -----------------------------------------------------------------------------

localparam int PAIR_GROUP = GROUPS_PER_PORT_MAX;
localparam int PAIR_PEAK_MBPS = 2000;

// Port 1 at 25 Gb/s holds WF2Q+ group 16 of subscribers 8 and 9, weights 512
// each, both on profile 1 (committed 1 Gb/s, peak 2 Gb/s, bursts of 4,000
// bytes). The port can carry both peaks many times over, so each subscriber
// must receive its peak rate within 1% once its bursts are spent, with its
// committed frames ahead of the other's excess ones and no AUDIT record.
task automatic test_shaped_heap_pair();
  int     subs       [$];
  int     queues     [$];
  longint enabled;
  longint from_cycle;
  longint to_cycle;
  real    rate;
  subs = '{8, 9};
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{1}, RATE_25G, 200);
  shape_profile(1, 1000, 4000, PAIR_PEAK_MBPS, 4000);
  shape_group(PAIR_GROUP, 256, 1'b1, 0);
  shape_sub(8, PAIR_GROUP, 512, 2048, 1);
  shape_sub(9, PAIR_GROUP, 512, 2048, 1);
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

  foreach (subs[i]) begin
    rate = rate_gbps(subs[i], -1, from_cycle, to_cycle);
    measure($sformatf("sub%0d_rate", subs[i]), rate, "Gb/s", $sformatf(
            "%0.2f within %0.0f%%", real'(PAIR_PEAK_MBPS) / 1000.0, 100.0 * RATE_TOLERANCE));
    if (rate < real'(PAIR_PEAK_MBPS) / 1000.0 * (1.0 - RATE_TOLERANCE) ||
        rate > real'(PAIR_PEAK_MBPS) / 1000.0 * (1.0 + RATE_TOLERANCE))
      tb_fail($sformatf(
              "subscriber %0d received %0.3f Gb/s against its peak of %0.1f",
              subs[i],
              rate,
              real'(PAIR_PEAK_MBPS) / 1000.0
              ));
  end
  rate_check_no_audit();
  shape_report_tiers();
endtask

// -----------------------------------------------------------------------------
// Re-keys of a DWRR group without a head
// -----------------------------------------------------------------------------

localparam int NOHEAD_GROUP = 2 * GROUPS_PER_PORT_MAX;
localparam int NOHEAD_SHAPED = 16;
localparam int NOHEAD_COMMITTED_MBPS = 1000;
localparam int NOHEAD_PEAK_MBPS = 2000;
localparam int NOHEAD_BURST = 1000;
localparam longint NOHEAD_WARM_NS = 12_000;
localparam longint NOHEAD_BUSY_NS = 30_000;
localparam longint NOHEAD_IDLE_NS = 8_000;
localparam longint NOHEAD_SETTLE_NS = 2_000;
localparam int NOHEAD_QUANTUM = 1500;
localparam int NOHEAD_PORT_MBPS = 25000;

// Longest wait of the shaped subscriber in a busy phase: one longest frame
// at its committed rate, the slack of a shaper return, and a visit of each
// unshaped subscriber, a quantum and one more frame of 64-byte frames
localparam longint NOHEAD_VISIT_NS =
    longint'(NOHEAD_QUANTUM + RATE_FRAME_MAX) * (RATE_FRAME_MIN + WIRE_OVERHEAD_BYTES) /
    RATE_FRAME_MIN * 8 * 1000 / NOHEAD_PORT_MBPS;
localparam longint NOHEAD_GAP_NS =
    longint'(RATE_FRAME_MAX + WIRE_OVERHEAD_BYTES) * 8 * 1000 / NOHEAD_COMMITTED_MBPS +
    SHAPER_RETURN_SLACK_NS + 2 * NOHEAD_VISIT_NS;

bit nohead_others_on;

// Tops a queue up to six frames once it holds fewer than four
function automatic void nohead_top_up(input int queue);
  int level;
  level = u_qm.held(queue) + count_waiting(queue);
  if (level >= 4) return;
  repeat (6 - level) u_qm.store(queue, draw_length(RATE_FRAME_MIN, RATE_FRAME_MAX));
endfunction

// The shaped subscriber's queues are kept all the time and the unshaped
// ones only while they are switched on
task automatic nohead_keep(input int shaped[$], input int others[$]);
  forever begin
    @(posedge clk);
    if (u_qm.waiting() > 8) continue;
    foreach (shaped[i]) nohead_top_up(shaped[i]);
    if (nohead_others_on) foreach (others[i]) nohead_top_up(others[i]);
  end
endtask

task automatic nohead_wait_ns(input longint until_ns);
  while (longint'(tod_ns) < until_ns) @(posedge clk);
endtask

// Port 2 at 25 Gb/s holds DWRR group 32 of subscriber 16 (committed 1 Gb/s,
// peak 2 Gb/s, bursts of 1,000 bytes) and unshaped subscribers 17 and 18,
// quantum 1,500 each. Subscriber 16 stays backlogged from the enable on.
// Subscribers 17 and 18 are backlogged in busy phases of 30 us and idle in
// the phases between, where subscriber 16 is alone in its group and waits
// on the shaper's wheel between frames, so its committed tokens come back
// while the group has no head. In a busy phase subscribers 17 and 18 are
// committed, so subscriber 16 may be served only on committed tokens, and it
// must receive its committed rate within 1% over each busy phase (less its
// first 2 us), never waiting longer than NOHEAD_GAP_NS. Re-keys must be
// sent while subscriber 16 is alone, every re-key sent must be applied, and
// every frame must be commanded once the traffic stops.
task automatic test_dwrr_rekey_no_head();
  int     subs         [$];
  int     shaped       [$];
  int     others       [$];
  longint from_cycle   [$];
  longint to_cycle     [$];
  longint alone_rekeys;
  longint stop_ns;
  longint bound_ns;
  longint drained_ns;
  longint waited;
  longint held_bits;
  real    rate;
  real    error;
  real    worst;
  longint worst_gap;
  int     turns;
  turns = plusarg_int("turns", 3);
  subs  = '{16, 17, 18};
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{2}, RATE_25G, 200);
  shape_profile(1, NOHEAD_COMMITTED_MBPS, NOHEAD_BURST, NOHEAD_PEAK_MBPS, NOHEAD_BURST);
  shape_group(NOHEAD_GROUP, 256, 1'b0, 0);
  shape_sub(16, NOHEAD_GROUP, 256, NOHEAD_QUANTUM, 1);
  shape_sub(17, NOHEAD_GROUP, 256, NOHEAD_QUANTUM, 0);
  shape_sub(18, NOHEAD_GROUP, 256, NOHEAD_QUANTUM, 0);
  commit();

  keep_decisions = 1'b1;
  ref_model.shaper_check_en = 1'b1;
  ref_model.max_len = RATE_FRAME_MAX;
  queues_of('{NOHEAD_SHAPED}, 8'h24, shaped);
  queues_of('{17, 18}, 8'h24, others);
  nohead_others_on = 1'b0;
  sched_enable(1'b1);
  alone_rekeys = 0;
  fork
    nohead_keep(shaped, others);
    errlog_poll(2000);
    begin
      longint phase_ns;
      logic [31:0] sent_before;
      logic [31:0] sent_after;
      phase_ns = longint'(tod_ns) + NOHEAD_WARM_NS;
      nohead_wait_ns(phase_ns);
      for (int turn = 0; turn < turns; turn++) begin
        nohead_others_on = 1'b1;
        nohead_wait_ns(phase_ns + NOHEAD_SETTLE_NS);
        from_cycle.push_back(cycle);
        phase_ns += NOHEAD_BUSY_NS;
        nohead_wait_ns(phase_ns);
        to_cycle.push_back(cycle);
        nohead_others_on = 1'b0;

        // the re-keys sent while subscriber 16 is alone in its group
        nohead_wait_ns(phase_ns + NOHEAD_SETTLE_NS);
        reg_read(REG_SHAPER_REKEYS, sent_before);
        phase_ns += NOHEAD_IDLE_NS;
        nohead_wait_ns(phase_ns);
        reg_read(REG_SHAPER_REKEYS, sent_after);
        alone_rekeys += longint'(sent_after - sent_before);
      end
    end
  join_any
  disable fork;

  // drain bound: the unshaped frames at the port's rate, then the shaped
  // ones at subscriber 16's peak
  while (u_qm.waiting() != 0) @(posedge clk);
  stop_ns  = longint'(tod_ns);
  bound_ns = RATE_DRAIN_SLACK_NS;
  foreach (subs[i]) begin
    held_bits = 0;
    for (int c = 0; c < CLASSES; c++) held_bits += 8 * longint'(u_qm.held(subs[i] * CLASSES + c));
    held_bits *= RATE_FRAME_MAX + WIRE_OVERHEAD_BYTES;
    bound_ns += held_bits * 1000 / (subs[i] == NOHEAD_SHAPED ? NOHEAD_PEAK_MBPS : NOHEAD_PORT_MBPS);
  end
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
  end else if (drained_ns > bound_ns) begin
    tb_fail($sformatf(
            "the last frame was commanded %0d ns after the stop, bound %0d ns", drained_ns, bound_ns
            ));
  end
  wait_drain(100000);

  // committed rate and longest wait over each busy phase
  worst = 0.0;
  worst_gap = 0;
  foreach (from_cycle[i]) begin
    longint previous;
    longint gap;
    previous = from_cycle[i];
    gap = 0;
    foreach (decisions[d]) begin
      if (decisions[d].queue / CLASSES != NOHEAD_SHAPED) continue;
      if (decisions[d].cycle < from_cycle[i] || decisions[d].cycle >= to_cycle[i]) continue;
      if (decisions[d].cycle - previous > gap) gap = decisions[d].cycle - previous;
      previous = decisions[d].cycle;
    end
    if (to_cycle[i] - previous > gap) gap = to_cycle[i] - previous;
    gap = gap * CLOCK_PS / 1000;
    if (gap > worst_gap) worst_gap = gap;
    if (gap > NOHEAD_GAP_NS)
      tb_fail($sformatf(
              "busy phase %0d: subscriber 16 went %0d ns without a command, bound %0d ns",
              i,
              gap,
              NOHEAD_GAP_NS
              ));
    rate  = rate_gbps(NOHEAD_SHAPED, -1, from_cycle[i], to_cycle[i]);
    error = rate / (real'(NOHEAD_COMMITTED_MBPS) / 1000.0) - 1.0;
    if (error < 0.0) error = -error;
    if (error > worst) worst = error;
    measure($sformatf("busy%0d_sub16_rate", i), rate, "Gb/s", $sformatf(
            "%0.2f within %0.0f%%", real'(NOHEAD_COMMITTED_MBPS) / 1000.0, 100.0 * RATE_TOLERANCE));
    if (error > RATE_TOLERANCE)
      tb_fail($sformatf(
              "busy phase %0d: subscriber 16 received %0.3f Gb/s against its committed %0.1f",
              i,
              rate,
              real'(NOHEAD_COMMITTED_MBPS) / 1000.0
              ));
  end
  measure("committed_worst_error", 100.0 * worst, "%", $sformatf("<= %0.1f", 100.0 * RATE_TOLERANCE
          ));
  measure("busy_longest_wait", real'(worst_gap), "ns", $sformatf("<= %0d", NOHEAD_GAP_NS));
  measure("rekeys_sent_alone", real'(alone_rekeys), "re-keys", "> 0");
  if (alone_rekeys == 0) tb_fail("no re-key was sent while subscriber 16 was alone in its group");
  shape_report_tiers();
  r2_4_rekey_counts();
endtask

// -----------------------------------------------------------------------------
// Armed command withdrawn with backlog, activations and re-heads in the lead
// -----------------------------------------------------------------------------

localparam byte WITHDRAW_OPEN_GATES = 8'h8F;
localparam longint WITHDRAW_CYCLE_NS = 10_000;
localparam longint WITHDRAW_CLOSED_NS = 5_000;
localparam int WITHDRAW_TIMINGS = 6;
localparam longint WITHDRAW_PAUSE_AHEAD_NS[WITHDRAW_TIMINGS] = '{300, 20, 200, 40, 600, 80};
localparam int WITHDRAW_QUIET_CYCLES = 64;
localparam longint WITHDRAW_PAUSE_HELD_NS = 1_500;
localparam longint WITHDRAW_PULSE_AHEAD_NS = 1_700;
localparam longint WITHDRAW_PULSE_NS = 200;
localparam int WITHDRAW_SHORT_MAX = 128;
localparam int WITHDRAW_QUANTUM = 2000;

typedef struct {
  int     queue;
  longint stored_ns;
} withdraw_frame_t;

// Stores one short frame and notes it among the frames owed in the window
task automatic withdraw_store(input int queue, ref withdraw_frame_t owed[$]);
  u_qm.store(queue, draw_length(RATE_FRAME_MIN, WITHDRAW_SHORT_MAX));
  owed.push_back('{queue: queue, stored_ns: longint'(tod_ns)});
endtask

// Port 0 (10 Gb/s) runs a list in which classes 0 to 3 and 7 open together
// after 5 us with every gate closed. DWRR group 0 holds subscribers 0 to 3,
// quantum 2,000. In each turn a 1,522-byte class-7 frame of subscriber 0 is
// stored first while the gates are closed, so the port is armed with it in
// the lead of the opening, and subscribers 1 and 2 then take two short
// frames each in classes 2 and 3. During the lead subscriber 3 becomes
// backlogged in class 2, subscriber 0 takes a class-1 frame, subscriber 1 a
// class-0 frame and, two cycles before the pause, subscriber 2 one more
// class-3 frame. PFC pauses class 7 between 600 and 20 ns before the
// opening, so also just ahead of the armed decision 10 ns before it, and
// releases it 1.5 us after the opening. In the second round of turns class 7
// is also paused for 200 ns from 1.7 us before the opening, so subscriber 0
// is deferred, another subscriber's head is armed, and subscriber 0 returns
// while that command holds the group. The armed command must be withdrawn
// and its group returned to the choice, so every frame of the open classes
// is commanded while class 7 is still paused, the class-7 frame follows in
// the same window, and every frame is sent once. When the pause came at
// least 64 cycles before the opening the group's first command must come
// within 8 cycles of it. A later pause leaves the model owing no start, so
// that start is only reported.
task automatic test_gate_withdraw_rehead();
  int              subs          [$];
  int              turns;
  int              late;
  int              held;
  gate_list_t      list;
  longint          base_ns;
  longint          worst_ns;
  longint          late_pause_ns;
  withdraw_frame_t owed          [$];
  turns = plusarg_int("turns", 2 * WITHDRAW_TIMINGS);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_10G, MANY_LEAD_NS);
  spread_subs('{0}, 1, 4, WITHDRAW_QUANTUM, subs);
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = UC3_TAGGED_FRAME;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.gate_start_check_en = 1'b1;
  fast_responses();
  reg_write(UC3_REG_GATE_LEAD, 32'(MANY_LEAD_NS));
  list.gates      = '{8'h00, WITHDRAW_OPEN_GATES};
  list.interval   = '{WITHDRAW_CLOSED_NS, WITHDRAW_CYCLE_NS - WITHDRAW_CLOSED_NS};
  list.cycle_time = WITHDRAW_CYCLE_NS;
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
  late_pause_ns = -1;
  late = 0;
  held = 0;
  for (int turn = 1; turn <= turns; turn++) begin
    longint closed_ns;
    longint open_ns;
    longint release_ns;
    longint close_ns;
    longint pause_ns;
    longint ahead_ns;
    bit     owed_start;
    int     mark;
    int     first;
    int     gated;
    closed_ns  = base_ns + turn * WITHDRAW_CYCLE_NS;
    open_ns    = closed_ns + WITHDRAW_CLOSED_NS;
    release_ns = open_ns + WITHDRAW_PAUSE_HELD_NS;
    close_ns   = closed_ns + WITHDRAW_CYCLE_NS;
    ahead_ns   = WITHDRAW_PAUSE_AHEAD_NS[(turn - 1) % WITHDRAW_TIMINGS];
    pause_ns   = open_ns - ahead_ns;
    owed_start = ahead_ns * 1000 >= WITHDRAW_QUIET_CYCLES * CLOCK_PS;

    // the armed frame, then backlog of two other subscribers in open classes
    while (longint'(tod_ns) < closed_ns + 200) @(posedge clk);
    if (ref_model.backlog() != 0)
      tb_fail($sformatf("%0d frames left from the turn before", ref_model.backlog()));
    mark = decisions.size();
    owed.delete();
    u_qm.store(subs[0] * CLASSES + UC3_GATED_CLASS, UC3_TAGGED_FRAME);
    repeat (200) @(posedge clk);
    for (int n = 0; n < 2; n++) begin
      withdraw_store(subs[1] * CLASSES + 2, owed);
      withdraw_store(subs[2] * CLASSES + 3, owed);
    end

    // in the second round a pause pulse moves the arming off subscriber 0,
    // whose restore then arrives while another head is armed
    if (turn > WITHDRAW_TIMINGS) begin
      while (longint'(tod_ns) < open_ns - WITHDRAW_PULSE_AHEAD_NS) @(posedge clk);
      @(negedge clk);
      u_mac.pause_force[0][UC3_GATED_CLASS] = 1'b1;
      while (longint'(tod_ns) < open_ns - WITHDRAW_PULSE_AHEAD_NS + WITHDRAW_PULSE_NS)
      @(posedge clk);
      @(negedge clk);
      u_mac.pause_force[0][UC3_GATED_CLASS] = 1'b0;
    end

    // an activation and two re-heads while the group is locked by the arming
    while (longint'(tod_ns) < open_ns - 1200) @(posedge clk);
    for (int n = 0; n < 2; n++) withdraw_store(subs[3] * CLASSES + 2, owed);
    while (longint'(tod_ns) < open_ns - 900) @(posedge clk);
    withdraw_store(subs[0] * CLASSES + 1, owed);
    while (longint'(tod_ns) < open_ns - 600) @(posedge clk);
    withdraw_store(subs[1] * CLASSES + 0, owed);
    while (longint'(tod_ns) < pause_ns - 5) @(posedge clk);
    withdraw_store(subs[2] * CLASSES + 3, owed);

    // the armed class paused before its decision, released in the window
    while (longint'(tod_ns) < pause_ns) @(posedge clk);
    @(negedge clk);
    u_mac.pause_force[0][UC3_GATED_CLASS] = 1'b1;
    while (longint'(tod_ns) < release_ns) @(posedge clk);
    @(negedge clk);
    u_mac.pause_force[0][UC3_GATED_CLASS] = 1'b0;
    while (longint'(tod_ns) < close_ns - 200) @(posedge clk);
    repeat (2) @(negedge clk);

    // first command of the port after the opening
    first = -1;
    for (int d = mark; d < decisions.size() && d < uc3_command_ps.size(); d++) begin
      if (decisions[d].port != 0) continue;
      if (uc3_command_ps[d] / 1000 < open_ns - GATE_EDGE_SLACK_NS) begin
        tb_fail($sformatf(
                "turn %0d: queue %0d sent at %0d ns, before the opening at %0d ns",
                turn,
                decisions[d].queue,
                uc3_command_ps[d] / 1000,
                open_ns
                ));
        continue;
      end
      first = d;
      break;
    end
    if (first < 0) begin
      tb_fail($sformatf("turn %0d: no command in the window opening at %0d ns", turn, open_ns));
      late++;
      continue;
    end
    if (!owed_start) begin
      if (uc3_command_ps[first] / 1000 - open_ns > late_pause_ns)
        late_pause_ns = uc3_command_ps[first] / 1000 - open_ns;
    end else if (uc3_command_ps[first] / 1000 - open_ns > worst_ns) begin
      worst_ns = uc3_command_ps[first] / 1000 - open_ns;
    end
    if (owed_start && (uc3_command_ps[first] - open_ns * 1000) > UC3_START_CYCLES * CLOCK_PS) begin
      tb_fail($sformatf(
              "turn %0d: the first command (queue %0d) came %0d ns after the opening at %0d ns",
              turn,
              decisions[first].queue,
              uc3_command_ps[first] / 1000 - open_ns,
              open_ns
              ));
      late++;
    end

    // every owed frame while class 7 is paused, each exactly once
    foreach (owed[i]) begin
      int stored;
      int sent;
      int early;
      bit repeated;
      repeated = 1'b0;
      for (int k = 0; k < i; k++) if (owed[k].queue == owed[i].queue) repeated = 1'b1;
      if (repeated) continue;
      stored = 0;
      sent   = 0;
      early  = 0;
      foreach (owed[k]) if (owed[k].queue == owed[i].queue) stored++;
      for (int d = mark; d < decisions.size() && d < uc3_command_ps.size(); d++) begin
        if (decisions[d].queue != owed[i].queue) continue;
        sent++;
        if (uc3_command_ps[d] / 1000 < release_ns) early++;
      end
      if (sent != stored)
        tb_fail(
            $sformatf(
            "turn %0d: queue %0d sent %0d frames of %0d stored", turn, owed[i].queue, sent, stored
            ));
      if (early < stored) held += stored - early;
    end
    for (int d = mark; d < decisions.size() && d < uc3_command_ps.size(); d++) begin
      if (decisions[d].queue != subs[0] * CLASSES + UC3_GATED_CLASS) continue;
      if (uc3_command_ps[d] / 1000 < release_ns || uc3_command_ps[d] / 1000 >= close_ns)
        tb_fail($sformatf(
                "turn %0d: the class-7 frame was sent at %0d ns, outside %0d to %0d ns",
                turn,
                uc3_command_ps[d] / 1000,
                release_ns,
                close_ns
                ));
    end
    gated = 0;
    for (int d = mark; d < decisions.size(); d++)
    if (decisions[d].queue == subs[0] * CLASSES + UC3_GATED_CLASS) gated++;
    if (gated != 1)
      tb_fail($sformatf("turn %0d: the class-7 frame was sent %0d times in its window", turn, gated
              ));
  end
  wait_drain(200000);
  repeat (4) @(posedge clk);
  uc3_watch_on = 1'b0;
  measure("withdraw_worst_start_after_opening", real'(worst_ns), "ns", $sformatf(
          "<= %0.1f (%0d cycles)", real'(UC3_START_CYCLES * CLOCK_PS) / 1000.0, UC3_START_CYCLES));
  measure("late_pause_first_command", real'(late_pause_ns), "ns", "reported only");
  measure("late_turns", real'(late), "turns", "0");
  measure("frames_held_past_release", real'(held), "frames", "0");
  if (held != 0) tb_fail($sformatf("%0d frames of open classes waited for the paused class", held));
endtask

// -----------------------------------------------------------------------------
// Use case 4 heap pair over its own window
// -----------------------------------------------------------------------------

localparam longint HEAP_PAIR_WARM_NS = 50_000;
localparam longint HEAP_PAIR_WINDOW_NS = 200_000;

// The set-up of top_shaped_heap_pair, measured over the 200 us window of use
// case 4 after 50 us of warm-up. Port 1 at 25 Gb/s carries both peaks many
// times over, so subscribers 8 and 9 must each receive their 2 Gb/s peak
// within 1%, with committed before excess as the model checks it and no
// AUDIT or REBUILD record.
task automatic test_uc4_heap_pair_200us();
  int     subs       [$];
  int     queues     [$];
  longint from_cycle;
  longint to_cycle;
  real    rate;
  real    worst;
  subs = '{8, 9};
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{1}, RATE_25G, 200);
  shape_profile(1, 1000, 4000, PAIR_PEAK_MBPS, 4000);
  shape_group(PAIR_GROUP, 256, 1'b1, 0);
  shape_sub(8, PAIR_GROUP, 512, 2048, 1);
  shape_sub(9, PAIR_GROUP, 512, 2048, 1);
  commit();

  keep_decisions = 1'b1;
  ref_model.shaper_check_en = 1'b1;
  ref_model.max_len = RATE_FRAME_MAX;
  queues_of(subs, 8'h24, queues);
  sched_enable(1'b1);
  from_cycle = cycle + HEAP_PAIR_WARM_NS * 1000 / CLOCK_PS;
  to_cycle   = from_cycle + HEAP_PAIR_WINDOW_NS * 1000 / CLOCK_PS;
  fork
    rate_keep(queues, 4, 6, 64'd1 << 62, 64'd1 << 62, RATE_FRAME_MIN, RATE_FRAME_MAX);
    errlog_poll(2000);
    while (cycle < to_cycle) @(posedge clk);
  join_any
  disable fork;
  wait_drain(100000);

  worst = 0.0;
  foreach (subs[i]) begin
    real error;
    rate  = rate_gbps(subs[i], -1, from_cycle, to_cycle);
    error = rate / (real'(PAIR_PEAK_MBPS) / 1000.0) - 1.0;
    if (error < 0.0) error = -error;
    if (error > worst) worst = error;
    measure(
        $sformatf("sub%0d_rate", subs[i]), rate, "Gb/s", $sformatf(
        "%0.2f within %0.0f%% over 200 us", real'(PAIR_PEAK_MBPS) / 1000.0, 100.0 * RATE_TOLERANCE
        ));
    if (error > RATE_TOLERANCE)
      tb_fail($sformatf(
              "subscriber %0d received %0.3f Gb/s over 200 us against its peak of %0.1f",
              subs[i],
              rate,
              real'(PAIR_PEAK_MBPS) / 1000.0
              ));
  end
  measure("worst_rate_error", 100.0 * worst, "%", $sformatf("<= %0.1f", 100.0 * RATE_TOLERANCE));
  rate_check_no_audit();
  shape_report_tiers();
endtask

// -----------------------------------------------------------------------------
// Re-key and return accounting in shaped groups
// -----------------------------------------------------------------------------

localparam int ACCT_FRAME_MAX = 1518;
localparam longint ACCT_RUN_NS = 200_000;
localparam int ACCT_PORTS = 3;
localparam int ACCT_PORT_MBPS[ACCT_PORTS] = '{25000, 25000, 10000};
localparam int ACCT_QUANTUM = 2048;

// Profiles as committed and peak rates in Mb/s, each burst one maximum frame
// with its preamble and gap plus 2 us at its rate
localparam int ACCT_PROFILES = 4;
localparam int ACCT_COMMITTED_MBPS[ACCT_PROFILES] = '{1000, 2000, 500, 3000};
localparam int ACCT_PEAK_MBPS[ACCT_PROFILES] = '{2000, 5000, 1000, 6000};

// Subscriber, port and profile (0 for none) of each node
localparam int ACCT_NODES = 9;
localparam int ACCT_SUB[ACCT_NODES] = '{0, 1, 2, 8, 9, 10, 16, 17, 18};
localparam int ACCT_PORT[ACCT_NODES] = '{0, 0, 0, 1, 1, 1, 2, 2, 2};
localparam int ACCT_PROFILE[ACCT_NODES] = '{1, 2, 3, 1, 2, 4, 1, 4, 0};

// Bits a subscriber still holds, each frame with its preamble and gap
function automatic longint acct_held_bits(input int sub);
  longint bits;
  bits = 0;
  for (int c = 0; c < CLASSES; c++) begin
    int queue;
    queue = sub * CLASSES + c;
    for (int f = 0; f < ref_model.frames[queue].size(); f++)
    bits += 8 * longint'(ref_model.frames[queue][f].sched_lo + WIRE_OVERHEAD_BYTES);
  end
  return bits;
endfunction

// Three ports with one shaped group each, classes 2 and 5 of every
// subscriber kept at four to six frames of 64 to 1,518 bytes for 200 us:
//   port 0 (25 Gb/s): DWRR group 0, subscribers 0, 1 and 2 on profiles 1 to 3
//   port 1 (25 Gb/s): WF2Q+ group 16, subscribers 8, 9 and 10 on profiles 1,
//                     2 and 4, weights of one third
//   port 2 (10 Gb/s): DWRR group 32, subscribers 16 and 17 on profiles 1 and
//                     4 beside subscriber 18 without a profile
// The peaks of ports 0 and 1 sum to well below the port, so their
// subscribers turn excess and are re-keyed in both engines. On port 2 the
// unshaped subscriber is always committed, so the shaped ones wait for their
// committed returns. The model checks committed before excess at every
// decision. After the stop every frame must be commanded once, each port
// within the time that its held bits take at the port's rate plus the
// longest time a shaped subscriber of the port needs for its own at its
// peak. No AUDIT or REBUILD record is owed with no fault planted, and at
// the end REKEYS must equal SHAPER_REKEYS (register map, Section 7.14).
task automatic test_shaped_accounting();
  int     subs       [         $];
  int     queues     [         $];
  longint stop_ns;
  longint bound_ns;
  longint drained_ns;
  longint waited;
  longint until_ns;
  bit     ports      [ACCT_PORTS];

  // +ports=N drives only the ports whose bits are set in N
  foreach (ports[p]) ports[p] = plusarg_int("ports", 7) >> p & 1;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_25G, 200);
  cfg_ports('{2}, RATE_10G, 200);
  for (int p = 0; p < ACCT_PROFILES; p++)
    shape_rate_profile(1 + p, ACCT_COMMITTED_MBPS[p], ACCT_PEAK_MBPS[p], ACCT_FRAME_MAX);
  shape_group(0, 256, 1'b0, 0);
  shape_group(GROUPS_PER_PORT_MAX, 256, 1'b1, 0);
  shape_group(2 * GROUPS_PER_PORT_MAX, 256, 1'b0, 0);
  for (int n = 0; n < ACCT_NODES; n++) begin
    shape_sub(ACCT_SUB[n], ACCT_PORT[n] * GROUPS_PER_PORT_MAX, 768, ACCT_QUANTUM, ACCT_PROFILE[n]);
    if (ports[ACCT_PORT[n]]) subs.push_back(ACCT_SUB[n]);
  end
  commit();

  keep_decisions = 1'b1;
  ref_model.shaper_check_en = 1'b1;
  ref_model.max_len = ACCT_FRAME_MAX;
  queues_of(subs, 8'h24, queues);
  sched_enable(1'b1);
  until_ns = longint'(tod_ns) + ACCT_RUN_NS;
  fork
    rate_keep(queues, 4, 6, until_ns, 64'd1 << 62, RATE_FRAME_MIN, ACCT_FRAME_MAX);
    errlog_poll(2000);
  join_any
  disable fork;
  while (u_qm.waiting() != 0) @(posedge clk);
  stop_ns  = longint'(tod_ns);

  // drain bound of each port from what its subscribers hold at the stop
  bound_ns = 0;
  for (int p = 0; p < ACCT_PORTS; p++) begin
    longint port_bits;
    longint shaped_ns;
    port_bits = 0;
    shaped_ns = 0;
    for (int n = 0; n < ACCT_NODES; n++) begin
      longint bits;
      if (ACCT_PORT[n] != p) continue;
      bits = acct_held_bits(ACCT_SUB[n]);
      port_bits += bits;
      if (ACCT_PROFILE[n] != 0 && bits * 1000 / ACCT_PEAK_MBPS[ACCT_PROFILE[n]-1] > shaped_ns)
        shaped_ns = bits * 1000 / ACCT_PEAK_MBPS[ACCT_PROFILE[n]-1];
    end
    if (port_bits * 1000 / ACCT_PORT_MBPS[p] + shaped_ns > bound_ns)
      bound_ns = port_bits * 1000 / ACCT_PORT_MBPS[p] + shaped_ns;
  end
  bound_ns += RATE_DRAIN_SLACK_NS;

  waited = 0;
  while (u_qm.total_held() != 0 && waited < RATE_DRAIN_LIMIT * 4) begin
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
            RATE_DRAIN_LIMIT * 4
            ));
  end else if (drained_ns > bound_ns) begin
    tb_fail($sformatf(
            "the last frame was commanded %0d ns after the stop, bound %0d ns", drained_ns, bound_ns
            ));
  end
  wait_drain(100000);
  repeat (64) @(posedge clk);

  measure("frames_commanded", real'(ref_model.dequeued), "frames", $sformatf(
          "%0d stored", ref_model.enqueued));
  if (ref_model.dequeued != ref_model.enqueued)
    tb_fail($sformatf("%0d frames stored and %0d commanded", ref_model.enqueued, ref_model.dequeued
            ));
  measure("tier_checks", real'(ref_model.cover_count.exists("tier_subscriber_checked"
          ) ? ref_model.cover_count["tier_subscriber_checked"] : 0), "decisions", "> 0");
  if (!ref_model.cover_count.exists("tier_subscriber_checked"))
    tb_fail("no excess decision was checked against its group");
  rate_check_no_audit();
  shape_report_tiers();
  r2_4_rekey_counts();
endtask

// -----------------------------------------------------------------------------
// Forward steps of the time of day through a shaped DWRR group
// -----------------------------------------------------------------------------

localparam int TSTEP_FRAME_MAX = 1518;
localparam int TSTEP_QUANTUM = 2048;
localparam int TSTEP_PORT_MBPS = 25000;
localparam longint TSTEP_WARM_NS = 50_000;
localparam longint TSTEP_SETTLE_NS = 20_000;
localparam longint TSTEP_WINDOW_NS = 200_000;
localparam int TSTEP_SHAPED = 2;
localparam int TSTEP_COMMITTED_MBPS[TSTEP_SHAPED] = '{1000, 2000};
localparam int TSTEP_UNSHAPED = 2;
localparam int TSTEP_WATCH_CYCLES = 3000;

// A port decided just before the step may still be in its update pass,
// bounded by the 11.42-cycle line rate (12 cycles), then waits for one
// decision slot (2) and the command leaves within 6 cycles of the decision.
localparam int TSTEP_PORT_CYCLES = 12 + 2 + DECIDE_LATENCY;

// A DWRR visit of another subscriber: a quantum and one maximum frame, in
// 64-byte frames at worst, whose preamble and gap stretch them by 84 / 64
localparam longint TSTEP_VISIT_NS =
    longint'(TSTEP_QUANTUM + TSTEP_FRAME_MAX) * (RATE_FRAME_MIN + WIRE_OVERHEAD_BYTES) /
    RATE_FRAME_MIN * 8 * 1000 / TSTEP_PORT_MBPS;

// After a step every bucket is full, so a held node is due at once. It is
// returned within the slack of a wheel return and then waits at most one
// visit of each other subscriber of the group.
localparam longint TSTEP_SERVE_NS =
    SHAPER_RETURN_SLACK_NS + 2 * TSTEP_VISIT_NS + DECIDE_LATENCY * CLOCK_PS / 1000 + 1;

// Bytes on the wire of one subscriber's commands between two cycles
function automatic longint tstep_bytes(input int sub, input longint from_cycle,
                                       input longint to_cycle);
  longint bytes;
  bytes = 0;
  foreach (decisions[d]) begin
    if (decisions[d].queue / CLASSES != sub) continue;
    if (decisions[d].cycle < from_cycle || decisions[d].cycle >= to_cycle) continue;
    bytes += decisions[d].length + WIRE_OVERHEAD_BYTES;
  end
  return bytes;
endfunction

// Port 0 at 25 Gb/s holds DWRR group 0 of subscriber 0 (committed 1 Gb/s,
// peak 2 Gb/s), subscriber 1 (committed 2 Gb/s, peak 4 Gb/s) and unshaped
// subscriber 2, quantum 2,048 each. Class 2 of each is kept at four frames
// of 64 to 1,518 bytes. Subscriber 2 is always committed, so the shaped ones
// receive their committed rates and no excess. The time of day steps forward
// by 1 ms, 3 ms and 2.5 s, each after a 200 us window (interface
// specification, Section 2). After every step
//   * the port is decided again within TSTEP_PORT_CYCLES of its servable
//     cycles,
//   * every subscriber is commanded again within TSTEP_SERVE_NS,
//   * in the first 20 us each shaped subscriber sends no more than a full
//     peak bucket and its peak rate allow, and no less than a full committed
//     bucket and its committed rate give, less its first wait, a late
//     return and one frame,
//   * and once those 20 us have spent the bursts, each shaped subscriber
//     receives its committed rate within 1% over the next 200 us, as before
//     the first step. Every burst covers one maximum frame and 2 us at its
//     rate, more than a late return needs (shaper datasheet, Section 1.2).
// A shaped subscriber must be held by the shaper at some step, by the
// model's tier of its last charge, so that a return is owed. The model
// checks committed before excess and the peak buckets at every decision, and
// no AUDIT or REBUILD record is owed.
task automatic test_tod_step_dwrr_shaped();
  int     subs          [$];
  int     queues        [$];
  int     nodes         [$];
  longint rates_mbps    [$];
  string  kinds         [$];
  longint steps         [3] = '{64'd1_000_000, 64'd3_000_000, 64'd2_500_000_000};
  longint start_ns;
  longint step_cycle;
  longint serve_cycles;
  longint settle_cycles;
  int     worst_port;
  longint worst_serve;
  int     held;
  start_block();
  keep_decisions = 1'b1;
  ref_model.shaper_check_en = 1'b1;
  ref_model.max_len = TSTEP_FRAME_MAX;
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  shape_group(0, 256, 1'b0, 0);
  for (int k = 0; k < TSTEP_SHAPED; k++) begin
    shape_rate_profile(1 + k, TSTEP_COMMITTED_MBPS[k], 2 * TSTEP_COMMITTED_MBPS[k],
                       TSTEP_FRAME_MAX);
    shape_sub(k, 0, 768, TSTEP_QUANTUM, 1 + k);
    nodes.push_back(k);
    rates_mbps.push_back(TSTEP_COMMITTED_MBPS[k]);
    kinds.push_back("committed");
  end
  shape_sub(TSTEP_UNSHAPED, 0, 768, TSTEP_QUANTUM, 0);
  for (int s = 0; s <= TSTEP_UNSHAPED; s++) subs.push_back(s);
  commit();
  shape_targets(nodes, rates_mbps, kinds);
  queues_of(subs, 8'h04, queues);
  load_frames(subs, 8'h04, 4, RATE_FRAME_MIN, TSTEP_FRAME_MAX);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);

  serve_cycles  = (TSTEP_SERVE_NS * 1000 + CLOCK_PS - 1) / CLOCK_PS;
  settle_cycles = (TSTEP_SETTLE_NS * 1000) / CLOCK_PS;
  start_ns      = longint'(tod_ns) + TSTEP_WARM_NS;
  worst_port    = 0;
  worst_serve   = 0;
  held          = 0;
  fork
    refill(queues, 4, 64'd1 << 40, RATE_FRAME_MIN, TSTEP_FRAME_MAX);
    errlog_poll(2000);
    for (int period = 0; period < 4; period++) begin
      longint earlier;
      int     owed;
      int     taken;
      while (longint'(tod_ns) < start_ns + TSTEP_WINDOW_NS + 1000) @(posedge clk);
      shape_measure(start_ns, start_ns + TSTEP_WINDOW_NS, TSTEP_WINDOW_NS / 1000);
      if (period == 3) break;

      // the step, and the port's first decision after it
      @(negedge clk);
      earlier = ref_model.port_decisions[0];
      for (int k = 0; k < TSTEP_SHAPED; k++)
      if (ref_model.sub_tier[k] == SHAPE_EXCESS || ref_model.sub_tier[k] == SHAPE_SHAPED) held++;
      u_tod.set_time_ns(u_tod.now_ps() / 1000 + steps[period]);
      step_cycle = cycle;
      start_ns   = longint'(tod_ns) + TSTEP_SETTLE_NS;
      owed       = 0;
      taken      = -1;
      for (int n = 0; n < TSTEP_WATCH_CYCLES && taken < 0; n++) begin
        bit servable;
        @(negedge clk);
        if (ref_model.port_decisions[0] != earlier) begin
          taken = int'(cycle - step_cycle);
          break;
        end
        servable = 1'b0;
        foreach (queues[i]) if (order_queue_servable(queues[i])) servable = 1'b1;
        if (servable) owed++;
      end
      measure($sformatf("step%0d_port_first_decision", period + 1), real'(taken), "cycles",
              $sformatf("<= %0d while servable", TSTEP_PORT_CYCLES));
      if (owed > worst_port) worst_port = owed;
      if (taken < 0)
        tb_fail($sformatf(
                "port 0: no decision in %0d cycles after the %0d ns step",
                TSTEP_WATCH_CYCLES,
                steps[period]
                ));
      else if (owed > TSTEP_PORT_CYCLES)
        tb_fail($sformatf(
                "port 0: first decision %0d cycles after the %0d ns step, servable for %0d, bound %0d",
                taken,
                steps[period],
                owed,
                TSTEP_PORT_CYCLES
                ));
      while (cycle < step_cycle + settle_cycles + 10) @(posedge clk);

      // first command of every subscriber and the bursts of the shaped ones
      foreach (subs[s]) begin
        longint first;
        first = -1;
        foreach (decisions[d])
        if (decisions[d].queue / CLASSES == subs[s] && decisions[d].cycle > step_cycle) begin
          first = decisions[d].cycle - step_cycle;
          break;
        end
        measure($sformatf("step%0d_sub%0d_first_command", period + 1, subs[s]), real'(first),
                "cycles", $sformatf("<= %0d", serve_cycles));
        if (first > worst_serve) worst_serve = first;
        if (first < 0 || first > serve_cycles)
          tb_fail($sformatf(
                  "subscriber %0d first commanded %0d cycles after the %0d ns step, bound %0d",
                  subs[s],
                  first,
                  steps[period],
                  serve_cycles
                  ));
      end
      for (int k = 0; k < TSTEP_SHAPED; k++) begin
        longint bytes;
        longint most;
        longint least;
        longint peak_mbps;
        longint committed_mbps;
        committed_mbps = TSTEP_COMMITTED_MBPS[k];
        peak_mbps = 2 * committed_mbps;
        bytes = tstep_bytes(k, step_cycle, step_cycle + settle_cycles);
        most = (TSTEP_FRAME_MAX + WIRE_OVERHEAD_BYTES + peak_mbps / 4) +
            peak_mbps * (TSTEP_SETTLE_NS + DECIDE_LATENCY * CLOCK_PS / 1000) / 8000 +
            TSTEP_FRAME_MAX + WIRE_OVERHEAD_BYTES;
        least = (TSTEP_FRAME_MAX + WIRE_OVERHEAD_BYTES + committed_mbps / 4) +
            committed_mbps * (TSTEP_SETTLE_NS - TSTEP_SERVE_NS - SHAPER_RETURN_SLACK_NS) / 8000 -
            (TSTEP_FRAME_MAX + WIRE_OVERHEAD_BYTES);
        measure($sformatf("step%0d_sub%0d_first_20us_bytes", period + 1, k), real'(bytes), "bytes",
                $sformatf("%0d to %0d", least, most));
        if (bytes > most || bytes < least)
          tb_fail($sformatf(
                  "subscriber %0d sent %0d bytes in the 20 us after the %0d ns step, its buckets allow %0d to %0d",
                  k,
                  bytes,
                  steps[period],
                  least,
                  most
                  ));
      end
    end
  join_any
  disable fork;
  wait_drain(200000);
  measure("worst_port_first_decision", real'(worst_port), "servable cycles", $sformatf(
          "<= %0d", TSTEP_PORT_CYCLES));
  measure("worst_first_command", real'(worst_serve), "cycles", $sformatf("<= %0d", serve_cycles));

  // a shaped subscriber held by the shaper at a step, so a return was owed
  measure("held_at_steps", real'(held), "subscribers", "> 0");
  if (held == 0) tb_fail("no shaped subscriber was held by the shaper at any step");
  rate_check_no_audit();
  shape_report_tiers();
endtask

// -----------------------------------------------------------------------------
// Gate starts after forward steps of the time of day through several lists
// -----------------------------------------------------------------------------

// Lists of cycles that are no power of two, with classes that close as
// others open in the same instant and gaps with every gate closed
function automatic void tstart_list(input int which, output gate_list_t list);
  case (which)
    0: begin
      list.gates      = '{8'h08, 8'h04, 8'h10, 8'h00};
      list.interval   = '{2900, 2900, 1950, 1950};
      list.cycle_time = 9700;
    end
    1: begin
      list.gates      = '{8'h03, 8'h0C, 8'h00, 8'h30, 8'h41};
      list.interval   = '{3000, 2500, 1345, 3000, 2500};
      list.cycle_time = 12_345;
    end
    default: begin
      list.gates      = '{8'h81, 8'h80, 8'h06, 8'h00};
      list.interval   = '{2000, 1500, 2277, 2000};
      list.cycle_time = 7777;
    end
  endcase
endfunction

// Four ports at 1, 25, 10 and 1 Gb/s, in DWRR and WF2Q+ groups of two
// subscribers, each with its own list, and five forward steps of 2^16 to
// 2^40 ns that land inside windows, a few cycles before openings, in gaps
// and anywhere, in an order drawn by the seed.
task automatic test_tod_step_gate_lists();
  tstart_port_t ports[$];
  tstart_step_t steps[$];
  rate_e rates[4] = '{RATE_1G, RATE_25G, RATE_10G, RATE_1G};
  int lists[4] = '{0, 1, 2, 1};
  tstart_land_e lands[$] = '{
      TSTART_LAND_INSIDE,
      TSTART_LAND_NEAR_OPEN,
      TSTART_LAND_GAP,
      TSTART_LAND_INSIDE,
      TSTART_LAND_NEAR_OPEN
  };
  lands.shuffle();
  for (int i = 0; i < 4; i++) begin
    tstart_port_t port;
    port.port = i;
    port.rate = rates[i];
    port.wf2q = i % 2;
    tstart_list(lists[i], port.list);
    ports.push_back(port);
  end
  foreach (lands[s]) begin
    tstart_step_t step;
    int           bits;
    bits             = 16 + int'($urandom % 24);
    step.step_ns     = (64'd1 << bits) + longint'({$urandom, $urandom} % (64'd1 << bits));
    step.step_ns     = step.step_ns + 64'd20_000;
    step.wait_ns     = 30_000 + longint'($urandom % 15_000);
    step.land        = lands[s];
    step.land_port   = $urandom % ports.size();
    step.land_offset = tstart_pick_offset(ports[step.land_port].list, step.land);
    steps.push_back(step);
  end
  tstart_run(ports, 2, steps, 40_000);
endtask

// -----------------------------------------------------------------------------
// Auditor walks of broken rings
// -----------------------------------------------------------------------------
// Use-case-2 runs of tb_top_tests_integ.svh with a ring of port 9 group 144
// (subscribers 72 to 79) broken as a valid code word: an entry renamed to
// another subscriber of the ring, a block linked back to the block before
// it, or a block linked into the ring of group 160 (subscribers 80 to 83).
// The walk must log an AUDIT record within one scrub pass and the group be
// rebuilt within 4,096 cycles of it.

localparam int AUDIT_SEEK_CYCLES = 30000;
localparam int AUDIT_OTHER_FIRST_SUB = 80;

// A block in use holding an entry of one of the listed subscribers
task automatic audit_block_of(input int subs[$], input int avoid, output int block);
  block = -1;
  @(negedge clk);
  for (int b = 0; b < $size(u_dut.dwrr_audit_block_used) && block < 0; b++) begin
    if (!u_dut.dwrr_audit_block_used[b] || b == avoid) continue;
    for (int bank = 0; bank < 4; bank++) begin
      integ_row_t entry;
      bit         clean;
      backdoor_read(BACKDOOR_RING_BANK, bank, b, RING_ENTRY_W, entry, clean, 1'b1);
      if (clean && int'(entry[RING_SUB_LSB+:SUB_W]) inside {subs}) block = b;
    end
  end
endtask

// Plants the fault and arms the watch on the row it wrote
task automatic audit_plant(input uc2_fault_e fault, input int subs[$], output int row,
                           output bit planted);
  integ_row_t data;
  bit         clean;
  planted = 1'b0;
  row     = -1;
  case (fault)
    UC2_RING_TWICE: begin
      int bank;
      int sub;
      ring_seek(subs, 4000, bank, row, sub);
      if (bank < 0) return;
      backdoor_read(BACKDOOR_RING_BANK, bank, row, RING_ENTRY_W, data, clean);
      if (!clean || int'(data[RING_SUB_LSB+:SUB_W]) != sub) return;
      data[RING_SUB_LSB+:SUB_W] = SUB_W'((sub == subs[0]) ? subs[1] : subs[0]);
      backdoor_write(BACKDOOR_RING_BANK, bank, row, RING_ENTRY_W, data);
      rewrite_ram   = BACKDOOR_RING_BANK;
      rewrite_index = bank;
      $display("INTEG %0s: entry of subscriber %0d in ring block %0d (bank %0d) renamed %0d",
               test_name, sub, row, bank, int'(data[RING_SUB_LSB+:SUB_W]));
    end
    UC2_RING_LOOP: begin
      int first;
      ring_link_seek(subs, AUDIT_SEEK_CYCLES, first);
      if (first < 0) return;
      @(negedge clk);
      backdoor_read(BACKDOOR_RING_LINK, 0, first, RING_LINK_W, data, clean, 1'b1);
      if (!clean) return;
      row = int'(data[RING_LINK_W-1:0]);
      backdoor_read(BACKDOOR_RING_LINK, 0, row, RING_LINK_W, data, clean, 1'b1);
      if (!clean) return;
      data[RING_LINK_W-1:0] = RING_LINK_W'(first);
      backdoor_write(BACKDOOR_RING_LINK, 0, row, RING_LINK_W, data);
      rewrite_ram   = BACKDOOR_RING_LINK;
      rewrite_index = 0;
      $display("INTEG %0s: ring block %0d linked back to block %0d", test_name, row, first);
    end
    default: begin
      int other_subs[$];
      int other;
      for (int k = 0; k < 4; k++) other_subs.push_back(AUDIT_OTHER_FIRST_SUB + k);
      ring_link_seek(subs, AUDIT_SEEK_CYCLES, row);
      if (row < 0) return;
      audit_block_of(other_subs, row, other);
      if (other < 0) return;
      backdoor_read(BACKDOOR_RING_LINK, 0, row, RING_LINK_W, data, clean, 1'b1);
      if (!clean) return;
      data[RING_LINK_W-1:0] = RING_LINK_W'(other);
      backdoor_write(BACKDOOR_RING_LINK, 0, row, RING_LINK_W, data);
      rewrite_ram   = BACKDOOR_RING_LINK;
      rewrite_index = 0;
      $display("INTEG %0s: ring block %0d linked to block %0d of group %0d", test_name, row, other,
               ref_model.sub_active[AUDIT_OTHER_FIRST_SUB].group);
    end
  endcase
  rewrite_row = row;
  planted     = 1'b1;
endtask

// The fault is planted again each time the design rewrites its row, until
// it is reported, so the walk meets a lasting fault.
task automatic audit_keep(input uc2_fault_e fault, input int subs[$], input int found_watch,
                          input longint until_cycle, inout int plants);
  while (record_watches[found_watch].seen < 0 && cycle < until_cycle) begin
    int row;
    bit planted;
    @(posedge clk);
    if (!rewrite_seen) continue;
    rewrite_on   = 1'b0;
    rewrite_seen = 1'b0;
    audit_plant(fault, subs, row, planted);
    if (!planted) break;
    rewrite_on = 1'b1;
    plants++;
  end
  rewrite_on = 1'b0;
endtask

// -----------------------------------------------------------------------------
// Auditor walk of a heap with its order broken
// -----------------------------------------------------------------------------
// The subtree keys of two entries of the root row are swapped and the row
// written back as a valid code word, so each entry names keys that its own
// subtree does not hold. Port 3 group 48 holds subscribers 24 to 31 here,
// so the root entries have subtrees below them.

task automatic audit_heap_swap(input int engine, output bit planted);
  if (NUM_SUBS != SUBS_MAX) begin
    tb_fail("the RAM backdoor needs NUM_SUBS at 2,048");
    planted = 1'b0;
    return;
  end
  @(negedge clk);
  audit_swap_engine = engine;
  audit_swap_done   = 1'b0;
  ->audit_swap_go;
  #0;
  planted = audit_swap_done;
endtask

// The root row is rewritten by nearly every extract and insert, so the swap
// is planted again every 256 cycles until the fault is reported.
task automatic audit_heap_keep(input int engine, input int found_watch, input longint until_cycle,
                               inout int plants);
  while (record_watches[found_watch].seen < 0 && cycle < until_cycle) begin
    bit planted;
    repeat (256) @(posedge clk);
    if (record_watches[found_watch].seen >= 0) break;
    audit_heap_swap(engine, planted);
    if (planted) plants++;
  end
  rewrite_on = 1'b0;
endtask
