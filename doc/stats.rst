.. ============================================================================
.. stats.rst
.. Statistics counter datasheet
.. ============================================================================

=====================
1 Statistics counters
=====================

1.1 Design
==========

``vhq_stats`` keeps a 64-bit count of dequeued bytes and a 64-bit count of
dequeued frames for every queue of the build (16,384 queues at full size).
Each decision charges its queue with the decision's frame length and one
frame. Software reads both counts of a queue as one row of table 21
(``TBL_STATS``) and can load or clear a row at any time, also under traffic.
The unit is built when ``STATS_EN`` is 1.

The counts are held in eight RAM wrappers (``vhq_ram_1r1w``), one per class,
each with one 128-bit row per subscriber. A queue ``q`` lives in row
``q / 8`` of the RAM of class ``q % 8``. Splitting by class keeps every RAM
``NUM_SUBS`` rows deep, so the clearing sweep after reset ends with those of
the other units, and keeps each row to one queue, so no operation has to
merge its result into a row shared with another queue.

Every operation is a read-modify-write of one row through a six-stage
pipeline that accepts one operation per cycle. Charges come first. A table
access takes the next cycle in which no charge enters, and because decisions
come at most once every two cycles, it waits one cycle at most. The 64-bit
sums are split into a low and a high 32-bit half, added in consecutive
stages.

1.2 Ports and parameters
========================

The unit takes one parameter, ``NUM_SUBS`` (default 2048), and has the ports
below. Every port is synchronous to ``clk``, and ``rst_n`` is the block's
synchronized active-low reset.

===========================  =========  ================================================
Port                         Direction  Behaviour
===========================  =========  ================================================
``port_stats_charge_valid``  in         a decision is taken in this cycle
``port_stats_charge``        in         its queue and frame length (``stats_charge_t``)
``csr_stats_ind_valid``      in         a table access starts, one at a time
``csr_stats_ind``            in         the access (``ind_req_t``)
``stats_csr_ind_valid``      out        the access is answered, for one cycle
``stats_csr_ind``            out        its error flag and row
``csr_stats_reg``            in         unit register request
``stats_csr_reg``            out        unit register answer, combinational
``stats_csr_irq``            out        interrupt cause ``STATS``, one-cycle pulse
``stats_errlog_valid``       out        an error record, one-cycle pulse
``stats_errlog_rec``         out        the record
===========================  =========  ================================================

In the top level the charge is the decision stream from the port stage to the
queue table (``port_qtab_decide``), taken when its valid and ready are both
high, with queue ``sub * 8 + cls`` and the decision's length. Charges that
arrive while ``COUNT_ENABLE`` is low are dropped.

The length is the one the frame was scheduled with. A frame whose length lies
outside 64 to 9,216 bytes therefore counts with its clamped length, and a
frame whose head length was reconciled counts ``RECONCILE_LEN``.

1.3 Pipeline
============

The stages are listed below. Operation *k* is issued in cycle *k* and writes
its row in cycle *k* + 4.

=====  =========================================================================
Stage  Work
=====  =========================================================================
0      issue: a held charge, otherwise a held table access, and the RAM read
1      read data of the queue's class, with the values of operations *k* - 3
       and *k* - 4 forwarded when they hold the same queue, and the source
       of each stage 2 input decoded one-hot
2      low halves: the value of operation *k* - 2 forwarded, or the low result
       of operation *k* - 1 taken, when they hold the same queue, then bytes
       plus length and frames plus one
3      high halves: the high result of operation *k* - 1 taken when it holds
       the same queue, then each high half plus the carry of its low half
4      RAM write of the row
5      the written row kept one more cycle for the read issued beside it
=====  =========================================================================

A read issued in cycle *k* sees every write issued up to cycle *k* - 1, so it
misses the four operations ahead of it. Each of them reaches the operation in
the stage where its own result is ready, and a newer result always replaces
an older one. Back-to-back charges of one queue therefore count every frame.

A table read returns the row as it stands after every operation issued
before it, both counts from the same instant. A table write loads the row
with bits 127:0 of ``IND_DATA``, so writing zero clears it. With
``CLEAR_ON_READ`` set, a read also clears the row in the same operation, and
no charge falls between the value returned and the clear.

The answer to a table access is given 5 cycles after the request reaches the
unit, or 6 when it waits behind a charge. A row at or above ``NUM_SUBS * 8``
fails in the cycle after the request.

1.4 Errors
==========

A row that the wrapper cannot correct is cleared. The operation that found it
continues from zero, so a charge leaves the row holding just its own frame,
and a table read fails with ``ERROR`` and leaves the row at zero. The unit
then logs one record and raises interrupt cause ``STATS`` (bit 15 of
``IRQ_STATUS``). The record is given below.

==========  =======================================================
Field       Value
==========  =======================================================
``CAUSE``   27 (``STATS_CLEARED``)
``SOURCE``  9 (``STATS``)
``RAM``     0
``INDEX``   the queue
==========  =======================================================

A damaged row whose operation takes a newer value of the same queue from the
pipeline is not used, and is not reported, because the write of that
operation replaces it. A table write never reports the row it replaces.
Correctable errors are repaired by the wrapper without a record.

1.5 Registers
=============

The unit decodes words 0 to 15 of the unit register window (offsets 0x200 to
0x23F), listed in Section 7.13 of the register map. Words 3 to 15 are
unmapped. Without the unit every word of the range is unmapped and an access
to ``TBL_STATS`` ends by time-out.

1.6 Storage
===========

Each class RAM stores 2 segments of 64 data bits with 8 check bits each, 144
bits a row. At full size a class RAM is a grid of 16 by 3
``fakeregfile_128x64`` macros, so the unit holds 384 macros of 275.2 um2,
105,700 um2 in all. The macros leave 48 of the 192 columns of each grid row
unused.

1.7 Verification
================

The unit testbench (``dv/stats``) drives charges at most every second cycle
and table accesses one at a time, and predicts every answer exactly with a
model that takes operations in the unit's order. Bit errors are made by
flipping bits of the macros' ``mem`` arrays. The tests are listed below, each
run by ``make test ONLY=stats``.

===========================  ==================================================
Test                         Stimulus and check
===========================  ==================================================
``stats_back_to_back``       one queue charged every second cycle, alone and
                             with reads in the free cycles, then two queues,
                             and every forwarding path taken
``stats_wrap``               rows loaded just below 2^32 in both counts, and
                             one below 2^64, then charged across the carry and
                             the wrap
``stats_snapshot``           reads of twelve queues under traffic, with and
                             without ``CLEAR_ON_READ``
``stats_clear``              rows cleared and loaded by table writes under
                             traffic
``stats_uncorrectable``      two bits lost in a segment before a charge, a
                             read, under traffic, and at the full charge rate,
                             and one bit per segment corrected silently, with
                             the records, interrupt and ``STATS_CLEARED``
``stats_regs``               reset values, unmapped words, byte strobes,
                             ``COUNT_ENABLE`` and rows past the last queue
===========================  ==================================================

The checker ``vhq_stats_chk`` asserts the rules below.

=============================  ================================================
Assertion                      Rule
=============================  ================================================
``a_charge_after_init``        no charge before the RAMs are cleared
``a_charge_in_range``          the charged queue is in the build
``a_charge_spacing``           no charges in two cycles in a row
``a_request_one_at_a_time``    no table access before the last is answered
``a_answer_owed``              no answer without an access
``a_request_waits_one_cycle``  a held access is issued within one cycle
``a_answer_latency``           every access is answered within 8 cycles
``a_read_one_class``           at most one class RAM read per cycle
``a_write_one_class``          at most one class RAM written per cycle
``a_window_own_read``          no read answered outside words 0 to 15
``a_window_own_write``         no write answered outside words 0 to 15
``a_irq_own_cause``            only cause ``STATS`` is raised
``a_irq_with_record``          the interrupt pulse comes with its record
``a_record_fields``            records carry source, cause and a queue of the
                               build
=============================  ================================================

At the top level, ``top_stats_counters`` runs use-case-1 traffic over 16
ports with 1,024 queues for 12,000 decisions and compares the counts of
every queue with the totals of the dequeue commands the testbench saw, using
the lengths the reference model gives those commands. Table reads taken
under traffic must show bytes equal to the sum of the lengths of as many
frames of their queue as they count. ``top_stats_window`` checks the
registers, a load, a read, a clear on read and ``COUNT_ENABLE``, and
``top_stats_absent`` checks the build without the unit. ``top_stats_model``
compares every queue with the reference model's own totals. The results are
given below.

============================================  ======  ===========================
Run                                           Result  Figure
============================================  ======  ===========================
``make test ONLY=stats`` (11 runs)            pass
``make run-top_stats_counters.1``             pass    1,040 queues read, 444
                                                      snapshots, 77 of them
                                                      while their queue moved
``make run-top_stats_window.1``               pass
``make run-top_stats_model.1``                pass    no queue differs, 383 of
                                                      964 snapshots while their
                                                      queue moved
``make run-top_stats_counters_nogates.1``     pass
``make run-top_stats_absent_nostats.1``       pass
============================================  ======  ===========================

The top-level runs were made with the unit's checker bound into the
top-level testbench, and the runs of the builds without gates or statistics
with the build's parameters passed to the testbench.

1.8 Synthesis
=============

The unit was synthesized alone at full size by ``make synth-unit
UNIT=vhq_stats FLIST=rtl/vhq_stats.f``. The results are given below.
``TRADEOFF=3`` added to the same target gives the shortest period.

=====================  ==============================================
Figure                 Value
=====================  ==============================================
Clock period           2,353 ps
Slack, estimate        +1.2 ps
Slack, netlist         +74.3 ps
Shortest period        1,144 ps
Cells                  40,354
Registers              5,882
Area                   111,436 um2, with the 384 macros
=====================  ==============================================

The worst paths by both measures lie in the RAM wrappers, from a read tile
register to the repair capture. The unit's own worst netlist path is the
stage 2 low-half add, at +293 ps, which missed by 4 ps while its sources
were chosen by a priority of three registered matches. The wrapper path
missed the netlist by 90 ps in the same target before that change, so its
margin depends on how synthesis spends the slack of the estimate.
