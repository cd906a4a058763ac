// =============================================================================
// tb_top_tests_loop_wf.svh
// Top-level tests of lone WF2Q+ groups at line rate
// =============================================================================

task automatic run_test_loop_wf(input string name, output bit found);
  found = 1'b1;
  case (name)
    "loop_wf_equal_16":    test_loop_wf_equal(16, plusarg_int("frames", 16));
    "loop_wf_equal_96":    test_loop_wf_equal(96, plusarg_int("frames", 6));
    "loop_wf_equal_341":   test_loop_wf_equal(341, plusarg_int("frames", 6));
    "loop_wf_heavy_holds": test_loop_wf_heavy_holds();
    "loop_wf_staggered":   test_loop_wf_staggered();
    "loop_wf_two_class":   test_loop_wf_two_class();
    default:               found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------

localparam int LOOP_WF_LEAD_NS = 32;
localparam int LOOP_WF_MARGIN = 50;
localparam int LOOP_WF_GROUP = 0;

// Group 0 in WF2Q+ mode on engine 0, alone on port 0 at 25 Gb/s, with
// subscriber s at reciprocal weight recips[s]. Runs of equal weights share
// one row load.
task automatic loop_wf_setup(input int recips[$]);
  int first;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, LOOP_WF_LEAD_NS);
  cfg_group(LOOP_WF_GROUP, 256, 1'b1, 0);
  first = 0;
  for (int s = 1; s <= recips.size(); s++) begin
    if (s < recips.size() && recips[s] == recips[first]) continue;
    cfg_sub_range(first, s - first, LOOP_WF_GROUP, 64, 0, recips[first]);
    first = s;
  end
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = 64;
  fast_responses();
endtask

// Reciprocal weight of a child of `parts` in a group of `total` parts,
// rounded up so the shares sum to at most one
function automatic int loop_wf_recip(input int parts, input int total);
  return (256 * total + parts - 1) / parts;
endfunction

// Line rate of port 0 from the 50th decision to the 50th before the last,
// with the longest gap in that span for the decision log
task automatic loop_wf_measure();
  int     total;
  int     longest_index;
  longint longest;
  total = decisions.size();
  measure("port0_decisions", real'(total), "decisions", $sformatf("> %0d", 2 * LOOP_WF_MARGIN));
  if (total <= 2 * LOOP_WF_MARGIN) begin
    tb_fail($sformatf("%0d decisions leave no span to measure", total));
    return;
  end
  check_line_rate(0, LOOP_WF_MARGIN - 1, total - 2 * LOOP_WF_MARGIN, "port0");

  longest       = 0;
  longest_index = -1;
  for (int i = LOOP_WF_MARGIN; i <= total - 1 - LOOP_WF_MARGIN; i++) begin
    if (decisions[i].cycle - decisions[i-1].cycle > longest) begin
      longest       = decisions[i].cycle - decisions[i-1].cycle;
      longest_index = i + 1;
    end
  end
  measure("port0_longest_gap", real'(longest), "cycles", $sformatf(
          "none, ends at decision %0d", longest_index));
endtask

// Replay of every subscriber choice, and of every class choice if asked
task automatic loop_wf_replay(input bit classes, input bit fair);
  eligibility_args = classes ? "--subs --classes" : "--subs";
  if (fair) begin
    run_fairness  = 1'b1;
    fairness_args = "--wf2q-subs";
  end
endtask

// -----------------------------------------------------------------------------
// Children reaching V together
// -----------------------------------------------------------------------------

// N equal children loaded before the enable, so all of them start at V = 0
// and every one of them reaches V with the same start after each round.
// Sixteen children are given sixteen frames each, because six would leave
// fewer decisions than the two margins of the measured span.
task automatic test_loop_wf_equal(input int children, input int frames);
  int recips[$];
  int subs  [$];
  for (int s = 0; s < children; s++) recips.push_back(256 * children);
  loop_wf_setup(recips);
  for (int s = 0; s < children; s++) subs.push_back(s);
  load_frames(subs, 8'h04, frames, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  wait_drain(longint'(children) * frames * 40 + 20000);
  loop_wf_measure();
  loop_wf_replay(1'b0, 1'b1);
endtask

// Subscriber 0 holds half the group and 150 light subscribers share the
// rest. The lights' reciprocal is 32 above an exact 1/300, so each light
// round ends just after a service of the heavy child, and at every round the
// 150 lights reach V while the heavy child's start lies one 64-byte frame
// above them. The test replays the stamps of its own decisions to show that
// the input held, which it can do exactly because every frame was loaded at
// V = 0.
localparam int LOOP_WF_LIGHTS = 150;
localparam int LOOP_WF_LIGHT_FRAMES = 6;
localparam int LOOP_WF_HEAVY_RECIP = 512;
localparam int LOOP_WF_LIGHT_RECIP = 256 * 300 + 32;
localparam int LOOP_WF_HEAVY_ROUNDS = LOOP_WF_LIGHT_FRAMES - 1;

// Rounds in which at least half the lights cross V at one decision, and
// those of them in which the heavy child waits exactly one frame above V
task automatic loop_wf_heavy_rounds(output int rounds, output int held);
  longint start        [LOOP_WF_LIGHTS+1];
  int     left         [LOOP_WF_LIGHTS+1];
  longint virtual_time;
  longint next_time;
  longint lowest;
  int     sub;
  int     crossing;
  bit     eligible;
  rounds       = 0;
  held         = 0;
  virtual_time = 0;
  foreach (start[s]) begin
    start[s] = 0;
    left[s]  = (s == 0) ? LOOP_WF_LIGHTS * LOOP_WF_LIGHT_FRAMES : LOOP_WF_LIGHT_FRAMES;
  end

  foreach (decisions[d]) begin
    sub = decisions[d].queue / CLASSES;
    if (sub > LOOP_WF_LIGHTS || left[sub] == 0) continue;

    // jump when no child is eligible
    eligible = 1'b0;
    lowest   = -1;
    foreach (start[s]) begin
      if (left[s] == 0) continue;
      if (start[s] <= virtual_time) eligible = 1'b1;
      if (lowest < 0 || start[s] < lowest) lowest = start[s];
    end
    if (!eligible && lowest >= 0) virtual_time = lowest;

    // serve and advance V
    start[sub] += (longint'(decisions[d].length) *
                   longint'(sub == 0 ? LOOP_WF_HEAVY_RECIP : LOOP_WF_LIGHT_RECIP)) >>> 8;
    left[sub]--;
    next_time = virtual_time + decisions[d].length;
    lowest    = -1;
    foreach (start[s]) if (left[s] != 0 && (lowest < 0 || start[s] < lowest)) lowest = start[s];
    if (lowest > next_time) next_time = lowest;

    // lights crossing V at this decision
    crossing = 0;
    for (int s = 1; s <= LOOP_WF_LIGHTS; s++)
    if (left[s] != 0 && start[s] > virtual_time && start[s] <= next_time) crossing++;
    if (crossing >= LOOP_WF_LIGHTS / 2) begin
      rounds++;
      if (left[0] != 0 && start[0] - next_time == 64) held++;
    end
    virtual_time = next_time;
  end
endtask

task automatic test_loop_wf_heavy_holds();
  int recips [$];
  int lights [$];
  int total;
  int rounds;
  int held;
  recips.push_back(LOOP_WF_HEAVY_RECIP);
  for (int s = 1; s <= LOOP_WF_LIGHTS; s++) recips.push_back(LOOP_WF_LIGHT_RECIP);
  loop_wf_setup(recips);
  for (int s = 1; s <= LOOP_WF_LIGHTS; s++) lights.push_back(s);

  load_frames(lights, 8'h04, LOOP_WF_LIGHT_FRAMES, 64, 64);
  repeat (LOOP_WF_LIGHTS * LOOP_WF_LIGHT_FRAMES) u_qm.store(0 * CLASSES + 2, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  total = 2 * LOOP_WF_LIGHTS * LOOP_WF_LIGHT_FRAMES;
  wait_drain(longint'(total) * 40 + 20000);
  loop_wf_measure();
  loop_wf_heavy_rounds(rounds, held);
  measure("light_rounds_crossing_v", real'(rounds), "rounds", $sformatf(
          ">= %0d", LOOP_WF_HEAVY_ROUNDS));
  measure("rounds_heavy_one_frame_above", real'(held), "rounds", "every round");
  if (rounds < LOOP_WF_HEAVY_ROUNDS || held != rounds)
    tb_fail($sformatf(
            "the input did not hold: %0d rounds of lights crossing V, %0d with the heavy start one frame above",
            rounds,
            held
            ));
  loop_wf_replay(1'b0, 1'b1);
endtask

// -----------------------------------------------------------------------------
// Children reaching V in uneven groups
// -----------------------------------------------------------------------------

// 200 subscribers of 1, 2, 4 or 8 parts, drawn by a fixed generator so that
// both seeds share the weights. Two frames each are loaded before the
// enable, and bursts of 1 to 4 frames on runs of 8 to 63 subscribers follow
// whenever the backlog falls below LOOP_WF_BURST_LOW, so the children that
// idled restart at V in groups of every size. Section 4.7 gives no bound
// for children that idle, so only the replay checks the choices.
localparam int LOOP_WF_STAGGER_SUBS = 200;
localparam int LOOP_WF_STAGGER_FRAMES = 2400;
localparam int LOOP_WF_BURST_LOW = 120;
localparam int unsigned LOOP_WF_WEIGHT_SEED = 32'd20241;

task automatic loop_wf_bursts(input int queues[$], input int total, inout int stored);
  while (stored < total) begin
    int first;
    int count;
    int stride;
    @(posedge clk);
    if (u_qm.waiting() != 0) continue;
    if (ref_model.enqueued - ref_model.dequeued >= LOOP_WF_BURST_LOW) continue;

    first  = int'($urandom % queues.size());
    count  = 8 + int'($urandom % 56);
    stride = 1 + int'($urandom % 7);
    for (int k = 0; k < count && stored < total; k++) begin
      int frames;
      frames = 1 + int'($urandom % 4);
      for (int n = 0; n < frames && stored < total; n++) begin
        u_qm.store(queues[(first+k*stride)%queues.size()], 64);
        stored++;
      end
    end
  end
endtask

task automatic test_loop_wf_staggered();
  int          recips      [$];
  int          parts       [$];
  int          subs        [$];
  int          queues      [$];
  int          total_parts;
  int          stored;
  int unsigned state;
  state = LOOP_WF_WEIGHT_SEED;
  total_parts = 0;
  for (int s = 0; s < LOOP_WF_STAGGER_SUBS; s++) begin
    state = state * 32'd1103515245 + 32'd12345;
    parts.push_back(1 << ((state >> 16) % 4));
    total_parts += parts[s];
  end
  foreach (parts[s]) recips.push_back(loop_wf_recip(parts[s], total_parts));
  loop_wf_setup(recips);
  ref_model.head_known_check_en = 1'b1;
  for (int s = 0; s < LOOP_WF_STAGGER_SUBS; s++) subs.push_back(s);
  queues_of(subs, 8'h04, queues);

  load_frames(subs, 8'h04, 2, 64, 64);
  stored = 2 * LOOP_WF_STAGGER_SUBS;
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  loop_wf_bursts(queues, LOOP_WF_STAGGER_FRAMES, stored);
  while (u_qm.waiting() != 0) @(posedge clk);
  wait_drain(longint'(LOOP_WF_STAGGER_FRAMES) * 40 + 20000);
  loop_wf_measure();
  loop_wf_replay(1'b0, 1'b0);
endtask

// -----------------------------------------------------------------------------
// Two WF2Q+ classes and strict frames
// -----------------------------------------------------------------------------

// 96 subscribers of weights 1, 2 and 4 in turn with four 64-byte frames in
// each of classes 2 and 3, loaded before the enable. After every 50th
// decision one 64-byte frame goes to class 0 of the next subscriber in a
// stride of 37, until LOOP_WF_STRICT_STOP decisions.
localparam int LOOP_WF_CLASS_SUBS = 96;
localparam int LOOP_WF_CLASS_FRAMES = 4;
localparam int LOOP_WF_STRICT_EVERY = 50;
localparam int LOOP_WF_STRICT_STOP = 700;

task automatic loop_wf_strict_frames(input int subs[$]);
  longint next;
  int     k;
  next = LOOP_WF_STRICT_EVERY;
  k = 0;
  while (next <= LOOP_WF_STRICT_STOP) begin
    @(posedge clk);
    if (ref_model.dequeued < next) continue;
    u_qm.store(subs[(k*37)%subs.size()] * CLASSES + 0, 64);
    k++;
    next += LOOP_WF_STRICT_EVERY;
  end
  measure("strict_frames", real'(k), "frames", "one every 50 decisions");
endtask

task automatic test_loop_wf_two_class();
  int recips[$];
  int subs  [$];
  int total;
  for (int s = 0; s < LOOP_WF_CLASS_SUBS; s++) begin
    recips.push_back(uc1_large_recip(s, LOOP_WF_CLASS_SUBS));
    subs.push_back(s);
  end
  loop_wf_setup(recips);
  load_frames(subs, 8'h0C, LOOP_WF_CLASS_FRAMES, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  total = 2 * LOOP_WF_CLASS_SUBS * LOOP_WF_CLASS_FRAMES;
  loop_wf_strict_frames(subs);
  while (u_qm.waiting() != 0) @(posedge clk);
  wait_drain(longint'(total) * 40 + 20000);
  loop_wf_measure();
  loop_wf_replay(1'b1, 1'b1);
endtask
