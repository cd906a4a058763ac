.. ============================================================================
.. ram.rst
.. RAM wrapper, error correction and storage
.. ============================================================================

================
1 RAM wrapper
================

Every state RAM of the block is an instance of ``vhq_ram_1r1w``. The wrapper
has one read port and one write port on ``clk``. It protects each row with a
SECDED code, can keep a second copy of every row, clears all rows after reset
and writes corrected rows back on its own. Behind it sits either a flop array
or a grid of the PDK's register file macros.

1.1 Parameters and ports
========================

The wrapper takes the parameters below.

==========  =======  ==========================================================
Parameter   Default  Meaning
==========  =======  ==========================================================
``DEPTH``   2048     rows, any value from 2 up
``WIDTH``   64       data bits per row
``MIRROR``  0        1 keeps two copies of every row
``SCRUB``   0        1 reads the next scrub row in every cycle without a user
                     read (Section 1.6)
==========  =======  ==========================================================

The ports are listed below. ``ADDR_W`` is ``$clog2(DEPTH)``.

======================  =====  ==========  ====================================
Port                    Dir    Width       Meaning
======================  =====  ==========  ====================================
``clk``                 in     1           clock
``rst_n``               in     1           synchronized reset, active low
``rd_en``               in     1           read the row at ``rd_addr``
``rd_addr``             in     ``ADDR_W``  read row
``rd_data``             out    ``WIDTH``   corrected row, the cycle after
                                           ``rd_en``
``rd_corrected``        out    1           an error was found and the row in
                                           ``rd_data`` is good
``rd_uncorrectable``    out    1           ``rd_data`` holds a segment that
                                           could not be corrected
``wr_en``               in     1           write ``wr_data`` to ``wr_addr``
``wr_addr``             in     ``ADDR_W``  write row
``wr_data``             in     ``WIDTH``   write data
``init_done``           out    1           every row has been cleared
``scrub_report``        out    19          what the last scrub read found
                                           (Section 1.6)
======================  =====  ==========  ====================================

1.2 Reads and writes
====================

A read issued with ``rd_en`` in cycle *n* returns the row in ``rd_data`` in
cycle *n* + 1, already corrected, with its flags beside it. The flags are low
in every cycle that does not follow a user read. ``rd_data`` is valid only in
the cycle after ``rd_en``. With ``SCRUB`` set it changes in the cycle after
every scrub read, so a consumer must capture the row when it returns.

A write with ``wr_en`` in cycle *n* is seen by a read issued in cycle *n* + 1
or later. When a read and a write of the same row fall in the same cycle,
the read returns the old row. Both ports may be used in every cycle.

``rd_data`` and the flags come from the storage through the decoder without
a register, so the consumer gets the rest of the cycle. By the synthesis
estimate at the slow corner, the 2048 x 400 mirrored wrapper delivers them
about 1.2 ns after the clock edge, and it meets the 2.353 ns clock (with
14 ps to spare) when ``wr_en``, ``wr_addr`` and ``wr_data`` arrive 0.7 ns
after the edge, the input delay that the constraints set. Logic after the
read port must therefore fit in the remaining 1.1 ns, and logic before the
write port in 0.7 ns. The figures come from ``make synth-unit
UNIT=vhq_ram_1r1w FLIST=rtl/vhq_ram.f PARAMS="DEPTH=2048 WIDTH=400
MIRROR=1"``.

1.3 Error correction
====================

Each row is stored with a Hsiao SECDED code. A word wider than 64 bits is
split into segments of at most 64 data bits, of as equal a width as possible,
and each segment carries its own check bits. A row can therefore lose one
bit in every segment and still be read correctly. The data bits are stored
in place, and the check bits of all segments follow above them, segment 0
first.

A segment of *k* data bits takes the smallest *r* check bits for which
2^(r-1) - r is at least *k*. The table below gives the stored width of some
row widths.

=========  ========  ===================  =============
``WIDTH``  Segments  Check bits each      Stored width
=========  ========  ===================  =============
32         1         7                    39
64         1         8                    72
70         2         7                    84
120        2         8                    136
200        4         7                    228
400        7         8 (six), 7 (last)    455
=========  ========  ===================  =============

Each segment is decoded on its own. A zero syndrome means no error. A
syndrome equal to one column of the code flips that bit, or leaves the data
as it is when the bit is a check bit, and counts as corrected. Any other
syndrome is uncorrectable. The flags of the row are taken over all segments
as shown below. ``rd_corrected`` and ``rd_uncorrectable`` are never high
together.

==========================================  ==================  ======================
Segments of the row                         ``rd_corrected``    ``rd_uncorrectable``
==========================================  ==================  ======================
all clean                                   0                   0
at least one corrected, none uncorrectable  1                   0
at least one uncorrectable                  0                   1
==========================================  ==================  ======================

1.4 Mirroring
=============

With ``MIRROR`` set to 1 the wrapper keeps two copies (A and B), each with
its own check bits. Every write goes to both. A read decodes both copies and
chooses for each segment separately. A segment takes copy B only where copy
A cannot be corrected and copy B can. Otherwise it takes copy A, corrected
if needed. A segment is uncorrectable only when it is uncorrectable in both
copies.

An error found in either copy counts for the flags, even when the other copy
was clean. A row that is uncorrectable in copy A and clean in copy B is
therefore returned from B with ``rd_corrected`` high and
``rd_uncorrectable`` low, and the same holds with the copies exchanged.

1.5 Repair write-back
=====================

Whenever a read returns with ``rd_corrected`` high, the wrapper writes the
returned row back to its address, into both copies when mirrored, with fresh
check bits. This happens in both modes, so a scrub read that finds a
single-bit error also removes it. A read after the write-back returns the
row with no flag.

Pending repairs wait in four repair slots, each holding a different row. A
corrected read takes a free slot unless a slot already holds its row or a
user write to the row is accepted in the cycle of the read or the cycle
after. One slot is written back in every cycle without a user write, at the
earliest in the cycle after the flagged read returns, so a second corrected
row read while the write port is busy is queued and needs no further read.
A slot is emptied, and never written, when a user write to its row is
accepted while it waits.

A corrected read that returns while all four slots are full is not kept.
The row stays damaged, and is corrected and repaired by its next read, which
is a scrub read at the latest.

A read of the row in the cycle of the write-back still returns the old row,
corrected and flagged. An uncorrectable row is never written back. It stays
flagged until the owner writes the row.

1.6 Background scrub
====================

With ``SCRUB`` set to 1 the wrapper reads a row of its own in every cycle after
``init_done`` in which ``rd_en`` is low. The scrub row starts at 0 after reset
and advances by one row, wrapping after ``DEPTH - 1``, with each scrub read. A
scrub pass therefore visits every row in ``DEPTH`` idle read cycles. The read
address goes through one two-input multiplexer selected by ``rd_en``, and a
wrapper with ``SCRUB`` at 0 has none.

A scrub read is decoded as a user read. A corrected row enters the repair slots
of Section 1.5 under the same rules, so it is written back only in a cycle
without a user write and is dropped when the owner writes the row first. A
mirrored row that one copy cannot supply is thus rewritten from the other copy.
The user flags stay low after a scrub read.

``scrub_report`` (``scrub_report_t`` of ``vhq_ram_pkg``) names the row and
what the decoder found. It comes from a register, two cycles after the scrub
read, so that it can cross the block to the integrity unit. Its flags are low
in every cycle that does not follow a scrub read in this way, and a wrapper
with ``SCRUB`` at 0 drives the whole report low. The fields are listed below.

===================  =====  ===================================================
Field                Bits   Meaning
===================  =====  ===================================================
``corrected``        1      the row was corrected, or a segment was taken from
                            the other copy
``uncorrectable``    1      a segment could not be corrected in at least one
                            copy
``pass_done``        1      the row is ``DEPTH - 1``, so a pass has ended
``row``              16     the row read
===================  =====  ===================================================

The two flags combine as shown below. A repaired row is one of a mirrored RAM
that was uncorrectable in one copy and good in the other.

===============  ===================  ==============  ==========================
``corrected``    ``uncorrectable``    Finding         Written back
===============  ===================  ==============  ==========================
0                0                    clean           no
1                0                    corrected       yes, through the slots
1                1                    repaired        yes, through the slots
0                1                    lost            no
===============  ===================  ==============  ==========================

A corrected or repaired row is reported even when the repair slots are full or
a user write cancels the write-back. The row is then repaired by the write or
found again by the next pass. The integrity unit turns every finding into an
error record (integrity unit datasheet, Section 1.3).

1.7 Scrub pass per RAM
======================

The specification requires every row of every state RAM to be visited within
65,536 cycles. A wrapper scrub pass takes ``DEPTH`` idle read cycles, so a RAM
meets the limit while its owner leaves at least ``DEPTH`` / 65,536 of the read
cycles idle. That share is given in the Share column below. The queue table
reads its three tables together in almost every cycle, and its RAMs are
scrubbed instead through the unit's scrub port, which owns one event-lane cycle
in eight (integrity unit datasheet, Section 1.2). The watchdog age RAM is read
in every cycle by its own sweep, which visits each row once in 256 cycles and
rewrites it. Every other state RAM has ``SCRUB`` set.

The table below lists every state RAM of the full build. A heap engine's RAMs
are given once for all eight engines, and the four DWRR banks, the eight
statistics RAMs and the two banks of each configuration table once for all.
The computed pass is ``DEPTH`` divided by the share of idle reads measured by
``make run-top_integ_scrub_survey.1`` under use-case-1 traffic (every port at
25 Gb/s, all queues backlogged, DWRR groups, responses at 24 cycles), where the
survey covers the RAM. The measured pass is the longest time between two
``pass_done`` pulses in ``make run-top_integ_scrub_double.1``, which runs the
same traffic for 65,536 cycles after planting its flips. The queue table's
pass is that of its scrub port, computed from its reserved cycle and measured
by the survey (``scrub_pass_qtab_port``). A RAM that the survey does not cover
has no computed pass. The bound column gives the pass that the design
guarantees whatever the traffic.

=========================  =====  ======  ==========  ========  ========  ==================
RAM                        Depth  Share   Free reads  Computed  Measured  Bound
=========================  =====  ======  ==========  ========  ========  ==================
queue table, three tables  2048   3.1 %   0.037       32,768    32,544    32,768 by its port
class row                  2048   3.1 %   0.53        3,864     4,272     none
deferred next              2048   3.1 %   1.00        2,048     2,048     none
look-ahead                 2048   3.1 %   1.00        2,048     4,096     none
DWRR group state           256    0.4 %   0.54        474       522       4,096 by its slot
DWRR banks 0 to 3, link    2056   3.1 %   0.54        3,807     4,146     32,896 by its slot
DWRR owner                 2056   3.1 %   1.00        2,056     2,056     none
DWRR free list             2056   3.1 %   0.99        2,077     2,080     none
DWRR quantum               2048   3.1 %                         2,048     none
subscriber banks           2048   3.1 %   0.53        3,864     4,272     none
group banks                256    0.4 %   0.54        474       514       none
mode move last head        256    0.4 %                         256       none
shaper subscriber buckets  2048   3.1 %                         4,096     none
shaper group buckets       256    0.4 %                         512       none
shaper slot heads          1024   1.6 %                         1,029     none
shaper elements            4352   6.6 %                         4,352     none
shaper subscriber map      2048   3.1 %                         4,096     none
shaper group map           256    0.4 %                         512       none
gate lists                 4096   6.3 %                         4,096     none
statistics                 2048   3.1 %                         3,778     none
error log                  32     0.05 %  1.00        32        32        none
integrity backlog counts   256    0.4 %   0.99        259       269       none
integrity age              256    0.4 %   0.00                            256 by its sweep
heap map                   2048   3.1 %   1.00        2,048     2,048     none
heap free list             341    0.5 %   1.00        341       341       none
heap levels 1 to 4         1-64   0.1 %   1.00        64        64        none
=========================  =====  ======  ==========  ========  ========  ==================

The heap engines were idle in this traffic, so their passes equal their depth.
The survey with the first group of ports 0 to 7 in WF2Q+, four subscribers
each (``make run-top_integ_scrub_survey_mixed.1``), found 0.94 and 0.97 of the
reads of heap levels 1 and 2 free (passes of 3 and 6 cycles) and 0.74 of the
DWRR reads free (3,206 cycles for the banks). Four children use only the first
two heap levels, so a heap at its full 341 children was not surveyed.

The DWRR engine can read its banks, link and group RAMs in every cycle, so it
keeps a scrub slot. Once in 16 cycles nothing but a walk that returns from the
end of its pipeline issues, until a cycle passes without a block read, and the
wrappers scrub in that cycle. The bound in the table holds when no walk returns
at a slot, and each returning walk adds one cycle to its slot.

A RAM with no bound meets the specification only while its owner leaves read
cycles idle. The class selector can read its class row in both lanes of every
cycle, so it needs one event-lane cycle in eight kept from its event sources to
bound the pass at 32,768 cycles. That slot is not built.

1.8 Testbench backdoor
======================

A testbench flips stored bits directly in the storage of a copy. A flop array
is ``<wrapper>.g_copy[c].u_array.g_flops.u_flops.mem[row][bit]``. A macro grid
is ``<wrapper>.g_copy[c].u_array.g_tiles.g_row[r].g_col[k].g_macro.u_macro``
``.mem[row % R][bit % C]`` with ``r = row / R`` and ``k = bit / C``, where R and
C are the rows and columns of the macro (32 and 46, or 128 and 64, chosen as
in Section 1.10). Copy ``c`` is 0, or 1 for copy B of a mirrored RAM. Stored
bit ``bit`` counts data bits first and check bits above them (Section 1.3). A
flip of one data bit of a segment is corrected, and two flips in one segment
(two data bits, or a data bit and a check bit) are uncorrectable in that copy.

The table below gives the storage of every wrapper of the full build, below
``u_dut`` in ``tb_top``. The same names hold below ``dut`` in ``tb_integ`` for
the two RAMs of the integrity unit. Heap engine 0 stands for all eight
(``g_heap[e]``).

==============================================  =====  ======  ======  ========  =======
Wrapper                                         Depth  Stored  Mirror  Storage   Tiles
==============================================  =====  ======  ======  ========  =======
``u_qtab.u_store.u_counts``                     2048   432     yes     128 x 64  16 x 7
``u_qtab.u_store.u_backlog``                    256    13      yes     flops     1 x 1
``u_qtab.u_store.g_head[b].u_head``             2048   21      yes     128 x 64  16 x 1
``u_csel.u_ram``                                2048   816     no      128 x 64  16 x 13
``u_csel.u_defer.u_next``                       2048   16      no      128 x 64  16 x 1
``u_csel.u_defer.u_look``                       2048   455     no      128 x 64  16 x 8
``u_dwrr.u_group``                              256    2824    no      128 x 64  2 x 45
``u_dwrr.u_refile.u_quantum``                   2048   55      no      128 x 64  16 x 1
``u_dwrr.u_link``                               2056   18      no      128 x 64  17 x 1
``u_dwrr.u_owner``                              2056   14      no      128 x 64  17 x 1
``u_dwrr.u_free.u_ram``                         2056   18      no      128 x 64  17 x 1
``u_dwrr.g_bank[k].u_bank``                     2056   132     no      128 x 64  17 x 3
``u_mode_move.u_last_head``                     256    37      no      128 x 64  2 x 1
``u_reconf.u_sub_ram.g_bank[b].u_ram``          2048   96      yes     128 x 64  16 x 2
``u_reconf.u_group_ram.g_bank[b].u_ram``        256    42      yes     128 x 64  2 x 1
``u_errlog.u_ram``                              32     105     no      flops     1 x 1
``u_shaper.u_map.g_bank[b].u_sub_ram``          2048   11      no      128 x 64  16 x 1
``u_shaper.u_map.g_bank[b].u_group_ram``        256    11      no      flops     1 x 1
``u_shaper.u_bucket.u_sub_ram``                 2048   102     no      128 x 64  16 x 2
``u_shaper.u_bucket.u_group_ram``               256    51      no      128 x 64  2 x 1
``u_shaper.u_wheel.u_head_ram``                 1024   20      no      128 x 64  8 x 1
``u_shaper.u_wheel.u_elem_ram``                 4352   89      no      128 x 64  34 x 2
``u_integ.u_watch.u_backlog``                   256    110     no      128 x 64  2 x 2
``u_integ.u_watch.u_age``                       256    23      no      128 x 64  2 x 1
``g_heap[0].u_heap.u_tree.g_level[1].u_ram``    1      1999    no      flops     1 x 1
``g_heap[0].u_heap.u_tree.g_level[2].u_ram``    4      1999    no      32 x 46   1 x 44
``g_heap[0].u_heap.u_tree.g_level[3].u_ram``    16     1999    no      32 x 46   1 x 44
``g_heap[0].u_heap.u_tree.g_level[4].u_ram``    64     1999    no      32 x 46   2 x 44
``g_heap[0].u_heap.u_free.u_ram``               341    16      no      128 x 64  3 x 1
``g_heap[0].u_heap.u_map``                      2048   60      no      128 x 64  16 x 1
``g_stats.u_stats.g_ram[c].u_ram``              2048   144     no      128 x 64  16 x 3
``g_gates.u_gate.g_bank[b].u_list_ram``         4096   47      no      128 x 64  32 x 1
==============================================  =====  ======  ======  ========  =======

1.9 Initialization
==================

While ``init_done`` is low the wrapper writes the all-zero row to one row per
cycle, from row 0 upwards. The SECDED code of the zero word is zero, so the
zero row is a valid code word. ``init_done`` rises exactly ``DEPTH`` cycles
after the first rising edge of ``clk`` at which ``rst_n`` is high, and stays
high until the next reset. No read or write may be issued before
``init_done`` is high. Every row then reads as zero with no flag. The first
access may be made in the cycle in which ``init_done`` is first seen high.

1.10 Storage
============

A copy of at most 4,096 stored bits (``DEPTH`` times the stored width) is a
flop array with a registered read. The rows have no reset because the
initialization sweep clears them.

A larger copy is a grid of one of the two register file macros below, tiled
in depth and in width. The wrapper chooses the macro that gives the smaller
total macro area and takes the larger one on a tie. Unused rows of the last
row of tiles and unused columns of the last column of tiles are left idle.
Both macros have a registered read (rising ``rclk`` to ``rdata_out``), so a
read of the grid has the same one-cycle timing as the flop array. The write
mask ``wmask_in`` is tied high, where a mask bit of one writes its data bit.
``rclk`` and ``wclk`` are both driven by ``clk``.

The table below lists the macros in use, with figures from their Liberty
files.

======================  ======  =======  =========  ============  =======
Macro                   Rows    Bits     Area       Clock to out  Setup
======================  ======  =======  =========  ============  =======
``fakeregfile_32x46``   32      46       82.4 um2   218 ps        50 ps
``fakeregfile_128x64``  128     64       275.2 um2  218 ps        50 ps
======================  ======  =======  =========  ============  =======

The one-read one-write register files are used because the wrapper must
serve a read and a write in the same cycle, which the single-port
``fakeram7`` macros cannot. ``fakeregfile_64x64`` has the same area per bit as
``fakeregfile_32x46`` and coarser tiles, so it never gives the smaller grid
and is not used.

The table below shows the storage of the shapes that the tests cover.

=================  ======  ======  =======================  ===================
Shape              Mirror  Stored  Storage                  Tiles per copy
=================  ======  ======  =======================  ===================
32 x 40            0       47      flops                    1
16 x 100           1       114     flops                    1
1024 x 32          0       39      ``fakeregfile_128x64``   8 deep, 1 wide
128 x 120          0       136     ``fakeregfile_128x64``   1 deep, 3 wide
32 x 200           1       228     ``fakeregfile_32x46``    1 deep, 5 wide
300 x 70           0       84      ``fakeregfile_32x46``    10 deep, 2 wide
2048 x 400         1       455     ``fakeregfile_128x64``   16 deep, 8 wide
=================  ======  ======  =======================  ===================

1.11 Reset synchronizer
=======================

``vhq_rst_sync`` is the only place where the release of ``rst_n`` is brought
onto ``clk``. It asserts its output as soon as ``rst_n`` falls and releases it
on the second rising edge of ``clk`` after ``rst_n`` rises. Every unit,
including the RAM wrappers, takes its reset from this output.

1.12 Verification
=================

The testbench writes and reads through the ports and keeps its own copy of
every row. Bit errors are made by flipping bits of a macro's ``mem`` array, or
of the flop array, from the testbench. The product has no error injection
port.

The tests below run on each shape of Section 1.10 from a random initial
state, except ``busy``, which runs on the 32 x 40, 16 x 100 and 32 x 200
shapes. A separate test drives the encoder and decoder alone with every single
and double error at every segment width from 1 to 64 bits.

==========  ===================================================================
Test        Stimulus and check
==========  ===================================================================
``init``    ``init_done`` timing, a read and write of one row in the first
            cycle, and every row read back as zero
``rw``      random reads and writes with hot rows, including same-cycle read
            and write of one row
``single``  one flipped bit in every segment and copy, in data and check bits,
            corrected and then clean after the write-back
``double``  two flipped bits in a segment, flagged uncorrectable, or taken from
            the other copy and repaired when mirrored, plus opposite segments
            lost in the two copies
``repair``  write-back held behind user writes, cancelled by a write to the
            row in the read cycle, the next cycle and while pending, a read in
            the write-back cycle, four rows queued behind user writes with one
            of them read twice, a fifth row dropped and repaired by its next
            read, a queued row cancelled by a write, and one slot written in
            each free cycle
``reset``   reset in mid-traffic at a random phase, then a full sweep and an
            access in the first cycle
``stress``  random traffic with correctable flips made in mid-traffic, every
            read checked against the reference rows
``busy``    the same with user writes in seven cycles of eight, so the repair
            slots fill and held repairs meet writes to their rows (both are
            counted and must occur)
``scrub``   with ``SCRUB`` set: single and double flips on distinct rows found
            by one pass with the ports idle and counted from
            ``scrub_report`` (corrected, repaired from the other copy when
            mirrored, or lost, each with its row), then read back clean, or
            still flagged when lost, a queued scrub repair dropped by a write
            to its row, and a pass under user reads in three cycles of four
            taking 4 ``DEPTH`` cycles between ``pass_done`` pulses
==========  ===================================================================

The ``scrub`` test runs on every shape. ``busy`` (32 x 40), ``stress``
(32 x 200) and ``rw`` (300 x 70) run again with ``SCRUB`` set.

A bounded proof, ``formal/ram/ram_scrub.sby`` (``make formal``), runs the
wrapper with ``SCRUB`` set at 4 x 4 bits and a flop model that lets the solver
flip any one stored bit of every read. It proves to a depth of 16 cycles, which
covers reset, the sweep and ten cycles of traffic, that every user read returns
the last user write of its row and is never uncorrectable, and that the flags
stay low after a cycle without a user read. A repair that wrote an older row
over a newer write would break the first property, and with the cancel on a
pending write removed, or the check of a write in the return cycle, the proof
fails at step 10 or 9. It takes about four minutes.

The checker bound to every instance asserts the rules below.

=============================  ==================================================
Assertion                      Rule
=============================  ==================================================
``a_no_access_before_init``    no read or write while ``init_done`` is low
``a_enables_known``            ``rd_en`` and ``wr_en`` are never unknown
``a_rd_addr_known``            the read row is known when ``rd_en`` is high
``a_wr_addr_known``            the write row is known when ``wr_en`` is high
``a_rd_addr_range``            the read row is below ``DEPTH``
``a_wr_addr_range``            the write row is below ``DEPTH``
``a_init_busy``                ``init_done`` stays low for ``DEPTH`` cycles
``a_init_done``                ``init_done`` is high after ``DEPTH`` cycles
``a_flags_exclusive``          the two flags are never high together
``a_flags_after_read``         a flag is high only in the cycle after a read
``a_repair_after_init``        no repair is held during the sweep
``a_repair_port_free``         a write-back never meets a user write
``a_repair_one_write``         at most one slot is written back per cycle
``a_repair_owned``             only a full slot is written back
``a_repair_rows_distinct``     no two full slots hold the same row
``a_scrub_port_idle``          a scrub read only with ``rd_en`` low and after
                               ``init_done``
``a_scrub_row_range``          the scrub row is below ``DEPTH``
``a_scrub_advance``            each scrub read moves the row on by one, wrapping
``a_scrub_report_known``       the scrub report is never unknown
``a_scrub_report_after_read``  a flag or ``pass_done`` only two cycles after
                               a scrub read, with the row of that read
``a_scrub_pass_done``          ``pass_done`` only with the last row
``a_scrub_pass_wrap``          a scrub read of the last row is followed by
                               ``pass_done`` two cycles later
=============================  ==================================================
