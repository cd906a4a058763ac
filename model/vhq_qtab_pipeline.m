-- =============================================================================
-- vhq_qtab_pipeline.m
-- Queue-table lanes, cycle by cycle, on one row
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and forwarding paths
-- -----------------------------------------------------------------------------

const
  QUEUES        : 2;
  FRAMES        : 6;
  FRAMES_MIN    : 3;
  ENTRIES       : 5;
  SLOTS         : 4;
  LIMIT         : 4;

  -- Forwarding paths and the wake mark. Setting one to false brings back its
  -- counterexample.
  FWD_DEC_TO_ENQ  : true;
  FWD_ENQ_TO_DEC  : true;
  FWD_ENQ_TO_ENQ  : true;
  FWD_FILL_TO_DEC : true;
  WAKE_ON_FILL    : true;

type
  queue_t    : 0..QUEUES-1;
  count_t    : 0..FRAMES;
  slot_t     : 0..SLOTS-1;
  depth_t    : 0..LIMIT;
  choice_t   : 0..QUEUES;

  -- One queue of a counts row
  counts_t : record
    packets : count_t;
    head    : count_t;
  end;

  row_t   : array [queue_t] of counts_t;
  cache_t : array [slot_t] of boolean;

  -- Outstanding dequeues of one queue, oldest first
  owed_t : record
    count  : depth_t;
    expect : array [0..LIMIT-1] of boolean;
    slot   : array [0..LIMIT-1] of slot_t;
    wake   : array [0..LIMIT-1] of boolean;
  end;

var
  event_lane : boolean;

  -- RAMs and flops
  counts    : row_t;
  cache     : array [queue_t] of cache_t;
  announced : array [queue_t] of boolean;
  owed      : array [queue_t] of owed_t;

  -- Enqueue read-modify-write, read in one event cycle, written in the next
  enq_valid : boolean;
  enq_queue : queue_t;
  enq_row   : row_t;

  -- Decision read-modify-write, read in one decision cycle, written in the next
  dec_valid : boolean;
  dec_queue : queue_t;
  dec_row   : row_t;
  dec_cache : cache_t;

  -- Reference state, updated when each operation completes
  offered : array [queue_t] of count_t;
  queued  : array [queue_t] of count_t;
  served  : array [queue_t] of count_t;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function frames_of(q : queue_t) : count_t;
begin
  if q = 0 then
    return FRAMES;
  end;
  return FRAMES_MIN;
end;

function entries_used() : 0..QUEUES*LIMIT;
var n : 0..QUEUES*LIMIT;
begin
  n := 0;
  for q : queue_t do
    n := n + owed[q].count;
  end;
  return n;
end;

procedure write_counts(row : row_t);
begin
  counts := row;
  if FWD_DEC_TO_ENQ & enq_valid then
    enq_row := row;
  end;
end;

-- -----------------------------------------------------------------------------
-- Event lane: response, then enqueue
-- -----------------------------------------------------------------------------

procedure respond(q : queue_t);
var
  slot : slot_t;
  wake : boolean;
begin
  if owed[q].count = 0 then
    Error "response with nothing outstanding";
  end;
  slot := owed[q].slot[0];
  wake := owed[q].wake[0];

  -- one bank write, no counts access
  if owed[q].expect[0] then
    if cache[q][slot] then
      Error "fill of a slot that is still valid";
    end;
    cache[q][slot] := true;
    if FWD_FILL_TO_DEC & dec_valid & dec_queue = q then
      dec_cache[slot] := true;
    end;
    if WAKE_ON_FILL & wake then
      announced[q] := true;
    end;
  end;

  for i := 0 to LIMIT-2 do
    if i + 1 < owed[q].count then
      owed[q].expect[i] := owed[q].expect[i+1];
      owed[q].slot[i]   := owed[q].slot[i+1];
      owed[q].wake[i]   := owed[q].wake[i+1];
    end;
  end;
  undefine owed[q].expect[owed[q].count - 1];
  undefine owed[q].slot[owed[q].count - 1];
  undefine owed[q].wake[owed[q].count - 1];
  owed[q].count := owed[q].count - 1;
end;

procedure enqueue_write();
var
  q    : queue_t;
  row  : row_t;
  slot : slot_t;
begin
  q   := enq_queue;
  row := enq_row;

  if row[q].packets < SLOTS then
    slot := (row[q].head + row[q].packets) % SLOTS;
    if cache[q][slot] then
      Error "enqueue fill of a slot that is still valid";
    end;
    cache[q][slot] := true;
    if FWD_FILL_TO_DEC & dec_valid & dec_queue = q then
      dec_cache[slot] := true;
    end;
    if row[q].packets = 0 then
      announced[q] := true;
    end;
  end;
  row[q].packets := row[q].packets + 1;
  queued[q] := queued[q] + 1;

  counts := row;
  if FWD_ENQ_TO_DEC & dec_valid then
    dec_row := row;
  end;
  enq_valid := false;
  undefine enq_queue;
  undefine enq_row;
end;

-- -----------------------------------------------------------------------------
-- Decision lane
-- -----------------------------------------------------------------------------

procedure decision_write();
var
  q         : queue_t;
  row       : row_t;
  head_slot : slot_t;
  next_slot : slot_t;
  n         : depth_t;
begin
  q   := dec_queue;
  row := dec_row;

  if queued[q] = served[q] then
    Error "decision on a queue with no frame";
  end;
  if row[q].head != served[q] | row[q].packets != queued[q] - served[q] then
    Error "decision used stale counts";
  end;
  head_slot := row[q].head % SLOTS;
  if !cache[q][head_slot] then
    Error "decision popped an empty slot";
  end;

  -- tracker entry
  n := owed[q].count;
  owed[q].expect[n] := row[q].packets > SLOTS;
  owed[q].slot[n]   := head_slot;
  owed[q].wake[n]   := false;
  owed[q].count     := n + 1;

  -- pop the head slot, one bank write
  cache[q][head_slot] := false;
  dec_cache[head_slot] := false;
  row[q].packets := row[q].packets - 1;
  row[q].head    := row[q].head + 1;
  served[q]      := served[q] + 1;

  -- park the queue when its next head is not cached yet
  next_slot := row[q].head % SLOTS;
  if row[q].packets = 0 | !dec_cache[next_slot] then
    announced[q] := false;
    if row[q].packets > 0 then
      for i := 0 to LIMIT-1 do
        if i < owed[q].count & owed[q].expect[i] & owed[q].slot[i] = next_slot then
          owed[q].wake[i] := true;
        end;
      end;
    end;
  end;

  write_counts(row);
  dec_valid := false;
  undefine dec_queue;
  undefine dec_row;
  undefine dec_cache;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------

startstate
begin
  undefine enq_queue;
  undefine enq_row;
  undefine dec_queue;
  undefine dec_row;
  undefine dec_cache;
  undefine owed;
  event_lane := false;
  enq_valid  := false;
  dec_valid  := false;
  for q : queue_t do
    counts[q].packets := 0;
    counts[q].head    := 0;
    announced[q]      := false;
    owed[q].count     := 0;
    offered[q]        := 0;
    queued[q]         := 0;
    served[q]         := 0;
    for s : slot_t do
      cache[q][s] := false;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Cycles
-- -----------------------------------------------------------------------------

-- A choice of QUEUES means no new operation in that cycle
ruleset respond_q : choice_t; enqueue_q : choice_t do
  rule "event cycle"
    event_lane
    & (respond_q = QUEUES | owed[respond_q].count > 0)
    & (enqueue_q = QUEUES | offered[enqueue_q] < frames_of(enqueue_q))
  ==>
  var
    before : row_t;
  begin
    before := counts;
    if respond_q != QUEUES then
      respond(respond_q);
    end;

    if enq_valid then
      enqueue_write();
    end;

    if enqueue_q != QUEUES then
      enq_valid := true;
      enq_queue := enqueue_q;
      if FWD_ENQ_TO_ENQ then
        enq_row := counts;
      else
        enq_row := before;
      end;
      offered[enqueue_q] := offered[enqueue_q] + 1;
    end;

    event_lane := false;
  end;
end;

-- The group lock keeps a second decision on this row out until the first has
-- finished, so a new decision starts only in a cycle with none in flight.
ruleset decide_q : choice_t do
  rule "decision cycle"
    !event_lane
    & (decide_q = QUEUES
       | (!dec_valid & announced[decide_q] & entries_used() < ENTRIES
          & owed[decide_q].count < LIMIT))
  ==>
  begin
    if dec_valid then
      decision_write();
    elsif decide_q != QUEUES then
      dec_valid := true;
      dec_queue := decide_q;
      dec_row   := counts;
      dec_cache := cache[decide_q];
    end;

    event_lane := true;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "counts agree with the frames enqueued and served"
  (!enq_valid & !dec_valid) ->
    forall q : queue_t do
      counts[q].packets = queued[q] - served[q] & counts[q].head = served[q]
    end;

invariant "a backlogged queue with a cached head is announced"
  (!enq_valid & !dec_valid) ->
    forall q : queue_t do
      (counts[q].packets > 0 & cache[q][counts[q].head % SLOTS]) -> announced[q]
    end;

invariant "in flight within four per queue and the tracker size"
  entries_used() <= ENTRIES & forall q : queue_t do owed[q].count <= LIMIT end;

liveness "every queue drains"
  forall q : queue_t do
    served[q] = frames_of(q) & owed[q].count = 0
  end;
