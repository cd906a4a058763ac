.. ============================================================================
.. reconf.rst
.. Group modes, heap engine binding and record routing
.. ============================================================================

==================================
1 Group modes and heap engines
==================================

1.1 Design
==========

Every group is scheduled either by the DWRR engine or by one heap engine.
Five modules in the top carry this choice:

* ``vhq_mode_route`` sends each ``sub_head_t`` record from the class selector
  to the DWRR engine or to the group's heap engine, by a flop table of mode
  and engine per group, and holds the records of a migrating group;
* ``vhq_head_merge`` merges the ``group_head_t`` records of all engines into
  the port stage's input, and passes the records that answer a migration to
  the migration unit;
* ``vhq_mode_move`` migrates a backlogged group from one engine to another;
* ``vhq_reconf_bind`` keeps the configured mode of every group, decides which
  engine each group wants, and binds heap engines to groups;
* ``vhq_mode_regs`` holds the thresholds, counts and status of the register
  document (section 7.8) and answers table 24.

The router passes a record to the DWRR engine in the cycle it chooses it,
and to a heap engine one cycle later, from that engine's own two-entry
output register. The
merge is combinational. A WF2Q+ group's head-choice loop is therefore two
cycles longer than a DWRR group's, one for the heap engine's two-cycle step
and one for the router's register (timing document, section 2.1).

Records of one group always reach the port stage from one engine at a time,
which keeps them in order, so the merge may take the engines in any order.
An idle group changes engine at once. A backlogged group is migrated
(section 1.5) and changes engine when its last subscriber has moved.

1.2 Router
==========

The router keeps two counts per group, updated from the records it passes
and the records the merge delivers. Both engines follow the same rules for
the records they owe, given in the table below.

=====================================  ===============  ====================
Record taken                           Active count     Group record owed
=====================================  ===============  ====================
``SUB_EV_ACTIVATE``                    plus one         when the count was 0
``SUB_EV_SERVED``, head valid          unchanged        yes
``SUB_EV_SERVED``, head invalid        minus one        yes
``SUB_EV_RESELECT``, head valid        unchanged        yes
``SUB_EV_RESELECT``, head invalid      minus one        yes
=====================================  ===============  ====================

Every group record taken by the port stage lowers the owed count by one. A
group is quiet when both counts are zero. An idle group's mode changes only
when it is quiet, and not in a cycle in which the router's input holds a
record of that group, because such a record is routed by the old mode.

While a group migrates, a record sent to its new engine reports by a third
count, the children already in the new engine, because the old engine may
still hold the rest. The migration's own records are not counted.

An engine may also send a reselect record that nothing asked for, when a
re-key or a wheel return changes the tier of the group's head (a re-head).
Beside the owed count, the router counts the reselect records each group
owes, and a reselect record taken while that count is zero is a re-head,
which leaves both counts as they are. The port stage applies a group's
records in order, so a re-head that meets an owed reselect of the same group
is one more head record. The first of the two to be taken counts as the
answer and the second as the re-head, which gives the same counts once both
are taken. Between the two, the owed count is one short. A re-head from the
old engine of a migrating group would be taken by the migration unit as the
answer to its reselect, so engines must not send one for a group that is
migrating (``move_busy`` with that group).

The active count is 12 bits, the owed count 3 bits and the owed reselect
count 3 bits, in flops, 4,608 bits for 256 groups. The router's output takes, in order of priority, a held
record being released, a record of the migration unit, and the input record.

Every record taken is registered once, and that register drives the counts,
the head-length mirror and nothing else, so the counts follow a record one
cycle after it is taken. A decision on a group's count in that cycle adds
the registered record: the heap size guard compares against a limit moved
by one, and the group is not quiet and owes a record. The guard does not
compare the 12-bit count in that cycle. Each group keeps three flops, set
whenever its count changes, that say whether the count is at least the
heap's size less one, the size, and the size plus one, and the guard selects
one of them by the registered record.

Each heap engine takes its records from a two-entry register of its own
(``vhq_qtab_fifo``), so a register's read select drives one engine's input
and a busy engine holds back only its own records. A record of the migration
unit for the DWRR engine waits until every heap register is empty, so it
never overtakes a reselect the unit sent to a heap engine before it. An idle
group's mode also changes only while the heap registers are empty.

The hold buffer is a ``vhq_qtab_fifo`` of four records. It holds records of
the migrating group only, from the start of the migration until the new
engine has answered the carried head (section 1.5), and its destination is
taken from the migration while one runs and kept after it ends, when it is
also the group's mode. No path from a held record's group field reaches the
count tables.

An activation that would take a heap past its size is taken from the class
selector and dropped (section 1.6). It is counted as a child of its group
like any activation, owes no group record, and is written to the
head-length mirror as a subscriber that its structure does not hold. The
group's flag in a 256-bit vector is set, and it is cleared when the group
starts a move to DWRR, or once the group is in DWRR and not moving to a
heap. A priority encoder over the flagged heap groups, registered once,
names the next group to move.

1.3 Merge
=========

Sources take turns, starting after the source served last. A record offered
to the port stage and not taken stays granted until it is taken, so the port
stage sees a stable record under a high valid. The DWRR engine is source 0
and heap engine e is source 1 + e.

While a group migrates, its records from the old engine and the first record
from its new engine are taken by the migration unit and never offered to the
port stage. One such record is taken per cycle.

1.4 Binding
===========

``vhq_reconf`` sends the mode of each group row as the commit copies it into
the new shadow bank (step 3 of the commit). ``vhq_reconf_bind`` registers
the row and the commit's busy and done once before it uses them, keeps the
configured mode of every group and works in two loops that run every cycle.

=================  =========================================================
Loop               Work per cycle
=================  =========================================================
Group scan         one group: its wanted engine is updated by the policy of
                   section 1.6, and a group that wants a heap engine, has
                   none and is in DWRR takes the lowest free engine or is
                   refused (one error record and one count)
Engine walk        one bound engine that has finished clearing: its group is
                   asked to move to it, or back to DWRR, and an engine whose
                   group no longer wants it and has left it is released
=================  =========================================================

In the same step ``vhq_reconf`` passes every subscriber row of the new active
bank to the DWRR engine (``reconf_dwrr_subcfg_valid``), which refiles the
wheels of the groups whose quanta changed (DWRR document, section 1.10). The
commit sequencer ends the copy once and then holds the commit's done while
``dwrr_reconf_refile_busy`` is high.

A heap engine clears its map whenever its binding changes, which takes about
``NUM_SUBS`` cycles, and is neither free nor ready for its group until the
clearing ends. An engine that a migration is filling is never released. The
commit's done is held until every group has been scanned once after the
engines last settled and no quiet group waits for its move. Migrations do
not hold the commit.

1.5 Migration
=============

The router starts a migration when the engine walk asks to move a group
that is not quiet, or when an activation would take a heap past its size
(section 1.6). One group migrates at a time. Each subscriber is taken off the
old engine by a reselect without a head, which both engines answer with the
group's next head, and is activated in the new engine with a cleared state:
a heap engine starts it at the group's virtual time V and gives it the finish
start + length x reciprocal weight, and the DWRR engine files it on the wheel
of its tier with no deficit. Neither engine needed a change for this.

The steps are listed below.

1. The group's records from the class selector go to a four-record hold
   buffer. The unit waits until the port stage has taken every record the
   old engine owes the group.
2. The group's committed head is read from a table of the last head the port
   stage took for each group (one RAM row of 31 bits per group).
3. The committed head is taken off the old engine, its subscriber row is read
   from the subscriber table and registered, its finish stamp is formed from
   the registered row in three stages (four 14x6 partial products, their
   pairs, the scaled sum), and it is activated in the new engine. The new
   engine's answer to that activation is dropped, because the port stage
   already holds that head.
4. From that answer on, the group's records go to the new engine, the held
   ones first, so the port stage keeps serving the group while the rest of
   its subscribers move.
5. Step 3 is repeated for each head the old engine names, until it names none.
6. A move to DWRR of a group that has left activations unfiled then scans
   the subscribers (below).
7. The router flips the group's mode, and the engine walk releases the old
   heap engine.

The scan reads one row of eight subscribers per cycle from the head-length
mirror (integrity datasheet, section 1.10) and from the location table
(section 1.11 there), and files each subscriber that the conditions below
select. The mirror answers one cycle after the read and the location table
two, so the mirror row is registered once. A row with subscribers to file
stops the scan while they are filed. The read issued behind it is dropped
and issued again afterwards. A filed subscriber's row is read from the
subscriber table and it is activated in DWRR as in step 3, with no reselect.
The rebuild sequencer and the scan share the mirror's read port, which is
safe because the two never run at once.

==========================  ==============================================
Source                      Condition for filing
==========================  ==============================================
Mirror                      the slot is readable, not held by a structure,
                            and names the migrating group
Location table              ``LOC_STRUCT``, so the class selector placed
                            the subscriber in its structure
==========================  ==============================================

A dropped activation is the only record that leaves a subscriber in
``LOC_STRUCT`` and out of its structure once the group's records have been
taken. A subscriber on the timing wheel (``LOC_WHEEL``), on a deferred list
(``LOC_DEFERRED``), at the port stage's head (``LOC_HEAD``) or idle
(``LOC_UNFILED``) is not filed, and joins its structure by its own return,
restore or service. A group moving to DWRR whose last head row reads no head
has nothing left in its heap. Its move skips steps 3 to 5, and the scan
files its unfiled subscribers as the group's own activations, whose first
answer goes to the port stage.

The migration captures the active bank when it starts. Every subscriber row
it reads is read from that bank and every record it sends names that bank,
even when a commit swaps the banks during the migration. A subscriber whose
row is read before a commit and whose activation leaves after it therefore
carries the weight and the bank of the same row.

No record of the group is lost or repeated, because every subscriber is held
by one engine at every step, or is unfiled until the scan files it, and
activations that arrive during the migration join the new engine. Other
groups keep being decided throughout. The router's input waits only when the
hold buffer is full, which takes four records of the migrating group within
the few cycles of steps 1 to 3.

The figures below were measured by ``make run-top_move_both_ways.1`` on a
group of 300 backlogged subscribers on a 25 Gb/s port, beside a DWRR group of
four subscribers on the same port.

=========================================  ========================  ========================
Figure                                     DWRR to WF2Q+             WF2Q+ to DWRR
=========================================  ========================  ========================
Migration time, 300 subscribers            2,755 cycles (6.5 us)     2,989 cycles (7.0 us)
Cycles per subscriber                      9.2                       10.0
Cycles the group's records were held       16                        17
Longest wait of the other group during     74 cycles                 72 cycles
the migration
=========================================  ========================  ========================

The time per subscriber is the old engine's answer to a reselect (the DWRR
pipeline and its wheel walk, or the heap's choice) plus the issue of two
records, and is set by the engines, not by the migration unit.

1.6 Mode policy
===============

The configured mode is DWRR, WF2Q+ or automatic (``GROUP_CFG.MODE``, register
document section 7.5). The group scan turns it into the engine the group
wants, from the group's active count A and the thresholds ``LOW`` and
``HIGH`` of ``MODE_THRESHOLD``.

=========  =================================================================
Mode       Wanted engine
=========  =================================================================
DWRR       DWRR
WF2Q+      a heap engine, except after a move to DWRR for size, until A
           falls to ``LOW``
automatic  a heap engine from A <= ``LOW`` (A at least 1) until A > ``HIGH``
           or a move for size, DWRR otherwise
=========  =================================================================

A WF2Q+ group whose active count is above ``HIGH`` is refused an engine by
the group scan and stays in DWRR, with ``MODE_STATUS.HIGH_REFUSED`` set
(register document, section 7.8). The scan binds it once the count is at or
below ``HIGH``. The engine walk also keeps a bound engine's group in DWRR
while its count is above ``HIGH``, which covers a group that grows while its
engine clears.

A heap never overflows. An activation that would take a heap group past the
heap's size (341 with five levels) is not sent to it. Its subscriber stays
backlogged in the queue table and unfiled, and the group is flagged for a
move to DWRR, which starts when the migration unit is free and files the
subscriber from its scan (section 1.5). A full group therefore waits on its
own. No record of another group waits behind it, and any number of groups
may be full at once. A group enters a heap engine only while its active
count is at most the heap's size less two, which leaves room for an
activation that reaches the old engine in the cycle the migration starts.

During a move to WF2Q+, activations join the destination heap. One that
would take the group past the heap's size is left unfiled in the same way,
and the group moves back to DWRR when the move ends.

1.7 Verification
================

The unit testbench ``dv/reconf`` drives the router, the merge, the migration
unit and the binding with models of the engines, the subscriber table, the
head-length mirror and the location table, random backpressure on every
stream and a port stage that checks the order
of the records of each group. Each engine model keeps the subscribers of each
group in a list whose front is the head, and fails a served record or
reselect that does not name its head, a heap that passes its size, and an
engine unbound while it holds a subscriber. The checkers
``vhq_mode_route_chk``, ``vhq_head_merge_chk`` and ``vhq_reconf_bind_chk``
are bound in. The table below lists the tests, which pass on three seeds each
(``make test ONLY=reconf``).

==================  =========================================================
Test                Stimulus and check
==================  =========================================================
``reconf_modes``    commits of random modes between idle periods, with up to
                    two WF2Q+ groups more than engines: every idle group
                    reaches its mode and each refusal is logged
``reconf_traffic``  commits under traffic on 16 groups with two engines:
                    every group reaches its mode, no record is lost or
                    reordered, every subscriber stays in one engine
``reconf_move``     groups of up to 10 subscribers moved back and forth
                    under traffic, 233 to 297 subscribers moved per run,
                    each moved child's finish equal to its length times
                    its reciprocal weight, with reciprocals that use all
                    four slices of the stamp multiply
``reconf_guard``    WF2Q+ groups grown to three times a 12-entry heap: no
                    heap passes its size, and groups come back at ``LOW``
``reconf_auto``     automatic groups at thresholds 3 and 6: a group on an
                    engine has at most ``HIGH`` children, and one in DWRR at
                    or below ``LOW`` only when no engine is free
``reconf_park``     eight rounds, each from empty groups on a fresh choice
                    of engines, of WF2Q+ groups filled to one below the heap
                    size and then grown past it together: activations are
                    left unfiled while another group migrates and filed by
                    move scans (at least one of each per run), and every
                    group is moved and returns
``reconf_high``     WF2Q+ groups of up to 10 subscribers committed at
                    ``HIGH`` 6: at least one is refused, and all reach their
                    engines once their counts fall
``reconf_rehead``   DWRR groups under traffic whose engine also sends
                    re-heads that no record asked for (one tried in 5% of
                    cycles): every record reaches the port stage in order
                    and no owed count is disturbed
==================  =========================================================

In every test, a move to a heap engine that starts with the group's active
count above ``HIGH`` fails the run. The banks are swapped at random, once in
200 cycles on average, and every record of a migration must name the bank
in which the migration started and carry that bank's row. ``reconf_move`` sets ``HIGH`` to 10, the
heap size less two, because its groups grow to 10 subscribers.

1.8 Results at the top level
============================

The tests below run on the integrated block (``make test ONLY=top``) and
pass.

==========================  =======================================================
Test                        Check
==========================  =======================================================
``top_move_both_ways``      300 backlogged subscribers moved to WF2Q+ and back
                            under traffic, no frame lost or repeated, figures of
                            section 1.5
``top_mode_no_engine``      nine WF2Q+ groups for eight engines: the ninth is
                            refused, ``MODE_STATUS.NO_ENGINE``, ``MODE_REFUSED``,
                            ``MODE_REFUSED`` interrupt, table 24 rows and one
                            ``NO_ENGINE`` record
``top_mode_auto``           an automatic group of 300 stays in DWRR, moves to
                            WF2Q+ at 36 active subscribers and back at 262
``top_mode_guard``          a WF2Q+ group grown to 360 subscribers leaves its
                            heap before the 342nd, and returns at 40
==========================  =======================================================

The tests below were run at the top level on this build, with activations
at a full heap left unfiled and the move scan, each by ``make
run-<test>.1``. The router's pass-through of re-heads came in while they
ran, and none of them sends a re-head. ``top_uc1_mixed_large`` was run on
the design before those changes, which do not touch a run without a
migration. The merge of the other units' work that followed was checked by
the unit tests and ``top_dr23_overflow`` only.

==============================  =======  ==============================================
Test                            Result   Finding
==============================  =======  ==============================================
``top_dr23_overflow``           pass     a WF2Q+ group of 360 passes 341 with one
                                         subscriber shaped to 20 Mb/s on the timing
                                         wheel and one deferred: one guarded move,
                                         shaped rate 23.7 Mb/s after it (at most 31.7),
                                         restored subscriber at 0.86 of its peer (1.00
                                         within 30%), no frame lost or repeated
``top_move_both_ways``          pass     figures of section 1.5, the other group's
                                         longest wait 74 and 72 cycles against 278
``top_uc5_mode_switch``         pass     group 0's even half at 0.500 of its bytes in
                                         DWRR and 0.623 in WF2Q+, other groups' longest
                                         gaps within twice those of the run without the
                                         switch plus 64
``top_mode_guard``              pass     a WF2Q+ group grown to 360 subscribers leaves
                                         its heap through a guarded move, and returns
                                         at 40
``top_dr22_two_overflow``       fail     both guarded moves made (1 and then 2) with no
                                         model error, and the other groups' longest
                                         gaps are 708 to 736 cycles with two groups
                                         overflowing against 246 to 294 with one (limit
                                         twice plus 64). The enqueue path is held at
                                         about 110 enqueues per 250 cycles for 1,250
                                         cycles against 500, which is when those groups
                                         go without decisions
``top_move_commit_race``        fail     the commit lands at all 16 points of a move
                                         with no model error and no queue dry, and a
                                         subscriber of group 0 is 705 bytes off its
                                         equal share of 8,566 against at most 532 after
                                         the sweep, cause not found
``top_uc1_mixed_large``         fail     2.2094 cycles per decision against 2.00, and a
                                         WF2Q+ subscriber at 1.441 of its GPS bound.
                                         The block takes 1.9999 cycles per decision
                                         while every port has frames. The enqueue path
                                         takes about 0.44 frames per cycle, and the
                                         testbench's refill stops feeding ports 9 to 15
                                         after about cycle 100,000
``top_dr22_move_with_joiners``  pass     300 backlogged subscribers moved to WF2Q+
                                         while 60 more activate: the group ends in DWRR
                                         through a move back, longest gap of the group
                                         68 cycles against 3,000
``top_dr23_move_back``          pass     the group of top_dr23_move starts in WF2Q+ and
                                         is moved to DWRR with one subscriber on the
                                         timing wheel and one deferred: shaped rate
                                         2,010 Mb/s before and 1,961 after (2,000
                                         within 5%), restored subscriber at 1.019 of
                                         its peer
``top_dr23_move``               pass     a move to WF2Q+ with one subscriber on the
                                         timing wheel and one deferred: shaped rate
                                         1,987 Mb/s before and 1,990 after (2,000
                                         within 5%), restored subscriber at 1.006 of
                                         its peer
``top_mode_auto``               pass     an automatic group of 300 stays in DWRR, moves
                                         to WF2Q+ at 37 active subscribers and back at
                                         274, two migrations
==============================  =======  ==============================================

The tests below were not run again on this build: ``top_mode_no_engine``,
``top_dr22_forced_400``, ``top_dr23_rebuild``, ``top_mode_regs`` and
``top_uc1_mixed_jumbo``.

The WF2Q+ tests that were run earlier on the integrated block gave the
results below, with every WF2Q+ group bound to an engine at its commit and no
frame lost or repeated.

==========================  =======  ==============================================
Test                        Result   Figure
==========================  =======  ==============================================
``top_heap_weight_change``  pass     subscriber 0 share 0.3335 against 0.333
``top_r2_5_mixed_weight``   pass     no WF2Q+ order violation, 18.0 cycles per
                                     decision (line rate 11.42, not a pass rule)
``top_r2_5_mass_eligible``  fail     18.0 cycles per decision against 11.42, no
                                     WF2Q+ order violation
``top_heap_back_to_back``   fail     20.9 cycles per decision against 11.42, no
                                     WF2Q+ order violation
``top_uc1_mixed``           fail     2.010 cycles per decision against 2.00, WF2Q+
                                     shares within 0.673 of the bound, and one
                                     class order error in a DWRR group
==========================  =======  ==============================================

A lone DWRR group is decided every 22.0 cycles in the same run
(``top_line_rate_group``), so the spacing comes from the head-choice loop as a
whole and not from the router or the merge, which add no cycle.

1.9 Limits
==========

The items below are not built, or work in a narrower way than the
architecture plans.

* The rows of the heap engines through table 25.
* A migration from one heap engine to another. A group moves between a heap
  engine and DWRR only.
* During a move to WF2Q+, activations join the destination heap rather than
  the source ring, and a move whose count passes 341 is not turned around.
  The activations past the heap's size are left unfiled, and the group moves
  back to DWRR when the move ends, so they wait for the rest of the move
  (about 2,500 cycles for 300 subscribers) without holding any other group.
  Turning the move around needs the DWRR engine to give up its own head for
  the group while the port stage holds the carried head, which it cannot do.
* A rebuild does not file the unfiled subscribers of a group. They keep the
  group's flag and are filed by its move to DWRR after the rebuild.
* A group whose last-head row cannot be corrected is left where it is and
  reported (``ERR_MIGRATION``). Its flag was cleared when the move started,
  so unfiled subscribers of such a group, if it has any, stay unfiled.
* The scan reads every row of the subscriber table, 256 cycles for 2,048
  subscribers, because the mirror is not indexed by group.

==================================
2 Subscribers moved by a commit
==================================

2.1 Design
==========

A subscriber is filed in the group that the active bank gives it when its
first frame is announced, whether ``SCHED_ENABLE`` is high or low, and it
stays in that group's structure while it is backlogged. A commit that
changes the group of a backlogged subscriber therefore has it refiled.

In step 3 of the commit, the copy reads each subscriber row of the old
bank beside the row of the new active bank, before the copy overwrites it.
A row whose group changed asks the rebuild sequencer to refile the old
group (``reconf_rebuild_refile_valid`` with the old group). The sequencer
keeps one pending bit per group, so a group is refiled once however many
of its subscribers moved. It flushes the group's structure, hands every
subscriber whose row names another group to the router as an activation of
that group, and files the rest back (integrity datasheet, Section 1.9). A
row that the old bank cannot supply asks for nothing.

The commit's done bit is held while a refile is pending or runs, so every
decision made after it names the port of the subscriber's new group. A
decision made before the commit's done completes in the group that made it.
A refile takes about 2 cycles per mirror row after the group's flush (512
cycles at full size). A heap group's flush takes about ``NUM_SUBS`` cycles,
and a DWRR group's flush waits for the owner walk of the DWRR engine's
previous flush, one block a cycle (integrity datasheet, Section 1.9), so a
commit that moves subscribers out of several groups takes thousands of
cycles. A group whose port stage holds no head is refiled in a few
cycles.

2.2 Class backlog charge
========================

The port stage and the watchdog count, per group and class, the subscribers
that have announced a frame of the class. The class selector reports each
change with the subscriber's group at the time, which is the new group
after a commit for an activation and the filing group for a service.
``vhq_reconf_charge`` sits between the class selector and both counters and
keeps, for every subscriber, the classes it has announced and the one group
they are all counted in, which is the group of its first announced class.
Every change is charged to that group, so a count is never taken down in a
group that did not count it up.

The table below lists what each change does to the subscriber's entry.

===================================  =========================================
Change                               Entry and count
===================================  =========================================
Class announced, none before         group set to the record's group, counted
                                     there
Class announced, others already      counted in the entry's group
Class withdrawn, announced           counted down in the entry's group
Class withdrawn, not announced       counted down in the record's group
Subscriber handed to another group   every announced class counted up in the
                                     new group and down in the old one, and
                                     the entry's group set to the new group
===================================  =========================================

The entries are held in a RAM of ``NUM_SUBS`` rows of 16 bits behind the
RAM wrapper, read when the change arrives and written one cycle later. The
two entries written last stand for the RAM's answer. A hand-off is read in a
cycle without a change, and its counts are sent in the cycles that the class
selector leaves free, one class up and then down at a time. The rebuild
sequencer releases the moved subscriber's activation only once they are
all sent, so no change of the new group is counted down before the count
it takes down was counted up. The counts reach the port stage and the
watchdog one cycle later than the class selector sends them.

2.3 Results at the top level
============================

The tests below move backlogged subscribers between ports by commits. The
reference model fails any command whose port is not that of the
subscriber's group in the active configuration, and every frame must be
commanded once. Each was run by ``make run-<test>.1`` on this build, with
the results below.

==================================  ======  ===============================================
Test                                Result  Figure
==================================  ======  ===============================================
``top_enable_after_enqueue``        pass    six commands, on ports 1, 2 and 3 as configured
``top_commit_group_move``           pass    22 commands of the moved subscriber after the
                                            commit, all on its new port
``top_enable_order_commit_first``   pass    86 commands checked, none on a wrong port
``top_enable_order_toggle``         pass    465 commands after the second enable, none on
                                            a wrong port
``top_enable_order_interleaved``    pass    788 commands checked, none on a wrong port,
                                            740 frames stored during the commit
``top_commit_move_traffic``         pass    five moves, no command on an old port after
                                            the commit's done. Longest gaps of the
                                            untouched groups 374, 416, 212, 214, 206 and
                                            86 cycles against limits of 680, 500, 516,
                                            544, 532 and 236
==================================  ======  ===============================================

2.4 Limits
==========

* An activation that a full heap left unfiled (section 1.6) is not in its
  group's structure, so a refile does not see it. It is filed by the
  group's move to DWRR, in its old group.
* A moved subscriber that is deferred or on the timing wheel when its old
  group is refiled joins its new group by its own restore or return, and
  its announced classes stay counted in the old group until they are
  served. Until then the old group's class mask can ask for a reselect that
  finds nothing, and the new group's mask can miss one.
* The charge table is corrected on every read but not scrubbed in the
  background, so a row that is never read keeps a single-bit error until
  it is next written. An uncorrectable row is used as read and is not
  logged.
* An activation whose subscriber row was read from the old bank just
  before the swap passes the class selector's output on its way to the
  router. If that output is held for more than about 8 cycles, the
  activation can reach the router after the refile of its old group has
  started, and the subscriber is then filed in its old group after the done
  bit. No test reaches this case.
* A refile quarantines the old group like a rebuild, so the group's other
  subscribers wait for the refile (about 512 cycles at full size, more for
  a heap group's flush).
