.. ============================================================================
.. microarchitecture.rst
.. Unit boundaries, streams and lane timing
.. ============================================================================

=====================
1 Microarchitecture
=====================

1.1 Units and streams
=====================

The scheduler is a chain of units joined by valid/ready streams whose payloads
are the packed structs of ``vhq_pkg``. A transfer happens in a cycle where both
valid and ready are high. A producer holds its payload stable while valid is
high and ready is low, and never lowers valid before the transfer. Stream
names follow ``source_destination_meaning``.

The table below lists the streams between units.

======================  ==============  ===========  ===========================================
Stream                  From            To           Payload and meaning
======================  ==============  ===========  ===========================================
``port_qtab_decide``    vhq_port        vhq_qtab     ``decide_t``, serve the group's committed
                                                     head
``qtab_csel_event``     vhq_qtab        vhq_csel     ``sub_event_t``, served row view or
                                                     activation
``qtab_csel_look``      vhq_qtab        vhq_csel     ``look_fill_t``, frame enqueued
                                                     behind a lone head, no handshake
``port_csel_reselect``  vhq_port        vhq_csel     ``reselect_t``, re-head a blocked
                                                     subscriber
``csel_dwrr_head``      vhq_csel        vhq_dwrr     ``sub_head_t``, subscriber head and stamps
``dwrr_port_head``      vhq_dwrr        vhq_port     ``group_head_t``, group head and lock
                                                     release
``csel_port_backlog``   vhq_csel        vhq_port     group, class and direction of a class
                                                     backlog change (valid only, always taken)
======================  ==============  ===========  ===========================================

Every unit with state RAMs drives ``<unit>_init_done`` high once its RAM
wrappers have cleared their rows after reset. The top ANDs these into
``init_done``. Until then no enqueue is accepted, so no stream carries traffic.

Every unit reports errors on ``<unit>_errlog_valid`` with an ``err_rec_t``.
A record is taken in the cycle it is valid (no ready). The error log keeps a
one-entry holding register per source and counts a record that arrives while
the register is still full as an overflow.

RAM-backed registers are reached through an indirect request
(``csr_<unit>_ind_valid`` with ``ind_req_t``, a one-cycle pulse) and a response
(``<unit>_csr_ind_valid`` with ``ind_rsp_t``, a one-cycle pulse). The register file
has at most one access open. ``vhq_ind_route`` in the top sends each unit one
request at a time and returns the access's tag with each answer.

1.2 Lanes
=========

``lane_event`` is a register in the top that toggles every cycle from reset.
It is low in decision-lane cycles and high in event-lane cycles. Units that
alternate their RAM ports between the lanes use it directly, so every unit
agrees on the phase.

1.3 Decision and update pass
============================

A decision and its update pass move through the units as below. The group
stays locked in ``vhq_port`` from the cycle it is chosen until
``dwrr_port_head`` returns a record of kind ``GROUP_EV_SERVED`` for it.

1. ``vhq_port`` chooses the port and group and sends ``port_qtab_decide``
   with the group's committed head and the active configuration bank.
2. ``vhq_qtab`` allocates a tracker entry, issues the dequeue command, pops
   the head slot and updates the counts, then sends ``qtab_csel_event`` of
   kind ``SUB_EV_SERVED`` with the subscriber's eight queues as they stand
   after the pop.
3. ``vhq_csel`` re-stamps the served class, advances the subscriber virtual
   time, chooses the next subscriber head and computes the subscriber
   stamps, then sends ``csel_dwrr_head`` of kind ``SUB_EV_SERVED``. The head
   is invalid when the subscriber has no valid head left.
4. ``vhq_dwrr`` charges the served length, keeps or rotates the subscriber
   and sends ``dwrr_port_head`` of kind ``GROUP_EV_SERVED`` with the group's
   next committed head (invalid when the group is now idle).
5. ``vhq_port`` re-stamps the group and releases the lock.

An activation runs the same way from the event lane: ``vhq_qtab`` sends
``SUB_EV_ACTIVATE`` when a queue's head slot becomes valid while the queue was
not announced. ``vhq_csel`` stamps the class and, when the subscriber had no
committed head, chooses one and sends ``SUB_EV_ACTIVATE``. ``vhq_dwrr`` appends
the subscriber and, when the group had no head, sends ``GROUP_EV_ACTIVATE``.

A ``SUB_EV_RESELECT`` whose head is invalid removes the subscriber from its
DWRR group and drops its deficit. The class selector restores it later with
``SUB_EV_ACTIVATE``.

Shaping reaches the group structures through the same stream. A
``SUB_EV_SERVED`` or ``SUB_EV_ACTIVATE`` record with ``shaped`` set names a
subscriber that the shaper has filed on its timing wheel: the structure keeps
it out (a DWRR subscriber keeps its deficit) and chooses the group's next head
without it. The class selector brings it back with ``SUB_EV_ACTIVATE`` in the
tier of its return. ``SUB_EV_REKEY`` moves a subscriber held in the excess
tier to the committed tier (a move between the group's two wheels, or a delete
through the child-to-slot map and an insert) and is dropped for a subscriber
that is not held in the excess tier. ``head.tier`` of every record is the tier
that the shaper gave the subscriber's last charge.

Records of one group leave each unit in the order they entered it. The lock
makes sure that at most one ``SERVED`` record per group is in the chain.

1.4 Configuration
=================

``vhq_reconf`` holds the configuration banks. Each operation carries
``cfg_bank``, captured by ``vhq_port`` when it issues a decision, or by
``vhq_csel`` from ``active_bank`` when it starts an activation. Readers pass the
bank with the row address:

* the subscriber table, read by ``vhq_csel`` through a one-cycle-latency port
  (``csel_reconf_subcfg_rd_en``, ``_bank``, ``_sub``; data in
  ``reconf_csel_subcfg`` the next cycle);
* the group table, read by ``vhq_port`` the same way (``port_reconf_grpcfg_*``);
* the class profiles and port configuration, driven for both banks as flat
  arrays (``reconf_class_profile[bank][profile]``, ``reconf_port_cfg[bank][port]``).

After a commit swaps the banks, ``vhq_reconf`` waits until ``vhq_port`` reports
no operation in flight on the old bank (``port_reconf_bank_busy[bank]``) before
it copies the new active bank into the new shadow.

2 Unit ports
============

The module headers below are the contract between units. Parameters use the
top's names. ``NUM_GROUPS`` is ``NUM_PORTS * GROUPS_PER_PORT``. Every module
also has ``input logic clk`` and ``input logic rst_n`` (the synchronized reset)
first, which are left out below.

2.1 Queue table
---------------

.. code-block:: systemverilog

   module vhq_qtab
     import vhq_pkg::*;
   #(
     parameter int unsigned NUM_SUBS = 2048
   ) (
     input  logic                 lane_event,
     input  logic                 init_done,            // block-wide
     output logic                 qtab_init_done,
     // enqueue
     input  logic                 enq_valid,
     output logic                 enq_ready,
     input  enq_t                 enq,
     // queue-manager response
     input  logic                 rsp_valid,
     input  qm_rsp_t              rsp,
     // dequeue command
     output logic                 deq_valid,
     input  logic                 deq_ready,
     output deq_cmd_t             deq,
     // decisions
     input  logic                 port_qtab_decide_valid,
     output logic                 port_qtab_decide_ready,
     input  decide_t              port_qtab_decide,
     // class selector
     output logic                 qtab_csel_event_valid,
     input  logic                 qtab_csel_event_ready,
     output sub_event_t           qtab_csel_event,
     // registers
     input  logic [LEN_W-1:0]     reconcile_length,
     input  logic [CYCLES_W-1:0]  rsp_timeout_cycles,
     // scrubber access, one event slot in eight
     input  logic                 integ_qtab_scrub_valid,
     output logic                 integ_qtab_scrub_ready,
     input  logic [SUB_W-1:0]     integ_qtab_scrub_row,
     // indirect access (TBL_COUNTS, TBL_HEAD_CACHE, TBL_BACKLOG, TBL_TRACKER)
     input  logic                 csr_qtab_ind_valid,
     input  ind_req_t             csr_qtab_ind,
     output logic                 qtab_csr_ind_valid,
     output ind_rsp_t             qtab_csr_ind,
     // errors
     output logic                 qtab_errlog_valid,
     output err_rec_t             qtab_errlog_rec
   );

2.2 Class selector
------------------

.. code-block:: systemverilog

   module vhq_csel
     import vhq_pkg::*;
   #(
     parameter int unsigned NUM_SUBS  = 2048,
     parameter int unsigned NUM_PORTS = 16
   ) (
     input  logic                                   lane_event,
     output logic                                   csel_init_done,
     input  logic                                   active_bank,
     // queue table
     input  logic                                   qtab_csel_event_valid,
     output logic                                   qtab_csel_event_ready,
     input  sub_event_t                             qtab_csel_event,
     input  queue_ahead_t [CLASSES-1:0]             qtab_csel_ahead,
     input  logic                                   qtab_csel_look_valid,
     input  look_fill_t                             qtab_csel_look,
     // served records of the head-choice loop
     input  logic                                   port_csel_serve_valid,
     output logic                                   port_csel_serve_ready,
     input  decide_t                                port_csel_serve,
     // reselects from the port stage
     input  logic                                   port_csel_reselect_valid,
     output logic                                   port_csel_reselect_ready,
     input  reselect_t                              port_csel_reselect,
     // allowed classes per port (gate open and not paused)
     input  logic [NUM_PORTS-1:0][CLASSES-1:0]      port_csel_allowed,
     // configuration
     output logic                                   csel_reconf_subcfg_rd_en,
     output logic                                   csel_reconf_subcfg_bank,
     output logic [SUB_W-1:0]                       csel_reconf_subcfg_sub,
     input  sub_cfg_t                               reconf_csel_subcfg,
     input  class_profile_t [1:0][CLASS_PROFILES-1:0] reconf_class_profile,
     // group structure
     output logic                                   csel_dwrr_head_valid,
     input  logic                                   csel_dwrr_head_ready,
     output sub_head_t                              csel_dwrr_head,
     // class backlog changes
     output logic                                   csel_port_backlog_valid,
     output logic [GROUP_W-1:0]                     csel_port_backlog_group,
     output logic [CLASS_W-1:0]                     csel_port_backlog_cls,
     output logic                                   csel_port_backlog_up,
     // indirect access (TBL_CLASS_ROW)
     input  logic                                   csr_csel_ind_valid,
     input  ind_req_t                               csr_csel_ind,
     output logic                                   csel_csr_ind_valid,
     output ind_rsp_t                               csel_csr_ind,
     // committed returns applied without a re-key record
     output logic [REKEY_COUNT_W-1:0]               csel_csr_rekeys,
     // errors
     output logic                                   csel_errlog_valid,
     output err_rec_t                               csel_errlog_rec
   );

``vhq_tstamp`` is the shared stamp pipeline used inside ``vhq_csel`` and
``vhq_port``: ``finish = start + (length * recip_weight) >> RECIP_FRAC_W`` in two
stages, with a valid bit and a payload that travels alongside.

2.3 DWRR engine
---------------

.. code-block:: systemverilog

   module vhq_dwrr
     import vhq_pkg::*;
   #(
     parameter int unsigned NUM_SUBS   = 2048,
     parameter int unsigned NUM_GROUPS = 256
   ) (
     output logic          dwrr_init_done,
     input  logic          csel_dwrr_head_valid,
     output logic          csel_dwrr_head_ready,
     input  sub_head_t     csel_dwrr_head,
     output logic          dwrr_port_head_valid,
     input  logic          dwrr_port_head_ready,
     output group_head_t   dwrr_port_head,
     // indirect access (TBL_RING)
     input  logic          csr_dwrr_ind_valid,
     input  ind_req_t      csr_dwrr_ind,
     output logic          dwrr_csr_ind_valid,
     output ind_rsp_t      dwrr_csr_ind,
     // errors
     output logic          dwrr_errlog_valid,
     output err_rec_t      dwrr_errlog_rec
   );

``quantum_recip`` carries ``floor((2^24 - 1) / quantum)`` for a quantum from 1
to 65,535. A quantum of zero is taken as one byte.

2.4 Group and port stage
------------------------

.. code-block:: systemverilog

   module vhq_port
     import vhq_pkg::*;
   #(
     parameter int unsigned NUM_PORTS       = 16,
     parameter int unsigned GROUPS_PER_PORT = 16,
     parameter int unsigned GATES_EN        = 1
   ) (
     input  logic                                 sched_enable,
     input  logic                                 active_bank,
     input  logic [TOD_W-1:0]                     tod_ns,
     input  logic [NUM_PORTS-1:0]                 port_xoff,
     input  logic [NUM_PORTS-1:0][CLASSES-1:0]    pfc_pause,
     // decisions, to the class selector and the queue table
     output logic                                 port_csel_serve_valid,
     input  logic                                 port_csel_serve_ready,
     output decide_t                              port_csel_serve,
     output logic                                 port_qtab_decide_valid,
     input  logic                                 port_qtab_decide_ready,
     output decide_t                              port_qtab_decide,
     // reselects
     output logic                                 port_csel_reselect_valid,
     input  logic                                 port_csel_reselect_ready,
     output reselect_t                            port_csel_reselect,
     output logic [NUM_PORTS-1:0][CLASSES-1:0]    port_csel_allowed,
     // group heads
     input  logic                                 dwrr_port_head_valid,
     output logic                                 dwrr_port_head_ready,
     input  group_head_t                          dwrr_port_head,
     // class backlog changes
     input  logic                                 csel_port_backlog_valid,
     input  logic [GROUP_W-1:0]                   csel_port_backlog_group,
     input  logic [CLASS_W-1:0]                   csel_port_backlog_cls,
     input  logic                                 csel_port_backlog_up,
     // configuration
     output logic                                 port_reconf_grpcfg_rd_en,
     output logic                                 port_reconf_grpcfg_bank,
     output logic [GROUP_W-1:0]                   port_reconf_grpcfg_group,
     input  group_cfg_t                           reconf_port_grpcfg,
     input  port_cfg_t [1:0][NUM_PORTS-1:0]       reconf_port_cfg,
     output logic [1:0]                           port_reconf_bank_busy,
     // indirect access (TBL_GROUP_STATE)
     input  logic                                 csr_port_ind_valid,
     input  ind_req_t                             csr_port_ind,
     output logic                                 port_csr_ind_valid,
     output ind_rsp_t                             port_csr_ind,
     // errors
     output logic                                 port_errlog_valid,
     output err_rec_t                             port_errlog_rec
   );

2.5 Registers, error log and configuration banks
------------------------------------------------

.. code-block:: systemverilog

   module vhq_csr
     import vhq_pkg::*;
   (
     // AXI4-Lite slave
     input  logic                   s_axi_awvalid,
     output logic                   s_axi_awready,
     input  logic [AXI_ADDR_W-1:0]  s_axi_awaddr,
     input  logic                   s_axi_wvalid,
     output logic                   s_axi_wready,
     input  logic [AXI_DATA_W-1:0]  s_axi_wdata,
     input  logic [3:0]             s_axi_wstrb,
     output logic                   s_axi_bvalid,
     input  logic                   s_axi_bready,
     output logic [1:0]             s_axi_bresp,
     input  logic                   s_axi_arvalid,
     output logic                   s_axi_arready,
     input  logic [AXI_ADDR_W-1:0]  s_axi_araddr,
     output logic                   s_axi_rvalid,
     input  logic                   s_axi_rready,
     output logic [AXI_DATA_W-1:0]  s_axi_rdata,
     output logic [1:0]             s_axi_rresp,
     output logic                   irq,
     // block status
     input  logic                   init_done,
     output logic                   sched_enable,
     output logic [LEN_W-1:0]       reconcile_length,
     output logic [CYCLES_W-1:0]    rsp_timeout_cycles,
     // commit
     output logic                   csr_reconf_commit,
     input  logic                   reconf_csr_commit_busy,
     input  logic                   reconf_csr_commit_done,
     input  logic                   reconf_csr_commit_refused,
     input  logic                   active_bank,
     // indirect access, one request outstanding, routed by table
     output logic                   csr_ind_valid,
     output ind_req_t               csr_ind,
     input  logic                   ind_csr_valid,
     input  ind_rsp_t               ind_csr,
     // error log read side
     input  logic                   errlog_csr_valid,
     input  err_rec_t               errlog_csr_rec,
     input  logic [TOD_W-1:0]       errlog_csr_time,
     input  logic [15:0]            errlog_csr_count,
     input  logic [15:0]            errlog_csr_overflow,
     input  logic                   errlog_csr_irq_error,
     input  logic                   errlog_csr_irq_overflow,
     output logic                   csr_errlog_pop,
     output logic                   csr_errlog_clear_overflow
   );

``vhq_errlog`` takes ``ERR_SOURCES`` record inputs, stamps each with
``tod_ns`` and queues them in a FIFO read through ``vhq_csr``. ``vhq_reconf``
holds the four configuration tables in two banks of two copies each and
answers the indirect requests for tables ``TBL_SUB_CFG`` to
``TBL_PORT_CFG_ACT``. The top decodes ``csr_ind.table_id`` to one unit's
``*_ind_valid`` and ORs the responses.

3 Head-choice loop
==================

3.1 Design
----------

Heads of one group are chosen one after another, each from the state that
the previous service left, so a group alone on its port can be decided no
faster than the head-choice loop: from the decision of a head to the next
head of its group being in place at the port. The loop is built to close in
9 cycles, so one backlogged group, or one backlogged subscriber alone in its
group, holds a 25 Gb/s port of 64-byte frames (one frame per 11.4 cycles).
The cycle budget is given in the timing document, section 2.

The loop applies the service. When a group is decided, the decision goes
straight to the class selector on ``port_csel_serve``. The class
selector charges the service to the subscriber and chooses its next head,
``vhq_dwrr`` (or the group's heap engine) charges the group and chooses the
group's next head, and ``vhq_port`` takes it as a ``GROUP_EV_SERVED`` record.
The group is locked from its decision until that record is taken, as before.

The queue table leaves the loop. It receives the same decision on
``port_qtab_decide``, issues the dequeue command, pops the head slot and
updates the counts as before, and its served record becomes a view: it tells
the class selector what the head cache holds behind every class head. The
class selector keeps the last view of every subscriber and takes the length
of a served class's next frame from it, so the loop never waits for the queue
table while the lengths are known in time (section 3.10).

Each unit therefore keeps ahead of the loop what its step needs, computed
without writing any scheduling state:

* the class selector, the lengths behind every class head (look-ahead);
* the DWRR engine, the ring candidate of every group, which is the entry that
  becomes the group's head when the head gives way;
* a heap engine, the root of its eligible heap and of its waiting heap with
  the waiting subtree bound.

Every service is applied by the loop record of its own decision, in decision
order, in the unit that owns the state, and the head it returns is the choice
made from that state. A group is never decided on a head that the loop has
not returned, so the order of each discipline is the order of the serial
update pass.

A successor promoted at the port ahead of the loop is not used, because the
port cannot see an activation that the class selector has already applied. A
class activated at V just before the served record reaches the class
selector starts at V, while in the order of a promoted successor it would
start at V + L. Its stamps would run ahead of the WF2Q+ order by up to one
frame, and the promoted head might not be the one that the class selector's
order chooses. The loop above takes no longer than a successor chain, since
each successor would be computed from the one before in the same steps.

The loop is connected at the top. As built, a lone group is decided every 16
cycles (``make run-top_turnaround_latency.1``): 6 in the class selector, 7 in
the DWRR engine and 3 in the port stage. Section 2 of the timing document
follows one decision cycle by cycle.

3.2 Passes and streams
----------------------

A decision now starts two passes. The loop pass runs on the streams below,
and the view pass runs from the queue table to the class selector.

======================  ========  ========  ===================  =============================
Stream                  From      To        Payload              Pass
======================  ========  ========  ===================  =============================
``port_csel_serve``     vhq_port  vhq_csel  ``decide_t``         loop, new
``csel_dwrr_head``      vhq_csel  vhq_dwrr  ``sub_head_t``       loop (``SUB_EV_SERVED``)
``dwrr_port_head``      vhq_dwrr  vhq_port  ``group_head_t``     loop (``GROUP_EV_SERVED``)
``port_qtab_decide``    vhq_port  vhq_qtab  ``decide_t``         view
``qtab_csel_event``     vhq_qtab  vhq_csel  ``sub_event_t``      view and activations
======================  ========  ========  ===================  =============================

Every record of ``qtab_csel_event`` comes with ``qtab_csel_ahead``, a
``queue_ahead_t`` for every class, valid with it (``sub_look_t`` holds the
two together). The table below gives the fields of ``queue_ahead_t``.

============  ======  ==========================================================
Field         Bits    Meaning
============  ======  ==========================================================
``head_seq``  2       frame number of the queue's head, modulo 4 (the
                      ``head_seq`` of the counts), after the decision's pop
``inflight``  3       dequeues of the queue in flight after the decision,
                      counted by the tracker in the cycle of the push
``ahead[i]``  3 x 15  ``head_slot_t`` of frame ``head_seq + 1 + i``, valid when
                      the queue holds that frame and its slot is filled
============  ======  ==========================================================

A view is sent for every decision, in decision order, and carries the
``queue_ahead_t`` of all eight classes read from the same head-cache row as
``view``. An activation carries the ``queue_ahead_t`` of its own class, whose
``head_seq`` is the frame number of the activated head. A view announces
nothing. Every queue that becomes visible is announced by an activation, with
one exception: the served class's next head, when the view finds it valid and
not held, is announced by the loop record of the same decision. The rules of
the queue-table datasheet for waiting and held heads apply to the served
class as before (a waiting head is announced by the fill that completes it, a
held queue by its first retirement).

The port sends ``port_csel_serve`` and ``port_qtab_decide`` from one decision
register. Each stream has its own valid, and the register is free for the
next decision when both have been taken. ``port_qtab_decide_valid`` is high
only in or after the cycle in which ``port_csel_serve`` is taken, so the view
of a decision never reaches the class selector before its served record.

3.3 Class selector
------------------

The class selector takes ``port_csel_serve`` into an input buffer of eight
records in the cycle it is offered, and ``port_csel_serve_ready`` is low only
while the buffer is full. A record leaves the buffer in a decision-lane cycle,
taking turns with reselects when both wait, or in an event-lane cycle that no
event operation claims. The oldest record whose subscriber has no operation
in stages 1 to 3 and that has no older record of its group in the buffer
leaves first, so a record never waits behind another group's, and a record
with nothing ahead of it passes straight to stage 0. The
buffer keeps a subscriber hazard and full parking slots off the port's
decision register. Held there, they would hold every later decision, and the
views that wait for the held record would hold the queue table's commands
through the class selector's FIFO.

Stage 1 takes the class row from the row write of stage 5, or from the write
of the cycle before, when that write is of its own subscriber. Two records of
one subscriber therefore enter stage 0 four cycles apart instead of six,
which shortens the wait of an activation behind a record of its own
subscriber.

The class selector takes a view from ``qtab_csel_event`` in any cycle, without
the class-row pipeline. A view waits while a served record of its group is in
stage 1 or about to enter stage 0, and the view of a buffered record waits
until that record has entered. ``qtab_csel_event_ready`` is low only then and
while an activation at the head of the stream waits for its event lane. It
keeps three new tables:

* the look-ahead RAM, one row per subscriber holding the ``queue_ahead_t`` of
  all eight classes from its last view, written by every view without a read
  (400 bits a row, with its own ECC);
* in the class row, the ``head_seq`` of every announced class (16 bits),
  set by an activation and advanced by one with every served record of the
  class;
* per group, the number of served records that have entered stage 0 and
  whose view has not been taken (two bits a group, in flops). The port makes
  sure that a record is taken no later than its view.

A served record reads the class row and the look-ahead row in the same cycle.
It may use the look-ahead only when the views of all earlier decisions of its
group have been taken, so the row holds the view of the subscriber's last
decision. For the served class ``c`` the frame behind the served head is then
``view.ahead[0]``. The record proceeds when ``view.head_seq[c]`` equals
``row.head_seq[c]``, that slot is valid and ``view.inflight[c]`` is at most 2,
so the queue has at most three dequeues in flight after this decision and is
not held. Class ``c`` keeps its announcement with the slot's length as its new
head, and the record is applied exactly as the served record of section 1.3
with that view of class ``c`` and the other classes as the row holds them.

Otherwise the record parks. A record that finds an earlier view of its group
missing waits until it is taken and then tries again. A record whose
look-ahead does not suffice waits for its own view, which is the next view of
its subscriber, and takes the status of class ``c`` from it: a valid head
keeps the class announced with that length, while a waiting, held or empty
queue drops the announcement and sends the backlog pulse, as a served record
does today. Up to four records wait in parking slots, and the input buffer
holds its records while all four are full. A view that wakes a record is
forwarded to it in the cycle it is written.

A served record runs through the existing pipeline (section 1.8 of the class
selector datasheet) and its ``csel_dwrr_head`` is valid six cycles after it
is taken, from the output register of the shaping stage. A record of a
subscriber with shaper profile 0 leaves without waiting for the shaper's
answer, and a record of a shaped subscriber waits for it (class selector
datasheet, section 1.7). The table below gives what changes in each stage.

=====  =====================================================================
Stage  Change for a served record
=====  =====================================================================
0      look-ahead row read beside the class row, in the same cycle, group
       count of outstanding views raised
1      ``head_seq``, slot and ``inflight`` of class ``c`` checked, proceed
       or park decided, the slot's length taken as the new head length of
       class ``c`` in place of the view's
2-4    unchanged
5      ``head_seq`` of class ``c`` advanced in the row write
=====  =====================================================================

A record that waited for its view enters stage 0 again with the view
forwarded and takes the same six cycles. A parked record leaves its parking
slot in the cycle it re-enters.

3.4 DWRR engine
---------------

Each group keeps a ring candidate in its group state: the entry that becomes
the group's head when the head gives way, with its subscriber, head (class,
length, tier) and credited deficit, or a flag that no other entry is filed.
Ring candidates follow the rules of the round wheel: the candidate is the
first entry of the earliest round in which an entry can send, committed ring
first, and its deficit includes the credits of the rounds it skips. The
candidate is found by the engine's own pipeline after every event that
changes the ring or the head, and must be current within 8 cycles of the
``GROUP_EV_SERVED`` record that consumed the previous one.

A ``SUB_EV_SERVED`` record takes a fast path when its group has no older
event waiting and its candidate is current. Let D be the head's working
deficit, L the served length, N the subscriber's next head, Q its quantum
and F the candidate. The engine decides as below and loads the
``GROUP_EV_SERVED`` record in the cycle it takes the record when the head
deficit and the candidate are held in flops, or one cycle later when they are
read from the group RAM.

======================================================  ======================================
Condition                                               Group's next head
======================================================  ======================================
N valid, N may stay in its tier, D - L >= N             N, with D - L
N valid, alone in the ring of its tier, D - L + Q >= N  N, with D - L + Q
N invalid                                               F, or none when no entry is filed
otherwise, F can send in the current round              F
otherwise                                               slow path
======================================================  ======================================

N may stay in its tier unless it is in the excess tier while the committed
ring holds entries. On the slow path the engine compares the round in which F
can send with the round of the rotating head, computed from its shortfall
with the quantum reciprocal, and the earlier wins (F on a tie, because it is
ahead in the ring). This costs two cycles more and arises only when quanta
are below the frame size.

The fast path writes the new head and deficit into the group state at once.
Appending the rotating head, removing F from its ring and finding the next
candidate run in the existing pipeline after the record has left. An
activation, a reselect or a deferral of the same group that arrives with the
record in the same cycle is taken after it.

3.5 Heap engines
----------------

A heap engine keeps the group's head outside its heaps, as the DWRR engine
does, and holds in flops the root of its eligible heap and the root of its
waiting heap with the smallest (tier, finish) of the waiting subtree. On a
``SUB_EV_SERVED`` record it forms V' = V + L and chooses the smallest
(tier, finish) among the served child's next head (when its start is at or
behind V'), the eligible root, and the waiting root when its start is at or
behind V'. The choice is final when no waiting child other than the root
crosses V' or the waiting subtree bound is no smaller than the choice.
Otherwise the record waits while the waiting children that cross V' are moved
to the eligible heap. When no child is eligible at V', V jumps to the
smallest start first. The group record is loaded two
cycles after the record is taken. The extraction of the chosen root, the
insertion of the served child and the transfers run after it. The new roots
settle 9 cycles after the record (D+17 of the loop in the timing datasheet,
Section 2), one cycle before the group's next served record can arrive.

3.6 Port stage
--------------

The port stage is unchanged but for the second stream. Its decision
register, loaded with ``cfg_bank`` as before, feeds both streams as section
3.2 gives, so the served record reaches the class selector in the cycle after
the decision. The group stays locked until its ``GROUP_EV_SERVED`` record is taken,
and the record is offered as the port's candidate from the cycle after it is
taken (rule 4 of the port datasheet). A group alone on its port, or one
whose next finish is known to order first (port datasheet, Section 1.6), is
offered to the arbiter in that cycle without the candidate register (rule
5), so it can be decided again in the cycle after its record is taken.

A group with a shaper profile is held out of the choice until the shaper's
answers to its decisions are in, because the SERVED record of an unshaped
subscriber can arrive before the answer that marks the group shaped (port
stage datasheet, section 1.7). A group without a shaper profile is never
held, so the loop of an unshaped group does not wait for the shaper.

The port's virtual time, pacing and wire time are updated from the decision
itself, off the loop. A group's finish needs the multiply of the stamp
pipeline, which ends before the group settles into the comparator trees.

3.7 Order of two passes
-----------------------

A group is locked for its loop pass, so at most one loop pass of a group is in
flight. Its view pass can outlast it, and the next decision of the group
starts a second pair. A served record waits for the views of all earlier
decisions of its group, so a group is decided a third time only after the view
of its first decision has been taken, and at most two passes of one group are
in flight. The table below gives the order that every unit keeps.

============  ==================================================================
Unit          Order
============  ==================================================================
vhq_port      one decision register, so decisions leave in the order they are
              made on both streams
vhq_qtab      decisions issue in order from its input register, and views and
              activations leave through one FIFO in the order of their pushes
vhq_csel      served records of one group in decision order (the group lock),
              views in FIFO order, and a served record only after the views of
              the earlier decisions of its group, so views are applied in
              decision order and never undo a service
vhq_dwrr      events of one group in arrival order, the fast path only for a
              group with no older event waiting
vhq_heap      as vhq_dwrr
============  ==================================================================

3.8 Look-ahead state
--------------------

Look-ahead state is never a committed head. It is read by the loop record and
replaced by the unit that owns it, and a loop record that finds it out of
date waits instead of using it. The table below gives, for each kind, what
replaces it and what makes a loop record wait.

======================  ==================================  ==================================
State                   Replaced by                         Loop record waits when
======================  ==================================  ==================================
Look-ahead row          every view of the subscriber        an earlier view of the group is
(vhq_csel)                                                  missing, ``head_seq`` differs, the
                                                            slot is empty or three dequeues
                                                            were in flight
Ring candidate          the engine's pipeline after every   the group has an older event
(vhq_dwrr)              served record, activation,          waiting or the candidate is not
                        reselect, deferral, refile and      yet current
                        rebuild of the group
Heap roots (vhq_heap)   every extract, insert, delete and   several waiting children cross V'
                        transfer of the engine              and the subtree bound is below the
                                                            choice
======================  ==================================  ==================================

3.9 Where requests meet
-----------------------

The table below gives the outcome wherever a loop record meets another
request on the same node.

=====================================================  ==========================================
Requests                                               Outcome
=====================================================  ==========================================
Served record and activation of one subscriber in the  the class selector's pipeline order
class selector                                         decides, and the later one reads the
                                                       earlier one's row (a record behind its own
                                                       subscriber stalls until the write lands)
Served record and view of its own decision             the record proceeds without the view when
                                                       the look-ahead suffices, and the view then
                                                       only refreshes the look-ahead
Served record and a view of an earlier decision of     the record parks until the view is taken
its group not yet taken
Served record whose look-ahead lacks the next frame    the record parks and takes its own view
Served record of a class with a possible fourth        the record parks, so a held queue is never
dequeue                                                announced and never decided a fifth time
PFC pause of the served head's class before the        the head is chosen among the classes
class selector reads ``port_csel_allowed``             allowed then, as in section 1.3
PFC pause after that read                              the new head is blocked at the port, which
                                                       sends a reselect once the group is unlocked
A second decision of the group                         only after the ``GROUP_EV_SERVED`` record
                                                       of the first, with the first view pass
                                                       possibly still in flight
A third decision of the group                          only after the view of the first has been
                                                       taken
Activation of another subscriber of the group and the  the served record goes first, and the
served record in the DWRR engine in one cycle          activation is appended after the choice
Activation into a group whose rings hold no other      the new entry becomes the ring candidate
entry                                                  before the next served record of the group
                                                       takes the fast path
Commit between the decision and the loop               every unit uses the decision's
                                                       ``cfg_bank`` to the end of both passes
Reselect or deferral                                   only for an unlocked group, so never
                                                       during its loop pass
Restore of a deferred subscriber or return of a        as an activation
blocked class
Shaping or gate change, once those units are built     seen as allowed classes read by the class
                                                       selector and as ring or heap events, which
                                                       refresh the candidate before the next fast
                                                       path
Uncorrectable error in the look-ahead RAM              the row is taken as holding no view and
                                                       the record parks for its own view
=====================================================  ==========================================

3.10 Limits
-----------

The look-ahead is read before the queue table pops the served frame, about
six cycles earlier than the served view of section 1.3. The frame behind the
served head of a queue is known in time when its length reached the head
cache before the view of the queue's previous decision was read. A frame
beyond the first four of its queue gets its length from the response to the
dequeue four frames ahead, so a single queue decided every P cycles keeps
the fast loop when responses return within 2P - 1 cycles (21 cycles at
25 Gb/s with 64-byte frames). With responses of 22 to 24 cycles such a queue
waits for its own view on every other frame, and its loop takes 17 cycles
then, which gives about 80% of line rate. Frames that alternate between two or
more queues decide each queue at a longer interval and are not limited.

A served record that parks for its own view adds up to 8 cycles to its loop,
as does a class that empties, since its empty queue is known only from the
view. A DWRR slow path adds 2 cycles.
