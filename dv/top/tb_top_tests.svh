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
  errlog_stop = 1'b1;
  repeat (ref_model.rsp_timeout + 64) @(posedge clk);
  ref_model.retire_timeouts(cycle, 0);
  errlog_collect();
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
      "ERRLOG %0s: timeouts %0d/%0d, unmatched %0d/%0d, missing lengths %0d/%0d..%0d, overflows %0d",
      test_name, errlog_count[ERR_RSP_TIMEOUT], expected[ERR_RSP_TIMEOUT],
      errlog_count[ERR_RSP_UNMATCHED], expected[ERR_RSP_UNMATCHED], errlog_count[ERR_RSP_LENGTH],
      expected[ERR_RSP_LENGTH], expected[ERR_RSP_LENGTH] + slack[ERR_RSP_LENGTH], errlog_overflows);
  for (int c = 1; c < 32; c++) begin
    if (errlog_count[c] > expected[c] + slack[c] ||
        errlog_count[c] + errlog_overflows < expected[c])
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
  fairness_args = "--dwrr --wf2q-classes";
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
  fairness_args = "--dwrr";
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

// One group alone on its port: its decisions are spaced by its update pass.
// Then the port is held off by XOFF with backlog and released, and its first
// command must follow within the decision latency.
task automatic test_turnaround_latency();
  int     subs[$];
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
  measure("group_turnaround", spacing, "cycles", "<= 10");
  if (spacing > 10.0) tb_fail($sformatf("group turnaround %0.2f cycles, above 10", spacing));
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
    tb_fail($sformatf("first command %0d cycles after XOFF fell, above 6",
                      decisions[first_index].cycle - released));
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
  load_frames('{0}, 8'hFC, 100, 200, 200);
  load_frames('{0}, 8'h04, 60, 200, 200);
  load_frames('{1}, 8'hFC, 60, 200, 200);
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

task automatic test_reset_mid_traffic();
  int          subs  [$];
  logic [31:0] value;
  logic [ 1:0] resp;
  start_block();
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

  // The first cycle after the release: a register write and an enqueue. The
  // enqueue names a queue outside a reduced build, because a subscriber must
  // have a quantum before its first frame and the tables are still clearing.
  if (NUM_SUBS * CLASSES <= QUEUES_MAX - 1) u_qm.store(QUEUES_MAX - 1, 300);
  else tb_fail("this test needs a reduced build (NUM_SUBS below 2048)");
  u_axi.write(REG_RECONCILE_LEN, 32'd777, resp);
  if (resp != AXI_RESP_OKAY) tb_fail("write in the first cycle after reset was refused");
  reg_read(REG_RECONCILE_LEN, value);
  if (value != 32'd777) tb_fail($sformatf("RECONCILE_LEN reads %0d after writing 777", value));
  ref_model.reconcile_len = 777;
  reg_read(REG_CTRL, value);
  if (value[CTRL_SCHED_ENABLE]) tb_fail("SCHED_ENABLE survived the reset");
  wait_init_done();

  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_25G, 8000);
  spread_subs('{0, 1, 2, 3}, 1, 2, 4000, subs);
  commit();
  sched_enable(1'b1);
  load_frames(subs, 8'hFF, 4, 64, 1518);
  wait_drain(400000);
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
  rst_n = 1'b0;
  repeat (6) @(posedge clk);
  ref_model.reset_state();
  rst_n <= 1'b1;
  @(posedge clk);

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

  wait_init_done();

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
  fairness_args = "--dwrr --wf2q-classes";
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
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_test(input string name);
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
    default:                    tb_fail({"unknown test ", name});
  endcase
endtask
