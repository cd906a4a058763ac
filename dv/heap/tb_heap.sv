// =============================================================================
// tb_heap.sv
// Unit testbench of the heap engine
// =============================================================================

module tb_heap;
  import vhq_pkg::*;
  import vhq_heap_pkg::*;

  parameter int unsigned NUM_SUBS = 2048;
  parameter int unsigned HEAP_LEVELS = 5;

  localparam realtime HALF_PERIOD = 1.176ns;
  localparam int unsigned ENTRIES = heap_entries(HEAP_LEVELS);
  localparam int unsigned GROUP_FIRST = 37;
  localparam int unsigned GROUP_SECOND = 200;
  localparam longint STAMP_MOD = 64'h1_0000_0000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                                           clk;
  logic                                           rst_n;
  logic                                           heap_init_done;
  logic                                           reconf_heap_bind_valid;
  logic                       [      GROUP_W-1:0] reconf_heap_bind_group;
  logic                                           heap_reconf_clearing;
  logic                       [      COUNT_W-1:0] heap_reconf_children;
  logic                                           csel_heap_head_valid;
  logic                                           csel_heap_head_ready;
  sub_head_t                                      csel_heap_head;
  logic                                           heap_port_head_valid;
  logic                                           heap_port_head_ready;
  group_head_t                                    heap_port_head;
  logic                                           integ_heap_delete_valid;
  logic                                           integ_heap_delete_ready;
  logic                       [        SUB_W-1:0] integ_heap_delete_sub;
  logic                                           heap_integ_delete_done;
  logic                                           heap_integ_delete_found;
  heap_node_t                                     heap_integ_delete_node;
  logic                                           heap_integ_quarantine;
  logic                       [REKEY_COUNT_W-1:0] heap_csr_rekeys;
  logic                                           heap_errlog_valid;
  err_rec_t                                       heap_errlog_rec;
  vhq_ram_pkg::scrub_report_t [    HEAP_LEVELS:0] heap_integ_scrub;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  vhq_heap #(
      .NUM_SUBS   (NUM_SUBS),
      .HEAP_LEVELS(HEAP_LEVELS),
      .ENGINE     (3)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .heap_init_done         (heap_init_done),
      .reconf_heap_bind_valid (reconf_heap_bind_valid),
      .reconf_heap_bind_group (reconf_heap_bind_group),
      .heap_reconf_clearing   (heap_reconf_clearing),
      .heap_reconf_children   (heap_reconf_children),
      .csel_heap_head_valid   (csel_heap_head_valid),
      .csel_heap_head_ready   (csel_heap_head_ready),
      .csel_heap_head         (csel_heap_head),
      .heap_port_head_valid   (heap_port_head_valid),
      .heap_port_head_ready   (heap_port_head_ready),
      .heap_port_head         (heap_port_head),
      .integ_heap_delete_valid(integ_heap_delete_valid),
      .integ_heap_delete_ready(integ_heap_delete_ready),
      .integ_heap_delete_sub  (integ_heap_delete_sub),
      .heap_integ_delete_done (heap_integ_delete_done),
      .heap_integ_delete_found(heap_integ_delete_found),
      .heap_integ_delete_node (heap_integ_delete_node),
      .heap_integ_quarantine  (heap_integ_quarantine),
      .heap_csr_rekeys        (heap_csr_rekeys),
      .heap_errlog_valid      (heap_errlog_valid),
      .heap_errlog_rec        (heap_errlog_rec),
      .heap_integ_scrub       (heap_integ_scrub)
  );

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------

  string       test_name;
  int unsigned subs_used;
  int unsigned serves_wanted;
  int unsigned backlog_max;
  int unsigned activate_percent;
  int unsigned reselect_percent;
  int unsigned defer_percent;
  int unsigned delete_percent;
  int unsigned shaped_percent;
  int unsigned rekey_percent;
  int unsigned return_percent;
  int unsigned ready_percent;
  int unsigned excess_percent;
  int unsigned recip_min;
  int unsigned recip_max;
  int unsigned length_max;
  longint      cycle_limit;
  int          errors;
  int unsigned group_now;
  int unsigned serve_percent;
  int unsigned serve_gap;
  longint      record_cycle;
  longint      fast_limit;
  longint      cycle;
  longint      lock_cycle;

  // ---------------------------------------------------------------------------
  // Reference model: WF2Q+ over the children of one group
  // ---------------------------------------------------------------------------
  // Stamps are kept as 64-bit integers that never wrap. The engine's 32-bit
  // stamps must equal them modulo 2^32.

  typedef enum int {
    CHILD_IDLE,
    CHILD_BACKLOG,
    CHILD_HEAD,
    CHILD_AWAY,
    CHILD_SHAPED
  } child_state_e;

  child_state_e model_state          [NUM_SUBS];
  longint       model_start          [NUM_SUBS];
  longint       model_finish         [NUM_SUBS];
  tier_e        model_tier           [NUM_SUBS];
  int unsigned  model_cls            [NUM_SUBS];
  int unsigned  model_length         [NUM_SUBS];
  bit           model_known          [NUM_SUBS];
  longint       model_last           [NUM_SUBS];
  bit           model_wait           [NUM_SUBS];
  longint       model_vtime;
  int           model_head;
  // head replaced by a re-head, which a record may still name (-1 none)
  int           model_prev;
  bit           model_pending_excess;
  int unsigned  rekeys_applied;
  int unsigned  reheads_seen;
  int unsigned  reheads_dropped;
  int unsigned  swaps_seen;
  int unsigned  model_children;
  int unsigned  rekeys_sent;
  int unsigned  rekeys_moved;
  int unsigned  shaped_out;
  int unsigned  returns_sent;
  int unsigned  waiting_over_excess;
  bit           committed_waiting;

  // acceptable heads of the next record, in arrival order
  typedef struct {
    group_event_kind_e kind;
    bit                cfg_bank;
    int                choices[$];
    int unsigned       transfers;
    bit                rehead;
    bit                superseded;
    bit                fields_fixed;
    head_t             fields;
  } expect_t;

  expect_t expected[$];

  function automatic longint delta_of(sub_head_t record);
    logic [STAMP_W-1:0] delta;
    delta = record.stamps.finish - record.stamps.start;
    return longint'(delta);
  endfunction

  // Smallest (tier, finish) among children of the lowest tier whose start
  // has reached V after the advance and the jump
  function automatic void model_choose(longint advance, ref int choices[$]);
    int     tier_low;
    longint start_low;
    longint finish_low;
    bit     any;
    tier_low = 2;
    for (int sub = 0; sub < subs_used; sub++) begin
      if ((model_state[sub] == CHILD_BACKLOG) && (int'(model_tier[sub]) < tier_low)) begin
        tier_low = int'(model_tier[sub]);
      end
    end
    model_vtime += advance;
    choices.delete();
    if (tier_low == 2) begin
      model_head = -1;
      return;
    end
    any = 1'b0;
    for (int sub = 0; sub < subs_used; sub++) begin
      if ((model_state[sub] == CHILD_BACKLOG) && (int'(model_tier[sub]) == tier_low)) begin
        if (!any || (model_start[sub] < start_low)) begin
          start_low = model_start[sub];
        end
        any = 1'b1;
      end
    end
    if (start_low > model_vtime) begin
      model_vtime = start_low;
    end
    any = 1'b0;
    for (int sub = 0; sub < subs_used; sub++) begin
      if ((model_state[sub] == CHILD_BACKLOG) && (int'(model_tier[sub]) == tier_low) &&
          (model_start[sub] <= model_vtime)) begin
        if (!any || (model_finish[sub] < finish_low)) begin
          finish_low = model_finish[sub];
        end
        any = 1'b1;
      end
    end
    for (int sub = 0; sub < subs_used; sub++) begin
      if ((model_state[sub] == CHILD_BACKLOG) && (int'(model_tier[sub]) == tier_low) &&
          (model_start[sub] <= model_vtime) && (model_finish[sub] == finish_low)) begin
        choices.push_back(sub);
      end
    end
    model_head = -2;
  endfunction

  // Children kept waiting by the engine's rule, mirrored from the datasheet:
  // a child waits when its start is ahead of V as it is placed. The smallest
  // finish among the waiting children of the smallest start is a candidate
  // when no larger start has reached V or when it equals the waiting bound.
  // Otherwise, while a waiting child has reached V, the owner of the bound
  // has not and the bound beats the best candidate, every waiting child that
  // has reached V moves to the eligible set. Returns the number of moves
  // before the choice. An owner of the bound is taken as reached only when
  // every waiting child of the bound's finish has reached V, since the tree
  // may name any of them.
  function automatic int unsigned model_transfers(int served);
    int unsigned moves;
    int          tier_low;
    int          bound;
    int          top;
    int          first;
    int          later;
    int          best;
    bit          bound_reached;
    bit          first_candidate;
    moves = 0;
    tier_low = 2;
    for (int sub = 0; sub < subs_used; sub++) begin
      if ((model_state[sub] == CHILD_BACKLOG) && (int'(model_tier[sub]) < tier_low)) begin
        tier_low = int'(model_tier[sub]);
      end
    end
    bound = -1;
    top   = -1;
    best  = -1;
    for (int sub = 0; sub < subs_used; sub++) begin
      if (model_state[sub] != CHILD_BACKLOG) begin
        continue;
      end
      if (model_wait[sub] && (sub != served)) begin
        if ((bound < 0) || (model_tier[sub] < model_tier[bound]) ||
            ((model_tier[sub] == model_tier[bound]) &&
             (model_finish[sub] < model_finish[bound]))) begin
          bound = sub;
        end
        if ((top < 0) || (model_tier[sub] < model_tier[top]) ||
            ((model_tier[sub] == model_tier[top]) && (model_start[sub] < model_start[top]))) begin
          top = sub;
        end
      end else if ((int'(model_tier[sub]) == tier_low) &&
                   ((sub != served) || (model_start[sub] <= model_vtime))) begin
        if ((best < 0) || (model_finish[sub] < model_finish[best])) begin
          best = sub;
        end
      end
    end
    first = -1;
    later = -1;
    bound_reached = 1'b1;
    for (int sub = 0; sub < subs_used; sub++) begin
      if ((model_state[sub] != CHILD_BACKLOG) || !model_wait[sub] || (sub == served)) begin
        continue;
      end
      if ((model_tier[sub] == model_tier[top]) && (model_start[sub] == model_start[top])) begin
        if ((first < 0) || (model_finish[sub] < model_finish[first])) begin
          first = sub;
        end
      end else if ((later < 0) || (model_tier[sub] < model_tier[later]) ||
                   ((model_tier[sub] == model_tier[later]) &&
                    (model_start[sub] < model_start[later]))) begin
        later = sub;
      end
      if ((model_tier[sub] == model_tier[bound]) && (model_finish[sub] == model_finish[bound]) &&
          (model_start[sub] > model_vtime)) begin
        bound_reached = 1'b0;
      end
    end
    if ((top >= 0) && (int'(model_tier[top]) == tier_low) && (model_start[top] <= model_vtime) &&
        (int'(model_tier[bound]) == tier_low) && !bound_reached) begin
      first_candidate = (later < 0) || (int'(model_tier[later]) != tier_low) ||
          (model_start[later] > model_vtime) || (model_finish[first] == model_finish[bound]);
      if (!first_candidate && ((best < 0) || (model_finish[bound] < model_finish[best]))) begin
        for (int sub = 0; sub < subs_used; sub++) begin
          if ((model_state[sub] == CHILD_BACKLOG) && model_wait[sub] && (sub != served) &&
              (model_start[sub] <= model_vtime)) begin
            model_wait[sub] = 1'b0;
            moves++;
          end
        end
      end
    end
    if (served >= 0) begin
      model_wait[served] = model_start[served] > model_vtime;
    end
    return moves;
  endfunction

  // A backlogged child of the tier whose start has reached, or is ahead of, V
  function automatic bit tier_reached(tier_e tier, longint vtime);
    for (int sub = 0; sub < subs_used; sub++) begin
      if ((model_state[sub] == CHILD_BACKLOG) && (model_tier[sub] == tier) &&
          (model_start[sub] <= vtime)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit tier_ahead(tier_e tier, longint vtime);
    for (int sub = 0; sub < subs_used; sub++) begin
      if ((model_state[sub] == CHILD_BACKLOG) && (model_tier[sub] == tier) &&
          (model_start[sub] > vtime)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void model_set_head(int sub, sub_head_t record);
    model_cls[sub]    = record.head.cls;
    model_length[sub] = record.head.length;
    model_tier[sub]   = record.head.tier;
  endfunction

  // The head, known or still pending, is in the excess tier.
  function automatic bit head_excess();
    if (model_head >= 0) begin
      return model_tier[model_head] == TIER_EXCESS;
    end
    return (model_head == -2) && model_pending_excess;
  endfunction

  // The newest item whose choice is still pending no longer names the head.
  function automatic void supersede_pending();
    for (int index = expected.size() - 1; index >= 0; index--) begin
      if (expected[index].kind != GROUP_EV_ACTIVATE) begin
        expected[index].superseded = 1'b1;
        return;
      end
    end
  endfunction

  // A committed child joined while the head is excess: the engine reselects
  // its head with unchanged stamps and sends the choice as a re-head.
  function automatic void model_rehead(bit cfg_bank);
    expect_t item;
    item.kind       = GROUP_EV_RESELECT;
    item.cfg_bank   = cfg_bank;
    item.rehead     = 1'b1;
    item.superseded = 1'b0;
    model_prev      = -1;
    if (model_head >= 0) begin
      model_prev = model_head;
      model_state[model_head] = CHILD_BACKLOG;
      model_wait[model_head] = model_start[model_head] > model_vtime;
    end else begin
      supersede_pending();
    end
    model_choose(0, item.choices);
    model_pending_excess = (item.choices.size() != 0) &&
        (model_tier[item.choices[0]] == TIER_EXCESS);
    item.transfers = model_transfers(-1);
    expected.push_back(item);
  endfunction

  function automatic void model_record(sub_head_t record);
    expect_t item;
    int      sub;
    longint  delta;
    item.cfg_bank = record.decide.cfg_bank;
    delta = delta_of(record);
    unique case (record.kind)
      // a re-key moves a backlogged excess child to the committed tier
      SUB_EV_REKEY: begin
        sub = record.head.sub;
        rekeys_sent++;
        if ((model_state[sub] == CHILD_BACKLOG) && (model_tier[sub] == TIER_EXCESS)) begin
          model_tier[sub] = TIER_COMMITTED;
          rekeys_moved++;
        end
        if (model_state[sub] == CHILD_BACKLOG) begin
          rekeys_applied++;
          if (head_excess()) begin
            model_rehead(record.decide.cfg_bank);
          end
        end else if ((model_state[sub] == CHILD_HEAD) && (sub == model_head)) begin
          rekeys_applied++;
          if (model_tier[sub] == TIER_EXCESS) begin
            model_tier[sub] = TIER_COMMITTED;
            rekeys_moved++;
            item.kind          = GROUP_EV_RESELECT;
            item.rehead        = 1'b1;
            item.superseded    = 1'b0;
            item.transfers     = 0;
            item.fields_fixed  = 1'b1;
            item.fields        = '0;
            item.fields.valid  = 1'b1;
            item.fields.sub    = SUB_W'(sub);
            item.fields.cls    = CLASS_W'(model_cls[sub]);
            item.fields.length = LEN_W'(model_length[sub]);
            item.fields.tier   = TIER_COMMITTED;
            item.choices.push_back(sub);
            expected.push_back(item);
          end
        end
      end
      SUB_EV_ACTIVATE: begin
        sub = record.head.sub;
        if ((model_children >= ENTRIES) || record.shaped) begin
          return;
        end
        model_set_head(sub, record);
        model_start[sub] = model_vtime;
        if (model_known[sub] && (model_last[sub] > model_vtime)) begin
          model_start[sub] = model_last[sub];
        end
        model_finish[sub] = model_start[sub] + delta;
        model_children++;
        if (model_head == -1) begin
          model_state[sub] = CHILD_HEAD;
          model_head       = sub;
          if (model_start[sub] > model_vtime) begin
            model_vtime = model_start[sub];
          end
          item.kind = GROUP_EV_ACTIVATE;
          item.choices.push_back(sub);
          expected.push_back(item);
        end else begin
          model_state[sub] = CHILD_BACKLOG;
          model_wait[sub]  = model_start[sub] > model_vtime;
          if ((model_tier[sub] == TIER_COMMITTED) && head_excess()) begin
            model_rehead(record.decide.cfg_bank);
          end
        end
      end
      default: begin
        longint advance;
        sub = record.decide.sub;
        // A record for the head that a re-head replaced makes it the head
        // again, as the port had decided it before the re-head arrived.
        if ((sub != model_head) && (model_prev >= 0) && (sub == model_prev)) begin
          if (model_head >= 0) begin
            model_state[model_head] = CHILD_BACKLOG;
            model_wait[model_head]  = 1'b0;
          end else begin
            supersede_pending();
          end
          model_state[sub] = CHILD_HEAD;
          model_head       = sub;
          swaps_seen++;
        end
        model_prev = -1;
        if (sub != model_head) begin
          $display("TEST FAILED: record for %0d while the head is %0d", sub, model_head);
          errors++;
        end
        advance = 0;
        if (record.kind == SUB_EV_SERVED) begin
          advance = record.decide.length;
          model_start[sub] = model_finish[sub];
        end
        if (record.head.valid && !record.shaped) begin
          model_set_head(sub, record);
          model_finish[sub] = model_start[sub] + delta;
          model_state[sub]  = CHILD_BACKLOG;
        end else begin
          model_known[sub] = 1'b1;
          model_last[sub]  = (record.kind == SUB_EV_SERVED) ? model_finish[sub] : model_start[sub];
          model_state[sub] = (record.kind == SUB_EV_SERVED) ? CHILD_IDLE : CHILD_AWAY;
          if (record.shaped) begin
            model_state[sub] = CHILD_SHAPED;
          end
          model_children--;
        end
        item.kind = (record.kind == SUB_EV_SERVED) ? GROUP_EV_SERVED : GROUP_EV_RESELECT;
        lock_cycle = cycle;
        committed_waiting = tier_ahead(TIER_COMMITTED, model_vtime + advance) &&
            tier_reached(TIER_EXCESS, model_vtime + advance) &&
            !tier_reached(TIER_COMMITTED, model_vtime + advance);
        model_choose(advance, item.choices);
        model_pending_excess = (item.choices.size() != 0) &&
            (model_tier[item.choices[0]] == TIER_EXCESS);
        item.rehead = 1'b0;
        item.superseded = 1'b0;
        item.transfers = model_transfers((record.head.valid && !record.shaped) ? sub : -1);
        if (committed_waiting && (item.choices.size() != 0)) begin
          waiting_over_excess++;
        end
        expected.push_back(item);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Subscriber traffic (class selector side)
  // ---------------------------------------------------------------------------

  int unsigned sub_backlog   [NUM_SUBS];
  int unsigned sub_recip     [NUM_SUBS];
  longint      sub_csel_start[NUM_SUBS];
  bit          sub_away      [NUM_SUBS];
  bit          sub_excess    [NUM_SUBS];

  typedef struct {
    int unsigned sub;
    bit          found;
    longint      start;
    longint      finish;
  } delete_t;

  sub_head_t send_queue    [$];
  delete_t   pending_delete[$];

  function automatic sub_head_t make_record(sub_event_kind_e kind, int unsigned sub, bit valid,
                                            int unsigned served_length);
    sub_head_t   record;
    int unsigned length;
    longint      delta;
    record = '0;
    record.kind = kind;
    record.decide.group = GROUP_W'(group_now);
    record.decide.sub = SUB_W'(sub);
    record.decide.length = LEN_W'(served_length);
    record.decide.cfg_bank = 1'($urandom);
    if (valid) begin
      length = 64 + ($urandom % (length_max - 63));
      record.head.valid  = 1'b1;
      record.head.sub    = SUB_W'(sub);
      record.head.cls    = CLASS_W'($urandom);
      record.head.length = LEN_W'(length);
      record.head.tier   = sub_excess[sub] ? TIER_EXCESS : TIER_COMMITTED;
      delta = (longint'(length) * sub_recip[sub]) >> 8;
      // The selector's own start does not matter to the engine.
      sub_csel_start[sub] = $urandom;
      record.stamps.start  = STAMP_W'(sub_csel_start[sub]);
      record.stamps.finish = STAMP_W'(sub_csel_start[sub] + delta);
    end else begin
      record.stamps.start  = $urandom;
      record.stamps.finish = record.stamps.start;
    end
    record.recip_weight = RECIP_W'(sub_recip[sub]);
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // Port side: the group head and its lock
  // ---------------------------------------------------------------------------

  bit          port_head_valid;
  head_t       port_head;
  bit          port_locked;
  int unsigned serves_done;
  int unsigned transfer_records;
  int unsigned engine_transfers;
  int unsigned deletes_done;
  int unsigned records_seen;
  longint      latency_max;
  longint      transfer_cycles;
  int unsigned transfer_most;
  longint      latency_sum;
  int unsigned latency_count;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // transfers the engine starts, whatever the model predicts
  always @(posedge clk) begin
    if (rst_n && u_dut.transfer_start) begin
      engine_transfers <= engine_transfers + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      // record handshake
      if (csel_heap_head_valid && csel_heap_head_ready) begin
        if (stray_pending) begin
          records_at_stray = records_seen;
        end else begin
          model_record(csel_heap_head);
        end
        void'(send_queue.pop_front());
      end

      // deletion handshake
      if (integ_heap_delete_valid && integ_heap_delete_ready) begin
        delete_t item;
        item.sub    = integ_heap_delete_sub;
        item.found  = model_state[item.sub] == CHILD_BACKLOG;
        item.start  = model_start[item.sub];
        item.finish = model_finish[item.sub];
        if (item.found) begin
          model_state[item.sub] = CHILD_AWAY;
          model_known[item.sub] = 1'b1;
          model_last[item.sub]  = model_start[item.sub];
          model_children--;
        end
        pending_delete.push_back(item);
      end

      // deletion result
      if (heap_integ_delete_done) begin
        delete_t item;
        item = pending_delete.pop_front();
        deletes_done++;
        if (heap_integ_delete_found != item.found) begin
          $display("TEST FAILED: delete of %0d found %0d", item.sub, heap_integ_delete_found);
          errors++;
        end
        if (heap_integ_delete_found) begin
          if ((heap_integ_delete_node.child != SUB_W'(item.sub)) ||
              (heap_integ_delete_node.start != STAMP_W'(item.start)) ||
              (heap_integ_delete_node.finish != STAMP_W'(item.finish))) begin
            $display("TEST FAILED: delete of %0d returned child %0d stamps %0h %0h, model %0h %0h",
                     item.sub, heap_integ_delete_node.child, heap_integ_delete_node.start,
                     heap_integ_delete_node.finish, STAMP_W'(item.start), STAMP_W'(item.finish));
            errors++;
          end
        end
      end

      // group records
      if (heap_port_head_valid && heap_port_head_ready) begin
        check_record(heap_port_head);
      end
    end
  end

  task automatic check_record(group_head_t record);
    expect_t item;
    bit      found;
    records_seen++;
    if (expected.size() == 0) begin
      $display("TEST FAILED: unexpected record %p", record);
      errors++;
      return;
    end
    item = expected.pop_front();
    if ((record.kind != item.kind) || (record.group != GROUP_W'(group_now)) ||
        (record.cfg_bank != item.cfg_bank)) begin
      $display("TEST FAILED: record kind %0d group %0d bank %0d, expected kind %0d", record.kind,
               record.group, record.cfg_bank, item.kind);
      errors++;
    end
    found = 1'b0;
    foreach (item.choices[index]) begin
      if (record.head.valid && (int'(record.head.sub) == item.choices[index])) begin
        found = 1'b1;
      end
    end
    if (!found && !(!record.head.valid && (item.choices.size() == 0))) begin
      $display("TEST FAILED: cycle %0d head %0d valid %0d, model allows %p (V %0d)", cycle,
               record.head.sub, record.head.valid, item.choices, model_vtime);
      foreach (item.choices[index]) begin
        $display("  choice %0d start %0d finish %0d", item.choices[index],
                 model_start[item.choices[index]], model_finish[item.choices[index]]);
      end
      if (record.head.valid) begin
        $display("  engine %0d state %0d start %0d finish %0d tier %0d", record.head.sub,
                 model_state[record.head.sub], model_start[record.head.sub],
                 model_finish[record.head.sub], model_tier[record.head.sub]);
      end
      errors++;
    end
    if (record.head.valid) begin
      int sub;
      sub = record.head.sub;
      // The head of a re-key re-head is fixed when it is expected, because a
      // record of a locked port may change the child before it arrives.
      if (item.fields_fixed ? (record.head != item.fields) :
          ((record.head.cls != CLASS_W'(model_cls[sub])) ||
           (record.head.length != LEN_W'(model_length[sub])) ||
           (record.head.tier != model_tier[sub]))) begin
        $display("TEST FAILED: head fields of %0d", sub);
        errors++;
      end
      // A choice is pending in the model until its record arrives. A choice
      // that a re-head replaced names the head the re-head put back. The
      // re-head of a re-keyed head leaves the model's head as it was, so a
      // choice pending when it arrives belongs to a later record.
      if (item.superseded) begin
        model_prev = sub;
      end else if ((item.kind != GROUP_EV_ACTIVATE) && !item.fields_fixed &&
                   (model_head == -2)) begin
        model_state[sub] = CHILD_HEAD;
        model_head = sub;
      end
    end

    // The port takes a re-head unless it is locked, and a locked port's
    // record names the replaced head.
    if (item.rehead) begin
      reheads_seen++;
      reheads_dropped += port_locked;
      if (!port_locked) begin
        port_head_valid = record.head.valid;
        port_head       = record.head;
      end
      return;
    end
    record_cycle = cycle;
    port_head_valid = record.head.valid;
    port_head = record.head;
    if (item.kind != GROUP_EV_ACTIVATE) begin
      port_locked = 1'b0;
      if ((fast_limit != 0) && (item.transfers == 0) && (cycle - lock_cycle > fast_limit) &&
          (records_seen > subs_used)) begin
        $display("TEST FAILED: cycle %0d a record without transfers took %0d cycles", cycle,
                 cycle - lock_cycle);
        errors++;
      end
      if (item.transfers != 0) begin
        transfer_records++;
      end
      latency_sum += cycle - lock_cycle;
      latency_count++;
      if (item.transfers > transfer_most) begin
        transfer_most   = item.transfers;
        transfer_cycles = cycle - lock_cycle;
      end
      if (cycle - lock_cycle > latency_max) begin
        latency_max = cycle - lock_cycle;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic push_activate(int unsigned sub);
    sub_backlog[sub] = 1 + ($urandom % backlog_max);
    sub_away[sub] = 1'b0;
    send_queue.push_back(make_record(SUB_EV_ACTIVATE, sub, 1'b1, 0));
  endtask

  // One cycle of stimulus: records go out in order, one at a time.
  task automatic stimulus_step();
    // group decision
    if (!port_locked && port_head_valid && (serves_done < serves_wanted) &&
        (send_queue.size() == 0) && ($urandom % 100 < serve_percent) &&
        (cycle >= record_cycle + serve_gap)) begin
      int unsigned sub;
      sub = port_head.sub;
      port_locked = 1'b1;
      if ($urandom % 100 < reselect_percent) begin
        if ($urandom % 100 < defer_percent) begin
          sub_away[sub] = 1'b1;
          send_queue.push_back(make_record(SUB_EV_RESELECT, sub, 1'b0, 0));
        end else begin
          send_queue.push_back(make_record(SUB_EV_RESELECT, sub, 1'b1, 0));
        end
      end else begin
        serves_done++;
        sub_backlog[sub]--;
        send_queue.push_back(make_record(SUB_EV_SERVED, sub, sub_backlog[sub] != 0, port_head.length
                             ));
        if ((shaped_percent != 0) && (sub_backlog[sub] != 0) && ($urandom % 100 < shaped_percent)) begin
          send_queue[$].shaped = 1'b1;
          shaped_out++;
        end
      end
    end

    // activations of idle and returning subscribers
    if ((send_queue.size() == 0) && ($urandom % 100 < activate_percent)) begin
      int unsigned sub;
      sub = $urandom % subs_used;
      if (((model_state[sub] == CHILD_IDLE) || (model_state[sub] == CHILD_AWAY)) && !is_pending(
              sub
          )) begin
        if (model_children + send_queue.size() < ENTRIES) begin
          push_activate(sub);
        end else if (overflow_wanted && (model_children == ENTRIES)) begin
          // one activation beyond the last entry is refused and logged
          overflow_wanted = 1'b0;
          expect_errors   = 1'b1;
          overflow_sent   = 1'b1;
          send_queue.push_back(make_record(SUB_EV_ACTIVATE, sub, 1'b1, 0));
        end
      end
    end

    // returns from the shaper in either tier, and activations that the
    // shaper holds back
    if ((return_percent != 0) && (send_queue.size() == 0) && ($urandom % 100 < return_percent)) begin
      int unsigned sub;
      sub = $urandom % subs_used;
      if ((model_state[sub] == CHILD_SHAPED) && (model_children < ENTRIES)) begin
        sub_excess[sub] = ($urandom % 100) < excess_percent;
        send_queue.push_back(make_record(SUB_EV_ACTIVATE, sub, 1'b1, 0));
        returns_sent++;
      end else if ((model_state[sub] == CHILD_IDLE) && !is_pending(
              sub
          ) && ($urandom % 4 == 0)) begin
        send_queue.push_back(make_record(SUB_EV_ACTIVATE, sub, 1'b1, 0));
        send_queue[$].shaped = 1'b1;
      end
    end

    // re-keys, held in the excess tier or not
    if ((rekey_percent != 0) && (send_queue.size() == 0) && !port_locked &&
        (expected.size() == 0) && ($urandom % 100 < rekey_percent)) begin
      int unsigned sub;
      sub = $urandom % subs_used;
      send_queue.push_back(make_record(SUB_EV_REKEY, sub, 1'b1, 0));
      send_queue[$].head.tier = TIER_COMMITTED;
      if ((model_state[sub] == CHILD_BACKLOG) || (model_state[sub] == CHILD_HEAD)) begin
        sub_excess[sub] = 1'b0;
      end
    end

    // deletions through the map
    if ((send_queue.size() == 0) && !integ_heap_delete_valid && (pending_delete.size() == 0) &&
        !port_locked && (expected.size() == 0) &&
        ($urandom % 1000 < delete_percent)) begin
      int unsigned sub;
      sub = $urandom % subs_used;
      integ_heap_delete_sub   <= SUB_W'(sub);
      integ_heap_delete_valid <= 1'b1;
    end
  endtask

  function automatic bit is_pending(int unsigned sub);
    foreach (send_queue[index]) begin
      if (send_queue[index].head.sub == SUB_W'(sub)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (integ_heap_delete_valid && integ_heap_delete_ready) begin
      integ_heap_delete_valid <= 1'b0;
    end
  end

  always @(negedge clk) begin
    csel_heap_head_valid <= send_queue.size() != 0;
    if (send_queue.size() != 0) begin
      csel_heap_head <= send_queue[0];
    end
    heap_port_head_ready <= ($urandom % 100) < ready_percent;
  end

  // ---------------------------------------------------------------------------
  // Error records and backdoor flips
  // ---------------------------------------------------------------------------

  int unsigned corrected_seen;
  int unsigned lost_seen;
  int unsigned group_errors_seen;
  bit          expect_errors;
  bit          overflow_wanted;
  bit          overflow_sent;
  bit          stray_pending;

  // A flipped row that the scrub reaches first is repaired before any read
  always @(posedge clk) begin
    foreach (heap_integ_scrub[ram]) begin
      if (rst_n && heap_integ_scrub[ram].corrected) corrected_seen++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && heap_errlog_valid) begin
      if (heap_errlog_rec.cause == ERR_RAM_CORRECTED) begin
        corrected_seen++;
      end else if (heap_errlog_rec.cause == ERR_RAM_UNCORRECTED) begin
        lost_seen++;
      end else begin
        group_errors_seen++;
      end
      if (!expect_errors) begin
        $display("TEST FAILED: error record %p at cycle %0d", heap_errlog_rec, cycle);
        errors++;
      end
    end
  end

  event        flip_event;
  int unsigned flip_bit;

  always @(flip_event) begin
    u_dut.u_tree.g_level[1].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[0][flip_bit] ^= 1'b1;
  end

  task automatic flip_root_row(int unsigned bit_index);
    flip_bit = bit_index;
    ->flip_event;
    #0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  task automatic set_defaults();
    subs_used        = (NUM_SUBS < 64) ? NUM_SUBS : 64;
    serves_wanted    = 3000;
    backlog_max      = 6;
    activate_percent = 30;
    reselect_percent = 8;
    defer_percent    = 40;
    delete_percent   = 10;
    shaped_percent   = 0;
    rekey_percent    = 0;
    return_percent   = 0;
    ready_percent    = 70;
    excess_percent   = 0;
    recip_min        = 256;
    recip_max        = 256 * 200;
    length_max       = 9216;
    cycle_limit      = 400000;
    serve_percent    = 60;
    serve_gap        = 0;
    fast_limit       = 0;
  endtask

  task automatic configure_subs();
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      model_state[sub] = CHILD_IDLE;
      model_known[sub] = 1'b0;
      model_wait[sub]  = 1'b0;
      model_last[sub]  = 0;
      sub_backlog[sub] = 0;
      sub_away[sub]    = 1'b0;
      sub_recip[sub]   = recip_min + ($urandom % (recip_max - recip_min + 1));
      sub_excess[sub]  = ($urandom % 100) < excess_percent;
    end
    if (test_name == "committed_waiting") begin
      sub_excess[0] = 1'b0;
      sub_recip[0]  = 256 * 2000;
      for (int sub = 1; sub < NUM_SUBS; sub++) begin
        sub_recip[sub] = 256;
      end
    end
    model_vtime    = 0;
    model_head     = -1;
    model_prev     = -1;
    model_children = 0;
  endtask

  task automatic run_traffic();
    while ((serves_done < serves_wanted) && (cycle < cycle_limit)) begin
      @(posedge clk);
      stimulus_step();
      if (!port_head_valid && !port_locked && (send_queue.size() == 0)) begin
        // keep the group busy
        for (int sub = 0; sub < subs_used; sub++) begin
          if ((model_state[sub] == CHILD_IDLE) && !is_pending(sub)) begin
            push_activate(sub);
            break;
          end
        end
      end
    end
    repeat (200) @(posedge clk);
  endtask

  // Many children reach V at once. The light children join at V = 0 and are
  // each served once, which leaves them idle with one last finish ahead of V
  // (two finishes one record apart when split). A driver then moves V up to
  // that finish while they wait. With a blocker, a child whose start is four
  // records above theirs and whose finish is the smallest holds the waiting
  // bound. Light children of one start are then chosen without a transfer,
  // and light children of two starts all move to the eligible heap before
  // the choice.
  task automatic run_mass(bit worst, bit split);
    int unsigned light;
    int unsigned blocker;
    light = subs_used - 2;
    blocker = subs_used - 1;
    length_max = 64;
    activate_percent = 0;
    reselect_percent = 0;
    delete_percent = 0;
    serves_wanted = 100000;
    for (int sub = 1; sub <= light; sub++) begin
      sub_recip[sub] = (split && (sub % 2 == 0)) ? 4 * 76800 - 1 : 4 * 76800;
      push_activate(sub);
      sub_backlog[sub] = 1;
    end
    if (worst) begin
      sub_recip[blocker] = 4 * 76801;
      push_activate(blocker);
      sub_backlog[blocker] = 1;
    end
    while ((cycle < cycle_limit) && !all_idle(
        light, worst
    )) begin
      @(posedge clk);
      stimulus_step();
    end
    sub_recip[0] = 256;
    push_activate(0);
    sub_backlog[0] = 1000000;
    for (int sub = 1; sub <= light; sub++) begin
      push_activate(sub);
      sub_backlog[sub] = 2;
    end
    if (worst) begin
      sub_recip[blocker] = 1;
      push_activate(blocker);
      sub_backlog[blocker] = 2;
    end
    serves_wanted = serves_done + 900 + 4 * subs_used;
    run_traffic();
  endtask

  // The group drains, the engine is unbound and bound to another group,
  // which starts from V = 0 with no last stamps, and a record of the old
  // group is then dropped with an error record.
  task automatic run_rebind();
    activate_percent = 0;
    reselect_percent = 0;
    delete_percent   = 0;
    serves_wanted    = serves_done + 100000;
    while ((cycle < cycle_limit) && ((model_children != 0) || port_locked ||
                                     (send_queue.size() != 0) || port_head_valid)) begin
      @(posedge clk);
      stimulus_step();
    end
    repeat (20) @(posedge clk);
    if (heap_reconf_children != '0) begin
      $display("TEST FAILED: %0d children after the drain", heap_reconf_children);
      errors++;
    end
    reconf_heap_bind_valid <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    wait (!heap_reconf_clearing);
    @(posedge clk);
    group_now = GROUP_SECOND;
    reconf_heap_bind_valid <= 1'b1;
    reconf_heap_bind_group <= GROUP_W'(group_now);
    @(posedge clk);
    @(posedge clk);
    if (!heap_reconf_clearing) begin
      $display("TEST FAILED: no sweep after the binding changed");
      errors++;
    end
    wait (!heap_reconf_clearing);
    @(posedge clk);
    configure_subs();
    expect_errors = 1'b1;
    group_now = GROUP_FIRST;
    send_queue.push_back(make_record(SUB_EV_SERVED, 0, 1'b0, 64));
    group_now = GROUP_SECOND;
    // the stray record is taken without a model update
    stray_pending = 1'b1;
    while (send_queue.size() != 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    stray_pending = 1'b0;
    if ((group_errors_seen != 1) || (records_seen != records_before_stray())) begin
      $display("TEST FAILED: stray record gave %0d group errors", group_errors_seen);
      errors++;
    end
    expect_errors = 1'b0;
    activate_percent = 30;
    reselect_percent = 8;
    delete_percent   = 10;
    serves_wanted    = serves_done + 1000;
    run_traffic();
  endtask

  int unsigned records_at_stray;

  function automatic int unsigned records_before_stray();
    return records_at_stray;
  endfunction

  function automatic bit all_idle(int unsigned light, bit worst);
    for (int sub = 1; sub <= light; sub++) begin
      if (model_state[sub] != CHILD_IDLE) begin
        return 1'b0;
      end
    end
    if (worst && (model_state[subs_used-1] != CHILD_IDLE)) begin
      return 1'b0;
    end
    return send_queue.size() == 0;
  endfunction

  initial begin
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset
    #0.05 rst_n = 1'b1;
    #0.05;
    rst_n                   = 1'b0;
    csel_heap_head_valid    = 1'b0;
    csel_heap_head          = '0;
    heap_port_head_ready    = 1'b0;
    integ_heap_delete_valid = 1'b0;
    integ_heap_delete_sub   = '0;
    reconf_heap_bind_valid  = 1'b0;
    reconf_heap_bind_group  = '0;
    errors                  = 0;
    group_now               = GROUP_FIRST;
    cycle                   = 0;
    latency_max             = 0;
    transfer_cycles         = 0;
    transfer_most           = 0;
    record_cycle            = 0;
    latency_sum             = 0;
    latency_count           = 0;
    port_head_valid         = 1'b0;
    port_locked             = 1'b0;
    serves_done             = 0;
    transfer_records        = 0;
    engine_transfers        = 0;
    rekeys_sent             = 0;
    rekeys_moved            = 0;
    rekeys_applied          = 0;
    reheads_seen            = 0;
    reheads_dropped         = 0;
    swaps_seen              = 0;
    model_pending_excess    = 1'b0;
    shaped_out              = 0;
    returns_sent            = 0;
    waiting_over_excess     = 0;
    expect_errors           = 1'b0;
    overflow_wanted         = 1'b0;
    overflow_sent           = 1'b0;
    stray_pending           = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    set_defaults();
    void'($value$plusargs("subs=%d", subs_used));
    void'($value$plusargs("serves=%d", serves_wanted));
    if (subs_used > NUM_SUBS) begin
      subs_used = NUM_SUBS;
    end

    unique case (test_name)
      "random": begin
      end
      "back_to_back": begin
        ready_percent    = 100;
        activate_percent = 60;
        delete_percent   = 0;
        reselect_percent = 0;
      end
      // A lone group at the loop of the microarchitecture document: each
      // served record arrives 8 cycles after the previous group record.
      "loop": begin
        subs_used        = (NUM_SUBS < 16) ? NUM_SUBS : 16;
        backlog_max      = 100000;
        activate_percent = 100;
        reselect_percent = 0;
        delete_percent   = 0;
        ready_percent    = 100;
        serve_percent    = 100;
        serve_gap        = 7;
        fast_limit       = 2;
      end
      // As loop, with children that empty after one or two records and
      // return while the group is decided, so records meet inserted children
      // whose passes are still climbing.
      "loop_return": begin
        subs_used        = (NUM_SUBS < 64) ? NUM_SUBS : 64;
        backlog_max      = 2;
        activate_percent = 30;
        reselect_percent = 0;
        delete_percent   = 0;
        ready_percent    = 100;
        serve_percent    = 100;
        serve_gap        = 7;
        fast_limit       = 2;
      end
      "tiers": begin
        excess_percent = 50;
      end
      // Served children are shaped out and come back in either tier, and
      // re-keys name children in every state.
      "shaping": begin
        excess_percent = 50;
        shaped_percent = 20;
        return_percent = 30;
        rekey_percent  = 10;
      end
      // One heavy committed child among light excess children, so that its
      // next start is often ahead of V while excess children have reached V.
      "committed_waiting": begin
        subs_used        = (NUM_SUBS < 8) ? NUM_SUBS : 8;
        excess_percent   = 100;
        backlog_max      = 100000;
        reselect_percent = 0;
        delete_percent   = 0;
        activate_percent = 100;
      end
      "wrap": begin
        recip_min = 1 << 23;
        recip_max = (1 << 24) - 1;
        serves_wanted = 4000;
      end
      "full": begin
        subs_used        = (NUM_SUBS < ENTRIES + 40) ? NUM_SUBS : ENTRIES + 40;
        overflow_wanted  = NUM_SUBS > ENTRIES;
        reselect_percent = 0;
        delete_percent   = 0;
        backlog_max      = 40;
        activate_percent = 90;
        serves_wanted    = 2500;
      end
      "mass_one", "mass_blocked", "mass_worst": begin
        subs_used = (NUM_SUBS < 300) ? NUM_SUBS : 300;
      end
      // As mass_worst with 98 children of two starts behind the bound's
      // owner, the record that chooses among them held to the loop's budget
      "mass_loop": begin
        subs_used = (NUM_SUBS < 100) ? NUM_SUBS : 100;
      end
      "errors": begin
        serves_wanted = 300;
      end
      "rebind": begin
        serves_wanted = 1000;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase
    void'($value$plusargs("gap=%d", serve_gap));
    configure_subs();

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (heap_init_done);
    @(posedge clk);
    reconf_heap_bind_valid <= 1'b1;
    reconf_heap_bind_group <= GROUP_W'(group_now);
    @(posedge clk);
    wait (!heap_reconf_clearing);
    @(posedge clk);

    if ((test_name == "mass_one") || (test_name == "mass_blocked") ||
        (test_name == "mass_worst") || (test_name == "mass_loop")) begin
      run_mass(test_name != "mass_one", (test_name == "mass_worst") || (test_name == "mass_loop"));
    end else begin
      run_traffic();
    end

    if (test_name == "rebind") begin
      run_rebind();
    end

    if (test_name == "errors") begin
      int unsigned corrected_before;
      int unsigned bit_index;
      expect_errors = 1'b1;
      corrected_before = corrected_seen;
      bit_index = $urandom % ROW_W;
      flip_root_row(bit_index);
      // a few more decisions read the row
      serves_wanted = serves_done + 20;
      while ((serves_done < serves_wanted) && (cycle < cycle_limit)) begin
        @(posedge clk);
        stimulus_step();
      end
      repeat (100) @(posedge clk);
      if ((corrected_seen == corrected_before) || (lost_seen != 0)) begin
        $display("TEST FAILED: single flip gave %0d corrected, %0d lost",
                 corrected_seen - corrected_before, lost_seen);
        errors++;
      end
      if (heap_integ_quarantine) begin
        $display("TEST FAILED: quarantine after a corrected error");
        errors++;
      end
      flip_root_row(0);
      flip_root_row(1);
      serves_wanted = serves_done + 4;
      repeat (50) @(posedge clk);
      while ((serves_done < serves_wanted) && (cycle < cycle_limit) && (lost_seen == 0)) begin
        @(posedge clk);
        stimulus_step();
      end
      repeat (50) @(posedge clk);
      if ((lost_seen == 0) || !heap_integ_quarantine) begin
        $display("TEST FAILED: double flip gave %0d lost, quarantine %0d", lost_seen,
                 heap_integ_quarantine);
        errors++;
      end
      expected.delete();
      serves_wanted = serves_done;
    end else begin
      // drain: no record may be missing
      if (expected.size() != 0) begin
        $display("TEST FAILED: %0d records missing", expected.size());
        errors++;
      end
    end

    if (overflow_sent && (group_errors_seen != 1)) begin
      $display("TEST FAILED: %0d group errors for one refused activation", group_errors_seen);
      errors++;
    end
    if ((test_name == "full") && !overflow_sent && (NUM_SUBS > ENTRIES)) begin
      $display("TEST FAILED: the engine never filled");
      errors++;
    end
    if (serves_done < serves_wanted) begin
      $display("TEST FAILED: %0d of %0d serves in %0d cycles", serves_done, serves_wanted, cycle);
      errors++;
    end
    $display("MEASURE heap_%0s rekeys_applied=%0d reheads=%0d dropped_locked=%0d swaps=%0d",
             test_name, rekeys_applied, reheads_seen, reheads_dropped, swaps_seen);
    if (heap_csr_rekeys != REKEY_COUNT_W'(rekeys_applied)) begin
      $display("TEST FAILED: %0d re-keys counted, %0d applied", heap_csr_rekeys, rekeys_applied);
      errors++;
    end
    if (test_name == "shaping") begin
      $display("MEASURE heap_shaping shaped_out=%0d returns=%0d rekeys=%0d moved=%0d", shaped_out,
               returns_sent, rekeys_sent, rekeys_moved);
      if ((shaped_out == 0) || (returns_sent == 0) || (rekeys_moved == 0) ||
          (rekeys_moved == rekeys_sent)) begin
        $display("TEST FAILED: shaping cases not all reached");
        errors++;
      end
    end
    // Children of one start are chosen with the bound's owner short of V,
    // and no transfer is started.
    if (test_name == "mass_blocked") begin
      $display("MEASURE heap_mass_blocked engine_transfers=%0d longest_record=%0d cycles",
               engine_transfers, latency_max);
      if (engine_transfers != 0) begin
        $display("TEST FAILED: the engine waited for %0d transfers", engine_transfers);
        errors++;
      end
    end
    // Mass eligibility costs at most two cycles per transferred child.
    if (test_name == "mass_worst") begin
      $display("MEASURE heap_mass_worst transfers=%0d cycles=%0d per_child=%0.2f", transfer_most,
               transfer_cycles,
               (transfer_most != 0) ? real'(transfer_cycles) / transfer_most : 0.0);
      if ((transfer_most == 0) || (transfer_cycles > 2 * longint'(transfer_most))) begin
        $display("TEST FAILED: mass eligibility took more than two cycles per transferred child");
        errors++;
      end
    end
    // The record that chooses among the mass is decided within the loop's
    // two cycles, as every record without a mass is.
    if (test_name == "mass_loop") begin
      $display("MEASURE heap_mass_loop moved=%0d record=%0d cycles", transfer_most,
               transfer_cycles);
      if ((transfer_most == 0) || (transfer_cycles > 2)) begin
        $display("TEST FAILED: the choice among a mass of two starts left the loop");
        errors++;
      end
    end
    if (test_name == "committed_waiting") begin
      $display("MEASURE heap_committed_waiting choices=%0d", waiting_over_excess);
      if (waiting_over_excess == 0) begin
        $display(
            "TEST FAILED: no waiting committed child was chosen over an eligible excess child");
        errors++;
      end
    end
    $display("MEASURE heap_%0s engine_transfers=%0d", test_name, engine_transfers);
    $display(
        "serves %0d records %0d (%0d with transfers) children %0d, turnaround mean %0.1f max %0d cycles",
        serves_done, records_seen, transfer_records, model_children,
        (latency_count != 0) ? real'(latency_sum) / latency_count : 0.0, latency_max);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
