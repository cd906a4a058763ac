// =============================================================================
// tb_top_tests_vgate.svh
// Top-level tests of gate starts after time steps
// =============================================================================

task automatic run_test_vgate(input string name, output bit found);
  found = 1'b1;
  case (name)
    "step_gate_long_cycle":    test_step_gate_long_cycle();
    "step_gate_other_class":   test_step_gate_other_class();
    "step_gate_near_open":     test_step_gate_near_open();
    "step_gate_far":           test_step_gate_far();
    "step_gate_eight_classes": test_step_gate_eight_classes();
    default:                   found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Planned steps
// -----------------------------------------------------------------------------

// Wire time ahead of the landing at which the watch starts to look for it
localparam longint VGATE_AHEAD_NS = 10;

typedef struct {
  longint step_ns;
  longint before_offset;
  longint land_offset;
} vgate_plan_t;

function automatic longint vgate_mod(input longint value, input longint modulus);
  longint r;
  r = value % modulus;
  return (r < 0) ? r + modulus : r;
endfunction

// Turns each plan into a step of the watch that lands exactly on its offset
// of the list of land_port. A plan with a before offset of 0 or more also
// steps from that offset, which moves the step up by less than one list
// cycle. The watch starts within 3 ns of the base time, and a step leaves the
// wire time within 3 ns of its landing, so each wait is counted from there.
function automatic void vgate_plan(input tstart_port_t ports[$], input int land_port,
                                   input vgate_plan_t plans[$], input longint min_wait_ns,
                                   output tstart_step_t steps[$]);
  longint cycle_ns;
  longint at;
  cycle_ns = ports[land_port].list.cycle_time;
  at       = 1;
  steps.delete();
  foreach (plans[k]) begin
    tstart_step_t step;
    longint       step_ns;
    longint       moment;
    step_ns = plans[k].step_ns;
    if (plans[k].before_offset >= 0)
      step_ns += vgate_mod(plans[k].land_offset - plans[k].before_offset - step_ns, cycle_ns);
    moment       = vgate_mod(plans[k].land_offset - step_ns - VGATE_AHEAD_NS, cycle_ns);
    step.step_ns = step_ns;
    step.wait_ns = vgate_mod(moment - at, cycle_ns);
    while (step.wait_ns < min_wait_ns) step.wait_ns += cycle_ns;
    step.land        = TSTART_LAND_EXACT;
    step.land_port   = land_port;
    step.land_offset = plans[k].land_offset;
    steps.push_back(step);
    at = plans[k].land_offset + 1;
  end
endfunction

function automatic tstart_port_t vgate_port(input int port, input rate_e rate, input bit wf2q,
                                            input gate_list_t list);
  tstart_port_t result;
  result.port = port;
  result.rate = rate;
  result.wf2q = wf2q;
  result.list = list;
  return result;
endfunction

// -----------------------------------------------------------------------------
// Steps shorter than the cycle of the list
// -----------------------------------------------------------------------------

// A list of 150,000 ns (18 bits) on ports at 1, 25 and 10 Gb/s, and steps of
// 65,636 to 131,000 ns (17 bits), so N is 8 on every port. The steps land
// inside windows, a few cycles before an opening and in gaps.
task automatic test_step_gate_long_cycle();
  tstart_port_t ports[$];
  tstart_step_t steps[$];
  vgate_plan_t  plans[$];
  gate_list_t   list;
  list.gates      = '{8'h08, 8'h00, 8'h24, 8'h00, 8'h41, 8'h00};
  list.interval   = '{40_000, 5_000, 40_000, 5_000, 40_000, 20_000};
  list.cycle_time = 150_000;
  ports.push_back(vgate_port(0, RATE_1G, 1'b0, list));
  ports.push_back(vgate_port(1, RATE_25G, 1'b1, list));
  ports.push_back(vgate_port(2, RATE_10G, 1'b0, list));
  plans.push_back('{step_ns: 64'd65_636, before_offset: -1, land_offset: 60_000});
  plans.push_back('{step_ns: 64'd100_000 + longint'($urandom % 30_000), before_offset: -1,
                  land_offset: 45_000 - 12});
  plans.push_back('{step_ns: 64'd131_000, before_offset: -1, land_offset: 87_000});
  plans.push_back('{step_ns: 64'd70_000 + longint'($urandom % 50_000), before_offset: -1,
                  land_offset: 10_000 + longint'($urandom % 25_000)});
  vgate_plan(ports, 0, plans, 20_000, steps);
  tstart_run(ports, 2, steps, 60_000);
endtask

// -----------------------------------------------------------------------------
// Steps into the window of another class
// -----------------------------------------------------------------------------

// Four ports at 1, 10 and 25 Gb/s, in DWRR and WF2Q+ groups, share one cycle
// of 12,000 ns. Each port opens its class A from 0 to 4,000 ns and its class
// B from 6,000 to 10,000 ns, so every head committed before a step is of
// class A, and every step is taken inside the A windows and lands inside the
// B windows. The gaps of 2,000 ns cover the longest frame at 1 Gb/s.
task automatic test_step_gate_other_class();
  tstart_port_t ports [$];
  tstart_step_t steps [$];
  vgate_plan_t  plans [$];
  rate_e        rates [4] = '{RATE_1G, RATE_10G, RATE_25G, RATE_25G};
  byte          first [4] = '{8'h08, 8'h01, 8'h80, 8'h04};
  byte          second[4] = '{8'h20, 8'h40, 8'h02, 8'h10};
  for (int i = 0; i < 4; i++) begin
    gate_list_t list;
    list.gates      = '{first[i], 8'h00, second[i], 8'h00};
    list.interval   = '{4_000, 2_000, 4_000, 2_000};
    list.cycle_time = 12_000;
    ports.push_back(vgate_port(i, rates[i], i % 2 == 1 || i == 2, list));
  end
  plans.push_back('{step_ns: 64'd1 << 16, before_offset: 2_000, land_offset: 6_500});
  plans.push_back('{step_ns: (64'd1 << 22) + longint'($urandom % 1_000_000), before_offset: 3_000,
                  land_offset: 8_000});
  plans.push_back('{step_ns: (64'd1 << 33) + longint'($urandom % 1_000_000), before_offset: 1_000,
                  land_offset: 7_200 + longint'($urandom % 1_500)});
  plans.push_back('{step_ns: (64'd1 << 45) + longint'($urandom % 1_000_000), before_offset: 500,
                  land_offset: 6_100});
  vgate_plan(ports, 0, plans, 40_000, steps);
  tstart_run(ports, 2, steps, 40_000);
endtask

// -----------------------------------------------------------------------------
// Steps just before an opening
// -----------------------------------------------------------------------------

// Ports at 1, 10 and 25 Gb/s share one cycle of 10,000 ns with two windows
// after gaps of 2,000 ns. The steps land 2, N / 2 and N - 2 cycles before an
// opening, which must start within N + 8 cycles of the step, and N + 4
// cycles before one, which must start within 8 cycles of its opening.
task automatic test_step_gate_near_open();
  tstart_port_t ports[$];
  tstart_step_t steps[$];
  vgate_plan_t  plans[$];
  gate_list_t   list;
  longint       sizes[4];
  int           ahead[4];
  list.gates      = '{8'h09, 8'h00, 8'h22, 8'h00};
  list.interval   = '{3_000, 2_000, 3_000, 2_000};
  list.cycle_time = 10_000;
  ports.push_back(vgate_port(0, RATE_1G, 1'b1, list));
  ports.push_back(vgate_port(1, RATE_10G, 1'b0, list));
  ports.push_back(vgate_port(2, RATE_25G, 1'b1, list));
  sizes[0] = (64'd1 << 17) + longint'($urandom % 1000);
  sizes[1] = (64'd1 << 26) + longint'($urandom % 1000);
  sizes[2] = (64'd1 << 36) + longint'($urandom % 1000);
  sizes[3] = (64'd1 << 30) + longint'($urandom % 1000);
  foreach (sizes[s]) begin
    int closed;
    closed   = tstart_closed_cycles(sizes[s], list.cycle_time);
    ahead[s] = (s == 0) ? 2 : (s == 1) ? closed / 2 : (s == 2) ? closed - 2 : closed + 4;
    plans.push_back(
        '{step_ns: sizes[s], before_offset: -1,
        land_offset: ((s % 2 == 0) ? 5_000 : 10_000) - (longint'(ahead[s]) * CLOCK_PS + 999) / 1000
        });
  end
  vgate_plan(ports, 0, plans, 30_000, steps);
  tstart_run(ports, 2, steps, 30_000);
endtask

// -----------------------------------------------------------------------------
// Steps of 2^40 ns and near 2^63 ns
// -----------------------------------------------------------------------------

// Short cycles give the largest N: 1,000 ns on ports at 25 and 10 Gb/s and
// 8,000 ns at 1 Gb/s. A step of exactly 2^40 ns lands inside a window, and
// then one of 63 bits, which takes the time to within 2^42 ns of 2^63, lands
// a few cycles before an opening.
task automatic test_step_gate_far();
  tstart_port_t ports[$];
  tstart_step_t steps[$];
  vgate_plan_t  plans[$];
  gate_list_t   fast;
  gate_list_t   slow;
  fast.gates      = '{8'h04, 8'h00, 8'h09, 8'h00};
  fast.interval   = '{350, 150, 350, 150};
  fast.cycle_time = 1_000;
  slow.gates      = '{8'h04, 8'h00, 8'h09, 8'h00};
  slow.interval   = '{2_000, 2_000, 2_000, 2_000};
  slow.cycle_time = 8_000;
  ports.push_back(vgate_port(0, RATE_25G, 1'b1, fast));
  ports.push_back(vgate_port(1, RATE_10G, 1'b0, fast));
  ports.push_back(vgate_port(2, RATE_1G, 1'b0, slow));
  plans.push_back('{step_ns: 64'd1 << 40, before_offset: -1, land_offset: 100});
  plans.push_back('{step_ns: (64'd1 << 63) - (64'd1 << 42) - longint'($urandom % 1_000_000),
                  before_offset: -1, land_offset: 490});
  vgate_plan(ports, 0, plans, 30_000, steps);
  tstart_run(ports, 2, steps, 30_000);
endtask

// -----------------------------------------------------------------------------
// Eight classes of short windows
// -----------------------------------------------------------------------------

// Every class has a window of 350 ns of its own, one after another, forward
// on two ports and backward on the third, at 10 and 25 Gb/s, and steps of 17
// to 41 bits land inside windows and just before openings.
task automatic test_step_gate_eight_classes();
  tstart_port_t ports[$];
  tstart_step_t steps[$];
  vgate_plan_t plans[$];
  gate_list_t forward;
  gate_list_t backward;
  for (int c = 0; c < CLASSES; c++) begin
    forward.gates.push_back(8'(1 << c));
    forward.interval.push_back(350);
    backward.gates.push_back(8'(1 << (CLASSES - 1 - c)));
    backward.interval.push_back(350);
  end
  forward.cycle_time  = 2_800;
  backward.cycle_time = 2_800;
  ports.push_back(vgate_port(0, RATE_10G, 1'b0, forward));
  ports.push_back(vgate_port(1, RATE_25G, 1'b1, forward));
  ports.push_back(vgate_port(2, RATE_25G, 1'b0, backward));
  plans.push_back('{step_ns: (64'd1 << 16) + longint'($urandom % 30_000), before_offset: -1,
                  land_offset: 1_050 + 40});
  plans.push_back('{step_ns: (64'd1 << 22) + longint'($urandom % 1_000_000), before_offset: -1,
                  land_offset: 2_450 - 9});
  plans.push_back('{step_ns: (64'd1 << 29) + longint'($urandom % 1_000_000), before_offset: -1,
                  land_offset: 350 * longint'($urandom % 8) + 60});
  plans.push_back('{step_ns: (64'd1 << 40) + longint'($urandom % 1_000_000), before_offset: -1,
                  land_offset: 1_400 - 20});
  vgate_plan(ports, 0, plans, 20_000, steps);
  tstart_run(ports, 2, steps, 20_000);
endtask
