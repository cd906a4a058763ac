// =============================================================================
// vhq_tb_pkg.sv
// Top-level reference model and testbench constants
// =============================================================================

package vhq_tb_pkg;
  import vhq_pkg::*;

  // ---------------------------------------------------------------------------
  // Timing assumptions
  // ---------------------------------------------------------------------------
  // The interface fixes only the XOFF settling time. The decision-to-command
  // latency and the internal event latency are upper bounds the checks allow.

  localparam longint CLOCK_PS = 2353;
  localparam int DECIDE_LATENCY = 6;
  localparam int PAUSE_SETTLE = 2;
  localparam int GATE_SETTLE = 2;
  localparam int GATE_START_CYCLES = 8;
  localparam int GATE_START_PORTS = 6;
  localparam int GATE_ENTRIES = 256;
  localparam longint GATE_HORIZON_RESET = 64'h0010_0000;
  localparam longint GATE_TAKE_MARGIN_NS = 100;
  localparam longint GATE_EDGE_SLACK_NS = 3;
  localparam longint TOD_STEP_MIN_PS = 64'd10_000;
  localparam int EVENT_LATENCY = 8;
  localparam int TIMEOUT_SLACK = 8;
  localparam longint PACE_SLACK_PS = 4000;
  localparam int TOD_HISTORY = 512;
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;
  localparam int MAX_FAIL_PRINT = 20;

  // Shaping. A charge takes the time of day some cycles after its decision,
  // and a return may come a wheel slot and a walk after the bucket's ready
  // time, so the tier checks allow both. A node decided again within the
  // answer time of its last charge may not have been marked yet.
  localparam int SHAPER_PROFILES = 64;
  localparam longint SHAPER_FRAC = 4096;
  localparam longint SHAPER_TAU_MAX_NS = 64'd1 << 29;
  localparam int SHAPER_CHARGE_CYCLES = 32;
  localparam longint SHAPER_RETURN_SLACK_NS = 2000;
  localparam int GROUP_LOCK_CYCLES = 64;
  localparam int REPLAY_LOCK_CYCLES = 12;

  function automatic int clamp_length(input int length);
    if (length < int'(LEN_MIN)) return int'(LEN_MIN);
    if (length > int'(LEN_MAX)) return int'(LEN_MAX);
    return length;
  endfunction

  function automatic longint wire_ps(input int length, input rate_e rate);
    return longint'(length + WIRE_OVERHEAD_BYTES) * longint'(rate_byte_ps(rate));
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  typedef struct {
    int     id;
    int     length;
    int     sched_lo;
    longint enq_cycle;
    longint known_cycle;
  } frame_t;

  typedef struct {
    int     queue;
    int     tag;
    int     port;
    longint issue_cycle;
    longint xfer_cycle;
    bit     transferred;
    bit     expect_len;
    bit     expect_sure;
    int     carry_id;
  } cmd_t;

  typedef struct {
    int group;
    int recip;
    int quantum;
    int profile;
  } sub_row_t;

  typedef struct {
    rate_e rate;
    int    lead_ns;
    int    latency_ns;
  } port_row_t;

  // A list as it runs from its takeover. The port counts as gated from
  // gated_ns, and where the takeover boundary is not certain the gate checks
  // rest until unsure_ns.
  typedef struct {
    longint take_ns;
    longint gated_ns;
    longint unsure_ns;
    longint cycle_ns;
    byte    gates[$];
    longint interval[$];
  } gate_run_t;

  typedef struct {
    int     port;
    longint open_ns;
    byte    opened;
    longint deadline_ps;
  } gate_start_t;

  // Byte times in 2^-12 ns, bursts in bytes
  typedef struct {
    longint committed_time;
    longint committed_burst;
    longint peak_time;
    longint peak_burst;
  } shaper_profile_t;

  typedef enum {
    SHAPE_COMMITTED,
    SHAPE_EXCESS,
    SHAPE_SHAPED,
    SHAPE_UNSURE
  } shape_tier_e;

  // Token answers where the charge time is known only as a range
  typedef enum {
    TOKENS_NONE,
    TOKENS_SOME,
    TOKENS_UNSURE
  } tokens_e;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  class vhq_ref_model;
    int              num_subs;
    int              num_queues;
    int              rsp_timeout;
    int              reconcile_len;
    int              max_len;
    bit              dwrr_check_en;
    bit              strict_check_en;
    bit              pace_check_en;
    int              max_print;
    string           name;

    // configuration, shadow and active banks
    sub_row_t        sub_shadow               [       SUBS_MAX];
    sub_row_t        sub_active               [       SUBS_MAX];
    sub_row_t        sub_old                  [       SUBS_MAX];
    int              group_recip_shadow       [     GROUPS_MAX];
    int              group_recip_active       [     GROUPS_MAX];
    bit              group_wf2q_shadow        [     GROUPS_MAX];
    bit              group_wf2q_active        [     GROUPS_MAX];
    bit              group_wf2q_old           [     GROUPS_MAX];
    int              group_heap_shadow        [     GROUPS_MAX];
    int              group_heap_active        [     GROUPS_MAX];
    int              group_subs               [     GROUPS_MAX] [           $];
    bit              group_unchecked          [     GROUPS_MAX];
    int              quantum_max              [       SUBS_MAX];
    bit              credit_either            [       SUBS_MAX];
    bit              order_either             [       SUBS_MAX];
    int              profile_shadow           [ CLASS_PROFILES] [FAIR_CLASSES];
    int              profile_active           [ CLASS_PROFILES] [FAIR_CLASSES];
    port_row_t       port_shadow              [      PORTS_MAX];
    port_row_t       port_active              [      PORTS_MAX];
    port_row_t       port_old                 [      PORTS_MAX];
    longint          commit_start;
    longint          commit_end;
    int              moved_port               [       SUBS_MAX] [           $];
    longint          moved_until              [       SUBS_MAX] [           $];

    // queue and command state
    frame_t          frames                   [     QUEUES_MAX] [           $];
    longint          head_since               [     QUEUES_MAX];
    cmd_t            open_cmds                [              $];
    cmd_t            timed_out                [              $];
    longint          recent_retire            [     QUEUES_MAX] [           $];
    int              next_frame_id;

    // pause inputs, as sampled
    longint          xoff_since               [      PORTS_MAX];
    longint          pause_since              [      PORTS_MAX] [     CLASSES];
    longint          last_pause_cycle         [      PORTS_MAX];
    longint          last_class_pause         [      PORTS_MAX] [     CLASSES];
    longint          last_stall_cycle;
    longint          stall_cycles             [              $];
    longint          tod_history_ps           [    TOD_HISTORY];
    longint          tod_history_cycle        [    TOD_HISTORY];

    // gate lists, as programmed
    byte             gate_shadow_gates        [      PORTS_MAX] [GATE_ENTRIES];
    longint          gate_shadow_interval     [      PORTS_MAX] [GATE_ENTRIES];
    longint          gate_shadow_base         [      PORTS_MAX];
    longint          gate_shadow_cycle        [      PORTS_MAX];
    int              gate_shadow_length       [      PORTS_MAX];
    gate_run_t       gate_runs                [      PORTS_MAX] [           $];
    longint          gate_horizon_ns;
    bit              gate_start_check_en;
    bit              gate_edge_open           [      PORTS_MAX] [     CLASSES];
    longint          gate_edge_ns             [      PORTS_MAX] [     CLASSES];
    gate_start_t     gate_starts              [              $];
    int              gate_open_ports[longint];

    // forward steps of the time of day
    longint          tod_step_cycle;
    longint          tod_last_ps;

    // shaping: profiles by bank, buckets as TAT ranges in 2^-12 ns
    bit              shaper_check_en;
    bit              head_known_check_en;
    int              shaper_overhead;
    shaper_profile_t shaper_shadow            [SHAPER_PROFILES];
    shaper_profile_t shaper_active            [SHAPER_PROFILES];
    int              sub_shaper_shadow        [       SUBS_MAX];
    int              sub_shaper_active        [       SUBS_MAX];
    int              group_shaper_shadow      [     GROUPS_MAX];
    int              group_shaper_active      [     GROUPS_MAX];
    longint          committed_tat_lo         [       SUBS_MAX];
    longint          committed_tat_hi         [       SUBS_MAX];
    longint          peak_tat_lo              [       SUBS_MAX];
    longint          peak_tat_hi              [       SUBS_MAX];
    longint          group_tat_lo             [     GROUPS_MAX];
    longint          group_tat_hi             [     GROUPS_MAX];
    shape_tier_e     sub_tier                 [       SUBS_MAX];
    shape_tier_e     sub_prev_tier            [       SUBS_MAX];
    longint          group_last_issue         [     GROUPS_MAX];
    longint          group_prev_issue         [     GROUPS_MAX];
    longint          tier_decisions           [              4];

    // pacing
    longint          paced_ps                 [      PORTS_MAX];
    longint          port_bytes               [      PORTS_MAX];
    longint          port_decisions           [      PORTS_MAX];

    // strict priority
    longint          sub_last_issue           [       SUBS_MAX];
    bit              sub_went_idle            [       SUBS_MAX];

    // DWRR
    int              group_run_sub            [     GROUPS_MAX];
    longint          deficit_lo               [       SUBS_MAX];
    longint          deficit_hi               [       SUBS_MAX];
    bit              sub_idle_dwrr            [       SUBS_MAX];
    bit              sub_maybe_idle           [       SUBS_MAX];
    int              group_visit_count        [     GROUPS_MAX];
    int              group_revisit_prev       [     GROUPS_MAX];
    int              sub_last_visit           [       SUBS_MAX];

    // Dequeued totals per queue, and the byte total after each frame, in the
    // lengths the frames were scheduled with. A frame whose response may have
    // lost its length counts the lower bound of its scheduled length.
    longint          queue_packets            [     QUEUES_MAX];
    longint          queue_bytes              [     QUEUES_MAX];
    longint          queue_prefix             [     QUEUES_MAX] [           $];
    bit              keep_prefix;

    // counters
    longint          cycle;
    longint          tod_ps;
    int              fail_count;
    longint          enqueued;
    longint          dequeued;
    longint          responses;
    longint          exp_unmatched;
    longint          exp_timeouts;
    longint          exp_len_missing;
    longint          exp_len_invalid;
    longint          exp_range;
    longint          first_decision_cycle;
    longint          last_decision_cycle;

    // cover points, counted by name
    longint          cover_count[string];
    int              last_index_tag           [TRACKER_ENTRIES];

    // port-level GPS reference of the groups of the listed ports
    bit              gps_on                   [      PORTS_MAX];
    int              gps_groups               [              $];
    bit              gps_open                 [      PORTS_MAX];
    longint          gps_checked;
    longint          gps_port_checked         [      PORTS_MAX];
    int              gps_max_frame            [      PORTS_MAX];
    int              gps_held                 [     GROUPS_MAX];
    longint          gps_arrived              [     GROUPS_MAX];
    longint          gps_real                 [     GROUPS_MAX];
    longint          gps_frames               [     GROUPS_MAX];
    real             gps_fluid                [     GROUPS_MAX];
    real             gps_worst                [     GROUPS_MAX];
    longint          gps_worst_cycle          [     GROUPS_MAX];
    real             gps_worst_bytes          [     GROUPS_MAX];

    // port-level WF2Q+ replay of groups that send from one queue each
    bit              replay_en;
    int              replay_queue             [     GROUPS_MAX];
    bit              replay_busy              [     GROUPS_MAX];
    longint          replay_start             [     GROUPS_MAX];
    longint          replay_finish            [     GROUPS_MAX];
    longint          replay_served            [     GROUPS_MAX];
    longint          replay_vtime             [      PORTS_MAX];
    int              replay_count             [      PORTS_MAX];
    int              replay_errors;

    // decision log
    int              log_fd;
    int              enq_fd;

    function new(string test_name, int subs);
      name                = test_name;
      num_subs            = subs;
      num_queues          = subs * CLASSES;
      rsp_timeout         = RSP_TIMEOUT_RESET;
      reconcile_len       = 64;
      max_len             = int'(LEN_MAX);
      dwrr_check_en       = 1'b0;
      keep_prefix         = 1'b0;
      strict_check_en     = 1'b1;
      pace_check_en       = 1'b1;
      gate_start_check_en = 1'b0;
      shaper_check_en     = 1'b0;
      head_known_check_en = 1'b0;
      shaper_overhead     = WIRE_OVERHEAD_BYTES;
      log_fd              = 0;
      enq_fd              = 0;
      fail_count          = 0;
      if (!$value$plusargs("max_print=%d", max_print)) max_print = MAX_FAIL_PRINT;
      reset_state();
      clear_config();
      replay_clear();
      gps_clear();
    endfunction

    function void hit(string point);
      if (cover_count.exists(point)) cover_count[point]++;
      else cover_count[point] = 1;
    endfunction

    function void report_cover();
      foreach (cover_count[point]) $display("COVER %0s %0s=%0d", name, point, cover_count[point]);
      foreach (port_decisions[p])
      if (port_decisions[p] != 0)
        $display(
            "PORT %0s port %0d: %0d decisions, %0d bytes", name, p, port_decisions[p], port_bytes[p]
        );
    endfunction

    function void fail(string message);
      fail_count++;
      if (fail_count <= max_print) $error("REF %0s cycle %0d: %0s", name, cycle, message);
    endfunction

    // -------------------------------------------------------------------------
    // Reset
    // -------------------------------------------------------------------------

    function void clear_config();
      foreach (sub_shadow[s]) begin
        sub_shadow[s] = '{group: 0, recip: 0, quantum: 0, profile: 0};
        sub_active[s] = sub_shadow[s];
        sub_old[s]    = sub_shadow[s];
        quantum_max[s] = 0;
        credit_either[s] = 1'b0;
        order_either[s] = 1'b0;
      end
      foreach (group_recip_shadow[g]) begin
        group_recip_shadow[g] = 0;
        group_recip_active[g] = 0;
        group_wf2q_shadow[g]  = 1'b0;
        group_wf2q_active[g]  = 1'b0;
        group_wf2q_old[g]     = 1'b0;
        group_heap_shadow[g]  = 0;
        group_heap_active[g]  = 0;
        group_unchecked[g]    = 1'b0;
        group_subs[g].delete();
      end
      foreach (profile_shadow[p, c]) begin
        profile_shadow[p][c] = 0;
        profile_active[p][c] = 0;
      end
      foreach (port_shadow[p]) begin
        port_shadow[p] = '{rate: RATE_100M, lead_ns: 0, latency_ns: 0};
        port_active[p] = port_shadow[p];
        port_old[p]    = port_shadow[p];
      end
      commit_start = -1;
      commit_end   = -1;
      foreach (moved_port[s]) begin
        moved_port[s].delete();
        moved_until[s].delete();
      end
      clear_gates();
      clear_shaper_config();
    endfunction

    function void clear_gates();
      foreach (gate_shadow_base[p]) begin
        for (int e = 0; e < GATE_ENTRIES; e++) begin
          gate_shadow_gates[p][e]    = 0;
          gate_shadow_interval[p][e] = 0;
        end
        gate_shadow_base[p]   = 0;
        gate_shadow_cycle[p]  = 0;
        gate_shadow_length[p] = 0;
        gate_runs[p].delete();
        for (int c = 0; c < CLASSES; c++) begin
          gate_edge_open[p][c] = 1'b1;
          gate_edge_ns[p][c]   = -NEVER;
        end
      end
      gate_horizon_ns = GATE_HORIZON_RESET;
      gate_starts.delete();
      gate_open_ports.delete();
    endfunction

    // Block reset: everything outstanding is forgotten, tables are zero.
    function void reset_state();
      foreach (frames[q]) begin
        frames[q].delete();
        recent_retire[q].delete();
        head_since[q] = 0;
        queue_packets[q] = 0;
        queue_bytes[q] = 0;
        queue_prefix[q].delete();
      end
      open_cmds.delete();
      next_frame_id = 0;
      foreach (last_index_tag[i]) last_index_tag[i] = -1;
      foreach (xoff_since[p]) begin
        xoff_since[p] = NEVER;
        last_pause_cycle[p] = -NEVER;
        paced_ps[p] = 0;
        port_bytes[p] = 0;
        port_decisions[p] = 0;
        for (int c = 0; c < CLASSES; c++) begin
          pause_since[p][c] = NEVER;
          last_class_pause[p][c] = -NEVER;
        end
      end
      last_stall_cycle = -NEVER;
      stall_cycles.delete();
      foreach (tod_history_cycle[i]) tod_history_cycle[i] = -1;
      tod_step_cycle = -NEVER;
      tod_last_ps    = -1;
      foreach (sub_last_issue[s]) begin
        sub_last_issue[s] = -1;
        sub_went_idle[s]  = 1'b1;
        deficit_lo[s]     = 0;
        deficit_hi[s]     = 0;
        sub_idle_dwrr[s]  = 1'b1;
        sub_maybe_idle[s] = 1'b0;
        sub_last_visit[s] = -1;
      end
      foreach (group_run_sub[g]) begin
        group_run_sub[g]      = -1;
        group_visit_count[g]  = 0;
        group_revisit_prev[g] = -1;
      end
      rsp_timeout   = RSP_TIMEOUT_RESET;
      enqueued      = 0;
      dequeued      = 0;
      responses     = 0;
      exp_unmatched = 0;
      exp_timeouts  = 0;
      timed_out.delete();
      exp_len_missing      = 0;
      exp_len_invalid      = 0;
      exp_range            = 0;
      first_decision_cycle = -1;
      last_decision_cycle  = -1;
      clear_shaper_state();
      clear_config();
      gps_clear();
    endfunction

    // -------------------------------------------------------------------------
    // Configuration
    // -------------------------------------------------------------------------

    function void set_sub(int sub, int group, int recip, int quantum, int profile);
      sub_shadow[sub] = '{group: group, recip: recip, quantum: quantum, profile: profile};
    endfunction

    function void set_group(int group, int recip, bit wf2q = 1'b0, int heap = 0);
      group_recip_shadow[group] = recip;
      group_wf2q_shadow[group]  = wf2q;
      group_heap_shadow[group]  = heap;
    endfunction

    function void set_profile(int profile, int class_index, int recip);
      profile_shadow[profile][class_index] = recip;
    endfunction

    function void set_port(int port, rate_e rate, int lead_ns, int latency_ns = 0);
      port_shadow[port] = '{rate: rate, lead_ns: lead_ns, latency_ns: latency_ns};
    endfunction

    // The bank swap lands somewhere between the commit write and commit-done,
    // so decisions in that window may use either bank.
    function void commit_begin(longint at_cycle);
      sub_old = sub_active;
      port_old = port_active;
      group_wf2q_old = group_wf2q_active;
      sub_active = sub_shadow;
      group_recip_active = group_recip_shadow;
      group_wf2q_active = group_wf2q_shadow;
      group_heap_active = group_heap_shadow;
      foreach (group_subs[g]) group_subs[g].delete();
      for (int s = 0; s < num_subs; s++) begin
        if (sub_active[s].quantum == 0 && sub_active[s].recip == 0) continue;
        group_subs[sub_active[s].group].push_back(s);
        if (sub_active[s].quantum != sub_old[s].quantum) credit_either[s] = 1'b1;
        if (sub_active[s].quantum > quantum_max[s]) quantum_max[s] = sub_active[s].quantum;
      end

      // The interface does not say whether a commit of new quanta keeps the
      // order of the group's ring, so every subscriber of such a group may see
      // it change once.
      foreach (group_subs[g]) begin
        bit changed;
        changed = 1'b0;
        foreach (group_subs[g][i]) if (credit_either[group_subs[g][i]]) changed = 1'b1;
        if (changed) foreach (group_subs[g][i]) order_either[group_subs[g][i]] = 1'b1;
      end
      profile_active = profile_shadow;
      port_active = port_shadow;
      commit_shaper();
      commit_start = at_cycle;
      commit_end   = NEVER;
    endfunction

    function void commit_finish(longint at_cycle);
      commit_end = at_cycle + DECIDE_LATENCY + 2;
    endfunction

    // A test that gives a bound for a moved subscriber to reach its new
    // port lets its commands name an earlier port until then.
    function void allow_port_until(int sub, int port, longint until_cycle);
      moved_port[sub].push_back(port);
      moved_until[sub].push_back(until_cycle);
    endfunction

    function bit port_allowed_late(int sub, int port);
      for (int i = 0; i < moved_port[sub].size(); i++)
      if (moved_port[sub][i] == port && cycle <= moved_until[sub][i]) return 1'b1;
      return 1'b0;
    endfunction

    function bit in_commit_window(longint at_cycle);
      return commit_start >= 0 && at_cycle >= commit_start && at_cycle <= commit_end;
    endfunction

    function int group_of_queue(int queue);
      return sub_active[queue/CLASSES].group;
    endfunction

    // -------------------------------------------------------------------------
    // Gate lists
    // -------------------------------------------------------------------------

    function longint now_wire_ns(int port);
      return tod_ps / 1000 + longint'(port_active[port].latency_ns);
    endfunction

    function longint cycle_ns(longint at_cycle);
      return (tod_ps - (cycle - at_cycle) * CLOCK_PS) / 1000;
    endfunction

    function bit gate_pending(int port);
      return gate_runs[port].size() != 0 && gate_runs[port][$].take_ns > now_wire_ns(port);
    endfunction

    // Shadow writes fail while a change is pending, so they are dropped here too.
    function void gate_list_write(int port, int entry, byte gates, longint interval_ns);
      if (gate_pending(port)) return;
      gate_shadow_gates[port][entry]    = gates;
      gate_shadow_interval[port][entry] = interval_ns;
    endfunction

    function void gate_port_write(int port, longint base_ns, longint cycle_time_ns, int length);
      if (gate_pending(port)) return;
      gate_shadow_base[port]   = base_ns;
      gate_shadow_cycle[port]  = cycle_time_ns;
      gate_shadow_length[port] = length;
    endfunction

    // Called once the GATE_CHANGE write has been answered. A first list on a
    // port counts as gated only once the walker must have taken it, and a
    // later list whose base time was within the horizon of the request may
    // take the next boundary, so the checks rest for one cycle there.
    function void gate_change(logic [PORTS_MAX-1:0] mask);
      longint now_ns;
      now_ns = tod_ps / 1000;
      for (int p = 0; p < PORTS_MAX; p++) begin
        gate_run_t run;
        longint    base_ns;
        if (!mask[p] || gate_pending(p)) continue;
        if (gate_shadow_length[p] < 1 || gate_shadow_length[p] > GATE_ENTRIES ||
            gate_shadow_cycle[p] <= 0) begin
          hit("gate_change_refused");
          continue;
        end
        base_ns = gate_shadow_base[p];
        run.cycle_ns = gate_shadow_cycle[p];
        for (int e = 0; e < gate_shadow_length[p]; e++) begin
          run.gates.push_back(gate_shadow_gates[p][e]);
          run.interval.push_back(gate_shadow_interval[p][e]);
        end
        if (gate_runs[p].size() == 0) begin
          if (base_ns <= now_wire_ns(p) + GATE_TAKE_MARGIN_NS) begin
            hit("gate_change_late_base");
            continue;
          end
          run.take_ns = base_ns;
          run.gated_ns  = ((base_ns - gate_horizon_ns > now_ns) ? base_ns - gate_horizon_ns : now_ns)
              + GATE_TAKE_MARGIN_NS;
          run.unsure_ns = -NEVER;
        end else begin
          gate_run_t running;
          longint    turns;
          running = gate_runs[p][$];
          turns = (base_ns <= running.take_ns) ? 0 :
              (base_ns - running.take_ns + running.cycle_ns - 1) / running.cycle_ns;
          run.take_ns = running.take_ns + turns * running.cycle_ns;
          run.gated_ns = running.gated_ns;
          run.unsure_ns = (base_ns - now_ns < gate_horizon_ns + GATE_TAKE_MARGIN_NS) ?
              run.take_ns + running.cycle_ns + GATE_TAKE_MARGIN_NS : -NEVER;
          for (int e = 0; e < GATE_ENTRIES; e++) begin
            gate_shadow_gates[p][e]    = (e < running.gates.size()) ? running.gates[e] : 8'h00;
            gate_shadow_interval[p][e] = (e < running.gates.size()) ? running.interval[e] : 0;
          end
        end
        gate_runs[p].push_back(run);
        for (int c = 0; c < CLASSES; c++) gate_edge_ns[p][c] = -NEVER;
        hit("gate_list_taken");
      end
    endfunction

    // Index of the list running at wire time t, or -1 before the first one
    function int gate_run_at(int port, longint t);
      for (int k = gate_runs[port].size() - 1; k >= 0; k--)
      if (gate_runs[port][k].take_ns <= t) return k;
      return -1;
    endfunction

    function bit gate_gated_from(int port, longint t);
      return gate_runs[port].size() != 0 && t >= gate_runs[port][0].gated_ns;
    endfunction

    function bit gate_unsure(int port, longint t_from, longint t_to);
      for (int k = 1; k < gate_runs[port].size(); k++)
      if (gate_runs[port][k].unsure_ns >= t_from &&
          gate_runs[port][k].take_ns - gate_runs[port][k-1].cycle_ns <= t_to)
        return 1'b1;
      return 1'b0;
    endfunction

    // Gates of a list at offset o of its cycle
    function byte gate_states(gate_run_t run, longint offset);
      longint start;
      start = 0;
      foreach (run.gates[e]) begin
        longint stop;
        if (start >= run.cycle_ns) break;
        stop = (e == run.gates.size() - 1) ? run.cycle_ns : start + run.interval[e];
        if (stop > run.cycle_ns) stop = run.cycle_ns;
        if (offset >= start && offset < stop) return run.gates[e];
        start = stop;
      end
      return 8'h00;
    endfunction

    // Before its first list takes over, a gated port has every class open.
    function bit gate_open_at(int port, int cls, longint t);
      int  k;
      byte states;
      if (!gate_gated_from(port, t)) return 1'b1;
      k = gate_run_at(port, t);
      if (k < 0) return 1'b1;
      states = gate_states(gate_runs[port][k],
                           (t - gate_runs[port][k].take_ns) % gate_runs[port][k].cycle_ns);
      return states[cls];
    endfunction

    // First wire time after t at which the class changes state, or NEVER
    function longint gate_next_change(int port, int cls, longint t);
      bit now_open;
      now_open = gate_open_at(port, cls, t);
      if (gate_runs[port].size() == 0) return NEVER;
      if (t < gate_runs[port][0].gated_ns) t = gate_runs[port][0].gated_ns;
      for (int hop = 0; hop <= gate_runs[port].size(); hop++) begin
        int     k;
        longint limit;
        k = gate_run_at(port, t);
        limit = (k + 1 < gate_runs[port].size()) ? gate_runs[port][k+1].take_ns : NEVER;
        if (k >= 0) begin
          gate_run_t run;
          longint    turn;
          run  = gate_runs[port][k];
          turn = (t - run.take_ns) / run.cycle_ns;
          for (longint n = turn; n <= turn + 2; n++) begin
            longint cycle_start;
            longint start;
            cycle_start = run.take_ns + n * run.cycle_ns;
            start = 0;
            foreach (run.gates[e]) begin
              longint stop;
              if (start >= run.cycle_ns) break;
              stop = (e == run.gates.size() - 1) ? run.cycle_ns : start + run.interval[e];
              if (stop > run.cycle_ns) stop = run.cycle_ns;
              if (cycle_start + start >= limit) break;
              if (stop > start && cycle_start + stop > t && run.gates[e][cls] != now_open)
                return (cycle_start + start > t) ? cycle_start + start : t;
              start = stop;
            end
          end
        end
        if (limit == NEVER) return NEVER;
        if (gate_open_at(port, cls, limit) != now_open) return limit;
        t = limit;
      end
      return NEVER;
    endfunction

    // Window holding t, or the next one while the class is closed
    function void gate_window(int port, int cls, longint t, output longint open_ns,
                              output longint close_ns);
      if (gate_open_at(port, cls, t)) open_ns = t;
      else open_ns = gate_next_change(port, cls, t);
      close_ns = (open_ns >= NEVER) ? NEVER : gate_next_change(port, cls, open_ns);
    endfunction

    // The class stays open and its list certain over the whole span
    function bit gate_quiet(int port, int cls, longint t_from, longint t_to);
      if (gate_runs[port].size() == 0 || t_to < gate_runs[port][0].gated_ns) return 1'b1;
      if (gate_unsure(port, t_from, t_to)) return 1'b0;
      return gate_open_at(port, cls, t_from) && gate_next_change(port, cls, t_from) > t_to;
    endfunction

    // A gate may have kept the head of the queue from the choice since the
    // given time: its class was closed, or too close to its end for the head.
    function bit gate_may_hold(int port, int queue, longint since_ns);
      if (frames[queue].size() == 0) return 1'b0;
      return gate_may_hold_length(port, queue % CLASSES, frames[queue][0].sched_lo, since_ns);
    endfunction

    function bit gate_may_hold_length(int port, int cls, int length, longint since_ns);
      longint reach_ps;
      if (gate_runs[port].size() == 0) return 1'b0;
      reach_ps = wire_ps(length, port_active[port].rate);
      if (in_commit_window(cycle) && wire_ps(length, port_old[port].rate) > reach_ps)
        reach_ps = wire_ps(length, port_old[port].rate);
      return !gate_quiet(
          port,
          cls,
          since_ns + longint'(port_active[port].latency_ns) - 1,
          now_wire_ns(
              port) + reach_ps / 1000 + 1
      );
    endfunction

    // A head refused by the fit blocks its class in the whole group until
    // the window changes, so the longest head of the class in the group
    // decides whether the class may have been held.
    function bit group_class_may_hold(int group, int cls, longint since_ns);
      int longest;
      longest = 0;
      foreach (group_subs[group][i]) begin
        int q;
        q = group_subs[group][i] * CLASSES + cls;
        if (frames[q].size() != 0 && frames[q][0].sched_lo > longest)
          longest = frames[q][0].sched_lo;
      end
      if (longest == 0) return 1'b0;
      return gate_may_hold_length(group / GROUPS_PER_PORT_MAX, cls, longest, since_ns);
    endfunction

    // A closed class is treated like a paused one, and a gated frame must
    // leave the wire by its class's close. The decision may be older than
    // the command, so the earliest decision time it allows is used.
    function void check_gate(int queue, int port, int cls, int length, bit window);
      longint now_ns;
      longint low_ns;
      longint need_ps;
      longint t;
      longint seen_start;
      longint seen_close;
      bit     fits;
      int     allowance;
      now_ns = now_wire_ns(port);
      allowance = GATE_SETTLE + DECIDE_LATENCY + stall_cycles.size();
      low_ns = now_ns - (longint'(allowance) * CLOCK_PS) / 1000 - 1;
      if (!gate_gated_from(port, low_ns)) return;

      // A decision taken before a step of the time of day was checked
      // against windows that the step has since moved past.
      if (tod_step_cycle >= cycle - allowance) begin
        hit("gate_step_unchecked");
        return;
      end
      if (gate_unsure(port, low_ns, now_ns)) begin
        hit("gate_take_unsure");
        return;
      end
      hit("gate_decision_checked");

      if (!gate_open_at(
              port, cls, low_ns
          ) && gate_next_change(
              port, cls, low_ns
          ) > now_ns + GATE_EDGE_SLACK_NS) begin
        fail($sformatf(
             "queue %0d (class %0d) served on port %0d at wire time %0d ns while its gate was closed",
             queue,
             cls,
             port,
             now_ns
             ));
        return;
      end

      need_ps = wire_ps(length, port_active[port].rate);
      if (window && wire_ps(length, port_old[port].rate) < need_ps)
        need_ps = wire_ps(length, port_old[port].rate);
      fits = 1'b0;
      t = low_ns;
      seen_start = low_ns;
      seen_close = low_ns;
      for (int w = 0; w < 3 && !fits; w++) begin
        longint open_ns;
        longint close_ns;
        gate_window(port, cls, t, open_ns, close_ns);
        if (open_ns > now_ns + GATE_EDGE_SLACK_NS) break;
        seen_start = (open_ns > low_ns) ? open_ns : low_ns;
        seen_close = close_ns;
        if (close_ns >= NEVER || (close_ns - seen_start) * 1000 >= need_ps) fits = 1'b1;
        t = close_ns;
      end
      if (!fits)
        fail($sformatf(
             "port %0d started a %0d-byte frame of class %0d at %0d ns that needs %0d ns, and its class closes at %0d ns",
             port,
             length,
             cls,
             seen_start,
             need_ps / 1000,
             seen_close
             ));
      if (fits) hit("gate_fit_held");
    endfunction

    // Openings of gated classes, and the start each one owes
    function void track_gates();
      if (!gate_start_check_en) return;
      for (int p = 0; p < PORTS_MAX; p++) begin
        byte    opened;
        longint open_ns;
        longint now_ns;
        if (gate_runs[p].size() == 0) continue;
        now_ns  = now_wire_ns(p);
        opened  = 0;
        open_ns = -NEVER;

        // edges passed over by a step are not openings
        if (tod_step_cycle == cycle) begin
          for (int c = 0; c < CLASSES; c++) begin
            gate_edge_open[p][c] = gate_open_at(p, c, now_ns);
            gate_edge_ns[p][c]   = gate_next_change(p, c, now_ns);
          end
          continue;
        end
        for (int c = 0; c < CLASSES; c++) begin
          bit state;
          if (gate_edge_ns[p][c] > now_ns) continue;
          state = gate_open_at(p, c, now_ns);
          if (state && !gate_edge_open[p][c] && gate_edge_ns[p][c] > -NEVER) begin
            opened[c] = 1'b1;
            if (gate_edge_ns[p][c] > open_ns) open_ns = gate_edge_ns[p][c];
          end
          gate_edge_open[p][c] = state;
          gate_edge_ns[p][c]   = gate_next_change(p, c, now_ns);
        end
        if (opened != 0) begin
          longint issue_ps;
          issue_ps = (open_ns - longint'(port_active[p].latency_ns)) * 1000;
          if (gate_open_ports.exists(issue_ps)) gate_open_ports[issue_ps]++;
          else gate_open_ports[issue_ps] = 1;
        end
        if (opened != 0 && gate_start_owed(p, opened, open_ns)) begin
          gate_starts.push_back('{port: p, open_ns: open_ns, opened: opened,
                                deadline_ps:
                                (
                                open_ns - longint'(port_active[p].latency_ns)
                                ) * 1000 +
                                GATE_START_CYCLES
                                *
                                CLOCK_PS
                                });
          hit("gate_start_owed");
        end
      end

      // Ports that open at one instant start one after another, so at any
      // time no more owed starts may be pending than ports still in time.
      for (int i = gate_starts.size() - 1; i >= 0; i--) begin
        longint issue_ps;
        int     ports;
        int     late;
        int     pending;
        if (gate_starts[i].deadline_ps >= tod_ps) continue;
        issue_ps = gate_starts[i].deadline_ps - GATE_START_CYCLES * CLOCK_PS;
        ports = gate_open_ports.exists(issue_ps) ? gate_open_ports[issue_ps] : 1;
        late = 0;
        for (int rank = 1; rank <= ports; rank++)
        if (issue_ps + longint'(gate_start_bound(rank)) * CLOCK_PS < tod_ps) late++;
        pending = 0;
        foreach (gate_starts[j])
        if (gate_starts[j].deadline_ps == gate_starts[i].deadline_ps) pending++;
        if (pending <= ports - late) continue;
        fail($sformatf(
             "port %0d started no frame of classes 0x%02h within %0d cycles of their opening at %0d ns, where %0d ports opened",
             gate_starts[i].port,
             gate_starts[i].opened,
             (tod_ps - issue_ps) / CLOCK_PS,
             gate_starts[i].open_ns,
             ports
             ));
        gate_starts.delete(i);
      end
    endfunction

    // Start bound of the k-th port to start among ports opening at once
    function int gate_start_bound(int rank);
      return GATE_START_CYCLES + ((rank > GATE_START_PORTS) ? rank - GATE_START_PORTS : 0);
    endfunction

    // A start is owed only where nothing else could hold the port: no pause,
    // stall or commit nearby, the port's pacing idle, and a head of an
    // opened class visible well before the opening that fits its window.
    function bit gate_start_owed(int port, byte opened, longint open_ns);
      if (last_pause_cycle[port] >= cycle - 64 || last_stall_cycle >= cycle - 64) return 1'b0;
      if (in_commit_window(cycle) || in_commit_window(cycle - 64)) return 1'b0;
      if (open_cmds.size() + INFLIGHT_PER_QUEUE >= TRACKER_ENTRIES) return 1'b0;
      if (paced_ps[port] > (open_ns - longint'(port_active[port].latency_ns)) * 1000) return 1'b0;
      for (int s = 0; s < num_subs; s++) begin
        if (sub_active[s].quantum == 0 && sub_active[s].recip == 0) continue;
        if (sub_active[s].group / GROUPS_PER_PORT_MAX != port) continue;
        for (int c = 0; c < CLASSES; c++) begin
          int     q;
          longint open_at;
          longint close_at;
          q = s * CLASSES + c;
          if (!opened[c] || frames[q].size() == 0) continue;
          if (head_visible(q) + 2 * EVENT_LATENCY > cycle) continue;
          if (queue_maybe_full(q, cycle - 64)) continue;
          gate_window(port, c, open_ns, open_at, close_at);
          if (close_at < NEVER && (close_at - open_at) * 1000 < wire_ps(
                  frames[q][0].length, port_active[port].rate
              ) + 4 * CLOCK_PS)
            continue;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void note_gate_start(int port, int cls);
      for (int i = gate_starts.size() - 1; i >= 0; i--) begin
        if (gate_starts[i].port != port || !gate_starts[i].opened[cls]) continue;
        if (tod_ps < (gate_starts[i].open_ns - longint'(port_active[port].latency_ns) -
                      GATE_EDGE_SLACK_NS) * 1000)
          continue;
        hit("gate_start_met");
        gate_starts.delete(i);
      end
    endfunction


    // -------------------------------------------------------------------------
    // Shaping
    // -------------------------------------------------------------------------

    function void clear_shaper_config();
      foreach (shaper_shadow[p]) begin
        shaper_shadow[p] = '{committed_time: 0, committed_burst: 0, peak_time: 0, peak_burst: 0};
        shaper_active[p] = shaper_shadow[p];
      end
      foreach (sub_shaper_shadow[s]) begin
        sub_shaper_shadow[s] = 0;
        sub_shaper_active[s] = 0;
      end
      foreach (group_shaper_shadow[g]) begin
        group_shaper_shadow[g] = 0;
        group_shaper_active[g] = 0;
      end
    endfunction

    // Buckets start full, which a TAT of zero gives at any later time.
    function void clear_shaper_state();
      foreach (committed_tat_lo[s]) begin
        committed_tat_lo[s] = 0;
        committed_tat_hi[s] = 0;
        peak_tat_lo[s]      = 0;
        peak_tat_hi[s]      = 0;
        sub_tier[s]         = SHAPE_COMMITTED;
        sub_prev_tier[s]    = SHAPE_COMMITTED;
      end
      foreach (group_tat_lo[g]) begin
        group_tat_lo[g]     = 0;
        group_tat_hi[g]     = 0;
        group_last_issue[g] = -1;
        group_prev_issue[g] = -1;
      end
      foreach (tier_decisions[t]) tier_decisions[t] = 0;
      shaper_overhead = WIRE_OVERHEAD_BYTES;
    endfunction

    function void set_shaper_profile(int profile, longint committed_time, longint committed_burst,
                                     longint peak_time, longint peak_burst);
      shaper_shadow[profile] = '{
          committed_time: committed_time,
          committed_burst: committed_burst,
          peak_time: peak_time,
          peak_burst: peak_burst
      };
    endfunction

    function void set_sub_shaper(int sub, int profile);
      sub_shaper_shadow[sub] = profile;
    endfunction

    function void set_group_shaper(int group, int profile);
      group_shaper_shadow[group] = profile;
    endfunction

    function void commit_shaper();
      shaper_active       = shaper_shadow;
      sub_shaper_active   = sub_shaper_shadow;
      group_shaper_active = group_shaper_shadow;
    endfunction

    // Burst time in 2^-12 ns, saturated as the profile write does
    function longint burst_time(longint burst, longint byte_time);
      longint tau;
      tau = burst * byte_time;
      if (tau > SHAPER_TAU_MAX_NS * SHAPER_FRAC) tau = SHAPER_TAU_MAX_NS * SHAPER_FRAC;
      return tau;
    endfunction

    function tokens_e bucket_tokens(longint tat_lo, longint tat_hi, longint tau, longint t_lo,
                                    longint t_hi);
      if (tat_hi <= t_lo + tau) return TOKENS_SOME;
      if (tat_lo > t_hi + tau) return TOKENS_NONE;
      return TOKENS_UNSURE;
    endfunction

    function void bucket_charge(inout longint tat_lo, inout longint tat_hi, input longint cost,
                                input longint t_lo, input longint t_hi, input tokens_e taken);
      if (taken == TOKENS_NONE) return;
      if (taken == TOKENS_SOME) tat_lo = ((tat_lo > t_lo) ? tat_lo : t_lo) + cost;
      tat_hi = ((tat_hi > t_hi) ? tat_hi : t_hi) + cost;
    endfunction

    // Time at which a bucket has tokens again, in ns, at its earliest
    function longint ready_lo_ns(longint tat_lo, longint tau);
      return (tat_lo - tau) / SHAPER_FRAC;
    endfunction

    function longint ready_hi_ns(longint tat_hi, longint tau);
      return (tat_hi - tau + SHAPER_FRAC - 1) / SHAPER_FRAC;
    endfunction

    function longint committed_ready_ns(int sub, bit latest);
      shaper_profile_t prof;
      prof = shaper_active[sub_shaper_active[sub]];
      if (prof.committed_time == 0) return NEVER;
      if (latest)
        return ready_hi_ns(
            committed_tat_hi[sub], burst_time(prof.committed_burst, prof.committed_time)
        );
      return ready_lo_ns(
          committed_tat_lo[sub], burst_time(prof.committed_burst, prof.committed_time)
      );
    endfunction

    // The subscriber's head is surely in the committed tier at time t: its
    // last charge left it committed, or it was excess and its committed
    // return must have been taken by then.
    function bit sub_committed_sure(int sub, longint t_ns);
      if (sub_shaper_active[sub] == 0) return 1'b1;
      case (sub_tier[sub])
        SHAPE_COMMITTED: return 1'b1;
        SHAPE_EXCESS: return committed_ready_ns(sub, 1'b1) + SHAPER_RETURN_SLACK_NS <= t_ns;
        default: return 1'b0;
      endcase
    endfunction

    // The subscriber is surely in the excess tier at time t, because its
    // committed tokens cannot have come back yet
    function bit sub_excess_sure(int sub, longint t_ns);
      if (sub_shaper_active[sub] == 0 || sub_tier[sub] != SHAPE_EXCESS) return 1'b0;
      return committed_ready_ns(sub, 1'b0) > t_ns;
    endfunction

    // A committed subscriber of the group with a visible head before the
    // visibility cycle, other than the one excluded. One charged since the
    // choice counts only when it was committed both before and after that
    // charge, so a head chosen on either side of it was committed.
    function int committed_waiting(int group, int excluded, longint choice_cycle,
                                   longint visible_cycle);
      longint choice_ns;
      choice_ns = cycle_ns(choice_cycle);
      foreach (group_subs[group][i]) begin
        int s;
        s = group_subs[group][i];
        if (s == excluded) continue;
        if (sub_last_issue[s] >= choice_cycle) begin
          if (sub_tier[s] != SHAPE_COMMITTED || sub_prev_tier[s] != SHAPE_COMMITTED) continue;
        end else if (!sub_committed_sure(s, choice_ns)) begin
          continue;
        end
        if (sub_visible_before(s, visible_cycle)) return s;
      end
      return -1;
    endfunction

    // A group with its own profile may be held by its peak bucket, which the
    // check leaves to the bucket's own rule.
    function bit group_unshaped(int group);
      return group_shaper_active[group] == 0;
    endfunction

    // Committed before excess, at the subscriber and the group level. A
    // group's head may have been chosen as a successor one pass early, so
    // its choice is taken as the decision before its previous one. Another
    // group on the port is compared by its head once its last update pass
    // and any activation after it must have ended.
    function void check_tier_order(int sub, int group, int port, longint t_hi_ns);
      longint choice_cycle;
      int     waiting;
      if (!sub_excess_sure(sub, t_hi_ns)) return;
      if (last_pause_cycle[port] >= cycle - 256 || gate_runs[port].size() != 0) return;
      if (in_commit_window(cycle) || in_commit_window(cycle - 256)) return;
      hit("tier_excess_served");

      if (group_prev_issue[group] >= 0) begin
        choice_cycle = group_prev_issue[group] - DECIDE_LATENCY;
        waiting = committed_waiting(group, sub, choice_cycle, choice_cycle - EVENT_LATENCY);
        hit("tier_subscriber_checked");
        if (waiting >= 0)
          fail($sformatf(
               "group %0d served excess subscriber %0d while committed subscriber %0d was backlogged",
               group,
               sub,
               waiting
               ));
      end

      for (int g = port * GROUPS_PER_PORT_MAX; g < (port + 1) * GROUPS_PER_PORT_MAX; g++) begin
        if (g == group || group_last_issue[g] < 0 || !group_unshaped(g)) continue;
        if (group_last_issue[g] + GROUP_LOCK_CYCLES > cycle - DECIDE_LATENCY - stall_cycles.size())
          continue;
        choice_cycle = ((group_prev_issue[g] >= 0) ? group_prev_issue[g] : group_last_issue[g]) -
            DECIDE_LATENCY;
        waiting = committed_waiting(g, -1, choice_cycle,
                                    group_last_issue[g] + GROUP_LOCK_CYCLES / 4 - EVENT_LATENCY);
        hit("tier_group_checked");
        if (waiting >= 0)
          fail($sformatf(
               "port %0d served group %0d with an excess head while group %0d had committed subscriber %0d backlogged",
               port,
               group,
               g,
               waiting
               ));
      end
    endfunction

    // Charge of one decision. A bucket surely without tokens must not be
    // charged, because its node was held on the wheel until they returned.
    function void shaper_decision(int sub, int group, int port, int length, bit window);
      shaper_profile_t prof;
      longint          t_lo;
      longint          t_hi;
      longint          t_hi_ns;
      longint          cost;
      longint          tau;
      tokens_e         peak_before;
      tokens_e         committed_before;
      tokens_e         peak_after;
      tokens_e         committed_after;
      shape_tier_e     tier;
      bit              group_settled;
      bit              sub_settled;

      // the time of the decision is looked up, because tod_ns may have
      // stepped forward since
      t_lo = (tod_ps_at(cycle - longint'(DECIDE_LATENCY + stall_cycles.size())) / 1000) *
          SHAPER_FRAC;
      t_hi_ns = (tod_ps + longint'(SHAPER_CHARGE_CYCLES) * CLOCK_PS) / 1000 + 1;
      t_hi = t_hi_ns * SHAPER_FRAC;
      cost = longint'(length + shaper_overhead);
      group_settled = group_last_issue[group] < cycle - SHAPER_CHARGE_CYCLES;
      sub_settled = sub_last_issue[sub] < cycle - SHAPER_CHARGE_CYCLES;
      if (shaper_check_en && !window) check_tier_order(sub, group, port, t_hi_ns);

      // group peak bucket
      if (group_shaper_active[group] != 0 && shaper_active[group_shaper_active[group]].peak_time != 0)
      begin
        prof = shaper_active[group_shaper_active[group]];
        tau = burst_time(prof.peak_burst, prof.peak_time);
        peak_before = bucket_tokens(group_tat_lo[group], group_tat_hi[group], tau, t_lo, t_hi);
        if (shaper_check_en && !window && group_settled && peak_before == TOKENS_NONE)
          fail($sformatf(
               "group %0d served %0d ns before its peak tokens returned",
               group,
               ready_lo_ns(
                   group_tat_lo[group], tau
               ) - t_hi_ns
               ));
        bucket_charge(group_tat_lo[group], group_tat_hi[group], cost * prof.peak_time, t_lo, t_hi,
                      TOKENS_SOME);
      end
      group_prev_issue[group] = group_last_issue[group];
      group_last_issue[group] = cycle;

      // subscriber buckets
      sub_prev_tier[sub] = sub_tier[sub];
      if (sub_shaper_active[sub] == 0) begin
        sub_tier[sub] = SHAPE_COMMITTED;
        tier_decisions[int'(SHAPE_COMMITTED)]++;
        return;
      end
      prof = shaper_active[sub_shaper_active[sub]];
      peak_before = TOKENS_SOME;
      if (prof.peak_time != 0) begin
        tau = burst_time(prof.peak_burst, prof.peak_time);
        peak_before = bucket_tokens(peak_tat_lo[sub], peak_tat_hi[sub], tau, t_lo, t_hi);
        if (shaper_check_en && !window && sub_settled && peak_before == TOKENS_NONE)
          fail($sformatf(
               "subscriber %0d served %0d ns before its peak tokens returned",
               sub,
               ready_lo_ns(
                   peak_tat_lo[sub], tau
               ) - t_hi_ns
               ));
        bucket_charge(peak_tat_lo[sub], peak_tat_hi[sub], cost * prof.peak_time, t_lo, t_hi,
                      TOKENS_SOME);
        peak_after = bucket_tokens(peak_tat_lo[sub], peak_tat_hi[sub], tau, t_lo, t_hi);
      end else begin
        peak_after = TOKENS_SOME;
      end

      // excess traffic never takes committed tokens
      committed_after = TOKENS_NONE;
      if (prof.committed_time != 0) begin
        tau = burst_time(prof.committed_burst, prof.committed_time);
        committed_before =
            bucket_tokens(committed_tat_lo[sub], committed_tat_hi[sub], tau, t_lo, t_hi);
        bucket_charge(committed_tat_lo[sub], committed_tat_hi[sub], cost * prof.committed_time,
                      t_lo, t_hi, committed_before);
        committed_after =
            bucket_tokens(committed_tat_lo[sub], committed_tat_hi[sub], tau, t_lo, t_hi);
        if (sub_prev_tier[sub] == SHAPE_EXCESS && committed_before == TOKENS_SOME)
          hit("tier_committed_after_return");
      end
      if (sub_prev_tier[sub] == SHAPE_SHAPED && peak_before == TOKENS_SOME)
        hit("peak_return_served");

      if (peak_after == TOKENS_NONE) tier = SHAPE_SHAPED;
      else if (peak_after == TOKENS_UNSURE) tier = SHAPE_UNSURE;
      else if (committed_after == TOKENS_SOME) tier = SHAPE_COMMITTED;
      else if (committed_after == TOKENS_NONE) tier = SHAPE_EXCESS;
      else tier = SHAPE_UNSURE;
      sub_tier[sub] = tier;
      tier_decisions[int'(tier)]++;
    endfunction

    // -------------------------------------------------------------------------
    // Input sampling
    // -------------------------------------------------------------------------

    function longint tod_ps_at(longint at);
      if (at >= 0 && tod_history_cycle[at%TOD_HISTORY] == at) return tod_history_ps[at%TOD_HISTORY];
      return tod_ps - (cycle - at) * CLOCK_PS;
    endfunction

    function void sample_pause(logic [PORTS_MAX-1:0] xoff, logic [PORTS_MAX-1:0][CLASSES-1:0] pause,
                               bit deq_stalled);
      for (int p = 0; p < PORTS_MAX; p++) begin
        if (!xoff[p]) xoff_since[p] = NEVER;
        else if (xoff_since[p] == NEVER) xoff_since[p] = cycle;
        for (int c = 0; c < CLASSES; c++) begin
          if (!pause[p][c]) pause_since[p][c] = NEVER;
          else begin
            if (pause_since[p][c] == NEVER) pause_since[p][c] = cycle;
            last_pause_cycle[p] = cycle;
            last_class_pause[p][c] = cycle;
          end
        end
        if (xoff[p]) last_pause_cycle[p] = cycle;
      end
      if (deq_stalled) begin
        last_stall_cycle = cycle;
        stall_cycles.push_back(cycle);
      end
      while (stall_cycles.size() != 0 && stall_cycles[0] < cycle - 256)
      void'(stall_cycles.pop_front());
      tod_history_ps[cycle%TOD_HISTORY]    = tod_ps;
      tod_history_cycle[cycle%TOD_HISTORY] = cycle;
      if (tod_last_ps >= 0 && tod_ps - tod_last_ps > TOD_STEP_MIN_PS) begin
        tod_step_cycle = cycle;
        hit("tod_step");
      end
      tod_last_ps = tod_ps;
      track_gates();
    endfunction

    // -------------------------------------------------------------------------
    // Enqueue
    // -------------------------------------------------------------------------

    function void on_enqueue(int queue, int length);
      frame_t f;
      if (enq_fd != 0) $fdisplay(enq_fd, "%0d,%0d,%0d", cycle, queue, length);
      if (queue >= num_queues) begin
        exp_range++;
        return;
      end
      if (length < int'(LEN_MIN) || length > int'(LEN_MAX)) exp_len_invalid++;
      if (frames[queue].size() >= HEAD_SLOTS) hit("enqueue_behind_four");
      f.id          = next_frame_id++;
      f.length      = length;
      f.sched_lo    = clamp_length(length);
      f.enq_cycle   = cycle;
      f.known_cycle = (frames[queue].size() < HEAD_SLOTS) ? cycle : NEVER;
      if (frames[queue].size() == 0) head_since[queue] = cycle;
      frames[queue].push_back(f);
      enqueued++;
      replay_activate(queue);
      gps_enqueue(queue, f.sched_lo);
    endfunction

    // -------------------------------------------------------------------------
    // Dequeue command
    // -------------------------------------------------------------------------

    function int count_open_queue(int queue);
      int n = 0;
      foreach (open_cmds[i]) if (open_cmds[i].queue == queue) n++;
      return n;
    endfunction

    function void note_retire(int queue, longint at_cycle);
      recent_retire[queue].push_back(at_cycle);
      if (recent_retire[queue].size() > INFLIGHT_PER_QUEUE) void'(recent_retire[queue].pop_front());
    endfunction

    // The queue may have held four outstanding commands at some point after
    // `since`, and so may have been kept from the choice.
    function bit queue_maybe_full(int queue, longint since);
      int n;
      n = count_open_queue(queue);
      foreach (recent_retire[queue][i]) if (recent_retire[queue][i] >= since) n++;
      return n >= INFLIGHT_PER_QUEUE;
    endfunction

    function bit tag_index_open(int tag);
      foreach (open_cmds[i])
      if ((open_cmds[i].tag % TRACKER_ENTRIES) == (tag % TRACKER_ENTRIES)) return 1'b1;
      return 1'b0;
    endfunction

    // A command is retired by the block's time-out; the limit checks let it go
    // a few cycles early so the exact retire cycle does not matter.
    function void retire_timeouts(longint now, int slack);
      for (int i = open_cmds.size() - 1; i >= 0; i--) begin
        if (open_cmds[i].transferred && open_cmds[i].xfer_cycle + rsp_timeout <= now + slack) begin
          exp_timeouts++;
          hit("command_timed_out");
          timed_out.push_back(open_cmds[i]);
          note_retire(open_cmds[i].queue, open_cmds[i].xfer_cycle + rsp_timeout + EVENT_LATENCY);
          reconcile(open_cmds[i], open_cmds[i].xfer_cycle + rsp_timeout + EVENT_LATENCY, 1'b1);
          open_cmds.delete(i);
        end
      end
    endfunction

    // Fill the carried slot after a response or a time-out. A command that
    // surely expected a length has its carried frame scheduled with exactly
    // the reconcile length once the length is lost.
    function void reconcile(cmd_t cmd, longint at_cycle, bit length_lost);
      int q;
      q = cmd.queue;
      if (!cmd.expect_len) return;
      for (int i = 0; i < frames[q].size(); i++) begin
        if (frames[q][i].id == cmd.carry_id) begin
          if (frames[q][i].known_cycle == NEVER || frames[q][i].known_cycle < at_cycle)
            frames[q][i].known_cycle = at_cycle;
          if (length_lost && (cmd.expect_sure || reconcile_len < frames[q][i].sched_lo))
            frames[q][i].sched_lo = reconcile_len;
          return;
        end
      end
    endfunction

    function void on_command(int queue, int port, int tag, output int length, output int group);
      cmd_t   cmd;
      frame_t f;
      int     sub;
      int     cls;
      int     expected_port;
      int     old_port;
      bit     window;
      bit     defer_possible;
      int     rehead_length;
      longint now_ps;

      length = 0;
      group  = -1;
      retire_timeouts(cycle, TIMEOUT_SLACK);
      sub = queue / CLASSES;
      cls = queue % CLASSES;
      window = in_commit_window(cycle);

      if (queue >= num_queues) begin
        fail($sformatf("command for queue %0d outside the build", queue));
        return;
      end
      if (frames[queue].size() == 0) begin
        fail($sformatf("command for queue %0d, which holds no frame", queue));
        return;
      end

      // port of the queue's group
      group = sub_active[sub].group;
      expected_port = group / GROUPS_PER_PORT_MAX;
      old_port = sub_old[sub].group / GROUPS_PER_PORT_MAX;
      if (port != expected_port && !(window && port == old_port) && !port_allowed_late(sub, port))
        fail($sformatf(
             "queue %0d sent to port %0d, its group %0d is on port %0d",
             queue,
             port,
             group,
             expected_port
             ));

      // outstanding limits and tags
      if (count_open_queue(queue) >= INFLIGHT_PER_QUEUE)
        fail($sformatf("fifth outstanding command for queue %0d", queue));
      if (open_cmds.size() >= TRACKER_ENTRIES)
        fail($sformatf("command %0d beyond %0d outstanding", open_cmds.size() + 1, TRACKER_ENTRIES
             ));
      if (tag_index_open(tag)) fail($sformatf("tag 0x%02h reused while outstanding", tag));

      // XOFF and PFC
      if (last_stall_cycle < cycle - (PAUSE_SETTLE + DECIDE_LATENCY)) begin
        if (xoff_since[port] <= cycle - (PAUSE_SETTLE + DECIDE_LATENCY))
          fail($sformatf(
               "port %0d served %0d cycles after XOFF rose", port, cycle - xoff_since[port]));
        if (pause_since[port][cls] <= cycle - (PAUSE_SETTLE + DECIDE_LATENCY))
          fail($sformatf(
               "queue %0d (class %0d) served on port %0d %0d cycles after its pause rose",
               queue,
               cls,
               port,
               cycle - pause_since[port][cls]
               ));
      end

      // gates
      check_gate(queue, port, cls, frames[queue][0].sched_lo, window);
      note_gate_start(port, cls);

      // strict priority inside the subscriber
      if (strict_check_en) check_strict(sub, cls, port);

      // head length known, tiers and buckets
      if (head_known_check_en && frames[queue][0].known_cycle == NEVER)
        fail($sformatf("queue %0d served while the length of its head was still awaited", queue));
      shaper_decision(sub, group, port, frames[queue][0].sched_lo, window);

      // deferral and re-heads are judged while the served frame is still in
      // its queue
      defer_possible = dwrr_check_en && sub_may_defer(sub, port);
      rehead_length = dwrr_check_en ? sub_rehead_length(sub, port, cls) : 0;

      // take the head
      f = frames[queue].pop_front();
      length = f.length;
      head_since[queue] = cycle;
      queue_packets[queue]++;
      queue_bytes[queue] += f.sched_lo;
      if (keep_prefix) queue_prefix[queue].push_back(queue_bytes[queue]);
      replay_decision(group, port, f.sched_lo);
      gps_decision(group, port, f.sched_lo);

      cmd.queue = queue;
      cmd.tag = tag;
      cmd.port = port;
      cmd.issue_cycle = cycle;
      cmd.xfer_cycle = NEVER;
      cmd.transferred = 1'b0;
      cmd.expect_len = frames[queue].size() >= HEAD_SLOTS;
      cmd.expect_sure = cmd.expect_len &&
          frames[queue][HEAD_SLOTS-1].enq_cycle < cycle - DECIDE_LATENCY - EVENT_LATENCY;
      cmd.carry_id = cmd.expect_len ? frames[queue][HEAD_SLOTS-1].id : -1;
      open_cmds.push_back(cmd);

      // cover points of the command
      if (cmd.expect_len) hit("command_expects_length");
      if (count_open_queue(queue) == INFLIGHT_PER_QUEUE) hit("queue_fourth_outstanding");
      if (open_cmds.size() >= 48) hit("tracker_48_or_more");
      if (open_cmds.size() == TRACKER_ENTRIES) hit("tracker_full");
      if (last_index_tag[tag%TRACKER_ENTRIES] >= 0 && last_index_tag[tag%TRACKER_ENTRIES] != tag)
        hit("tag_generation_flipped");
      last_index_tag[tag%TRACKER_ENTRIES] = tag;
      if (window) hit("decision_in_commit_window");
      if (cls < STRICT_CLASSES) hit("strict_class_served");
      if (last_pause_cycle[port] >= cycle - 64) hit("decision_near_pause");
      if (last_stall_cycle >= cycle - 4) hit("decision_after_stall");

      // pacing against the wire
      now_ps = tod_ps;
      if (pace_check_en) begin
        longint lead_ps;
        longint start_ps;
        longint earliest_ps;
        lead_ps = longint'(port_active[port].lead_ns) * 1000;
        if (window && port_old[port].lead_ns > port_active[port].lead_ns)
          lead_ps = longint'(port_old[port].lead_ns) * 1000;
        // The decision may be older than the command, and the wire time
        // restarts from the time of day at the decision. That time is looked
        // up rather than counted back from now, because tod_ns may have
        // stepped forward in between.
        earliest_ps = tod_ps_at(cycle - longint'(DECIDE_LATENCY + stall_cycles.size()));
        start_ps = (paced_ps[port] > earliest_ps) ? paced_ps[port] : earliest_ps;
        if (start_ps - now_ps > lead_ps + PACE_SLACK_PS)
          fail($sformatf(
               "port %0d runs %0d ns ahead of the wire, lead window %0d ns",
               port,
               (start_ps - now_ps) / 1000,
               lead_ps / 1000
               ));
        if (window)
          paced_ps[port] = start_ps + ((wire_ps(
              f.sched_lo, port_active[port].rate
          ) < wire_ps(
              f.sched_lo, port_old[port].rate
          )) ? wire_ps(
              f.sched_lo, port_active[port].rate
          ) : wire_ps(
              f.sched_lo, port_old[port].rate
          ));
        else paced_ps[port] = start_ps + wire_ps(f.sched_lo, port_active[port].rate);
      end
      port_bytes[port] += f.length;
      port_decisions[port]++;

      // DWRR rounds and deficits
      // WF2Q+ groups are replayed from the decision log instead
      if (dwrr_check_en && !group_wf2q_active[group] && !(window && group_wf2q_old[group]) &&
          !group_unchecked[group])
        check_dwrr(group, sub, f.sched_lo, window, defer_possible, rehead_length);

      // subscriber bookkeeping
      sub_last_issue[sub] = cycle;
      sub_went_idle[sub]  = !sub_has_visible(sub);

      dequeued++;
      if (first_decision_cycle < 0) first_decision_cycle = cycle;
      last_decision_cycle = cycle;
      if (log_fd != 0)
        $fdisplay(
            log_fd,
            "%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d",
            cycle,
            now_ps / 1000,
            queue,
            port,
            f.length,
            cls,
            sub,
            group,
            f.sched_lo,
            tag
        );
    endfunction

    function void on_transfer(int tag);
      for (int i = open_cmds.size() - 1; i >= 0; i--) begin
        if (open_cmds[i].tag == tag && !open_cmds[i].transferred) begin
          open_cmds[i].transferred = 1'b1;
          open_cmds[i].xfer_cycle  = cycle;
          return;
        end
      end
      fail($sformatf("transfer of tag 0x%02h with no issued command", tag));
    endfunction

    // -------------------------------------------------------------------------
    // Queue-manager response
    // -------------------------------------------------------------------------

    function void on_response(int queue, int tag, bit length_valid);
      responses++;
      retire_timeouts(cycle, 0);
      foreach (open_cmds[i]) begin
        if (open_cmds[i].tag == tag && open_cmds[i].transferred) begin
          if (open_cmds[i].queue != queue) begin
            exp_unmatched++;
            hit("response_queue_mismatch");
            return;
          end
          if (!open_cmds[i].expect_len && length_valid) hit("response_length_not_expected");
          if (open_cmds[i].expect_len && !length_valid) begin
            hit("response_length_missing");
            if (open_cmds[i].expect_sure) exp_len_missing++;
            reconcile(open_cmds[i], cycle + EVENT_LATENCY, 1'b1);
          end else begin
            reconcile(open_cmds[i], cycle + EVENT_LATENCY, 1'b0);
          end
          note_retire(open_cmds[i].queue, cycle + EVENT_LATENCY);
          open_cmds.delete(i);
          return;
        end
      end
      exp_unmatched++;
      hit("response_unmatched");
    endfunction

    // -------------------------------------------------------------------------
    // Port-level GPS reference
    // -------------------------------------------------------------------------

    // The groups of each listed port are held to the WF2Q+ bound of
    // interface Section 4.7 against a fluid reference that serves every
    // decision's bytes to the port's groups with fluid backlog, in proportion
    // to 256 / recip_weight. The bound is the largest frame of the port's
    // groups plus one byte per frame the group has been served, and it is
    // checked at every decision of the port while every listed group of that
    // port still holds a frame.
    function void gps_clear();
      foreach (gps_on[p]) begin
        gps_on[p]           = 1'b0;
        gps_open[p]         = 1'b0;
        gps_port_checked[p] = 0;
        gps_max_frame[p]    = 0;
      end
      gps_checked = 0;
      gps_groups.delete();
    endfunction

    function void gps_start(int port, int groups[$]);
      gps_clear();
      gps_add(port, groups);
    endfunction

    // Adds a port without clearing the ports already listed
    function void gps_add(int port, int groups[$]);
      gps_on[port]           = 1'b1;
      gps_open[port]         = 1'b1;
      gps_port_checked[port] = 0;
      gps_max_frame[port]    = 0;
      foreach (groups[i]) begin
        gps_groups.push_back(groups[i]);
        gps_held[groups[i]]        = 0;
        gps_arrived[groups[i]]     = 0;
        gps_real[groups[i]]        = 0;
        gps_frames[groups[i]]      = 0;
        gps_fluid[groups[i]]       = 0.0;
        gps_worst[groups[i]]       = 0.0;
        gps_worst_cycle[groups[i]] = -1;
        gps_worst_bytes[groups[i]] = 0.0;
      end
      for (int q = 0; q < num_queues; q++)
      if (gps_group_port(sub_active[q/CLASSES].group) == port)
        foreach (frames[q][i]) gps_enqueue(q, frames[q][i].sched_lo);
    endfunction

    function int gps_group_port(int group);
      return group / GROUPS_PER_PORT_MAX;
    endfunction

    function bit gps_listed(int group);
      foreach (gps_groups[i]) if (gps_groups[i] == group) return 1'b1;
      return 1'b0;
    endfunction

    function void gps_enqueue(int queue, int length);
      int group;
      group = sub_active[queue/CLASSES].group;
      if (!gps_on[gps_group_port(group)] || !gps_listed(group)) return;
      gps_held[group]++;
      gps_arrived[group] += length;
      if (length > gps_max_frame[gps_group_port(group)])
        gps_max_frame[gps_group_port(group)] = length;
    endfunction

    // Water-filling of one decision's bytes over the fluid backlog
    function void gps_fill(int port, int length);
      real remaining;
      remaining = real'(length);
      while (remaining > 1.0e-6) begin
        real weight_sum;
        real given;
        bit  capped;
        weight_sum = 0.0;
        foreach (gps_groups[i]) begin
          int g;
          g = gps_groups[i];
          if (gps_group_port(g) != port) continue;
          if (real'(gps_arrived[g]) - gps_fluid[g] > 1.0e-6)
            weight_sum += 256.0 / real'(group_recip_active[g]);
        end
        if (weight_sum == 0.0) return;
        given  = 0.0;
        capped = 1'b0;
        foreach (gps_groups[i]) begin
          int  g;
          real share;
          real backlog;
          g = gps_groups[i];
          if (gps_group_port(g) != port) continue;
          backlog = real'(gps_arrived[g]) - gps_fluid[g];
          if (backlog <= 1.0e-6) continue;
          share = remaining * (256.0 / real'(group_recip_active[g])) / weight_sum;
          if (share > backlog) begin
            share  = backlog;
            capped = 1'b1;
          end
          gps_fluid[g] += share;
          given += share;
        end
        remaining -= given;
        if (!capped) return;
      end
    endfunction

    function void gps_decision(int group, int port, int length);
      if (!gps_on[port] || !gps_open[port] || !gps_listed(group)) return;
      foreach (gps_groups[i]) begin
        if (gps_group_port(gps_groups[i]) == port && gps_held[gps_groups[i]] == 0) begin
          gps_open[port] = 1'b0;
          return;
        end
      end
      gps_fill(port, length);
      gps_real[group] += length;
      gps_frames[group]++;
      gps_held[group]--;
      gps_checked++;
      gps_port_checked[port]++;
      foreach (gps_groups[i]) begin
        int  g;
        real deviation;
        real bound;
        g = gps_groups[i];
        if (gps_group_port(g) != port) continue;
        deviation = real'(gps_real[g]) - gps_fluid[g];
        bound = real'(gps_max_frame[port] + gps_frames[g]);
        if (deviation < 0.0) deviation = -deviation;
        if (deviation / bound > gps_worst[g]) begin
          gps_worst[g]       = deviation / bound;
          gps_worst_cycle[g] = cycle;
          gps_worst_bytes[g] = real'(gps_real[g]) - gps_fluid[g];
        end
        if (deviation > bound)
          fail($sformatf(
               "port %0d decision %0d: group %0d served %0d bytes against a GPS share of %0.0f, bound %0.0f",
               port,
               gps_port_checked[port],
               g,
               gps_real[g],
               gps_fluid[g],
               bound
               ));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Port-level replay
    // -------------------------------------------------------------------------

    // Stamps are kept unbounded, so the design's 32-bit stamps must agree
    // with them. A group is replayed only when all its frames go to one queue.
    function void replay_clear();
      replay_en = 1'b0;
      replay_errors = 0;
      foreach (replay_queue[g]) begin
        replay_queue[g]  = -1;
        replay_busy[g]   = 1'b0;
        replay_start[g]  = 0;
        replay_finish[g] = 0;
        replay_served[g] = -NEVER;
      end
      foreach (replay_vtime[p]) begin
        replay_vtime[p] = 0;
        replay_count[p] = 0;
      end
    endfunction

    function void replay_add(int group, int queue);
      replay_en = 1'b1;
      replay_queue[group] = queue;
    endfunction

    function longint replay_cost(int group, int length);
      return (longint'(length) * longint'(group_recip_active[group])) >>> 8;
    endfunction

    function void replay_activate(int queue);
      int group;
      int port;
      if (!replay_en) return;
      group = sub_active[queue/CLASSES].group;
      if (replay_queue[group] != queue || replay_busy[group]) return;
      port = group / GROUPS_PER_PORT_MAX;
      if (replay_start[group] < replay_vtime[port]) replay_start[group] = replay_vtime[port];
      replay_finish[group] = replay_start[group] + replay_cost(group, frames[queue][0].sched_lo);
      replay_busy[group]   = 1'b1;
    endfunction

    // A rival counts only when it was surely choosable: past its update
    // pass, with a visible head and fewer than four commands outstanding.
    function bit replay_sure(int group);
      int q;
      q = replay_queue[group];
      if (cycle - replay_served[group] <= REPLAY_LOCK_CYCLES) return 1'b0;
      if (head_visible(q) + EVENT_LATENCY > cycle - DECIDE_LATENCY) return 1'b0;
      return count_open_queue(q) < INFLIGHT_PER_QUEUE;
    endfunction

    function void replay_decision(int group, int port, int length);
      int     first;
      int     rival;
      int     q;
      longint v;
      longint start_min;
      bit     eligible;
      if (!replay_en || replay_queue[group] < 0) return;
      first = port * GROUPS_PER_PORT_MAX;
      v = replay_vtime[port];

      // jump when no group is eligible
      eligible = 1'b0;
      start_min = NEVER;
      for (int g = first; g < first + GROUPS_PER_PORT_MAX; g++) begin
        if (!replay_busy[g]) continue;
        if (replay_start[g] <= v) eligible = 1'b1;
        if (replay_start[g] < start_min) start_min = replay_start[g];
      end
      if (!eligible && start_min < NEVER) v = start_min;

      // served group against the smallest (finish, number) of the sure ones
      rival = -1;
      for (int g = first; g < first + GROUPS_PER_PORT_MAX; g++) begin
        if (g == group || !replay_busy[g] || replay_start[g] > v || !replay_sure(g)) continue;
        if (replay_finish[g] < replay_finish[group] ||
            (replay_finish[g] == replay_finish[group] && g < group)) begin
          if (rival < 0 || replay_finish[g] < replay_finish[rival]) rival = g;
        end
      end
      if (!replay_busy[group] || replay_start[group] > v) begin
        replay_errors++;
        fail($sformatf(
             "port %0d decision %0d served group %0d (S=%0d F=%0d), not eligible at V=%0d",
             port,
             replay_count[port] + 1,
             group,
             replay_start[group],
             replay_finish[group],
             v
             ));
      end else if (rival >= 0) begin
        replay_errors++;
        fail($sformatf(
             "port %0d decision %0d served group %0d (S=%0d F=%0d) while group %0d (S=%0d F=%0d) was eligible at V=%0d",
             port,
             replay_count[port] + 1,
             group,
             replay_start[group],
             replay_finish[group],
             rival,
             replay_start[rival],
             replay_finish[rival],
             v
             ));
      end
      replay_count[port]++;

      // re-stamp the served group and advance V
      q = replay_queue[group];
      replay_start[group] = replay_finish[group];
      replay_served[group] = cycle;
      if (frames[q].size() != 0)
        replay_finish[group] = replay_start[group] + replay_cost(group, frames[q][0].sched_lo);
      else replay_busy[group] = 1'b0;
      v += length;
      start_min = NEVER;
      for (int g = first; g < first + GROUPS_PER_PORT_MAX; g++)
      if (replay_busy[g] && replay_start[g] < start_min) start_min = replay_start[g];
      if (start_min < NEVER && start_min > v) v = start_min;
      replay_vtime[port] = v;
    endfunction

    // -------------------------------------------------------------------------
    // Strict priority
    // -------------------------------------------------------------------------

    function longint head_visible(int queue);
      longint v;
      if (frames[queue].size() == 0) return NEVER;
      v = frames[queue][0].enq_cycle;
      if (frames[queue][0].known_cycle > v) v = frames[queue][0].known_cycle;
      if (head_since[queue] > v) v = head_since[queue];
      return v;
    endfunction

    function bit sub_has_visible(int sub);
      for (int c = 0; c < CLASSES; c++) if (head_visible(sub * CLASSES + c) <= cycle) return 1'b1;
      return 1'b0;
    endfunction

    // The head served now was chosen in the update pass of the subscriber's
    // previous decision. A higher class whose head was visible before that
    // decision must have been chosen instead.
    function void check_strict(int sub, int cls, int port);
      longint choice_lb;
      if (sub_last_issue[sub] < 0 || sub_went_idle[sub]) return;
      choice_lb = sub_last_issue[sub] - DECIDE_LATENCY;
      if (last_stall_cycle >= choice_lb - 64) return;
      for (int h = 0; h < STRICT_CLASSES && h < cls; h++) begin
        longint v;
        v = head_visible(sub * CLASSES + h);
        if (v == NEVER) continue;
        if (last_pause_cycle[port] >= v - 16) continue;
        if (gate_may_hold(port, sub * CLASSES + h, cycle_ns(v - 16))) continue;
        if (queue_maybe_full(sub * CLASSES + h, choice_lb - EVENT_LATENCY)) continue;
        hit("strict_rule_checked");
        if (v + EVENT_LATENCY <= choice_lb)
          fail($sformatf(
               "subscriber %0d served class %0d while class %0d was visible since cycle %0d (choice after cycle %0d)",
               sub,
               cls,
               h,
               v,
               choice_lb
               ));
      end
    endfunction

    // -------------------------------------------------------------------------
    // DWRR (quanta at least one maximum frame)
    // -------------------------------------------------------------------------

    // Deficits are tracked as a range, because the model cannot tell exactly
    // whether a subscriber went idle (deficit cleared) or was deferred around
    // a decision. A round that began before a commit may credit the quantum
    // from before it, so the first credit of each subscriber after a commit
    // may use either.
    function void check_dwrr(int group, int sub, int length, bit window, bit reselected,
                             int rehead_length);
      longint quantum_lo;
      longint quantum_hi;
      longint fresh;
      bit     new_visit;
      quantum_lo = sub_active[sub].quantum;
      quantum_hi = quantum_lo;
      if (window || credit_either[sub]) begin
        if (sub_old[sub].quantum < quantum_lo) quantum_lo = sub_old[sub].quantum;
        if (sub_old[sub].quantum > quantum_hi) quantum_hi = sub_old[sub].quantum;
      end
      new_visit = group_run_sub[group] != sub;

      // A subscriber whose backlogged classes were all paused or gated since
      // its last command may have been deferred. A deferral drops the deficit
      // and the restore starts a new visit with one quantum, also when no
      // other subscriber was served meanwhile. A re-head within allowed
      // classes keeps the visit, so either outcome is allowed.
      if (reselected) hit("dwrr_pause_in_visit");
      if (new_visit && reselected && !sub_idle_dwrr[sub]) deficit_lo[sub] = 0;
      if (!new_visit && reselected && !sub_idle_dwrr[sub]) begin
        if (quantum_lo < deficit_lo[sub]) deficit_lo[sub] = quantum_lo;
        if (quantum_hi > deficit_hi[sub]) deficit_hi[sub] = quantum_hi;
        hit("dwrr_restore_same_visit");
      end

      if (new_visit) begin
        // the previous visit must have ended because its deficit no longer
        // covered the head committed then, which is this frame or the head of
        // a class re-headed since, and no other subscriber came back since
        if (sub_idle_dwrr[sub] == 1'b0 && sub_last_visit[sub] >= 0 && !sub_maybe_idle[sub] &&
            !reselected && !order_either[sub]) begin
          if (deficit_lo[sub] >= length && deficit_lo[sub] < rehead_length)
            hit("dwrr_visit_ended_on_reheaded_class");
          else if (deficit_lo[sub] >= length)
            fail($sformatf(
                 "group %0d left subscriber %0d with deficit %0d, which covered its next frame of %0d bytes",
                 group,
                 sub,
                 deficit_lo[sub],
                 length
                 ));
          if (group_revisit_prev[group] > sub_last_visit[sub])
            fail($sformatf(
                 "group %0d visited a subscriber twice in one round of subscriber %0d", group, sub
                 ));
        end
        if (sub_idle_dwrr[sub]) begin
          deficit_lo[sub] = quantum_lo;
          deficit_hi[sub] = quantum_hi;
        end else begin
          deficit_lo[sub] += quantum_lo;
          deficit_hi[sub] += quantum_hi;
        end
        note_visit(group, sub);
        group_run_sub[group] = sub;
        if (!window) begin
          credit_either[sub] = 1'b0;
          order_either[sub]  = 1'b0;
        end
        hit("dwrr_visit");
      end else if (deficit_lo[sub] < length && !group_has_other(group, sub)) begin
        // alone in its ring: the next round credits it again, and where the
        // range straddles the length both outcomes stay possible
        hit("dwrr_alone_in_ring");
        if (deficit_hi[sub] < length) begin
          deficit_lo[sub] += quantum_lo;
          deficit_hi[sub] += quantum_hi;
        end else begin
          deficit_lo[sub] = (deficit_lo[sub] + quantum_lo < length) ?
              deficit_lo[sub] + quantum_lo : length;
          if (length - 1 + quantum_hi > deficit_hi[sub]) deficit_hi[sub] = length - 1 + quantum_hi;
        end
        note_visit(group, sub);
        if (!window) credit_either[sub] = 1'b0;
      end

      // a subscriber that may have gone idle restarts from one quantum
      if (sub_maybe_idle[sub] && !sub_idle_dwrr[sub]) begin
        fresh = quantum_lo;
        if (fresh < deficit_lo[sub]) deficit_lo[sub] = fresh;
        fresh = quantum_hi;
        if (fresh > deficit_hi[sub]) deficit_hi[sub] = fresh;
      end
      if (deficit_hi[sub] < length)
        fail($sformatf(
             "group %0d sent %0d bytes from subscriber %0d with deficit %0d",
             group,
             length,
             sub,
             deficit_hi[sub]
             ));
      deficit_lo[sub] -= length;
      deficit_hi[sub] -= length;
      if (deficit_lo[sub] < 0) deficit_lo[sub] = 0;
      sub_idle_dwrr[sub]  = !sub_has_backlog(sub);
      sub_maybe_idle[sub] = !sub_visible_before(sub, cycle - DECIDE_LATENCY - EVENT_LATENCY);
      if (sub_idle_dwrr[sub]) group_run_sub[group] = -1;
    endfunction

    // A class whose queue may have held four outstanding commands since the
    // last command was not visible either, so it gives no re-head. A head
    // that arrived after that command may have come after the deferral, so it
    // neither rules one out nor holds the subscriber.
    function bit sub_may_defer(int sub, int port);
      bit     any;
      bit     held;
      bit     recent;
      bit     allowed;
      longint since;
      if (sub_last_issue[sub] < 0) return 1'b0;
      since = sub_last_issue[sub] - 2 * DECIDE_LATENCY;
      any = 1'b0;
      held = 1'b0;
      recent = 1'b0;
      for (int c = 0; c < CLASSES; c++) begin
        int q;
        q = sub * CLASSES + c;
        if (frames[q].size() == 0) continue;
        if (queue_maybe_full(q, since - EVENT_LATENCY)) begin
          held = 1'b1;
          continue;
        end
        allowed = last_class_pause[port][c] < since &&
            !group_class_may_hold(sub_active[sub].group, c, cycle_ns(since));
        if (allowed && (frames[q][0].enq_cycle > since || frames[q][0].known_cycle > since)) begin
          recent = 1'b1;
          continue;
        end
        any = 1'b1;
        if (allowed) return 1'b0;
      end
      if (recent && !any) return 1'b0;
      return any || held;
    endfunction

    // The head committed when the last visit ended may belong to a class that
    // was paused, gated or blocked by the fit since, and the subscriber was
    // then re-headed to the class served now. The visit may have ended on the
    // longest such head, which is returned, or 0 when there is none.
    function int sub_rehead_length(int sub, int port, int cls);
      int     longest;
      longint since;
      longest = 0;
      if (sub_last_issue[sub] < 0) return 0;
      since = sub_last_issue[sub] - 2 * DECIDE_LATENCY;
      for (int c = 0; c < CLASSES; c++) begin
        int q;
        q = sub * CLASSES + c;
        if (c == cls || frames[q].size() == 0) continue;
        if (last_class_pause[port][c] < since && !group_class_may_hold(
                sub_active[sub].group, c, cycle_ns(since)
            ))
          continue;
        if (frames[q][0].sched_lo > longest) longest = frames[q][0].sched_lo;
      end
      return longest;
    endfunction

    // Visits are numbered per group. A subscriber that comes back raises the
    // group's latest revisit mark to the number of its previous visit, so a
    // subscriber whose own last visit is older saw a second visit of another
    // one within its round.
    function void note_visit(int group, int sub);
      if (sub_last_visit[sub] >= 0 && sub_last_visit[sub] > group_revisit_prev[group])
        group_revisit_prev[group] = sub_last_visit[sub];
      sub_last_visit[sub] = group_visit_count[group];
      group_visit_count[group]++;
    endfunction

    function bit sub_visible_before(int sub, longint limit);
      for (int c = 0; c < CLASSES; c++)
      if (head_visible(
              sub * CLASSES + c
          ) <= limit && !queue_maybe_full(
              sub * CLASSES + c, limit - EVENT_LATENCY
          ))
        return 1'b1;
      return 1'b0;
    endfunction

    // Another subscriber of the group has had a visible head for a while, and
    // no gate held it since the subscriber's last command
    function bit group_has_other(int group, int sub);
      int     port;
      longint since_ns;
      port = group / GROUPS_PER_PORT_MAX;
      since_ns = cycle_ns(sub_last_issue[sub] - 2 * DECIDE_LATENCY);
      foreach (group_subs[group][i]) begin
        int s;
        s = group_subs[group][i];
        if (s == sub) continue;
        for (int c = 0; c < CLASSES; c++)
        if (head_visible(
                s * CLASSES + c
            ) + EVENT_LATENCY <= cycle && !gate_may_hold(
                port, s * CLASSES + c, since_ns
            ))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit sub_has_backlog(int sub);
      for (int c = 0; c < CLASSES; c++) if (frames[sub*CLASSES+c].size() != 0) return 1'b1;
      return 1'b0;
    endfunction

    function bit sub_has_visible_after(int sub);
      for (int c = 0; c < CLASSES; c++) begin
        int q;
        q = sub * CLASSES + c;
        if (frames[q].size() != 0 && frames[q][0].known_cycle <= cycle) return 1'b1;
      end
      return 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // End of test
    // -------------------------------------------------------------------------

    function longint backlog();
      longint n = 0;
      foreach (frames[q]) n += frames[q].size();
      return n;
    endfunction

    function void final_check();
      retire_timeouts(NEVER / 2, 0);
      if (backlog() != 0) begin
        int shown = 0;
        fail($sformatf("%0d frames never dequeued", backlog()));
        foreach (frames[q]) begin
          if (frames[q].size() != 0 && shown < 8) begin
            $display("  queue %0d holds %0d frames", q, frames[q].size());
            shown++;
          end
        end
      end
      if (enqueued != dequeued + backlog())
        fail($sformatf("enqueued %0d, dequeued %0d", enqueued, dequeued));
    endfunction

    function void open_logs(string dir);
      void'($system({"mkdir -p ", dir}));
      log_fd = $fopen({dir, "/decisions.csv"}, "w");
      enq_fd = $fopen({dir, "/enqueues.csv"}, "w");
      if (log_fd == 0 || enq_fd == 0) fail({"cannot open logs in ", dir});
      else begin
        $fdisplay(log_fd, "cycle,tod_ns,queue,port,length,class,subscriber,group,sched_length,tag");
        $fdisplay(enq_fd, "cycle,queue,length");
      end
    endfunction

    function void write_config(string dir);
      int fd;
      fd = $fopen({dir, "/config.csv"}, "w");
      if (fd == 0) begin
        fail({"cannot write config in ", dir});
        return;
      end
      $fdisplay(fd, "kind,index,field,value");
      for (int s = 0; s < num_subs; s++) begin
        if (sub_active[s].quantum == 0 && sub_active[s].recip == 0) continue;
        $fdisplay(fd, "sub,%0d,group,%0d", s, sub_active[s].group);
        $fdisplay(fd, "sub,%0d,quantum,%0d", s, sub_active[s].quantum);
        $fdisplay(fd, "sub,%0d,quantum_max,%0d", s, quantum_max[s]);
        $fdisplay(fd, "sub,%0d,recip,%0d", s, sub_active[s].recip);
        $fdisplay(fd, "sub,%0d,profile,%0d", s, sub_active[s].profile);
      end
      foreach (group_recip_active[g])
      if (group_recip_active[g] != 0) begin
        $fdisplay(fd, "group,%0d,recip,%0d", g, group_recip_active[g]);
        $fdisplay(fd, "group,%0d,mode,%0d", g, group_wf2q_active[g]);
      end
      foreach (profile_active[p, c])
      if (profile_active[p][c] != 0)
        $fdisplay(fd, "profile,%0d,class%0d,%0d", p, c + STRICT_CLASSES, profile_active[p][c]);
      $fdisplay(fd, "test,0,max_len,%0d", max_len);
      $fclose(fd);
    endfunction

    function void close_logs();
      if (log_fd != 0) $fclose(log_fd);
      if (enq_fd != 0) $fclose(enq_fd);
      log_fd = 0;
      enq_fd = 0;
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // Integrity checks
  // ---------------------------------------------------------------------------

  localparam int INTEG_STORED_MAX = 256;
  localparam int INTEG_DETECT_LIMIT = 65536;
  localparam int INTEG_REBUILD_LIMIT = 4096;
  localparam int INTEG_LOSS_PERCENT = 10;

  typedef logic [INTEG_STORED_MAX-1:0] integ_row_t;

  // Stored form of a row of `width` data bits: the data in place and the
  // check bits of every segment above it, segment 0 first
  function automatic integ_row_t integ_encode(input integ_row_t data, input int unsigned width);
    integ_row_t row;
    row = '0;
    for (int unsigned i = 0; i < width; i++) row[i] = data[i];
    for (int unsigned s = 0; s < vhq_ram_pkg::segment_count(width); s++) begin
      int unsigned                              lsb;
      int unsigned                              bits;
      int unsigned                              checks;
      int unsigned                              check_lsb;
      logic        [vhq_ram_pkg::CHECK_MAX-1:0] check;
      lsb       = vhq_ram_pkg::segment_data_lsb(width, s);
      bits      = vhq_ram_pkg::segment_data_width(width, s);
      checks    = vhq_ram_pkg::segment_check_width(width, s);
      check_lsb = vhq_ram_pkg::segment_check_lsb(width, s);
      check     = '0;
      for (int unsigned i = 0; i < bits; i++)
      if (data[lsb+i]) check ^= vhq_ram_pkg::secded_column(checks, i);
      for (int unsigned k = 0; k < checks; k++) row[check_lsb+k] = check[k];
    end
    return row;
  endfunction

  function automatic bit integ_row_clean(input integ_row_t row, input int unsigned width);
    integ_row_t stored_mask;
    stored_mask = (integ_row_t'(1) << vhq_ram_pkg::stored_width(width)) - 1;
    return integ_encode(row, width) == (row & stored_mask);
  endfunction

  // Decisions per port in [from_cycle, to_cycle) from parallel lists of
  // decision cycles and ports
  function automatic void integ_port_counts(input longint cycles[$], input int ports[$],
                                            input longint from_cycle, input longint to_cycle,
                                            output longint counts[PORTS_MAX]);
    foreach (counts[p]) counts[p] = 0;
    foreach (cycles[i]) if (cycles[i] >= from_cycle && cycles[i] < to_cycle) counts[ports[i]]++;
  endfunction

  // Ports other than `fault_port` that lost more than INTEG_LOSS_PERCENT of
  // the decisions of the run without the fault, one line each
  function automatic int integ_port_losses(input longint clean[PORTS_MAX],
                                           input longint faulted[PORTS_MAX], input int fault_port,
                                           output string lines[$]);
    int over;
    over = 0;
    lines.delete();
    foreach (clean[p]) begin
      string mark;
      bit    lost;
      lost = p != fault_port && faulted[p] * 100 < clean[p] * (100 - INTEG_LOSS_PERCENT);
      mark = (p == fault_port) ? " (faulted port)" : (lost ? " (over the limit)" : "");
      lines.push_back(
          $sformatf(
          "port %0d: %0d decisions without the fault, %0d with it%0s", p, clean[p], faulted[p], mark
          ));
      if (lost) over++;
    end
    return over;
  endfunction

endpackage
