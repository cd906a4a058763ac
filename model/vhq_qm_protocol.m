-- =============================================================================
-- vhq_qm_protocol.m
-- Queue-manager dequeue and response protocol
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  QUEUES      : 2;
  FRAMES      : 6;
  FRAMES_MIN  : 1;
  ENTRIES     : 2;
  SLOTS       : 4;
  LIMIT       : 4;
  CMD_DEPTH   : 5;
  RSP_DEPTH   : 6;
  LOSSES      : 1;
  REPEATS     : 1;

type
  queue_t     : 0..QUEUES-1;
  frame_t     : 0..FRAMES-1;
  count_t     : 0..FRAMES;
  index_t     : 0..ENTRIES-1;
  slot_t      : 0..SLOTS-1;
  inflight_t  : 0..LIMIT;
  cmd_count_t : 0..CMD_DEPTH;
  rsp_count_t : 0..RSP_DEPTH;

  tag_t : record
    index : index_t;
    gen   : boolean;
  end;

  -- A reconciled slot holds the reconcile length, which belongs to no frame
  head_slot_t : record
    valid      : boolean;
    reconciled : boolean;
    length     : frame_t;
  end;

  entry_t : record
    busy   : boolean;
    gen    : boolean;
    queue  : queue_t;
    expect : boolean;
    frame  : frame_t;
  end;

  rsp_t : record
    tag          : tag_t;
    length_valid : boolean;
    length       : frame_t;
  end;

  -- Scheduler side of one queue
  queue_state_t : record
    tail     : count_t;
    head     : count_t;
    inflight : inflight_t;
    slots    : array [slot_t] of head_slot_t;
  end;

  -- Queue-manager side of one queue and its two channels
  manager_state_t : record
    tail      : count_t;
    head      : count_t;
    cmd_count : cmd_count_t;
    cmds      : array [0..CMD_DEPTH-1] of tag_t;
    rsp_count : rsp_count_t;
    rsps      : array [0..RSP_DEPTH-1] of rsp_t;
  end;

var
  queues   : array [queue_t] of queue_state_t;
  managers : array [queue_t] of manager_state_t;
  tracker  : array [index_t] of entry_t;
  losses   : 0..LOSSES;
  repeats  : 0..REPEATS;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function same_tag(a : tag_t; b : tag_t) : boolean;
begin
  return a.index = b.index & a.gen = b.gen;
end;

-- Stands for the rule that no message carrying a tag is still on its way when
-- the tag is issued again.
function tag_clean(e : index_t; gen : boolean) : boolean;
var t : tag_t;
begin
  t.index := e;
  t.gen   := gen;
  for q : queue_t do
    for i := 0 to CMD_DEPTH-1 do
      if i < managers[q].cmd_count & same_tag(managers[q].cmds[i], t) then
        return false;
      end;
    end;
    for i := 0 to RSP_DEPTH-1 do
      if i < managers[q].rsp_count & same_tag(managers[q].rsps[i].tag, t) then
        return false;
      end;
    end;
  end;
  return true;
end;

-- The second queue only takes enough frames to share the tracker
function frames_of(q : queue_t) : count_t;
begin
  if q = 0 then
    return FRAMES;
  end;
  return FRAMES_MIN;
end;

function busy_entries(q : queue_t) : 0..ENTRIES;
var n : 0..ENTRIES;
begin
  n := 0;
  for e : index_t do
    if tracker[e].busy & tracker[e].queue = q then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure fill_slot(q : queue_t; f : frame_t);
begin
  if queues[q].slots[f % SLOTS].valid then
    Error "fill of a slot that is still valid";
  end;
  queues[q].slots[f % SLOTS].valid      := true;
  queues[q].slots[f % SLOTS].reconciled := false;
  queues[q].slots[f % SLOTS].length     := f;
end;

procedure reconcile_slot(q : queue_t; f : frame_t);
begin
  if queues[q].slots[f % SLOTS].valid then
    Error "reconcile of a slot that is still valid";
  end;
  queues[q].slots[f % SLOTS].valid      := true;
  queues[q].slots[f % SLOTS].reconciled := true;
  undefine queues[q].slots[f % SLOTS].length;
end;

procedure retire(e : index_t);
var q : queue_t;
begin
  q := tracker[e].queue;
  queues[q].inflight := queues[q].inflight - 1;
  tracker[e].busy := false;
  undefine tracker[e].queue;
  undefine tracker[e].expect;
  undefine tracker[e].frame;
end;

procedure pop_rsp(q : queue_t);
begin
  for i := 0 to RSP_DEPTH-2 do
    managers[q].rsps[i] := managers[q].rsps[i+1];
  end;
  undefine managers[q].rsps[RSP_DEPTH-1];
  managers[q].rsp_count := managers[q].rsp_count - 1;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------

startstate
begin
  undefine queues;
  undefine managers;
  undefine tracker;
  for q : queue_t do
    queues[q].tail     := 0;
    queues[q].head     := 0;
    queues[q].inflight := 0;
    for s : slot_t do
      queues[q].slots[s].valid := false;
    end;
    managers[q].tail      := 0;
    managers[q].head      := 0;
    managers[q].cmd_count := 0;
    managers[q].rsp_count := 0;
  end;
  for e : index_t do
    tracker[e].busy := false;
    tracker[e].gen  := false;
  end;
  losses  := 0;
  repeats := 0;
end;

-- -----------------------------------------------------------------------------
-- Queue manager
-- -----------------------------------------------------------------------------

ruleset q : queue_t do

  rule "frame arrives"
    managers[q].tail < frames_of(q)
  ==>
  begin
    managers[q].tail := managers[q].tail + 1;
  end;

  rule "dequeue carried out"
    managers[q].cmd_count > 0
  ==>
  var
    rsp : rsp_t;
  begin
    if managers[q].head >= managers[q].tail then
      Error "dequeue of an empty queue";
    end;
    if managers[q].rsp_count = RSP_DEPTH then
      Error "response channel overflow";
    end;

    rsp.tag := managers[q].cmds[0];
    if managers[q].head + SLOTS < managers[q].tail then
      rsp.length_valid := true;
      rsp.length       := managers[q].head + SLOTS;
    else
      rsp.length_valid := false;
      undefine rsp.length;
    end;
    managers[q].head := managers[q].head + 1;

    for i := 0 to CMD_DEPTH-2 do
      managers[q].cmds[i] := managers[q].cmds[i+1];
    end;
    undefine managers[q].cmds[CMD_DEPTH-1];
    managers[q].cmd_count := managers[q].cmd_count - 1;

    managers[q].rsps[managers[q].rsp_count] := rsp;
    managers[q].rsp_count := managers[q].rsp_count + 1;
  end;

  -- Channel faults
  rule "response lost"
    managers[q].rsp_count > 0 & losses < LOSSES
  ==>
  begin
    pop_rsp(q);
    losses := losses + 1;
  end;

  ruleset i : 0..RSP_DEPTH-1 do
    rule "response repeated"
      i < managers[q].rsp_count & managers[q].rsp_count < RSP_DEPTH & repeats < REPEATS
    ==>
    begin
      managers[q].rsps[managers[q].rsp_count] := managers[q].rsps[i];
      managers[q].rsp_count := managers[q].rsp_count + 1;
      repeats := repeats + 1;
    end;
  end;

end;

-- -----------------------------------------------------------------------------
-- Queue table
-- -----------------------------------------------------------------------------

ruleset q : queue_t do

  rule "enqueue"
    queues[q].tail < managers[q].tail
  ==>
  begin
    if queues[q].tail - queues[q].head < SLOTS then
      fill_slot(q, queues[q].tail);
    end;
    queues[q].tail := queues[q].tail + 1;
  end;

  ruleset e : index_t do
    rule "decision"
      queues[q].head < queues[q].tail
      & queues[q].slots[queues[q].head % SLOTS].valid
      & queues[q].inflight < LIMIT
      & !tracker[e].busy
      & tag_clean(e, !tracker[e].gen)
    ==>
    var
      f : frame_t;
      t : tag_t;
    begin
      f := queues[q].head;

      -- allocate
      tracker[e].busy   := true;
      tracker[e].gen    := !tracker[e].gen;
      tracker[e].queue  := q;
      tracker[e].expect := queues[q].tail - f > SLOTS;
      tracker[e].frame  := f;
      t.index := e;
      t.gen   := tracker[e].gen;

      -- pop head slot
      queues[q].slots[f % SLOTS].valid := false;
      undefine queues[q].slots[f % SLOTS].reconciled;
      undefine queues[q].slots[f % SLOTS].length;
      queues[q].head     := f + 1;
      queues[q].inflight := queues[q].inflight + 1;

      -- command
      if managers[q].cmd_count = CMD_DEPTH then
        Error "command channel overflow";
      end;
      managers[q].cmds[managers[q].cmd_count] := t;
      managers[q].cmd_count := managers[q].cmd_count + 1;
    end;
  end;

  rule "response"
    managers[q].rsp_count > 0
  ==>
  var
    rsp : rsp_t;
    e   : index_t;
  begin
    rsp := managers[q].rsps[0];
    pop_rsp(q);
    e := rsp.tag.index;

    -- Unmatched, stale, repeated or mismatched tags are logged and dropped
    if tracker[e].busy & tracker[e].gen = rsp.tag.gen & tracker[e].queue = q then
      if tracker[e].expect then
        if !rsp.length_valid then
          Error "expected length missing";
        end;
        if rsp.length != tracker[e].frame + SLOTS then
          Error "length of the wrong frame";
        end;
        fill_slot(q, rsp.length);
      end;
      retire(e);
    end;
  end;

end;

ruleset e : index_t do
  rule "timeout"
    tracker[e].busy
  ==>
  begin
    if tracker[e].expect then
      reconcile_slot(tracker[e].queue, tracker[e].frame + SLOTS);
    end;
    retire(e);
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "in-flight count matches the tracker and stays within four"
  forall q : queue_t do
    queues[q].inflight = busy_entries(q) & queues[q].inflight <= LIMIT
  end;

invariant "frames served once and in order"
  forall q : queue_t do
    managers[q].head + managers[q].cmd_count = queues[q].head
    & queues[q].head <= queues[q].tail
    & queues[q].tail <= managers[q].tail
  end;

invariant "cached lengths belong to their frames"
  forall q : queue_t do
    forall s : slot_t do
      queues[q].slots[s].valid ->
        exists k : 0..SLOTS-1 do
          queues[q].head + k < queues[q].tail
          & (queues[q].head + k) % SLOTS = s
          & (queues[q].slots[s].reconciled | queues[q].slots[s].length = queues[q].head + k)
        end
    end
  end;

invariant "known frames within four of the head are cached or owed"
  forall q : queue_t do
    forall k : 0..SLOTS-1 do
      queues[q].head + k < queues[q].tail ->
        (queues[q].slots[(queues[q].head + k) % SLOTS].valid
         | exists e : index_t do
             tracker[e].busy & tracker[e].queue = q & tracker[e].expect
             & tracker[e].frame + SLOTS = queues[q].head + k
           end)
    end
  end;

liveness "every queue drains"
  forall q : queue_t do
    managers[q].tail = frames_of(q) & queues[q].head = frames_of(q) & queues[q].inflight = 0
  end;
