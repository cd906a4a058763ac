.. ============================================================================
.. csel.rst
.. Class selector datasheet
.. ============================================================================

==================
1 Class selector
==================

The class selector (``vhq_csel``) keeps one class row per subscriber and
chooses the committed head of every subscriber from its eight class queues.
Classes 0 and 1 are strict priority, in that order, over classes 2 to 7, which
share the subscriber by WF2Q+ with a virtual time of their own. The row is
read, updated and written back by a six-stage pipeline that takes one record
per cycle. Decision-lane cycles carry served records and reselects, and
event-lane cycles carry activations, restores of deferred subscribers, the
shaper's subscriber returns and table accesses. Served records of the
head-choice loop also take event-lane cycles that no event source claims.
Every served record leaves with the shaper's answer for its decision
(section 1.7).

1.1 Class row
=============

The class row is held in one ``vhq_ram_1r1w`` of ``NUM_SUBS`` rows and 720
bits (``class_row_t`` in ``vhq_csel_pkg``). The RAM clears every row after
reset, so every subscriber starts idle with all stamps and its virtual time at
zero. Extended stamps carry an 8-bit epoch above the 32-bit value.

The table below gives the fields from the most significant bit down.

=====================  =========  =====================================================
Field                  Bits       Contents
=====================  =========  =====================================================
``head_seq[7:0]``      719:704    frame number of each class head, modulo 4
``fair[5:0]``          703:272    start (32) and extended finish (40) of classes 7 to 2
``deferred``           271        subscriber has left its group until a class is allowed
``listed``             270        subscriber has an entry in a deferred list
``announced``          269:262    class has a head announced by the queue table
``head_length[7:0]``   261:150    head length of each class, valid while announced
``vtime``              149:110    subscriber virtual time, extended
``head``               109:80     committed head (``head_t``)
``sub.start``          79:40      subscriber start, extended
``sub.finish``         39:0       subscriber finish, extended
=====================  =========  =====================================================

Shared class ``c`` is held in ``fair[c - 2]``, at bits ``272 + 72 (c - 2)``
upwards, with the finish in the low 40 bits. Class starts have no epoch,
because the start of a backlogged class lies within 2^30 of the virtual time.

1.2 Stamping rules
==================

A finish is ``start + ((length * recip_weight) >> 8)``. The reciprocal is
256 divided by the class's share of the subscriber, so the largest product
(9,216 bytes at a reciprocal of 2^24 - 1) stays below 2^30. Class reciprocals
come from the sixteen class profiles, ``reconf_class_profile[bank][profile]``,
where the profile number is a field of the subscriber configuration.
Subscriber reciprocals come from the subscriber configuration. Both are read
in the bank that the record carries. An activation and a restore carry
``active_bank`` as sampled in the cycle the record is taken.

The table below gives the effect of each record on the row.

===============  ==============================================================
Record           Effect
===============  ==============================================================
Served           The served class takes the head length from the view. A shared
                 class that still has a valid head is re-stamped with start =
                 old finish. A class without a valid head is no longer
                 announced and keeps its last finish. V is updated with the
                 served length when a shared class was served, and with zero
                 otherwise. The next head is always chosen.
Activation       A class that was not announced is announced with the given
                 length. A shared class starts at max(last finish, V) by the
                 epoch test. V is updated with zero. A head is chosen only when
                 the subscriber had none or is deferred. An activation of a
                 class that is already announced changes nothing else.
Reselect         A head is chosen among the classes of the record's mask that
                 the port still allows, or among all that the port allows
                 when none of those is announced. When there is none, the
                 committed head is kept and the subscriber is deferred.
Restore          V is updated with zero. A deferred subscriber takes a head
                 among its allowed classes, and any other subscriber is left
                 as it is.
===============  ==============================================================

Every served record advances ``head_seq`` of its class by one, and an
activation that announces a class sets it from the ``head_seq`` of the
class's look-ahead.

The subscriber virtual time is updated as V = max(V + L, smallest start of an
announced shared class that the port allows). When no such class has a start
at or behind V + L, V jumps to the smallest of their starts at once. This
covers a lone class that re-activates above V, which would otherwise never
become eligible. Strict-priority service does not advance V, because classes
0 and 1 take no part in the fair share.

A blocked class (announced but not allowed on the port) takes no part in the
jump, so it cannot hold V back while its siblings are served. Every record
also moves each blocked shared class whose start is behind V up to V, and
adds the same amount to its finish. The class stamped by the record itself is
left alone. A class therefore returns from a block at max(start, V), lagging V
by at most the advance of the last record, and its start never falls 2^31
behind V. These are the fixes of R2-2 and R2-3 in the design review.

The activation test compares the 40-bit extended last finish with the
extended V. A finish from an older epoch is therefore always behind V, even
when its 32-bit value is more than 2^31 behind and would compare as ahead. The
epoch of V and of every finish follows the carry out of its 32-bit value. A
jump of V takes the epoch of V plus one when the 32-bit start is below the
32-bit V.

When the new head is valid, the subscriber stamps follow it. After a served
record or an activation the subscriber start becomes its old finish, and the
finish is start + head length times the subscriber reciprocal. After a
reselect, and when a deferred subscriber returns, the start is kept and the
finish is recomputed from the new head length. The start sent on an
activation is therefore the subscriber's last finish, and the group structure
takes the maximum with its own virtual time. This is also how a subscriber
that returns from a deferral is re-stamped.

1.3 Head choice
===============

The candidate set is the announced classes that are allowed on the
subscriber's port (``port_csel_allowed[group / 16]``). When no announced class
is allowed, every announced class is a candidate. A reselect, a restore and
the activation of a deferred subscriber never fall back to blocked classes.
A served record uses the port it carries, and every other record uses the
port of the configured group.

Class 0 is chosen when it is a candidate, then class 1. Otherwise the shared
candidates whose start is at or behind the updated V are eligible, and the
eligible class with the smallest finish is chosen. When V jumps, every class
whose start equals the new V is eligible, not only the lowest of them. When
blocking leaves no eligible candidate, the candidate with the smallest finish
is chosen. Equal finishes go to the lower class. All stamps are compared by the sign of their
32-bit difference, and the fifteen pairs of starts and of finishes are
compared in parallel.

1.4 Deferred subscribers
========================

A reselect that finds no allowed class defers the subscriber. The selector
answers with an invalid ``SUB_EV_RESELECT`` head, the group structure removes
the subscriber, and the row keeps its blocked head with ``deferred`` set. The
subscriber is appended to the deferred list of its port unless it is already
listed. The announced classes do not change, so a deferral or a restore sends
no backlog pulse, and the port stage's per-(group, class) counts keep the
classes of a deferred subscriber.

Each port keeps a list in flops (head, tail, count and the entries left to
walk). The links are held in a ``vhq_ram_1r1w`` of ``NUM_SUBS`` rows of 11
bits, one per subscriber, and a link is written when an entry is appended
behind the tail. A deferred subscriber returns in one of two ways:

* a walk of its port's list, started when a bit of that port's
  ``port_csel_allowed`` rises;
* an activation that finds it deferred.

A walk pops the entries that are in the list when the rise is seen, one per
event-lane slot, and issues a restore record for each. Ports with a walk in
progress take turns. A restore of a deferred subscriber that finds an allowed
class sends ``SUB_EV_ACTIVATE`` with the new head and clears ``deferred``. One
that finds none is appended again, behind the entries of the current walk, and
waits for the next rise. An activation of a deferred subscriber that finds an
allowed class returns it in the same way, and otherwise leaves it deferred.

The ``listed`` bit is cleared only when a walk pops the entry. A subscriber
that returned by an activation therefore keeps a stale entry, which the walk
drops with no output, and a subscriber deferred again before that is not
appended a second time. No subscriber is ever in a list twice, and none is
announced twice to its group.

The rise is detected one cycle after the mask changes. An append lands one
cycle after the stage-4 decision that read the mask, so a walk always counts
every subscriber whose decision missed the new class. A walk of ``n`` entries
takes at least ``n`` event-lane slots, and longer while activations and table
accesses share the lane.

1.5 Head-choice loop
====================

The port stage sends each decision on ``port_csel_serve`` (a loop record),
and the queue table sends the view of the same decision later on
``qtab_csel_event``, with the frames behind every class head on
``qtab_csel_ahead``. Every view is written into the look-ahead RAM (a
``vhq_ram_1r1w`` of ``NUM_SUBS`` rows of 408 bits) in the cycle it is taken,
without the class-row pipeline. A loop record reads the look-ahead row with
the class row in stage 0. In stage 1 it proceeds with the frame behind its
served head as the next head of the class when all of the following hold:

* no view of an earlier decision of its group was owed when it was taken;
* the look-ahead ``head_seq`` of the class equals the row's ``head_seq``;
* ``ahead[0]`` of the class is valid;
* the view shows at most two dequeues of the queue in flight;
* the look-ahead row has no uncorrectable error.

The queue table also announces every frame enqueued behind a head that is
alone in its queue (``qtab_csel_look``), and the head of every enqueue that
activates its queue, marked ``lone`` with no frame behind it. The
announcement replaces its class in the subscriber's look-ahead row, so the
first decision of a backlog, which no view has preceded, proceeds as well. It
reads the row in a cycle without a loop record and writes it two cycles
later, or later still while views take the write port. It is dropped when a
view of the same subscriber is taken before the write or when its read finds
an error, and a later announcement replaces one that waits for its read. The
row then never holds an announcement older than a view of its subscriber.

A loop record also proceeds when the same checks pass except that
``ahead[0]`` is invalid and ``lone`` is set, which the queue table sets in a
view for a head with no frame behind it when the view is taken in its first
cycle out of the queue table's FIFO, and in the announcement of an enqueue
that activates its queue. The record is then applied with its class emptied,
as the normal end of a backlog. The queue table reads no enqueue of the queue
between the decision's arrival there and its read (queue table datasheet,
Section 1.2), and it sends a notice (``qtab_csel_look`` with ``notice`` set)
for every enqueue in the cycle after its read, three cycles ahead of any
announcement. The record therefore parks instead when any of the following
holds, because an enqueue read before the decision may still add a frame:

* a notice of the class arrived in the last three cycles or in this one;
* an announcement of the class is pending, being merged or was written after
  the row was read;
* an announcement of the subscriber was dropped since its last view, which
  a doubt bit per subscriber (in flops) records;
* all four emptied slots are held.

An emptied record holds one of four emptied slots until its own view, which
is the next view of its group. That view never shows a head in the class
(``vhq_csel_chk`` asserts it), and a frame enqueued later comes in as an
activation. A view taken while an announcement of its subscriber is
pending is written with ``lone`` cleared for that class, and an
announcement write waits for a cycle without a view write. A pending
announcement is read no earlier than the cycle in which the one before it is
written, and its merge then takes the row from that write. Loop records
leave it the read port in event-lane cycles.

A record that proceeds with a frame is applied as a served record whose view
holds that frame for its class, and its view later only refreshes the
look-ahead. Any
other record parks in one of four slots and keeps its output-queue entry. A
parked record is completed by its own view, which enters the pipeline as a
served record of the queue table would. A record that parked because an
earlier view of its group was owed reads the look-ahead again once that view
is in, unless its own view comes first. A record enters stage 0 in cycle s0
and its head leaves six cycles later when it proceeds and its answer is in,
as for any served record.

A lone group whose every decision empties its subscriber therefore closes
the loop without a view, because each head it serves came by an activation
marked lone. Its decision rate is then set by the group structure, and the
rates measured by ``make run-top_vheap_one_returns.1``,
``run-top_vheap_lone_pair.1`` and ``run-top_loop_empty_dwrr.1`` are listed
with the known issues in the README.

Loop records are taken into an input buffer of eight records, and
``port_csel_serve_ready`` is low only while the buffer is full (and before
the class rows are cleared). The record offered by the port counts as the
youngest entry of the buffer. The oldest entry whose subscriber is clear
(not in stages 1 to 3 and not having its look-ahead row written) and that has
no older entry of its own group enters stage 0 when an output-queue entry and
a parking slot are free. An entry that passes an older entry needs two free
parking slots, because its view queues behind the view of the older entry,
which waits while that entry is buffered. Parked records that passed it
would otherwise fill the slots and keep the older entry out for good. A loop
record therefore waits behind a record of another group only for a parking
slot, records of one group keep their order, and an offered record with
nothing ahead of it goes straight to stage 0. A subscriber hazard or full
parking slots hold the buffer, not the port's decision register, and
the views that wait for a held record do not hold the queue table's
commands.

Each group counts the loop records that have entered stage 0 and whose view
has not been taken (two bits a group). Views of one group arrive in decision
order, so the view of a parked record is found by counting. A view waits
while a loop record of its group is in stage 1, where it may still park,
and while a record of its group is about to enter stage 0. A view of a
group that owes no view while a record of the group is buffered is the view
of that record, and it waits until the record has entered. A
``SUB_EV_SERVED`` record for a group that owes no view and has none
buffered is a served record with its own view, which is how the queue
table's records are taken when ``port_csel_serve`` is not driven.

The table below gives the order in which a cycle is granted. A decision-lane
cycle alternates served records and reselects when both wait.

==============================  ============================================
Source                          Cycles
==============================  ============================================
served record of the queue      decision lane
table, no view owed
view that completes a parked    decision lane, or an event-lane cycle that no
record                          event source claims
parked record that tries again  as above, after a completing view
loop record                     as above, after both
view that only refreshes        any cycle, without a pipeline slot
==============================  ============================================

A loop record whose look-ahead row has an uncorrectable error parks. Read
errors of the look-ahead RAM are logged as RAM 2 (section 1.10).

1.6 Outputs
===========

Every served record and every reselect produces one ``csel_dwrr_head`` record.
An activation produces one when the subscriber had no committed head or
returns from a deferral, and a restore produces one when the subscriber
returns. A shaper return produces one as section 1.7 gives, and an activation
of a shaped subscriber produces none. The table below gives the contents by
kind.

===================  ==========================================  ================================
Kind                 ``decide``                                  ``head``
===================  ==========================================  ================================
``SUB_EV_SERVED``    copied from the served record               next head, invalid when no
                                                                 class has a valid head
``SUB_EV_ACTIVATE``  copied, with group and port from the        the chosen head
                     configuration and ``cfg_bank`` from
                     ``active_bank`` (a restore carries the
                     class and length of the new head)
``SUB_EV_RESELECT``  group, port, sub and bank of the reselect,  new head, invalid for a deferral
                     with class and length of the new head
``SUB_EV_REKEY``     group and port from the configuration,      the committed head, in tier
                     class and length of the committed head      committed
===================  ==========================================  ================================

``head.tier`` is the tier of the subscriber's last answer, and ``shaped`` is
set only on the served record whose answer was shaped. The unshaped return's
activation carries the tier of the return in ``head.tier`` and in
``decide.tier``.

Every record also carries the subscriber stamps (32-bit values), and the
quantum and quantum reciprocal from the subscriber configuration. A record
with an invalid head repeats the stamps of the row unchanged.

A ``csel_port_backlog`` pulse reports every change of an announced bit with
the group, the class and the direction. The group is the served record's group
for a served record and the configured group for an activation. At most one
change is reported per cycle, so the port stage takes it without a ready.

1.7 Shaping
===========

The shaper answers every decision in decision order on
``shaper_csel_answer`` (valid only, no ready), and the selector pairs each
served record with the answer of its decision before the record leaves. The
pairing takes place in an output register behind the output queue, so the
row update, the head choice and the stamps are finished while the answer is
still on its way, and only the leaving record waits for it. A head leaves one
cycle after both the record and its answer have reached the register stage.
An answer that arrives in the cycle its record reaches the register stage is
taken at once, without a slot.

Answers wait in 16 slots. Records of one group leave in decision order, but a
parked loop record, or a loop record held in the input buffer, lets records
of other groups pass it, so a record takes the oldest answer held for its own
group. Each slot counts the older answers of
its group, and the one with none ahead is taken. An answer is held from its
arrival until its record leaves the output queue, and at most 16 records are
taken and not yet paired (eight in the input buffer and eight holding
output-queue entries), so the slots never fill. A record in the output
register has already taken its answer. The unit tests held at most nine. In
the block a decision is charged when the queue table takes it, one cycle or
more after the selector. An answer that the shaper worked out ahead, when the
head was sent to the group structure, follows one cycle after the charge and
is held before the record reaches the register stage. An answer worked out
at the charge follows about 10 cycles after it, so the head of a record that
proceeds waits about five cycles. The checker counts each cycle in which a
served record of a shaped subscriber waits at the register stage
(``c_served_waits_answer``).

A served record of a subscriber whose configuration has shaper profile 0 does
not wait, because its answer is known: the subscriber is unshaped and in the
committed tier. Its head leaves with the committed tier and clears the
excess bit. The answer still arrives and is dropped. The record takes the
oldest held answer of its group when there is one, and otherwise its group
counts one answer to drop (four bits a group), which is the next answer of
that group to arrive, because answers and records of one group keep decision
order. A record that waits for its answer does not take an arriving answer
while its group has answers to drop. The port stage holds a group with a
shaper profile until the answers of its decisions are in, so the group mark
still comes before the next decision of the group (port stage datasheet,
section 1.7). Records of subscribers with a shaper profile still wait for
their answers.

The selector keeps two bits per subscriber in flops: shaped, set from a
shaped answer until the unshaped return, and excess, the tier of the last
charge. Both are read and written as records leave the register stage, so
every record sees the state left by the records ahead of it. The effect of
each record is given below.

======================  ============================================================
Record                  Effect at the output
======================  ============================================================
Served, answer          ``head.tier`` and excess from the answer
committed or excess
Served, answer shaped   ``shaped`` set on the record and in the subscriber's state,
                        so the group structure leaves the subscriber out
Activation, restore     ``head.tier`` from excess. The activation of a shaped
                        subscriber is not sent, and the subscriber keeps the head
                        chosen for it
Reselect                ``head.tier`` from excess
Unshaped return         shaped cleared and excess set from the return's tier. An
                        activation in that tier is sent when the subscriber was
                        shaped, holds a head and is not deferred
Committed return        a re-key is sent when the subscriber is not shaped, holds a
                        head, is not deferred and is in the excess tier, which is
                        then cleared. Otherwise nothing is sent
======================  ============================================================

A committed return that sends nothing is still applied. A subscriber without
a head or deferred has its excess bit cleared and rejoins in the committed
tier, one already committed is left as it is, and a shaped one rejoins in
the tier of its own unshaped return. The selector counts these returns in
``csel_csr_rekeys`` (32 bits, saturating), which ``REKEYS`` adds to the
re-keys of the group structures (register map, Section 7.14).

Subscriber returns arrive on ``shaper_csel_return`` (valid/ready) and are
held in a register, so that the subscriber compares start from a flop, and
the stream is ready while the register is empty. A held return enters the
pipeline as an event-lane source, in turn with activations, table accesses
and restores. It waits while an answer of the same subscriber is held, so
the record that answer belongs to leaves first. A return is applied to the
row as a restore is, so V is updated with zero and blocked classes behind V
are moved up to it. An unshaped subscriber that holds a head is re-headed
among all its announced classes, as an activation would be, because classes
announced while it was shaped took no part in the choice. Its start is kept
and its finish recomputed from the new head. The group structure starts it at
max(start, V) from its own last stamp with the epoch bits, as for any
activation. A return always sends an entry into the output queue, which only
updates the subscriber's state when nothing is sent.

A subscriber that goes idle while shaped is not activated twice. An
activation before the return chooses a head and sends nothing, and the return
then activates the subscriber once. A return that finds no head only clears
the mark, and the next activation is sent as usual.

1.8 Pipeline and timing
=======================

The table below lists the pipeline stages.

=====  ==================================================================
Stage  Work
=====  ==================================================================
0      lane and hazard check, arbitration, row, look-ahead and configuration
       reads
1      RAM read data, configuration data, class reciprocal select, look-ahead
       check of a loop record, head lengths of the multiplies, V + L, lag of
       each class behind V
2      class update, activation start, first multiply stage, blocked-class
       starts and finishes
3      multiply sums, start order, start against V + L
4      finish order, V jump, head choice, deferral decision
5      row write, head into the output queue, backlog pulse, list append
6      answer paired, tier and shaped mark written, output register
=====  ==================================================================

The stages are divided among the modules below.

=====================  ==============================================================
Module                 Contents
=====================  ==============================================================
``vhq_csel``           class-row RAM, stage 0, stage-1 and stage-5 registers, table
                       access, error log
``vhq_csel_stamp``     stage-1 work on the row, stages 2 and 3, class and subscriber
                       multiplies
``vhq_csel_choose``    stage 4 (``choose_class`` of ``vhq_csel_pkg`` is the head choice)
``vhq_csel_outq``      output queue and its reservations
``vhq_csel_shape``     answer slots, subscriber shaping state and output register
``vhq_csel_defer``     deferred lists and walks, views owed per group, parking slots,
                       look-ahead RAM and the stage-1 check of a loop record
``vhq_tstamp``         two-stage multiply, shared with the port stage
=====================  ==============================================================

Stage 2 multiplies the stamped class and all eight possible subscriber heads
in parallel, so the head choice in stage 4 needs no multiply after it. Each
multiply splits the 24-bit reciprocal into two 12-bit halves, so that one
stage holds the partial products and the next a single three-input add.

Each source waits for its own lane. In the decision lane, served records and
reselects alternate when both are waiting. In the event lane, activations,
table accesses, restores and shaper returns are served in turn after the one
granted last.
The row is written in stage 5, and a read of the same row in that cycle
returns the old data. Stage 1 therefore takes the row from the stage-5 write
when it is the same subscriber, and from the write of the cycle before when
the record read the RAM in that cycle. A record whose subscriber is in stages
1 to 3 stalls, so two records of one subscriber enter at least four cycles
apart. An indirect table access stalls while its row is anywhere in stages 1
to 5 and is never forwarded to. The group lock keeps served records and
reselects of one subscriber apart, so the stall is seen only when an
activation or a restore meets another record of its own subscriber.

Output records pass through an 8-entry queue that is bypassed when empty, and
then through the output register of section 1.7. A record that can produce a
head reserves an entry when it is taken, and the reservation is returned by an
activation or a restore that sends nothing. When ``csel_dwrr_head_ready`` is
held low, the selector stops taking records once eight are reserved.

The table below gives the timing measured in the unit testbench.

=============================================  ===========
Figure                                         Value
=============================================  ===========
record taken to ``csel_dwrr_head_valid``,      6 cycles
answer already in
records taken, both lanes busy                 1 per cycle
records taken per lane                         1 per 2 cycles
=============================================  ===========

The row leaves the RAM early in stage 1, so the work that needs only the
row and the record is done there: the head length of every multiply lane,
V + L and the distance of each class start behind V. Each subscriber lane
registers its own copy of the subscriber reciprocal, cleared while its class
has no head, so that no register drives all eight multipliers.

Synthesis of the full-size unit at the slow corner
(``make synth-unit UNIT=vhq_csel FLIST=rtl/vhq_csel.f``) gives the figures
below. The netlist slacks take an ideal clock and wires by fan-out. They are
pessimistic and serve to rank paths.

=============================================  ============
Figure                                         Value
=============================================  ============
WNS, estimate                                  16 ps
WNS, netlist                                   -195 ps
TNS, netlist                                   -33,267 ps
worst multiply path, netlist                   70 ps
cells                                          86,391
registers                                      14,907
area                                           109,539 um2
=============================================  ============

Before the stage-1 work was added, the same target gave -2 ps by the
estimate, and the multiply paths were the worst of the unit in the netlist at
-111 ps (-101 ps on V + L). The look-ahead RAM and the loop bookkeeping of
section 1.5 added about 27,000 cells and 39,000 um2. The worst netlist paths
left are the path from ``qtab_csel_event`` through the row hazard check and
the restore grant to the deferred-list counters (-195 ps), and the stage-4
path from the blocked-class finishes through the head choice to the row
write (-185 ps).

With the tie marks of stage 3 (section 1.3), the same target gives an
estimate of 28 ps, 91,724 cells, 15,826 registers and 110,169 um2. The
netlist WNS is -311 ps (TNS -34,350 ps) on the same deferred-list path, and
the stage-4 head-choice path is at -162 ps. No register of the stage-3 start
order is among the 100 worst endpoints.

With the shaping stage of section 1.7, the same target gives an estimate of
29 ps, 116,515 cells, 20,700 registers and 113,630 um2. The netlist WNS is
-188 ps (TNS -11,983 ps), still on the deferred-list path from
``qtab_csel_event``. The subscriber bits take 4,096 of the new registers. No
endpoint of the shaping stage or of the return grant is among the 100 worst,
which reach down to -56 ps. Before the return register of section 1.7 was
added, the return's subscriber compares led the list at -150 ps.

The enqueue notices and the per-subscriber doubt bits of section 1.5
(``NUM_SUBS`` flops) came later, and the unit has not been synthesized since.

1.9 Stamp pipeline
==================

``vhq_tstamp`` computes the finish stamp in two stages, with a valid bit and a
payload that travels alongside. It is shared with the port stage. The table
below lists its parameters.

=============  ===========  ===============================================
Parameter      Default      Meaning
=============  ===========  ===============================================
``START_W``    32           width of start and finish (40 with an epoch)
``LANES``      1            products computed in parallel
``PAYLOAD_W``  1            width of the payload
=============  ===========  ===============================================

The extended-stamp type and the virtual-time steps (``ext_before``,
``ext_activation_start``, ``ext_advance`` and ``ext_ahead_of``) are functions
of ``vhq_stamp_pkg``, so the port stage applies the same rules.

1.10 Table access and errors
============================

Table ``TBL_CLASS_ROW`` reads or writes a whole class row, in the low 720 bits
of the data, through the event lane. A row number at or above ``NUM_SUBS``,
another table or a request before the rows are cleared is answered with the
error flag set in the next cycle. A read that meets an uncorrectable RAM error
is answered with the error flag set.

A write keeps the deferral fields of the row. It reads the row like any
other record, and in stage 5 it writes the data with ``deferred`` and
``listed`` taken from that read, so a write under traffic never adds,
removes or breaks a deferred-list entry, and a deferred subscriber is still
restored by the next walk of its port. Only when the read meets an
uncorrectable error are the two bits taken from the data, so that software
can repair the row. The read is logged like any other. Every other field is
written as given, so a write of ``head``, ``announced`` or the stamps of a
subscriber in use changes state that the group structure and the port stage
were already told. Such writes are meant for idle subscribers and for
repairs.

A corrected or uncorrectable RAM read is logged with cause
``ERR_RAM_CORRECTED`` or ``ERR_RAM_UNCORRECTED`` and source ``SRC_CSEL``. The
record is still processed. The table below gives the RAM number and the index
of each log record.

=====  ===================  ==================================
RAM    Read by              Index
=====  ===================  ==================================
0      every record         subscriber of the record
1      a list walk          subscriber whose link was read
2      a loop record        subscriber of the record
=====  ===================  ==================================

A link error that meets a row error in the same cycle is logged in the next
cycle without a row error. A look-ahead error waits in the same way behind a
link error and behind a row error.

1.11 Verification
=================

The unit testbench (``dv/csel``) drives the selector directly and checks every
head record, backlog pulse and, through table reads, every class row against a
reference model. The model keeps unbounded 64-bit times, so the 32-bit and
epoch arithmetic of the design is compared with the exact result. It also
keeps the deferred lists and checks every restore against the front of its
port's list. The testbench flags a subscriber announced twice to its group
and, after every drain, a deferred subscriber whose port allows one of its
classes. For a loop record that proceeds, it checks the rule of section 1.5
against the last view it sent, and applies the record with the true frame
behind the served head, so a stale look-ahead shows as a wrong length. The
testbench also plays the shaper. It answers every served record in the order
the selector took it, up to 20 cycles late, with a tier drawn when the record
was taken, returns every shaped subscriber once and tells some excess
subscribers that their committed tokens are back. A quarter of the
subscribers have shaper profile 0 and are always answered committed, so their
records leave without their answers and the answers are dropped. The model
applies the
answers and returns in record order, so the tier, the shaped mark and every
activation and re-key are checked. The testbench flags a served or re-keyed
subscriber that its group does not hold and a shaped subscriber that is
activated before its return. Every test starts from a random register state.
The checker ``vhq_csel_chk`` holds the handshake, lane, hazard, queue,
head-choice, loop and deferral assertions, among them a bound of 256 cycles
on a buffered record held out of full parking slots while its own view
waits, ``vhq_csel_shape_chk`` the answer slots, the answers to drop and
the shaping state, and ``vhq_csel_outq_chk`` the output queue's own empty
flag against its count. On a copy of the design without the kept parking slot,
that bound fails in ``top_deq_backpressure`` 256 cycles after the loop
stops.

The table below lists the tests and their results.

======================  ================================================  ===========================
Test                    Stimulus                                          Result
======================  ================================================  ===========================
``csel_strict``         classes 0, 1 and shared classes backlogged        pass
``csel_share``          one subscriber, weights 3:1:2:6:4:8, 3,000        pass, worst lag 8,284 and
                        frames                                            8,290 bytes against 9,216
``csel_tie``            classes 3 and 4 tied on a start ahead of V, the   pass
                        higher class with the smaller finish, served by
                        the queue table and through the loop
``csel_wrap``           reciprocals near 2^24, stamps past 2^32           pass
``csel_dr01``           lone re-activation with start above V             pass
``csel_dr10``           idle finish 2^31 and more than 2^32 behind V      pass
``csel_allowed``        blocked classes, random allowed masks             pass
``csel_reselect``       reselects with empty, strict and shared masks,    pass
                        a deferral and its restore
``csel_bank``           bank switch on the class being re-stamped         pass
``csel_b2b``            served and activations of one subscriber, no      pass
                        gaps
``csel_random``         random traffic, backpressure and masks            pass
``csel_reset``          resets in mid-traffic, record waiting at the      pass
                        release
``csel_ecc``            single and double bit flips, table write of a     pass
                        row, a flip in a look-ahead row
``csel_block_return``   class 3 blocked for 60 frames of class 2 at       pass, 20 of 40 frames, at
                        equal weight, then allowed                        most 2 in a row
``csel_defer_restore``  deferral and restore by a walk, restore by an     pass, 99 to 110 deferrals
                        activation with a stale entry, activation in a    and 128 to 145 restores
                        blocked class, four subscribers deferred on one   per seed
                        port and one on another, a walk that restores
                        none, then sparse random masks
``csel_table_defer``    table writes with inverted deferral fields to     pass, 38 writes, lists
                        five listed rows and an idle row, under traffic   whole, 5 restores per seed
                        on ten other subscribers, and during the walk
                        that restores three of them
``csel_loop``           loop records on eight subscribers, two to a       pass, 436 to 487 proceeded,
                        group, with full, slow and partial look-ahead,    204 parked, 34 to 40 tried
                        beside served records of the queue table on the   again per seed, head 6
                        other eight, then a reset with views owed, and    cycles after the record,
                        the output held until the input buffer is full    input buffer 7 of 8, 4
                        (a group each for the loop subscribers)           records passed older ones
``csel_shape_pair``     committed and excess answers up to 20 cycles      pass, 8 to 9 answers held
                        late on the traffic of ``csel_loop``, then the
                        output held
``csel_shape_mark``     a quarter of the answers shaped, returns from 0   pass, 219 and 427 unshaped
                        to 300 cycles after the answer, a subscriber      returns, 2 to 3 activations
                        shaped with its last frame and activated while    held back, returns waiting
                        it waits, then returns at once with the output    for their answers in 2,341
                        held                                              to 2,830 cycles
``csel_shape_wrap``     the traffic of ``csel_wrap`` with 30% of the      pass, V past 2^32, 233 and
                        answers shaped                                    237 unshaped returns
``csel_shape_rekey``    60% excess answers, each with a committed         pass, 652 to 658 re-keys,
                        return up to 150 cycles later                     151 to 156 returns dropped
======================  ================================================  ===========================

The shaping tests run with ``make test ONLY=csel``, two seeds each. The
results in the table were measured before records of unshaped subscribers
stopped waiting for their answers. After that change, seed 1 of every test
and seed 2 of ``csel_shape_pair`` passed (``make run-csel_<test>.1``), and
the rest of the suite was not run again.
