.. ============================================================================
.. csel.rst
.. Class selector datasheet
.. ============================================================================

==================
1 Class selector
==================

The class selector (``vhq_csel``) keeps one class row per subscriber and
chooses the committed head of every subscriber from its eight class queues.
Classes 0 and 1 are strict priority, in that order, over classes 2 to 7, which
share the subscriber by WF2Q+ with a virtual time of their own. The row is
read, updated and written back by a six-stage pipeline that takes one record
per cycle. Decision-lane cycles carry served records and reselects, and
event-lane cycles carry activations and table accesses.

1.1 Class row
=============

The class row is held in one ``vhq_ram_1r1w`` of ``NUM_SUBS`` rows and 702
bits (``class_row_t`` in ``vhq_csel_pkg``). The RAM clears every row after
reset, so every subscriber starts idle with all stamps and its virtual time at
zero. Extended stamps carry an 8-bit epoch above the 32-bit value.

The table below gives the fields from the most significant bit down.

=====================  =========  =====================================================
Field                  Bits       Contents
=====================  =========  =====================================================
``fair[5:0]``          701:270    start (32) and extended finish (40) of classes 7 to 2
``announced``          269:262    class has a head announced by the queue table
``head_length[7:0]``   261:150    head length of each class, valid while announced
``vtime``              149:110    subscriber virtual time, extended
``head``               109:80     committed head (``head_t``)
``sub.start``          79:40      subscriber start, extended
``sub.finish``         39:0       subscriber finish, extended
=====================  =========  =====================================================

Shared class ``c`` is held in ``fair[c - 2]``, at bits ``270 + 72 (c - 2)``
upwards, with the finish in the low 40 bits. Class starts have no epoch,
because the start of a backlogged class lies within 2^30 of the virtual time.

1.2 Stamping rules
==================

A finish is ``start + ((length * recip_weight) >> 8)``. The reciprocal is
256 divided by the class's share of the subscriber, so the largest product
(9,216 bytes at a reciprocal of 2^24 - 1) stays below 2^30. Class reciprocals
come from the sixteen class profiles, ``reconf_class_profile[bank][profile]``,
where the profile number is a field of the subscriber configuration.
Subscriber reciprocals come from the subscriber configuration. Both are read
in the bank that the record carries. An activation carries ``active_bank`` as
sampled in the cycle the record is taken.

The table below gives the effect of each record on the row.

===============  ==============================================================
Record           Effect
===============  ==============================================================
Served           The served class takes the head length from the view. A shared
                 class that still has a valid head is re-stamped with start =
                 old finish. A class without a valid head is no longer
                 announced and keeps its last finish. V is updated with the
                 served length when a shared class was served, and with zero
                 otherwise. The next head is always chosen.
Activation       A class that was not announced is announced with the given
                 length. A shared class starts at max(last finish, V) by the
                 epoch test. V is updated with zero. A head is chosen only when
                 the subscriber had none. An activation of a class that is
                 already announced changes nothing.
Reselect         A head is chosen among the classes of the record's mask. When
                 none of them is announced, the committed head is kept.
===============  ==============================================================

The subscriber virtual time is updated as V = max(V + L, smallest start of an
announced shared class). When no announced shared class has a start at or
behind V + L, V jumps to the smallest start at once. This covers a lone class
that re-activates above V, which would otherwise never become eligible.
Strict-priority service does not advance V, because classes 0 and 1 take no
part in the fair share.

The activation test compares the 40-bit extended last finish with the
extended V. A finish from an older epoch is therefore always behind V, even
when its 32-bit value is more than 2^31 behind and would compare as ahead. The
epoch of V and of every finish follows the carry out of its 32-bit value. A
jump of V takes the epoch of V plus one when the 32-bit start is below the
32-bit V.

When the new head is valid, the subscriber stamps follow it. After a served
record or an activation the subscriber start becomes its old finish, and the
finish is start + head length times the subscriber reciprocal. After a
reselect the start is kept and the finish is recomputed from the new head
length. The start sent on an activation is the subscriber's own last finish,
and the group structure takes the maximum with its own virtual time.

1.3 Head choice
===============

The candidate set is the announced classes that are allowed on the
subscriber's port (``port_csel_allowed[group / 16]``). When no announced class
is allowed, every announced class is a candidate. A reselect uses the mask in
the record and never falls back to blocked classes.

Class 0 is chosen when it is a candidate, then class 1. Otherwise the shared
candidates whose start is at or behind the updated V are eligible, and the
eligible class with the smallest finish is chosen. When blocking leaves no
eligible candidate, the candidate with the smallest finish is chosen. Equal
finishes go to the lower class. All stamps are compared by the sign of their
32-bit difference, and the fifteen pairs of starts and of finishes are
compared in parallel.

1.4 Outputs
===========

Every served record and every reselect produces one ``csel_dwrr_head`` record,
and an activation produces one when the subscriber had no committed head. The
table below gives the contents by kind.

===================  ==========================================  ================================
Kind                 ``decide``                                  ``head``
===================  ==========================================  ================================
``SUB_EV_SERVED``    copied from the served record               next head, invalid when no
                                                                 class has a valid head
``SUB_EV_ACTIVATE``  copied, with group and port from the        the chosen head
                     configuration and ``cfg_bank`` from
                     ``active_bank``
``SUB_EV_RESELECT``  group, port, sub and bank of the reselect,  new head, invalid for a deferral
                     with class and length of the new head
===================  ==========================================  ================================

Every record also carries the subscriber stamps (32-bit values), and the
quantum and quantum reciprocal from the subscriber configuration. A record
with an invalid head repeats the stamps of the row unchanged.

A ``csel_port_backlog`` pulse reports every change of an announced bit with
the group, the class and the direction. The group is the served record's group
for a served record and the configured group for an activation. At most one
change is reported per cycle, so the port stage takes it without a ready.

1.5 Pipeline and timing
=======================

The table below lists the pipeline stages.

=====  ==================================================================
Stage  Work
=====  ==================================================================
0      lane and hazard check, arbitration, row and configuration reads
1      RAM read data, configuration data, class reciprocal select
2      class update, activation start, V + L, first multiply stage
3      multiply sums, start order, start against V + L
4      finish order, V jump, head choice
5      row write, head into the output queue, backlog pulse
=====  ==================================================================

Stage 2 multiplies the stamped class and all eight possible subscriber heads
in parallel, so the head choice in stage 4 needs no multiply after it. Each
multiply splits the 24-bit reciprocal into two 12-bit halves, so that one
stage holds the partial products and the next a single three-input add.

Each source waits for its own lane, and within a lane the two sources
alternate when both are waiting. The row is written in stage 5, and a read of
the same row in that cycle returns the old data. A record whose subscriber is
in stages 1 to 5 therefore stalls until the write has landed (no bypass). The
group lock keeps served records and reselects of one subscriber apart, so the
stall is seen only when an activation meets another record of its own
subscriber.

Output records pass through an 8-entry queue that is bypassed when empty. A
record that can produce a head reserves an entry when it is taken, and the
reservation is returned by an activation that finds a committed head. When
``csel_dwrr_head_ready`` is held low, the selector stops taking records once
eight are reserved.

The table below gives the timing measured in the unit testbench.

=============================================  ===========
Figure                                         Value
=============================================  ===========
record taken to ``csel_dwrr_head_valid``       5 cycles
records taken, both lanes busy                 1 per cycle
records taken per lane                         1 per 2 cycles
stall of a record behind its own subscriber    up to 5 cycles
=============================================  ===========

Synthesis of a 16-subscriber build at the slow corner meets the 2,353 ps
clock by the pre-layout estimate, with 12 ps of slack. Stages 2, 3 and 4 are
all close to the period, so the margin after layout has not been measured.
Stage 0 has a combinational path from the record ports through the row
hazard check to the RAM and configuration read ports.

1.6 Stamp pipeline
==================

``vhq_tstamp`` computes the finish stamp in two stages, with a valid bit and a
payload that travels alongside. It is shared with the port stage. The table
below lists its parameters.

=============  ===========  ===============================================
Parameter      Default      Meaning
=============  ===========  ===============================================
``START_W``    32           width of start and finish (40 with an epoch)
``LANES``      1            products computed in parallel
``PAYLOAD_W``  1            width of the payload
=============  ===========  ===============================================

The extended-stamp type and the virtual-time steps (``ext_before``,
``ext_activation_start``, ``ext_advance`` and ``ext_ahead_of``) are functions
of ``vhq_stamp_pkg``, so the port stage applies the same rules.

1.7 Table access and errors
===========================

Table ``TBL_CLASS_ROW`` reads or writes a whole class row, in the low 702 bits
of the data, through the event lane. A row number at or above ``NUM_SUBS``,
another table or a request before the rows are cleared is answered with the
error flag set in the next cycle. A read that meets an uncorrectable RAM error
is answered with the error flag set.

A corrected or uncorrectable RAM read is logged with cause
``ERR_RAM_CORRECTED`` or ``ERR_RAM_UNCORRECTED``, source ``SRC_CSEL``, RAM 0 and
the subscriber number as index. The record is still processed.

1.8 Verification
================

The unit testbench (``dv/csel``) drives the selector directly and checks every
head record, backlog pulse and, through table reads, every class row against a
reference model. The model keeps unbounded 64-bit times, so the 32-bit and
epoch arithmetic of the design is compared with the exact result. Every test
starts from a random register state. The checker ``vhq_csel_chk`` holds the
handshake, lane, hazard, queue and head-choice assertions.

The table below lists the tests and their results.

==================  ====================================================  ===========================
Test                Stimulus                                              Result
==================  ====================================================  ===========================
``csel_strict``     classes 0, 1 and shared classes backlogged            pass
``csel_share``      one subscriber, weights 3:1:2:6:4:8, 3,000 frames     pass, worst lag 8,357 bytes
                                                                          against 9,216
``csel_wrap``       reciprocals near 2^24, stamps past 2^32               pass
``csel_dr01``       lone re-activation with start above V                 pass
``csel_dr10``       idle finish 2^31 and more than 2^32 behind V          pass
``csel_allowed``    blocked classes, random allowed masks                 pass
``csel_reselect``   reselects with empty, strict and shared masks         pass
``csel_bank``       bank switch on the class being re-stamped             pass
``csel_b2b``        served and activations of one subscriber, no gaps     pass
``csel_random``     random traffic, backpressure and masks                pass
``csel_reset``      resets in mid-traffic, record waiting at the release  pass
``csel_ecc``        single and double bit flips, table write of a row     pass
==================  ====================================================  ===========================
