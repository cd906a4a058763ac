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
(``<unit>_csr_ind_valid`` with ``ind_rsp_t``, a one-cycle pulse). The CSR unit
has at most one request outstanding in the whole block.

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
     // decisions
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
