// =============================================================================
// tb_top_tests_verify_a.svh
// Top-level tests of enable order, commit moves and time steps
// =============================================================================

task automatic run_test_verify_a(input string name, output bit found);
  found = 1'b1;
  case (name)
    "enable_order_commit_first": test_enable_order_commit_first();
    "enable_order_toggle":       test_enable_order_toggle();
    "enable_order_interleaved":  test_enable_order_interleaved();
    "tod_step_gate":             test_tod_step_gate();
    "tod_step_shaper":           test_tod_step_shaper();
    "commit_move_traffic":       test_commit_move_traffic();
    "commit_move_arrivals":      test_commit_move_arrivals();
    "port_gps_lead":             test_port_gps_lead();
    default:                     found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Enable and commit order
// -----------------------------------------------------------------------------

localparam int ORDER_SUBS = 8;
localparam int ORDER_PORTS = 8;
localparam logic [CLASSES-1:0] ORDER_CLASSES = 8'h25;

// Group of a subscriber when the subscribers are spread over four ports from
// a first port, two groups a port, with the port order turned by a shift
function automatic int order_group(input int sub, input int first_port, input int shift);
  return (first_port + (sub + shift) % 4) * GROUPS_PER_PORT_MAX + (sub / 4) % 2;
endfunction

// Every group either configuration can use
task automatic order_setup_groups();
  cfg_equal_profile(0);
  for (int p = 0; p < ORDER_PORTS; p++) begin
    cfg_port(p, RATE_25G, 500);
    for (int g = 0; g < 2; g++) cfg_group(p * GROUPS_PER_PORT_MAX + g, 512);
  end
endtask

task automatic order_place(input int groups[ORDER_SUBS]);
  foreach (groups[s]) cfg_sub(s, groups[s], 1500);
endtask

task automatic order_store_random(input int frames_max, inout int stored[ORDER_SUBS * CLASSES]);
  for (int s = 0; s < ORDER_SUBS; s++) begin
    for (int c = 0; c < CLASSES; c++) begin
      int count;
      if (!ORDER_CLASSES[c]) continue;
      count = 1 + $urandom % frames_max;
      repeat (count) u_qm.store(s * CLASSES + c, draw_length(64, 1500));
      stored[s*CLASSES+c] += count;
    end
  end
endtask

// The active bank read back must hold the placement the checks expect.
task automatic order_check_active(input int groups[ORDER_SUBS]);
  logic     [IND_DATA_W-1:0] data;
  sub_cfg_t                  row;
  foreach (groups[s]) begin
    table_access(TBL_SUB_CFG_ACT, s, '0, ($bits(sub_cfg_t) + 31) / 32, 1'b0, data);
    row = sub_cfg_t'(data[$bits(sub_cfg_t)-1:0]);
    if (int'(row.group) != groups[s])
      tb_fail($sformatf(
              "SUB_CFG_ACT row %0d holds group %0d, %0d was committed", s, row.group, groups[s]));
  end
endtask

task automatic order_wait_stored();
  while (u_qm.waiting() != 0 || enq_valid) @(posedge clk);
endtask

// Commands from a cycle on must name the port of the group in the given
// placement, and every queue must have had exactly its frames commanded.
task automatic order_check(input longint from_cycle, input int groups[ORDER_SUBS],
                           input int stored[ORDER_SUBS * CLASSES], input string what);
  int counted [ORDER_SUBS*CLASSES];
  int wrong;
  int checked;
  foreach (counted[q]) counted[q] = 0;
  wrong   = 0;
  checked = 0;
  foreach (decisions[d]) begin
    int sub;
    sub = decisions[d].queue / CLASSES;
    if (sub >= ORDER_SUBS) begin
      tb_fail($sformatf("command for queue %0d, which was never fed", decisions[d].queue));
      continue;
    end
    counted[decisions[d].queue]++;
    if (decisions[d].cycle < from_cycle) continue;
    checked++;
    if (decisions[d].port != groups[sub] / GROUPS_PER_PORT_MAX) begin
      wrong++;
      if (wrong <= 8)
        tb_fail($sformatf(
                "%0s: queue %0d commanded on port %0d at cycle %0d, its group %0d is on port %0d",
                what,
                decisions[d].queue,
                decisions[d].port,
                decisions[d].cycle,
                groups[sub],
                groups[sub] / GROUPS_PER_PORT_MAX
                ));
    end
  end
  foreach (counted[q])
    if (counted[q] != stored[q])
      tb_fail($sformatf("queue %0d: %0d commands for %0d frames", q, counted[q], stored[q]));
  measure({what, "_commands_checked"}, real'(checked), "", "> 0");
  measure({what, "_wrong_port"}, real'(wrong), "", "0");
  if (checked == 0) tb_fail({what, ": no command to check"});
endtask

// Configuration A places the eight subscribers on ports 0 to 3 and is
// committed. Frames of classes 0, 2 and 5 are stored, configuration B moves
// every subscriber to a group of ports 4 to 7 and is committed, and only
// then is the scheduler enabled. Every command must name a port of B.
task automatic test_enable_order_commit_first();
  int groups_a[ORDER_SUBS];
  int groups_b[ORDER_SUBS];
  int stored[ORDER_SUBS*CLASSES];
  int shift;
  start_block();
  keep_decisions = 1'b1;
  foreach (stored[q]) stored[q] = 0;
  shift = $urandom % 4;
  foreach (groups_a[s]) begin
    groups_a[s] = order_group(s, 0, 0);
    groups_b[s] = order_group(s, 4, shift);
  end
  order_setup_groups();
  order_place(groups_a);
  commit();

  order_store_random(6, stored);
  order_wait_stored();
  order_place(groups_b);
  commit();
  order_check_active(groups_b);
  repeat (ORDER_QUIET_CYCLES) @(posedge clk);
  if (decisions.size() != 0)
    tb_fail($sformatf("%0d commands before SCHED_ENABLE rose", decisions.size()));
  sched_enable(1'b1);
  wait_drain(100000);
  order_check(0, groups_b, stored, "commit_first");
endtask

// Configuration A is committed and the scheduler enabled with a deep
// backlog. SCHED_ENABLE falls while the queues are backlogged, more frames
// are stored, and configuration B moves half of the subscribers to groups of
// ports 2 and 3 and one to the other group of its port. After SCHED_ENABLE
// rises again every command must name the port of B, and every frame must
// be commanded once.
task automatic test_enable_order_toggle();
  int     groups_a      [        ORDER_SUBS];
  int     groups_b      [        ORDER_SUBS];
  int     stored        [ORDER_SUBS*CLASSES];
  int     backlog_moved;
  int     after_disable;
  longint disabled_at;
  longint last_at;
  longint enabled_at;
  start_block();
  keep_decisions = 1'b1;
  foreach (stored[q]) stored[q] = 0;

  // A: subscriber s in group s / 4 of port s % 2. B: even subscribers to
  // port 2 or 3, subscriber 1 to the other group of port 1.
  foreach (groups_a[s]) begin
    groups_a[s] = (s % 2) * GROUPS_PER_PORT_MAX + (s / 4) % 2;
    groups_b[s] = groups_a[s];
    if (s % 2 == 0) groups_b[s] = (2 + (s / 2) % 2) * GROUPS_PER_PORT_MAX + (s / 4) % 2;
  end
  groups_b[1] = GROUPS_PER_PORT_MAX + 1 - groups_a[1] % 2;
  order_setup_groups();
  order_place(groups_a);
  commit();
  sched_enable(1'b1);

  for (int n = 0; n < 10; n++) order_store_random(3, stored);
  repeat (2000) @(posedge clk);
  sched_enable(1'b0);
  disabled_at = cycle;
  repeat (ORDER_QUIET_CYCLES) @(posedge clk);
  last_at = -1;
  after_disable = 0;
  foreach (decisions[d])
    if (decisions[d].cycle > disabled_at) begin
      after_disable++;
      last_at = decisions[d].cycle;
    end
  measure("commands_after_disable", real'(after_disable), "", "decisions in flight");
  measure("last_command_after_disable", real'(last_at < 0 ? 0 : last_at - disabled_at), "cycles",
          "before the quiet check");

  backlog_moved = 0;
  foreach (groups_b[s])
    if (groups_b[s] != groups_a[s])
      for (int c = 0; c < CLASSES; c++) backlog_moved += ref_model.frames[s*CLASSES+c].size();
  measure("moved_backlog", real'(backlog_moved), "frames", "> 0");
  if (backlog_moved == 0) tb_fail("no moved subscriber was backlogged when SCHED_ENABLE fell");

  // enqueues go on while the scheduler is off
  order_store_random(2, stored);
  order_place(groups_b);
  commit();
  order_check_active(groups_b);
  order_wait_stored();
  repeat (ORDER_QUIET_CYCLES) @(posedge clk);
  foreach (decisions[d])
    if (decisions[d].cycle > disabled_at + ORDER_QUIET_CYCLES)
      tb_fail($sformatf(
              "queue %0d commanded at cycle %0d while SCHED_ENABLE was low (cleared at %0d)",
              decisions[d].queue,
              decisions[d].cycle,
              disabled_at
              ));
  enabled_at = cycle;
  sched_enable(1'b1);
  wait_drain(200000);
  order_check(enabled_at, groups_b, stored, "toggle");
endtask

// Configuration A on ports 0 to 3 is committed. Frames are stored one every
// 6 to 40 cycles from before the commit of B (ports 4 to 7), through it and
// after it, and the scheduler is enabled once the stream has stopped. Every
// command must name a port of B.
task automatic test_enable_order_interleaved();
  int     groups_a     [        ORDER_SUBS];
  int     groups_b     [        ORDER_SUBS];
  int     stored       [ORDER_SUBS*CLASSES];
  longint commit_from;
  longint commit_to;
  int     count_before;
  int     count_during;
  int     count_after;
  longint taken        [                 $];
  int     fed          [                 $];
  bit     streaming;
  start_block();
  keep_decisions = 1'b1;
  foreach (stored[q]) stored[q] = 0;
  foreach (groups_a[s]) begin
    groups_a[s] = order_group(s, 0, 0);
    groups_b[s] = order_group(s, 4, 1 + $urandom % 3);
  end
  order_setup_groups();
  order_place(groups_a);
  commit();
  order_place(groups_b);
  for (int c = 0; c < CLASSES; c++) if (ORDER_CLASSES[c]) fed.push_back(c);

  streaming = 1'b1;
  fork
    begin
      fork
        while (streaming) begin
          int queue;
          repeat (6 + $urandom % 35) @(posedge clk);
          queue = ($urandom % ORDER_SUBS) * CLASSES;
          queue += fed[$urandom%fed.size()];
          if (u_qm.held(queue) + count_waiting(queue) >= 48) continue;
          u_qm.store(queue, draw_length(64, 1500));
          stored[queue]++;
        end
        forever begin
          @(negedge clk);
          if (enq_valid && enq_ready) taken.push_back(cycle);
        end
        begin
          repeat (600) @(posedge clk);
          commit_from = cycle;
          commit();
          commit_to = cycle;
          repeat (600) @(posedge clk);
          streaming = 1'b0;
          order_wait_stored();
          repeat (8) @(posedge clk);
        end
      join_any
      disable fork;
    end
  join

  count_before = 0;
  count_during = 0;
  count_after  = 0;
  foreach (taken[i]) begin
    if (taken[i] < commit_from) count_before++;
    else if (taken[i] <= commit_to) count_during++;
    else count_after++;
  end
  measure("enqueues_before_commit", real'(count_before), "", "> 0");
  measure("enqueues_during_commit", real'(count_during), "", "> 0");
  measure("enqueues_after_commit", real'(count_after), "", "> 0");
  if (count_before == 0 || count_during == 0 || count_after == 0)
    tb_fail("the enqueues did not straddle the commit");
  order_check_active(groups_b);
  if (decisions.size() != 0)
    tb_fail($sformatf("%0d commands before SCHED_ENABLE rose", decisions.size()));
  sched_enable(1'b1);
  wait_drain(200000);
  order_check(0, groups_b, stored, "interleaved");
endtask

// -----------------------------------------------------------------------------
// Commits moving backlogged subscribers under traffic
// -----------------------------------------------------------------------------

localparam int CMOVE_SUBS = 18;
localparam int CMOVE_PORTS = 6;
localparam int CMOVE_MOVES = 5;
localparam logic [CLASSES-1:0] CMOVE_CLASSES = 8'h25;
localparam int CMOVE_LENGTH_MAX = 600;
localparam int CMOVE_WARM_CYCLES = 3000;
localparam int CMOVE_AFTER_CYCLES = 6000;

// Group of every subscriber before the moves. Groups 0, 1, 2 are on port 0,
// 16 (WF2Q+) and 17 on port 1, 32 and 33 on port 2, 48 (WF2Q+) and 49 on
// port 3, 64 and 65 (WF2Q+) on port 4, and 80 on port 5.
localparam int CMOVE_GROUPS_A[CMOVE_SUBS] = '{
    0,
    0,
    0,
    1,
    16,
    16,
    16,
    32,
    48,
    64,
    80,
    80,
    2,
    2,
    17,
    33,
    49,
    65
};
localparam int CMOVE_WF2Q_GROUPS[3] = '{16, 48, 65};

// Groups no move touches, watched for stalls
localparam int CMOVE_OTHERS[6] = '{2, 17, 33, 49, 65, 80};

// The moves: subscriber, destination group, and the commit (0 or 1) that
// makes each. Subscriber 0 goes DWRR to DWRR and leaves two backlogged
// members behind, subscriber 3 is alone in its group and so is its
// committed head, subscriber 4 goes WF2Q+ to DWRR, and the second commit,
// written as soon as the first is done, moves subscriber 1 DWRR to WF2Q+
// and subscriber 5 WF2Q+ to DWRR.
localparam int CMOVE_SUB[CMOVE_MOVES] = '{0, 3, 4, 1, 5};
localparam int CMOVE_TO[CMOVE_MOVES] = '{32, 48, 64, 48, 32};
localparam int CMOVE_COMMIT[CMOVE_MOVES] = '{0, 0, 0, 1, 1};

function automatic bit cmove_wf2q(input int group);
  foreach (CMOVE_WF2Q_GROUPS[i]) if (CMOVE_WF2Q_GROUPS[i] == group) return 1'b1;
  return 1'b0;
endfunction

// Groups of a port share it equally.
task automatic cmove_setup(output int queues[$]);
  int subs    [         $];
  bit used    [GROUPS_MAX];
  int per_port[ PORTS_MAX];
  cfg_equal_profile(0);
  for (int p = 0; p < CMOVE_PORTS; p++) cfg_port(p, RATE_25G, 500);
  foreach (used[g]) used[g] = 1'b0;
  foreach (per_port[p]) per_port[p] = 0;
  foreach (CMOVE_GROUPS_A[s]) begin
    if (!used[CMOVE_GROUPS_A[s]]) per_port[CMOVE_GROUPS_A[s]/GROUPS_PER_PORT_MAX]++;
    used[CMOVE_GROUPS_A[s]] = 1'b1;
  end
  foreach (used[g]) if (used[g]) cfg_group(g, 256 * per_port[g/GROUPS_PER_PORT_MAX], cmove_wf2q(g));
  for (int s = 0; s < CMOVE_SUBS; s++) begin
    cfg_sub(s, CMOVE_GROUPS_A[s], 1500, 0, 512);
    subs.push_back(s);
  end
  commit();
  queues_of(subs, CMOVE_CLASSES, queues);
endtask

// Frames held by the model for one subscriber
function automatic int cmove_backlog(input int sub);
  int frames;
  frames = 0;
  for (int c = 0; c < CLASSES; c++) frames += ref_model.frames[sub*CLASSES+c].size();
  return frames;
endfunction

// Writes the rows of one commit and commits them. Without `moves` the same
// rows are written with their old groups, so the run without the moves
// makes the same commits.
task automatic cmove_commit(input int which, input bit moves, output longint started,
                            output longint done, inout int backlog[CMOVE_MOVES]);
  for (int m = 0; m < CMOVE_MOVES; m++) begin
    if (CMOVE_COMMIT[m] != which) continue;
    cfg_sub(CMOVE_SUB[m], moves ? CMOVE_TO[m] : CMOVE_GROUPS_A[CMOVE_SUB[m]], 1500, 0, 512);
  end
  for (int m = 0; m < CMOVE_MOVES; m++)
    if (CMOVE_COMMIT[m] == which) backlog[m] = cmove_backlog(CMOVE_SUB[m]);
  started = cycle;
  commit();
  done = cycle;
  if (!moves) return;
  for (int m = 0; m < CMOVE_MOVES; m++) begin
    if (CMOVE_COMMIT[m] != which) continue;
    ref_model.allow_port_until(CMOVE_SUB[m], CMOVE_GROUPS_A[CMOVE_SUB[m]] / GROUPS_PER_PORT_MAX,
                               done + MOVE_BOUND_CYCLES + DECIDE_LATENCY);
  end
endtask

// One run: traffic on every queue, the two commits after a warm-up, and
// traffic on until the bound after the second has passed by 6,000 cycles.
// Gives the longest gap of every group from the first commit on.
task automatic cmove_run(input bit moves, output longint gaps[GROUPS_MAX],
                         output longint started[2], output longint done[2],
                         output int backlog[CMOVE_MOVES]);
  int     queues     [$];
  longint from_cycle;
  longint to_cycle;
  start_block();
  keep_decisions = 1'b1;
  cmove_setup(queues);
  sched_enable(1'b1);
  fork
    begin
      fork
        refill(queues, 3, 64'd1 << 40, 64, CMOVE_LENGTH_MAX);
        begin
          repeat (CMOVE_WARM_CYCLES) @(posedge clk);
          from_cycle = cycle;
          cmove_commit(0, moves, started[0], done[0], backlog);
          cmove_commit(1, moves, started[1], done[1], backlog);
          while (cycle < done[1] + MOVE_BOUND_CYCLES + CMOVE_AFTER_CYCLES) @(posedge clk);
          to_cycle = cycle;
        end
      join_any
      disable fork;
    end
  join
  group_gaps(from_cycle, to_cycle, gaps);
endtask

// Every command of a moved subscriber decided more than the bound after its
// commit's COMMIT_DONE must name the port of its new group (interface
// Section 3.2), and each must have such commands.
task automatic cmove_check_ports(input longint started[2], input longint done[2]);
  for (int m = 0; m < CMOVE_MOVES; m++) begin
    int     sub;
    int     old_port;
    int     new_port;
    longint settled;
    int     checked;
    int     wrong;
    longint last_old;
    longint first_new;
    sub       = CMOVE_SUB[m];
    old_port  = CMOVE_GROUPS_A[sub] / GROUPS_PER_PORT_MAX;
    new_port  = CMOVE_TO[m] / GROUPS_PER_PORT_MAX;
    settled   = done[CMOVE_COMMIT[m]] + MOVE_BOUND_CYCLES + DECIDE_LATENCY;
    checked   = 0;
    wrong     = 0;
    last_old  = -1;
    first_new = -1;
    foreach (decisions[d]) begin
      if (decisions[d].queue / CLASSES != sub) continue;
      if (decisions[d].cycle >= started[CMOVE_COMMIT[m]]) begin
        if (decisions[d].port == old_port) last_old = decisions[d].cycle;
        if (decisions[d].port == new_port && first_new < 0) first_new = decisions[d].cycle;
      end
      if (decisions[d].cycle <= settled) continue;
      checked++;
      if (decisions[d].port == new_port) continue;
      wrong++;
      if (wrong <= 4)
        tb_fail($sformatf(
                "subscriber %0d: queue %0d commanded on port %0d at cycle %0d, %0d cycles after COMMIT_DONE moved it to group %0d on port %0d",
                sub,
                decisions[d].queue,
                decisions[d].port,
                decisions[d].cycle,
                decisions[d].cycle - done[CMOVE_COMMIT[m]],
                CMOVE_TO[m],
                new_port
                ));
    end
    measure($sformatf("sub%0d_commands_after_bound", sub), real'(checked), "", "> 0");
    measure($sformatf("sub%0d_wrong_port_after_bound", sub), real'(wrong), "", "0");
    measure($sformatf("sub%0d_last_old_port_after_done", sub),
            real'(last_old < 0 ? -1 : last_old - done[CMOVE_COMMIT[m]]), "cycles", $sformatf(
            "<= %0d", MOVE_BOUND_CYCLES + DECIDE_LATENCY));
    measure($sformatf("sub%0d_first_new_port_after_write", sub),
            real'(first_new < 0 ? -1 : first_new - started[CMOVE_COMMIT[m]]), "cycles",
            "reported only");
    if (checked == 0)
      tb_fail($sformatf("subscriber %0d had no command after the bound of its move", sub));
  end
endtask

// Ports 0 to 5 at 25 Gb/s hold twelve groups (DWRR but for 16, 48 and 65)
// of 18 subscribers, classes 0, 2 and 5 of every subscriber kept at three
// frames of 64 to 600 bytes. Under traffic a commit moves three backlogged
// subscribers to groups of other ports and a second commit, written as soon
// as the first is done, moves two more. Every frame must be commanded
// exactly once, every moved subscriber's commands from 4,096 cycles after
// its COMMIT_DONE must name its new port, and no group that no move touches
// may wait longer between decisions than twice its longest wait in the same
// run with the commits leaving every subscriber where it was, plus 64.
task automatic test_commit_move_traffic();
  longint base   [ GROUPS_MAX];
  longint seen   [ GROUPS_MAX];
  longint started[          2];
  longint done   [          2];
  int     backlog[CMOVE_MOVES];
  int     others [          $];
  cmove_run(1'b0, base, started, done, backlog);
  end_first_run("run without the moves");
  cmove_run(1'b1, seen, started, done, backlog);

  for (int m = 0; m < CMOVE_MOVES; m++) begin
    measure($sformatf("sub%0d_backlog_at_commit", CMOVE_SUB[m]), real'(backlog[m]), "frames",
            "> 0");
    if (backlog[m] == 0)
      tb_fail($sformatf("subscriber %0d held no frame when its commit was written", CMOVE_SUB[m]));
  end
  measure("commit_done_to_second_write", real'(started[1] - done[0]), "cycles", "reported only");
  foreach (CMOVE_OTHERS[i]) others.push_back(CMOVE_OTHERS[i]);
  compare_gaps(others, base, seen, "moves");
  wait_drain(200000);
  cmove_check_ports(started, done);
  if (ref_model.enqueued != ref_model.dequeued)
    tb_fail($sformatf("enqueued %0d, dequeued %0d", ref_model.enqueued, ref_model.dequeued));
  if (u_qm.count_enqueued != u_qm.count_dequeued)
    tb_fail($sformatf("%0d frames enqueued, %0d dequeued", u_qm.count_enqueued, u_qm.count_dequeued
            ));
endtask

// -----------------------------------------------------------------------------
// Forward steps of the time of day through gates
// -----------------------------------------------------------------------------

// Port 0 at 1 Gb/s (DWRR) and port 1 at 25 Gb/s (WF2Q+) each hold one group
// of one subscriber and run one list of a 10 us cycle, class 3 open for 4 us
// and class 0 for 6 us, with a transmit latency of 100 ns. Classes 3 and 0
// are kept at three frames of 64 to 200 bytes. Three list cycles after the
// takeover the time of day steps forward by 1,000,988 ns, at the moment that
// lands the new wire time 1,000 ns into a class 3 window, and three list
// cycles later by 2,500,000,964 ns, landing the same way. The starts are held
// to N + 8 cycles of each step (interface Section 2) and 8 cycles of every
// other opening (Section 4.8).
task automatic test_tod_step_gate();
  tstart_port_t ports[$];
  tstart_step_t steps[$];
  gate_list_t   list;
  list.gates      = '{8'h08, 8'h01};
  list.interval   = '{4000, 6000};
  list.cycle_time = 10_000;
  for (int p = 0; p < 2; p++)
    ports.push_back('{port: p, rate: (p == 0) ? RATE_1G : RATE_25G, wf2q: p == 1, list: list});
  steps.push_back('{step_ns: 64'd1_000_988, wait_ns: 30_000, land: TSTART_LAND_EXACT,
                  land_port: 0, land_offset: 1000});
  steps.push_back('{step_ns: 64'd2_500_000_964, wait_ns: 30_000, land: TSTART_LAND_EXACT,
                  land_port: 0, land_offset: 1000});
  ref_model.dwrr_check_en = 1'b1;
  ref_model.head_known_check_en = 1'b1;
  tstart_run(ports, 1, steps, 30_000);
endtask

// -----------------------------------------------------------------------------
// Forward steps of the time of day through shapers
// -----------------------------------------------------------------------------

localparam int SSTEP_MAX_FRAME = 1518;
localparam longint SSTEP_WARM_NS = 50_000;
localparam longint SSTEP_SETTLE_NS = 20_000;
localparam longint SSTEP_WINDOW_NS = 200_000;

// Three other subscribers of a DWRR group each send at most a quantum and a
// maximum frame before a subscriber's turn, 64-byte frames with their
// preamble and gap stretching that by 84 / 64: 14,037 bytes, 4.5 us at
// 25 Gb/s. A WF2Q+ child of share 1/5 must start within one maximum frame of
// its GPS service, 2.5 us at 5 Gb/s. The bound takes the larger, rounded up.
localparam longint SSTEP_SERVE_NS = 5_000;

// Bytes on the wire of one subscriber's commands between two cycles
function automatic longint sstep_bytes(input int sub, input longint from_cycle,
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

// The set-up of the use-case 4 test: port 0 (25 Gb/s) holds DWRR group 0 with
// subscribers 0 to 3 at peak rates of 1, 2, 5 and 10 Gb/s (committed at
// half), port 1 (25 Gb/s) WF2Q+ group 16 with subscribers 4 to 7 committed
// at 1, 2.5, 4 and 6 Gb/s (peak at twice) beside unshaped subscriber 8.
// Class 2 of each is kept at four frames of 64 to 1,518 bytes. The time of
// day steps forward by 1 ms, 3 ms and 2.5 s, each after a 200 us window. A
// bucket behind the time of day holds its burst (register map Section
// 7.12), so after every step each shaped subscriber must be commanded within
// 5 us, send no more in the first 20 us than its peak burst and peak rate
// allow, and keep its rate within 1% over the 200 us window that follows.
task automatic test_tod_step_shaper();
  int     subs         [$];
  int     queues       [$];
  int     peak         [4] = '{1000, 2000, 5000, 10000};
  int     committed    [4] = '{1000, 2500, 4000, 6000};
  longint steps        [3] = '{64'd1_000_000, 64'd3_000_000, 64'd2_500_000_000};
  int     nodes        [$];
  longint rates_mbps   [$];
  string  kinds        [$];
  int     peak_mbps    [8];
  longint start_ns;
  longint step_cycle;
  longint serve_limit;
  longint burst_cycles;
  start_block();
  keep_decisions = 1'b1;
  ref_model.max_len = SSTEP_MAX_FRAME;
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_25G, 2000);
  cfg_group(0, 256);
  cfg_group(GROUPS_PER_PORT_MAX, 256, 1'b1);
  for (int k = 0; k < 4; k++) begin
    shape_rate_profile(1 + k, peak[k] / 2, peak[k], SSTEP_MAX_FRAME);
    shape_rate_profile(5 + k, committed[k], 2 * committed[k], SSTEP_MAX_FRAME);
    shape_sub(k, 0, 1024, 2048, 1 + k);
    shape_sub(4 + k, GROUPS_PER_PORT_MAX, 1280, 2048, 5 + k);
    peak_mbps[k]   = peak[k];
    peak_mbps[4+k] = 2 * committed[k];
    nodes.push_back(k);
    rates_mbps.push_back(peak[k]);
    kinds.push_back("peak");
  end
  for (int k = 0; k < 4; k++) begin
    nodes.push_back(4 + k);
    rates_mbps.push_back(committed[k]);
    kinds.push_back("committed");
  end
  shape_sub(8, GROUPS_PER_PORT_MAX, 1280, 2048, 0);
  for (int s = 0; s < 9; s++) subs.push_back(s);
  commit();
  shape_targets(nodes, rates_mbps, kinds);
  queues_of(subs, 8'h04, queues);
  load_frames(subs, 8'h04, 4, 64, SSTEP_MAX_FRAME);
  order_wait_stored();
  sched_enable(1'b1);

  serve_limit  = (SSTEP_SERVE_NS * 1000 + CLOCK_PS - 1) / CLOCK_PS;
  burst_cycles = (SSTEP_SETTLE_NS * 1000) / CLOCK_PS;
  start_ns     = longint'(tod_ns) + SSTEP_WARM_NS;
  fork
    begin
      fork
        refill(queues, 4, 64'd1 << 40, 64, SSTEP_MAX_FRAME);
        begin
          for (int period = 0; period < 4; period++) begin
            while (longint'(tod_ns) < start_ns + SSTEP_WINDOW_NS + 1000) @(posedge clk);
            shape_measure(start_ns, start_ns + SSTEP_WINDOW_NS, SSTEP_WINDOW_NS / 1000);
            if (period == 3) break;
            @(negedge clk);
            u_tod.set_time_ns(u_tod.now_ps() / 1000 + steps[period]);
            step_cycle = cycle;
            start_ns   = longint'(tod_ns) + SSTEP_SETTLE_NS;
            repeat (burst_cycles + 10) @(posedge clk);

            // first command and first 20 us of every shaped subscriber
            for (int s = 0; s < 8; s++) begin
              longint first;
              longint bytes;
              longint allowed;
              first = -1;
              foreach (decisions[d])
              if (decisions[d].queue / CLASSES == s && decisions[d].cycle > step_cycle) begin
                first = decisions[d].cycle - step_cycle;
                break;
              end
              measure($sformatf("step%0d_sub%0d_first_command", period + 1, s), real'(first),
                      "cycles", $sformatf("<= %0d", serve_limit));
              if (first < 0 || first > serve_limit)
                tb_fail($sformatf(
                        "subscriber %0d first commanded %0d cycles after the %0d ns step, bound %0d",
                        s,
                        first,
                        steps[period],
                        serve_limit
                        ));
              bytes = sstep_bytes(s, step_cycle, step_cycle + burst_cycles);
              allowed = SSTEP_MAX_FRAME + WIRE_OVERHEAD_BYTES + peak_mbps[s] / 4 +
                  (longint'(peak_mbps[s]) * (burst_cycles + DECIDE_LATENCY) * CLOCK_PS) / 8_000_000 +
                  SSTEP_MAX_FRAME + WIRE_OVERHEAD_BYTES;
              if (bytes > allowed)
                tb_fail($sformatf(
                        "subscriber %0d sent %0d bytes in the %0d cycles after the %0d ns step, its peak bucket allows %0d",
                        s,
                        bytes,
                        burst_cycles,
                        steps[period],
                        allowed
                        ));
            end
          end
        end
      join_any
      disable fork;
    end
  join
  wait_drain(100000);
endtask

// -----------------------------------------------------------------------------
// Commits moving subscribers whose first frames arrive around the commit
// -----------------------------------------------------------------------------

localparam int MARR_STAY_SUBS = 32;
localparam int MARR_MOVE_FIRST = 32;
localparam int MARR_MOVE_SUBS = 32;
localparam int MARR_HOME_GROUP = 0;
localparam int MARR_AWAY_GROUP = 16;
localparam int MARR_SUB_RECIP = 16384;
localparam int MARR_QUANTUM = 1500;
localparam int MARR_STAY_LENGTH_MAX = 600;
localparam int MARR_MOVE_LENGTH_MAX = 300;
localparam int MARR_MOVE_DEPTH = 2;
localparam int MARR_WARM_CYCLES = 3000;
localparam int MARR_LEAD_CYCLES = 40;
localparam int MARR_TAIL_CYCLES = 300;
localparam int MARR_SETTLE_LIMIT = 50_000;
localparam int MARR_FRAME_CYCLES_MIN = 12;
localparam int MARR_DRAIN_SLACK = 4096;

// Frames the model holds for the moved subscribers
function automatic int marr_moved_backlog(output int subs);
  int frames;
  frames = 0;
  subs   = 0;
  for (int s = MARR_MOVE_FIRST; s < MARR_MOVE_FIRST + MARR_MOVE_SUBS; s++) begin
    int held;
    held = 0;
    for (int c = 0; c < CLASSES; c++) held += ref_model.frames[s*CLASSES+c].size();
    frames += held;
    if (held != 0) subs++;
  end
  return frames;
endfunction

// Classes 2 and 5 of random moved subscribers, each queue kept at up to two
// frames, one frame a cycle while the enqueue lane is free
task automatic marr_arrive(ref int frames);
  forever begin
    int sub;
    int queue;
    @(posedge clk);
    if (u_qm.waiting() != 0) continue;
    sub   = MARR_MOVE_FIRST + int'($urandom % MARR_MOVE_SUBS);
    queue = sub * CLASSES + (($urandom % 2) ? 5 : 2);
    if (u_qm.held(queue) + count_waiting(queue) >= MARR_MOVE_DEPTH) continue;
    u_qm.store(queue, draw_length(64, MARR_MOVE_LENGTH_MAX));
    frames++;
  end
endtask

// One commit that moves every moved subscriber to `group`. Their first
// frames start 40 cycles before COMMIT.START and stop 300 cycles after
// COMMIT_DONE.
task automatic marr_commit(input string what, input int group, input bit home_wf2q);
  int     arrived;
  int     early;
  int     backlog_subs;
  int     backlog;
  longint started;
  longint done;
  cfg_group(MARR_HOME_GROUP, 256, home_wf2q);
  cfg_sub_range(MARR_MOVE_FIRST, MARR_MOVE_SUBS, group, MARR_QUANTUM, 0, MARR_SUB_RECIP);
  arrived = 0;
  fork
    begin
      fork
        marr_arrive(arrived);
        begin
          repeat (MARR_LEAD_CYCLES) @(posedge clk);
          early   = arrived;
          backlog = marr_moved_backlog(backlog_subs);
          started = cycle;
          commit();
          done = cycle;
          repeat (MARR_TAIL_CYCLES) @(posedge clk);
        end
      join_any
      disable fork;
    end
  join
  measure({what, "_commit_start_cycle"}, real'(started), "", "reported only");
  measure({what, "_commit_cycles"}, real'(done - started), "cycles", "reported only");
  measure({what, "_frames_before_start"}, real'(early), "frames", "> 0");
  measure({what, "_backlogged_at_start"}, real'(backlog_subs), "subscribers", "> 0");
  measure({what, "_held_at_start"}, real'(backlog), "frames", "reported only");
  measure({what, "_moved_frames"}, real'(arrived), "frames", "> 0");
  if (early == 0) tb_fail({what, ": no first frame arrived before COMMIT.START"});
  if (backlog_subs == 0) tb_fail({what, ": no moved subscriber was backlogged at COMMIT.START"});
endtask

// Waits for the moved subscribers to have every frame commanded.
task automatic marr_settle(input string what);
  int     subs;
  longint waited;
  waited = 0;
  while ((u_qm.waiting() != 0 || marr_moved_backlog(
      subs
  ) != 0) && waited < MARR_SETTLE_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  measure({what, "_moved_drain_cycles"}, real'(waited), "cycles", $sformatf(
          "< %0d", MARR_SETTLE_LIMIT));
  if (waited >= MARR_SETTLE_LIMIT)
    tb_fail($sformatf(
            "%0s: %0d frames of %0d moved subscribers still held %0d cycles after the arrivals",
            what,
            marr_moved_backlog(
                subs
            ),
            subs,
            MARR_SETTLE_LIMIT
            ));
endtask

// Every frame held when the traffic stops is owed within the wire time of
// the whole backlog on one 25 Gb/s port, at no less than one decision every
// 12 cycles a frame (the lone-group line rate of interface Section 4.3),
// plus 4,096 cycles for the commands and responses in flight.
function automatic longint marr_drain_bound(output int frames);
  longint bound;
  bound  = MARR_DRAIN_SLACK;
  frames = 0;
  foreach (ref_model.frames[q]) begin
    foreach (ref_model.frames[q][i]) begin
      longint wire_cycles;
      wire_cycles = (wire_ps(ref_model.frames[q][i].length, RATE_25G) + CLOCK_PS - 1) / CLOCK_PS;
      bound += (wire_cycles > MARR_FRAME_CYCLES_MIN) ? wire_cycles : MARR_FRAME_CYCLES_MIN;
      frames++;
    end
  end
  return bound;
endfunction

// Ports 0 and 1 at 25 Gb/s. Group 0 on port 0 (WF2Q+) holds subscribers 0
// to 63, group 16 on port 1 (DWRR) is empty, and class 2 of subscribers 0
// to 31 is kept at three frames of 64 to 600 bytes throughout. A commit
// moves subscribers 32 to 63 to group 16 while their first frames (classes 2
// and 5, 64 to 300 bytes) arrive from 40 cycles before COMMIT.START to 300
// cycles after COMMIT_DONE. Once they have drained, a second commit sets
// group 0 to DWRR and moves them back the same way. The model holds every
// command to the port of its group (interface Section 5) and every frame to
// exactly one command, and the backlog left when the traffic stops must be
// commanded within its drain bound.
task automatic test_commit_move_arrivals();
  int     stay_subs  [$];
  int     stay_queues[$];
  int     frames;
  longint bound;
  start_block();
  keep_decisions = 1'b1;
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_25G, 500);
  cfg_group(MARR_HOME_GROUP, 256, 1'b1);
  cfg_group(MARR_AWAY_GROUP, 256);
  cfg_sub_range(0, MARR_STAY_SUBS + MARR_MOVE_SUBS, MARR_HOME_GROUP, MARR_QUANTUM, 0,
                MARR_SUB_RECIP);
  commit();
  sched_enable(1'b1);
  for (int s = 0; s < MARR_STAY_SUBS; s++) stay_subs.push_back(s);
  queues_of(stay_subs, 8'h04, stay_queues);

  fork
    begin
      fork
        refill(stay_queues, 3, 64'd1 << 40, 64, MARR_STAY_LENGTH_MAX);
        begin
          repeat (MARR_WARM_CYCLES) @(posedge clk);
          marr_commit("out_of_wf2q", MARR_AWAY_GROUP, 1'b1);
          marr_settle("out_of_wf2q");
          marr_commit("out_of_dwrr", MARR_HOME_GROUP, 1'b0);
          marr_settle("out_of_dwrr");
        end
      join_any
      disable fork;
    end
  join

  while (u_qm.waiting() != 0 || enq_valid) @(posedge clk);
  bound = marr_drain_bound(frames);
  measure("backlog_at_stop", real'(frames), "frames", "reported only");
  measure("drain_bound", real'(bound), "cycles", "reported only");
  wait_drain(bound);
  if (u_qm.count_enqueued != u_qm.count_dequeued)
    tb_fail($sformatf("%0d frames enqueued, %0d dequeued", u_qm.count_enqueued, u_qm.count_dequeued
            ));
endtask

// -----------------------------------------------------------------------------
// Port-level GPS bound with a long and a short lead window
// -----------------------------------------------------------------------------

localparam int PGPS_PORT = 0;
localparam int PGPS_GROUPS = 3;
localparam int PGPS_CLASS = 2;
localparam int PGPS_FRAMES = 30;
localparam int PGPS_LENGTH = 1500;
localparam int PGPS_QUANTUM = 9216;
localparam int PGPS_LEADS = 2;
localparam int PGPS_LEAD_NS[PGPS_LEADS] = '{65535, 32};
localparam int PGPS_SHARE_SETS = 2;

// Shares 4/5, 1/10, 1/10 and 3/4, 1/8, 1/8. A share of 3/4 has no integer
// reciprocal weight, so 341 stands for it and the reference uses 256 / 341.
localparam int PGPS_RECIPS[PGPS_SHARE_SETS][PGPS_GROUPS] = '{
    '{320, 2560, 2560},
    '{341, 2048, 2048}
};

// One configuration: groups 0 to 2 of port 0, one subscriber each, 30 frames
// of 1,500 bytes in class 2 of every subscriber stored before SCHED_ENABLE.
task automatic pgps_run(input bit wf2q, input int share_set, input int lead_ns, input bit last);
  string what;
  int    groups[$];
  what = $sformatf(
      "%0s_%0d_%0d_%0d_lead%0d",
      wf2q ? "wf2q" : "dwrr",
      PGPS_RECIPS[share_set][0],
      PGPS_RECIPS[share_set][1],
      PGPS_RECIPS[share_set][2],
      lead_ns
  );
  start_block();
  cfg_equal_profile(0);
  cfg_port(PGPS_PORT, RATE_25G, lead_ns);
  for (int g = 0; g < PGPS_GROUPS; g++) begin
    cfg_group(PGPS_PORT * GROUPS_PER_PORT_MAX + g, PGPS_RECIPS[share_set][g], wf2q);
    cfg_sub(g, PGPS_PORT * GROUPS_PER_PORT_MAX + g, PGPS_QUANTUM);
    groups.push_back(PGPS_PORT * GROUPS_PER_PORT_MAX + g);
  end
  commit();
  ref_model.gps_start(PGPS_PORT, groups);
  for (int n = 0; n < PGPS_FRAMES; n++)
    for (int g = 0; g < PGPS_GROUPS; g++) u_qm.store(g * CLASSES + PGPS_CLASS, PGPS_LENGTH);
  order_wait_stored();
  if (ref_model.dequeued != 0) tb_fail({what, ": a command came before SCHED_ENABLE"});
  sched_enable(1'b1);
  wait_drain(200000);

  foreach (groups[i]) begin
    int g;
    g = groups[i];
    measure($sformatf("%0s_group%0d_worst", what, g), ref_model.gps_worst[g], "of bound", "<= 1");
    measure($sformatf("%0s_group%0d_worst_bytes", what, g), ref_model.gps_worst_bytes[g],
            "bytes from GPS", "reported only");
    measure($sformatf("%0s_group%0d_worst_cycle", what, g), real'(ref_model.gps_worst_cycle[g]), "",
            "reported only");
  end
  measure({what, "_decisions_checked"}, real'(ref_model.gps_checked), "decisions", "> 0");
  if (ref_model.gps_checked == 0) tb_fail({what, ": no decision was held to the GPS bound"});
  if (!last) end_first_run(what);
endtask

// Port 0 at 25 Gb/s with three groups of one subscriber, each with 30 frames
// of 1,500 bytes stored before SCHED_ENABLE. Both share sets, both modes and
// lead windows of 65,535 ns and 32 ns are run in turn. The model holds every
// group to its GPS share within one frame plus one byte per frame at every
// decision while all three groups are backlogged (interface Section 4.7).
task automatic test_port_gps_lead();
  for (int mode = 0; mode < 2; mode++)
    for (int share_set = 0; share_set < PGPS_SHARE_SETS; share_set++)
      for (int lead = 0; lead < PGPS_LEADS; lead++)
        pgps_run(mode == 1, share_set, PGPS_LEAD_NS[lead],
                 mode == 1 && share_set == PGPS_SHARE_SETS - 1 && lead == PGPS_LEADS - 1);
endtask
