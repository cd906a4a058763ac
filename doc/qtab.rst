.. ============================================================================
.. qtab.rst
.. Queue table datasheet
.. ============================================================================

===============
1 Queue table
===============

The queue table (``vhq_qtab``) keeps the packet count, byte count and head
lengths of every class queue, issues the dequeue commands, tracks them until
the queue manager answers, and tells the class selector which queues have a
head. It is built from six modules and a small FIFO (``vhq_qtab_fifo``):
``vhq_qtab`` (lanes, the read pipeline and the count update),
``vhq_qtab_store`` (the RAMs, their write ports and read forwarding),
``vhq_qtab_tracker`` (outstanding dequeues),
``vhq_qtab_event`` (head-cache writes, served views, activations and their
FIFO), ``vhq_qtab_indirect`` (table reads) and ``vhq_qtab_errmux`` (error
records). The parameter ``NUM_SUBS`` sets the number of subscribers (2048, 128 and 4 are
built). Queue *q* belongs to subscriber *q* / 8 and class *q* mod 8.

1.1 Tables
==========

Each table is one or more mirrored ``vhq_ram_1r1w`` instances, read and
written a row at a time. The head cache is split into 32 RAMs, one per class
and slot, so a fill or a pop writes one slot without a read. Each head-cache
RAM has a write address of its own, so two writes to different slots can
share a cycle. The tables are
listed below.

==============  ==========================  ============  ==================================
Table           Row                         Width         Written by
==============  ==========================  ============  ==================================
Counts          one subscriber              8 x 48 bits   enqueues and decisions
                (``queue_counts_t`` x 8)
Head cache      one subscriber, 32 RAMs     32 x 15 bits  fills (set) and decisions (clear)
                (``head_slot_t``)
Class backlog   eight subscribers           8 bits        enqueues and decisions
==============  ==========================  ============  ==================================

A queue's frames are numbered in arrival order, modulo 4. The counts
hold the number of frames (``packets``), the sum of their true lengths
(``bytes``) and the number of the head frame (``head_seq``). Frame *n* of class
*c* has its length in head-cache slot 4 *c* + (*n* mod 4). The length is kept as
the queue manager or the enqueue gave it, and it is clamped to 64 to 9,216 bytes
only where it leaves the unit. A backlog bit is set while any of the
subscriber's eight queues holds a frame.

1.2 Lanes and pipeline
======================

Every RAM has one read and one write port. ``lane_event`` low marks a
decision-lane cycle and high an event-lane cycle. Each lane reads all three
tables at one row in its own cycles and writes the counts and backlog rows
three cycles later, so a read never waits. Rows in flight are forwarded: a read takes the row from the
write port when the row is being written in the cycle after the read, and from
a copy of the last write when it was written in the cycle of the read. The
update stage takes the result of the operation just ahead when it touched the
same row.

The decision pass runs as below. A decision waits in an input register and
issues in the next decision-lane cycle *t* in which the tracker has a free
entry, the dequeue FIFO has space and the class selector FIFO has a promised
place. The issue also requires fewer than four dequeues of the queue
in flight, but a decision never meets that limit, because a queue at four is
not announced (section 1.3).

=========  ====================================================================
Cycle      Action
=========  ====================================================================
*t*        tracker entry allocated, dequeue command written to the FIFO, tables
           read
*t* + 1    ``deq_valid`` (when the FIFO was empty), rows captured, fills of
           cycles *t* and *t* + 1 merged into the head row
*t* + 2    counts updated, popped slot cleared, expectation stored in the
           tracker, view slots chosen, a fill in this cycle merged into the
           view
*t* + 3    counts and backlog written, a fill in this cycle merged into the
           view
*t* + 4    ``SUB_EV_SERVED`` written to the class selector FIFO with the fill
           of the tracker's write register merged into its heads, waiting
           entry marked in the tracker, queues at four in flight held
*t* + 5    ``qtab_csel_event_valid`` (when the FIFO was empty)
=========  ====================================================================

A decision marked armed (``port_qtab_decide_armed``) is the command of a
gated port at its opening. It also issues in an event-lane cycle, ahead of
the indirect access, the enqueue and the scrub of that slot, so armed
commands of ports that open together leave one per cycle. It takes the same
pass as any decision, and it also takes the scrubber's own slot on the terms
given below for the event lane. An armed decision waits while an
enqueue is two stages ahead, because that enqueue's fill (at *r* + 4) and
the decision's pop (at *t* + 2) would use the lane write in the same cycle.
To avoid that wait inside an opening, no enqueue is granted while an armed
decision is at the input or in an input register, so an opening is held back
by at most one cycle, for an enqueue granted before its first armed
decision arrived. An armed decision may enter a second input register behind a
held decision when it names another queue, since the tracker has not yet
counted the held one. The limit query then looks at the decision that is at
the front after each cycle. An enqueue, indirect access or scrub that an
armed decision displaces takes a later event slot, and a response is taken
by the tracker in any cycle, so nothing is lost. The tracker's time-outs run
from the tracker's own counters and are not delayed.

An enqueue is taken into a one-entry register and uses the next event-lane
cycle *r* that the scrubber does not own, or the next one of either kind when
it has waited for a decision of its own queue. Its counts are updated at
*r* + 2 and written at *r* + 3. A fill, when the queue held fewer than four frames, is
written at *r* + 4, together with ``SUB_EV_ACTIVATE`` when the queue was empty.
An enqueue waits while a decision of its own queue is at the decision input
or in an input register, so it is read after that decision. The class
selector may already have applied the decision with the class emptied
(class selector datasheet, Section 1.5), and this keeps the frame out of
the decision's view. Such an enqueue can therefore wait as long as the
decision waits for a tracker entry or dequeue FIFO space, and
``enq_ready`` stays low meanwhile.
``enq_ready`` is low while the register is full and the event slot is not
granted, before ``init_done``, and while no class selector place can be
promised. The last place is kept for a waiting decision, because a decision
held in the input register behind enqueues would reach the queue manager
after its port has paused.

The event lane is shared per slot. One event-lane cycle in eight belongs to
the scrubber port (``integ_qtab_scrub_*``), which reads the three tables at its
row and logs what the RAMs corrected. In the other slots an indirect read goes
first, then an enqueue, and the scrubber takes any slot left idle. The
scrubber's slot can be taken by an armed decision and by an enqueue that was
held behind a decision of its own queue. Such an enqueue has already waited
for that decision, and one more slot could let the served record of a later
decision reach the class selector ahead of its activation. A scrubber that
lost its slot is owed it and goes ahead of indirect reads and enqueues in the
next event slot that no armed decision takes. Its next own slot is then not
given away, so the scrubber keeps at least every second turn. No other
enqueue uses the scrubber's slot, even when the scrubber has no request. A
scrub request is taken no earlier than the cycle after it is raised, so the
read enable does not wait for the scrubber's input.

With a scrub request waiting, an event slot goes to the first of the
following that is ready.

==============================  ==============================================
Slot                            Taken by, in order
==============================  ==============================================
scrubber's, scrubber not owed   armed decision, enqueue held behind its
                                queue's decision, scrubber
scrubber's, scrubber owed       scrubber
any other                       armed decision, owed scrubber, indirect read,
                                enqueue, scrubber
==============================  ==============================================

The head cache takes two writes per cycle. The lane write carries the pop of
a decision at *t* + 2 and the fill of an enqueue at *r* + 4, which never
waits. The second write carries one fill from the tracker (a response or a
time-out) in any cycle, on another slot RAM than the lane write. A tracker
fill is taken from the tracker into a write register in one cycle and written
from it in a later one, so the take decides only the tracker entry and the
activation. The register writes in the cycle after the take unless the lane
write uses the same slot RAM, and then it waits a cycle. Waiting fills are
taken in turn, starting after the entry taken last. A tracker fill is not
taken while one of these holds:

* it writes the head cache and the write register keeps an earlier fill;
* it belongs to the subscriber of the served record of this cycle, whose
  mark would miss its entry;
* it belongs to the subscriber of the enqueue fill of this cycle, whose hold
  it would miss;
* it sends an activation, and the served record, an enqueue activation or the
  lack of a class selector place holds the event FIFO.

Response fills come at up to one per decision, so with decisions at full rate
they need nearly every event-lane cycle. Limited to the event lane, and taken
in a fixed order, they left queues parked for hundreds of cycles with their
lengths already returned, and the class selector served lower classes
meanwhile.

1.3 Ordering rules
==================

Operations on one queue take effect in the order of their reads, and the rules
below follow from the lane timing.

* A response, a decision and an enqueue that arrive in one cycle on one queue
  are taken in that order. The response retires its entry before the decision
  is counted, and the enqueue reads the counts after the decision has popped
  its frame. The response's fill is normally written within three cycles of
  the decision's read and so is in its view. When the tracker write is held
  longer, the head is reported waiting and is announced by an activation
  after the served record.
* A decision read at *t* sees every enqueue read before *t* and every fill
  taken up to *t* + 3. A tracker fill still in the write register at *t* + 4
  joins the record as it is pushed. A tracker fill of the decided subscriber
  is never taken at *t* + 4, so the mark set then finds its entry.
  An enqueue fill
  lands at most three cycles after the next decision read, so a decision never
  reports a head as waiting when its enqueue came first.
* A fill taken after *t* + 3 is not in the view. It is announced by an
  activation, which leaves the FIFO after the served record.

A queue is announced to the class selector while it is backlogged, its head
slot is valid and it has fewer than four dequeues in flight. An activation is
sent when a queue that is not announced reaches that state, in three cases:

* an enqueue to an empty queue, whose activation carries the enqueue's length;
* a fill into the head slot of a backlogged queue whose head a decision found
  waiting. The decision marks the tracker entry that will fill the slot, and
  the fill sends the activation;
* the first retirement of a dequeue of a held queue (below).

A served record announces every queue whose view has ``head_valid`` set, and
no activation follows for those.

A queue with four dequeues in flight and a valid head is held. The served
record then reports it as backlogged without a head, and an enqueue to such a
queue while it is empty sends no activation. The count is taken from the
tracker in the cycle of the served push or the enqueue fill, over the
dequeues issued up to the read of that decision or enqueue (*t* or *r*). A
dequeue issued in the three cycles after the read is left out, because its
pop is not in the view, and it is counted by its own served record. Every
counted entry of a held queue is marked with the head length. The first
marked entry to retire (by response or time-out) passes through Fill, where
it counts as in flight, and sends the activation in a cycle without a served
record. The marks of the other entries are then cleared, and they retire
without an activation. An activation pushed before a served record is
matched by a view with the head, because the retirement that sent it is
already out of the count at the push.

A served record carries the request in ``decide`` and the eight queues in
``view`` as they stand after the pop. ``backlogged`` is set when the queue holds
a frame, ``head_valid`` when its head slot is filled and the queue is not
held, and ``head_length`` is the clamped head length. ``allowed`` is zero. An
activation carries the subscriber, class and clamped length in ``decide`` and
the same head in ``view[cls]``, with every other field zero.

Every record also drives ``qtab_csel_ahead``, a ``queue_ahead_t`` per class
that is valid with ``qtab_csel_event_valid``. The fields are given below.

================  ============================================================
Field             Served record
================  ============================================================
``head_seq``      frame number of the head after the pop, modulo 4
``inflight``      dequeues of the queue issued up to the decision's read, its
                  own included, that are still in flight at the push
``ahead[i]``      head-cache slot of frame ``head_seq + 1 + i``, with the
                  length clamped as for the head, valid when the queue holds
                  that frame and its slot is filled
================  ============================================================

The slots behind the head come from the row that the view reads, with the
writes of cycles *t* + 2 and *t* + 3 merged as for the head. A tracker fill
still in the write register at *t* + 4 joins the head but not the slots behind
it, which then show it as not filled. The popped slot of
the served class is therefore empty unless a fill for the frame four behind
the new head lands in those cycles. An activation gives only its own class.
Its ``head_seq`` is the frame number of the announced head, ``inflight`` is
counted in the cycle of the push (for an enqueue, over the dequeues issued up
to its read, and for a tracker fill, with the filling entry included), and
its ``ahead`` frames are all invalid, because it reads no
head-cache row. Every other class of an activation is zero.

An enqueue that finds exactly one frame in its queue and is written into the
head cache also drives ``qtab_csel_look_valid`` for one cycle, in its fill
cycle, outside the event FIFO. ``qtab_csel_look`` (a ``look_fill_t``) then
carries the subscriber, the class and one ``queue_ahead_t`` whose
``head_seq`` is the frame number of the queue's head, whose ``inflight`` is
counted as for an enqueue activation, and whose ``ahead[0]`` is the enqueued
frame with its length clamped. The class selector therefore knows the frame
behind a new head before any view has shown it.

An enqueue that sends ``SUB_EV_ACTIVATE`` (its queue was empty and is not
held) drives ``qtab_csel_look_valid`` in the same cycle as well. Its
``queue_ahead_t`` has ``lone`` set, ``head_seq`` equal to the frame number of
the enqueued frame, ``inflight`` counted as for its activation and no frame
behind the head. The decision that empties the queue again then finds the
head marked lone without a view (class selector datasheet, Section 1.5). The
two kinds of announcement come from different enqueues, so at most one is
driven per cycle.

Every enqueue also drives ``qtab_csel_look_valid`` at *r* + 1 with
``notice`` set and only the subscriber and class filled in, so the class
selector learns of it three cycles before its announcement. Notices fall in
decision-lane cycles and announcements in event-lane cycles, so the two
never meet. ``lone`` of a class in ``qtab_csel_ahead`` is set when the
view's queue holds its head and no frame behind it, and only in the first
cycle that the record is offered out of the FIFO. A view that waits longer
could be taken after the announcement of a frame enqueued behind that head,
and would then mark it lone wrongly.

1.4 Outstanding-dequeue tracker
===============================

The tracker holds 64 entries in flops. A decision takes the next free entry
after the last one taken, so an index returns only after the other free
entries were used, and its generation bit flips. The tag of the dequeue
command is ``{generation, index}``. An entry passes through the states below.

=========  ====================================================================
State      Meaning
=========  ====================================================================
Free       can be allocated
Out        command issued, response awaited, counts as in flight
Fill       response or time-out taken, length waits for the head-cache write,
           counts as in flight
Fence      retired by a time-out, held for one more time-out period so that a
           late response finds it and is logged
=========  ====================================================================

A decision expects a length when the queue held more than four frames (after
earlier decisions and enqueues). The expectation and the popped slot are kept
in the entry. A Fill entry without an expected length belongs to a held queue
and writes nothing to the head cache.

A response is looked up by its tag two cycles after it arrives. It is matched
when the entry is Out, its generation equals the tag's and its queue equals the
response's, and the entry was not changed in the cycle of the lookup. The
outcome is given in the table below.

=====================================  =========================================
Response                               Outcome
=====================================  =========================================
matched, length expected and given     entry to Fill with the response length
matched, length expected, none given   entry to Fill with ``reconcile_length``,
                                       ``ERR_RSP_LENGTH`` logged
matched, no length expected            entry freed, any length ignored
tag of a Fence entry, same queue       entry freed, ``ERR_RSP_UNMATCHED`` logged
anything else                          ``ERR_RSP_UNMATCHED`` logged, dropped
=====================================  =========================================

An entry that stays Out for ``rsp_timeout_cycles`` (counted from its
allocation) is logged with ``ERR_RSP_TIMEOUT``. It goes to Fill with
``reconcile_length`` when it expected a length and to Fence otherwise, and a
Fill entry that timed out goes to Fence once its slot is written. A Fence entry
becomes Free after a further ``rsp_timeout_cycles`` or when its late response
arrives. The time-out applies to commands issued after the register is
written, and it must be at least 1.

A late response that comes while its entry is fenced, or after the index was
reused once, is always unmatched. The generation is one bit, so a response that
comes back after the index was reused twice, on the same queue, can be taken
for the newer command.

1.5 Errors
==========

Errors are reported on ``qtab_errlog_valid`` with source ``SRC_QTAB``. Each
cause is listed below with its field ``index``.

=======================  ===================================  ======================================  ==============
Cause                    Condition                            Action                                  ``index``
=======================  ===================================  ======================================  ==============
``ERR_LEN_INVALID``      enqueue length outside 64 to 9,216   accepted, counted with its true         queue
                                                              length, clamped where it leaves
``ERR_QUEUE_RANGE``      enqueue queue at or above            dropped                                 queue
                         ``NUM_SUBS`` x 8
``ERR_COUNT_OVERFLOW``   65,535 frames held, or the byte      dropped                                 queue
                         count would pass 2^30 - 1
``ERR_RSP_UNMATCHED``    response not matched (1.4)           dropped                                 response queue
``ERR_RSP_LENGTH``       expected length missing              slot filled with ``reconcile_length``   response queue
``ERR_RSP_TIMEOUT``      no response within the time-out      retired, slot reconciled if             queue
                                                              a length was expected
``ERR_RAM_CORRECTED``    a read was corrected                 none, the RAM writes the row back       row
``ERR_RAM_UNCORRECTED``  a read failed in both copies         none                                    row
=======================  ===================================  ======================================  ==============

The field ``ram`` gives 0 for the counts, 1 for the head cache and 2 for the
backlog table, the first failing one when several fail in one read. Each of
the six internal sources (enqueue input, count overflow, responses,
time-outs, decision-lane reads, event-lane reads) has a four-entry queue, and
one record leaves per cycle in round-robin order. A record that finds its
queue full is lost, and it is counted in ``qtab_errlog_dropped``. The count is
16 bits wide, saturates at 65,535, is cleared only by reset and includes a
loss two cycles after it happens. RAM records are raised in the cycle after
the read, because the flags of the RAMs are registered before the record is
built.

A slot filled with ``reconcile_length`` does not hold the frame's own length,
so the byte count of that queue is short by the difference once the frame is
dequeued. The byte count is held at zero rather than wrapping.

1.6 Indirect access
===================

The unit answers indirect reads of the tables below. The response data holds
the packed row, with its least significant bit at bit 0. A write, another
table, a row beyond the build or a request before ``qtab_init_done`` is
answered with ``error`` set.

==================  ========================  ==========================================
Table               Row                       Data
==================  ========================  ==========================================
``TBL_COUNTS``      subscriber                ``queue_counts_t`` x 8, class 0 lowest
``TBL_HEAD_CACHE``  subscriber                ``head_slot_t`` x 32, slot 4 c + s
``TBL_BACKLOG``     subscriber / 8            8 bits, subscriber 8 r + b in bit b
``TBL_TRACKER``     entry, 0 to 63            ``tracker_entry_t``, ``age`` in cycles
==================  ========================  ==========================================

A tracker read is answered in the second cycle after the request, a table
read in the third cycle after its event slot. A head-cache read does not see
an enqueue fill written in the cycle of its read, nor a tracker fill that is
written after the cycle following its read.

1.7 Throughput and latency
==========================

The figures below were measured by the unit testbench (test
``qtab_dr11_full_rate``, 3,000 cycles, every queue backlogged, responses of 1
to 24 cycles, scrubber requesting in every cycle).

=================================================  ==================
Figure                                             Measured
=================================================  ==================
Decisions per cycle                                0.500
Enqueues per cycle                                 0.437 (7/16)
Fills per cycle                                    0.49
Scrubber reads per cycle                           0.063 (1/16)
Decision transfer to ``deq_valid``                 2 cycles
Decision transfer to ``qtab_csel_event_valid``     6 cycles
=================================================  ==================

A decision that arrives in a decision-lane cycle waits one cycle more, so the
two latencies are 2 or 3 and 6 or 7 cycles. A queue with four dequeues in
flight does not hold the decision input, because it is not announced. A burst
of lost responses can hold up to 64 tracker entries for the time-out, and
decisions for every port wait meanwhile.

1.8 Verification
================

The unit testbench (``dv/qtab``) drives the unit with its own model of the
class selector, the port stage and the queue manager. The decision driver only
decides queues that the model holds announced, and locks a subscriber until
its served record returns. Every view and activation is checked against the
frames of the queue, every command against its decision, every response
against the match the model expects, and the error log totals against the
faults injected. Each test ends by draining all traffic. The bound checker
``vhq_qtab_chk`` asserts the handshake rules, at most four dequeues in flight
per queue (on every queue the tracker is asked about), a match only to the
outstanding dequeue of the response's tag and queue, no decision on a queue with four in flight (so the per-queue limit
in front of the issue never holds a decision), an answer for every response,
a count of every lost error record and no count underflow. It also counts
the dequeues of each queue that were in flight at the read of a served record
or an enqueue fill, from its own record of the last three issues, and asserts
that ``inflight``, the head and the hold of every class agree with that count
(``a_served_count``, ``a_enqueue_count`` and ``a_enqueue_hold``). It asserts
that the scrubber never loses two turns in a row, that only an enqueue held
behind its queue's decision takes the scrubber's slot, and that no enqueue is
granted while an armed decision waits, which only the top-level tests
exercise, because the unit testbench sends no armed decision. Every test except
``qtab_errlog_flood`` also fails when a record is lost. Every lone mark of
an enqueue announcement is checked for its head's frame number and for no
frame behind it, and the activation that follows must name the same frame.
A test with enqueues and activations fails when no enqueue marked its head
lone. The frame announced behind a lone head is not checked by the unit
testbench. Each test prints how many scrubber turns went to a held enqueue
(``scrub_turns_to_enqueue``), which is not zero in the basic, collision,
late-response, full-rate, fault, fill-order and reset tests. The tests are listed below.

===========================  ======================================================
Test                         Stimulus
===========================  ======================================================
``qtab_basic``               random traffic on 16 subscribers, invalid lengths and
                             queue numbers, table reads compared with the model
``qtab_collide``             two queues, response, decision and enqueue in one
                             cycle, backpressure on ``deq_ready`` and the events
``qtab_faults``              lost, late, repeated, foreign and length-less
                             responses, invalid lengths, time-out of 160 cycles
``qtab_reset``               reset in mid-traffic, an enqueue and a stale response
                             in the first cycle after ``qtab_init_done``
``qtab_protocol_cases``      cases 4.1 to 4.8 of the queue-manager protocol,
                             the timed ones also shifted by two cycles either way
``qtab_ram_errors``          bits flipped behind the RAM wrapper, read back by
                             indirect reads and the scrubber
``qtab_count_overflow``      65,537 enqueues to one queue
``qtab_dr06_late_response``  late responses held until their tracker index is
                             reused by a newer command of the same queue
``qtab_dr11_full_rate``      rates of section 1.7, failing below 7/16 per cycle
``qtab_full_queue_hold``     a queue held at four in flight with a valid head,
                             decisions on 15 other subscribers at 0.5 per cycle
                             meanwhile, the queue announced once after its first
                             response
``qtab_full_tracker_hold``   queue 101 with two dequeues in flight, two more
                             decisions on it issued two cycles apart as
                             entries of a full tracker come free, the first
                             record announcing the last frame with three in
                             flight, the queue quiet when empty, and a frame
                             enqueued at four in flight held until a response
``qtab_fill_order``          full-rate traffic as in ``qtab_dr11_full_rate``,
                             failing when a returned length is missing from a
                             served view more than 200 cycles later
``qtab_errlog_flood``        an unmatched response in every cycle and enqueues
                             out of range, 200 cycles and then 140,000, the lost
                             records compared with ``qtab_errlog_dropped`` (exact,
                             then saturated)
===========================  ======================================================

1.9 Timing
==========

The unit meets 425 MHz at the slow corner with the full-size build by the
layout estimate. On the netlist timed with an ideal clock, one path misses.
It runs from the initialization flags of the head-cache RAMs through the
issue and the limit query to ``limit_ok_q``. The table below gives the
figures of ``make synth-unit UNIT=vhq_qtab FLIST=rtl/vhq_qtab.f``. Slacks are
in ps and the area in um2 with the macros.

===================  ========  ========  ========  ========  =========
Build                Slack     Slack     Area      Cells     Registers
                     estimate  netlist
===================  ========  ========  ========  ========  =========
``NUM_SUBS=2048``    3.2       -38.3     364,822   150,292   25,123
===================  ========  ========  ========  ========  =========

The netlist has no buffer trees, so high fan-out and long chains cost more
there than in the estimate, and synthesis spends any slack the estimate
leaves on area. The netlist slack therefore moves between runs of small
changes (from -20.6 ps to 64.4 ps in earlier runs). The structures below
keep the paths short.

* The grants and the issue run from a local copy of ``lane_event`` that
  toggles with it, and a scrub request is taken from a register.
* The tracker searches its entries by trees of 2:1 levels, and the fill
  candidate's fields travel with its search. The start of a search is
  compared in two halves, so no index bit reaches every entry. The decision's count, the
  response and the indirect read select entries through one-hot registers,
  and each entry keeps its class one-hot and its match with the queue to be
  marked.
* The read flags of the RAMs are registered before the error record is
  built, and the nonzero test of the counts moves from the capture to the
  update.
* The update takes its class, its head slots and the popped slot from
  registers loaded at the capture, and the result just ahead is kept for the
  class of the operation behind it.
* A tracker fill is written from a register after it is taken, so the
  head-cache write and the view's merges start from registers. The event FIFOs write
  their free slot in every cycle, so their slots do not wait for the push.

1.10 Formal proofs
==================

The tracker is proved at the four-subscriber build (queues 0 to 31) by
``make formal``, in the harness ``formal/qtab/vhq_qtab_tracker_fv.sv``. The
harness stands in for the rest of the unit. It allocates only while the
tracker has a free entry, and to the watched queue only while the tracker
reports fewer than four of its dequeues in flight. It takes a fill only from
a waiting candidate and holds reset in the first cycle. Every other input is
free, responses included. The watched queue is any queue, chosen in the
first cycle. The table below gives what each proof shows.

===================================  =======================  ===============================
Proof                                Result                   Properties
===================================  =======================  ===============================
``formal/qtab/tracker_match.sby``    unbounded, k-induction   every response is matched or
                                     of length 3              logged as unmatched two cycles
                                                              after it arrives, and a match
                                                              names an outstanding dequeue
                                                              of the tag's generation and of
                                                              the response's queue
``formal/qtab/tracker_count.sby``    bounded, depth 16 from   at most four dequeues of the
                                     reset                    watched queue in flight
===================================  =======================  ===============================

Three helper invariants are proved with them: the one-hot entry select of a
response matches its tag, an expired entry is still outstanding or fenced,
and an untouched response snapshot equals its entry. The count proof leaves
the time-out deadlines free, which can only add behaviour. Its induction did
not close within the three minutes a proof may take, because counting 64
entries is hard for the solvers, so it is bounded. Both properties are also
asserted in the checker in every simulation (``a_response_answered``,
``a_match_outstanding``, ``a_four_in_flight`` and ``a_queue_at_most_four``).
``make formal`` took 22 s for the match proof and 115 s for the count proof
on a loaded 8-core machine.

