.. ============================================================================
.. design_review.rst
.. Review findings on the plan and their coverage
.. ============================================================================

=================
1 Design review
=================

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second review of the plan added the cases R2-1 to R2-6, and a review
of the revised plan added DR-13 to DR-17 and DR-24. Each row gives
the failing case, its severity, the fix and the test or run that covers it. A
test named in the last column passes on the design unless the column says
otherwise, and "not covered" means that no test exists yet.

1.1 First review
================

The table below holds the findings of the first review.

.. list-table::
   :header-rows: 1
   :widths: 6 30 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A lone node re-activates with its start above V. No child is eligible and V only moves on service, so nothing is ever served.
     - high, deadlock
     - A node whose children are all ineligible by start moves V to their smallest start at once, on activation and after a decision.
     - ``csel_dr01``, ``port_dr01``, ``top_dr01_lone_reactivate``
   * - DR-02
     - The group lock was set after the command, so the next decision two cycles later served the same committed head again.
     - high, duplicate
     - The lock is set in the cycle the group is chosen and forwarded with the port's wire time to the next decision.
     - ``port_dr02``, ``top_dr02_no_double_serve``, checker of ``vhq_port``
   * - DR-03
     - DWRR credited the quantum on every look and rotated after one frame, which degenerates to round robin and overflows deficits.
     - high, DWRR bound missed
     - One credit per round. The head stays while its deficit covers its next frame.
     - ``dwrr_big_quantum``, ``top_dr03_quantum_above_frame``
   * - DR-04
     - A subscriber charged into the excess tier keeps its excess key until served again and starves behind committed traffic.
     - medium, shaping bound missed
     - It is also filed on the wheel for its committed recovery and re-keyed on return.
     - ``shaper_many_returns``, ``csel_shape_rekey``, ``dwrr_shaping``, ``heap_shaping``, ``top_uc4_shaping``; ``top_r2_4_committed_first`` fails, because the DWRR engine drops a re-key for its group's head and for a subscriber whose older excess entry is still on the wheel, and ``top_uc4_peak_competing`` fails, because a re-key that changes the tier of a group's head sends no group record to the port stage. Re-keys sent are counted in ``SHAPER_REKEYS``.
   * - DR-05
     - With an 8-byte quantum and 9,216-byte frames, 300 subscribers need 1,152 empty rounds before any can send.
     - medium, rate missed
     - Lazy credits with a round counter. A pass that finds nothing skips the rounds still needed.
     - ``dwrr_small_quantum``; ``top_dr05_tiny_quantum`` fails on a pacing check, not on this case
   * - DR-06
     - A late response for a retired dequeue was matched to the next dequeue of its queue, so the real response went unmatched and a slot was never filled.
     - high, queue stuck
     - Commands carry a tag (tracker index and generation bit). A stale, repeated or mismatched tag is unmatched, logged and dropped. A timed-out index is held for one more time-out.
     - ``qtab_dr06_late_response``, ``qtab_protocol_cases``, ``top_lost_late_dup``, ``top_integ_reconcile``, Murphi model ``vhq_qm_protocol``
   * - DR-07
     - A gated head kept a wire time computed at 1 Gb/s after the port moved to 100 Mb/s.
     - high, gate rule broken
     - The wire time is computed at each decision from the length and the active rate.
     - ``port_dr07``, ``top_dr07_rate_change``, ``gate_fit_example``, ``top_uc3_gate_fit``, ``top_gate_rate_commit_opening``
   * - DR-08
     - The shadow bank served as the active bank's mirror, so a repair could make staged values live or lose a staged write.
     - high, commit not atomic
     - Each bank is held in two copies. An unreadable shadow row refuses the commit.
     - ``regs_refuse``, ``regs_copy_unreadable``, ``regs_commit``
   * - DR-09
     - Reselects after a gate opening cost one update pass each, so the first gated frame started after about 11k cycles.
     - high, 8-cycle start missed
     - Openings are announced ahead. Reselects run during the lead and armed commands issue at the opening, one per cycle.
     - ``port_arm``, ``port_arm_withdraw``, ``port_arm_pause``, ``top_uc3_gate_fit`` (one port starts within 3 cycles); ``top_uc3_six_ports`` fails, because armed commands issue one per decision slot of two cycles, so the fourth to sixth ports start 20 to 29 ns after the opening; ``top_uc3_sixteen_ports`` fails, with the eighth to sixteenth of sixteen ports starting 76 to 133 ns after the opening against 8 cycles plus one per port beyond the sixth; ``top_gate_opening_burst`` covers enqueues and responses in the cycles of the armed commands
   * - DR-10
     - A child at the smallest weight gains up to 2^30 per frame when V jumps, so an idle finish falls over 2^31 behind and re-activates far in the future.
     - medium, WF2Q+ bound missed
     - V and stored last finishes carry eight epoch bits for the activation test.
     - ``csel_dr10``, ``port_dr10``, ``top_dr10_idle_restart``
   * - DR-11
     - One event stream needed 140 % of its slots at 64-byte line rate, and fills left no read for the scrubber.
     - high, line rate and scrub pass missed
     - The event lane is arbitrated per RAM. Head-cache slots are separate banks, so a fill is one write. One event access in 8 is kept for scrubbing.
     - ``qtab_dr11_full_rate``
   * - DR-12
     - A broken ring link cut off the blocks behind it for good.
     - medium, resource leak
     - Per-block owner bits let the rebuild reclaim them. The structure audit finds a walk that moves to a block not in use and has the group rebuilt.
     - ``top_integ_rebuild_dwrr`` (the flush reclaims a group's blocks through the owner RAM); ``top_integ_uc2_ring_link`` (a group of eight subscribers with equal quanta, a link that the walk follows broken: found after 24,798 cycles, rebuilt 530 cycles later)

1.2 Second review
=================

The table below holds the cases of the second review that held for the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 30 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A gated head that fails the fit check is chosen again every slot, and its port keeps the earliest wire time, so every other port starves.
     - high, starvation
     - A failed fit blocks the head until its class window changes. The group leaves the choice and a reselect excludes the class.
     - ``port_fit_block``, ``top_r2_1_gate_fit`` (another group of the port with fitting class-3 frames is served in every window in which the long frame is refused), ``top_uc3_gate_fit``
   * - R2-2
     - A blocked or shaped group holds the port's virtual time, because V jumps only when no group is eligible by start, so the port idles while another group is backlogged and allowed.
     - high, port idles
     - The V jump is taken over groups that can be chosen, at the port and in the class selector.
     - ``top_blocked_group_vt``, ``top_blocked_class_vt``, ``port_xoff_pfc``
   * - R2-3
     - A peak-shaped subscriber stays backlogged while V runs ahead, until the 32-bit comparison inverts and it waits for hundreds of milliseconds.
     - medium, service stops
     - A node that returns from the wheel, a deferral or a block starts at max(start, V) and is re-stamped.
     - ``csel_shape_wrap``, ``heap_shaping``, ``top_r2_3_shaped_return``
   * - R2-4
     - A committed child that is not yet eligible by start lets an excess child be served, so committed rates are missed.
     - high, rate missed
     - Each tier has its own start test. An excess child is served only when no servable committed child is backlogged.
     - ``port_tier``, ``dwrr_r2_4_committed_waiting``, ``heap_r2_4_committed_waiting``; ``top_r2_4_committed_first`` fails on dropped DWRR re-keys (see DR-04)
   * - R2-5
     - Hundreds of children become eligible at once, and the waiting heap moves one per two cycles, so the choice is late or not the smallest finish.
     - high, WF2Q+ broken
     - A start-ordered tree that keeps the smallest finish of each subtree, with one pipelined descent per choice.
     - heap unit tests of mass eligibility (``make test ONLY=heap``); ``top_r2_5_mass_eligible`` and ``top_r2_5_mixed_weight`` fail, because the head-choice loop is not yet closed at the top and WF2Q+ groups are bound only when idle
   * - R2-6
     - One small-frame subscriber among 2,047 large-frame subscribers with 64-byte quanta makes every DWRR walk pass about 2,047 entries, so the port idles.
     - high, rate missed
     - Entries filed by the round in which they can next send on a two-level round wheel, found with occupancy bitmaps and a priority encoder.
     - ``dwrr_r2_6_small_among_large`` (6 cycles at worst against 12), ``dwrr_tiny_quantum``; ``top_r2_6_small_among_large`` fails on the group turnaround, not on this case

1.3 Review of the revised plan
==============================

The table below holds the findings on the revised plan (successor heads,
mass eligibility and the round wheel).

.. list-table::
   :header-rows: 1
   :widths: 6 30 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-13
     - Heads of one group are produced one from the other, so with the loop at about 18 cycles one subscriber alone on a 25 Gb/s port settles near 16 Gb/s of 64-byte frames.
     - high, line rate missed
     - The head-choice loop closes in 9 cycles (10 for a heap group) with the queue table taken off it (microarchitecture section 3, timing section 2).
     - ``port_loop``, ``csel_loop`` for the parts; ``top_line_rate_group``, ``top_line_rate_sub``, ``top_line_rate_300`` and ``top_turnaround_latency`` fail, because the loop is not yet closed at the top
   * - DR-14
     - A successor chosen by re-inserting the committed head and advancing V is discarded when PFC pauses its class, but nothing is undone.
     - high, order and membership broken
     - No successor is promoted. The loop applies every service in decision order in the unit that owns the state and chooses the next head from that state, and look-ahead state is never a committed head.
     - ``top_dr14_activation``, ``top_dr14_pause``, ``top_dr14_commit``, ``top_pfc_toggle_dwrr``
   * - DR-15
     - The waiting heap's finish bound ignored tier, so an excess eligible top was sent before a committed child just reached in the waiting heap.
     - medium, committed before excess broken
     - The bound is the smallest (tier, finish), compared in that order.
     - heap unit tests (``make test ONLY=heap``), ``heap_r2_4_committed_waiting``
   * - DR-16
     - A DWRR entry filed 143 rounds ahead with a 64-byte quantum is credited 143 x 9,216 bytes after a commit of 9,216-byte quanta.
     - high, DWRR bound missed
     - Each entry keeps the quantum it was filed with, so no commit over-credits it. A commit that changes a group's quanta refiles that group's wheel while only that group is held. Each entry is credited the rounds elapsed at its old quantum and filed again with the new one. The commit reports done after the refile.
     - unit tests ``dwrr_refile`` and ``dwrr_refile_large`` pass (``make test ONLY=dwrr``). ``top_dr16_quantum_raise`` sends at most one large frame in a row after the commit, but fails because port 3 still holds one of its six large frames 40,000 cycles after it. A round of 289 decisions takes about 6,750 cycles there, at the head-choice loop's 23 cycles per decision.
   * - DR-17
     - Rebuilt ring entries have no head length, so they cannot be filed by round after a rebuild.
     - high, rebuild and DWRR figures missed
     - A mirrored head-length table read in the rebuild scan.
     - ``mirror_random``, ``mirror_errors``, ``top_integ_rebuild_dwrr``; ``top_integ_dr17_rebuild`` (in CI) and ``top_integ_rebuild_time_dwrr`` (3,096 cycles for a 2,048-subscriber DWRR group against 4,096) pass

1.4 Review after the second landing
===================================

The table below holds the findings of the review after the second landing
and the commit race found with them.

.. list-table::
   :header-rows: 1
   :widths: 6 30 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-18
     - Two DWRR subscribers that go idle and rejoin in turn are filed in the current round, ahead of a backlogged third that gave way into the next one, and hold it back. The progress proof and the checker exempted joiners, so neither found it.
     - high, starvation
     - A joiner is filed at the tail of round current + max(1, n), with n the rounds its head needs from the deficit it joins with. The proof and the checker hold every subscriber to the same rule.
     - ``make test ONLY=dwrr`` (the unit model files joiners by the same rule), ``formal/dwrr/dwrr_progress.sby`` and ``a_waiting_served`` without the exemption; ``top_dr18_rejoin_turns`` (passes, at most one visit of each rejoining subscriber between two visits of the backlogged one)
   * - DR-19
     - The DWRR engine holds a group for its six-stage pipeline, so a lone group takes 14 cycles per decision and a group of 2,048 subscribers takes one activation per 7 cycles (rebuild in 14,324 cycles against 4,096).
     - high, line rate and rebuild missed
     - Activations that only file their subscriber follow one another one per cycle, each taking the group row from the write-back of the one ahead. A served record is answered in stage 1 from the kept head and candidates (DR-20), and an event may follow an operation whose head stays or is credited once that operation has reached stage 3. An operation that promotes a candidate, or that is not answered, still holds its group for the six stages.
     - ``dwrr_r2_6_small_among_large`` (2,048 activations in 2,187 cycles), ``top_integ_rebuild_time_dwrr`` (3,096 cycles against 4,096); the ``top_line_rate_*`` tests and ``top_turnaround_latency`` are listed as failing until the class selector and port stage meet their share of the loop
   * - DR-20
     - A lone subscriber whose quantum equals its frame gives way every frame, and its next head waits for the filing, the encoder and a block read.
     - high, line rate missed
     - The group row keeps a current candidate (the next entry of the head's round that can send, from the block read, or the entry filed behind the head) and a next candidate (the first entry filed into the empty slot of the next round). Stage 1 answers the record by the head when it stays or is credited one more round, which covers a lone subscriber that gives way, or by a candidate, and the record leaves two cycles after the event issues. The walks that would keep a candidate across a block boundary are not built, so such a record still takes 7 cycles (DWRR datasheet, section 1.13).
     - ``dwrr_turnaround``, ``dwrr_r2_6_small_among_large`` and the checker's ``a_answer_head``; ``top_dr20_pair_quantum`` (11.38 cycles per decision, ``make run-top_dr20_pair_quantum.1``); ``top_dr20_lone_quantum`` not yet run
   * - DR-22
     - A group that reaches 341 while another migration runs holds every group, and a move to WF2Q+ that fills its own heap waits behind itself.
     - high, stall and hang
     - An overflowing group waits on its own, moves to WF2Q+ take joiners in the source ring, are refused above the high threshold and turn around at 341. Built: the refusal above ``HIGH`` (``MODE_STATUS.HIGH_REFUSED``), and an activation that would overfill a heap is left unfiled, its group flagged, and filed by the group's move to DWRR from a scan of the head-length mirror and the location table, so no record of another group waits behind it. Not built: joiners in the source ring during a move to WF2Q+ and the turnaround at 341 (README, known issues).
     - ``reconf_high`` and the start check of the unit testbench (``make test ONLY=reconf``); ``top_dr22_forced_400`` covers the refusal and passes; ``top_dr22_move_with_joiners`` passes through a move and a move back (longest gap 68 cycles against 3,000); ``top_dr22_two_overflow`` files both groups' activations with no model error but fails its gap rule (708 to 736 cycles against 556 to 652, with the enqueue lane saturated by the new subscribers' frames) and stays listed
   * - DR-23
     - A rebuild or move scan files a subscriber held on the timing wheel or a deferred list, which later returns and holds two entries.
     - high, duplicate membership
     - Scans read each subscriber's location and file only unfiled subscribers. A move to DWRR of a group with unfiled activations ends with a scan, one row of eight subscribers per cycle, that files a subscriber only when the head-length mirror shows no structure holding it and the location table files it in the structure; one on the wheel, a deferred list or at the head is left to its own return. Other moves file the subscribers that the old engine names. The rebuild scan belongs to the integrity unit.
     - ``top_dr23_move`` passes (shaped rate 2,009 Mb/s after the move against 2,000, restored subscriber at 0.9924 of its peer) and ``top_dr23_rebuild`` passes (1,988 Mb/s after the rebuild, restored subscriber at 0.9848 of its peer); ``top_dr23_overflow`` (a shaped and a deferred subscriber held through an overflow's move) and ``top_dr23_move_back`` pass
   * - Commit race
     - A commit that swaps the banks between a moving subscriber's row read and its activation gives the record the new bank with the old row's weight.
     - medium, weight and bank disagree
     - A migration captures the active bank when it starts, reads every row from it and names it in every record (reconfiguration document, section 1.5).
     - the bank check of the unit testbench, which swaps the banks at random during migrations (``make test ONLY=reconf``); ``top_move_commit_race`` lands the commit at all 16 points of a move with no model error, and fails only its share check after the sweep, whose window outlasted the frames the test stored
   * - DR-21
     - Heap minima each carry a whole node, so a level row is 1,776 bits and an engine takes 195 register-file tiles, 1,560 for eight.
     - medium, area
     - A stored minimum holds its key and a 9-bit position code, so a level row is 1,020 bits and an engine takes 119 tiles (104 in the reduced build). The nodes behind the root minima are read from their entries as the last pass writes the root, and the choice takes them one cycle after the keys. Level-1 minima carry no whole nodes, and the levels are not folded into rows of half the width.
     - heap unit tests (``make test ONLY=heap``), ``heap_loop_tight``, proof ``heap_order``; the recompute pass against the loop is in the heap datasheet (section 1.5)
   * - DR-24
     - An armed command whose class is paused at the opening kept its group locked, holding the group's other classes for the window.
     - medium, service lost
     - An armed command is withdrawn as soon as its class is paused, or when it is due while its port is XOFF, and the group reselects. A paused class or an XOFF port is not armed.
     - ``port_arm_pause``, ``top_uc3_pfc_gate``, ``top_gate_dr24_armed_paused`` (in four turns the group is served in the class beside the paused one 4 ns after the opening at worst, against 8 cycles)


1.5 Gated ports
===============

The table below holds three shortfalls of the first gate build against the
plan.

.. list-table::
   :header-rows: 1
   :widths: 6 30 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Armed rate
     - Armed commands shared the decision lane, one every second cycle, so of six ports opening at one instant the fourth to sixth started 20 to 29 ns late.
     - high, 8-cycle start missed
     - Armed commands issue one per cycle. The port stage loads an armed decision as the one before is taken, and the queue table issues it in an event-lane cycle too, leaving the scrubber's own slot alone.
     - ``port_arm``, ``qtab`` unit tests, ``top_uc3_six_ports`` (the six ports start 3 to 16 ns after the opening), ``top_gate_opening_burst`` (14 or 15 responses and enqueue cycles taken in the cycles of each six-port opening, 6 lost responses timed out and logged, 559 rows scrubbed in 8,938 cycles); ``top_uc3_sixteen_ports`` fails, with the sixteenth of sixteen ports 40 ns after the opening at worst (bound 42.4 ns) but one cycle past its bound by the reference model's count in two of three openings, whose 16 decisions took 19 cycles. The class selector's serve input holds eight records, which brought the first opening down from 24 cycles.
   * - Fit block
     - A refused head closed its class on the whole port in the class selector until the window changed, so other groups' frames of the class that fit were not served.
     - medium, service lost
     - The class selector sees the port's mask without refused classes. A reselect carries its group's refused class as excluded, also where it falls back to the port's mask.
     - ``port_fit_block``, ``top_r2_1_gate_fit``
   * - Gated rate
     - A gated port waited about 10 cycles per decision for the fit answer of each head.
     - high, line rate missed
     - A window-room check of a ``LEN_MAX`` frame in the candidate's class, renewed every 12 ns, passes every head of the class inside a long window without a check of its own.
     - ``port_gate``, ``port_fit_block``; ``top_gate_line_rate`` fails at 16.22 cycles per decision against 11.42, where a lone ungated group takes 16.0 (``top_line_rate_group``), so the gate's own share is about 0.2 cycles per decision and the rest is the head-choice loop. The figure was taken with a variant of the pacer that decides a gated port up to 16 ns ahead of its wire under its fit pass. The design as it stands decides a gated port only once its wire is free, which restarts its pacing from the time of day at each decision. This costs nothing while the loop is slower than the wire, and would add the lag of the pacing compare (two to three cycles) to every decision once the loop is faster.
