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
    tb_fail($sformatf("group %0d did not reach mode %0d within %0d cycles", group, wf2q, limit));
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
    if (ref_model.sub_active[decisions[i].queue / CLASSES].group != group) continue;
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
  int     movers[$];
  int     others[$];
  int     everyone[$];
  int     queues[$];
  int     children;
  longint waited;
  longint began;
  longint gap_before;
  longint gap_during;
  int     marks[2];
  string  names[2];
  names = '{"to_wf2q", "to_dwrr"};

  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  cfg_group(0, 512);
  cfg_group(1, 512);
  cfg_sub_range(0, 300, 0, 1024);
  cfg_sub_range(300, 4, 1, 1024);
  commit();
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
        measure($sformatf("move_%0s_cycles", names[pass]), real'(u_dut.move_last_cycles),
                "cycles", "stated");
        measure($sformatf("move_%0s_children", names[pass]), real'(children), "children", "300");
        if (children != 300)
          tb_fail($sformatf("the migration %0s moved %0d children, not 300", names[pass],
                            children));
        gap_during = longest_gap(1, began, cycle);
        measure($sformatf("group1_gap_%0s", names[pass]), real'(gap_during), "cycles",
                $sformatf("<= %0d", gap_before + 200));
        if (gap_during > gap_before + 200)
          tb_fail($sformatf("group 1 waited %0d cycles during the migration %0s, %0d before",
                            gap_during, names[pass], gap_before));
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
  check_error_log();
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
  logic [31:0] irq_status;
  longint      started;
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
    tb_fail($sformatf("%0s: enqueued %0d, dequeued %0d", what, ref_model.enqueued,
                      ref_model.dequeued));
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

// Port 0 carries group 0 (300 subscribers, half the port) beside WF2Q+ group 1
// and DWRR groups 2 and 3. Ports 1 to 3 carry groups 0 and 1 of their own,
// and group 16 is WF2Q+. Every subscriber sends class 2 only.
task automatic uc5_mode_setup(output int queues[$], output int others[$]);
  int subs[$];
  int sub;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_25G, 2000);
  cfg_group(UC5_SWITCHED, 512);
  cfg_sub_range(0, UC5_BIG_SUBS, UC5_SWITCHED, 256, 0, 256 * UC5_BIG_SUBS);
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
task automatic uc5_mode_commit(input bit wf2q, input bit moves);
  bit     moved;
  longint started;
  cfg_group(UC5_SWITCHED, 512, wf2q);
  started = cycle;
  commit();
  if (moves) begin
    wait_irq(IRQ_MODE_MOVED, UC5_SPAN / 2, moved);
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
    wait_irq(IRQ_MODE_MOVED, 200, moved);
    if (moved) tb_fail("a commit that changed no mode raised MODE_MOVED");
  end
endtask

// Two commits of group 0's row UC5_SPAN cycles apart, DWRR to WF2Q+ and back
// when `switch_mode` is set and DWRR twice otherwise. Gives the longest gap of
// every group over both spans.
task automatic uc5_mode_run(input bit switch_mode, output longint gaps[GROUPS_MAX],
                            output int others[$]);
  int     queues[$];
  longint from_cycle;
  longint to_cycle;
  uc5_mode_setup(queues, others);
  sched_enable(1'b1);
  fork
    refill(queues, 3, 64'd1 << 40, 64, 200);
    begin
      repeat (3000) @(posedge clk);
      from_cycle = cycle;
      uc5_mode_commit(switch_mode, switch_mode);
      while (cycle < from_cycle + UC5_SPAN) @(posedge clk);
      uc5_mode_commit(1'b0, switch_mode);
      while (cycle < from_cycle + 2 * UC5_SPAN) @(posedge clk);
      to_cycle = cycle;
    end
  join_any
  disable fork;
  group_gaps(from_cycle, to_cycle, gaps);
endtask

task automatic test_uc5_mode_switch();
  longint base   [GROUPS_MAX];
  longint seen   [GROUPS_MAX];
  int     others [$];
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
  int    group_recip[4][4];
  int    quanta     [4][4];
  int    heap_recip [4][4];
  rate_e rates      [4];
  group_recip = '{'{512, 1024, 2048, 2048}, '{2048, 2048, 1024, 512}, '{1024, 1024, 1024, 1024},
                  '{1024, 1024, 1024, 1024}};
  quanta      = '{'{256, 512, 768, 1024}, '{1024, 768, 512, 256}, '{512, 512, 512, 512},
                  '{512, 512, 512, 512}};
  heap_recip  = '{'{512, 1024, 2048, 2048}, '{2048, 2048, 1024, 512}, '{1024, 1024, 1024, 1024},
                  '{1024, 1024, 1024, 1024}};
  rates       = '{RATE_1G, RATE_10G, RATE_25G, RATE_25G};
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
            "%0s: %0d of %0d bytes, %0.0f expected within %0d",
            what,
            bytes,
            total,
            expected,
            bound
            ));
endtask

// Shares on port 0 over UC5_WINDOW decisions from index `first`, against the
// active configuration of the model. The bounds are those of each discipline
// over a window that starts and ends at arbitrary decisions, with one more
// maximum frame for a stamp taken before the commit.
task automatic uc5_check_shares(input int step, input int first);
  longint group_bytes_seen[4];
  longint group_frames    [4];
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
    if (ref_model.sub_active[s].quantum > quantum_top) quantum_top = ref_model.sub_active[s].quantum;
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
  else tb_fail($sformatf("port %0d made %0d of %0d decisions in %0d cycles", port, seen, count,
                         limit));
endtask

// Three commits UC5_STEP_SPAN cycles apart, with new values when `change` is
// set and the starting values again otherwise. Shares and the rate of port 1
// are checked after every commit in both runs.
task automatic uc5_weights_run(input bit change, output longint gaps[GROUPS_MAX]);
  int     queues[$];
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
        measure($sformatf("step%0d_port1_utilisation", step), used, "of line rate",
                "0.95 to 1.05");
        if (used < 0.95 || used > 1.05)
          tb_fail($sformatf("step %0d: port 1 used %0.3f of its rate %0s", step, used, rate.name()));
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
  int     watched[$];
  foreach (UC5_WATCHED[i]) watched.push_back(UC5_WATCHED[i]);
  uc5_weights_run(1'b0, base);
  end_first_run("run without the changes");
  uc5_weights_run(1'b1, seen);
  compare_gaps(watched, base, seen, "changes");
  wait_drain(400000);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_test_reconf(input string name, output bit found);
  found = 1'b1;
  case (name)
    "move_both_ways": test_move_both_ways();
    "uc5_mode_switch":   test_uc5_mode_switch();
    "uc5_weights_rates": test_uc5_weights_rates();
    default: found = 1'b0;
  endcase
endtask
