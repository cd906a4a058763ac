.. ============================================================================
.. shaper.rst
.. Shaper unit datasheet
.. ============================================================================

==========
1 Shaper
==========

1.1 Design
==========

``vhq_shaper`` keeps a committed and a peak token bucket for every
subscriber and a peak bucket for every group, and a timing wheel of 1,024
slots that hands a shaped node back when its tokens recover. It is charged
once per decision and answers with the tier of the subscriber and whether
the group is shaped.

Each bucket is held as a theoretical arrival time (TAT) in nanoseconds, 32
integer and 12 fractional bits, rather than as a token count. A bucket with
byte time T (ns per byte) and burst B bytes has the burst time
τ = B × T, and at time t it holds B − (TAT − t) / T tokens, or B when TAT is
behind t. A charge of L bytes at time t sets

    TAT = max(TAT, t) + (L + 20) × T

so the refill is lazy: nothing is touched between charges, and the time of
day at the charge settles every refill at once. The 20 bytes of preamble and
gap are counted by default, as the port pacing counts them
(``WIRE_OVERHEAD_BYTES``), and ``SHAPER_CTRL.WIRE_OVERHEAD`` can leave them
out. A bucket has tokens while TAT ≤ t + τ. Its balance may fall below zero
by one frame, so a node that has tokens sends its next head whatever its
length, and the debt delays the next frame instead. Every byte is charged,
so the long-run rate is exact.

A charge is applied to the buckets as follows.

==================  ==========================================================
Bucket              Charged with the frame when
==================  ==========================================================
subscriber peak     the subscriber has a profile other than 0
subscriber          the subscriber has a profile other than 0, its committed
committed           byte time is not 0, and it had committed tokens before
                    the charge, so excess traffic never uses committed tokens
group peak          the group has a profile other than 0
==================  ==========================================================

After the charge the subscriber's tier is decided as below. Profile 0
leaves a node unshaped. A committed byte time of 0 gives a profile no
committed rate, and a peak byte time of 0 gives it no peak limit.

==========================================  ==================================
State after the charge                      Tier
==========================================  ==================================
profile 0                                   committed
no peak tokens                              shaped
peak tokens and committed tokens            committed
peak tokens and no committed tokens         excess
==========================================  ==================================

The peak rate bounds all of a subscriber's traffic, so a subscriber without
peak tokens is shaped even while it has committed tokens, and it comes back
in the committed tier on its return (Section 1.5). A build in which
committed tokens alone gave the committed tier let committed frames start
while the peak bucket was in debt. On that build the peak rates were 1.80%
over in ``make run-top_uc4_shaping.1`` and 2.21% over in
``make run-shaper_rate.2``, against 1%, while every committed rate of
``make test ONLY=shaper`` came within 0.18%.

The answer also carries three ready times (the low 32 bits of ns): the time
at which the peak bucket has tokens again (TAT − τ), the same for the
committed bucket, and the same for the group. A group without peak tokens
is shaped. Shaped nodes and excess subscribers are filed on the wheel, as
Section 1.5 describes.

1.2 Formats
===========

A profile holds two buckets, each with the fields below. Section 7.12 of
the register map gives the bit positions.

==============  =====  =============================================================
Field           Bits   Meaning
==============  =====  =============================================================
``BYTE_TIME``   28     ns per byte in units of 2^-12 ns, 32,768,000 / (rate in Mb/s)
``BURST``       24     bytes
==============  =====  =============================================================

One Mb/s is a byte time of 32,768,000 and 25 Gb/s one of 1,311, so every
rate of the specification fits, down to 0.122 Mb/s. Rounding the byte time
to a unit costs at most 0.015% of the rate at 10 Gb/s and 0.04% at 25 Gb/s,
far inside the 1% of use case 4. The burst time τ is computed when the row is
written and saturates at 2^29 ns (537 ms). A conforming bucket therefore
never runs more than 1.14 s ahead of the time of day, and the 32-bit
compares stay valid. A bucket that has run 0x6000_0000 ns (1.61 s) or more
ahead takes no further cost. Only frames sent after their node was shaped
can get there.

A bucket left idle falls behind the time of day. The unit refreshes every
row to max(TAT, t) in a background sweep (one row every 64 cycles, 2,048
subscriber rows in 0.31 ms), so no row ever falls 2^31 ns behind while the
time of day counts.

A forward step of ``tod_ns`` by 0x7000_0000 ns (1.88 s) or more between two
cycles is found on all 64 bits. No bucket runs that far ahead, so after such
a step every bucket is full. A flop per row marks every bucket row at the
step, and a marked row is read as the time of day until it is written
again. An operation carries an epoch bit, so a result formed before the step
is not forwarded to a later operation and leaves its row marked. A smaller
step keeps every compare valid, provided the steps within one sweep (0.31
ms) add up to less than 2^31 ns less one sweep.

For a shaped subscriber to reach its rate exactly, its burst must cover one
maximum frame plus what arrives during a late return, which is the rate
times 1 µs (Section 1.5). At 10 Gb/s that is 9,236 + 1,250 bytes for jumbo
frames. A smaller burst loses the time a return is late.

1.3 Ports
=========

The table below lists the ports of ``vhq_shaper`` besides ``clk`` and
``rst_n``. The parameters are ``NUM_SUBS`` and ``NUM_GROUPS``.

=========================  ===  ====================  =========================================
Port                       Dir  Type                  Meaning
=========================  ===  ====================  =========================================
``shaper_init_done``       out  1                     RAMs cleared after reset
``tod_ns``                 in   64                    time of day, low 32 bits used
``active_bank``            in   1                     configuration bank in use
``commit_busy``            in   1                     a commit is being checked or copied
``bank_busy``              in   2                     an operation still uses the bank
``cfg_write_*``            in   valid, group, row,    ``SHAPER_PROFILE`` written to a shadow
                                profile               ``SUB_CFG`` or ``GROUP_CFG`` row
``charge_*``               in   ``shaper_charge_t``   valid/ready: group, port, subscriber,
                                                      length, cfg_bank
``answer_*``               out  ``shaper_answer_t``   valid only: group, port, subscriber,
                                                      tier, group_shaped, three ready times
``head_*``                 in   ``shaper_charge_t``   valid only: group, port, subscriber,
                                                      length, cfg_bank of a head sent to its
                                                      group engine
``early_answer_*``         out  ``shaper_answer_t``   valid only: group, port, subscriber,
                                                      tier, in charge order
``return_*``               out  ``shaper_return_t``   valid/ready: kind, node, tier
``csr_shaper_reg``         in   ``unit_reg_req_t``    register window, words 48 to 63
``shaper_csr_reg``         out  ``unit_reg_rsp_t``    register answers
``shaper_csr_irq``         out  16                    ``IRQ_CAUSE_SHAPER`` pulses
``csr_shaper_ind*``        in   ``ind_req_t``         tables 15 to 17
``shaper_csr_ind*``        out  ``ind_rsp_t``         table answers
``shaper_errlog_*``        out  ``err_rec_t``         error records, source ``SHAPER``
=========================  ===  ====================  =========================================

A charge is taken while ``charge_ready`` is high. Up to sixteen charges wait
for issue and 32 are held until their bucket operation answers them, so the
armed commands of sixteen gated ports that open together, which arrive one
per cycle, are taken whole. Beyond that ``charge_ready`` falls, and the top
level holds the queue table's decision input on it, so a decision is never
taken without its charge. Answers leave in charge order, 10 cycles after the
charge when the buffer is empty, and have no ready. Early answers
(``early_answer_*``) also leave in charge order, one cycle after the charge
when the head's early tier is known (Section 1.7). The return kinds are
listed below.

=========================  ===================================================
Kind                       Meaning
=========================  ===================================================
``RETURN_SUB_COMMITTED``   the excess subscriber ``node`` has committed tokens
                           again
``RETURN_SUB_UNSHAPED``    the shaped subscriber ``node`` has peak tokens
                           again, and comes back in tier ``tier``
``RETURN_GROUP``           the shaped group ``node`` has peak tokens again
=========================  ===================================================

1.4 Charge pipeline
===================

One bucket operation starts every two cycles at most. Charges go first, then
reads of ``TBL_SHAPER_STATE``, then the sweep, then the early answers of
heads. An early answer runs through the same stages as a charge, but its
result is neither written nor forwarded, since it changes no bucket. An
operation reads the
subscriber row and the group row at its start and writes them back in stage
7, so up to three older operations on the same node are still in flight when
it reads. Their results sit in a chain of registers for stages 7 to 12, and
the youngest one that matches replaces the RAM value in stage 5. The stages
are listed below.

=====  ==========================================================================
Stage  Work
=====  ==========================================================================
0      bucket rows and profile numbers read
1      rows registered, an uncorrectable row taken as a full bucket
2      profile rates chosen by bank and profile number
3      length times byte time as four 14 x 7 partial products, t + τ added
4      partial products added in pairs, youngest matching operation chosen
5      forwarded TAT compared with t and with t + τ, pairs added into the cost
6      max(TAT, t) plus cost, the new TAT
7      rows written, tokens left compared, ready times subtracted, a charge's
       kept early tier looked up and cleared
8      tier and filings formed, answer registered
=====  ==========================================================================

Each stage holds one add or compare of up to 32 bits, or one multiplier
slice. The TAT add in stage 6 is 44 bits wide with a 12-bit fraction. It is
built as two halves, and the high half is summed with and without the low
carry, so no 44-bit carry chain is left in the stage.

1.5 Timing wheel
================

The wheel has 1,024 slots of 2^9 ns (512 ns), so its horizon is 524,288 ns.
Each slot is a linked list. Its head pointer sits in a 1,024-row RAM, and
every node that can be filed has a fixed element row in a second RAM
(``2 × NUM_SUBS + NUM_GROUPS`` rows) that holds the next pointer, the due
slot, the return tier and an optional second due slot. Both RAMs carry
SECDED. A pending bit per element says that the node is on the wheel.

A charge files at most two nodes, and they are filed as below.

======================  ==============================  ========================
Answer                  Element filed                   Due slot
======================  ==============================  ========================
tier excess             committed element of the        committed ready time
                        subscriber
tier shaped             peak element of the subscriber  peak ready time
group shaped            element of the group            group ready time
======================  ==============================  ========================

A peak element returns in the committed tier when the committed ready time
is no later than the peak one, or when committed tokens remain. Otherwise it
carries the committed ready time, and it returns in the committed tier if
the time of day has passed the slot of that time when the walk reaches it.
If not, it returns in the excess tier and the wheel files the committed
element for that time as the return is taken. The time of day is used here
rather than the walked slot, so a walk that runs behind does not return a
node as excess whose committed tokens are already back. A
filing of a node that is already pending is merged into the one on the wheel,
which then returns first. Every filed node is therefore returned exactly
once.

A filing goes into the list of its due slot, or of the next slot to be walked
when that is later. The walk takes a slot once the time of day, registered
once inside the wheel, has passed its end. It detaches the whole list in one
access and visits one node every three cycles. A due node is returned. A node
that is due one or more turns later was filed beyond the horizon and goes
back into the same slot for the next turn. Apart from the marked committed
filings of Section 1.7, a node is never returned before the end of its due
slot. With returns taken at once, a node is returned by the end of the slot
after its due slot plus three cycles for each node ahead of it in that
slot. The unit tests (``make test ONLY=shaper``) measured at most 1,139 ns after the start of the
due slot, apart from ``shaper_many_returns``, which holds returns back.

Charge filings take the list pipeline before the walk, so charges never
wait. Under a long run of charges that file two nodes each, the walk falls
behind the time of day, which ``SHAPER_WHEEL_LAG`` shows, and catches up at
about four cycles per empty slot. A walk that falls two turns behind, for
example after a forward step of ``tod_ns``, restarts at the slot it was
about to walk, taken between one and two turns behind the time of day. It
then walks the slots of the nodes due soonest first and every slot within
one turn (about 10 µs), and ``SHAPER_WHEEL_LAG`` stays below 2,048. At a
step that the bucket compares cannot show (0x7000_0000 ns or more, Section
1.2) every node on the wheel is marked, and a marked node is returned in
the committed tier when its slot is walked, because every bucket is full
after such a step. Filings of charges that entered the pipeline before the
step are marked as well.

With the use case 4 set-up, every shaped subscriber was commanded again
within 1,029 cycles of forward steps of 1 ms, 3 ms and 2.5 s, against 2,125,
every rate of the four windows was within 0.342% of its target, and no
error record was logged (``make run-top_tod_step_shaper.1``).

1.6 Profiles and banks
======================

The 64 profiles are held in flops, a shadow and an active bank that follow
``active_bank``. A write to ``TBL_SHAPER_PROF`` goes to the shadow bank and
computes τ on its way, one bit of the byte time per cycle, so the write
takes 30 cycles. When the banks swap, the unit waits
until ``bank_busy`` shows no operation on the old bank and 32 more cycles,
so no charge of the old bank is left in its buffer or ahead of the profile
read. It then
copies the new active bank into the new shadow.

The profile numbers are taken from ``SHAPER_PROFILE`` of ``SUB_CFG`` and
``GROUP_CFG``. The unit keeps its own banked copy of these fields in four
small RAMs, written from the same indirect writes that reach the
configuration tables and copied after a swap at one row per free cycle (at
most ``2 × NUM_SUBS`` cycles). Writes that arrive during a commit or during
that copy wait in a buffer of four. ``SHAPER_STATUS.COPY_BUSY`` shows the
copy, and software must not write more than four ``SUB_CFG`` or
``GROUP_CFG`` rows while it is set. A write that finds the buffer full is
lost and counted in ``SHAPER_DROPPED.MAP``.

Profile writes also wait while a commit or the copy runs. Such a write can
end by the 256-cycle time-out of the register file and still be carried out
later, as for the configuration tables.

1.7 Integration
===============

The top charges every decision as the queue table takes it from the port
stage, and every charge finds room in the buffer. Each answer goes both to
the class selector and to the port stage. Returns are routed by kind, with
``return_ready`` taken from the unit that receives each one, as below.

========================  ==============  ==============================================
Answer or return          Taken by        Action
========================  ==============  ==============================================
early answer              class selector  paired with the served record of its
                                          decision, tier written into the head,
                                          ``shaped`` set for a shaped subscriber
answer                    port stage      answers owed counted down, group marked
                                          shaped when ``group_shaped`` is set
``RETURN_SUB_UNSHAPED``   class selector  subscriber re-headed and activated in the
                                          return's tier, or the mark cleared when it
                                          went idle
``RETURN_SUB_COMMITTED``  class selector  re-key for a subscriber held in the excess
                                          tier, applied to the class selector's
                                          tier alone otherwise
``RETURN_GROUP``          port stage      mark cleared and a backlogged group started at
                                          max(start, V), dropped for a group not marked
========================  ==============  ==============================================

A return is only a hint, because the tier of every frame is settled when it
is charged. The class selector holds a subscriber return while an answer of
the same subscriber is still waiting for its record, so the return is applied
after every answer that came before it.

The class selector is answered ahead of the decision. Every head that the
class selector sends to a group engine, unless it is marked ``shaped``, is
also sent to the shaper (``head_*``). The shaper works out the subscriber's
tier after a charge of that head's length from the buckets as they stand,
without writing them, and keeps the result per subscriber with a generation
bit. A later head of the same subscriber turns the generation, so the result
of a replaced head is dropped when it comes back. When the head is decided
and its early tier is known, the early answer leaves one cycle after the
charge. When the early tier is still on its way (it needs about 11 cycles
from the head), the answer leaves when it comes back or with the charge's own
tier at the end of the charge's bucket operation, whichever is first. A head
that found the four-entry head queue full has no early tier and is answered
with the charge's own. The tier of a charge is settled in stage 7 of its
bucket operation, and the class selector and the wheel filings always agree
on it. An answer that left early carries its tier in the charge's buffer
entry, and the settle takes it from there, because the subscriber's next head
can replace the kept result before the charge reaches stage 7. Otherwise the
kept result is used when it is known by then, and it is cleared there. A
charge that has settled leaves with its bucket answer.

The early tier never lets a subscriber send more than its buckets allow.
Only the subscriber's own frames charge its buckets, and charges are issued
ahead of heads, so the early answer counts every frame sent before the head.
The charge of the frame before a head reaches the shaper within two cycles
of the class selector taking its served record, and the head needs at least
six cycles through the class selector, so that charge is always queued
first. Tokens only grow until the head is decided, so the early tier errs
toward holding back. The charge still writes the buckets and files the
wheel. When it finds peak tokens where the early tier was shaped, it files
the subscriber's peak element for its ready time, which has passed, so the
wheel hands the subscriber back at the next slot it walks. When it finds
committed tokens where the early tier was excess, it marks the committed
element to be returned at once. The wheel keeps such an element in a
one-entry register instead of a slot list and returns it in the first cycle
in which no walk return is loaded, which was three cycles after the
charge's answer in ``make run-top_shaped_heap_audit.1``. A marked filing
that finds the register full, or its element already pending, is handled
as any other filing.

In use case 4 a subscriber held back by its peak loses the time to that slot,
at most 512 ns plus three cycles for each node ahead of it, which the burst
of Section 1.2 covers, so its rates are kept. Served records of shaped
subscribers no longer wait in the class selector for the charge's answer
(about five cycles before), unless their head was decided within about 11
cycles of being sent. The port stage counts the answers owed to each
group from the charge's own answers and holds a group with a shaper profile
out of the choice until they are in, so a group mark is applied before the
next decision of its group. The class selector datasheet (Section 1.7) and
the port stage datasheet (Section 1.7) give the details.

The group structures act on the subscriber records as follows. The DWRR
engine files a served subscriber in the ring of ``head.tier``, keeps a
subscriber marked ``shaped`` out of both rings without clearing its deficit,
moves a re-keyed subscriber from the excess ring to the committed ring and
serves the committed ring first. The heap engines insert a served child with
``head.tier`` in its key, keep a marked child out of both heaps and re-key a
child by a delete through the child-to-slot map and an insert in the
committed tier. Both start a returning subscriber at max(start, V) from their
own last stamp, as for any activation.

The block-level test of use case 4 (``make run-top_uc4_shaping.1``) shapes
four subscribers of a DWRR group to peak rates of 1, 2, 5 and 10 Gb/s, and
four subscribers of a WF2Q+ group to committed rates of 1, 2.5, 4 and 6 Gb/s
beside an unshaped subscriber that always has committed traffic. The table
below gives the rates it measured with early answers over two windows of
200 µs, against the target of 1%. The worst error was 0.475% before early
answers.

==========  =========  ============  ============  ============  ======
Subscriber  Rate       Target Gb/s   Lowest Gb/s   Highest Gb/s  Error
==========  =========  ============  ============  ============  ======
0           peak       1.0           0.9989        1.0027        0.27%
1           peak       2.0           1.9985        1.9990        0.07%
2           peak       5.0           4.9925        5.0070        0.15%
3           peak       10.0          9.9764        10.0107       0.24%
4           committed  1.0           0.9959        0.9987        0.41%
5           committed  2.5           2.4989        2.5033        0.13%
6           committed  4.0           4.0011        4.0065        0.16%
7           committed  6.0           6.0020        6.0152        0.25%
==========  =========  ============  ============  ============  ======

1.8 Errors and interrupt
========================

The unit reports the records below on source ``SHAPER``. ``RAM`` codes are 0
subscriber buckets, 1 group buckets, 2 slot heads, 3 elements and 4 profile
numbers.

=====================  ========================================================
Cause                  Event
=====================  ========================================================
``RAM_CORRECTED``      a row of any shaper RAM was corrected
``RAM_UNCORRECTED``    a bucket row was lost and restarts full, or a profile
                       number row was lost and reads as profile 0
``SHAPER_WHEEL``       a slot head or element row was lost, whose nodes stay
                       pending, or a filing was lost
=====================  ========================================================

``IRQ_STATUS.SHAPER`` is set with every ``SHAPER_WHEEL`` record and when a
profile-number write is lost. Causes 25 and 26 are reserved.

1.9 Verification
================

The unit testbench (``dv/shaper``) drives a 32-subscriber, 8-group unit and
checks every answer against its own model of the buckets, computed with the
same integer arithmetic. A model of the wheel checks that every return was
filed, comes after the end of its due slot and in the right tier, and that
no filed node is left when the test drains. The testbench also acts as the
decision path: it holds shaped subscribers and groups until they return,
and sends a few charges to shaped subscribers on purpose to merge filings.
The testbench sends no heads, so every answer to the class selector waits
for its charge, and the testbench checks that it repeats the charge's answer
in the same order. The checker ``vhq_shaper_chk`` holds the stream rules,
the two-cycle spacing of bucket operations, the order of the two answer
streams (no charge is answered by its bucket operation before its turn in
the class selector's stream), the tier of each charge (its answer to the
class selector carries the tier of its bucket answer, which the filings
use), and the wheel's conservation (a node is filed only when not pending,
returned only when pending, and the count equals the pending bits). Early
answers themselves are exercised only by the top-level tests, where the
class selector sends its heads and the checker is bound as well. No unit
test sends heads or checks an early tier against the model.

The tests are listed below, each run by ``make test ONLY=shaper``.

=======================  ===================================================================
Test                     What it covers
=======================  ===================================================================
``shaper_basic``         random profiles and traffic, frames up to 9,216 bytes, random
                         return ready, merged filings
``shaper_tod_wrap``      the same across the wrap of the 32 kept bits of the time of day
``shaper_horizon``       10 and 20 Mb/s buckets, recovery beyond the horizon, re-filing
``shaper_many_returns``  every node due in the same slots with returns held back
``shaper_rate_change``   profile and profile-number commits under traffic
``shaper_state``         profile and state tables, the wheel bits and counters
``shaper_rate``          use case 4 with frames of 64 to 1,518 bytes
``shaper_rate_small``    use case 4 with frames of 64 to 256 bytes
``shaper_far``           charges one per cycle, and a bucket pushed past the 1.61 s lead
=======================  ===================================================================

Use case 4 is measured on four subscribers with committed and peak rates of
1 and 2, 2.5 and 5, 4 and 8, and 5 and 10 Gb/s, over 200 µs after 50 µs of
warm-up. A rate is the bytes of all frames but the last, divided by the time
from the first frame to the last. The table below gives the largest errors
of the runs (``make test ONLY=shaper``: seeds 1 to 4 of ``shaper_rate``, 1
and 2 of ``shaper_rate_small``).

=======================  ===============  ===============  ======
Test                     Committed rates  Peak rates       Target
=======================  ===============  ===============  ======
``shaper_rate``          +1.26%, -0.41%   +0.18%, -0.17%   1%
``shaper_rate_small``    +0.17%, -0.01%   +0.21%, -0.10%   1%
=======================  ===============  ===============  ======

The error comes from where the window starts and ends. A committed frame of
a peak-shaped subscriber waits for peak tokens, up to one frame time at the
peak rate, so with 1,518-byte frames at 1 and 2 Gb/s one frame at either end
of the window is worth 3%. Seed 1 of ``shaper_rate`` misses 1% on the
committed rate of the 1 Gb/s subscriber for that reason (1.26%), so the
test fails. The other subscribers stay within 1%, and with frames of
up to 256 bytes every subscriber does. Letting committed frames go without
peak tokens moves the same error to the peak rate, where it was larger
(Section 1.1).

The top-level test ``top_shaper_state`` shapes one subscriber at 1 Mb/s
committed and 2 Mb/s peak, sends 24 frames of 200 bytes through the whole
block and reads its row of ``TBL_SHAPER_STATE``. The difference of the two
buckets must equal 24 peak costs less one committed cost exactly, the first
charge must fall inside the traffic, and the wheel must hold the
subscriber's peak element only.

The bounded proof ``formal/shaper/wheel_return.sby`` (``make formal``,
depth 32, about 7 minutes) runs the wheel alone with five nodes on two slots
and a time of day that moves up to one slot every 7 cycles. Committed
filings may be marked to return at once, and these are due in the slot
before the current one, as the charge's are. It proves that
no filing is lost at the input, that the count equals the pending bits, and
that every return names a pending node and comes after its due slot, through
re-filing past the horizon and a walk that runs behind. It does not prove
that a node is returned in time, which only the simulation checks. No error
injection into the shaper RAMs has been run.

With early answers in place, the unit tests (``make test ONLY=shaper``), the
wheel proof, ``top_uc4_shaping`` (0.411% at worst),
``top_r2_3_shaped_return`` (0.001% off its rate), ``top_shaper_state``,
``top_shaper_model_state`` and ``top_shaper_model_state_bare`` were run and
pass, apart from seed 1 of ``shaper_rate`` (README, Section 5). After the
committed return tier was taken from the time of day (Section 1.5), the
unit tests, the wheel proof and ``top_uc4_shaping`` (0.350% at worst) were
run again and pass, apart from the same seed. Seed 3 of
``shaper_rate_change``, which returned a node as excess behind a late walk
before, is now part of ``make test ONLY=shaper``, and seeds 4 to 10 were
run once by hand and pass. ``top_uc4_group_peak`` passes
(0.286% at worst), and ``top_uc4_peak_competing`` fails on the missing
re-head records of the group engines (README, Section 5).

With committed elements returned at once (Section 1.7), the unit tests, the
wheel proof, ``top_uc4_shaping`` (0.240% at worst),
``top_r2_3_shaped_return`` (0.001% off its rate), ``top_uc4_group_peak``
(0.286% at worst), ``top_shaper_state``, ``top_shaper_model_state``,
``top_dr24_shaped_return`` and ``top_shaped_heap_audit`` were run and
pass, apart from seeds 2 and 4 of ``shaper_rate``, which fail the same way
on the design without this change. ``top_uc4_peak_competing`` misses the
peaks of its DWRR group by more than before (README, Section 5).

1.10 Synthesis
==============

``make synth-unit UNIT=vhq_shaper FLIST=rtl/vhq_shaper.f`` at full size gave
the figures below, before the early answers of Section 1.7 were added.
``TRADEOFF=3`` added to the same target gave the shortest period. The full
size has not been synthesized since.

=================  ==========
Figure             Value
=================  ==========
Cells              156,183
Registers          38,062
Macros             142 (``fakeregfile_128x64``)
Area               65,234 um2
WNS estimate       +22.7 ps
WNS netlist        +127.5 ps
Shortest period    1,216 ps
=================  ==========

The worst estimated path runs in the wheel from the filing buffer to the
filed count. The worst netlist path is the indirect answer capture, from the
request port. The profile banks in flops hold about 21,000 of the registers.

The early answers were synthesized at reduced size by ``make synth-unit
UNIT=vhq_shaper FLIST=rtl/vhq_shaper.f PARAMS="NUM_SUBS=256 NUM_GROUPS=32"``,
once before they were added and once after. The figures of both runs are
given below.

=================  ==============  ==============
Figure             Before          After
=================  ==============  ==============
Cells              142,838         152,720
Registers          36,568          38,291
Area               29,920 um2      31,411 um2
WNS estimate       +67.7 ps        +0.2 ps
WNS netlist        +101.9 ps       +12.6 ps
Stage 3 products   +151.7 ps       +168.6 ps
Early tier settle  none            +198.8 ps
=================  ==============  ==============

The worst paths of both runs lie in the wheel, from the walk registers to
the filed count and from the wheel's slot to the register read port, which
the early answers did not change. After the change they meet with almost
no margin by the estimate. The early tier is looked up in stage 7 and
registered before the filings use it, and the lookup meets by 198.8 ps at
256 subscribers, which leaves room for the three more select levels of
2,048.

The first full build reported the stage 3 products (``part_hi_s4``, from
``op_q``) at -363 ps. That build still formed each product as two halves of
14 by 14 bits from the operation register's length. The length is now
copied once for each of the twelve slices, and the byte time is cut into
four 7-bit slices, so each product is 14 by 7 bits and no register drives
all of them. The path
meets by 168.6 ps in the reduced run above, and the full build has not been
synthesized again.

Each multiplier slice of stage 3 takes its own copy of the length, kept
apart in synthesis, so no single register drives all twelve slices. The τ of
a profile write is multiplied out serially (Section 1.6), because a parallel
multiplier in the write path did not meet the clock on the netlist.

1.11 Limits
===========

* A group marked shaped restarts at max(start, V). When the shares of a
  port's groups sum to more than one, which the interface specification
  (Section 4.7) does not allow, V outruns the stamps of the groups that stay
  backlogged, and a restarted group waits behind them for the lag they built
  up, so it can fall well short of its peak rate. With shares of one half
  each, ``top_uc4_group_peak`` holds its group within 0.286% of 5 Gb/s.
* A group marked shaped restarts at max(start, V) with the epoch of its
  start, kept for this by the port stage. The epoch has eight bits, so a
  group held while its port's V moves by 2^39 or more can still restart
  behind V.
* The profile numbers are a second copy of two fields of the configuration
  tables, fed by the indirect writes. A read port on those tables would
  remove the copy and its buffer limit.
* A slot head or element row lost to a double-bit error strands its nodes,
  which stay pending and are never filed again. Nothing audits the wheel.
* An early answer needs about 11 cycles from its head. When a lone shaped
  subscriber is decided again within that time (the 10-cycle loop of a lone
  group), its served record still waits about two cycles for the answer.
* The early tiers are held in flops, four bits a subscriber (8,192 bits at
  full size), because a row can be written by a head, an early result and a
  settling charge in one cycle. A RAM would need those writes serialized.
* Heads of subscribers with shaper profile 0 are worked out as well, because
  the profile number is read only in the shaper. They take only the issue
  slots that charges, reads and the sweep leave. Under a full load of
  decisions the head queue fills, and heads that find it full are answered
  with their charge's own tier.
