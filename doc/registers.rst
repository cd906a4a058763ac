.. ============================================================================
.. registers.rst
.. Register map, indirect tables and row formats
.. ============================================================================

The block is configured through an AXI4-Lite slave with 32-bit data and a
16-bit byte address. Direct registers hold control, status, interrupts and
the error log. The configuration tables and the state RAMs of the units are
reached through an indirect window of one row at a time. The register file
is also available to software as the C header ``sw/vhq_regs.h``, which uses
the names below with the prefix ``VHQ_``.

7.1 Access rules
----------------

Every register is one 32-bit word. Address bits [1:0] are ignored, so any
byte address inside a word reaches that word. The rules below apply to every
access.

=================================  ==========================================
Access                             Result
=================================  ==========================================
Read of an unmapped address        ``SLVERR``, data 0
Write of an unmapped address       ``SLVERR``, nothing changes
Write of a read-only register      ``OKAY``, nothing changes
Read of a write-only register      ``OKAY``, data 0
Write with ``WSTRB`` bit n low     byte n of the register keeps its value,
                                   and command bits in byte n are not acted on
Bits not defined in a register     read 0, writes ignored
=================================  ==========================================

The slave holds one read and one write at a time. AW and W may arrive in
either order or in the same cycle. The write takes effect in the cycle after
the later of the two transfers, and ``BVALID`` rises in the cycle after that.
``RVALID`` rises in the second cycle after the AR transfer. B and R stay
valid, with stable response and data, until the master takes them.
``AWREADY`` and ``WREADY`` are low from a channel's transfer until its B
response is taken, and ``ARREADY`` is low from the AR transfer until R is
taken. A read and a write may be in progress together. A read that samples a
register in the cycle a write changes it returns the value from before the
write.

While ``rst_n`` is low every ready and valid output of the slave is low.
Counting the first rising clock edge with ``rst_n`` high as cycle 1, the
ready outputs rise in cycle 3, and a request presented from cycle 1 and held
is taken in cycle 3.

7.2 Register map
----------------

The table below lists the direct registers.

=======  ==================  ======  ============  ================================
Offset   Name                Access  Reset         Meaning
=======  ==================  ======  ============  ================================
0x000    ``ID``              RO      0x56485101    block identifier
0x004    ``CTRL``            RW      0x00000000    scheduler enable
0x008    ``STATUS``          RO      see 7.3       initialization, banks, error log
0x00C    ``IRQ_STATUS``      W1C     0x00000000    interrupt causes
0x010    ``IRQ_ENABLE``      RW      0x00000000    interrupt cause enables
0x014    ``COMMIT``          WO      0x00000000    configuration commit request
0x018    ``RECONCILE_LEN``   RW      0x00000040    length of a reconciled head slot
0x01C    ``RSP_TIMEOUT``     RW      0x00000400    queue-manager response time-out
0x030    ``ERRLOG_STATUS``   RO      0x00000000    error log entries and overflows
0x034    ``ERRLOG_POP``      WO      0x00000000    error log pop and clear
0x038    ``ERRLOG_REC``      RO      0x00000000    head record of the error log
0x03C    ``ERRLOG_TIME_LO``  RO      0x00000000    head record time, bits 31:0
0x040    ``ERRLOG_TIME_HI``  RO      0x00000000    head record time, bits 63:32
0x044    ``ERRLOG_DROPPED``  RO      0x00000000    records lost before the log
0x080    ``IND_ADDR``        RW      0x00000000    indirect table and row
0x084    ``IND_CMD``         RW      see 7.3       indirect command and status
0x088    ``IND_STALE``       RO      0x00000000    late indirect answers dropped
0x100    ``IND_DATA[0]``     RW      0x00000000    indirect row, bits 31:0
...      ...                 RW      0x00000000    ...
0x17C    ``IND_DATA[31]``    RW      0x00000000    indirect row, bits 1023:992
=======  ==================  ======  ============  ================================

``IND_DATA[n]`` is at offset 0x100 + 4n and holds row bits 32n + 31 to 32n.

Offsets 0x200 to 0x3FF are decoded by the units, each in its own range, as
the table below shows. Their registers are listed with each unit. An offset
in a range that names no register, or in the range of a unit that is not in
the build, is unmapped.

=============  ============================================  ===============
Offsets        Unit                                          Section
=============  ============================================  ===============
0x200–0x23F    statistics                                    7.13
0x240–0x2BF    gates                                         7.11
0x2C0–0x2FF    shaper                                        7.12
0x300–0x37F    integrity                                     7.10
0x380–0x3BF    group modes and heap engines                  7.8
0x3C0–0x3FF    decision path                                 7.14
=============  ============================================  ===============

Every other offset in 0x000 to 0xFFFF is unmapped.

7.3 Register fields
-------------------

The fields of each register are given below. Bits not listed read 0.

``CTRL`` (0x004)

=====  ================  ======  =====  =========================================
Bits   Field             Access  Reset  Meaning
=====  ================  ======  =====  =========================================
0      ``SCHED_ENABLE``  RW      0      decisions are made while set
=====  ================  ======  =====  =========================================

``STATUS`` (0x008)

=====  ===================  ======  =====  ======================================
Bits   Field                Access  Reset  Meaning
=====  ===================  ======  =====  ======================================
0      ``INIT_DONE``        RO      0      RAM initialization after reset is over
1      ``ACTIVE_BANK``      RO      0      configuration bank in use
2      ``COMMIT_BUSY``      RO      0      a commit is being checked or copied
3      ``COMMIT_REFUSED``   RO      0      the last commit was refused (cleared
                                           when a commit completes)
4      ``ERRLOG_NONEMPTY``  RO      0      the error log holds a record
=====  ===================  ======  =====  ======================================

``IRQ_STATUS`` (0x00C) and ``IRQ_ENABLE`` (0x010) share one layout. A bit of
``IRQ_STATUS`` is set by its event and cleared by writing 1 to it. An event in
the cycle of the clearing write leaves the bit set. ``irq`` is high while any
bit is set in both registers.

=====  ===================  =====  ================================================
Bits   Cause                Reset  Set when
=====  ===================  =====  ================================================
0      ``ERROR``            0      a record enters the error log
1      ``ERRLOG_OVERFLOW``  0      a record is lost and counted as an overflow
2      ``COMMIT_DONE``      0      a commit finishes its copy (Section 7.6)
3      ``COMMIT_REFUSED``   0      a commit is refused (Section 7.6)
4      ``CORRECTED``        0      a RAM row was corrected (Section 7.10)
5      ``UNCORRECTED``      0      a RAM row could not be corrected
6      ``AUDIT``            0      the auditor found a fault
7      ``WATCHDOG``         0      a node waited past the watchdog limit
8      ``PROTOCOL``         0      a queue-manager response was unmatched or
                                   missing
9      ``REBUILT``          0      a quarantined group was rebuilt
10     ``GATE_SWITCH``      0      a new gate list took over (Section 7.11)
11     ``GATE_ERROR``       0      a gate list could not be used
12     ``SHAPER``           0      a shaper event (Section 7.12)
13     ``MODE_MOVED``       0      a group changed discipline (Section 7.8)
14     ``MODE_REFUSED``     0      a move to WF2Q+ found no free engine
15     ``STATS``            0      a statistics row was cleared after an error
=====  ===================  =====  ================================================

Causes 4 to 15 are raised by the units that own them. A cause whose unit is
not in the build is never set.

``COMMIT`` (0x014)

=====  ==========  ======  ===================================================
Bits   Field       Access  Meaning
=====  ==========  ======  ===================================================
0      ``START``   WO      writing 1 requests a commit
=====  ==========  ======  ===================================================

``RECONCILE_LEN`` (0x018) and ``RSP_TIMEOUT`` (0x01C)

====================  =====  =====  =============================================
Register              Bits   Reset  Meaning
====================  =====  =====  =============================================
``RECONCILE_LEN``     13:0   64     length in bytes written into the head slot of
                                    a retired dequeue that expected a length
``RSP_TIMEOUT``       15:0   1024   cycles after which a dequeue without a
                                    response is retired
====================  =====  =====  =============================================

``ERRLOG_STATUS`` (0x030) and ``ERRLOG_POP`` (0x034)

==================  =====  ===============  ======  ============================
Register            Bits   Field            Access  Meaning
==================  =====  ===============  ======  ============================
``ERRLOG_STATUS``   15:0   ``ENTRIES``      RO      records in the log (0 to 32)
``ERRLOG_STATUS``   31:16  ``OVERFLOWS``    RO      records lost, saturating at
                                                    0xFFFF
``ERRLOG_POP``      0      ``POP``          WO      1 removes the head record
``ERRLOG_POP``      1      ``CLEAR``        WO      1 clears ``OVERFLOWS``
==================  =====  ===============  ======  ============================

A pop of an empty log does nothing. When ``CLEAR`` and a new overflow meet in
one cycle, the count restarts from the new overflows.

``ERRLOG_DROPPED`` (0x044) shows a count kept by the queue table.

==================  =====  ===============  ======  ============================
Register            Bits   Field            Access  Meaning
==================  =====  ===============  ======  ============================
``ERRLOG_DROPPED``  15:0   ``QTAB``         RO      error records of the queue
                                                    table lost in its own
                                                    queues before reaching the
                                                    log, saturating at 0xFFFF
==================  =====  ===============  ======  ============================

The count is cleared only by reset. These records never reach a holding
register, so they are not part of ``OVERFLOWS``.

``ERRLOG_REC`` (0x038). The head record reads 0 while the log is empty, and
so do ``ERRLOG_TIME_LO`` and ``ERRLOG_TIME_HI``.

======  ===========  ========================================================
Bits    Field        Meaning
======  ===========  ========================================================
4:0     ``CAUSE``    cause code (Section 7.7)
11:8    ``SOURCE``   reporting unit (Section 7.7)
15:12   ``RAM``      RAM or table of the reporting unit
29:16   ``INDEX``    row, queue or subscriber named by the record
31      ``VALID``    1 while the log holds a record
======  ===========  ========================================================

``IND_ADDR`` (0x080) and ``IND_CMD`` (0x084)

===============  =====  ============  ======  ==================================
Register         Bits   Field         Access  Meaning
===============  =====  ============  ======  ==================================
``IND_ADDR``     15:0   ``ROW``       RW      row of the table
``IND_ADDR``     20:16  ``TABLE``     RW      table id (Section 7.5)
``IND_CMD``      0      ``READ``      W       1 starts a read
``IND_CMD``      1      ``WRITE``     W       1 starts a write (wins when both
                                              bits are written as 1)
``IND_CMD``      0      ``BUSY``      R       an access is in progress, or
                                              initialization is not over
``IND_CMD``      1      ``DONE``      R       the last access has finished
``IND_CMD``      2      ``ERROR``     R       the last access failed, or a
                                              command was refused
===============  =====  ============  ======  ==================================

After reset ``IND_CMD`` reads 0x1 until ``INIT_DONE`` rises and 0x0 after.

``IND_STALE`` (0x088)

=====  ===========  ======  ===================================================
Bits   Field        Access  Meaning
=====  ===========  ======  ===================================================
15:0   ``COUNT``    RO      unit answers dropped because their access had
                            ended (Section 7.4), saturating at 0xFFFF
=====  ===========  ======  ===================================================

7.4 Indirect access
-------------------

A row is read by writing ``IND_ADDR``, writing 1 to ``IND_CMD.READ`` and
polling ``IND_CMD`` until ``BUSY`` is low. The row is then in ``IND_DATA``,
least significant bit first (row bit 0 is ``IND_DATA[0]`` bit 0), with zeros
above the row width. A row is written by loading ``IND_DATA``, writing
``IND_ADDR`` and writing 1 to ``IND_CMD.WRITE``. Bits of ``IND_DATA`` above
the row width are ignored by a write.

A command clears ``DONE`` and ``ERROR`` and sets ``BUSY``. The access ends
with ``BUSY`` low and ``DONE`` set, and ``ERROR`` set when it failed. A
command written while ``BUSY`` reads 1 is ignored and sets ``ERROR`` without
ending the access in progress. When that access ends, ``ERROR`` shows the
outcome of the access in progress alone, so the refusal's ``ERROR`` is
cleared if the access succeeds. A write access does not change ``IND_DATA``,
and a read access loads all 32 words when it ends without a time-out.
``IND_ADDR``, and ``IND_DATA`` for a write, must not be written while
``BUSY`` is set, because a held request (below) is sent with the values they
have when it leaves. Software writes to ``IND_DATA`` while a read is in
progress are overwritten by the read.

An access fails in the cases below.

* The table has no unit. The access ends in the second cycle after the
  request leaves the register file.
* The unit does not answer within 256 cycles of the request leaving the
  register file. The access then ends by time-out.
* The row is at or above the number of rows of the table.
* The access writes an active configuration table.
* The row cannot be read because both copies are damaged. The data returned
  is then not valid.

A write to a shadow configuration table (tables 0 to 3) requested while
``COMMIT_BUSY`` is set is held, with ``BUSY`` set, until the commit ends, and
is carried out then. The 256-cycle time-out starts only when the request
leaves the register file.

Each unit answers its requests one at a time and in order, and can answer
after the access has timed out. Every access is therefore given a 4-bit tag,
and the top keeps for each unit the tag of the request it is answering and
returns it with the answer. An access ends only with an answer that carries
its own tag. Any other answer is stale. A stale answer is dropped and counted
in ``IND_STALE``, whether it arrives while no access is open, during an
access to another unit, or in the same cycle as the answer that ends the
current access. The rules below complete this.

* A unit is never sent a request before it has answered the one before. A
  request to a unit that still owes a stale answer waits in the top, is sent
  in the cycle after that answer arrives, and is answered with its own data.
  The wait counts toward the 256 cycles.
* A request that is still waiting when its access times out is never sent.
* When a new access takes a tag, every other unit that keeps the same tag
  has it retired, so an answer held back for 16 or more accesses is also
  dropped.
* A write that times out after it was sent can still be carried out by its
  unit later.

7.5 Configuration tables
------------------------

Tables 0 to 7 are the configuration banks. Tables 0 to 3 are the shadow bank,
which software writes and which a commit makes active. Tables 4 to 7 are the
active bank as the scheduler sees it, and are read only. Tables 8 to 14
belong to other units and are described with them, and so do tables 15 to
25, listed below. An access to a table of a unit that is not in the build
times out (Section 7.4). Table ids 26 to 31 have no unit and fail at once
with ``ERROR``.

====  ======================  ======================================  =======
Id    Name                    Unit                                    Section
====  ======================  ======================================  =======
15    ``SHAPER_PROF``         shaper, shadow profiles                 7.12
16    ``SHAPER_PROF_ACT``     shaper, active profiles                 7.12
17    ``SHAPER_STATE``        shaper, bucket state                    7.12
18    ``GATE_LIST``           gates, shadow lists                     7.11
19    ``GATE_LIST_ACT``       gates, running lists                    7.11
20    ``GATE_PORT``           gates, per-port times                   7.11
21    ``STATS``               statistics counters                     7.13
22    ``HEAD_LENGTH``         integrity, head-length mirror           7.10
23    ``INTEG``               integrity, location bits                7.10
24    ``HEAP_BIND``           engine binding                          7.8
25    ``HEAP``                heap engine rows                        7.8
====  ======================  ======================================  =======


The table below lists the configuration tables. ``NUM_GROUPS`` is
``NUM_PORTS * GROUPS_PER_PORT``.

====  ==================  ======  ================  ========  ======
Id    Name                Bank    Rows              Row bits  Access
====  ==================  ======  ================  ========  ======
0     ``SUB_CFG``         shadow  ``NUM_SUBS``      82        RW
1     ``GROUP_CFG``       shadow  ``NUM_GROUPS``    35        RW
2     ``CLASS_PROFILE``   shadow  16                144       RW
3     ``PORT_CFG``        shadow  ``NUM_PORTS``     34        RW
4     ``SUB_CFG_ACT``     active  ``NUM_SUBS``      82        RO
5     ``GROUP_CFG_ACT``   active  ``NUM_GROUPS``    35        RO
6     ``CLASS_PROF_ACT``  active  16                144       RO
7     ``PORT_CFG_ACT``    active  ``NUM_PORTS``     34        RO
====  ==================  ======  ================  ========  ======

Every table holds zero after reset. The row formats follow. Weights are
reciprocal, in units of 1/256 (256 is a weight of one).

``SUB_CFG``, one row per subscriber

=======  ===================  ==============================================
Bits     Field                Meaning
=======  ===================  ==============================================
5:0      ``SHAPER_PROFILE``   shaper profile of the subscriber
9:6      ``CLASS_PROFILE``    class profile (row of ``CLASS_PROFILE``)
33:10    ``QUANTUM_RECIP``    floor((2^24 - 1) / QUANTUM)
49:34    ``QUANTUM``          DWRR quantum in bytes, at least 1
73:50    ``RECIP_WEIGHT``     reciprocal WF2Q+ weight of the subscriber
81:74    ``GROUP``            group of the subscriber
=======  ===================  ==============================================

``GROUP_CFG``, one row per group (group g is on port g / ``GROUPS_PER_PORT``)

=======  ===================  ==============================================
Bits     Field                Meaning
=======  ===================  ==============================================
5:0      ``SHAPER_PROFILE``   shaper profile of the group
8:6      ``HEAP``             heap engine of a WF2Q+ group
32:9     ``RECIP_WEIGHT``     reciprocal weight of the group at its port
34:33    ``MODE``             0 DWRR, 1 WF2Q+, 2 automatic (Section 7.8),
                              3 taken as DWRR
=======  ===================  ==============================================

``CLASS_PROFILE``, sixteen rows. Field ``RECIP_WEIGHT[c]`` holds the
reciprocal weight of class c + 2 (classes 2 to 7 share by WF2Q+).

=======  =====================  ============================================
Bits     Field                  Meaning
=======  =====================  ============================================
23:0     ``RECIP_WEIGHT[0]``    class 2
47:24    ``RECIP_WEIGHT[1]``    class 3
71:48    ``RECIP_WEIGHT[2]``    class 4
95:72    ``RECIP_WEIGHT[3]``    class 5
119:96   ``RECIP_WEIGHT[4]``    class 6
143:120  ``RECIP_WEIGHT[5]``    class 7
=======  =====================  ============================================

``PORT_CFG``, one row per port

=======  ===================  ==============================================
Bits     Field                Meaning
=======  ===================  ==============================================
15:0     ``TX_LATENCY_NS``    transmit latency of the port in ns
31:16    ``LEAD_WINDOW_NS``   how far the paced wire time may run ahead of
                              ``tod_ns``, in ns
33:32    ``RATE``             0 100 Mb/s, 1 1 Gb/s, 2 10 Gb/s, 3 25 Gb/s
=======  ===================  ==============================================

Table 12 (``TBL_CLASS_ROW``) holds the class row of each subscriber,
``NUM_SUBS`` rows of 720 bits laid out as in the class selector datasheet
(Section 1.1), and can be read and written. A write replaces every field of
the row except ``deferred`` (bit 271) and ``listed`` (bit 270), which the
class selector keeps from the row it replaces, so a write under traffic
never breaks a deferred list. Only when the row cannot be read does a write
take these two bits from ``IND_DATA``.

7.6 Commit
----------

The scheduler reads only the active bank. Software stages a configuration in
the shadow bank and makes it active by writing 1 to ``COMMIT.START``. The
commit runs as follows while ``COMMIT_BUSY`` is set.

1. Every shadow row of ``SUB_CFG`` and ``GROUP_CFG`` is read, and every row of
   ``CLASS_PROFILE`` and ``PORT_CFG`` is checked. A row that neither of its
   two copies can supply refuses the commit (below).
2. The banks swap in one cycle. ``ACTIVE_BANK`` toggles, and every decision or
   activation that starts from then on uses the new bank. Operations already
   in flight finish on the bank they started with.
3. Once no operation uses the old bank, the new active bank is copied into the
   new shadow bank, so the shadow again matches what is active. While the
   copy runs, the DWRR engine compares each subscriber's quantum with the one
   last committed and refiles the wheel of every group whose quanta changed
   (DWRR datasheet, section 1.10). The step ends when the copy is done and
   every such group has been refiled.
4. Every group then takes the mode of its new active row, as described in
   Section 7.8. The step ends when each group has been visited once and
   every idle group is in its mode.
5. ``COMMIT_BUSY`` falls and ``IRQ_STATUS.COMMIT_DONE`` is set.

The check and the copy each take at least as many cycles as the larger of
``NUM_SUBS`` and the number of groups, and the copy waits for operations on
the old bank to finish. A refile adds about seven cycles per wheel entry of
the changed groups. A commit requested while ``COMMIT_BUSY`` is set or
before ``INIT_DONE`` is ignored.

A commit is refused while the shadow bank holds a row that cannot be trusted.
The banks then stay as they were, ``COMMIT_BUSY`` falls (or never rises),
``STATUS.COMMIT_REFUSED`` and ``IRQ_STATUS.COMMIT_REFUSED`` are set, and an
error record of cause ``CFG_SHADOW_BAD`` names the table (``RAM`` bits 1:0)
and the row. A row cannot be trusted in these cases:

* both of its copies are damaged, found by the check of step 1 or by an
  indirect read of the shadow table;
* the copy of step 3 could not read the row from the active bank, so the
  shadow row still holds its old value.

The second case and a damaged row found by an indirect read are remembered,
one row per table, until software writes that row of the shadow table. A
refused commit is retried by writing the row named in the record and writing
``COMMIT.START`` again. A row with one damaged copy is repaired from the other
copy and reported as ``RAM_CORRECTED``, and it does not refuse a commit.

7.7 Error log
-------------

Every unit reports errors as records. The error log stamps each record with
``tod_ns`` in the cycle it arrives and keeps up to 32 records in arrival
order. Software reads the head record from ``ERRLOG_REC``, ``ERRLOG_TIME_LO``
and ``ERRLOG_TIME_HI`` and removes it with ``ERRLOG_POP.POP``.

Each source has a holding register of one record, which moves into the log
as soon as the log has room. Records that arrive while the log clears its
storage after reset (32 cycles) wait in the holding registers. One record
moves per cycle, and the sources take turns in a fixed rotation, so records
of different sources that arrive within a few cycles of each other may leave
in a different order than they came. Records of one source always stay in
order. A record that arrives while its source's holding register is still
full is lost and counted in ``OVERFLOWS``. A held record moves into the log
before any other source moves two records, so a source whose records arrive
at least as many cycles apart as there are sources reporting loses none
while the log has room.

The integrity unit counts the records by cause as they arrive, and raises
the interrupt causes 4 to 9 from them (Section 7.10).

The sources are listed below.

=====  ==============  ================================================
Code   Source          Unit
=====  ==============  ================================================
0      ``QTAB``        queue table
1      ``CSEL``        class selector
2      ``DWRR``        DWRR engine
3      ``PORT``        group and port stage
4      ``RECONF``      configuration banks
5      ``CSR``         register file
6      ``HEAP``        heap engines (``INDEX`` bits 13:11 give the engine)
7      ``SHAPER``      shaper
8      ``GATE``        gates
9      ``STATS``       statistics
10     ``INTEG``       integrity unit
=====  ==============  ================================================

Each heap engine has a holding register of its own, and so does the engine
binding, whose records carry the code of ``RECONF``.

The causes are listed below.

=====  ====================  ==============================================
Code   Cause                 Meaning
=====  ====================  ==============================================
1      ``RSP_UNMATCHED``     a response matched no outstanding dequeue
2      ``RSP_TIMEOUT``       a dequeue was retired without a response
3      ``LEN_INVALID``       a length outside 64 to 9,216 bytes
4      ``COUNT_OVERFLOW``    a queue count would overflow
5      ``RAM_CORRECTED``     a RAM row was corrected
6      ``RAM_UNCORRECTED``   a RAM row could not be corrected
7      ``CFG_SHADOW_BAD``    a commit was refused (Section 7.6)
8      ``RSP_LENGTH``        a response lacked an expected length
9      ``QUEUE_RANGE``       a queue outside the build
10     ``GROUP_EVENT``       a group record out of order in the port stage
11     ``NO_ENGINE``         a WF2Q+ group found no free heap engine
                             (Section 7.8)
12     ``AUDIT``             the auditor found a fault (Section 7.10)
13     ``WATCHDOG``          a group waited past the watchdog limit
                             (Section 7.10)
14     ``REBUILD``           a group was quarantined and rebuilt
15     ``RAM_REPAIRED``      a RAM row was repaired from its other copy
18     ``MOVE_REFUSED``      a mode move was refused (Section 7.8)
19     ``MIGRATION``         a migration event (Section 7.8)
21     ``GATE_LIST``         a gate list could not be used (Section 7.11)
22     ``GATE_FIT``          a gated head did not fit its window
24     ``SHAPER_WHEEL``      a shaper wheel event (Section 7.12)
27     ``STATS_CLEARED``     a statistics row was cleared (Section 7.13)
=====  ====================  ==============================================

For source ``RECONF``, ``RAM`` bits 1:0 give the table (0 ``SUB_CFG``, 1
``GROUP_CFG``, 2 ``CLASS_PROFILE``, 3 ``PORT_CFG``), bit 2 gives the physical
bank and ``INDEX`` gives the row. Physical bank b is active while
``ACTIVE_BANK`` equals b. The configuration banks report one record per
cycle, in this order of priority: a refused commit, a RAM read error of the
subscriber table, one of the group table, a flop row lost by the copy, and a
repaired flop copy. A lower-priority event in the same cycle is not reported.

7.8 Group modes and heap engines
--------------------------------

Each group is scheduled by the DWRR engine or by one of the ``NUM_HEAPS``
heap engines. The ``MODE`` field of its active row asks for DWRR, for WF2Q+
or for automatic mode, and the block binds engines to groups, one group per
engine, so the ``HEAP`` field of ``GROUP_CFG`` is not used. The mode is read
from each group row as the commit copies it (step 3 of Section 7.6).

A group whose engine is to change is moved as follows. An idle group (no
subscriber held by its engine, and every group record of that engine taken
by the port stage) changes engine at once. A backlogged group is migrated:
its records are held for a few cycles while its committed head is carried to
the new engine, after which the new engine serves it while its other
subscribers are taken from the old engine one at a time. One group migrates
at a time, other groups are served throughout, and no frame is lost or sent
twice. A subscriber moved to a heap engine starts at the group's virtual time
and finishes at its start plus its head length times its reciprocal weight.
A subscriber moved to DWRR is filed on the wheel of its tier with its
deficit cleared. Both take the weight and quantum of the active bank at the
time of the move.

The table below gives the engine each mode asks for. A is the number of
active subscribers of the group, HEAP_ENTRIES the size of a heap (341 with
five levels, 21 with three), and ``LOW`` and ``HIGH`` the fields of
``MODE_THRESHOLD``.

=========  =================================================================
Mode       Engine asked for
=========  =================================================================
DWRR       the DWRR engine
WF2Q+      a heap engine. A group whose next activation would take its heap
           past HEAP_ENTRIES is migrated to DWRR first and asks for an engine
           again once A falls to ``LOW``
automatic  a heap engine once A falls to ``LOW`` (and A is at least 1), the
           DWRR engine once A rises above ``HIGH``. A group that is to grow
           past HEAP_ENTRIES on its heap is migrated to DWRR as for WF2Q+
=========  =================================================================

A group that asks for a heap engine takes the lowest free engine, which is
cleared (``NUM_SUBS`` cycles) before the group moves to it. A group enters a
heap engine only while A is at most HEAP_ENTRIES - 2, which leaves room for
an activation that reaches the old engine as the move starts. When no engine
is free the group stays in DWRR, ``MODE_STATUS.NO_ENGINE`` is set while it
waits, ``MODE_REFUSED.REFUSED`` counts the refusal and
``IRQ_STATUS.MODE_REFUSED`` is set. One error record (source ``RECONF``, ``RAM`` 8, ``INDEX`` the group)
is logged, of cause ``NO_ENGINE`` for a WF2Q+ group and ``MOVE_REFUSED`` for
an automatic group. A WF2Q+ group is reported once for each commit that
finds it refused, and an automatic group each time it asks again. The group
takes the next engine to become free. Every completed change of engine sets
``IRQ_STATUS.MODE_MOVED``. A group that has no committed head at the port
stage when its migration would start stays where it is and is reported with
cause ``MIGRATION`` (``RAM`` 9).

A WF2Q+ group whose active count A is above ``HIGH`` takes no engine and
stays in DWRR. ``MODE_STATUS.HIGH_REFUSED`` is set while any group is held
this way, ``MODE_STATUS.HIGH_GROUP`` names the last one and
``MODE_HELD.HIGH_REFUSED`` counts one refusal for each time a group is found
above ``HIGH``. No error record is logged. The group takes an engine at the
first group scan that finds A at or below ``HIGH``. A group whose engine was
bound while A was at or below ``HIGH`` and which grows past it before the
engine has cleared keeps the engine and moves to it once A falls back.

A commit waits for idle groups to reach their engines (step 4 of Section
7.6), never for migrations, whose end is signalled by ``MODE_MOVED``. An
activation of a group that must leave a full heap while another group is
migrating waits in the router with the group's later activations, up to
four, and the group migrates when the other migration ends. The group's
other records and other groups go on meanwhile. A fifth such activation, a
second full group, or a group that fills in the first cycles of a migration
waits at the input of the group structures until the migration ends.

The table below lists the registers of the group modes at offsets 0x380 to
0x3BF. Writes to read-only registers are ignored.

=======  ==================  ======  ============  ================================
Offset   Name                Access  Reset         Meaning
=======  ==================  ======  ============  ================================
0x380    ``MODE_STATUS``     RO      0x00000000    refusals and the migration
0x384    ``MODE_REFUSED``    RO      0x00000000    refusal and heap-size counts
0x388    ``MODE_THRESHOLD``  RW      0x01000040    automatic mode thresholds
0x38C    ``MODE_MOVES``      RO      0x00000000    migrations and idle moves
0x390    ``MODE_MOVE_LAST``  RO      0x00000000    figures of the last migration
0x394    ``MODE_ENGINES``    RO      0x00000000    engine states
0x398    ``MODE_HELD``       RO      0x00000000    refusals above ``HIGH``
=======  ==================  ======  ============  ================================

Their fields are given below. Counts saturate at 0xFFFF.

====================  =====  ===================  ===============================================
Register              Bits   Field                Meaning
====================  =====  ===================  ===============================================
``MODE_STATUS``       0      ``NO_ENGINE``        a group asks for a heap engine and none is free
``MODE_STATUS``       1      ``MOVING``           a migration is in progress
``MODE_STATUS``       2      ``HIGH_REFUSED``     a WF2Q+ group is held in DWRR because A > ``HIGH``
``MODE_STATUS``       15:8   ``MOVING_GROUP``     group of the current or last migration
``MODE_STATUS``       23:16  ``REFUSED_GROUP``    group of the last refusal
``MODE_STATUS``       31:24  ``HIGH_GROUP``       group of the last refusal above ``HIGH``
``MODE_REFUSED``      15:0   ``REFUSED``          refusals for want of an engine
``MODE_REFUSED``      31:16  ``GUARDED``          migrations to DWRR to keep a heap within size
``MODE_THRESHOLD``    8:0    ``LOW``              low threshold, reset 64
``MODE_THRESHOLD``    24:16  ``HIGH``             high threshold, reset 256 (the heap size in a
                                                  build whose heap is smaller). A value above the
                                                  heap size is taken as the heap size and reads
                                                  back as the heap size
``MODE_MOVES``        15:0   ``MIGRATIONS``       migrations completed
``MODE_MOVES``        31:16  ``IDLE_MOVES``       idle groups moved
``MODE_MOVE_LAST``    15:0   ``CYCLES``           cycles from start to end of the last migration
``MODE_MOVE_LAST``    27:16  ``CHILDREN``         subscribers moved by the last migration
``MODE_ENGINES``      7:0    ``BOUND``            engine e is bound to a group (bit e)
``MODE_ENGINES``      15:8   ``CLEARING``         engine e is clearing
``MODE_ENGINES``      23:16  ``QUARANTINE``       engine e saw an uncorrectable read
``MODE_HELD``         15:0   ``HIGH_REFUSED``     WF2Q+ groups refused an engine for A > ``HIGH``
``MODE_HELD``         31:16  reserved             reads 0
====================  =====  ===================  ===============================================

``LOW`` should be below ``HIGH``. A group enters a heap only while A is at
or below both, so no value makes a group move back and forth.

Table 24 (``HEAP_BIND``) is read only and has one row per group, of 22 bits,
laid out as below. Table 25 (``HEAP``) cannot be read in this build, and
every access to it ends with ``ERROR``, as does a write to table 24.

=======  ================  ====================================================
Bits     Field             Meaning
=======  ================  ====================================================
0        ``HEAP``          the group is scheduled by a heap engine
3:1      ``ENGINE``        that engine
5:4      ``MODE``          configured mode of the active row (3 reads as 0)
6        ``WANTS_HEAP``    the mode asks for a heap engine now
7        ``WAITING``       refused for want of an engine and not yet bound
8        ``GUARDED``       moved to DWRR to keep its heap within size
9        ``MOVING``        the group is migrating
21:10    ``ACTIVE``        active subscribers (A)
=======  ================  ====================================================

7.9 Configuration taken by an operation
---------------------------------------

Every operation takes its configuration from the bank that was active when it
started: a decision and its whole loop pass from the bank captured by the
port stage, and an activation from the bank the class selector read when it
took it. A weight changed by a commit while its subscriber is being stamped
therefore takes effect at the subscriber's next operation. The stamp in
progress uses the old weight, and the finish it gives is kept.

7.10 Integrity
--------------

The integrity unit answers the words below (offsets 0x300 to 0x37F). An
offset of the range that is not listed is unmapped. Writes to read-only
registers are ignored. Its operation is described in the integrity unit
datasheet.

=========  ====================  ======  ==========  ================================
Offset     Register              Access  Reset       Meaning
=========  ====================  ======  ==========  ================================
0x300      ``INTEG_CTRL``        RW      0x00000001  scrub enable
0x304      ``WATCHDOG_LIMIT``    RW      0x00000000  starvation limit in cycles
0x308      ``QTAB_SCRUB``        RO      0x00000000  queue-table scrub position
0x30C      ``WATCHDOG_LAST``     RO      0x00000000  last group reported
0x310      ``RECORDS_LOST``      RO      0x00000000  records of the unit lost
0x320      ``COUNT[0]``          RW      0x00000000  ``CORRECTED`` records
0x324      ``COUNT[1]``          RW      0x00000000  ``UNCORRECTED`` records
0x328      ``COUNT[2]``          RW      0x00000000  ``REPAIRED`` records
0x32C      ``COUNT[3]``          RW      0x00000000  ``UNMATCHED`` records
0x330      ``COUNT[4]``          RW      0x00000000  ``TIMEOUT`` records
0x334      ``COUNT[5]``          RW      0x00000000  ``RSP_LENGTH`` records
0x338      ``COUNT[6]``          RW      0x00000000  ``WATCHDOG`` records
0x33C      ``COUNT[7]``          RW      0x00000000  ``AUDIT`` records
0x340      ``REBUILD_CTRL``      RW      0x00000001  rebuild enables
0x344      ``REBUILD_START``     WO      0x00000000  rebuild request
0x348      ``REBUILD_LAST``      RO      0x00000000  last group rebuilt
0x34C      ``REBUILD_CYCLES``    RO      0x00000000  length of the last rebuild
0x350      ``REBUILD_COUNT``     RO      0x00000000  rebuilds done
0x354      ``REBUILD_CHILDREN``  RO      0x00000000  subscribers of the last rebuild
=========  ====================  ======  ==========  ================================

The fields are listed below. Byte strobes apply to every writable field.

====================  =====  ================  ======  =================================
Register              Bits   Field             Access  Meaning
====================  =====  ================  ======  =================================
``INTEG_CTRL``        0      ``QTAB_SCRUB``    RW      the queue table is scrubbed
``WATCHDOG_LIMIT``    22:0   ``LIMIT``         RW      cycles a waiting group may go
                                                       without a decision, and the
                                                       service audit's epoch
                                                       (integrity datasheet, Section
                                                       1.13), 0 is off
``QTAB_SCRUB``        15:0   ``PASSES``        RO      whole passes, saturating
``QTAB_SCRUB``        26:16  ``ROW``           RO      next row to scrub
``WATCHDOG_LAST``     7:0    ``GROUP``         RO      group of the last report
``WATCHDOG_LAST``     31     ``SEEN``          RO      a group has been reported
``RECORDS_LOST``      15:0   ``COUNT``         RO      records lost in a cycle shared
                                                       with another, and scrub
                                                       findings dropped, saturating
``COUNT[n]``          23:0   ``COUNT``         RO      records of the cause, stops at
                                                       0xFFFFFF
``COUNT[n]``          31     ``SATURATED``     RW1C    a record could not be counted.
                                                       Writing 1 clears ``COUNT`` and
                                                       ``SATURATED`` one cycle later
``REBUILD_CTRL``      0      ``ENABLE``        RW      uncorrectable rows of a group
                                                       structure start a rebuild
``REBUILD_CTRL``      1      ``WATCHDOG``      RW      a watchdog report starts a
                                                       rebuild of its group
``REBUILD_START``     7:0    ``GROUP``         WO      group to rebuild
``REBUILD_START``     31     ``REQUEST``       WO      writing 1 asks for the rebuild;
                                                       bytes 0 and 3 must be written
``REBUILD_LAST``      7:0    ``GROUP``         RO      group of the last rebuild
``REBUILD_LAST``      30     ``HEADLESS``      RO      the port stage held no head, so
                                                       the group was only flushed
``REBUILD_LAST``      31     ``SEEN``          RO      a rebuild has ended
``REBUILD_CYCLES``    19:0   ``CYCLES``        RO      cycles from the start of the last
                                                       rebuild to its record, saturating
``REBUILD_COUNT``     15:0   ``COUNT``         RO      rebuilds ended, saturating
``REBUILD_CHILDREN``  11:0   ``COUNT``         RO      subscribers activated by the last
                                                       rebuild, the held head included
====================  =====  ================  ======  =================================

A group is reported after it has waited at least ``LIMIT`` cycles and at most
``LIMIT`` + 514 cycles, where waiting means backlog in a class free of PFC
pause on a port without XOFF and no decision. The counters see each record as
it enters the error log, including records that the log then loses as
overflows, and count them three cycles later. ``CORRECTED`` and ``REPAIRED``
raise ``IRQ_STATUS.CORRECTED``, ``UNCORRECTED`` raises ``UNCORRECTED``, the
three response causes raise ``PROTOCOL``, ``WATCHDOG`` raises ``WATCHDOG``,
``AUDIT`` raises ``AUDIT`` and a ``REBUILD`` record raises ``REBUILT``, one
cycle after the record.

A rebuild quarantines one group at a time and ends with a ``REBUILD`` record
(integrity unit datasheet, Section 1.8). A request for a group already
waiting is merged with it.

Table 22 (``HEAD_LENGTH``) is kept by the head-length mirror and table 23
(``INTEG``) by the location table (integrity unit datasheet, Section 1.11),
but neither has an indirect read path yet. The unit
answers every access to them with an error in the cycle after the request
reaches it, so the access ends with ``ERROR``.

7.11 Gates
----------

The gate unit answers the words below (offsets 0x240 to 0x2BF). An offset
of the range that is not listed is unmapped. Writes to read-only registers
are ignored, and byte strobes apply to every writable field. Bit p of a
per-port register belongs to port p. The unit is described in the gate unit
datasheet.

=============  ==================  ======  ==========  ===============================
Offset         Register            Access  Reset       Meaning
=============  ==================  ======  ==========  ===============================
0x240          ``GATE_LEAD``       RW      0x00000000  lead of opening announcements
0x244          ``GATE_HORIZON``    RW      0x00100000  how far the walker runs ahead
0x248          ``GATE_CHANGE``     WO      0x00000000  change requests
0x24C          ``GATE_PENDING``    RO      0x00000000  changes under way
0x250          ``GATE_BANK``       RO      0x00000000  physical list running
0x254          ``GATE_ACTIVE``     RO      0x00000000  ports that run a list
0x258          ``GATE_LATE``       W1C     0x00000000  ports whose walker fell behind
0x25C          ``GATE_HALTED``     RO      0x00000000  ports stopped on a bad list row
0x260–0x26C    ``GATE_OPEN[0:3]``  RO      0xFFFFFFFF  open gates
=============  ==================  ======  ==========  ===============================

The fields are listed below.

==================  =====  ============  ======  =======================================
Register            Bits   Field         Access  Meaning
==================  =====  ============  ======  =======================================
``GATE_LEAD``       29:0   ``NS``        RW      an opening is announced this many ns
                                                 ahead at the wire. The start bound of
                                                 interface Section 4.8 holds when it is
                                                 at least the wire time of the longest
                                                 frame of any class open before the
                                                 opening, or when those classes close at
                                                 least that long before it
``GATE_HORIZON``    29:0   ``NS``        RW      the walker starts no entry more than
                                                 this many ns after ``tod_ns``
``GATE_CHANGE``     15:0   ``PORT``      WO      1 requests the shadow list of the port
``GATE_PENDING``    15:0   ``PORT``      RO      a change is requested and has not yet
                                                 taken over at the wire
``GATE_BANK``       15:0   ``PORT``      RO      physical list (0 or 1) running at the
                                                 wire
``GATE_ACTIVE``     15:0   ``PORT``      RO      the port runs a list
``GATE_LATE``       15:0   ``PORT``      W1C     the walker reached an entry after its
                                                 end
``GATE_HALTED``     15:0   ``PORT``      RO      a list row could not be read and the
                                                 port's gates are closed
``GATE_OPEN[n]``    31:0   ``CLASSES``   RO      byte k holds the open gates of port
                                                 4n + k, bit c for class c
==================  =====  ============  ======  =======================================

``GATE_HORIZON`` must exceed the longest wire time of a frame on a gated
port, including the transmit latency, because a frame decided before the
walker takes a first list is not checked against its start. The reset value
(1,048,576 ns) covers a 9,216-byte frame at 100 Mb/s (738.9 µs). A change
request for a port that is pending is ignored. A request whose
``GATE_PORT`` row has a length of 0 or above 256 or a cycle time of 0 is
refused with a ``GATE_LIST`` record. A port without a list has every gate
open.

Tables 18 to 20 belong to the gate unit. ``LIST_ROWS`` is ``NUM_PORTS`` x
256, and row p x 256 + e of a list table is entry e of port p.

====  ==================  ==================  ========  ====================================
Id    Name                Rows                Row bits  Access
====  ==================  ==================  ========  ====================================
18    ``GATE_LIST``       ``LIST_ROWS``       40        RW, writes fail while the port's
                                                        change is pending
19    ``GATE_LIST_ACT``   ``LIST_ROWS``       40        RO, the list running at the wire
20    ``GATE_PORT``       ``NUM_PORTS``       246       RW fields fail while the port's
                                                        change is pending
====  ==================  ==================  ========  ====================================

``GATE_LIST`` and ``GATE_LIST_ACT``, one row per list entry

=======  ================  ==================================================
Bits     Field             Meaning
=======  ================  ==================================================
7:0      ``GATES``         bit c is 1 when class c is open
39:8     ``INTERVAL_NS``   length of the entry in ns, 0 skips the entry
=======  ================  ==================================================

``GATE_PORT``, one row per port

=======  ==================  ======  ========================================
Bits     Field               Access  Meaning
=======  ==================  ======  ========================================
63:0     ``BASE_TIME``       RW      base time of the shadow list in ns
95:64    ``CYCLE_TIME``      RW      cycle time of the shadow list in ns
104:96   ``LENGTH``          RW      entries of the shadow list, 1 to 256
191:128  ``TAKE_TIME``       RO      takeover time of the last list taken
223:192  ``RUN_CYCLE_TIME``  RO      cycle time of the walked list
232:224  ``RUN_LENGTH``      RO      entries of the walked list
240      ``PENDING``         RO      as ``GATE_PENDING``
241      ``BANK``            RO      as ``GATE_BANK``
243:242  ``STATE``           RO      0 no list, 1 running, 2 halted
244      ``LATE``            RO      as ``GATE_LATE``
245      ``WALK_BANK``       RO      physical list the walker reads
=======  ==================  ======  ========================================

A list access answers within one walker round (``max(NUM_PORTS + 1, 8)``
cycles) once the list RAMs are cleared, and a ``GATE_PORT`` access in the
cycle after the request. A read of a list row that cannot be corrected
fails with ``ERROR``. The unit adds cause 23 (``GATE_LATE``, the walker
reached an entry of a running list after its end) to the causes of Section
7.7. Cause 22 (``GATE_FIT``) is not raised by the unit.

7.12 Shaper
-----------

The shaper answers the words below (offsets 0x2C0 to 0x2FF). An offset of
the range that is not listed is unmapped, and writes to read-only registers
are ignored. Its operation is described in the shaper datasheet.

=========  ======================  ======  ==========  ==================================
Offset     Register                Access  Reset       Meaning
=========  ======================  ======  ==========  ==================================
0x2C0      ``SHAPER_CTRL``         RW      0x00000001  charge options
0x2C4      ``SHAPER_STATUS``       RO      0x00000000  profile copy and wheel position
0x2C8      ``SHAPER_WHEEL_FILED``  RO      0x00000000  nodes on the timing wheel
0x2CC      ``SHAPER_WHEEL_LAG``    RO      0x00000000  slots the wheel is behind
0x2D0      ``SHAPER_RETURNS``      RO      0x00000000  nodes returned
0x2D4      ``SHAPER_REFILES``      RO      0x00000000  nodes filed again past the horizon
0x2D8      ``SHAPER_MERGED``       RO      0x00000000  filings merged into a pending node
0x2DC      ``SHAPER_CHARGES``      RO      0x00000000  charges taken
0x2E0      ``SHAPER_DROPPED``      RO      0x00000000  writes and filings lost
0x2E4      ``SHAPER_REKEYS``       RO      0x00000000  re-keys sent
=========  ======================  ======  ==========  ==================================

The fields are listed below. The counts of 0x2D0 to 0x2DC wrap at 2^32, and
``SHAPER_REKEYS`` saturates at 0xFFFFFFFF. A re-key is a return of the kind
``RETURN_SUB_COMMITTED`` taken by the class selector, sent for a subscriber
charged into the excess tier whose committed tokens have come back. The
re-keys applied are counted in ``REKEYS`` (Section 7.14).

========================  =====  ===================  ======  ==============================
Register                  Bits   Field                Access  Meaning
========================  =====  ===================  ======  ==============================
``SHAPER_CTRL``           0      ``WIRE_OVERHEAD``    RW      a charge counts the 20 bytes
                                                              of preamble and gap
``SHAPER_STATUS``         0      ``COPY_BUSY``        RO      profiles or profile numbers
                                                              are copied after a commit
``SHAPER_STATUS``         25:16  ``CURSOR``           RO      next slot the wheel walks
``SHAPER_WHEEL_FILED``    15:0   ``COUNT``            RO      nodes filed and not returned
``SHAPER_WHEEL_LAG``      22:0   ``SLOTS``            RO      passed slots not yet walked
``SHAPER_DROPPED``        15:0   ``MAP``              RO      profile-number writes lost,
                                                              saturating
``SHAPER_DROPPED``        31:16  ``FILINGS``          RO      wheel filings lost,
                                                              saturating
========================  =====  ===================  ======  ==============================

Tables 15 to 17 belong to the shaper. Table 15 is written by software and
made active by a commit, and tables 16 and 17 are read only.

====  ======================  ================================  ========  ======
Id    Name                    Rows                              Row bits  Access
====  ======================  ================================  ========  ======
15    ``SHAPER_PROF``         64                                104       RW
16    ``SHAPER_PROF_ACT``     64                                104       RO
17    ``SHAPER_STATE``        ``NUM_SUBS`` + ``NUM_GROUPS``     90        RO
====  ======================  ================================  ========  ======

``SHAPER_PROF`` and ``SHAPER_PROF_ACT``, one row per profile. The byte time is
in units of 2^-12 ns, 32,768,000 divided by the rate in Mb/s. A byte time of
0 gives no committed rate or no peak limit. Profile 0 leaves a node unshaped
whatever its row holds.

=======  ===========================  =============================================
Bits     Field                        Meaning
=======  ===========================  =============================================
27:0     ``COMMITTED_BYTE_TIME``      committed bucket, ns per byte
51:28    ``COMMITTED_BURST``          committed bucket depth in bytes
79:52    ``PEAK_BYTE_TIME``           peak bucket, ns per byte
103:80   ``PEAK_BURST``               peak bucket depth in bytes
=======  ===========================  =============================================

A write to ``SHAPER_PROF`` waits while a commit or the copy after it runs,
and may then end by time-out and still be carried out.

``SHAPER_STATE``. Row s below ``NUM_SUBS`` is subscriber s, and row
``NUM_SUBS`` + g is group g. A bucket is read as its theoretical arrival time
in ns with 12 fractional bits, brought up to the time of day when it is
behind it. The bucket holds ``BURST`` − (TAT − ``tod_ns``) / byte time bytes
while that is less than ``BURST``.

============  =======  ======================  ========================================
Row           Bits     Field                   Meaning
============  =======  ======================  ========================================
subscriber    43:0     ``COMMITTED_TAT``       committed bucket
subscriber    87:44    ``PEAK_TAT``            peak bucket
subscriber    88       ``COMMITTED_FILED``     on the wheel for its committed tokens
subscriber    89       ``PEAK_FILED``          on the wheel for its peak tokens
group         43:0     ``PEAK_TAT``            group peak bucket
group         44       ``FILED``               on the wheel for its peak tokens
============  =======  ======================  ========================================

``SHAPER_PROFILE`` of ``SUB_CFG`` and ``GROUP_CFG`` selects the profile. The
shaper keeps its own copy of these fields, written by the same indirect
writes, and no more than four such writes may be made while
``SHAPER_STATUS.COPY_BUSY`` is set.

7.13 Statistics
---------------

The statistics unit keeps a dequeued byte count and a dequeued frame count
for every queue, both 64 bits wide, charged by every decision. Its registers
are listed below. Without the unit (``STATS_EN`` = 0) every offset from 0x200
to 0x23F is unmapped.

=======  =================  ======  ============  ================================
Offset   Name               Access  Reset         Meaning
=======  =================  ======  ============  ================================
0x200    ``STATS_CTRL``     RW      0x00000001    counting and clear on read
0x204    ``STATS_CLEARED``  RO      0x00000000    rows cleared after an error
0x208    ``STATS_QUEUES``   RO      see below     queues counted
=======  =================  ======  ============  ================================

The fields are given below.

==================  =====  ===================  ======  ===============================
Register            Bits   Field                Access  Meaning
==================  =====  ===================  ======  ===============================
``STATS_CTRL``      0      ``COUNT_ENABLE``     RW      decisions are counted while set
``STATS_CTRL``      1      ``CLEAR_ON_READ``    RW      a read of ``TBL_STATS`` also
                                                        clears the row
``STATS_CLEARED``   15:0   ``COUNT``            RO      rows found uncorrectable and
                                                        cleared, saturating at 0xFFFF
``STATS_QUEUES``    15:0   ``COUNT``            RO      ``NUM_SUBS * 8`` (16,384 at full
                                                        size)
==================  =====  ===================  ======  ===============================

``STATS_CLEARED`` is cleared only by reset. Table 21 (``TBL_STATS``) has one
row per queue, row ``q`` for queue ``q``, in the format below.

=======  =============  =====================================================
Bits     Field          Meaning
=======  =============  =====================================================
63:0     ``BYTES``      bytes of every frame decided for the queue
127:64   ``PACKETS``    frames decided for the queue
=======  =============  =====================================================

A read returns both counts as they stood at one instant, also under traffic,
and clears the row in the same step when ``CLEAR_ON_READ`` is set. A write
loads both counts from ``IND_DATA``, so writing zeros clears the row. An
access is answered within 8 cycles. A row at or above ``STATS_QUEUES`` fails
with ``ERROR``. Both counts wrap at 2^64. ``BYTES`` adds the length each
frame was scheduled with, which is the clamped length for a frame outside 64
to 9,216 bytes and ``RECONCILE_LEN`` for a reconciled head.

A row found uncorrectable is cleared. The frame being charged is then counted
from zero, or the read that found it fails with ``ERROR``. Either way one
record of cause ``STATS_CLEARED`` (source ``STATS``, ``RAM`` 0, ``INDEX`` the
queue) is logged, ``IRQ_STATUS.STATS`` is set and ``STATS_CLEARED`` counts
one.

7.14 Decision path
------------------

The register below is decoded by the CSR unit itself. Every other offset from
0x3C4 to 0x3FF is unmapped, and a write to ``REKEYS`` is ignored.

=======  ===========  ======  ============  ==================================
Offset   Name         Access  Reset         Meaning
=======  ===========  ======  ============  ==================================
0x3C0    ``REKEYS``   RO      0x00000000    re-keys applied
=======  ===========  ======  ============  ==================================

``REKEYS`` counts every re-key applied, and saturates at 0xFFFFFFFF. It is
cleared only by reset. A committed return that the class selector sends on
as a re-key record is counted by the DWRR engine or the heap engine that
receives it. One that the class selector applies to the subscriber's tier
alone, because the subscriber holds no head in its group structure, is
deferred, is committed already or is held by the shaper, is counted by the
class selector (class selector datasheet, Section 1.7). Each of these units
keeps its own saturating count, and ``REKEYS`` is their sum, formed over six
cycles. With no re-key lost or dropped on the way, it equals
``SHAPER_REKEYS`` once the shaper's returns have been applied.
