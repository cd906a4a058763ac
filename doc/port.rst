.. ============================================================================
.. port.rst
.. Group and port stage datasheet
.. ============================================================================

========================
1 Group and port stage
========================

``vhq_port`` holds the group table and the port virtual times in flops, runs
WF2Q+ over the groups of each port, paces each port at its wire rate and
issues one decision at a time to the class selector and the queue table. Group ``g`` belongs to port
``g >> log2(GROUPS_PER_PORT)``, and ``GROUPS_PER_PORT`` and ``NUM_PORTS`` must
be powers of two. The module header is given in the microarchitecture
document, section 2.4.

The stage is built from the modules below.

=========================  ===================================================
Module                     Contents
=========================  ===================================================
``vhq_port``               allowed classes, idle finish aging, selection
                           trees, virtual times and error record
``vhq_port_table``         group table, update pending flags, group status
                           and configuration banks in use
``vhq_port_decide``        port arbiter, decision register and the two
                           decision streams
``vhq_port_readout``       ``TBL_GROUP_STATE`` readout
``vhq_port_select``        pipelined comparator trees of one port
``vhq_port_pace``          paced wire times, lead window, arbitration order
``vhq_port_update``        checks and stamps of ``dwrr_port_head`` records
``vhq_port_reselect``      reselect requests for blocked heads
``vhq_port_gate``          fit checks and fit blocks of gated ports
``vhq_port_backlog``       per-(group, class) backlog counts
``vhq_port_recent``        recently updated groups beside the trees and the
                           decision candidate of each port
``vhq_port_pkg``           group table types
=========================  ===================================================

1.1 Group table
===============

Each group keeps the fields below. The per-port state is its virtual time V
(32 bits and 8 epoch bits) and its paced wire time.

=====================  ======  ===============================================
Field                  Bits    Meaning
=====================  ======  ===============================================
``head``               30      committed head (``head_t``)
``start``              32      virtual start of the head
``finish``             32      virtual finish of the head
``last_finish``        40      finish with epoch, kept while the group is idle
``backlogged``         1       the group has a committed head
``locked``             1       a decision for the group is in flight
``lock_bank``          1       configuration bank captured by that decision
``reselect_pending``   1       a reselect for the head is in flight
``shaped``             1       the shaper has the group on its wheel
=====================  ======  ===============================================

A group is servable when it is backlogged, unlocked, not shaped, has no
reselect or update in flight and its head class is allowed on its port. It is
eligible when it is servable and its start has reached V.

1.2 Group selection
===================

Every port has three comparator trees that run every cycle on the group
table. The finish tree finds the smallest (tier, finish) among eligible
groups, and the start tree the smallest (tier, start) among servable groups
and groups that are locked or being written. A locked group takes part in
the start tree with its finish, which will be its next start. The busy tree
finds the smallest (tier, finish) among groups that are locked, in their
update pass or held for a shaper answer, and whose finish has reached V. A
quarantined group takes part in neither the start tree nor the busy tree,
so a rebuild never holds the other groups of its port. The
committed tier (0) orders before the excess tier (1). Groups of one tier
with the same start are ordered by finish and then by index, as the class
selector orders classes. A locked group takes part in that tie with its
finish, a lower bound of the finish it will have. A tree has one compare
level per stage, so with 16 groups a result is five cycles old (one
eligibility stage and four levels). The start-tree key (start, or finish for
a locked group) is registered with the eligibility bits, so the first
compare level starts from a flop.

The candidate of a port is chosen from the tree results by these rules.

1. When the smallest-finish eligible group is in the same tier as the
   smallest-start servable group, that group is the candidate.
2. Otherwise the lowest servable tier has no eligible group. The group with
   the smallest start is the candidate, and V jumps to its start when it is
   decided. An eligible excess group is therefore never chosen while a
   servable committed group exists.
3. A group whose stamps were written less than five cycles ago is not yet in
   the tree results. The last such group of each port is held beside the
   trees with its key, and a group being written is offered in its place in
   that cycle, because the decision that follows can choose it. The held
   group is the candidate when it is eligible and orders before the tree
   result by tier, finish and index (and is not of a higher tier than the
   lowest servable tier), when no group is eligible and the smallest start
   of the trees is its own, or when no other group of its port is servable,
   locked or being written.
4. A group whose SERVED record has just been taken already has its head and
   start. It is the candidate from the cycle after the record is taken when
   no other group of its port is servable, locked or being written, when
   no group is eligible and the smallest start of the trees is its own, or
   when its start has reached V and the span test of Section 1.6 shows
   that its finish will order strictly before the smallest eligible finish
   of the trees, in the same tier. An ACTIVATE record is offered one cycle
   later, since its start needs a compare with V.
5. In the cycle after its SERVED record is taken, a group that is the
   candidate under rule 4 is offered to the port arbiter directly, without
   waiting for the candidate register. This applies only to an ungated port
   with no armed command and no registered candidate, so the fit check and
   the arming never see such a decision. The candidate register takes the
   same group in that cycle, and the decision register it fills keeps the
   stale candidate from being decided again.

A busy group takes part in the busy tree with the finish of its head in
flight. That finish is the start of its next head and therefore a lower
bound of its next finish. The port's decision waits for a busy group whose
bound orders strictly before the key of the candidate, under each of the
rules above, because the busy group may be the one that WF2Q+ chooses. This
keeps the choice exact however soon after a group's decision its port is
decided again, at the cost of a port decided no faster than such a group's
turnaround allows. A busy group's next finish lies beyond its bound, so a
tie on the bound goes to the candidate. A group under rule 4 has no finish
yet and waits for any busy group of its tier or a lower one. When the busy
result names the group held beside the trees (rules 3 and 4) and no other
group of the port is busy or settling, that group's own key stands in for
the bound. A group that is the only one of its port is never held, since no
other group of the port can be busy.

Rules 3 to 5 apply only while no other group of the port is settling or
being written, since such a group is in neither the trees nor the held
entry. A tree result counts as naming the held group only when it carries
the start that the group has now. A group that was decided again before its
previous record was written is still keyed by the start of the frame in
flight, which is too small, and a jump on that result would pass the smaller
start of another group. For the same reason a tree result that ties another
group on tier and start does not count as naming the held group, because the
tree broke the tie on the finish the group had before its write. The start
tree reports such a tie with its result.

A tree result is used only if its group is still servable and has not been
written since the result was formed. Every write to a group starts a
five-cycle settle count (``LOCAL_W + 1``) that marks the older results as
stale. Every move of the port's V (an advance or a jump) marks all tree
results of the port stale for the same five cycles, because a group that
the move made eligible is missing from them. While they are stale only
rules 3 and 4 for a group that is the only one of its port are applied,
since they do not depend on V, so the lone-group loop is not slowed.

1.3 Virtual time
================

V advances by the served length one cycle after the decision. When the
groups of the lowest tier are all ineligible, V jumps to their smallest
start, either with the decision that serves that group or on its own while
the port is not chosen (pacing, XOFF). This gives
V = max(V + L, smallest start) evaluated per tier, committed first. A locked
group counts with its finish, so V never runs ahead of a group that is only
waiting for its update pass. Blocked groups and groups with a reselect in
flight take no part, so a blocked group never holds V back.

An activation starts the group at the later of its last finish and V,
compared with the epoch bits, so a finish from an older epoch is behind V.
One idle group per cycle has a last finish behind V raised to V, which keeps
every stored finish within one epoch and does not change any activation.

1.4 Port arbiter and pacing
===========================

A port is ready when it has a candidate, its paced wire time is within its
lead window of ``tod_ns``, no pacing update is in flight for it and
``port_xoff`` is low. Among ready ports the one with the earliest paced wire
time wins. The order of every pair of ports is registered each cycle, so the
arbiter is a single stage.

The wire time of a decision is (length + 20) bytes times the byte time of the
port rate in the active bank, read when the decision is taken. Every byte time
is an odd factor of at most 10 bits times a power of two, so the multiplier
takes the odd factor and the product is shifted. Paced times are kept in
picoseconds (low 32 bits, compared by sign).

A decided frame starts at the later of the port's paced time and ``tod_ns`` of
the decision cycle, so a port that has been idle restarts exactly at the time
of day. The time of day is registered and then converted to picoseconds, so
the converted copy is two cycles behind ``tod_ns``. The decision takes it
two cycles after it is made, when it holds ``tod_ns`` of the decision cycle.

A port with no backlogged group is pulled up to the converted time of day.
A port with a backlogged group keeps its paced time while it waits, so the
ports that have waited longest are decided first. It is held no further than
the floor, 2^30 ps behind the time of day, and ports held at the floor are
ordered by index. The pull-up and the floor never set the start of a frame.

A paced time is therefore at most 2^30 ps behind the time of day and at most
the lead window plus one frame (804 us at 100 Mb/s) ahead of it, which keeps
every sign compare valid. A forward step of ``tod_ns`` by 2^20 ns or more
between two cycles is detected on the full 64 bits. Such a step is larger
than any lead a port can hold, so it marks every port as behind the time of
day. A marked port is open, starts its next frame at the time of day and is
pulled up or held at the floor in the next cycles. Every port is decided
again at once after a step of any size (``make run-port_tod_step.1``, within
13 cycles after steps of 1 ms, 3 ms and 2.5 s, and ``make
run-top_tod_step.1``, within 15 cycles through the top level). Smaller steps
keep the compare valid when they are at least four cycles apart.

The byte times are listed below.

==========  =========
Rate        Byte time
==========  =========
100 Mb/s    80 ns
1 Gb/s      8 ns
10 Gb/s     0.8 ns
25 Gb/s     0.32 ns
==========  =========

The time of day reaches the lead-window compare four cycles late. With a lead
window of zero this delay is lost on every frame (2.3% at 25 Gb/s with random
64 to 1,518-byte frames), so the lead window should cover at least 10 ns.

The lead window holds at the decision in this stage. A decision that waits in
the output register, or in the queue table for its event lane, reaches the
dequeue command later. Measured at the command, the paced time of that port
then leads ``tod_ns`` by up to the lead window plus that wait, for as long as
the port stays busy.

1.5 Decision timing
===================

A decision is loaded into the output register only when the register is
empty and ``sched_enable`` is high, so decisions are at least two cycles
apart. Armed decisions are the exception (Section 1.8). The chosen group is locked in the cycle it is chosen. Readiness is
registered, and since no decision follows in the next cycle it always sees
the lock and the pacing of the previous one.

The register drives two streams with the same ``decide_t``:
``port_csel_serve``, which starts the head-choice loop in the class selector,
and ``port_qtab_decide``, which starts the command and the view in the queue
table. ``port_csel_serve_valid`` rises in the cycle after the decision.
``port_qtab_decide_valid`` is high while the queue table has not taken the
decision and the class selector has taken it, in that cycle or earlier, so
the queue table never sees a decision first. The register is empty once both
streams have taken the decision. With ``port_csel_serve_ready`` held high
the queue table sees every decision in the cycle after it is made.

The stages of a decision are listed below.

=======  ==============================================================
Cycle    Action
=======  ==============================================================
R        candidate checked against the table, head and frame length
         registered, port readiness registered
D        arbiter, group locked, output register loaded with
         ``cfg_bank = active_bank``, pacing update started
D+1      ``port_csel_serve_valid`` high, ``port_qtab_decide_valid`` high
         when the class selector is ready, V advanced (the jump end is added
         in this stage)
D+1..3   wire time multiplied (two stages), ``tod_ns`` of cycle D converted
         to picoseconds and compared with the paced time (D+2), and the
         wire time added to the later of the two (D+3)
D+4      readiness sees the new paced time
D+5      earliest next decision of the same port from a recent group
         that is the only one of its port
D+8      earliest next decision of the same port from the tree results,
         which are stale from D+2 to D+6 after the advance of V
=======  ==============================================================

1.6 Group records
=================

``dwrr_port_head`` records enter a two-entry buffer, and the stream is ready
while the buffer has a free entry. An empty buffer passes a record straight
to the checks, so a record that does not wait is taken in the cycle it
arrives, and the ready never depends on the record. Records leave the buffer
in arrival order.

Records are checked, given their stamps through ``vhq_tstamp`` and written
five cycles after they are taken. The group's
reciprocal weight is read with the record's bank and registered before the
multiplier. The activation start and the idle finish are formed in the cycle
after the record is taken. A record for a group whose previous record is
still in this pipeline waits. The lock of a SERVED record is released when
the record is taken, and the group stays out of the trees until it is
written.

A group can be decided again 2 cycles after its SERVED record is taken when
it is the only group of its ungated port, or when it orders first by rule 4
(rule 5). ``make run-port_loop.1`` measures 8.00 cycles per decision with
the record taken 6 cycles after the decision. Otherwise a group with other
groups on its port is a candidate at most 10 cycles after the record is
taken and is decided in the next cycle. This bound is derived from the
write 5 cycles after the take and up to five cycles of stale tree results
after a move of V. It holds when the port is ready and the group is
eligible and first in the order of Section 1.2.

The span test lets a group with siblings keep the loop of a lone group
while it orders first, which a heavy group does at most of its decisions.
Each port keeps the reciprocal weight of the heaviest group whose record
passed the weight read, with the record's bank, because that group orders
first most often. A lighter group takes the entry only once it is dropped.
A bank is rewritten only while no decision, record or arming uses it, so the
entry is dropped in the first cycle in which its bank is idle, and also when
its group is written idle. Every cycle the port compares, for
k = 0 to 14, the finish that group would have with a head of 2^k bytes
(its present finish plus ``(recip_weight << k) >> 8``) with the smallest
eligible finish of the trees. A record whose length is at most 2^k for a
span that leads is then known to order first, with no multiply on the
record's path. The table read, the room and the span compares take one
stage each, and the result counts only while the weight, the group's finish
and the tree result are those it was formed from. The early entry keeps the
record's bank and length span, so the lead holds in every cycle until the
group is written, also when the direct offer loses its cycle. It also
needs current tree results (no move of V in the last five cycles) and no
other group of the port busy or settling. When it fails, the group waits
for its write as before. The port checker asserts that the finish written
for a group taken this way, one to three cycles later, orders strictly
before the finish it passed.

A SERVED record that is taken is also held for one cycle in a register
shared by all ports, with its head, its start (the locked finish) and its
eligibility. The early entry of its port (rule 4) is loaded from that
register, and in that cycle the candidate logic and the direct offer
(rule 5) take it through a bypass. The record's port decode and its table
lookup therefore never meet on one path into the per-port entries.

The actions taken for each record are listed below.

======================  ==========================================================
Record                  Action
======================  ==========================================================
SERVED, head valid      start = old finish, finish = start + length x recip,
                        head replaced
SERVED, head invalid    group idle, last finish kept with its epoch
ACTIVATE                start = max(last finish, V), finish from the head
RESELECT, head valid    head replaced, finish re-stamped from the same start
RESELECT, head invalid  group idle, last finish = start kept with its epoch,
                        reselect no longer pending
======================  ==========================================================

A reselect answered without a head means that the deferral emptied the group
structure while a subscriber of the group was being restored. The group goes
idle so that the restore's activation is taken and starts it again at
``max(last finish, V)``.

A RESELECT record for a group with no reselect outstanding is a re-head. The
group structure sends it when a re-key or a shaper return changes the
group's head or the tier of its head. A re-head is taken in every state of
its group, so it never holds the input buffer. It passes through the stamp
pipeline like a reselect answer, and the lock of the group at the table
write decides its effect:

* An unlocked group takes the new head and tier and keeps its start, as in
  the table above.
* A locked group keeps the head, start and finish of its decision, and the
  re-head is dropped. The SERVED record of that decision carries the head
  chosen after the change, because the group structure applies the change
  before it answers any later record of the group.

Neither case logs an error. Note that a group can still be decided in the
two cycles after its re-head is taken, from a candidate registered before
the update pending flag was set. Such a decision locks the group before the
write, so the re-head is dropped. A re-head with an invalid head, or for a
group that is not backlogged, is an error.

The successor checker holds the stage to this rule: a decision carries the
head of the group's last SERVED or ACTIVATE record, or of a later RESELECT
record written while the group was unlocked. The port checker asserts that
a RESELECT record written to a locked group leaves its head, start and
finish unchanged.

1.7 Blocking
============

A class is allowed on a port while its PFC pause is low and its gate is open
or announced to open within the lead. The pause, the open mask and the lead
mask are registered, so each takes effect two cycles after it changes.
Counting a class in its lead as allowed makes the heads, reselects and
restores that an opening needs before it. A gated port decides a head only
once its class is open, and a head whose class is only in its lead arms the
port instead (Section 1.8).

An open class of a gated port gives way to a class of the port in its lead
once a 64-byte frame started ``YIELD_AHEAD_NS`` (128 ns) after the wire time
would cross its close. From then on it counts as not allowed, so a group whose
head is of that class is reselected into the coming class and armed before the
opening. A group with a head of class 0 or 1, which have strict priority,
would otherwise leave it only when the head is refused at the close, and the
reselect (about 14 cycles) and the check (6 cycles) that follow would start
the opening class late. The 128 ns cover a served record already on its way
with a head of the closing class, the reselect behind it, the arming check and
the registers behind the time of day. The closing class therefore gives up the
last 128 ns in which a 64-byte frame of it could still start. The compare is
registered in three stages after ``tod_ns`` and uses the port's active rate
and transmit latency. A class keeps its window to the close when no other
class of the port is in its lead, and the fit rule is the same in both cases.

A group whose head class is not allowed is skipped. When the group has
backlog in an allowed class (its class-backlog mask and the allowed mask
overlap), a reselect is sent for its head subscriber and the group is not
chosen until the RESELECT record returns. A group whose backlog is all
blocked keeps its head and is servable again as soon as the class is
allowed. The port stage keeps no deferred list: deferral and restore of
subscribers belong to the group structure, which sees ``port_csel_allowed``.

Class-backlog changes are registered on entry together with the count they
change, so the mask follows ``csel_port_backlog`` one cycle late. A change to
the count written in the same cycle takes the written value.

On a port that runs a gate control list (``gate_port_gated``) every
candidate must pass the fit check of the gate unit before it is decided. A
port whose candidate has no valid answer is not ready, and the candidates
that need a check are sent one per cycle, round robin over the ports. A check
is asked for the frame reaching the wire 64 ns after ``tod_ns``, plus the
transmit latency, and its pass is kept while ``tod_ns`` has moved less than
32 ns since the request, while the candidate is unchanged and while the
close of its class is unchanged. An expired pass sends the candidate back for
a new check. A gated port is ready only when its paced wire time has reached
the time of day, since a frame decided inside the lead window would start
after the time that was checked.

The age of a pass is kept in 8 bits, which a forward step of ``tod_ns``
could wrap. A step of 32 ns or more between two cycles is therefore found on
all 64 bits and drops every head pass, room pass and armed command, and the
answers that arrive in the next six cycles, which were asked before the step,
pass nothing. A refused answer still blocks its head, because a later start
has no more room in the same window.

After a step of 2^16 ns or more the gate unit first moves the port's list
(``gate_port_hold``), and the port keeps the classes it allowed before the
step and asks no check. Once the list is moved the port is shut
(``gate_port_shut``) until the gates open N cycles after the step (Gate
unit, Section 1.4). While shut, the port takes ``gate_port_preview`` as its
open mask, so heads are reselected into the classes that the step lands in
and checked against the moved windows, but no head is decided and no armed
command issues. The fit arbiter reads the preview straight from the gate
unit, a cycle ahead of the registered mask, because the pass must be in
place when the gates open.

Inside a long window the check of each head would sit in the head-choice
loop, about 9 cycles from a new candidate to its pass, which is used from
its first cycle in the pass state. A gated port
therefore also keeps a window-room check: the longest frame (``LEN_MAX``,
9,216 bytes) in the class of its candidate, asked like a head's check and
kept under the same age and close rules. While the room check passes, every
head of that class fits, and the candidate is decided without a check of its
own. A room check is asked again once it is 12 ns old, so a new pass is in
place before the old one lapses. A refused room check is asked again only
when the close of its class changes, because the room only shrinks with
time, and near the close each head is checked as before. Room checks take
only request slots that no head check wants, a port has one check of either
kind in flight, and a refused room check blocks nothing. Once the room
check of a class is refused, its candidate is also checked once while the
wire is busy, as at the slower rates, so a head that can no longer end
before its close is refused before the wire frees.

A refused answer blocks the refused class in the group of the head until the
open or close time of the class window changes from the values sampled with
the request. The group leaves the choice while its head is of that class, its
reselect leaves the class out of the allowed mask it sends, and the port's
paced wire time is not held by the refused head. Every group refused in one
window of a class is released together when the window changes.

The block holds in the refused group only (second review R2-1). The class
selector sees the port's allowed classes (``port_csel_allowed``) without the
refused ones, so other groups of the port go on choosing heads of the class,
and those that fit are decided in the window. The reselect record carries
the refused class in its ``excluded`` field, and the class selector leaves
that class out also where it would fall back to the port's mask. A
subscriber whose backlog is all in the refused class is therefore deferred,
and it returns with the next class that the port's mask gains. A block that
ends because the close moved later, while the class stayed open, does not
restore such a subscriber before that.

``port_reconf_bank_busy[b]`` is high while a locked group's decision, a
record waiting in the input buffer or a record in the update pipeline uses
bank b. An armed group counts as locked with the bank of its arming, so a
commit waits for at most the lead and ``ARM_LATE_NS`` after the opening.

A shaper answer with ``group_shaped`` (``shaper_port_mark_valid``) marks its
group shaped. The class selector sends the SERVED record of a subscriber with
shaper profile 0 without waiting for its answer, so the record can arrive
before the answer that marks its group. The port stage therefore counts, per
group, the decisions taken by the queue table whose answers
(``shaper_port_answer_valid``) have not arrived, and a group whose
configuration has a shaper profile other than 0 is held out of the choice
while the count is not zero. It takes part in the start tree as a locked
group does. The profile bit is taken from the group configuration read by
every record of the group. A group without a shaper profile is never held. A
shaped
group leaves the choice as a blocked group does, takes no part in the V jump
and is not reselected, but its records are applied as usual, so it keeps its
head and stamps. ``RETURN_GROUP`` (``shaper_port_return_valid``, always
ready) is dropped for a group that is not marked. For a marked group the
table is read in the next cycle, and in the cycle after that the mark is
cleared and a backlogged group whose start is behind V is restarted at V,
with its finish moved by the same amount. A group written, locked or with a
record in flight meanwhile keeps its stamps. The start is compared with V
together with its epoch, which is taken against V whenever a SERVED or
ACTIVATE record or a restart writes the start (eight bits a group), so a
group that stays shaped while its port's V moves by 2^31 or more still
restarts at V.

1.8 Armed decisions
===================

A gated port whose candidate holds a head of a class in its lead is armed
ahead of the opening. The check of the head is asked with the opening as its
time of day and ``ARM_SLACK_NS`` (64 ns) as its latency, so the gate unit
checks a start 64 ns after the opening at the port's active rate. The slack
covers sixteen ports that open together and issue one per cycle. Arming
does not wait for the port's wire to be free, and a head whose class is
paused, or whose port is XOFF, is not armed. When the check passes and the
candidate is still the head that was checked, the group is locked and the
command is held in the port's check state. Nothing else changes, and the
port takes no other decision until the command issues or is withdrawn. A
refused check blocks the head as described in Section 1.7.

The issue time is the opening less ``TX_LATENCY_NS``. The armed decision is
taken ``ARM_EARLY_NS`` (10 ns) before it, ahead of every other decision of
the stage, and reaches the dequeue output three cycles later at the
earliest, so its command never leaves before the opening. Its counts,
tracker entry and update pass follow as for any decision. The conditions on
an armed command are listed below. They are taken from ``tod_ns`` of two
cycles before and registered together, so an issue and a withdrawal never
fall in the same cycle.

==========================================  ==============================
Condition                                   Action
==========================================  ==============================
time of day at the issue time less 10 ns,   decided
wire free, class not paused, port not XOFF
class paused, before or at the opening      withdrawn at once
time of day at the issue time less 10 ns,   withdrawn at once
port XOFF
wire busy                                   waits
time of day 56 ns past the issue time       withdrawn
(``ARM_LATE_NS``)
window of the class changed, rate or        withdrawn
transmit latency of the active bank
changed, port no longer gated
==========================================  ==============================

A withdrawn command unlocks its group, which had no side effect, and the
group returns to the choice (design review DR-24). A group whose armed
class is paused has a head that is not allowed, so a reselect moves it to
its backlog in another class that is open or in its lead, rather than
holding the group for the window. When the pause rises during the lead, the
new head is armed in its own right and issues at the opening. After an XOFF the group is decided through the normal fit
check once the port is on again. A command that waits past 56 ns for a busy
wire no longer matches its check, because its frame would start later than
the start that was checked.

Armed decisions issue one per cycle. The decision register is loaded with
an armed decision in the cycle in which both streams take the decision
before it, and the port stage signals the queue table with
``port_qtab_decide_armed``. Every other decision still waits for an empty
register, so it follows two cycles after the one before. Each armed
decision belongs to another port, and its group was locked at the arming,
so the registered readiness needs no lock forwarding between them. When
several ports open at one instant the commands issue in the order of the
ports' paced wire times, and the k-th port starts about k - 1 cycles after
the first. The queue table takes armed decisions in event-lane cycles too
(Queue table, Section 1.2), and the class selector buffers up to eight of
their served records in its serve input.

The wire of the port must be free at the opening. The lead (``GATE_LEAD``)
should cover the longest frame of the classes open before the opening, or
the list must close those classes early enough, otherwise a frame decided
before the arming delays the armed command past 56 ns and it is withdrawn.
Where a class closes in the instant another opens, the closing class gives
way only while the other is in its lead (Section 1.7), so the lead should
also be at least 128 ns plus a 64-byte frame (155 ns at 25 Gb/s, 196 ns at
10 Gb/s) for the opening class to be armed in time.

1.9 Group state readout
=======================

An indirect read of ``TBL_GROUP_STATE`` (row = group) returns the fields
below one cycle after the request. Writes, other tables and rows beyond the
last group return an error.

===========  =============================================================
Bits         Field
===========  =============================================================
31:0         start
63:32        finish
103:64       last finish (epoch in 103:96)
159:128      head: valid (31), tier (28), class (27:25), subscriber (24:14),
             length (13:0)
167:160      backlogged (7), locked (6), lock bank (5), reselect pending (4),
             blocked (3), update in flight (2), settling (1)
175:168      class-backlog mask
231:192      V of the group's port (epoch in 231:224)
287:256      paced wire time of the port (ps, low 32 bits)
===========  =============================================================

1.10 Errors
===========

Errors are reported on ``port_errlog_valid`` with source ``SRC_PORT`` and
the group as index. The causes are listed below. A record with cause 10 is
still applied when it can be (a SERVED for an unlocked group, a RESELECT that
was not requested), and dropped otherwise. One record is sent per cycle, and
a record error takes precedence over a backlog count error in the same cycle,
which is then not reported.

=================================  ===========================================
Cause                              Event
=================================  ===========================================
``ERR_QUEUE_RANGE`` (9)            record or backlog change for a group
                                   beyond the last one (dropped)
``ERR_COUNT_OVERFLOW`` (4)         class backlog count would wrap (ignored)
10 (group event out of order)      SERVED for an unlocked group, ACTIVATE
                                   for a backlogged or locked group or with
                                   an invalid head, RESELECT for a locked or
                                   unrequested group
=================================  ===========================================

1.11 Empty decision slots
=========================

The monitor ``vhq_slot_mon`` is bound into the top and names the cause of
every decision-lane cycle in which the queue table issues no decision, once
256 decisions have been issued. With ``+slot_log`` it prints one line per
empty slot with the state of every port in the cycle in which the decision
would have been made, one line per decision-lane cycle in which a served
record waits at the class selector, and a count by cause at the end of the
run. The causes of an empty slot are listed below.

==========================================  ==================================================
Cause                                       Meaning
==========================================  ==================================================
queue at four in flight                     the held decision's queue has four dequeues out
tracker full                                no tracker entry is free
dequeue output full                         ``deq_ready`` has held the command queue full
class selector event credit empty           the queue table's event queue to the class
                                            selector has no space promised
scheduling disabled                         ``sched_enable`` was low at the decision
decision waits for the class selector       ``port_csel_serve_ready`` was low
no ready port                               no port had a candidate, pacing room and XOFF low
==========================================  ==================================================

Three more causes (decision held in queue table, port output register full,
decision fired but not taken) cannot arise with the present timing of the
queue table and the port stage, and their appearance shows that it has
changed.

In the port column of a line, ``R`` is a ready port, ``-`` a port without a
backlogged group, ``X`` XOFF, ``P`` a port held by pacing, ``L`` a port whose
groups are all locked or being written, ``S`` a port whose free groups are
settling, ``t`` a port whose servable group is not yet in the tree results,
``B`` a port whose groups are all blocked and ``r`` a reselect in flight.

1.12 Verification
=================

The unit testbench (``dv/port``) plays the queue table, the class selector
and the DWRR engine. It returns a SERVED record 3 to 10 cycles after each
decision is taken by the queue table, or by the class selector in the
head-choice loop tests, keeps its own stamp, pacing and virtual-time model,
and checks every decision against it. Unless a test says otherwise the class
selector is always ready. The checker ``vhq_port_chk`` holds the handshake
rules, one decision in flight per group, no decision for an XOFF port, for
a locked group other than an armed one, for a closed class other than an
armed one or for a head blocked by a refused fit, nothing but its armed
command on an armed port, one fit check at a time per port, the two-cycle
spacing, each decision taken once by each stream with the class selector
first, a virtual time that never moves back, and a count of shaper answers
owed per group that neither overflows nor is answered without a decision.
The testbench answers every decision one cycle after the queue table takes
it and never marks a group shaped.

At every decision of every test the paced time of the port, before the new
frame is added, must be at most ``tod_ns`` of the decision cycle plus the lead
window, with no tolerance. The model restarts an idle port at ``tod_ns`` of
its decision, and while the port is busy its paced time in the design must
equal the model to the picosecond.

In ``port_gate`` and the ``port_arm`` tests every frame of the gated class
must start inside its window and end by its close at the wire, taking
``tod_ns`` of the decision cycle as its start, or three cycles later for an
armed decision. The model of the gate unit drives the windows from ``tod_ns`` of
the same cycle and answers each fit request 6 cycles later by the rule of the
gate unit (Gate unit, Section 1.6).

Shares are checked against a GPS fluid reference with the exact weights
(256 / reciprocal weight). The bound is one maximum frame plus the stamp
rounding. The model keeps, for each group, the part of a byte time that each
served finish dropped (the low 8 bits of length times reciprocal weight, over
256), which moves the group's start ahead of the exact one. A group's lead
is allowed its own sum, and its lag the sum of the other groups of its port.
The weights 1:2:4:8 of ports 0 and 2 round, and those of ports 1 and 3 do
not.

The tests are listed below. Each runs from a random initial state.

==========================  ========================================================
Test                        Stimulus and check
==========================  ========================================================
``port_wf2q``               four ports of four groups with weights 1:2:4:8 and
                            1:1:2:4, shares against the fluid reference
``port_wf2q_small``         the same with frames from 64 bytes
``port_wf2q_small_locked``  the same with seed 6
``port_rate``               every port ready, decision rate, then one lone group
``port_dr01``               lone group re-activated above V, time to its decision
``port_dr02``               slow update passes and backpressure, no decision for a
                            locked group
``port_dr07``               rate changed in the active bank and by a bank swap,
                            spacing of the next decisions
``port_dr10``               V wrapped twice by a minimum-weight group, idle group
                            from an older epoch re-activated at V
``port_share``              every port at 25 Gb/s with a lone group, each port
                            at least half of an even share of the decisions
``port_tod_step``           forward steps of ``tod_ns`` by 1 ms, 3 ms and 2.5 s,
                            every port decided within 64 cycles of each step
``port_gps_lead``           lead windows of 65,535 ns and records 9 to 12 cycles
                            after each decision, weights 4/5, 1/10 and 1/10 with
                            1,500-byte and with 64 to 1,500-byte frames and
                            weights 2/3 and 1/3, shares against the fluid
                            reference
``port_stale_vtime``        a heavy group of 100 to 3,010-byte frames against
                            two light groups, every decision checked against
                            V of three cycles before
``port_epoch_carry``        V carried into epoch 1 by advances and into epoch 2
                            by a decision that jumps to 128 below 2^32, idle
                            group from the older epoch restarted at V, last
                            finish ahead of V kept
``port_pacing``             four rates and lead windows, wire occupancy
``port_lead``               every port contending, 9,216-byte and 64 to 9,216-byte
                            frames, lead windows of 0, 250 and 4,000 ns, queue
                            table ready three cycles in ten
``port_xoff_pfc``           all-blocked group, other group served and V advancing,
                            reselect on allowed backlog, XOFF and pause toggling
``port_latency``            XOFF released on a ready port, cycles to the transfer
``port_backpressure``       finite backlog drained with ``port_qtab_decide_ready``
                            low three cycles in four
``port_random``             random weights, tiers, rates, pauses, XOFF and swaps
``port_tier``               committed group against two excess groups
``port_tie``                two groups return from idle with the same start
                            ahead of V and different finishes, released by one
                            pause, so V jumps onto the tied start with both in
                            the start tree, and the smaller finish is decided
                            first
``port_rehead``             an excess group held by XOFF is re-headed in the
                            committed tier by a RESELECT record with no
                            reselect outstanding, no error logged, then drained
``port_errors``             out-of-order records and a backlog count underflow
``port_serve``              records returned 2 to 13 cycles after the class
                            selector takes each decision, both streams ready at
                            random (40% and 60%), so some records return before
                            the queue table has taken the decision, every frame
                            decided once and the queue table never first
``port_loop``               lone group with 64-byte frames, record returned six
                            cycles after the class selector takes the decision
``port_group_rate``         four 25 Gb/s ports, each with shares 4/5, 1/10, 1/10
                            and then 0.992, 1/258, 1/258, 64-byte frames,
                            records returned nine cycles after the class
                            selector takes the decision, lead windows of 32 ns
                            and 2,000 ns, every port at most 11.5 cycles per
                            decision and every group within one frame of fluid
``port_buffer``             single frames added at random to 32 groups, records
                            returned at once, so activations wait behind their
                            group's idle record and the input buffer fills,
                            every frame decided once
``port_gate``               a gated and an open class on one port at 10 Gb/s,
                            a 5 µs window every 20 µs and fit answers from a
                            model of the gate unit, then the 1,522-byte frame
                            in 15 µs windows at 1 Gb/s and 100 Mb/s
``port_arm``                the same port with 64-byte gated frames and a lead of
                            2 µs, every window opened by an armed command, start
                            within 3 cycles of the opening
``port_arm_withdraw``       a 1,522-byte frame armed at 1 Gb/s, rate moved to
                            100 Mb/s before the opening, command withdrawn, group
                            unlocked, frame refused, then sent at the first opening
                            after the return to 1 Gb/s
``port_arm_pause``          gated class paused from before an armed opening to
                            200 ns after it, no decision while paused, command
                            withdrawn, frames sent in the same window afterwards
``port_fit_block``          two groups of the gated class at 1 Gb/s, 1,518-byte
                            frames that never fit a 5 µs window and 64-byte frames
                            that do, the small frames still sent in every window
==========================  ========================================================

The measured results are listed below.

===============================================  ==============================
Figure                                           Result
===============================================  ==============================
Decision latency, port ready (XOFF released)     2 cycles
to ``port_qtab_decide`` transfer
Decision rate, every port ready                  one per 2.00 cycles
Lone group, 64-byte frames, no pacing limit      one per 9.4 to 9.5 cycles
Activation above V to decision (lone group)      7 cycles
SERVED record to next decision of its group      1 cycle (2 to the transfer)
Lone group, record 6 cycles after the class      one per 8.0 cycles
selector takes the decision
(``make run-port_loop.1``)
Shares 4/5, 1/10, 1/10 and 0.992, 1/258, 1/258,  one per 11.40 to 11.43
64-byte frames at 25 Gb/s, record 9 cycles       cycles (lead 32 ns), 10.58 to
after the class selector takes the decision      11.02 (lead 2,000 ns), within
(``make run-port_group_rate.1``, seeds 1, 2)     64 bytes of fluid
Shares, 256 to 1,518-byte frames                 within 1,428 bytes of fluid
(``make run-port_wf2q.1``, seeds 1 and 2)        (1,428 less rounding)
Shares, 64 to 1,518-byte frames                  within 1,459 bytes of fluid
(``make run-port_wf2q_small.1``, seeds 1, 2      (1,459 less rounding)
and 6)
Largest stamp rounding of a group                46 bytes
Shares, lead window 65,535 ns, records 9 to 12   within 1,500 bytes ahead of
cycles after each decision                       fluid and 889 behind (less
(``make run-port_gps_lead.1``, seeds 1 and 2)    rounding)
Shares through the top level, both modes,        at most 0.80 of the bound in
shares 4/5, 1/10, 1/10 and 3/4, 1/8, 1/8, lead   all eight runs
windows of 65,535 ns and 32 ns
(``make run-top_port_gps_lead.1``)
Wire occupancy, lead window 500 ns or more       1.000
Largest lead at a decision, 4,000 ns window,     3,990.8 ns
9,216-byte frames at 25 Gb/s
Gated port without a lead, opening to the first  41 ns (17.4 cycles)
decision of a waiting class
(``make run-port_gate.1``)
Gated port, fit refusals in six 5 µs windows     6, no frame crossing its close
(``make run-port_gate.1``)
Gated port, 1,522-byte frame, 15 µs window       sent at 1 Gb/s, refused in
(``make run-port_gate.1``)                       4 windows at 100 Mb/s
Armed port, opening to the first decision of     3 ns (1.3 cycles), taken at the
a waiting class, 2 µs lead                       command three cycles after the
(``make run-port_arm.1``)                        decision
Refused 1,518-byte head beside a group of        28 small frames in 4 windows,
64-byte frames of the same class                 8 refusals
(``make run-port_fit_block.1``)
Synthesis, slow corner, 16 ports of 16 groups    511,000 cells, 111,000
with the gate logic                              registers, 82,600 um2,
(``make synth-unit UNIT=vhq_port``               +90 ps estimated slack,
``FLIST=rtl/vhq_port.f``)                        -42 ps netlist slack
===============================================  ==============================

The worst path by the estimate runs from ``active_bank`` to the lead-window
compare of the pacing (``lead_coarse_q``), and the next ones from the stamp
pipeline output into the candidate of the written group's port. The worst
netlist path runs from the gated flags through the fit request arbiter and
the arming select to ``port_gate_fit_latency`` (Timing, Section 1.4). The
ready of ``dwrr_port_head`` comes from the buffer count alone. The
lone-group figure includes the testbench's update pass of 3 to 10 cycles. The activation figure includes a wait for the group's previous
record, which stays in the update pipeline for five cycles.

With 64-byte frames at 25 Gb/s a port is decided every 11.4 cycles, which is
close to the turnaround of a group. A group alone on its port keeps that rate
(``make run-top_line_rate_group.1``, 11.36 cycles). Where a group whose key
orders first is still in its update pass, the port waits for it (Section
1.2). Its turnaround is then that of a lone group whenever the span test of
Section 1.6 passes. In the unit testbench this keeps ports of shares 4/5 and
0.992 at their wire rate (``make run-port_group_rate.1``), with the SERVED
record reaching the stage 9 cycles after the class selector takes the
decision. A record that arrives later slows a heavy group by the same number
of cycles.

Two waits remain at a decision of a light group. While the heavy group's
bound orders first, the port waits for its write even when its length shows
that the light group orders first, and after the light decision moves V the
tree results are stale for five cycles. Through the top level, with the
light group ordering first every few decisions, a port is therefore still
decided more slowly than its wire rate.
