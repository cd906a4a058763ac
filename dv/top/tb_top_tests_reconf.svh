// =============================================================================
// tb_top_tests_reconf.svh
// Top-level tests of mode changes and migration
// =============================================================================

// -----------------------------------------------------------------------------
// Migration helpers
// -----------------------------------------------------------------------------

// Waits for the router to move a group to the given mode, and returns the
// migration's cycle count and children as the migration unit reports them.
task automatic wait_group_mode(input int group, input bit wf2q, input int limit,
                               output longint waited);
  waited = 0;
  while (u_dut.route_heap_mode[group] != wf2q && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (u_dut.route_heap_mode[group] != wf2q)
    tb_fail($sformatf(
            "group %0d did not reach mode %0d within %0d cycles (%0d active, wants %0d, moving %0d)",
            group,
            wf2q,
            limit,
            u_dut.route_group_active[group],
            u_dut.bind_group_wants[group],
            u_dut.move_busy
            ));
endtask

// Counts the cycles of each migration before the new engine answered the
// carried head, while the group's records were held. It runs as a thread of
// the test, so the other tests keep their random streams.
longint move_held_cycles;

task automatic count_held_cycles();
  longint run;
  run = 0;
  forever begin
    @(posedge clk);
    if (u_dut.route_move_start) run = 0;
    else if (u_dut.move_busy && !u_dut.move_carried_seen) run++;
    if (u_dut.move_done) move_held_cycles = run;
  end
endtask

// Longest run of cycles without a decision for the group, between two cycles
function automatic longint longest_gap(input int group, input longint from_cycle,
                                       input longint to_cycle);
  longint last;
  longint gap;
  last = from_cycle;
  gap  = 0;
  foreach (decisions[i]) begin
    if (decisions[i].cycle < from_cycle || decisions[i].cycle > to_cycle) continue;
    if (ref_model.sub_active[decisions[i].queue/CLASSES].group != group) continue;
    if (decisions[i].cycle - last > gap) gap = decisions[i].cycle - last;
    last = decisions[i].cycle;
  end
  if (to_cycle - last > gap) gap = to_cycle - last;
  return gap;
endfunction

// -----------------------------------------------------------------------------
// Backlogged group moved both ways
// -----------------------------------------------------------------------------

task automatic test_move_both_ways();
  int     movers     [$];
  int     others     [$];
  int     everyone   [$];
  int     queues     [$];
  int     children;
  longint waited;
  longint began;
  longint gap_before;
  longint gap_during;
  int     marks      [2];
  string  names      [2];
  names = '{"to_wf2q", "to_dwrr"};

  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  cfg_group(0, 512);
  cfg_group(1, 512);
  cfg_sub_range(0, 300, 0, 1024);
  cfg_sub_range(300, 4, 1, 1024);
  commit();
  // A move to WF2Q+ is refused above HIGH, so HIGH is raised to 340
  reg_write(16'h0388, 32'h0154_0040);
  for (int s = 0; s < 300; s++) movers.push_back(s);
  for (int s = 300; s < 304; s++) others.push_back(s);
  everyone = {movers, others};
  queues_of(everyone, 8'h04, queues);
  keep_decisions = 1'b1;
  fast_responses();
  load_frames(everyone, 8'h04, 2, 64, 200);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);

  fork
    count_held_cycles();
    refill(queues, 2, 1000000, 64, 200);
    begin
      wait_decisions(900, 200000);
      for (int pass = 0; pass < 2; pass++) begin
        bit wf2q;
        wf2q = (pass == 0);
        began = cycle;
        gap_before = longest_gap(1, cycle - 6000, cycle);
        cfg_group(0, 512, wf2q, 0);
        commit();
        wait_group_mode(0, wf2q, 200000, waited);
        children = int'(u_dut.move_last_children);
        measure($sformatf("move_%0s_cycles", names[pass]), real'(u_dut.move_last_cycles), "cycles",
                "stated");
        measure($sformatf("move_%0s_children", names[pass]), real'(children), "children", "300");
        measure($sformatf("move_%0s_held_cycles", names[pass]), real'(move_held_cycles), "cycles",
                "stated");
        if (children != 300)
          tb_fail($sformatf("the migration %0s moved %0d children, not 300", names[pass], children
                  ));
        gap_during = longest_gap(1, began, cycle);
        measure($sformatf("group1_gap_%0s", names[pass]), real'(gap_during), "cycles", $sformatf(
                "<= %0d", gap_before + 200));
        if (gap_during > gap_before + 200)
          tb_fail($sformatf(
                  "group 1 waited %0d cycles during the migration %0s, %0d before",
                  gap_during,
                  names[pass],
                  gap_before
                  ));
        marks[pass] = decisions.size();
        wait_decisions(900, 200000);
        if (longest_gap(0, cycle - 3000, cycle) > 3000)
          tb_fail($sformatf("group 0 made no decision after the migration %0s", names[pass]));
      end
    end
  join_any
  disable fork;
  sched_enable(1'b1);
  wait_drain(400000);
endtask

// -----------------------------------------------------------------------------
// Reconfiguration under traffic
// -----------------------------------------------------------------------------

// Longest time between two decisions of each group inside a window, with the
// window's own edges counted as decisions
function automatic void group_gaps(input longint from_cycle, input longint to_cycle,
                                   output longint gaps[GROUPS_MAX]);
  longint last[GROUPS_MAX];
  foreach (last[g]) begin
    last[g] = from_cycle;
    gaps[g] = 0;
  end
  foreach (decisions[i]) begin
    int g;
    g = decisions[i].group;
    if (g < 0 || decisions[i].cycle < from_cycle || decisions[i].cycle > to_cycle) continue;
    if (decisions[i].cycle - last[g] > gaps[g]) gaps[g] = decisions[i].cycle - last[g];
    last[g] = decisions[i].cycle;
  end
  foreach (last[g]) if (to_cycle - last[g] > gaps[g]) gaps[g] = to_cycle - last[g];
endfunction

function automatic longint group_gap(input int group, input longint from_cycle,
                                     input longint to_cycle);
  longint gaps[GROUPS_MAX];
  group_gaps(from_cycle, to_cycle, gaps);
  return gaps[group];
endfunction

// A group counts as stalled when its longest gap grows past twice the gap of
// the run without the change, plus 64 cycles for the decision latency and the
// random response times.
task automatic compare_gaps(input int groups[$], input longint base[GROUPS_MAX],
                            input longint seen[GROUPS_MAX], input string change);
  foreach (groups[i]) begin
    int g;
    g = groups[i];
    $display("GAP %0s group %0d: longest %0d cycles without the %0s, %0d cycles with it",
             test_name, g, base[g], change, seen[g]);
    measure($sformatf("group%0d_longest_gap", g), real'(seen[g]), "cycles", $sformatf(
            "<= %0d (2 x %0d without the %0s, plus 64)", 2 * base[g] + 64, base[g], change));
    if (seen[g] > 2 * base[g] + 64)
      tb_fail($sformatf(
              "group %0d waited %0d cycles between decisions with the %0s, %0d without",
              g,
              seen[g],
              change,
              base[g]
              ));
  end
endtask

// Polls IRQ_STATUS until the cause is set and clears it
task automatic wait_irq(input int cause, input longint limit, output bit seen);
  logic   [31:0] irq_status;
  longint        started;
  started = cycle;
  seen    = 1'b0;
  do begin
    reg_read(REG_IRQ_STATUS, irq_status);
    seen = irq_status[cause];
  end while (!seen && cycle - started < limit);
  if (seen) reg_write(REG_IRQ_STATUS, 32'(1) << cause);
endtask

task automatic irq_clear_all();
  reg_write(REG_IRQ_STATUS, 32'hFFFF);
endtask

// Counts of the first run of a test are kept apart from the second, which
// the end-of-test checks see.
task automatic end_first_run(input string what);
  wait_drain(400000);
  if (ref_model.enqueued != ref_model.dequeued)
    tb_fail($sformatf(
            "%0s: enqueued %0d, dequeued %0d", what, ref_model.enqueued, ref_model.dequeued));
  errlog_collect();
  foreach (errlog_count[c])
    if (errlog_count[c] != 0)
      tb_fail($sformatf("%0s: %0d error records of cause %0d", what, errlog_count[c], c));
  if (u_qm.errors != 0) tb_fail($sformatf("%0s: %0d queue-manager errors", what, u_qm.errors));
  $display("SUMMARY %0s %0s: enqueued %0d dequeued %0d", test_name, what, ref_model.enqueued,
           ref_model.dequeued);
  decisions.delete();
endtask

// -----------------------------------------------------------------------------
// Use case 5: group mode switched under traffic
// -----------------------------------------------------------------------------

localparam int UC5_SWITCHED = 0;
localparam int UC5_BIG_SUBS = 300;
localparam int UC5_SPAN = 25000;
localparam int UC5_WARM = 10000;
localparam int UC5_LOW_THRESHOLD = 64;
localparam int UC5_HIGH_THRESHOLD = 341;

// Port 0 carries group 0 (300 subscribers, half the port) beside WF2Q+ group 1
// and DWRR groups 2 and 3. Ports 1 to 3 carry groups 0 and 1 of their own,
// and group 16 is WF2Q+. Every subscriber sends class 2 only. Group 0's
// subscribers have equal quanta, and the even ones twice the weight of the
// odd ones, so the even half takes 2/3 of the group's bytes in WF2Q+ and
// about half in DWRR, where the ring holds them in turn. The high mode
// threshold is raised to 341, because a move to WF2Q+ is refused while the
// active count is above it and its reset value is 256.
task automatic uc5_mode_setup(output int queues[$], output int others[$]);
  int subs[$];
  int sub;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_25G, 2000);
  cfg_group(UC5_SWITCHED, 512);
  cfg_sub_range(0, UC5_BIG_SUBS, UC5_SWITCHED, 256, 0, 256 * UC5_BIG_SUBS * 3 / 2);
  for (int s = 0; s < UC5_BIG_SUBS; s += 2)
    cfg_sub(s, UC5_SWITCHED, 256, 0, 256 * UC5_BIG_SUBS * 3 / 4);
  for (int s = 0; s < UC5_BIG_SUBS; s++) subs.push_back(s);
  sub = UC5_BIG_SUBS;
  for (int g = 1; g < 4; g++) begin
    cfg_group(g, 1536, g == 1);
    cfg_sub_range(sub, 4, g, 512, 0, 1024);
    for (int k = 0; k < 4; k++) subs.push_back(sub + k);
    others.push_back(g);
    sub += 4;
  end
  for (int p = 1; p < 4; p++)
    for (int k = 0; k < 2; k++) begin
      int g;
      g = p * GROUPS_PER_PORT_MAX + k;
      cfg_group(g, 512, g == GROUPS_PER_PORT_MAX);
      cfg_sub_range(sub, 4, g, 512, 0, 1024);
      for (int n = 0; n < 4; n++) subs.push_back(sub + n);
      others.push_back(g);
      sub += 4;
    end
  dr22_thresholds(UC5_LOW_THRESHOLD, UC5_HIGH_THRESHOLD);
  commit();
  irq_clear_all();
  keep_decisions = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.group_unchecked[UC5_SWITCHED] = 1'b1;
  ref_model.max_len = 200;
  queues_of(subs, 8'h04, queues);
  load_frames(subs, 8'h04, 3, 64, 200);
  while (u_qm.waiting() != 0) @(posedge clk);
endtask

// One commit of group 0's row, then the move it asks for. A commit that keeps
// the mode must move nothing.
task automatic uc5_mode_commit(input bit wf2q, input bit moves, output longint moved_cycle);
  bit     moved;
  longint started;
  cfg_group(UC5_SWITCHED, 512, wf2q);
  started = cycle;
  commit();
  if (moves) begin
    wait_irq(IRQ_MODE_MOVED, UC5_SPAN / 2, moved);
    moved_cycle = cycle;
    measure($sformatf("move_to_%0s_cycles", wf2q ? "wf2q" : "dwrr"), real'(cycle - started),
            "cycles", "from the commit write to MODE_MOVED seen, not a pass rule");
    measure($sformatf("group%0d_longest_gap_to_%0s", UC5_SWITCHED, wf2q ? "wf2q" : "dwrr"),
            real'(group_gap(UC5_SWITCHED, started, cycle)), "cycles", "not a pass rule");
    if (!moved)
      tb_fail($sformatf(
              "group %0d did not report its move to %0s within %0d cycles",
              UC5_SWITCHED,
              wf2q ? "WF2Q+" : "DWRR",
              UC5_SPAN / 2
              ));
  end else begin
    moved_cycle = cycle;
    wait_irq(IRQ_MODE_MOVED, 200, moved);
    if (moved) tb_fail("a commit that changed no mode raised MODE_MOVED");
  end
endtask

// Share of group 0's bytes taken by its even subscribers between two cycles
function automatic real uc5_even_share(input longint from_cycle, input longint to_cycle);
  longint even;
  longint all;
  even = 0;
  all  = 0;
  foreach (decisions[i]) begin
    if (decisions[i].group != UC5_SWITCHED) continue;
    if (decisions[i].cycle < from_cycle || decisions[i].cycle > to_cycle) continue;
    all += decisions[i].length;
    if ((decisions[i].queue / CLASSES) % 2 == 0) even += decisions[i].length;
  end
  return (all == 0) ? 0.0 : real'(even) / real'(all);
endfunction

// Checks that group 0 shares as its mode should between two cycles
task automatic uc5_check_mode_share(input string phase, input bit wf2q, input longint from_cycle,
                                    input longint to_cycle);
  real share;
  share = uc5_even_share(from_cycle, to_cycle);
  measure($sformatf("even_share_%0s", phase), share, "of group 0's bytes",
          wf2q ? "0.60 to 0.73 (2/3 in WF2Q+)" : "0.35 to 0.65 (1/2 in DWRR)");
  if (wf2q ? (share < 0.60 || share > 0.73) : (share < 0.35 || share > 0.65))
    tb_fail($sformatf(
            "the even half of group 0 took %0.3f of its bytes %0s, as if not in %0s",
            share,
            phase,
            wf2q ? "WF2Q+" : "DWRR"
            ));
endtask

// Two commits of group 0's row UC5_SPAN cycles apart, DWRR to WF2Q+ and back
// when `switch_mode` is set and DWRR twice otherwise. Gives the longest gap of
// every group over both spans, and checks group 0's shares in each mode.
task automatic uc5_mode_run(input bit switch_mode, output longint gaps[GROUPS_MAX],
                            output int others[$]);
  int     queues      [$];
  longint from_cycle;
  longint to_cycle;
  longint first_move;
  longint second_move;
  uc5_mode_setup(queues, others);
  sched_enable(1'b1);
  fork
    refill(queues, 3, 64'd1 << 40, 64, 200);
    begin
      repeat (UC5_WARM) @(posedge clk);
      from_cycle = cycle;
      uc5_mode_commit(switch_mode, switch_mode, first_move);
      while (cycle < from_cycle + UC5_SPAN) @(posedge clk);
      uc5_mode_commit(1'b0, switch_mode, second_move);
      while (cycle < from_cycle + 2 * UC5_SPAN) @(posedge clk);
      to_cycle = cycle;
    end
  join_any
  disable fork;
  group_gaps(from_cycle, to_cycle, gaps);
  uc5_check_mode_share("before_the_commits", 1'b0, from_cycle - UC5_WARM + 2000, from_cycle);
  uc5_check_mode_share("between_the_commits", switch_mode, first_move + 2000,
                       from_cycle + UC5_SPAN);
endtask

task automatic test_uc5_mode_switch();
  longint base  [GROUPS_MAX];
  longint seen  [GROUPS_MAX];
  int     others[         $];
  uc5_mode_run(1'b0, base, others);
  end_first_run("run without the switch");
  others.delete();
  uc5_mode_run(1'b1, seen, others);
  compare_gaps(others, base, seen, "mode switch");
  wait_drain(400000);
endtask

// -----------------------------------------------------------------------------
// Use case 5: weights and port rates changed under traffic
// -----------------------------------------------------------------------------

localparam int UC5_STEPS = 3;
localparam int UC5_STEP_SPAN = 30000;
localparam int UC5_SETTLE = 40;
localparam int UC5_WINDOW = 800;

// Port 0 holds DWRR groups 0 to 2 and WF2Q+ group 3, four subscribers each.
// Groups 16 and 17 on port 1 see the rate changes, and groups 32, 33, 48 and
// 49 on ports 2 and 3 keep their configuration throughout.
localparam int UC5_WATCHED[4] = '{32, 33, 48, 49};

// Values of one step: group weights on port 0, quanta of group 0, weights of
// group 3 and the rate of port 1. Step 3 is also the starting configuration.
task automatic uc5_weights_stage(input int step);
  int    group_recip[4] [4];
  int    quanta     [4] [4];
  int    heap_recip [4] [4];
  rate_e rates      [4];
  group_recip = '{
      '{512, 1024, 2048, 2048},
      '{2048, 2048, 1024, 512},
      '{1024, 1024, 1024, 1024},
      '{1024, 1024, 1024, 1024}
  };
  quanta = '{
      '{256, 512, 768, 1024},
      '{1024, 768, 512, 256},
      '{512, 512, 512, 512},
      '{512, 512, 512, 512}
  };
  heap_recip = '{
      '{512, 1024, 2048, 2048},
      '{2048, 2048, 1024, 512},
      '{1024, 1024, 1024, 1024},
      '{1024, 1024, 1024, 1024}
  };
  rates = '{RATE_1G, RATE_10G, RATE_25G, RATE_25G};
  for (int g = 0; g < 4; g++) cfg_group(g, group_recip[step][g], g == 3);
  for (int k = 0; k < 4; k++) begin
    cfg_sub(k, 0, quanta[step][k], 0, 1024);
    cfg_sub(12 + k, 3, 512, 0, heap_recip[step][k]);
  end
  cfg_port(1, rates[step], 2000);
endtask

task automatic uc5_weights_setup(output int queues[$]);
  int subs[$];
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_25G, 2000);
  for (int g = 1; g < 3; g++) cfg_sub_range(4 * g, 4, g, 512, 0, 1024);
  uc5_weights_stage(UC5_STEPS);
  for (int k = 0; k < 2; k++) begin
    cfg_group(GROUPS_PER_PORT_MAX + k, 512);
    cfg_sub_range(16 + 4 * k, 4, GROUPS_PER_PORT_MAX + k, 512, 0, 1024);
  end
  foreach (UC5_WATCHED[i]) begin
    cfg_group(UC5_WATCHED[i], 512);
    cfg_sub_range(24 + 4 * i, 4, UC5_WATCHED[i], 512, 0, 1024);
  end
  for (int s = 0; s < 24 + 4 * $size(UC5_WATCHED); s++) subs.push_back(s);
  commit();
  keep_decisions = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.max_len = 200;
  queues_of(subs, 8'h04, queues);
  load_frames(subs, 8'h04, 3, 64, 200);
  while (u_qm.waiting() != 0) @(posedge clk);
endtask

// Checks one share of a window's bytes against its byte bound
task automatic check_share(input string what, input longint bytes, input longint total,
                           input real share, input longint bound);
  real expected;
  expected = share * real'(total);
  measure(what, real'(bytes) / real'(total), "of the window", $sformatf("%0.4f", share));
  if (real'(bytes) > expected + real'(bound) || real'(bytes) < expected - real'(bound))
    tb_fail($sformatf(
            "%0s: %0d of %0d bytes, %0.0f expected within %0d", what, bytes, total, expected, bound
            ));
endtask

// Shares on port 0 over UC5_WINDOW decisions from index `first`, against the
// active configuration of the model. The bounds are those of each discipline
// over a window that starts and ends at arbitrary decisions, with one more
// maximum frame for a stamp taken before the commit.
task automatic uc5_check_shares(input int step, input int first);
  longint group_bytes_seen[ 4];
  longint group_frames    [ 4];
  longint sub_bytes_seen  [16];
  longint total;
  longint group0_total;
  longint group3_total;
  real    weight_sum;
  int     quantum_sum;
  int     quantum_top;
  int     taken;
  int     max_len;
  max_len = ref_model.max_len;
  foreach (group_bytes_seen[g]) begin
    group_bytes_seen[g] = 0;
    group_frames[g] = 0;
  end
  foreach (sub_bytes_seen[s]) sub_bytes_seen[s] = 0;
  total = 0;
  taken = 0;
  for (int i = first; i < decisions.size() && taken < UC5_WINDOW; i++) begin
    if (decisions[i].port != 0) continue;
    group_bytes_seen[decisions[i].group] += decisions[i].length;
    group_frames[decisions[i].group]++;
    sub_bytes_seen[decisions[i].queue/CLASSES] += decisions[i].length;
    total += decisions[i].length;
    taken++;
  end
  if (taken < UC5_WINDOW) begin
    tb_fail($sformatf("step %0d: only %0d decisions of port 0 in the window", step, taken));
    return;
  end

  // groups at the port
  weight_sum = 0.0;
  for (int g = 0; g < 4; g++) weight_sum += 1.0 / real'(ref_model.group_recip_active[g]);
  for (int g = 0; g < 4; g++)
    check_share($sformatf("step%0d_group%0d_share", step, g), group_bytes_seen[g], total,
                (1.0 / real'(ref_model.group_recip_active[g])) / weight_sum,
                3 * max_len + group_frames[g]);

  // DWRR subscribers of group 0 by quantum
  quantum_sum = 0;
  quantum_top = 0;
  for (int s = 0; s < 4; s++) begin
    quantum_sum += ref_model.sub_active[s].quantum;
    if (ref_model.sub_active[s].quantum > quantum_top)
      quantum_top = ref_model.sub_active[s].quantum;
  end
  group0_total = group_bytes_seen[0];
  for (int s = 0; s < 4; s++)
    check_share($sformatf("step%0d_sub%0d_share", step, s), sub_bytes_seen[s], group0_total,
                real'(ref_model.sub_active[s].quantum) / real'(quantum_sum),
                2 * (quantum_top + max_len));

  // WF2Q+ subscribers of group 3 by weight
  weight_sum = 0.0;
  for (int s = 12; s < 16; s++) weight_sum += 1.0 / real'(ref_model.sub_active[s].recip);
  group3_total = group_bytes_seen[3];
  for (int s = 12; s < 16; s++)
    check_share($sformatf("step%0d_sub%0d_share", step, s), sub_bytes_seen[s], group3_total,
                (1.0 / real'(ref_model.sub_active[s].recip)) / weight_sum,
                3 * max_len + group_frames[3]);
endtask

// Index of the decision after `count` more decisions of a port
task automatic wait_port_decisions(input int port, input int count, input longint limit,
                                   output int index);
  int     seen;
  int     next;
  longint waited;
  seen   = 0;
  next   = decisions.size();
  waited = 0;
  index  = -1;
  while (seen < count && waited < limit) begin
    @(posedge clk);
    waited++;
    while (next < decisions.size()) begin
      if (decisions[next].port == port) seen++;
      next++;
      if (seen == count) break;
    end
  end
  if (seen == count) index = next;
  else
    tb_fail($sformatf("port %0d made %0d of %0d decisions in %0d cycles", port, seen, count, limit
            ));
endtask

// Three commits UC5_STEP_SPAN cycles apart, with new values when `change` is
// set and the starting values again otherwise. Shares and the rate of port 1
// are checked after every commit in both runs.
task automatic uc5_weights_run(input bit change, output longint gaps[GROUPS_MAX]);
  int     queues     [$];
  longint from_cycle;
  longint to_cycle;
  uc5_weights_setup(queues);
  sched_enable(1'b1);
  fork
    refill(queues, 3, 64'd1 << 40, 64, 200);
    begin
      repeat (3000) @(posedge clk);
      from_cycle = cycle;
      for (int step = 0; step < UC5_STEPS; step++) begin
        int    settled;
        int    ended;
        int    rate_first;
        int    skipped;
        real   used;
        rate_e rate;
        uc5_weights_stage(change ? step : UC5_STEPS);
        commit();
        rate_first = decisions.size();
        wait_port_decisions(0, UC5_SETTLE, 20000, settled);
        if (settled >= 0) begin
          wait_port_decisions(0, UC5_WINDOW, 40000, ended);
          if (ended >= 0) uc5_check_shares(step, settled);
        end
        while (cycle < from_cycle + (step + 1) * UC5_STEP_SPAN) @(posedge clk);

        // port 1 from its fourth frame after the commit to the end of the step
        rate = ref_model.port_active[1].rate;
        skipped = 0;
        while (rate_first < decisions.size() - 1 && skipped < 4) begin
          if (decisions[rate_first].port == 1) skipped++;
          rate_first++;
        end
        used = port_utilisation(1, rate_first, decisions.size() - 1, rate);
        measure($sformatf("step%0d_port1_utilisation", step), used, "of line rate", "0.95 to 1.05");
        if (used < 0.95 || used > 1.05)
          tb_fail($sformatf("step %0d: port 1 used %0.3f of its rate %0s", step, used, rate.name()
                  ));
      end
      to_cycle = cycle;
    end
  join_any
  disable fork;
  group_gaps(from_cycle, to_cycle, gaps);
endtask

task automatic test_uc5_weights_rates();
  longint base   [GROUPS_MAX];
  longint seen   [GROUPS_MAX];
  int     watched[         $];
  foreach (UC5_WATCHED[i]) watched.push_back(UC5_WATCHED[i]);
  uc5_weights_run(1'b0, base);
  end_first_run("run without the changes");
  uc5_weights_run(1'b1, seen);
  compare_gaps(watched, base, seen, "changes");
  wait_drain(400000);
endtask

// -----------------------------------------------------------------------------
// Mode registers
// -----------------------------------------------------------------------------

localparam logic [15:0] MODE_REG_STATUS = 16'h0380;
localparam logic [15:0] MODE_REG_REFUSED = 16'h0384;
localparam logic [15:0] MODE_REG_THRESHOLD = 16'h0388;
localparam logic [15:0] MODE_REG_MOVES = 16'h038C;
localparam logic [15:0] MODE_REG_MOVE_LAST = 16'h0390;
localparam logic [15:0] MODE_REG_ENGINES = 16'h0394;

task automatic cfg_group_mode(input int group, input int recip, input group_mode_e mode);
  group_cfg_t row;
  row              = '0;
  row.mode         = mode;
  row.recip_weight = RECIP_W'(recip);
  table_write(TBL_GROUP_CFG, group, IND_DATA_W'(row), $bits(group_cfg_t));
  ref_model.set_group(group, recip, mode == MODE_WF2QP, 0);
endtask

task automatic read_binding(input int group, output logic [31:0] row);
  logic [IND_DATA_W-1:0] data;
  table_access(TBL_HEAP_BIND, group, '0, 1, 1'b0, data);
  row = data[31:0];
endtask

// Keeps the listed queues at a depth while the flag is set
task automatic refill_while(input int queues[$], input int depth, ref bit enable);
  while (enable) begin
    @(posedge clk);
    if (u_qm.waiting() > 8) continue;
    foreach (queues[i]) begin
      if (u_qm.held(queues[i]) + count_waiting(queues[i]) < depth) begin
        u_qm.store(queues[i], draw_length(64, 200));
        if (u_qm.waiting() > 8) break;
      end
    end
  end
endtask

// An indirect access to the group mode tables that is expected to end with
// ERROR
task automatic expect_ind_error(input table_e table_id, input int row, input bit write);
  logic [31:0] status;
  int          polls;
  reg_write(REG_IND_ADDR, (32'(table_id) << IND_ADDR_TABLE_LSB) | 32'(row[15:0]));
  reg_write(REG_IND_CMD, write ? (32'(1) << IND_CMD_WRITE) : (32'(1) << IND_CMD_READ));
  polls = 0;
  do begin
    reg_read(REG_IND_CMD, status);
    polls++;
  end while (status[IND_CMD_BUSY] && polls < 2000);
  if (status[IND_CMD_BUSY] || !status[IND_CMD_DONE] || !status[IND_CMD_ERROR])
    tb_fail($sformatf(
            "table %0d row %0d %0s ended with IND_CMD 0x%08h, not an error",
            table_id,
            row,
            write ? "write" : "read",
            status
            ));
endtask

// -----------------------------------------------------------------------------
// Mode registers and table accesses
// -----------------------------------------------------------------------------

task automatic test_mode_regs();
  logic [31:0] value;
  logic [31:0] row;
  logic [15:0] words [5];
  start_block();

  // thresholds: a high threshold past the heap is taken as the heap size
  reg_read(MODE_REG_THRESHOLD, value);
  if (value != 32'h0100_0040) tb_fail($sformatf("MODE_THRESHOLD resets to 0x%08h", value));
  reg_write(MODE_REG_THRESHOLD, 32'h01FF_0010);
  reg_read(MODE_REG_THRESHOLD, value);
  if (value != 32'h0155_0010)
    tb_fail($sformatf("MODE_THRESHOLD reads 0x%08h after 0x01FF0010, not 0x01550010", value));
  reg_write(MODE_REG_THRESHOLD, 32'h00C8_0020);
  reg_read(MODE_REG_THRESHOLD, value);
  if (value != 32'h00C8_0020) tb_fail($sformatf("MODE_THRESHOLD reads 0x%08h", value));

  // read-only words keep their values
  reg_write(MODE_REG_STATUS, 32'hFFFF_FFFF);
  reg_write(MODE_REG_REFUSED, 32'hFFFF_FFFF);
  words = '{
      MODE_REG_STATUS,
      MODE_REG_REFUSED,
      MODE_REG_MOVES,
      MODE_REG_MOVE_LAST,
      MODE_REG_ENGINES
  };
  foreach (words[i]) begin
    reg_read(words[i], value);
    if (value != 0) tb_fail($sformatf("register 0x%03h reads 0x%08h after reset", words[i], value));
  end

  // binding rows, and the accesses that must fail
  cfg_group_mode(3, 256, MODE_AUTO);
  cfg_group_mode(4, 256, MODE_WF2QP);
  commit();
  read_binding(3, row);
  if (row[5:4] != 2'(MODE_AUTO) || row[0] || row[6])
    tb_fail($sformatf("idle automatic group 3 has binding row 0x%08h", row));
  read_binding(4, row);
  if (row[5:4] != 2'(MODE_WF2QP) || !row[0] || !row[6])
    tb_fail($sformatf("WF2Q+ group 4 has binding row 0x%08h", row));
  reg_read(MODE_REG_MOVES, value);
  if (value[31:16] != 16'd1)
    tb_fail($sformatf("MODE_MOVES reads 0x%08h after one idle move", value));
  expect_ind_error(TBL_HEAP_BIND, 3, 1'b1);
  expect_ind_error(TBL_HEAP_BIND, GROUPS_MAX, 1'b0);
  expect_ind_error(TBL_HEAP, 0, 1'b0);
  measure("mode_register_checks", 1.0, "", "1");
endtask

// -----------------------------------------------------------------------------
// A ninth WF2Q+ group without an engine
// -----------------------------------------------------------------------------

task automatic test_mode_no_engine();
  int          subs         [$];
  logic [31:0] value;
  logic [31:0] row;
  logic [31:0] irq_status;
  int          engines_seen;
  start_block();
  cfg_equal_profile(0);
  for (int p = 0; p < 9; p++) begin
    cfg_port(p, RATE_25G, 2000);
    cfg_group(p * GROUPS_PER_PORT_MAX, 256, 1'b1, p % 8);
    for (int k = 0; k < 4; k++) begin
      cfg_sub(p * 4 + k, p * GROUPS_PER_PORT_MAX, 512 * (k + 1), 0, 256 * 4);
      subs.push_back(p * 4 + k);
    end
  end
  ref_model.set_group(8 * GROUPS_PER_PORT_MAX, 256, 1'b0, 0);
  commit();

  // status, count, interrupt and the binding rows
  reg_read(MODE_REG_STATUS, value);
  measure("mode_status_no_engine", real'(value[0]), "", "1");
  if (!value[0]) tb_fail($sformatf("MODE_STATUS 0x%08h does not report the refused group", value));
  if (value[23:16] != 8'(8 * GROUPS_PER_PORT_MAX))
    tb_fail(
        $sformatf(
        "MODE_STATUS 0x%08h names group %0d, not %0d", value, value[23:16], 8 * GROUPS_PER_PORT_MAX
        ));
  reg_read(MODE_REG_REFUSED, value);
  measure("mode_refused_count", real'(value[15:0]), "", "1");
  if (value[15:0] != 16'd1)
    tb_fail($sformatf("MODE_REFUSED counts %0d refusals, not 1", value[15:0]));
  reg_read(REG_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_CAUSE_MODE_REFUSED])
    tb_fail($sformatf("IRQ_STATUS 0x%08h lacks the refused move", irq_status));
  if (!irq_status[IRQ_CAUSE_MODE_MOVED])
    tb_fail($sformatf("IRQ_STATUS 0x%08h lacks the moved groups", irq_status));
  reg_write(REG_IRQ_STATUS, (32'(1) << IRQ_CAUSE_MODE_REFUSED) | (32'(1) << IRQ_CAUSE_MODE_MOVED));
  engines_seen = 0;
  for (int p = 0; p < 9; p++) begin
    read_binding(p * GROUPS_PER_PORT_MAX, row);
    if (row[5:4] != 2'(MODE_WF2QP) || !row[6])
      tb_fail($sformatf("binding row of group %0d is 0x%08h", p * GROUPS_PER_PORT_MAX, row));
    if (p < 8) begin
      if (!row[0] || row[7])
        tb_fail($sformatf("group %0d has no engine (row 0x%08h)", p * GROUPS_PER_PORT_MAX, row));
      engines_seen |= 1 << row[3:1];
    end else if (row[0] || !row[7]) begin
      tb_fail($sformatf("the ninth group is not reported waiting (row 0x%08h)", row));
    end
  end
  if (engines_seen != 8'hFF)
    tb_fail($sformatf("engines bound 0x%02h, not all eight", engines_seen));
  reg_read(MODE_REG_ENGINES, value);
  if (value[7:0] != 8'hFF)
    tb_fail($sformatf("MODE_ENGINES 0x%08h does not show eight bound", value));

  // the error log holds the refusal
  errlog_collect();
  measure("errlog_no_engine", real'(errlog_count[ERR_NO_ENGINE]), "records", "1");
  if (errlog_count[ERR_NO_ENGINE] != 1)
    tb_fail($sformatf("%0d NO_ENGINE records, not 1", errlog_count[ERR_NO_ENGINE]));

  // The record is accounted for here, so the closing check of the log, which
  // expects none, does not count it again.
  errlog_count[ERR_NO_ENGINE] = 0;

  keep_decisions = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.max_len = 200;
  fast_responses();
  load_frames(subs, 8'h04, 40, 64, 200);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_drain(200000);
  run_fairness  = 1'b1;
  fairness_args = "--dwrr --wf2q-subs";
endtask

// -----------------------------------------------------------------------------
// An automatic group follows its active count
// -----------------------------------------------------------------------------

task automatic test_mode_auto();
  int            steady       [$];
  int            burst        [$];
  int            everyone     [$];
  int            steady_queues[$];
  int            burst_queues [$];
  bit            steady_on;
  bit            burst_on;
  longint        waited;
  logic   [31:0] value;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  cfg_group_mode(0, 512, MODE_AUTO);
  cfg_group(1, 512);
  cfg_sub_range(0, 300, 0, 1024);
  cfg_sub_range(300, 4, 1, 1024);
  commit();
  reg_read(MODE_REG_THRESHOLD, value);
  if (value[8:0] != 9'd64 || value[24:16] != 9'd256)
    tb_fail($sformatf("MODE_THRESHOLD resets to 0x%08h", value));
  for (int s = 0; s < 30; s++) steady.push_back(s);
  for (int s = 300; s < 304; s++) steady.push_back(s);
  for (int s = 30; s < 300; s++) burst.push_back(s);
  everyone = {steady, burst};
  queues_of(steady, 8'h04, steady_queues);
  queues_of(burst, 8'h04, burst_queues);
  keep_decisions = 1'b1;
  fast_responses();
  load_frames(everyone, 8'h04, 2, 64, 200);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  steady_on = 1'b1;
  burst_on  = 1'b1;

  fork
    refill_while(steady_queues, 2, steady_on);
    refill_while(burst_queues, 2, burst_on);
  join_none

  // 300 active children stay in DWRR
  wait_decisions(1500, 200000);
  if (u_dut.route_heap_mode[0]) tb_fail("the automatic group left DWRR with 300 children");

  // down to 34 children: to a heap engine
  burst_on = 1'b0;
  wait_group_mode(0, 1'b1, 400000, waited);
  measure("auto_to_wf2q_children", real'(u_dut.move_last_children), "children", "<= 64");
  wait_decisions(500, 200000);

  // back up to 300: to DWRR
  burst_on = 1'b1;
  fork
    refill_while(burst_queues, 2, burst_on);
  join_none
  wait_group_mode(0, 1'b0, 400000, waited);
  measure("auto_to_dwrr_children", real'(u_dut.move_last_children), "children", "> 256");
  wait_decisions(500, 200000);
  steady_on = 1'b0;
  burst_on  = 1'b0;
  repeat (4) @(posedge clk);

  reg_read(MODE_REG_MOVES, value);
  measure("mode_moves", real'(value[15:0]), "migrations", ">= 2");
  if (value[15:0] < 16'd2) tb_fail($sformatf("MODE_MOVES counts %0d migrations", value[15:0]));
  wait_drain(400000);
endtask

// -----------------------------------------------------------------------------
// A WF2Q+ group that outgrows its heap
// -----------------------------------------------------------------------------

task automatic test_mode_guard();
  int            subs        [$];
  int            first       [$];
  int            queues      [$];
  int            first_queues[$];
  bit            first_on;
  bit            all_on;
  longint        waited;
  logic   [31:0] value;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  cfg_group(0, 256, 1'b1, 0);
  cfg_sub_range(0, 360, 0, 1024, 0, 256);
  commit();
  for (int s = 0; s < 360; s++) subs.push_back(s);
  for (int s = 0; s < 40; s++) first.push_back(s);
  queues_of(subs, 8'h04, queues);
  queues_of(first, 8'h04, first_queues);
  keep_decisions = 1'b1;
  fast_responses();
  load_frames(first, 8'h04, 2, 64, 200);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  if (!u_dut.route_heap_mode[0]) tb_fail("the WF2Q+ group has no engine");
  first_on = 1'b1;
  all_on   = 1'b1;

  fork
    refill_while(first_queues, 2, first_on);
  join_none
  wait_decisions(300, 100000);

  // 360 subscribers: the group leaves its heap before the 342nd child
  fork
    refill_while(queues, 2, all_on);
  join_none
  wait_group_mode(0, 1'b0, 400000, waited);
  reg_read(MODE_REG_REFUSED, value);
  measure("heap_guard_moves", real'(value[31:16]), "", ">= 1");
  if (value[31:16] == 16'd0) tb_fail("MODE_REFUSED counts no move off a full heap");
  wait_decisions(2000, 400000);

  // down to 40: back to its engine
  all_on = 1'b0;
  wait_group_mode(0, 1'b1, 400000, waited);
  wait_decisions(300, 200000);
  first_on = 1'b0;
  repeat (4) @(posedge clk);
  wait_drain(400000);
endtask

// -----------------------------------------------------------------------------
// Automatic mode and the heap size guard
// -----------------------------------------------------------------------------

localparam int ROLE_OFF = 0;
localparam int ROLE_STEADY = 1;
localparam int ROLE_TOGGLE = 2;
localparam int HEAP_ENTRIES_FULL = 341;

// Role of each subscriber of the group under test, and what the binding
// monitor last read
int auto_role[SUBS_MAX];
bit auto_run;
logic [31:0] auto_binding;
longint auto_moves;
longint auto_guarded;
int auto_active_min;
int auto_active_max;
int auto_heap_overfull;

// A steady subscriber keeps three frames of class 2. A toggling one gets a
// single frame now and then, so it is active about half the time.
task automatic auto_traffic(input int subs);
  while (auto_run) begin
    @(posedge clk);
    if (u_qm.waiting() > 8) continue;
    for (int s = 0; s < subs; s++) begin
      int queue;
      queue = s * CLASSES + 2;
      if (auto_role[s] == ROLE_STEADY && u_qm.held(queue) + count_waiting(queue) < 3)
        u_qm.store(queue, draw_length(64, 200));
      else if (auto_role[s] == ROLE_TOGGLE && u_qm.held(
              queue
          ) + count_waiting(
              queue
          ) == 0 && $urandom_range(
              1499
          ) == 0)
        u_qm.store(queue, draw_length(64, 200));
    end
  end
endtask

// The only register user while traffic runs: samples the binding row of the
// group and the move counts every few hundred cycles. A migrating group may
// count more children than its heap holds, because new ones join DWRR.
task automatic auto_monitor(input int group);
  logic [31:0] moves;
  logic [31:0] refused;
  while (auto_run) begin
    int active;
    read_binding(group, auto_binding);
    reg_read(MODE_REG_MOVES, moves);
    reg_read(MODE_REG_REFUSED, refused);
    auto_moves   = longint'(moves[15:0]) + longint'(moves[31:16]);
    auto_guarded = longint'(refused[31:16]);
    active       = int'(auto_binding[21:10]);
    if (active < auto_active_min) auto_active_min = active;
    if (active > auto_active_max) auto_active_max = active;
    if (auto_binding[0] && !auto_binding[9] && active > HEAP_ENTRIES_FULL) auto_heap_overfull++;
    repeat (300) @(posedge clk);
  end
endtask

function automatic void auto_roles(input int first, input int last, input int role);
  for (int s = first; s <= last; s++) auto_role[s] = role;
endfunction

function automatic void auto_window_start();
  auto_active_min = 1 << 30;
  auto_active_max = -1;
endfunction

// Runs one phase and gives the moves made in it
task automatic auto_phase(input string name, input longint cycles, output longint moves);
  longint moves_before;
  moves_before = auto_moves;
  auto_window_start();
  repeat (cycles) @(posedge clk);
  repeat (400) @(posedge clk);
  moves = auto_moves - moves_before;
  $display("PHASE %0s %0s: %0d moves, active %0d to %0d, binding 0x%06h", test_name, name, moves,
           auto_active_min, auto_active_max, auto_binding);
endtask

// Group 0 in automatic mode with LOW 16 and HIGH 48, 60 subscribers and group
// 1 beside it on port 0. The active count is held above HIGH, then made to
// wander around HIGH in DWRR, around LOW, and around HIGH again. The group
// may move only once when it first falls to LOW and once when it first rises
// above HIGH, never while its count wanders afterwards.
task automatic test_auto_mode_hysteresis();
  int            subs         [$];
  longint        moves;
  longint        moves_before;
  logic   [31:0] value;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  cfg_group(0, 320);
  cfg_sub_range(0, 60, 0, 512, 0, 256 * 64);
  cfg_group(1, 1280);
  cfg_sub_range(60, 4, 1, 512, 0, 1024);
  commit();
  reg_write(MODE_REG_THRESHOLD, (32'd48 << 16) | 32'd16);
  reg_read(MODE_REG_THRESHOLD, value);
  if (value != ((32'd48 << 16) | 32'd16)) tb_fail($sformatf("MODE_THRESHOLD reads 0x%08h", value));
  keep_decisions = 1'b1;
  ref_model.group_unchecked[0] = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.max_len = 200;
  foreach (auto_role[s]) auto_role[s] = ROLE_OFF;
  auto_roles(0, 63, ROLE_STEADY);
  for (int s = 0; s < 64; s++) subs.push_back(s);
  load_frames(subs, 8'h04, 3, 64, 200);
  while (u_qm.waiting() != 0) @(posedge clk);

  // automatic mode with 60 active children stays in DWRR
  cfg_group_mode(0, 320, MODE_AUTO);
  commit();
  sched_enable(1'b1);
  auto_run = 1'b1;
  begin
    logic [31:0] moves_now;
    reg_read(MODE_REG_MOVES, moves_now);
    auto_moves = longint'(moves_now[15:0]) + longint'(moves_now[31:16]);
  end
  fork
    auto_traffic(64);
    auto_monitor(0);
    begin
      auto_phase("above_high", 20000, moves);
      if (moves != 0 || auto_binding[0])
        tb_fail($sformatf("the group moved %0d times with 60 active children", moves));

      // around HIGH in DWRR: inside the hysteresis band
      auto_roles(50, 59, ROLE_OFF);
      auto_roles(46, 49, ROLE_TOGGLE);
      auto_phase("around_high_in_dwrr", 30000, moves);
      if (moves != 0 || auto_binding[0])
        tb_fail($sformatf("the group moved %0d times between LOW and HIGH", moves));

      // around LOW: one move to a heap engine
      auto_roles(14, 49, ROLE_OFF);
      auto_roles(14, 17, ROLE_TOGGLE);
      auto_phase("around_low", 40000, moves);
      measure("moves_around_low", real'(moves), "moves", "1");
      if (moves != 1 || !auto_binding[0])
        tb_fail(
            $sformatf(
            "the group moved %0d times around LOW and ends with binding 0x%06h", moves, auto_binding
            ));
      if (auto_active_min > 16 || auto_active_max <= 16)
        tb_fail($sformatf(
                "the active count ran %0d to %0d, not around LOW", auto_active_min, auto_active_max
                ));

      // above HIGH once, then around it: one move back to DWRR
      moves_before = auto_moves;
      auto_roles(0, 49, ROLE_STEADY);
      repeat (4000) @(posedge clk);
      auto_roles(46, 49, ROLE_TOGGLE);
      auto_phase("around_high", 40000, moves);
      moves = auto_moves - moves_before;
      measure("moves_around_high", real'(moves), "moves", "1");
      if (moves != 1 || auto_binding[0])
        tb_fail($sformatf(
                "the group moved %0d times around HIGH and ends with binding 0x%06h",
                moves,
                auto_binding
                ));
      if (auto_active_min > 48 || auto_active_max <= 48)
        tb_fail($sformatf(
                "the active count ran %0d to %0d, not around HIGH", auto_active_min, auto_active_max
                ));
      auto_run = 1'b0;
    end
  join
  wait_drain(400000);
endtask

// Group 0 in WF2Q+ mode with 400 subscribers. With 300 active it stays on its
// heap engine. When the other 100 become active it must move to DWRR before
// its heap passes 341 children, and once its count falls to LOW (64) it must
// return to a heap engine. Nothing may be lost or sent twice throughout.
task automatic test_heap_grow_past_341();
  int     subs    [$];
  longint moves;
  longint guarded;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  cfg_group(0, 320, 1'b1);
  cfg_sub_range(0, 400, 0, 512, 0, 256 * 400);
  cfg_group(1, 1280);
  cfg_sub_range(400, 4, 1, 512, 0, 1024);
  commit();
  keep_decisions = 1'b1;
  ref_model.group_unchecked[0] = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.max_len = 200;
  foreach (auto_role[s]) auto_role[s] = ROLE_OFF;
  auto_roles(0, 299, ROLE_STEADY);
  auto_roles(400, 403, ROLE_STEADY);
  sched_enable(1'b1);
  auto_run = 1'b1;
  begin
    logic [31:0] moves_now;
    reg_read(MODE_REG_MOVES, moves_now);
    auto_moves = longint'(moves_now[15:0]) + longint'(moves_now[31:16]);
  end
  auto_heap_overfull = 0;
  fork
    auto_traffic(404);
    auto_monitor(0);
    begin
      auto_phase("300_active", 20000, moves);
      if (moves != 0 || !auto_binding[0] || auto_active_max < 250)
        tb_fail($sformatf(
                "with 300 active children the group moved %0d times and reads 0x%06h",
                moves,
                auto_binding
                ));
      guarded = auto_guarded;

      // 400 active: moved to DWRR first
      auto_roles(300, 399, ROLE_STEADY);
      auto_phase("400_active", 40000, moves);
      measure("guard_moves", real'(auto_guarded - guarded), "moves", "1");
      measure("heap_samples_past_341", real'(auto_heap_overfull), "samples", "0");
      if (auto_guarded - guarded != 1 || auto_binding[0] || !auto_binding[8])
        tb_fail($sformatf(
                "after growing to 400 children GUARDED rose by %0d and the binding row reads 0x%06h",
                auto_guarded - guarded,
                auto_binding
                ));
      if (auto_heap_overfull != 0)
        tb_fail($sformatf(
                "%0d samples saw the heap engine hold more than 341 children", auto_heap_overfull));
      if (auto_active_max <= HEAP_ENTRIES_FULL)
        tb_fail($sformatf("the active count reached only %0d", auto_active_max));

      // down to 40: back to a heap engine
      auto_roles(40, 399, ROLE_OFF);
      auto_phase("40_active", 60000, moves);
      measure("moves_back_to_heap", real'(moves), "moves", "1");
      if (moves != 1 || !auto_binding[0])
        tb_fail($sformatf(
                "with 40 children the group moved %0d times and reads 0x%06h", moves, auto_binding
                ));
      auto_run = 1'b0;
    end
  join
  wait_drain(400000);
endtask


// -----------------------------------------------------------------------------
// Heaps that overflow together, and moves that meet the heap size
// -----------------------------------------------------------------------------

localparam int DR22_GROUP_A = 0;
localparam int DR22_GROUP_B = GROUPS_PER_PORT_MAX;
localparam int DR22_SUBS = 400;
localparam int DR22_FIRST = 300;
localparam int DR22_OTHERS = 2 * DR22_SUBS;
localparam int DR22_WINDOW = 12000;
localparam int DR22_DEPTH = 2;
localparam logic [15:0] MODE_REG_HELD = 16'h0398;
localparam int MODE_STATUS_HIGH_REFUSED = 2;

// Groups 0 (port 0) and 16 (port 1) are WF2Q+ on engines 0 and 1 with 400
// subscribers each. Groups 1 and 17 beside them, and groups 32, 33, 48 and
// 49 on ports 2 and 3 (33 on engine 2), hold four subscribers each.
task automatic dr22_setup(output int others[$]);
  int sub;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_25G, 2000);
  cfg_group(DR22_GROUP_A, 512, 1'b1, 0);
  cfg_sub_range(0, DR22_SUBS, DR22_GROUP_A, 512, 0, 256 * DR22_SUBS);
  cfg_group(DR22_GROUP_B, 512, 1'b1, 1);
  cfg_sub_range(DR22_SUBS, DR22_SUBS, DR22_GROUP_B, 512, 0, 256 * DR22_SUBS);
  others = '{1, 17, 32, 33, 48, 49};
  sub = DR22_OTHERS;
  foreach (others[i]) begin
    cfg_group(others[i], 512, others[i] == 33, 2);
    cfg_sub_range(sub, 4, others[i], 512, 0, 1024);
    sub += 4;
  end
  commit();
  irq_clear_all();
  keep_decisions = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.group_unchecked[DR22_GROUP_A] = 1'b1;
  ref_model.group_unchecked[DR22_GROUP_B] = 1'b1;
  ref_model.max_len = 200;
  foreach (auto_role[s]) auto_role[s] = ROLE_OFF;
endtask

// Steady subscribers keep DR22_DEPTH frames of class 2
task automatic dr22_traffic(input int subs);
  while (auto_run) begin
    @(posedge clk);
    if (u_qm.waiting() > 8) continue;
    for (int s = 0; s < subs; s++) begin
      int queue;
      queue = s * CLASSES + 2;
      if (auto_role[s] == ROLE_STEADY && u_qm.held(queue) + count_waiting(queue) < DR22_DEPTH)
        u_qm.store(queue, draw_length(64, 200));
    end
  end
endtask

// One run: 300 subscribers of each heap group steady, then the other 100 of
// group A, and of group B too when `both` is set, in the same cycle. Gives
// the longest gap of every group over the window from that cycle.
task automatic dr22_run(input bit both, output longint gaps[GROUPS_MAX], output int others[$]);
  longint        started;
  logic   [31:0] refused_before;
  logic   [31:0] refused_after;
  logic   [31:0] row;
  dr22_setup(others);
  auto_roles(0, DR22_FIRST - 1, ROLE_STEADY);
  auto_roles(DR22_SUBS, DR22_SUBS + DR22_FIRST - 1, ROLE_STEADY);
  auto_roles(DR22_OTHERS, DR22_OTHERS + 4 * others.size() - 1, ROLE_STEADY);
  sched_enable(1'b1);
  auto_run = 1'b1;
  fork
    dr22_traffic(DR22_OTHERS + 4 * others.size());
    begin
      wait_decisions(4000, 100000);
      reg_read(MODE_REG_REFUSED, refused_before);
      started = cycle;
      auto_roles(DR22_FIRST, DR22_SUBS - 1, ROLE_STEADY);
      if (both) auto_roles(DR22_SUBS + DR22_FIRST, 2 * DR22_SUBS - 1, ROLE_STEADY);
      repeat (DR22_WINDOW) @(posedge clk);
      group_gaps(started, cycle, gaps);
      auto_run = 1'b0;
    end
  join
  reg_read(MODE_REG_REFUSED, refused_after);
  measure($sformatf("guarded_moves_%0s", both ? "both" : "one"),
          real'(refused_after[31:16] - refused_before[31:16]), "moves", both ? "2" : "1");
  if (refused_after[31:16] - refused_before[31:16] != (both ? 2 : 1))
    tb_fail($sformatf(
            "GUARDED rose by %0d with %0s overflowing",
            refused_after[31:16] - refused_before[31:16],
            both ? "both groups" : "one group"
            ));
  for (int n = 0; n < (both ? 2 : 1); n++) begin
    int group;
    group = n == 0 ? DR22_GROUP_A : DR22_GROUP_B;
    read_binding(group, row);
    if (row[0] || !row[8])
      tb_fail($sformatf("group %0d passed 341 children and its binding row reads 0x%06h", group, row
              ));
  end
endtask

// DR-22: groups A and B pass 341 children within one migration time. Every
// other group's longest gap over the window is compared with the same run
// in which only group A overflows.
task automatic test_dr22_two_overflow();
  longint base  [GROUPS_MAX];
  longint seen  [GROUPS_MAX];
  int     others[         $];
  dr22_run(1'b0, base, others);
  end_first_run("group A alone");
  dr22_run(1'b1, seen, others);
  compare_gaps(others, base, seen, "second overflow");
  wait_drain(400000);
endtask

// Writes the mode thresholds so a WF2Q+ group of up to 340 subscribers may
// enter a heap
task automatic dr22_thresholds(input int low, input int high);
  reg_write(MODE_REG_THRESHOLD, (32'(high) << 16) | 32'(low));
endtask

// DR-22: group A with 300 backlogged subscribers is moved to WF2Q+, and its 60
// idle subscribers activate while the move runs. The count passes 341, so
// the group must end in DWRR rather than wait behind itself, and it must
// keep being served. How it gets there (a turnaround, or the move and then
// a move back) is not seen at the ports.
task automatic test_dr22_move_with_joiners();
  int            others  [$];
  logic   [31:0] status;
  logic   [31:0] row;
  logic   [31:0] held;
  longint        started;
  longint        polls;
  dr22_setup(others);
  dr22_thresholds(DR22_FIRST + 20, HEAP_ENTRIES_FULL);
  cfg_group(DR22_GROUP_A, 512);
  cfg_group(DR22_GROUP_B, 512);
  commit();
  auto_roles(0, DR22_FIRST - 1, ROLE_STEADY);
  auto_roles(DR22_OTHERS, DR22_OTHERS + 4 * others.size() - 1, ROLE_STEADY);
  sched_enable(1'b1);
  auto_run = 1'b1;
  fork
    dr22_traffic(DR22_OTHERS + 4 * others.size());
    begin
      wait_decisions(3000, 100000);
      cfg_group(DR22_GROUP_A, 512, 1'b1, 0);
      commit();

      // the joiners start as soon as the move is seen
      polls = 0;
      do begin
        reg_read(MODE_REG_STATUS, status);
        polls++;
      end while (!status[1] && polls < 400);
      measure("move_seen_after_polls", real'(polls), "polls", "stated");
      if (!status[1]) tb_fail("MODE_STATUS.MOVING never rose after the move to WF2Q+");
      started = cycle;
      auto_roles(DR22_FIRST, DR22_FIRST + 59, ROLE_STEADY);
      repeat (DR22_WINDOW) @(posedge clk);
      measure("group0_longest_gap", real'(group_gap(DR22_GROUP_A, started, cycle)), "cycles",
              "<= 3000");
      if (group_gap(DR22_GROUP_A, started, cycle) > 3000)
        tb_fail($sformatf(
                "group %0d went %0d cycles without a decision after its joiners",
                DR22_GROUP_A,
                group_gap(
                    DR22_GROUP_A, started, cycle
                )
                ));
      auto_run = 1'b0;
    end
  join
  reg_read(MODE_REG_STATUS, status);
  read_binding(DR22_GROUP_A, row);
  reg_read(MODE_REG_HELD, held);
  $display("DR22 %0s: MODE_STATUS 0x%08h, binding row 0x%06h, MODE_HELD 0x%08h", test_name, status,
           row, held);
  if (status[1]) tb_fail("the move is still running at the end of the window");
  if (row[0])
    tb_fail($sformatf(
            "group %0d holds a heap engine with 360 active (row 0x%06h)", DR22_GROUP_A, row));
  wait_drain(400000);
endtask

// A WF2Q+ commit of group A with 400 backlogged subscribers, above the high
// threshold: the group stays in DWRR and is reported in MODE_STATUS.
task automatic test_dr22_forced_400();
  int          others [$];
  logic [31:0] status;
  logic [31:0] row;
  logic [31:0] held;
  dr22_setup(others);
  cfg_group(DR22_GROUP_A, 512);
  cfg_group(DR22_GROUP_B, 512);
  commit();
  auto_roles(0, DR22_SUBS - 1, ROLE_STEADY);
  auto_roles(DR22_OTHERS, DR22_OTHERS + 4 * others.size() - 1, ROLE_STEADY);
  sched_enable(1'b1);
  auto_run = 1'b1;
  fork
    dr22_traffic(DR22_OTHERS + 4 * others.size());
    begin
      wait_decisions(4000, 100000);
      cfg_group(DR22_GROUP_A, 512, 1'b1, 0);
      ref_model.set_group(DR22_GROUP_A, 512, 1'b0, 0);
      commit();
      repeat (2000) @(posedge clk);
      reg_read(MODE_REG_STATUS, status);
      read_binding(DR22_GROUP_A, row);
      reg_read(MODE_REG_HELD, held);
      repeat (4000) @(posedge clk);
      auto_run = 1'b0;
    end
  join
  $display("DR22 %0s: MODE_STATUS 0x%08h, binding row 0x%06h, MODE_HELD 0x%08h", test_name, status,
           row, held);
  measure("mode_status_high_refused", real'(status[MODE_STATUS_HIGH_REFUSED]), "", "1");
  if (!status[MODE_STATUS_HIGH_REFUSED] || int'(status[31:24]) != DR22_GROUP_A)
    tb_fail($sformatf(
            "MODE_STATUS 0x%08h does not report group %0d held above HIGH", status, DR22_GROUP_A));
  if (held[15:0] != 16'd1)
    tb_fail($sformatf("MODE_HELD counts %0d refusals above HIGH, not 1", held[15:0]));
  if (row[0] || !row[6] || row[7])
    tb_fail($sformatf("binding row of group %0d reads 0x%06h", DR22_GROUP_A, row));
  wait_drain(400000);
endtask

// -----------------------------------------------------------------------------
// A commit that lands while a group moves
// -----------------------------------------------------------------------------

localparam int RACE_SUBS = 40;
localparam int RACE_OTHER_GROUP = GROUPS_PER_PORT_MAX;
localparam int RACE_POINTS = 16;
localparam int RACE_SHARE_DECISIONS = 3000;
localparam int RACE_STORED_FRAMES = (200 + RACE_SHARE_DECISIONS) / RACE_SUBS + 20;

// Weights of group 0: set 0 gives the subscribers shares summing to one,
// set 1 to one half. Both keep the shares equal, so the final check holds
// whichever bank a child was stamped with.
task automatic race_weights(input int set);
  cfg_sub_range(0, RACE_SUBS, 0, 512, 0, (set + 1) * 256 * RACE_SUBS);
endtask

// Commit write to COMMIT_DONE, in cycles
task automatic race_commit(output longint took);
  longint started;
  started = cycle;
  commit();
  took = cycle - started;
endtask

task automatic race_move(input bit wf2q, input string what);
  bit     moved;
  longint unused;
  cfg_group(0, 512, wf2q, 0);
  race_commit(unused);
  wait_irq(IRQ_MODE_MOVED, 40000, moved);
  if (!moved)
    tb_fail($sformatf("group 0 did not report its move to %0s (%0s)", wf2q ? "WF2Q+" : "DWRR", what
            ));
endtask

// Group 0 (40 subscribers, reduced build) is moved to WF2Q+ again and again,
// and each time a second commit that swaps its weights is written at a later
// offset from the first commit's end, so that over the sweep the bank swap
// lands throughout the move. Nothing may be lost or sent twice, and after
// the sweep the group shares by the weights of the last commit.
task automatic test_move_commit_race();
  int            subs    [$];
  int            queues  [$];
  bit            traffic;
  logic   [31:0] last;
  longint        latency;
  longint        window;
  longint        unused;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_25G, 2000);
  cfg_group(0, 512);
  race_weights(0);
  cfg_group(RACE_OTHER_GROUP, 512);
  cfg_sub_range(RACE_SUBS, 4, RACE_OTHER_GROUP, 512, 0, 1024);
  commit();
  irq_clear_all();
  for (int s = 0; s < RACE_SUBS + 4; s++) subs.push_back(s);
  queues_of(subs, 8'h04, queues);
  keep_decisions = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.group_unchecked[0] = 1'b1;
  ref_model.max_len = 200;
  u_axi.skew_max = 0;
  load_frames(subs, 8'h04, 2, 64, 200);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  traffic = 1'b1;
  fork
    refill_while(queues, 2, traffic);
    begin
      wait_decisions(1000, 100000);

      // one move to learn its length and the commit latency
      race_move(1'b1, "first move");
      reg_read(MODE_REG_MOVE_LAST, last);
      window = longint'(last[15:0]);
      race_move(1'b0, "first move back");
      race_weights(0);
      race_commit(latency);
      measure("move_cycles", real'(window), "cycles", "stated");
      measure("commit_cycles", real'(latency), "cycles", "stated");

      for (int point = 0; point < RACE_POINTS; point++) begin
        longint offset;
        bit     moved;
        offset = window * point / RACE_POINTS;
        cfg_group(0, 512, 1'b1, 0);
        race_commit(unused);
        race_weights(point % 2 == 0 ? 1 : 0);
        repeat (offset) @(posedge clk);
        ref_model.hit($sformatf("commit_%0d_of_%0d_into_move", point, RACE_POINTS));
        race_commit(unused);
        wait_irq(IRQ_MODE_MOVED, 40000, moved);
        if (!moved)
          tb_fail($sformatf("sweep point %0d: the move to WF2Q+ was not reported", point));
        if (point != RACE_POINTS - 1) race_move(1'b0, $sformatf("sweep point %0d", point));
      end
      traffic = 1'b0;
    end
  join

  // The last point left weights of set 0 in WF2Q+, so the shares are equal.
  // Over a window with arbitrary ends each child stays within twice one
  // maximum frame plus one byte per frame of its fluid share, and a child
  // held twice would take about twice its share.
  begin
    longint sub_bytes_seen[RACE_SUBS];
    longint all_bytes;
    longint frames_each;
    longint bound;
    longint worst;
    int     mark;
    foreach (queues[i])
    for (int n = 0; n < RACE_STORED_FRAMES; n++) u_qm.store(queues[i], draw_length(64, 200));
    wait_decisions(200, 40000);
    mark = decisions.size();
    wait_decisions(RACE_SHARE_DECISIONS, longint'(RACE_SHARE_DECISIONS) * 40);

    // the window holds only while every child of group 0 is backlogged
    foreach (queues[i])
    if (queues[i] / CLASSES < RACE_SUBS && ref_model.frames[queues[i]].size() == 0)
      tb_fail($sformatf("queue %0d ran dry inside the share window", queues[i]));
    foreach (sub_bytes_seen[s]) sub_bytes_seen[s] = 0;
    all_bytes   = 0;
    frames_each = 0;
    for (int i = mark; i < decisions.size(); i++) begin
      if (decisions[i].group != 0) continue;
      all_bytes += decisions[i].length;
      sub_bytes_seen[decisions[i].queue/CLASSES] += decisions[i].length;
      frames_each++;
    end
    frames_each = frames_each / RACE_SUBS + 1;
    bound = 2 * (ref_model.max_len + frames_each);
    worst = 0;
    foreach (sub_bytes_seen[s]) begin
      longint deviation;
      deviation = sub_bytes_seen[s] - all_bytes / RACE_SUBS;
      if (deviation < 0) deviation = -deviation;
      if (deviation > worst) worst = deviation;
    end
    measure("worst_share_deviation_after_sweep", real'(worst), "bytes", $sformatf("<= %0d", bound));
    if (worst > bound)
      tb_fail($sformatf(
              "a subscriber of group 0 was %0d bytes off its equal share of %0d bytes",
              worst,
              all_bytes / RACE_SUBS
              ));
  end
  wait_drain(200000);
endtask

// -----------------------------------------------------------------------------
// Scans that meet a shaped and a deferred subscriber
// -----------------------------------------------------------------------------

localparam int DR23_SHAPED = 0;
localparam int DR23_DEFERRED = 1;
localparam int DR23_PEER = 2;
localparam int DR23_PEAK_MBPS = 2000;
localparam int DR23_PAUSED_CLASS = 3;
localparam longint DR23_RATE_NS = 25000;
localparam real DR23_RATE_TOLERANCE = 0.05;

// Rate of one subscriber's frames with their preamble and gap, in Mb/s, over
// the decisions from `from_ns` of the time of day for `span_ns`
function automatic real dr23_rate(input int sub, input longint from_ns, input longint span_ns);
  longint bytes;
  bytes = 0;
  foreach (decisions[i]) begin
    longint at_ns;
    at_ns = ref_model.cycle_ns(decisions[i].cycle);
    if (decisions[i].queue / CLASSES != sub || at_ns < from_ns || at_ns >= from_ns + span_ns)
      continue;
    bytes += decisions[i].length + WIRE_OVERHEAD_BYTES;
  end
  return real'(bytes) * 8.0 * 1000.0 / real'(span_ns);
endfunction

task automatic dr23_check_rate(input string phase, input longint from_ns);
  real rate;
  rate = dr23_rate(DR23_SHAPED, from_ns, DR23_RATE_NS);
  measure($sformatf("shaped_rate_%0s", phase), rate, "Mb/s", $sformatf(
          "%0d within %0.0f%%", DR23_PEAK_MBPS, DR23_RATE_TOLERANCE * 100.0));
  if (rate > DR23_PEAK_MBPS * (1.0 + DR23_RATE_TOLERANCE) ||
      rate < DR23_PEAK_MBPS * (1.0 - DR23_RATE_TOLERANCE))
    tb_fail($sformatf(
            "shaped subscriber %0d sent %0.1f Mb/s %0s, shaped to %0d",
            DR23_SHAPED,
            rate,
            phase,
            DR23_PEAK_MBPS
            ));
endtask

typedef enum int {
  DR23_REBUILD,
  DR23_TO_HEAP,
  DR23_TO_DWRR
} dr23_how_e;

// DR-23: group 0 on port 0 holds subscriber 0 shaped to 2 Gb/s, so it is
// mostly on the timing wheel, subscriber 1 whose only class is paused, so it
// is deferred, and subscribers 2 and 3 backlogged. The group is rebuilt,
// moved from DWRR to WF2Q+, or moved from WF2Q+ to DWRR (whose move ends with
// the scan for unfiled subscribers) while both are held. Afterwards the
// shaped rate must be unchanged, and once the pause ends the deferred
// subscriber must take the share of one subscriber, not of two.
task automatic dr23_case(input dr23_how_e how);
  int     queues      [$];
  bit     traffic;
  longint measured_ns;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  shape_rate_profile(1, DR23_PEAK_MBPS, DR23_PEAK_MBPS, 200);
  cfg_group(0, 256, how == DR23_TO_DWRR, 0);
  shape_sub(DR23_SHAPED, 0, 1024, 512, 1);
  for (int s = 1; s < 4; s++) cfg_sub(s, 0, 512, 0, 1024);
  commit();
  irq_clear_all();
  keep_decisions = 1'b1;
  ref_model.max_len = 200;
  queues = '{
      DR23_SHAPED * CLASSES + 2,
      DR23_DEFERRED * CLASSES + DR23_PAUSED_CLASS,
      DR23_PEER * CLASSES + 2,
      3 * CLASSES + 2
  };
  u_mac.pause_force[0][DR23_PAUSED_CLASS] = 1'b1;
  foreach (queues[i]) for (int n = 0; n < 3; n++) u_qm.store(queues[i], draw_length(64, 200));
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  traffic = 1'b1;
  fork
    refill_while(queues, 3, traffic);
    begin
      repeat (4000) @(posedge clk);
      measured_ns = longint'(tod_ns);
      while (longint'(tod_ns) < measured_ns + DR23_RATE_NS) @(posedge clk);
      dr23_check_rate("before", measured_ns);

      if (how != DR23_REBUILD) begin
        bit moved;
        // the flip of the idle group to WF2Q+ at the start also raised it
        if (how == DR23_TO_DWRR) irq_clear_all();
        cfg_group(0, 256, how == DR23_TO_HEAP, 0);
        commit();
        wait_irq(IRQ_MODE_MOVED, 40000, moved);
        if (!moved)
          tb_fail($sformatf(
                  "group 0 did not report its move to %0s", how == DR23_TO_HEAP ? "WF2Q+" : "DWRR"
                  ));
      end else begin
        longint rebuilt;
        reg_write(rebuild_reg(vhq_integ_rebuild_pkg::RREG_START), 32'h8000_0000);
        integ_wait_record(ERR_REBUILD, SRC_INTEG, 0, 40000, rebuilt);
        if (rebuilt < 0) tb_fail("group 0 was not rebuilt");
        else integ_model_rebuilt(0);
      end

      // tokens saved while the group was held are spent first
      repeat (2000) @(posedge clk);
      measured_ns = longint'(tod_ns);
      while (longint'(tod_ns) < measured_ns + DR23_RATE_NS) @(posedge clk);
      dr23_check_rate("after", measured_ns);

      // the deferred subscriber is restored and shares with its peer
      u_mac.pause_force[0][DR23_PAUSED_CLASS] = 1'b0;
      repeat (1000) @(posedge clk);
      measured_ns = longint'(tod_ns);
      while (longint'(tod_ns) < measured_ns + DR23_RATE_NS) @(posedge clk);
      begin
        real restored;
        real peer;
        restored = dr23_rate(DR23_DEFERRED, measured_ns, DR23_RATE_NS);
        peer     = dr23_rate(DR23_PEER, measured_ns, DR23_RATE_NS);
        measure("restored_to_peer_ratio", restored / peer, "", "1.00 within 10%");
        if (restored > peer * 1.1 || restored < peer * 0.9)
          tb_fail($sformatf(
                  "the restored subscriber sent %0.1f Mb/s beside its peer's %0.1f", restored, peer
                  ));
      end
      traffic = 1'b0;
    end
  join
  errlog_collect();
  errlog_count[ERR_REBUILD] = 0;
  wait_drain(200000);
endtask

task automatic test_dr23_rebuild();
  dr23_case(DR23_REBUILD);
endtask

task automatic test_dr23_move();
  dr23_case(DR23_TO_HEAP);
endtask

task automatic test_dr23_move_back();
  dr23_case(DR23_TO_DWRR);
endtask

// DR-23 with the move's scan: WF2Q+ group 0 holds subscriber 0 shaped to
// 20 Mb/s, so it is mostly on the timing wheel, subscriber 1 whose only
// class is paused, so it is deferred, and 358 more. Once both are held, all
// 360 are made backlogged. The group passes 341 children, leaves the
// activations past the heap's size unfiled and moves to DWRR, whose scan
// files them. Neither held subscriber may be given a second entry: the
// reference model and the head audit see any duplicate, the shaped
// subscriber stays within its peak, and once the pause ends the restored
// subscriber sends as much as its peer, not twice as much.
localparam int DR23_OVER_SUBS = 360;
localparam int DR23_OVER_FIRST = 40;
localparam int DR23_OVER_PEAK_MBPS = 20;
localparam int DR23_OVER_QUANTUM = 256;
localparam longint DR23_OVER_SPAN_NS = 300000;
localparam real DR23_OVER_TOLERANCE = 0.3;

task automatic test_dr23_overflow();
  int            subs         [$];
  int            first        [$];
  int            queues       [$];
  int            first_queues [$];
  bit            first_on;
  bit            all_on;
  longint        waited;
  longint        measured_ns;
  logic   [31:0] value;
  real           shaped;
  real           shaped_bound;
  real           restored;
  real           peer;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  shape_rate_profile(1, DR23_OVER_PEAK_MBPS, DR23_OVER_PEAK_MBPS, 200);
  cfg_group(0, 256, 1'b1, 0);
  shape_sub(DR23_SHAPED, 0, 256, DR23_OVER_QUANTUM, 1);
  cfg_sub_range(1, DR23_OVER_SUBS - 1, 0, DR23_OVER_QUANTUM, 0, 256);
  commit();
  irq_clear_all();
  keep_decisions = 1'b1;
  ref_model.max_len = 200;
  ref_model.group_unchecked[0] = 1'b1;
  u_mac.pause_force[0][DR23_PAUSED_CLASS] = 1'b1;
  for (int s = 0; s < DR23_OVER_SUBS; s++) begin
    int queue;
    queue = s * CLASSES + ((s == DR23_DEFERRED) ? DR23_PAUSED_CLASS : 2);
    queues.push_back(queue);
    if (s < DR23_OVER_FIRST) first_queues.push_back(queue);
  end
  foreach (first_queues[i])
    for (int n = 0; n < 2; n++) u_qm.store(first_queues[i], draw_length(64, 200));
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  if (!u_dut.route_heap_mode[0]) tb_fail("the WF2Q+ group has no engine");
  first_on = 1'b1;
  all_on   = 1'b1;
  fork
    refill_while(first_queues, 2, first_on);
  join_none
  wait_decisions(300, 100000);

  // all 360: the group leaves its heap with the two held subscribers out
  fork
    refill_while(queues, 2, all_on);
  join_none
  wait_group_mode(0, 1'b0, 400000, waited);
  reg_read(MODE_REG_REFUSED, value);
  measure("heap_guard_moves", real'(value[31:16]), "", ">= 1");
  if (value[31:16] == 16'd0) tb_fail("MODE_REFUSED counts no move off a full heap");
  wait_decisions(1000, 400000);

  // the shaped subscriber stays within its peak and burst
  measured_ns = longint'(tod_ns);
  while (longint'(tod_ns) < measured_ns + DR23_OVER_SPAN_NS) @(posedge clk);
  shaped = dr23_rate(DR23_SHAPED, measured_ns, DR23_OVER_SPAN_NS);
  shaped_bound = real'(DR23_OVER_PEAK_MBPS) +
      2.0 * real'(200 + WIRE_OVERHEAD_BYTES) * 8.0 * 1000.0 / real'(DR23_OVER_SPAN_NS);
  measure("shaped_rate_after", shaped, "Mb/s", $sformatf("<= %0.1f", shaped_bound));
  if (shaped > shaped_bound)
    tb_fail($sformatf(
            "shaped subscriber %0d sent %0.1f Mb/s after the move, above %0.1f",
            DR23_SHAPED,
            shaped,
            shaped_bound
            ));

  // the deferred subscriber is restored with one entry
  u_mac.pause_force[0][DR23_PAUSED_CLASS] = 1'b0;
  repeat (2000) @(posedge clk);
  measured_ns = longint'(tod_ns);
  while (longint'(tod_ns) < measured_ns + DR23_OVER_SPAN_NS) @(posedge clk);
  restored = dr23_rate(DR23_DEFERRED, measured_ns, DR23_OVER_SPAN_NS);
  peer     = dr23_rate(DR23_PEER, measured_ns, DR23_OVER_SPAN_NS);
  measure("restored_to_peer_ratio", restored / peer, "", $sformatf(
          "1.00 within %0.0f%%", DR23_OVER_TOLERANCE * 100.0));
  if (restored > peer * (1.0 + DR23_OVER_TOLERANCE) ||
      restored < peer * (1.0 - DR23_OVER_TOLERANCE))
    tb_fail($sformatf(
            "the restored subscriber sent %0.1f Mb/s beside its peer's %0.1f", restored, peer));
  all_on   = 1'b0;
  first_on = 1'b0;
  repeat (4) @(posedge clk);
  errlog_collect();
  wait_drain(400000);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_test_reconf(input string name, output bit found);
  found = 1'b1;
  case (name)
    "move_both_ways":         test_move_both_ways();
    "mode_no_engine":         test_mode_no_engine();
    "mode_regs":              test_mode_regs();
    "mode_auto":              test_mode_auto();
    "mode_guard":             test_mode_guard();
    "uc5_mode_switch":        test_uc5_mode_switch();
    "uc5_weights_rates":      test_uc5_weights_rates();
    "auto_mode_hysteresis":   test_auto_mode_hysteresis();
    "heap_grow_past_341":     test_heap_grow_past_341();
    "dr22_two_overflow":      test_dr22_two_overflow();
    "dr22_move_with_joiners": test_dr22_move_with_joiners();
    "dr22_forced_400":        test_dr22_forced_400();
    "move_commit_race":       test_move_commit_race();
    "dr23_rebuild":           test_dr23_rebuild();
    "dr23_move":              test_dr23_move();
    "dr23_move_back":         test_dr23_move_back();
    "dr23_overflow":          test_dr23_overflow();
    default:                  found = 1'b0;
  endcase
endtask
