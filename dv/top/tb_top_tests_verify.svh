// =============================================================================
// tb_top_tests_verify.svh
// Top-level tests of heap placement and gate re-heads
// =============================================================================

task automatic run_test_verify(input string name, output bit found);
  found = 1'b1;
  case (name)
    "heap_one_subtree_mass": test_heap_one_subtree_mass();
    "dr24_withdraw_rehead":  test_dr24_withdraw_rehead();
    "dr24_shaped_return":    test_dr24_shaped_return();
    default:                 found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Mass eligibility inside one level-1 subtree
// -----------------------------------------------------------------------------

// A fresh engine hands out its positions in order of the position code (root,
// level 1, level 2 and so on, each level by index) until every one has been
// used once. The children of an entry are the four entries of one row below
// it, so level-4 index i lies under level-1 entry i / 64, and activation n
// takes level-4 index n - 85 while n is below 341.
localparam int SUBTREE_FIRST_LEAF = 85;
localparam int SUBTREE_LEAVES = 64;
localparam int SUBTREE_TARGET = 1;
localparam int SUBTREE_MASS_RECIP = 47_992;
localparam int SUBTREE_FILL_RECIP = 76_800;
localparam int SUBTREE_BLOCK_RECIP = 2048;
localparam int SUBTREE_PACE_RECIP = 1024;
localparam int SUBTREE_BLOCK_LEN = 1500;
localparam int SUBTREE_CLASS = 2;

// Group 0 of port 0 (25 Gb/s) is a WF2Q+ group on a freshly bound engine. In
// the first phase every subscriber sends one frame, all stored before the
// scheduler starts, so each starts at V = 0 and leaves with its finish as its
// last stamp: 64 light subscribers at 11,998 and a heavier one, the blocker,
// at 12,000, with 83 fillers that take the positions ahead of them. In the
// second phase a pacer sends two frames, then the 64 light subscribers and
// the blocker return while the scheduler is stopped. Their activations are
// numbers 149 to 212, the leaves of level-1 entry 1, and they start at their
// last finish, above V. When the pacer leaves, V jumps to 11,998 and all 64
// are eligible at once, while the blocker, one start later, holds the
// waiting bound below their finish, so every one of them must be moved to
// the eligible heap before the choice.
task automatic test_heap_one_subtree_mass();
  int     fillers     [$];
  int     mass        [$];
  int     everyone    [$];
  int     blocker;
  int     pacer;
  int     sub;
  int     pacer_last;
  int     phase_two;
  int     first_after;
  longint gap;
  longint v_end;
  longint mass_start;
  longint block_start;
  real    per_child;
  real    spacing;
  int     taken;
  int     hits        [$];

  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  cfg_group(0, 256, 1'b1, 0);
  // the fillers, light subscribers and blocker of the first phase and the
  // pacer come ahead of the light subscribers' return
  sub = 0;
  for (
      int n = 0; n < SUBTREE_FIRST_LEAF + SUBTREE_TARGET * SUBTREE_LEAVES - SUBTREE_LEAVES - 2; n++
  ) begin
    fillers.push_back(sub);
    sub++;
  end
  for (int n = 0; n < SUBTREE_LEAVES; n++) begin
    mass.push_back(sub);
    sub++;
  end
  blocker = sub++;
  pacer   = sub++;
  cfg_sub_range(fillers[0], fillers.size(), 0, 64, 0, SUBTREE_FILL_RECIP);
  cfg_sub_range(mass[0], mass.size(), 0, 64, 0, SUBTREE_MASS_RECIP);
  cfg_sub(blocker, 0, 64, 0, SUBTREE_BLOCK_RECIP);
  cfg_sub(pacer, 0, 64, 0, SUBTREE_PACE_RECIP);
  commit();
  keep_decisions    = 1'b1;
  ref_model.max_len = SUBTREE_BLOCK_LEN;
  fast_responses();

  // stamps the second phase relies on
  v_end       = 64 * longint'(fillers.size() + mass.size()) + SUBTREE_BLOCK_LEN;
  mass_start  = (64 * longint'(SUBTREE_MASS_RECIP)) >> 8;
  block_start = (longint'(SUBTREE_BLOCK_LEN) * SUBTREE_BLOCK_RECIP) >> 8;
  if (!(v_end < mass_start && mass_start < block_start &&
        block_start + ((64 * SUBTREE_BLOCK_RECIP) >> 8) < 2 * mass_start))
    tb_fail($sformatf(
            "stimulus stamps V %0d, light start %0d, blocker start %0d out of order",
            v_end,
            mass_start,
            block_start
            ));

  // first phase: one frame each, 148 activations
  foreach (fillers[i]) everyone.push_back(fillers[i]);
  foreach (mass[i]) everyone.push_back(mass[i]);
  foreach (everyone[i]) u_qm.store(everyone[i] * CLASSES + SUBTREE_CLASS, 64);
  u_qm.store(blocker * CLASSES + SUBTREE_CLASS, SUBTREE_BLOCK_LEN);
  while (u_qm.waiting() != 0) @(posedge clk);
  repeat (32) @(posedge clk);
  sched_enable(1'b1);
  wait_drain(100000);
  repeat (64) @(posedge clk);
  sched_enable(1'b0);
  repeat (64) @(posedge clk);

  // second phase: the pacer first, then the light subscribers in order
  phase_two = decisions.size();
  for (int n = 0; n < 2; n++) u_qm.store(pacer * CLASSES + SUBTREE_CLASS, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  repeat (32) @(posedge clk);
  foreach (mass[i]) u_qm.store(mass[i] * CLASSES + SUBTREE_CLASS, 64);
  u_qm.store(blocker * CLASSES + SUBTREE_CLASS, 64);
  foreach (mass[i]) u_qm.store(mass[i] * CLASSES + SUBTREE_CLASS, 64);
  for (int n = 0; n < 15; n++) u_qm.store(blocker * CLASSES + SUBTREE_CLASS, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  repeat (64) @(posedge clk);
  sched_enable(1'b1);
  wait_drain(200000);

  // the choice after the pacer's last frame waits for the transfers
  pacer_last = -1;
  for (int d = phase_two; d < decisions.size(); d++)
    if (decisions[d].queue / CLASSES == pacer) pacer_last = d;
  first_after = pacer_last + 1;
  if (pacer_last < 0 || first_after >= decisions.size()) begin
    tb_fail("no decision follows the pacer's last frame");
  end else begin
    gap = decisions[first_after].cycle - decisions[pacer_last].cycle;
    per_child = real'(gap) / real'(SUBTREE_LEAVES);
    measure("mass_choice_cycles", real'(gap), "cycles", $sformatf(
            "%0d children moved before one choice", SUBTREE_LEAVES));
    measure("mass_cycles_per_child", per_child, "cycles", "<= 2.00");
    if (per_child > 2.0)
      tb_fail($sformatf(
              "%0d children of one level-1 subtree took %0d cycles to the choice, %0.2f each against 2",
              SUBTREE_LEAVES,
              gap,
              per_child
              ));
    hits = mass.find_first_index(x) with (x == decisions[first_after].queue / CLASSES);
    if (hits.size() == 0)
      tb_fail($sformatf(
              "subscriber %0d chosen after the jump, a light subscriber expected",
              decisions[first_after].queue / CLASSES
              ));
  end
  spacing = port_spacing(0, phase_two, decisions.size() - phase_two - 1, taken);
  measure("phase_two_cycles_per_decision", spacing, "cycles", $sformatf(
          "%0.2f (line rate, not a pass rule)", line_rate_cycles(64)));

  run_fairness     = 1'b1;
  fairness_args    = "--wf2q-subs --wf2q-replay";
  eligibility_args = "--subs";
endtask

// -----------------------------------------------------------------------------
// Armed class paused at the opening, with a re-head due (DR-24)
// -----------------------------------------------------------------------------

localparam byte REHEAD_OPEN_GATES = 8'h87;
localparam longint REHEAD_ARRIVAL_AHEAD_NS = 1_000;

// Port 0 (10 Gb/s) runs a list in which classes 0, 1, 2 and 7 open together
// after 5 us with every gate closed. In each turn a 1,522-byte class-7 frame
// of subscriber 0 is stored while the gates are closed, so the port is armed
// with it in the lead of the opening, and short class-2 frames follow, on
// subscriber 0 in the odd turns and on subscriber 1 in the even ones. During
// the lead, 1 us before the opening, a frame of class 0 (odd turns) or class
// 1 (even turns) arrives on subscriber 0, which waits behind the committed
// head. PFC pauses class 7 after that and releases it 1.5 us after the
// opening. The armed command must be withdrawn, subscriber 0 re-headed to
// its higher class, which must be the port's first command within 8 cycles
// of the opening, and every frame sent exactly once.
task automatic test_dr24_withdraw_rehead();
  int         subs     [$];
  int         turns;
  int         late;
  int         wrong;
  gate_list_t list;
  longint     base_ns;
  longint     worst_ns;
  turns = plusarg_int("turns", 6);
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
  list.gates      = '{8'h00, REHEAD_OPEN_GATES};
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
  wrong = 0;
  for (int turn = 1; turn <= turns; turn++) begin
    longint closed_ns;
    longint open_ns;
    longint delay_ns;
    int     other;
    int     high;
    int     mark;
    int     first;
    closed_ns = base_ns + turn * DR24_CYCLE_NS;
    open_ns   = closed_ns + DR24_CLOSED_NS;
    other     = (turn % 2 == 1) ? subs[0] : subs[1];
    high      = (turn % 2 == 1) ? 0 : 1;

    // class 7 first, then class 2, both while every gate is closed
    while (longint'(tod_ns) < closed_ns + 200) @(posedge clk);
    if (ref_model.backlog() != 0)
      tb_fail($sformatf("%0d frames left from the turn before", ref_model.backlog()));
    mark = decisions.size();
    u_qm.store(subs[0] * CLASSES + UC3_GATED_CLASS, UC3_TAGGED_FRAME);
    repeat (200) @(posedge clk);
    for (int n = 0; n < 4; n++)
    u_qm.store(other * CLASSES + DR24_OTHER_CLASS, draw_length(64, 256));

    // the higher class arrives in the lead, then class 7 is paused
    while (longint'(tod_ns) < open_ns - REHEAD_ARRIVAL_AHEAD_NS) @(posedge clk);
    u_qm.store(subs[0] * CLASSES + high, draw_length(64, 256));
    while (longint'(tod_ns) < open_ns - DR24_PAUSE_AHEAD_NS) @(posedge clk);
    @(negedge clk);
    u_mac.pause_force[0][UC3_GATED_CLASS] = 1'b1;
    while (longint'(tod_ns) < open_ns + DR24_PAUSE_HELD_NS) @(posedge clk);
    @(negedge clk);
    u_mac.pause_force[0][UC3_GATED_CLASS] = 1'b0;
    repeat (2) @(negedge clk);

    // the port's first command after the opening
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
      tb_fail($sformatf(
              "turn %0d: no command in the first %0d ns after the opening", turn, DR24_PAUSE_HELD_NS
              ));
      late++;
      continue;
    end
    delay_ns = uc3_command_ps[first] / 1000 - open_ns;
    if (delay_ns > worst_ns) worst_ns = delay_ns;
    if (decisions[first].queue != subs[0] * CLASSES + high) begin
      tb_fail($sformatf(
              "turn %0d: first command after the opening is queue %0d, queue %0d (class %0d) expected",
              turn,
              decisions[first].queue,
              subs[0] * CLASSES + high,
              high
              ));
      wrong++;
    end
    if (delay_ns * 1000 > UC3_START_CYCLES * CLOCK_PS) begin
      tb_fail($sformatf(
              "turn %0d: the first command came %0d ns after the opening at %0d ns",
              turn,
              delay_ns,
              open_ns
              ));
      late++;
    end
  end
  wait_drain(200000);
  repeat (4) @(posedge clk);
  uc3_watch_on = 1'b0;
  measure("rehead_worst_start_after_opening", real'(worst_ns), "ns", $sformatf(
          "<= %0.1f (%0d cycles)", real'(UC3_START_CYCLES * CLOCK_PS) / 1000.0, UC3_START_CYCLES));
  measure("late_turns", real'(late), "turns", $sformatf("0 of %0d", turns));
  measure("wrong_head_turns", real'(wrong), "turns", $sformatf("0 of %0d", turns));
endtask

// -----------------------------------------------------------------------------
// Armed class paused at the opening, with a shaped return in the lead (DR-24)
// -----------------------------------------------------------------------------

localparam int SHAPED_RETURN_LEN = 1080;
localparam int SHAPED_RETURN_MBPS = 1000;

// The list of the DR-24 test (classes 2 and 7 open together after 5 us with
// every gate closed) on port 0 at 10 Gb/s. Subscriber 1 of the DWRR group is
// shaped to 1 Gb/s with no burst and sends one 1,080-byte class-2 frame at
// each opening, so its next frame waits 8.8 us on the wheel and returns to
// the group 1.2 us before the next opening, inside the lead. In each turn a
// 1,522-byte class-7 frame of subscriber 0 is stored while the gates are
// closed, so the port is armed with it, and PFC pauses class 7 after the
// shaped return and releases it 1.5 us after the opening. The armed command
// must be withdrawn, subscriber 0 deferred and the returned subscriber 1
// served first, within 8 cycles of the opening, with every frame sent once.
task automatic test_dr24_shaped_return();
  int         subs     [$];
  int         turns;
  int         late;
  int         wrong;
  gate_list_t list;
  longint     base_ns;
  longint     worst_ns;
  turns = plusarg_int("turns", 6);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_10G, MANY_LEAD_NS);
  shape_profile(1, SHAPED_RETURN_MBPS, 0, SHAPED_RETURN_MBPS, 0);
  shape_group(0, 256, 1'b0, 0);
  shape_sub(0, 0, 256, 16000, 0);
  shape_sub(1, 0, 256, 16000, 1);
  subs = '{0, 1};
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = UC3_TAGGED_FRAME;
  ref_model.gate_start_check_en = 1'b1;
  ref_model.shaper_check_en = 1'b1;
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

  // one shaped frame for every opening, the first sent in turn 0
  for (int n = 0; n <= turns; n++)
    u_qm.store(subs[1] * CLASSES + DR24_OTHER_CLASS, SHAPED_RETURN_LEN);

  worst_ns = -1;
  late = 0;
  wrong = 0;
  for (int turn = 1; turn <= turns; turn++) begin
    longint closed_ns;
    longint open_ns;
    longint delay_ns;
    int     mark;
    int     first;
    closed_ns = base_ns + turn * DR24_CYCLE_NS;
    open_ns   = closed_ns + DR24_CLOSED_NS;

    // class 7 is armed while the gates are closed, then paused
    while (longint'(tod_ns) < closed_ns + 200) @(posedge clk);
    if (ref_model.frames[subs[0]*CLASSES+UC3_GATED_CLASS].size() != 0)
      tb_fail($sformatf("class 7 of subscriber 0 still holds a frame at turn %0d", turn));
    mark = decisions.size();
    u_qm.store(subs[0] * CLASSES + UC3_GATED_CLASS, UC3_TAGGED_FRAME);
    while (longint'(tod_ns) < open_ns - DR24_PAUSE_AHEAD_NS) @(posedge clk);
    @(negedge clk);
    u_mac.pause_force[0][UC3_GATED_CLASS] = 1'b1;
    while (longint'(tod_ns) < open_ns + DR24_PAUSE_HELD_NS) @(posedge clk);
    @(negedge clk);
    u_mac.pause_force[0][UC3_GATED_CLASS] = 1'b0;
    repeat (2) @(negedge clk);

    // the port's first command after the opening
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
      tb_fail($sformatf(
              "turn %0d: no command in the first %0d ns after the opening", turn, DR24_PAUSE_HELD_NS
              ));
      late++;
      continue;
    end
    delay_ns = uc3_command_ps[first] / 1000 - open_ns;
    if (delay_ns > worst_ns) worst_ns = delay_ns;
    if (decisions[first].queue != subs[1] * CLASSES + DR24_OTHER_CLASS) begin
      tb_fail($sformatf(
              "turn %0d: first command after the opening is queue %0d, the shaped queue %0d expected",
              turn,
              decisions[first].queue,
              subs[1] * CLASSES + DR24_OTHER_CLASS
              ));
      wrong++;
    end
    if (delay_ns * 1000 > UC3_START_CYCLES * CLOCK_PS) begin
      tb_fail($sformatf(
              "turn %0d: the first command came %0d ns after the opening at %0d ns",
              turn,
              delay_ns,
              open_ns
              ));
      late++;
    end
  end
  wait_drain(200000);
  repeat (4) @(posedge clk);
  uc3_watch_on = 1'b0;
  measure("shaped_worst_start_after_opening", real'(worst_ns), "ns", $sformatf(
          "<= %0.1f (%0d cycles)", real'(UC3_START_CYCLES * CLOCK_PS) / 1000.0, UC3_START_CYCLES));
  measure("late_turns", real'(late), "turns", $sformatf("0 of %0d", turns));
  measure("wrong_head_turns", real'(wrong), "turns", $sformatf("0 of %0d", turns));
endtask

// -----------------------------------------------------------------------------
// Use case 1 with large heaps, every queue loaded for the whole run
// -----------------------------------------------------------------------------

localparam real BACKLOG_MARGIN = 1.3;
localparam int BACKLOG_SPARE = 4;

// Every queue of the use case 1 set-up with large heaps is loaded before the
// start with its share of a run of `decisions` decisions and a margin,
// because the enqueue lane takes fewer frames per cycle than the decisions
// need and a refill during the run leaves some queues dry. Ports share the
// decisions equally, group 0 and group 1 of ports 0 to 7 take half a port
// each, and the DWRR groups share equally among their subscribers.
task automatic uc1_large_preload(input int queues[$], input int decisions, output longint total);
  int  sizes   [8];
  int  frames  [$];
  real per_port;
  uc1_large_sizes(sizes);
  per_port = real'(decisions) / real'(PORTS_MAX) * BACKLOG_MARGIN;

  // frames of each queue, in the order of the set-up's list
  for (int p = 0; p < 8; p++) begin
    for (int shift = 0; shift < 3; shift++)
    for (int k = 0; k < (sizes[p] + 2 - shift) / 3; k++)
    frames.push_back(int'(per_port / 2.0 * 256.0 / real'(uc1_large_recip(shift, sizes[p]
                     ))) + BACKLOG_SPARE);
    for (int k = 0; k < 4; k++) frames.push_back(int'(per_port / 8.0) + BACKLOG_SPARE);
  end
  for (int p = 8; p < PORTS_MAX; p++)
    for (int k = 0; k < 2 * UC1_LARGE_DWRR_SUBS; k++)
      frames.push_back(int'(per_port / real'(2 * UC1_LARGE_DWRR_SUBS)) + BACKLOG_SPARE);
  if (frames.size() != queues.size())
    tb_fail($sformatf("%0d frame counts for %0d queues", frames.size(), queues.size()));

  // round robin over the queues, so every queue fills at the same pace
  total = 0;
  for (int n = 0; n < frames.max() [0]; n++)
    foreach (queues[i])
      if (n < frames[i]) begin
        u_qm.store(queues[i], draw_length(64, 200));
        total++;
      end
  measure("frames_loaded", real'(total), "frames", $sformatf("for %0d decisions", decisions));
endtask

// Queues of the list left with no frame after the measured decisions
task automatic uc1_large_check_backlog(input int queues[$]);
  int dry;
  dry = 0;
  foreach (queues[i]) if (u_qm.held(queues[i]) == 0) dry++;
  measure("queues_dry_at_end", real'(dry), "queues", "0");
  if (dry != 0) tb_fail($sformatf("%0d queues ran dry inside the measured decisions", dry));
endtask
