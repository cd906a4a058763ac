.. ============================================================================
.. integrity.rst
.. Integrity unit: scrubbing, error counts, interrupts and watchdog
.. ============================================================================

=================
1 Integrity unit
=================

The integrity unit (``vhq_integ``) keeps the state RAMs of the block clean and
tells software about every error found. It drives the scrub port of the queue
table, logs what the background scrub of every other state RAM finds, counts
the error records that enter the error log by cause, turns them into interrupt
causes, and watches for groups that wait too long for a decision. Every
state RAM corrects single-bit errors on its read path (see the RAM wrapper
datasheet, Section 1.3), so a corrected error costs no decision. A group
whose structure is found damaged is quarantined and rebuilt from the
head-length mirror (Sections 1.9 and 1.10). A location table follows where
every subscriber is held and checks each head that a group structure gives
the port stage (Section 1.11), a structure audit checks the ring links
and heap maps on reads the engines already make and walks every DWRR ring
against the location table (Section 1.12), and a service audit finds a filed subscriber that its structure no longer offers
(Section 1.13).

The unit is split into the modules below. The rebuild sequencer and the
mirror are placed in the top beside ``vhq_integ``, because they sit on the
record path between the router, the engines and the merge.

=========================  =====================================================
Module                     Contents
=========================  =====================================================
``vhq_integ``              registers, queue-table scrub requests, record mux,
                           indirect tables
``vhq_integ_scrub``        scrub reports of the state RAMs into records
``vhq_integ_count``        per-cause counters and interrupt causes
``vhq_integ_watch``        backlog counts per (group, class), waiting windows,
                           age sweep
``vhq_integ_rebuild``      requests, quarantine, rebuild sequence, last head
                           per group, rebuild registers
``vhq_head_mirror``        head-length mirror (table 22)
``vhq_integ_loc``          location table (table 23), head audit, records of
                           the table, the mirror and the last-head RAM
``vhq_integ_audit``        ring walk and heap map checks (structure audit)
``vhq_integ_walk``         background walk of the DWRR rings against the
                           location table
``vhq_integ_child``        service audit of filed subscribers, inside
                           ``vhq_integ_loc``
``vhq_integ_repeat``       repeat filter of the DWRR engine's records
``vhq_dwrr_flush``         group flush and block reclaim, inside the DWRR engine
=========================  =====================================================

1.1 Ports
=========

The unit has the ports below besides ``clk`` and ``rst_n``. The watchdog inputs
are the same nets that the port stage and the queue table use.

============================  ===  ==========================================
Port                          Dir  Meaning
============================  ===  ==========================================
``init_done``                 in   the block has finished its RAM clearing
``integ_init_done``           out  the unit's own RAMs are cleared
``csr_unit_reg``              in   unit register request
``integ_csr_reg``             out  register answer, same cycle
``integ_csr_irq``             out  interrupt cause pulses (causes 4 to 9)
``csr_integ_ind_valid``       in   indirect request for tables 22 and 23
``integ_csr_ind_valid``       out  indirect answer, next cycle
``err_valid``, ``err_rec``    in   every record entering the error log
``integ_errlog_valid``        out  record of the unit (source ``INTEG``)
``integ_loc_limit``           out  ``WATCHDOG_LIMIT``, to the service audit
``integ_loc_held``            out  per port, XOFF, a PFC pause or a closed
                                   gate in the cycle before
``integ_loc_watch_valid``     out  a watchdog report, with
                                   ``integ_loc_watch_group``
``integ_qtab_scrub_valid``    out  scrub request to the queue table
``integ_qtab_scrub_ready``    in   request taken
``integ_qtab_scrub_row``      out  subscriber row to scrub
``ram_integ_scrub``           in   scrub report of every state RAM
``port_qtab_decide_*``        in   decisions, valid, ready and ``decide_t``
``csel_port_backlog_*``       in   class backlog changes per (group, class)
``port_xoff``, ``pfc_pause``  in   pause levels per port and class
============================  ===  ==========================================

1.2 Queue-table scrub
=====================

The unit keeps a subscriber row pointer and raises a scrub request for it
whenever ``CTRL.QTAB_SCRUB`` is set. The request stays up with the same row
until the queue table takes it, and the pointer then moves to the next row,
wrapping after ``NUM_SUBS - 1``. Each wrap counts one pass in
``QTAB_SCRUB.PASSES``. The queue table reads its counts, head-cache and
backlog tables at that row in the event-lane cycle it owns (one in eight) or
in any idle event cycle, and logs what the RAMs corrected. An armed gate
command or an enqueue held behind its queue's decision can take the
scrubber's slot, but never two turns in a row (Queue table, Section 1.2). A
pass therefore takes at most 2,048 x 16 = 32,768 cycles, or 65,536 cycles
while such traffic meets the scrubber's turns, and
a double-bit error in any row of these tables is logged within one pass. Clearing the enable lets the waiting
request be taken and raises no further one.

1.3 Scrub reports of the state RAMs
===================================

Every state RAM outside the queue table runs the wrapper's background scrub
(RAM wrapper datasheet, Section 1.6). Each wrapper reports the row it has just
read back on a ``scrub_report_t``, and the reports of all wrappers reach the
unit as one vector, ``ram_integ_scrub``, in the order of the table below. The
unit's own backlog and age RAMs fill their two places from inside the unit, so
the top ties those two inputs low. Places of heap engines, statistics or gates
that are not built are tied low as well.

=====  ======  ==========  ===========================================  ==============
First  Places  Source      RAM codes                                    ``INDEX``
=====  ======  ==========  ===========================================  ==============
0      3       ``CSEL``    0 class row, 1 deferred next, 2 look-ahead   row
3      9       ``DWRR``    0 to 3 banks, 4 link, 5 owner, 6 free list,  row
                           7 group state, 8 quantum
12     4       ``RECONF``  0 and 4 subscriber banks 0 and 1, 1 and 5    row
                           group banks 0 and 1
16     1       ``RECONF``  9 last head of the mode move                 group
17     8       ``SHAPER``  0 subscriber buckets, 1 group buckets,       row
                           2 slot heads, 3 elements, 4 and 5
                           subscriber map banks, 6 and 7 group map
                           banks
25     2       ``GATE``    2 and 3 list banks 0 and 1                   row
27     8       ``STATS``   0, one place per class                       queue
35     1       ``INTEG``   3 error log                                  row
36     2       ``INTEG``   1 backlog counts, 2 watchdog age             group
38     48      ``HEAP``    per engine, 0 map, 1 free list, 2 to 5       engine and row
                           levels 1 to 4
=====  ======  ==========  ===========================================  ==============

The RAM codes follow the unit's own records where the unit has one for the
RAM. ``INDEX`` of a heap record holds the engine in bits 13:11 and the row
below, and a statistics record names the queue (row times 8 plus the class).

A report with either flag set is held in a pending register of its place,
which keeps the row and what was found. A sweep visits one place per cycle
and turns the first pending finding it meets into a record with the cause
below. The record waits until no watchdog or RAM record of the unit's own
takes the unit's error log input, and the sweep then rests for 32 cycles, so
the unit's holding register in the error log is empty before the next record.
A finding that meets a full pending register is dropped and counted in
``RECORDS_LOST``. The next pass finds the row again, since the wrapper does
not write back a lost row and a corrected row left behind by a full repair
queue stays damaged.

=================================  ===================  ====================
Report flags                       Cause                Counter
=================================  ===================  ====================
``corrected``                      ``RAM_CORRECTED``    ``CORRECTED``
``corrected`` and
``uncorrectable``                  ``RAM_REPAIRED``     ``REPAIRED``
``uncorrectable``                  ``RAM_UNCORRECTED``  ``UNCORRECTED``
=================================  ===================  ====================

A record takes 34 cycles of the sweep, so a finding waits at most
86 x 34 = 2,924 cycles when every place holds one, and a few cycles when it is
alone. ``pass_done`` is not used by the unit.

1.4 Error counters and interrupt causes
=======================================

The unit sees every record as it enters the error log, before the holding
registers, so a record that the log loses as an overflow is still counted. The
table below lists the counters and the causes they count.

=======  ===================  ====================  ===================
Counter  Name                 Record cause          Interrupt cause
=======  ===================  ====================  ===================
0        ``CORRECTED``        ``RAM_CORRECTED``     ``CORRECTED``
1        ``UNCORRECTED``      ``RAM_UNCORRECTED``   ``UNCORRECTED``
2        ``REPAIRED``         ``RAM_REPAIRED``      ``CORRECTED``
3        ``UNMATCHED``        ``RSP_UNMATCHED``     ``PROTOCOL``
4        ``TIMEOUT``          ``RSP_TIMEOUT``       ``PROTOCOL``
5        ``RSP_LENGTH``       ``RSP_LENGTH``        ``PROTOCOL``
6        ``WATCHDOG``         ``WATCHDOG``          ``WATCHDOG``
7        ``AUDIT``            ``AUDIT``             ``AUDIT``
=======  ===================  ====================  ===================

A record of cause ``REBUILD`` raises ``REBUILT`` and has no counter. An
interrupt cause is pulsed one cycle after the record, and the register file
holds it in ``IRQ_STATUS``. A counter adds all records of its cause that
arrive in one cycle, three cycles after they arrive. It stops at 0xFFFFFF and
sets its ``SATURATED`` bit when a record could not be added, so a count is
never wrong without saying so. Writing 1 to ``SATURATED`` clears the count and
the bit in the cycle after the write, and records that reach the counter in
that cycle start the new count.

1.5 Starvation watchdog
=======================

A group is waiting while it has backlog in at least one class whose PFC pause
is low on its port and the port's XOFF is low. A group that has waited, with
no decision, for longer than ``WATCHDOG_LIMIT`` cycles is reported once with
an error record of cause ``WATCHDOG`` (``RAM`` 0, ``INDEX`` the group), and
the report starts a service audit of the group (Section 1.13). It can
be reported again only after it has been served or has stopped waiting. A limit
of 0 turns the watchdog off, which is the reset state.

The unit keeps its own count of backlogged subscribers per (group, class) from
the ``csel_port_backlog`` changes, in a RAM of one row per group. A change
reads its row when it arrives, steps the count in the next cycle and writes the
row in the cycle after, and the two rows still on their way to the RAM are
forwarded to a later change of the same group. A count that would wrap is left
as it is. The class backlog bits per group are kept in flops beside it.

Waiting is judged in sweeps of 256 cycles (the number of groups rounded up to
a power of two). Between two visits of its group, one flag records a decision
and another records any cycle in which the group was not waiting. At each
visit an age RAM row holds the number of whole sweeps the group has waited. A
set flag restarts the age at zero, and otherwise the age grows by one. The
group is reported when its age reaches ceil(``WATCHDOG_LIMIT`` / 256) sweeps.
A report therefore follows at least ``WATCHDOG_LIMIT`` cycles of waiting and at
most ``WATCHDOG_LIMIT`` + 514 cycles.

On a gated port only the classes whose gate is open count as free of pause.
A group that the shaper holds is not waiting. It is marked by the shaper's
answer and cleared by its return, as the port stage does.

1.6 Records of the unit
=======================

The unit reports on its own source (``INTEG``), one record per cycle. The
``RAM`` field names the table below. When two records meet in a cycle, the
watchdog report goes first, then the age RAM and then the backlog RAM, and the
one that loses is counted in ``RECORDS_LOST``. A scrub record (Section 1.3)
waits for a cycle that none of these takes, and carries the source of the unit
that owns the RAM.

=====  ==================  ============================================
RAM    Table               Causes and ``INDEX``
=====  ==================  ============================================
0      none                ``WATCHDOG``, the group
1      backlog counts      ``RAM_CORRECTED``, ``RAM_UNCORRECTED``, the group
2      watchdog age        ``RAM_CORRECTED``, ``RAM_UNCORRECTED``, the group
4      none                ``REBUILD``, the group
5      head-length mirror  ``RAM_UNCORRECTED``, the mirror row
6      last head           ``RAM_UNCORRECTED``, the group
8      last served record  ``RAM_UNCORRECTED``, the group
=====  ==================  ============================================

The rebuild sequencer sends its records (RAM 4 to 6 and 8) in the unit's slot
of the error log in cycles in which ``vhq_integ`` sends none.

An uncorrectable age row restarts the age of its group. An uncorrectable
backlog row is used as read, so the class bits of that group can be wrong
until its counts return to zero.

The indirect tables of the unit (22 ``HEAD_LENGTH`` and 23 ``INTEG``) belong to
parts that are not built. Every access to them ends with ``ERROR`` in the cycle
after the request.

1.7 Verification
================

The unit testbench (``dv/integ``) drives the unit alone with a model of the
counters, the interrupt causes, the queue-table scrub handshake and the
watchdog. The watchdog model tracks every wait from the backlog changes,
decisions and pause levels, and fails a report that comes before the limit or
a wait that passes the limit by more than 520 cycles unreported. The checker
``vhq_integ_chk`` asserts the scrub handshake, the register window, the
indirect answer, the interrupt bits and that a counter never falls or leaves
saturation without a clear. It also asserts that a scrub record holds until it
is sent, is sent as it was held, carries a RAM cause and follows the previous
one by at least 31 idle cycles. The tests below each run with two seeds.

=================  =============================================================
Test               Stimulus and check
=================  =============================================================
``counters``       random records on every source for 3,000 cycles, counters
                   read and cleared under traffic, one counter driven past
                   0xFFFFFF from a backdoor start value
``regs``           reset values, byte strobes, every word of the unit window
                   (hits only on its own words), tables 22 and 23 refused
``scrub``          the scrub handshake against a random ready, rows and passes
                   read back, the enable cleared and set again
``watchdog``       back-to-back backlog changes of one group read back as the
                   class bits, then random backlog, decisions, XOFF and PFC
                   over all groups with limits of 1,000, 300 and 0
``ram_errors``     single and double flips in the age RAM and single flips in
                   the backlog RAM, each logged with its RAM and row
``scrub_reports``  findings of every kind on every place of
                   ``ram_integ_scrub``, then bursts on a few places, each
                   record matched to a finding by source, RAM, ``INDEX`` and
                   cause, records at least 32 cycles apart, and every finding
                   either logged or counted in ``RECORDS_LOST``
``reset``          reset in mid-traffic, then the counters and the scrub again
=================  =============================================================

The top-level tests below use the full design (``make run-<test>.1``).

===========================  ==================================================
Test                         Check
===========================  ==================================================
``top_integ_scrub_single``   two windows of 20,000 cycles of use-case-1
                             traffic from reset, the second with a single-bit
                             flip in the last row of 44 RAMs (one of each kind
                             per unit), make the same number of decisions, and
                             every flip is found within 65,536 cycles and
                             logged when the scrub found it
``top_integ_scrub_double``   a double flip in copy 0 of the last row of the
                             same 44 RAMs under use-case-1 traffic, each found
                             within 65,536 cycles as lost (repaired for the
                             mirrored banks) and logged, with the detection
                             cycles and the longest pass of every RAM printed
``top_integ_single_flip``    two windows of 20,000 cycles of use-case-1
                             traffic from reset, the second with ten single-bit
                             flips into the counts and class-row RAMs, make the
                             same number of decisions
``top_integ_double_flip``    a double flip in one copy of a busy counts row and
                             in both copies of an idle row, each logged within
                             one scrub pass (measured), with both interrupt
                             causes and the counters
``top_integ_protocol``       lost, repeated and length-less responses under
                             traffic with the 1,024-cycle time-out, logged,
                             ``PROTOCOL`` raised, counters equal to the log
``top_integ_watchdog``       two groups of a 100 Mb/s port with 1,518-byte
                             frames reported against a limit of 20,000 cycles,
                             the groups of a 25 Gb/s port never
``top_integ_rebuild_dwrr``   a double-bit flip in the head block of a DWRR
                             group of use-case-1 traffic, found and rebuilt,
                             every frame sent once, and decisions per port
                             over 20,000 cycles against a run without the flip
``top_integ_rebuild_heap``   the same with a double-bit flip in level 1 of the
                             heap engine of a WF2Q+ group
``top_integ_rebuild_time_``  one group of 2,048 DWRR subscribers (``dwrr``) or
``dwrr``, ``_heap``          341 heap children (``heap``) on a 100 Mb/s port,
                             rebuilt on a register request and timed
``top_integ_scrub_survey``   idle read cycles of 25 RAMs and the queue-table
                             scrub pass under use-case-1 traffic (RAM wrapper
                             datasheet, Section 1.7), and the same with eight
                             WF2Q+ groups (``top_integ_scrub_survey_mixed``)
===========================  ==================================================

1.8 Timing
==========

``make synth-unit UNIT=vhq_integ FLIST=rtl/vhq_integ.f`` gives the figures
below at the full size. The longest path runs from the backlog RAM's read data
through the count step into the row register of the next stage. The pending
registers and the sweep of Section 1.3 add about 5,400 cells and 1,300
registers.

=========================  ==================
Figure                     Value
=========================  ==================
Slack, layout estimate     +22 ps
Slack, netlist             +139 ps
Cells                      22,878
Registers                  5,277
Cell area                  5,280 um2
=========================  ==================

``make synth-unit UNIT=vhq_integ_loc FLIST=rtl/vhq_integ_loc.f
PARAMS="NUM_SUBS=2048"`` gives the figures below for the location table. The
longest path runs from the registered class selector record through the
write select of the head-write queue into the SECDED encoder of a slot RAM.
The netlist misses the period by 22 ps, while the layout estimate meets it.

=========================  ==================
Figure                     Value
=========================  ==================
Slack, layout estimate     +62 ps
Slack, netlist             -22 ps
Cells                      18,475
Registers                  3,315
Cell area                  11,481 um2
=========================  ==================

1.9 Quarantine and rebuild
==========================

A group is rebuilt when its structure reads an uncorrectable row, when
software asks for it (``REBUILD_START``), or when the watchdog reports it
and ``REBUILD_CTRL.WATCHDOG`` is set. The sequencer takes the requests from
the records that enter the error log, as listed below, a cycle after they
enter it, and keeps one pending bit per group. Groups are rebuilt one at a time, lowest first.

=====================================  ========================================
Record                                 Group rebuilt
=====================================  ========================================
``RAM_UNCORRECTED``, source ``DWRR``,  the owner of the block in ``INDEX``,
RAM 0 to 4 (banks, link)               read from the DWRR owner RAM, while
                                       the block is in use
``RAM_UNCORRECTED``, source ``DWRR``,  ``INDEX``
RAM 7 (group state)
``RAM_UNCORRECTED``, source ``DWRR``,  every DWRR group
RAM 5 (owner)
``RAM_UNCORRECTED``, source ``HEAP``,  the group bound to the engine in the
RAM 0 to 5                             top three bits of ``INDEX``
``WATCHDOG``, source ``INTEG``         ``INDEX``, with ``CTRL.WATCHDOG`` set
``AUDIT``, source ``INTEG``            ``INDEX``
=====================================  ========================================

A report of the group that arrives during its rebuild, before the flush has
ended, is taken as the same fault. A refile mends no fault, so a report
that arrives during a refile of the group stays pending and rebuilds the
group after the refile, and one that arrives in the cycle the refile starts
turns that pass into a rebuild. An uncorrectable owner row of the DWRR
engine names no group, so every group in DWRR mode is rebuilt, lowest first. An
uncorrectable free-list row damages no group and starts no rebuild, because
a rebuild cannot return the lost entry, and that block stays out of use
until reset. A lost bank or link row of a free block starts no rebuild
either, because the block belongs to no group and its rows are written
again before its next owner reads them. The sequencer takes the in-use bits
from the DWRR engine for this check.

The DWRR engine reads a lost row again on every visit until the row is
rewritten, so its records pass a repeat filter (``vhq_integ_repeat``) in the
top before they reach the error log, the counters and the sequencer. An
uncorrectable record of the same RAM and ``INDEX`` as the last one kept is
dropped until a rebuild ends or 65,536 cycles have passed.

The sequencer takes the router and the merge in the place of the migration
unit, as a migration whose source and destination are the group's own
engine, so the two never run at once. A rebuild starts only while no
migration runs and the router's hold buffer is empty. Its steps are listed
below.

1. The group is quarantined: the port stage leaves it out of its choice and
   goes on with its other groups. The router holds the group's new records
   in its hold buffer.
2. The sequencer waits until the port stage has taken every record that the
   engine owes the group, and reads the head that the port stage holds from
   a table of the last head taken per group. The wait ends after 1,024
   cycles, because a record that the engine dropped is never answered.
3. The structure is flushed. The DWRR engine clears the group row and gives
   every block that the group owns back to the free list, including blocks
   cut off by a broken link. A heap engine runs its binding sweep, which
   clears the map and the tree.
4. The held head is activated first, so that it is the structure's head
   again, and the engine's answer to it is dropped at the merge because the
   port stage already holds that head. The held head keeps its deficit
   across the rebuild (a top-level run measured it), so its visit goes on.
   The sequencer waits at most 1,024
   cycles for that answer after the scan, so a lost answer cannot hold the
   group in quarantine.
5. The mirror is read one row of eight subscribers at a time. Every other
   subscriber that it shows in the group is activated, one a cycle at most,
   with its subscriber row of the active bank. A subscriber whose row names
   another group is handed to that group instead (below).
6. When the wait of step 2 ran out, the group's last served or reselect
   record is sent to the engine again, now that the structure holds the head
   it names. Its answer goes to the port stage, which releases the group,
   and settles the router's count of owed records.
7. The quarantine ends, the held records go to the engine, and a record of
   cause ``REBUILD`` raises ``IRQ_STATUS.REBUILT``.

The router's hold buffer has four places, as for a migration. A fifth
record of the group that arrives during the rebuild, which can only be an
activation because the group makes no decision, holds the router's input
until the rebuild ends.

Each subscriber is re-stamped by the migration rules. A DWRR subscriber
joins the wheel of its tier with no deficit and is filed by its shortfall
from the head length in the mirror. A heap child starts at the group's
virtual time with the finish start + length x reciprocal weight. No queue is
lost or served twice, because a decision already issued for the group finds
the same head in the rebuilt structure, and the mirror holds exactly the
subscribers that the structure held before the fault (Section 1.10). A group
whose port stage holds no head had no subscriber in its structure, and is
flushed without a scan (``REBUILD_LAST.HEADLESS``).

The record sent again in step 6 comes from a RAM of one ``sub_head_t`` per
group, written with every served or reselect record that the router takes
from the class selector. The port stage sends no other such record for a
group until the last one is answered, so the row holds the record that was
lost. It is sent only when it names the head read in step 2 and the port
stage has taken no answer of its kind for the group since (one flag per
group). An uncorrectable row skips the record and is logged (RAM 8). The
RAM is scrubbed in the background, and the location table logs its
findings.

A group is also refiled when a commit moves one of its subscribers to another
group (reconfiguration datasheet, Section 2). A refile runs the same steps as
a rebuild and takes its turn with the rebuilds, lowest group first, with the
differences below. In step 2 it also waits until the port stage has no
decision, reselect or record of the group in flight, and the router passes the
group's records until then, because the record that ends a decision may be on
its way. It holds them from the cycle the wait ends. In step 4 the port stage
drops its head, whether or not that subscriber stays in the group, and the
first subscriber filed, which is the held head when it stays, reaches the port
stage as the group's activation. The group therefore starts again from the
port's virtual time, and does not take every choice of its port on its old
start until it has caught up with the port's other groups. It runs whatever
``REBUILD_CTRL`` holds, logs no record, raises no interrupt, is not counted in
``REBUILD_COUNT`` and leaves the ``REBUILD_LAST``, ``REBUILD_CYCLES`` and
``REBUILD_CHILDREN`` registers as they were. A refile of a group whose port
stage holds no head ends after step 2, because the group's structure is empty.
A refile asked for while the same group is refiled runs again after it. A
refile whose wait for owed records runs out goes on as a rebuild (step 6),
because a record that was never answered shows a damaged structure.

In every pass, rebuild or refile, a subscriber is filed by the group of its
row in the active bank. One whose row names another group is not filed back.
It leaves the old group's active count in the router, its class backlog is
charged to its new group (Section 2 of the reconfiguration datasheet), and it
is then sent to the router as an activation of its new group, ahead of the
class selector's records. It therefore joins the new group's engine, mode and
port like any activation. When a refile drops the port stage's head, the last-
head table is cleared and the location table is shown a record of the old
group without a head, and the first subscriber filed back, if any, reaches the
port stage as the group's activation instead of being dropped at the merge.
Step 2 makes sure that no decision of the old group is in flight when the head
is dropped, so no queue is served twice. A rebuild keeps the held head in the
group even when its row names another group, because a decision may still be
in flight for it, and asks for a refile of the group, which moves it.

The DWRR flush waits until the group has no operation in the pipeline and
the parking slots are empty, holds the group for one cycle and writes its
row to zero, which ends the flush. It then reads the owner RAM from block 0
to the last, one row a cycle, while the group is filled again. A block goes
back to the free list when its owner is the group and it is stale, that is,
it was in use when the row was cleared and has not been handed out since.
An in-use bit per block is set when the free list hands the block out and
cleared when it takes it back, because the owner RAM keeps the last owner
of a free block, and the stale bits are a copy of them taken at the clear.
A block goes back in a cycle without a write-back of the pipeline, and its
four bank rows and its link row are written to zero in that cycle, so that a
damaged row is not read again by the block's next owner. The group's next
walk block is reset with its row for the same reason. A flush asked for
while the walk runs starts when it ends.

The times below were measured at the top level (``make run-<test>.1``),
from the error record or the register write to the ``REBUILD`` record.

====================================  ============  ========  ===============================
Case                                  Subscribers   Cycles    Test
====================================  ============  ========  ===============================
DWRR group, double flip in a block    4             531       ``top_integ_rebuild_dwrr``
Heap group, double flip in level 1    4             2,577     ``top_integ_rebuild_heap``
Full heap engine                      341           3,171     ``top_integ_rebuild_time_heap``
DWRR group of 2,048 subscribers       2,048         3,096     ``top_integ_rebuild_time_dwrr``
====================================  ============  ========  ===============================

A heap flush takes one cycle per subscriber row (2,048 at full size), and
the scan two cycles per mirror row (512). The DWRR engine takes one
activation per cycle. The other ports kept at least 96% of their decisions
during both fault tests, against at least 90% required.

The registers of the sequencer are listed in the register document
(Section 7.10).

1.10 Head-length mirror
=======================

The mirror holds, for every subscriber, whether its group's structure holds
it, its group, and the class, length and tier of its head. It is written
from every record that an engine takes from the router, so it follows the
structure in the order the structure sees its records, including the
records of a migration and of a rebuild. A slot is written as listed below.
A re-key record leaves the slot as it is.

=====================  ===========================================
Record                 Slot
=====================  ===========================================
``SUB_EV_ACTIVATE``    held, unless ``shaped`` is set
``SUB_EV_SERVED``      held while the next head is valid and
                       ``shaped`` is clear
``SUB_EV_RESELECT``    held while the new head is valid
=====================  ===========================================

A row holds eight slots of 27 bits. Each slot position is a RAM of its own
with SECDED and two copies, so a record writes its slot without reading the
row, and an error in one slot does not spoil the other seven. A slot that
neither copy can correct is skipped by the scan and reported (RAM 5). The
slot RAMs and the sequencer's last-head RAM are scrubbed in the background,
and their findings are logged by the location table (Section 1.11). The
class selector needs no port of its own for the mirror.

The mirror takes the place of the queue table's class-backlog bitmap in the
scan. A subscriber with backlog can be out of its structure (deferred,
shaped, or with an activation still on its way to the engine), so only the
records that the engine has taken tell which subscribers the rebuilt
structure must hold.

Table 22 (``HEAD_LENGTH``) is not yet readable through the indirect
interface.

1.11 Location table and head audit
==================================

The location table (``vhq_integ_loc``, table 23) holds, for every
subscriber, the group and the place where the block holds it, as a
``sub_loc_e``. It follows the records that the router takes from the class
selector and the heads that the port stage takes from the group structures,
as listed below.

=====================  ======================  ==============================
Record                 Condition               Location
=====================  ======================  ==============================
``SUB_EV_ACTIVATE``    ``shaped`` clear        ``LOC_STRUCT``
``SUB_EV_ACTIVATE``    ``shaped`` set          ``LOC_WHEEL``
``SUB_EV_SERVED``      next head, not shaped   ``LOC_STRUCT``
``SUB_EV_SERVED``      next head, shaped       ``LOC_WHEEL``
``SUB_EV_SERVED``      no next head            ``LOC_UNFILED``
``SUB_EV_RESELECT``    new head                ``LOC_STRUCT`` or ``LOC_WHEEL``
``SUB_EV_RESELECT``    no head (deferred)      ``LOC_DEFERRED``
``SUB_EV_REKEY``       any                     ``LOC_STRUCT``
group record taken     head valid              ``LOC_HEAD``
group record taken     held head replaced      ``LOC_STRUCT`` (held head)
=====================  ======================  ==============================

The table also keeps, for every group, the head that the port stage holds
(subscriber, class and length) and a flag that is set when the head is
taken and cleared when a class selector record of that subscriber files it
again. A served or reselect record files the held head before the engine
answers it, so the flag is clear when the next head arrives. A re-head sent
after a re-key or a wheel return puts another subscriber in place of the
held head without such a record, and the engine puts the held head back in
its structure. A group record that names another subscriber while the flag
is set therefore writes the held head back as ``LOC_STRUCT``. A rebuild or a
migration leaves the port stage's head in place and sends no group record
to the table, so the held head stays filed as the head. The held heads are
kept in two RAMs of ``NUM_PORTS`` x 16 rows, one read by group records and
one by class selector records. A head is written a cycle after its record,
and the heads of the last two records are forwarded over the read data. They are rewritten at every head taken and are not scrubbed. A
held head that cannot be corrected is taken as filed again, and no
write-back is made.

A second flag per group is set when a reselect record puts the held head in
place. It is cleared by the next group record of the group and by a class
selector record that files the held head again. The engine's answer to the
served record of the head that the re-head replaced can name the re-head's
subscriber again, although it was not taken from the structure a second
time. The head check accepts that one record, and a later record that names
the subscriber before it is filed again is a finding.

A third flag per group is set by a served record of the held head's
subscriber, which shows that the port stage has decided the held head, and
is cleared by the next group record of the group. The engine's re-head after
a re-key of the held head can leave after that decision. The port stage
drops such a re-head, because the decision is outstanding, and the served
record has already filed the subscriber with its next head. A reselect
record that names the held head's subscriber while the flag is set is
therefore neither checked nor taken as the held head, and it writes no
location.

An entry is 11 bits (group and location). Each of the eight slot positions
of a row is a RAM with SECDED, written without a read, and the table is kept
in two copies written together. Copy 0 answers the move scan and copy 1 the
head check, so neither waits for the other. A head write or write-back that
meets a class selector write of the same slot RAM waits in a queue of
eight, which takes two writes in a cycle. A queue of
four overflowed in ``top_uc1_mixed_ci`` at two cycles per decision, and the
checker asserts that no head write meets a full queue. Every slot RAM is
scrubbed in the background.

The move scan of the mode mover reads one row of eight subscribers through
the port below. The request is always taken, and the answer comes two
cycles later. A slot that cannot be corrected is returned as read.

=======================  ===  ======================  ==========================
Port                     Dir  Width                   Meaning
=======================  ===  ======================  ==========================
``move_loc_rd_valid``    in   1                       read request, cycle t
``move_loc_rd_row``      in   ``SUB_W`` - 3           row, subscribers row x 8
                                                      to row x 8 + 7
``loc_move_rd_data``     out  8 x ``sub_loc_e``       locations, cycle t + 2
=======================  ===  ======================  ==========================

Every head that the port stage takes from a group structure is read from
copy 1 in the cycle it is taken and checked in the next. The subscriber must
be filed as ``LOC_STRUCT`` in the group of the record. A head of another
group, of a subscriber that is idle, deferred, shaped or already the port
stage's head, is an audit finding. A reselect record may also name the held
head, filed as ``LOC_HEAD``, when a re-key or a return changed only its
tier. Any record may name a held head filed as ``LOC_HEAD`` while the
group's re-head flag is set. The write of the cycle of the read is
forwarded, and the newest write still waiting in the queue stands for the
entry. Groups held by a
rebuild or a migration are not checked, and a row that cannot be corrected
is not checked either. A finding is logged as cause ``AUDIT``, source
``INTEG``, RAM 7, ``INDEX`` the group, and with ``REBUILD_CTRL.ENABLE`` set
the sequencer rebuilds the group.

A served or reselect record that does not name its group's head is dropped
by the DWRR engine and logged as ``ERR_GROUP_EVENT`` with the subscriber as
``INDEX`` (DWRR datasheet, Section 1.11). The group then waits for an answer
that never comes, so the table reads the subscriber's group from copy 1 in a
free cycle and logs it as an audit finding, which has the group rebuilt
(Section 1.9). One such record waits at a time, and one that meets it is
dropped. In ``top_integ_starved_child`` the finding followed the planted
entries by 1,750 cycles, and the group was rebuilt 1,552 cycles later
(``make run-top_integ_starved_child.1``).

The module also logs the scrub findings of its own RAMs (RAM 7, ``INDEX``
the row), of the mirror (RAM 5), of the last-head RAM (RAM 6) and of the
last-record RAM (RAM 8), with the causes of Section 1.3. It holds one audit finding and one RAM finding at a
time and sends a record at most once in 32 cycles, in a cycle that neither
the unit nor the sequencer uses. A finding that meets a full register is
dropped. An audit finding is found again at the group's next bad head, and a
RAM finding at the next scrub pass.

Table 23 has no indirect read path yet.

The unit testbench ``dv/integ/tb_integ_loc.sv`` drives the table alone, with
the checker ``vhq_integ_loc_chk`` bound. Each test runs with two seeds.

=============  ===============================================================
Test           Stimulus and check
=============  ===============================================================
``loc_move``   20,000 cycles of random class selector records and move-scan
               reads of a 64-subscriber table, every answer compared two
               cycles later with a model of the records, and no audit record
``loc_audit``  heads of filed subscribers pass, and a head taken twice, of an
               idle, deferred or shaped subscriber, of another group or with a
               stale class each give one ``AUDIT`` record of its group. Heads
               of groups under rebuild or migration are not checked
``loc_rehead`` a head replaced after a return, and one replaced in the cycle
               after it was taken while its head write waits, read back as
               ``LOC_STRUCT`` and are taken again with no record. A held head
               deferred by a reselect reads ``LOC_DEFERRED``, one named again
               reads ``LOC_HEAD``, and a replaced head taken twice gives one
               ``AUDIT`` record. A re-head after a re-key, named again by the
               answer to the replaced head's served record, gives no record,
               and a third record naming it gives one
=============  ===============================================================

1.12 Structure audit
====================

The structure audit (``vhq_integ_audit``) checks the links of every group
structure on reads that the structures make anyway, and a background walk
(``vhq_integ_walk``) reads every DWRR ring in read slots that the engine
leaves idle and compares it with the location table. A finding is passed
to the location table, which logs it as cause ``AUDIT`` with ``INDEX`` the
group (Section 1.11), and with ``REBUILD_CTRL.ENABLE`` set the sequencer
rebuilds the group. A finding of a group that a rebuild or a migration holds
is dropped, because that group is being mended. The table below lists the
checks.

===============  ==========================  =================================
Structure        Read taken                  Finding
===============  ==========================  =================================
DWRR ring        every operation's next      the block that the group's next
                 walk block, stage 6, and    walk reads is not in use, or is
                 the owner row of a walk     owned by another group or ring,
                 block that changed          while the group's walk ring
                                             holds entries
Heap engine map  every background scrub      two map rows of one pass name
                 read of the map RAM         the same heap position
DWRR ring walk   group row and blocks in     see the walk checks below,
                 idle DWRR read slots, and   found by two walks of the group
                 location rows in idle       (Section 1.12.1)
                 cycles of table copy 0
===============  ==========================  =================================

The audit takes the ports below from the engines, besides ``clk`` and
``rst_n``. The heap ports are one per engine, and the map scrub report is
the map's place in ``heap_integ_scrub``.

============================  ===  ===========================================
Port                          Dir  Meaning
============================  ===  ===========================================
``dwrr_audit_walk_valid``     in   a DWRR operation in stage 6 whose group's
                                   walk ring holds entries
``dwrr_audit_walk_group``     in   its group
``dwrr_audit_walk_block``     in   the block the group's next walk reads
``dwrr_audit_block_used``     in   in-use bit of every block
``dwrr_audit_foreign``        in   the walk block of the cycle before has
                                   just changed and its owner row names
                                   another group or ring
``heap_audit_map_scan``       in   the map RAM's read port is idle, so the
                                   scrub reads a row
``heap_audit_map_data``       in   map read data, a cycle after the read
``heap_audit_map_write``      in   map write, with ``_sub`` and ``_wr_data``
``heap_audit_clearing``       in   the engine sweeps its map and tree
``heap_audit_group``          in   the group bound to the engine
``heap_audit_map_scrub``      in   scrub report of the map RAM
``audit_loc_valid``           out  a finding, with ``audit_loc_group``
============================  ===  ===========================================

The ring check compares the walk block with the engine's in-use bits
(Section 1.9) one cycle after stage 6, so a block handed out in the same
write-back already counts as in use. A link broken to a free block is found
when the walk reaches it, which is within one visit of the group to the
damaged slot.

A link broken into a block that is in use by another group or by the other
ring passes the in-use check. When an operation moves its group's walk block
to another block, the DWRR engine therefore reads that block's owner row in
stage 6 and compares it with the group and its walk ring in the next cycle.
The read takes the owner port ahead of the flush, the indirect read and the
background walk, and a block handed out in the same write-back is not read,
because its owner is being written. An uncorrectable owner row gives no
finding, since the owner RAM's scrub reports it. The finding is raised a
cycle after the operation that moved the walk block. The group is
quarantined when the
sequencer starts its rebuild, and an operation of the group that issues
before then, or that answers a record owed at that point, can still take an
entry of the other group. No check covers that case.

The map check keeps one mark per heap position and engine (512 flops). Each
map row that the scrub reads and that holds a child marks the child's
position, and a row that names a marked position is a finding. Positions
never move, so a map write that places a child clears the mark of its
position, since the child that held it before has left. A row written in the
cycle of its scrub read or the cycle after is skipped, because a release in
those cycles could land before its mark. An uncorrectable row is skipped as
well, since the scrub logs it. The marks are cleared at the end of each map
pass and while the engine sweeps its map. The map RAM is read only by
activations and deletions, so the scrub takes most cycles and a pass of
2,048 rows ends within a few thousand cycles.

The unit testbench ``dv/integ/tb_integ_audit.sv`` drives the audit with a
map RAM of 64 rows behind the RAM wrapper, read and written as a heap engine
does, and with a stream of walk blocks. The checker ``vhq_integ_audit_chk``
asserts that a walk to a block in use whose owner check passes is never a
finding, and that a walk to a free block or to a block of another owner is
one two cycles later. It is bound in the unit testbench only. Each test runs
with two seeds.

==================  ============================================================
Test                Stimulus and check
==================  ============================================================
``audit_ring``      30,000 cycles of walks to blocks in use while blocks are
                    handed out and taken back, with no finding, then one walk
                    to a free block, which gives one finding of its group
``audit_map``       30,000 cycles of children placed at and released from 21
                    positions with map reads taking the port, with no
                    finding, then a row written over with another child's
                    position, found within two passes (5 and 40 cycles)
``audit_owner``     30,000 cycles of walks to blocks in use, one in 16 of them
                    with its owner check flagged a cycle later, each flagged
                    walk giving one finding of its group and no other walk
                    giving one
==================  ============================================================

At the top level, ``top_integ_uc2_heap_link`` copies the map row of one
child of a WF2Q+ group over that of another under use-case-1 traffic. The
shared position was found 1,385 cycles after the copy, the group was rebuilt
2,574 cycles after the record, the other ports kept 97.2% of their decisions
and every frame was sent once (``make run-top_integ_uc2_heap_link.1``).
``top_integ_uc2_ring_link`` puts eight subscribers with equal quanta in one
DWRR group and breaks the link of a block that links to another block of
the group. The broken link was found 24,798 cycles after it was planted, the
group was rebuilt 530 cycles later, and the other ports kept 96.1% of their
decisions (``make run-top_integ_uc2_ring_link.1``).

Three more use-case-2 runs break a ring of group 144 (port 9) with valid
code words and plant the fault again whenever the design rewrites its row.
Their figures are listed below, with the other ports' decisions kept against
the clean run.

==============================  ===================================  ========  =========  ======
Test                            Fault                                Found     Rebuilt    Kept
==============================  ===================================  ========  =========  ======
``top_audit_ring_twice``        an entry renamed to another          6,191     532        96.4%
                                subscriber of the ring
``top_audit_ring_cross``        a block linked into a block of       21,432    530        96.1%
                                group 160
``top_audit_ring_loop``         the link of a list's tail block      none      none       96.1%
                                set to the block before it
==============================  ===================================  ========  =========  ======

The loop run breaks the link of a tail block, which neither the engine nor
the walk follows, and the block is not handed out again within the run, so
no structure holds the broken link and nothing is reported. The walk of
group 144 completed on every pass of that run. Each figure comes from
``make run-<test>.1``.

No walk reads a heap engine against the location table. A broken heap order
is found only through its effect on the heads (Section 1.11), and a
subscriber lost from its structure through the service audit (Section 1.13).

1.12.1 DWRR ring walk
---------------------

The walk visits the groups in turn, from group 0 to the last, and starts
again at group 0. For each group it reads the group row, then every occupied
wheel slot of both rings, from the slot's head block and position to its tail
block and position, following the links. The DWRR engine answers each read a
cycle later and grants it only in a cycle in which no operation issues, no
indirect read waits and the engine's owed scrub slot is not due, so
decisions always come first. Each location lookup reads one slot RAM of copy
0 of the location table in a cycle that the move scan leaves free. The walk
checks the following, and any one of them is a fault of the group.

================  ============================================================
Check             Fault
================  ============================================================
Block range       a link or list head names a block past the last block
Loop              a block is met a second time in one walk of the group (a
                  loop, or two lists that share a block)
Owner             the block's owner bits name another group or the other ring
Subscriber twice  two current entries of one subscriber in the group (a
                  per-subscriber seen bit, cleared at the start of each
                  group walk)
Location          the location table does not place a current entry's
                  subscriber in this group as ``LOC_STRUCT`` or ``LOC_HEAD``
Count             the entries walked in a ring differ from the ring's count
================  ============================================================

An entry whose generation differs from its subscriber's was left behind by a
re-key. It is counted, because the ring count includes it, but it is neither
looked up nor marked. ``LOC_HEAD`` is accepted because the location of a head
that the port stage gives back to its structure is written when the group
record reaches the table, after the engine has filed it.

A walk is abandoned in the cycle that an operation of its group writes back
a change that can move an entry, a list or a block, and while a quanta
refile or a rebuild flush holds the group, because the walk would read a
structure in change. An operation that keeps its head (a stay, or a credit
inside a period) writes only the head fields, the deficit and the round of
the row, which the walk does not read, and writes no block, so it does not
end the walk. An abandoned walk is started again at once, up to eight times
in a row, and the walk then moves to the next group. A group that a rebuild
or a migration holds is left to the next pass. Groups bound to a heap engine
are skipped. A read that returns an
uncorrectable word ends the walk of its group without a finding, since the
RAM's own record reports it.

A fault is not reported at once. The group is walked again after 256 cycles,
and only a fault found by that second walk as well is passed on, so that a
location write still on its way is not taken for a fault. The walk then moves
to the next group. The walker holds one seen bit per subscriber and one
visited bit per block (4,104 flops for 2,048 subscribers).

With no traffic a block takes a read cycle and a cycle for its answer, and
each current entry takes one cycle, so a ring of n entries is walked in about
n + n/2 cycles and the groups of a full build (2,048 subscribers) in a few
thousand cycles. Under traffic the walk takes only idle slots. A subscriber
keeps the head for as many decisions as its quantum covers, and only the
decision that ends its visit, an activation or a deferral changes the ring,
so a small group is walked whole between two such changes. A group that
changes its ring more often than its walk lasts, such as a large group whose
subscribers each take one decision per visit, is not completed until its
traffic slows, so the scrub-pass bound of the requirement holds for such a
group only through the other checks of this section.

The walk is checked in the unit testbench ``dv/integ/tb_integ_walk.sv``,
which models the engine's group rows, blocks, owners and generations and the
location table, grants reads at random (40% of requested cycles) and gives
the walk eight groups of 3 to 10 subscribers in fine and coarse slots. The
checker ``vhq_integ_walk_chk`` asserts that no read is made of a held group,
that a read waits for its grant unless the walk is abandoned, that every
grant is answered and that a fault is reported only by a confirming walk.
The ``held`` test holds its group in half of all cycles, so the walk started
again is abandoned as well.
Each test runs with two seeds, and a fault must be reported for its own group
only and within 65,536 cycles.

=========  ====================================================================
Test       Stimulus and check
=========  ====================================================================
``clean``  40,000 cycles of walks with a stale entry in one group, no finding
           and at least two passes
``twice``  a current entry of a subscriber copied over another of its group
``loop``   a list whose second block links back to its first and whose tail
           is never met
``owner``  a block of the list owned by another group
``count``  a ring count one above its entries
``place``  a subscriber placed in another group by the location table
``late``   a wrong location that is put right between the first walk and the
           confirming walk, with no finding over 40,000 cycles
``held``   a fault in a group held in half of all cycles, with no finding over
           40,000 cycles and at least two passes, then found once the group
           is left alone
``skip``   wrong counts in a heap group and in a group under rebuild, with no
           finding over 40,000 cycles
``retry``  a subscriber twice in a group whose first walk of every visit is
           abandoned by one operation, found by the walk started again
=========  ====================================================================

1.13 Service audit
==================

The service audit (``vhq_integ_child``) finds a subscriber that the location
table files in a group structure but that the structure no longer offers,
such as one whose ring entry was overwritten. It runs while
``WATCHDOG_LIMIT`` is not zero and measures time in epochs of
``WATCHDOG_LIMIT`` cycles.

Every location write and every head that the port stage takes touches its
subscriber, and a subscriber that a whole epoch leaves untouched is idle.
When an epoch ends, a sweep reads copy 1 of the location table, eight
subscribers per read, in the cycles that the head check leaves free, so a
sweep of 2,048 subscribers takes at least 256 cycles. A subscriber is a
finding of its group when all of the conditions below hold:

* it is filed as ``LOC_STRUCT`` and its slot can be corrected,
* it was idle in the epoch that has just ended and is untouched since,
* its group took at least one head in that epoch,
* no XOFF, PFC pause or closed gate held its port in that epoch or since,
* no rebuild or migration held its group in that epoch or since, because
  both file subscribers without a location write.

Such a subscriber has waited at least ``WATCHDOG_LIMIT`` cycles and at most
twice that and one sweep. The finding is logged as cause ``AUDIT`` with
``INDEX`` the group (Section 1.11), and with ``REBUILD_CTRL.ENABLE`` set the
sequencer rebuilds the group from the mirror, which files the subscriber
again.

Every report of the starvation watchdog (Section 1.5) starts a sweep of its
group. That group has waited past the limit without a decision, so every
subscriber the table files in it as ``LOC_STRUCT`` is a finding, while a
group whose only waiting subscriber is the port stage's head gives none. A
report that arrives while another group sweep waits is dropped, and an
epoch's sweep restarts a group sweep from its first row.

The audit keeps two flops per subscriber and six per group and port
(5,152 at full size). A subscriber that waits longer than the limit in a
group that is served, such as a large frame behind a small quantum or a low
WF2Q+ weight on a slow port, is a finding as well, so the limit must be set
above the longest wait of any subscriber.

The unit test ``integ_loc_child`` (``dv/integ/tb_integ_loc.sv``, limit
1,000 cycles) serves four subscribers of one group in turn with no finding,
then leaves one out and requires its finding between 1,000 and 2,400 cycles
after its last head, none while the port is held, one for a watchdog report
of the group and none for a report of a group with no subscriber filed.
It found the left-out subscriber 1,961 cycles after its last head
(``make run-integ_loc_child.1``). No top-level run has reached an epoch
finding yet, because in ``top_integ_starved_child`` the engine's unmatched
record comes first. ``top_integ_watchdog`` passes with the audit running.

1.14 Service bound
==================

``make formal-integ/service_bound`` proves, by bounded model checking of
depth 28 from reset, that a backlogged, unshaped child of a DWRR group of
four subscribers is served before three visits of other children start
after it joins. The harness offers committed children with 9,216-byte frames
and a quantum of one frame, so each visit is one decision. Served and
reselect events name the head and wait for its record, other children may
leave and join again, and the watched child stays backlogged. The property
is the concurrent assertion ``service_bound`` of the checker
``vhq_integ_service_chk``, which can be bound to any engine's record
interfaces. The engine has no gates, so the child is ungated.

The bound of three is the number of other children, since deficit round
robin serves each of them at most once before a child that joined behind
them. The proof passes at depth 28 (953 s). Runs of the same harness with
a bound of two and of one also pass at that depth, so within 28 cycles the
watched child waits through at most one other visit. The proof therefore
shows that no trace of 28 cycles breaks the bound, but no trace it covers
comes near it, and a deeper run is needed for that.

1.15 Not built
==============

The class row of the class selector and the DWRR saved-deficit RAM are not
scrubbed in the background. Tables 22 and 23 have no indirect read path. No
walk reads a heap engine against the location table, so a broken heap order
and a wrong heap count are found only through the heads they give. The ring
walk completes a DWRR group only while no write-back changes the group's
ring for the length of the walk (Section 1.12.1).
