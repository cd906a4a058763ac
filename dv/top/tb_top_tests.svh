// =============================================================================
// tb_top_tests.svh
// Directed and random tests of the top level
// =============================================================================

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------

task automatic cfg_ports(input int ports[$], input rate_e rate, input int lead_ns);
  foreach (ports[i]) cfg_port(ports[i], rate, lead_ns);
endtask

function automatic int plusarg_int(input string name, input int fallback);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

function automatic void queues_of(input int subs[$], input logic [CLASSES-1:0] classes,
                                  output int queues[$]);
  queues.delete();
  foreach (subs[i]) begin
    for (int c = 0; c < CLASSES; c++) if (classes[c]) queues.push_back(subs[i] * CLASSES + c);
  end
endfunction

// Share of line rate used by a port's decisions between two indices of the
// decision list, from the wire time of the frames sent.
function automatic real port_utilisation(input int port, input int first, input int last,
                                         input rate_e rate);
  longint wire_total;
  longint start_cycle;
  longint end_cycle;
  int     n;
  wire_total = 0;
  n = 0;
  start_cycle = -1;
  end_cycle = -1;
  for (int i = first; i <= last && i < decisions.size(); i++) begin
    if (decisions[i].port != port) continue;
    if (start_cycle < 0) start_cycle = decisions[i].cycle;
    else wire_total += wire_ps(decisions[i].length, rate);
    end_cycle = decisions[i].cycle;
    n++;
  end
  if (n < 2 || end_cycle <= start_cycle) return 0.0;
  return real'(wire_total) / (real'(end_cycle - start_cycle) * real'(CLOCK_PS));
endfunction

// Cycles per frame at 25 Gb/s: a 64-byte frame takes 84 bytes of wire time,
// 26.88 ns
function automatic real line_rate_cycles(input int length);
  return real'(wire_ps(length, RATE_25G)) / real'(CLOCK_PS);
endfunction

// Decisions of one port between two cycles
function automatic int decisions_between(input int port, input longint from_cycle,
                                         input longint to_cycle, output longint bytes);
  int n;
  n = 0;
  bytes = 0;
  foreach (decisions[i]) begin
    if (decisions[i].cycle < from_cycle || decisions[i].cycle > to_cycle) continue;
    if (port >= 0 && decisions[i].port != port) continue;
    bytes += decisions[i].length;
    n++;
  end
  return n;
endfunction

// The WF2Q+ replay cannot see when a head becomes visible again, so the tests
// that run it answer every command at once and no queue waits for a length.
function automatic void fast_responses();
  u_qm.latency_min = 1;
  u_qm.latency_max = 2;
endfunction

// -----------------------------------------------------------------------------
// Error log
// -----------------------------------------------------------------------------

// Records are popped while traffic runs, because the log holds only 32.
task automatic errlog_collect();
  logic [31:0] status;
  logic [31:0] record;
  reg_read(REG_ERRLOG_STATUS, status);
  errlog_overflows += int'(status[31:16]);
  if (status[31:16] != 0) reg_write(REG_ERRLOG_POP, 32'(1) << ERRLOG_POP_CLEAR);
  for (int n = 0; n < int'(status[15:0]); n++) begin
    reg_read(REG_ERRLOG_REC, record);
    if (!record[31]) begin
      tb_fail($sformatf("ERRLOG_REC 0x%08h not valid with %0d entries", record, status[15:0]));
      break;
    end
    errlog_count[record[4:0]]++;
    if (errlog_count[record[4:0]] <= 3)
      $display(
          "ERRLOG %0s cycle %0d: cause %0d source %0d ram %0d index %0d",
          test_name,
          cycle,
          record[4:0],
          record[11:8],
          record[15:12],
          record[29:16]
      );
    reg_write(REG_ERRLOG_POP, 32'(1) << ERRLOG_POP_POP);
  end
endtask

task automatic errlog_poll(input int period);
  forever begin
    repeat (period) @(posedge clk);
    if (errlog_stop) break;
    errlog_collect();
  end
endtask

// Every test ends here: the log must hold exactly the records the model
// expects, give or take the records it counted as overflows.
task automatic check_error_log();
  int expected[32];
  int slack[32];
  int dropped;
  logic [31:0] value;
  int waited;
  errlog_stop = 1'b1;
  repeat (ref_model.rsp_timeout + 64) @(posedge clk);
  // late and repeated responses still held by the queue manager come first
  waited = 0;
  while (u_qm.responses.size() != 0 && waited < 4 * ref_model.rsp_timeout) begin
    @(posedge clk);
    waited++;
  end
  repeat (64) @(posedge clk);
  ref_model.retire_timeouts(cycle, 0);
  errlog_collect();
  // records the queue table lost before the log may be missing
  reg_read(REG_ERRLOG_DROPPED, value);
  dropped = int'(value[15:0]);
  foreach (expected[c]) begin
    expected[c] = 0;
    slack[c] = 0;
  end
  expected[ERR_RSP_TIMEOUT]   = int'(ref_model.exp_timeouts);
  expected[ERR_RSP_UNMATCHED] = int'(ref_model.exp_unmatched);
  expected[ERR_RSP_LENGTH]    = int'(ref_model.exp_len_missing);
  slack[ERR_RSP_LENGTH]       = int'(u_qm.count_stripped) - int'(ref_model.exp_len_missing);
  expected[ERR_LEN_INVALID]   = int'(ref_model.exp_len_invalid);
  expected[ERR_QUEUE_RANGE]   = int'(ref_model.exp_range);
  $display(
      "ERRLOG %0s: timeouts %0d/%0d, unmatched %0d/%0d, missing lengths %0d/%0d..%0d, overflows %0d, dropped %0d",
      test_name, errlog_count[ERR_RSP_TIMEOUT], expected[ERR_RSP_TIMEOUT],
      errlog_count[ERR_RSP_UNMATCHED], expected[ERR_RSP_UNMATCHED], errlog_count[ERR_RSP_LENGTH],
      expected[ERR_RSP_LENGTH], expected[ERR_RSP_LENGTH] + slack[ERR_RSP_LENGTH], errlog_overflows,
      dropped);
  for (int c = 1; c < 32; c++) begin
    if (errlog_count[c] > expected[c] + slack[c] ||
        errlog_count[c] + errlog_overflows + dropped < expected[c])
      tb_fail($sformatf(
              "error log holds %0d records of cause %0d, expected %0d to %0d",
              errlog_count[c],
              c,
              expected[c],
              expected[c] + slack[c]
              ));
  end
endtask

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------

task automatic test_smoke();
  int subs[$];
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_10G, 4000);
  spread_subs('{0, 1, 2, 3}, 1, 2, 10000, subs);
  commit();
  sched_enable(1'b1);
  ref_model.dwrr_check_en = 1'b1;
  fast_responses();
  load_frames(subs, 8'hFF, 6, 64, 1518);

  // lengths outside 64 to 9,216 are taken, clamped and logged
  u_qm.store(0 * CLASSES + 5, 30);
  u_qm.store(1 * CLASSES + 6, 12000);
  wait_drain(400000);
  run_fairness = 1'b1;
  fairness_args = "--dwrr --dwrr-rounds --wf2q-classes";
  eligibility_args = "--classes";
endtask

task automatic test_uc1_dwrr_rate();
  int     subs                [$];
  int     queues              [$];
  int     count;
  int     warm;
  longint first_cycle;
  longint last_cycle;
  real    cycles_per_decision;
  count = plusarg_int("decisions", 20000);
  warm  = 1000;
  start_block();
  cfg_equal_profile(0);
  for (int p = 0; p < PORTS_MAX; p++) cfg_port(p, RATE_25G, 65535);
  begin
    int ports[$];
    for (int p = 0; p < PORTS_MAX; p++) ports.push_back(p);
    spread_subs(ports, 2, 4, 2048, subs);
  end
  commit();
  u_qm.latency_min = 24;
  u_qm.latency_max = 24;
  ref_model.max_len = 200;
  ref_model.dwrr_check_en = 1'b1;
  queues_of(subs, 8'hFF, queues);
  // the event lane takes fewer enqueues than the decisions drain, so the
  // backlog is preloaded deep enough to last the whole count
  load_frames(subs, 8'hFF, plusarg_int("preload", 6), 64, 200);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  fork
    refill(queues, 6, longint'(count + warm + 1000), 64, 200);
    begin
      wait_decisions(warm, 100000);
      first_cycle = cycle;
      wait_decisions(count, longint'(count) * 8);
      last_cycle = cycle;
    end
  join
  cycles_per_decision = real'(last_cycle - first_cycle) / real'(count);
  measure("cycles_per_decision", cycles_per_decision, "cycles", $sformatf(
          "<= 2.00 over %0d decisions", count));
  // one decision every two cycles, with one slot of rounding over the window
  if (cycles_per_decision > 2.0 + 2.0 / real'(count))
    tb_fail($sformatf(
            "%0.3f cycles per decision over %0d decisions, one every 2 required",
            cycles_per_decision,
            count
            ));
  wait_drain(200000);
  run_fairness  = 1'b1;
  fairness_args = "--dwrr --dwrr-rounds";
endtask

task automatic test_vt_wrap();
  int subs[$];
  int recip[FAIR_CLASSES];
  int group_recip[3];
  start_block();
  recip = '{24'hFFFFFF, 24'hC00000, 24'h900000, 24'h600000, 24'h300000, 24'h100000};
  cfg_profile(1, recip);
  group_recip = '{24'hFFFFFF, 24'hAAAAAA, 24'h555555};
  cfg_ports('{0, 1, 2, 3}, RATE_25G, 65535);
  for (int p = 0; p < 4; p++)
    for (int g = 0; g < 3; g++) begin
      cfg_group(p * GROUPS_PER_PORT_MAX + g, group_recip[g]);
      cfg_sub(p * 3 + g, p * GROUPS_PER_PORT_MAX + g, 16000, 1);
      subs.push_back(p * 3 + g);
    end
  commit();
  fast_responses();
  load_frames(subs, 8'hFC, plusarg_int("frames", 16), 64, 1500);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_drain(600000);
  run_fairness = 1'b1;
  fairness_args = "--wf2q-ports --wf2q-classes --report-only";
  eligibility_args = "--ports --classes";
endtask

task automatic test_small_quantum();
  int subs[$];
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_25G, 8000);
  spread_subs('{0, 1, 2, 3}, 1, 8, 200, subs);
  commit();
  keep_decisions = 1'b1;
  load_frames(subs, 8'h04, 10, 500, 1500);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_drain(400000);
  for (int p = 0; p < 4; p++) begin
    real used;
    used = port_utilisation(p, 0, decisions.size() - 1, RATE_25G);
    measure($sformatf("port%0d_utilisation", p), used, "of line rate", ">= 0.95");
    if (used < 0.95) tb_fail($sformatf("port %0d used %0.3f of line rate", p, used));
  end
  run_fairness  = 1'b1;
  fairness_args = "--dwrr";
endtask

task automatic test_back_to_back_port();
  int subs[$];
  int start;
  real rate;
  longint bytes;
  int n;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 65535);
  spread_subs('{0}, 16, 2, 2048, subs);
  commit();
  keep_decisions = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  fast_responses();
  load_frames(subs, 8'hFF, 4, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_drain(200000);
  if (decisions.size() > 200) begin
    n = decisions.size() - 200;
    rate = real'(decisions[decisions.size() - 100].cycle - decisions[100].cycle) /
           real'(decisions.size() - 200);
    measure("port0_cycles_per_decision", rate, "cycles", "2.00 (not a pass criterion)");
  end
  run_fairness = 1'b1;
  fairness_args = "--wf2q-ports";
  eligibility_args = "--ports --classes";
endtask

// One subscriber alone in one group on its port, with a lead window long
// enough that pacing never holds it: its decisions are spaced by the group's
// turnaround, which must keep up with line rate. Then the port is held off by
// XOFF with backlog and released, and its first command must follow within
// the decision latency.
task automatic test_turnaround_latency();
  int     subs        [$];
  int     first_index;
  longint released;
  real    spacing;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 65535);
  cfg_group(0, 256);
  cfg_sub(0, 0, 16000, 0);
  commit();
  keep_decisions = 1'b1;
  fast_responses();
  subs = '{0};
  load_frames(subs, 8'h01, 200, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_decisions(150, 100000);
  spacing = real'(decisions[149].cycle - decisions[49].cycle) / 100.0;
  measure("group_turnaround", spacing, "cycles", $sformatf("<= %0.2f", line_rate_cycles(64)));
  if (spacing > line_rate_cycles(64))
    tb_fail($sformatf(
            "group turnaround %0.2f cycles, line rate needs %0.2f", spacing, line_rate_cycles(64)));
  wait_drain(100000);

  u_mac.xoff_force[0] = 1'b1;
  load_frames(subs, 8'h01, 8, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  repeat (200) @(posedge clk);
  first_index = decisions.size();
  released = cycle;
  u_mac.xoff_force[0] = 1'b0;
  while (decisions.size() == first_index) @(posedge clk);
  measure("decision_latency", real'(decisions[first_index].cycle - released), "cycles", "<= 6");
  if (decisions[first_index].cycle - released > 6)
    tb_fail(
        $sformatf(
        "first command %0d cycles after XOFF fell, above 6", decisions[first_index].cycle - released
        ));
  wait_drain(100000);
endtask

task automatic test_weight_change();
  int     subs    [           $];
  int     recip   [FAIR_CLASSES];
  int     mark;
  longint bytes_a;
  longint bytes_b;
  longint class2;
  longint fair_a;
  real    share;
  start_block();
  cfg_equal_profile(0);
  cfg_equal_profile(1);
  cfg_ports('{0}, RATE_25G, 65535);
  cfg_group(0, 512);
  cfg_group(1, 512);
  cfg_sub(0, 0, 16000, 1);
  cfg_sub(1, 1, 16000, 0);
  subs = '{0, 1};
  commit();
  keep_decisions = 1'b1;
  // Enough frames that every class stays backlogged through the window, at
  // any decision rate during the commit
  load_frames('{0}, 8'hFC, 200, 200, 200);
  load_frames('{0}, 8'h04, 160, 200, 200);
  load_frames('{1}, 8'hFC, 120, 200, 200);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_decisions(150, 100000);

  // group 0 to three quarters, class 2 of subscriber 0 to half its share
  cfg_group(0, 341);
  cfg_group(1, 1024);
  recip = '{512, 1536, 1536, 1536, 1536, 1536};
  cfg_profile(1, recip);
  commit();
  wait_decisions(20, 100000);
  mark = decisions.size();
  wait_decisions(300, 200000);
  bytes_a = 0;
  bytes_b = 0;
  class2  = 0;
  for (int i = mark; i < decisions.size() && i < mark + 300; i++) begin
    if (decisions[i].group == 0) begin
      bytes_a += decisions[i].length;
      if (decisions[i].queue % CLASSES == 2) class2 += decisions[i].length;
    end else bytes_b += decisions[i].length;
  end
  share = real'(bytes_a) / real'(bytes_a + bytes_b);
  measure("group0_share_after_change", share, "", "0.750");
  if (bytes_a - (3 * (bytes_a + bytes_b)) / 4 > 600 ||
      (3 * (bytes_a + bytes_b)) / 4 - bytes_a > 600)
    tb_fail($sformatf(
            "group 0 got %0d of %0d bytes after its weight went to 3/4", bytes_a, bytes_a + bytes_b
            ));
  // class weights 1/2 against 5 x 1/6 give class 2 a share of 3/8
  fair_a = bytes_a;
  share  = real'(class2) / real'(fair_a);
  measure("class2_share_after_change", share, "", "0.375");
  if (class2 - (3 * fair_a) / 8 > 600 || (3 * fair_a) / 8 - class2 > 600)
    tb_fail($sformatf("class 2 got %0d of %0d bytes after its weight went to 3/8", class2, fair_a));
  wait_drain(400000);
endtask

task automatic test_pfc_xoff();
  int subs[$];
  logic [PORTS_MAX-1:0][CLASSES-1:0] classes;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_25G, 6000);
  spread_subs('{0, 1, 2, 3}, 2, 2, 10000, subs);
  commit();
  classes = '0;
  for (int p = 0; p < 4; p++) classes[p] = 8'hFF;
  if ($test$plusargs("xoff_only")) classes = '0;
  u_mac.configure($test$plusargs("pfc_only") ? 16'h0000 : 16'h000F, classes, 50, 400, 200, 1500);
  load_frames(subs, 8'hFF, plusarg_int("frames", 6), 64, 1518);
  sched_enable(1'b1);
  while (u_qm.waiting() != 0) @(posedge clk);
  wait_decisions(ref_model.enqueued * 3 / 4, 400000);
  u_mac.stop();
  wait_drain(400000);
endtask

// PFC toggling classes 2 and 3 of two groups of two subscribers on one port;
// plusargs resize it
task automatic test_pfc_small();
  int subs[$];
  logic [PORTS_MAX-1:0][CLASSES-1:0] paused;
  logic [CLASSES-1:0] classes;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 6000);
  spread_subs('{0}, plusarg_int("groups", 2), plusarg_int("subs", 2), 10000, subs);
  commit();
  classes = CLASSES'(plusarg_int("classes", 'h0C));
  paused = '0;
  paused[0] = CLASSES'(plusarg_int("paused", 'h04));
  u_mac.configure(16'h0000, paused, 50, 400, 200, 1500);
  load_frames(subs, classes, plusarg_int("frames", 10), 64, 1518);
  sched_enable(1'b1);
  while (u_qm.waiting() != 0) @(posedge clk);
  repeat (plusarg_int("toggle_cycles", 20000)) @(posedge clk);
  u_mac.stop();
  wait_drain(100000);
endtask

// XOFF raised at random times on a port that decides back to back; the last
// command after each rise is measured
task automatic test_xoff_settle();
  int subs  [$];
  int worst;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_25G, 65535);
  spread_subs('{0, 1}, 8, 1, 2048, subs);
  commit();
  keep_decisions = 1'b1;
  load_frames(subs, 8'h0C, 60, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  worst = 0;
  repeat (plusarg_int(
      "pulses", 40
  )) begin
    longint rise;
    int     mark;
    repeat (20 + $urandom % 60) @(posedge clk);
    mark = decisions.size();
    u_mac.xoff_force[0] = 1'b1;
    @(posedge clk);
    rise = cycle;
    repeat (60) @(posedge clk);
    for (int i = mark; i < decisions.size(); i++)
    if (decisions[i].port == 0 && decisions[i].cycle - rise > worst)
      worst = int'(decisions[i].cycle - rise);
    u_mac.xoff_force[0] = 1'b0;
  end
  measure("last_command_after_xoff", real'(worst), "cycles", $sformatf(
          "<= %0d", PAUSE_SETTLE + DECIDE_LATENCY));
  wait_drain(100000);
endtask

// A subscriber left with only a paused class after its decision must be
// served once the class is released
task automatic test_pfc_restore();
  int     subs     [$];
  longint released;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  spread_subs('{0}, plusarg_int("groups", 1), plusarg_int("subs", 2), 10000, subs);
  commit();
  u_mac.pause_force[0][3] = 1'b1;
  u_qm.store(0 * CLASSES + 2, 64);
  u_qm.store(0 * CLASSES + 3, 64);
  for (int i = 0; i < 40; i++)
    for (int k = 1; k < subs.size(); k++) u_qm.store(subs[k] * CLASSES + 2, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  while (ref_model.frames[2].size() != 0) @(posedge clk);
  repeat (200) @(posedge clk);
  u_mac.pause_force[0][3] = 1'b0;
  released = cycle;
  while (ref_model.frames[3].size() != 0 && cycle - released < 5000) @(posedge clk);
  if (ref_model.frames[3].size() != 0)
    tb_fail("subscriber 0 was not served in 5,000 cycles after its only class was released");
  wait_drain(100000);
endtask

// Strict classes with queues deeper than the head cache, so every head
// length arrives in a response
task automatic test_strict_deep();
  int subs[$];
  start_block();
  cfg_equal_profile(0);
  begin
    int ports[$];
    for (int p = 0; p < plusarg_int("ports", 1); p++) ports.push_back(p);
    cfg_ports(ports, RATE_25G, 65535);
    spread_subs(ports, plusarg_int("groups", 1), plusarg_int("subs", 1), plusarg_int(
                "quantum", 10000), subs);
  end
  commit();
  u_qm.latency_min = plusarg_int("latency", 24);
  u_qm.latency_max = plusarg_int("latency", 24);
  begin
    int queues[$];
    queues_of(subs, CLASSES'(plusarg_int("classes", 'h07)), queues);
    sched_enable(1'b1);
    refill(queues, plusarg_int("depth", 6), longint'(plusarg_int("frames", 2000)), 64, 200);
  end
  wait_drain(100000);
endtask

task automatic test_deq_backpressure();
  int subs[$];
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3, 4, 5, 6, 7}, RATE_25G, 20000);
  spread_subs('{0, 1, 2, 3, 4, 5, 6, 7}, 2, 2, 4000, subs);
  commit();
  u_qm.ready_percent = 35;
  u_qm.latency_min = 1;
  u_qm.latency_max = 24;

  // the MACs push back with XOFF once 3 us of frames wait on a wire
  u_mac.wire_threshold_ps = 3_000_000;
  load_frames(subs, 8'hFF, 5, 64, 1518);
  sched_enable(1'b1);
  wait_drain(400000);
endtask

// -----------------------------------------------------------------------------
// Start-up time after a reset
// -----------------------------------------------------------------------------

localparam int RESET_START_SLACK = 16;
localparam int RESET_POLL_LIMIT = 20000;
localparam int RESET_START_QUANTUM = 4000;

// Cycles from a release to the end of the first configuration write that the
// block takes. IND_CMD is polled until it is no longer busy, and one
// subscriber row is then written, without random AXI delays.
task automatic reset_first_config(input longint release_cycle, output longint cycles);
  sub_cfg_t           row;
  logic        [31:0] status;
  int                 polls;
  int unsigned        skew;
  int unsigned        hold;
  skew = u_axi.skew_max;
  hold = u_axi.hold_percent;
  u_axi.skew_max = 0;
  u_axi.hold_percent = 0;
  polls = 0;
  do begin
    reg_read(REG_IND_CMD, status);
    polls++;
  end while (status[IND_CMD_BUSY] && polls < RESET_POLL_LIMIT);
  row               = '0;
  row.group         = GROUP_W'(0);
  row.recip_weight  = RECIP_W'(256);
  row.quantum       = QUANTUM_W'(RESET_START_QUANTUM);
  row.quantum_recip = QRECIP_W'(quantum_reciprocal(RESET_START_QUANTUM));
  table_write(TBL_SUB_CFG, 0, IND_DATA_W'(row), $bits(sub_cfg_t));
  ref_model.set_sub(0, 0, 256, RESET_START_QUANTUM, 0);
  cycles = cycle - release_cycle;
  u_axi.skew_max = skew;
  u_axi.hold_percent = hold;
endtask

// Cycles from a release to the first decision of a fixed set-up that follows
// the first configuration write: port 0, group 0, a commit, the enable and
// one frame of subscriber 0. The scheduler is disabled again at the end.
task automatic reset_first_decision(input longint release_cycle, output longint cycles);
  int unsigned skew;
  int unsigned hold;
  longint      waited;
  longint      dequeued_before;
  skew = u_axi.skew_max;
  hold = u_axi.hold_percent;
  u_axi.skew_max = 0;
  u_axi.hold_percent = 0;
  wait_init_done();
  cfg_equal_profile(0);
  cfg_port(0, RATE_25G, 8000);
  cfg_group(0, 256);
  commit();
  sched_enable(1'b1);
  dequeued_before = ref_model.dequeued;
  u_qm.store(0 * CLASSES + 2, 300);
  waited = 0;
  while (ref_model.dequeued == dequeued_before && waited < RESET_POLL_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  cycles = cycle - release_cycle;
  if (ref_model.dequeued == dequeued_before) tb_fail("no decision after the start-up set-up");
  wait_drain(100000);
  sched_enable(1'b0);
  u_axi.skew_max = skew;
  u_axi.hold_percent = hold;
endtask

// Both start-up figures of a later reset against those after power-up
task automatic reset_compare(input longint config_power_up, input longint decision_power_up,
                             input longint config_later, input longint decision_later);
  measure("first_config_after_power_up", real'(config_power_up), "cycles", "none");
  measure("first_config_after_later_reset", real'(config_later), "cycles", $sformatf(
          "within %0d of power-up", RESET_START_SLACK));
  measure("first_decision_after_power_up", real'(decision_power_up), "cycles", "none");
  measure("first_decision_after_later_reset", real'(decision_later), "cycles", $sformatf(
          "within %0d of power-up", RESET_START_SLACK));
  if (config_later - config_power_up > RESET_START_SLACK ||
      config_power_up - config_later > RESET_START_SLACK)
    tb_fail($sformatf(
            "first configuration write %0d cycles after power-up, %0d after a later reset",
            config_power_up,
            config_later
            ));
  if (decision_later - decision_power_up > RESET_START_SLACK ||
      decision_power_up - decision_later > RESET_START_SLACK)
    tb_fail($sformatf(
            "first decision %0d cycles after power-up, %0d after a later reset",
            decision_power_up,
            decision_later
            ));
endtask

// The first cycle after a release: a register write and an enqueue. The
// enqueue names a queue outside a reduced build, because a subscriber must
// have a quantum before its first frame and the tables are still clearing.
// The start-up figures follow.
task automatic reset_first_cycle_traffic(input longint release_cycle, output longint config_cycles,
                                         output longint decision_cycles);
  logic [31:0] value;
  logic [ 1:0] resp;
  if (NUM_SUBS * CLASSES <= QUEUES_MAX - 1) u_qm.store(QUEUES_MAX - 1, 300);
  else tb_fail("this test needs a reduced build (NUM_SUBS below 2048)");
  u_axi.write(REG_RECONCILE_LEN, 32'd777, resp);
  if (resp != AXI_RESP_OKAY) tb_fail("write in the first cycle after reset was refused");
  reg_read(REG_RECONCILE_LEN, value);
  if (value != 32'd777) tb_fail($sformatf("RECONCILE_LEN reads %0d after writing 777", value));
  ref_model.reconcile_len = 777;
  reg_read(REG_CTRL, value);
  if (value[CTRL_SCHED_ENABLE]) tb_fail("SCHED_ENABLE survived the reset");
  reset_first_config(release_cycle, config_cycles);
  reset_first_decision(release_cycle, decision_cycles);
endtask

task automatic test_reset_mid_traffic();
  int     subs              [$];
  longint release_cycle;
  longint config_power_up;
  longint decision_power_up;
  longint config_later;
  longint decision_later;
  apply_reset();
  release_cycle = cycle;
  reset_first_cycle_traffic(release_cycle, config_power_up, decision_power_up);
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_25G, 8000);
  spread_subs('{0, 1, 2, 3}, 1, 2, 4000, subs);
  commit();
  load_frames(subs, 8'hFF, 6, 64, 1518);
  sched_enable(1'b1);
  wait_decisions(150, 100000);

  // reset between clock edges, with commands and responses in flight
  @(posedge clk);
  #0.7 rst_n = 1'b0;
  init_seen = 1'b0;
  repeat (5) @(posedge clk);
  ref_model.reset_state();
  clear_counts();
  foreach (errlog_count[c]) errlog_count[c] = 0;
  errlog_overflows = 0;
  rst_n <= 1'b1;
  @(posedge clk);
  release_cycle = cycle;
  reset_first_cycle_traffic(release_cycle, config_later, decision_later);

  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_25G, 8000);
  spread_subs('{0, 1, 2, 3}, 1, 2, 4000, subs);
  commit();
  sched_enable(1'b1);
  load_frames(subs, 8'hFF, 4, 64, 1518);
  wait_drain(400000);
  reset_compare(config_power_up, decision_power_up, config_later, decision_later);
endtask

task automatic test_lost_late_dup();
  int subs[$];
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_25G, 65535);
  spread_subs('{0, 1, 2, 3}, 2, 2, 10000, subs);
  set_rsp_timeout(300);
  set_reconcile_len(64);
  commit();
  u_qm.lose_percent  = 2;
  u_qm.late_percent  = 2;
  u_qm.dup_percent   = 3;
  u_qm.strip_percent = 3;
  u_qm.late_delay    = 300 + 64;
  ref_model.strict_check_en = 1'b0;
  load_frames(subs, 8'hFF, plusarg_int("frames", 8), 64, 1518);
  sched_enable(1'b1);
  fork
    errlog_poll(400);
  join_none
  wait_drain(600000);
endtask

task automatic test_regs_first_cycle();
  logic [31:0] value;
  logic [31:0] old_value;
  logic [1:0] resp;
  logic [IND_DATA_W-1:0] unused;
  longint release_cycle;
  longint config_power_up;
  longint decision_power_up;
  longint config_later;
  longint decision_later;
  rst_n = 1'b0;
  repeat (6) @(posedge clk);
  ref_model.reset_state();
  rst_n <= 1'b1;
  @(posedge clk);
  release_cycle = cycle;

  // a response during the sweep is ignored
  u_qm.inject(5, 3);

  // direct registers from the first cycle, indirect ones busy
  u_axi.write(REG_RSP_TIMEOUT, 32'd555, resp);
  if (resp != AXI_RESP_OKAY) tb_fail("write in the first cycle after reset was refused");
  reg_read(REG_RSP_TIMEOUT, value);
  if (value != 32'd555) tb_fail($sformatf("RSP_TIMEOUT reads %0d after writing 555", value));
  reg_read(REG_STATUS, value);
  if (value[STATUS_INIT_DONE]) tb_fail("INIT_DONE high right after the release");
  reg_read(REG_IND_CMD, value);
  if (!value[IND_CMD_BUSY])
    tb_fail($sformatf("IND_CMD reads 0x%08h during the sweep, BUSY expected", value));
  reg_write(REG_IND_ADDR, 32'd0);
  reg_write(REG_IND_CMD, 32'(1) << IND_CMD_WRITE);
  reg_read(REG_IND_CMD, value);
  if (!value[IND_CMD_BUSY])
    tb_fail($sformatf("indirect write during the sweep: IND_CMD 0x%08h, BUSY expected", value));

  // reset values
  reg_read(REG_ID, value);
  if (value != ID_VALUE) tb_fail($sformatf("ID reads 0x%08h", value));
  reg_read(REG_CTRL, value);
  if (value != 0) tb_fail($sformatf("CTRL reads 0x%08h after reset", value));
  reg_read(REG_RECONCILE_LEN, value);
  if (value != 64) tb_fail($sformatf("RECONCILE_LEN reads %0d after reset", value));
  reg_read(REG_ERRLOG_STATUS, value);
  if (value != 0) tb_fail($sformatf("ERRLOG_STATUS reads 0x%08h after reset", value));
  reg_read(REG_ERRLOG_REC, value);
  if (value != 0) tb_fail($sformatf("ERRLOG_REC reads 0x%08h with an empty log", value));

  // field widths, read-only and byte strobes
  reg_write(REG_RECONCILE_LEN, 32'hFFFF_FFFF);
  reg_read(REG_RECONCILE_LEN, value);
  if (value != RECONCILE_LEN_MASK) tb_fail($sformatf("RECONCILE_LEN keeps 0x%08h", value));
  reg_write(REG_ID, 32'h0);
  reg_read(REG_ID, value);
  if (value != ID_VALUE) tb_fail("ID changed by a write");
  reg_write(REG_RECONCILE_LEN, 32'h0000_0123);
  u_axi.write(REG_RECONCILE_LEN, 32'h0000_3E00, resp, 4'b0001);
  reg_read(REG_RECONCILE_LEN, value);
  if (value != 32'h0000_0100)
    tb_fail($sformatf("byte strobe 0001 left RECONCILE_LEN 0x%08h", value));

  // unmapped address
  u_axi.write(REG_UNMAPPED, 32'hDEAD_BEEF, resp);
  if (resp != AXI_RESP_SLVERR) tb_fail($sformatf("unmapped write answered %0d", resp));
  u_axi.read(REG_UNMAPPED, value, resp);
  if (resp != AXI_RESP_SLVERR || value != 0)
    tb_fail($sformatf("unmapped read answered %0d with 0x%08h", resp, value));
  u_axi.read(REG_UNMAPPED_HIGH, value, resp);
  if (resp != AXI_RESP_SLVERR || value != 0)
    tb_fail($sformatf(
            "unmapped read of 0x%04h answered %0d with 0x%08h", REG_UNMAPPED_HIGH, resp, value));

  reset_first_config(release_cycle, config_power_up);
  reset_first_decision(release_cycle, decision_power_up);

  // a response to nothing after the sweep is logged as unmatched
  u_qm.inject(7, 9);
  repeat (10) @(posedge clk);

  // commit-done interrupt, cleared by writing 1
  reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_COMMIT_DONE);
  reg_write(REG_COMMIT, 32'(1) << COMMIT_START);
  begin
    int waited;
    waited = 0;
    while (!irq && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!irq) tb_fail("irq did not rise for COMMIT_DONE");
  end
  reg_read(REG_IRQ_STATUS, value);
  if (!value[IRQ_COMMIT_DONE]) tb_fail($sformatf("IRQ_STATUS 0x%08h with irq high", value));
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_COMMIT_DONE);
  repeat (4) @(posedge clk);
  if (irq) tb_fail("irq stayed high after IRQ_STATUS was cleared");
  reg_write(REG_IRQ_ENABLE, 32'h0);

  // a read and a write of one register in one cycle
  u_axi.skew_max = 0;
  reg_write(REG_RECONCILE_LEN, 32'd100);
  for (int i = 0; i < 8; i++) begin
    logic [31:0] seen;
    logic [ 1:0] read_resp;
    old_value = 32'd100 + 32'(i);
    fork
      u_axi.write(REG_RECONCILE_LEN, old_value + 1, resp);
      u_axi.read(REG_RECONCILE_LEN, seen, read_resp);
    join
    if (u_axi.ar_cycle <= u_axi.aw_cycle && u_axi.ar_cycle <= u_axi.w_cycle && seen != old_value)
      tb_fail($sformatf(
              "read in the cycle of a write returned %0d, expected the old %0d", seen, old_value));
  end
  u_axi.skew_max = 3;

  // the register file under random backpressure
  for (int i = 0; i < 32; i++) begin
    reg_write(REG_RSP_TIMEOUT, 32'(100 + i));
    reg_read(REG_RSP_TIMEOUT, value);
    if (value != 32'(100 + i))
      tb_fail($sformatf("RSP_TIMEOUT reads %0d, wrote %0d", value, 100 + i));
  end
  reg_write(REG_RSP_TIMEOUT, RSP_TIMEOUT_RESET);

  // a later reset, with a write in its first cycle
  apply_reset();
  release_cycle = cycle;
  u_axi.write(REG_RSP_TIMEOUT, 32'd555, resp);
  if (resp != AXI_RESP_OKAY) tb_fail("write in the first cycle after a later reset was refused");
  reg_read(REG_RSP_TIMEOUT, value);
  if (value != 32'd555) tb_fail($sformatf("RSP_TIMEOUT reads %0d after writing 555", value));
  reset_first_config(release_cycle, config_later);
  reset_first_decision(release_cycle, decision_later);
  reg_write(REG_RSP_TIMEOUT, RSP_TIMEOUT_RESET);
  reset_compare(config_power_up, decision_power_up, config_later, decision_later);
endtask

// -----------------------------------------------------------------------------
// Design-review cases
// -----------------------------------------------------------------------------

// A lone group, and a lone class, re-activating with a start above V
task automatic test_dr01_lone_reactivate();
  int recip[FAIR_CLASSES];
  start_block();
  recip = '{256 * 64, 256 * 64, 256 * 64, 256 * 64, 256 * 64, 256 * 64};
  cfg_profile(0, recip);
  cfg_ports('{0}, RATE_25G, 65535);
  cfg_group(0, 256 * 16);
  cfg_sub(0, 0, 10000, 0);
  commit();
  sched_enable(1'b1);
  for (int i = 0; i < 12; i++) begin
    longint old_value;
    int queue;
    queue = 0 * CLASSES + 2 + (i % 3);
    old_value = ref_model.dequeued;
    u_qm.store(queue, 1500);
    wait_decisions(1, 2000);
    if (ref_model.dequeued == old_value)
      tb_fail($sformatf("re-activation %0d of queue %0d never served", i, queue));
    repeat (50) @(posedge clk);
  end
  wait_drain(10000);
  eligibility_args = "--classes";
endtask

// Single frames per queue with back-to-back decisions on one port
task automatic test_dr02_no_double_serve();
  int subs[$];
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_25G, 65535);
  spread_subs('{0}, 16, 1, 2048, subs);
  begin
    int more[$];
    spread_subs('{1}, 1, 1, 2048, more, 16);
    subs.push_back(more[0]);
  end
  commit();
  sched_enable(1'b1);
  for (int wave = 0; wave < plusarg_int("waves", 10); wave++) begin
    load_frames(subs, 8'hFF, 1, 64, 128);
    wait_drain(20000);
  end
endtask

// Quantum above the frame: the head keeps sending while its deficit covers
task automatic test_dr03_quantum_above_frame();
  int subs[$];
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_25G, 65535);
  spread_subs('{0, 1}, 1, 4, 4000, subs);
  commit();
  ref_model.dwrr_check_en = 1'b1;
  ref_model.max_len = 1000;
  fast_responses();
  load_frames(subs, 8'hFC, 8, 200, 1000);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_drain(200000);
  run_fairness = 1'b1;
  fairness_args = "--dwrr --dwrr-rounds --wf2q-classes";
  eligibility_args = "--classes";
endtask

// 8-byte quanta with 9,216-byte frames: no stall from empty rounds
task automatic test_dr05_tiny_quantum();
  int subs[$];
  int ports[$];
  int per_group;
  per_group = plusarg_int("subs", 20);
  for (int p = 0; p < PORTS_MAX; p++) ports.push_back(p);
  start_block();
  cfg_equal_profile(0);
  cfg_ports(ports, RATE_25G, 4000);
  spread_subs(ports, 1, per_group, 8, subs);
  commit();
  keep_decisions = 1'b1;
  load_frames(subs, 8'h04, 1, 9216, 9216);
  while (u_qm.waiting() != 0) @(posedge clk);
  begin
    longint enabled;
    enabled = cycle;
    sched_enable(1'b1);
    wait_drain(longint'(per_group) * 1400 + 20000);
    foreach (ports[i]) begin
      real used;
      longint first;
      first = -1;
      foreach (decisions[k])
      if (decisions[k].port == ports[i]) begin
        first = decisions[k].cycle;
        break;
      end
      if (first < 0 || first - enabled > 1000)
        tb_fail($sformatf(
                "port %0d first decision %0d cycles after enable", ports[i], first - enabled));
      used = port_utilisation(ports[i], 0, decisions.size() - 1, RATE_25G);
      measure($sformatf("port%0d_utilisation", ports[i]), used, "of line rate", ">= 0.95");
      if (used < 0.95) tb_fail($sformatf("port %0d used %0.3f of line rate", ports[i], used));
    end
  end
  run_fairness  = 1'b1;
  fairness_args = "--dwrr";
endtask

// Paced rate of a 25G port with 64-byte frames, whose wire time of 26.88 ns
// is not a whole number of nanoseconds
task automatic test_pace_accuracy();
  int  subs [$];
  int  mark;
  real used;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 200);
  spread_subs('{0}, 8, 1, 2048, subs);
  commit();
  keep_decisions = 1'b1;
  load_frames(subs, 8'h0C, 50, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_decisions(100, 20000);
  mark = decisions.size();
  wait_decisions(600, 100000);
  used = port_utilisation(0, mark, decisions.size() - 1, RATE_25G);
  measure("port0_rate", used, "of line rate", "0.98 to 1.00");
  if (used < 0.98 || used > 1.002)
    tb_fail($sformatf("a 25G port with 64-byte frames ran at %0.4f of line rate", used));
  wait_drain(100000);
endtask

// Port rate changed between decisions
task automatic test_dr07_rate_change();
  int    subs  [$];
  rate_e rates [4];
  int    frames[4];
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_10G, 500);
  spread_subs('{0}, 1, 2, 2048, subs);
  commit();
  keep_decisions = 1'b1;
  // each commit takes over 4,000 cycles, which at 10G is 150 frames
  load_frames(subs, 8'h04, 300, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  rates  = '{RATE_1G, RATE_100M, RATE_10G, RATE_1G};
  frames = '{12, 3, 100, 10};
  wait_decisions(20, 20000);
  foreach (rates[i]) begin
    int  mark;
    real used;
    cfg_port(0, rates[i], 500);
    commit();
    wait_decisions(2, 40000);
    mark = decisions.size();
    wait_decisions(frames[i], 100000);
    used = port_utilisation(0, mark, decisions.size() - 1, rates[i]);
    measure($sformatf("utilisation_step%0d", i), used, "of the new rate", ">= 0.85");
    if (used < 0.85)
      tb_fail($sformatf("after the change to rate %0d the port ran at %0.3f of it", rates[i], used
              ));
  end
  cfg_port(0, RATE_25G, 500);
  commit();
  wait_drain(200000);
endtask

// An idle child whose last finish fell far behind V restarts at V
task automatic test_dr10_idle_restart();
  int subs[$];
  int served_c;
  int mark_c;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 3000);
  cfg_group(0, 512);
  cfg_group(1, 24'hFFFFFF);
  cfg_sub(0, 0, 10000, 0);
  cfg_sub(1, 1, 10000, 0);
  commit();
  sched_enable(1'b1);
  keep_decisions = 1'b1;
  fast_responses();

  // group 0 runs and goes idle
  subs = '{0};
  load_frames(subs, 8'h04, 3, 1500, 1500);
  wait_drain(20000);

  // group 1 alone moves V by about 2^29 a frame
  subs = '{1};
  load_frames(subs, 8'h04, 30, 9216, 9216);
  wait_decisions(14, 100000);

  // group 0 returns: it must start at V and take the port at once
  mark_c = decisions.size();
  subs   = '{0};
  load_frames(subs, 8'h04, 10, 64, 64);
  while ((u_qm.held(
      2
  ) + u_qm.waiting() != 0 || ref_model.frames[2].size() != 0) && decisions.size() - mark_c <= 40)
    @(posedge clk);
  served_c = 0;
  for (int i = mark_c; i < decisions.size(); i++) begin
    if (decisions[i].group == 0) break;
    served_c++;
  end
  measure("group1_decisions_before_group0", real'(served_c), "decisions", "<= 2");
  if (served_c > 2)
    tb_fail($sformatf("group 0 re-activated behind %0d decisions of the far-ahead group 1", served_c
            ));
  wait_drain(400000);
  eligibility_args = "--ports";
endtask

// A blocked group must not stop its port's virtual time (a), and a blocked
// class must not stop its subscriber's (b).
task automatic blocked_case(input bit inside_subscriber);
  int     subs        [$];
  longint paused_at;
  longint bytes;
  longint released_at;
  int     n;
  real    used;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  if (inside_subscriber) begin
    cfg_group(0, 256);
    cfg_sub(0, 0, 16000, 0);
  end else begin
    cfg_group(0, 512);
    cfg_group(1, 512);
    cfg_sub(0, 0, 16000, 0);
    cfg_sub(1, 1, 16000, 0);
  end
  commit();
  keep_decisions = 1'b1;
  for (int i = 0; i < 160; i++) begin
    if (inside_subscriber) begin
      if (i < 60) u_qm.store(0 * CLASSES + 2, 1000);
      u_qm.store(0 * CLASSES + 3, 1000);
    end else begin
      if (i < 60) u_qm.store(0 * CLASSES + 5, 1000);
      u_qm.store(1 * CLASSES + 2, 1000);
    end
  end
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_decisions(20, 40000);

  u_mac.pause_force[0][inside_subscriber?2 : 5] = 1'b1;
  paused_at = cycle;
  repeat (8000) @(posedge clk);
  released_at = cycle;
  u_mac.pause_force = '0;

  // service of the unpaused child while the other was paused
  n = decisions_between(0, paused_at + 200, released_at, bytes);
  used = real'(longint'(bytes + n * WIRE_OVERHEAD_BYTES) * rate_byte_ps(RATE_25G)) /
      real'((released_at - paused_at - 200) * CLOCK_PS);
  measure("unpaused_share_of_line_rate", used, "", ">= 0.90");
  if (used < 0.90)
    tb_fail($sformatf(
            "the unpaused %0s got %0.3f of line rate while the other was paused",
            inside_subscriber ? "class" : "group",
            used
            ));
  wait_drain(200000);
endtask

task automatic test_blocked_group_vt();
  blocked_case(1'b0);
endtask

task automatic test_blocked_class_vt();
  blocked_case(1'b1);
endtask

// -----------------------------------------------------------------------------
// Line rate of one group
// -----------------------------------------------------------------------------

// Decisions of one port from the decision list, index of the first at or after
// `from_index`, and their average spacing over `count` decisions
function automatic real port_spacing(input int port, input int from_index, input int count,
                                     output int taken);
  longint first_cycle;
  longint last_cycle;
  taken = 0;
  first_cycle = -1;
  last_cycle = -1;
  for (int i = from_index; i < decisions.size() && taken < count; i++) begin
    if (decisions[i].port != port) continue;
    if (first_cycle < 0) first_cycle = decisions[i].cycle;
    else taken++;
    last_cycle = decisions[i].cycle;
  end
  if (taken == 0) return 0.0;
  return real'(last_cycle - first_cycle) / real'(taken);
endfunction

// Checks that a port ran at line rate over `count` decisions after `first`
task automatic check_line_rate(input int port, input int first, input int count, input string what);
  int  taken;
  real spacing;
  real limit;
  spacing = port_spacing(port, first, count, taken);
  limit   = line_rate_cycles(64);
  measure($sformatf("%0s_cycles_per_decision", what), spacing, "cycles", $sformatf(
          "<= %0.2f over %0d decisions", limit, count));
  // the pacer rounds the lead window to whole nanoseconds
  if (taken < count || spacing > limit * 1.001)
    tb_fail($sformatf(
            "port %0d: %0d decisions %0.3f cycles apart, line rate is one every %0.3f",
            port,
            taken,
            spacing,
            limit
            ));
endtask

// One DWRR group alone on a 25 Gb/s port with 64-byte frames, every queue
// loaded for the whole count before the scheduler starts
task automatic line_rate_case(input int subs_in_group, input logic [CLASSES-1:0] classes,
                              input int quantum);
  int subs[$];
  int count;
  int warm;
  int first;
  int per_queue;
  count = plusarg_int("decisions", 10000);
  warm  = 200;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  cfg_group(0, 256);
  cfg_sub_range(0, subs_in_group, 0, quantum);
  for (int s = 0; s < subs_in_group; s++) subs.push_back(s);
  commit();
  keep_decisions = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.max_len = 64;
  per_queue = (count + warm + 2 * subs_in_group * $countones(classes)) /
      (subs_in_group * $countones(classes)) + 1;
  load_frames(subs, classes, per_queue, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_decisions(warm, 20000);
  first = decisions.size() - 1;
  wait_decisions(count, longint'(count) * 40);
  check_line_rate(0, first, count, "port0");
  wait_drain(longint'(per_queue) * subs_in_group * $countones(classes) * 40 + 10000);
  run_fairness  = 1'b1;
  fairness_args = (subs_in_group > 1) ? "--dwrr --dwrr-rounds --wf2q-classes" : "--wf2q-classes";
endtask

task automatic test_line_rate_group();
  line_rate_case(8, 8'h0C, 256);
endtask

task automatic test_line_rate_sub();
  line_rate_case(1, 8'hFC, 1024);
endtask

task automatic test_line_rate_300();
  line_rate_case(300, 8'h04, 64);
endtask

// DR-20: a quantum of one frame makes the head give way after every frame,
// so the next head must come from the next round without a wait
task automatic test_dr20_lone_quantum();
  line_rate_case(1, 8'h04, 64);
endtask

task automatic test_dr20_pair_quantum();
  line_rate_case(2, 8'h04, 64);
endtask

// -----------------------------------------------------------------------------
// Rejoining subscribers
// -----------------------------------------------------------------------------

localparam int REJOIN_QUANTUM = 256;
localparam int REJOIN_FRAMES = 2;
localparam int REJOIN_STEADY = 2;

// Longest service of each rejoining subscriber between two visits of the
// backlogged one, as runs and bytes, from the decisions of group 0
task automatic rejoin_check(input int steady, input int joiners[2], input int first_index);
  int     runs          [2];
  longint bytes         [2];
  int     most_runs     [2];
  longint most_bytes    [2];
  int     previous;
  int     steady_visits;
  previous = -1;
  steady_visits = 0;
  foreach (runs[j]) begin
    runs[j] = 0;
    bytes[j] = 0;
    most_runs[j] = 0;
    most_bytes[j] = 0;
  end
  for (int i = first_index; i < decisions.size(); i++) begin
    int sub;
    if (decisions[i].group != 0) continue;
    sub = decisions[i].queue / CLASSES;
    if (sub == steady) begin
      if (previous != steady) begin
        steady_visits++;
        foreach (runs[j]) begin
          runs[j]  = 0;
          bytes[j] = 0;
        end
      end
    end else begin
      foreach (joiners[j]) begin
        if (sub != joiners[j]) continue;
        if (previous != sub) runs[j]++;
        bytes[j] += decisions[i].length;
        if (runs[j] > most_runs[j]) most_runs[j] = runs[j];
        if (bytes[j] > most_bytes[j]) most_bytes[j] = bytes[j];
      end
    end
    previous = sub;
  end
  measure("steady_visits", real'(steady_visits), "visits", "> 0");
  if (steady_visits < 2)
    tb_fail($sformatf("backlogged subscriber %0d visited %0d times", steady, steady_visits));
  foreach (joiners[j]) begin
    measure($sformatf("sub%0d_visits_between_steady_visits", joiners[j]), real'(most_runs[j]),
            "visits", "<= 1");
    measure($sformatf("sub%0d_bytes_between_steady_visits", joiners[j]), real'(most_bytes[j]),
            "bytes", $sformatf("<= %0d", REJOIN_QUANTUM + 64));
    if (most_runs[j] > 1 || most_bytes[j] > REJOIN_QUANTUM + 64)
      tb_fail($sformatf(
              "subscriber %0d had %0d visits (%0d bytes) between two visits of subscriber %0d",
              joiners[j],
              most_runs[j],
              most_bytes[j],
              steady
              ));
  end
endtask

// DR-18: subscribers 0 and 1 go idle and rejoin in turn, each with two
// frames, while subscriber 2 stays backlogged in classes 2 to 5. Each joiner
// is stored once the other has been served its first frame, so it is filed
// while the other is still the head. Every rejoin is filed behind the
// backlogged subscriber's next round, so that subscriber is visited between
// any two visits of either joiner.
task automatic test_dr18_rejoin_turns();
  int     joiners[2];
  int     queues [$];
  int     count;
  int     first;
  int     turn;
  longint waited;
  count   = plusarg_int("rejoins", 200);
  joiners = '{0, 1};
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  cfg_group(0, 256);
  cfg_sub_range(0, 3, 0, REJOIN_QUANTUM);
  commit();
  keep_decisions = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.max_len = 64;
  // A queue with four commands outstanding has no visible head, so the
  // backlogged subscriber spreads its frames over four classes and never
  // goes idle itself.
  queues_of('{REJOIN_STEADY}, 8'h3C, queues);
  load_frames('{REJOIN_STEADY}, 8'h3C, 4, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  first = decisions.size();
  turn  = 0;
  fork
    refill(queues, 4, 64'd1_000_000_000, 64, 64);
    begin
      for (int n = 0; n < count; n++) begin
        int queue;
        queue = joiners[turn] * CLASSES + 2;
        for (int f = 0; f < REJOIN_FRAMES; f++) u_qm.store(queue, 64);
        // the next joiner arrives while this one still has a frame to send
        waited = 0;
        while ((u_qm.waiting() != 0 || ref_model.frames[queue].size() > 1) && waited < 20000) begin
          @(posedge clk);
          waited++;
        end
        if (waited >= 20000) begin
          tb_fail($sformatf(
                  "subscriber %0d not served within 20,000 cycles of rejoining", joiners[turn]));
          break;
        end
        turn = 1 - turn;
      end
    end
  join_any
  disable fork;
  rejoin_check(REJOIN_STEADY, joiners, first);
  wait_drain(100000);

  // subscribers that go idle leave no run of whole rounds
  run_fairness  = 1'b1;
  fairness_args = "--dwrr";
endtask

// -----------------------------------------------------------------------------
// Discarded successors
// -----------------------------------------------------------------------------

// Waits for the next command of a group and gives its index
task automatic wait_group_decision(input int group, input longint limit, output int index);
  int     mark;
  longint waited;
  mark   = decisions.size();
  waited = 0;
  index  = -1;
  forever begin
    for (int i = mark; i < decisions.size(); i++)
    if (decisions[i].group == group) begin
      index = i;
      return;
    end
    mark = decisions.size();
    @(posedge clk);
    waited++;
    if (waited > limit) begin
      tb_fail($sformatf("group %0d made no decision in %0d cycles", group, limit));
      return;
    end
  end
endtask

// Every distance from a placed event to the next command of the group, up
// to the decision latency plus two, must have been hit, so that an event fell
// in the cycle the group was chosen.
task automatic check_placements(input int group, input longint placed[$],
                                input bit required = 1'b1);
  int hits[int];
  foreach (placed[n]) begin
    foreach (decisions[i]) begin
      if (decisions[i].group != group || decisions[i].cycle < placed[n]) continue;
      if (decisions[i].cycle - placed[n] <= 2 * DECIDE_LATENCY) begin
        hits[int'(decisions[i].cycle-placed[n])] = 1;
        ref_model.hit($sformatf("event_%0d_before_command", decisions[i].cycle - placed[n]));
      end
      break;
    end
  end
  for (int d = 0; d <= DECIDE_LATENCY + 2; d++)
    if (required && !hits.exists(d))
      tb_fail($sformatf("no event fell %0d cycles before a command of group %0d", d, group));
endtask

// Group 0 on port 0 with four subscribers kept busy, and a second group so
// that the port has a choice. Subscribers 0 and 1 hold one class each,
// 2 and 3 both, so a pause both re-heads and defers.
task automatic successor_setup(output int queues[$]);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  cfg_group(0, 384);
  cfg_group(1, 768);
  cfg_sub_range(0, 5, 0, 512);
  cfg_sub(5, 1, 512);
  commit();
  keep_decisions = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.max_len = 200;
  u_axi.skew_max = 0;
  queues = '{
      0 * CLASSES + 2,
      1 * CLASSES + 3,
      2 * CLASSES + 2,
      2 * CLASSES + 3,
      3 * CLASSES + 2,
      3 * CLASSES + 3,
      5 * CLASSES + 2
  };
  foreach (queues[i]) for (int n = 0; n < 12; n++) u_qm.store(queues[i], draw_length(64, 200));
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_decisions(40, 20000);
endtask

// Keeps the busy queues loaded between two placements, so that the event
// lane is quiet when the next event is placed
task automatic successor_top_up(input int queues[$]);
  foreach (queues[i])
    while (u_qm.held(
        queues[i]
    ) + count_waiting(
        queues[i]
    ) < 10)
      u_qm.store(queues[i], draw_length(64, 200));
  while (u_qm.waiting() != 0) @(posedge clk);
endtask

// An event at every cycle offset from a command of group 0. The window is
// longer than two decisions of the group, so the event also falls on every
// offset before its next choice, and on the cycle it is chosen.
task automatic test_dr14_activation();
  int     queues [$];
  int     window;
  longint placed [$];
  // 96 placements a pass, so every distance to the next command is hit with
  // the group's loop at 16 cycles as well as at 14
  window = plusarg_int("window", 96);
  successor_setup(queues);
  for (int pass = 0; pass < 2; pass++) begin
    for (int offset = 0; offset < window; offset++) begin
      int queue;
      int index;
      successor_top_up(queues);
      wait_group_decision(0, 5000, index);
      repeat (offset) @(posedge clk);
      // a new subscriber in the busy ring, then a strict class of the
      // subscriber just served
      if (pass == 0 || index < 0) queue = 4 * CLASSES + 2;
      else queue = decisions[index].queue / CLASSES * CLASSES;
      u_qm.store(queue, draw_length(64, 200));
      placed.push_back(cycle + 1);
      while (ref_model.frames[queue].size() != 0 || u_qm.waiting() != 0) @(posedge clk);
    end
  end
  check_placements(0, placed);
  wait_drain(100000);
  run_fairness  = 1'b1;
  fairness_args = "--dwrr";
endtask

task automatic test_dr14_pause();
  int     queues [$];
  int     window;
  longint placed [$];
  window = plusarg_int("window", 64);
  successor_setup(queues);
  for (int pass = 0; pass < 2; pass++) begin
    for (int offset = 0; offset < window; offset++) begin
      int cls;
      int index;
      successor_top_up(queues);
      wait_group_decision(0, 5000, index);
      repeat (offset) @(posedge clk);
      cls = 2 + ((offset + pass) % 2);
      u_mac.pause_force[0][cls] = 1'b1;
      placed.push_back(cycle + 1);
      repeat (4 + $urandom % 40) @(posedge clk);
      u_mac.pause_force[0][cls] = 1'b0;
      repeat (20) @(posedge clk);
    end
  end
  check_placements(0, placed);
  wait_drain(100000);

  // a deferred subscriber is not paid back for the rounds it missed, so the
  // fluid reference is a measure only here
  run_fairness  = 1'b1;
  fairness_args = "--dwrr --report-only";
endtask

// Commits that swap two sets of quanta and group weights. Run in a reduced
// build, so that a commit takes a few hundred cycles.
task automatic test_dr14_commit();
  int     queues  [$];
  int     window;
  longint placed  [$];
  int     quanta_a[5];
  int     quanta_b[5];
  window   = plusarg_int("window", 64);
  quanta_a = '{512, 512, 768, 1024, 512};
  quanta_b = '{1024, 768, 512, 512, 768};
  successor_setup(queues);
  for (int step = 0; step < 2 * window; step++) begin
    logic [31:0] irq_status;
    int          offset;
    int          polls;
    int          index;
    offset = step % window;
    for (int s = 0; s < 5; s++) cfg_sub(s, 0, step % 2 ? quanta_a[s] : quanta_b[s]);
    cfg_group(0, step % 2 ? 384 : 768);
    cfg_group(1, step % 2 ? 768 : 384);
    successor_top_up(queues);
    wait_group_decision(0, 5000, index);
    repeat (offset) @(posedge clk);
    ref_model.commit_begin(cycle);
    placed.push_back(cycle);
    reg_write(REG_COMMIT, 32'(1) << COMMIT_START);
    polls = 0;
    do begin
      reg_read(REG_IRQ_STATUS, irq_status);
      polls++;
    end while (!irq_status[IRQ_COMMIT_DONE] && polls < 4000);
    if (!irq_status[IRQ_COMMIT_DONE]) tb_fail("commit never finished");
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_COMMIT_DONE);
    ref_model.commit_finish(cycle);
    if (step % 4 == 0) u_qm.store(4 * CLASSES + 2, draw_length(64, 200));
  end

  // The bank swap follows the write by the check of every row and cannot be
  // seen at the ports, so the distances from the write are cover points only.
  check_placements(0, placed, 1'b0);
  wait_drain(100000);
endtask

// -----------------------------------------------------------------------------
// PFC on a busy DWRR group
// -----------------------------------------------------------------------------

// Every subscriber holds the same three classes, so a pause blocks all of
// them or none, and the shares among them stay those of the quanta.
task automatic test_pfc_toggle_dwrr();
  int subs[$];
  int queues[$];
  logic [PORTS_MAX-1:0][CLASSES-1:0] paused;
  int quanta[8];
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  cfg_group(0, 256);
  quanta = '{600, 600, 900, 900, 1200, 1200, 1800, 1800};
  for (int s = 0; s < 8; s++) begin
    cfg_sub(s, 0, quanta[s]);
    subs.push_back(s);
  end
  commit();
  ref_model.dwrr_check_en = 1'b1;
  ref_model.max_len = 512;
  queues_of(subs, 8'h1C, queues);
  load_frames(subs, 8'h1C, 6, 64, 512);
  while (u_qm.waiting() != 0) @(posedge clk);
  paused = '0;
  paused[0] = 8'h1C;
  u_mac.configure(16'h0000, paused, 100, 500, 100, 500);
  sched_enable(1'b1);
  fork
    refill(queues, 6, 1000000, 64, 512);
    begin
      repeat (plusarg_int("cycles", 100000)) @(posedge clk);
    end
  join_any
  disable fork;
  u_mac.stop();
  wait_drain(100000);
  run_fairness  = 1'b1;
  fairness_args = "--dwrr --dwrr-rounds";
endtask

// -----------------------------------------------------------------------------
// Quantum raised under traffic
// -----------------------------------------------------------------------------

// Four groups on four ports, each with one subscriber of 9,216-byte frames and
// two of 64-byte frames, all with 64-byte quanta. The large senders start at
// staggered times, so at the commit they stand 20 to 140 rounds from
// sending. The commit raises every quantum to 9,216 bytes. Run in a reduced
// build, so that the commit lands within a few hundred cycles.
task automatic test_dr16_quantum_raise();
  int     subs      [$];
  int     queues    [$];
  int     jumbo     [$];
  int     longest   [4];
  int     ports     [$];
  longint committed;
  ports = '{0, 1, 2, 3};
  start_block();
  cfg_equal_profile(0);
  cfg_ports(ports, RATE_25G, 2000);
  foreach (ports[p]) begin
    cfg_group(p * GROUPS_PER_PORT_MAX, 256);
    for (int k = 0; k < 3; k++) begin
      cfg_sub(p * 3 + k, p * GROUPS_PER_PORT_MAX, 64);
      subs.push_back(p * 3 + k);
      if (k != 0) queues.push_back((p * 3 + k) * CLASSES + 2);
    end
    jumbo.push_back(p * 3 * CLASSES + 2);
  end
  commit();
  keep_decisions   = 1'b1;
  u_qm.latency_min = 1;
  u_qm.latency_max = 8;
  foreach (queues[i]) for (int n = 0; n < 8; n++) u_qm.store(queues[i], 64);
  while (u_qm.waiting() != 0) @(posedge clk);

  // staged before the traffic starts, so the commit lands soon after its write
  foreach (subs[i]) cfg_sub(subs[i], subs[i] / 3 * GROUPS_PER_PORT_MAX, 9216);
  sched_enable(1'b1);

  // a round is two 64-byte frames, about 23 cycles at line rate
  fork
    refill(queues, 8, 1000000, 64, 64);
    begin
      for (int p = 3; p >= 0; p--) begin
        for (int n = 0; n < 6; n++) u_qm.store(jumbo[p], 9216);
        repeat (p == 0 ? 300 : 700) @(posedge clk);
      end
      committed = cycle;
      commit();
      while (ref_model.frames[jumbo[0]].size() + ref_model.frames[jumbo[1]].size() +
             ref_model.frames[jumbo[2]].size() + ref_model.frames[jumbo[3]].size() != 0 &&
             cycle - committed < 40000)
      @(posedge clk);
    end
  join_any
  disable fork;

  // With 9,216-byte quanta a round sends one large frame and 288 small ones,
  // about 3,800 cycles, so six large frames leave well within 40,000 cycles.
  foreach (jumbo[p]) begin
    measure($sformatf("port%0d_jumbo_left_40000_cycles_after_commit", p),
            real'(ref_model.frames[jumbo[p]].size()), "frames", "0");
    if (ref_model.frames[jumbo[p]].size() != 0)
      tb_fail($sformatf(
              "group %0d still held %0d large frames 40,000 cycles after the quantum commit",
              p * GROUPS_PER_PORT_MAX,
              ref_model.frames[jumbo[p]].size()
              ));
  end

  // back-to-back jumbo frames of one group after the commit
  foreach (longest[p]) longest[p] = 0;
  begin
    int run[4];
    foreach (run[p]) run[p] = 0;
    foreach (decisions[i]) begin
      int p;
      p = decisions[i].port;
      if (p > 3 || decisions[i].cycle < committed) continue;
      if (decisions[i].queue / CLASSES == p * 3) run[p]++;
      else run[p] = 0;
      if (run[p] > longest[p]) longest[p] = run[p];
    end
  end
  foreach (longest[p]) begin
    measure($sformatf("port%0d_jumbo_run_after_commit", p), real'(longest[p]), "frames", "<= 2");
    if (longest[p] > 2)
      tb_fail($sformatf(
              "group %0d sent %0d jumbo frames in a row after the quantum commit",
              p * GROUPS_PER_PORT_MAX,
              longest[p]
              ));
  end
  wait_drain(400000);
  run_fairness  = 1'b1;
  fairness_args = "--dwrr";
endtask

// -----------------------------------------------------------------------------
// Small quanta among large frames
// -----------------------------------------------------------------------------

// Subscribers 0 to 2,031 send 9,216-byte frames and subscriber 2,032 64-byte
// frames, all in group 0 with 64-byte quanta. The large senders need 144
// rounds before any can send, so the small sender must have the port at line
// rate for its first 130 frames. Subscribers 2,033 to 2,047 keep ports 1 to 5
// busy meanwhile, three single-subscriber groups each, so their line rate
// does not hang on one group's turnaround. The large frames would take 6
// million cycles to drain, so the run ends in a block reset.
task automatic test_r2_6_small_among_large();
  int others [$];
  int sender;
  int count;
  int first;
  sender = 2032;
  count  = plusarg_int("decisions", 120);
  start_block();
  cfg_equal_profile(0);
  for (int p = 0; p < 6; p++) cfg_port(p, RATE_25G, 2000);
  cfg_group(0, 256);
  cfg_sub_range(0, sender + 1, 0, 64);
  for (int p = 1; p < 6; p++) begin
    for (int g = 0; g < 3; g++) begin
      cfg_group(p * GROUPS_PER_PORT_MAX + g, 768);
      cfg_sub(sender + others.size() + 1, p * GROUPS_PER_PORT_MAX + g, 64);
      others.push_back(sender + others.size() + 1);
    end
  end
  commit();
  keep_decisions = 1'b1;

  // the small sender is the group's first head, so the large ones join
  // the ring behind it
  u_qm.store(sender * CLASSES + 2, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  repeat (20) @(posedge clk);
  for (int s = 0; s < sender; s++) u_qm.store(s * CLASSES + 2, 9216);
  for (int n = 0; n < count + 40; n++) begin
    u_qm.store(sender * CLASSES + 2, 64);
    if (n % 2 == 0) foreach (others[i]) u_qm.store(others[i] * CLASSES + 2, 64);
  end
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);

  // the small sender's n-th frame goes in round n, so 10 + count stays
  // below the 144th round
  begin
    longint waited;
    waited = 0;
    while (ref_model.port_decisions[0] < 10 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    first  = decisions.size();
    waited = 0;
    while (ref_model.port_decisions[0] < count + 11 && waited < longint'(count) * 60) begin
      @(posedge clk);
      waited++;
    end
  end
  check_line_rate(0, first, count, "small_sender");

  // the other ports run while the first walks of port 0 go on
  for (int p = 1; p < 6; p++) check_line_rate(p, 6 * 10, count, $sformatf("port%0d", p));
  begin
    int jumbo_sent;
    jumbo_sent = 0;
    foreach (decisions[i]) if (decisions[i].port == 0 && decisions[i].length > 64) jumbo_sent++;
    measure("large_frames_before_round_144", real'(jumbo_sent), "frames", "0");
    if (jumbo_sent != 0)
      tb_fail($sformatf("%0d jumbo frames sent before their 144th round", jumbo_sent));
  end
  sched_enable(1'b0);
  repeat (200) @(posedge clk);
  apply_reset();
  wait_init_done();
endtask

// R2-6 from idle: the 2,047 large senders are activated first, so the first
// of them becomes the group's head and the others are filed 144 rounds
// further on, and the small sender activates last, one round after the
// head. The head is sent first, and the small sender must follow it and then
// hold the port at line rate. The engine's 12 cycles from a served head to
// the next one cannot be seen at the ports, so the gap between the two first
// commands is taken instead, which adds the class and port stages to it.
// The lead window is the largest, so the jumbo frame's wire time does not
// hold the second decision.
localparam int R2_6_SENDER = 2047;
localparam int R2_6_FIRST_GAP = 12;

task automatic test_r2_6_sender_last();
  int     count;
  int     first;
  int     sender_queue;
  int     jumbo_before;
  int     jumbo_during;
  int     taken;
  longint waited;
  count = plusarg_int("decisions", 120);
  sender_queue = R2_6_SENDER * CLASSES + 2;
  start_block();
  cfg_equal_profile(0);
  cfg_port(0, RATE_25G, 65535);
  cfg_group(0, 256);
  cfg_sub_range(0, R2_6_SENDER + 1, 0, 64);
  commit();
  keep_decisions = 1'b1;

  // every large sender visible before the small one is stored
  for (int s = 0; s < R2_6_SENDER; s++) u_qm.store(s * CLASSES + 2, 9216);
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

  // commands before and among the small sender's first frames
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
  if (first < 0) tb_fail("the small sender was never served");
  else begin
    if (jumbo_before > 1)
      tb_fail($sformatf("%0d large frames went ahead of the small sender", jumbo_before));
    if (jumbo_during != 0)
      tb_fail($sformatf("%0d large frames among the small sender's first %0d", jumbo_during, count
              ));
    if (first > 0) begin
      measure("first_to_sender_cycles", real'(decisions[first].cycle - decisions[0].cycle),
              "cycles", $sformatf("<= %0d", R2_6_FIRST_GAP));
      if (decisions[first].cycle - decisions[0].cycle > R2_6_FIRST_GAP)
        tb_fail($sformatf(
                "the small sender's first command came %0d cycles after the large head's",
                decisions[first].cycle - decisions[0].cycle
                ));
    end
    check_line_rate(0, first, count, "small_sender");
  end

  // the large frames would take 6 million cycles to drain
  sched_enable(1'b0);
  repeat (200) @(posedge clk);
  apply_reset();
  wait_init_done();
endtask

// -----------------------------------------------------------------------------
// WF2Q+ subscriber groups
// -----------------------------------------------------------------------------

// Use case 1 with modes mixed: group 0 of ports 0 to 7 is a WF2Q+ group on
// engines 0 to 7, with subscriber shares of 1/2, 1/4, 1/8 and 1/8, and every
// other group is DWRR.
task automatic test_uc1_mixed();
  int     subs                [$];
  int     queues              [$];
  int     ports               [$];
  int     count;
  int     warm;
  int     recip               [4];
  longint first_cycle;
  longint last_cycle;
  real    cycles_per_decision;
  count = plusarg_int("decisions", 100000);
  warm  = 1000;
  recip = '{512, 1024, 2048, 2048};
  start_block();
  cfg_equal_profile(0);
  for (int p = 0; p < PORTS_MAX; p++) begin
    cfg_port(p, RATE_25G, 65535);
    ports.push_back(p);
  end
  spread_subs(ports, 2, 4, 2048, subs);
  for (int p = 0; p < 8; p++) begin
    cfg_group(p * GROUPS_PER_PORT_MAX, 512, 1'b1, p);
    for (int k = 0; k < 4; k++) cfg_sub(p * 8 + k, p * GROUPS_PER_PORT_MAX, 2048, 0, recip[k]);
  end
  commit();
  u_qm.latency_min = 24;
  u_qm.latency_max = 24;
  ref_model.max_len = 200;
  ref_model.dwrr_check_en = 1'b1;
  queues_of(subs, 8'hFF, queues);
  load_frames(subs, 8'hFF, plusarg_int("preload", 110), 64, 200);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  fork
    refill(queues, 6, longint'(count + warm + 1000), 64, 200);
    begin
      wait_decisions(warm, 100000);
      first_cycle = cycle;
      wait_decisions(count, longint'(count) * 8);
      last_cycle = cycle;
    end
  join
  cycles_per_decision = real'(last_cycle - first_cycle) / real'(count);
  measure("cycles_per_decision", cycles_per_decision, "cycles", $sformatf(
          "<= 2.00 over %0d decisions", count));
  if (cycles_per_decision > 2.0 + 2.0 / real'(count))
    tb_fail($sformatf(
            "%0.3f cycles per decision over %0d decisions, one every 2 required",
            cycles_per_decision,
            count
            ));
  wait_drain(200000);
  run_fairness  = 1'b1;
  fairness_args = "--dwrr --dwrr-rounds --wf2q-subs";
endtask

// Use case 1 with large heaps: group 0 of ports 0 to 7 is a WF2Q+ group on
// engines 0 to 7 with 32 to 300 subscribers, whose weights are 1, 2 and 4 in
// turn. Group 1 of those ports holds four DWRR subscribers, and ports 8 to 15
// hold two DWRR groups of 36. Every subscriber keeps class 2 backlogged.
localparam int UC1_LARGE_DWRR_SUBS = 36;

function automatic void uc1_large_sizes(output int sizes[8]);
  sizes = '{32, 64, 100, 150, 200, 250, 300, 300};
endfunction

// Reciprocal weight of a subscriber of weight 1 << (k % 3) in a group of n
// subscribers whose weights are 1, 2 and 4 in turn, rounded up so the shares
// sum to at most one
function automatic int uc1_large_recip(input int k, input int n);
  int total;
  total = 0;
  for (int i = 0; i < n; i++) total += 1 << (i % 3);
  return (256 * total + (1 << (k % 3)) - 1) / (1 << (k % 3));
endfunction

task automatic uc1_large_setup(input int quantum, output int queues[$]);
  int sizes[8];
  int sub;
  uc1_large_sizes(sizes);
  start_block();
  cfg_equal_profile(0);
  for (int p = 0; p < PORTS_MAX; p++) cfg_port(p, RATE_25G, 65535);
  sub = 0;
  queues.delete();
  for (int p = 0; p < 8; p++) begin
    cfg_group(p * GROUPS_PER_PORT_MAX, 512, 1'b1, p);
    // subscribers of one weight are numbered together, so each weight is
    // one range of rows
    for (int shift = 0; shift < 3; shift++) begin
      int count;
      count = (sizes[p] + 2 - shift) / 3;
      cfg_sub_range(sub, count, p * GROUPS_PER_PORT_MAX, quantum, 0, uc1_large_recip(shift, sizes[p]
                    ));
      for (int k = 0; k < count; k++) queues.push_back((sub + k) * CLASSES + 2);
      sub += count;
    end
    cfg_group(p * GROUPS_PER_PORT_MAX + 1, 512);
    cfg_sub_range(sub, 4, p * GROUPS_PER_PORT_MAX + 1, quantum);
    for (int k = 0; k < 4; k++) queues.push_back((sub + k) * CLASSES + 2);
    sub += 4;
  end
  for (int p = 8; p < PORTS_MAX; p++) begin
    for (int g = 0; g < 2; g++) begin
      cfg_group(p * GROUPS_PER_PORT_MAX + g, 512);
      cfg_sub_range(sub, UC1_LARGE_DWRR_SUBS, p * GROUPS_PER_PORT_MAX + g, quantum);
      for (int k = 0; k < UC1_LARGE_DWRR_SUBS; k++) queues.push_back((sub + k) * CLASSES + 2);
      sub += UC1_LARGE_DWRR_SUBS;
    end
  end
  commit();
  u_qm.latency_min = 24;
  u_qm.latency_max = 24;
  ref_model.dwrr_check_en = 1'b1;
endtask

// The decision rate of use case 1 with the large heaps, 64 to 200 bytes
`ifndef VHQ_NETLIST
task automatic test_uc1_mixed_large();
  int     queues              [$];
  longint loaded;
  int     count;
  int     warm;
  longint first_cycle;
  longint last_cycle;
  real    cycles_per_decision;
  count = plusarg_int("decisions", 100000);
  warm  = 1000;
  uc1_large_setup(2048, queues);
  ref_model.max_len = 200;
  uc1_large_preload(queues, count + warm, loaded);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_decisions(warm, 100000);
  first_cycle = cycle;
  wait_decisions(count, longint'(count) * 8);
  last_cycle = cycle;
  uc1_large_check_backlog(queues);
  cycles_per_decision = real'(last_cycle - first_cycle) / real'(count);
  measure("cycles_per_decision", cycles_per_decision, "cycles", $sformatf(
          "<= 2.00 over %0d decisions", count));
  if (cycles_per_decision > 2.0 + 2.0 / real'(count))
    tb_fail($sformatf(
            "%0.3f cycles per decision over %0d decisions, one every 2 required",
            cycles_per_decision,
            count
            ));
  wait_drain(longint'(loaded) * 4 + 200000);
  run_fairness  = 1'b1;
  fairness_args = "--dwrr --dwrr-rounds --wf2q-subs";
endtask
`endif

// The same mix with frames of 64 to 9,216 bytes, two deep. The wire sets
// the rate here, so only fairness is checked, and the quanta are raised to
// the largest frame for the model's deficit checks.
task automatic test_uc1_mixed_jumbo();
  int queues[$];
  int count;
  count = plusarg_int("decisions", 4000);
  uc1_large_setup(int'(LEN_MAX), queues);
  ref_model.max_len = int'(LEN_MAX);
  for (int n = 0; n < 2; n++)
    foreach (queues[i]) u_qm.store(queues[i], draw_length(64, int'(LEN_MAX)));
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  refill(queues, 2, longint'(count), 64, int'(LEN_MAX));
  wait_drain(longint'(queues.size()) * 2000 + 200000);
  run_fairness  = 1'b1;
  fairness_args = "--dwrr --wf2q-subs";
endtask

// One WF2Q+ group alone on a 25 Gb/s port, every subscriber loaded with
// 64-byte frames before the start, so all of them start at V = 0 together
// and become eligible together after every round
task automatic heap_line_rate_case(input int recips[$], input int frames, input int lead_ns,
                                   input bit rate_rule);
  int subs  [$];
  int first;
  int total;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, lead_ns);
  cfg_group(0, 256, 1'b1, 0);
  foreach (recips[s]) begin
    cfg_sub(s, 0, 64, 0, recips[s]);
    subs.push_back(s);
  end
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = 64;
  fast_responses();
  load_frames(subs, 8'h04, frames, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  total = frames * recips.size();
  wait_decisions(100, 20000);
  first = decisions.size() - 1;
  wait_decisions(total - 200, longint'(total) * 40);
  if (rate_rule) check_line_rate(0, first, total - 200, "port0");
  else begin
    int  taken;
    real spacing;
    spacing = port_spacing(0, first, total - 200, taken);
    measure("port0_cycles_per_decision", spacing, "cycles", $sformatf(
            "%0.2f (line rate, not a pass rule)", line_rate_cycles(64)));
  end
  wait_drain(longint'(total) * 40 + 10000);
  run_fairness     = 1'b1;
  fairness_args    = "--wf2q-subs";
  eligibility_args = "--subs";
endtask

// R2-5: 300 equal shares
task automatic test_r2_5_mass_eligible();
  int recips[$];
  for (int s = 0; s < 300; s++) recips.push_back(256 * 300);
  heap_line_rate_case(recips, plusarg_int("frames", 12), 2000, 1'b1);
endtask

// R2-5 worst case: a heavy child with half the group, not yet eligible,
// holds the waiting heap's bound low while 299 light children become
// eligible at once
task automatic test_r2_5_mixed_weight();
  int recips[$];
  recips.push_back(512);
  for (int s = 1; s < 300; s++) recips.push_back(512 * 299);
  heap_line_rate_case(recips, plusarg_int("frames", 12), 2000, 1'b0);
endtask

// Back-to-back extracts in one engine: sixteen subscribers of mixed weights
// with a lead window long enough that the group is chosen as soon as it can be
task automatic test_heap_back_to_back();
  int recips[$];
  recips = '{
      2048,
      2048,
      4096,
      4096,
      4096,
      4096,
      8192,
      8192,
      8192,
      8192,
      16384,
      16384,
      16384,
      16384,
      16384,
      16384
  };
  heap_line_rate_case(recips, plusarg_int("frames", 60), 65535, 1'b1);
endtask

// Commits that move subscriber 0's weight between 1/2 and 1/4, each placed at
// a cycle offset from one of its commands, so one lands while it is stamped.
// Run in a reduced build, so that a commit takes a few hundred cycles.
task automatic test_heap_weight_change();
  int     subs       [$];
  int     queues     [$];
  int     window;
  int     mark;
  int     index;
  longint bytes_zero;
  longint bytes_all;
  window = plusarg_int("window", 64);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  cfg_group(0, 256, 1'b1, 0);
  cfg_sub(0, 0, 512, 0, 512);
  for (int s = 1; s < 4; s++) cfg_sub(s, 0, 512, 0, 256 * 6);
  subs = '{0, 1, 2, 3};
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = 200;
  u_axi.skew_max = 0;
  fast_responses();
  queues_of(subs, 8'h0C, queues);
  load_frames(subs, 8'h0C, 10, 64, 200);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  for (int offset = 0; offset < window; offset++) begin
    logic [31:0] irq_status;
    int          polls;
    cfg_sub(0, 0, 512, 0, offset % 2 ? 1024 : 512);
    successor_top_up(queues);
    do
    wait_group_decision(0, 5000, index);
    while (index >= 0 && decisions[index].queue / CLASSES != 0);
    repeat (offset) @(posedge clk);
    ref_model.commit_begin(cycle);
    reg_write(REG_COMMIT, 32'(1) << COMMIT_START);
    polls = 0;
    do begin
      reg_read(REG_IRQ_STATUS, irq_status);
      polls++;
    end while (!irq_status[IRQ_COMMIT_DONE] && polls < 4000);
    if (!irq_status[IRQ_COMMIT_DONE]) tb_fail("commit never finished");
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_COMMIT_DONE);
    ref_model.commit_finish(cycle);
  end

  // the last commit left subscriber 0 at 1/4 against 3 x 1/6, a third of the
  // group's bytes
  successor_top_up(queues);
  foreach (queues[i]) for (int n = 0; n < 45; n++) u_qm.store(queues[i], draw_length(64, 200));
  wait_decisions(20, 10000);
  mark = decisions.size();
  wait_decisions(300, 40000);
  bytes_zero = 0;
  bytes_all  = 0;
  for (int i = mark; i < decisions.size() && i < mark + 300; i++) begin
    bytes_all += decisions[i].length;
    if (decisions[i].queue / CLASSES == 0) bytes_zero += decisions[i].length;
  end
  measure("sub0_share_after_change", real'(bytes_zero) / real'(bytes_all), "", "0.333");
  if (bytes_zero - bytes_all / 3 > 600 || bytes_all / 3 - bytes_zero > 600)
    tb_fail($sformatf(
            "subscriber 0 got %0d of %0d bytes after its weight went to 1/4 of 3/4",
            bytes_zero,
            bytes_all
            ));
  wait_drain(100000);
endtask

// Nine WF2Q+ groups for eight engines: the ninth must be refused with a
// status bit and stay DWRR. Its subscribers have unequal quanta and equal
// weights, so the two modes give them different shares.
`ifndef VHQ_NETLIST
task automatic test_heap_ninth_group();
  int          subs   [$];
  logic [31:0] status;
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

  // the model keeps the ninth group in DWRR
  ref_model.set_group(8 * GROUPS_PER_PORT_MAX, 256, 1'b0, 0);
  commit();
  // MODE_STATUS bit 0 reports a group refused for want of an engine
  reg_read(MODE_REG_STATUS, status);
  if (!status[0])
    tb_fail($sformatf("MODE_STATUS 0x%08h does not report the refused group", status));
  errlog_collect();
  if (errlog_count[ERR_NO_ENGINE] != 1)
    tb_fail($sformatf("%0d NO_ENGINE records, not 1", errlog_count[ERR_NO_ENGINE]));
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
`endif

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_test(input string name);
  bit found;
  case (name)
    "smoke":                    test_smoke();
    "uc1_dwrr_rate":            test_uc1_dwrr_rate();
    "vt_wrap":                  test_vt_wrap();
    "small_quantum":            test_small_quantum();
    "back_to_back_port":        test_back_to_back_port();
    "weight_change":            test_weight_change();
    "turnaround_latency":       test_turnaround_latency();
    "pfc_xoff":                 test_pfc_xoff();
    "deq_backpressure":         test_deq_backpressure();
    "pfc_small":                test_pfc_small();
    "xoff_settle":              test_xoff_settle();
    "pfc_restore":              test_pfc_restore();
    "pace_accuracy":            test_pace_accuracy();
    "strict_deep":              test_strict_deep();
    "reset_mid_traffic":        test_reset_mid_traffic();
    "lost_late_dup":            test_lost_late_dup();
    "regs_first_cycle":         test_regs_first_cycle();
    "dr01_lone_reactivate":     test_dr01_lone_reactivate();
    "dr02_no_double_serve":     test_dr02_no_double_serve();
    "dr03_quantum_above_frame": test_dr03_quantum_above_frame();
    "dr05_tiny_quantum":        test_dr05_tiny_quantum();
    "dr07_rate_change":         test_dr07_rate_change();
    "dr10_idle_restart":        test_dr10_idle_restart();
    "blocked_group_vt":         test_blocked_group_vt();
    "blocked_class_vt":         test_blocked_class_vt();
    "line_rate_group":          test_line_rate_group();
    "line_rate_sub":            test_line_rate_sub();
    "line_rate_300":            test_line_rate_300();
    "dr20_lone_quantum":        test_dr20_lone_quantum();
    "dr20_pair_quantum":        test_dr20_pair_quantum();
    "dr18_rejoin_turns":        test_dr18_rejoin_turns();
    "dr14_activation":          test_dr14_activation();
    "dr14_pause":               test_dr14_pause();
    "dr14_commit":              test_dr14_commit();
    "pfc_toggle_dwrr":          test_pfc_toggle_dwrr();
    "dr16_quantum_raise":       test_dr16_quantum_raise();
    "r2_6_small_among_large":   test_r2_6_small_among_large();
    "r2_6_sender_last":         test_r2_6_sender_last();
    "uc1_mixed":                test_uc1_mixed();
`ifndef VHQ_NETLIST
    "uc1_mixed_large":          test_uc1_mixed_large();
`endif
    "uc1_mixed_jumbo":          test_uc1_mixed_jumbo();
    "r2_5_mass_eligible":       test_r2_5_mass_eligible();
    "r2_5_mixed_weight":        test_r2_5_mixed_weight();
    "heap_back_to_back":        test_heap_back_to_back();
    "heap_weight_change":       test_heap_weight_change();
`ifndef VHQ_NETLIST
    "heap_ninth_group":         test_heap_ninth_group();
`endif
    default: begin
      found = 1'b0;
`ifndef VHQ_NETLIST
      if (!found) run_test_reconf(name, found);
      if (!found) run_test_stats(name, found);
      if (!found) run_test_gate(name, found);
      if (!found) run_test_shaper(name, found);
      if (!found) run_test_integ(name, found);
      if (!found) run_test_verify(name, found);
      if (!found) run_test_order(name, found);
      if (!found) run_test_rate(name, found);
      if (!found) run_test_verify_b(name, found);
      if (!found) run_test_loop_wf(name, found);
      if (!found) run_test_heap_mass(name, found);
      if (!found) run_test_lone(name, found);
      if (!found) run_test_vgate(name, found);
      if (!found) run_test_vheap(name, found);
      if (!found) run_test_loop_empty(name, found);
      if (!found) run_test_vport(name, found);
      if (!found) run_test_vclose(name, found);
`endif
      if (!found) tb_fail({"unknown test ", name});
    end
  endcase
endtask
