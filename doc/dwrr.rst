.. ============================================================================
.. dwrr.rst
.. DWRR engine datasheet
.. ============================================================================

===============
1 DWRR engine
===============

1.1 Design
==========

``vhq_dwrr`` keeps the subscribers of every DWRR group in two rings, one for
the committed tier and one for the excess tier, and chooses each group's
committed head by Shreedhar and Varghese's deficit round robin. A ring is a
linked list of four-entry blocks. The four entry positions are four bank RAMs
addressed by block number, so one access reads a whole block and any four
consecutive appends write each bank once. A link RAM holds the next block of
every block, an owner RAM holds the ring (group and tier) that allocated it,
and a free list hands out and takes back blocks.

The group's committed head is held outside the rings, in the group state,
together with its working deficit. The group state (head, and for each ring
the head and tail positions, entry count, round counter, skip and sent flag)
is kept in flops, 189 bits per group.

Every event runs through a six-stage pipeline. The bank RAMs are read when an
operation issues and written in stage 6, every cycle, under the engine's own
issue logic. A walk that finds no sender in its block re-enters the pipeline
ahead of every other operation.

1.2 Ports and parameters
========================

The module header is the one given in the microarchitecture document
(section 2.3). The table below gives the behaviour of each port.

=========================  =========  ==============================================
Port                       Direction  Behaviour
=========================  =========  ==============================================
``dwrr_init_done``         out        high once every RAM has been cleared
``csel_dwrr_head``         in         ``sub_head_t`` events, valid/ready
``dwrr_port_head``         out        ``group_head_t`` records, valid/ready
``csr_dwrr_ind``           in         TBL_RING read requests (one-cycle pulse)
``dwrr_csr_ind``           out        response, one-cycle pulse
``dwrr_errlog_valid/rec``  out        RAM error records, source ``SRC_DWRR``
=========================  =========  ==============================================

The parameters and the sizes derived from them are listed below.

===================  ====================================  ====================
Name                 Value                                 Full build
===================  ====================================  ====================
``NUM_SUBS``         parameter                             2,048
``NUM_GROUPS``       parameter                             256
Rings                2 x NUM_GROUPS                        512
Blocks               NUM_SUBS / 4 + 2 x rings + 4          1,540
Output queue         8 records                             8
Parking slots        4 events                              4
===================  ====================================  ====================

Every ring keeps one allocated tail block, even when empty, and a ring of n
entries spans at most n/4 + 2 blocks, so the free list cannot run dry. After
reset, ring r owns block r (r = group x 2 + tier) and blocks from 2 x
NUM_GROUPS upwards are free.

1.3 Ring entry
==============

Each bank row holds one ``ring_entry_t`` of 114 bits, listed below from the
most significant field.

=================  ====  =====================================================
Field              Bits  Meaning
=================  ====  =====================================================
``sub``            11    subscriber
``cls``            3     class of the subscriber's head
``length``         14    length of the subscriber's head (bytes)
``deficit``        16    deficit carried in the ring
``round``          16    round of the ring in which the entry was last credited
``need``           14    rounds the entry needs before it can send (estimate)
``quantum``        16    quantum (bytes per round)
``quantum_recip``  24    reciprocal of the quantum, see section 1.5
=================  ====  =====================================================

A stored deficit is always below the entry's head length, so it lies in
0 to 9,215. The exception is a head that still covers its next frame but
must give way to the committed ring because it moved to the excess tier. Its
deficit is kept, saturated at 65,535. The working deficit of a group's head
is 17 bits wide, because it can reach 65,535 + 9,215 right after a credit.

1.4 Scheduling rules
====================

A subscriber reaching the front of its ring is credited its quantum once for
the round. It stays the group's head while its deficit covers its next frame,
and otherwise moves to the tail of the ring of its next tier with the
remainder. The deficit is dropped when the subscriber goes idle. The
committed ring is served before the excess ring.

Each access examines the entries of one block from the ring's head position,
up to four (three when the rotating head is appended in the same access). The
first entry whose credited deficit covers its head length becomes the group's
head (a priority encoder). Entries ahead of it are credited and appended to
the tail in the same access, and entries behind it stay in place.

Credits are lazy. Every ring has a round counter R, and an entry credited in
round c receives (R - c) x quantum when it is next examined. An entry whose
round equals R has already been examined in this round, so it marks the round
boundary. When such an entry is the first one examined, the round advances
before the credit, by one if the round chose a head, and otherwise by the
skip. The skip is the smallest number of rounds that any entry appended
during the round still needs. An access stops short of a boundary that is not
its first entry.

A rotating head that joins a ring whose current round has chosen no head is
appended in an access of its own, so that its need is part of the skip.

1.5 Quantum reciprocal
======================

``quantum_recip`` is supplied with every ``sub_head_t`` and must hold

   quantum_recip = floor((2^24 - 1) / quantum), with quantum from 1 to 65,535.

When an entry joins a ring from outside (an activation or a rotating head) and
is short of x bytes (x = length - deficit, 1 to 9,216), the engine estimates
the rounds it needs as

   floor((x - 1) x quantum_recip / 2^24) + 1

with a multiply split over two stages and no divide. The estimate is never
above ceil(x / quantum) and at most one below it, and it is stored in the
entry's ``need`` field. An entry that is credited r rounds and passed is
written back with ``need`` - r (at least 1), which keeps the same error. A
dry spell therefore costs at most two passes of the ring. A quantum of zero
is taken as one byte.

1.6 Events
==========

The table below gives the action for each event kind. D is the head's
working deficit, L the charged length (``decide.length``) and N the length of
the next head.

==================  ==============================  ==========================================  ========================
Event               Condition                       Action                                      Record sent
==================  ==============================  ==========================================  ========================
SUB_EV_ACTIVATE     group has a head                append to the ring of ``head.tier``         none
SUB_EV_ACTIVATE     group empty, quantum >= N       subscriber becomes head with D = quantum    GROUP_EV_ACTIVATE
SUB_EV_ACTIVATE     group empty, quantum < N        append, walk                                GROUP_EV_ACTIVATE
SUB_EV_SERVED       next head valid, D - L >= N     head stays, D = D - L                       GROUP_EV_SERVED
SUB_EV_SERVED       alone in its ring, D - L +      head stays, D = D - L + quantum             GROUP_EV_SERVED
                    quantum >= N
SUB_EV_SERVED       otherwise, next head valid      append with D - L, walk                     GROUP_EV_SERVED
SUB_EV_SERVED       next head invalid               deficit dropped, walk                       GROUP_EV_SERVED
SUB_EV_RESELECT     ``head.valid`` = 1              as SUB_EV_SERVED with L = 0                 GROUP_EV_RESELECT
SUB_EV_RESELECT     ``head.valid`` = 0              subscriber leaves the group, walk           GROUP_EV_RESELECT
==================  ==============================  ==========================================  ========================

A head whose next tier is excess gives way while the committed ring holds
entries. A deferred subscriber (SUB_EV_RESELECT with ``head.valid`` = 0)
leaves the group and its deficit is dropped. The class selector restores it
later with SUB_EV_ACTIVATE. A record's head is all zero when it is not valid.

Every SUB_EV_SERVED gives exactly one GROUP_EV_SERVED. Records of one group
leave in the order their events arrived. Records of different groups can
overtake one another.

1.7 Pipeline and timing
=======================

The stages are listed below. Stage 3 holds the 16 x 16 credit multiply and
stages 3 and 4 the two halves of the need multiply. Stages 1 and 5 hold the
short carry-save sums of the charge and a two-level minimum of round counts.

=====  ===================================================================
Stage  Work
=====  ===================================================================
0      choose the operation, read the head block of the ring a walk takes
1      read the group state, charge the served length, decide stay or
       rotate, register the block
2      boundary test, rounds (lag R - c, or the step), shortfall
3      credit = rounds x quantum, first half of the new entry's need
4      compare credit with shortfall, add credit to deficit, need - rounds
5      priority encoder, appends, new group state
6      bank, link and owner writes, free list, group state, output
=====  ===================================================================

A walk re-enters stage 0 in the cycle its previous step writes the banks.
The RAMs return the old row in that case, so the written entries and link
are forwarded into the block read.

An event that cannot issue at once (its group has an operation in flight or
an older parked event, or the issue slot is taken) waits in one of four
parking slots, so other groups go on. ``csel_dwrr_head_ready`` is low only
while every slot is full. The figures measured by the unit tests are given
below.

===================================================  ==============================
Figure                                               Value
===================================================  ==============================
SUB_EV_SERVED to GROUP_EV_SERVED, head found in      6 cycles
the first block or kept
Each further block of a walk                         6 cycles
Events accepted                                      one per cycle (different groups)
Mean turnaround, events paced one per two cycles     6.5 cycles
SUB_EV_SERVED rate, 64 groups, events every cycle    one per 1.15 cycles
Longest wait, 300 subscribers, quantum 8 B,          462 cycles
9,216-byte frames
Wait bound in that test                              6 x (2 x ceil(n / 4) + 6) + 20
                                                     cycles for n entries
Longest wait of other groups meanwhile               19 cycles (bound 60)
===================================================  ==============================

Synthesis of the full build meets 2,353 ps at the ASAP7 slow corner by the
synthesis tool's layout estimate, with 174,593 cells of which 58,401 are
registers. The group state accounts for most of the registers.

1.8 Indirect access and errors
==============================

A TBL_RING read takes the row as a block number and returns the block in the
low bits of ``data``, laid out as below. It borrows the bank port in a cycle
without a walk read and holds back new events while it waits. A write, another
table or a row past the last block is answered with ``error`` set.

==========  =========  =============================
Bits        Width      Content
==========  =========  =============================
475 to 467  9          owner (group, tier)
466 to 456  11         next block
455 to 342  114        entry at position 3
341 to 0    342        entries at positions 2 to 0
==========  =========  =============================

Corrected and uncorrectable reads are reported with ``ERR_RAM_CORRECTED`` or
``ERR_RAM_UNCORRECTED``, source ``SRC_DWRR``, the RAM number below and the
block number as the index. One record is sent per cycle, uncorrectable first,
then the lowest RAM number.

==========  ==================
RAM number  RAM
==========  ==================
0 to 3      entry banks 0 to 3
4           link
5           owner
6           free list
==========  ==================

1.9 Verification
================

The unit testbench ``tb_dwrr`` plays the class selector and the port stage
and compares every record with its own model of deficit round robin, which
pops the front of a ring, credits one quantum and either chooses the entry or
appends it. The model credits runs of rounds in which nobody could send in
one step. The tests are listed below, each run from a random initial state.

============================  ==============================================================
Test                          Stimulus and check
============================  ==============================================================
dwrr_fairness                 64 backlogged subscribers in 4 groups, each within one quantum
                              plus 9,216 bytes of rounds x quantum, rounds within one
dwrr_big_quantum              quanta 20,000 to 60,000 bytes, the head stays for most frames
dwrr_small_quantum            300 subscribers with 8-byte quanta and 9,216-byte frames in
                              one group beside three ordinary groups, wait bounds per group
dwrr_skip_mixed               quanta of 1 to 120 bytes, frames up to 9,216 bytes
dwrr_tiers                    half the subscribers in the excess tier
dwrr_idle                     short backlogs, idle and re-activated subscribers
dwrr_many_groups              every group and subscriber of the build
dwrr_throughput               64 groups, events every cycle, one SUB_EV_SERVED per 2
                              cycles at least
dwrr_turnaround               64 groups, events one per two cycles, mean turnaround
                              of 7 cycles at most
dwrr_backpressure             ``dwrr_port_head_ready`` high 30% of cycles
dwrr_reselect                 re-headed and deferred subscribers
dwrr_errors                   one and two flipped bits in bank 0, reported once each as
                              corrected and uncorrectable, corrected data read back
dwrr_mixed                    all of the above at once
dwrr_reduced                  ``dwrr_mixed`` with NUM_SUBS = 128
dwrr_tiny                     ``dwrr_mixed`` with NUM_SUBS = 4
dwrr_r2_6_small_among_large   one group of 2,048 subscribers with 64-byte quanta, subscriber 0
                              with 64-byte frames and the rest with 9,216-byte frames, all
                              joining with no deficit before the first decision, every
                              SUB_EV_SERVED to GROUP_EV_SERVED within 12 cycles over two
                              periods of 144 rounds at least
============================  ==============================================================

The 12-cycle bound of ``dwrr_r2_6_small_among_large`` comes from a 25 Gb/s
port sending 64-byte frames. With 20 bytes of preamble and gap a frame takes
26.9 ns, which is 11.4 cycles at 425 MHz, so one group alone on such a port
must return its next head within 12 cycles.

The checker ``vhq_dwrr_chk`` asserts the handshake rules of both streams,
one GROUP_EV_SERVED per SUB_EV_SERVED, that every subscriber holds at most
one ring position and is never both head and ring entry, that every bank
write and block release matches the block's owner, that the free list is not
empty at an allocation, that a group without a head has empty rings, and
that the parking slots and the output queue never overflow.

1.10 Limits
===========

A quantum below the frame size can still hold up decisions when one
subscriber sends in every round. Round skipping then never applies, and every
rotation of that subscriber walks past all the entries that cannot send yet,
about 512 accesses in ``dwrr_r2_6_small_among_large``. The test therefore
fails against this design. Its figures are listed below for the default run
and for a run extended with ``+cycle_limit=1200000``, which covers two
periods of 144 rounds.

=====================================  ==============  ==============
Figure                                 150,000 cycles  1.2 M cycles
=====================================  ==============  ==============
Decisions                              49              4,475
Frames of subscriber 0                 49              381
Worst turnaround                       3,105 cycles    3,105 cycles
Mean turnaround                        3,078.6 cycles  266.2 cycles
Bound                                  12 cycles       12 cycles
=====================================  ==============  ==============

The owner RAM is written at every allocation but read only by TBL_RING, and
the rebuild sequencer that reclaims blocks cut off by a broken link is not
part of this unit. Rebuilt entries without a head length are not supported.
