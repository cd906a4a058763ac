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
Three modules in the top carry this choice:

* ``vhq_mode_route`` sends each ``sub_head_t`` record from the class selector
  to the DWRR engine or to the group's heap engine, by a flop table of mode
  and engine per group;
* ``vhq_head_merge`` merges the ``group_head_t`` records of all engines into
  the port stage's input;
* ``vhq_reconf_bind`` binds heap engines to groups from the mode of each
  group's active configuration row and changes a group's entry in the
  router's table.

The router and the merge are combinational on the record path, so the
head-choice loop keeps the cycle count of the timing document (section 2).
A heap engine's two-cycle step is the only difference between a DWRR group
and a WF2Q+ group in the loop.

A group changes engine only while it is quiet: no subscriber of the group is
held by its engine, and every group record that engine owes the group has
been taken by the port stage. Records of one group then always come from one
engine, which keeps them in order, so the merge may take the engines in any
order. Register-visible behaviour is given in the register document, section
7.8.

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
group is quiet when both counts are zero. A mode change is taken only for a
quiet group, and not in a cycle in which the router's input holds a record
of that group, because such a record is routed by the old mode.

The active count is 12 bits and the owed count 3 bits, in flops, 3,840 bits
for 256 groups. The payload of every heap engine's input is the router's
input record, and only the valids differ.

1.3 Merge
=========

Sources take turns, starting after the source served last. A record offered
to the port stage and not taken stays granted until it is taken, so the port
stage sees a stable record under a high valid. The DWRR engine is source 0
and heap engine e is source 1 + e.

1.4 Binding
===========

``vhq_reconf`` sends the mode of each group row as the commit copies it into
the new shadow bank (step 3 of the commit). ``vhq_reconf_bind`` keeps the
configured mode of every group and works in two loops that run every cycle.

=================  =========================================================
Loop               Work per cycle
=================  =========================================================
Group scan         one group: a WF2Q+ group in DWRR without an engine takes
                   the lowest free engine, or is refused (one error record
                   and one count per commit)
Engine walk        one bound engine that has finished clearing: its group is
                   moved to it, or back to DWRR, if the router finds the
                   group quiet, and an engine whose group no longer wants
                   it is released
=================  =========================================================

A heap engine clears its map whenever its binding changes, which takes about
``NUM_SUBS`` cycles, and is neither free nor ready for its group until the
clearing ends. The commit's done is held until every group has been scanned
once after the engines last settled and no quiet group waits for its move.

1.5 Verification
================

The unit testbench ``dv/reconf`` drives the three modules with models of the
engines that follow the rules of section 1.2, random backpressure on every
stream and a port stage that checks the order of the records of each group.
The checkers ``vhq_mode_route_chk``, ``vhq_head_merge_chk`` and
``vhq_reconf_bind_chk`` are bound in. The table below lists the tests.

==================  =========================================================
Test                Stimulus and check
==================  =========================================================
``reconf_modes``    commits of random modes between idle periods, with up to
                    two WF2Q+ groups more than engines: every idle group
                    reaches its mode and each refusal is logged
``reconf_traffic``  commits under traffic on 16 groups with two engines:
                    busy groups keep their engine, no record is lost or
                    reordered, no engine is released while it holds children
==================  =========================================================

Both tests pass on three seeds (``make BUILD=build/reconf test ONLY=reconf``).

1.6 Results at the top level
============================

The WF2Q+ tests of the top-level testbench were run on the integrated block
with ``make BUILD=build/reconf test ONLY=top``. The table below gives their
results. Every run bound its WF2Q+ groups to engines at the commit, and no
run lost or repeated a frame.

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
``top_heap_ninth_group``    fail     the ninth group stays in DWRR and is logged
                                     with cause ``NO_ENGINE``, which the test does
                                     not expect, and no status bit names it
==========================  =======  ==============================================

A lone DWRR group is decided every 22.0 cycles in the same run
(``top_line_rate_group``), so the spacing comes from the head-choice loop as a
whole and not from the router or the merge, which add no cycle.

1.7 Limits
==========

The items below are not built.

* The migration of a backlogged group between DWRR and a heap engine. A
  backlogged group keeps its engine until it is next idle. The migration
  needs a way to list and empty a group's children in the DWRR engine and in
  a heap engine, which neither offers.
* Automatic mode on active-count thresholds. The router's active count per
  group (``route_group_active``) is the count it would use.
* The move of a WF2Q+ group to DWRR before its heap passes 341 children. A
  heap engine refuses the activation that would pass its size and logs it.
* A register table of the bindings and the quarantine flags of the engines,
  and a register for the count of refusals (``bind_refused_count``). These
  need a table or register in the register file.
