// =============================================================================
// tb_port.sv
// Unit testbench of the group and port stage
// =============================================================================


module tb_port;
  import vhq_pkg::*;

  localparam int unsigned NP = 16;
  localparam int unsigned GPP = 16;
  localparam int unsigned NG = NP * GPP;
  localparam int unsigned CLOCK_PS = 2353;
  localparam int unsigned TOL_PS = 12000;
  localparam int unsigned HIST = 32;

  // ---------------------------------------------------------------------------
  // Clock, reset and time of day
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cyc = 0;
  longint unsigned tod_ps = 0;

  always #1.1765 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                  sched_enable;
  logic                                  active_bank;
  logic    [       TOD_W-1:0]            tod_ns;
  logic    [          NP-1:0]            port_xoff;
  logic    [          NP-1:0][7:0]       pfc_pause;
  logic    [          NP-1:0][7:0]       gate_port_open;
  logic    [          NP-1:0][7:0]       gate_port_lead;
  logic    [          NP-1:0]            gate_port_gated;
  logic    [          NP-1:0][7:0][31:0] gate_port_open_time;
  logic    [          NP-1:0][7:0][31:0] gate_port_close_time;
  logic                                  port_gate_fit_valid;
  logic    [      PORT_W-1:0]            port_gate_fit_port;
  logic    [     CLASS_W-1:0]            port_gate_fit_class;
  logic    [       LEN_W-1:0]            port_gate_fit_length;
  rate_e                                 port_gate_fit_rate;
  logic    [LATENCY_NS_W-1:0]            port_gate_fit_latency;
  logic    [            31:0]            port_gate_fit_now;
  logic                                  gate_port_fit_valid;
  logic                                  gate_port_fit;
  logic    [      PORT_W-1:0]            gate_port_fit_port;
  logic    [     CLASS_W-1:0]            gate_port_fit_class;
  logic                                  port_csel_serve_valid;
  logic                                  port_csel_serve_ready;
  decide_t                               port_csel_serve;
  logic                                  port_qtab_decide_valid;
  logic                                  port_qtab_decide_ready;
  decide_t                               port_qtab_decide;

  // Every decision is answered by the shaper role a cycle after the queue
  // table takes it, never shaped
  logic                                  answer_valid_q;
  logic    [     GROUP_W-1:0]            answer_group_q;

  always_ff @(posedge clk) begin
    answer_valid_q <= rst_n && port_qtab_decide_valid && port_qtab_decide_ready;
    answer_group_q <= port_qtab_decide.group;
  end
  logic                              port_csel_reselect_valid;
  logic                              port_csel_reselect_ready;
  reselect_t                         port_csel_reselect;
  logic        [     NP-1:0][   7:0] port_csel_allowed;
  logic                              dwrr_port_head_valid;
  logic                              dwrr_port_head_ready;
  group_head_t                       dwrr_port_head;
  logic                              csel_port_backlog_valid;
  logic        [GROUP_W-1:0]         csel_port_backlog_group;
  logic        [CLASS_W-1:0]         csel_port_backlog_cls;
  logic                              csel_port_backlog_up;
  logic                              port_reconf_grpcfg_rd_en;
  logic                              port_reconf_grpcfg_bank;
  logic        [GROUP_W-1:0]         port_reconf_grpcfg_group;
  group_cfg_t                        reconf_port_grpcfg;
  port_cfg_t   [        1:0][NP-1:0] reconf_port_cfg;
  logic        [        1:0]         port_reconf_bank_busy;
  logic                              csr_port_ind_valid;
  ind_req_t                          csr_port_ind;
  logic                              port_csr_ind_valid;
  ind_rsp_t                          port_csr_ind;
  logic                              port_errlog_valid;
  err_rec_t                          port_errlog_rec;

  vhq_port #(
      .NUM_PORTS      (NP),
      .GROUPS_PER_PORT(GPP),
      .GATES_EN       (1)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_enable            (sched_enable),
      .active_bank             (active_bank),
      .tod_ns                  (tod_ns),
      .port_xoff               (port_xoff),
      .pfc_pause               (pfc_pause),
      .gate_port_gated         (gate_port_gated),
      .gate_port_hold          ('0),
      .gate_port_shut          ('0),
      .gate_port_preview       ('0),
      .gate_port_open          (gate_port_open),
      .gate_port_lead          (gate_port_lead),
      .gate_port_open_time     (gate_port_open_time),
      .gate_port_close_time    (gate_port_close_time),
      .port_gate_fit_valid     (port_gate_fit_valid),
      .port_gate_fit_port      (port_gate_fit_port),
      .port_gate_fit_class     (port_gate_fit_class),
      .port_gate_fit_length    (port_gate_fit_length),
      .port_gate_fit_rate      (port_gate_fit_rate),
      .port_gate_fit_latency   (port_gate_fit_latency),
      .port_gate_fit_now       (port_gate_fit_now),
      .gate_port_fit_valid     (gate_port_fit_valid),
      .gate_port_fit           (gate_port_fit),
      .gate_port_fit_port      (gate_port_fit_port),
      .gate_port_fit_class     (gate_port_fit_class),
      .port_csel_serve_valid   (port_csel_serve_valid),
      .port_csel_serve_ready   (port_csel_serve_ready),
      .port_csel_serve         (port_csel_serve),
      .port_qtab_decide_valid  (port_qtab_decide_valid),
      .port_qtab_decide_ready  (port_qtab_decide_ready),
      .port_qtab_decide        (port_qtab_decide),
      .port_csel_reselect_valid(port_csel_reselect_valid),
      .port_csel_reselect_ready(port_csel_reselect_ready),
      .port_csel_reselect      (port_csel_reselect),
      .port_csel_allowed       (port_csel_allowed),
      .shaper_port_answer_valid(answer_valid_q),
      .shaper_port_mark_valid  (1'b0),
      .shaper_port_mark_group  (answer_group_q),
      .shaper_port_return_valid(1'b0),
      .shaper_port_return_ready(),
      .shaper_port_return_group('0),
      .dwrr_port_head_valid    (dwrr_port_head_valid),
      .dwrr_port_head_ready    (dwrr_port_head_ready),
      .dwrr_port_head          (dwrr_port_head),
      .csel_port_backlog_valid (csel_port_backlog_valid),
      .csel_port_backlog_group (csel_port_backlog_group),
      .csel_port_backlog_cls   (csel_port_backlog_cls),
      .csel_port_backlog_up    (csel_port_backlog_up),
      .port_reconf_grpcfg_rd_en(port_reconf_grpcfg_rd_en),
      .port_reconf_grpcfg_bank (port_reconf_grpcfg_bank),
      .port_reconf_grpcfg_group(port_reconf_grpcfg_group),
      .reconf_port_grpcfg      (reconf_port_grpcfg),
      .reconf_port_cfg         (reconf_port_cfg),
      .port_reconf_bank_busy   (port_reconf_bank_busy),
      .csr_port_ind_valid      (csr_port_ind_valid),
      .csr_port_ind            (csr_port_ind),
      .port_csr_ind_valid      (port_csr_ind_valid),
      .port_csr_ind            (port_csr_ind),
      .port_errlog_valid       (port_errlog_valid),
      .port_errlog_rec         (port_errlog_rec)
  );

  // ---------------------------------------------------------------------------
  // Test knobs
  // ---------------------------------------------------------------------------

  string       test_name;
  int unsigned ready_percent = 100;
  int unsigned serve_ready_percent = 100;
  // The group record follows the class selector's copy of the decision, as
  // in the head-choice loop, instead of the queue table's.
  bit          loop_from_serve = 1'b0;
  int unsigned served_delay_min = 3;
  int unsigned served_delay_max = 10;
  int unsigned reselect_delay = 6;
  int unsigned run_cycles = 20000;
  int unsigned max_frame = 1518;
  int unsigned errors = 0;
  bit          refill                    [NG];
  int unsigned frame_min                 [NG];
  int unsigned frame_max                 [NG];
  int unsigned class_choice              [NG] [ $];
  bit          tier_of                   [NG];

  // ---------------------------------------------------------------------------
  // Configuration model
  // ---------------------------------------------------------------------------

  int unsigned recip                     [ 2] [NG];
  rate_e       rate                      [ 2] [NP];
  int unsigned lead_ns                   [ 2] [NP];
  logic        grpcfg_valid;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < NP; p++) begin
        reconf_port_cfg[b][p].rate           = rate[b][p];
        reconf_port_cfg[b][p].lead_window_ns = LATENCY_NS_W'(lead_ns[b][p]);
        reconf_port_cfg[b][p].tx_latency_ns  = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group traffic and stamp model
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned length;
    int unsigned cls;
    int unsigned sub;
    bit          tier;
  } frame_t;

  typedef struct {
    group_head_t     rec;
    longint unsigned due;
  } pending_t;

  frame_t                                   frames                    [  NG] [ $];
  bit                                       active                    [  NG];
  bit                                       in_flight                 [  NG];
  bit                                       announced                 [  NG];
  bit                                       reselect_out              [  NG];
  longint unsigned                          changed_at                [  NG];
  logic            [             31:0]      model_start               [  NG];
  logic            [             31:0]      model_finish              [  NG];
  logic            [             39:0]      model_last                [  NG];
  pending_t                                 records                   [   $];
  decide_t                                  served_copies             [   $];
  longint unsigned                          records_ahead_of_view = 0;
  int unsigned                              backlog                   [  NG] [ 8];
  logic            [GROUP_W+CLASS_W:0]      backlog_events            [   $];
  int unsigned                              next_sub = 0;

  // statistics
  longint unsigned                          served_bytes              [  NG];
  longint unsigned                          port_bytes                [  NP];
  longint unsigned                          decisions = 0;
  longint unsigned                          port_decisions            [  NP];
  longint unsigned                          reselects = 0;
  real                                      max_lead_dev              [  NG];
  real                                      max_lag_dev               [  NG];
  real                                      max_lead_excess           [  NG];
  real                                      max_lag_excess            [  NG];
  real                                      finish_rounding           [  NG];
  real                                      start_rounding            [  NG];
  longint unsigned                          last_fire                 [  NP];
  longint unsigned                          paced_model               [  NP];
  longint unsigned                          exact_paced               [  NP];
  longint                                   exact_lead_max            [  NP];
  longint unsigned                          exact_restarts            [  NP];
  logic            [             39:0]      vtime_seen                [  NP];
  logic            [             31:0]      vtime_hist                [HIST] [NP];
  logic            [           NP-1:0][7:0] pause_hist                [HIST];
  logic            [           NP-1:0][7:0] gate_hist                 [HIST];
  longint unsigned                          epoch_steps = 0;
  longint unsigned                          first_decide_at           [  NG];
  int unsigned                              decide_order              [   $];
  longint unsigned                          bank_changed_at = 0;
  bit                                       window_open = 1'b0;
  bit                                       expect_errors = 1'b0;
  err_rec_t                                 error_records             [   $];
  longint unsigned                          wire_sum_ps               [  NP];
  longint unsigned                          window_first_ps           [  NP];
  longint unsigned                          window_first_sum          [  NP];
  longint unsigned                          window_last_ps            [  NP];
  longint unsigned                          window_last_sum           [  NP];
  logic                                     fire_bank;

  function automatic logic [31:0] stamp_add(logic [31:0] start, int unsigned length,
                                            int unsigned r);
    logic [63:0] product;
    product = 64'(length) * 64'(r);
    return start + 32'(product >> RECIP_FRAC_W);
  endfunction

  // Part of a byte time dropped by the finish stamp
  function automatic real stamp_rounding(int unsigned length, int unsigned r);
    return real'((64'(length) * 64'(r)) % 256) / 256.0;
  endfunction

  function automatic logic [39:0] extend(logic [31:0] stamp, logic [39:0] vtime);
    logic [7:0] epoch;
    epoch = vtime[39:32];
    if (stamp_before(vtime[31:0], stamp)) begin
      if (stamp < vtime[31:0]) epoch++;
    end else if (stamp > vtime[31:0]) begin
      epoch--;
    end
    return {epoch, stamp};
  endfunction

  function automatic bit key_before(int unsigned a, int unsigned b);
    if (frames[a][0].tier != frames[b][0].tier) return frames[a][0].tier < frames[b][0].tier;
    return stamp_before(model_finish[a], model_finish[b]);
  endfunction

  task automatic fail(string text);
    errors++;
    $error("%0d: %s", cyc, text);
  endtask

  function automatic frame_t new_frame(int unsigned g);
    frame_t frame;
    frame.length = $urandom_range(frame_max[g], frame_min[g]);
    frame.cls = class_choice[g][$urandom_range(class_choice[g].size()-1, 0)];
    frame.sub = next_sub % SUBS_MAX;
    frame.tier = tier_of[g];
    next_sub++;
    return frame;
  endfunction

  function automatic head_t head_of(frame_t frame);
    head_t head;
    head.valid = 1'b1;
    head.sub = SUB_W'(frame.sub);
    head.cls = CLASS_W'(frame.cls);
    head.length = LEN_W'(frame.length);
    head.tier = tier_e'(frame.tier);
    return head;
  endfunction

  task automatic push_record(group_event_kind_e kind, int unsigned g, head_t head, logic bank,
                             int unsigned delay);
    pending_t entry;
    entry.rec.kind = kind;
    entry.rec.group = GROUP_W'(g);
    entry.rec.cfg_bank = bank;
    entry.rec.head = head;
    entry.due = cyc + delay;
    records.push_back(entry);
  endtask

  task automatic add_frame(int unsigned g, frame_t frame);
    frames[g].push_back(frame);
    backlog[g][frame.cls]++;
    backlog_events.push_back({1'b1, GROUP_W'(g), CLASS_W'(frame.cls)});
    if (!active[g]) begin
      active[g] = 1'b1;
      changed_at[g] = cyc;
      push_record(GROUP_EV_ACTIVATE, g, head_of(frames[g][0]), active_bank, 1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Driver and checks, one cycle at a time
  // ---------------------------------------------------------------------------

  logic [39:0] vtime_now[NP];

  // Age of the V against which a decision must see every stable group that
  // is eligible. The default allows for slow records, and a test of the trees
  // alone takes it down to the stage's own latency.
  int unsigned vtime_lag = 12;

  always_comb begin
    for (int p = 0; p < NP; p++) vtime_now[p] = dut.port_vtime_q[p];
  end

  task automatic check_decision(decide_t d);
    int unsigned g;
    int unsigned p;
    longint unsigned bytes_total;
    g = d.group;
    p = d.port;
    decisions++;
    decide_order.push_back(g);
    port_decisions[p]++;
    if (first_decide_at[g] == 0) first_decide_at[g] = cyc;
    if (in_flight[g]) fail($sformatf("decide for group %0d already in flight", g));
    if (!active[g] || frames[g].size() == 0) begin
      fail($sformatf("decide for idle group %0d", g));
      return;
    end
    if (reselect_out[g]) fail($sformatf("decide for group %0d with a reselect out", g));
    if (d.sub != SUB_W'(frames[g][0].sub) || d.cls != CLASS_W'(frames[g][0].cls) ||
        d.length != LEN_W'(frames[g][0].length))
      fail($sformatf("decide for group %0d does not carry its committed head", g));
    if (d.cfg_bank != fire_bank) fail("decide does not carry the bank active at its decision");
    if (!port_reconf_bank_busy[d.cfg_bank]) fail("bank of a decision in flight not reported busy");

    // Fluid share of the groups that stay backlogged. The lag is taken at the
    // frame boundary before the new frame is counted, and the lead after it.
    // The excess over the bound leaves out the stamp rounding, which moves a
    // group's start ahead by the byte times its served finishes dropped and
    // the other groups' starts by theirs.
    bytes_total = port_bytes[p];
    begin
      real weight_sum;
      real port_rounding;
      weight_sum = 0.0;
      port_rounding = 0.0;
      for (int i = 0; i < GPP; i++) begin
        if (refill[p*GPP+i]) begin
          weight_sum += 1.0 / real'(recip[0][p*GPP+i]);
          port_rounding += start_rounding[p*GPP+i];
        end
      end
      for (int i = 0; i < GPP; i++) begin
        int unsigned h;
        real fluid;
        real dev;
        h = p * GPP + i;
        if (refill[h]) begin
          fluid = real'(bytes_total) * (1.0 / real'(recip[0][h])) / weight_sum;
          dev   = real'(served_bytes[h] + (h == g ? frames[g][0].length : 0)) - fluid;
          if (h == g && dev > max_lead_dev[h]) max_lead_dev[h] = dev;
          if (-dev > max_lag_dev[h]) max_lag_dev[h] = -dev;
          if (h == g && dev - start_rounding[h] > max_lead_excess[h])
            max_lead_excess[h] = dev - start_rounding[h];
          if (-dev - (port_rounding - start_rounding[h]) > max_lag_excess[h])
            max_lag_excess[h] = -dev - (port_rounding - start_rounding[h]);
        end
      end
    end

    // account
    in_flight[g]  = 1'b1;
    changed_at[g] = cyc;
    served_bytes[g] += frames[g][0].length;
    port_bytes[p] += frames[g][0].length;
    backlog[g][frames[g][0].cls]--;
    backlog_events.push_back({1'b0, GROUP_W'(g), CLASS_W'(frames[g][0].cls)});
    frames[g].pop_front();
    if (refill[g] && frames[g].size() < 3) begin
      frame_t frame;
      frame = new_frame(g);
      frames[g].push_back(frame);
      backlog[g][frame.cls]++;
      backlog_events.push_back({1'b1, GROUP_W'(g), CLASS_W'(frame.cls)});
    end
    push_record(GROUP_EV_SERVED, g, frames[g].size() != 0 ? head_of(frames[g][0]) : head_t'(0),
                d.cfg_bank, $urandom_range(served_delay_max, served_delay_min));
  endtask

  longint unsigned armed_issued = 0;
  longint unsigned armed_locks = 0;
  longint unsigned armed_releases = 0;

  // Backlogged, unlocked and allowed, with no change for a while
  function automatic bit stable_servable(int unsigned h, int unsigned p);
    if (!active[h] || !announced[h] || in_flight[h] || reselect_out[h] || frames[h].size() == 0 || changed_at[h] + 24 >= cyc)
      return 1'b0;
    for (int k = 0; k < 12; k++) if (pause_hist[(cyc-k)%HIST][p][frames[h][0].cls]) return 1'b0;
    for (int k = 0; k < 12; k++) if (!gate_hist[(cyc-k)%HIST][p][frames[h][0].cls]) return 1'b0;
    return 1'b1;
  endfunction

  // Checks made in the cycle the decision is taken
  task automatic check_fire(int unsigned p, int unsigned g);
    longint unsigned now_ps;
    longint unsigned lead_ps;
    longint unsigned wire_ps;
    int unsigned byte_ps;
    if (port_xoff[p]) fail($sformatf("decision for XOFF port %0d", p));
    if (pause_hist[(cyc-2)%HIST][p][frames[g][0].cls])
      fail($sformatf("decision for paused class %0d on port %0d", frames[g][0].cls, p));
    // a group ahead of V is taken only with a jump to the smallest start
    // An armed command was chosen when the port was armed, ahead of the
    // groups served since, so only the gate rules hold for it.
    if (dut.arm_held[p]) armed_issued++;
    if (!dut.arm_held[p] && !stamp_not_after(model_start[g], vtime_now[p][31:0])) begin
      for (int i = 0; i < GPP; i++) begin
        int unsigned h;
        h = p * GPP + i;
        if (h != g && stable_servable(h, p) && frames[h][0].tier <= frames[g][0].tier) begin
          if (stamp_not_after(model_start[h], vtime_hist[(cyc-12)%HIST][p]))
            fail($sformatf("group %0d decided before its start while group %0d was eligible", g, h
                 ));
          if (frames[h][0].tier == frames[g][0].tier && stamp_before(
                  model_start[h], model_start[g]
              ))
            fail($sformatf("V jumped to group %0d past the smaller start of group %0d", g, h));
        end
      end
    end
    if (!sched_enable) fail("decision while scheduling is disabled");

    // smallest (tier, finish) among groups eligible for a while
    for (int i = 0; i < GPP; i++) begin
      int unsigned h;
      h = p * GPP + i;
      if (h != g && !dut.arm_held[p] && stable_servable(h, p)) begin
        if (stamp_not_after(
                model_start[h], vtime_hist[(cyc-vtime_lag)%HIST][p]
            ) && key_before(
                h, g
            ))
          fail($sformatf(
               "port %0d chose group %0d over eligible group %0d with a smaller key", p, g, h));
        if (frames[h][0].tier == 1'b0 && frames[g][0].tier == 1'b1)
          fail($sformatf("port %0d chose excess group %0d over committed group %0d", p, g, h));
      end
    end

    // pacing against a model of the port's wire time
    now_ps = tod_ps;
    fire_bank = active_bank;
    lead_ps = 64'(lead_ns[active_bank][p]) * 1000;
    // the lead window follows a bank swap a few cycles late
    if (cyc < bank_changed_at + 8 && lead_ns[!active_bank][p] > lead_ns[active_bank][p])
      lead_ps = 64'(lead_ns[!active_bank][p]) * 1000;
    if (paced_model[p] > now_ps + lead_ps + TOL_PS)
      fail($sformatf(
           "port %0d paced at %0d ps decided at %0d ps (lead %0d ps)",
           p,
           paced_model[p],
           now_ps,
           lead_ps
           ));
    byte_ps = rate_byte_ps(rate[active_bank][p]);
    wire_ps = 64'(frames[g][0].length + WIRE_OVERHEAD_BYTES) * byte_ps;
    check_exact_pacing(p, lead_ps, wire_ps);
    if (paced_model[p] + TOL_PS < now_ps) paced_model[p] = now_ps - TOL_PS;
    paced_model[p] += wire_ps;
    if (window_open) begin
      if (window_first_ps[p] == 0) begin
        window_first_ps[p]  = now_ps;
        window_first_sum[p] = wire_sum_ps[p];
      end
      window_last_ps[p]  = now_ps;
      window_last_sum[p] = wire_sum_ps[p];
    end
    wire_sum_ps[p] += wire_ps;
    last_fire[p] = cyc;
  endtask

  // The lead rule of the interface, checked exactly at every decision
  // against tod_ns as the port sees it. The port's own paced time must also
  // equal the model while the port is busy on the wire, so a restart from a
  // late or early time of day is caught at the next decision.
  task automatic check_exact_pacing(int unsigned p, longint unsigned lead_ps,
                                    longint unsigned wire_ps);
    longint unsigned decided_ps;
    longint          lead_now;
    decided_ps = 64'(tod_ns) * 1000;
    lead_now   = longint'(exact_paced[p]) - longint'(decided_ps);
    if (exact_paced[p] > decided_ps + lead_ps)
      fail($sformatf(
           "port %0d paced %0d ps ahead of tod_ns at its decision (lead %0d ps)",
           p,
           lead_now,
           lead_ps
           ));
    if (lead_now > exact_lead_max[p]) exact_lead_max[p] = lead_now;
    if (exact_paced[p] > decided_ps) begin
      if (dut.pace_port_time_q[p] != exact_paced[p][31:0])
        fail($sformatf(
             "port %0d paced time %0d ps, model %0d ps",
             p,
             dut.pace_port_time_q[p],
             exact_paced[p][31:0]
             ));
    end else begin
      exact_paced[p] = decided_ps;
      exact_restarts[p]++;
    end
    exact_paced[p] += wire_ps;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cyc <= cyc + 1;
      for (int p = 0; p < NP; p++) vtime_hist[cyc%HIST][p] = vtime_now[p][31:0];
      pause_hist[cyc%HIST] = pfc_pause;
      gate_hist[cyc%HIST]  = gate_port_open & ~dut.g_gates.u_gate.gate_fit_block_q;

      // virtual time never moves back
      for (int p = 0; p < NP; p++) begin
        if (vtime_now[p] != vtime_seen[p]) begin
          if (vtime_before(vtime_now[p], vtime_seen[p]))
            fail($sformatf("port %0d virtual time moved back", p));
          if (vtime_now[p][39:32] != vtime_seen[p][39:32]) epoch_steps++;
          vtime_seen[p] = vtime_now[p];
        end
      end

      for (int p = 0; p < NP; p++) begin
        if (dut.arm_lock[p]) armed_locks++;
        if (dut.arm_release[p]) armed_releases++;
      end

      if (dut.decide_fire) begin
        check_gate(dut.arb_port, dut.decide_group[dut.arb_port]);
        check_fire(dut.arb_port, dut.decide_group[dut.arb_port]);
      end

      // Both streams carry each decision once, the class selector's first
      if (port_csel_serve_valid && port_csel_serve_ready) begin
        if (served_copies.size() != 0) fail("decision taken twice by the class selector");
        served_copies.push_back(port_csel_serve);
        if (loop_from_serve) check_decision(port_csel_serve);
      end

      if (port_qtab_decide_valid && port_qtab_decide_ready) begin
        if (served_copies.size() == 0) begin
          fail("decision reached the queue table before the class selector");
        end else begin
          if (served_copies[0] != port_qtab_decide) fail("the two streams carry other decisions");
          void'(served_copies.pop_front());
        end
        if (!loop_from_serve) check_decision(port_qtab_decide);
      end

      if (port_csel_reselect_valid && port_csel_reselect_ready) begin
        int unsigned g;
        int unsigned pick;
        g = port_csel_reselect.group;
        reselects++;
        if (reselect_out[g] || in_flight[g]) fail($sformatf("reselect for busy group %0d", g));
        if (port_csel_reselect.sub != SUB_W'(frames[g][0].sub))
          fail("reselect names another subscriber");
        reselect_out[g] = 1'b1;
        pick = 0;
        for (int i = frames[g].size() - 1; i >= 0; i--) begin
          if (port_csel_reselect.allowed[frames[g][i].cls]) pick = i;
        end
        if (!port_csel_reselect.allowed[frames[g][pick].cls])
          fail($sformatf("reselect for group %0d without an allowed class", g));
        if (pick != 0) begin
          frame_t frame;
          frame = frames[g][pick];
          frames[g].delete(pick);
          frames[g].push_front(frame);
        end
        push_record(GROUP_EV_RESELECT, g, head_of(frames[g][0]), port_csel_reselect.cfg_bank,
                    reselect_delay);
      end

      // The stage buffers records at its input, so the model follows the
      // record taken from the buffer.
      if (dwrr_port_head_valid && dwrr_port_head_ready) void'(records.pop_front());

      if (dut.update_start_s0 || dut.update_error_s0) begin
        group_head_t rec;
        int unsigned g;
        int unsigned p;
        int unsigned r;
        rec = dut.record;
        g = rec.group;
        p = g / GPP;
        r = recip[rec.cfg_bank][g];
        changed_at[g] = cyc;
        unique case (rec.kind)
          GROUP_EV_ACTIVATE: begin
            announced[g] = 1'b1;
            model_start[g] = vtime_before(model_last[g], vtime_now[p]) ? vtime_now[p][31:0] :
                model_last[g][31:0];
            model_finish[g] = stamp_add(model_start[g], rec.head.length, r);
            finish_rounding[g] = stamp_rounding(rec.head.length, r);
          end
          GROUP_EV_SERVED: begin
            if (served_copies.size() != 0 && served_copies[0].group == rec.group)
              records_ahead_of_view++;
            // stamps of the head just served
            if (dut.group_q[g].start != model_start[g] || dut.group_q[g].finish != model_finish[g])
              fail($sformatf(
                   "group %0d stamps %h/%h, model %h/%h",
                   g,
                   dut.group_q[g].start,
                   dut.group_q[g].finish,
                   model_start[g],
                   model_finish[g]
                   ));
            in_flight[g] = 1'b0;
            start_rounding[g] += finish_rounding[g];
            if (rec.head.valid) begin
              model_start[g] = model_finish[g];
              model_finish[g] = stamp_add(model_start[g], rec.head.length, r);
              finish_rounding[g] = stamp_rounding(rec.head.length, r);
            end else begin
              model_last[g] = extend(model_finish[g], vtime_now[p]);
              announced[g]  = 1'b0;
              // A frame added after the decision found the group active, so
              // its activation follows the idle record, as in the group
              // structure.
              if (frames[g].size() != 0)
                push_record(GROUP_EV_ACTIVATE, g, head_of(frames[g][0]), active_bank, 1);
              else active[g] = 1'b0;
            end
          end
          default: begin
            reselect_out[g] = 1'b0;
            model_finish[g] = stamp_add(model_start[g], rec.head.length, r);
            finish_rounding[g] = stamp_rounding(rec.head.length, r);
          end
        endcase
      end

      if (port_errlog_valid) begin
        error_records.push_back(port_errlog_rec);
        if (!expect_errors)
          fail($sformatf(
               "error record cause %0d index %0d", port_errlog_rec.cause, port_errlog_rec.index));
      end

      // drive the next cycle
      if (records.size() != 0 && records[0].due <= cyc) begin
        dwrr_port_head_valid <= 1'b1;
        dwrr_port_head <= records[0].rec;
      end else begin
        dwrr_port_head_valid <= 1'b0;
      end

      if (backlog_events.size() != 0) begin
        logic [GROUP_W+CLASS_W:0] event_bits;
        event_bits = backlog_events.pop_front();
        csel_port_backlog_valid <= 1'b1;
        {csel_port_backlog_up, csel_port_backlog_group, csel_port_backlog_cls} <= event_bits;
      end else begin
        csel_port_backlog_valid <= 1'b0;
      end

      port_qtab_decide_ready <= ($urandom_range(99, 0) < ready_percent);
      // no draw at full rate, so the tests before this stream keep their seeds
      port_csel_serve_ready <= (serve_ready_percent >= 100) || ($urandom_range(
          99, 0
      ) < serve_ready_percent);
      port_csel_reselect_ready <= ($urandom_range(99, 0) < 80);

      grpcfg_valid <= port_reconf_grpcfg_rd_en;
      if (port_reconf_grpcfg_rd_en) begin
        reconf_port_grpcfg.recip_weight <= RECIP_W'(recip[port_reconf_grpcfg_bank][port_reconf_grpcfg_group]);
        reconf_port_grpcfg.mode <= MODE_DWRR;
      end
    end
  end

  // A test sets tod_jump_ps for one cycle to step the time of day forward
  longint unsigned tod_jump_ps = 0;

  always @(posedge clk) begin
    tod_ps <= tod_ps + CLOCK_PS + tod_jump_ps;
    tod_ns <= (tod_ps + CLOCK_PS + tod_jump_ps) / 1000;
  end

  // ---------------------------------------------------------------------------
  // Gate model
  // ---------------------------------------------------------------------------
  // One gated port runs a list in which class gate_class is open for
  // gate_window_ns at gate_offset_ns of every gate_cycle_ns, and every other
  // class is open with a close at the end of the next cycle. The outputs follow
  // tod_ns of the same cycle, and each fit request is answered 6 cycles later
  // by the rule of the gate unit.

  localparam int unsigned FIT_CYCLES = 6;

  typedef struct {
    logic               fit;
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] cls;
    longint unsigned    due;
  } fit_answer_t;

  int unsigned     gate_port = 10;
  int unsigned     gate_class = 5;
  longint unsigned gate_cycle_ns = 20000;
  longint unsigned gate_offset_ns = 3000;
  longint unsigned gate_window_ns = 5000;
  longint unsigned gate_lead_ns = 0;
  bit              gate_on = 1'b0;
  fit_answer_t     fit_answers            [$];
  longint unsigned fit_requests = 0;
  longint unsigned fit_refused = 0;
  longint unsigned gated_sent = 0;
  longint unsigned gated_checked = 0;
  longint unsigned window_seen_ns = 0;
  bit              opening_backlog = 1'b0;
  longint unsigned opening_worst_ns = 0;

  task automatic gate_window(longint unsigned wire_ns, int unsigned c, output logic is_open,
                             output longint unsigned open_ns, output longint unsigned close_ns);
    longint unsigned cycle_start;
    cycle_start = wire_ns - (wire_ns % gate_cycle_ns);
    if (c != gate_class) begin
      is_open  = 1'b1;
      open_ns  = cycle_start;
      close_ns = cycle_start + 2 * gate_cycle_ns;
    end else if (wire_ns < cycle_start + gate_offset_ns) begin
      is_open  = 1'b0;
      open_ns  = cycle_start + gate_offset_ns;
      close_ns = open_ns + gate_window_ns;
    end else if (wire_ns < cycle_start + gate_offset_ns + gate_window_ns) begin
      is_open  = 1'b1;
      open_ns  = cycle_start + gate_offset_ns;
      close_ns = open_ns + gate_window_ns;
    end else begin
      is_open  = 1'b0;
      open_ns  = cycle_start + gate_cycle_ns + gate_offset_ns;
      close_ns = open_ns + gate_window_ns;
    end
  endtask

  always @(posedge clk) begin
    for (int c = 0; c < 8; c++) begin
      logic            is_open;
      longint unsigned open_ns;
      longint unsigned close_ns;
      gate_window(64'(tod_ns), c, is_open, open_ns, close_ns);
      gate_port_open[gate_port][c] <= !gate_on || is_open;
      gate_port_lead[gate_port][c]       <= gate_on && !is_open &&
                                            (open_ns - 64'(tod_ns) <= gate_lead_ns);
      gate_port_open_time[gate_port][c] <= gate_on ? open_ns[31:0] : '0;
      gate_port_close_time[gate_port][c] <= gate_on ? close_ns[31:0] : '0;
    end
    gate_port_gated[gate_port] <= gate_on;

    if (port_gate_fit_valid) begin
      fit_answer_t            answer;
      longint unsigned        start_ns;
      logic            [31:0] open_ns;
      logic            [31:0] close_ns;
      fit_requests++;
      if (port_gate_fit_port != PORT_W'(gate_port)) fail("fit request for a port without a list");
      open_ns  = gate_port_open_time[port_gate_fit_port][port_gate_fit_class];
      close_ns = gate_port_close_time[port_gate_fit_port][port_gate_fit_class];
      start_ns = 64'(port_gate_fit_now) + 64'(port_gate_fit_latency);
      if (stamp_before(start_ns[31:0], open_ns)) start_ns = 64'(open_ns);
      answer.fit = !stamp_before(close_ns, start_ns[31:0]) &&
          (64'(close_ns - start_ns[31:0]) * 1000 >=
           64'(port_gate_fit_length + WIRE_OVERHEAD_BYTES) * rate_byte_ps(port_gate_fit_rate));
      if (!answer.fit) fit_refused++;
      answer.port = port_gate_fit_port;
      answer.cls  = port_gate_fit_class;
      answer.due  = cyc + FIT_CYCLES;
      fit_answers.push_back(answer);
    end
    gate_port_fit_valid <= 1'b0;
    if (fit_answers.size() != 0 && fit_answers[0].due <= cyc + 1) begin
      gate_port_fit_valid <= 1'b1;
      gate_port_fit       <= fit_answers[0].fit;
      gate_port_fit_port  <= fit_answers[0].port;
      gate_port_fit_class <= fit_answers[0].cls;
      void'(fit_answers.pop_front());
    end
  end

  // A frame of the gated class must start inside its window and end by its
  // close, both at the wire.
  task automatic check_gate(int unsigned p, int unsigned g);
    logic            is_open;
    longint unsigned open_ns;
    longint unsigned close_ns;
    longint unsigned start_ns;
    longint unsigned wire_ps;
    if (!gate_on || p != gate_port) return;
    gated_checked++;
    if (frames[g][0].cls != gate_class) return;
    // An armed decision is taken ahead of its opening, and its frame starts
    // when the command leaves the queue table, three cycles later at the
    // earliest.
    start_ns = 64'(tod_ns);
    if (dut.arm_held[p]) start_ns = (tod_ps + 3 * CLOCK_PS) / 1000;
    wire_ps = 64'(frames[g][0].length + WIRE_OVERHEAD_BYTES) * rate_byte_ps(rate[active_bank][p]);
    gate_window(start_ns, gate_class, is_open, open_ns, close_ns);
    gated_sent++;

    // first frame of a window that was backlogged at its opening
    if (is_open && open_ns != window_seen_ns) begin
      window_seen_ns = open_ns;
      if (opening_backlog && start_ns - open_ns > opening_worst_ns)
        opening_worst_ns = start_ns - open_ns;
    end

    if (!is_open)
      fail($sformatf(
           "class %0d started at %0d ns outside its window (opens %0d ns)",
           gate_class,
           start_ns,
           open_ns
           ));
    else if (start_ns * 1000 + wire_ps > close_ns * 1000)
      fail($sformatf(
           "class %0d frame of %0d bytes started at %0d ns crosses its close at %0d ns",
           gate_class,
           frames[g][0].length,
           start_ns,
           close_ns
           ));
  endtask

  function automatic logic vtime_before(logic [39:0] a, logic [39:0] b);
    logic [39:0] difference;
    difference = a - b;
    return difference[39];
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers for the tests
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic setup_group(int unsigned g, int unsigned weight_recip, bit keep_full,
                             int unsigned lo, int unsigned hi, bit tier);
    recip[0][g] = weight_recip;
    recip[1][g] = weight_recip;
    refill[g] = keep_full;
    frame_min[g] = lo;
    frame_max[g] = hi;
    tier_of[g] = tier;
    if (class_choice[g].size() == 0) class_choice[g].push_back(2);
  endtask

  task automatic fill_group(int unsigned g, int unsigned count);
    repeat (count) add_frame(g, new_frame(g));
  endtask

  task automatic read_state(int unsigned g, output logic [IND_DATA_W-1:0] data);
    @(posedge clk);
    csr_port_ind_valid <= 1'b1;
    csr_port_ind.table_id <= TBL_GROUP_STATE;
    csr_port_ind.row <= IND_ROW_W'(g);
    csr_port_ind.write <= 1'b0;
    @(posedge clk);
    csr_port_ind_valid <= 1'b0;
    @(posedge clk);
    while (!port_csr_ind_valid) @(posedge clk);
    if (port_csr_ind.error) fail("group state read refused");
    data = port_csr_ind.data;
  endtask

  // Records not yet driven or still in the stage's input buffer
  function automatic int unsigned records_left();
    return records.size() + int'(dut.u_update.buffer_count_q);
  endfunction

  function automatic bit all_idle();
    for (int g = 0; g < NG; g++) if (in_flight[g] || reselect_out[g]) return 1'b0;
    return records_left() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  `include "tb_port_tests.svh"

  initial begin
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset
    #0.05 rst_n = 1'b1;
    #0.05 rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "wf2q";
    sched_enable = 1'b0;
    active_bank = 1'b0;
    port_xoff = '0;
    pfc_pause = '0;
    gate_port_open = '1;
    gate_port_lead = '0;
    gate_port_gated = '0;
    gate_port_open_time = '0;
    gate_port_close_time = '0;
    gate_port_fit_valid = 1'b0;
    gate_port_fit = 1'b0;
    gate_port_fit_port = '0;
    gate_port_fit_class = '0;
    port_qtab_decide_ready = 1'b0;
    port_csel_serve_ready = 1'b0;
    port_csel_reselect_ready = 1'b0;
    dwrr_port_head_valid = 1'b0;
    dwrr_port_head = '0;
    csel_port_backlog_valid = 1'b0;
    csel_port_backlog_group = '0;
    csel_port_backlog_cls = '0;
    csel_port_backlog_up = 1'b0;
    reconf_port_grpcfg = '0;
    csr_port_ind_valid = 1'b0;
    csr_port_ind = '0;
    tod_ps = 64'($urandom_range(1000000, 0)) * 1000000 + $urandom;
    tod_ns = tod_ps / 1000;
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < NP; p++) begin
        rate[b][p] = RATE_25G;
        lead_ns[b][p] = 0;
      end
      for (int g = 0; g < NG; g++) recip[b][g] = 4096;
    end
    for (int g = 0; g < NG; g++) begin
      frame_min[g] = 64;
      frame_max[g] = 1518;
      model_last[g] = '0;
      first_decide_at[g] = 0;
      finish_rounding[g] = 0.0;
      start_rounding[g] = 0.0;
    end
    for (int p = 0; p < NP; p++) begin
      paced_model[p] = 0;
      exact_paced[p] = 0;
      exact_lead_max[p] = 0;
      exact_restarts[p] = 0;
      vtime_seen[p] = '0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);
    for (int p = 0; p < NP; p++) paced_model[p] = tod_ps;
    sched_enable <= 1'b1;

    run_test(test_name);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
