.. ============================================================================
.. interface.rst
.. Ports, timing, ordering rules and registers
.. ============================================================================

==============
1 Interface
==============

Vanikoro-HQoS schedules class queues onto Ethernet egress ports. The queue
manager reports every frame it stores with an enqueue event and carries out the
dequeue commands that the scheduler issues. The scheduler never sees frame
data. It keeps a count of frames and bytes per queue and the lengths of the
first four frames of every queue, and it chooses which queue sends next from a
four-level hierarchy of port, group, subscriber and class.

Every port of the block is synchronous to ``clk``. All inputs are sampled at
the rising edge of ``clk`` and all outputs change only after it.

1.1 Hierarchy
=============

The sizes below are parameters of ``vhq_top``. The default build has the full
sizes.

===================  =========  ===============================================
Parameter            Default    Meaning
===================  =========  ===============================================
``NUM_PORTS``        16         egress ports
``GROUPS_PER_PORT``  16         groups per port (group g is on port g / 16)
``NUM_SUBS``         2048       subscribers
``NUM_CLASSES``      8          class queues per subscriber (fixed)
``NUM_HEAPS``        8          heap engines
``HEAP_LEVELS``      5          heap levels (341 entries)
``GATES_EN``         1          time-aware gates built
``STATS_EN``         1          statistics counters built
===================  =========  ===============================================

Queue ``q`` belongs to subscriber ``q / 8`` and has class ``q % 8``. The group of
a subscriber, and so its port, is set in the subscriber configuration table.
Widths of the ports below are fixed and do not shrink in reduced builds. A
reduced build has ``NUM_SUBS * 8`` queues.

2 Ports
=======

The table below lists every port of ``vhq_top``.

=====================  =====  =======  =========================================
Port                   Dir    Width    Meaning
=====================  =====  =======  =========================================
``clk``                in     1        clock, 425 MHz
``rst_n``              in     1        reset, active low, asynchronous assert
``enq_valid``          in     1        enqueue event valid
``enq_ready``          out    1        enqueue event accepted
``enq_queue``          in     14       queue of the stored frame
``enq_length``         in     14       frame length in bytes
``deq_valid``          out    1        dequeue command valid
``deq_ready``          in     1        dequeue command accepted
``deq_queue``          out    14       queue to dequeue from
``deq_port``           out    4        egress port of the queue
``deq_tag``            out    7        tag to echo in the response
``rsp_valid``          in     1        queue-manager response valid (no ready)
``rsp_queue``          in     14       queue of the response
``rsp_tag``            in     7        tag of the dequeue command
``rsp_length_valid``   in     1        ``rsp_length`` is the length four behind
``rsp_length``         in     14       length of the frame four behind the head
``port_xoff``          in     16       per-port transmit off, level
``pfc_pause``          in     16 x 8   per-port, per-class pause, level
``tod_ns``             in     64       time of day in nanoseconds
``s_axi_aw*``          in     16       AXI4-Lite write address (``awvalid``,
                                       ``awready``, ``awaddr``)
``s_axi_w*``           in     32       AXI4-Lite write data (``wvalid``,
                                       ``wready``, ``wdata``, ``wstrb``)
``s_axi_b*``           out    2        AXI4-Lite write response (``bvalid``,
                                       ``bready``, ``bresp``)
``s_axi_ar*``          in     16       AXI4-Lite read address (``arvalid``,
                                       ``arready``, ``araddr``)
``s_axi_r*``           out    32       AXI4-Lite read data (``rvalid``,
                                       ``rready``, ``rdata``, ``rresp``)
``irq``                out    1        interrupt, level, active high
=====================  =====  =======  =========================================

``pfc_pause`` is a packed array ``[15:0][7:0]`` indexed by port, then class.
``port_xoff``, ``pfc_pause`` and ``tod_ns`` are already synchronous to ``clk``.
``tod_ns`` never decreases. It may step forward by any amount in one cycle,
as a PTP correction does. After a forward step a backlogged, allowed port is
decided again at once, and its wire time restarts from the new time. A
shaper bucket refills for the time the step skipped, up to its burst, and a
node held by the shaper returns once its bucket allows it at the new time.
A gate control list keeps its place in the cycle given by its base time and
cycle time, so after the step it runs in the cycle that holds the new time.
After a step of 2^16 ns or more the gates of a port that runs a list are
closed for N cycles from the first cycle in which ``tod_ns`` shows the new
time, and then follow the list again, including the window that the step
lands in (Gate unit, Section 1.4).

N = 8 + ceil((b(S) - b(C) + 1) / 2)

Here S is the step and C the cycle time of the list, both in ns, and b(x) is
the number of bits of x. The second term is 0 where b(S) is less than b(C),
and N is at most 40. A gated class whose window holds the new time, or opens
within N cycles of the step, starts within N + 8 cycles of the step. Every
other opening starts within 8 cycles, as Section 4.8 gives. A smaller step
leaves the windows in place, and an opening that the gate unit has not yet
filed at the new time can start late until its walker has caught up.

3 Transfers
===========

3.1 Enqueue
-----------

An enqueue event is transferred in a cycle in which ``enq_valid`` and
``enq_ready`` are both high. ``enq_valid`` must stay high with stable
``enq_queue`` and ``enq_length`` until the transfer. ``enq_ready`` is low while
the block is in reset, during the initialization sweep, and whenever the
event lane cannot take another event. A frame length outside 64 to 9,216 bytes
is accepted, counted with its true length, clamped into that range for
scheduling, and logged (cause ``LEN_INVALID``). An enqueue to a queue number at
or above ``NUM_SUBS * 8`` is accepted, dropped and logged (``QUEUE_RANGE``). An
enqueue that would overflow the packet count of its queue (65,535 frames) is
dropped and logged (``COUNT_OVERFLOW``).

3.2 Dequeue command
-------------------

The block issues one dequeue command per scheduled frame. ``deq_valid`` stays
high with a stable command until ``deq_ready`` is high. ``deq_port`` is the port
of the queue's group. ``deq_tag`` is ``{generation, index}`` of the block's
outstanding-dequeue tracker (64 entries). Commands of one queue are issued in
frame order. At most four commands of one queue are outstanding at any time,
where a command is outstanding from its transfer until its response is matched
or its time-out retires it. At most 64 commands are outstanding in all. While
the tracker is full, no decision is made.

3.3 Queue-manager response
--------------------------

The queue manager answers every dequeue command once, in a single cycle with
``rsp_valid`` high. It echoes the command's queue and tag. ``rsp_length_valid``
is high when, at the moment the queue manager carried out the dequeue, a frame
stood four places behind the dequeued frame in that queue, and ``rsp_length``
is then that frame's length. Responses of one queue come in command order.
Responses of different queues may come in any order. In normal operation a
response arrives within 24 cycles of its command.

A response is matched to its command by the tag alone and then checked against
the queue. The response is unmatched when its tag is not outstanding, when the
tag's generation bit differs from the outstanding command's, or when its queue
differs. An unmatched response is logged (``RSP_UNMATCHED``) and dropped, so it
never retires another command. A repeated response is unmatched because its
tag is no longer outstanding.

A command with no response after ``RSP_TIMEOUT`` cycles (reset value 1,024,
counted from its transfer, taken within 8 further cycles) is logged
(``RSP_TIMEOUT``) and retired. Its tracker index is not reused for one more
``RSP_TIMEOUT``, or until its late response arrives, so a late response is
unmatched. A response later than twice the time-out, or a repeat that arrives
after its index has been reused twice, is outside the protocol. If the block expected a length from it,
the head-cache slot is filled with ``RECONCILE_LEN`` so the queue keeps moving.
A late response to a retired command is then unmatched.

The block expects a length from a command exactly when the queue held more than
four frames (counted by the block, after earlier decisions) at its decision. A
response that carries a length that was not expected is matched and its length
is ignored, because the frame's own enqueue event has filled the slot. A
response that lacks an expected length is matched, logged (``RSP_LENGTH``) and
the slot is filled with ``RECONCILE_LEN``.

A burst of lost responses can fill the tracker for up to twice ``RSP_TIMEOUT``
cycles, because a timed-out index stays fenced for one more ``RSP_TIMEOUT``. Decisions for every port wait during that time. This is a limit of the
specification: one lost response holds one tracker entry only.

3.4 Pause and time of day
-------------------------

A port whose ``port_xoff`` is high receives no new decision from the second
cycle after ``port_xoff`` rises. A class is allowed on a port while its
``pfc_pause`` bit is low and, with ``GATES_EN``, while its gate is open. A
class whose pause bit has been high, or whose gate has been closed, for two
cycles is not served by a new decision on that port. A decision already taken
is issued as a command even if a pause rises meanwhile, and a command is never
withdrawn. A port without a gate control list, and every port of the build
without gates, has every gate open.

Decisions are not visible at the ports. The command of a decision is on
``deq_valid`` 3 or 4 cycles after the decision when ``deq_ready`` is high and
the tracker has a free entry, so under those conditions a port shows no
command from the sixth cycle after ``port_xoff`` rises, and the same count
holds for a class after its pause bit rises. A command that waits for
``deq_ready`` or for a tracker entry appears later, and an armed command of a
gated port appears at its opening (Section 4.8).

3.5 AXI4-Lite
-------------

The slave accepts one read and one write at a time, each independent of the
other. AW and W may arrive in either order or together. B and R may be held
off by the master for any time. An address that is not mapped answers
``SLVERR``, and a read of one returns zero. The register map is in Section 7.

4 Scheduling
============

4.1 Committed heads
-------------------

Every scheduling node (port, group, subscriber, class) keeps a committed head,
which names the queue and frame length it will send next. A head is chosen when
the node becomes backlogged or has just been served, and it stays fixed until
the node is served again. A newly arrived frame of higher priority therefore
waits for the frame already committed at its subscriber and group. A queue is
visible to the scheduler only while the length of its first frame is known
(its head-cache slot is valid).

4.2 Decisions
-------------

A decision serves one group's committed head. The block makes at most one
decision every two cycles. A decision is made as follows.

1. Among ports that are ready, the port with the earliest paced wire time is
   chosen. A port is ready when its ``port_xoff`` is low, its paced wire time is
   within its lead window (port configuration) of ``tod_ns``, and one of its
   groups can be chosen.
2. On that port, groups share by WF2Q+: among backlogged groups that are not
   blocked and whose start stamp has reached the port's virtual time, the one
   with the smallest (tier, finish) is chosen. When no group is eligible by
   start, the virtual time first jumps to the smallest start of the backlogged,
   unblocked groups. A group is blocked while the class of its committed head
   is not allowed. A group in its update pass (Section 4.3) cannot be chosen,
   but it takes part with the finish of its served head as its next start
   and as a lower bound of its next finish. While that bound has reached the
   virtual time and orders strictly before the key of the group that would
   be chosen, the port is not decided. The choice therefore stays the one
   WF2Q+ makes with the group's next head however soon the port is decided
   again, and such a port is decided no faster than that group's turnaround.
   That turnaround is the one of a group alone on its port when the finish
   of the next head, with its length rounded up to a power of two, still
   orders first, V has not moved in the last five cycles and no other group
   of the port is busy (Group and port stage datasheet, Section 1.6).
3. The port's paced wire time advances by ``(length + 20)`` byte times at the
   port's active rate. The wire time is computed at each decision, so a rate
   change takes effect at the next decision.
4. The dequeue command for the group's committed head is issued.

Stamps advance as ``finish = start + (length * recip_weight) >> 8``, where
``recip_weight`` is the node's 24-bit reciprocal weight (256 for a share of
one). A virtual time advances as ``V = max(V + length, smallest start of the
backlogged children)``. A node that becomes backlogged starts at
``max(last finish, V)``. Stamps and virtual times are 32 bits and compare by the
sign of their difference. V and the stored last finishes carry eight more
epoch bits, so an idle node whose last finish is over 2^31 behind V still
restarts at V.

4.3 Update pass
---------------

After a decision the served group cannot be chosen until its update pass
finishes. The pass re-stamps the served class, chooses the subscriber's next
head among its classes, moves the subscriber in the group's structure,
chooses the group's next head and re-stamps the group. One backlogged group,
or one backlogged subscriber alone in its group, must be decided at the line
rate of a 25 Gb/s port with 64-byte frames, which is one decision every
11.42 cycles, in DWRR and in WF2Q+ mode.

The pass ends when the group structure returns the group's next head to the
port stage. A group that is the only one of its ungated port can be chosen
again 2 cycles after that, and so can a group with others on its port under
the conditions of Section 4.2. Otherwise it can be chosen at most 11 cycles
after that, when its port is ready and it is eligible and
first in the order of Section 4.2 (Group and port stage datasheet, Section
1.6). A lone group measures 11.36 cycles from decision to decision in DWRR
mode (``make run-top_line_rate_group.1``) and 11.13 in WF2Q+ mode
(``make run-top_heap_back_to_back.1``).

A pass that meets no other traffic ends 9 cycles after its decision in a
DWRR group and 10 cycles after it in a heap group. Under load its SERVED
record can wait at the places in the table below. The first six rows add
their time to a pass once each, and a scrub slot met again during a longer
wait falls within the time of the operation ahead. The last row covers every
other wait, which is spent behind an operation that goes ahead of the
record.

===========================  =============================================  ==========
Place                        Wait                                           Longest
===========================  =============================================  ==========
Class selector input buffer  the next decision-lane cycle                   1 cycle
Class selector input buffer  its subscriber in stages 1 to 3                3 cycles
Class selector parking slot  its own view, when the look-ahead does not     8 cycles
                             hold the next frame
DWRR engine                  an operation not answered in stage 1           5 cycles
DWRR engine                  the scrub slot, one issue cycle in 16          1 cycle
Heap engine                  the roots settling after the last move of a    9 cycles
                             waiting child, and the choice made again
Every queue on the way       one operation ahead                            7 cycles
===========================  =============================================  ==========

No operation ahead holds the record for more than 7 cycles. An operation
of the record's own group holds it in the DWRR engine for at most six stages
and the issue after its write-back, and any other issue ahead of it takes one
cycle. A heap pass writes the row of its transfer lane within 7 cycles, and
a record waits in the port stage's input buffer at most 5 cycles for an
earlier record of its own group. The operations counted (R) are the records
that the class selector sends to the group structures and the records that
the port stage takes, other than the pass's own, and the DWRR walk steps and
heap transfer passes that issue, all while the pass runs.

The pass therefore ends within 31 + 7R cycles of its decision (27 + 7R in a
DWRR group), and the group can be chosen again within 42 + 7R cycles, when
the conditions below hold from the decision to the end of the pass.

* No migration and no rebuild runs. The router holds a moving group's
  records, and the fifth record of a group being rebuilt stalls its input
  for every group until the rebuild ends.
* No refile of a quantum commit runs. Its steps issue in the DWRR engine
  ahead of every event.
* The served subscriber has shaper profile 0. A record of a shaped
  subscriber also waits for the shaper's answer, which comes about 10
  cycles after the decision is charged.
* The queue table takes every decision in the cycle it is offered. A
  decision held by ``deq_ready``, by a full tracker or by a queue with four
  commands outstanding holds its view, and a parked record waits for its
  view without a bound.

R has no bound of its own. The class selector's output queue, the router's
heap registers, the DWRR engine's parking slots and output queue and the
port stage's input buffer each hold records of any group, and a record
queues behind whatever is ahead of it there. In a heap group R also counts
the moves of every waiting child that crosses V' at its served record, up
to the 340 other children of the engine. The checker ``vhq_port_pass_chk``
asserts 31 + 7R on every pass that meets the conditions, in either mode.

The table below gives, for each run, the passes held to the bound, the
longest of them with its R and the checker's bound, and the largest R of
any pass.

==========================  ======  ========  ==  =====  ======  =====================================
Test                        Passes  Longest   R   Bound  Most R  Make target
                                    (cycles)
==========================  ======  ========  ==  =====  ======  =====================================
``top_uc1_mixed_ci``        28,378  25        25  206    27      ``make run-top_uc1_mixed_ci.1``
``top_uc1_dwrr_rate_ci``    28,379  16        14  129    18      ``make run-top_uc1_dwrr_rate_ci.1``
``top_line_rate_group``     10,240  19        0   31     1       ``make run-top_line_rate_group.1``
``top_heap_back_to_back``   960     33        15  136    15      ``make run-top_heap_back_to_back.1``
``top_uc3_six_ports``       1,539   19        9   94     10      ``make run-top_uc3_six_ports.1``
``top_gate_opening_burst``  5,170   23        22  185    27      ``make run-top_gate_opening_burst.1``
``top_uc3_gate_fit``        2       15        0   31     0       ``make run-top_uc3_gate_fit.1``
==========================  ======  ========  ==  =====  ======  =====================================

4.4 Timing of a decision
------------------------

The dequeue command of a decision leaves within 6 cycles of the cycle in which
its port became ready, when no other port is ready in that time and
``deq_ready`` does not hold it. Ready ports share one decision every two
cycles. A head becomes visible
to the scheduler within 8 cycles of the enqueue or response that made its
length known. Paced wire times are kept in picoseconds, so the byte times of
all four rates are exact. A port that has been idle paces its next frame from
``tod_ns``. Ties in (tier, finish) among a port's groups or a subscriber's
classes, and in strict priority, go to the lower child number. In a heap
group the order among children tied in (tier, finish) is free, because a heap
engine keeps the left operand of each minimum, which is a position in its
tree and not a child number.

4.5 Classes
-----------

Classes 0 and 1 have strict priority, in that order, over classes 2 to 7,
which share by WF2Q+ with the subscriber's virtual time and the reciprocal
weights of the subscriber's class profile. Service of class 0 or 1 does not
advance the subscriber's virtual time. A subscriber's head is chosen among
its classes that are allowed on its port, and among all its backlogged classes
only when none of them is allowed.

A committed head whose class is no longer allowed is an exception to the
committed-head rule. Its group is skipped, and when the group has backlog in
an allowed class, the subscriber is re-headed among its allowed classes or,
when it has none, deferred, and the group takes its next subscriber. A
deferred subscriber is restored when its port's allowed classes grow. A node
that returns from a deferral or a block starts at ``max(start, V)``.

A class stays backlogged through the decision of its queue's last frame
when the queue table reads the next frame's enqueue before it reads that
decision, and the next frame is then stamped from the class's last finish.
An enqueue read after the decision starts a new backlog at
``max(last finish, V)``. The queue table reads a decision in the cycle in
which it writes the command into its dequeue FIFO, one cycle before
``deq_valid`` when that FIFO is empty, and an enqueue of the same queue
that is transferred while the decision waits for that read is read after
it. An enqueue transferred in or after the second cycle before the command
first shows on ``deq_valid`` therefore always starts a new backlog.

4.6 Subscribers
---------------

Every group is served by deficit round robin (Shreedhar and Varghese). A
subscriber reaching the front of its group's ring is credited its quantum once
per round. It stays the group's head while its deficit covers its next frame
and then moves to the tail with the remainder. Its deficit is cleared when it
goes idle. A subscriber is idle when none of its queues has a visible head,
which includes a queue whose head length is still awaited or which has four
commands outstanding. A quantum below the frame size delays no decision with
empty rounds. A quantum of zero is taken as one byte.

A subscriber deferred in a DWRR group (Section 4.5) leaves the group's ring
and its deficit is dropped. Its restore is handled as a subscriber that has
just become backlogged: it is credited its quantum when it next reaches the
front of the ring, and in a group with no other backlogged subscriber it
becomes the head at once with a deficit of one quantum. A restore therefore
starts a new visit, also when no other subscriber was served while the
subscriber was deferred.

A group in WF2Q+ mode is served by a heap engine instead: among its
backlogged subscribers whose start has reached the group's virtual time at
the moment of the choice, the one with the smallest (tier, finish) is chosen,
with the stamps and virtual-time rules of Section 4.2 and subscriber weights
from the subscriber configuration. A group takes the mode of its active
configuration row when it is idle, and a group set to WF2Q+ is bound to a
free engine then. Section 7.8 gives the binding rules, including a group
that finds no engine free.

4.7 Fairness bounds
-------------------

These bounds are what the testbench checks. The WF2Q+ bound assumes that the
shares (256 / ``recip_weight``) of the children sum to one, and it
holds while every child of the parent stays backlogged, as in use case 1. A
child that idles and returns while its siblings stay backlogged can trail
the GPS reference by more, because the virtual time advances by the bytes
sent while the GPS virtual time advances faster with fewer children active.
With shares that sum to less than one, each backlogged child still receives
at least its own share of the parent's rate, but the GPS reference, which
divides the whole rate among the backlogged children, can lead it by more
than the bound.

============  ===============================================================
Level         Bound
============  ===============================================================
WF2Q+         each child's service stays within one maximum frame, plus the
              stamp rounding of one byte time per frame, of a GPS fluid
              reference with the same weights over the same backlog
DWRR          each child's service over any whole number of rounds stays
              within one quantum plus one maximum frame of its share
Strict        no frame of a lower class is committed while a higher class of
              the same subscriber had a visible head when the choice was made
============  ===============================================================

4.8 Tiers, gates and heap groups
--------------------------------

The rules below bind the shaper, the gate unit, the group structures and
the port stage, and the test plan holds their cases.

* Committed traffic goes before excess traffic at every level. Each tier has
  its own start test, and an excess child is served only when no servable
  committed child is backlogged, including a committed child that is not yet
  eligible by start.
* A gated frame may start only if its wire time plus the port's transmit
  latency ends before its class closes. A head that fails this fit blocks its
  class in its own group until the class window changes, so its group leaves
  the choice and a reselect excludes the class. It never holds its port's
  earliest wire time. A port that runs a gate control list is decided only
  when its wire is free, without its lead window, except for a command armed
  during the lead of an opening, which issues at the opening (the port
  stage's datasheet, Section 1.8).
* A gated class starts within 8 cycles of its opening when up to six ports
  open at one instant, provided that ``GATE_LEAD`` is at least the wire time
  of the longest frame of any class open before the opening, or that those
  classes close at least that long before it. When seven to sixteen ports open
  together, each port beyond the sixth starts one cycle later than the one
  before it, so the k-th port starts within 8 + (k - 6) cycles and the
  sixteenth within 18 (42.4 ns). A start is counted from the first cycle in
  which ``tod_ns`` + ``TX_LATENCY_NS`` has reached the opening to the first
  cycle in which ``deq_valid`` shows the class's first command, with
  ``deq_ready`` high. ``make run-top_uc3_six_ports.1`` and
  ``make run-top_uc3_sixteen_ports.1`` measure these starts.
* A node that returns from the timing wheel, a deferral or a block starts at
  ``max(start, V)``, compared with the epoch bits, and is re-stamped before it
  is inserted or compared.
* A heap group chooses the smallest finish among the children whose start has
  reached V at the moment of the choice, however many children became eligible
  at once.
* A DWRR group delays no decision because of small quanta, also when one
  subscriber can send in every round while the others need many rounds.

5 Reset and initialization
==========================

``rst_n`` clears every register of the block at once. Its release is
synchronized inside the block and takes effect two cycles later. While reset is
asserted, ``enq_ready``, ``deq_valid``, ``irq`` and every AXI valid and ready
output are low, and no input is taken.

After the release, the block clears every state RAM, one row per cycle of the
deepest RAM (4,352 cycles at full size, the shaper's element RAM).
``STATUS.INIT_DONE`` then rises and ``enq_ready`` may rise. During the sweep, direct registers can be read and
written from the first cycle after the release, and indirect table accesses
report busy. Responses that arrive before ``INIT_DONE`` are ignored. The queue
manager must be reset with the block, because every command outstanding at
reset is forgotten, and a response to one that arrives after ``INIT_DONE`` is
unmatched.

After reset every configuration table holds zero, ``CTRL.SCHED_ENABLE`` is
low, and no decision is made. Software writes the shadow configuration,
commits it, and sets ``SCHED_ENABLE``. Enqueues are taken from ``INIT_DONE``
on, whatever the configuration, and their frames are scheduled with the
configuration that is active when ``SCHED_ENABLE`` rises.

A subscriber is filed in a group from its first frame on, with the
configuration active at that time, and a commit that gives a backlogged
subscriber another group moves it there before the commit's done bit
rises (reconfiguration datasheet, Section 2). From the done bit on, every
decision for the subscriber names its new group and that group's port. A
decision made before the done bit ends on the port of the group that made
it. This holds in every order of enqueues, commits and ``SCHED_ENABLE``.

6 Ordering where requests meet
==============================

The table below gives the outcome wherever two requests can meet on one
address or resource in the same cycle.

=============================================  ================================
Requests                                       Outcome
=============================================  ================================
Response, decision and enqueue on one queue    taken in that order: the
                                               response first, then the
                                               decision, then the enqueue
Two responses with one tag                     the first matches, the second is
                                               unmatched and logged
AXI read and write of one register             the read returns the value from
                                               before the write when its
                                               address is taken no later than
                                               the write's address and data
Commit against decisions in flight             a decision uses the bank that
                                               was active in the cycle its
                                               group was chosen, to its end
Write of a shadow row during a commit          held until the commit ends
Late indirect answer and a later access        the later access ends only with
                                               its own answer, and the late
                                               answer is dropped and counted in
                                               ``IND_STALE``
Access to a unit that still owes a late        sent in the cycle after that
answer                                         answer arrives, and the wait
                                               counts toward its 256-cycle
                                               time-out
=============================================  ================================

7 Registers
===========

.. include:: registers.rst
