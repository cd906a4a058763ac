// =============================================================================
// tb_top_tests_lone.svh
// Top-level tests of emptied classes, races and backpressure
// =============================================================================

task automatic run_test_lone(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lone_enqueue_sweep": test_lone_enqueue_sweep();
    "lone_backpressure":  test_lone_backpressure();
    "lone_pause_mid":     test_lone_pause_mid();
    "lone_reset":         test_lone_reset();
    default:              found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Set-up and event capture
// -----------------------------------------------------------------------------

// Subscriber 0 holds the lone class, subscribers 1 to 3 keep group 0 busy.
localparam int LONE_PORT = 0;
localparam int LONE_GROUP = 0;
localparam int LONE_CHILDREN = 4;
localparam int LONE_BUSY = 3;
localparam int LONE_CLASS = 2;
localparam int LONE_BUSY_CLASS_SWEEP = 2;
localparam int LONE_BUSY_CLASS_PAUSE = 3;
localparam int LONE_LENGTH = 64;
localparam int LONE_QUANTUM = 128;
localparam int LONE_BUSY_QUANTUM = 64;
localparam int LONE_RECIP = 128;
localparam int LONE_BUSY_DEPTH = 8;
localparam int LONE_OFFSET_MIN = -12;
localparam int LONE_OFFSET_MAX = 12;
localparam int LONE_HITS = 2;
localparam int LONE_TRIALS_MAX = 1200;
localparam int LONE_HYPOTHESES = 64;

// A frame whose enqueue is transferred in or after the second cycle before
// the command of the frame ahead first shows starts a new backlog, and one
// transferred eight or more cycles before it continues the class's backlog
// while deq_ready is high and no indirect access runs (interface Section
// 4.5). Frames in between may join either way, because the cycle in which
// the queue table reads the enqueue is not seen at the ports.
localparam int LONE_CONTINUE_LAST = -8;
localparam int LONE_ACTIVATE_FIRST = -2;

// A frame enqueued into a class whose last frame was commanded this shortly
// before may come in only after that decision's update pass.
localparam int LONE_PASS_CYCLES = 10;
localparam int LONE_JOIN_ALLOWANCE = 16;

// A pause that rises five or more cycles before a command has been high for
// two cycles at the decision, 3 or 4 cycles before the command, so the
// frame waits for the fall. Later rises may be served through.
localparam int LONE_PAUSE_FIRST = -4;

// A decision this shortly before an activation may not yet have advanced the
// virtual time the activation is stamped from.
localparam int LONE_JOIN_CYCLES = 12;
localparam int LONE_VTIME_CYCLES = 16;

typedef struct {
  longint cycle;
  bit     command;
  int     child;
} lone_event_t;

int          lone_busy_recip[LONE_BUSY] = '{1280, 1536, 1792};
int          lone_busy_class;
bit          lone_capture;
bit          lone_shown;
longint      lone_cycle;
lone_event_t lone_events   [$];
longint      lone_enqueues [$];
longint      lone_commands [$];
longint      lone_release_cycle;
longint      lone_enq_ready_cycle;

initial begin
  lone_capture         = 1'b0;
  lone_shown           = 1'b0;
  lone_cycle           = 0;
  lone_busy_class      = LONE_BUSY_CLASS_SWEEP;
  lone_release_cycle   = -1;
  lone_enq_ready_cycle = -1;
end

// Enqueues and first showings of commands of group 0, on one cycle count
always @(posedge clk) begin
  lone_cycle++;
  if (rst_n && lone_capture) begin
    if (deq_valid && !lone_shown && int'(deq_queue) / CLASSES < LONE_CHILDREN) begin
      lone_events.push_back('{cycle: lone_cycle, command: 1'b1, child: int'(deq_queue) / CLASSES});
      if (int'(deq_queue) / CLASSES == 0) lone_commands.push_back(lone_cycle);
    end
    if (enq_valid && enq_ready && int'(enq_queue) / CLASSES < LONE_CHILDREN) begin
      lone_events.push_back('{cycle: lone_cycle, command: 1'b0, child: int'(enq_queue) / CLASSES});
      if (int'(enq_queue) / CLASSES == 0) lone_enqueues.push_back(lone_cycle);
    end
  end
  lone_shown = rst_n && deq_valid && !deq_ready;
  if (rst_n && lone_release_cycle >= 0 && lone_enq_ready_cycle < 0 && enq_ready)
    lone_enq_ready_cycle = lone_cycle;
end

function automatic void lone_clear();
  lone_events.delete();
  lone_enqueues.delete();
  lone_commands.delete();
endfunction

task automatic lone_setup(input bit wf2q, input int busy_class);
  start_block();
  decisions.delete();
  cfg_equal_profile(0);
  cfg_ports('{LONE_PORT}, RATE_25G, 2000);
  cfg_group(LONE_GROUP, 256, wf2q, 0);
  cfg_sub(0, LONE_GROUP, LONE_QUANTUM, 0, LONE_RECIP);
  for (int s = 1; s <= LONE_BUSY; s++)
    cfg_sub(s, LONE_GROUP, LONE_BUSY_QUANTUM, 0, lone_busy_recip[s-1]);
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = LONE_LENGTH;
  ref_model.dwrr_check_en = !wf2q;
  lone_busy_class = busy_class;
  fast_responses();
  lone_clear();
  lone_capture = 1'b1;
  lone_top_up();
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
endtask

task automatic lone_top_up();
  for (int s = 1; s <= LONE_BUSY; s++) begin
    int queue;
    queue = s * CLASSES + lone_busy_class;
    while (u_qm.held(queue) + count_waiting(queue) < LONE_BUSY_DEPTH)
      u_qm.store(queue, LONE_LENGTH);
  end
endtask

// The busy subscribers never run empty, so that only subscriber 0 activates
task automatic lone_keep_busy(ref bit stop);
  while (!stop) begin
    @(posedge clk);
    for (int s = 1; s <= LONE_BUSY; s++) begin
      int queue;
      queue = s * CLASSES + lone_busy_class;
      if (u_qm.held(queue) + count_waiting(queue) < LONE_BUSY_DEPTH) u_qm.store(queue, LONE_LENGTH);
    end
  end
endtask

// Waits until subscriber 0 has had every frame it was given commanded
task automatic lone_wait_served(input longint limit);
  longint waited;
  waited = 0;
  while ((lone_commands.size() != lone_enqueues.size() || count_waiting(LONE_CLASS) != 0 ||
          (enq_valid && int'(enq_queue) == LONE_CLASS)) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit)
    tb_fail($sformatf(
            "subscriber 0 had %0d of %0d frames commanded after %0d cycles",
            lone_commands.size(),
            lone_enqueues.size(),
            limit
            ));
endtask

task automatic lone_wait_enqueued(input int count, input longint limit);
  longint waited;
  waited = 0;
  while (lone_enqueues.size() < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit) tb_fail("a frame of subscriber 0 was never taken");
endtask

function automatic bit lone_bins_full(input int hits[int], input int first, input int last,
                                      input int needed);
  for (int o = first; o <= last; o++) if (!hits.exists(o) || hits[o] < needed) return 1'b0;
  return 1'b1;
endfunction

task automatic lone_report_bins(input string what, input int hits[int], input int first,
                                input int last, input int needed);
  string line;
  int    missing;
  line    = "";
  missing = 0;
  for (int o = first; o <= last; o++) begin
    int n;
    n = hits.exists(o) ? hits[o] : 0;
    line = {line, $sformatf(" %0d:%0d", o, n)};
    if (n < needed) missing++;
  end
  $display("LONE %0s %0s hits by offset%0s", test_name, what, line);
  measure({what, "_offsets_short"}, real'(missing), "offsets", $sformatf(
          "0 (each of %0d to %0d hit %0d times)", first, last, needed));
  if (missing != 0)
    tb_fail($sformatf("%0s: %0d offsets from %0d to %0d hit fewer than %0d times", what, missing,
                      first, last, needed));
endtask

// Group decisions commanded strictly between two cycles, with or without
// those of subscriber 0
function automatic int lone_commands_between(input longint from_cycle, input longint to_cycle,
                                             input bit others_only = 1'b0);
  int n;
  n = 0;
  foreach (lone_events[i])
    if (lone_events[i].command && lone_events[i].cycle > from_cycle &&
        lone_events[i].cycle < to_cycle && !(others_only && lone_events[i].child == 0))
      n++;
  return n;
endfunction

// The least hit offset, and the delay after a frame is taken that should
// place an event there, from the last time a frame took to be commanded
function automatic int lone_aim(input int hits[int], input int first, input int last,
                                input longint latency);
  int target;
  int fewest;
  fewest = -1;
  target = first;
  for (int o = first; o <= last; o++) begin
    int n;
    n = hits.exists(o) ? hits[o] : 0;
    if (fewest < 0 || n < fewest || (n == fewest && $urandom % 2 == 0)) begin
      fewest = n;
      target = o;
    end
  end
  return int'(latency) + target < 0 ? 0 : int'(latency) + target;
endfunction

// -----------------------------------------------------------------------------
// Exact replay of group 0
// -----------------------------------------------------------------------------

// Every child has one class and 64-byte frames, so each stamp is exact. A
// choice that the captured timing leaves open forks the replay, and a fork
// dies at the first decision it cannot explain. Forks of a sweep frame are
// labelled: continuation from the last finish (0), activation from V after
// the decision ahead (1) and activation from V before it (2).
longint lone_h_start [LONE_HYPOTHESES] [LONE_CHILDREN];
longint lone_h_finish[LONE_HYPOTHESES] [LONE_CHILDREN];
int     lone_h_count [LONE_HYPOTHESES] [LONE_CHILDREN];
longint lone_h_last  [LONE_HYPOTHESES] [LONE_CHILDREN];
bit     lone_h_fresh [LONE_HYPOTHESES] [LONE_CHILDREN];
longint lone_h_vtime [LONE_HYPOTHESES];
longint lone_h_vprev [LONE_HYPOTHESES];
int     lone_h_label [LONE_HYPOTHESES];
int     lone_h_live;
longint lone_active  [LONE_CHILDREN];
longint lone_served  [LONE_CHILDREN];
longint lone_pending [LONE_CHILDREN];
bit     lone_pending_labelled[LONE_CHILDREN];
longint lone_last_decision;
longint lone_trace_until;
longint lone_cycle_of_event;

function automatic longint lone_cost(input int child);
  int recip;
  recip = (child == 0) ? LONE_RECIP : lone_busy_recip[child-1];
  return (longint'(LONE_LENGTH) * longint'(recip)) >>> 8;
endfunction

function automatic void lone_h_copy(input int to, input int from);
  for (int c = 0; c < LONE_CHILDREN; c++) begin
    lone_h_start[to][c]  = lone_h_start[from][c];
    lone_h_finish[to][c] = lone_h_finish[from][c];
    lone_h_count[to][c]  = lone_h_count[from][c];
    lone_h_last[to][c]   = lone_h_last[from][c];
    lone_h_fresh[to][c]  = lone_h_fresh[from][c];
  end
  lone_h_vtime[to] = lone_h_vtime[from];
  lone_h_vprev[to] = lone_h_vprev[from];
  lone_h_label[to] = lone_h_label[from];
endfunction

function automatic bit lone_h_same(input int a, input int b);
  for (int c = 0; c < LONE_CHILDREN; c++)
    if (lone_h_start[a][c] != lone_h_start[b][c] || lone_h_finish[a][c] != lone_h_finish[b][c] ||
        lone_h_count[a][c] != lone_h_count[b][c])
      return 1'b0;
  return lone_h_vtime[a] == lone_h_vtime[b] && lone_h_vprev[a] == lone_h_vprev[b] &&
      lone_h_label[a] == lone_h_label[b];
endfunction

function automatic void lone_h_drop(input int h);
  lone_h_copy(h, lone_h_live - 1);
  lone_h_live--;
endfunction

function automatic void lone_h_dedupe();
  for (int a = 0; a < lone_h_live; a++)
    for (int b = lone_h_live - 1; b > a; b--) if (lone_h_same(a, b)) lone_h_drop(b);
endfunction

// The child becomes backlogged with the given start in a copy of hypothesis h
function automatic void lone_h_fork(input int h, input int child, input longint start,
                                    input int label, input bit first);
  int n;
  if (first) n = h;
  else begin
    if (lone_h_live >= LONE_HYPOTHESES) return;
    n = lone_h_live++;
    lone_h_copy(n, h);
  end
  lone_h_last[n][child]   = lone_h_start[n][child];
  lone_h_fresh[n][child]  = 1'b1;
  lone_h_start[n][child]  = start;
  lone_h_finish[n][child] = start + lone_cost(child);
  lone_h_count[n][child]  = 1;
  if (label >= 0) lone_h_label[n] = label;

  // A continuation was backlogged at the decision ahead, so it also held V
  // back from the jump that decision made.
  if (label == 0) begin
    longint start_min;
    start_min = NEVER;
    for (int c = 0; c < LONE_CHILDREN; c++)
    if (lone_h_count[n][c] > 0 && lone_h_start[n][c] < start_min) start_min = lone_h_start[n][c];
    lone_h_vtime[n] = lone_max(lone_h_vprev[n] + LONE_LENGTH, start_min);
  end
endfunction

function automatic longint lone_max(input longint a, input longint b);
  return a > b ? a : b;
endfunction

// An activation is taken up to 8 cycles after its enqueue, so a decision
// commanded shortly after the enqueue may have advanced V before the stamp.
// A child still waiting with its activation stamp is forked once more with
// the V after such a decision.
function automatic void lone_late_forks(input int served, input longint at_cycle);
  for (int c = 0; c < LONE_CHILDREN; c++) begin
    int live;
    if (c == served) lone_pending[c] = -NEVER;
    if (at_cycle - lone_pending[c] > LONE_VTIME_CYCLES) continue;
    live = lone_h_live;
    for (int h = 0; h < live; h++) begin
      if (lone_h_count[h][c] == 0 || !lone_h_fresh[h][c]) continue;
      if (lone_h_live >= LONE_HYPOTHESES) break;
      lone_h_copy(lone_h_live, h);
      lone_h_start[lone_h_live][c]  = lone_max(lone_h_last[h][c], lone_h_vtime[h]);
      lone_h_finish[lone_h_live][c] = lone_h_start[lone_h_live][c] + lone_cost(c);
      if (lone_pending_labelled[c] && lone_h_label[h] >= 0) lone_h_label[lone_h_live] = 1;
      lone_h_live++;
    end
  end
  lone_h_dedupe();
endfunction

// Activation of an idle child, from V now or from V before a recent decision.
// With continue_too the frame may also continue from the last finish.
function automatic void lone_activate(input int child, input bit recent, input bit continue_too,
                                      input bit labelled);
  int live;
  live = lone_h_live;
  lone_pending[child] = lone_cycle_of_event;
  lone_pending_labelled[child] = labelled;
  for (int h = 0; h < live; h++) begin
    longint last;
    if (lone_h_count[h][child] != 0) begin
      lone_h_count[h][child]++;
      continue;
    end
    last = lone_h_start[h][child];
    if (continue_too) lone_h_fork(h, child, last, labelled ? 0 : -1, 1'b0);
    if (recent) lone_h_fork(h, child, lone_max(last, lone_h_vprev[h]), labelled ? 2 : -1, 1'b0);
    lone_h_fork(h, child, lone_max(last, lone_h_vtime[h]), labelled ? 1 : -1, 1'b1);
  end
  lone_h_dedupe();
endfunction

// A child is surely in a choice when it became backlogged 16 cycles or more
// before the command of the decision ahead, whose update pass made the
// choice. The interface bounds only the head's visibility (8 cycles), so the
// allowance is that of the decision-log replay.
function automatic bit lone_in_choice(input int child);
  return lone_active[child] + LONE_JOIN_ALLOWANCE <= lone_last_decision;
endfunction

// A decision for the child must serve an eligible child with the smallest
// finish among the children surely in the choice. Ties are free in a heap group.
function automatic void lone_decide(input int child, input longint at_cycle);
  for (int h = lone_h_live - 1; h >= 0; h--) begin
    longint v;
    longint start_min;
    bit     eligible;
    bit     legal;
    v         = lone_h_vtime[h];
    eligible  = 1'b0;
    start_min = NEVER;
    for (int c = 0; c < LONE_CHILDREN; c++) begin
      if (lone_h_count[h][c] == 0) continue;
      if (c != child && !lone_in_choice(c)) continue;
      if (lone_h_start[h][c] <= v) eligible = 1'b1;
      if (lone_h_start[h][c] < start_min) start_min = lone_h_start[h][c];
    end
    if (!eligible && start_min < NEVER) v = start_min;
    legal = lone_h_count[h][child] > 0 && lone_h_start[h][child] <= v;
    for (int c = 0; c < LONE_CHILDREN && legal; c++) begin
      if (c == child || lone_h_count[h][c] == 0) continue;
      if (!lone_in_choice(c)) continue;
      if (lone_h_start[h][c] <= v && lone_h_finish[h][c] < lone_h_finish[h][child]) legal = 1'b0;
    end
    if (!legal) begin
      lone_h_drop(h);
      continue;
    end
    lone_h_start[h][child] = lone_h_finish[h][child];
    lone_h_fresh[h][child] = 1'b0;
    lone_h_count[h][child]--;
    if (lone_h_count[h][child] > 0)
      lone_h_finish[h][child] = lone_h_start[h][child] + lone_cost(child);
    lone_h_vprev[h] = v;
    v += LONE_LENGTH;
    start_min = NEVER;
    for (int c = 0; c < LONE_CHILDREN; c++)
    if (lone_h_count[h][c] > 0 && lone_h_start[h][c] < start_min) start_min = lone_h_start[h][c];
    if (start_min < NEVER && start_min > v) v = start_min;
    lone_h_vtime[h] = v;
  end
  lone_h_dedupe();
endfunction

function automatic string lone_h_show();
  string s;
  s = "";
  for (int h = 0; h < lone_h_live; h++) begin
    s = {s, $sformatf(" [V=%0d", lone_h_vtime[h])};
    for (int c = 0; c < LONE_CHILDREN; c++)
      s = {s, $sformatf(" %0d:S=%0d F=%0d n=%0d", c, lone_h_start[h][c], lone_h_finish[h][c],
                        lone_h_count[h][c])};
    s = {s, "]"};
  end
  return s;
endfunction

// Replays the captured events. The sweep frame of each trial (the second
// frame of subscriber 0) is placed right after the command of the frame
// ahead of it when it came earlier, which leaves every decision in between
// as it was, and joins by the rule of its offset. outcome[trial] gets a mask
// of the labels still alive at the sweep frame's own command.
task automatic lone_replay(input bit sweep, output int outcome[$], output int failures);
  int          child0_enqueue;
  int          child0_command;
  int          sweep_trial     [int];
  lone_event_t events          [$];
  longint      keys            [$];
  int          order           [$];
  string       recent          [$];
  outcome.delete();
  failures = 0;
  lone_h_live = 1;
  for (int c = 0; c < LONE_CHILDREN; c++) begin
    lone_h_start[0][c]  = 0;
    lone_h_finish[0][c] = 0;
    lone_h_count[0][c]  = 0;
    lone_h_last[0][c]   = 0;
    lone_h_fresh[0][c]  = 1'b0;
    lone_active[c]      = -NEVER;
    lone_pending[c]     = -NEVER;
    lone_served[c]      = -NEVER;
  end
  lone_h_vtime[0] = 0;
  lone_h_vprev[0] = 0;
  lone_h_label[0] = -1;
  lone_last_decision = -NEVER;
  lone_trace_until = longint'(plusarg_int("lone_trace_until", 0));

  // move each sweep frame behind the command ahead of it
  events = lone_events;
  child0_enqueue = 0;
  foreach (events[i]) begin
    if (events[i].command || events[i].child != 0) continue;
    if (sweep && child0_enqueue % 2 == 1 && child0_enqueue - 1 < lone_commands.size()) begin
      longint ahead;
      ahead = lone_commands[child0_enqueue-1];
      sweep_trial[i] = child0_enqueue / 2;
      if (events[i].cycle < ahead) events[i].cycle = ahead;
    end
    child0_enqueue++;
  end
  // commands ahead of enqueues within a cycle, as the design takes them
  foreach (events[i]) begin
    keys.push_back(events[i].cycle * 4 + (events[i].command ? 0 : 2) + (sweep_trial.exists(i) ? 1 : 0
                   ));
    order.push_back(i);
  end
  order.sort() with (keys[item] * 65536 + item);

  child0_command = 0;
  foreach (order[k]) begin
    int     i;
    int     child;
    longint at;
    i     = order[k];
    child = events[i].child;
    at    = events[i].cycle;
    lone_cycle_of_event = at;
    recent.push_back($sformatf("%0s %0d at %0d", events[i].command ? "command" : "enqueue", child, at));
    if (recent.size() > 12) void'(recent.pop_front());
    if (events[i].command) begin
      string prior;
      prior = lone_h_show();
      lone_decide(child, at);
      lone_last_decision = at;
      lone_served[child] = at;
      lone_late_forks(child, at);
      if (child == 0) begin
        if (sweep && child0_command % 2 == 1) begin
          int mask;
          mask = 0;
          for (int h = 0; h < lone_h_live; h++)
          if (lone_h_label[h] >= 0) mask |= 1 << lone_h_label[h];
          outcome.push_back(mask);
        end
        child0_command++;
      end
      if (lone_h_live == 0) begin
        failures++;
        foreach (recent[r]) $display("LONE %0s replay event %0s", test_name, recent[r]);
        $display("LONE %0s replay state before:%0s", test_name, prior);
        tb_fail($sformatf(
                "replay of group 0: no stamp rule explains the command of subscriber %0d at cycle %0d",
                child,
                at
                ));
        return;
      end
    end else if (sweep_trial.exists(i)) begin
      int     trial;
      longint offset;
      longint enqueued;
      longint ahead;
      bit     continue_sure;
      bit     activate_sure;
      trial    = sweep_trial[i];
      ahead    = lone_commands[2*trial];
      enqueued = lone_enqueues[2*trial+1];
      offset   = enqueued - ahead;
      continue_sure = offset <= LONE_CONTINUE_LAST;
      activate_sure = offset >= LONE_ACTIVATE_FIRST;
      // a frame that came before the decision ahead joins the choice after
      // that decision's update pass at the earliest
      lone_active[0] = continue_sure ? enqueued : lone_max(at, lone_served[0] + LONE_PASS_CYCLES);
      for (int h = 0; h < lone_h_live; h++) lone_h_label[h] = -1;
      if (continue_sure) begin
        for (int h = 0; h < lone_h_live; h++) begin
          if (lone_h_count[h][0] != 0) lone_h_count[h][0]++;
          else lone_h_fork(h, 0, lone_h_start[h][0], 0, 1'b1);
        end
        lone_h_dedupe();
      end else begin
        lone_activate(0, activate_sure ? at - lone_last_decision < LONE_VTIME_CYCLES : 1'b1,
                      !activate_sure, 1'b1);
      end
    end else begin
      bit idle;
      idle = 1'b1;
      for (int h = 0; h < lone_h_live; h++) if (lone_h_count[h][child] != 0) idle = 1'b0;
      if (idle) lone_active[child] = lone_max(at, lone_served[child] + LONE_PASS_CYCLES);
      lone_activate(child, at - lone_last_decision < LONE_VTIME_CYCLES, 1'b0, 1'b0);
    end
    if (lone_h_live >= LONE_HYPOTHESES) begin
      failures++;
      tb_fail($sformatf("replay of group 0 ran out of room for its forks at cycle %0d", at));
      return;
    end
    if (at < lone_trace_until && at > lone_trace_until - 100)
      $display("LONE %0s replay after %0s:%0s", test_name, recent[$], lone_h_show());
  end
  $display("LONE %0s replay ends with %0d hypotheses:%0s", test_name, lone_h_live, lone_h_show());
endtask

// -----------------------------------------------------------------------------
// Enqueue sweep around the lone head's command
// -----------------------------------------------------------------------------

// One variant: subscriber 0 is given one frame, and a second frame follows
// after a random delay, until every offset of the second enqueue from the
// first frame's command, from -12 to +12 cycles, has been hit. The second
// frame must join as a continuation or as an activation by its offset: in a
// DWRR group a continuation is served next on the deficit left (quantum 128,
// 64-byte frames), and an activation joins the ring's tail behind the three
// busy subscribers. A decision taken before the join (3 or 4 cycles before
// its command, and up to 8 cycles for the head to become visible) may come
// on top. In a WF2Q+ group the exact replay of the group decides.
task automatic lone_sweep_variant(input bit wf2q);
  int    hits      [int];
  int    continued [int];
  int    activated [int];
  int    either    [int];
  int    outcome   [$];
  int    failures;
  int    trials;
  int    wrong;
  string what;
  longint latency;
  bit    stop;
  what = wf2q ? "wf2q" : "dwrr";
  lone_setup(wf2q, LONE_BUSY_CLASS_SWEEP);
  trials  = 0;
  latency = 20;
  stop    = 1'b0;
  fork
    lone_keep_busy(stop);
  join_none
  while (!lone_bins_full(hits, LONE_OFFSET_MIN, LONE_OFFSET_MAX, LONE_HITS) &&
         trials < LONE_TRIALS_MAX) begin
    longint offset;
    u_qm.store(LONE_CLASS, LONE_LENGTH);
    lone_wait_enqueued(2 * trials + 1, 2000);
    repeat (lone_aim(hits, LONE_OFFSET_MIN, LONE_OFFSET_MAX, latency) + int'($urandom % 3))
      @(posedge clk);
    u_qm.store(LONE_CLASS, LONE_LENGTH);
    lone_wait_served(4000);
    if (lone_commands.size() < 2 * trials + 2) break;
    offset  = lone_enqueues[2*trials+1] - lone_commands[2*trials];
    latency = lone_commands[2*trials] - lone_enqueues[2*trials];
    if (!hits.exists(int'(offset))) hits[int'(offset)] = 0;
    hits[int'(offset)]++;
    repeat ($urandom % 24) @(posedge clk);
    trials++;
  end
  lone_wait_served(4000);
  stop = 1'b1;
  repeat (2) @(posedge clk);
  lone_capture = 1'b0;
  wait_drain(20000);
  measure({what, "_trials"}, real'(trials), "", $sformatf("<= %0d", LONE_TRIALS_MAX));
  lone_report_bins(what, hits, LONE_OFFSET_MIN, LONE_OFFSET_MAX, LONE_HITS);

  // the way each second frame joined
  wrong = 0;
  if (wf2q) lone_replay(1'b1, outcome, failures);
  for (int n = 0; n < trials; n++) begin
    longint offset;
    longint ahead;
    longint enqueued;
    bit     continue_sure;
    bit     activate_sure;
    bit     as_continuation;
    bit     as_activation;
    int     key;
    ahead         = lone_commands[2*n];
    enqueued      = lone_enqueues[2*n+1];
    offset        = enqueued - ahead;
    key           = int'(offset);
    continue_sure = offset <= LONE_CONTINUE_LAST;
    activate_sure = offset >= LONE_ACTIVATE_FIRST;
    if (wf2q) begin
      if (n >= outcome.size()) break;
      as_continuation = outcome[n][0];
      as_activation   = outcome[n][1] || outcome[n][2];
    end else begin
      int     between;
      int     after;
      int     settled;
      longint joined;
      joined          = enqueued > ahead - 4 ? enqueued : ahead - 4;
      between         = lone_commands_between(ahead, lone_commands[2*n+1]);
      after           = lone_commands_between(joined, lone_commands[2*n+1], 1'b1);
      settled         = lone_commands_between(joined + LONE_JOIN_CYCLES, lone_commands[2*n+1], 1'b1);
      as_continuation = between == 0;
      as_activation   = after >= LONE_BUSY && settled <= LONE_BUSY;
      if (!as_continuation && !as_activation || continue_sure && !as_continuation ||
          activate_sure && !as_activation) begin
        wrong++;
        if (wrong <= 8)
          tb_fail($sformatf(
                  "dwrr trial %0d: second frame enqueued %0d cycles from the first frame's command was served %0d decisions after it, %0d after its enqueue and %0d after %0d cycles more, expected %0s",
                  n,
                  offset,
                  between,
                  after,
                  settled,
                  LONE_JOIN_CYCLES,
                  continue_sure ? "a continuation" : activate_sure ? "an activation" :
                      "either"
                  ));
      end
    end
    if (!continued.exists(key)) begin
      continued[key] = 0;
      activated[key] = 0;
      either[key]    = 0;
    end
    if (as_continuation && as_activation) either[key]++;
    else if (as_continuation) continued[key]++;
    else if (as_activation) activated[key]++;
  end
  begin
    string line;
    line = "";
    for (int o = LONE_OFFSET_MIN; o <= LONE_OFFSET_MAX; o++)
    if (continued.exists(o))
      line = {line, $sformatf(" %0d:%0d/%0d/%0d", o, continued[o], activated[o], either[o])};
    $display("LONE %0s %0s continuation/activation/undecided by offset%0s", test_name, what, line);
  end
  measure({what, "_joins_against_rule"}, real'(wrong + (wf2q ? failures : 0)), "", "0");
  stats_check_totals('{LONE_CLASS, 1 * CLASSES + LONE_BUSY_CLASS_SWEEP,
                       2 * CLASSES + LONE_BUSY_CLASS_SWEEP, 3 * CLASSES + LONE_BUSY_CLASS_SWEEP});
  if (ref_model.queue_packets[LONE_CLASS] != 2 * trials)
    tb_fail($sformatf(
            "subscriber 0 was given %0d frames and %0d were commanded",
            2 * trials,
            ref_model.queue_packets[LONE_CLASS]
            ));
  ref_model.final_check();
endtask

task automatic test_lone_enqueue_sweep();
  lone_sweep_variant(1'b1);
  lone_sweep_variant(1'b0);
endtask

// -----------------------------------------------------------------------------
// Backpressure on a lone WF2Q+ group of 96 children
// -----------------------------------------------------------------------------

localparam int LONE_BP_CHILDREN = 96;
localparam int LONE_BP_BURST_SEED = 1357;
localparam int LONE_BP_BURST_MAX = 40;

// deq_ready low and high in bursts of 1 to 40 cycles, drawn on a fixed seed
task automatic lone_bp_bursts(ref bit stop, output int bursts);
  process self;
  self = process::self();
  self.srandom(LONE_BP_BURST_SEED);
  bursts = 0;
  while (!stop) begin
    u_qm.ready_percent = 0;
    repeat (1 + $urandom % LONE_BP_BURST_MAX) @(posedge clk);
    bursts++;
    u_qm.ready_percent = 100;
    repeat (1 + $urandom % LONE_BP_BURST_MAX) @(posedge clk);
  end
  u_qm.ready_percent = 100;
endtask

// Every child starts with one or two 64-byte frames. New frames then go
// only to children whose class has emptied. The decision-log replay is not
// run, because a command held by deq_ready was decided an unknown time
// before it shows, and the replay takes the showing as the decision.
task automatic test_lone_backpressure();
  int  subs    [$];
  int  frames;
  int  refills;
  int  bursts;
  bit  stop;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{LONE_PORT}, RATE_25G, 2000);
  cfg_group(LONE_GROUP, 256, 1'b1, 0);
  for (int s = 0; s < LONE_BP_CHILDREN; s++) begin
    cfg_sub(s, LONE_GROUP, 64, 0, uc1_large_recip(s, LONE_BP_CHILDREN));
    subs.push_back(s);
  end
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = LONE_LENGTH;
  fast_responses();
  foreach (subs[i]) repeat (1 + $urandom % 2) u_qm.store(subs[i] * CLASSES + LONE_CLASS, LONE_LENGTH);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);

  frames  = plusarg_int("frames", 3000);
  refills = 0;
  stop    = 1'b0;
  fork
    lone_bp_bursts(stop, bursts);
    begin
      while (refills < frames) begin
        int queue;
        repeat (1 + $urandom % 6) @(posedge clk);
        if (u_qm.waiting() > 4) continue;
        queue = subs[$urandom%LONE_BP_CHILDREN] * CLASSES + LONE_CLASS;
        if (ref_model.frames[queue].size() != 0 || count_waiting(queue) != 0) continue;
        repeat (1 + $urandom % 2) begin
          u_qm.store(queue, LONE_LENGTH);
          refills++;
        end
      end
      stop = 1'b1;
    end
  join
  wait_drain(100000);
  measure("ready_bursts", real'(bursts), "", "> 0");
  measure("frames_into_emptied_classes", real'(refills), "", $sformatf(">= %0d", frames));
  begin
    int queues[$];
    queues_of(subs, 8'h04, queues);
    stats_check_totals(queues);
  end
endtask

// -----------------------------------------------------------------------------
// Pause of the lone head's class around its decision
// -----------------------------------------------------------------------------

// Subscriber 0 holds single frames of class 2, the busy subscribers class 3.
// The pause of class 2 rises at a random delay after each frame is taken and
// stays high for 4 to 40 cycles. A frame commanded after the rise must have
// been decided before the pause settled, and every other frame must wait for
// the fall (interface Section 3.4, checked by the model on every command).
task automatic lone_pause_variant(input bit wf2q);
  int     hits  [int];
  int     held;
  int     trials;
  string  what;
  bit     stop;
  longint latency;
  what = wf2q ? "wf2q" : "dwrr";
  lone_setup(wf2q, LONE_BUSY_CLASS_PAUSE);
  latency = 20;
  held   = 0;
  trials = 0;
  stop   = 1'b0;
  fork
    lone_keep_busy(stop);
  join_none
  while ((!lone_bins_full(hits, LONE_PAUSE_FIRST, LONE_OFFSET_MAX, LONE_HITS) ||
          held < 20) && trials < LONE_TRIALS_MAX) begin
    longint rise;
    longint fall;
    longint offset;
    u_qm.store(LONE_CLASS, LONE_LENGTH);
    lone_wait_enqueued(trials + 1, 2000);
    begin
      int delay;
      delay = lone_aim(hits, LONE_PAUSE_FIRST, LONE_OFFSET_MAX, latency) +
          int'($urandom % 3) - (held < 20 && trials % 2 == 0 ? 12 : 0);
      repeat (delay < 0 ? 0 : delay) @(posedge clk);
    end
    u_mac.pause_force[LONE_PORT][LONE_CLASS] = 1'b1;
    rise = lone_cycle + 1;
    repeat (4 + $urandom % 37) @(posedge clk);
    u_mac.pause_force[LONE_PORT][LONE_CLASS] = 1'b0;
    fall = lone_cycle + 1;
    lone_wait_served(4000);
    if (lone_commands.size() < trials + 1) break;
    offset = rise - lone_commands[trials];
    if (lone_commands[trials] > fall) begin
      held++;
      latency += 3;
    end else if (offset >= LONE_OFFSET_MIN) begin
      latency = lone_commands[trials] - lone_enqueues[trials];
      if (!hits.exists(int'(offset))) hits[int'(offset)] = 0;
      hits[int'(offset)]++;
    end
    repeat ($urandom % 24) @(posedge clk);
    trials++;
  end
  stop = 1'b1;
  repeat (2) @(posedge clk);
  lone_capture = 1'b0;
  wait_drain(20000);
  measure({what, "_trials"}, real'(trials), "", $sformatf("<= %0d", LONE_TRIALS_MAX));
  measure({what, "_held_to_the_fall"}, real'(held), "frames", ">= 20");
  if (held < 20) tb_fail($sformatf("%0s: only %0d frames waited for the pause to fall", what, held));
  lone_report_bins({what, "_served_through"}, hits, LONE_PAUSE_FIRST,
                   LONE_OFFSET_MAX, LONE_HITS);
  stats_check_totals('{LONE_CLASS, 1 * CLASSES + LONE_BUSY_CLASS_PAUSE,
                       2 * CLASSES + LONE_BUSY_CLASS_PAUSE, 3 * CLASSES + LONE_BUSY_CLASS_PAUSE});
  if (ref_model.queue_packets[LONE_CLASS] != trials)
    tb_fail($sformatf(
            "subscriber 0 was given %0d frames and %0d were commanded",
            trials,
            ref_model.queue_packets[LONE_CLASS]
            ));
  ref_model.final_check();
endtask

task automatic test_lone_pause_mid();
  lone_pause_variant(1'b1);
  lone_pause_variant(1'b0);
endtask

// -----------------------------------------------------------------------------
// Reset with many classes emptied
// -----------------------------------------------------------------------------

localparam int LONE_RESET_SUBS = 64;

// Group 0 (WF2Q+) on port 0 and group 16 (DWRR) on port 1, 32 subscribers
// each, every class fed single frames as it empties
task automatic lone_reset_setup(output int subs[$]);
  subs.delete();
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_25G, 2000);
  cfg_group(0, 256, 1'b1, 0);
  cfg_group(GROUPS_PER_PORT_MAX, 256, 1'b0, 0);
  for (int s = 0; s < LONE_RESET_SUBS; s++) begin
    if (s % 2 == 0) cfg_sub(s, 0, 64, 0, 256 * LONE_RESET_SUBS / 2);
    else cfg_sub(s, GROUPS_PER_PORT_MAX, 64 + 64 * (s % 3));
    subs.push_back(s);
  end
  commit();
  fast_responses();
endtask

task automatic lone_feed_emptied(input int subs[$], input longint cycles);
  longint end_cycle;
  end_cycle = cycle + cycles;
  while (cycle < end_cycle) begin
    int queue;
    // about one frame in 12 cycles, below what the two ports take
    repeat (1 + $urandom % 23) @(posedge clk);
    if (u_qm.waiting() > 4) continue;
    queue = subs[$urandom%subs.size()] * CLASSES + 2 + $urandom % 2;
    if (ref_model.frames[queue].size() != 0 || count_waiting(queue) != 0) continue;
    u_qm.store(queue, draw_length(64, 256));
  end
endtask

// The reset falls between clock edges while commands and responses are in
// flight. In the first cycle after the release a direct register is written
// and an enqueue is offered for a queue outside the reduced build, which
// must wait for INIT_DONE. The same queues are then fed again.
task automatic test_lone_reset();
  int          subs [$];
  int          emptied;
  logic [31:0] value;
  logic [ 1:0] resp;
  if (NUM_SUBS * CLASSES > QUEUES_MAX - 1)
    tb_fail("this test needs a reduced build (NUM_SUBS below 2048)");
  start_block();
  lone_reset_setup(subs);
  keep_decisions = 1'b1;
  sched_enable(1'b1);
  lone_feed_emptied(subs, 4000);

  // the classes emptied, and with a command in flight, at the reset
  emptied = 0;
  foreach (subs[i])
    for (int c = 2; c <= 3; c++)
    if (ref_model.frames[subs[i]*CLASSES+c].size() == 0) emptied++;
  measure("classes_emptied_at_reset", real'(emptied), "", ">= 64");
  measure("commands_open_at_reset", real'(ref_model.open_cmds.size()), "", "none");
  if (emptied < LONE_RESET_SUBS) tb_fail($sformatf("only %0d classes stood emptied", emptied));

  @(posedge clk);
  #0.7 rst_n = 1'b0;
  init_seen = 1'b0;
  repeat (5) @(posedge clk);
  ref_model.reset_state();
  clear_counts();
  decisions.delete();
  foreach (errlog_count[c]) errlog_count[c] = 0;
  errlog_overflows = 0;
  ref_model.close_logs();
  ref_model.open_logs(out_dir);
  lone_enq_ready_cycle = -1;
  rst_n <= 1'b1;
  @(posedge clk);
  lone_release_cycle = lone_cycle;

  // first access, one cycle after the release
  u_qm.store(QUEUES_MAX - 1, 300);
  u_axi.write(REG_RECONCILE_LEN, 32'd512, resp);
  if (resp != AXI_RESP_OKAY) tb_fail("write in the first cycle after reset was refused");
  reg_read(REG_RECONCILE_LEN, value);
  if (value != 32'd512) tb_fail($sformatf("RECONCILE_LEN reads %0d after writing 512", value));
  ref_model.reconcile_len = 512;
  reg_read(REG_CTRL, value);
  if (value[CTRL_SCHED_ENABLE]) tb_fail("SCHED_ENABLE survived the reset");
  wait_init_done();
  measure("enq_ready_after_release", real'(lone_enq_ready_cycle - lone_release_cycle), "cycles",
          "after INIT_DONE");
  if (lone_enq_ready_cycle >= 0 && lone_enq_ready_cycle - lone_release_cycle < 16)
    tb_fail($sformatf(
            "enq_ready rose %0d cycles after the release, before the state RAMs were cleared",
            lone_enq_ready_cycle - lone_release_cycle
            ));

  // the same classes again, from a cleared block
  lone_reset_setup(subs);
  sched_enable(1'b1);
  lone_feed_emptied(subs, 6000);
  wait_drain(40000);
  begin
    int queues[$];
    queues_of(subs, 8'h0C, queues);
    stats_check_totals(queues);
  end
  eligibility_args = "--subs";
endtask
