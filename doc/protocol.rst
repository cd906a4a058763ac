.. ============================================================================
.. protocol.rst
.. Queue-manager protocol and its models
.. ============================================================================

===========================
1 Queue-manager protocol
===========================

The queue table keeps four frame lengths per queue so that a decision never
waits for the queue manager. The lengths of the first four frames come from
enqueue events. Every later length comes back in the response to a dequeue
command, which carries the length of the frame four places behind the head the
queue manager has just removed. Each dequeue holds a tracker entry until its
response is matched or it times out.

1.1 Tags
========

A dequeue command carries a tag, and the response echoes it. The tag fields are
listed below.

=========  =====  =====================================================
Field      Bits   Meaning
=========  =====  =====================================================
``index``  6      tracker entry that holds the dequeue
``gen``    1      generation, inverted each time the entry is allocated
=========  =====  =====================================================

The tracker holds 64 entries, with at most four dequeues of one queue in
flight. A tracker entry records the queue, whether a length is expected and
the head-cache slot that the length belongs in.

1.2 Head-length cache
=====================

The cache holds four slots per queue, selected by frame sequence number modulo
4. A queue is announced to the class selector only while it is backlogged and
its head slot is valid. The cache is kept full by these rules:

* An enqueue that finds fewer than four packets in its queue writes its length
  into the slot of its sequence number.
* A decision on a queue that held more than four packets marks its tracker
  entry as expecting a length for the slot it has just vacated.
* A matched response whose entry expects a length writes that length into the
  recorded slot. A length that the entry does not expect is not used.
* A decision whose next head slot is not valid parks the queue and marks the
  tracker entry that owes that slot. The fill from that entry announces the
  queue again.
* A queue with four dequeues in flight is not announced. The response or
  timeout that retires one of them announces it again if its head slot is
  valid. An enqueue that fills the head slot of such a queue must not announce
  it.

Because responses of one queue return in order, a queue parked on a response
fill always has four dequeues in flight, and the entry that owes the fill is
its oldest. Both holds can therefore be released by marking the oldest
outstanding entry of the queue and announcing the queue when that entry is
retired with the queue backlogged.

A response may carry a length that is not expected. This happens when a frame
reaches the queue manager before a dequeue of the same queue is carried out
but its enqueue event reaches the queue table after the decision. The enqueue
then fills the slot itself.

1.3 Response matching
=====================

A response is matched when its tag names a busy entry of the same generation
whose queue equals the response queue. The table below gives the action for
each case.

==============================================  ==========================================
Response                                        Action
==============================================  ==========================================
Matched, length expected, ``length_valid`` = 1  fill the slot, retire the entry
Matched, length not expected                    retire the entry, length not used
Matched, length expected, ``length_valid`` = 0  log ``ERR_RSP_LENGTH``, fill the slot with
                                                the reconcile length, retire the entry
Entry free (late, repeated or after reset)      log ``ERR_RSP_UNMATCHED``, drop
Generation differs (stale)                      log ``ERR_RSP_UNMATCHED``, drop
Queue differs                                   log ``ERR_RSP_UNMATCHED``, drop
==============================================  ==========================================

A conforming queue manager never sends the third case, and the message model
confirms that it cannot arise from the protocol. It is handled so that the
queue keeps moving.

1.4 Timeout and reconcile
=========================

An entry without a response after ``rsp_timeout_cycles`` (1,024 after reset)
is logged as ``ERR_RSP_TIMEOUT`` and retired. If it expected a length, its slot
is filled with ``reconcile_length`` and the frame in that slot is later served
with that length. The index of a timed-out entry is not allocated again until
a further ``rsp_timeout_cycles`` have passed or its late response has arrived,
whichever is first.

1.5 Order
=========

Responses of one queue return in command order. Responses of different queues
may return in any order. When a response, a decision and an enqueue of one
queue meet in one cycle, the response is applied first, then the decision,
then the enqueue. A tracker entry freed by a response can therefore be
allocated by a decision in the same cycle, and a decision sees the packet
count before a same-cycle enqueue.

1.6 Limits
==========

A tag is unique only until its index has been allocated twice more. The queue
manager must therefore deliver every response, and every repeat of one, before
then. With the hold of Section 1.4 this means that a response arriving more
than twice ``rsp_timeout_cycles`` after its command is outside the protocol,
and so is a repeat arriving after the index has been allocated twice more.
Such a response can be matched to a later dequeue of the same queue.

A burst of lost responses can fill the tracker, and decisions on every port
then wait for up to ``rsp_timeout_cycles``. One lost response holds only one
entry.

==========================================
2 Queue-table lanes and forwarding paths
==========================================

A decision reads the counts row and the head-cache row of its subscriber in a
decision cycle and writes them two cycles later. An enqueue reads and writes
the counts row the same way in event cycles, and a fill is a single write to
one head-cache slot bank in an event cycle. Every write of one lane therefore
lands between the read and the write of an operation of the other lane on the
same row, and back-to-back enqueues on one row read in the cycle in which the
previous one writes, when the RAM returns the old row. The RTL must add the
forwarding paths below. Each was shown necessary by a counterexample
(Section 3.5).

=====  ============================================================================
Path   Forwarding that the queue table must have
=====  ============================================================================
P-1    A decision counts write is merged into an enqueue that read the row before it
P-2    An enqueue counts write is merged into a decision that read the row before it,
       whichever queue of the row the enqueue names
P-3    An enqueue counts write is forwarded to an enqueue reading the row in the
       same cycle
P-4    A fill (from an enqueue or a response) is merged into the head-cache view of
       a decision on the same queue that read the row before it
P-5    The parking decision marks the tracker entry that owes the new head slot, and
       that entry's fill announces the queue
=====  ============================================================================

Decisions on one row never overlap, because the group lock holds the
subscriber's group from the cycle it is chosen until its update pass is done.
No decision-to-decision path is needed.

===================
3 Protocol models
===================

Two Murphi models are run by ``make model`` with Rumur. They are not part of
the regression.

3.1 What the models check
=========================

The message model (``model/vhq_qm_protocol.m``) holds the queue manager, its
command and response channels and the queue table as atomic steps. Any message
that a state does not expect stops the run with an error, except the unmatched
responses of Section 1.3. The pipeline model (``model/vhq_qtab_pipeline.m``)
runs the two lanes of one counts row and one head-cache row cycle by cycle,
with the RAM read returning old data when it meets a write. The properties
are listed below.

=================================================  =========  =========
Property                                           Message    Pipeline
=================================================  =========  =========
No frame lost, served twice or out of order        yes        yes
Every cached length belongs to its frame, or the   yes        valid bits
slot is marked reconciled
Counts agree with frames enqueued and served       yes        yes
At most four in flight per queue                   yes        yes
Every response matched or logged                   yes        no
Backlogged queue with a valid head is announced    no         yes
Every queue drains (from every reachable state)    yes        yes
=================================================  =========  =========

3.2 Sizes and results
=====================

The sizes are the smallest at which the requests collide. The results below
were measured by ``make model`` on an 8-core machine.

=================  ====================================  =========  =======
Model              Size                                  States     Time
=================  ====================================  =========  =======
Message            2 queues (6 and 1 frames), 2 tracker  1,499,808  64 s
                   entries, 1 lost and 1 repeated
                   response, any number of timeouts
Pipeline           2 queues of one row (6 and 3          16,986     under 1 s
                   frames), 5 tracker entries
=================  ====================================  =========  =======

3.3 What the models leave out
=============================

The message model with three tracker entries exceeded five minutes (about
6.7 million states), so it runs with two. Two
entries still reach index reuse, a full tracker and reordering across queues,
but with fewer than four dequeues of one queue in flight. The second queue has
one frame, enough to share the tracker and reorder responses. The timeout is
untimed: it may retire any busy entry at any moment, which covers every late
response. The hold of Section 1.4 is not modelled. Its effect is assumed as
the limit of Section 1.6, by issuing a tag only when no message carrying it is
left.

The pipeline model leaves out timeouts and lost, late or repeated responses,
which the message model covers. It models one row, no scrubber or indirect
accesses, no back-pressure from the class selector, frame lengths as valid
bits only, and responses that may arrive in any event cycle after their
command is issued. The per-queue limit of four is a guard on the decision in
both models. How the RTL holds such a queue and announces it again (Section
1.2) is not modelled.

3.4 Decisions taken in the models
=================================

The following points are not settled by the architecture and were decided
while writing the models:

* A repeated response is placed at the end of its queue channel, so it may
  follow later responses of the same queue. A lost response is dropped at the
  head of the channel.
* The response fill is a single bank write with no counts read, so it cannot
  tell whether its queue is parked. The parking decision marks the owing
  tracker entry instead (P-5).
* A queue at four dequeues in flight is held out of the class selector rather
  than stalling the decision lane, because a stall would hold every port for up
  to a response time.
* A response that lacks an expected length is reconciled rather than ignored,
  so the slot is always filled.
* A timed-out index is held for a further timeout period (Section 1.4).

3.5 Counterexamples
===================

Each counterexample was found with the fix switched off in the model, and the
fixed model passes. The counterexamples are listed below.

=====  ========  =======================================================  =====================
ID     Model     Failure                                                  Fix
=====  ========  =======================================================  =====================
CE-1   Message   A late response (no length) of a timed-out dequeue is    tag limit and hold
                 matched to its tag reissued two allocations later on     (Sections 1.4, 1.6)
                 the same queue by a dequeue that expects a length. The
                 real response is then unmatched and the slot is never
                 filled, so the queue is parked for good.
CE-2   Pipeline  An enqueue reads the row before a decision writes it     P-1
                 and writes back the old head and count. Frame 0 is
                 served twice.
CE-3   Pipeline  A decision on queue 1 writes back a row read before an   P-2
                 enqueue of queue 0, and the enqueue is lost.
CE-4   Pipeline  A second enqueue reads the old row in the cycle the      P-3
                 first one writes, fills the same slot again and loses a
                 packet.
CE-5   Pipeline  A decision misses the fill of the next head slot that    P-4
                 lands between its read and write, and parks a queue
                 whose head is valid.
CE-6   Pipeline  A queue parked on a response fill is never announced     P-5
                 again.
CE-7   Pipeline  With four dequeues of a queue in flight, an enqueue      per-queue in-flight
                 fills the head slot and a fifth dequeue is issued.       count (Section 1.2)
=====  ========  =======================================================  =====================

CE-1 needs six frames on one queue and two reuses of a tracker index. CE-7
needs five tracker entries, which is why the pipeline model has five.

======================================
4 Cases for the queue-table tests
======================================

Queue 0 and queue 1 below are classes 0 and 1 of subscriber 0, so they share
one counts row and one head-cache row. Cycle 0 is a decision-lane cycle after
``qtab_init_done``. A cycle number gives the cycle in which the operation
reads its row: odd for enqueues and responses, even for decisions. The
testbench must shift each stream by the unit's own input latency so that the
reads fall in these cycles, and should also run each case shifted by two
cycles either way. Frame n of a queue has its own length, and every dequeue
command must name the queue and frame the reference model expects.

4.1 Decision write during an enqueue (CE-2)
===========================================

The stimulus is listed below.

=====  ===========================
Cycle  Event
=====  ===========================
1      enqueue queue 0 (frame 0)
3      enqueue queue 0 (frame 1)
4      decide queue 0
5      enqueue queue 0 (frame 2)
=====  ===========================

Expected: one dequeue command, for frame 0. Queue 0 then holds two packets
with head sequence 1, slots 1 and 2 valid, and is announced. A later decision
serves frame 1 with its length.

4.2 Enqueue of another queue during a decision (CE-3)
=====================================================

The stimulus is listed below.

=====  ===========================
Cycle  Event
=====  ===========================
1      enqueue queue 1 (frame 0)
3      enqueue queue 0 (frame 0)
4      decide queue 1
=====  ===========================

Expected: queue 0 holds one packet, is announced and is served next. Queue 1
holds none.

4.3 Back-to-back enqueues on one row (CE-4)
===========================================

The stimulus is enqueues of queue 0 in cycles 1, 3, 5 and 7 (frames 0 to 3).

Expected: queue 0 holds four packets and slots 0 to 3 are valid with the
lengths of frames 0 to 3. Four decisions serve frames 0 to 3 in order. No slot
is written while valid.

4.4 Fill during a decision (CE-5)
=================================

The stimulus is listed below.

=====  ===========================
Cycle  Event
=====  ===========================
1      enqueue queue 0 (frame 0)
3      enqueue queue 0 (frame 1)
4      decide queue 0
=====  ===========================

Expected: after the decision, queue 0 is still announced with head sequence 1
and slot 1 valid. The ``SUB_EV_SERVED`` view shows queue 0 with a valid head of
frame 1's length, and a later decision serves frame 1.

4.5 Parked queue woken by a response (CE-6)
===========================================

This case is a shortened form of the model's trace. The stimulus is listed
below.

=======  ================================================================
Cycle    Event
=======  ================================================================
1 to 9   enqueue queue 0 in every event cycle (frames 0 to 4)
12       decide queue 0 (frame 0, length of frame 4 expected)
16       decide queue 0 (frame 1)
20       decide queue 0 (frame 2)
24       decide queue 0 (frame 3, queue parked)
27       response to the first command, ``length_valid`` = 1, frame 4's length
=======  ================================================================

Expected: queue 0 is announced again after cycle 27 and the next decision
serves frame 4 with the length from the response. Queue 0 must not be
announced between the decision of cycle 24 and the response.

4.6 Fifth dequeue of one queue (CE-7)
=====================================

The stimulus is listed below, with every response held back until cycle 25.

=======  ===================================================
Cycle    Event
=======  ===================================================
1 to 7   enqueue queue 0 in every event cycle (frames 0 to 3)
8        decide queue 0 (frame 0)
12       decide queue 0 (frame 1)
16       decide queue 0 (frame 2)
20       decide queue 0 (frame 3)
21       enqueue queue 0 (frame 4), which fills slot 0
25       response to the first command, ``length_valid`` = 0
=======  ===================================================

Expected: no dequeue command for frame 4 before cycle 25, although its slot
is valid from cycle 23. After the response, queue 0 is announced and frame 4
is served.

4.7 Late response after a timeout (CE-1)
========================================

Set ``rsp_timeout_cycles`` to 64. The stimulus is listed below.

1. Enqueue one frame on queue 0 and decide it. Hold its response.
2. After the timeout (``ERR_RSP_TIMEOUT``), enqueue six frames on queue 0 and
   one on queue 1, and answer every new command at once.
3. Deliver the held response (first tag, queue 0, ``length_valid`` = 0) 32
   cycles after the timeout.

Expected: the held response is logged as ``ERR_RSP_UNMATCHED`` and changes
nothing. No command reuses the tag of the timed-out dequeue before the held
response arrives. Queue 0 is served to empty, each frame with its own length.

4.8 Length that is not expected
===============================

Make the queue-manager model append frame 4 of queue 0 before it carries out
the first dequeue, and delay the enqueue event of frame 4 until after that
decision. The stimulus is enqueues of frames 0 to 3 of queue 0, a decision of
queue 0, the response with ``length_valid`` = 1 and frame 4's length, then
the enqueue of frame 4.

Expected: no error is logged. Slot 0 is filled by the enqueue of frame 4, and
frame 4 is later served with its own length.
