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
datasheet, Section 1.3), so a corrected error costs no decision. The auditor,
the quarantine and rebuild sequencer and the head-length mirror are not built
(Section 1.9).

The unit is split into four modules.

======================  ========================================================
Module                  Contents
======================  ========================================================
``vhq_integ``           registers, queue-table scrub requests, record mux,
                        indirect tables
``vhq_integ_scrub``     scrub reports of the state RAMs into records
``vhq_integ_count``     per-cause counters and interrupt causes
``vhq_integ_watch``     backlog counts per (group, class), waiting windows, age
                        sweep
======================  ========================================================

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
in any idle event cycle, and logs what the RAMs corrected. A pass therefore
takes at most 2,048 x 16 = 32,768 cycles, and a double-bit error in any row of
these tables is logged within one pass. Clearing the enable lets the waiting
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
an error record of cause ``WATCHDOG`` (``RAM`` 0, ``INDEX`` the group). It can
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

The watchdog does not yet know about gates or shaping. Once those units are
built, a group is waiting only while a class with backlog also has its gate
open, and a shaped group is not waiting. Both need a per-group level from the
shaper and a per-(port, class) open level from the gate unit.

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
=====  ==================  ============================================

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

1.9 Not built
=============

The parts below are described here with the hooks they need in other units.
None of them is in the RTL.

Auditor. It walks every heap and ring against per-subscriber location bits
(table 23), checking order, membership and counts, and reports ``AUDIT``. The
location bits are set and cleared by the group structures on every insert and
removal, so the heap engines and the DWRR engine must report each insert and
removal (subscriber, group, structure) on a stream to the unit, and must give
the auditor a read slot of their level and bank RAMs. The watchdog starts an
audit of the group it reports.

Quarantine and rebuild sequencer. A damaged group is made ineligible, its
structure is freed and it is rebuilt from the queue table within 4,096
cycles, which raises ``REBUILT``. The heap engines already have the delete
port ``integ_heap_delete_*`` and a quarantine flag, tied off in the top. The
DWRR engine needs a matching port to free a group's ring, and per-block owner
bits (its owner RAM) to reclaim blocks cut off by a broken link. The port
stage needs a per-group quarantine input that keeps the group out of the
comparator tree.

Head-length mirror (table 22). A mirrored table of eight subscribers per row,
with SECDED per slot, written whenever a subscriber's head changes and read
in the rebuild scan, so each rebuilt ring entry is filed on the round wheel by
its shortfall at once. The class selector must send every head change
(subscriber, length) to the unit.
