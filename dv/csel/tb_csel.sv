// =============================================================================
// tb_csel.sv
// Class selector tests against a fluid-time reference model
// =============================================================================

module tb_csel;
  import vhq_pkg::*;
  import vhq_stamp_pkg::*;
  import vhq_csel_pkg::*;
  import vhq_shaper_pkg::*;

  localparam int unsigned NUM_SUBS = 16;
  localparam int unsigned NUM_PORTS = 16;
  localparam realtime HALF_PERIOD = 1.176ns;
  localparam int unsigned FRAME_MAX = 9216;
  localparam int unsigned FRAME_MIN = 64;
  localparam int unsigned STALL_LIMIT = 4000;
  localparam longint unsigned EXT_MASK = (64'd1 << EXT_W) - 1;
  localparam longint unsigned STAMP_MASK = (64'd1 << STAMP_W) - 1;
  localparam int unsigned RECIP_MAX = (1 << RECIP_W) - 1;

  // ---------------------------------------------------------------------------
  // Clock, reset, lanes and DUT
  // ---------------------------------------------------------------------------

  logic                                               clk;
  logic                                               rst_n;
  logic                                               lane_event;
  logic                                               csel_init_done;
  logic                                               active_bank;
  logic                                               qtab_csel_event_valid;
  logic                                               qtab_csel_event_ready;
  sub_event_t                                         qtab_csel_event;
  queue_ahead_t   [  CLASSES-1:0]                     qtab_csel_ahead;
  logic                                               port_csel_serve_valid;
  logic                                               port_csel_serve_ready;
  decide_t                                            port_csel_serve;
  logic                                               port_csel_reselect_valid;
  logic                                               port_csel_reselect_ready;
  reselect_t                                          port_csel_reselect;
  logic           [NUM_PORTS-1:0][       CLASSES-1:0] port_csel_allowed;
  logic                                               csel_reconf_subcfg_rd_en;
  logic                                               csel_reconf_subcfg_bank;
  logic           [    SUB_W-1:0]                     csel_reconf_subcfg_sub;
  sub_cfg_t                                           reconf_csel_subcfg;
  class_profile_t [          1:0][CLASS_PROFILES-1:0] reconf_class_profile;
  logic                                               shaper_csel_answer_valid;
  shaper_answer_t                                     shaper_csel_answer;
  logic                                               shaper_csel_return_valid;
  logic                                               shaper_csel_return_ready;
  shaper_return_t                                     shaper_csel_return;
  logic                                               csel_dwrr_head_valid;
  logic                                               csel_dwrr_head_ready;
  sub_head_t                                          csel_dwrr_head;
  logic                                               csel_port_backlog_valid;
  logic           [  GROUP_W-1:0]                     csel_port_backlog_group;
  logic           [  CLASS_W-1:0]                     csel_port_backlog_cls;
  logic                                               csel_port_backlog_up;
  logic                                               csr_csel_ind_valid;
  ind_req_t                                           csr_csel_ind;
  logic                                               csel_csr_ind_valid;
  ind_rsp_t                                           csel_csr_ind;
  logic                                               csel_errlog_valid;
  err_rec_t                                           csel_errlog_rec;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_event <= 1'b0;
    end else begin
      lane_event <= !lane_event;
    end
  end

  vhq_csel #(
      .NUM_SUBS (NUM_SUBS),
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .lane_event              (lane_event),
      .csel_init_done          (csel_init_done),
      .active_bank             (active_bank),
      .qtab_csel_event_valid   (qtab_csel_event_valid),
      .qtab_csel_event_ready   (qtab_csel_event_ready),
      .qtab_csel_event         (qtab_csel_event),
      .qtab_csel_ahead         (qtab_csel_ahead),
      .qtab_csel_look_valid    (1'b0),
      .qtab_csel_look          ('0),
      .port_csel_serve_valid   (port_csel_serve_valid),
      .port_csel_serve_ready   (port_csel_serve_ready),
      .port_csel_serve         (port_csel_serve),
      .port_csel_reselect_valid(port_csel_reselect_valid),
      .port_csel_reselect_ready(port_csel_reselect_ready),
      .port_csel_reselect      (port_csel_reselect),
      .port_csel_allowed       (port_csel_allowed),
      .csel_reconf_subcfg_rd_en(csel_reconf_subcfg_rd_en),
      .csel_reconf_subcfg_bank (csel_reconf_subcfg_bank),
      .csel_reconf_subcfg_sub  (csel_reconf_subcfg_sub),
      .reconf_csel_subcfg      (reconf_csel_subcfg),
      .reconf_class_profile    (reconf_class_profile),
      .shaper_csel_answer_valid(shaper_csel_answer_valid),
      .shaper_csel_answer      (shaper_csel_answer),
      .shaper_csel_return_valid(shaper_csel_return_valid),
      .shaper_csel_return_ready(shaper_csel_return_ready),
      .shaper_csel_return      (shaper_csel_return),
      .csel_dwrr_head_valid    (csel_dwrr_head_valid),
      .csel_dwrr_head_ready    (csel_dwrr_head_ready),
      .csel_dwrr_head          (csel_dwrr_head),
      .csel_port_backlog_valid (csel_port_backlog_valid),
      .csel_port_backlog_group (csel_port_backlog_group),
      .csel_port_backlog_cls   (csel_port_backlog_cls),
      .csel_port_backlog_up    (csel_port_backlog_up),
      .csr_csel_ind_valid      (csr_csel_ind_valid),
      .csr_csel_ind            (csr_csel_ind),
      .csel_csr_ind_valid      (csel_csr_ind_valid),
      .csel_csr_ind            (csel_csr_ind),
      .csel_errlog_valid       (csel_errlog_valid),
      .csel_errlog_rec         (csel_errlog_rec)
  );

  // ---------------------------------------------------------------------------
  // Configuration tables
  // ---------------------------------------------------------------------------

  sub_cfg_t                     cfg_table    [        2] [      NUM_SUBS];
  class_profile_t               profile_table[        2] [CLASS_PROFILES];
  logic           [CLASSES-1:0] allowed_table[NUM_PORTS];

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int profile = 0; profile < CLASS_PROFILES; profile++) begin
        reconf_class_profile[bank][profile] = profile_table[bank][profile];
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_csel_allowed[port] = allowed_table[port];
    end
  end

  always_ff @(posedge clk) begin
    if (csel_reconf_subcfg_rd_en) begin
      reconf_csel_subcfg <= cfg_table[csel_reconf_subcfg_bank][csel_reconf_subcfg_sub];
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Times are kept unbounded in 64 bits. The design's 32-bit stamps and 40-bit
  // epoch-extended times must equal them modulo 2^32 and 2^40.

  longint m_start      [ NUM_SUBS] [CLASSES];
  longint m_finish     [ NUM_SUBS] [CLASSES];
  bit     m_announced  [ NUM_SUBS] [CLASSES];
  int     m_length     [ NUM_SUBS] [CLASSES];
  longint m_vtime      [ NUM_SUBS];
  bit     m_head_valid [ NUM_SUBS];
  int     m_head_cls   [ NUM_SUBS];
  int     m_head_length[ NUM_SUBS];
  longint m_sub_start  [ NUM_SUBS];
  longint m_sub_finish [ NUM_SUBS];
  bit     m_deferred   [ NUM_SUBS];
  bit     m_listed     [ NUM_SUBS];
  bit     m_shaped     [ NUM_SUBS];
  bit     m_excess     [ NUM_SUBS];
  int     m_list       [NUM_PORTS] [      $];

  typedef struct {
    sub_head_t head;
    bit        full_decide;
  } expect_t;

  typedef struct {
    logic [GROUP_W-1:0] group;
    logic [CLASS_W-1:0] cls;
    logic               up;
  } backlog_t;

  expect_t expect_q[$];
  int      errors;

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction
  backlog_t backlog_q[$];

  function automatic longint stamp_delta(input int length, input int unsigned recip);
    return (longint'(length) * longint'(recip)) >>> RECIP_FRAC_W;
  endfunction

  function automatic int port_of(input int group);
    return group / GROUPS_PER_PORT_MAX;
  endfunction

  function automatic void model_reset();
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        m_start[sub][cls]     = 0;
        m_finish[sub][cls]    = 0;
        m_announced[sub][cls] = 1'b0;
        m_length[sub][cls]    = 0;
      end
      m_vtime[sub]       = 0;
      m_head_valid[sub]  = 1'b0;
      m_head_cls[sub]    = 0;
      m_head_length[sub] = 0;
      m_sub_start[sub]   = 0;
      m_sub_finish[sub]  = 0;
      m_deferred[sub]    = 1'b0;
      m_listed[sub]      = 1'b0;
      m_shaped[sub]      = 1'b0;
      m_excess[sub]      = 1'b0;
    end
    for (int port = 0; port < NUM_PORTS; port++) m_list[port].delete();
  endfunction

  function automatic int config_port(input int sub, input logic bank);
    return port_of(cfg_table[bank][sub].group);
  endfunction

  // A deferred subscriber returns with a head among its allowed classes, and
  // its start is kept from the head it never sent.
  function automatic bit model_return(input int sub, input sub_cfg_t cfg, input logic bank,
                                      input decide_t decide_in, input bit restore_record);
    int      choice;
    decide_t decide;
    expect_t item;
    choice = model_choose(sub, allowed_table[port_of(cfg.group)], 1'b0);
    if (choice < 0) return 1'b0;
    model_take_head(sub, choice, m_sub_start[sub], cfg.recip_weight);
    m_deferred[sub] = 1'b0;
    decide          = decide_in;
    if (restore_record) begin
      decide.cls    = CLASS_W'(m_head_cls[sub]);
      decide.length = LEN_W'(m_head_length[sub]);
    end
    decide.group     = cfg.group;
    decide.port      = PORT_W'(port_of(cfg.group));
    decide.cfg_bank  = bank;
    item.head        = model_output(SUB_EV_ACTIVATE, decide, sub, 1'b1, cfg);
    item.full_decide = 1'b1;
    if (!m_shaped[sub]) expect_q.push_back(item);
    else suppressed_seen++;
    return 1'b1;
  endfunction

  // A walk pops the front entry of a port's list.
  function automatic void model_restore(input int port, input int sub, input logic bank);
    sub_cfg_t cfg;
    decide_t  decide;
    cfg = cfg_table[bank][sub];
    if (m_list[port].size() == 0) begin
      fail($sformatf("restore of sub %0d from the empty list of port %0d", sub, port));
      return;
    end
    if (m_list[port][0] != sub) begin
      fail($sformatf(
           "restore of sub %0d, but sub %0d leads the list of port %0d", sub, m_list[port][0], port
           ));
    end
    void'(m_list[port].pop_front());
    model_restamp(sub, port_of(cfg.group), -1);
    model_vtime(sub, 0, port_of(cfg.group));
    if (!m_deferred[sub]) begin
      m_listed[sub] = 1'b0;
      return;
    end
    decide      = '0;
    decide.sub  = SUB_W'(sub);
    decide.tier = TIER_COMMITTED;
    if (model_return(sub, cfg, bank, decide, 1'b1)) begin
      m_listed[sub] = 1'b0;
    end else begin
      m_list[port_of(cfg.group)].push_back(sub);
    end
  endfunction

  // A blocked shared class is moved up to V, finish and all, except the class
  // stamped by the record itself.
  function automatic void model_restamp(input int sub, input int port, input int stamped);
    longint delta;
    for (int cls = STRICT_CLASSES; cls < CLASSES; cls++) begin
      if (cls != stamped && m_announced[sub][cls] && !allowed_table[port][cls] &&
          m_start[sub][cls] < m_vtime[sub]) begin
        delta             = m_vtime[sub] - m_start[sub][cls];
        m_start[sub][cls] = m_vtime[sub];
        m_finish[sub][cls] += delta;
      end
    end
  endfunction

  // V = max(V + L, smallest start of a backlogged shared class that the port
  // allows)
  function automatic void model_vtime(input int sub, input int length, input int port);
    longint smallest;
    bit     any;
    any = 1'b0;
    smallest = 0;
    for (int cls = STRICT_CLASSES; cls < CLASSES; cls++) begin
      if (m_announced[sub][cls] && allowed_table[port][cls] &&
          (!any || m_start[sub][cls] < smallest)) begin
        smallest = m_start[sub][cls];
        any = 1'b1;
      end
    end
    m_vtime[sub] += length;
    if (any && smallest > m_vtime[sub]) begin
      m_vtime[sub] = smallest;
    end
  endfunction

  function automatic int model_choose(input int sub, input logic [CLASSES-1:0] allowed,
                                      input bit fall_back);
    logic [CLASSES-1:0] candidates;
    bit                 any_eligible;
    int                 best;
    for (int cls = 0; cls < CLASSES; cls++) begin
      candidates[cls] = m_announced[sub][cls] && allowed[cls];
    end
    if (candidates == '0 && fall_back) begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        candidates[cls] = m_announced[sub][cls];
      end
    end
    if (candidates[0]) return 0;
    if (candidates[1]) return 1;
    any_eligible = 1'b0;
    for (int cls = STRICT_CLASSES; cls < CLASSES; cls++) begin
      if (candidates[cls] && m_start[sub][cls] <= m_vtime[sub]) any_eligible = 1'b1;
    end
    best = -1;
    for (int cls = STRICT_CLASSES; cls < CLASSES; cls++) begin
      if (candidates[cls] && (!any_eligible || m_start[sub][cls] <= m_vtime[sub])) begin
        if (best < 0 || m_finish[sub][cls] < m_finish[sub][best]) best = cls;
      end
    end
    return best;
  endfunction

  function automatic void model_take_head(input int sub, input int cls, input longint base,
                                          input int unsigned recip);
    m_head_valid[sub]  = 1'b1;
    m_head_cls[sub]    = cls;
    m_head_length[sub] = m_length[sub][cls];
    m_sub_start[sub]   = base;
    m_sub_finish[sub]  = base + stamp_delta(m_length[sub][cls], recip);
  endfunction

  function automatic sub_head_t model_output(input sub_event_kind_e kind, input decide_t decide,
                                             input int sub, input bit head_valid,
                                             input sub_cfg_t cfg);
    sub_head_t result;
    result               = '0;
    result.kind          = kind;
    result.decide        = decide;
    result.head.valid    = head_valid;
    result.head.sub      = SUB_W'(sub);
    result.head.cls      = CLASS_W'(m_head_cls[sub]);
    result.head.length   = LEN_W'(m_head_length[sub]);
    result.head.tier     = m_excess[sub] ? TIER_EXCESS : TIER_COMMITTED;
    result.stamps.start  = STAMP_W'(m_sub_start[sub]);
    result.stamps.finish = STAMP_W'(m_sub_finish[sub]);
    result.recip_weight  = cfg.recip_weight;
    result.quantum       = cfg.quantum;
    result.quantum_recip = cfg.quantum_recip;
    return result;
  endfunction

  function automatic void model_served(input sub_event_t record);
    int             sub;
    int             cls;
    int             choice;
    bit             was_announced;
    sub_cfg_t       cfg;
    class_profile_t profile;
    expect_t        item;
    sub                   = record.decide.sub;
    cls                   = record.decide.cls;
    cfg                   = cfg_table[record.decide.cfg_bank][sub];
    profile               = profile_table[record.decide.cfg_bank][cfg.class_profile];

    was_announced         = m_announced[sub][cls];
    m_announced[sub][cls] = record.view[cls].head_valid;
    if (record.view[cls].head_valid) begin
      m_length[sub][cls] = record.view[cls].head_length;
      if (cls >= STRICT_CLASSES) begin
        m_start[sub][cls] = m_finish[sub][cls];
        m_finish[sub][cls] = m_start[sub][cls] +
            stamp_delta(m_length[sub][cls], profile.recip_weight[cls-STRICT_CLASSES]);
      end
    end
    model_restamp(sub, record.decide.port,
                  (cls >= STRICT_CLASSES && record.view[cls].head_valid) ? cls : -1);
    model_vtime(sub, (cls >= STRICT_CLASSES) ? int'(record.decide.length) : 0, record.decide.port);
    if (was_announced != m_announced[sub][cls]) begin
      backlog_q.push_back('{record.decide.group, CLASS_W'(cls), m_announced[sub][cls]});
    end

    choice = model_choose(sub, allowed_table[record.decide.port], 1'b1);
    if (choice >= 0) begin
      model_take_head(sub, choice, m_sub_finish[sub], cfg.recip_weight);
    end else begin
      m_head_valid[sub] = 1'b0;
    end
    model_answer(sub);
    item.head        = model_output(SUB_EV_SERVED, record.decide, sub, choice >= 0, cfg);
    item.head.shaped = m_shaped[sub];
    item.full_decide = 1'b1;
    expect_q.push_back(item);
  endfunction

  function automatic void model_activate(input sub_event_t record, input logic bank);
    bit             was_announced;
    int             sub;
    int             cls;
    int             choice;
    sub_cfg_t       cfg;
    class_profile_t profile;
    decide_t        decide;
    expect_t        item;
    sub           = record.decide.sub;
    cls           = record.decide.cls;
    cfg           = cfg_table[bank][sub];
    profile       = profile_table[bank][cfg.class_profile];

    was_announced = m_announced[sub][cls];
    if (!m_announced[sub][cls]) begin
      m_announced[sub][cls] = 1'b1;
      m_length[sub][cls]    = record.decide.length;
      if (cls >= STRICT_CLASSES) begin
        m_start[sub][cls] = (m_finish[sub][cls] > m_vtime[sub]) ? m_finish[sub][cls] : m_vtime[sub];
        m_finish[sub][cls] = m_start[sub][cls] +
            stamp_delta(m_length[sub][cls], profile.recip_weight[cls-STRICT_CLASSES]);
      end
      backlog_q.push_back('{cfg.group, CLASS_W'(cls), 1'b1});
    end
    model_restamp(sub, port_of(cfg.group), (cls >= STRICT_CLASSES && !was_announced) ? cls : -1);
    model_vtime(sub, 0, port_of(cfg.group));

    if (m_deferred[sub]) begin
      void'(model_return(sub, cfg, bank, record.decide, 1'b0));
    end else if (!m_head_valid[sub]) begin
      choice = model_choose(sub, allowed_table[port_of(cfg.group)], 1'b1);
      if (choice >= 0) begin
        model_take_head(sub, choice, m_sub_finish[sub], cfg.recip_weight);
        decide           = record.decide;
        decide.group     = cfg.group;
        decide.port      = PORT_W'(port_of(cfg.group));
        decide.cfg_bank  = bank;
        item.head        = model_output(SUB_EV_ACTIVATE, decide, sub, 1'b1, cfg);
        item.full_decide = 1'b1;
        if (!m_shaped[sub]) expect_q.push_back(item);
        else suppressed_seen++;
      end
    end
  endfunction

  function automatic void model_reselect(input reselect_t record);
    int       sub;
    int       choice;
    sub_cfg_t cfg;
    decide_t  decide;
    expect_t  item;
    sub = record.sub;
    cfg = cfg_table[record.cfg_bank][sub];
    model_restamp(sub, port_of(cfg.group), -1);
    model_vtime(sub, 0, port_of(cfg.group));
    if (m_deferred[sub]) fail($sformatf("reselect of deferred sub %0d", sub));
    choice = model_choose(sub, record.allowed & allowed_table[port_of(cfg.group)], 1'b0);
    if (choice < 0) choice = model_choose(sub, allowed_table[port_of(cfg.group)], 1'b0);
    if (choice >= 0) begin
      model_take_head(sub, choice, m_sub_start[sub], cfg.recip_weight);
    end else begin
      m_deferred[sub] = 1'b1;
      if (!m_listed[sub]) begin
        m_listed[sub] = 1'b1;
        m_list[port_of(cfg.group)].push_back(sub);
      end
    end
    decide           = '0;
    decide.group     = record.group;
    decide.port      = record.port;
    decide.sub       = record.sub;
    decide.cfg_bank  = record.cfg_bank;
    decide.cls       = CLASS_W'(m_head_cls[sub]);
    decide.length    = LEN_W'(m_head_length[sub]);
    item.head        = model_output(SUB_EV_RESELECT, decide, sub, choice >= 0, cfg);
    item.full_decide = (choice >= 0);
    expect_q.push_back(item);
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic source (queue table and port stage roles)
  // ---------------------------------------------------------------------------

  int                         world_queue         [NUM_SUBS] [CLASSES] [$];
  bit                         world_announced     [NUM_SUBS] [CLASSES];
  head_t                      received_head       [NUM_SUBS];
  bit                         locked              [NUM_SUBS];
  bit                         in_group            [NUM_SUBS];
  int                         restores_seen;
  int                         writes_stale;
  sub_event_t                 event_q             [       $];
  queue_ahead_t [CLASSES-1:0] event_ahead_q       [       $];
  int                         event_gate_q        [       $];
  int                         world_seq           [NUM_SUBS] [CLASSES];
  int                         views_owed          [NUM_SUBS];
  decide_t                    serve_q             [       $];
  sub_event_t                 loop_record         [NUM_SUBS];
  int                         serves_pushed;
  int                         serves_taken;
  int                         ahead_fill_percent;
  int                         loop_fast;
  int                         loop_parked;
  int                         loop_retries;
  int                         serve_held_max;
  int                         serve_passed;
  int                         view_gap_percent;
  queue_ahead_t [CLASSES-1:0] last_view_ahead     [NUM_SUBS];
  int                         loop_seq            [NUM_SUBS];
  int                         owed_at_take        [NUM_SUBS];
  bit                         event_send;
  longint                     loop_take_cycle     [NUM_SUBS];
  bit                         loop_was_parked     [NUM_SUBS];
  int                         loop_latency_max;
  reselect_t                  reselect_q          [       $];
  int                         gap_percent;
  int                         ready_percent;
  int                         bank_toggle_percent;
  longint                     served_bytes        [NUM_SUBS] [CLASSES];
  int                         served_order        [       $];

  function automatic int random_length();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick == 0) return FRAME_MIN;
    if (pick == 1) return FRAME_MAX;
    return $urandom_range(FRAME_MIN, FRAME_MAX);
  endfunction

  function automatic class_view_t [CLASSES-1:0] world_view(input int sub);
    class_view_t [CLASSES-1:0] view;
    for (int cls = 0; cls < CLASSES; cls++) begin
      view[cls].backlogged = (world_queue[sub][cls].size() > 0);
      view[cls].head_valid = (world_queue[sub][cls].size() > 0);
      view[cls].head_length = (world_queue[sub][cls].size() > 0) ?
          LEN_W'(world_queue[sub][cls][0]) : '0;
    end
    return view;
  endfunction

  // Frames behind every class head, as the head cache would hold them. A slot
  // is left unfilled, or the queue shown with three dequeues in flight, at
  // random, so that loop records also park.
  function automatic queue_ahead_t [CLASSES-1:0] world_ahead(input int sub);
    queue_ahead_t [CLASSES-1:0] ahead;
    ahead = '0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      ahead[cls].head_seq = SLOT_W'(world_seq[sub][cls]);
      ahead[cls].inflight = ($urandom_range(0, 99) < ahead_fill_percent) ?
          INFLIGHT_W'($urandom_range(0, 2)) : INFLIGHT_W'(3);
      for (int index = 0; index < AHEAD_FRAMES; index++) begin
        if (world_queue[sub][cls].size() > index + 1 && $urandom_range(
                0, 99
            ) < ahead_fill_percent) begin
          ahead[cls].ahead[index].valid  = 1'b1;
          ahead[cls].ahead[index].length = LEN_W'(world_queue[sub][cls][index+1]);
        end
      end
    end
    return ahead;
  endfunction

  // Records of the queue table in push order. A view waits until the loop
  // record of its decision has been taken.
  function automatic void push_event(input sub_event_t record, input int gate);
    event_q.push_back(record);
    event_ahead_q.push_back(world_ahead(record.decide.sub));
    event_gate_q.push_back(gate);
  endfunction

  function automatic void enqueue(input int sub, input int cls, input int length);
    sub_event_t record;
    world_queue[sub][cls].push_back(length);
    if (!world_announced[sub][cls]) begin
      world_announced[sub][cls] = 1'b1;
      record                    = '0;
      record.kind               = SUB_EV_ACTIVATE;
      record.decide.sub         = SUB_W'(sub);
      record.decide.cls         = CLASS_W'(cls);
      record.decide.length      = LEN_W'(world_queue[sub][cls][0]);
      record.view               = world_view(sub);
      push_event(record, -1);
    end
  endfunction

  // A deferred subscriber has left its group, so the port stage can neither
  // serve nor reselect it.
  function automatic bit can_serve(input int sub);
    return received_head[sub].valid && !locked[sub] && in_group[sub];
  endfunction

  // Serves the received head. With refill, a new frame joins the class first
  // so that the class stays backlogged.
  function automatic void serve(input int sub, input logic bank, input bit refill);
    sub_event_t record;
    head_t      head;
    int         length;
    head = received_head[sub];
    if (!in_group[sub]) fail($sformatf("sub %0d served outside its group", sub));
    if (refill) world_queue[sub][head.cls].push_back(random_length());
    length = world_queue[sub][head.cls].pop_front();
    if (length != int'(head.length)) begin
      fail($sformatf(
           "sub %0d class %0d: committed length %0d but the queue head is %0d",
           sub,
           head.cls,
           head.length,
           length
           ));
    end
    world_seq[sub][head.cls] = (world_seq[sub][head.cls] + 1) % HEAD_SLOTS;
    if (world_queue[sub][head.cls].size() == 0) world_announced[sub][head.cls] = 1'b0;
    served_bytes[sub][head.cls] += length;
    served_order.push_back(int'(head.cls));
    record                 = '0;
    record.kind            = SUB_EV_SERVED;
    record.decide.group    = cfg_table[bank][sub].group;
    record.decide.port     = PORT_W'(port_of(cfg_table[bank][sub].group));
    record.decide.sub      = SUB_W'(sub);
    record.decide.cls      = head.cls;
    record.decide.length   = head.length;
    record.decide.tier     = TIER_COMMITTED;
    record.decide.cfg_bank = bank;
    record.view            = world_view(sub);
    locked[sub]            = 1'b1;
    push_event(record, -1);
  endfunction

  // Serves the received head through the loop. The decision goes to the
  // class selector at once, and its view follows through the queue table.
  function automatic int group_owed(input int sub);
    int owed;
    owed = 0;
    for (int other = 0; other < NUM_SUBS; other++) begin
      if (cfg_table[0][other].group == cfg_table[0][sub].group) owed += views_owed[other];
    end
    return owed;
  endfunction

  // The port decides a group again only after its loop record has returned,
  // and a third time only after the view of the first decision is in.
  function automatic bit can_serve_loop(input int sub);
    int owed;
    owed = 0;
    for (int other = 0; other < NUM_SUBS; other++) begin
      if (cfg_table[0][other].group == cfg_table[0][sub].group) begin
        owed += views_owed[other];
        if (other != sub && locked[other]) return 1'b0;
      end
    end
    return can_serve(sub) && (owed < LOOP_PASSES_MAX);
  endfunction

  function automatic void serve_loop(input int sub, input logic bank, input bit refill);
    sub_event_t record;
    head_t      head;
    int         length;
    head = received_head[sub];
    if (refill) world_queue[sub][head.cls].push_back(random_length());
    length = world_queue[sub][head.cls].pop_front();
    if (length != int'(head.length)) begin
      fail($sformatf(
           "sub %0d class %0d: committed length %0d but the queue head is %0d",
           sub,
           head.cls,
           head.length,
           length
           ));
    end
    loop_seq[sub] = world_seq[sub][head.cls];
    world_seq[sub][head.cls] = (world_seq[sub][head.cls] + 1) % HEAD_SLOTS;
    if (world_queue[sub][head.cls].size() == 0) world_announced[sub][head.cls] = 1'b0;
    record                 = '0;
    record.kind            = SUB_EV_SERVED;
    record.decide.group    = cfg_table[bank][sub].group;
    record.decide.port     = PORT_W'(port_of(cfg_table[bank][sub].group));
    record.decide.sub      = SUB_W'(sub);
    record.decide.cls      = head.cls;
    record.decide.length   = head.length;
    record.decide.tier     = TIER_COMMITTED;
    record.decide.cfg_bank = bank;
    record.view            = world_view(sub);
    locked[sub]            = 1'b1;
    loop_record[sub]       = record;
    views_owed[sub]++;
    serve_q.push_back(record.decide);
    push_event(record, serves_pushed);
    serves_pushed++;
  endfunction

  function automatic void reselect(input int sub, input logic [CLASSES-1:0] allowed,
                                   input logic bank);
    reselect_t record;
    if (!in_group[sub]) fail($sformatf("sub %0d reselected outside its group", sub));
    record.group    = cfg_table[bank][sub].group;
    record.port     = PORT_W'(port_of(cfg_table[bank][sub].group));
    record.sub      = SUB_W'(sub);
    record.allowed  = allowed;
    record.excluded = '0;
    record.cfg_bank = bank;
    locked[sub]     = 1'b1;
    reselect_q.push_back(record);
  endfunction

  // ---------------------------------------------------------------------------
  // Stream drivers and monitors
  // ---------------------------------------------------------------------------

  bit       event_fired;
  bit       return_fired;
  bit       reselect_fired;
  bit       serve_fired;
  bit       serve_enters;
  bit       event_enters;
  longint   cycle;
  longint   last_progress;
  longint   event_transfer_cycle;
  longint   first_transfer_cycle;
  longint   last_transfer_cycle;
  int       transfer_count;
  int       latency_max;
  int       latency_seen;
  int       heads_seen           [4];
  err_rec_t errlog_q             [$];
  int       heads_invalid        [4];

  // Transfers are sampled at the clock edge, before the design's registers
  // change, and the model is updated in the order the records were taken.
  always @(posedge clk) begin
    cycle++;
    if (!rst_n && (csel_dwrr_head_valid || qtab_csel_event_ready || port_csel_reselect_ready ||
                   csel_port_backlog_valid)) begin
      fail("stream active in reset");
    end
    event_fired = qtab_csel_event_valid && qtab_csel_event_ready;
    reselect_fired = port_csel_reselect_valid && port_csel_reselect_ready;
    serve_fired = port_csel_serve_valid && port_csel_serve_ready;
    serve_enters = rst_n && dut.grant_serve;
    event_enters   = event_fired && ((qtab_csel_event.kind == SUB_EV_ACTIVATE) ||
                                     dut.grant_served || dut.grant_wake);
    if (int'(event_enters) + int'(reselect_fired) + int'(serve_enters) > 1) begin
      fail($sformatf("two records taken in one cycle"));
    end
    if (rst_n && dut.grant_retry) loop_retries++;
    // a loop record that enters ahead of an older held record
    if (rst_n && dut.grant_serve && dut.serve_held_q[0] && (dut.serve_index != 0)) begin
      serve_passed++;
    end
    if (rst_n && ($countones(dut.serve_held_q) > serve_held_max)) begin
      serve_held_max = $countones(dut.serve_held_q);
    end
    return_fired = shaper_csel_return_valid && shaper_csel_return_ready;
    if (rst_n && dut.return_held_q && dut.return_owed) returns_held++;
    if (rst_n && ($countones(dut.u_shape.slot_valid_q) > answers_held_max)) begin
      answers_held_max = $countones(dut.u_shape.slot_valid_q);
    end
    // A served record may wait in the input buffer, so its take is counted
    // when it enters stage 0.
    if (serve_fired) begin
      serves_taken++;
      draw_answer(port_csel_serve);
    end
    if (serve_enters) begin
      loop_take_cycle[dut.serve_head.sub] = cycle;
      loop_was_parked[dut.serve_head.sub] = 1'b0;
      owed_at_take[dut.serve_head.sub] = group_owed(int'(dut.serve_head.sub)) - 1;
    end

    // A loop record that proceeds in stage 1 was taken before any record in
    // stage 0 now, so it is applied first.
    if (rst_n && dut.valid_s1 && dut.op_s1.loop) begin
      if (dut.park_s1) begin
        loop_parked++;
        loop_was_parked[dut.op_s1.decide.sub] = 1'b1;
      end else begin
        loop_fast++;
        check_proceed(int'(dut.op_s1.decide.sub), int'(dut.op_s1.decide.cls));
        model_served(loop_record[dut.op_s1.decide.sub]);
      end
    end
    if (event_fired || reselect_fired) begin
      last_progress = cycle;
      transfer_count++;
      if (first_transfer_cycle < 0) first_transfer_cycle = cycle;
      last_transfer_cycle = cycle;
    end
    if (event_fired) begin
      event_transfer_cycle = cycle;
      if (qtab_csel_event.kind == SUB_EV_ACTIVATE) begin
        model_activate(qtab_csel_event, active_bank);
      end else begin
        if (dut.grant_served) draw_answer(qtab_csel_event.decide);
        if (dut.grant_served || dut.grant_wake) model_served(qtab_csel_event);
        last_view_ahead[qtab_csel_event.decide.sub] = qtab_csel_ahead;
        if (views_owed[qtab_csel_event.decide.sub] > 0) views_owed[qtab_csel_event.decide.sub]--;
      end
    end
    if (reselect_fired) begin
      model_reselect(port_csel_reselect);
    end
    if (rst_n && dut.grant_restore) begin
      restores_seen++;
      model_restore(int'(dut.restore_port), int'(dut.restore_sub), active_bank);
    end
    if (rst_n && dut.grant_return) begin
      last_progress = cycle;
      model_shaper_return(dut.return_q, active_bank);
    end

    if (csel_dwrr_head_valid && csel_dwrr_head_ready) begin
      last_progress = cycle;
      check_head(csel_dwrr_head);
    end
    if (csel_port_backlog_valid) begin
      check_backlog();
    end
    if (csel_errlog_valid) begin
      if (errlog_q.size() == 0) begin
        fail($sformatf("unexpected error log record, cause %0d", csel_errlog_rec.cause));
      end else begin
        err_rec_t want;
        want = errlog_q.pop_front();
        if (csel_errlog_rec !== want) begin
          fail($sformatf("error log record %p, want %p", csel_errlog_rec, want));
        end
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      qtab_csel_event_valid    <= 1'b0;
      port_csel_reselect_valid <= 1'b0;
      port_csel_serve_valid    <= 1'b0;
    end else if (!qtab_csel_event_valid || event_fired) begin
      qtab_csel_event_valid <= 1'b0;
      event_send = (event_q.size() > 0) && ($urandom_range(0, 99) >= gap_percent) &&
          ($urandom_range(0, 99) >= view_gap_percent);
      if (event_send && (event_gate_q[0] < serves_taken)) begin
        qtab_csel_event_valid <= 1'b1;
        qtab_csel_event       <= event_q.pop_front();
        qtab_csel_ahead       <= event_ahead_q.pop_front();
        void'(event_gate_q.pop_front());
      end
    end
    if (rst_n && (!port_csel_serve_valid || serve_fired)) begin
      port_csel_serve_valid <= 1'b0;
      if (serve_q.size() > 0 && $urandom_range(0, 99) >= gap_percent) begin
        port_csel_serve_valid <= 1'b1;
        port_csel_serve       <= serve_q.pop_front();
      end
    end
    shaper_csel_answer_valid <= 1'b0;
    if (rst_n && answer_q.size() > 0 && answer_q[0].due <= cycle) begin
      shaper_csel_answer_valid <= 1'b1;
      shaper_csel_answer       <= answer_q.pop_front().answer;
    end
    if (!rst_n || !shaper_csel_return_valid || return_fired) begin
      shaper_csel_return_valid <= 1'b0;
      if (rst_n) begin
        foreach (return_q[index]) begin
          if (return_q[index].due <= cycle) begin
            shaper_csel_return_valid <= 1'b1;
            shaper_csel_return       <= return_q[index].node;
            return_q.delete(index);
            break;
          end
        end
      end
    end
    return_fired <= 1'b0;
    if (rst_n && (!port_csel_reselect_valid || reselect_fired)) begin
      port_csel_reselect_valid <= 1'b0;
      if (reselect_q.size() > 0 && $urandom_range(0, 99) >= gap_percent) begin
        port_csel_reselect_valid <= 1'b1;
        port_csel_reselect       <= reselect_q.pop_front();
      end
    end
    event_fired          <= 1'b0;
    reselect_fired       <= 1'b0;
    serve_fired          <= 1'b0;
    csel_dwrr_head_ready <= ($urandom_range(0, 99) < ready_percent);
    if ($urandom_range(0, 99) < bank_toggle_percent) begin
      active_bank <= !active_bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Shaper role
  // ---------------------------------------------------------------------------
  // Every served record is answered in the order the class selector took it,
  // after a random delay. The tier is drawn when the record is taken, so the
  // model applies it in the order the design does. A shaped subscriber is
  // returned once, and an excess one may be told that its committed tokens
  // are back, both after the answer.

  typedef struct {
    shaper_answer_t answer;
    longint         due;
  } answer_item_t;

  typedef struct {
    shaper_return_t node;
    longint         due;
  } return_item_t;

  answer_item_t answer_q                 [       $];
  return_item_t return_q                 [       $];
  shaper_tier_e tier_drawn               [NUM_SUBS] [$];
  int           answer_delay_max;
  int           return_delay_min;
  int           return_delay_max;
  int           shaped_percent;
  int           excess_percent;
  int           committed_return_percent;
  int           answers_held_max;
  int           returns_held;
  int           returns_seen             [       3];
  int           rekeys_seen;
  int           suppressed_seen;

  // Tier of a served record, drawn when the record is taken
  function automatic void draw_answer(input decide_t decide);
    answer_item_t item;
    return_item_t later;
    int           pick;
    longint       last_due;
    pick = $urandom_range(0, 99);
    item.answer = '0;
    item.answer.group = decide.group;
    item.answer.port = decide.port;
    item.answer.sub = decide.sub;
    item.answer.tier              = (pick < shaped_percent) ? SHAPER_TIER_SHAPED :
        (pick < shaped_percent + excess_percent) ? SHAPER_TIER_EXCESS : SHAPER_TIER_COMMITTED;
    // A subscriber with shaper profile 0 is always answered committed
    if (cfg_table[decide.cfg_bank][decide.sub].shaper_profile == '0) begin
      item.answer.tier = SHAPER_TIER_COMMITTED;
    end
    last_due = (answer_q.size() > 0) ? answer_q[$].due : cycle;
    item.due = cycle + longint'($urandom_range(0, answer_delay_max));
    if (item.due <= last_due) item.due = last_due + 1;
    answer_q.push_back(item);
    tier_drawn[decide.sub].push_back(item.answer.tier);
    later.node = '0;
    later.node.node = decide.sub;
    later.due = item.due + longint'($urandom_range(return_delay_min, return_delay_max));
    if (item.answer.tier == SHAPER_TIER_SHAPED) begin
      later.node.kind = RETURN_SUB_UNSHAPED;
      later.node.tier = tier_e'($urandom_range(0, 1));
      return_q.push_back(later);
    end else if (item.answer.tier == SHAPER_TIER_EXCESS && $urandom_range(
            0, 99
        ) < committed_return_percent) begin
      later.node.kind = RETURN_SUB_COMMITTED;
      later.node.tier = TIER_COMMITTED;
      return_q.push_back(later);
    end
  endfunction

  // The answer takes effect when its record is applied
  function automatic void model_answer(input int sub);
    shaper_tier_e tier;
    if (tier_drawn[sub].size() == 0) begin
      fail($sformatf("served record of sub %0d applied before it was answered", sub));
      return;
    end
    tier = tier_drawn[sub].pop_front();
    if (tier == SHAPER_TIER_SHAPED) begin
      if (m_shaped[sub]) fail($sformatf("sub %0d served while shaped", sub));
      m_shaped[sub] = 1'b1;
    end else begin
      m_excess[sub] = (tier == SHAPER_TIER_EXCESS);
    end
  endfunction

  // A return is re-stamped like a restore. An unshaped subscriber that holds a
  // head is re-headed from all its classes and activated in the return's
  // tier. A re-key is sent only for a subscriber held in the excess tier.
  function automatic void model_shaper_return(input shaper_return_t node, input logic bank);
    int       sub;
    int       port;
    int       choice;
    bit       present;
    sub_cfg_t cfg;
    decide_t  decide;
    expect_t  item;
    sub  = node.node;
    cfg  = cfg_table[bank][sub];
    port = port_of(cfg.group);
    model_restamp(sub, port, -1);
    model_vtime(sub, 0, port);
    present         = m_head_valid[sub] && !m_deferred[sub];
    decide          = '0;
    decide.group    = cfg.group;
    decide.port     = PORT_W'(port);
    decide.sub      = SUB_W'(sub);
    decide.cfg_bank = bank;
    returns_seen[node.kind]++;
    if (node.kind == RETURN_SUB_UNSHAPED) begin
      if (present) begin
        choice = model_choose(sub, allowed_table[port], 1'b1);
        model_take_head(sub, choice, m_sub_start[sub], cfg.recip_weight);
      end
      if (m_shaped[sub]) begin
        m_shaped[sub] = 1'b0;
        m_excess[sub] = (node.tier == TIER_EXCESS);
        if (present) begin
          decide.cls       = CLASS_W'(m_head_cls[sub]);
          decide.length    = LEN_W'(m_head_length[sub]);
          decide.tier      = node.tier;
          item.head        = model_output(SUB_EV_ACTIVATE, decide, sub, 1'b1, cfg);
          item.full_decide = 1'b1;
          expect_q.push_back(item);
        end
      end
    end else if (!m_shaped[sub]) begin
      if (m_excess[sub] && present) begin
        m_excess[sub]    = 1'b0;
        decide.cls       = CLASS_W'(m_head_cls[sub]);
        decide.length    = LEN_W'(m_head_length[sub]);
        item.head        = model_output(SUB_EV_REKEY, decide, sub, 1'b1, cfg);
        item.full_decide = 1'b1;
        expect_q.push_back(item);
      end
      m_excess[sub] = 1'b0;
    end
  endfunction

  function automatic bit shaper_idle();
    return answer_q.size() == 0 && return_q.size() == 0 && !shaper_csel_return_valid &&
        !dut.return_held_q;
  endfunction

  // A loop record may proceed only on the view of its subscriber's last
  // decision, with the frame behind its head known and at most two dequeues
  // of the queue in flight. A record that tried again had its earlier view
  // taken in the meantime.
  function automatic void check_proceed(input int sub, input int cls);
    queue_ahead_t ahead;
    ahead = last_view_ahead[sub][cls];
    if ((owed_at_take[sub] != 0 && !loop_was_parked[sub]) || int'(ahead.head_seq) != loop_seq[sub] ||
        !ahead.ahead[0].valid || ahead.inflight > 2) begin
      fail($sformatf("sub %0d class %0d proceeded without a usable look-ahead", sub, cls));
    end
  endfunction

  function automatic void check_head(input sub_head_t seen);
    expect_t   item;
    sub_head_t want;
    int        sub;
    if (expect_q.size() == 0) begin
      fail($sformatf("unexpected subscriber head for sub %0d", seen.decide.sub));
      return;
    end
    item = expect_q.pop_front();
    want = item.head;
    if (!want.head.valid || !item.full_decide) begin
      // An invalid head names no class or length.
      seen.head.cls      = want.head.cls;
      seen.head.length   = want.head.length;
      seen.head.tier     = want.head.tier;
      seen.head.sub      = want.head.sub;
      seen.decide.cls    = want.decide.cls;
      seen.decide.length = want.decide.length;
    end
    if (seen !== want) begin
      fail($sformatf(
           "subscriber head mismatch\n  seen kind %0d sub %0d head %0d/%0d/%0d stamps %h %h q %0d/%0d decide %p\n  want kind %0d sub %0d head %0d/%0d/%0d stamps %h %h q %0d/%0d decide %p",
           seen.kind,
           seen.decide.sub,
           seen.head.valid,
           seen.head.cls,
           seen.head.length,
           seen.stamps.start,
           seen.stamps.finish,
           seen.quantum,
           seen.quantum_recip,
           seen.decide,
           want.kind,
           want.decide.sub,
           want.head.valid,
           want.head.cls,
           want.head.length,
           want.stamps.start,
           want.stamps.finish,
           want.quantum,
           want.quantum_recip,
           want.decide
           ));
    end
    sub = seen.decide.sub;
    heads_seen[seen.kind]++;
    if (seen.kind == SUB_EV_SERVED && loop_take_cycle[sub] >= 0) begin
      if (int'(cycle - loop_take_cycle[sub]) > loop_latency_max && !loop_was_parked[sub]) begin
        loop_latency_max = int'(cycle - loop_take_cycle[sub]);
      end
      loop_take_cycle[sub] = -1;
    end
    if (!seen.head.valid) heads_invalid[seen.kind]++;
    unique case (seen.kind)
      SUB_EV_SERVED: begin
        locked[sub] = 1'b0;
        received_head[sub] = seen.head;
        in_group[sub] = seen.head.valid && !seen.shaped;
      end
      SUB_EV_ACTIVATE: begin
        if (in_group[sub]) fail($sformatf("sub %0d announced twice to its group", sub));
        received_head[sub] = seen.head;
        in_group[sub] = 1'b1;
      end
      SUB_EV_REKEY: begin
        if (!in_group[sub] || received_head[sub].tier != TIER_EXCESS) begin
          fail($sformatf("re-key of sub %0d, which its group does not hold in the excess tier", sub
               ));
        end
        received_head[sub].tier = TIER_COMMITTED;
        rekeys_seen++;
      end
      default: begin
        locked[sub] = 1'b0;
        if (seen.head.valid) received_head[sub] = seen.head;
        in_group[sub] = seen.head.valid;
      end
    endcase
    if (cycle - event_transfer_cycle > latency_seen && expect_q.size() == 0) begin
      latency_seen = int'(cycle - event_transfer_cycle);
    end
  endfunction

  function automatic void check_backlog();
    backlog_t want;
    if (backlog_q.size() == 0) begin
      fail($sformatf(
           "unexpected backlog change group %0d class %0d",
           csel_port_backlog_group,
           csel_port_backlog_cls
           ));
      return;
    end
    want = backlog_q.pop_front();
    if (csel_port_backlog_group !== want.group || csel_port_backlog_cls !== want.cls ||
        csel_port_backlog_up !== want.up) begin
      fail($sformatf(
           "backlog change mismatch: seen %0d/%0d/%0d want %0d/%0d/%0d",
           csel_port_backlog_group,
           csel_port_backlog_cls,
           csel_port_backlog_up,
           want.group,
           want.cls,
           want.up
           ));
    end
  endfunction

  function automatic void world_reset();
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      received_head[sub] = '0;
      locked[sub]        = 1'b0;
      in_group[sub]      = 1'b0;
      views_owed[sub]    = 0;
      for (int cls = 0; cls < CLASSES; cls++) begin
        world_queue[sub][cls].delete();
        world_announced[sub][cls] = 1'b0;
        world_seq[sub][cls]       = 0;
      end
    end
    serve_q.delete();
    serves_pushed = 0;
    serves_taken  = 0;
    answer_q.delete();
    return_q.delete();
    for (int sub = 0; sub < NUM_SUBS; sub++) tier_drawn[sub].delete();
  endfunction

  // Backdoor flip of one stored bit of a row. Row bits below 46 sit in the
  // first register-file column of the reduced build.
  task automatic flip_look_bit(input int row, input int bit_index);
    dut.u_defer.u_look.g_copy[0].u_array.g_tiles.g_row[0].g_col[0].g_macro.u_macro.mem[row][bit_index] =
        !dut.u_defer.u_look.g_copy[0].u_array.g_tiles.g_row[0].g_col[0].g_macro.u_macro.mem[row][bit_index];
  endtask

  task automatic flip_bit(input int row, input int bit_index);
    dut.u_ram.g_copy[0].u_array.g_tiles.g_row[0].g_col[0].g_macro.u_macro.mem[row][bit_index] =
        !dut.u_ram.g_copy[0].u_array.g_tiles.g_row[0].g_col[0].g_macro.u_macro.mem[row][bit_index];
  endtask

  // ---------------------------------------------------------------------------
  // Sequencing helpers
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    while (event_q.size() > 0 || reselect_q.size() > 0 || qtab_csel_event_valid ||
           serve_q.size() > 0 || port_csel_serve_valid || (dut.serve_held_q != '0) ||
           port_csel_reselect_valid || expect_q.size() > 0 || dut.defer_walking ||
           !shaper_idle() || (dut.u_shape.slot_valid_q != '0) ||
           (dut.inflight_valid_q != '0) || (dut.u_defer.allowed_prev_q != port_csel_allowed)) begin
      @(posedge clk);
      if (cycle - last_progress > STALL_LIMIT) begin
        $fatal(1, "no progress for %0d cycles: %0d records and %0d heads outstanding", STALL_LIMIT,
               event_q.size() + reselect_q.size(), expect_q.size());
      end
    end
    wait_cycles(12);
    if (backlog_q.size() > 0) begin
      fail($sformatf("%0d backlog changes were not seen", backlog_q.size()));
      backlog_q.delete();
    end
    check_deferred();
  endtask

  // Once the walks are done, no deferred subscriber may have a class that its
  // port allows.
  function automatic void check_deferred();
    int port;
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      port = config_port(sub, 1'b0);
      for (int cls = 0; cls < CLASSES; cls++) begin
        if (m_deferred[sub] && m_announced[sub][cls] && allowed_table[port][cls]) begin
          fail($sformatf(
               "sub %0d is still deferred although port %0d allows its class %0d", sub, port, cls));
        end
      end
    end
  endfunction

  // Waits until the head of the subscriber is known and the subscriber is free.
  task automatic wait_head(input int sub);
    longint start;
    start = cycle;
    while (locked[sub] || expect_q.size() > 0 || event_q.size() > 0 || qtab_csel_event_valid) begin
      @(posedge clk);
      if (cycle - start > STALL_LIMIT) $fatal(1, "sub %0d head never arrived", sub);
    end
    @(negedge clk);
  endtask

  task automatic table_access(input int row_number, input bit write, input class_row_t data,
                              input bit want_error, output class_row_t row);
    @(negedge clk);
    csr_csel_ind_valid    <= 1'b1;
    csr_csel_ind          <= '0;
    csr_csel_ind.table_id <= TBL_CLASS_ROW;
    csr_csel_ind.row      <= IND_ROW_W'(row_number);
    csr_csel_ind.write    <= write;
    csr_csel_ind.data     <= IND_DATA_W'(data);
    @(negedge clk);
    csr_csel_ind_valid <= 1'b0;
    while (!csel_csr_ind_valid) @(negedge clk);
    if (csel_csr_ind.error !== want_error) begin
      fail($sformatf(
           "class row %0d access error flag %0d, want %0d",
           row_number,
           csel_csr_ind.error,
           want_error
           ));
    end
    row = class_row_t'(csel_csr_ind.data[CLASS_ROW_W-1:0]);
  endtask

  task automatic read_row(input int sub, output class_row_t row);
    table_access(sub, 1'b0, '0, 1'b0, row);
  endtask

  function automatic bit ext_equal(input ext_stamp_t seen, input longint want);
    return (longint'(seen) & EXT_MASK) == (want & EXT_MASK);
  endfunction

  task automatic check_row(input int sub);
    class_row_t row;
    read_row(sub, row);
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (row.announced[cls] !== m_announced[sub][cls]) begin
        fail($sformatf(
             "row %0d class %0d announced %0d, model %0d",
             sub,
             cls,
             row.announced[cls],
             m_announced[sub][cls]
             ));
      end
      if (m_announced[sub][cls] && row.head_length[cls] !== LEN_W'(m_length[sub][cls])) begin
        fail($sformatf(
             "row %0d class %0d length %0d, model %0d",
             sub,
             cls,
             row.head_length[cls],
             m_length[sub][cls]
             ));
      end
    end
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      if (row.fair[index].start !== STAMP_W'(m_start[sub][index+STRICT_CLASSES]) || !ext_equal(
              row.fair[index].finish, m_finish[sub][index+STRICT_CLASSES]
          )) begin
        fail($sformatf(
             "row %0d class %0d stamps %h %h, model %h %h",
             sub,
             index + STRICT_CLASSES,
             row.fair[index].start,
             row.fair[index].finish,
             m_start[sub][index+STRICT_CLASSES],
             m_finish[sub][index+STRICT_CLASSES]
             ));
      end
    end
    if (row.deferred !== m_deferred[sub] || row.listed !== m_listed[sub]) begin
      fail($sformatf(
           "row %0d deferred %0d listed %0d, model %0d %0d",
           sub,
           row.deferred,
           row.listed,
           m_deferred[sub],
           m_listed[sub]
           ));
    end
    if (!ext_equal(row.vtime, m_vtime[sub])) begin
      fail($sformatf("row %0d virtual time %h, model %h", sub, row.vtime, m_vtime[sub]));
    end
    if (row.head.valid !== m_head_valid[sub] ||
        (m_head_valid[sub] && (row.head.cls !== CLASS_W'(m_head_cls[sub]) ||
                               row.head.length !== LEN_W'(m_head_length[sub]) ||
                               row.head.sub !== SUB_W'(sub)))) begin
      fail($sformatf(
           "row %0d head %0d/%0d/%0d, model %0d/%0d/%0d",
           sub,
           row.head.valid,
           row.head.cls,
           row.head.length,
           m_head_valid[sub],
           m_head_cls[sub],
           m_head_length[sub]
           ));
    end
    if (!ext_equal(
            row.sub.start, m_sub_start[sub]
        ) || !ext_equal(
            row.sub.finish, m_sub_finish[sub]
        )) begin
      fail($sformatf(
           "row %0d subscriber stamps %h %h, model %h %h",
           sub,
           row.sub.start,
           row.sub.finish,
           m_sub_start[sub],
           m_sub_finish[sub]
           ));
    end
  endtask

  task automatic check_all_rows();
    drain();
    for (int sub = 0; sub < NUM_SUBS; sub++) check_row(sub);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration set-up
  // ---------------------------------------------------------------------------

  function automatic void config_random(input int unsigned recip_low,
                                        input int unsigned recip_high);
    for (int bank = 0; bank < 2; bank++) begin
      for (int sub = 0; sub < NUM_SUBS; sub++) begin
        cfg_table[bank][sub].group          = GROUP_W'($urandom_range(0, GROUPS_MAX - 1));
        cfg_table[bank][sub].recip_weight   = RECIP_W'($urandom_range(recip_low, recip_high));
        cfg_table[bank][sub].quantum        = QUANTUM_W'($urandom());
        cfg_table[bank][sub].quantum_recip  = QRECIP_W'($urandom());
        cfg_table[bank][sub].class_profile  = PROFILE_W'($urandom_range(0, CLASS_PROFILES - 1));
        // A quarter of the subscribers are unshaped, whose records leave
        // without their answers
        cfg_table[bank][sub].shaper_profile = SHAPER_PROFILE_W'($urandom());
        if (cfg_table[bank][sub].shaper_profile[SHAPER_PROFILE_W-1-:2] == '0) begin
          cfg_table[bank][sub].shaper_profile = '0;
        end
      end
      for (int profile = 0; profile < CLASS_PROFILES; profile++) begin
        for (int index = 0; index < FAIR_CLASSES; index++) begin
          profile_table[bank][profile].recip_weight[index] =
              RECIP_W'($urandom_range(recip_low, recip_high));
        end
      end
    end
    // Bank 1 keeps each subscriber in its bank 0 group.
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      cfg_table[1][sub].group = cfg_table[0][sub].group;
    end
    for (int port = 0; port < NUM_PORTS; port++) allowed_table[port] = '1;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_strict();
    for (int sub = 0; sub < 4; sub++) begin
      enqueue(sub, 2, random_length());
      for (int count = 0; count < 3; count++) begin
        enqueue(sub, 3, random_length());
        enqueue(sub, 1, random_length());
        enqueue(sub, 0, random_length());
        enqueue(sub, 5, random_length());
      end
    end
    drain();
    for (int sub = 0; sub < 4; sub++) begin
      served_order.delete();
      while (received_head[sub].valid && served_order.size() < 20) begin
        serve(sub, active_bank, 1'b0);
        wait_head(sub);
      end
      // The first head was committed before the strict classes arrived.
      for (int index = 1; index < served_order.size(); index++) begin
        int rank_prev;
        int rank_this;
        rank_prev = (served_order[index-1] < STRICT_CLASSES) ? served_order[index-1] : 2;
        rank_this = (served_order[index] < STRICT_CLASSES) ? served_order[index] : 2;
        if (index > 1 && rank_this < rank_prev) begin
          fail($sformatf(
               "sub %0d served class %0d after class %0d",
               sub,
               served_order[index],
               served_order[index-1]
               ));
        end
      end
      if (served_order.size() != 13) begin
        fail($sformatf("sub %0d served %0d frames, want 13", sub, served_order.size()));
      end
      if (served_order[1] != 0 || served_order[4] != 1) begin
        fail($sformatf("sub %0d strict classes not served first", sub));
      end
      check_row(sub);
    end
  endtask

  // Shares of classes 2 to 7 with weights 3:1:2:6:4:8, whose reciprocals are
  // exact, against the fluid share of every frame served so far.
  task automatic test_share();
    int unsigned weight     [FAIR_CLASSES] = '{3, 1, 2, 6, 4, 8};
    int unsigned weight_sum;
    int          decisions;
    longint      total;
    real         lag;
    real         lag_max    [FAIR_CLASSES];
    real         worst;
    int          sub;
    sub = 0;
    weight_sum = 0;
    foreach (weight[index]) weight_sum += weight[index];
    for (int bank = 0; bank < 2; bank++) begin
      cfg_table[bank][sub].class_profile = '0;
      for (int index = 0; index < FAIR_CLASSES; index++) begin
        profile_table[bank][0].recip_weight[index] = RECIP_W'((256 * weight_sum) / weight[index]);
      end
    end
    for (int cls = STRICT_CLASSES; cls < CLASSES; cls++) begin
      enqueue(sub, cls, random_length());
      enqueue(sub, cls, random_length());
    end
    drain();
    for (int cls = 0; cls < CLASSES; cls++) begin
      served_bytes[sub][cls] = 0;
    end
    foreach (lag_max[index]) lag_max[index] = 0.0;
    decisions = 3000;
    total = 0;
    for (int count = 0; count < decisions; count++) begin
      int cls;
      cls = received_head[sub].cls;
      total += received_head[sub].length;
      serve(sub, active_bank, 1'b1);
      for (int index = 0; index < FAIR_CLASSES; index++) begin
        lag = real'(total) * weight[index] / weight_sum -
            real'(served_bytes[sub][index+STRICT_CLASSES]);
        if (lag < 0.0) lag = -lag;
        if (lag > lag_max[index]) lag_max[index] = lag;
      end
      wait_head(sub);
    end
    worst = 0.0;
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      $display(
          "MEASURE csel_share class=%0d weight=%0d/%0d bytes=%0d fluid=%0.0f max_lag_bytes=%0.0f",
          index + STRICT_CLASSES, weight[index], weight_sum,
          served_bytes[sub][index+STRICT_CLASSES], real'(total) * weight[index] / weight_sum,
          lag_max[index]);
      if (lag_max[index] > worst) worst = lag_max[index];
    end
    $display(
        "MEASURE csel_share decisions=%0d total_bytes=%0d worst_lag_bytes=%0.0f bound_bytes=%0d",
        decisions, total, worst, FRAME_MAX);
    if (worst > real'(FRAME_MAX)) begin
      fail($sformatf("a class strayed %0.0f bytes from its fluid share, more than one frame", worst
           ));
    end
    check_row(sub);
  endtask

  // Classes 3 and 4 tie on start after the first service of each, ahead of
  // V, and class 4 has the smaller finish. V jumps onto the tied start, which
  // makes both eligible, so class 4 must win. Subscriber 0 is served by the
  // queue table and subscriber 1 through the loop.
  task automatic test_tie();
    int want[$] = '{3, 4, 4, 3};
    ahead_fill_percent = 100;
    for (int sub = 0; sub < 2; sub++) begin
      for (int bank = 0; bank < 2; bank++) begin
        cfg_table[bank][sub].class_profile = '0;
        profile_table[bank][0].recip_weight[1] = RECIP_W'(8192);
        profile_table[bank][0].recip_weight[2] = RECIP_W'(4096);
      end
      enqueue(sub, 3, 500);
      enqueue(sub, 3, 1500);
      enqueue(sub, 4, 1000);
      enqueue(sub, 4, 100);
    end
    drain();

    for (int sub = 0; sub < 2; sub++) begin
      served_order.delete();
      while (received_head[sub].valid) begin
        if (sub == 0) begin
          serve(sub, active_bank, 1'b0);
        end else begin
          served_order.push_back(int'(received_head[sub].cls));
          serve_loop(sub, active_bank, 1'b0);
        end
        wait_head(sub);
      end
      if (served_order != want) begin
        fail($sformatf("sub %0d served classes %p, want %p", sub, served_order, want));
      end
      check_row(sub);
    end
  endtask

  task automatic random_traffic(input int operations, input int reselect_percent,
                                input bit random_allowed, input int cls_low = 0,
                                input int cls_high = CLASSES - 1, input int mask_period = 400,
                                input bit sparse = 1'b0);
    for (int count = 0; count < operations; count++) begin
      int sub;
      int pick;
      sub  = $urandom_range(0, NUM_SUBS - 1);
      pick = $urandom_range(0, 99);
      if (pick < 45) begin
        enqueue(sub, $urandom_range(cls_low, cls_high), random_length());
      end else if (can_serve(sub)) begin
        if (pick < 100 - reselect_percent) begin
          serve(sub, logic'($urandom_range(0, 1)), 1'b0);
        end else begin
          reselect(sub, CLASSES'($urandom()), logic'($urandom_range(0, 1)));
        end
      end
      if ($urandom_range(0, 3) == 0) @(negedge clk);
      if (event_q.size() > 8) begin
        while (event_q.size() > 2) @(negedge clk);
      end
      // Table reads meet the traffic in the event lane. Their rows are
      // compared only after a drain.
      if (count % 50 == 25) begin
        class_row_t row;
        table_access($urandom_range(0, NUM_SUBS - 1), 1'b0, '0, 1'b0, row);
      end
      if (count % mask_period == mask_period - 1) begin
        check_all_rows();
        if (random_allowed) begin
          for (int port = 0; port < NUM_PORTS; port++) begin
            allowed_table[port] = sparse ? (CLASSES'($urandom()) & CLASSES'($urandom())) :
                (CLASSES'($urandom()) | CLASSES'($urandom()));
          end
        end
      end
    end
    check_all_rows();
  endtask

  task automatic serve_everything();
    bit busy;
    busy = 1'b1;
    while (busy) begin
      busy = 1'b0;
      for (int sub = 0; sub < NUM_SUBS; sub++) begin
        if (can_serve(sub)) begin
          serve(sub, active_bank, 1'b0);
          busy = 1'b1;
        end
      end
      drain();
    end
  endtask

  task automatic test_wrap();
    longint vtime_max;
    longint finish_max;
    // Few shared classes per subscriber, so V often jumps to a far start.
    config_random(RECIP_MAX - (RECIP_MAX >> 3), RECIP_MAX);
    random_traffic(1200, 5, 1'b0, 3, 4);
    random_traffic(600, 5, 1'b0);
    serve_everything();
    check_all_rows();
    vtime_max  = 0;
    finish_max = 0;
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      if (m_vtime[sub] > vtime_max) vtime_max = m_vtime[sub];
      if (m_sub_finish[sub] > finish_max) finish_max = m_sub_finish[sub];
    end
    $display("MEASURE csel_wrap vtime_max=%0d sub_finish_max=%0d wraps=%0d", vtime_max, finish_max,
             vtime_max >> STAMP_W);
    if (vtime_max < (64'd1 << STAMP_W) || finish_max < (64'd1 << STAMP_W)) begin
      fail($sformatf("stamps never passed 2^32, so the wrap was not exercised"));
    end
  endtask

  task automatic test_dr01();
    class_row_t row;
    int         sub;
    sub = 5;
    for (int bank = 0; bank < 2; bank++) begin
      profile_table[bank][cfg_table[bank][sub].class_profile].recip_weight[2] = RECIP_W'(RECIP_MAX);
    end
    // One frame leaves the class idle with its finish far above V.
    enqueue(sub, 4, FRAME_MAX);
    wait_head(sub);
    serve(sub, 1'b0, 1'b0);
    wait_head(sub);
    if (received_head[sub].valid) fail($sformatf("sub %0d still has a head", sub));
    check_row(sub);
    if (m_finish[sub][4] <= m_vtime[sub])
      fail($sformatf("set-up did not leave the finish above V"));

    // The lone re-activation must be eligible at once.
    enqueue(sub, 4, FRAME_MAX);
    wait_head(sub);
    if (!received_head[sub].valid || received_head[sub].cls != 4) begin
      fail($sformatf("lone re-activation produced no head"));
    end
    read_row(sub, row);
    if (row.vtime.value !== row.fair[2].start) begin
      fail($sformatf("V %h did not jump to the start %h", row.vtime.value, row.fair[2].start));
    end
    check_row(sub);
    for (int count = 0; count < 4; count++) begin
      enqueue(sub, 4, random_length());
      enqueue(sub, 6, random_length());
    end
    serve_everything();
    check_row(sub);
  endtask

  task automatic test_dr10();
    class_row_t row;
    int         sub;
    sub = 2;
    for (int bank = 0; bank < 2; bank++) begin
      cfg_table[bank][sub].class_profile = PROFILE_W'(3);
      profile_table[bank][3].recip_weight[0] = RECIP_W'(256);
      profile_table[bank][3].recip_weight[1] = RECIP_W'(RECIP_MAX);
    end
    enqueue(sub, 2, 1000);
    wait_head(sub);
    serve(sub, 1'b0, 1'b0);
    wait_head(sub);

    // Class 3 alone at the smallest weight pulls V ahead by a frame's worth of
    // virtual time per decision.
    enqueue(sub, 3, FRAME_MAX);
    enqueue(sub, 3, FRAME_MAX);
    wait_head(sub);
    while (m_vtime[sub] - m_finish[sub][2] <= (64'd1 << (STAMP_W - 1)) + FRAME_MAX * 65536) begin
      serve(sub, 1'b0, 1'b1);
      wait_head(sub);
    end
    $display("MEASURE csel_dr10 behind=%0d", m_vtime[sub] - m_finish[sub][2]);
    enqueue(sub, 2, 1000);
    drain();
    read_row(sub, row);
    if (row.fair[0].start !== row.vtime.value) begin
      fail($sformatf("class 2 restarted at %h, not at V %h", row.fair[0].start, row.vtime.value));
    end
    check_row(sub);

    // A finish a whole epoch behind: class 4 has been idle since reset.
    while (m_vtime[sub] <= (64'd1 << STAMP_W) + (64'd1 << (STAMP_W - 1))) begin
      serve(sub, 1'b0, 1'b1);
      wait_head(sub);
    end
    enqueue(sub, 4, 500);
    drain();
    read_row(sub, row);
    if (row.fair[2].start !== row.vtime.value || row.vtime.epoch == '0) begin
      fail($sformatf("class 4 restarted at %h, not at V %h", row.fair[2].start, row.vtime));
    end
    check_row(sub);
  endtask

  task automatic test_allowed();
    int sub;
    int port;
    sub = 7;
    port = port_of(cfg_table[0][sub].group);
    allowed_table[port] = 8'b1111_0110;
    drain();

    // Only a blocked class: it becomes the head.
    enqueue(sub, 0, 700);
    wait_head(sub);
    if (received_head[sub].cls != 0) fail($sformatf("blocked lone class was not taken"));
    enqueue(sub, 3, 800);
    enqueue(sub, 5, 900);
    enqueue(sub, 2, 600);
    drain();

    // The port stage re-heads within the allowed classes.
    reselect(sub, allowed_table[port], 1'b0);
    wait_head(sub);
    if (!allowed_table[port][received_head[sub].cls])
      fail($sformatf("reselect chose a blocked class"));
    while (received_head[sub].valid && allowed_table[port][received_head[sub].cls]) begin
      serve(sub, 1'b0, 1'b0);
      wait_head(sub);
    end
    if (received_head[sub].valid && received_head[sub].cls != 0) begin
      fail($sformatf("with only blocked classes left the head is class %0d", received_head[sub].cls
           ));
    end

    // A shared class with the smaller finish is blocked.
    allowed_table[port] = 8'b1111_1011;
    drain();
    for (int count = 0; count < 6; count++) begin
      enqueue(sub, 2, 200);
      enqueue(sub, 6, 9000);
      enqueue(sub, 1, 300);
    end
    drain();
    while (received_head[sub].valid) begin
      if (received_head[sub].cls == 2 && m_announced[sub][6]) begin
        fail($sformatf("blocked class 2 chosen while class 6 was allowed"));
      end
      serve(sub, 1'b0, 1'b0);
      wait_head(sub);
    end
    random_traffic(600, 10, 1'b1);
  endtask

  task automatic test_reselect();
    int sub;
    int port;
    sub  = 9;
    port = config_port(sub, 1'b0);
    enqueue(sub, 2, 1500);
    enqueue(sub, 4, 700);
    enqueue(sub, 6, 64);
    drain();
    if (received_head[sub].cls != 2) fail($sformatf("first head is not class 2"));

    // A record mask without an announced class falls back to the port's mask.
    reselect(sub, 8'b0000_0011, 1'b1);
    drain();
    if (!in_group[sub]) fail($sformatf("reselect deferred a subscriber its port allows"));
    check_row(sub);

    // No allowed class: the subscriber is deferred and keeps its head.
    allowed_table[port] = 8'b0000_0011;
    reselect(sub, 8'b0000_0000, 1'b0);
    drain();
    if (in_group[sub] || !m_deferred[sub]) fail($sformatf("sub %0d was not deferred", sub));
    check_row(sub);

    // The port allows classes 4 and 6 again, and the walk restores it.
    allowed_table[port] = 8'b0101_0011;
    drain();
    if (!in_group[sub] || !(received_head[sub].cls inside {4, 6})) begin
      fail($sformatf("sub %0d was not restored within its allowed classes", sub));
    end
    check_row(sub);
    allowed_table[port] = '1;
    drain();

    reselect(sub, 8'b0101_0000, 1'b0);
    drain();
    if (!(received_head[sub].cls inside {4, 6}))
      fail($sformatf("reselect left the allowed classes"));
    check_row(sub);
    enqueue(sub, 1, 333);
    drain();
    reselect(sub, 8'b0001_0010, 1'b1);
    drain();
    if (received_head[sub].cls != 1) fail($sformatf("reselect did not take strict class 1"));
    check_row(sub);
    serve_everything();
    check_row(sub);
    random_traffic(800, 30, 1'b0);
  endtask

  // Deferral of blocked subscribers and their restore by walks and by new
  // activations. Subscribers 0 to 3 sit on port 2 and subscriber 4 on port 3.
  task automatic defer_blocked(input int sub, input int cls, input int port);
    enqueue(sub, cls, random_length());
    wait_head(sub);
    if (!in_group[sub] || allowed_table[port][received_head[sub].cls]) begin
      fail($sformatf("sub %0d has no blocked head to defer", sub));
    end
    reselect(sub, allowed_table[port], 1'b0);
    drain();
    if (in_group[sub] || !m_deferred[sub]) fail($sformatf("sub %0d was not deferred", sub));
  endtask

  task automatic test_defer_restore();
    localparam logic [CLASSES-1:0] NO_CLASS_3 = 8'b1111_0111;
    localparam logic [CLASSES-1:0] NO_CLASS_0_3_4 = 8'b1110_0110;
    int port_a;
    int port_b;
    int restores_before;
    port_a = 2;
    port_b = 3;
    for (int bank = 0; bank < 2; bank++) begin
      for (int sub = 0; sub < 4; sub++) begin
        cfg_table[bank][sub].group = GROUP_W'(port_a * GROUPS_PER_PORT_MAX + sub % 2);
      end
      cfg_table[bank][4].group = GROUP_W'(port_b * GROUPS_PER_PORT_MAX);
    end
    allowed_table[port_a] = NO_CLASS_3;
    allowed_table[port_b] = NO_CLASS_3;
    drain();

    // The class-2 frame goes first and leaves blocked class 3 as the head.
    enqueue(0, 2, 64);
    enqueue(0, 3, 64);
    wait_head(0);
    if (received_head[0].cls != 2) fail($sformatf("sub 0 did not start with class 2"));
    serve(0, 1'b0, 1'b0);
    wait_head(0);
    if (!received_head[0].valid || received_head[0].cls != 3) begin
      fail($sformatf("blocked class 3 is not the head of sub 0"));
    end
    reselect(0, allowed_table[port_a], 1'b0);
    drain();
    if (in_group[0] || !m_deferred[0]) fail($sformatf("sub 0 was not deferred"));
    check_row(0);

    // Restore once class 3 is allowed again
    allowed_table[port_a] = '1;
    drain();
    if (!in_group[0] || received_head[0].cls != 3) begin
      fail($sformatf("sub 0 was not restored with class 3"));
    end
    check_row(0);
    serve(0, 1'b0, 1'b0);
    wait_head(0);
    if (received_head[0].valid) fail($sformatf("sub 0 kept a head"));

    // A new activation in an allowed class restores a deferred subscriber,
    // and the next walk drops its stale entry without a second announcement.
    allowed_table[port_a] = NO_CLASS_3;
    drain();
    defer_blocked(1, 3, port_a);
    enqueue(1, 4, 200);
    drain();
    if (!in_group[1] || received_head[1].cls != 4) begin
      fail($sformatf("activation did not restore sub 1"));
    end
    if (!m_listed[1]) fail($sformatf("sub 1 lost its list entry before the walk"));
    allowed_table[port_a] = '1;
    drain();
    if (m_listed[1] || !in_group[1]) fail($sformatf("stale entry of sub 1 was not dropped"));
    check_row(1);
    serve_everything();

    // An activation in a blocked class leaves the subscriber deferred.
    allowed_table[port_a] = NO_CLASS_0_3_4 | 8'b0000_0001;
    drain();
    defer_blocked(2, 3, port_a);
    enqueue(2, 4, 400);
    drain();
    if (in_group[2] || !m_deferred[2]) fail($sformatf("blocked activation restored sub 2"));

    // Several deferred subscribers on one port and one on another port
    defer_blocked(0, 3, port_a);
    defer_blocked(1, 4, port_a);
    defer_blocked(3, 3, port_a);
    defer_blocked(4, 3, port_b);
    check_all_rows();

    // Only the list of the port that gains a class is walked.
    restores_before = restores_seen;
    allowed_table[port_b] = '1;
    drain();
    if (!in_group[4]) fail($sformatf("sub 4 was not restored"));
    for (int sub = 0; sub < 4; sub++) begin
      if (in_group[sub]) fail($sformatf("sub %0d on port %0d was restored", sub, port_a));
    end
    if (restores_seen != restores_before + 1) begin
      fail($sformatf("%0d restores for one deferred subscriber", restores_seen - restores_before));
    end

    // A class that no deferred subscriber holds: every entry goes back.
    allowed_table[port_a] = NO_CLASS_0_3_4;
    drain();
    restores_before = restores_seen;
    allowed_table[port_a] = NO_CLASS_0_3_4 | 8'b0000_0001;
    drain();
    if (restores_seen != restores_before + 4) begin
      fail($sformatf("walk took %0d entries, want 4", restores_seen - restores_before));
    end
    for (int sub = 0; sub < 4; sub++) begin
      if (in_group[sub] || !m_deferred[sub]) fail($sformatf("sub %0d left its list", sub));
    end
    check_all_rows();

    // All return in list order.
    allowed_table[port_a] = '1;
    drain();
    for (int sub = 0; sub < 5; sub++) begin
      if (!in_group[sub]) fail($sformatf("sub %0d was not restored", sub));
    end
    serve_everything();
    check_all_rows();
    $display("MEASURE csel_defer_restore restores=%0d", restores_seen);

    // Sparse random masks, changed often, with many reselects
    config_random(256, 1 << 16);
    ready_percent = 60;
    random_traffic(1500, 35, 1'b1, 2, 4, 60, 1'b1);
    random_traffic(1000, 35, 1'b1, 0, CLASSES - 1, 100, 1'b1);
    for (int port = 0; port < NUM_PORTS; port++) allowed_table[port] = '1;
    drain();
    serve_everything();
    check_all_rows();
    $display("MEASURE csel_defer_restore restores_total=%0d deferrals=%0d", restores_seen,
             heads_invalid[SUB_EV_RESELECT]);
    if (heads_invalid[SUB_EV_RESELECT] < 20)
      fail($sformatf("too few deferrals in the random part"));
  endtask

  // Table writes of rows on deferred lists while other subscribers carry
  // traffic. Subscribers 0 to 2 wait on port 2 and 3 and 4 on port 3,
  // subscriber 5 is idle on port 2, and 6 to 15 carry the traffic on the
  // other ports. Every write carries deferral fields opposite to the row's,
  // as stale software data would, and the row must keep its own.
  task automatic traffic_on(input int operations, input int sub_low, input int sub_high);
    for (int count = 0; count < operations; count++) begin
      int sub;
      int pick;
      sub  = $urandom_range(sub_low, sub_high);
      pick = $urandom_range(0, 99);
      if (pick < 45) begin
        enqueue(sub, $urandom_range(0, CLASSES - 1), random_length());
      end else if (can_serve(sub)) begin
        if (pick < 90) begin
          serve(sub, logic'($urandom_range(0, 1)), 1'b0);
        end else begin
          reselect(sub, CLASSES'($urandom()), logic'($urandom_range(0, 1)));
        end
      end
      if ($urandom_range(0, 3) == 0) @(negedge clk);
      if (event_q.size() > 8) begin
        while (event_q.size() > 2) @(negedge clk);
      end
    end
  endtask

  task automatic write_stale(input int sub);
    class_row_t row;
    class_row_t ignored;
    read_row(sub, row);
    row.deferred = !row.deferred;
    row.listed   = !row.listed;
    table_access(sub, 1'b1, row, 1'b0, ignored);
    writes_stale++;
  endtask

  function automatic int list_count(input int port);
    return int'(dut.u_defer.list_q[port].count);
  endfunction

  task automatic test_table_defer();
    localparam logic [CLASSES-1:0] NO_CLASS_3 = 8'b1111_0111;
    localparam logic [CLASSES-1:0] NO_CLASS_5 = 8'b1101_1111;
    int port_a;
    int port_b;
    int restores_before;
    port_a = 2;
    port_b = 3;
    for (int bank = 0; bank < 2; bank++) begin
      for (int sub = 0; sub < NUM_SUBS; sub++) begin
        int port;
        if (sub < 3 || sub == 5) begin
          port = port_a;
        end else if (sub < 5) begin
          port = port_b;
        end else begin
          port = (sub % 12 < port_a) ? sub % 12 : sub % 12 + 2;
        end
        cfg_table[bank][sub].group = GROUP_W'(port * GROUPS_PER_PORT_MAX + sub % 3);
      end
    end
    allowed_table[port_a] = NO_CLASS_3;
    allowed_table[port_b] = NO_CLASS_5;
    drain();
    for (int sub = 0; sub < 3; sub++) defer_blocked(sub, 3, port_a);
    defer_blocked(3, 5, port_b);
    defer_blocked(4, 5, port_b);
    check_all_rows();

    // Writes of every deferred row and of the idle row under traffic
    fork
      traffic_on(1500, 6, NUM_SUBS - 1);
      for (int round = 0; round < 6; round++) begin
        for (int sub = 0; sub < 6; sub++) write_stale(sub);
        for (int sub = 0; sub < 6; sub++) check_row(sub);
      end
    join
    drain();
    check_all_rows();
    if (list_count(port_a) != 3 || list_count(port_b) != 2) begin
      fail($sformatf(
           "lists hold %0d and %0d entries, want 3 and 2", list_count(port_a), list_count(port_b)));
    end

    // Port 2 opens class 3 while traffic runs and the rows of port 3 are
    // written. The walk restores its three subscribers in list order.
    restores_before = restores_seen;
    fork
      traffic_on(800, 6, NUM_SUBS - 1);
      begin
        allowed_table[port_a] = '1;
        while (!(in_group[0] && in_group[1] && in_group[2])) begin
          write_stale(3);
          write_stale(4);
          if (cycle - last_progress > STALL_LIMIT) begin
            fail("deferred subscribers of port 2 were not restored");
            break;
          end
        end
      end
    join
    drain();
    for (int sub = 0; sub < 3; sub++) begin
      if (!in_group[sub] || received_head[sub].cls != 3) begin
        fail($sformatf("sub %0d was not restored with class 3", sub));
      end
    end
    if (restores_seen != restores_before + 3) begin
      fail($sformatf("walk of port 2 took %0d entries, want 3", restores_seen - restores_before));
    end
    check_all_rows();

    // Port 3 opens class 5 and its list is still whole.
    restores_before = restores_seen;
    allowed_table[port_b] = '1;
    drain();
    if (!in_group[3] || !in_group[4] || restores_seen != restores_before + 2) begin
      fail($sformatf(
           "port 3 restored %0d entries, want subscribers 3 and 4", restores_seen - restores_before
           ));
    end
    serve_everything();
    check_all_rows();
    $display("MEASURE csel_table_defer stale_writes=%0d restores=%0d heads=%0d", writes_stale,
             restores_seen, heads_seen[SUB_EV_SERVED]);
  endtask

  // Served records of the head-choice loop on subscribers 0 to 7, two to a
  // group, with views that arrive late and look-ahead that is full, partial
  // or missing. Subscribers 8 to 15 take their served records from the queue
  // table meanwhile.
  task automatic loop_traffic(input int operations, input int reselect_percent, input bit refill);
    for (int count = 0; count < operations; count++) begin
      int sub;
      int pick;
      sub  = $urandom_range(0, NUM_SUBS - 1);
      pick = $urandom_range(0, 99);
      if (pick < 40) begin
        enqueue(sub, $urandom_range(0, CLASSES - 1), random_length());
      end else if (sub < NUM_SUBS / 2) begin
        if (can_serve_loop(sub)) begin
          if (pick < 100 - reselect_percent) serve_loop(sub, logic'($urandom_range(0, 1)), refill);
          else reselect(sub, CLASSES'($urandom()), logic'($urandom_range(0, 1)));
        end
      end else if (can_serve(sub)) begin
        serve(sub, logic'($urandom_range(0, 1)), 1'b0);
      end
      if ($urandom_range(0, 2) == 0) @(negedge clk);
      if (event_q.size() > 8) begin
        while (event_q.size() > 2) @(negedge clk);
      end
    end
  endtask

  task automatic test_loop();
    int fast_before;
    int latency;
    int owed_at_reset;
    // Loop subscribers share groups in pairs, so views of one group belong
    // to different subscribers.
    for (int bank = 0; bank < 2; bank++) begin
      for (int sub = 0; sub < NUM_SUBS; sub++) begin
        cfg_table[bank][sub].group = GROUP_W'((sub < NUM_SUBS / 2) ? sub / 2 : sub);
      end
    end
    loop_latency_max = 0;
    answer_delay_max = 0;

    // Deep queues and full look-ahead: nearly every record proceeds.
    ahead_fill_percent = 100;
    gap_percent = 10;
    ready_percent = 100;
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      for (int count = 0; count < 6; count++)
      enqueue(sub, $urandom_range(0, CLASSES - 1), random_length());
    end
    drain();
    fast_before = loop_fast;
    loop_traffic(1500, 0, 1'b1);
    drain();
    check_all_rows();
    latency = loop_latency_max;
    if (latency > 7) fail($sformatf("a loop record took %0d cycles to its head", latency));
    if (loop_fast - fast_before < 50) begin
      fail($sformatf("only %0d loop records proceeded on full look-ahead", loop_fast - fast_before
           ));
    end

    // Slow views: the group's next decision often finds the view of the one
    // before still owed, parks and tries again once it is in.
    view_gap_percent = 70;
    loop_traffic(1500, 0, 1'b1);
    drain();
    check_all_rows();
    view_gap_percent = 0;

    // Partial look-ahead, reselects and backpressure: records park and are
    // completed by their views.
    ahead_fill_percent = 60;
    ready_percent = 60;
    loop_traffic(2500, 15, 1'b0);
    serve_everything();
    check_all_rows();
    $display("MEASURE csel_loop proceeded=%0d parked=%0d retried=%0d take_to_head_cycles=%0d",
             loop_fast, loop_parked, loop_retries, latency);
    if (loop_retries < 10) fail($sformatf("only %0d parked records tried again", loop_retries));
    if (loop_parked < 50) fail($sformatf("only %0d loop records parked", loop_parked));

    // Reset with loop records parked and views owed, then the loop again
    ahead_fill_percent = 60;
    view_gap_percent   = 50;
    loop_traffic(300, 0, 1'b1);
    @(negedge clk);
    owed_at_reset = 0;
    for (int sub = 0; sub < NUM_SUBS; sub++) owed_at_reset += views_owed[sub];
    $display("MEASURE csel_loop views_owed_at_reset=%0d", owed_at_reset);
    rst_n = 1'b0;
    event_q.delete();
    event_ahead_q.delete();
    event_gate_q.delete();
    reselect_q.delete();
    expect_q.delete();
    backlog_q.delete();
    model_reset();
    world_reset();
    for (int sub = 0; sub < NUM_SUBS; sub++) loop_take_cycle[sub] = -1;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    while (!csel_init_done) @(negedge clk);
    check_all_rows();
    view_gap_percent = 0;
    loop_traffic(600, 10, 1'b1);
    serve_everything();
    check_all_rows();

    // Full input buffer: activations of the other subscribers take every
    // output credit but one while the output is held, so one loop record
    // enters and the others wait in the buffer until the port is refused.
    // The loop subscribers take a group each here, so that eight decisions
    // can be in flight.
    for (int sub = 0; sub < NUM_SUBS / 2; sub++) enqueue(sub, 2 + sub % 6, random_length());
    drain();
    for (int bank = 0; bank < 2; bank++) begin
      for (int sub = 0; sub < NUM_SUBS / 2; sub++) cfg_table[bank][sub].group = GROUP_W'(sub);
    end
    serve_held_max = 0;
    ready_percent  = 0;
    for (int sub = NUM_SUBS / 2; sub < NUM_SUBS; sub++) enqueue(sub, 2 + sub % 6, random_length());
    wait_cycles(60);
    for (int sub = 0; sub < NUM_SUBS / 2; sub++) begin
      if (can_serve_loop(sub)) serve_loop(sub, 1'b0, 1'b0);
    end
    wait_cycles(60);
    $display("MEASURE csel_loop buffered_max=%0d passed_older=%0d", serve_held_max, serve_passed);
    if (serve_passed == 0) fail("no loop record passed an older record of another group");
    if (serve_held_max < 4) begin
      fail($sformatf("input buffer held at most %0d records", serve_held_max));
    end
    ready_percent = 100;
    serve_everything();
    check_all_rows();
  endtask

  // A class blocked while its sibling is served neither holds V back nor
  // falls behind it, so it returns at V and shares from there.
  task automatic test_block_return();
    class_row_t row;
    int         sub;
    int         port;
    int         run;
    int         run_max;
    int         served_blocked;
    sub  = 2;
    port = config_port(sub, 1'b0);
    for (int bank = 0; bank < 2; bank++) begin
      cfg_table[bank][sub].class_profile = PROFILE_W'(3);
      profile_table[bank][3].recip_weight[0] = RECIP_W'(512);
      profile_table[bank][3].recip_weight[1] = RECIP_W'(512);
    end
    allowed_table[port] = 8'b1111_0111;
    drain();
    for (int count = 0; count < 110; count++) begin
      enqueue(sub, 2, 1500);
      enqueue(sub, 3, 1500);
    end
    wait_head(sub);

    // Class 3 is blocked for 60 frames of class 2.
    for (int count = 0; count < 60; count++) begin
      if (received_head[sub].cls != 2) begin
        fail($sformatf("class %0d served while only class 2 is allowed", received_head[sub].cls));
      end
      serve(sub, 1'b0, 1'b0);
      wait_head(sub);
    end
    read_row(sub, row);
    if (row.vtime.value - row.fair[1].start > STAMP_W'(FRAME_MAX)) begin
      fail($sformatf("blocked class 3 start %h fell behind V %h", row.fair[1].start, row.vtime.value
           ));
    end
    check_row(sub);

    // Once allowed, the two classes alternate.
    allowed_table[port] = '1;
    drain();
    run            = 0;
    run_max        = 0;
    served_blocked = 0;
    for (int count = 0; count < 40; count++) begin
      if (received_head[sub].cls == 3) begin
        run++;
        served_blocked++;
      end else begin
        run = 0;
      end
      if (run > run_max) run_max = run;
      serve(sub, 1'b0, 1'b0);
      wait_head(sub);
    end
    $display("MEASURE csel_block_return class3_frames=%0d of 40 longest_run=%0d", served_blocked,
             run_max);
    if (run_max > 2 || served_blocked < 18 || served_blocked > 22) begin
      fail($sformatf(
           "class 3 took %0d of 40 frames, up to %0d in a row, after it returned",
           served_blocked,
           run_max
           ));
    end
    check_row(sub);
    serve_everything();
  endtask

  task automatic test_bank();
    int sub;
    sub = 11;
    for (int sub_index = 0; sub_index < NUM_SUBS; sub_index++) begin
      cfg_table[1][sub_index].recip_weight  = cfg_table[0][sub_index].recip_weight + 24'd4099;
      cfg_table[1][sub_index].class_profile = cfg_table[0][sub_index].class_profile + 1'b1;
      cfg_table[1][sub_index].quantum       = cfg_table[0][sub_index].quantum ^ 16'h5a5a;
    end
    // The class being re-stamped changes weight between decisions.
    for (int count = 0; count < 4; count++) enqueue(sub, 3, random_length());
    drain();
    for (int count = 0; count < 4; count++) begin
      serve(sub, logic'(count % 2), 1'b0);
      wait_head(sub);
      check_row(sub);
    end
    // Activations capture the active bank while it toggles.
    bank_toggle_percent = 40;
    random_traffic(1200, 10, 1'b0);
    bank_toggle_percent = 0;
  endtask

  task automatic test_back_to_back();
    int     sub;
    longint cycles;
    gap_percent = 0;
    ready_percent = 100;
    answer_delay_max = 0;
    sub = 4;
    enqueue(sub, 2, 1200);
    drain();

    // A repeated activation of an announced class changes nothing.
    begin
      sub_event_t record;
      record               = '0;
      record.kind          = SUB_EV_ACTIVATE;
      record.decide.sub    = SUB_W'(sub);
      record.decide.cls    = CLASS_W'(2);
      record.decide.length = LEN_W'(77);
      push_event(record, -1);
      drain();
      check_row(sub);
    end

    // Served and activation records of one subscriber with no gap
    for (int round = 0; round < 20; round++) begin
      serve(sub, 1'b0, 1'b0);
      enqueue(sub, $urandom_range(2, 7), random_length());
      enqueue(sub, $urandom_range(0, 7), random_length());
      enqueue(sub, $urandom_range(0, 7), random_length());
      drain();
      if (!received_head[sub].valid) enqueue(sub, 2, random_length());
      drain();
      check_row(sub);
    end
    serve_everything();

    // Latency of a lone served record
    enqueue(sub, 5, 100);
    enqueue(sub, 5, 100);
    drain();
    latency_seen = 0;
    serve(sub, 1'b0, 1'b0);
    drain();
    $display("MEASURE csel_latency served_to_head_valid_cycles=%0d", latency_seen);
    if (latency_seen > 8) fail($sformatf("latency %0d cycles", latency_seen));
    serve_everything();

    // Throughput: alternating served and activation records of other subscribers
    for (int index = 0; index < NUM_SUBS; index++) enqueue(index, 2, random_length());
    drain();
    first_transfer_cycle = -1;
    transfer_count = 0;
    for (int index = 0; index < NUM_SUBS; index++) begin
      serve(index, 1'b0, 1'b0);
      enqueue((index + NUM_SUBS / 2) % NUM_SUBS, 6, random_length());
    end
    drain();
    cycles = last_transfer_cycle - first_transfer_cycle + 1;
    $display("MEASURE csel_throughput records=%0d cycles=%0d records_per_cycle=%0.2f",
             transfer_count, cycles, real'(transfer_count) / real'(cycles));
    if (transfer_count != 2 * NUM_SUBS || cycles > 2 * transfer_count) begin
      fail($sformatf("throughput below one record per lane slot"));
    end
    serve_everything();
    check_all_rows();
    gap_percent   = 20;
    ready_percent = 70;
  endtask

  // Resets in mid-traffic, with a record waiting at the port across the
  // release so that it is taken in the first cycle the selector can.
  task automatic test_reset();
    for (int round = 0; round < 3; round++) begin
      ready_percent = 60;
      random_traffic(300 + 100 * round, 15, 1'b1);
      for (int count = 0; count < 40; count++) begin
        enqueue($urandom_range(0, NUM_SUBS - 1), $urandom_range(0, CLASSES - 1), random_length());
        if (count % 4 == 0) @(negedge clk);
      end
      wait_cycles($urandom_range(0, 7));
      @(negedge clk);
      rst_n = 1'b0;
      event_q.delete();
      event_ahead_q.delete();
      event_gate_q.delete();
      reselect_q.delete();
      expect_q.delete();
      backlog_q.delete();
      model_reset();
      world_reset();
      wait_cycles(3);
      @(negedge clk);
      enqueue(round, 2, 100);
      reselect_q.push_back('{group: '0, port: '0, sub: SUB_W'(round + 1), allowed: '1,
                           cfg_bank: 1'b0});
      rst_n = 1'b1;
      while (!csel_init_done) @(negedge clk);
      check_all_rows();
    end
    random_traffic(400, 15, 1'b0);
  endtask

  // Single-bit errors are corrected and logged, double-bit errors are logged
  // and reported on a table read, and a table write restores the row.
  task automatic test_ecc();
    class_row_t row;
    err_rec_t   record;
    int         sub;
    sub = 6;
    for (int count = 0; count < 3; count++) enqueue(sub, 2, random_length());
    drain();
    flip_bit(sub, 5);
    record = '{cause: ERR_RAM_CORRECTED, source: SRC_CSEL, ram: '0, index: QUEUE_W'(sub)};
    errlog_q.push_back(record);
    serve(sub, 1'b0, 1'b0);
    drain();
    check_row(sub);
    serve_everything();
    check_row(sub);

    sub = 7;
    flip_bit(sub, 5);
    flip_bit(sub, 6);
    record = '{cause: ERR_RAM_UNCORRECTED, source: SRC_CSEL, ram: '0, index: QUEUE_W'(sub)};
    errlog_q.push_back(record);
    table_access(sub, 1'b0, '0, 1'b1, row);
    // The write reads the damaged row for its deferral fields as well.
    errlog_q.push_back(record);
    table_access(sub, 1'b1, '0, 1'b0, row);
    check_row(sub);
    table_access(NUM_SUBS, 1'b0, '0, 1'b1, row);
    wait_cycles(8);
    if (errlog_q.size() != 0) fail("error log records missing");

    // A look-ahead row read by a loop record is corrected and logged as RAM 2.
    sub = 9;
    for (int count = 0; count < 3; count++) enqueue(sub, 3, random_length());
    drain();
    serve_loop(sub, 1'b0, 1'b0);
    drain();
    flip_look_bit(sub, 5);
    record = '{cause: ERR_RAM_CORRECTED, source: SRC_CSEL, ram: 4'd2, index: QUEUE_W'(sub)};
    errlog_q.push_back(record);
    serve_loop(sub, 1'b0, 1'b0);
    drain();
    check_row(sub);
    if (errlog_q.size() != 0) fail("look-ahead error record missing");
    random_traffic(400, 15, 1'b0);
  endtask

  task automatic test_random();
    allowed_table[0] = '1;
    ready_percent = 50;
    bank_toggle_percent = 10;
    random_traffic(3000, 15, 1'b1);
    serve_everything();
    check_all_rows();
  endtask

  // ---------------------------------------------------------------------------
  // Shaping
  // ---------------------------------------------------------------------------

  task automatic shape_report(input string name);
    string line;
    line = $sformatf("MEASURE %s answers_held_max=%0d returns_held=%0d", name, answers_held_max,
                     returns_held);
    line = {
      line,
      $sformatf(
          " unshaped=%0d committed=%0d rekeys=%0d held_activations=%0d",
          returns_seen[RETURN_SUB_UNSHAPED],
          returns_seen[RETURN_SUB_COMMITTED],
          rekeys_seen,
          suppressed_seen
      )
    };
    $display("%s", line);
  endtask

  // Every shaped subscriber must have been returned once the shaper is idle.
  function automatic void check_unshaped();
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      if (m_shaped[sub]) fail($sformatf("sub %0d still shaped after the drain", sub));
      if (dut.u_shape.sub_shaped_q[sub]) fail($sformatf("sub %0d still marked shaped", sub));
    end
  endfunction

  // Answers of committed and excess tiers, late by up to 20 cycles, on loop
  // records that park and pass each other and on served records of the
  // queue table, then a phase with the output held so that answers pile up.
  task automatic test_shape_pair();
    for (int bank = 0; bank < 2; bank++) begin
      for (int sub = 0; sub < NUM_SUBS; sub++) begin
        cfg_table[bank][sub].group = GROUP_W'((sub < NUM_SUBS / 2) ? sub / 2 : sub);
      end
    end
    excess_percent     = 40;
    answer_delay_max   = 20;
    ahead_fill_percent = 60;
    view_gap_percent   = 30;
    ready_percent      = 80;
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      for (int count = 0; count < 4; count++)
      enqueue(sub, $urandom_range(0, CLASSES - 1), random_length());
    end
    drain();
    loop_traffic(2500, 10, 1'b1);
    drain();
    check_all_rows();
    ready_percent = 10;
    loop_traffic(800, 0, 1'b1);
    ready_percent = 80;
    serve_everything();
    check_all_rows();
    shape_report("csel_shape_pair");
    if (answers_held_max < 6) fail($sformatf("at most %0d answers were held", answers_held_max));
  endtask

  // Shaped answers on a quarter of the served records. A shaped subscriber
  // leaves its group, activations meanwhile send nothing, and its return
  // activates it once in the return's tier, or only clears the mark when it
  // went idle. Returns come from at once to 300 cycles after the answer, so
  // some find the answer still held and wait.
  task automatic test_shape_mark();
    int sub;
    shaped_percent           = 25;
    excess_percent           = 25;
    committed_return_percent = 30;
    random_traffic(1500, 10, 1'b1);
    loop_traffic(1500, 10, 1'b0);
    serve_everything();
    check_all_rows();
    check_unshaped();

    // A subscriber shaped with its last frame, a frame that arrives while it
    // waits, then its return
    sub = 5;
    for (int bank = 0; bank < 2; bank++) cfg_table[bank][sub].shaper_profile = 1;
    shaped_percent = 100;
    enqueue(sub, 3, 300);
    drain();
    return_delay_min = 200;
    serve(sub, active_bank, 1'b0);
    wait_cycles(40);
    if (in_group[sub]) fail("shaped subscriber kept in its group");
    enqueue(sub, 6, 500);
    enqueue(sub, 0, 200);
    shaped_percent = 0;
    drain();
    return_delay_min = 0;
    if (!in_group[sub] || received_head[sub].cls != 0) begin
      fail($sformatf(
           "returned subscriber head class %0d, in group %0d", received_head[sub].cls, in_group[sub]
           ));
    end
    serve_everything();

    // Output held while shaped answers and their returns arrive at once
    shaped_percent   = 50;
    return_delay_max = 0;
    ready_percent    = 5;
    random_traffic(600, 0, 1'b0);
    ready_percent = 70;
    serve_everything();
    check_all_rows();
    check_unshaped();
    shape_report("csel_shape_mark");
    if (returns_seen[RETURN_SUB_UNSHAPED] < 50) fail("too few unshaped returns");
    if (returns_held == 0) fail("no return waited for its answer");
  endtask

  // Stamps near 2^32 with few shared classes, so V and the subscriber
  // stamps pass the wrap while subscribers are shaped. Each return is
  // re-stamped from the extended stamps of the row. Every class stays
  // allowed, because the testbench also serves blocked heads, whose starts
  // run ahead of V by more than 2^31 at these weights.
  task automatic test_shape_wrap();
    longint vtime_max;
    config_random(RECIP_MAX - (RECIP_MAX >> 3), RECIP_MAX);
    shaped_percent   = 30;
    return_delay_max = 600;
    random_traffic(1200, 5, 1'b0, 3, 4);
    random_traffic(600, 5, 1'b0);
    serve_everything();
    check_all_rows();
    check_unshaped();
    vtime_max = 0;
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      if (m_vtime[sub] > vtime_max) vtime_max = m_vtime[sub];
    end
    $display("MEASURE csel_shape_wrap vtime_max=%0d wraps=%0d", vtime_max, vtime_max >> STAMP_W);
    shape_report("csel_shape_wrap");
    if (vtime_max < (64'd1 << STAMP_W)) fail("V never passed 2^32");
    if (returns_seen[RETURN_SUB_UNSHAPED] < 50) fail("too few unshaped returns");
  endtask

  // Excess answers with committed returns. A return re-keys a subscriber
  // held in the excess tier and is dropped for one that is idle, shaped,
  // deferred or already committed.
  task automatic test_shape_rekey();
    excess_percent           = 60;
    shaped_percent           = 10;
    committed_return_percent = 100;
    return_delay_max         = 150;
    random_traffic(2000, 15, 1'b1);
    loop_traffic(1000, 10, 1'b1);
    serve_everything();
    check_all_rows();
    check_unshaped();
    shape_report("csel_shape_rekey");
    if (rekeys_seen < 50) fail($sformatf("only %0d re-keys", rekeys_seen));
    if (returns_seen[RETURN_SUB_COMMITTED] - rekeys_seen < 20) fail("too few dropped returns");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  string test_name;

  initial begin
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset
    #0.05 rst_n = 1'b1;
    #0.05;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    cycle              = 0;
    errors             = 0;
    restores_seen      = 0;
    writes_stale       = 0;
    ahead_fill_percent = 100;
    loop_fast          = 0;
    loop_parked        = 0;
    loop_retries       = 0;
    view_gap_percent   = 0;
    loop_latency_max   = 0;
    for (int sub = 0; sub < NUM_SUBS; sub++) loop_take_cycle[sub] = -1;
    last_progress            = 0;
    first_transfer_cycle     = -1;
    transfer_count           = 0;
    latency_seen             = 0;
    heads_seen               = '{default: 0};
    heads_invalid            = '{default: 0};
    gap_percent              = 20;
    ready_percent            = 70;
    answer_delay_max         = 12;
    return_delay_min         = 0;
    return_delay_max         = 300;
    shaped_percent           = 0;
    excess_percent           = 0;
    committed_return_percent = 0;
    answers_held_max         = 0;
    returns_held             = 0;
    returns_seen             = '{default: 0};
    rekeys_seen              = 0;
    suppressed_seen          = 0;
    shaper_csel_answer_valid = 1'b0;
    shaper_csel_answer       = '0;
    shaper_csel_return_valid = 1'b0;
    shaper_csel_return       = '0;
    bank_toggle_percent      = 0;
    rst_n                    = 1'b0;
    active_bank              = 1'b0;
    qtab_csel_event_valid    = 1'b0;
    qtab_csel_event          = '0;
    qtab_csel_ahead          = '0;
    port_csel_serve_valid    = 1'b0;
    port_csel_serve          = '0;
    port_csel_reselect_valid = 1'b0;
    port_csel_reselect       = '0;
    csel_dwrr_head_ready     = 1'b0;
    csr_csel_ind_valid       = 1'b0;
    csr_csel_ind             = '0;
    model_reset();
    world_reset();
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        served_bytes[sub][cls] = 0;
      end
    end
    config_random(256, 1 << 16);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!csel_init_done) @(negedge clk);

    // A table read in the first cycle after the sweep
    check_row(NUM_SUBS - 1);

    unique case (test_name)
      "strict":        test_strict();
      "share":         test_share();
      "tie":           test_tie();
      "wrap":          test_wrap();
      "dr01":          test_dr01();
      "dr10":          test_dr10();
      "allowed":       test_allowed();
      "reselect":      test_reselect();
      "bank":          test_bank();
      "b2b":           test_back_to_back();
      "random":        test_random();
      "reset":         test_reset();
      "ecc":           test_ecc();
      "defer_restore": test_defer_restore();
      "block_return":  test_block_return();
      "table_defer":   test_table_defer();
      "loop":          test_loop();
      "shape_pair":    test_shape_pair();
      "shape_mark":    test_shape_mark();
      "shape_wrap":    test_shape_wrap();
      "shape_rekey":   test_shape_rekey();
      default:         $fatal(1, "unknown test %s", test_name);
    endcase

    drain();
    check_all_rows();
    if (expect_q.size() != 0) fail($sformatf("%0d heads never arrived", expect_q.size()));
    wait_cycles(4);
    $display(
        "heads: served %0d (%0d empty), activate %0d, reselect %0d (%0d deferred), restores %0d",
        heads_seen[SUB_EV_SERVED], heads_invalid[SUB_EV_SERVED], heads_seen[SUB_EV_ACTIVATE],
        heads_seen[SUB_EV_RESELECT], heads_invalid[SUB_EV_RESELECT], restores_seen);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  final begin
    if (errors != 0 || expect_q.size() != 0) $display("TEST FAILED");
  end

endmodule
