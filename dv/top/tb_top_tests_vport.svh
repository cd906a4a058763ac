// =============================================================================
// tb_top_tests_vport.svh
// Top-level tests of port decision rate beside the port GPS bound
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------

typedef enum int {
  PRATE_REPORTED,
  PRATE_HEAVY15_ONE,
  PRATE_HEAVY15_MANY,
  PRATE_HALF_ONE,
  PRATE_HALF_MANY,
  PRATE_ALL_WF2Q,
  PRATE_ALL_DWRR
} prate_plan_e;

typedef struct {
  int port;
  int group;
  int recip;
  bit wf2q;
} prate_group_t;

localparam int PRATE_CLASS = 2;
localparam int PRATE_LENGTH = 64;
localparam int PRATE_JUMBO = 1518;
localparam int PRATE_JUMBO_PERCENT = 12;
localparam int PRATE_QUANTUM = 1500;
localparam int PRATE_PRELOAD = 8;
localparam int PRATE_DEPTH = 10;
localparam int PRATE_WARM = 100;
localparam int PRATE_COUNT = 600;
localparam int PRATE_LIGHT_MANY = 15;

// Shares by reciprocal weight. A heavy share of 15/16 has no integer
// reciprocal, so 273 stands for it and the lighter groups are rounded up so
// that the shares sum to at most one.
localparam int PRATE_RECIP_HEAVY = 320;
localparam int PRATE_RECIP_LIGHT = 2560;
localparam int PRATE_RECIP_FIFTH = 1280;
localparam int PRATE_RECIP_15_16 = 273;
localparam int PRATE_RECIP_HALF = 512;

// Group modes of the reported input, bit g for group g of the port (1 is
// WF2Q+): port 0 DWRR only, port 1 WF2Q+ only, port 2 DWRR then two WF2Q+,
// port 3 WF2Q+ then two DWRR
localparam logic [2:0] PRATE_MIXED_MODES[4] = '{3'b000, 3'b111, 3'b110, 3'b001};

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------

task automatic run_test_vport(input string name, output bit found);
  found = 1'b1;
  case (name)
    "port_rate_lead32":       prate_run(PRATE_REPORTED, 32, 4, 0);
    "port_rate_lead2000":     prate_run(PRATE_REPORTED, 2000, 4, 0);
    "port_rate_alone":        prate_run(PRATE_REPORTED, 32, 1, 0);
    "port_rate_lead0":        prate_run(PRATE_REPORTED, 0, 4, 0);
    "port_rate_lead65535":    prate_run(PRATE_REPORTED, 65535, 4, 0);
    "port_rate_heavy15_one":  prate_run(PRATE_HEAVY15_ONE, 32, 4, 0);
    "port_rate_heavy15_many": prate_run(PRATE_HEAVY15_MANY, 32, 4, 0);
    "port_rate_half_one":     prate_run(PRATE_HALF_ONE, 32, 4, 0);
    "port_rate_half_many":    prate_run(PRATE_HALF_MANY, 32, 4, 0);
    "port_rate_all_wf2q":     prate_run(PRATE_ALL_WF2Q, 32, 4, 0);
    "port_rate_all_dwrr":     prate_run(PRATE_ALL_DWRR, 32, 4, 0);
    "port_rate_jumbo":        prate_run(PRATE_REPORTED, 32, 4, PRATE_JUMBO_PERCENT);
    default:                  found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Plans
// -----------------------------------------------------------------------------

// Reciprocal of one of `lights` equal groups that share what a group of
// reciprocal `heavy` leaves, rounded up
function automatic int prate_light_recip(input int heavy, input int lights);
  longint numerator;
  longint denominator;
  numerator   = 256 * longint'(heavy) * longint'(lights);
  denominator = longint'(heavy - 256);
  return int'((numerator + denominator - 1) / denominator);
endfunction

// Mode of group g of a port in the two-group and sixteen-group plans. The
// two-group ports follow the reported input (DWRR, WF2Q+, mixed both ways).
// The sixteen-group ports hold at most eight WF2Q+ groups in all, one per
// heap engine: port 0 DWRR only, port 1 heavy and two lighter WF2Q+, port
// 2 heavy DWRR and three lighter WF2Q+, port 3 heavy and one lighter WF2Q+.
function automatic bit prate_mode(input prate_plan_e plan, input int port, input int g);
  case (plan)
    PRATE_REPORTED: return PRATE_MIXED_MODES[port][g];
    PRATE_ALL_WF2Q: return 1'b1;
    PRATE_ALL_DWRR: return 1'b0;
    PRATE_HEAVY15_ONE, PRATE_HALF_ONE: return PRATE_MIXED_MODES[port][g];
    default:
    case (port)
      1:       return g <= 2;
      2:       return g >= 1 && g <= 3;
      3:       return g <= 1;
      default: return 1'b0;
    endcase
  endcase
endfunction

function automatic void prate_groups(input prate_plan_e plan, input int ports,
                                     output prate_group_t groups[$]);
  int recips[$];
  int light;
  groups.delete();
  case (plan)
    PRATE_REPORTED, PRATE_ALL_DWRR:
    recips = {PRATE_RECIP_HEAVY, PRATE_RECIP_LIGHT, PRATE_RECIP_LIGHT};
    PRATE_ALL_WF2Q: recips = {PRATE_RECIP_HEAVY, PRATE_RECIP_FIFTH};
    PRATE_HEAVY15_ONE: recips = {PRATE_RECIP_15_16, prate_light_recip(PRATE_RECIP_15_16, 1)};
    PRATE_HALF_ONE: recips = {PRATE_RECIP_HALF, PRATE_RECIP_HALF};
    default: begin
      recips.push_back(plan == PRATE_HALF_MANY ? PRATE_RECIP_HALF : PRATE_RECIP_15_16);
      light = prate_light_recip(recips[0], PRATE_LIGHT_MANY);
      repeat (PRATE_LIGHT_MANY) recips.push_back(light);
    end
  endcase
  for (int p = 0; p < ports; p++)
  foreach (recips[g])
  groups.push_back('{port: p, group: p * GROUPS_PER_PORT_MAX + g, recip: recips[g],
                   wf2q: prate_mode(plan, p, g)});
endfunction

// -----------------------------------------------------------------------------
// Traffic
// -----------------------------------------------------------------------------

function automatic int prate_length(input int jumbo_percent);
  if (jumbo_percent > 0 && int'($urandom % 100) < jumbo_percent) return PRATE_JUMBO;
  return PRATE_LENGTH;
endfunction

// Tops every queue up to PRATE_DEPTH frames while `running` is set. The
// emptiest queue is topped up first, because the heavy group of a port can
// be served a dozen times in a row and must not wait behind the refill of
// lighter groups.
task automatic prate_keep(input int queues[$], input int jumbo_percent, ref bit running);
  int level;
  int lowest;
  int lowest_level;
  while (running) begin
    @(posedge clk);
    for (int n = 0; n < 2 && u_qm.waiting() <= 8; n++) begin
      lowest = -1;
      lowest_level = PRATE_DEPTH;
      foreach (queues[i]) begin
        level = u_qm.held(queues[i]) + count_waiting(queues[i]);
        if (level < lowest_level) begin
          lowest = i;
          lowest_level = level;
        end
      end
      if (lowest < 0) break;
      u_qm.store(queues[lowest], prate_length(jumbo_percent));
    end
  end
endtask

// Decisions before the window: PRATE_WARM and as many 64-byte frames as the
// lead window spans, so that a port able to run ahead has filled its lead
function automatic int prate_warm(input int lead_ns);
  return PRATE_WARM + int'((longint'(lead_ns) * 1000 + wire_ps(PRATE_LENGTH, RATE_25G) - 1) /
                           wire_ps(PRATE_LENGTH, RATE_25G));
endfunction

// -----------------------------------------------------------------------------
// Checks
// -----------------------------------------------------------------------------

// Spacing of a port's decisions over PRATE_COUNT decisions from its warm-th,
// against the wire time of the frames decided in that span
task automatic prate_check_rate(input int port, input int warm, input bit rate_held);
  int     indices     [$];
  longint wire_total;
  longint first_cycle;
  longint last_cycle;
  longint longest;
  int     needed;
  real    spacing;
  real    limit;
  string  target;
  needed = warm + PRATE_COUNT + 1;
  foreach (decisions[i]) if (decisions[i].port == port) indices.push_back(i);
  if (indices.size() < needed) begin
    tb_fail($sformatf("port %0d made %0d decisions, %0d needed", port, indices.size(), needed));
    return;
  end

  wire_total = 0;
  longest    = 0;
  for (int k = warm; k < warm + PRATE_COUNT; k++) begin
    wire_total += wire_ps(decisions[indices[k]].length, RATE_25G);
    if (decisions[indices[k+1]].cycle - decisions[indices[k]].cycle > longest)
      longest = decisions[indices[k+1]].cycle - decisions[indices[k]].cycle;
  end
  first_cycle = decisions[indices[warm]].cycle;
  last_cycle  = decisions[indices[warm+PRATE_COUNT]].cycle;
  spacing     = real'(last_cycle - first_cycle) / real'(PRATE_COUNT);
  limit       = real'(wire_total) / real'(PRATE_COUNT) / real'(CLOCK_PS);

  if (rate_held) target = $sformatf("<= %0.3f over %0d decisions", limit, PRATE_COUNT);
  else target = $sformatf("reported only, wire time %0.3f", limit);
  measure($sformatf("port%0d_cycles_per_decision", port), spacing, "cycles", target);
  measure($sformatf("port%0d_longest_gap", port), real'(longest), "cycles", "reported only");
  // the pacer rounds the lead window to whole nanoseconds
  if (rate_held && spacing > limit * 1.001)
    tb_fail($sformatf(
            "port %0d: %0d decisions %0.3f cycles apart, its wire time is %0.3f",
            port,
            PRATE_COUNT,
            spacing,
            limit
            ));
endtask

// Worst GPS deviation among a port's groups, and the decisions held to it
task automatic prate_check_gps(input int port, input prate_group_t groups[$], input int needed);
  real worst;
  int  worst_group;
  worst       = 0.0;
  worst_group = -1;
  foreach (groups[i]) begin
    if (groups[i].port != port) continue;
    if (worst_group < 0 || ref_model.gps_worst[groups[i].group] > worst) begin
      worst       = ref_model.gps_worst[groups[i].group];
      worst_group = groups[i].group;
    end
  end
  measure($sformatf("port%0d_gps_worst", port), worst, "of bound", $sformatf(
          "<= 1, group %0d", worst_group));
  measure($sformatf("port%0d_gps_worst_bytes", port), ref_model.gps_worst_bytes[worst_group],
          "bytes from GPS", "reported only");
  measure($sformatf("port%0d_gps_decisions", port), real'(ref_model.gps_port_checked[port]),
          "decisions", $sformatf(">= %0d", needed));
  if (ref_model.gps_port_checked[port] < needed)
    tb_fail($sformatf(
            "port %0d: %0d decisions held to the GPS bound, %0d needed (a group ran dry)",
            port,
            ref_model.gps_port_checked[port],
            needed
            ));
endtask

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------

// `ports` 25 Gb/s ports from port 0, each with the groups of the plan and
// one subscriber of quantum 1,500 per group, class 2 of every subscriber
// preloaded with eight frames before SCHED_ENABLE and kept at up to ten.
// Every port's decisions are spaced at its wire time over PRATE_COUNT
// decisions after its warm-up (interface Sections 4.2 and 4.3, use case 1),
// every group stays within the GPS bound of Section 4.7 at its port, and the
// port-level replay holds every choice to Section 4.2. With a lead window
// of 0 ns the port is ready only once its wire is free, so the wire time
// restarts from tod_ns at every decision and idles for the decision's own
// latency. Section 4.2 gives no rate for that case, and the spacing is then
// reported only.
task automatic prate_run(input prate_plan_e plan, input int lead_ns, input int ports,
                         input int jumbo_percent);
  prate_group_t groups     [$];
  int           queues     [$];
  int           port_groups[$];
  int           heap;
  int           warm;
  int           needed;
  bit           running;
  longint       waited;
  bit           done;

  prate_groups(plan, ports, groups);
  warm   = prate_warm(lead_ns);
  needed = warm + PRATE_COUNT + 1;

  start_block();
  cfg_equal_profile(0);
  for (int p = 0; p < ports; p++) cfg_port(p, RATE_25G, lead_ns);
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
  measure("warm_decisions", real'(warm), "per port", "reported only");

  keep_decisions = 1'b1;
  ref_model.max_len = jumbo_percent > 0 ? PRATE_JUMBO : PRATE_LENGTH;
  for (int p = 0; p < ports; p++) begin
    port_groups.delete();
    foreach (groups[i]) if (groups[i].port == p) port_groups.push_back(groups[i].group);
    ref_model.gps_add(p, port_groups);
  end
  foreach (groups[i]) ref_model.replay_add(groups[i].group, queues[i]);

  for (int n = 0; n < PRATE_PRELOAD; n++)
    foreach (queues[i]) u_qm.store(queues[i], prate_length(jumbo_percent));
  order_wait_stored();
  if (ref_model.dequeued != 0) tb_fail("a command came before SCHED_ENABLE");
  sched_enable(1'b1);

  running = 1'b1;
  fork
    prate_keep(queues, jumbo_percent, running);
    begin
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        done = 1'b1;
        for (int p = 0; p < ports; p++)
        if (ref_model.port_decisions[p] < longint'(needed)) done = 1'b0;
      end while (!done && waited < longint'(needed) * 80 + 20000);
      if (!done) tb_fail($sformatf("the ports did not reach %0d decisions each", needed));
      running = 1'b0;
    end
  join
  wait_drain(400000);

  for (int p = 0; p < ports; p++) begin
    prate_check_rate(p, warm, lead_ns > 0);
    prate_check_gps(p, groups, needed);
  end
  measure("replay_errors", real'(ref_model.replay_errors), "", "0");
endtask
