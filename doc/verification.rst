.. ============================================================================
.. verification.rst
.. Top-level testbench, reference model and test plan
.. ============================================================================

===============
1 Verification
===============

The top-level testbench drives ``vhq_top`` through its ports only. Behavioural
models stand in for the queue manager, the MACs and the time-of-day counter,
and an AXI4-Lite master programs the block through the register map of the
interface specification. Every transfer at the ports is passed to one
transaction-level reference model, which was written from the interface
specification without reference to the RTL. The reference model checks each
dequeue command when it appears, and two scripts check the decision log of a
test against the fairness rules after the run.

1.1 Components
==============

The testbench is built from the files below, all in ``dv/top`` unless a path
is given.

==============================  ================================================
File                            Contents
==============================  ================================================
``tb_top.sv``                   clock, reset, design, port monitor, register and
                                configuration tasks, traffic helpers
``tb_top_tests.svh``            the tests and their dispatch by ``+test=NAME``
``vhq_tb_pkg.sv``               reference model (``vhq_ref_model``)
``vhq_tb_regs_pkg.sv``          register offsets and fields
``vhq_tb_qm.sv``                queue manager with response faults
``vhq_tb_mac.sv``               XOFF and PFC level generators
``vhq_tb_tod.sv``               time-of-day counter
``vhq_tb_axi.sv``               AXI4-Lite master
``tests.mk``                    test registration
``dv/analysis/fairness.py``     fluid reference of the decision log
``dv/analysis/wf2q_check.py``   WF2Q+ replay of the decision log
==============================  ================================================

1.2 Models
==========

The queue manager holds the frames of every queue. It offers one enqueue
event at a time and holds it until ``enq_ready`` takes it. On each dequeue
command it removes the head frame and answers after a latency drawn from a
configured range (1 to 24 cycles by default), echoing queue and tag and
carrying the length of the frame four places behind the head when there is
one. Responses of one queue keep command order, and one response leaves per
cycle. On command the model loses a response, sends it after the time-out,
sends it twice, or leaves out an expected length. A faulty copy whose tag has
been issued again to a command that is still unanswered is withheld, because
the tag would match the new command by design. The model is reset with the
block and then forgets every frame and response.

The MAC model runs one wire per port. Frames leave back to back at the port's
rate, each taking (length + 20) byte times, and a test can make a port assert
XOFF while more than a set time of frames waits on its wire.

The time-of-day counter keeps picoseconds in a 64-bit accumulator and adds
2,353 per cycle, so ``tod_ns`` never drifts and never decreases. The pause
generators toggle ``port_xoff`` and ``pfc_pause`` levels with random high and
low times, and tests can also force single bits. The AXI master presents AW
and W in either order or together, holds B and R off at random and records
the cycle of each handshake.

1.3 Output files
================

Each run writes three files into a build folder of its own (``build/top/NAME.SEED``),
so that the seeds of one test can run side by side. They are read by the
analysis scripts.

===================  ============================================================
File                 Columns
===================  ============================================================
``decisions.csv``    cycle, tod_ns, queue, port, length, class, subscriber, group,
                     scheduling length, tag (one row per dequeue command)
``enqueues.csv``     cycle, queue, length (one row per accepted enqueue)
``config.csv``       the active configuration at the end of the test, with each
                     group's mode and the largest quantum each subscriber had
===================  ============================================================

2 Reference model
=================

The model keeps the frames of every queue as the block has been told of them,
the outstanding commands, the configuration in a shadow and an active bank,
the paced wire time of every port and the pause levels. A commit is taken to
land anywhere between the commit write and ``COMMIT_DONE``, so a decision in
that window may use either bank.

2.1 Checks
==========

The table below lists the checks the model makes on every dequeue command, in
the cycle ``deq_valid`` first shows it, and on every response.

===========================  ==================================================
Check                        Rule
===========================  ==================================================
Conservation                 a command names a queue inside the build that
                             holds a frame, and at the end every frame has
                             been dequeued exactly once; per-queue order
                             follows from the queue manager's FIFOs
Port                         ``deq_port`` is the port of the queue's group in
                             the active bank (either bank during a commit, and
                             the old port of a moved subscriber until the
                             bound its test gives, Section 4.4)
Outstanding per queue        no fifth command of a queue while four are
                             outstanding
Outstanding in all           no command beyond 64 outstanding
Tags                         the tracker index of a new tag is not held by an
                             outstanding command
Handshake                    the command stays stable until ``deq_ready``
XOFF                         no command for a port whose ``port_xoff`` has
                             been high for the settle time plus the decision
                             latency
PFC                          no command for a class whose ``pfc_pause`` bit
                             has been high for the same time
Pacing                       the port's paced wire time, restarted at
                             ``tod_ns`` when it falls behind, never leads
                             ``tod_ns`` by more than the lead window
Strict priority              a subscriber never serves a lower class while
                             class 0 or 1 had a visible head before the
                             update pass that chose the head
DWRR deficits                a subscriber never sends beyond its deficit, a
                             visit ends only when the deficit no longer covers
                             the next frame, and no subscriber is visited twice
                             in one round of another (quanta of at least one
                             maximum frame, DWRR groups only)
Error log                    the log holds the ``RSP_TIMEOUT``,
                             ``RSP_UNMATCHED``, ``RSP_LENGTH``, ``LEN_INVALID``
                             and ``QUEUE_RANGE`` records the model expects and
                             no other record
Reset                        every ready and valid output is low during reset
Port GPS share               where a test names ports and their groups, each
                             group stays within the largest frame of its port
                             plus one byte per frame it has been served of a
                             GPS fluid reference that shares every decision's
                             bytes among the port's groups in proportion to
                             256 / ``recip_weight``, at every decision of the
                             port while every named group of the port holds a
                             frame (interface specification, Section 4.7)
===========================  ==================================================

The committed-head rule of the interface specification (4.1) allows exactly
one frame of a lower class to be committed before a higher class arrives. The
strict check therefore looks only at classes that were visible before the
previous decision of the subscriber, after which the update pass chose the
head. A subscriber that went idle after that decision is not checked, because
its head was chosen when it became backlogged again.

The DWRR check keeps each deficit as a range. A round that began before a
commit may credit the quantum from before it, so the first credit of each
subscriber after a commit may use either quantum. The interface
specification does not say whether a commit of new quanta keeps the order of
the group's ring, so until each subscriber of such a group has been credited
once after the commit, the model does not check the order of visits or where
a visit ended. A pause since a
subscriber's last command may have re-headed or deferred it, and the
interface specification does not say whether a deferral keeps the deficit,
so after such a pause the visit may end early and the deficit may restart
from zero. Groups in WF2Q+ mode (``GROUP_CFG.MODE``) leave the DWRR check and
are replayed from the decision log instead (Section 3).

PFC is checked on the committed-head rule in the same way. A group whose head
class is paused is blocked, so once the pause has settled no command of that
class leaves on the port. A command already issued is never withdrawn, which
the settle allowance covers.

2.2 Timing allowances
=====================

The interface specification fixes the XOFF settle time but leaves the internal
latencies open. The checks use the allowances below, each chosen so that a
correct design cannot fail them.

=======================  =======  =============================================
Allowance                Value    Use
=======================  =======  =============================================
``PAUSE_SETTLE``         2        cycles from a pause level rising to the last
                                  decision it can miss
``DECIDE_LATENCY``       6        cycles from a decision to ``deq_valid``
``EVENT_LATENCY``        8        cycles from an enqueue or response to the
                                  head being visible
``TIMEOUT_SLACK``        8        cycles a time-out may retire a command early
``PACE_SLACK_PS``        4,000    ps of rounding in the paced wire time
Update pass (replay)     32       cycles a group is locked after its decision
=======================  =======  =============================================

The XOFF, PFC and strict checks are skipped for a command that follows a
cycle of ``deq_valid`` held low by ``deq_ready``, because the decision behind
it may be older than the allowance.

3 Decision-log analysis
=======================

``fairness.py`` replays each parent's decisions into a fluid GPS reference
with the same weights. The reference receives the enqueues of the log at their
cycles and shares each decision's bytes among its backlogged children by
weight. The bounds below are those of the interface specification (4.6).

===================  =====================  ====================================
Level                Children               Bound on lead and lag
===================  =====================  ====================================
WF2Q+ port           groups of a port       one maximum frame plus one byte per
                                            frame served
WF2Q+ subscriber     subscribers of a       one maximum frame plus one byte per
                     WF2Q+ group            frame served
WF2Q+ class          classes 2 to 7 of a    one maximum frame plus one byte per
                     subscriber             frame served
DWRR                 subscribers of a       twice one quantum plus one maximum
                     DWRR group             frame (round edges are not visible
                                            in the log)
DWRR rounds          subscribers of a       one quantum plus one maximum frame
                     DWRR group             against the quanta credited, over
                                            every run of whole rounds
===================  =====================  ====================================

The DWRR bound of the interface specification holds over whole rounds. An
interval between two arbitrary decisions holds a partial round at each end,
so the fluid comparison allows twice the bound. The whole-round check
(``--dwrr-rounds``) takes the bound as it stands. A visit is a run of
decisions of one subscriber, and while every subscriber of the group stays
backlogged the visits follow the ring, so any run of k times n visits in which
each of the n subscribers has exactly k visits spans k whole rounds, and each
subscriber was credited k quanta in it. Runs that hold a visit after which
its subscriber had no frame left are skipped, because going idle clears the
deficit. Groups with a quantum below the largest frame are skipped, because
their rounds without a visit are not in the log, and a test that asks for the
check fails when no group has a run of whole rounds. Across a commit the bound is taken with the larger of each child's
quanta before and after it, and the fluid weights are those after the commit.
A test that commits new quanta changes every quantum of the group in the same
proportion, so that the fluid shares are the same on both sides.

``wf2q_check.py`` replays the WF2Q+ rules themselves with unbounded stamps, for
the groups of a port, the subscribers of a WF2Q+ group and the classes of a
subscriber.
At every decision the served child must have a start at or below the virtual
time, after the jump to the smallest start when no child is eligible, and the
smallest finish among the eligible children that could have been chosen.
Stamps of children activated near a decision are kept as a range, because the
log does not show on which side of the decision the activation landed. A
child enqueued up to 12 cycles before a command may not yet be visible to
that command's decision (8 cycles to become visible and up to 4 from the
decision to its command, interface specification Sections 4.4 and 3.4), so
the decision's virtual-time update can jump past it to the smallest start of
the other children. The upper bound of the virtual time therefore leaves
such children out, and their starts are widened up to that bound. In the
same way, when every frame a served child has left was enqueued within 12
cycles of the command, the child's next start is taken from its last finish
up to the new upper bound, because the queue table may read such a frame
after the decision and start a new backlog (Section 4.5). A
group's or a subscriber's head length is taken from its next decision in the
log and a class's head from its queue's next frame. A subscriber's head is
chosen in the update pass of its group's previous decision, so subscribers
are replayed on the committed-head rule, like classes. The interface
specification does not give the subscriber stamps of a group that changes
mode, so the replay starts from a configuration committed before any frame. Tests that run the replay answer every
command within two cycles, so no head waits for a length.

Both scripts print ``MEASURE`` lines and exit non-zero on a violation. The
testbench calls them at the end of a test and fails the test on a non-zero
exit.

4 Test plan
===========

Every simulation test, unit and top-level, starts the design modules of its
testbench (``DUT_<testbench>`` in the Makefile, ``vhq_top`` for the top-level
tests) from random two-state values drawn from the run's fixed seed, so every
register and RAM model without a reset holds a random value, not X. The
testbench itself runs in four states and lowers ``rst_n`` 0.1 ns after time
zero, so the asynchronous reset sees a falling edge. A test prints
``TEST PASSED`` only when every check held, and reports its cover points as
``COVER`` lines. The coverage build draws its own random start values
(``make coverage``). The tests and their cover points are listed below.

==================================  ==========================================  ===============================  ================================
Test                                Stimulus                                    Checks beyond the model          Cover points
==================================  ==========================================  ===============================  ================================
``top_smoke``                       2 subscribers on each of 4 ports, all 8     DWRR and class fairness, class   command_expects_length,
                                    classes, 6 frames of 64 to 1,518 bytes      replay                           strict_rule_checked
``top_uc1_dwrr_rate``               128 subscribers on 32 groups over 16        decision rate over 100,000       tracker_48_or_more,
                                    ports, all queues kept backlogged,          decisions at most 2.02 cycles    dwrr_visit
                                    64 to 200 bytes, 24-cycle responses         apart on average, DWRR fairness
``top_vt_wrap``                     3 groups of near-zero weight on each of     port and class replay across     (stamps wrap every 80 frames)
                                    4 ports, class weights near zero            the wrap, fluid measure only
``top_small_quantum``               8 subscribers a group with a 200-byte       line rate of every port, DWRR    dwrr_visit
                                    quantum, frames of 500 to 1,500 bytes       fairness
``top_back_to_back_port``           16 groups on one port, 64-byte frames,      port fairness, port and class    dwrr_visit
                                    65 us lead window                           replay, rate measured
``top_turnaround_latency``          one subscriber alone in one group on a      decisions at most 11.42 cycles   (none)
                                    25 Gb/s port with 64-byte frames and a      apart over 100 decisions, first
                                    65-us lead window, then an XOFF release     command within 6 cycles of the
                                                                                release
``top_weight_change``               2 groups and a class profile changed by a   share after the change within    decision_in_commit_window
                                    commit while both are served                600 bytes of 3/4 and 3/8
``top_pfc_xoff``                    random XOFF and PFC on 4 ports under        drain after the pauses stop      decision_near_pause
                                    traffic
``top_pfc_small``                   PFC toggling classes 2 and 3 of two groups  drain after the pauses stop      decision_near_pause
                                    of two subscribers on one port
``top_xoff_settle``                 XOFF raised 40 times at random on a port    XOFF rule, last command after    decision_near_pause
                                    deciding back to back (8 groups, 64 bytes)  a rise measured
``top_pfc_restore``                 subscribers 0 and 1 in one group, class 3   subscriber 0 served within       decision_near_pause
                                    paused while subscriber 0's class 2 frame   5,000 cycles of the release
                                    leaves its class 3 frame alone
``top_strict_deep``                 classes 0 to 2 of 4 subscribers kept 6      strict rule with every head      strict_rule_checked,
                                    deep, so every head length comes from a     length from a response           command_expects_length
                                    response, 24-cycle responses
``top_pace_accuracy``               8 groups on a 25G port with a 200-ns lead   rate within 0.2% of line rate    (none)
                                    window and 64-byte frames (26.88 ns each)   once the lead window is full
``top_deq_backpressure``            ``deq_ready`` high 35% of cycles, XOFF      command stability                dequeue_held,
                                    from any wire holding over 3 us                                              decision_after_stall,
                                                                                                                 decision_near_pause
``top_reset_mid_traffic``           reset between edges under traffic, then a   write taken, reset values,       reset_applied, enqueue_held
                                    write and an enqueue in the first cycle     ``QUEUE_RANGE`` record, traffic
                                    after power-up and after the later reset    after reset, first accepted
                                    (reduced build of 128 subscribers)          configuration write and first
                                                                                decision within 16 cycles of
                                                                                their power-up figures
``top_lost_late_dup``               2% lost, 2% late, 3% duplicated, 3%         error log counts, nothing lost   command_timed_out,
                                    without length, time-out 300                or served twice                  response_unmatched,
                                                                                                                 response_length_missing,
                                                                                                                 response_queue_mismatch
``top_regs_first_cycle``            register accesses from the first cycle      reset values, busy indirect      (none)
                                    after reset, unmapped addresses, byte       access, ``SLVERR``, read and
                                    strobes, a read and a write in one cycle,   write ordering, start-up
                                    then a later reset with a write in its      figures as in
                                    first cycle                                 ``top_reset_mid_traffic``
``top_dr01_lone_reactivate``        one group and one subscriber of low         every re-activation served       dwrr_alone_in_ring
                                    weight, single frames 50 cycles apart       within 2,000 cycles, class
                                                                                replay
``top_dr02_no_double_serve``        16 single-subscriber groups on one port,    conservation with one frame a    tag_generation_flipped
                                    one frame a queue in 10 waves               queue
``top_dr03_quantum_above_frame``    quantum 4,000, frames of 200 to 1,000       DWRR deficit check, fairness,    dwrr_visit
                                    bytes on 6 classes                          class replay
``top_dr05_tiny_quantum``           20 subscribers a port on 16 ports,          first decision within 1,000      dwrr_visit
                                    8-byte quantum, 9,216-byte frames           cycles, 95% of line rate
``top_dr07_rate_change``            port rate moved 10G, 1G, 100M, 10G, 1G      pacing at the new rate, at       decision_in_commit_window
                                    by commits under traffic                    least 85% of it after each step
``top_dr10_idle_restart``           an idle group left behind while a group     returning group served within    (V moves past 2^31)
                                    of the smallest weight moves V past 2^31    2 decisions, port replay
``top_blocked_group_vt``            groups A and B on one port, A's only class  B keeps 90% of line rate while   decision_near_pause
                                    paused for 8,000 cycles                     A is paused
``top_blocked_class_vt``            classes 2 and 3 of one subscriber, class 2  class 3 keeps 90% of line rate   decision_near_pause
                                    paused for 8,000 cycles                     while class 2 is paused
``top_line_rate_group``             one DWRR group of 8 subscribers alone on a  at most 11.42 cycles per         dwrr_visit
                                    25 Gb/s port, classes 2 and 3, 64-byte      decision over 10,000 decisions
                                    frames loaded for 10,000 decisions, 2-us    (line rate), DWRR and class
                                    lead window                                 fairness
``top_line_rate_sub``               one subscriber alone in its group on a 25   as ``top_line_rate_group``,      dwrr_alone_in_ring
                                    Gb/s port, classes 2 to 7, 64-byte frames   class fairness
                                    for 10,000 decisions
``top_line_rate_300``               one DWRR group of 300 subscribers alone on  as ``top_line_rate_group``       dwrr_visit
                                    a 25 Gb/s port, 64-byte frames and quanta,
                                    10,000 decisions
``top_dr20_lone_quantum``           one subscriber alone in its group on a 25   as ``top_line_rate_group``       dwrr_alone_in_ring
                                    Gb/s port, class 2 only, 64-byte quantum
                                    and frames, 10,000 decisions
``top_dr20_pair_quantum``           two such subscribers in one group           as ``top_line_rate_group``       dwrr_visit
``top_dr18_rejoin_turns``           subscribers 0 and 1 go idle and rejoin in   at most one visit and one        dwrr_visit
                                    turn with two 64-byte frames each, 200      quantum plus one frame of each
                                    times, beside subscriber 2 kept             joiner between two visits of
                                    backlogged in classes 2 to 5, 256-byte      subscriber 2, DWRR deficits and
                                    quanta                                      fairness
``top_dr14_activation``             group 0 of 4 busy subscribers beside a      conservation, strict rule, DWRR  strict_rule_checked,
                                    second group on one port, at every offset   deficits and fairness            event_N_before_command
                                    0 to 63 from a command of group 0, a new
                                    subscriber joins, then a class 0 frame
                                    reaches the subscriber just served
``top_dr14_pause``                  as ``top_dr14_activation``, with a pause    PFC rule, conservation, DWRR     decision_near_pause,
                                    of class 2 or 3 of 4 to 43 cycles at every  deficits, fluid measure only     dwrr_pause_in_visit
                                    offset 0 to 63, twice, two subscribers
                                    hold one class, two hold both
``top_dr14_commit``                 as ``top_dr14_activation``, with a commit   conservation, DWRR deficits      decision_in_commit_window,
                                    of new quanta and group weights written     across each commit               event_N_before_command
                                    twice at every offset 0 to 63 (reduced
                                    build of 128 subscribers)
``top_pfc_toggle_dwrr``             8 subscribers of one DWRR group with        DWRR fairness, PFC rule, drain   decision_near_pause,
                                    quanta 600 to 1,800, classes 2 to 4 kept                                     dwrr_pause_in_visit
                                    backlogged, each class paused and released
                                    every 100 to 500 cycles for 100,000 cycles
``top_dr16_quantum_raise``          4 groups on 4 ports, each with one          at most 2 large frames in a row  (none)
                                    subscriber of 9,216-byte frames and two of  after the commit, every large
                                    64-byte frames, 64-byte quanta, the large   frame sent within 40,000 cycles
                                    senders start 26 to 120 rounds before a     of it, DWRR fairness
                                    commit raises every quantum to 9,216 bytes
                                    (reduced build)
``top_r2_6_small_among_large``      2,032 subscribers of 9,216-byte frames and  the small sender's 120 frames    (none)
                                    one of 64-byte frames in group 0, 64-byte   after its tenth at line rate,
                                    quanta, ports 1 to 5 kept busy by three     ports 1 to 5 at line rate, no
                                    groups each                                 large frame before round 144
``top_r2_6_sender_last``            R2-6 from idle: 2,047 subscribers of        at most one large frame before   (none)
                                    9,216-byte frames activated first, the      the small sender, its first
                                    64-byte sender last, 64-byte quanta,        command at most 12 cycles after
                                    65-us lead window                           the first, its 120 frames at
                                                                                line rate with no large frame
``top_uc1_mixed``                   as ``top_uc1_dwrr_rate``, with group 0 of   decision rate as                 tracker_48_or_more, dwrr_visit
                                    ports 0 to 7 in WF2Q+ mode on engines 0 to  ``top_uc1_dwrr_rate``, DWRR
                                    7 and subscriber shares 1/2, 1/4, 1/8, 1/8  fairness, WF2Q+ subscriber
                                                                                fairness
``top_uc1_mixed_large``             as ``top_uc1_mixed``, with 32, 64, 100,     decision rate as                 dwrr_visit
                                    150, 200, 250, 300 and 300 subscribers in   ``top_uc1_dwrr_rate``, DWRR
                                    the eight WF2Q+ groups (weights 1, 2 and 4  fairness, WF2Q+ subscriber
                                    in turn), class 2 only                      fairness
``top_uc1_mixed_jumbo``             the same mix with frames of 64 to 9,216     DWRR and WF2Q+ subscriber        dwrr_visit
                                    bytes, two deep, 4,000 frames refilled,     fairness (the wire sets the
                                    9,216-byte quanta                           rate)
``top_r2_5_mass_eligible``          300 equal subscribers of one WF2Q+ group    line rate over all but the       (none)
                                    alone on a 25 Gb/s port, 12 frames of 64    first 100 decisions, subscriber
                                    bytes each, all starting at V = 0           replay and fairness
``top_r2_5_mixed_weight``           as ``top_r2_5_mass_eligible``, with one     subscriber replay and fairness,  (none)
                                    subscriber of share 1/2 and 299 sharing     decision spacing measured
                                    the other half
``top_heap_back_to_back``           one WF2Q+ group of 16 subscribers of        line rate, subscriber replay     (none)
                                    shares 1/8 to 1/64 alone on a 25 Gb/s       and fairness
                                    port, 65-us lead window, so the group is
                                    chosen as soon as it can be
``top_heap_weight_change``          4 subscribers of one WF2Q+ group,           conservation, share after the    decision_in_commit_window
                                    subscriber 0's share moved between 1/2 and  last commit within 600 bytes of
                                    1/4 by commits written at every offset 0    1/3
                                    to 63 from one of its commands (reduced
                                    build)
``top_heap_ninth_group``            9 groups on 9 ports in WF2Q+ mode for 8     refusal status bit, ninth group  dwrr_visit
                                    engines, subscribers with equal weights     served by DWRR (deficits and
                                    and quanta of 512 to 2,048                  fairness), the others by WF2Q+
==================================  ==========================================  ===============================  ================================

``top_uc1_dwrr_rate`` measures the acceptance count of 100,000 decisions, in
about 100 s of simulation. The event lane accepts fewer enqueues than the
decisions drain (about 0.44 a cycle against 0.5), so the test preloads 110
frames a queue before it enables the scheduler, which keeps every queue
backlogged for the whole count. ``+decisions=N`` and ``+preload=N`` shorten
it. The pass limit is one decision every two cycles, with one slot of
rounding over the window. ``top_uc1_mixed`` runs the same count with eight
groups in WF2Q+ mode. The DWRR fairness of ``top_smoke``,
``top_uc1_dwrr_rate``, ``top_uc1_mixed``, ``top_dr03_quantum_above_frame``,
``top_line_rate_group``, ``top_line_rate_300`` and ``top_pfc_toggle_dwrr``
includes the whole-round check of Section 3.

The line-rate tests hold one group, or one subscriber, alone on a 25 Gb/s
port with 64-byte frames, whose 84 bytes of wire time take 26.88 ns, or 11.42
cycles at 425 MHz. With a 2-us lead window the pacer holds the port to line
rate once the window is full, so the average spacing of 10,000 decisions after
the first 200 is the figure, and the pass limit is 11.42 cycles with 0.1 % for
the pacer's rounding of the lead window to whole nanoseconds.
``top_turnaround_latency`` runs the same case with a 65-us lead window, so
its decisions are spaced by the group's turnaround alone (from one command of
the group to its next), which must not exceed the same 11.42 cycles.

The successor tests place an event at every cycle offset from 0 to 63 after a
command of group 0. The group decides every 14 to 60 cycles, so the window
spans its next decision and every offset before that choice. Each test counts
the distance from every event to the next command of the group and fails
unless every distance from 0 to the decision latency plus two was hit, so one
event fell in the cycle the group was chosen. ``top_dr14_commit`` writes
``COMMIT`` at every offset twice, with 128 commits in all. The bank swap follows
the write by the check of every row and cannot be seen at the ports, so there
the distances are cover points only. In ``top_dr14_pause`` the fluid reference is a measure only,
because a subscriber deferred while its only class is paused is not paid back
for the rounds it missed. ``top_r2_6_small_among_large`` ends in a block
reset, because its 2,032 large frames would take six million cycles to
drain, and conservation is checked for the frames served before it. It
measures the small sender only before round 144, when no large frame can be
sent.

The WF2Q+ tests (``top_uc1_mixed``, ``top_r2_5_*`` and ``top_heap_*``)
configure groups through ``GROUP_CFG.MODE`` and ``GROUP_CFG.HEAP``. Their
subscribers are replayed and compared with the fluid reference at the
subscriber level, whose bound is one maximum frame plus one byte per frame
served. ``top_heap_ninth_group`` checks ``MODE_STATUS.NO_ENGINE`` and the
single ``NO_ENGINE`` record of a move to WF2Q+ refused for want of an engine.

4.1 Cases planned before their units
====================================

The cases below were planned before their units joined the top. Each is now
a directed test at the top level (``tests_gate.mk`` and ``tests_shaper.mk``),
and the rule it checks is stated in Section 4.8 of the interface
specification.

============================  ===============================================  ===============================
Planned test                  Stimulus                                         Check
============================  ===============================================  ===============================
``top_r2_1_gate_fit``         port 0 at 100 Mb/s, its best group heads a       other ports keep their decision
                              1,522-byte class 3 frame, class 3 opens for      rate, and other groups of port
                              15 us; other ports and groups backlogged         0 with fitting frames are served
``top_r2_3_shaped_return``    subscribers A and B on a 25 Gb/s port, equal     A receives its 1 Gb/s after
                              weights, A shaped to 1 Gb/s, run past 2^31 of    V has moved past 2^31
                              virtual time
``top_r2_4_committed_first``  A with an 8 Gb/s committed rate and B with       A receives 8 Gb/s within 1 %
                              excess only, equal weights, 10 Gb/s port
============================  ===============================================  ===============================

After its run ``top_r2_4_committed_first`` also reads the re-keys the
shaper sent (``SHAPER_REKEYS``) and the re-keys the class selector and the
group structures applied (``REKEYS``), and fails when they differ, when
none was sent, or when either register is not mapped.

The case of a blocked group or class that holds its port's virtual time is
covered by ``top_blocked_group_vt`` and ``top_blocked_class_vt``. The case of
one small-frame subscriber among many large-frame subscribers with small
quanta is covered at unit level by ``dwrr_r2_6_small_among_large`` and at the
top by ``top_r2_6_small_among_large``, and the mass-eligibility case by
``top_r2_5_mass_eligible``.

4.2 Builds
==========

``make test`` runs every test on the default build and the tests below again
on the builds without gates (``GATES_EN`` = 0) and without statistics
(``STATS_EN`` = 0), each under the name ``<test>_<build>`` with the build's
parameters passed to the testbench. The other tests do not depend on either
unit and run on the default build only, to keep the time of a run small.

============================  =========  =========  ==========
Test                          default    nogates    nostats
============================  =========  =========  ==========
``top_smoke``                 yes        yes        yes
``top_regs_first_cycle``      yes        yes        yes
``top_stats_counters``        yes        yes        no
``top_stats_window``          yes        no         no
``top_stats_model``           yes        no         no
``top_stats_absent``          no         no         yes
============================  =========  =========  ==========

The statistics tests do not apply to the build without statistics, because
they read the unit's table and registers. ``top_stats_absent`` applies only
to that build, because it checks that the unit's words are unmapped and its
table times out. The gate tests in ``tests_gate.mk`` do not apply to the
build without gates, because they need the gate unit's table and windows.

4.3 Tests of the later units
============================

The tests below exercise the group modes, the statistics, the gates, the
shaper and the integrity unit through the top. Their unit testbenches
(``dv/reconf``, ``dv/stats``, ``dv/gate``, ``dv/shaper``, ``dv/integ`` and
``dv/ram``) each have a model of their own and are described in the unit
datasheets.

================================  ================================================================
Test                              Stimulus and check
================================  ================================================================
``top_uc5_mode_switch``           300 backlogged subscribers switched DWRR to WF2Q+ and back under
                                  traffic; conservation, each mode seen in the group's shares, no
                                  other group's longest gap above twice its value without the switch
``top_uc5_weights_rates``         three commits of group weights, quanta, heap weights and a port
                                  rate while every group is backlogged; shares follow the model's
                                  active configuration, unchanged groups not stalled
``top_move_both_ways``            the same move timed, with a four-subscriber DWRR group beside it
``top_mode_no_engine``,           refused moves, automatic thresholds, the move to DWRR before a
``top_mode_auto``,                heap passes 341 children, and the group mode registers
``top_mode_guard``,
``top_mode_regs``
``top_auto_mode_hysteresis``      an automatic group's active count wanders around each threshold;
                                  one move per crossing, none inside the band
``top_heap_grow_past_341``        a WF2Q+ group grows from 300 to 400 children and back to 40; no
                                  engine above 341 outside a migration
``top_dr22_two_overflow``         two WF2Q+ groups of 300 active grow to 400 in the same cycle; both
                                  move to DWRR, and no other group's longest gap exceeds twice its
                                  value in the run in which only the first group grows
``top_dr22_move_with_joiners``    a DWRR group of 300 backlogged subscribers moved to WF2Q+ (``LOW``
                                  320, ``HIGH`` 341) while 60 idle ones activate; the group ends in
                                  DWRR and is served throughout
``top_dr22_forced_400``           a WF2Q+ commit of a DWRR group with 400 backlogged subscribers;
                                  ``MODE_STATUS.HIGH_REFUSED`` and ``HIGH_GROUP``, one count in
                                  ``MODE_HELD``, the group stays in DWRR
``top_move_commit_race``          group 0 of 40 subscribers moved to WF2Q+ 16 times, each time with
                                  a commit of new weights written later into the move (reduced
                                  build); conservation, then equal shares within twice one frame
                                  plus the stamp rounding
``top_dr23_rebuild``,             a group with a subscriber shaped to 2 Gb/s and one deferred by
``top_dr23_move``                 PFC, rebuilt or moved to WF2Q+; the shaped rate within 5% before
                                  and after, the deferred subscriber's share after its restore
                                  within 10% of its peer's
``top_stats_counters``,           statistics counters against the observed commands and the
``top_stats_window``,             model's per-queue totals, snapshots under traffic, the window
``top_stats_model``,              registers, and the unit's absence in the build without it
``top_stats_absent``
``top_shaper_state``              a subscriber's bucket state read after one frame shaped to 1 Mb/s
                                  committed and 2 Mb/s peak with no burst
``top_uc4_shaping``               subscribers shaped at committed and peak rates of 1 to 10 Gb/s,
                                  rates measured over 200 us windows by ``dv/analysis/shaping.py``
``top_gate_swap_traffic``         gate lists taken and replaced at base times under traffic, with
                                  the DWRR deficit checks on
``top_uc3_gate_fit``              the 1,522-byte tagged frame in a 15 us window at 1 Gb/s, then at
                                  100 Mb/s; start within 8 cycles of the opening, no frame across a
                                  close
``top_uc3_six_ports``             six ports whose gated windows open at one instant
``top_uc3_pfc_gate``              PFC on classes 2 and 7 with gates, responses still due at a close,
                                  and a rate commit 8 to 10 ns before an opening
``top_gate_close_in_flight``      60 gated frames whose heads past the fourth wait for responses of
                                  1,100 to 1,600 cycles, held over the last 5 us of each window; at
                                  least one close with the head's length in flight, no head sent
                                  before its length is known, no frame across a close
``top_uc3_sixteen_ports``         sixteen ports whose gated windows open at one instant; the k-th
                                  port to start does so within 8 cycles for k up to 6 and 8 + (k - 6)
                                  cycles beyond
``top_gate_opening_burst``        six ports opening at one instant under a burst of held responses
                                  and 64 enqueues, a tenth of the held commands losing their
                                  response; nothing lost, every time-out logged, queue-table scrub at
                                  one row per 16 cycles
``top_gate_response_burst``       six gated ports alone, responses held from 500 ns before classes 0
                                  to 6 close and released onto the six armed commands, 48 enqueues
                                  offered across them, a fifth of the held commands losing their
                                  response; every port armed, at least 4 responses and 4 enqueue
                                  cycles between the first and last armed command, each lost
                                  response logged within its 2,048-cycle time-out plus 24 cycles
                                  of its transfer and no other time-out, queue-table scrub at one
                                  row per 16 cycles, nothing lost or sent twice
``top_gate_dr24_armed_paused``    the armed class paused after the arming, with backlog in a class
                                  that opens at the same instant, on the same subscriber and on
                                  another one of the group; that class starts within 8 cycles
``top_gate_line_rate``            a gated class of eight DWRR subscribers on a 25 Gb/s port with
                                  64-byte frames inside a 30 us window; at most 11.42 cycles per
                                  decision over at least 500, with the model on
``top_integ_single_flip``         single-bit flips under traffic; decision count equal to a run
                                  without flips
``top_integ_double_flip``         double-bit flips in one copy of a busy row and in both copies of
                                  an idle row; found within one scrub pass, time printed
``top_integ_protocol``            unmatched and missing responses under traffic; logged, counted,
                                  interrupt raised
``top_integ_watchdog``            a starved group on a 100 Mb/s port reported by the watchdog
``top_integ_scrub_survey``,       scrub pass per RAM under use-case-1 traffic, DWRR only and with
``top_integ_scrub_survey_mixed``  WF2Q+ groups
``top_integ_scrub_double``        double-bit flips in copy 0 of every RAM under use-case-1 traffic;
                                  found within one scrub pass, and every rebuild record restarts the
                                  model's deficits of its group
================================  ================================================================

The tests below were added after the table above. Each is registered with
its unit's other top-level tests in ``dv/top/tests*.mk``.

================================  ================================================================
Test                              Stimulus and check
================================  ================================================================
``top_dr23_overflow``             a WF2Q+ group overflows with a shaped and a deferred subscriber
                                  held; its move to DWRR files only unfiled subscribers
``top_dr23_move_back``            the same holds through a move to DWRR and back
``top_dr24_withdraw_rehead``      an armed class is paused at the opening while a higher class of
                                  the head subscriber arrives in the lead; the group serves its
                                  open classes first, nothing lost or doubled
``top_dr24_shaped_return``        the same withdrawal while a shaped subscriber of the group returns
                                  in the lead
``top_heap_one_subtree_mass``     64 light children under one level-1 entry reach V together behind
                                  a heavier blocker; cycles per transferred child against 2, WF2Q+
                                  order and GPS bound
``top_integ_rebuild_heap``,       a double-bit flip in a heap row, found and the engine rebuilt;
``top_integ_rebuild_time_heap``   rebuild time of a full engine against 4,096 cycles
``top_integ_rebuild_dwrr``,       rebuilds of a DWRR group, with the head-length mirror (DR-17),
``top_integ_dr17_rebuild``,       and the rebuild time of 2,048 subscribers against 4,096 cycles
``top_integ_rebuild_time_dwrr``
``top_integ_starved_child``       a subscriber planted out of its ring; found by the audit and the
                                  group rebuilt
``top_integ_uc2_heap_flip``,      use case 2 with a double-bit flip in a heap row or a ring row under
``top_integ_uc2_ring_flip``       use-case-1 traffic, run clean and with the fault: found within one
                                  scrub pass, rebuilt within 4,096 cycles, other ports keep 90%
``top_integ_scrub_single``        single-bit flips in every state RAM under traffic cost no decision
``top_integ_stats_flip``          double flips in statistics rows, each cleared and logged once
``top_integ_cfg_flip``            double flips in one copy of configuration rows, repaired from the
                                  other copy within one scrub pass
``top_integ_reconcile``           withheld, late and unknown responses logged, tracker entries freed
                                  and the slots filled with ``RECONCILE_LEN``
``top_gate_pfc_rules``            PFC toggles on gated and ungated classes of two ports; every
                                  decision held to the pause rule, the gate state and the fit
``top_gate_rate_commit_opening``  port rate commits whose bank swap falls at a gate opening; the
                                  frame leaves at 1 Gb/s and none at 100 Mb/s
``top_shaper_model_state``,       every bucket read back after traffic and compared with the model,
``top_shaper_model_state_bare``   with and without preamble and gap in the charges
``top_stats_wrap_model``          counters loaded near 2^32 and 2^64 wrap under traffic and are
                                  compared with the model's totals
``top_shaped_heap_pair``          two subscribers of a WF2Q+ group shaped to 1 Gb/s committed and
                                  2 Gb/s peak on a 25 Gb/s port; each at 2 Gb/s within 1% over
                                  12,000 cycles, committed before excess, no ``AUDIT`` or
                                  ``REBUILD`` record
``top_uc4_heap_pair_200us``       the same pair, classes 2 and 5 kept at four to six frames of 64 to
                                  160 bytes; each at 2 Gb/s within 1% over the 200 us window of
                                  use case 4 after 50 us, no ``AUDIT`` or ``REBUILD`` record
``top_shaped_accounting``         shaped subscribers of committed and peak profiles and one without
                                  a profile in two DWRR groups and a WF2Q+ group on three ports,
                                  200 us of frames of 64 to 1,518 bytes, then drained; committed
                                  before excess, every frame commanded once within the time the
                                  port and the peaks allow, no ``AUDIT`` or ``REBUILD`` record,
                                  ``REKEYS`` equal to ``SHAPER_REKEYS``
``top_tod_step_dwrr_shaped``      steps of ``tod_ns`` by 1 ms, 3 ms and 2.5 s through a DWRR group
                                  of two subscribers committed at 1 and 2 Gb/s (peak at twice)
                                  beside an unshaped one; after each step the port decided again
                                  within 20 servable cycles, every subscriber commanded within
                                  2,129 cycles (5.0 us), the bytes of the first 20 us within what
                                  full buckets allow, and the committed rates within 1% over the
                                  next 200 us, a shaped subscriber held at some step, no ``AUDIT``
                                  or ``REBUILD`` record
``top_dwrr_rekey_no_head``        a shaped DWRR subscriber alone in its group between busy phases
                                  of two unshaped ones, so re-keys come while the group has no
                                  head; committed rate within 1% and a bounded longest wait over
                                  each busy phase, re-keys sent while alone, ``REKEYS`` equal to
                                  ``SHAPER_REKEYS``, every frame commanded after the stop
``top_gate_withdraw_rehead``      an armed class paused in the lead or just before its decision,
                                  with backlog of other subscribers in open classes and an
                                  activation and two re-heads in the lead; every open-class frame
                                  sent while the armed class is paused, each frame once, and after
                                  a pause in the lead the first command within 8 cycles
================================  ================================================================

The reference model knows the gate lists as the tests program them: a closed
class counts as paused, every gated decision is held to its class's close,
and on the tests that ask for it an opening owes a start within 8 cycles.
Where several ports open at one instant, the k-th of them to start owes it
within 8 + max(0, k - 6) cycles. A DWRR subscriber that may have been
deferred since its last frame may restart its visit with one quantum, as the
interface specification (Section 4.6) states.

4.4 Line rate, order and time steps
===================================

The tests below hold the lone-group loop to its line rate, measure shaped
groups, check the order of enqueues, commits and the enable, the sharing of
ports and gated starts, and step the time of day. The last column gives the section of the interface specification that each rule
comes from. The interface specification gives no bound for a backlogged
subscriber that a commit moves to reach its new group, so the two commit
tests let its commands name the old port until 4,096 cycles after
``COMMIT_DONE`` and the new port only after that.

The gate step tests time an opening only where Section 4.8 bounds its
start. ``GATE_LEAD`` must cover the longest frame of a class open before the
opening, or those classes must close at least that long before it, and
every head of the opened classes must fit what is left of its window at the
start, because a head that fails the fit blocks its class in the whole
group. The other openings are counted and reported. Every command of these
tests is held to the list by the reference model's gate check.

==================================  ==============================================================  ==============
Test                                Stimulus and check                                              Section
==================================  ==============================================================  ==============
``top_loop_dwrr_pair64``            two subscribers of 64-byte quanta in one DWRR group alone on a  4.3
                                    25 Gb/s port with a 32 ns lead window, 64-byte frames
                                    preloaded; at most 11.42 cycles per decision and at most 0.1%
                                    of the wire idle over 200 decisions from the first, DWRR
                                    deficits and fairness
``top_loop_dwrr_sixteen``           sixteen subscribers of quantum 300 in the same place, class 2   4.3
                                    kept at 6 to 10 frames of 64 bytes and responses in 1 to 24
                                    cycles; the same rules over 500 decisions
``top_loop_dwrr_tiny_quanta``       four subscribers of quanta 0 and 1 byte with frames of 64 to    4.3, 4.6, 4.8
                                    1,518 bytes in the same place; at most 0.1% of the wire idle
                                    over 400 decisions
``top_loop_dwrr_1024``              1,023 subscribers with one 9,216-byte frame each and a sender   4.3, 4.8
                                    of 64-byte frames activated last, quanta of 64 bytes, the
                                    widest lead window; at most one large frame before the sender,
                                    none among its first 100 frames, and those at 11.42 cycles per
                                    decision
``top_loop_empty_dwrr``             48 subscribers of quantum 300 in one DWRR group alone on a 25   4.3, 4.5
                                    Gb/s port with a 32 ns lead window, one 64-byte frame each,
                                    and each given its next frame 0 to 16 cycles after its
                                    command, 2,400 frames, so every decision empties its
                                    subscriber; at most 11.42 cycles per decision from the 50th
                                    decision to the 50th before the last, and the model's DWRR
                                    check
``top_loop_heap_96``                a WF2Q+ group of 96 subscribers of weights 1, 2 and 4 in turn   4.3, 4.7
                                    alone on a 25 Gb/s port with a 32 ns lead window, six 64-byte
                                    frames each; at most 11.42 cycles per decision from the
                                    hundredth decision over all but the last 100, subscriber
                                    replay and fairness
``top_loop_wf_equal_16``            N equal WF2Q+ subscribers alone on a 25 Gb/s port with a 32 ns  4.3, 4.7, 4.8
                                    lead window, 64-byte frames loaded before the enable, so all N
                                    reach V with one start after each round (N = 16, 96 and 341,
                                    six frames each, sixteen for N = 16 to leave a span to
                                    measure); at most 11.42 cycles per decision from the 50th
                                    decision to the 50th before the last, subscriber replay and
                                    fairness
``top_loop_wf_equal_96``            the same with N = 96                                            4.3, 4.7, 4.8
``top_loop_wf_equal_341``           the same with N = 341, a full heap engine                       4.3, 4.7, 4.8
``top_loop_wf_heavy_holds``         a subscriber of half the group and 150 light ones in the same   4.3, 4.7, 4.8
                                    place, six 64-byte frames per light one, weights set so that
                                    the lights reach V each round while the heavy start lies one
                                    frame above, which the test confirms from its own decisions
                                    in five rounds; the same rate rule, replay and fairness
``top_loop_wf_staggered``           200 subscribers of 1, 2, 4 or 8 parts (fixed draw) in the same  4.3, 4.8
                                    place, two frames each before the enable and bursts of 1 to 4
                                    frames on runs of 8 to 63 subscribers while traffic runs, so
                                    children reach V in uneven groups; the same rate rule and
                                    subscriber replay
``top_loop_wf_two_class``           96 subscribers of weights 1, 2 and 4 in turn in the same        4.3, 4.5, 4.8
                                    place, four 64-byte frames in each of classes 2 and 3 and one
                                    class 0 frame after every 50th decision; the same rate rule,
                                    subscriber and class replay, strict order and fairness
``top_vheap_one_returns``           48 subscribers of 1, 2 or 4 parts (fixed draw) in the same      4.3, 4.5, 4.8
                                    place with one 64-byte frame each, each given its next frame 0
                                    to 16 cycles after its command, 2,400 frames; the same rate
                                    rule and subscriber replay
``top_vheap_all_return``            64 subscribers of 1, 2 or 4 parts in the same place given two   4.3, 4.8
                                    frames per part, so that they empty together, and the next
                                    round stored in the cycle after the last command, six rounds;
                                    at most 11.42 cycles per decision inside each round past its
                                    first and before its last 20 decisions, subscriber replay
``top_vheap_heavy_light``           four subscribers of an eighth each kept backlogged in the same  4.3, 4.8
                                    place and 160 of 1/320 given bursts of 1 to 4 frames on runs
                                    of 8 to 63 whenever fewer than 40 light frames wait; the same
                                    rate rule and subscriber replay
``top_vheap_vt_wrap``               a pacer at the largest reciprocal weight with 2,200 frames      4.2, 4.3, 4.8
                                    carries V past 2^32 and 2^33 in the same place, eight sleepers
                                    return after 400 to 800 pacer services (over 2^31 behind V
                                    from 520) and 32 returners get bursts after every 25th pacer
                                    service and at each wrap; the same rate rule and subscriber
                                    replay with unbounded stamps
``top_vheap_lone_pair``             a subscriber of three quarters with 2,400 frames in the same    4.3, 4.5, 4.8
                                    place and one of a quarter given one frame 0 to 20 cycles
                                    after every second to sixth command; the same rate rule and
                                    subscriber replay
``top_heap_mass_eight``             eight WF2Q+ groups, one per engine, of 300, 200 and 120         4.3, 4.7, 4.8
                                    children on 25 Gb/s ports 0 to 2 and of 40 to 240 children on
                                    10 Gb/s ports 3 to 7, each with a child of a quarter of the
                                    group one frame above V while children of 1, 2 and 4 parts
                                    cross V together, 64-byte frames in proportion to weight
                                    preloaded, and DWRR groups on 1 Gb/s ports 8 and 9; at most
                                    11.42 cycles per decision on the 25 Gb/s ports and one 10 Gb/s
                                    wire time on the others over all but the first and last 50
                                    decisions, subscriber replay, GPS bound per child, and every
                                    DWRR frame sent at 99.5% of its wire or more
``top_heap_mass_tiers``             a WF2Q+ group of 200 subscribers of 1, 2 and 4 parts on a 25    4.8
                                    Gb/s port, the odd ones always excess (profile 63), three
                                    frames each stored while the scheduler is stopped, three
                                    times; every committed frame of a round before its first
                                    excess frame, and the subscriber replay with the tier rule
``top_heap_mass_wrap``              a pacer of nine 8,190-byte frames at the largest reciprocal     4.2, 4.8
                                    weight leaves V 1,040,642 below 2^32, then 200 subscribers of
                                    eight 64-byte frames start at V together and cross 2^32;
                                    subscriber replay with unbounded stamps
``top_heap_mass_flip``              a heavy subscriber of half a WF2Q+ group and 199 light ones     4.8
                                    that cross V together every 398 decisions, run twice from
                                    reset, the second time with nine single-bit flips in rows of
                                    heap levels 1 to 3 during the crossings; the same queue at the
                                    same cycle after the enable for every decision, corrected
                                    records only, subscriber replay and GPS bound
``top_shaped_heap_audit``           a WF2Q+ group of a subscriber committed at 8 Gb/s and an        4.8
                                    always-excess one on a 10 Gb/s port; the committed subscriber
                                    at 8 Gb/s and the port at 10 Gb/s within 1% over 12,000
                                    cycles, no ``AUDIT`` or ``REBUILD`` record
``top_dwrr_rekey_committed``        a DWRR group of a subscriber shaped to 1 Gb/s committed and 2   4.8
                                    Gb/s peak beside an unshaped one on a 25 Gb/s port; the
                                    committed rate within 1% over 28 us, ``REKEYS`` equal to
                                    ``SHAPER_REKEYS``
``top_shaped_drain``                five 25 Gb/s ports with shaped DWRR and WF2Q+ groups            4.8
                                    (subscriber peak and committed limits and a group peak); each
                                    limited node within 1% of its rate over 38 us, every frame
                                    commanded after the traffic stops within the time its node
                                    needs at its limit plus 2 us, ``REKEYS`` equal to
                                    ``SHAPER_REKEYS``
``top_enable_after_enqueue``        two 200-byte frames on class 0 of subscribers 0 to 2 stored     3.2, 5
                                    while every table holds zero, then a configuration that places
                                    subscriber s on port s + 1, a commit and the enable; no
                                    command before the enable, every command on the configured
                                    port, six commands
``top_enable_order_commit_first``   configuration A committed, frames stored, configuration B,      3.2, 5
                                    which moves every subscriber to another port, committed, then
                                    the enable; no command before the enable, every command on a
                                    port of B, every frame commanded once
``top_enable_order_toggle``         configuration A enabled with a backlog, ``SCHED_ENABLE``        3.2, 5
                                    cleared, more frames stored and B, which moves half the
                                    subscribers, committed, then the enable again; no command from
                                    256 cycles after the clear until the enable, every command
                                    after it on a port of B, every frame commanded once
``top_enable_order_interleaved``    frames stored every 6 to 40 cycles before, during and after     3.2, 5
                                    the commit of B, all before the enable; every command on a
                                    port of B, every frame commanded once
``top_commit_group_move``           subscribers 0 and 1 in DWRR group 0 on port 0 and subscriber 2  3.2, 5
                                    in group 16 on port 1, class 2 kept at four frames, and a
                                    commit that moves subscriber 0 to group 16 under traffic;
                                    every command of subscriber 0 decided more than 4,096 cycles
                                    after ``COMMIT_DONE`` on port 1, every frame commanded once
``top_commit_move_traffic``         18 subscribers in twelve groups on six 25 Gb/s ports, classes   3.2, 5
                                    0, 2 and 5 kept at three frames, and two commits in a row
                                    under traffic that move five backlogged subscribers to groups
                                    of other ports (DWRR to DWRR, DWRR to WF2Q+, WF2Q+ to DWRR, a
                                    group's only subscriber, and subscribers whose groups keep
                                    backlogged members); every command of a moved subscriber
                                    decided more than 4,096 cycles after its ``COMMIT_DONE`` on
                                    its new port, every frame commanded once, and no untouched
                                    group's longest gap above twice its gap in a run whose commits
                                    move nothing, plus 64 cycles
``top_commit_move_arrivals``        ports 0 and 1 at 25 Gb/s, subscribers 0 to 63 in WF2Q+ group 0  3.2, 5
                                    and class 2 of subscribers 0 to 31 kept at three frames; a
                                    commit moves subscribers 32 to 63 to DWRR group 16 while their
                                    first frames (classes 2 and 5) arrive from 40 cycles before
                                    ``COMMIT.START`` to 300 after ``COMMIT_DONE``, and once they
                                    drain a second commit sets group 0 to DWRR and moves them back
                                    the same way, over seeds 1 to 12 and 21; every command on the
                                    port of its group, every frame commanded once, and the backlog
                                    left when the traffic stops commanded within its wire time on
                                    one 25 Gb/s port, at least 12 cycles a frame, plus 4,096
                                    cycles
``top_port_gps_lead``               port 0 at 25 Gb/s with three groups of one subscriber each,     4.3, 4.7
                                    30 frames of 1,500 bytes stored before the enable, in DWRR and
                                    WF2Q+ mode, shares 4/5, 1/10, 1/10 and 3/4, 1/8, 1/8 (recip
                                    341 for 3/4) and lead windows of 65,535 ns and 32 ns; every
                                    group within the port GPS bound of the model
``top_qtab_full_tracker_hold``      sixteen 25 Gb/s ports of one DWRR group of two subscribers,     3.2
                                    classes 0, 2 and 5 fed in bursts to queues that ran empty,
                                    responses slowed to 200 to 400 cycles after 4,000 cycles; the
                                    tracker runs full and no command goes beyond 64 outstanding or
                                    to an empty queue
``top_port_share_pullup``           all sixteen ports at 25 Gb/s with a 2,000 ns lead window, one   4.2, 4.4
                                    DWRR group of two subscribers each, 64 frames of 64 bytes
                                    preloaded; every port takes at least three quarters of an
                                    equal share of the decisions over 2,000 cycles
``top_port_stale_vtime``            three groups of shares 1/2, 1/4 and 1/4 on port 0 with the      4.2
                                    widest lead window, a 3,010-byte frame and then 100-byte
                                    frames in the first and 150-byte frames in the others; the
                                    model replays the port's WF2Q+ choice of all 141 decisions
                                    without an error
``top_port_rate_lead32``            ports 0 to 3 at 25 Gb/s with a 32 ns lead window, each with     4.2, 4.3, 4.7
                                    three groups of one subscriber (shares 4/5, 1/10 and 1/10,
                                    quantum 1,500) in the modes DWRR only, WF2Q+ only, DWRR then
                                    two WF2Q+, and WF2Q+ then two DWRR, class 2 of every
                                    subscriber given eight 64-byte frames before the enable and
                                    kept at up to ten, responses in 1 to 24 cycles; each port
                                    decided at the wire time of its frames over 600 decisions
                                    after a warm-up of 100 decisions and the lead window's span,
                                    with 0.1% for the pacer's rounding, every group within the
                                    port GPS bound of the model and every choice replayed
``top_port_rate_lead2000``          the same with a lead window of 2,000 ns                         4.2, 4.3, 4.7
``top_port_rate_lead65535``         the same with a lead window of 65,535 ns                        4.2, 4.3, 4.7
``top_port_rate_lead0``             the same with a lead window of 0 ns; the spacing is reported    4.2, 4.7
                                    only, because the port is ready only once its wire is free and
                                    the wire time then restarts from ``tod_ns`` at every decision
``top_port_rate_alone``             port 0 of ``top_port_rate_lead32`` alone                        4.2, 4.3, 4.7
``top_port_rate_heavy15_one``       the same four ports with two groups each (reciprocal weights    4.2, 4.3, 4.7
                                    273 and 4,112, for shares of about 15/16 and 1/16) in the
                                    modes DWRR only, WF2Q+ only, DWRR then WF2Q+, and WF2Q+ then
                                    DWRR
``top_port_rate_half_one``          the same with shares 1/2 and 1/2                                4.2, 4.3, 4.7
``top_port_rate_heavy15_many``      the same four ports with sixteen groups each, a heavy group of  4.2, 4.3, 4.7
                                    reciprocal 273 and fifteen of 61,666, eight WF2Q+ groups in
                                    all (none on port 0, the heavy and two lighter on port 1,
                                    three lighter on port 2, the heavy and one lighter on port 3)
``top_port_rate_half_many``         the same with a heavy group of share 1/2 and fifteen of 1/30    4.2, 4.3, 4.7
``top_port_rate_all_wf2q``          the four ports with two WF2Q+ groups each, shares 4/5 and 1/5   4.2, 4.3, 4.7
``top_port_rate_all_dwrr``          the set-up of ``top_port_rate_lead32`` with every group in      4.2, 4.3, 4.7
                                    DWRR mode
``top_port_rate_jumbo``             the set-up of ``top_port_rate_lead32`` with 12% of the frames   4.2, 4.3, 4.7
                                    at 1,518 bytes; the limit is the mean wire time of the
                                    frames decided in the span
``top_gate_sixteen_charge``         all sixteen ports run one gate list (class 3 open for 1 us,     4.8
                                    then every class closed for 1 us) with class 3 kept at two
                                    200-byte frames; ``SHAPER_CHARGES`` equals the decisions
                                    counted
``top_gate_six_enqueues``           six ports whose class 3 and 4 windows open at one instant       4.8
                                    while two ports held by XOFF receive a 64-byte enqueue every
                                    cycle around each opening; every class starts within 8 cycles
                                    of its opening
``top_tod_step``                    four 25 Gb/s ports of one DWRR or WF2Q+ group of two            2, 4.3, 4.4
                                    subscribers, class 2 kept at four frames, and forward steps of
                                    the time of day by 1 ms, 3 ms and 2.5 s; each port decided
                                    within 26 servable cycles after every step
``top_tod_step_gate``               ports at 1 and 25 Gb/s running one gate list of three single-   2, 4.8
                                    class windows through the same three steps; a window that a
                                    step lands in or that opens within N cycles of it started
                                    within N + 8 cycles of the step where the head fits what is
                                    left of it then, every other owed start within 8 cycles of
                                    its opening, and ``GATE_OPEN`` as the list gives it
``top_tod_step_shaper``             the subscribers of use case 4 in a DWRR and a WF2Q+ group       2, 4.8
                                    through the same three steps, each after a 200 us window;
                                    every shaped subscriber commanded within 5 us of each step, no
                                    more in the first 20 us than its peak burst and rate allow,
                                    and its rate within 1% over the next window
``top_lone_enqueue_sweep``          subscriber 0 of weight 2 (quantum 128) given one 64-byte frame  3.4, 4.2, 4.5,
                                    and a second at every offset from -12 to +12 cycles of the      4.6
                                    first frame's command, twice each, in a WF2Q+ and then a DWRR
                                    group kept busy by three subscribers; a second frame
                                    transferred 8 or more cycles before the command continues and
                                    one from 2 cycles before it on starts a new backlog, judged by
                                    an exact replay of the WF2Q+ group and by the ring position in
                                    the DWRR group, every frame commanded once, statistics equal
                                    to the commands
``top_lone_backpressure``           a WF2Q+ group of 96 subscribers of weights 1, 2 and 4 with one  3.2, 4.3
                                    or two 64-byte frames each, ``deq_ready`` low and high in
                                    bursts of 1 to 40 cycles on a fixed seed and 3,000 frames
                                    enqueued into emptied classes; the update-pass bound on every
                                    pass, every frame commanded once, statistics equal to the
                                    commands
``top_lone_pause_mid``              the set-up of ``top_lone_enqueue_sweep`` with the busy          3.4, 4.5
                                    subscribers on class 3 and the pause of class 2 raised from 4
                                    cycles before to 12 cycles after the lone head's command, held
                                    4 to 40 cycles, in both group modes; the pause rule on every
                                    command, at least 20 heads held to the fall, every frame
                                    commanded once
``top_lone_reset``                  a WF2Q+ and a DWRR group of 32 subscribers each, classes 2 and  3.1, 5
                                    3 fed single frames as they empty, and a reset between clock
                                    edges with commands in flight; a register written and an
                                    enqueue offered in the first cycle after the release, the same
                                    classes fed again, every frame commanded once, subscriber
                                    replay of the traffic after the reset
``top_step_gate_long_cycle``        ports at 1, 25 and 10 Gb/s on one list of 150,000 ns (18       2, 4.8
                                    bits) and four steps of 17 bits, so N is 8, that land inside
                                    windows, 12 ns before an opening and in a gap; starts as in
                                    ``top_tod_step_gate``
``top_step_gate_other_class``       four ports at 1, 10 and 25 Gb/s in DWRR and WF2Q+ groups, each  2, 4.5, 4.8
                                    with a class A and a class B window of 4,000 ns in one cycle of
                                    12,000 ns, and four steps of 17 to 46 bits taken inside the A
                                    windows that land inside the B windows; every B window started
                                    within N + 8 cycles of the step
``top_step_gate_near_open``         ports at 1, 10 and 25 Gb/s on one list of 10,000 ns and steps   2, 4.8
                                    that land 2, N / 2, N - 2 and N + 4 cycles before an opening;
                                    the first three started within N + 8 cycles of the step, the
                                    last within 8 cycles of its opening
``top_step_gate_far``               lists of 1,000 ns at 25 and 10 Gb/s and 8,000 ns at 1 Gb/s, a   2, 4.8
                                    step of exactly 2^40 ns into a window and one of 63 bits,
                                    which takes ``tod_ns`` to within 2^42 ns of 2^63, 4 cycles
                                    before an opening (N of 23 to 35)
``top_step_gate_eight_classes``     eight single-class windows of 350 ns in a row, forward on two   2, 4.8
                                    ports and backward on the third, at 10 and 25 Gb/s, and steps
                                    of 17 to 41 bits into windows and just before openings
==================================  ==============================================================  ==============


5 Status
========

Every check in Section 2 and every test in Section 4 exists and runs against
the default build, except ``top_reset_mid_traffic``, ``top_dr14_commit``,
``top_dr16_quantum_raise`` and ``top_heap_weight_change``, which run in a
reduced build of 128 subscribers (the first because it needs queue numbers
outside the build, the others so that a commit takes a few hundred cycles).

The top-level tests listed in ``CI_TOP`` (``dv/top/tests.mk``) run in
every ``make ci`` and pass on the design as it stands, apart from those
named in ``dv/known_failures.txt``. The other top-level tests run in
``make test-long``, which was not run in full on the design as it stands.
Their last figures come from single runs, each named with its target in the
README's measured results and known issues, and the README's known-issues
list gives every test that fails with its reason. The statistics, gate,
shaper, mode and integrity tests of Section 4.3 run against units that are
built and wired at the top, and the decision path acts on the shaper and
arms decisions at a gate's opening.

The top-level testbench also binds the head-choice loop checker (``rtl/chk/vhq_succ_chk.sv``), which asserts one loop pass per
group, at most two passes per group, views in decision order, and that every
decided head is the head its group's last record returned, the update-pass
checker (``rtl/chk/vhq_port_pass_chk.sv``), which holds every pass to the
bound of interface Section 4.3, the empty-slot
monitor (``rtl/chk/vhq_slot_mon.sv``), and the checkers of the queue table,
class selector, port stage, RAM wrapper, mode router and
mover, record merge, engine binding, configuration banks, register file,
error log, indirect routing, statistics, gates, shaper and integrity unit.
The checkers of the DWRR and heap engines run in their own testbenches
only. The DWRR checker's membership model does not follow a group flush of
the rebuild sequencer, and the heap checker's order assertion fires on a
level that a test corrupts on purpose before the rebuild repairs it.

5.1 Proofs
==========

The proofs below run in ``make formal``. Each runs on its unit, or on a
module of it, at a small size. The DWRR and heap proofs use a behavioural RAM
model with the wrapper's timing and no error correction.

===========================  =======================================  ======================
Proof                        Property                                 Depth
===========================  =======================================  ======================
``qtab/tracker_match``       every response is matched to an          unbounded (induction)
                             outstanding dequeue of its tag and
                             queue, or logged as unmatched
``qtab/tracker_count``       at most four dequeues of one queue in    16 cycles from reset
                             flight
``dwrr/dwrr_member``         each subscriber at most once in its      20 cycles from reset
                             group's wheel or as its head, exactly
                             once while active (four subscribers)
``dwrr/dwrr_progress``       a waiting subscriber is made head        28 cycles from reset
                             before another that stayed in the
                             group starts a second visit, every new
                             head follows round order, every event
                             answered within 12 cycles (four
                             subscribers)
``heap/heap_order``          heap order at every level (21 entries)   11 cycles from reset
``heap/heap_member``         each child exactly once in its heaps     24 cycles from reset
                             while active (21 entries)
``gate/fit_rule``            no gated frame is admitted whose wire    unbounded (induction,
                             occupancy ends after its class closes    depth 8), 2 ports
``shaper/wheel_return``      no filing lost, count equals pending     32 cycles from reset
                             bits, every return pending and after
                             its due slot (not timely return)
``ram/ram_scrub``            a read returns the last write, with      16 cycles from reset
                             one-bit read faults and the background
                             scrub running
===========================  =======================================  ======================

The DWRR membership proof ties off the commit rows, so it does not cover the
refile of a group at a quantum commit.

The progress proof (``dwrr/dwrr_progress``) gives the service bound of a
backlogged, unshaped, ungated child for the DWRR engine. Its harness plays
the class selector for one group of four committed subscribers: joiners are
idle subscribers, served and re-selected events name the head and may leave
it without a frame, frames are 64, 200, 1,500 or 9,216 bytes, and quanta are
9,216 or 20,000 bytes, so one credit covers any head. The port stage is
always ready. A served or re-selected event is offered only while no record
is outstanding, and joiners also while the group's first record is. The
harness asserts three rules.

* Every event that owes a record is answered within 12 cycles.
* Every new head is the one that deficit round robin by rounds names: a
  joiner is due in the current round, a head that gives way in the next, and
  entries of one round leave in the order they were filed.
* While a watched subscriber (any of the four, chosen at reset) is active and
  not the head, no other subscriber starts a second visit unless it left the
  group and joined again during the wait. The visit under way when the wait
  begins counts as the first.

A visit ends when the deficit no longer covers the next frame, so a
backlogged subscriber of a group of n subscribers is made head again after
at most n - 1 visits of others, each of at most (quantum + 9,215) / 64
frames.

The proof is bounded at depth 28 from reset. Cover runs of the same harness
show how far that reaches: the first head chosen after a served event
appears at cycle 21, and a watched subscriber is made head after a wait
that spans another subscriber's visit at cycle 27. A choice among two or
more filed entries, and a second visit during a wait, need more than 28
cycles, so within the proof the round order is checked on single entries
only, and no run is long enough to break the visit rule. The depth is not larger because the
solver time doubled with each cycle past 28 with the SAT engine and with
both SMT engines tried (Bitwuzla, Yices). The rules are therefore carried
by simulation as well: ``a_waiting_served`` in ``rtl/chk/vhq_dwrr_chk.sv``
asserts the visit rule for every committed subscriber whose quantum covers
its head, in every group of the DWRR unit tests, and ends the waits of a
group that is refiled. All 35 runs of ``make test ONLY=dwrr`` passed with
it. The proof took 216 s of processor time (708 s of wall time on a loaded
machine) with ``make formal-dwrr/dwrr_progress``.

The exemption is needed. A subscriber that leaves its group and joins again
is filed into the current round, ahead of a subscriber that gave way into the
next one. Two subscribers that go idle after every frame, each activated again
while the other is the head, can therefore keep a backlogged third subscriber
of their group waiting for as long as they keep doing so. Deficit round robin
as Shreedhar and Varghese define it appends a returning flow behind the
waiting ones, so the bound holds there without the exemption. No test of the
project drives this pattern yet.

5.2 Mutants
===========

``make mutants`` plants each row of ``dv/mutants/mutants.tsv`` whose unit is
listed in ``MUTANT_UNITS`` in a copy of the tree and runs the test named in
the row, and ``dv/mutants/README.rst`` gives the share of each unit. The
statistics unit and the mode units joined with the rows below, drawn with
``draw.sh`` and committed before any run. Each was killed by the test named,
and each run took the time given (``dv/mutants/run.sh stats reconf``, copy of
the tree included).

=====  ======  ===========================  =====================================  ===============================  ======
Row    Unit    Line                         Fault                                  Killing test                     Time
=====  ======  ===========================  =====================================  ===============================  ======
M35    stats   ``vhq_stats.sv`` 480         answers sent for charges, not reads    ``stats_back_to_back.1``         1.6 s
M36    stats   ``vhq_stats.sv`` 492         a refused request answered as good     ``stats_regs.1``                 0.5 s
M37    reconf  ``vhq_reconf.sv`` 576        an unreadable row is never marked      ``regs_copy_unreadable.1``       0.7 s
M38    reconf  ``vhq_mode_route.sv`` 183    other records counted as joins         ``reconf_modes.1``               0.8 s
M41    reconf  ``vhq_reconf_bind.sv`` 363   a bound engine never leaves fresh      ``reconf_modes.1``               4 s
M42    reconf  ``vhq_mode_move.sv`` 207     high pair of the stamp scaled wrongly  ``reconf_move.1``                4 s
=====  ======  ===========================  =====================================  ===============================  ======

M41 and M42 were drawn later, one from the engine binding and one from the
migration unit, so that every mode unit carries a row. M42 survived the unit
tests as they were, whose subscriber rows had reciprocals below 2^12 and
whose engine models did not check stamps. ``reconf_move`` now checks each
moved child's finish against its length and reciprocal, with reciprocals
over all four slices of the multiply, and kills it.

The statistics tests kill M35 in every test and M36 only in ``stats_regs``,
which sends requests to another table and past the last row. M37 lies in the register bank, which
only the register unit's testbench builds, so its killing test is taken from
there. The lines of all four moved when shaping reached the units, and M38's
line gained a term for shaped records, so each row follows its line with the
same operator. No row of these units survived, so no waiver was needed.

5.3 Coverage
============

``make coverage`` builds the top-level testbench with Verilator's line
coverage, runs the default build's top-level tests on it at their first seed
(``COVERAGE_TESTS`` names a subset), merges the counts and reports the line
and branch coverage of ``rtl/`` against the specification's 90 %. Verilator
counts each arm of every ``if`` and ``case`` as a branch point. The bound
checkers and the macro models are excluded, as ``dv/coverage/exclusions.txt``
lists with its reasons, and no line of the design is excluded. A run that
does not finish, or a figure below 90 %, fails the target. Whether a test's
checks pass is judged by the simulator's own runs (``make test``), so a run
that finishes with failed checks still counts.

The figures below were measured with ``make BUILD=build/proofs coverage
COVERAGE_TESTS="top_smoke top_regs_first_cycle top_mode_regs
top_shaper_state"``. Both are below the target, so the target fails.

===========================================  ==================  ==================
Tests                                        Lines               Branches
===========================================  ==================  ==================
``top_smoke``, ``top_regs_first_cycle``,     84.2 % (5,503 of    79.2 % (2,606 of
``top_mode_regs``, ``top_shaper_state``      6,537)              3,292)
===========================================  ==================  ==================

The full list was not run. Verilating the testbench took 21 minutes of
processor time and compiling the model 37 minutes, on a shared machine with
a load of about 55. The testbench's timed tasks give some 300 MB of C++, so
the model is compiled at -O0, and it then runs at 150 to 260 ns of simulated
time per second: ``top_smoke`` took 343 s, and the four tests above took
8.5 minutes with two at a time. The other tests simulate far longer, so
the whole list does not fit the CI budget at this speed, and the target is
not part of ``make ci``.

The measured model was built without ``--x-initial-edge``, so the reset at
time zero did not reach the asynchronous flops and every run failed the
testbench's check that outputs stay low during reset, at cycle 1 only. The
target now passes that option, which makes Verilator see the edge as a
four-state simulator does, but no build with it has run yet. On this subset
the files furthest below the target are the group move of the mode units
(``vhq_mode_move``, 45.5 % of lines and 34.0 % of branches), the DWRR walk
target (``vhq_dwrr_target``, 41.7 % and 50.0 %) and the gate fit
(``vhq_gate_fit``, 49.5 % and 62.1 %). The subset holds none of the tests
aimed at group moves, small quanta or gated windows (``top_move_both_ways``,
``top_small_quantum``, ``top_uc3_gate_fit`` and the like).

The queue table's unit tests also include ``qtab_errlog_flood``, which loses
error records to full queues and checks the count of lost records exactly
and at saturation.


5.4 Run time and CI
===================

A top-level test simulates the full-size design at about 200 to 350 cycles
per second on one core when it runs alone, and every test first spends some
9,000 cycles in reset and table initialization. Eight runs side by side take
about twice as long each as one alone, so the whole list of 259 top-level
runs takes the simulator more than two hours on eight cores. Run beside the lint
builds, the proofs and the mutants, it took an earlier CI pass past its
two-hour limit.

CI therefore runs in two passes (lint, elaboration, proofs, unit tests and
mutants first, then the top-level tests with the longest proof beside them)
and runs the top-level tests listed in ``CI_TOP`` in ``dv/top/tests.mk``:
each use case, the corner cases of the specification, a test of every unit
at the top level and the three builds of use case 6. Use case 1 runs in CI
over 10,000 decisions (``top_uc1_dwrr_rate_ci``, ``top_uc1_mixed_ci``) and
over the specification's 100,000 in ``top_uc1_dwrr_rate`` and
``top_uc1_mixed``. The other top-level tests, among them every test listed as failing, run in
``make test-long`` and are not checked in CI. A
test that passes there can fail later without CI seeing it, so ``make
test-long`` is run before a release.

The runs of more than 200,000 cycles are listed below, with the cycle of the
last decision in a run of this design.

==============================  ===========
Test                            Cycles
==============================  ===========
``top_uc1_dwrr_rate``           712,000
``top_uc1_mixed``               not counted
``top_uc1_mixed_large``         333,000
``top_integ_uc2_ring_link``     343,000
``top_integ_uc2_heap_link``     229,000
``top_uc4_shaping``             209,000
``top_uc4_group_peak``          205,000
``top_uc4_peak_competing``      not counted
``top_uc5_mode_switch``         205,000
==============================  ===========

``top_uc1_mixed`` has the preload of ``top_uc1_dwrr_rate`` and
``top_uc4_peak_competing`` the 200 µs window of ``top_uc4_group_peak``.
``top_uc4_shaping`` is the one use-case-4 acceptance run and is in CI. The
whole of ``make test-long`` was not run on the design as it stands. The
results given for its tests in Section 5 and in the README come from single
runs of each.
