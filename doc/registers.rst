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

While ``rst_n`` is low every ready and valid output of the slave is low. The
ready outputs rise one cycle after reset is released, so a request presented
in the first cycle after the release is taken in the second.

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
0x3C0–0x3FF    decision path                                 none yet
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
ending the access in progress. A write access does not change ``IND_DATA``,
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
1     ``GROUP_CFG``       shadow  ``NUM_GROUPS``    34        RW
2     ``CLASS_PROFILE``   shadow  16                144       RW
3     ``PORT_CFG``        shadow  ``NUM_PORTS``     34        RW
4     ``SUB_CFG_ACT``     active  ``NUM_SUBS``      82        RO
5     ``GROUP_CFG_ACT``   active  ``NUM_GROUPS``    34        RO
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
33       ``MODE``             0 DWRR, 1 WF2Q+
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
   new shadow bank, so the shadow again matches what is active.
4. Every group then takes the mode of its new active row, as described in
   Section 7.8. The step ends when each group has been visited once and
   every idle group is in its mode.
5. ``COMMIT_BUSY`` falls and ``IRQ_STATUS.COMMIT_DONE`` is set.

The check and the copy each take at least as many cycles as the larger of
``NUM_SUBS`` and the number of groups, and the copy waits for operations on
the old bank to finish. A commit requested while ``COMMIT_BUSY`` is set or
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
13     ``WATCHDOG``          a node waited past the watchdog limit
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
heap engines, according to the ``MODE`` field of its active row. Engines are
bound to groups by the block, one group per engine, so the ``HEAP`` field of
``GROUP_CFG`` is not used. The mode is read from each group row as the
commit copies it (step 3 of Section 7.6), and the block then proceeds as
below.

==============================  ============================================
Case                            Outcome
==============================  ============================================
WF2Q+ group in DWRR, an engine  the lowest free engine is bound to the group
is free                         and cleared (``NUM_SUBS`` cycles), and the
                                group moves to it as soon as it is idle
WF2Q+ group in DWRR, no engine  the group stays in DWRR, and one record of
is free                         cause ``NO_ENGINE`` (source ``RECONF``,
                                ``RAM`` 8, ``INDEX`` the group) is logged
                                for each commit that finds it so. It takes
                                the next engine to become free
DWRR group on an engine         the group moves to DWRR as soon as it is
                                idle, and the engine is cleared and freed
==============================  ============================================

A group is idle when no subscriber of it is held by its engine and the port
stage has taken every group record that engine owes it. Such a group changes
engine without a migration, so no frame is lost or sent twice. A group that
is backlogged when its mode changes keeps its engine until it is next idle,
because the migration of a backlogged group is not built. A commit waits for
idle groups (step 4 of Section 7.6), never for backlogged ones.

A group on a heap engine holds at most as many active subscribers as the
heap has entries (341 with five levels). The move of a group that is about to exceed it to
DWRR is part of the migration and is not built, so software must keep a
WF2Q+ group within that limit.

7.9 Configuration taken by an operation
---------------------------------------

Every operation takes its configuration from the bank that was active when it
started: a decision and its whole loop pass from the bank captured by the
port stage, and an activation from the bank the class selector read when it
took it. A weight changed by a commit while its subscriber is being stamped
therefore takes effect at the subscriber's next operation. The stamp in
progress uses the old weight, and the finish it gives is kept.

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
with ``ERROR``. Both counts wrap at 2^64.

A row found uncorrectable is cleared. The frame being charged is then counted
from zero, or the read that found it fails with ``ERROR``. Either way one
record of cause ``STATS_CLEARED`` (source ``STATS``, ``RAM`` 0, ``INDEX`` the
queue) is logged, ``IRQ_STATUS.STATS`` is set and ``STATS_CLEARED`` counts
one.
