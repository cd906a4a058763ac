// =============================================================================
// vhq_pkg.sv
// Shared widths, sizes and interface structs
// =============================================================================

package vhq_pkg;

  // ---------------------------------------------------------------------------
  // Full-size limits
  // ---------------------------------------------------------------------------
  // Struct fields are sized for the full build. A reduced build keeps the
  // widths and uses fewer rows, so every unit sees the same structs.

  localparam int unsigned PORTS_MAX = 16;
  localparam int unsigned GROUPS_PER_PORT_MAX = 16;
  localparam int unsigned GROUPS_MAX = PORTS_MAX * GROUPS_PER_PORT_MAX;
  localparam int unsigned SUBS_MAX = 2048;
  localparam int unsigned CLASSES = 8;
  localparam int unsigned QUEUES_MAX = SUBS_MAX * CLASSES;
  localparam int unsigned HEAPS_MAX = 8;
  localparam int unsigned HEAP_LEVELS_MAX = 5;
  localparam int unsigned TRACKER_ENTRIES = 64;
  localparam int unsigned HEAD_SLOTS = 4;
  localparam int unsigned CLASS_PROFILES = 16;
  localparam int unsigned STRICT_CLASSES = 2;
  localparam int unsigned FAIR_CLASSES = CLASSES - STRICT_CLASSES;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------

  localparam int unsigned PORT_W = $clog2(PORTS_MAX);
  localparam int unsigned GROUP_W = $clog2(GROUPS_MAX);
  localparam int unsigned SUB_W = $clog2(SUBS_MAX);
  localparam int unsigned CLASS_W = $clog2(CLASSES);
  localparam int unsigned QUEUE_W = SUB_W + CLASS_W;
  localparam int unsigned HEAP_W = $clog2(HEAPS_MAX);
  localparam int unsigned PROFILE_W = $clog2(CLASS_PROFILES);
  localparam int unsigned LEN_W = 14;
  localparam int unsigned TRACK_W = $clog2(TRACKER_ENTRIES);
  localparam int unsigned TAG_W = TRACK_W + 1;
  localparam int unsigned SLOT_W = $clog2(HEAD_SLOTS);
  localparam int unsigned PKTS_W = 16;
  localparam int unsigned BYTES_W = 30;
  localparam int unsigned STAMP_W = 32;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned RECIP_W = 24;
  localparam int unsigned RECIP_FRAC_W = 8;
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned QRECIP_W = 24;
  localparam int unsigned DEFICIT_W = 16;
  localparam int unsigned ROUND_W = 16;
  localparam int unsigned SHAPER_PROFILE_W = 6;
  localparam int unsigned TOD_W = 64;
  localparam int unsigned WIRE_NS_W = 20;
  localparam int unsigned LATENCY_NS_W = 16;
  localparam int unsigned CYCLES_W = 16;
  localparam int unsigned REKEY_COUNT_W = 32;

  // ---------------------------------------------------------------------------
  // Frame and protocol limits
  // ---------------------------------------------------------------------------

  localparam logic [LEN_W-1:0] LEN_MIN = LEN_W'(64);
  localparam logic [LEN_W-1:0] LEN_MAX = LEN_W'(9216);
  localparam int unsigned WIRE_OVERHEAD_BYTES = 20;
  localparam int unsigned RSP_TIMEOUT_RESET = 1024;
  localparam int unsigned INFLIGHT_PER_QUEUE = 4;

  // ---------------------------------------------------------------------------
  // AXI4-Lite and registers
  // ---------------------------------------------------------------------------

  localparam int unsigned AXI_ADDR_W = 16;
  localparam int unsigned AXI_DATA_W = 32;
  localparam int unsigned IND_WORDS = 32;
  localparam int unsigned IND_DATA_W = IND_WORDS * AXI_DATA_W;
  localparam int unsigned IND_ROW_W = 16;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_SLVERR = 2'b10
  } axi_resp_e;

  // ---------------------------------------------------------------------------
  // Port rates
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RATE_100M = 2'd0,
    RATE_1G   = 2'd1,
    RATE_10G  = 2'd2,
    RATE_25G  = 2'd3
  } rate_e;

  // ---------------------------------------------------------------------------
  // Top-level transfers
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [LEN_W-1:0]   length;
  } enq_t;

  typedef struct packed {
    logic               gen;
    logic [TRACK_W-1:0] index;
  } tag_t;

  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [PORT_W-1:0]  port;
    tag_t               tag;
  } deq_cmd_t;

  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    tag_t               tag;
    logic               length_valid;
    logic [LEN_W-1:0]   length;
  } qm_rsp_t;

  // ---------------------------------------------------------------------------
  // Queue table
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [PKTS_W-1:0]  packets;
    logic [BYTES_W-1:0] bytes;
    logic [SLOT_W-1:0]  head_seq;
  } queue_counts_t;

  typedef struct packed {
    logic             valid;
    logic [LEN_W-1:0] length;
  } head_slot_t;

  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [SLOT_W-1:0]  slot;
    logic [LEN_W-1:0]   length;
  } fill_t;

  typedef struct packed {
    logic                valid;
    logic [QUEUE_W-1:0]  queue;
    logic                expect_length;
    logic [CYCLES_W-1:0] age;
  } tracker_entry_t;

  // One queue as the class selector sees it after a decision
  typedef struct packed {
    logic             backlogged;
    logic             head_valid;
    logic [LEN_W-1:0] head_length;
  } class_view_t;

  // ---------------------------------------------------------------------------
  // Decision and update pass
  // ---------------------------------------------------------------------------

  typedef enum logic {
    TIER_COMMITTED = 1'b0,
    TIER_EXCESS    = 1'b1
  } tier_e;

  // Committed head of a scheduling node
  typedef struct packed {
    logic               valid;
    logic [SUB_W-1:0]   sub;
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0]   length;
    tier_e              tier;
  } head_t;

  // Decision context, carried by the whole update pass
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [PORT_W-1:0]  port;
    logic [SUB_W-1:0]   sub;
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0]   length;
    tier_e              tier;
    logic               cfg_bank;
  } decide_t;

  typedef enum logic [1:0] {
    SUB_EV_SERVED   = 2'd0,
    SUB_EV_ACTIVATE = 2'd1,
    SUB_EV_RESELECT = 2'd2,
    SUB_EV_REKEY    = 2'd3
  } sub_event_kind_e;

  // Queue table to class selector, one ordered stream
  typedef struct packed {
    sub_event_kind_e           kind;
    decide_t                   decide;
    logic [CLASSES-1:0]        allowed;
    class_view_t [CLASSES-1:0] view;
  } sub_event_t;

  typedef struct packed {
    logic [STAMP_W-1:0] start;
    logic [STAMP_W-1:0] finish;
  } stamps_t;

  // Class selector to the group structure (DWRR ring or heap engine). A
  // shaped subscriber is kept out of the structure until its return.
  typedef struct packed {
    sub_event_kind_e      kind;
    decide_t              decide;
    logic                 shaped;
    head_t                head;
    stamps_t              stamps;
    logic [RECIP_W-1:0]   recip_weight;
    logic [QUANTUM_W-1:0] quantum;
    logic [QRECIP_W-1:0]  quantum_recip;
  } sub_head_t;

  typedef enum logic [1:0] {
    GROUP_EV_SERVED   = 2'd0,
    GROUP_EV_ACTIVATE = 2'd1,
    GROUP_EV_RESELECT = 2'd2
  } group_event_kind_e;

  // Group structure to the group and port stage
  typedef struct packed {
    group_event_kind_e  kind;
    logic [GROUP_W-1:0] group;
    logic               cfg_bank;
    head_t              head;
  } group_head_t;

  // Reselect of a blocked head, port stage to class selector
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [PORT_W-1:0]  port;
    logic [SUB_W-1:0]   sub;
    logic [CLASSES-1:0] allowed;
    logic [CLASSES-1:0] excluded;
    logic               cfg_bank;
  } reselect_t;

  // ---------------------------------------------------------------------------
  // Head-choice loop
  // ---------------------------------------------------------------------------

  localparam int unsigned AHEAD_FRAMES = HEAD_SLOTS - 1;
  localparam int unsigned INFLIGHT_W = $clog2(INFLIGHT_PER_QUEUE + 1);
  localparam int unsigned LOOP_PASSES_MAX = 2;
  localparam int unsigned LOOP_PARK_SLOTS = 4;

  // Frames of one queue behind its head, from the head-cache row of a view.
  // Lone is set only when the queue is known to hold no frame behind the head.
  typedef struct packed {
    logic                          lone;
    logic [SLOT_W-1:0]             head_seq;
    logic [INFLIGHT_W-1:0]         inflight;
    head_slot_t [AHEAD_FRAMES-1:0] ahead;
  } queue_ahead_t;

  // Queue table to class selector: a view of every class after a decision,
  // or an activation with the look-ahead of its class
  typedef struct packed {
    sub_event_t                 base;
    queue_ahead_t [CLASSES-1:0] ahead;
  } sub_look_t;

  // Queue table to class selector: the frame that an enqueue places behind a
  // lone head, for the look-ahead of that class only. A notice carries only
  // the queue of an enqueue just read, ahead of its announcement.
  typedef struct packed {
    logic               notice;
    logic [SUB_W-1:0]   sub;
    logic [CLASS_W-1:0] cls;
    queue_ahead_t       ahead;
  } look_fill_t;

  // ---------------------------------------------------------------------------
  // Subscriber location
  // ---------------------------------------------------------------------------

  // Where a backlogged subscriber is held. Scans of the class-backlog bitmap
  // (rebuild and migration) file only LOC_UNFILED subscribers, and the
  // auditor checks each structure against LOC_STRUCT and LOC_HEAD.
  typedef enum logic [2:0] {
    LOC_UNFILED  = 3'd0,
    LOC_STRUCT   = 3'd1,
    LOC_HEAD     = 3'd2,
    LOC_WHEEL    = 3'd3,
    LOC_DEFERRED = 3'd4
  } sub_loc_e;

  localparam int unsigned LOC_ROW_SUBS = 8;
  localparam int unsigned LOC_ROWS_MAX = SUBS_MAX / LOC_ROW_SUBS;

  // One change of a subscriber's location
  typedef struct packed {
    logic [SUB_W-1:0]   sub;
    logic [GROUP_W-1:0] group;
    sub_loc_e           loc;
  } loc_event_t;

  // ---------------------------------------------------------------------------
  // Configuration rows
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [GROUP_W-1:0]          group;
    logic [RECIP_W-1:0]          recip_weight;
    logic [QUANTUM_W-1:0]        quantum;
    logic [QRECIP_W-1:0]         quantum_recip;
    logic [PROFILE_W-1:0]        class_profile;
    logic [SHAPER_PROFILE_W-1:0] shaper_profile;
  } sub_cfg_t;

  typedef enum logic [1:0] {
    MODE_DWRR  = 2'd0,
    MODE_WF2QP = 2'd1,
    MODE_AUTO  = 2'd2
  } group_mode_e;

  typedef struct packed {
    group_mode_e                 mode;
    logic [RECIP_W-1:0]          recip_weight;
    logic [HEAP_W-1:0]           heap;
    logic [SHAPER_PROFILE_W-1:0] shaper_profile;
  } group_cfg_t;

  // Reciprocal weights of the shared classes 2 to 7
  typedef struct packed {logic [FAIR_CLASSES-1:0][RECIP_W-1:0] recip_weight;} class_profile_t;

  typedef struct packed {
    rate_e                   rate;
    logic [LATENCY_NS_W-1:0] lead_window_ns;
    logic [LATENCY_NS_W-1:0] tx_latency_ns;
  } port_cfg_t;

  // ---------------------------------------------------------------------------
  // Indirect table access
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    TBL_SUB_CFG         = 5'd0,
    TBL_GROUP_CFG       = 5'd1,
    TBL_CLASS_PROFILE   = 5'd2,
    TBL_PORT_CFG        = 5'd3,
    TBL_SUB_CFG_ACT     = 5'd4,
    TBL_GROUP_CFG_ACT   = 5'd5,
    TBL_CLASS_PROF_ACT  = 5'd6,
    TBL_PORT_CFG_ACT    = 5'd7,
    TBL_COUNTS          = 5'd8,
    TBL_HEAD_CACHE      = 5'd9,
    TBL_BACKLOG         = 5'd10,
    TBL_TRACKER         = 5'd11,
    TBL_CLASS_ROW       = 5'd12,
    TBL_RING            = 5'd13,
    TBL_GROUP_STATE     = 5'd14,
    TBL_SHAPER_PROF     = 5'd15,
    TBL_SHAPER_PROF_ACT = 5'd16,
    TBL_SHAPER_STATE    = 5'd17,
    TBL_GATE_LIST       = 5'd18,
    TBL_GATE_LIST_ACT   = 5'd19,
    TBL_GATE_PORT       = 5'd20,
    TBL_STATS           = 5'd21,
    TBL_HEAD_LENGTH     = 5'd22,
    TBL_INTEG           = 5'd23,
    TBL_HEAP_BIND       = 5'd24,
    TBL_HEAP            = 5'd25
  } table_e;

  typedef struct packed {
    table_e                table_id;
    logic [IND_ROW_W-1:0]  row;
    logic                  write;
    logic [IND_DATA_W-1:0] data;
  } ind_req_t;

  typedef struct packed {
    logic                  error;
    logic [IND_DATA_W-1:0] data;
  } ind_rsp_t;

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    ERR_RSP_UNMATCHED   = 5'd1,
    ERR_RSP_TIMEOUT     = 5'd2,
    ERR_LEN_INVALID     = 5'd3,
    ERR_COUNT_OVERFLOW  = 5'd4,
    ERR_RAM_CORRECTED   = 5'd5,
    ERR_RAM_UNCORRECTED = 5'd6,
    ERR_CFG_SHADOW_BAD  = 5'd7,
    ERR_RSP_LENGTH      = 5'd8,
    ERR_QUEUE_RANGE     = 5'd9,
    ERR_GROUP_EVENT     = 5'd10,
    ERR_NO_ENGINE       = 5'd11,
    ERR_AUDIT           = 5'd12,
    ERR_WATCHDOG        = 5'd13,
    ERR_REBUILD         = 5'd14,
    ERR_RAM_REPAIRED    = 5'd15,
    ERR_MOVE_REFUSED    = 5'd18,
    ERR_MIGRATION       = 5'd19,
    ERR_GATE_LIST       = 5'd21,
    ERR_GATE_FIT        = 5'd22,
    ERR_GATE_LATE       = 5'd23,
    ERR_SHAPER_WHEEL    = 5'd24,
    ERR_STATS_CLEARED   = 5'd27
  } err_cause_e;

  typedef enum logic [3:0] {
    SRC_QTAB   = 4'd0,
    SRC_CSEL   = 4'd1,
    SRC_DWRR   = 4'd2,
    SRC_PORT   = 4'd3,
    SRC_RECONF = 4'd4,
    SRC_CSR    = 4'd5,
    SRC_HEAP   = 4'd6,
    SRC_SHAPER = 4'd7,
    SRC_GATE   = 4'd8,
    SRC_STATS  = 4'd9,
    SRC_INTEG  = 4'd10
  } err_source_e;

  typedef struct packed {
    err_cause_e         cause;
    err_source_e        source;
    logic [3:0]         ram;
    logic [QUEUE_W-1:0] index;
  } err_rec_t;

  // Heap engine e reports on source ERR_HEAP_FIRST + e, and engine binding
  // on ERR_BIND with the code of SRC_RECONF
  localparam int unsigned ERR_HEAP_FIRST = 6;
  localparam int unsigned ERR_BIND = ERR_HEAP_FIRST + HEAPS_MAX;
  localparam int unsigned ERR_SHAPER = ERR_BIND + 1;
  localparam int unsigned ERR_GATE = ERR_BIND + 2;
  localparam int unsigned ERR_STATS = ERR_BIND + 3;
  localparam int unsigned ERR_INTEG = ERR_BIND + 4;
  localparam int unsigned ERR_SOURCES = ERR_BIND + 5;

  // ---------------------------------------------------------------------------
  // Unit register window
  // ---------------------------------------------------------------------------
  // Offsets 0x200 to 0x3FF are decoded by the units that own them. The word
  // index below is (offset - 0x200) / 4.

  localparam int unsigned UNIT_REG_W = 7;
  localparam logic [UNIT_REG_W-1:0] UREG_STATS_BASE = 7'd0;
  localparam logic [UNIT_REG_W-1:0] UREG_GATE_BASE = 7'd16;
  localparam logic [UNIT_REG_W-1:0] UREG_SHAPER_BASE = 7'd48;
  localparam logic [UNIT_REG_W-1:0] UREG_INTEG_BASE = 7'd64;
  localparam logic [UNIT_REG_W-1:0] UREG_MODE_BASE = 7'd96;
  localparam logic [UNIT_REG_W-1:0] UREG_LOOP_BASE = 7'd112;

  typedef struct packed {
    logic                    write_valid;
    logic [UNIT_REG_W-1:0]   write_addr;
    logic [AXI_DATA_W-1:0]   write_data;
    logic [AXI_DATA_W/8-1:0] write_strb;
    logic [UNIT_REG_W-1:0]   read_addr;
  } unit_reg_req_t;

  // Every field is a function of the request in the same cycle, and zero
  // outside the unit's own words, so the answers of all units are ORed.
  typedef struct packed {
    logic                  write_hit;
    logic                  read_hit;
    logic [AXI_DATA_W-1:0] read_data;
  } unit_reg_rsp_t;

  // ---------------------------------------------------------------------------
  // Interrupt causes
  // ---------------------------------------------------------------------------

  localparam int unsigned IRQ_CAUSES = 16;
  localparam int unsigned IRQ_CAUSE_ERROR = 0;
  localparam int unsigned IRQ_CAUSE_ERRLOG_OVERFLOW = 1;
  localparam int unsigned IRQ_CAUSE_COMMIT_DONE = 2;
  localparam int unsigned IRQ_CAUSE_COMMIT_REFUSED = 3;
  localparam int unsigned IRQ_CAUSE_CORRECTED = 4;
  localparam int unsigned IRQ_CAUSE_UNCORRECTED = 5;
  localparam int unsigned IRQ_CAUSE_AUDIT = 6;
  localparam int unsigned IRQ_CAUSE_WATCHDOG = 7;
  localparam int unsigned IRQ_CAUSE_PROTOCOL = 8;
  localparam int unsigned IRQ_CAUSE_REBUILT = 9;
  localparam int unsigned IRQ_CAUSE_GATE_SWITCH = 10;
  localparam int unsigned IRQ_CAUSE_GATE_ERROR = 11;
  localparam int unsigned IRQ_CAUSE_SHAPER = 12;
  localparam int unsigned IRQ_CAUSE_MODE_MOVED = 13;
  localparam int unsigned IRQ_CAUSE_MODE_REFUSED = 14;
  localparam int unsigned IRQ_CAUSE_STATS = 15;
  localparam int unsigned IRQ_CAUSE_UNIT_FIRST = IRQ_CAUSE_CORRECTED;

  // ---------------------------------------------------------------------------
  // Statistics charge
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [LEN_W-1:0]   length;
  } stats_charge_t;

  // ---------------------------------------------------------------------------
  // Wrap-safe stamp arithmetic
  // ---------------------------------------------------------------------------
  // Stamps compare by the sign of their difference, which holds while the two
  // lie within 2^31 of each other.

  function automatic logic stamp_before(input logic [STAMP_W-1:0] a, input logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] difference;
    difference = a - b;
    return difference[STAMP_W-1];
  endfunction

  function automatic logic stamp_not_after(input logic [STAMP_W-1:0] a,
                                           input logic [STAMP_W-1:0] b);
    return !stamp_before(b, a);
  endfunction

  function automatic logic [STAMP_W-1:0] stamp_max(input logic [STAMP_W-1:0] a,
                                                   input logic [STAMP_W-1:0] b);
    return stamp_before(a, b) ? b : a;
  endfunction

  // Port byte time in picoseconds
  function automatic logic [16:0] rate_byte_ps(input rate_e rate);
    unique case (rate)
      RATE_100M: return 17'd80000;
      RATE_1G:   return 17'd8000;
      RATE_10G:  return 17'd800;
      default:   return 17'd320;
    endcase
  endfunction

endpackage
