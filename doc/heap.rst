.. ============================================================================
.. heap.rst
.. Heap engine datasheet
.. ============================================================================

===============
1 Heap engine
===============

1.1 Design
==========

``vhq_heap`` schedules the subscribers of one group by WF2Q+ as Bennett and
Zhang define it: the next head is the child with the smallest finish among
the children whose start has reached the group's virtual time V at the moment
of the choice. The top level holds ``NUM_HEAPS`` engines (eight at full size,
two in the reduced build, one in the tiny build), each bound at run time to
one group.

Every child of the group sits in one entry of a 4-ary tree of 341 entries
(21 in the tiny build) with levels of 1, 4, 16, 64 and 256 entries. The
entries of a level are stored four to a row, one level per RAM, and the root
is a register. An entry keeps its child and head (class, length, tier, start
and finish) in one place from activation until the child leaves, so every
change is a write to one known position. The position of each child is held
in the child-to-slot map.

Each entry also holds the minima of its subtree, recomputed from its own
child and the row of its four children whenever that path is written:

* the eligible heap, the smallest (tier, finish) among eligible entries;
* the waiting heap, the smallest (tier, start) among waiting entries, and the
  later key, the smallest (tier, start) above it;
* the first waiting minimum, the smallest (tier, finish) among the waiting
  entries whose (tier, start) equals the waiting heap's;
* the waiting bound, the smallest (tier, finish) among waiting entries.

A merge that meets equal waiting keys takes the smaller first minimum of
the two sides and the smaller of their later keys. Otherwise it keeps the
first minimum of the smaller key, and the larger key competes for the
later key.

Both heaps are therefore 4-ary trees ordered by their own keys at every
level, interleaved in the same rows. A stored minimum holds only its key
and the 9-bit code of its entry's position (a marker bit at twice the level,
with the index below it, and zero for no minimum), so the class, length and
stamps of a child are stored once, in its own entry. Keys compare the tier
first (committed before excess) and then the 32-bit stamp by the sign of the
difference, and ties keep the left operand, so every minimum is
deterministic.

The root register holds the eligible root, the waiting root and its later
key, the first waiting minimum and the exact waiting bound in the same form.
The node behind the eligible root, the first waiting minimum and the bound
is read from its own entry while a pass climbs to the root and is kept in
flops beside the root until a pass writes a node at that position, so a
choice issues no read of its own and takes no RAM output. The waiting root
needs no node, because its key holds its start.

The group's committed head is an entry in the HEAD state, which belongs to
neither heap. V, the head's position and its node are kept in flops beside
the root.

1.2 Ports and parameters
========================

The table below gives the ports. Every port is synchronous to ``clk``, and
``rst_n`` is the block's synchronized active-low reset.

==============================  =========  ==================================================
Port                            Direction  Behaviour
==============================  =========  ==================================================
``heap_init_done``              out        high once the map, tree and free-position RAMs
                                           are cleared
``reconf_heap_bind_valid``      in         the engine is bound to a group
``reconf_heap_bind_group``      in         the bound group
``heap_reconf_clearing``        out        high during reset clearing and a binding sweep
``heap_reconf_children``        out        children held, head included (0 to 341)
``csel_heap_head``              in         ``sub_head_t`` records of the bound group,
                                           valid/ready
``heap_port_head``              out        ``group_head_t`` records, valid/ready
``integ_heap_delete_sub``       in         deletion of a child through the map,
                                           valid/ready
``heap_integ_delete_done``      out        one-cycle pulse per deletion, with ``_found``
                                           and the removed ``_node`` (``heap_node_t``)
``heap_integ_quarantine``       out        an uncorrectable read was seen since the binding
``heap_csr_rekeys``             out        re-keys applied since reset, 32 bits, saturating
``heap_errlog_valid/rec``       out        ``err_rec_t`` error records
==============================  =========  ==================================================

The parameters are ``NUM_SUBS`` (map rows), ``HEAP_LEVELS`` (5 at full size,
3 in the tiny build) and ``ENGINE`` (the engine number in error records).

A change of the binding, or of its valid, starts a sweep that writes every
map row and every tree row to zero, restarts V at zero and takes
``NUM_SUBS`` cycles, during which no input is taken. The reconfiguration
manager changes a binding only while the engine holds no child, and a record
of any other group is dropped with ``ERR_GROUP_EVENT``.

1.3 Records
===========

The engine takes the same record stream as the DWRR engine and answers each
record as the table below gives. L is ``decide.length``, Δ is
``stamps.finish - stamps.start`` of the record (the service of the new head,
length times the reciprocal weight, formed by the class selector), and S and
F are the start and finish that the engine holds for the head.

==================  ============================  ==========================================  =================
Record              Condition                     Action                                      Record sent
==================  ============================  ==========================================  =================
SUB_EV_ACTIVATE     group has a head              child inserted, eligible when its start     none
                                                  has reached V, waiting otherwise
SUB_EV_ACTIVATE     group has no head             child becomes the head, V = its start       GROUP_EV_ACTIVATE
SUB_EV_SERVED       next head valid               V + L, child restamped to (F, F + Δ),       GROUP_EV_SERVED
                                                  choice (1.4)
SUB_EV_SERVED       next head invalid             child leaves with last stamp F, V + L,      GROUP_EV_SERVED
                                                  choice
SUB_EV_RESELECT     head valid                    child restamped to (S, S + Δ), choice       GROUP_EV_RESELECT
SUB_EV_RESELECT     head invalid                  child leaves with last stamp S, choice      GROUP_EV_RESELECT
==================  ============================  ==========================================  =================

The tier of every inserted or restamped child is ``head.tier`` of its record.
Shaping adds the records below. A record marked ``shaped`` names a child that
the shaper holds on its timing wheel, which is kept out of both heaps until
the class selector activates it again.

==================  ============================  ==========================================  =================
Record              Condition                     Action                                      Record sent
==================  ============================  ==========================================  =================
SUB_EV_SERVED       ``shaped`` = 1                as next head invalid: the child leaves      GROUP_EV_SERVED
                                                  with last stamp F, V + L, choice
SUB_EV_ACTIVATE     ``shaped`` = 1                dropped, the map row is left as it is       none
SUB_EV_REKEY        child in a heap (not the      child deleted through the map and           re-head (1.4)
                    head)                         inserted again in its own entry with the    when the head is
                                                  committed tier, its stamps and its          excess
                                                  eligible or waiting state
SUB_EV_REKEY        child is the head             head moved to the committed tier            GROUP_EV_RESELECT
                                                                                              when it was excess
SUB_EV_REKEY        otherwise                     dropped                                     none
==================  ============================  ==========================================  =================

``head.sub`` names the child of a re-key, as it does for an activation. A
re-key of a child that is already committed writes its entry back
unchanged. Every re-key that finds its child held, the head included, is
counted in ``heap_csr_rekeys``. The re-key reads the map like a deletion, waits for the roots to
settle, empties the entry by a pass that reports the old node, and queues the
insert when that report arrives. Its map row keeps the same position, so no
position is freed or allocated.

A newly active child starts at max(last stamp, V), compared over 40 bits (the
8 epoch bits above the 32-bit value), and a child with no last stamp since
the binding starts at V. The last stamp is the finish of a child that went
idle and the start of a child that was deferred or deleted, so a child that
returns from a deferral or a block starts at max(start, V). The map holds
the last stamp with its epoch, so the engine needs nothing from the class
selector but Δ. The class selector's own start, its epoch and the
``recip_weight``, ``quantum`` and ``quantum_recip`` fields are not used.

A child that returns from the shaper is handled the same way. It left with
last stamp F, the start of its next head, and its activation starts it at
max(F, V) over the 40-bit stamps (design review R2-3). This engine is
therefore the only unit that applies that rule to a heap group. The class
selector also restamps a returning subscriber, but only its own start
changes, which this engine ignores, and Δ stays the same.

Every SUB_EV_SERVED and SUB_EV_RESELECT gives exactly one record, and records
leave in the order their events arrived. A head that is not valid is all
zero. A served record or reselect that does not name the head, or arrives
while the group has no head, is answered with the unchanged head and
``ERR_GROUP_EVENT``. An activation of a child already held, or of a 342nd
child, is dropped with ``ERR_GROUP_EVENT``. The router never sends a 342nd
activation: it migrates the group to DWRR first (group mode datasheet,
section 1.6).

1.4 Choice
==========

Only the children of the lowest backlogged tier take part, so an excess
child is chosen only while no committed child is backlogged, eligible or
waiting (design review R2-4). A committed child whose start is still ahead
of V therefore wins over excess children that have reached V, and V jumps to
its start. The served child's next head and the roots are compared with
V' = V + L. When no child of that tier has a start at or behind V', V jumps
to the smallest start of that tier (the served child or the waiting root),
as the immediate jump of design review finding DR-01 requires. The
candidates are then:

* the eligible root, when its start has reached V';
* the served child's next head, when its start has reached V';
* a kept inserted child (section 1.5), when its pass has not yet reached
  whole roots and it was placed eligible;
* the owner of the waiting bound, when its start has reached V', since it is
  the smallest (tier, finish) of every waiting child;
* otherwise the first waiting minimum, when the waiting root has reached V'
  and either the later key has not (so every waiting child that has reached
  V' shares the root's start) or its finish equals the waiting bound.

The candidate with the smallest (tier, finish) is the head. The first
waiting minimum is then the smallest finish among the waiting children
that have reached V', or a smallest finish of every waiting child, so it
is exact without a transfer however many children reach V' with one start,
also while a child of a later start holds the bound. A waiting child is
made the head from its own entry, which leaves the eligible heap as it is.

When the waiting children that have reached V' hold two or more starts,
the bound's owner has not reached V', the first minimum does not tie the
bound, and the bound is smaller than the best candidate, a waiting child
might beat it. Every waiting child that has reached V' then moves to the
eligible heap, V' is kept, and the choice is made again once the roots
have settled (section 1.6). No choice is made on a partial transfer, which
is the mass-eligibility rule of finding R2-5.

A child moved ahead (section 1.6) sits in the eligible heap before its
start has been reached when the choice keeps V or advances it by less
than the head's length. When the eligible root of the lowest tier is such
a child, nothing is known of the eligible children below it, so the root
is put back to waiting by one pass, moves ahead stop until the next
choice, and the choice is made again on the settled roots. Each such step
puts back one child, and only children moved since the last choice can be
put back.

The served child goes back into its own entry as eligible or waiting (or
as the head), the chosen entry becomes the head, and V becomes V'.

A committed child that joins while the head is in the excess tier, by an
activation (a return from the shaper included) or a re-key, re-heads the
group. Right after that event, and before any later record is taken, the
engine reselects its own head with unchanged stamps and no advance, so
the choice above runs over the committed tier, and the new head is sent as
``GROUP_EV_RESELECT``. The port stage takes it as a re-head unless the
group is locked, in which case it drops the record and the served record
or reselect already under way names the replaced head. The engine
therefore keeps the replaced head's position and node until its next
served record or reselect. A record that names the replaced head first
puts the current head back into the eligible heap and the replaced head
back in the HEAD state, by two passes, and is then ordered as usual, so the
choice made after it again prefers the committed tier. V keeps any jump of
the re-head.

1.5 Pipeline and timing
=======================

A served record or reselect is taken straight into the order stage when the
roots are settled and the execute stage is empty. The compares of the
choice on the root keys are made there in parallel, each the sign of a sum
of at most four stamps with two carry-save levels ahead of one adder. The
next cycle selects the head, loads the group record and queues the tree
passes. The nodes behind the roots are registered in the order stage from
the tree's flops, or from a node read that returns in that cycle, and the
compares that need the bound owner's start, which no key holds, are made
from them in the choice cycle. The record
is therefore valid two cycles after its input was taken, as the head-choice
loop of the microarchitecture document (section 3.5) asks. An activation or
a deletion first reads its map row, one every two cycles, and commits two
cycles later. A re-head (section 1.4) enters the execute stage in the cycle
after the event that called for it, ahead of any waiting record. The ready signals depend on registers only, so a record that
reads the map is taken while the hold register is empty and a served record
while the execute stage is empty.

A pass writes one entry (its node and state, or the state alone) and climbs
to the root one level a cycle. It enters the pipeline at the step that reads
its entry's children row, or its own row at the deepest level, so a pass of
a shallow entry reaches the root sooner. A step reads a level's row in the
cycle the pass writes the level below and computes the new row in the next
cycle, and the row is written to the RAM one cycle later from a register,
which keeps the check-bit encoder off the step. A read in the cycle a row
is computed, or in the cycle it is written, takes the row by forwarding, so
passes issue every cycle and see each other at every level. A pass waits
in the op queue while another pass arrives at its first step, so passes
never share a step and never overtake.

Each step compares the entry's own keys and the three minima from below
(the path entry's, the pair of siblings beside its own pair, and its
partner) all against each other in one compare level before any select, so
a step costs one subtraction after the row is read and corrected. The
position of a pass is decoded in its read cycle, so the write cycle starts
from registered selects. Stamp compares are log-depth carry trees and stamp
sums are prefix adders. The step from the level-1 row to the root register is
split in two cycles: the first merges the three minima from below into one
register, the second merges them with the root's own entry. The roots
change ``HEAP_LEVELS`` + 2 cycles after a pass of the deepest level issues.

In the cycle a pass merges the minima below the root, the winner of each
kind is known, and the row that holds it is read unless its node is kept.
A node read takes a level RAM's port in any cycle in which no pass reads
that level, one row per RAM, so a winner in another row of a level already
read waits a cycle. A read made while passes are in flight can be overtaken
by a pass that writes a node at that position, so every node write drops
the kept node and any read of it in flight. A root minimum whose node
another kind keeps is copied into its own kind's flops in the next cycle,
also while passes are in flight, so it need not be read again when the
other kind loads a new read. The roots are settled once the op queue is
empty, no pass is in flight, and the node of every root minimum is kept or
returns in that cycle. A node read that wants the row a pass
reads in the same cycle takes it from that read, and the nodes of a pass
other than a move ahead are read before those of a move ahead.

A served record or reselect does not wait for moves ahead, nor for the
passes of inserted children, queued or in flight. A move ahead changes no
candidate at the V of the choice. The node, position and state of the last
two inserted children are kept in registers beside the root, each until
roots that hold it are whole or it becomes the head, so the choice compares
them without their passes. It is offered one of them as a candidate, an
eligible child ahead of a waiting one, and of two eligible children the one
with the smaller (tier, finish), which is compared when the second is
inserted. The other, when it is waiting, is checked like the offered one.
While a move ahead's new root minimum waits for its node, the choice takes
the last whole roots, which no other pass has changed since.

A choice waits for the settled roots when a kept child would change the
lowest tier or the jump, and when a kept child is waiting and has reached
V'. A third activation while two children are kept drops the older one, and
choices then wait until every pass but those of the kept children has
landed and the roots are whole.

The table below follows one served record through the engine against the
11-cycle loop of the timing document (section 2.1). The mode router passes
the record one cycle after the class selector offers it, so the engine takes
it at D+7, and the group's next served record arrives at D+18 at the
earliest. The two passes are those of the deepest level.

=======  ====================================================================
Cycle    Step
=======  ====================================================================
D+7      served record taken, compares on the root keys (order stage)
D+8      head chosen, group record loaded, two passes queued
D+9      group record valid, pass of the served child issued (level-4 row
         read)
D+10     pass of the new head issued
D+11     new head's pass computes level 4
D+12     new head's pass computes level 3
D+13     new head's pass computes level 2
D+14     new head's pass computes level 1
D+15     minima below the root merged, node reads issued
D+16     root merged and written, second node read of a level RAM issued
D+17     roots settled, every root node kept or returning
D+18     earliest next served record of the group (roots settled here when
         three node reads meet in one level RAM)
=======  ====================================================================

The pass of an entry at level L issues into the step of level L + 1 and
reaches the root 4 - L cycles sooner, so with 16 children (levels 0 to 2)
the roots settle by D+16.

At the top, every served record that needs no transfer follows this table:
the engine takes it 7 cycles after the port stage's decision, its group
record is taken by the port stage 2 cycles later, and the port stage
decides again 2 cycles after that, so the loop closes in 11 cycles. A record
that needs a transfer takes longer by the transfers and a second settling
of the roots. Children that reach V with one start while a heavier child
holds the waiting bound need none (section 1.4), and ``make
run-top_heap_back_to_back.1`` measures 11.00 cycles per decision against
11.42. In ``make run-top_loop_heap_96.1`` many of the 96 children reach V
together, and the gaps between decisions are 10, 12 or 14 cycles, paced by
the wire. It measures 11.4255 cycles per decision against 11.424, which the
testbench passes within its allowance of 0.1% for the pacer's rounding.

An activation takes the map read and the execute stage for 3 cycles, and
records leave the input in order, so a served record offered behind it
waits for its commit. The served record then goes on while the inserted
child's pass climbs. In ``make run-top_loop_wf_staggered.1`` and ``.2``
children return in bursts of 8 to 63 while the group is decided, and the
group is decided every 11.608 and 11.612 cycles against 11.42. The time
above 11.42 goes to served records offered behind activations, to the
transfers of starts that were not moved ahead in time, and to choices that
wait for a waiting kept child that has reached V' or for a third
activation.

Each level RAM is read at most once and written at most once per cycle, by
passes and node reads. Like the DWRR banks, the heap RAMs are private to the
engine and are not split into decision and event lanes. A cycle with no
read leaves the read port of a level RAM to its scrubber. The map is read by
activations and deletions and written at their commit and when a child
leaves, at most once each per cycle.

1.6 Transfers and moves ahead
=============================

Every choice that sends a record also queues one move ahead behind its
own passes. The move takes the lowest transfer lane (below) whose waiting
minimum has reached the bound of the moves ahead, and its pass turns the
entry eligible only when the entry is still waiting and its start has
reached the bound that the pass carries. A lane minimum that a later pass
has made stale therefore leaves the entry as it is. The bound is set a
cycle after each choice to the new V plus the length of the new head,
which is the V' of that head's served record. This move issues directly
behind the choice's passes, so it has read every level before their node
reads start, and its own node reads come after theirs.

Further moves take the idle slots between choices. A move is pushed in any
cycle in which the op queue is empty, no pass other than a move or an
inserted child's is in the tree, the roots are whole, and no served record
or reselect is offered or executing. A choice's passes then issue at least
two cycles after the move, so the move reads its last level RAM row before
any node read of theirs and never holds a port that the next choice's roots
need. A pass waits while another arrives at its first step, so the move is
also held back when it would reach the first step of the served child's
pass or of any candidate head's pass in the cycle that pass issues. Moves
of one lane wait for the lane's row, as above, so a burst of returning
children in different lanes is moved at up to one child every two cycles
while the group is otherwise idle. Children not yet moved when they are
reached are left to the rule of section 1.4, and a transfer moves them when
they hold two or more starts behind an unreached owner of the bound.

A choice that needs transfers writes V' and starts the transfer unit
``vhq_heap_transfer``, which moves every waiting child whose start has
reached V' to the eligible heap, each by one pass that writes its state.
It reads no RAM. The tree keeps a copy of the waiting minimum of each
level-2 entry, taken from every write of the level-2 row, and of the own
waiting key of each level-1 entry, taken from every write of the level-1
row, and the unit reads the root entry's own key from the root register.
That gives 21 lanes (the 16 level-2 subtrees, the four level-1 entries and
the root entry), each with its smallest (tier, start).

A lane whose minimum has reached V' pushes a pass into the op queue, at most
one a cycle and the lowest lane first, and is then busy until that pass
writes the lane's row (the root, for the root lane), where the lane's next
minimum appears. Passes of different lanes are in flight together, so a
transfer costs about 5 cycles of its own lane and many lanes overlap.
When no lane is busy and no lane minimum has reached V', every waiting child
of the lowest backlogged tier that has reached V' has moved, and the choice
is made again on the settled roots with V' kept. A waiting child of the
other tier moves too when it has reached V', which is correct at any later
choice since V never goes back.

Children that reach V' with one start need no transfer, whatever holds the
bound (section 1.4). The worst case is therefore a mass of two or more
starts behind an unreached owner of the bound, reached in one record.
``heap_mass_worst`` builds it with 298 children of two starts one record
apart and a child four records later that holds the bound, and
``heap_mass_loop`` with 98. All of them move before one choice, so such a
mass of n children costs its record about 1.3 n cycles beside the loop's
2, at most 376 for a full group. A mass that is reached over k records is
moved ahead by k children before it is reached, and only the rest is
transferred.

The table below gives the figures measured by ``make test ONLY=heap`` at
full size. The transfers counted are those that the testbench's model
predicts by the rule of section 1.4 without moves ahead, and every test
also counts the transfers that the engine starts.

=====================================================  ==========================================
Figure                                                 Value
=====================================================  ==========================================
Served record taken to group record valid, roots       2 cycles (``heap_loop``, every record
settled, no transfer                                   without a transfer)
Served records, one group, next record taken 8 cycles  mean 2.0 and 2.2 cycles; the engine
after each group record                                started 13 and 63 transfers in 3,001
                                                       records, where the rule without moves
                                                       ahead needs 31 and 73 (``heap_loop.1``,
                                                       ``heap_loop.2``)
Roots settled after a group record is taken            within 7 cycles (``heap_loop_tight``, the
                                                       next record taken 7 cycles later)
As ``heap_loop`` with children that empty and return   mean 3.1 and 3.5 cycles, 100 and 199
                                                       records without a transfer by the rule
                                                       above take more than 2 cycles
                                                       (``heap_loop_return.1``, ``.2``, which
                                                       fail)
Mass eligibility, 298 children reach V with one start  no transfer, longest record 14 cycles
                                                       (``heap_mass_one``)
As above, the bound's owner one start later            no transfer started by the engine, longest
                                                       record 12 cycles (``heap_mass_blocked``,
                                                       which fails on any transfer)
Worst case, 298 children of two starts, the bound's    298 transfers before one choice, 376
owner four records later                               cycles, 1.26 cycles per transferred child
                                                       (``heap_mass_worst``, which fails above 2)
As above with 98 children                              98 transfers, 173 cycles for the record
                                                       against 2 (``heap_mass_loop``, a known
                                                       failure)
=====================================================  ==========================================

1.7 Entries and RAMs
====================

An entry is a ``heap_entry_t`` of 297 bits: state (2), node (93), the
eligible, waiting, first waiting and bound minima (42 each: position code,
tier and stamp) and the later waiting key (34). A row holds four entries,
1,188 bits, stored with its check bits as 1,339 in 19 SECDED segments. This
is above the 1,024 bits that the architecture allows a level row before its
check bits (design review finding DR-21), because the first waiting minimum
added 168 bits (section 1.10). The RAMs of one engine are listed below, each
behind ``vhq_ram_1r1w`` with SECDED, with the storage that the wrapper
chooses at full size for these widths.

========  ======================  ==========  ==============================  =====
RAM       Rows                    Data bits   Full-size storage               ``ram``
========  ======================  ==========  ==============================  =====
map       ``NUM_SUBS``            53          16 register files of 128 x 64   0
free      341 (21 tiny)           11          3 register files of 128 x 64    1
level 1   1                       1,188       flops                           2
level 2   4                       1,188       30 register files of 32 x 46    3
level 3   16                      1,188       30 register files of 32 x 46    4
level 4   64                      1,188       60 register files of 32 x 46    5
========  ======================  ==========  ==============================  =====

The root register keeps an entry in the same form. Beside it, each of the
three root minima keeps the node it last read (93 bits), with the node's
position code and a valid flag, and the tree keeps the waiting minimum of
each level-2 entry and the own waiting key of each level-1 entry (20 keys
of 42 bits) for the transfer unit. Each level RAM has a register for
the row written one cycle after its step, and every step holds three sets
of minima from below. The last whole root minima with their nodes (383
bits) are kept for a choice made while a move ahead climbs. The two kept
inserted children, each with its position and state, the flags that order
them and a count of inserted children's passes in flight take 221 bits. A pass carries two flags that no
row stores, so the level row is unchanged by the moves ahead.

The table below sets one engine beside the first build, whose minima each
carried a whole node, and beside the first build of the compact rows. None
of its columns has the first waiting minimum, which has not been
synthesized, so the last column is of the 1,020-bit row. The
cells, registers and register files come from ``make synth-unit
UNIT=vhq_heap FLIST=rtl/vhq_heap.f``, with ``PARAMS="NUM_SUBS=128"`` for the
reduced build, at a period of 2,353 ps (``SYN_THREADS=2``). The last column
is the engine at full size before that change. Its reduced build was synthesized
before the three-way merge and the transfer unit were added, so those
figures are of that earlier netlist, and the reduced build of the final
engine was not run.

=====================================  ===========  ============  ============
Figure                                 First build  Compact rows  Split root
=====================================  ===========  ============  ============
Level row, data bits                   1,776        1,020         1,020
Level row, stored with check bits      1,999        1,148         1,148
Register files, full size              195          119           119
Register files, reduced build          180          104           104
Cells, reduced build                   269,722      167,096       176,252
Registers, reduced build               45,772       27,707        32,717
Cells, full size                       not run      170,436       177,824
Registers, full size                   not run      27,766        32,952
Worst slack, reduced, estimate         31 ps        -459 ps       7 ps
Worst slack, reduced, netlist          -244 ps      -446 ps       -330 ps
Worst slack, full size, estimate       not run      -349 ps       1 ps
Worst slack, full size, netlist        not run      -391 ps       -262 ps
=====================================  ===========  ============  ============

The 119 register files at full size in that column are 19 of 128 x 64 and
100 of 32 x 46. With the wider rows the storage choice above gives 139.

A map row holds ``present``, the position (level and index), ``known`` and
the last stamp with its epoch. The free positions are handed out in order
until each has been used once and then from a FIFO of released positions.

1.8 Errors and quarantine
=========================

Corrected and uncorrectable reads are reported with ``ERR_RAM_CORRECTED`` or
``ERR_RAM_UNCORRECTED``. ``ram`` is the number in the table above and
``index`` carries the engine number in its top three bits and the row below.
One record is sent per cycle, uncorrectable first, then the lowest RAM
number, then ``ERR_GROUP_EVENT``. The source number is 6, which the shared
package does not yet name. Any uncorrectable read sets
``heap_integ_quarantine``, which stays high until the engine is bound again;
the engine itself goes on with the data it read.

A deletion names a subscriber. When the map holds it and it is not the
head, its entry is emptied, its position is freed, its last stamp becomes
its start, and ``heap_integ_delete_node`` returns its node. Otherwise
``heap_integ_delete_found`` is low. A deletion is taken only while no record
is offered.

1.9 Verification
================

The unit testbench ``tb_heap`` plays the class selector and the port stage
and checks every group record against its own WF2Q+ model of the group,
which keeps unwrapped 64-bit stamps, applies the rules of sections 1.3 and
1.4, and accepts any child of the smallest (tier, finish) when finishes tie.
Deletions are checked against the model's stamps. The tests are listed
below, each from a random initial state and under the cycle watchdog.

=============================  ==================================================================
Test                           Stimulus and check
=============================  ==================================================================
heap_random                    64 subscribers, random weights, activations, served records,
                               reselects, deferrals and deletions, port ready 70% of cycles
heap_back_to_back              served records as soon as the group record returns, port always
                               ready, activations between them
heap_loop                      16 backlogged subscribers, each served record taken 8 cycles after
                               the previous group record; records without a transfer in 2 cycles
heap_loop_tight                as ``heap_loop`` with each served record taken 7 cycles after the
                               previous group record
heap_loop_return               as ``heap_loop`` with 64 subscribers of 1 or 2 frames that
                               return while the group is decided; records without a transfer
                               in 2 cycles
heap_tiers                     half the subscribers in the excess tier
heap_wrap                      reciprocal weights near 2^24, stamps wrap past 2^32 many times
heap_full                      every one of the 341 entries used, one activation beyond refused
                               with ``ERR_GROUP_EVENT``
heap_mass_one                  298 children reach V with one start
heap_mass_blocked              as above, with the bound's owner four records later; fails when
                               the engine starts any transfer
heap_mass_worst                as above, with the 298 children split over two starts one record
                               apart; fails when no record needs a transfer or the record with
                               the most transfers takes more than two cycles per transferred
                               child
heap_mass_loop                 as ``heap_mass_worst`` with 98 children of two starts; fails when
                               the record that chooses among them takes more than 2 cycles
heap_errors                    one flipped bit in the level 1 row reported as corrected, two as
                               uncorrectable with quarantine
heap_rebind                    the group drains, the engine is unbound and bound to another group,
                               a record of the old group is dropped with one ``ERR_GROUP_EVENT``,
                               and traffic starts again from V = 0 with no last stamps
heap_reduced                   ``heap_random`` with ``NUM_SUBS`` = 128
heap_tiny                      ``heap_random`` in the tiny build (4 subscribers, 21 entries)
heap_tiny_full                 every entry of the tiny build used
heap_shaping                   ``heap_random`` at 50% excess, with 20% of served records
                               shaped, returns in either tier, shaped activations of idle
                               children, and re-keys of children in every state
heap_r2_4_committed_waiting    one committed child with a reciprocal weight 2,000 times that
                               of seven excess children, so its start is ahead of V at most
                               of its services while excess children have reached V, and at
                               least one such choice counted
=============================  ==================================================================

The testbench keeps the port's rule for re-heads (section 1.4). A re-head
that arrives while its port side is locked is dropped, and the model then
expects the next served record or reselect to name the replaced head. A
re-head of a re-keyed head is checked against the head's fields when the
re-key was taken. Every test compares ``heap_csr_rekeys`` with the re-keys
that the model applied and prints the re-heads seen. The table below gives
them for ``heap_shaping``, where most re-heads meet a locked port because
the testbench decides the group as soon as its record returns.

==================  ===============  ========  ====================  ==========================
Run                 Re-keys applied  Re-heads  Dropped while locked  Replaced head named again
==================  ===============  ========  ====================  ==========================
``heap_shaping.1``  174              119       118                   118
``heap_shaping.2``  164              124       124                   124
``heap_shaping.3``  176              131       130                   130
==================  ===============  ========  ====================  ==========================

The testbench ``tb_heap_free`` checks the free-position list on its own
(``heap_free`` at full size, ``heap_free_tiny`` with 21 entries). It releases
positions in any cycle and allocates every other cycle at most, as the
list's ports allow, in phases that drain and refill it, and checks that no
position is handed out twice, that one is offered within three cycles while
any is free, and that all of them can be handed out at the end.

The checker ``vhq_heap_chk`` asserts that a move ahead writes only a state,
that an inserted child's pass writes its node as eligible or waiting, that
the count of inserted children in flight never wraps and covers every
kept child whose pass has not landed, that a choice takes a kept child
only while another entry is the head, and that a move pushed in an idle
slot finds no other pass queued and no pass of a choice in the tree. It also
asserts the output handshake, that no input is
taken while the engine clears, heap order at every level of every heap
(each entry's minima are exactly those of its own child and its children's
row, the first waiting minimum and the later key included, and each
minimum names an entry whose own key it is, checked whenever the tree
has settled after a change), that every node the root gives is the node of
the entry its minimum names (from the cycle after the roots settle), that a
pass
never gives a child a second entry, that at most one entry is the head, and,
once every queued pass has issued, that each held entry is the one its map
row names, that each present map row names an entry holding its child, that
the head is that entry, and that the child count matches. An uncorrectable
read lets the engine go on with the data it read, so the order and root-node
assertions are off while ``heap_integ_quarantine`` is high (``heap_errors``
flips two bits of the level-1 row).

``make formal`` runs two bounded proofs of the tiny build. The RAM wrapper
is replaced by a model whose rows are cleared at reset and which corrects no
error, since no bit is flipped in the proofs. In the order proof a pass
starts only while the tree takes it, as the op queue does. The results
below are from ``make formal-heap/heap_order`` and ``make
formal-heap/heap_member`` on the engine as it stands.

================  =====  ======================================================
Proof             Depth  Property and result
================  =====  ======================================================
``heap_order``    11     heap order at every level after arbitrary passes,
                         moves ahead among them, one a cycle when the tree
                         takes them, with stamps of eight values, the first waiting minimum of each
                         entry no larger than that of any side (its own
                         entry or a child) level with its waiting key and the
                         later key no larger than the waiting key of any other
                         side or the later key of any side, and from the
                         cycle after the tree settles, the node of each root
                         minimum equal to its entry's; passes (76 s of
                         processor time on a loaded machine; depth 13 was run
                         on an earlier engine and had not finished frame 12
                         after an hour, so it is not claimed)
``heap_member``   24     each child held by at most one entry, and by exactly
                         the entry its map row names while it is active, under
                         arbitrary records and deletions from the end of the
                         binding sweep (eight cycles after reset); passes in
                         216 s on a loaded machine
================  =====  ======================================================

A three-way merge that ignores a tie of its middle side with the winner,
which gives a wrong first waiting minimum, passes ``heap_order`` at depth
11, and why the proof misses it has not been traced. The checker finds it
in ``heap_mass_one``. The moves ahead changed no merge, so that fault was
not planted again.

1.10 Limits
===========

* The last stamps of idle children age only through activations. A child
  idle while V advances by more than 2^39 would start behind V, and the
  scrubber must raise idle last stamps to V, as it does for the port stage.
* The committed head cannot be deleted through the map. It leaves by a
  reselect with no head.
* One engine alone at full size meets 2,353 ps by the layout estimate
  (+79 ps) but misses by 131 ps on its own netlist with an ideal clock
  (``make synth-unit UNIT=vhq_heap FLIST=rtl/vhq_heap.f``). What misses is
  the level RAM's read through the tile select and correction into the row
  register of a level step (about 1,050 ps before the compare starts).
  Taking the correction off the step path, or making the entry's own
  compares for all four lanes before the lane select, is not built. The
  figures of section 1.7 are older.
* A transfer keeps its lane busy for about 5 cycles, so children that all
  lie in one level-2 subtree cost about 5 cycles each, and children of one
  level-1 subtree share five lanes. This matters only for a mass of two or
  more starts (section 1.6), and no test builds one in a single subtree. The
  figure of section 1.6 holds while they are spread over the 16 level-2
  subtrees, as the positions handed out in order spread a full group.
* A mass of two or more starts that is reached in one record is still
  transferred before its choice, at about 1.3 cycles per child
  (``heap_mass_loop``, a known failure). Moves ahead take one child per
  choice and the idle slots between choices, and a move issued in the slot
  just before a record lands after that record's choice, so a burst that
  returns while the group is decided at line rate is moved only in part
  before it is reached. Holding the first waiting minimum of the second
  start as well, so that two starts need no transfer, is not built.
* A served record offered behind an activation waits for the activation's
  commit, because records are taken in order and the choice must see the
  inserted child. Three activations close together make the next choice
  wait for the oldest one's pass, and a kept child that is waiting and has
  reached V' makes the choice wait for settled roots.
* The moves ahead, the kept inserted children, the last whole roots and
  the shared node reads were added after the synthesis runs of section 1.7
  and have not been synthesized. The candidate adds six compares to the
  order stage and a four-way select to the choice cycle, the second kept
  child one start compare to the order stage and one (tier, finish)
  compare to the activation's commit, and the idle-slot moves a compare of
  pass levels on the root positions ahead of the op queue's push.
* A level row holds 1,188 bits before its check bits, against the 1,024
  that the architecture allows (DR-21). Holding each level as twice the rows
  of half the width, or dropping the position code of the waiting minimum,
  whose entry the first minimum also names, is not built.
* The mode router counts a group record owed only for a served record, a
  reselect or an activation into an empty group, so its checks fire on a
  re-head, which no record asked for (``top_uc4_peak_competing``).
* The re-head and its replaced-head registers, the tie compare of the
  choice, the 21 transfer lanes and the first waiting minimum were added
  after the synthesis runs of section 1.7 and have not been synthesized.
* Levels 2 and 3 use 4 and 16 of the 32 rows of their register files. Holding
  a level as twice the rows of half the width, read over a two-cycle step,
  is not built.
