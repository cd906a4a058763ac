// =============================================================================
// tb_top_tests_vheap.svh
// Top-level tests of WF2Q+ children returning from idle
// =============================================================================

task automatic run_test_vheap(input string name, output bit found);
  found = 1'b1;
  case (name)
    "vheap_one_returns": test_vheap_one_returns();
    "vheap_all_return":  test_vheap_all_return();
    "vheap_heavy_light": test_vheap_heavy_light();
    "vheap_vt_wrap":     test_vheap_vt_wrap();
    "vheap_lone_pair":   test_vheap_lone_pair();
    default:             found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------

localparam int VHEAP_CLASS = 2;
localparam int VHEAP_LENGTH = 64;
localparam int unsigned VHEAP_WEIGHT_SEED = 32'd7919;

typedef struct packed {
  longint due;
  int     queue;
} vheap_return_t;

function automatic int vheap_queue(input int sub);
  return sub * CLASSES + VHEAP_CLASS;
endfunction

// Children of 1, 2 or 4 parts from a fixed generator, so that both seeds
// share the weights
task automatic vheap_parts(input int children, output int parts[$], output int total);
  int unsigned state;
  state = VHEAP_WEIGHT_SEED;
  total = 0;
  parts.delete();
  for (int s = 0; s < children; s++) begin
    state = state * 32'd1103515245 + 32'd12345;
    parts.push_back(1 << ((state >> 16) % 3));
    total += parts[s];
  end
endtask

// Store every return that is due, up to `limit` frames in all
task automatic vheap_store_due(ref vheap_return_t returns[$], inout int stored, input int limit);
  for (int i = returns.size() - 1; i >= 0; i--) begin
    if (returns[i].due > cycle) continue;
    if (stored < limit) begin
      u_qm.store(returns[i].queue, VHEAP_LENGTH);
      stored++;
    end
    returns.delete(i);
  end
endtask

// A run of `count` children from `first` in steps of `stride`, each given
// 1 to 4 frames
task automatic vheap_burst(input int children[$], input int count, inout int stored,
                           input int limit);
  int first;
  int stride;
  first  = int'($urandom % children.size());
  stride = 1 + int'($urandom % 7);
  for (int k = 0; k < count && stored < limit; k++) begin
    int frames;
    frames = 1 + int'($urandom % 4);
    for (int n = 0; n < frames && stored < limit; n++) begin
      u_qm.store(vheap_queue(children[(first+k*stride)%children.size()]), VHEAP_LENGTH);
      stored++;
    end
  end
endtask

// -----------------------------------------------------------------------------
// One child at a time
// -----------------------------------------------------------------------------

// 48 children of 1, 2 or 4 parts hold one frame each. Every command empties
// its child, and the child gets its next frame 0 to 16 cycles after the
// command, so children return one at a time just after they go idle.
localparam int VHEAP_ONE_CHILDREN = 48;
localparam int VHEAP_ONE_FRAMES = 2400;
localparam int VHEAP_ONE_DELAY_MAX = 16;

task automatic test_vheap_one_returns();
  int            parts  [$];
  int            recips [$];
  int            subs   [$];
  int            total;
  int            stored;
  int            seen;
  vheap_return_t returns[$];
  vheap_parts(VHEAP_ONE_CHILDREN, parts, total);
  foreach (parts[s]) recips.push_back(loop_wf_recip(parts[s], total));
  loop_wf_setup(recips);
  for (int s = 0; s < VHEAP_ONE_CHILDREN; s++) subs.push_back(s);
  load_frames(subs, 8'(1 << VHEAP_CLASS), 1, VHEAP_LENGTH, VHEAP_LENGTH);
  stored = VHEAP_ONE_CHILDREN;
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);

  // returns after each command
  seen = 0;
  while (stored < VHEAP_ONE_FRAMES) begin
    @(posedge clk);
    for (; seen < decisions.size(); seen++) begin
      vheap_return_t r;
      r.due   = decisions[seen].cycle + longint'($urandom_range(VHEAP_ONE_DELAY_MAX, 0));
      r.queue = decisions[seen].queue;
      returns.push_back(r);
    end
    vheap_store_due(returns, stored, VHEAP_ONE_FRAMES);
  end

  while (u_qm.waiting() != 0) @(posedge clk);
  wait_drain(longint'(VHEAP_ONE_FRAMES) * 40 + 20000);
  loop_wf_measure();
  loop_wf_replay(1'b0, 1'b0);
endtask

// -----------------------------------------------------------------------------
// Every child at once
// -----------------------------------------------------------------------------

// 64 children of 1, 2 or 4 parts get two frames per part, so that they all
// empty near the same V. The next round is stored in the cycle after the
// round's last command, while its last frame is still at the queue table,
// so every child returns from idle together. The line rate is measured
// inside each round, past its first and before its last 20 decisions,
// because a round that starts from an idle port has no lead to spend.
localparam int VHEAP_ALL_CHILDREN = 64;
localparam int VHEAP_ALL_ROUNDS = 6;
localparam int VHEAP_ALL_FRAMES_PER_PART = 2;
localparam int VHEAP_ALL_MARGIN = 20;

task automatic test_vheap_all_return();
  int     parts   [$];
  int     recips  [$];
  int     firsts  [$];
  int     total;
  int     taken;
  longint spent;
  longint longest;
  real    spacing;
  vheap_parts(VHEAP_ALL_CHILDREN, parts, total);
  foreach (parts[s]) recips.push_back(loop_wf_recip(parts[s], total));
  loop_wf_setup(recips);

  for (int round = 0; round < VHEAP_ALL_ROUNDS; round++) begin
    firsts.push_back(decisions.size());
    for (int n = 0; n < 4 * VHEAP_ALL_FRAMES_PER_PART; n++)
    foreach (parts[s])
    if (n < parts[s] * VHEAP_ALL_FRAMES_PER_PART) u_qm.store(vheap_queue(s), VHEAP_LENGTH);
    if (round == 0) begin
      while (u_qm.waiting() != 0) @(posedge clk);
      sched_enable(1'b1);
    end
    do @(posedge clk); while (u_qm.waiting() != 0 || ref_model.dequeued < ref_model.enqueued);
  end
  firsts.push_back(decisions.size());
  wait_drain(longint'(total) * VHEAP_ALL_FRAMES_PER_PART * 40 + 20000);

  // line rate inside the rounds
  taken   = 0;
  spent   = 0;
  longest = 0;
  for (int round = 0; round < VHEAP_ALL_ROUNDS; round++) begin
    int from;
    int to;
    from = firsts[round] + VHEAP_ALL_MARGIN;
    to   = firsts[round+1] - 1 - VHEAP_ALL_MARGIN;
    if (to <= from) begin
      tb_fail($sformatf("round %0d has %0d decisions", round, firsts[round+1] - firsts[round]));
      continue;
    end
    taken += to - from;
    spent += decisions[to].cycle - decisions[from].cycle;
    if (round > 0 && decisions[firsts[round]].cycle - decisions[firsts[round]-1].cycle > longest)
      longest = decisions[firsts[round]].cycle - decisions[firsts[round]-1].cycle;
  end
  spacing = (taken > 0) ? real'(spent) / real'(taken) : 0.0;
  measure("port0_decisions", real'(decisions.size()), "decisions", $sformatf(
          "%0d", VHEAP_ALL_ROUNDS * total * VHEAP_ALL_FRAMES_PER_PART));
  measure("port0_cycles_per_decision", spacing, "cycles", $sformatf(
          "<= %0.2f over %0d decisions inside rounds", line_rate_cycles(VHEAP_LENGTH), taken));
  measure("longest_return_gap", real'(longest), "cycles", "none, last command to next round");
  if (decisions.size() != VHEAP_ALL_ROUNDS * total * VHEAP_ALL_FRAMES_PER_PART)
    tb_fail($sformatf("%0d decisions", decisions.size()));
  // the pacer rounds the lead window to whole nanoseconds
  if (spacing > line_rate_cycles(VHEAP_LENGTH) * 1.001)
    tb_fail($sformatf(
            "%0d decisions inside rounds %0.3f cycles apart, line rate is one every %0.3f",
            taken,
            spacing,
            line_rate_cycles(
                VHEAP_LENGTH
            )
            ));
  loop_wf_replay(1'b0, 1'b0);
endtask

// -----------------------------------------------------------------------------
// Heavy children and bursts of light ones
// -----------------------------------------------------------------------------

// Four heavy children of an eighth each stay backlogged. 160 light children
// share the other half exactly and return in bursts of 1 to 4 frames on
// runs of 8 to 63 of them whenever fewer than 40 light frames wait.
localparam int VHEAP_HEAVY = 4;
localparam int VHEAP_LIGHTS = 160;
localparam int VHEAP_HEAVY_RECIP = 256 * 8;
localparam int VHEAP_LIGHT_RECIP = 256 * 2 * VHEAP_LIGHTS;
localparam int VHEAP_HEAVY_DEPTH = 8;
localparam int VHEAP_LIGHT_LOW = 40;
localparam int VHEAP_LIGHT_FRAMES = 2400;

task automatic test_vheap_heavy_light();
  int recips     [$];
  int lights     [$];
  int stored;
  int light_done;
  int seen;
  for (int s = 0; s < VHEAP_HEAVY; s++) recips.push_back(VHEAP_HEAVY_RECIP);
  for (int s = VHEAP_HEAVY; s < VHEAP_HEAVY + VHEAP_LIGHTS; s++) begin
    recips.push_back(VHEAP_LIGHT_RECIP);
    lights.push_back(s);
  end
  loop_wf_setup(recips);
  for (int h = 0; h < VHEAP_HEAVY; h++)
    repeat (VHEAP_HEAVY_DEPTH) u_qm.store(vheap_queue(h), VHEAP_LENGTH);
  load_frames(lights, 8'(1 << VHEAP_CLASS), 2, VHEAP_LENGTH, VHEAP_LENGTH);
  stored = 2 * VHEAP_LIGHTS;
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);

  // a heavy frame for each heavy command, and light bursts
  seen       = 0;
  light_done = 0;
  while (stored < VHEAP_LIGHT_FRAMES) begin
    @(posedge clk);
    for (; seen < decisions.size(); seen++) begin
      int sub;
      sub = decisions[seen].queue / CLASSES;
      if (sub < VHEAP_HEAVY) u_qm.store(vheap_queue(sub), VHEAP_LENGTH);
      else light_done++;
    end
    if (u_qm.waiting() != 0 || stored - light_done >= VHEAP_LIGHT_LOW) continue;
    vheap_burst(lights, 8 + int'($urandom % 56), stored, VHEAP_LIGHT_FRAMES);
  end

  while (u_qm.waiting() != 0) @(posedge clk);
  wait_drain(longint'(VHEAP_LIGHT_FRAMES) * 2 * 40 + 20000);
  loop_wf_measure();
  loop_wf_replay(1'b0, 1'b0);
endtask

// -----------------------------------------------------------------------------
// Returns while V wraps
// -----------------------------------------------------------------------------

// Child 0, the pacer, holds VHEAP_WRAP_PACER_FRAMES frames at the largest
// reciprocal, so each of its services moves V by about 2^22 and V passes
// 2^32 near its 1,025th service and 2^33 near its 2,049th. Eight sleepers
// get one frame at a time after gaps of 400 to 800 pacer services, and a
// gap of 520 or more leaves a sleeper's last finish over 2^31 behind V
// (Section 4.2). 32 returners of the same weight as the sleepers get
// bursts after every 25th pacer service and after each pacer service
// within 8 of a wrap.
localparam int VHEAP_WRAP_PACER_RECIP = 24'hFFFFFF;
localparam int VHEAP_WRAP_CHILD_RECIP = 1 << 16;
localparam int VHEAP_WRAP_PACER_FRAMES = 2200;
localparam int VHEAP_WRAP_SLEEPERS = 8;
localparam int VHEAP_WRAP_RETURNERS = 32;
localparam int VHEAP_WRAP_GAP_MIN = 400;
localparam int VHEAP_WRAP_GAP_MAX = 800;
localparam int VHEAP_WRAP_GAP_EPOCH = 520;
localparam int VHEAP_WRAP_BURST_EVERY = 25;
localparam int VHEAP_WRAP_NEAR = 8;
localparam int VHEAP_WRAP_FRAMES_MAX = 8000;

// Pacer services after which V has passed `wraps` times 2^32
function automatic int vheap_wrap_service(input int wraps);
  longint step;
  step = (longint'(VHEAP_LENGTH) * VHEAP_WRAP_PACER_RECIP) >> 8;
  return int'((longint'(wraps) << 32) / step) + 1;
endfunction

task automatic test_vheap_vt_wrap();
  int recips   [$];
  int returners[$];
  int next_due [VHEAP_WRAP_SLEEPERS];
  int last_at  [VHEAP_WRAP_SLEEPERS];
  int paced;
  int seen;
  int stored;
  int sleeper_returns;
  int epoch_returns;
  int near_bursts;
  int wrap_at  [2];
  recips.push_back(VHEAP_WRAP_PACER_RECIP);
  for (int s = 1; s <= VHEAP_WRAP_SLEEPERS + VHEAP_WRAP_RETURNERS; s++)
    recips.push_back(VHEAP_WRAP_CHILD_RECIP);
  for (int s = 0; s < VHEAP_WRAP_RETURNERS; s++) returners.push_back(1 + VHEAP_WRAP_SLEEPERS + s);
  loop_wf_setup(recips);
  wrap_at[0] = vheap_wrap_service(1);
  wrap_at[1] = vheap_wrap_service(2);
  if (wrap_at[1] + VHEAP_WRAP_NEAR >= VHEAP_WRAP_PACER_FRAMES)
    tb_fail($sformatf("the pacer ends before the second wrap at service %0d", wrap_at[1]));
  repeat (VHEAP_WRAP_PACER_FRAMES) u_qm.store(vheap_queue(0), VHEAP_LENGTH);
  stored = VHEAP_WRAP_PACER_FRAMES;
  foreach (next_due[i]) begin
    next_due[i] = 16 + 64 * i;
    last_at[i]  = -1;
  end
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);

  // stimulus keyed to the pacer's services
  paced           = 0;
  seen            = 0;
  sleeper_returns = 0;
  epoch_returns   = 0;
  near_bursts     = 0;
  while (paced < VHEAP_WRAP_PACER_FRAMES) begin
    @(posedge clk);
    for (; seen < decisions.size(); seen++) begin
      bit near;
      if (decisions[seen].queue != vheap_queue(0)) continue;
      paced++;
      foreach (next_due[i]) begin
        if (paced != next_due[i]) continue;
        u_qm.store(vheap_queue(1 + i), VHEAP_LENGTH);
        stored++;
        if (last_at[i] >= 0) sleeper_returns++;
        if (last_at[i] >= 0 && paced - last_at[i] >= VHEAP_WRAP_GAP_EPOCH) epoch_returns++;
        last_at[i] = paced;
        next_due[i] = paced + VHEAP_WRAP_GAP_MIN +
            int'($urandom % (VHEAP_WRAP_GAP_MAX - VHEAP_WRAP_GAP_MIN + 1));
      end
      near = 1'b0;
      foreach (wrap_at[w])
      if (paced >= wrap_at[w] - VHEAP_WRAP_NEAR && paced <= wrap_at[w] + VHEAP_WRAP_NEAR)
        near = 1'b1;
      if (near) near_bursts++;
      if (near || paced % VHEAP_WRAP_BURST_EVERY == 0)
        vheap_burst(returners, 4 + int'($urandom % 13), stored, VHEAP_WRAP_FRAMES_MAX);
    end
  end

  while (u_qm.waiting() != 0) @(posedge clk);
  wait_drain(longint'(stored) * 40 + 20000);
  measure("sleeper_returns", real'(sleeper_returns), "returns", "> 0");
  measure("sleeper_returns_over_2e31_behind", real'(epoch_returns), "returns", "> 0");
  measure(
      "bursts_near_wrap", real'(near_bursts), "bursts", $sformatf(
      "%0d, at pacer services %0d and %0d", 2 * (2 * VHEAP_WRAP_NEAR + 1), wrap_at[0], wrap_at[1]));
  if (sleeper_returns == 0 || epoch_returns == 0)
    tb_fail($sformatf(
            "%0d sleeper returns, %0d of them over 2^31 behind V", sleeper_returns, epoch_returns));
  loop_wf_measure();
  loop_wf_replay(1'b0, 1'b0);
endtask

// -----------------------------------------------------------------------------
// A lone child and one that keeps returning
// -----------------------------------------------------------------------------

// Child 0 holds three quarters of the group and VHEAP_PAIR_FRAMES frames.
// Child 1 holds a quarter and gets one frame 0 to 20 cycles after every
// second to sixth command, so it goes idle and returns every few frames,
// at times also while its last frame is being decided.
localparam int VHEAP_PAIR_FRAMES = 2400;
localparam int VHEAP_PAIR_LONE_RECIP = 342;
localparam int VHEAP_PAIR_RETURN_RECIP = 1024;
localparam int VHEAP_PAIR_EVERY_MIN = 2;
localparam int VHEAP_PAIR_EVERY_MAX = 6;
localparam int VHEAP_PAIR_DELAY_MAX = 20;

task automatic test_vheap_lone_pair();
  int            recips    [$];
  int            seen;
  int            next;
  int            stored;
  int            lone_done;
  vheap_return_t returns   [$];
  recips = '{VHEAP_PAIR_LONE_RECIP, VHEAP_PAIR_RETURN_RECIP};
  loop_wf_setup(recips);
  repeat (VHEAP_PAIR_FRAMES) u_qm.store(vheap_queue(0), VHEAP_LENGTH);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);

  // returns of child 1
  seen      = 0;
  stored    = 0;
  lone_done = 0;
  next      = VHEAP_PAIR_EVERY_MIN;
  while (lone_done < VHEAP_PAIR_FRAMES - LOOP_WF_MARGIN) begin
    @(posedge clk);
    for (; seen < decisions.size(); seen++) begin
      if (decisions[seen].queue == vheap_queue(0)) lone_done++;
      if (seen + 1 < next) continue;
      returns.push_back(
          '{due: decisions[seen].cycle + longint'($urandom_range(VHEAP_PAIR_DELAY_MAX, 0)),
          queue: vheap_queue(1)});
      next = seen + 1 + VHEAP_PAIR_EVERY_MIN +
          int'($urandom % (VHEAP_PAIR_EVERY_MAX - VHEAP_PAIR_EVERY_MIN + 1));
    end
    vheap_store_due(returns, stored, VHEAP_PAIR_FRAMES);
  end
  measure("returning_frames", real'(stored), "frames", "one every 2 to 6 commands");

  while (u_qm.waiting() != 0) @(posedge clk);
  wait_drain(longint'(VHEAP_PAIR_FRAMES + stored) * 40 + 20000);
  loop_wf_measure();
  loop_wf_replay(1'b0, 1'b0);
endtask
