// =============================================================================
// tb_dwrr.sv
// Unit testbench of the DWRR engine
// =============================================================================

module tb_dwrr;
  import vhq_pkg::*;
  import vhq_ram_pkg::*;
  import vhq_dwrr_pkg::*;

  parameter int unsigned NUM_SUBS = 2048;
  parameter int unsigned NUM_GROUPS = 256;

  localparam realtime HALF_PERIOD = 1.176ns;
  localparam int unsigned LEN_LIMIT = 9216;
  localparam int unsigned STALL_LIMIT = 40000;
  localparam int unsigned BANK_DEPTH = NUM_SUBS + BLOCK_SPARE;
  localparam int unsigned BANK_STORED_W = stored_width(ENTRY_W);
  localparam store_kind_e BANK_KIND = store_kind(BANK_DEPTH, BANK_STORED_W);
  localparam int unsigned BANK_TILE_ROWS = store_rows(BANK_KIND);
  localparam int unsigned BANK_TILE_COLS = store_cols(BANK_KIND);
  localparam int unsigned QUANTA_STORED_W = stored_width($bits(refile_quantum_t));
  localparam store_kind_e QUANTA_KIND = store_kind(NUM_SUBS, QUANTA_STORED_W);
  localparam int unsigned QUANTA_TILE_ROWS = store_rows(QUANTA_KIND);
  localparam int unsigned QUANTA_TILE_COLS = store_cols(QUANTA_KIND);

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                    clk;
  logic                    rst_n;
  logic                    dwrr_init_done;
  logic                    csel_dwrr_head_valid;
  logic                    csel_dwrr_head_ready;
  sub_head_t               csel_dwrr_head;
  logic                    dwrr_port_head_valid;
  logic                    dwrr_port_head_ready;
  group_head_t             dwrr_port_head;
  logic                    csr_dwrr_ind_valid;
  ind_req_t                csr_dwrr_ind;
  logic                    dwrr_csr_ind_valid;
  ind_rsp_t                dwrr_csr_ind;
  logic                    dwrr_errlog_valid;
  err_rec_t                dwrr_errlog_rec;
  logic                    reconf_dwrr_subcfg_valid;
  logic        [SUB_W-1:0] reconf_dwrr_subcfg_sub;
  sub_cfg_t                reconf_dwrr_subcfg;
  logic                    dwrr_reconf_refile_busy;
  logic        [     31:0] dwrr_csr_rekeys;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  vhq_dwrr #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dwrr_init_done          (dwrr_init_done),
      .csel_dwrr_head_valid    (csel_dwrr_head_valid),
      .csel_dwrr_head_ready    (csel_dwrr_head_ready),
      .csel_dwrr_head          (csel_dwrr_head),
      .dwrr_port_head_valid    (dwrr_port_head_valid),
      .dwrr_port_head_ready    (dwrr_port_head_ready),
      .dwrr_port_head          (dwrr_port_head),
      .csr_dwrr_ind_valid      (csr_dwrr_ind_valid),
      .csr_dwrr_ind            (csr_dwrr_ind),
      .dwrr_csr_ind_valid      (dwrr_csr_ind_valid),
      .dwrr_csr_ind            (dwrr_csr_ind),
      .reconf_dwrr_subcfg_valid(reconf_dwrr_subcfg_valid),
      .reconf_dwrr_subcfg_sub  (reconf_dwrr_subcfg_sub),
      .reconf_dwrr_subcfg      (reconf_dwrr_subcfg),
      .dwrr_reconf_refile_busy (dwrr_reconf_refile_busy),
      .dwrr_errlog_valid       (dwrr_errlog_valid),
      .dwrr_errlog_rec         (dwrr_errlog_rec),
      .dwrr_csr_rekeys         (dwrr_csr_rekeys)
  );

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------

  string       test_name;
  int unsigned decisions_wanted;
  int unsigned groups_used;
  int unsigned subs_used;
  int unsigned quantum_min;
  int unsigned quantum_max;
  int unsigned length_min;
  int unsigned length_max;
  int unsigned jumbo_percent;
  int unsigned backlog_max;
  int unsigned idle_max;
  int unsigned excess_percent;
  int unsigned reselect_percent;
  int unsigned shaped_percent;
  int unsigned rekey_percent;
  int unsigned ready_percent;
  int unsigned wait_bound;
  int unsigned wait_bound_other;
  int unsigned slow_groups;
  real         rate_bound;
  real         turnaround_bound;
  int unsigned event_gap;
  bit          endless;
  bit          activate_first;
  longint      cycle_limit;

  // ---------------------------------------------------------------------------
  // Subscriber traffic (class selector side)
  // ---------------------------------------------------------------------------

  int unsigned sub_group        [  NUM_SUBS];
  int unsigned sub_quantum      [  NUM_SUBS];
  int unsigned sub_length_min   [  NUM_SUBS];
  int unsigned sub_length_max   [  NUM_SUBS];
  tier_e       sub_tier         [  NUM_SUBS];
  int unsigned sub_backlog      [  NUM_SUBS];
  bit          sub_active       [  NUM_SUBS];
  bit          sub_shaped       [  NUM_SUBS];
  int unsigned sub_wake         [  NUM_SUBS];
  longint      sub_bytes        [  NUM_SUBS];

  // ---------------------------------------------------------------------------
  // Group view (port stage side)
  // ---------------------------------------------------------------------------

  bit          group_head_valid [NUM_GROUPS];
  head_t       group_head       [NUM_GROUPS];
  bit          group_locked     [NUM_GROUPS];
  longint      group_sent_at    [NUM_GROUPS];
  group_head_t expected         [NUM_GROUPS] [$];

  // ---------------------------------------------------------------------------
  // Reference model: deficit round robin by rounds, one ring per tier
  // ---------------------------------------------------------------------------
  // Each ring has a round counter. An entry waits for the round in which it
  // is next credited (due) and is then credited lag quanta at once. The order
  // of the entries of one round is free, so the model keeps every entry of the
  // earliest round as a candidate and follows the engine's choice among them.

  typedef struct {
    int unsigned sub;
    longint      deficit;
    int unsigned length;
    int unsigned cls;
    int unsigned quantum;
    longint      due;
    longint      lag;
    bit          stale;
  } model_entry_t;

  class model_choice;
    model_entry_t candidates[$];
    int           ring;
  endclass

  model_entry_t model_ring            [NUM_GROUPS] [2] [$];
  longint       model_round           [NUM_GROUPS] [2];
  bit           model_valid           [NUM_GROUPS];
  model_entry_t model_head            [NUM_GROUPS];
  tier_e        model_tier            [NUM_GROUPS];
  longint       model_credits         [  NUM_SUBS];
  longint       model_saved           [  NUM_SUBS];
  bit           model_waiting         [  NUM_SUBS];
  model_entry_t model_wait_entry      [  NUM_SUBS];
  int unsigned  waits_started;
  int unsigned  waits_revived;
  int unsigned  rekeys_waiting;
  int unsigned  rekeys_unchanged;
  int unsigned  rekeys_sent;
  int unsigned  rekeys_moved;
  int unsigned  rekeys_held_head;
  int unsigned  shaped_out;
  int unsigned  returns_sent;
  int unsigned  stale_dropped;
  int unsigned  committed_over_excess;
  model_choice  model_choices         [NUM_GROUPS] [$];

  // Rounds a filed entry waits, from the quantum's reciprocal as the engine
  // computes them: never more than needed and at most one short.
  function automatic longint lag_estimate(int unsigned length, longint deficit,
                                          int unsigned quantum);
    longint shortfall;
    longint recip;
    shortfall = longint'(length) - deficit - 1;
    if (shortfall < 0) begin
      shortfall = 0;
    end
    recip = ((longint'(1) << QRECIP_W) - 1) / quantum;
    return ((shortfall * recip) >> QRECIP_W) + 1;
  endfunction

  function automatic bit covers(model_entry_t entry);
    return entry.deficit + entry.lag * entry.quantum >= entry.length;
  endfunction

  // Joiners and heads that give way are credited from the next round. A
  // subscriber whose stale entry is still in the excess ring waits off the
  // wheels instead of being filed there again.
  function automatic void model_file(int unsigned group, int tier, model_entry_t entry);
    if (entry.deficit > 65535) begin
      entry.deficit = 65535;
    end
    if ((tier == 1) && model_stale_ahead(group, entry.sub)) begin
      model_waiting[entry.sub]    = 1'b1;
      model_wait_entry[entry.sub] = entry;
      waits_started++;
      return;
    end
    entry.lag = lag_estimate(entry.length, entry.deficit, entry.quantum);
    entry.due = model_round[group][tier] + entry.lag;
    model_ring[group][tier].push_back(entry);
  endfunction

  function automatic model_choice model_choose(int unsigned group);
    model_choice choice;
    int tier;
    longint first;
    choice = new();
    model_valid[group] = 1'b0;
    tier = (model_ring[group][0].size() != 0) ? 0 : ((model_ring[group][1].size() != 0) ? 1 : -1);
    choice.ring = tier;
    if (tier < 0) begin
      return choice;
    end
    // A round that holds only stale entries is passed, and the entries are
    // dropped, as the engine's walk does.
    forever begin
      bit short_found;
      bit live_found;
      if (model_ring[group][tier].size() == 0) begin
        model_round[group][tier] = first;
        return choice;
      end
      first = -1;
      foreach (model_ring[group][tier][index]) begin
        if ((first < 0) || (model_ring[group][tier][index].due < first)) begin
          first = model_ring[group][tier][index].due;
        end
      end
      // The stale entry of a waiting subscriber takes its waiting head and
      // rejoins in the next round with one round of credit.
      foreach (model_ring[group][tier][index]) begin
        automatic int unsigned sub = model_ring[group][tier][index].sub;
        if ((model_ring[group][tier][index].due == first) && model_ring[group][tier][index].stale
            && model_waiting[sub]) begin
          automatic model_entry_t revived = model_wait_entry[sub];
          revived.stale   = 1'b0;
          revived.quantum = model_ring[group][tier][index].quantum;
          revived.due     = first + 1;
          revived.lag     = 1;
          model_ring[group][tier][index] = revived;
          model_waiting[sub] = 1'b0;
          waits_revived++;
        end
      end
      short_found = 1'b0;
      live_found  = 1'b0;
      foreach (model_ring[group][tier][index]) begin
        if ((model_ring[group][tier][index].due == first) && !model_ring[group][tier][index].stale) begin
          live_found = 1'b1;
          if (!covers(model_ring[group][tier][index])) begin
            model_ring[group][tier][index].due++;
            model_ring[group][tier][index].lag++;
            short_found = 1'b1;
          end
        end
      end
      if (!live_found) begin
        for (int index = model_ring[group][tier].size() - 1; index >= 0; index--) begin
          if (model_ring[group][tier][index].due == first) begin
            model_ring[group][tier].delete(index);
            stale_dropped++;
          end
        end
      end else if (!short_found) begin
        break;
      end
    end
    foreach (model_ring[group][tier][index]) begin
      if ((model_ring[group][tier][index].due == first) && !model_ring[group][tier][index].stale) begin
        choice.candidates.push_back(model_ring[group][tier][index]);
      end
    end
    model_round[group][tier] = first;
    model_take(group, tier, choice.candidates[0].sub);
    return choice;
  endfunction

  function automatic void model_take(int unsigned group, int tier, int unsigned sub);
    foreach (model_ring[group][tier][index]) begin
      if ((model_ring[group][tier][index].sub == sub) && !model_ring[group][tier][index].stale) begin
        model_entry_t entry;
        entry = model_ring[group][tier][index];
        model_ring[group][tier].delete(index);
        entry.deficit += entry.lag * entry.quantum;
        if (entry.deficit > 131071) begin
          entry.deficit = 131071;
        end
        model_credits[sub] += entry.lag;
        model_valid[group] = 1'b1;
        model_head[group]  = entry;
        model_tier[group]  = tier_e'(tier);
        return;
      end
    end
    fail($sformatf("model: sub %0d not in ring %0d of group %0d", sub, tier, group));
  endfunction

  // Follows the engine's choice among the candidates of one round
  function automatic bit model_follow(int unsigned group, model_choice choice, int unsigned sub);
    if (model_head[group].sub == sub) begin
      return 1'b1;
    end
    foreach (choice.candidates[index]) begin
      if (choice.candidates[index].sub == sub) begin
        model_entry_t back;
        back = choice.candidates[0];
        model_credits[back.sub] -= back.lag;
        model_ring[group][choice.ring].push_back(back);
        model_take(group, choice.ring, sub);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Position of a subscriber's live entry in one ring, or -1
  function automatic int model_held(int unsigned group, int tier, int unsigned sub);
    foreach (model_ring[group][tier][index]) begin
      if ((model_ring[group][tier][index].sub == sub) && !model_ring[group][tier][index].stale) begin
        return index;
      end
    end
    return -1;
  endfunction

  // A stale entry in a round the excess ring has passed is gone from the
  // engine already, and one in the current round or later is still there or
  // will be met in that round.
  function automatic bit model_stale_ahead(int unsigned group, int unsigned sub);
    foreach (model_ring[group][1][index]) begin
      if ((model_ring[group][1][index].sub == sub) && model_ring[group][1][index].stale
          && (model_ring[group][1][index].due >= model_round[group][1])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void model_event(sub_head_t event_in, output bit emits,
                                      output group_head_t record, output model_choice choice);
    int unsigned  group;
    model_entry_t entry;
    bit           rekey_joins;
    group = event_in.decide.group;
    emits = 1'b1;
    rekey_joins = 1'b0;
    choice = null;
    entry.quantum = (event_in.quantum == 0) ? 1 : event_in.quantum;
    entry.length = event_in.head.length;
    entry.cls = event_in.head.cls;
    entry.stale = 1'b0;
    if (event_in.kind == SUB_EV_REKEY) begin
      int held;
      emits = 1'b0;
      held  = model_held(group, 1, event_in.head.sub);
      rekeys_sent++;
      if ((held >= 0) && model_valid[group]) begin
        model_ring[group][1][held].stale = 1'b1;
        entry.sub = event_in.head.sub;
        entry.deficit = 0;
        model_file(group, 0, entry);
        rekeys_moved++;
      end else if (model_valid[group] && (model_head[group].sub == event_in.head.sub)) begin
        // a head that changes tier is re-headed at the port stage
        emits = (model_tier[group] != TIER_COMMITTED);
        model_tier[group] = TIER_COMMITTED;
        rekeys_held_head++;
      end else if (model_waiting[event_in.head.sub]) begin
        // a waiting subscriber joins the committed ring
        entry.sub = event_in.head.sub;
        entry.deficit = 0;
        rekeys_waiting++;
        model_waiting[entry.sub] = 1'b0;
        if (model_valid[group]) begin
          model_file(group, 0, entry);
        end else if (entry.deficit + entry.quantum >= entry.length) begin
          emits = 1'b1;
          rekey_joins = 1'b1;
          entry.deficit += entry.quantum;
          model_credits[entry.sub]++;
          model_valid[group] = 1'b1;
          model_head[group]  = entry;
          model_tier[group]  = TIER_COMMITTED;
        end else begin
          emits = 1'b1;
          rekey_joins = 1'b1;
          model_file(group, 0, entry);
          choice = model_choose(group);
        end
      end else begin
        rekeys_unchanged++;
      end
    end else if ((event_in.kind == SUB_EV_ACTIVATE) && event_in.shaped) begin
      emits = 1'b0;
    end else if (event_in.kind == SUB_EV_ACTIVATE) begin
      entry.sub = event_in.head.sub;
      entry.deficit = (model_saved[entry.sub] >= 0) ? model_saved[entry.sub] : 0;
      model_saved[entry.sub] = -1;
      if (model_valid[group]) begin
        model_file(group, event_in.head.tier, entry);
        emits = 1'b0;
      end else if (entry.deficit + entry.quantum >= entry.length) begin
        entry.deficit += entry.quantum;
        model_credits[entry.sub]++;
        model_valid[group] = 1'b1;
        model_head[group]  = entry;
        model_tier[group]  = event_in.head.tier;
      end else begin
        model_file(group, event_in.head.tier, entry);
        choice = model_choose(group);
      end
    end else begin
      longint remainder;
      bit blocked;
      remainder = model_head[group].deficit;
      if (event_in.kind == SUB_EV_SERVED) begin
        remainder -= event_in.decide.length;
      end
      if (remainder < 0) begin
        remainder = 0;
      end
      if (!event_in.head.valid) begin
        choice = model_choose(group);
      end else if (event_in.shaped) begin
        model_saved[model_head[group].sub] = (remainder > 65535) ? 65535 : remainder;
        choice = model_choose(group);
      end else begin
        blocked = (event_in.head.tier == TIER_EXCESS) && (model_ring[group][0].size() != 0);
        entry.sub = model_head[group].sub;
        entry.deficit = remainder;
        if (!blocked && (remainder >= event_in.head.length)) begin
          model_head[group] = entry;
          model_tier[group] = event_in.head.tier;
        end else begin
          model_file(group, event_in.head.tier, entry);
          choice = model_choose(group);
        end
      end
    end
    record = '0;
    unique case (event_in.kind)
      SUB_EV_ACTIVATE:               record.kind = GROUP_EV_ACTIVATE;
      SUB_EV_RESELECT, SUB_EV_REKEY: record.kind = GROUP_EV_RESELECT;
      default:                       record.kind = GROUP_EV_SERVED;
    endcase
    if (rekey_joins) begin
      record.kind = GROUP_EV_ACTIVATE;
    end
    record.group = GROUP_W'(group);
    record.cfg_bank = event_in.decide.cfg_bank;
    record.head.valid = model_valid[group];
  endfunction

  // Rounds a subscriber has been credited, counting the rounds its ring has
  // passed since its last credit
  function automatic longint model_rounds(int unsigned sub);
    for (int unsigned group = 0; group < groups_used; group++) begin
      for (int tier = 0; tier < 2; tier++) begin
        foreach (model_ring[group][tier][index]) begin
          if ((model_ring[group][tier][index].sub == sub) && !model_ring[group][tier][index].stale) begin
            return model_credits[sub] + model_round[group][tier]
                - (model_ring[group][tier][index].due - model_ring[group][tier][index].lag);
          end
        end
      end
    end
    return model_credits[sub];
  endfunction

  // Refile of a group at a quantum commit. Each entry is credited at its old
  // quantum for the rounds before the current one that it has not had yet,
  // and is filed again with its new quantum as credited up to the round
  // before the current one, or up to its own credited round when that is
  // later.
  function automatic void model_refile(int unsigned group, int unsigned quantum_new[NUM_SUBS]);
    for (int tier = 0; tier < 2; tier++) begin
      foreach (model_ring[group][tier][index]) begin
        automatic model_entry_t entry = model_ring[group][tier][index];
        automatic longint credited = entry.due - entry.lag;
        automatic longint base = model_round[group][tier] - 1;
        if (credited >= base) begin
          base = credited;
        end
        entry.deficit += (base - credited) * entry.quantum;
        model_credits[entry.sub] += base - credited;
        entry.quantum = (quantum_new[entry.sub] == 0) ? 1 : quantum_new[entry.sub];
        entry.lag = lag_estimate(entry.length, entry.deficit, entry.quantum);
        entry.due = base + entry.lag;
        model_ring[group][tier][index] = entry;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic int unsigned draw_length(int unsigned sub);
    if ((jumbo_percent != 0) && ($urandom % 100 < jumbo_percent)) begin
      return LEN_LIMIT;
    end
    return draw(sub_length_min[sub], sub_length_max[sub]);
  endfunction

  function automatic logic [QRECIP_W-1:0] recip_of(int unsigned quantum);
    return QRECIP_W'(((1 << QRECIP_W) - 1) / quantum);
  endfunction

  function automatic head_t make_head(int unsigned sub);
    head_t head;
    head.valid  = 1'b1;
    head.sub    = SUB_W'(sub);
    head.cls    = CLASS_W'($urandom % CLASSES);
    head.length = LEN_W'(draw_length(sub));
    head.tier   = sub_tier[sub];
    return head;
  endfunction

  function automatic sub_head_t make_event(sub_event_kind_e kind, int unsigned group,
                                           int unsigned sub, int unsigned length, head_t next);
    sub_head_t event_out;
    event_out                 = '0;
    event_out.kind            = kind;
    event_out.decide.group    = GROUP_W'(group);
    event_out.decide.port     = PORT_W'(group / 16);
    event_out.decide.sub      = SUB_W'(sub);
    event_out.decide.length   = LEN_W'(length);
    event_out.decide.cfg_bank = 1'($urandom % 2);
    event_out.head            = next;
    event_out.quantum         = QUANTUM_W'(sub_quantum[sub]);
    event_out.quantum_recip   = recip_of(sub_quantum[sub]);
    return event_out;
  endfunction

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------

  longint cycle;
  longint decisions;
  longint served_first;
  longint served_last;
  longint wait_max;
  longint wait_sum;
  longint wait_count;
  longint wait_min;
  longint wait_max_slow;
  longint wait_max_other;
  longint parked;
  longint stays;
  longint events_in;
  longint last_progress;
  int unsigned last_served_sub[NUM_GROUPS];
  int unsigned errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Cycle watchdog, also while a handshake waits
  always @(posedge clk) begin
    if (cycle - last_progress > 2 * STALL_LIMIT) begin
      $fatal(1, "TEST FAILED: watchdog, no group head for %0d cycles", 2 * STALL_LIMIT);
    end
  end

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  // Fairness over whole rounds, counted from the moment every subscriber is
  // backlogged. A subscriber's bytes stay within one quantum plus one maximum
  // frame of its rounds times its quantum, and the subscribers of a group
  // differ by one round at most.
  longint base_bytes     [NUM_SUBS];
  longint base_credits   [NUM_SUBS];
  bit     baseline_taken;

  task automatic take_baseline();
    for (int unsigned sub = 0; sub < subs_used; sub++) begin
      if (!sub_active[sub]) begin
        return;
      end
    end
    for (int unsigned sub = 0; sub < subs_used; sub++) begin
      base_bytes[sub]   = sub_bytes[sub];
      base_credits[sub] = model_rounds(sub);
    end
    baseline_taken = 1'b1;
  endtask

  task automatic check_fairness();
    if (!baseline_taken) begin
      fail("fairness: subscribers were never all backlogged");
      return;
    end
    for (int unsigned group = 0; group < groups_used; group++) begin
      longint fewest;
      longint most;
      longint worst;
      longint worst_bound;
      fewest = -1;
      most = 0;
      worst = 0;
      worst_bound = 1;
      for (int unsigned sub = 0; sub < subs_used; sub++) begin
        if (sub_group[sub] == group) begin
          longint rounds;
          longint share;
          longint error_bytes;
          longint bound;
          rounds = model_rounds(sub) - base_credits[sub];
          if ((fewest < 0) || (rounds < fewest)) begin
            fewest = rounds;
          end
          if (rounds > most) begin
            most = rounds;
          end
          share = rounds * sub_quantum[sub];
          error_bytes = sub_bytes[sub] - base_bytes[sub] - share;
          if (error_bytes < 0) begin
            error_bytes = -error_bytes;
          end
          bound = sub_quantum[sub] + LEN_LIMIT;
          if (error_bytes > bound) begin
            fail($sformatf(
                 "fairness: sub %0d sent %0d bytes against %0d over %0d rounds",
                 sub,
                 sub_bytes[sub] - base_bytes[sub],
                 share,
                 rounds
                 ));
          end
          if (error_bytes * worst_bound >= worst * bound) begin
            worst = error_bytes;
            worst_bound = bound;
          end
        end
      end
      if (most - fewest > 1) begin
        fail($sformatf("fairness: group %0d rounds range from %0d to %0d", group, fewest, most));
      end
      $display(
          "MEASURE dwrr_fairness group=%0d rounds=%0d..%0d worst_error_bytes=%0d bound_bytes=%0d",
          group, fewest, most, worst, worst_bound);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Port stage: take group heads and check them against the model
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && dwrr_port_head_valid && dwrr_port_head_ready) begin
      automatic int unsigned group = dwrr_port_head.group;
      automatic group_head_t want;
      if (expected[group].size() == 0) begin
        fail($sformatf("unexpected group head for group %0d", group));
      end else begin
        automatic model_choice choice = model_choices[group].pop_front();
        want = expected[group].pop_front();
        if (want.head.valid && dwrr_port_head.head.valid && (choice != null)) begin
          void'(model_follow(group, choice, dwrr_port_head.head.sub));
        end
        if (want.head.valid && (model_tier[group] == TIER_COMMITTED)
            && (model_ring[group][1].size() != 0)) begin
          committed_over_excess++;
        end
        if (want.head.valid) begin
          want.head.sub    = SUB_W'(model_head[group].sub);
          want.head.cls    = CLASS_W'(model_head[group].cls);
          want.head.length = LEN_W'(model_head[group].length);
          want.head.tier   = model_tier[group];
        end
        if (dwrr_port_head !== want) begin
          fail($sformatf(
               "group %0d: got kind %0d head v%0d sub %0d len %0d tier %0d, want kind %0d head v%0d sub %0d len %0d tier %0d",
               group,
               dwrr_port_head.kind,
               dwrr_port_head.head.valid,
               dwrr_port_head.head.sub,
               dwrr_port_head.head.length,
               dwrr_port_head.head.tier,
               want.kind,
               want.head.valid,
               want.head.sub,
               want.head.length,
               want.head.tier
               ));
        end
      end
      group_head_valid[group] = dwrr_port_head.head.valid;
      group_head[group] = dwrr_port_head.head;
      if (dwrr_port_head.kind != GROUP_EV_ACTIVATE) begin
        group_locked[group] = 1'b0;
      end
      if (dwrr_port_head.kind == GROUP_EV_SERVED) begin
        longint wait_cycles;
        wait_cycles = cycle - group_sent_at[group];
        wait_sum += wait_cycles;
        wait_count++;
        if (wait_cycles > wait_max) begin
          wait_max = wait_cycles;
        end
        if (wait_cycles < wait_min) begin
          wait_min = wait_cycles;
        end
        if (group < slow_groups) begin
          if (wait_cycles > wait_max_slow) begin
            wait_max_slow = wait_cycles;
          end
        end else if (wait_cycles > wait_max_other) begin
          wait_max_other = wait_cycles;
        end
        if ((group < slow_groups) ? ((wait_bound != 0) && (wait_cycles > wait_bound)) :
            ((wait_bound_other != 0) && (wait_cycles > wait_bound_other))) begin
          fail($sformatf("group %0d: decision waited %0d cycles", group, wait_cycles));
        end
      end
      last_progress = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Error records and backdoor bit flips in bank 0 and the quanta RAM
  // ---------------------------------------------------------------------------

  bit          errors_expected;
  err_cause_e  error_cause_wanted;
  int unsigned error_ram_wanted;
  int unsigned error_row_wanted;
  int unsigned error_records;
  event        flip_event;
  int unsigned flip_row;
  int unsigned flip_bit;

  always @(posedge clk) begin
    if (rst_n && dwrr_errlog_valid) begin
      if (!errors_expected) begin
        fail("unexpected error record");
      end else if ((dwrr_errlog_rec.cause != error_cause_wanted)
          || (dwrr_errlog_rec.source != SRC_DWRR) || (dwrr_errlog_rec.ram != 4'(error_ram_wanted))
          || (dwrr_errlog_rec.index != QUEUE_W'(error_row_wanted))) begin
        fail($sformatf(
             "error record cause %0d source %0d ram %0d index %0d, want cause %0d ram %0d index %0d",
             dwrr_errlog_rec.cause,
             dwrr_errlog_rec.source,
             dwrr_errlog_rec.ram,
             dwrr_errlog_rec.index,
             error_cause_wanted,
             error_ram_wanted,
             error_row_wanted
             ));
      end else begin
        error_records++;
      end
    end
  end

  if (BANK_KIND == STORE_FLOPS) begin : g_flip
    always @(flip_event) begin
      u_dut.g_bank[0].u_bank.g_copy[0].u_array.g_flops.u_flops.mem[flip_row][flip_bit] ^= 1'b1;
    end
  end else begin : g_flip
    for (
        genvar row_tile = 0; row_tile < ceil_div(BANK_DEPTH, BANK_TILE_ROWS); row_tile++
    ) begin : g_row
      for (
          genvar col_tile = 0; col_tile < ceil_div(BANK_STORED_W, BANK_TILE_COLS); col_tile++
      ) begin : g_col
        always @(flip_event) begin
          if ((flip_row / BANK_TILE_ROWS == row_tile) && (flip_bit / BANK_TILE_COLS == col_tile)) begin
            u_dut.g_bank[0].u_bank.g_copy[0].u_array.g_tiles.g_row[row_tile].g_col[col_tile].g_macro.u_macro.mem[
                flip_row%BANK_TILE_ROWS][flip_bit%BANK_TILE_COLS] ^= 1'b1;
          end
        end
      end
    end
  end

  task automatic flip(int unsigned row, int unsigned bit_index);
    flip_row = row;
    flip_bit = bit_index;
    ->flip_event;
    #0;
  endtask

  event quanta_flip_event;

  if (QUANTA_KIND == STORE_FLOPS) begin : g_quanta_flip
    always @(quanta_flip_event) begin
      u_dut.u_refile.u_quantum.g_copy[0].u_array.g_flops.u_flops.mem[flip_row][flip_bit] ^= 1'b1;
    end
  end else begin : g_quanta_flip
    for (
        genvar row_tile = 0; row_tile < ceil_div(NUM_SUBS, QUANTA_TILE_ROWS); row_tile++
    ) begin : g_row
      for (
          genvar col_tile = 0; col_tile < ceil_div(QUANTA_STORED_W, QUANTA_TILE_COLS); col_tile++
      ) begin : g_col
        always @(quanta_flip_event) begin
          if ((flip_row / QUANTA_TILE_ROWS == row_tile)
              && (flip_bit / QUANTA_TILE_COLS == col_tile)) begin
            u_dut.u_refile.u_quantum.g_copy[0].u_array.g_tiles.g_row[row_tile].g_col[col_tile].g_macro.u_macro.mem[
                flip_row%QUANTA_TILE_ROWS][flip_bit%QUANTA_TILE_COLS] ^= 1'b1;
          end
        end
      end
    end
  end

  task automatic quanta_flip(int unsigned row, int unsigned bit_index);
    flip_row = row;
    flip_bit = bit_index;
    ->quanta_flip_event;
    #0;
  endtask

  // Events parked behind a busy group (engine internals, for the report only)
  always @(posedge clk) begin
    if (rst_n && u_dut.park_event) begin
      parked++;
    end
  end

  always @(negedge clk) begin
    dwrr_port_head_ready <= ($urandom % 100) < ready_percent;
  end

  // ---------------------------------------------------------------------------
  // Class selector: choose and drive the next event
  // ---------------------------------------------------------------------------

  function automatic bit pick_event(output sub_head_t event_out);
    int unsigned start;
    bit want_activate;
    want_activate = ($urandom % 4) == 0;
    start = $urandom % NUM_SUBS;
    if ((rekey_percent != 0) && ($urandom % 100 < rekey_percent) && pick_rekey(event_out)) begin
      return 1'b1;
    end
    if (want_activate) begin
      for (int unsigned step = 0; step < subs_used; step++) begin
        automatic int unsigned sub = (start + step) % subs_used;
        if (!sub_active[sub] && (sub_wake[sub] <= cycle)) begin
          // a return from the shaper comes back in either tier
          if (sub_shaped[sub]) begin
            sub_shaped[sub] = 1'b0;
            sub_tier[sub]   = (($urandom % 100) < excess_percent) ? TIER_EXCESS : TIER_COMMITTED;
            returns_sent++;
          end else if ((shaped_percent != 0) && ($urandom % 8 == 0)) begin
            // an activation that the shaper holds back leaves the subscriber idle
            event_out = make_event(SUB_EV_ACTIVATE, sub_group[sub], sub, 0, make_head(sub));
            event_out.shaped = 1'b1;
            sub_wake[sub] = cycle + draw(0, idle_max);
            return 1'b1;
          end
          sub_active[sub] = 1'b1;
          event_out = make_event(SUB_EV_ACTIVATE, sub_group[sub], sub, 0, make_head(sub));
          return 1'b1;
        end
      end
    end
    start = $urandom % groups_used;
    for (int unsigned step = 0; step < groups_used; step++) begin
      automatic int unsigned group = (start + step) % groups_used;
      if (group_head_valid[group] && !group_locked[group] && (expected[group].size() == 0)) begin
        automatic int unsigned sub = group_head[group].sub;
        automatic head_t next;
        automatic bit reselect;
        reselect = ($urandom % 100) < reselect_percent;
        group_locked[group] = 1'b1;
        if (reselect) begin
          if ($urandom % 2) begin
            next = make_head(sub);
          end else begin
            next = '0;
            sub_active[sub] = 1'b0;
            sub_wake[sub] = cycle + draw(0, idle_max);
          end
          event_out = make_event(SUB_EV_RESELECT, group, sub, 0, next);
          return 1'b1;
        end
        sub_bytes[sub] += group_head[group].length;
        check_refile_bound(sub);
        decisions++;
        if (served_first == 0) begin
          served_first = cycle;
        end
        served_last = cycle;
        if (last_served_sub[group] == sub) begin
          stays++;
        end
        last_served_sub[group] = sub;
        if (!endless) begin
          sub_backlog[sub]--;
        end
        if ((shaped_percent != 0) && (endless || (sub_backlog[sub] != 0))
            && ($urandom % 100 < shaped_percent)) begin
          // the shaper files the subscriber on its wheel
          next = make_head(sub);
          event_out = make_event(SUB_EV_SERVED, group, sub, group_head[group].length, next);
          event_out.shaped = 1'b1;
          sub_active[sub] = 1'b0;
          sub_shaped[sub] = 1'b1;
          sub_wake[sub] = cycle + draw(0, idle_max);
          shaped_out++;
          return 1'b1;
        end
        if (endless || (sub_backlog[sub] != 0)) begin
          next = make_head(sub);
        end else begin
          next = '0;
          sub_active[sub] = 1'b0;
          sub_backlog[sub] = draw(1, backlog_max);
          sub_wake[sub] = cycle + draw(0, idle_max);
        end
        event_out = make_event(SUB_EV_SERVED, group, sub, group_head[group].length, next);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A re-key names a subscriber of a settled group in any state but shaped.
  // Its head is the one the subscriber was filed with.
  function automatic bit pick_rekey(output sub_head_t event_out);
    int unsigned sub;
    int unsigned group;
    int          held;
    head_t       next;
    sub   = $urandom % subs_used;
    group = sub_group[sub];
    if (group_locked[group] || (expected[group].size() != 0) || sub_shaped[sub]) begin
      return 1'b0;
    end
    next = make_head(sub);
    next.tier = TIER_COMMITTED;
    held = model_held(group, 1, sub);
    if (held >= 0) begin
      next.cls    = CLASS_W'(model_ring[group][1][held].cls);
      next.length = LEN_W'(model_ring[group][1][held].length);
    end
    event_out = make_event(SUB_EV_REKEY, group, sub, 0, next);
    sub_tier[sub] = TIER_COMMITTED;
    return 1'b1;
  endfunction

  task automatic send_event(sub_head_t event_out);
    bit          emits;
    group_head_t record;
    model_choice choice;
    csel_dwrr_head_valid <= 1'b1;
    csel_dwrr_head <= event_out;
    @(posedge clk);
    while (!csel_dwrr_head_ready) begin
      @(posedge clk);
    end
    if ((event_out.kind != SUB_EV_ACTIVATE) && (event_out.kind != SUB_EV_REKEY)) begin
      group_sent_at[event_out.decide.group] = cycle;
    end
    model_event(event_out, emits, record, choice);
    if (emits) begin
      expected[event_out.decide.group].push_back(record);
      model_choices[event_out.decide.group].push_back(choice);
    end
    events_in++;
    if (endless && !baseline_taken) begin
      take_baseline();
    end
    csel_dwrr_head_valid <= 1'b0;
  endtask

  // Every subscriber joins in number order before the first decision, so all
  // start from a zero deficit in the same round.
  task automatic activate_all();
    longint started;
    started = cycle;
    for (int unsigned sub = 0; sub < subs_used; sub++) begin
      sub_active[sub] = 1'b1;
      send_event(make_event(SUB_EV_ACTIVATE, sub_group[sub], sub, 0, make_head(sub)));
    end
    $display("MEASURE dwrr_activations test=%s count=%0d cycles=%0d", test_name, subs_used,
             cycle - started);
  endtask

  task automatic drive_events();
    sub_head_t event_out;
    if (activate_first) begin
      activate_all();
      // let the engine take in every joiner (engine internals, setup only)
      while (csel_dwrr_head_valid || (u_dut.group_busy_q != '0) || (u_dut.park_valid != '0)) begin
        @(posedge clk);
      end
      repeat (50) @(posedge clk);
    end
    while (decisions < decisions_wanted) begin
      if ((commit_decisions.size() != 0) && (decisions >= commit_decisions[0])) begin
        void'(commit_decisions.pop_front());
        refile_commit(commit_count++);
      end
      if (pick_event(event_out)) begin
        send_event(event_out);
        repeat (event_gap) @(posedge clk);
      end else begin
        @(posedge clk);
      end
      if (cycle - last_progress > STALL_LIMIT) begin
        $fatal(1, "TEST FAILED: no group head for %0d cycles", STALL_LIMIT);
      end
      if ((cycle_limit != 0) && (served_first != 0) && (cycle - served_first > cycle_limit)) begin
        $display("tb_dwrr: cycle limit reached after %0d decisions", decisions);
        break;
      end
    end
    csel_dwrr_head_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Quantum commits
  // ---------------------------------------------------------------------------
  // A commit waits until no record is outstanding and the engine is idle,
  // sends every subscriber row as the configuration banks copy them, and
  // waits for the refile. The model then refiles every group in which a
  // quantum changed, so that the records that follow are checked exactly.

  int unsigned commit_decisions  [       $];
  int unsigned commit_count;
  int unsigned commit_quantum    [NUM_SUBS];
  longint      commit_bytes      [NUM_SUBS];
  bit          commit_watch      [NUM_SUBS];
  longint      refile_cycles_max;
  longint      refile_sent_max;
  int unsigned refile_watched;
  int unsigned refile_served;

  task automatic quiesce();
    forever begin
      automatic bit outstanding = 1'b0;
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        if (expected[group].size() != 0) begin
          outstanding = 1'b1;
        end
      end
      // engine internals, used only to find an idle moment
      if (!outstanding && !csel_dwrr_head_valid && (u_dut.group_busy_q == '0)
          && (u_dut.park_valid == '0)) begin
        break;
      end
      @(posedge clk);
    end
  endtask

  task automatic commit_quanta(int unsigned quantum_new[NUM_SUBS]);
    bit     changed [NUM_GROUPS];
    longint started;
    quiesce();
    foreach (changed[group]) begin
      changed[group] = 1'b0;
    end
    for (int unsigned sub = 0; sub < NUM_SUBS; sub++) begin
      if (quantum_new[sub] != sub_quantum[sub]) begin
        changed[sub_group[sub]] = 1'b1;
      end
    end
    for (int unsigned sub = 0; sub < NUM_SUBS; sub++) begin
      reconf_dwrr_subcfg_valid <= 1'b1;
      reconf_dwrr_subcfg_sub <= SUB_W'(sub);
      reconf_dwrr_subcfg <= '0;
      reconf_dwrr_subcfg.group <= GROUP_W'(sub_group[sub]);
      reconf_dwrr_subcfg.quantum <= QUANTUM_W'(quantum_new[sub]);
      reconf_dwrr_subcfg.quantum_recip <= (quantum_new[sub] == 0) ? '1 : recip_of(quantum_new[sub]);
      @(posedge clk);
    end
    reconf_dwrr_subcfg_valid <= 1'b0;
    started = cycle;
    @(posedge clk);
    while (dwrr_reconf_refile_busy) begin
      @(posedge clk);
      if (cycle - started > STALL_LIMIT) begin
        $fatal(1, "TEST FAILED: refile still busy after %0d cycles", STALL_LIMIT);
      end
    end
    if (cycle - started > refile_cycles_max) begin
      refile_cycles_max = cycle - started;
    end
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (changed[group]) begin
        model_refile(group, quantum_new);
      end
    end
    for (int unsigned sub = 0; sub < NUM_SUBS; sub++) begin
      sub_quantum[sub] = quantum_new[sub];
      commit_bytes[sub] = sub_bytes[sub];
      commit_watch[sub] = (quantum_new[sub] > commit_quantum[sub])
          && (sub_length_min[sub] == LEN_LIMIT) && (commit_count > 1);
      commit_quantum[sub] = quantum_new[sub];
      if (commit_watch[sub]) begin
        refile_watched++;
      end
    end
    baseline_taken = 1'b0;
    last_progress  = cycle;
  endtask

  // After a commit that raises its quantum, a large sender's first frame
  // leaves before any subscriber of its group has had the rounds that the
  // frame needs at the new quantum plus one.
  function automatic void check_refile_bound(int unsigned sub);
    if (!commit_watch[sub]) begin
      return;
    end
    commit_watch[sub] = 1'b0;
    refile_served++;
    for (int unsigned other = 0; other < subs_used; other++) begin
      if ((sub_group[other] == sub_group[sub]) && (other != sub)) begin
        automatic longint sent = sub_bytes[other] - commit_bytes[other];
        automatic longint rounds = (LEN_LIMIT + sub_quantum[sub] - 1) / sub_quantum[sub] + 1;
        if (sent > rounds * sub_quantum[other] + LEN_LIMIT) begin
          fail($sformatf(
               "refile: sub %0d sent %0d bytes after the commit before sub %0d", other, sent, sub));
        end
        if (sent > refile_sent_max) begin
          refile_sent_max = sent;
        end
      end
    end
  endfunction

  // Commits of the refile tests: every quantum 64 bytes at the start, groups
  // 0 and 1 (every group of refile_large) raised to 9,216 bytes while their
  // large senders are filed far ahead, then group 0 lowered to 64 bytes and
  // group 2 raised to 1,500.
  task automatic refile_commit(int unsigned step);
    int unsigned quantum_new[NUM_SUBS];
    for (int unsigned sub = 0; sub < NUM_SUBS; sub++) begin
      quantum_new[sub] = sub_quantum[sub];
      unique case (step)
        0: quantum_new[sub] = 64;
        1: if ((sub_group[sub] < 2) || (test_name == "refile_large")) quantum_new[sub] = 9216;
        default: begin
          if (sub_group[sub] == 0) quantum_new[sub] = 64;
          if (sub_group[sub] == 2) quantum_new[sub] = 1500;
        end
      endcase
    end
    commit_quanta(quantum_new);
  endtask

  // ---------------------------------------------------------------------------
  // Indirect access
  // ---------------------------------------------------------------------------

  task automatic indirect_read(int unsigned row, bit write, table_e table_id, output ind_rsp_t rsp);
    csr_dwrr_ind_valid    <= 1'b1;
    csr_dwrr_ind          <= '0;
    csr_dwrr_ind.table_id <= table_id;
    csr_dwrr_ind.row      <= IND_ROW_W'(row);
    csr_dwrr_ind.write    <= write;
    @(posedge clk);
    csr_dwrr_ind_valid <= 1'b0;
    for (int wait_cycles = 0; wait_cycles < 200; wait_cycles++) begin
      @(posedge clk);
      if (dwrr_csr_ind_valid) begin
        rsp = dwrr_csr_ind;
        return;
      end
    end
    fail("indirect access got no response");
  endtask

  // After the traffic, one flipped bit in a row of bank 0 must be reported as
  // corrected and two flips in one segment as uncorrectable, each once, when a
  // TBL_RING read reaches the row. The corrected row must read back clean.
  task automatic check_errors();
    ind_rsp_t rsp;
    ind_rsp_t clean;
    int unsigned quanta_sub;
    error_ram_wanted   = RAM_ID_BANK0;
    error_cause_wanted = ERR_RAM_CORRECTED;
    error_row_wanted   = u_dut.walk_block_q[0];
    indirect_read(error_row_wanted, 1'b0, TBL_RING, clean);
    flip(error_row_wanted, $urandom % ENTRY_W);
    indirect_read(error_row_wanted, 1'b0, TBL_RING, rsp);
    repeat (4) @(posedge clk);
    if ((error_records != 1) || (rsp.data !== clean.data)) begin
      fail($sformatf(
           "corrected bank error reported %0d times, data %s",
           error_records,
           (rsp.data === clean.data) ? "clean" : "wrong"
           ));
    end
    error_records = 0;
    error_cause_wanted = ERR_RAM_UNCORRECTED;
    error_row_wanted = BANK_DEPTH - 1;
    flip(error_row_wanted, 0);
    flip(error_row_wanted, 1);
    indirect_read(error_row_wanted, 1'b0, TBL_RING, rsp);
    repeat (4) @(posedge clk);
    if (error_records != 1) begin
      fail($sformatf("uncorrectable bank error reported %0d times, want once", error_records));
    end
    $display("MEASURE dwrr_errors corrected_row=%0d uncorrectable_row=%0d", u_dut.walk_block_q[0],
             error_row_wanted);

    // The test commits no quanta, so every quanta row holds zero, and a row
    // copied again with zero reads it without marking a refile.
    error_records = 0;
    error_ram_wanted = RAM_ID_QUANTA;
    error_cause_wanted = ERR_RAM_CORRECTED;
    quanta_sub = $urandom % subs_used;
    error_row_wanted = quanta_sub;
    quanta_flip(quanta_sub, $urandom % QUANTA_STORED_W);
    reconf_dwrr_subcfg_valid <= 1'b1;
    reconf_dwrr_subcfg_sub <= SUB_W'(quanta_sub);
    reconf_dwrr_subcfg <= '0;
    reconf_dwrr_subcfg.group <= GROUP_W'(sub_group[quanta_sub]);
    @(posedge clk);
    reconf_dwrr_subcfg_valid <= 1'b0;
    repeat (6) @(posedge clk);
    if ((error_records != 1) || dwrr_reconf_refile_busy) begin
      fail($sformatf(
           "corrected quanta error reported %0d times, want once, refile %s",
           error_records,
           dwrr_reconf_refile_busy ? "busy" : "idle"
           ));
    end
    $display("MEASURE dwrr_errors quanta_row=%0d", quanta_sub);
  endtask

  // A served record that names a subscriber other than the group's head is
  // dropped without a group record and logged once as ERR_GROUP_EVENT. The
  // head must be unchanged, so a re-select of it is then answered as usual.
  task automatic check_group_event();
    int unsigned group;
    int unsigned sub;
    int unsigned waited;
    head_t       next;
    group = NUM_GROUPS;
    for (int unsigned index = 0; index < groups_used; index++) begin
      if ((group == NUM_GROUPS) && group_head_valid[index]) begin
        group = index;
      end
    end
    if (group == NUM_GROUPS) begin
      fail("no group with a head for the misnamed record");
      return;
    end
    sub = (group_head[group].sub + 1) % subs_used;
    next = make_head(sub);
    errors_expected = 1'b1;
    error_cause_wanted = ERR_GROUP_EVENT;
    error_row_wanted = sub;
    error_records = 0;
    csel_dwrr_head_valid <= 1'b1;
    csel_dwrr_head <= make_event(SUB_EV_SERVED, group, sub, 64, next);
    @(posedge clk);
    while (!csel_dwrr_head_ready) begin
      @(posedge clk);
    end
    csel_dwrr_head_valid <= 1'b0;
    repeat (40) @(posedge clk);
    if (error_records != 1) begin
      fail($sformatf("misnamed record logged %0d times, want once", error_records));
    end
    errors_expected = 1'b0;
    send_event(make_event(SUB_EV_RESELECT, group, group_head[group].sub, 0, group_head[group]));
    waited = 0;
    while ((expected[group].size() != 0) && (waited < 200)) begin
      @(posedge clk);
      waited++;
    end
    if (expected[group].size() != 0) begin
      fail("group gave no record after the misnamed one");
    end
    $display("MEASURE dwrr_group_event group=%0d named_sub=%0d head_sub=%0d records=%0d", group,
             sub, group_head[group].sub, error_records);
  endtask

  task automatic check_indirect();
    ind_rsp_t rsp;
    indirect_read(0, 1'b0, TBL_RING, rsp);
    if (rsp.error) begin
      fail("TBL_RING read of block 0 reported an error");
    end
    indirect_read(0, 1'b1, TBL_RING, rsp);
    if (!rsp.error) begin
      fail("TBL_RING write was accepted");
    end
    indirect_read(1 << (IND_ROW_W - 1), 1'b0, TBL_RING, rsp);
    if (!rsp.error) begin
      fail("TBL_RING read past the last block was accepted");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  task automatic configure();
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "mixed";
    end
    decisions_wanted = 4000;
    groups_used      = 4;
    subs_used        = 48;
    quantum_min      = 256;
    quantum_max      = 4000;
    length_min       = 64;
    length_max       = 1518;
    jumbo_percent    = 5;
    backlog_max      = 6;
    idle_max         = 200;
    excess_percent   = 0;
    reselect_percent = 0;
    shaped_percent   = 0;
    rekey_percent    = 0;
    ready_percent    = 100;
    wait_bound       = 0;
    wait_bound_other = 0;
    slow_groups      = 0;
    rate_bound       = 0.0;
    turnaround_bound = 0.0;
    event_gap        = 0;
    endless          = 1'b0;
    activate_first   = 1'b0;
    cycle_limit      = 0;
    unique case (test_name)
      "fairness": begin
        endless = 1'b1;
        subs_used = 64;
        decisions_wanted = 6000;
      end
      "big_quantum": begin
        endless = 1'b1;
        groups_used = 2;
        subs_used = 12;
        quantum_min = 20000;
        quantum_max = 60000;
        jumbo_percent = 0;
        decisions_wanted = 3000;
      end
      "small_quantum": begin
        // Group 0 holds 300 subscribers with an 8-byte quantum and 9,216-byte
        // frames. Groups 1 to 3 hold ordinary subscribers and must not wait
        // behind its walks.
        endless = 1'b1;
        groups_used = 4;
        slow_groups = 1;
        subs_used = 348;
        quantum_min = 2000;
        quantum_max = 4000;
        jumbo_percent = 0;
        decisions_wanted = 3000;
        // A frame needs 1,152 rounds, so every entry waits in a far coarse
        // slot that is skipped four times, then is cascaded into the fine
        // slots, one access of six cycles per entry at worst.
        wait_bound = 6 * (300 + 2 * (1152 / 240 + 1) + 6) + 20;
        wait_bound_other = 60;
      end
      "small_among_large": begin
        // One group alone on a 25 Gb/s port. Subscriber 0 sends 64-byte
        // frames and the others 9,216-byte frames, all with a 64-byte quantum,
        // so every large subscriber needs 144 rounds per frame while the small
        // one sends in every round. A 64-byte frame takes 84 bytes of wire
        // time, 11.4 cycles at 25 Gb/s, so every decision must turn around
        // within 12 cycles. Three periods of 144 rounds are run, cut short
        // after 150,000 cycles to keep a stalling design within the run time.
        endless = 1'b1;
        activate_first = 1'b1;
        groups_used = 1;
        slow_groups = 1;
        subs_used = NUM_SUBS;
        quantum_min = 64;
        quantum_max = 64;
        jumbo_percent = 0;
        wait_bound = 12;
        decisions_wanted = 3 * (144 + NUM_SUBS - 1);
        cycle_limit = 150000;
      end
      "refile": begin
        // Group k holds subscriber k with 9,216-byte frames and two with
        // 64-byte frames, all with 64-byte quanta at first, so the large
        // senders are filed about 144 rounds ahead when the quanta change.
        endless = 1'b1;
        activate_first = 1'b1;
        groups_used = 4;
        subs_used = 12;
        quantum_min = 64;
        quantum_max = 64;
        length_min = 64;
        length_max = 64;
        jumbo_percent = 0;
        decisions_wanted = 6000;
        commit_decisions = '{300, 3000};
      end
      "refile_large": begin
        // 300 large senders in group 0 and six ordinary subscribers in each
        // of groups 1 and 2, so the commit refiles about 300 entries spread
        // over the coarse slots.
        endless = 1'b1;
        activate_first = 1'b1;
        groups_used = 3;
        subs_used = 312;
        quantum_min = 64;
        quantum_max = 64;
        jumbo_percent = 0;
        decisions_wanted = 3000;
        commit_decisions = '{1000};
      end
      "tiny_quantum": begin
        // Subscriber k has a quantum of k + 1 bytes, so every quantum from 1
        // to 63 bytes meets frames up to 9,216 bytes.
        endless = 1'b1;
        groups_used = 1;
        subs_used = 63;
        length_min = 64;
        length_max = LEN_LIMIT;
        jumbo_percent = 30;
        decisions_wanted = 1500;
      end
      "throughput": begin
        endless = 1'b1;
        groups_used = 64;
        subs_used = 512;
        decisions_wanted = 6000;
        rate_bound = 2.0;
      end
      "turnaround": begin
        // events paced at the decision rate, one per two cycles
        endless = 1'b1;
        groups_used = 64;
        subs_used = 512;
        decisions_wanted = 4000;
        event_gap = 1;
        turnaround_bound = 7.0;
      end
      "skip_mixed": begin
        endless = 1'b1;
        groups_used = 3;
        subs_used = 45;
        quantum_min = 1;
        quantum_max = 120;
        length_min = 64;
        length_max = LEN_LIMIT;
        decisions_wanted = 2500;
      end
      "errors": begin
        groups_used = 4;
        subs_used = 32;
        decisions_wanted = 2000;
        errors_expected = 1'b1;
      end
      "tiers": begin
        groups_used = 2;
        subs_used = 24;
        excess_percent = 50;
        idle_max = 50;
      end
      "idle": begin
        groups_used = 4;
        subs_used = 32;
        backlog_max = 3;
        idle_max = 400;
        jumbo_percent = 10;
      end
      "many_groups": begin
        groups_used = NUM_GROUPS;
        subs_used = NUM_SUBS;
        decisions_wanted = 8000;
        idle_max = 100;
      end
      "backpressure": begin
        groups_used = 32;
        subs_used = (NUM_SUBS < 256) ? NUM_SUBS : 256;
        ready_percent = 30;
        decisions_wanted = 3000;
      end
      "group_event": begin
        groups_used = 4;
        subs_used = 32;
        decisions_wanted = 1000;
      end
      "reselect": begin
        groups_used = 8;
        subs_used = 64;
        reselect_percent = 20;
        excess_percent = 25;
      end
      // Subscriber 0 is committed with 9,216-byte frames and a 64-byte
      // quantum, so its entry waits about 144 rounds while the excess
      // subscribers beside it could send in every round.
      "committed_waiting": begin
        groups_used = 1;
        subs_used = 8;
        quantum_min = 1500;
        quantum_max = 1500;
        jumbo_percent = 0;
        excess_percent = 100;
        idle_max = 20;
        decisions_wanted = 1500;
      end
      // Served subscribers are shaped out and return in either tier, and
      // re-keys name subscribers held in the excess ring, the head and others.
      "shaping": begin
        groups_used = 4;
        subs_used = 48;
        excess_percent = 50;
        shaped_percent = 15;
        rekey_percent = 10;
        reselect_percent = 5;
        idle_max = 100;
        ready_percent = 70;
      end
      default: begin
        groups_used = 16;
        subs_used = 128;
        excess_percent = 20;
        reselect_percent = 5;
        ready_percent = 70;
      end
    endcase
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    if (subs_used > NUM_SUBS) begin
      subs_used = NUM_SUBS;
    end
    if (groups_used > NUM_GROUPS) begin
      groups_used = NUM_GROUPS;
    end
    if (groups_used > subs_used) begin
      groups_used = subs_used;
    end
  endtask

  initial begin
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset
    #0.05 rst_n = 1'b1;
    #0.05;
    errors = 0;
    cycle = 0;
    decisions = 0;
    served_first = 0;
    served_last = 0;
    wait_max = 0;
    wait_min = 1 << 30;
    wait_max_slow = 0;
    wait_max_other = 0;
    parked = 0;
    wait_sum = 0;
    wait_count = 0;
    stays = 0;
    events_in = 0;
    last_progress = 0;
    baseline_taken = 1'b0;
    errors_expected = 1'b0;
    error_records = 0;
    commit_count = 0;
    refile_cycles_max = 0;
    refile_sent_max = 0;
    refile_watched = 0;
    refile_served = 0;
    rekeys_sent = 0;
    rekeys_moved = 0;
    rekeys_held_head = 0;
    waits_started = 0;
    waits_revived = 0;
    rekeys_waiting = 0;
    rekeys_unchanged = 0;
    shaped_out = 0;
    returns_sent = 0;
    stale_dropped = 0;
    committed_over_excess = 0;
    configure();
    $display("tb_dwrr: test %s, %0d subscribers in %0d groups", test_name, subs_used, groups_used);

    for (int unsigned sub = 0; sub < NUM_SUBS; sub++) begin
      sub_group[sub] = sub % groups_used;
      sub_quantum[sub] = draw(quantum_min, quantum_max);
      sub_length_min[sub] = length_min;
      sub_length_max[sub] = length_max;
      if ((test_name == "small_quantum") && (sub < 300)) begin
        sub_group[sub] = 0;
        sub_quantum[sub] = 8;
        sub_length_min[sub] = LEN_LIMIT;
        sub_length_max[sub] = LEN_LIMIT;
      end else if (test_name == "small_quantum") begin
        sub_group[sub] = 1 + sub % (groups_used - 1);
      end
      if (test_name == "tiny_quantum") begin
        sub_quantum[sub] = (sub % 63) + 1;
      end
      if ((test_name == "refile") && (sub < groups_used)) begin
        sub_length_min[sub] = LEN_LIMIT;
        sub_length_max[sub] = LEN_LIMIT;
      end
      if (test_name == "refile_large") begin
        sub_group[sub] = (sub < 300) ? 0 : ((sub < 306) ? 1 : 2);
        if (sub < 300) begin
          sub_length_min[sub] = LEN_LIMIT;
          sub_length_max[sub] = LEN_LIMIT;
        end
      end
      if ((test_name == "committed_waiting") && (sub == 0)) begin
        sub_quantum[sub] = 64;
        sub_length_min[sub] = LEN_LIMIT;
        sub_length_max[sub] = LEN_LIMIT;
      end
      if (test_name == "small_among_large") begin
        sub_length_min[sub] = (sub == 0) ? 64 : LEN_LIMIT;
        sub_length_max[sub] = sub_length_min[sub];
      end
      sub_tier[sub] = (($urandom % 100) < excess_percent) ? TIER_EXCESS : TIER_COMMITTED;
      if ((test_name == "committed_waiting") && (sub == 0)) begin
        sub_tier[sub] = TIER_COMMITTED;
      end
      // group 2 in the excess tier alone, so the refile walks both rings and
      // the group's own rounds stay fair
      if ((test_name == "refile_large") && (sub_group[sub] == 2)) begin
        sub_tier[sub] = TIER_EXCESS;
      end
      sub_backlog[sub] = draw(1, backlog_max);
      sub_active[sub] = 1'b0;
      sub_shaped[sub] = 1'b0;
      model_saved[sub] = -1;
      model_waiting[sub] = 1'b0;
      sub_wake[sub] = draw(0, idle_max / 4);
      sub_bytes[sub] = 0;
      model_credits[sub] = 0;
      commit_quantum[sub] = 0;
      commit_watch[sub] = 1'b0;
    end
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      group_head_valid[group] = 1'b0;
      group_locked[group] = 1'b0;
      model_valid[group] = 1'b0;
      model_round[group][0] = 0;
      model_round[group][1] = 0;
      last_served_sub[group] = NUM_SUBS;
    end

    rst_n = 1'b0;
    csel_dwrr_head_valid = 1'b0;
    csel_dwrr_head = '0;
    csr_dwrr_ind_valid = 1'b0;
    csr_dwrr_ind = '0;
    reconf_dwrr_subcfg_valid = 1'b0;
    reconf_dwrr_subcfg_sub = '0;
    reconf_dwrr_subcfg = '0;
    dwrr_port_head_ready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!dwrr_init_done) begin
      @(posedge clk);
    end
    last_progress = cycle;

    if (commit_decisions.size() != 0) begin
      refile_commit(commit_count++);
    end
    drive_events();
    while (1) begin
      automatic bit pending = 1'b0;
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        if (expected[group].size() != 0) begin
          pending = 1'b1;
        end
      end
      if (!pending) begin
        break;
      end
      @(posedge clk);
      if (cycle - last_progress > STALL_LIMIT) begin
        fail("outstanding group heads never arrived");
        break;
      end
    end
    check_indirect();
    if (test_name == "group_event") begin
      check_group_event();
    end
    if (errors_expected) begin
      check_errors();
    end

    if (endless) begin
      check_fairness();
    end
    if (commit_count != 0) begin
      $display(
          "MEASURE dwrr_refile test=%s commits=%0d refile_cycles_max=%0d watched=%0d served=%0d sent_before_max=%0d",
          test_name, commit_count, refile_cycles_max, refile_watched, refile_served,
          refile_sent_max);
      if ((refile_watched == 0) || (refile_served != refile_watched)) begin
        fail($sformatf(
             "refile: %0d of %0d large senders served after their commit",
             refile_served,
             refile_watched
             ));
      end
    end
    $display("MEASURE dwrr_decisions test=%s decisions=%0d events=%0d cycles=%0d", test_name,
             decisions, events_in, served_last - served_first);
    if (decisions > 1) begin
      automatic real rate = real'(served_last - served_first) / real'(decisions - 1);
      $display("MEASURE dwrr_served_rate test=%s cycles_per_served=%0.2f", test_name, rate);
      if ((rate_bound != 0.0) && (rate > rate_bound)) begin
        fail($sformatf("one SUB_EV_SERVED per %0.2f cycles, bound %0.2f", rate, rate_bound));
      end
    end
    if (wait_count != 0) begin
      automatic real mean = real'(wait_sum) / real'(wait_count);
      $display("MEASURE dwrr_turnaround test=%s min=%0d mean=%0.2f max=%0d", test_name, wait_min,
               mean, wait_max);
      if ((turnaround_bound != 0.0) && (mean > turnaround_bound)) begin
        fail($sformatf("mean turnaround %0.2f cycles, bound %0.2f", mean, turnaround_bound));
      end
    end
    if ((test_name == "small_among_large") && (wait_count != 0)) begin
      $display(
          "MEASURE dwrr_small_among_large decisions=%0d small_frames=%0d worst=%0d mean=%0.2f bound=%0d",
          decisions, sub_bytes[0] / 64, wait_max, real'(wait_sum) / real'(wait_count), wait_bound);
      if (decisions < longint'(2 * (144 + subs_used - 1))) begin
        fail($sformatf(
             "only %0d decisions, two periods of 144 rounds need %0d",
             decisions,
             2 * (144 + subs_used - 1)
             ));
      end
    end
    if (slow_groups != 0) begin
      $display(
          "MEASURE dwrr_wait test=%s small_quantum_group_max=%0d bound=%0d other_groups_max=%0d bound=%0d",
          test_name, wait_max_slow, wait_bound, wait_max_other, wait_bound_other);
    end
    if (test_name == "committed_waiting") begin
      $display("MEASURE dwrr_committed_waiting heads=%0d", committed_over_excess);
      if (committed_over_excess == 0) begin
        fail("no committed head was chosen over a waiting excess entry");
      end
    end
    if (test_name == "shaping") begin
      $display(
          "MEASURE dwrr_shaping shaped_out=%0d returns=%0d rekeys=%0d moved=%0d head=%0d waiting=%0d unchanged=%0d waits=%0d revived=%0d stale_dropped=%0d applied=%0d",
          shaped_out, returns_sent, rekeys_sent, rekeys_moved, rekeys_held_head, rekeys_waiting,
          rekeys_unchanged, waits_started, waits_revived, stale_dropped, dwrr_csr_rekeys);
      if ((shaped_out == 0) || (returns_sent == 0) || (rekeys_moved == 0)
          || (rekeys_held_head == 0) || (rekeys_unchanged == 0) || (waits_started == 0)
          || (waits_revived == 0) || (stale_dropped == 0)) begin
        fail("shaping: not every case was reached");
      end
      if (dwrr_csr_rekeys != rekeys_sent) begin
        fail($sformatf("shaping: %0d re-keys counted, %0d sent", dwrr_csr_rekeys, rekeys_sent));
      end
    end
    $display("MEASURE dwrr_stays test=%s head_kept=%0d of %0d", test_name, stays, decisions);
    $display("MEASURE dwrr_parked test=%s events_parked=%0d", test_name, parked);
    if (test_name == "big_quantum" && (stays * 2 < decisions)) begin
      fail("quantum above the frame size did not keep the head");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
