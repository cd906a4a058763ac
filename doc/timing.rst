.. ============================================================================
.. timing.rst
.. Synthesis results at the slow corner
.. ============================================================================

=========
1 Timing
=========

The full-size top and each of its units are synthesized flat against the
ASAP7 slow corner at 425 MHz. The top is measured by ``make synth`` and a
unit by ``make synth-unit``. Results are written to ``build/synth/<unit>/``.

1.1 Set-up
==========

The table below lists the conditions that hold for every run.

=====================  =========================================================
Item                   Value
=====================  =========================================================
Standard cells         ASAP7 7.5-track, RVT only, slow corner (SS)
Register file macros   ``fakeregfile_32x46`` and ``fakeregfile_128x64``, black
                       boxes timed from their Liberty (typical corner only)
Constraints            ``syn/vhq_top.sdc``
Clock                  ``clk``, 2353 ps (425 MHz), 50 ps uncertainty
Input delay            706 ps max, 50 ps min (30% of the period)
Output delay           706 ps max, 50 ps min (30% of the period)
Reset                  ``rst_n`` is a false path, synchronized in the block
Cells left out         the same as in the layout flow (``*x1p*``, ``*xp*``,
                       ``SDF*``, ``ICG*``)
=====================  =========================================================

The macros have no slow-corner Liberty, so their 218 ps clock to output and
50 ps setup are the typical figures. Every macro path is therefore slightly
optimistic.

Synthesis times the design against its own estimate of the layout, with the
clock tree, the wires of a rough placement and buffers at the ports. It
trades any spare time for area, so a design that meets the clock shows a
slack of a few picoseconds. This estimated WNS is the figure that counts,
and ``make synth`` fails when it is negative. The netlist is also timed as
it stands, with an ideal clock and wires by fan-out. That timing lacks the
buffer trees that are left to placement, and its inputs arrive without the
latency of the clock tree, so it is pessimistic and serves only to rank
paths. To show how far each design is from its limit, a second run frees
the period (``TRADEOFF=3``) and reports the shortest period it reaches, with
the port delays scaled to that period. Such a run takes 1% to 5% more area
than the normal one.

1.2 Results
===========

The table below gives the figures of each run. Slacks and periods are in
ps. Areas are in um2 and include the macros.

================  =======  =========  ======  ========  ========  =======  ========  ========
Design            Cells    Registers  Macros  Area      WNS       WNS      TNS       Shortest
                                                        estimate  netlist  netlist   period
================  =======  =========  ======  ========  ========  =======  ========  ========
``vhq_ram_1r1w``  20165    1705       256     73229     14        119      0         (1904)
``vhq_qtab``      147500   24492      n/r     364441    0         61       0         (1295)
``vhq_csel``      86391    14907      n/r     109539    16        -196     -33267    (1299)
``vhq_dwrr``      167414   36606      345     120205    81        -409     -289062   (1312)
``vhq_heap``      177824   32952      119     38775     1         -262     -45716    n/r
``vhq_port``      510603   110771     0       82575     90        -42      -182      n/r
``vhq_csr``       5064     1254       0       855       489       612      0         598
``vhq_stats``     40354    5882       384     111436    1         74       0         1144
``vhq_gate``      163111   35522      64      44664     14        100      0         1134
``vhq_shaper``    156183   38062      142     65234     23        128      0         1216
``vhq_reconf``    74532    12389      136     49560     28        144      0         1995
``vhq_top``       928348   196769     1751    629386    27        -169     -27292    (1623)
================  =======  =========  ======  ========  ========  =======  ========  ========

A shortest period in parentheses was measured before the last changes to
that unit and was not run again. The ``vhq_top`` row is from the top before
the round wheel, the heap engines and the head-choice loop changes, and was
not run again. ``n/r`` marks a figure that was not read from its run, or a
run that was not made. The ``vhq_port`` row is the first run that includes
the gate logic of the port stage (fit checks, fit blocks and armed
decisions), with ``SYN_THREADS=2``. The
``vhq_heap`` row is one engine at full size, and the ``vhq_dwrr`` row from the engine before its stage-1 plan moved into a
module of its own. Synthesis spends the slack of the estimate on area, so
the netlist figures move by up to 300 ps between small RTL changes.

The table below gives the target that measured each row. The shortest
period comes from the same target with ``TRADEOFF=3`` added. Every design
uses its default parameters, which are the full size (2048 subscribers, 16
ports, 16 groups per port). The RAM wrapper is measured at the shape of the
largest table.

================  ==============================================================================================
Design            Target
================  ==============================================================================================
``vhq_ram_1r1w``  ``make synth-unit UNIT=vhq_ram_1r1w FLIST=rtl/vhq_ram.f PARAMS="DEPTH=2048 WIDTH=400 MIRROR=1"``
``vhq_qtab``      ``make synth-unit UNIT=vhq_qtab FLIST=rtl/vhq_qtab.f``
``vhq_csel``      ``make synth-unit UNIT=vhq_csel FLIST=rtl/vhq_csel.f``
``vhq_dwrr``      ``make synth-unit UNIT=vhq_dwrr FLIST=rtl/vhq_dwrr.f``
``vhq_heap``      ``make synth-unit UNIT=vhq_heap FLIST=rtl/vhq_heap.f``
``vhq_port``      ``make synth-unit UNIT=vhq_port FLIST=rtl/vhq_port.f``
``vhq_csr``       ``make synth-unit UNIT=vhq_csr FLIST=rtl/vhq_regs.f``
``vhq_stats``     ``make synth-unit UNIT=vhq_stats FLIST=rtl/vhq_stats.f``
``vhq_gate``      ``make synth-unit UNIT=vhq_gate FLIST=rtl/vhq_gate.f``
``vhq_shaper``    ``make synth-unit UNIT=vhq_shaper FLIST=rtl/vhq_shaper.f``
``vhq_reconf``    ``make synth-unit UNIT=vhq_reconf FLIST=rtl/vhq_regs.f``
``vhq_top``       ``make synth``
================  ==============================================================================================

Every design meets the clock by the estimate. The top reaches 1623 ps, and
every unit with internal paths only reaches 1.42 ns or less. The RAM wrapper
and ``vhq_reconf`` stop at 1.9 ns to 2.0 ns because their read data leave
through an output port that keeps 30% of the period for the reader. In the
top that path ends at a register of the reading unit instead.

The macros take 481,854 um2, which is 77% of the top. Registers make up
most of the remaining cells, with ``vhq_port`` (96,772) and ``vhq_dwrr``
(58,401) the largest.

1.3 Worst paths
===============

The paths below were read from the first run of each design. The queue
table, the port stage and the top changed afterwards. Their rows in the
results table were measured again, but their paths were not read again.

The table below lists three paths of each design by the estimate. Each is
the worst of its kind (register or input to register or output), and the
three worst kinds are shown. In the top the three worst paths are shown
instead. Levels count the cells between start and end.

==============  =====  ===========================================  ===========================================  ======  ============================================
Design          Slack  Start                                        End                                          Levels  Logic
==============  =====  ===========================================  ===========================================  ======  ============================================
vhq_ram_1r1w    13     ``g_copy[1].u_array.g_tiles.rd_tile_q``      ``rd_data`` (port)                           24      read tile select (fan-out 44), SECDED
                                                                                                                         correction of both copies
vhq_ram_1r1w    52     ``wr_en`` (port)                             macro ``wdata_in``                           10      write source select (fan-out 268), SECDED
                                                                                                                         encoder
vhq_ram_1r1w    149    ``g_copy[0].u_array.g_tiles.rd_tile_q``      ``repair_valid_q``                           27      read flags into the repair request
vhq_qtab        11     ``u_store.g_head[0].u_head...rd_tile_q``     ``u_errmux.g_source[5].u_queue.slot_q``      26      head RAM read flags (fan-out 115), error
                                                                                                                         record, queue push
vhq_qtab        13     ``lane_event`` (port)                        head RAM macro ``wdata_in``                  15      write source select by lane, SECDED encoder
vhq_qtab        239    ``lane_event`` (port)                        ``enq_ready`` (port)                         6       enqueue grant
vhq_csel        4      ``op_s2``                                    ``u_stamp.u_tstamp.part_hi_s1``              33      class profile select by bank and profile,
                                                                                                                         length times reciprocal
vhq_csel        20     ``qtab_csel_event`` (port)                   ``csel_reconf_subcfg_sub`` (port)            13      stage 0 choice of event or reselect
vhq_csel        342    ``qtab_csel_event`` (port)                   ``u_ram...rd_tile_q``                        20      RAM read address
vhq_dwrr        15     ``u_credit.rounds_p3``                       ``u_credit.credit_p4``                       33      credit arithmetic
vhq_dwrr        300    ``u_outq.count_q``                           ``dwrr_port_head`` (port)                    9       output queue read
vhq_dwrr        320    ``csel_dwrr_head`` (port)                    ``u_park.op_q``                              18      parking of the incoming head
vhq_port        9      ``dwrr_port_head`` (port)                    ``dwrr_port_head_ready`` (port)              13      group range check, pending update lookup
                                                                                                                         over 256 groups (fan-out 107)
vhq_port        71     ``active_bank`` (port)                       ``u_pace.lead_coarse_q``                     25      port configuration bank select (fan-out
                                                                                                                         228), pacing arithmetic
vhq_port        100    ``u_reselect.any_s2_q``                      ``u_reselect.reselect_q``                    28      reselect choice
vhq_csr         733    ``ind_csr_valid`` (port)                     ``ind_data_q``                               9       response capture (fan-out 322)
vhq_csr         1086   ``ar_held_q``                                ``s_axi_arready`` (port)                     1       read address ready
vhq_csr         1282   ``ar_addr_q``                                ``r_data_q``                                 12      register read select
vhq_reconf      28     ``u_profile_flops.word_q``                   ``u_profile_flops.word_q``                   22      parity check of the source bank, then
                                                                                                                         parity of the copied row
vhq_reconf      36     ``u_sub_ram...rd_tile_q``                    ``reconf_csel_subcfg`` (port)                24      RAM read, SECDED correction, bank select
vhq_reconf      1104   ``csr_reconf_ind_valid`` (port)              ``ind_row_q``                                4       indirect request capture
vhq_top         19     ``u_qtab.u_store.g_head[0]...rd_tile_q``     ``u_qtab.nonzero_s2_q``                      34      head RAM read and correction into the
                                                                                                                         counts capture and its nonzero test
vhq_top         27     ``u_qtab.u_store.g_head[0]...rd_tile_q``     ``u_qtab.u_errmux.g_source[5]...count_q``    34      head RAM read flags into the error queue
vhq_top         271    ``port_xoff`` (port)                         ``u_port.group_q``                           21      pause into the group state
==============  =====  ===========================================  ===========================================  ======  ============================================

1.4 Findings
============

Every unit meets the clock by the layout estimate. The paths below miss on
the netlist with an ideal clock and are the ones to watch in layout, where
the estimate can move by a few percent.

* In ``vhq_dwrr`` the next head's tier reaches the stage-5 wheel update
  (-409 ps). The group row forwarded from stage 6 into stage 5 for
  activations that follow one another (``state_fwd_p5``) adds a select and
  the free list's block ahead of that update. It was added after the last
  synthesis run and has not been synthesized.
* In ``vhq_heap`` (756 endpoints) the served record reaches the order
  stage's registers from the input through the child's start select and a
  stamp sum that synthesis builds as a ripple adder (-262 ps), a level
  step's merge of the minima from below reaches the registered row
  (-204 ps), and the merge below the root reaches the node read's RAM
  address (-177 ps). The choice, the commit and the ready signals no longer
  take a RAM output, and the step from the level-1 row to the root register
  is split.
* In ``vhq_csel`` the event stream reaches the deferred-list counters
  through the hazard check and restore grant (-196 ps), and in stage 4 a
  blocked class's finish reaches the row write through the head choice
  (-185 ps).
* In ``vhq_port`` the fit request of the gate logic reaches
  ``port_gate_fit_latency`` from the gated flags through the request
  arbiter, the grant and the select between an arming check and a normal
  one (-42 ps). It is the only path of the unit that misses on the netlist.
  If it misses in layout, the arming select of each port can be registered
  ahead of the grant. The sum behind the age of a fit pass, which started at
  the time-of-day input, is cut to 8 bits from a registered copy of the time
  of day, because it missed the estimate by 10 ps at 32 bits.
* Every design has nets over the slew limit (320 ps for cells, 227 ps at
  macro pins) where buffer trees are left to placement. Placement must
  repair them.

The earlier findings are resolved: the queue table registers its head-RAM
flags before the error merge, the port stage buffers group records so that
its ready no longer depends on the record, and the class selector selects
its class profile in stage 1, ahead of the multiply.

2 Head-choice loop
==================

The head-choice loop of the microarchitecture document (section 3) must
close within the 11.4 cycles of one 64-byte frame at 25 Gb/s (26.9 ns of
wire time with preamble and gap, at 2,353 ps a cycle). The port stage sends
each decision to the class selector, which sends the subscriber's next head
to the group structure, whose group record returns to the port stage.

The table below gives the decision spacing of one group alone on a 25 Gb/s
port of 64-byte frames. The test needs 11.42 cycles or less.

=============================  ===================  =====================================
Test                           Cycles per decision  Make target
=============================  ===================  =====================================
``top_turnaround_latency``     14.0                 ``make run-top_turnaround_latency.1``
=============================  ===================  =====================================

The table below follows one decision of that test through the loop as built,
read from the handshakes between the units. D is the cycle in which the port
stage decides and loads its decision register.

=======  ==========  ============================================================
Cycle    Unit        Work
=======  ==========  ============================================================
D        vhq_port    lone group offered to the arbiter from the record register
                     (rule 5 of the port datasheet), decided and locked
D+1      vhq_csel    stage 0: loop record taken straight from the port into
                     stage 0, class row, look-ahead row and configuration read
D+2      vhq_csel    stage 1: rows corrected, look-ahead checked, V + L
D+3      vhq_csel    stage 2: class update, first multiply stage
D+4      vhq_csel    stage 3: multiply sums, starts against V + L
D+5      vhq_csel    stage 4: finish order, V jump, head choice
D+6      vhq_csel    stage 5: row written, head into the empty output queue,
                     answer paired
D+7      vhq_csel    stage 6: output register, ``csel_dwrr_head`` valid and
                     taken by the group structure
D+8      vhq_dwrr    stage 1: group row corrected, head kept or candidate
                     chosen, record loaded into the answer register
D+9      vhq_dwrr    ``dwrr_port_head`` valid through the empty output queue,
                     taken by the port stage into its record register
D+10     vhq_port    next decision of the group
=======  ==========  ============================================================

The class selector takes 6 cycles from the loop record to its head. Each of
its stages 1 to 4 holds one add, one compare level or one half of a multiply,
and the head choice of stage 4 misses the unit netlist already (Section 3.2),
so no stage can take on the next one. The output register belongs to the
shaping stage, which pairs the shaper's answer and reads the subscriber's
shaping state before the head leaves. The subscriber in this test has shaper
profile 0, so its record does not wait for an answer. A subscriber with a
shaper profile waits only when its head was decided less than about 11
cycles after it was sent (shaper datasheet, Section 1.7).

The DWRR engine takes 2 cycles when it answers the record in stage 1 from
its kept head or candidates (the DWRR datasheet, section 1.9), which is the
one-cycle step of the budget plus the group RAM read, and 7 cycles when it
does not. The port stage takes 2 cycles. The SERVED record is registered
once on arrival, and a group that is alone on its port is decided from that
register in the next cycle, without the candidate register. Deciding in the
cycle the record arrives would put its table lookup, the candidate checks and
the arbiter on one path from the group structure's output queue.

2.1 Loop budget
===============

The table below follows one decision of a lone group through the loop with
the class selector and port stage as built and the DWRR step of the plan.
D is the cycle in which the port stage decides.

=======  ==========  ============================================================
Cycle    Unit        Work
=======  ==========  ============================================================
D        vhq_port    group decided and locked, decision register loaded
D+1      vhq_csel    stage 0: served record taken, class row, look-ahead row and
                     subscriber configuration read
D+2      vhq_csel    stage 1: rows corrected, look-ahead checked, reciprocals,
                     head lengths, V + L
D+3      vhq_csel    stage 2: class update, first multiply stage
D+4      vhq_csel    stage 3: multiply sums, starts against V + L
D+5      vhq_csel    stage 4: finish order, V jump, head choice
D+6      vhq_csel    stage 5: row written, head into the empty output queue
D+7      vhq_csel    stage 6: answer paired, output register
D+7      vhq_dwrr    ``SUB_EV_SERVED`` taken, stay, credit or candidate chosen,
                     group record loaded
D+8      vhq_port    ``GROUP_EV_SERVED`` taken into the record register, lock
                     released
D+9      vhq_port    next decision of the group (rule 5)
=======  ==========  ============================================================

A served record that arrives in an event-lane cycle claimed by an event
operation waits one cycle, which makes that loop 10 cycles. Each stage holds
at most one 32-bit add or compare level, or one of the two stages of a
multiply. A heap engine, or a DWRR engine that reads the group's head
deficit and candidate from its group RAM, takes two cycles for its step
instead of one, which makes the loop 10 cycles, and 11 with the wait for the
event lane.

The mode router passes a record to the DWRR engine in the cycle it takes it,
and to a heap engine one cycle later, from a two-entry output register that
keeps its choice off the engines' inputs. A WF2Q+ group's loop is therefore
11 cycles, and 12 with the wait for the event lane. Every DWRR case stays
within the 11.4 cycles of a frame, and so does a WF2Q+ group without the
wait. A WF2Q+ group whose served record waits for the event lane misses by
0.6 cycles.

A served record of a subscriber with a shaper profile needs the shaper's
answer in stage 6. The shaper computes it ahead, when the head is sent to
the group structure. In a 10-cycle loop that is three cycles before the
head's decision, so the answer must follow the head within 9 cycles for the
record not to wait. A group with a group shaper profile is held out of the
port's choice until the answers of its decisions are in. Every subscriber of
the group charges the group's peak bucket, so that answer is not given ahead
and such a group waits for it, about 11 cycles after each decision.

2.2 Work off the loop
=====================

The table below gives the view pass of the same decision and the work that
each unit finishes after the loop record has left it. Every item must end
before the group's next loop record reaches the unit, which is 9 cycles after
the previous one.

==============  =====================================  =========================
Unit            Work                                   Ends by
==============  =====================================  =========================
vhq_port        V advanced, wire time and pacing       D+4
vhq_port        group finish through the stamp         D+12, before the group
                pipeline                               settles into the trees
vhq_qtab        decision issued (t = D+2 or D+3),      view valid at the class
                command, pop, counts, view pushed      selector at D+7 or D+8
                at t+4
vhq_csel        view written to the look-ahead RAM     D+9, before the next
                                                       served record at D+10
vhq_dwrr        old head filed, walk to the named      D+12 (stage 6), before
                entry, new candidates written with     the next
                the group row                          ``SUB_EV_SERVED`` at D+15
vhq_heap        passes of the served child and the     D+17, before the next
                new head, root nodes kept              served record at D+18
==============  =====================================  =========================

2.3 Look-ahead in time
======================

The frame behind a served head must be in the view of the queue's previous
decision. The table below gives the path of a frame length that arrives by a
response, for a queue decided every P cycles. Cycle t is the issue of the
decision of the frame four places ahead of the frame whose length is needed.

=================================  ====================
Step                               Cycle
=================================  ====================
dequeue command transferred        t+1
response arrives (R cycles)        t+1+R
response looked up by its tag      t+3+R
head-cache slot filled             t+4+R
last fill in the previous view     t+2P+3
=================================  ====================

The length is in time when t+4+R is at most t+2P+3, which is R at most 2P - 1
cycles. At P = 11.4 this is 21 cycles, so responses of 22 to 24 cycles, which
the queue-manager protocol allows, make a single queue that holds a 25 Gb/s
port of 64-byte frames wait for its own view every other frame.

A frame enqueued behind a head that is alone in its queue needs no view. The
enqueue announces it in the cycle of its head-cache fill, and the class
selector writes it into the look-ahead row at least three cycles later
(class selector datasheet, Section 1.5). The first decision of a backlog
therefore proceeds in stage 1 when the second frame was enqueued at least
that long before it.

3 Full build
============

The default build at full size was synthesized by ``make synth`` with
``SYN_THREADS=2``, under the set-up of Section 1.1. The top then held every
unit: the queue table, class selector, DWRR engine, eight heap engines with
their mode router and mover, port stage, configuration banks and binding,
register file, error log, statistics, gates, shaper and integrity unit. The
run took 19.5 minutes and 9.1 GB. Its figures are given below.

============  =========================================================
Figure        Value
============  =========================================================
Cells         3,432,740
Registers     637,606
Macros        2,703 ``fakeregfile_128x64``, 1,408 ``fakeregfile_32x46``
Area          1,372,408 um2
WNS estimate  -502 ps
WNS netlist   -810 ps
TNS netlist   -4,247,401 ps
============  =========================================================

The build misses the clock by the estimate. Its worst estimated path runs in
the DWRR engine from ``op_p5`` to ``state_next_p6`` (-502 ps). The worst input
path, from ``tod_ns`` to the register file's read data, misses by 36 ps, and
the worst output path, from the dequeue FIFO to ``deq_port``, meets with
13 ps. Once one path is out of reach, synthesis lowers its aim for the whole
clock, so other paths can miss by as much as the worst. A negative figure
below therefore ranks a unit but does not prove a fault of its own, and each
unit's own run (Section 1.2) decides.

The table below gives the worst netlist slack of each unit, taken at the
unit's registers and macro pins. Each figure comes from the same run, with a
timing report per unit that ends at the cells whose names carry the unit's
instance. The synthesis script does not write that report, so it was added
to the run by hand. ``make synth`` gives the same netlist and the figures
above.

===================  =====  ==================================================  =========================================
Unit                 Slack  Endpoint                                            Start
===================  =====  ==================================================  =========================================
heap engines         -810   ``g_heap[2].u_heap.u_choose.waiting_less_child_q``  ``u_mode_route.hold_read_q[0]``
DWRR engine          -655   ``u_dwrr.state_next_p6``                            ``u_dwrr.round_next_p5``
mode router          -544   ``u_mode_route.active_q``                           ``u_mode_route.hold_read_q[0]``
class selector       -383   ``u_csel.u_defer.list_q``                           ``u_qtab.u_event.u_fifo.read_pointer_q``
shaper               -363   ``u_shaper.u_bucket.part_hi_s4``                    ``u_shaper.u_bucket.op_q``
configuration banks  -267   ``u_reconf.u_sub_ram...rd_collide_q``               ``u_qtab.u_event.u_fifo.read_pointer_q``
engine binding       -256   ``u_reconf_bind.want_q``                            ``u_reconf.u_group_ram...rd_tile_q``
port stage           -232   ``u_port.u_recent.recent_early_q``                  ``u_dwrr.u_outq.rd_ptr_q``
gates                -211   ``g_gates.u_gate.u_walk.visit_d_q``                 ``g_gates.u_gate.u_walk.visit_c_q``
mode mover           -206   ``u_mode_move.u_stamp.part_hi_s1``                  ``u_reconf.u_sub_ram`` macro ``rclk``
register file        -93    ``u_csr.ind_stale_q``                               ``u_ind_route.last_unit_q``
integrity            -68    ``u_integ.u_watch.u_backlog`` macro ``wdata_in``    ``u_integ.u_watch.u_backlog.init_done_q``
error log            40     ``u_errlog.overflow_q``                             ``u_errlog.turn_q``
queue table          92     ``u_qtab.selected_head_s2_q``                       ``u_qtab.selected_s2_q``
statistics           192    ``g_stats.u_stats.g_ram[0].u_ram.repair_data_q``    ``g_stats.u_stats.g_ram[0]...rd_tile_q``
mode registers       201    ``u_mode_regs.flips_q``                             ``u_port.sweep_index_q``
record merge         894    ``u_head_merge.turn_q``                             ``u_dwrr.u_outq.rd_ptr_q``
indirect routing     1247   ``u_ind_route.unit_tag_q``                          ``u_csr.ind_table_q``
===================  =====  ==================================================  =========================================

Several worst paths cross from one unit into another: the class selector,
configuration banks and engine binding end paths that start in the queue
table's event FIFO or a configuration RAM, and the heap engines end the
mode router's read hold. The statistics unit alone, by ``make synth-unit
UNIT=vhq_stats FLIST=rtl/vhq_stats.f``, now meets the clock by the
estimate and on the netlist (Section 1.2). The gates, shaper, statistics and
register file were changed after this run. The gates' walker stage D now
splits its sums into carry-selected halves, the shaper's multiplier stage
meets its unit netlist by 149 ps, and the register file counts stale answers
a cycle after they arrive and takes unit answers through its last read
multiplexer. The full build was not run again.

3.1 Second full build
---------------------

The default build was synthesized again by ``make synth`` after shaping took
effect in the decision path and the scrub reports, armed decisions, the
rebuild sequencer and the head-length mirror were added. The run took 23
minutes on a loaded machine. The synthesis script now lists up to 20,000
failing endpoints, so the misses can be counted per unit. Its figures are
given below.

============  =========================================================
Figure        Value
============  =========================================================
Cells         3,769,118
Registers     689,879
Area          1,473,150 um2
WNS estimate  -490 ps
WNS netlist   -1,126 ps
TNS netlist   -13,466,994 ps
============  =========================================================

The worst estimated path runs in the DWRR engine's refile unit, from
``pending_q`` to ``start_group_q`` (a search of 256 pending bits). The table
below gives the worst netlist slack of each unit among the 20,000 endpoints
listed, with the number of those endpoints that it holds.

===================  ======  =========  ==================================================
Unit                 Slack   Endpoints  Start of the worst path
===================  ======  =========  ==================================================
heap engines         -1,126  11,493     ``u_mode_route.hold_read_q``
mode router          -842    3,034      ``u_mode_route.hold_read_q``
DWRR engine          -769    1,851      ``u_dwrr.op_p5``
class selector       -661    778        ``u_qtab`` event FIFO
head-length mirror   -658    1,471      ``u_mode_route.hold_read_q``
configuration banks  -550    502        ``u_qtab`` event FIFO
rebuild sequencer    -492    254        ``u_mode_route.hold_read_q``
mode mover           -454    16         ``u_reconf`` subscriber RAM
port stage           -377    601        ``u_dwrr`` output queue
===================  ======  =========  ==================================================

Most failing endpoints start at the mode router's read hold, which now feeds
the heap engines, the head-length mirror and the rebuild sequencer in the
same cycle. A register stage on the router's record output would take these
paths apart, at one cycle of heap latency on the head-choice loop. It was
not built, and the full build misses 425 MHz after this second attempt.

3.2 Changes since the second full build
---------------------------------------

The changes below were made to the paths of the table above. The full build
has not been synthesized since, so their effect on the figures of Section
3.1 is not measured.

===================  ==========================================================
Unit                 Change
===================  ==========================================================
mode router          Each heap engine takes its records from a two-entry
                     register of its own, so the read select of one register
                     reaches one engine. Every record taken is registered
                     once, and that register drives the active and owed
                     counts and the head-length mirror. The hold buffer is
                     the shared FIFO module, and the held group and its
                     destination are flops, so no count is read through a
                     held record's group field. The heap size compares of
                     each group are kept in flops beside its active count.
mode mover           The subscriber row read for a moved child is registered,
                     and the stamp is formed from four 14x6 partial products
                     in one stage, their pairs in a second and the scaled sum
                     in a third.
engine binding       The group mode copied from the group RAM is registered
                     before it is decoded over the groups, with the commit's
                     busy and done delayed by the same cycle.
event FIFO           The queue table's event FIFO keeps its oldest entry in an
                     output register, so the event reaches the class
                     selector's deferred lists and the configuration banks'
                     read address from flops. The latency of the FIFO is
                     unchanged.
port stage           A SERVED record is registered once in a register shared
                     by the ports. The per-port early entries are loaded from
                     it a cycle later and taken through a bypass in that
                     cycle, so the record's table lookup no longer meets the
                     port decode on its way to ``recent_early_q``.
===================  ==========================================================

The router alone was synthesized after the change by ``make synth-unit
UNIT=vhq_mode_route FLIST=rtl/vhq_mode_route.f``, with the figures below.
The run fails on its negative estimate.

============  =========================================================
Figure        Value
============  =========================================================
Cells         36,062
Registers     6,330
Area          5,539 um2
WNS estimate  -98 ps
WNS netlist   +10 ps
TNS netlist   0 ps
============  =========================================================

Its worst path no longer starts at the hold buffer. It runs from the class
selector's record (``csel_route_head``) through the heap size check, which
reads the group's active count, to the start of a migration
(``route_move_from_engine``), which the migration unit and the rebuild
sequencer take in the same cycle.

The class selector and the port stage were synthesized after their changes
at reduced size, with the figures below. The class selector run has the
input buffer of eight records. Both meet the clock by the estimate and miss
on the netlist with an ideal clock.

==============  ==================  ==================
Figure          ``vhq_csel``        ``vhq_port``
==============  ==================  ==================
Parameters      ``NUM_SUBS=256``,   ``NUM_PORTS=4``
                ``NUM_PORTS=4``
Cells           107,566             154,043
Registers       21,319              33,853
Area            26,965 um2          24,901 um2
WNS estimate    +32 ps              +15 ps
WNS netlist     -222 ps             -115 ps
TNS netlist     -12,351 ps          -308 ps
==============  ==================  ==================

The targets were ``make synth-unit UNIT=vhq_csel FLIST=rtl/vhq_csel.f
PARAMS="NUM_SUBS=256 NUM_PORTS=4"`` and ``make synth-unit UNIT=vhq_port
FLIST=rtl/vhq_port.f PARAMS="NUM_PORTS=4"``.

In the class selector the worst netlist paths start at the
``port_csel_allowed`` input, which is timed with 706 ps of input delay, and
end in stage 5 through the head choice of stage 4 (``head_out_s5`` and
``row_new_s5``, -222 ps). The answer slots' counts (``slot_ahead_q``) missed
by 160 ps with 17 slots in this run. The slots were set back to 16 after it,
as in the run before with a buffer of four records, where these paths did
not show, and the unit was not synthesized again. The paths from the event
input to the deferred lists end with 20 ps to spare on the netlist even with
that input delay. In the full build they start at the FIFO's output
register. The run before, with a buffer of four records, met the estimate by
25 ps and missed the netlist by 170 ps on the same stage-4 paths. In the port stage the
record input reaches the record register with 195 ps to spare and the
decision register with 202 ps. The worst netlist path is the restart of a
shaped group, from ``restart_s1_group_q`` through the start lookup and the
subtraction into ``restart_s2_delta_q`` (-115 ps), which was not changed.
The early entries miss by 7 ps, on the activation path from
``vtime_s1_q``. The full build has not been run again.

The router and the mover were synthesized again after the per-engine
registers, the kept compares and the split stamp, in reduced builds of 64
groups. Each ran once, with the figures below.

==================  =========================================================================================  ======  =========  =====  ========  =======
Design              Target                                                                                     Cells   Registers  Area   WNS       WNS
                                                                                                                                         estimate  netlist
==================  =========================================================================================  ======  =========  =====  ========  =======
``vhq_mode_route``  ``make synth-unit UNIT=vhq_mode_route FLIST=rtl/vhq_mode_route.f PARAMS="NUM_GROUPS=64"``  24,434  5,736      3,621  +22       +102
``vhq_mode_move``   ``make synth-unit UNIT=vhq_mode_move FLIST=rtl/vhq_mode_move.f PARAMS="NUM_GROUPS=64"``    11,527  2,951      1,700  +192      +133
==================  =========================================================================================  ======  =========  =====  ========  =======

The router's worst path is still the one from the class selector's record
to ``route_move_from_engine``, now through one flop per group and compare
rather than a 12-bit compare of the active count. It is measured between
the unit's ports with their input and output budgets, so in the full build
it ends at a register of the mover or the rebuild sequencer with the output
budget to spare. The mover's worst path is the write of the last-head RAM
from the port stage's record, and its stamp stage 1 meets the clock by
509 ps. Neither run was made at full size, and the full build has not been
synthesized since.


3.3 Third full build
--------------------

The default build was synthesized a third time by ``make synth`` after the
changes of Section 3.2, the compact heap rows, the heap transfer lanes, the
DWRR engine's stage-1 answer and the location table. The run took 38
minutes and 9.2 GB on a loaded machine. It misses 425 MHz, with the figures
below.

============  =========================================================
Figure        Value
============  =========================================================
Cells         3,431,711
Registers     645,453
Area          1,384,318 um2
WNS estimate  -625 ps
WNS netlist   -912 ps
TNS netlist   -17,055,662 ps
============  =========================================================

The synthesis script now writes the registers, macros and worst slack of
each unit to ``units.rpt``. Combinational cells keep no unit in their names
in the flat netlist, so cells and area are not split by unit. Every one of
the 20,000 endpoints listed misses, so the counts below are of the listed
endpoints only.

===================  ======  =========  =======  =========  ==========================================
Unit                 Slack   Endpoints  Macros   Registers  Start of the worst path
===================  ======  =========  =======  =========  ==========================================
DWRR engine          -912    1,137      379      58,800     ``group_ops_q`` into the refile's
                                                            ``start_group_q`` (a search of the
                                                            pending groups)
port stage           -766    18,307     0        131,053    the timestamp unit's ``out_payload`` into
                                                            the group table
rebuild sequencer    -631    264        2        1,517      ``pending_q`` into ``pending_q``
mode router          -629    1          0        9,554      ``mode_heap_q`` into ``overflow_pick_q``
heap engines         -622    259        952      262,776    the choice's ``waiting_in_q`` into
                                                            ``hold_map_q``
class selector       -493    31         352      21,831     the output queue's ``head_q`` into the
                                                            shaping slots (``slot_ahead_q``)
gates                -456    1          64       35,544     the ``port_xoff`` input into
                                                            ``port_gate_fit_now``
shaper               met     0          142      46,932
queue table          met     0          1,248    28,376
===================  ======  =========  =======  =========  ==========================================

The router's read hold no longer starts a failing path, and the heap
engines improved from -1,126 ps to -622 ps. The port stage now holds most
failing endpoints, on the write of the group table from the timestamp
unit's output, and the worst path is the DWRR refile's search of 256
pending groups for the next group to refile. This is the third full build
that misses the clock. Its commit is the one after the location-table
mutant rows were moved (``ca3edb1``), before the last merges of the heap,
DWRR and group-mode work.

3.4 Fourth full build
---------------------

``make synth`` was run twice more at full size, with eight threads for the
first and four for the second. The first run is of ``27da099``, before the
timing changes below. The second is of ``d6b5f71``, after them but before
the class selector, shaper and gate changes that followed, and without any
change to the DWRR engine. Both miss 425 MHz.

==============  ==============  ==============
Figure          ``27da099``     ``d6b5f71``
==============  ==============  ==============
Cells           4,067,201       4,183,495
Registers       748,759         751,134
Area (um2)      1,502,930       1,512,861
WNS estimate    -714 ps         -195 ps
WNS netlist     -1,259 ps       -558 ps
TNS netlist     -54,552,730 ps  -5,376,528 ps
==============  ==============  ==============

The table below gives the worst netlist slack and the failing endpoints of
each unit among the 20,000 endpoints listed. Units that meet the clock in
both runs are left out.

===================  ========  =========  ========  =========
Unit                 Slack     Failing    Slack     Failing
                     before    before     after     after
===================  ========  =========  ========  =========
heap engines         -1,259    18,285     -327      580
DWRR engine          -868      926        -558      796
rebuild sequencer    -932      240        met       0
mode router          -759      1          met       0
port stage           -721      5          -384      17,337
shaper               -690      289        -221      3
gates                -633      125        -316      384
class selector       -628      114        -374      898
location table       -615      13         met       0
reconfiguration      -589      2          -190      2
===================  ========  =========  ========  =========

The changes between the two runs were these. The RAM wrapper compares a read
with the write of its cycle between registers, a cycle later, instead of
from its write inputs. The mode router finds its lowest flagged group with a
binary tree. The port stage reads the row of a returned group through a
one-hot select. The rebuild sequencer registers its decoded requests, its
group search and the subscriber row that feeds its stamp, and the location
table writes its held heads a cycle after their record. A heap entry's own
keys and the minima from below are compared in one level before any select.

The worst path by the estimate is now the DWRR engine's stage-6 state
update (``op_p6`` into ``state_next_p6``, -195 ps). The port stage's
failing endpoints are the group table's, from the timestamp unit's output.
The class selector, shaper and gate changes that followed cut the answer
slots, the deferral lists, the early answers and the time-step move, by
``make synth-unit`` of each unit, but were not synthesized in the top. So
were the heap's stamp sums and compares, now built as prefix networks (one
engine alone at full size: +79 ps by the estimate and -131 ps on the
netlist, against +29 and -247 before, ``make synth-unit UNIT=vhq_heap
FLIST=rtl/vhq_heap.f``, where the level RAM's read through its correction
into the row register is all that still misses), the DWRR refile's search
of the marked groups in two registered levels of 16, and the DWRR walk
target's pass slot formed from the low round bits. The DWRR engine was not
synthesized alone with those two changes and without the rest of their
branch.

4 Layout
========

``make pnr`` lays out each unit of the top alone at 1,024 queues and two
heap engines (README, Section 3). Slacks are in ps, at the WC and BC corners
after routing, from ``make pnr-<unit>`` with ``PNR_THREADS=2``. Most layouts
below are of the RTL of ``27da099``, before the timing changes of Section
3.4, and were not run again after them. The shaper was laid out again on
``f570c0a``, after the shaper, class selector and gate changes but before
the heap and DWRR merges, with the 6 um halo and the register files moved
between the tracks, in 1,204 s and 3.6 GB. The gate unit was laid out on
``d13d9dd``, whose gate unit RTL is current, in 778 s and 7.3 GB, and the
heap engine on ``f821d8b``, with its kept children and idle-slot moves
(a later commit only sized a constant for the lint pass), in
1,912 s and 4.6 GB (the same unit on ``d13d9dd`` gave +43.7 ps of setup at
WC). Both ran beside other simulations.

==============  =======  =========  ========  ========  =======  =======  ===  ========  ======
Unit            Cells    Area       Setup     Setup     Hold     Hold     DRC  Unrouted  Result
                         (um2)      WC        BC        WC       BC
==============  =======  =========  ========  ========  =======  =======  ===  ========  ======
rst_sync        12       1.3        1,451     1,530     84.3     11.6     0    0         pass
errlog          39,062   4,760      456       1,067     94.1     17.5     0    0         pass
csr             18,057   1,981      114       1,174     95.1     19.4     0    0         pass
mode_regs       10,792   997        426       682       77.5     18.8     0    0         pass
integ_repeat    284      34.5       573       737       50.0     20.2     0    0         pass
head_merge      481      47.8       195       560       60.2     22.0     0    0         pass
ind_route       18,233   1,669      207       548       77.1     18.8     0    0         pass
integ_audit     7,977    1,063      895       1,271     91.8     19.7     0    0         pass
reconf_charge   18,014   2,210      405       775       74.8     17.4     0    0         pass
integ_walk      28,111   3,051      390       650       93.7     18.8     0    0         pass
reconf_bind     23,879   2,800      121       529       94.2     17.4     0    0         pass
head_mirror     35,593   4,482      409       1,013     84.8     17.5     0    0         pass
mode_route      80,020   9,901      53.5      479       93.1     17.1     0    0         pass
integ           56,213   8,422      419       681       94.8     17.8     0    0         pass
integ_loc       125,270  16,255     145       831       91.0     18.0     0    0         pass
mode_move       9,299    1,627      519       743       94.8     18.8     0    0         pass
stats           48,265   12,492     591       750       89.4     16.2     0    0         pass
integ_rebuild   79,318   11,565     56.9      513       90.5     16.8     0    0         pass
reconf          130,684  21,355     47.3      615       87.6     16.7     0    0         pass
csel            205,072  29,906     26.9      486       40.1     12.3     0    0         pass
shaper          288,289  42,261     204       628       73.1     11.6     0    0         pass
heap            335,139  54,475     39.6      509       79.5     16.7     0    0         pass
qtab            425,024  n/r        n/r       n/r       n/r      n/r      n/r  n/r       not run
gate            449,547  77,961     60.7      491       74.3     14.6     0    0         pass
dwrr            n/r      n/r        n/r       n/r       n/r      n/r      n/r  n/r       not run
port            675,638  n/r        n/r       n/r       n/r      n/r      n/r  n/r       fail
==============  =======  =========  ========  ========  =======  =======  ===  ========  ======

The last five rows of passing units (mode_move to csel) and the heap and
gate rows were laid out with the 6 um halo and the macro placement of
README Section 3. The units above them have no register files except
``integ``, ``integ_loc`` and ``head_mirror``, which were laid out with the
2 um halo before those settings and not again. The queue table's cell count
is from its synthesis at the reduced size, and its layout was stopped during
placement to leave the machine's memory to other runs. The DWRR engine was
not laid out.

The port stage's layout was run once, on ``d13d9dd``, before the
closing-class yield and the kept weight entry of the port stage datasheet
(Sections 1.6 and 1.7). Its hold repair after the clock tree stopped at the
flow's buffer cap after 167,010 buffers with 53,968 endpoints still short
of hold, the setup estimate at that stage was -544 ps (at ``gate_shut_q``),
and the run was ended by the system for memory at 9.2 GB while other
simulations ran. No routed figure was read, and the run was not repeated.

Equivalence checking (``make equiv-<unit>``) passed on the routed netlists
of the heap engine of ``d13d9dd`` and ``f821d8b`` (213 s and 1,345 s, the
second beside other runs), of the gate unit of ``d13d9dd`` (106 s) and of
``errlog``. The netlist simulation (``make
netsim``) has not run to its end.
