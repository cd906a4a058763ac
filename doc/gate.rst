.. ============================================================================
.. gate.rst
.. Time-aware gate unit datasheet
.. ============================================================================

=============
1 Gate unit
=============

1.1 Design
==========

``vhq_gate`` runs a gate control list on every port and turns it into eight
class gates. A list has up to 256 entries, each holding the gate states of
the eight classes and an interval in ns, and it repeats with the cycle time
of the port. Every port has two lists: software writes the shadow list and a
base time, and the running list drives the gates. A requested list takes
over at the first cycle boundary of the running list at or after its base
time, and the two lists then swap roles.

The lists are not searched when a decision needs them. A walker reads each
running list one entry at a time, ahead of the time of day, and files every
class's open windows in per-class slots. For each port and class the unit
therefore holds the state of the gate, the time the current window closes
and the time the next window opens. From these it drives the open mask, a
lead announcement of each opening and the fit check of the port stage.

All times of the unit are at the wire. A frame decided at ``tod_ns`` reaches
the wire ``TX_LATENCY_NS`` later (``PORT_CFG`` of the active bank), so every
compare uses the wire time ``tod_ns + TX_LATENCY_NS`` of the port. Window
times are the low 32 bits of ns and compare by the sign of their difference.

The unit is built from the modules below.

=====================  ======================================================
Module                 Contents
=====================  ======================================================
``vhq_gate``           unit registers, indirect tables, list RAMs
``vhq_gate_walk``      visit slots, walker pipeline, takeover, error records
``vhq_gate_resync``    cycle position of one list after a time step
``vhq_gate_window``    window slots, open mask, lead announcement
``vhq_gate_fit``       pipelined fit check
``vhq_gate_pkg``       entry, window and register definitions
=====================  ======================================================

1.2 Ports and parameters
========================

The ports of ``vhq_gate`` are listed below. Registers and tables are
described in the register map (Section 7.11).

===========================  ===  ==============  ===================================
Port                         Dir  Width           Meaning
===========================  ===  ==============  ===================================
``gate_init_done``           out  1               both list RAMs are cleared
``tod_ns``                   in   64              time of day
``active_bank``              in   1               configuration bank in use
``reconf_port_cfg``          in   2 x NUM_PORTS   ``PORT_CFG`` rows of both banks
``csr_unit_reg``             in   struct          unit register request
``gate_csr_reg``             out  struct          register answer, same cycle
``gate_csr_irq``             out  16              ``GATE_SWITCH`` and ``GATE_ERROR``
``csr_gate_ind``             in   struct          table request, with its valid
``gate_csr_ind``             out  struct          table answer, with its valid
``gate_errlog_valid/rec``    out  1, struct       error records, source ``GATE``
``gate_port_gated``          out  NUM_PORTS       the port runs a list
``gate_port_hold``           out  NUM_PORTS       the port's list is being moved
                                                  after a time step
``gate_port_shut``           out  NUM_PORTS       the list has been moved and the
                                                  gates stay closed until N
``gate_port_preview``        out  NUM_PORTS x 8   the class is open in the moved
                                                  list while the port is shut
``gate_port_open``           out  NUM_PORTS x 8   the class gate is open
``gate_port_lead``           out  NUM_PORTS x 8   the class opens within the lead
``gate_port_open_time``      out  NUM_PORTS x 8   opening of the class's window
                                  x 32
``gate_port_close_time``     out  NUM_PORTS x 8   close of the class's window
                                  x 32
``port_gate_fit_*``          in   see 1.6         fit request
``gate_port_fit_*``          out  see 1.6         fit answer
===========================  ===  ==============  ===================================

``NUM_PORTS`` is the only parameter (16 in the full build). The list RAMs
are two ``vhq_ram_1r1w`` of ``NUM_PORTS`` x 256 rows of 40 bits, one for each
physical list, with SECDED on every row. They clear themselves after reset
in ``NUM_PORTS`` x 256 cycles, and list accesses wait until then.

1.3 Lists and takeover
======================

A list entry holds the gate states in bits 7:0 (bit c open for class c) and
the interval in ns in bits 39:8. Entries run in order from entry 0. The
last entry (``LENGTH`` - 1) runs to the end of the cycle, and an entry that
reaches past the end of the cycle is cut there. An entry of interval 0 is
skipped.

A list is started by writing the shadow entries (table ``GATE_LIST``), the
base time, cycle time and length of the port (table ``GATE_PORT``), and
then the port's bit of ``GATE_CHANGE``. The takeover time is chosen as
follows.

* On a port that runs a list, the new list starts at the first cycle
  boundary of the running list at or after the base time.
* On a port without a list, or one that has stopped (1.8), the list starts
  at its base time. The base time must still be in the future when the
  walker takes the request, which it does once the base time is within the
  horizon of ``tod_ns``. Otherwise the request is refused.

``GATE_PENDING`` is set from the request until the wire time of the port
reaches the takeover time. ``GATE_BANK`` then shows the new physical list,
``IRQ_STATUS.GATE_SWITCH`` is raised and the ``TAKE_TIME`` field of
``GATE_PORT`` holds the takeover time. While a change is pending, writes to
the port's shadow list and its ``GATE_PORT`` row fail with ``ERROR``,
because the walker may already be reading them. After the takeover the
shadow list holds the list that ran before, not a copy of the new one.

The walker decides on the boundary when it reaches it, which is up to the
horizon ahead of the time of day. A base time less than ``GATE_HORIZON`` ahead
of the request can therefore miss a boundary that the walker has already
passed and take over one cycle later, and ``TAKE_TIME`` gives the boundary
actually used. A request with a length of 0 or above 256, or a cycle time
of 0, is refused at once. A request for a port whose change is pending is
ignored.

1.4 Walker
==========

The walker visits the ports in turn, one port per cycle, in a round of
``max(NUM_PORTS + 1, 8)`` cycles (17 cycles, 40 ns at 425 MHz, in the full
build). The slot after the last port belongs to table reads. A visit reads
one entry and takes it through a five-stage pipeline, which finds the entry's
start and end at the wire and then files it in the window slots. The walker
therefore advances each list by at most one entry per round.

A visit files its entry unless one of the two limits below holds it, in
which case the next visit tries the same entry again.

* Horizon. An entry that starts more than ``GATE_HORIZON`` after ``tod_ns``
  waits. The horizon sets how far the walker runs ahead of time.
* Window slots. Every class has two slots, the current or next window and
  the one after it. An entry that would open a third window for any class
  waits until the first window of that class has closed. The slots are
  checked two stages before the decision, so a slot freed in those cycles
  is used at the next visit.

The walker keeps ahead of the wire time as long as the entries, taken over
any stretch of the horizon, last longer on average than one round. Entries
shorter than a round are walked correctly, and a run of them only uses up
the lead that the walker had. When the walker reaches an entry after its
end has passed at the wire, it sets the port's bit of ``GATE_LATE`` and
logs one ``GATE_LATE`` record. A late walker can only miss openings: a gate
never opens outside a window of the list, and a known close is never later
than the list's close. The walker catches up when the list allows it. A list
whose entries are all shorter than a round (for example 256 entries of 1 ns)
stays late, and its gates open only for windows the walker reaches in time.

A forward step of ``tod_ns`` by 2^16 ns or more between two cycles is found
on all 64 bits. Each running list is then moved forward by the largest
multiple of its cycle time that the step holds. The list stays on its own
grid of cycle boundaries, and the windows it has filed move with it, so the
window that the step lands in is kept as the list gives it. Every port has
its own ``vhq_gate_resync`` for the move, which finds the remainder of the
step by the cycle time. It loads the top bits of the step below the width of
the cycle time at once and takes the rest four bits per cycle, as two
cascaded steps of two bits, each compared with one, two and three cycle
times in parallel. The gates, lead announcements and windows of the port
read closed from the step until the move, while ``gate_port_hold`` is high,
and the walker's visits to the port stay void for five cycles after it. A
second step before the move is added to the first.

After the move the port is shut (``gate_port_shut``) until N cycles after
the step. The open mask stays closed, while the windows and lead
announcements follow the moved list and ``gate_port_preview`` shows the
classes whose window holds the wire time. The shut lasts floor(k / 2)
cycles, where k = ceil((b(S) - b(C) + 1) / 2) is the number of two-bit
steps of the move, so the gates open at the same cycle as with a move of
two bits per cycle.

For a step of S ns and a cycle time of C ns the gates follow the list again

N = 8 + ceil((b(S) - b(C) + 1) / 2)

cycles after the first cycle in which ``tod_ns`` shows the new time, where
b(x) is the number of bits of x. The second term is 0 where b(S) is less
than b(C), and N is at most 40. The test ``gate_tod_step`` checks the gates
from exactly N cycles after each step, and the preview and the closed gates
in the shut cycles before it (``make run-gate_tod_step.1``). The values of N
and of the shut for a cycle time of 9,700 ns or 10,000 ns (b(C) = 14) are
given below.

=================  ====  ========  ===========
Step               b(S)  N         Shut cycles
=================  ====  ========  ===========
1,000,988 ns       20    12        2
3 ms               22    13        2
2,500,000,964 ns   32    18        5
2^64 - 1 ns        64    34        13
=================  ====  ========  ===========

The walker keeps the windows of at least one cycle ahead of the wire time
when every class opens at most once a cycle and the horizon is longer than
the cycle time, so the window that holds the new time is among those moved.
Otherwise the walker files the missing entries after the move as when it
falls behind, and does not report them as ``GATE_LATE``.

A list whose cycle has not started keeps its position and its windows. So
does a port whose change the walker has decided, while its takeover time is
still ahead of the new time. A decided change whose takeover time the step
passed is taken at once, on the grid of its takeover time. The windows of
its port are cleared, because they hold both lists, and its gates open again
as the walker files the new list. A change that the walker has not decided
takes over at the first cycle boundary that the walker reaches after the
move. A smaller step leaves the windows in place, and the walker catches up
as after falling behind.

The port stage keeps its heads through the move (Section 1.7). Once the
port is shut it takes the preview as open, so a head whose class the step
lands in is checked for fit during the shut and decided as soon as the gates
open. The check takes 6 cycles, its pass is used in the next cycle, and a
command leaves 3 or 4 cycles after its decision. A head already in the
landing class therefore starts within N + 8 cycles with 5 shut cycles or
more, which steps with b(S) - b(C) of 18 or more give. A step that lands in
another class than the head's also needs a reselect, which takes about 14
cycles from its issue to the new candidate, and a shorter step leaves too
few shut cycles to check the head before the gates open.

The top-level test runs a 10 µs list, class 3 open for 4 µs and then class 0
for 6 µs, on a 1 Gb/s and a 25 Gb/s port, with steps of 1,000,988 ns and
2,500,000,964 ns that land the wire time 1 µs into a class 3 window. The
results are listed below (``make run-top_tod_step_gate.1`` and ``.2``).

====================================  ====================  ==========
Case                                  Result                Target
====================================  ====================  ==========
Class 3 window that the 2.5 s step    25 cycles after the   26 cycles
lands in, first command of the        step, both seeds      (N + 8)
25 Gb/s port, head of class 3
The same window on the 1 Gb/s port,   31 cycles after the   26 cycles
head of class 0 at the step           step, both seeds      (N + 8)
Stepped start owed after the 1 ms     none, both seeds      20 cycles
step                                                        (N + 8)
Other owed openings of both ports     one of the 25 Gb/s    8 cycles
                                      port in each seed,
                                      18 and 10 cycles,
                                      the rest within 8
Commands from decisions taken while   0                     at most 1
the gates are closed after a step
``GATE_OPEN`` samples against the     no mismatch           exact
list
====================================  ====================  ==========

The 1 Gb/s case misses its target, and the test stays listed as failing.
The group's head there is of class 0 when the step comes, because its class
3 backlog is still being refilled. The reselect issued during the move
brings the class 3 head in the cycle in which the gates open, so its fit
check follows the opening. The late opening is a class 3 opening of the
25 Gb/s port, where class 0, which has strict priority, closes at the
instant class 3 opens and the group leaves its class 0 head only when a
head of class 0 is refused.

1.5 Windows, open mask and lead
===============================

A window of a class is one run of consecutive entries in which the class is
open, also across a cycle boundary or a takeover. Its open time is known as
soon as the walker files its first entry. Its close time is known once the
walker has filed the entry that closes the class. Until then the slot holds
the end of the last filed entry, which is earlier than the real close.

The outputs are registered, and those of a clock edge reflect ``tod_ns`` and
the active bank's ``TX_LATENCY_NS`` as sampled two edges before. The lead
window takes ``TX_LATENCY_NS`` one edge earlier still. For each port and class
the outputs are formed as follows.

========================  ==================================================
Output                    Value
========================  ==================================================
``gate_port_open``        the wire time lies in a filed window
``gate_port_lead``        the class is closed and its next filed window
                          opens within ``GATE_LEAD`` ns of the wire time
``gate_port_open_time``   open time of the window in use (the open window,
                          or the next one while the class is closed)
``gate_port_close_time``  close time of that window, or the end of the last
                          filed entry while its close is not known
========================  ==================================================

A port without a list has every gate open and announces nothing, and
``gate_port_gated`` is low. When a port takes its first list, every class
has an open window from that moment to the base time, so a frame that would
cross the start of the list is caught by the fit check.

1.6 Fit check
=============

A gated frame may start only if its wire occupancy ends before its class
closes, as the reference document "A gate can switch on time while a
previous frame is still on the wire" shows in its section "A 15 µs guard
band has different margins at 1 Gb/s and 100 Mb/s". The occupancy is the
frame length plus 8 bytes of preamble and 12 of gap, at the port's active
rate. The frame reaches the wire at ``now + TX_LATENCY_NS``. If its class is
closed then, the frame is taken to start at the opening of the next window.
The frame fits when

``(close - start) x 1000 >= (length + 20) x byte_ps``

where ``start`` is the later of the wire time and the window's open time,
``close`` is the window's close time (both in ns) and ``byte_ps`` is the
byte time in ps (80,000, 8,000, 800 or 320). A frame that ends exactly at the
close fits. A frame on a port without a list always fits, and a frame of a
class with no filed window never does.

The request and answer signals are listed below. An answer comes exactly 6
cycles after its request, and a request can be made in every cycle. The
window is sampled in the cycle of the request.

==========================  ===  =======  ======================================
Signal                      Dir  Width    Meaning
==========================  ===  =======  ======================================
``port_gate_fit_valid``     in   1        request
``port_gate_fit_port``      in   4        port
``port_gate_fit_class``     in   3        class of the head
``port_gate_fit_length``    in   14       head length in bytes
``port_gate_fit_rate``      in   2        active rate of the port
``port_gate_fit_latency``   in   16       ``TX_LATENCY_NS`` of the port
``port_gate_fit_now``       in   32       ``tod_ns`` of the decision, low bits
``gate_port_fit_valid``     out  1        answer
``gate_port_fit``           out  1        the frame fits
``gate_port_fit_port``      out  4        port of the request
``gate_port_fit_class``     out  3        class of the request
==========================  ===  =======  ======================================

The pipeline takes the window and forms the wire time and the byte count in
stage 1, the frame start and two partial products in stage 2, the slack and
the product in stage 3, the clamped slack and the wire time in ps in stage 4,
the two sides of the compare in stage 5 and the answer in stage 6. Slack
above 2^21 ns is clamped, which is longer than any frame at 100 Mb/s.

The worked example of the reference document gives the results below
(``make run-gate_fit_example.1``). A 1,522-byte frame takes 12,336 bit times
on the wire.

===============  ========  ======================  ==========================
Window           Rate      Answer                  Margin
===============  ========  ======================  ==========================
15,000 ns        1 Gb/s    fits                    2,664 ns to spare
15,000 ns        100 Mb/s  refused                 108,360 ns short
12,336 ns        1 Gb/s    fits                    ends at the close
12,335 ns        1 Gb/s    refused                 1 ns short
===============  ========  ======================  ==========================

1.7 Integration
===============

The port stage takes the open mask, the lead announcement, the windows and
the fit check of the unit, and acts on them as described in Group and port
stage, Sections 1.7 and 1.8. The port stage is built as follows.

1. A class is allowed on a port while its PFC pause is low and its gate is
   open or announced within the lead (``gate_port_open``, ``gate_port_lead``,
   ``pfc_pause``). The heads, reselects and restores of the group structure
   therefore follow the coming mask during the lead. An open class gives way
   to a class in its lead once a 64-byte frame started 128 ns after the wire
   time would cross its close, so a head of a closing strict-priority class is
   moved to the opening class before the opening rather than after a refusal
   at the close. A port without a list has every gate open, as in the build
   without gates. While ``gate_port_hold`` is high the port keeps the classes
   it allowed before the step, so its heads stay in place through the move. No
   fit check is asked for the port meanwhile, and the answer to a check that
   was in flight when the hold began neither passes nor blocks. While
   ``gate_port_shut`` is high the port takes ``gate_port_preview`` as its open
   mask and asks its checks, but decides nothing and issues no armed command.
2. Every candidate of a port that runs a list, whose class is open, needs a
   passed fit check before it can be decided, made with the port's active
   rate and transmit latency, so a rate change takes effect at the next
   check (design review DR-07). The request carries ``tod_ns`` plus 64 ns,
   and the answer holds while ``tod_ns`` has moved less than 32 ns since the
   request. Such a port is decided only when its wire is free, without its
   lead window, so the frame never starts later than the time that was
   checked. The port keeps a window-room check of a ``LEN_MAX`` frame in the
   class of its candidate, renewed every 12 ns. While it passes, every head
   of the class is decided on it, so the check stays out of the head-choice
   loop inside a long window. Near the close each head is checked with its
   own length. At 1 Gb/s and 100 Mb/s, where no room check is kept, the
   candidate is also checked once while the wire is busy, and so is one at
   10 and 25 Gb/s once the room check of its class is refused. A frame refused
   for that start is refused for any later one, so the refusal blocks the
   head at once, and a head that can no longer end before its close leaves
   the choice while the wire is still busy, in time for its group to arm
   the next opening.
3. A candidate whose class is in its lead arms the port (design review
   DR-09). Its check is asked with ``gate_port_open_time`` of the class as the
   time of day and 64 ns as the latency, so the frame is checked for a start
   64 ns after the opening at the active rate. A passed check locks the group
   and holds the command without any other effect. The decision is taken
   10 ns before the opening less ``TX_LATENCY_NS``, ahead of every other
   decision. A command whose class is paused, or whose port is XOFF when it
   is due, is withdrawn at once by unlocking its group, and the group
   reselects into another class (design review DR-24). A command kept from
   issuing for 56 ns by a busy wire, or whose window, rate or latency
   changes, is withdrawn too.
4. A refused head blocks its class in its own group until
   ``gate_port_open_time`` or ``gate_port_close_time`` of the class changes.
   Its group leaves the choice, a reselect excludes the class, and the port's
   paced wire time is not held by the blocked head (second review R2-1).
   Other groups of the port keep the class, and their heads that fit are
   decided in the window. No ``GATE_FIT`` record is logged, because a
   refusal at the close is part of normal operation.

Armed commands issue one per cycle. The port stage loads an armed decision
into its decision register in the cycle in which the one before is taken,
the class selector buffers up to eight of their served records, and the
queue table issues armed decisions in event-lane cycles as well as
decision-lane ones. When several ports open at one instant, the k-th of them
starts about k - 1 cycles after the first, in the order of their paced wire
times. An armed decision takes the scrubber's turn of the event lane, and the
queue table grants no enqueue while an armed decision waits, so enqueues and
scrubbing hold an opening back by at most one cycle (Queue table, Section
1.2). The shaper takes the charges of sixteen ports opening together without
holding their decisions back (Shaper, Section 1.3).

The use case 3 results through the top level are listed below. The target
for the start after an opening is 8 cycles (18.8 ns), and one cycle more
for each port beyond the sixth that opens at the same instant.

====================================  ===================================  ========================================
Case                                  Result                               Make target
====================================  ===================================  ========================================
1,522-byte frame, 15 µs window,       sent by an armed command, 3 ns       ``make run-top_uc3_gate_fit.1``
1 Gb/s, 2 µs lead                     (1.3 cycles) after the opening
The same frame at 100 Mb/s            refused in every window, 0 sent      ``make run-top_uc3_gate_fit.1``
Gated frames crossing their close     none of 2                            ``make run-top_uc3_gate_fit.1``
Six 10 Gb/s ports opening together,   15, 13, 11, 12, 6 and 12 ns on       ``make run-top_uc3_six_ports.1``
latest first start of each port       ports 0 to 5
Six 25 Gb/s ports opening together    8 cycles at worst over 144 starts,   ``make run-top_gate_six_enqueues.1``
under enqueues at full rate, first    target 8 cycles
command of each class
Class 3 opening as class 0, of        3 cycles at worst over 20 and 22     ``make run-top_tod_step_gate.1``
strict priority, closes, 25 Gb/s,     timed openings of either class       and ``.2``
frames of 64 to 200 bytes             (seeds 1 and 2)
Classes 2 and 3 opening as classes    4 cycles at worst over 139 timed     ``make run-top_tod_step_gate_lists.1``
0 and 1 close, four ports, lists of   openings of the four ports
9,700, 12,345 and 7,777 ns
Classes 2 and 3 opening as strict     4 cycles at worst over 320 openings  ``make run-top_gate_sp_close.1``
classes 0 and 1 close, four ports at  on each seed                         and ``.2``
25 and 10 Gb/s, both group modes
Sixteen 25 Gb/s ports opening         7,610 charges for 7,610 decisions    ``make run-top_gate_sixteen_charge.1``
together, shaper charges
Sixteen 10 Gb/s ports opening         2, 4, 7, 9, 11, 14, 16, 19, 21,      ``make run-top_uc3_sixteen_ports.1``
together, k-th start after the        23, 26, 28, 30, 33, 35 and 37 ns,
opening, worst of three openings      fails (below)
Armed class paused 300 ns before      the other class served 4 ns after    ``make run-top_gate_dr24_armed_paused.1``
the opening, backlog in a class       the opening at worst, in 4 turns
opening with it (DR-24)
PFC pauses on the gated class and     passes, no gated frame crosses its   ``make run-top_uc3_pfc_gate.1``
a rate commit 8 ns before an          close and every owed start is made
opening
====================================  ===================================  ========================================

Both step tests still fail on their starts after a time step (Section 1.4),
which these rows leave out.

Every sixteen-port start lies within the test's bound for its rank, but in
one opening only 13 of the 16 owed starts had been made 16 cycles after it,
where the bound of the fourteenth is 16 cycles, by the reference model's
count. The test stays listed as failing.

1.8 Errors and interrupts
=========================

The unit reports on source ``GATE`` (8). ``INDEX`` holds the port in bits
11:8 and the list entry in bits 7:0, and ``RAM`` is 0 for a list row and 1
for a ``GATE_PORT`` row. The records are listed below.

=====  ====================  =====  =====================================  ===========
Cause  Name                  RAM    Event                                  Interrupt
=====  ====================  =====  =====================================  ===========
5      ``RAM_CORRECTED``     0      the walker corrected a list row        none
21     ``GATE_LIST``         0      a running list row could not be        ``GATE_ERROR``
                                    corrected, and the port stopped
21     ``GATE_LIST``         1      a change request was refused           ``GATE_ERROR``
23     ``GATE_LATE``         0      the walker fell behind the wire time   ``GATE_ERROR``
=====  ====================  =====  =====================================  ===========

A port that stops on an uncorrectable row closes every gate of the port and
sets its bit of ``GATE_HALTED``. It stays closed until a new list takes
over, which is requested as for a port without a list. One record is
reported per cycle. A refused request waits in a holding register while the
walker reports, and a second refused request in that time is not reported.
Cause 22 (``GATE_FIT``) is left to the port stage.

1.9 Verification
================

The unit testbench (``dv/gate``) runs the unit with four ports against its
own model of the schedule, which computes the gate states, windows and fit
answers from the lists and takeover rules of this datasheet. Every cycle it
checks each port and class: the open mask exactly, every known close and
next opening exactly, a close not yet known as never later than the model's,
and each lead announcement. Random fit requests are checked to never admit a
frame that crosses its close, and to match the model exactly when the window
was known. On a port that has stopped or runs a late list only the first of
these holds, and the testbench checks only that a gate never opens outside a
window of the list. The checker ``vhq_gate_chk`` holds the fit rule as
concurrent SVA, and SymbiYosys proves the same rule on ``vhq_gate_fit`` with
two ports by k-induction at depth 8 (``make formal``, proof
``gate/fit_rule``, 84 s on an idle machine, 488 s on a loaded one).

The tests are listed below with their results (``make test ONLY=gate`` and
``make run-top_gate_swap_traffic.1``).

=========================  ===============================================  ======
Test                       Case                                             Result
=========================  ===============================================  ======
``gate_walk``              random lists of 1 to 12 entries on four ports,   pass
                           cut and stretched cycles, many cycles each
``gate_swap``              three rounds of takeovers per port while the     pass
                           lists run, refused shadow writes, running list
                           readback
``gate_fit_example``       the worked example at both rates and the exact   pass
                           edge
``gate_min_interval``      1 ns and 0 ns entries among 700 ns ones, and a   pass
                           list of 256 entries of 1 ns that sets
                           ``GATE_LATE``
``gate_halt``              an uncorrectable row stops its port, a           pass
                           corrected one does not, and a new list restarts
                           the port
``gate_far_base``          the time of day crossing 2^32 ns, a base time    pass
                           2^33 ns ahead, a list taken only within the
                           horizon
``gate_reset``             reset while lists run and fits are asked, an     pass
                           access in the first cycle after it, new lists
``gate_tod_step``          forward steps of ``tod_ns`` from 70 µs to        pass
                           2^33 ns, two within one move, a decided change
                           passed by a step, gates exact from N cycles
                           after each step
``gate_regs``              registers, strobes, unmapped words, refused      pass
                           requests, table limits
``gate_top_regs``          registers and tables through the top level       pass
``gate_absent``            the build without gates: every gate word         pass
                           unmapped, tables 18 to 20 fail, nets idle
``top_gate_swap_traffic``  four ports take lists and replace them at base   pass
                           times under traffic, no frame is lost or sent
                           twice, and the open mask follows the new lists
=========================  ===============================================  ======

The mutant rows of the unit are caught by
``gate_walk`` (the walker reading only idle ports) and ``gate_far_base`` (the
low half of the horizon compare).

The unit was synthesized alone at full size with ``make synth-unit
UNIT=vhq_gate FLIST=rtl/vhq_gate.f``, with the results below. The area
includes the 64 register-file macros of the lists (17,612 µm²).
``TRADEOFF=3`` added to the same target gives the shortest period.

=====================  ==============================================
Figure                 Value
=====================  ==============================================
Clock period           2,353 ps
Slack, estimate        +14.2 ps, from a list RAM read to the entry end
                       of walker stage B
Slack, netlist         +99.6 ps, from the window's time of day to the
                       lead end
Shortest period        1,134 ps
Cells                  163,111
Registers              35,522
Area                   44,664 µm²
=====================  ==============================================

The sums behind the time of day (wire time, lead end and the wire time of a
fit request) are split into halves, with the high half summed with and
without the low carry, because a single 32-bit carry chain behind a register
that reaches every port missed the netlist clock. The entry times and next
cycle ends of walker stage D are split in the same way, and the window-slot
check, which selects the visited port's slots, is made in stage C, because
stage D missed by 211 ps in the full build (Timing, Section 3). Stage D
then holds only the split sums. The walker's late check takes the wire time
by a one-hot port register and splits its compare the same way.

After these changes the unit was synthesized at reduced size with ``make
synth-unit UNIT=vhq_gate FLIST=rtl/vhq_gate.f PARAMS="NUM_PORTS=8"``, with
the results below. The full-size unit and the full build have not been
synthesized since, and the unit has not been placed and routed.

=====================  ==============================================
Figure                 Value
=====================  ==============================================
Clock period           2,353 ps
Slack, estimate        +10.1 ps, from a list RAM read to walker
                       stage B
Slack, netlist         +123.4 ps, on the same path
Slack of stage D       +933 ps on the netlist (``visit_d_q``)
Cells                  87,559
Registers              18,991
Area                   23,230 µm²
=====================  ==============================================
