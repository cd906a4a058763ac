.. ============================================================================
.. dwrr.rst
.. DWRR engine datasheet
.. ============================================================================

===============
1 DWRR engine
===============

1.1 Design
==========

``vhq_dwrr`` keeps the subscribers of every DWRR group on two round wheels,
one for the committed tier and one for the excess tier, and chooses each
group's committed head by Shreedhar and Varghese's deficit round robin. A
subscriber that gives way or joins is filed under the round in which it is
next credited, so the engine never reads an entry that cannot send in the
current round (the case of a small sender among large ones, second review
R2-6). A subscriber is filed on the wheel of the tier that the shaper gave
its last charge, and one that the shaper holds is kept off both wheels with
its deficit saved until it returns (section 1.7).

Each wheel has 16 fine slots, one per round of the current period of 16
rounds, and 16 coarse slots, one per period for the next 16 periods. A slot
is a list of four-entry blocks. The four entry positions are four bank RAMs
addressed by block number, so one access reads a whole block and any four
consecutive appends write each bank once. A link RAM holds the next block of
every block, an owner RAM holds the ring (group and tier) that allocated it,
and a free list hands out and takes back blocks.

The group state (committed head, working deficit, two candidates, and per
ring the round counter, entry count, occupancy bitmap, list pointers and
coarse slot summaries) is one row of the group RAM, read when an operation
issues and written when it completes. Every event runs through a six-stage
pipeline that reads the group row and one block, and writes them back in
stage 6.

The group row keeps two candidates beside the head. The current candidate is
the first entry after the head that can send in the head's round, taken from
the block that the walk read when it chose the head, or the entry filed
behind the head when the head was the last of its slot. The next candidate
is the first entry of the round after the current one, kept when an entry
that covers its frame with one quantum is filed into that empty slot. When
the current round is the last of its period, that slot is the coarse slot of
the next period. A
served or re-selected record is answered in stage 1 from the group row: by
the head itself when it stays or is credited one more round, by the current
candidate, or by the next candidate when the head's round holds no other
entry. The record leaves from a register in stage 2, two cycles after the
event issues. The filing of the old head, the walk, the block reads and the
new candidates follow in stages 2 to 6, and the walk takes the entry that was
named (section 1.9).

1.2 Ports and parameters
========================

The module header is the one given in the microarchitecture document
(section 2.3). The table below gives the behaviour of each port.

=============================  =========  ==============================================
Port                           Direction  Behaviour
=============================  =========  ==============================================
``dwrr_init_done``             out        high once every RAM has been cleared
``csel_dwrr_head``             in         ``sub_head_t`` events, valid/ready
``dwrr_port_head``             out        ``group_head_t`` records, valid/ready
``csr_dwrr_ind``               in         TBL_RING read requests (one-cycle pulse)
``dwrr_csr_ind``               out        response, one-cycle pulse
``reconf_dwrr_subcfg_*``       in         subscriber rows of the new active bank, one
                                          per cycle while a commit copies them
``dwrr_reconf_refile_busy``    out        high from a changed row until every group
                                          it marked has been refiled
``dwrr_errlog_valid/rec``      out        RAM error records, source ``SRC_DWRR``
``dwrr_csr_rekeys``            out        re-keys applied (32 bits, saturating), read
                                          as ``REKEYS``
=============================  =========  ==============================================

The parameters and the sizes derived from them are listed below.

===================  ====================================  ====================
Name                 Value                                 Full build
===================  ====================================  ====================
``NUM_SUBS``         parameter                             2,048
``NUM_GROUPS``       parameter                             256
Wheels               2 x NUM_GROUPS                        512
Blocks               NUM_SUBS + 8                          2,056
Output queue         8 records                             8
Parking slots        4 events                              4
===================  ====================================  ====================

A list of n entries spans at most ceil((n + 3) / 4) blocks, which is at most
n, so NUM_SUBS blocks hold every entry. The eight spare blocks cover blocks
on their way back through the free list. After reset every block is free and
every slot is empty.

1.3 Wheel entry
===============

Each bank row holds one ``ring_entry_t`` of 118 bits, listed below from the
most significant field.

=================  ====  =====================================================
Field              Bits  Meaning
=================  ====  =====================================================
``sub``            11    subscriber
``cls``            3     class of the subscriber's head
``length``         14    length of the subscriber's head (bytes)
``deficit``        16    deficit carried on the wheel
``due``            16    round in which the entry is next credited
``lag``            16    rounds it is credited in round ``due``
``quantum``        16    quantum (bytes per round) it was filed with
``quantum_recip``  24    reciprocal of the quantum, see section 1.6
``generation``     2     the subscriber's generation when the entry was filed,
                         see section 1.7
=================  ====  =====================================================

1.4 Round wheel
===============

Rounds are 16-bit counters per wheel, and a period is a round number shifted
right by 4. An entry due in round d while the wheel is in round R of period P
is filed as below.

=====================================  ========================================
Due round d                            Slot
=====================================  ========================================
in period P                            fine slot d mod 16
in periods P + 1 to P + 16             coarse slot (d / 16) mod 16
later                                  coarse slot P mod 16 (period P + 16)
=====================================  ========================================

Coarse slot P mod 16 is empty while the wheel is in period P, so it stands
for period P + 16, and the wheel spans 256 rounds from any round. With a
quantum of 36 bytes or more a frame of 9,216 bytes needs at most 256 rounds,
so such entries are always filed under their own round.

Each coarse slot keeps the earliest due round of its entries and a flag that
is set while they are all due in that round. A 32-bit occupancy bitmap per
wheel marks the slots that hold entries. Two priority encoders find the first
occupied fine slot from the current round and the next occupied coarse slot
after the current period, so empty rounds are skipped at once. When the fine
slots from the current round are empty, the next occupied coarse slot is
treated as follows.

================================  =============================================
Coarse slot of period Q           Action
================================  =============================================
earliest due in Q + 16 or later   skip: the wheel enters period Q, and the slot
                                  stands for period Q + 16
all entries due in one round of   splice: the list moves to that fine slot, no
Q                                 entry is read
otherwise                         cascade: entries move to their fine slots (or
                                  coarse slots of later periods) in the order
                                  they were filed
================================  =============================================

A cascade step reads the head block of the coarse slot and moves the run of
entries that share a destination, up to four, in one access. Entries due 16
periods or more after Q move to the coarse slot of period Q + 15. The group
is held while it cascades, and the step after the last one walks the fine
slots.

1.5 Scheduling rules
====================

A subscriber in the head position of its round is credited its quantum once
for every round since it was last credited. It stays the group's head while
its deficit covers its next frame, and otherwise gives way with the
remainder and is filed on the wheel of its next tier. The deficit is dropped
when the subscriber goes idle. The committed wheel is walked before the
excess wheel, and a head whose next tier is excess gives way while the
committed wheel holds entries.

Credits are lazy. A joiner and a head that gives way both count as credited
for the current round R. An entry filed with lag n is due in round R + n and
receives n quanta when it is taken. The lag is at least one, so a joiner is
placed at the tail of round R + max(1, n), behind every entry already filed
there, where n is the number of rounds its head needs from the deficit it
joins with (zero unless the shaper saved one). A joiner never enters the
current round, so two subscribers that go idle and join again in turn cannot
hold back a third that gave way into the next round (finding DR-18). Within one round the entries are served in the order they were
filed. The first entry of a block that covers its frame becomes the head (a
priority encoder over the four positions). Entries ahead of it are short by
one round because of the reciprocal, and are filed for the next round with
one more round of lag, in the same access.

A head that gives way and would be the only entry of the next round (its own
round and the next are empty, or the next round opens a period whose coarse
slot is due later or can be spliced) stays the head with one more quantum,
and the wheel advances one round. No state other than the group row changes,
so the next head after the current one is known from the group row and the
head block of the next occupied slot.

1.6 Rounds needed
=================

``quantum_recip`` is supplied with every ``sub_head_t`` and must hold

   quantum_recip = floor((2^24 - 1) / quantum), with quantum from 1 to 65,535.

An entry that is filed short of x bytes (x = length - deficit, at least 1)
is given the lag

   floor((x - 1) x quantum_recip / 2^24) + 1

with a multiply split over two stages and no divide. The lag is never above
ceil(x / quantum) and at most one below it. An entry that is one round short
when it is taken is filed for the next round, so it is credited exactly as
deficit round robin would. A quantum of zero is taken as one byte.

1.7 Events
==========

The table below gives the action for each event kind. D is the head's
working deficit, L the charged length (``decide.length``) and N the length of
the next head.

==================  ==============================  ==========================================  ========================
Event               Condition                       Action                                      Record sent
==================  ==============================  ==========================================  ========================
SUB_EV_ACTIVATE     group has a head                file on the wheel of ``head.tier``          none
SUB_EV_ACTIVATE     group empty, quantum >= N       subscriber becomes head with D = quantum    GROUP_EV_ACTIVATE
SUB_EV_ACTIVATE     group empty, quantum < N        file, walk                                  GROUP_EV_ACTIVATE
SUB_EV_SERVED       next head valid, D - L >= N     head stays, D = D - L                       GROUP_EV_SERVED
SUB_EV_SERVED       only entry of the next round,   head stays, D = D - L + quantum, the        GROUP_EV_SERVED
                    D - L + quantum >= N            wheel advances one round
SUB_EV_SERVED       otherwise, next head valid      file with D - L, walk                       GROUP_EV_SERVED
SUB_EV_SERVED       next head invalid               deficit dropped, walk                       GROUP_EV_SERVED
SUB_EV_RESELECT     ``head.valid`` = 1              as SUB_EV_SERVED with L = 0                 GROUP_EV_RESELECT
SUB_EV_RESELECT     ``head.valid`` = 0              subscriber leaves the group, walk           GROUP_EV_RESELECT
==================  ==============================  ==========================================  ========================

A deferred subscriber (SUB_EV_RESELECT with ``head.valid`` = 0) leaves the
group and its deficit is dropped. The class selector restores it later with
SUB_EV_ACTIVATE. A record's head is all zero when it is not valid. Every
SUB_EV_SERVED that names the group's head gives exactly one GROUP_EV_SERVED.
A SUB_EV_SERVED or SUB_EV_RESELECT whose ``decide.sub`` is not the group's
head, or that reaches a group without a head, changes nothing, sends no
record and is logged as ``ERR_GROUP_EVENT`` (section 1.11). Records of one group leave
in the order their events arrived. Records of different groups can overtake
one another.

The shaper's answers reach the engine through the class selector. The tier
of every filed subscriber is ``head.tier`` of its record, and the table
below gives the events that shaping adds. S is the deficit saved for the
subscriber, zero when none is saved. Activations without ``shaped`` follow
the table above with these changes.

==================  ==============================  ==========================================  =================
Event               Condition                       Action                                      Record sent
==================  ==============================  ==========================================  =================
SUB_EV_SERVED       ``shaped`` = 1,                 head leaves, D - L saved as S, walk         GROUP_EV_SERVED
                    ``head.valid`` = 1
SUB_EV_ACTIVATE     ``shaped`` = 1                  none, S kept                                none
SUB_EV_ACTIVATE     group has a head                file with deficit S on the wheel of         none
                                                    ``head.tier``, S cleared
SUB_EV_ACTIVATE     group empty, S + quantum >= N   subscriber becomes head with                GROUP_EV_ACTIVATE
                                                    D = S + quantum, S cleared
SUB_EV_ACTIVATE     group empty, S + quantum < N    file with deficit S, walk, S cleared        GROUP_EV_ACTIVATE
SUB_EV_REKEY        held in the excess ring or      file on the committed ring as a joiner      none
                    waiting, group has a head       with deficit 0, counted
SUB_EV_REKEY        held in the excess ring or      as SUB_EV_ACTIVATE of an empty group on     GROUP_EV_ACTIVATE
                    waiting, group empty            the committed ring with deficit 0, counted
SUB_EV_REKEY        the group's head, excess tier   head tier set to committed, counted         GROUP_EV_RESELECT
SUB_EV_REKEY        otherwise (committed or         none, counted                               none
                    shaped)
==================  ==============================  ==========================================  =================

A re-key names its subscriber in ``head.sub``, and the record's head must be
the one the subscriber was filed with, because the new entry takes its class
and length from it. A re-key of the group's head keeps the head and its
deficit and only sets its tier. When the tier changes, the record is
answered in stage 1 as a GROUP_EV_RESELECT that carries the head with the
committed tier (a re-head), so the port stage moves the group to the
committed tier at once (port datasheet, section 1.6). A port stage that has
a decision of the group outstanding at its table write drops the re-head,
and the SERVED record of that decision brings the head's tier. Every applied re-key adds one to
``dwrr_csr_rekeys``.

The saved RAM holds one row per subscriber (a valid bit and a 16-bit
deficit). It is read when an event issues and written in stage 6. Eight
flops per subscriber follow the write-back stage: held in the excess ring,
waiting, a 2-bit generation, and four stale marks, one per generation. A
re-key cannot take the held entry out of its slot, so the entry is left in
place, the stale mark of its generation is set, and the subscriber takes the
lowest generation that is neither its own nor marked stale. The new entry
carries that generation. In stage 2 the generation of each entry of the
block read is compared with its subscriber's, and the walk of stage 5 drops
a stale entry that it meets ahead of the new head and clears its mark.
Cascades and refiles move stale entries like any other. A stale entry stays
in the excess ring's entry count until it is dropped, and the walk passes
rounds that hold only stale entries.

A subscriber is never filed in the excess ring while its stale entry is
still there, because the excess ring is not walked while the committed ring
holds entries, and repeated re-keys would then leave stale entries without
bound. Such a filing (a head that gives way in the excess tier, or an
activation in it) files nothing. The subscriber waits off the wheels, and
its class, length and deficit are written into the waiting RAM (one row per
subscriber, 33 bits). In stage 2 a stale entry whose subscriber waits is
marked as kept, and stage 4 reads the waiting row of the first kept entry
that the walk considers. The walk files that entry one round later, when it lies
ahead of the new head, instead of dropping it. It takes the waiting row and
its subscriber's generation with a lag of one round, so the subscriber
rejoins the excess ring in the round after the one its stale entry stood
in. A second kept entry in the block ends the access before it, so every
kept entry is revived in its own round by a later access. The
operation that starts a wait revives with its own entry. A re-key of a
waiting subscriber files it on the committed ring with its own generation,
and its stale entry is dropped later as usual. A subscriber therefore has at
most one stale entry on the wheel, and every re-key is applied.

1.8 Storage
===========

Every RAM sits behind ``vhq_ram_1r1w`` with SECDED and no mirror. The table
below gives the full build, with the register file macros the wrapper
chooses.

=============  ======  ==========  ===========  ===========================  ======
RAM            Rows    Data bits   Stored bits  Macros (fakeregfile_128x64)   Count
=============  ======  ==========  ===========  ===========================  ======
Entry banks    2,056   118 (x 4)   134 (x 4)    17 deep, 3 wide, 4 banks     204
Group state    256     2,567       2,894        2 deep, 46 wide              92
Link           2,056   12          18           17 deep, 1 wide              17
Owner          2,056   9           14           17 deep, 1 wide              17
Free list      2,056   12          18           17 deep, 1 wide              17
Quanta         2,048   48          55           16 deep, 1 wide              16
Saved          2,048   17          23           16 deep, 1 wide              16
Waiting        2,048   33          40           16 deep, 1 wide              16
=============  ======  ==========  ===========  ===========================  ======

This is 1,896,136 data bits in 395 macros, and 16,384 flops hold the eight
marks of every subscriber. The quanta, saved and waiting RAMs, the 62
candidate bits of the group row and the 2-bit generations were added after
the last synthesis run, so their macros follow from the wrapper's sizing
rule and were not synthesized. A
group row holds the head (47 bits), two candidates of 30 bits (valid, ring,
subscriber, class and length), a drained flag per ring, and two wheels of
1,229 bits: round counter (16), entry count (12), cascade flag, occupancy bitmap (32), coarse
flags (16) and earliest due rounds (16 x 16), and 32 list pointers of head
and tail block and position (32 x 28).

1.9 Pipeline and timing
=======================

The stages are listed below.

=====  ===================================================================
Stage  Work
=====  ===================================================================
0      choose the operation, read the group row and the head block of the
       slot the group's next walk takes
1      charge the served length, decide stay, credit or give way, build
       the entry to file
2      shortfalls of the block entries and of the filed entry
3      credit = lag x quantum per entry, first half of the lag multiply
4      compare credit with shortfall, second half of the lag multiply and
       due round of the filed entry, walk target (ring, slot, mode and list
       pointers) from the group row without the filed entry
5      file, walk, splice, skip or cascade step, appends, new group row
6      bank, link, owner and group writes, free list, output
=====  ===================================================================

An entry filed into the walked ring ahead of the stage-4 target comes first
in walk order, so the walk then waits for a pass of its own. A walk that
finds no head, a skip and every cascade step re-enter stage 0 in
the cycle stage 6 writes. The RAMs return the old row in that case, so the
written row, entries and link are forwarded into the reads.

An event that cannot issue at once (its group has an operation in flight or
an older parked event, or the issue slot is taken) waits in one of four
parking slots, so other groups go on. ``csel_dwrr_head_ready`` is low only
while every slot is full.

Stage 1 answers a served or re-selected record as given in the table below,
and the record is pushed into the output queue from a register one cycle
later. The output queue takes that record and the write-back record of
another group in the same cycle. An answered operation sends nothing in
stage 6, and neither do the walks it re-enters.

==============================================  ===============================
Condition in stage 1                            Head of the record
==============================================  ===============================
head stays or is credited one more round        the head, with the next frame
head leaves or gives way, the wheel is empty    none
head leaves or gives way, the current           the current candidate
candidate is in the ring that will be walked
head leaves or gives way, the head's round      the next candidate
holds no other entry, the next candidate is in
the ring that will be walked
otherwise                                       not answered, sent in stage 6
==============================================  ===============================

The ring that will be walked is the committed ring when it holds entries or
the old head is filed into it. No candidate is used while that ring is
cascading. The walk takes the named entry because it reads the same slot in
the same round: entries ahead of the candidate that cannot send are passed,
the old head and any joiner are filed one round later at least, and a
re-key, a refile, a cascade or a skip drops both candidates. A next
candidate in the coarse slot of the next period is used only while that slot
is uniform, because the walk then splices it and takes its first entry. When
the old head is filed into that same coarse slot, the walk behind the answer
waits for a pass of its own, and the group is held until that pass writes
back.

An operation answered by a head that stays, or that is credited one more
round inside a period, changes only the head fields, the deficit and the
round of its ring, and leaves the walk block where it was. Another event of
the group may issue behind it once every operation of the group in flight is
of that kind and has reached stage 3. Its stage 1 takes the head fields, the
deficit and the round from the older operation in stage 4, 5 or 6, and the
older write-back replaces its row in stage 2, 3 or 4, before stage 4 reads
the wheel. An operation that promotes a candidate, or that is not answered,
holds its group until it writes back.

An activation that is neither shaped nor a re-key, of a group that has a
head, only files its subscriber. Such an activation issues while its group
has operations in flight, provided all of them are of the same kind, so a
start-up or a rebuild takes one activation per cycle (finding DR-19). A
count of operations in flight and a head flag per group decide this at
issue. These activations leave the head, the round counters and the walk
alone, so stages 1 to 4 may work from the row read at issue. The row is
replaced in every stage by the write-back of an older operation of the same
group, and stage 5 takes the row of the operation in stage 6 directly, with
the block taken from the free list in that cycle.

The figures below were measured by the unit tests
(``make BUILD=build/dwrr run-<test>.1``).

===================================================  ===========================  ================================
Figure                                               Value                        Test
===================================================  ===========================  ================================
SUB_EV_SERVED to GROUP_EV_SERVED, one sender of      12 cycles worst, 5.13 mean   dwrr_r2_6_small_among_large
64-byte frames among 2,047 of 9,216 bytes, 64-byte   (bound 12)
quanta, three periods of 144 rounds
Activations of 2,048 subscribers of one group        2,187 cycles                 dwrr_r2_6_small_among_large
Mean turnaround, events paced one per two cycles     2.65 cycles (bound 7)        dwrr_turnaround
SUB_EV_SERVED rate, 64 groups, events every cycle    one per 1.18 cycles          dwrr_throughput
Longest wait, 300 subscribers, quantum 8 B,          483 cycles                   dwrr_small_quantum
9,216-byte frames                                    (bound 1,916)
Longest wait of other groups meanwhile               18 cycles (bound 60)         dwrr_small_quantum
Quanta 1 to 63 B beside 9,216-byte frames            14.4 cycles mean, 102 worst  dwrr_tiny_quantum
===================================================  ===========================  ================================

The 12-cycle bound comes from a 25 Gb/s port sending 64-byte frames. With 20
bytes of preamble and gap a frame takes 26.9 ns, which is 11.4 cycles at
425 MHz.

A cascade of n entries takes between ceil(n / 4) and n accesses of six
cycles, depending on how many consecutive entries share a destination, and
the group waits meanwhile. A skip costs one access of six cycles per period
of 16 rounds it passes. Quanta of 36 bytes and more never skip or refile an
entry for frames up to 9,216 bytes. A smaller quantum q costs an entry one
skip or cascade step per 15 periods of its wait, that is about
9,216 / (240 q) extra accesses for a jumbo frame, and a final cascade when
its period comes.

The synthesis figures of the full build at the ASAP7 slow corner (period
2,353 ps) are listed below, each from ``make BUILD=build/<name> SYN_THREADS=2
synth-unit UNIT=vhq_dwrr FLIST=rtl/vhq_dwrr.f``. Slack is given on the
synthesis tool's layout estimate and on the netlist before layout.

==========================================  ==========  ==========  =========  ==========  ==========
Design                                      Estimate    Netlist     Cells      Registers   um2
==========================================  ==========  ==========  =========  ==========  ==========
before the refile                           +80 ps      -409 ps     167,414    not kept    not kept
with the refile                             -72 ps      -452 ps     179,856    37,471      125,964
with shaping                                -232 ps     -560 ps     225,217    43,958      136,773
with shaping and the compare tree           +55 ps      -278 ps     223,746    43,958      136,540
with the stage-1 answer, reduced build      +76 ps      -182 ps     215,942    45,898      42,004
==========================================  ==========  ==========  =========  ==========  ==========

The last row is the reduced build of 128 subscribers and 16 groups
(``make BUILD=build/syn_small SYN_THREADS=1 synth-unit UNIT=vhq_dwrr
FLIST=rtl/vhq_dwrr.f PARAMS="NUM_SUBS=128 NUM_GROUPS=16"``), whose smaller
RAMs are flops, so its cells and area do not compare with the rows above. Its
worst netlist path runs from ``valid_p5`` through the stage-5 wheel update
and the block allocation into the read register of the owner RAM. The full
build has not been synthesized with the stage-1 answer.

The compare tree finds the earliest due round of a coarse slot from the
distances of all pushed entries at once, where one compare followed
another before. The worst netlist paths of the last run still run from the
next head's tier
(``op_p5.next.tier``) through the wheel update of stage 5 to the earliest
due round of a coarse slot in the new group row. On the estimate the worst
paths are spread over stage 1 (group row to the plan), stage 4 (walk target)
and stage 5, all within 70 ps of each other. Shaping adds the saved RAM,
6,144 flops of marks and the generation compares of stage 2.

1.10 Quantum changes
====================

Every entry keeps the quantum and the lag it was filed with, and is credited
lag x quantum from them when it is taken, so it is never credited at a
quantum it was not filed with. A commit that changes quanta refiles the
wheels of the groups concerned (``vhq_dwrr_refile``), so that an entry filed
far ahead at a small quantum does not keep its due round after the quanta
are raised (finding DR-16).

While a commit copies the new active bank, the configuration banks pass every
subscriber row to the engine. A quanta RAM of one row per subscriber keeps the
group, quantum and reciprocal last committed. Each arriving row is compared
with it and written over it. A row whose quantum or reciprocal differs, or
whose old row reads back uncorrectable, marks both its new and its old group,
because an entry stays on the wheel of the group it was filed in. The commit
reports done only after every marked group has been refiled (register
document, section 7.6). The first commit after reset marks every configured
group, and refiles wheels that are still empty.

One group is refiled at a time, the lowest marked one that has no operation
in flight. The marked groups are searched in two registered levels of 16, so
a choice is two cycles old when it issues, and it is checked again then. The
group is held from its first refile step to its last, so its events
wait in the parking slots, and other groups go on. Each step is one
operation of the six-stage pipeline. It takes the head entry of one slot and
files the entry that the step before took. The taken entry, due in round d
with lag n in a ring at round R, has been credited up to round c = d - n. It
is credited e = R - 1 - c rounds at its old quantum (none when c >= R - 1)
by the credit multiply of stages 3 and 4. It is filed with its new quantum
from the quanta RAM as credited up to round max(c, R - 1). The rounds from R on
are therefore credited at the new quantum, and no entry is credited twice.
Because e is below the rounds the entry still needed, the entry never covers
its frame at that point and the file path gives it a lag of one or more.

The slots are visited from committed slot 0 to excess slot 31. The tail of a
slot when the walk reaches it marks the last entry to take, so entries filed
back into the same slot are not taken again. An entry filed into a later slot
is taken once more and is filed where it already is, because the group's
rounds do not move while it is held.

A refile of n entries takes n + 2 steps (one that reads the group row first
and one that files the last entry), plus one for each entry that lands in a
later slot, so at most 2n + 2 steps. A step takes seven cycles (six stages and
the issue after the write-back). Refile steps issue ahead of parked events
and new events, at most one in seven cycles, and never while a walk re-enters.
Other groups therefore lose at most one issue cycle in seven while a refile
runs. The figures below were measured by the unit tests
(``make BUILD=build/refile run-<test>.1``), from the last copied row to the
end of the refile.

================================================  ===============  ====================
Figure                                            Value            Test
================================================  ===============  ====================
Refile of two groups of 3 subscribers, 64-byte    66 cycles        dwrr_refile
quanta raised to 9,216 bytes
Refile of three groups of 312 subscribers less    2,209 cycles     dwrr_refile_large
their heads, 300 filed 144 rounds ahead           (7.1 per entry)
Bytes sent by another subscriber of the group     9,216 at most    dwrr_refile,
after a raise, before a large sender's first                       dwrr_refile_large
frame (bound: rounds the frame needs, plus one,
times the quantum, plus 9,216)
================================================  ===============  ====================

At the top level (``make BUILD=build/refile run-top_dr16_quantum_raise.1``)
no group sends more than one large frame in a row after the commit of
9,216-byte quanta. The test still fails, because one port holds one of its
six large frames 40,000 cycles after the commit. A round of 289 decisions
takes about 6,750 cycles there, at the head-choice loop's rate of 23 cycles
per decision, against the 3,800 cycles the test allows for.

1.11 Indirect access and errors
===============================

A TBL_RING read takes the row as a block number and returns the block in the
low bits of ``data``, laid out as below. It borrows the bank port in a cycle
without a walk read and holds back new events while it waits. A write,
another table or a row past the last block is answered with ``error`` set.

==========  =========  =============================
Bits        Width      Content
==========  =========  =============================
492 to 484  9          owner (group, tier)
483 to 472  12         next block
471 to 354  118        entry at position 3
353 to 0    354        entries at positions 2 to 0
==========  =========  =============================

Corrected and uncorrectable reads are reported with ``ERR_RAM_CORRECTED`` or
``ERR_RAM_UNCORRECTED``, source ``SRC_DWRR``, the RAM number below and the
block number as the index (the group number for the group RAM, and the
subscriber for the quanta and saved RAMs). One record is sent per cycle,
uncorrectable first, then the lowest RAM number.

A record that does not name its group's head (section 1.7) is reported with
``ERR_GROUP_EVENT``, source ``SRC_DWRR``, RAM number 0 and the named
subscriber as the index, in the first cycle without a RAM error record. One
such report waits at a time, and a second record dropped while it waits is
not reported.

==========  ==================
RAM number  RAM
==========  ==================
0 to 3      entry banks 0 to 3
4           link
5           owner
6           free list
7           group state
8           quanta
9           saved
==========  ==================

1.12 Verification
=================

The unit testbench ``tb_dwrr`` plays the class selector and the port stage
and compares every record with its own model of deficit round robin by
rounds. The model keeps a round counter per ring and, for every entry, the
round in which it is credited and the rounds it receives then. Because the
order within a round is free, it keeps every entry of the earliest round as
a candidate and follows the engine's choice among them. The tests are listed
below, each run from a random initial state.

============================  ==============================================================
Test                          Stimulus and check
============================  ==============================================================
dwrr_fairness                 64 backlogged subscribers in 4 groups, each within one quantum
                              plus 9,216 bytes of rounds x quantum, rounds within one
dwrr_big_quantum              quanta 20,000 to 60,000 bytes, the head stays for most frames
dwrr_small_quantum            300 subscribers with 8-byte quanta and 9,216-byte frames in
                              one group beside three ordinary groups, wait bounds per group
dwrr_skip_mixed               quanta of 1 to 120 bytes, frames up to 9,216 bytes
dwrr_tiny_quantum             63 subscribers with every quantum from 1 to 63 bytes, 30%
                              of frames 9,216 bytes, fairness as dwrr_fairness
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
                              corrected and uncorrectable, corrected data read back, then
                              one flipped bit in a quanta row reported once as corrected
                              when a commit row reads it, with no refile
dwrr_group_event              after the traffic of 32 subscribers in 4 groups, one
                              SUB_EV_SERVED that names a subscriber other than the head,
                              no record and one ``ERR_GROUP_EVENT`` for it, then a
                              re-select of the real head answered as the model expects
dwrr_mixed                    all of the above at once
dwrr_reduced                  ``dwrr_mixed`` with NUM_SUBS = 128
dwrr_tiny                     ``dwrr_mixed`` with NUM_SUBS = 4
dwrr_r2_6_small_among_large   one group of 2,048 subscribers with 64-byte quanta, subscriber 0
                              with 64-byte frames and the rest with 9,216-byte frames, all
                              joining with no deficit before the first decision, every
                              SUB_EV_SERVED to GROUP_EV_SERVED within 12 cycles over two
                              periods of 144 rounds at least
dwrr_refile                   four groups of one 9,216-byte sender and two 64-byte senders,
                              quanta of 64 bytes raised to 9,216 in groups 0 and 1 after
                              300 decisions, then group 0 lowered to 64 and group 2 raised
                              to 1,500, records checked against the model's refile, the
                              bound of section 1.10 after each raise, fairness after the
                              last commit
dwrr_refile_large             300 senders of 9,216-byte frames in group 0, six ordinary
                              subscribers in group 1 and six in the excess tier of group
                              2, quanta of 64 bytes raised to 9,216 after 1,000 decisions,
                              checks as dwrr_refile
dwrr_shaping                  4 groups of 48 subscribers, half in the excess tier, 15% of
                              served records shaped, returns in either tier, shaped
                              activations of idle subscribers, re-keys of subscribers held
                              in the excess ring, of heads, of waiting subscribers and of
                              others, each case but the waiting re-key reached,
                              subscribers that wait and are revived, at least one stale
                              entry dropped, and ``dwrr_csr_rekeys`` equal to the re-keys
                              sent
dwrr_r2_4_committed_waiting   one committed subscriber with 9,216-byte frames and a 64-byte
                              quantum beside seven excess subscribers with 1,500-byte
                              quanta, the committed entry chosen while excess entries wait
============================  ==============================================================

The model keeps the entry that a re-key leaves behind, marked stale, in the
excess ring. It passes a round that holds only stale entries and drops them,
as the engine does, and never offers a stale entry as a candidate. A
subscriber filed in the excess ring beside its own stale entry waits in the
model, and when the model reaches the round of that entry it moves the
waiting head into the next round with one round of credit. The order of
entries within a round is free in the model, so it does not matter that the
engine revives the entry only when its walk passes it. The testbench sends a
re-key only for a subscriber of a group with no record outstanding that is
not shaped, because the class selector activates a shaped subscriber on its
committed return.

A quanta commit in the testbench waits until no record is outstanding, sends
every subscriber row, and waits for ``dwrr_reconf_refile_busy`` to fall. The
model then refiles the changed groups by the rule of section 1.10, so every
later record is compared exactly.

The checker ``vhq_dwrr_chk`` asserts the handshake rules of both streams,
one GROUP_EV_SERVED per SUB_EV_SERVED, and the rules below on shadow copies
of every block position and block owner kept from the write-back stage.

============================  ==================================================
Assertion                     Rule
============================  ==================================================
``a_one_wheel_position``      an entry is appended only when its subscriber is
                              on no wheel, taken only from its own group's
                              wheel, and never on a wheel while it is head.
                              An entry of another generation than its
                              subscriber's is stale: a re-key makes one, from
                              an entry held in the excess ring, no two stale
                              entries of a subscriber share a generation,
                              and a stale entry is only moved or dropped
``a_active_present_once``     while no event of its group is in the engine, an
                              active subscriber is exactly once on its group's
                              wheel or its group's head, an idle one neither
``a_head_while_backlogged``   a group with entries and no event in the engine
                              has a head
``a_block_ownership``         every allocation takes a free block, every bank
                              write and release matches the block's owner
``a_activate_idle``           SUB_EV_ACTIVATE names an idle subscriber
``a_refile_block``            a refile step reads the head block of the slot it
                              takes from
``a_answer_head``             an operation answered in stage 1 writes back the
                              head that its record named
``a_answer_alone``            an operation that is not answered finishes only
                              when no answered operation of its group is in
                              flight
``a_answer_queue``            at most two answered operations of a group are
                              in flight
============================  ==================================================

A group held by a refile counts as having an operation in the engine for
``a_active_present_once`` and ``a_head_while_backlogged``, because the entry
taken by one step is off the wheel until the next step files it.

The proof ``formal/dwrr/dwrr_member.sby`` (``make formal``) checks the
membership rule of ``a_one_wheel_position`` and ``a_active_present_once`` as
immediate assertions on an engine of four subscribers in one group. The
class selector and the port stage are modelled by the harness: joiners are
idle subscribers, served and re-selected events name the group's head, and
an event is offered only when no record of its group is outstanding.
Lengths and quanta come from small tables (64, 200, 1,500 and 9,216 bytes,
quanta of 1, 64, 700 and 20,000 bytes). The RAMs are a behavioural model with
the wrapper's read and write timing, cleared at reset and without error
correction, which the RAM unit's own tests cover. The proof is bounded at
depth 20 from reset, which covers about three operations. Activations that
arrive back to back take the path that issues them one per cycle. The
harness offers a group's next event as soon as its record leaves, so
records answered in stage 1 are in both proofs, but at depth 20 the
write-back of an event that follows a kept head is not reached.

The proof ``formal/dwrr/dwrr_progress.sby`` checks service order on an
engine of four committed subscribers in one group, with quanta of at least
one maximum frame. Its harness keeps its own deficit round robin by rounds,
in which joiners and heads that give way are due in the next round, and
asserts that every new head is the one this order names, that every record
comes within its bound, and that while one subscriber waits no other
subscriber starts a second visit. No subscriber is exempt, including one
that left the group and joined again. The proof is bounded at depth 28 from
reset, which reaches the first head choice after a service and a wait across
another subscriber's visit but no second visit, so the service bound itself
is carried by ``a_waiting_served`` in simulation. Neither proof drives the
commit rows, so the refile is not in either model.

1.13 Limits
===========

The candidates are kept for one ring at a time, and the current candidate
comes only from the block that the walk read. A head at the last position of
a block whose slot goes on, a slot reached by a cascade, a coarse slot of the
next period that is no longer uniform, and a next round first filled by a
passed entry leave no candidate, and such a record is sent in stage 6, 6
cycles after its event issued. No candidate is read ahead from the following
block of a slot.

Only operations answered by a head that stays or is credited let another
event of the group issue before they write back. An operation that promotes
a candidate, and every operation that is not answered, hold the group for
the six stages, so one group takes at most one such event in 7 cycles.

Events of a group being refiled wait in the parking slots, as behind a
cascade. Four activations of that group fill them, and the input then waits
for the end of the refile, up to 7 (2n + 2) cycles for n entries.

An uncorrectable row of the quanta RAM is reported and marks its groups for
a refile. A refile takes every
entry of the group, including those whose quanta did not change. The
membership proof does not drive the commit rows, so it does
not cover the refile. The group's head keeps its deficit and takes the new
quantum at its next event.

A re-keyed subscriber joins the committed ring with no deficit, because the
deficit of its excess entry cannot be read without searching the slot. It
loses less than one frame of credit, and so does a waiting subscriber that
is re-keyed. An uncorrectable row of the saved RAM is reported and taken as
no saved deficit. An uncorrectable row of the waiting RAM is not reported,
and the revived entry keeps the class and length of the stale entry with no
deficit. Neither RAM is scrubbed. A flush clears the excess mark of every
subscriber, so a re-key finds its subscriber committed already until the
subscriber is filed again. It keeps the waiting marks, because a waiting
subscriber of another group would otherwise be lost, and a waiting
subscriber of the flushed group rejoins with the activation of the rebuild. A stale entry that a flush
removes leaves the stale mark of its generation set, so the subscriber has
one generation fewer for later re-keys, and a subscriber whose marks are all
set is no longer moved by a re-key. A subscriber with such a mark that is
filed in the excess ring waits for its next re-key or activation, because
the entry that would revive it is gone.
An activation into the committed ring beside a head of the excess tier
sends no re-head, and the head gives way at its next event. The mode router
passes a re-head that no group owes without counting it, and a re-head that
meets an outstanding reselect of its group is taken as that reselect's
answer. The engine does not know which group migrates, so a re-key of the
head of a migrating group would send a re-head that the migration unit
takes as the answer to its reselect. The membership
proof sends neither shaped records nor re-keys.

A non-uniform cascade holds its group for up to n accesses of six cycles. A
sender of small frames among many subscribers whose large frames fall due in
different rounds of one period can therefore wait for the cascade of that
period, beyond the 12 cycles of R2-6.

The group row is 2,505 bits wide and is read and written by every operation,
which is most of the engine's storage after the entry banks. The owner RAM
is written at every allocation but read only by TBL_RING, and the rebuild
sequencer that reclaims blocks cut off by a broken link is not part of this
unit. The membership proof is bounded at depth 20 and uses a RAM model.
