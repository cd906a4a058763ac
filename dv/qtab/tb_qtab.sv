// =============================================================================
// tb_qtab.sv
// Queue-table testbench with its own reference model
// =============================================================================

module tb_qtab;
  import vhq_pkg::*;

  localparam int unsigned NUM_SUBS = 16;
  localparam int unsigned NUM_QUEUES = NUM_SUBS * CLASSES;
  localparam int unsigned RSP_LATENCY_MAX = 24;
  localparam int unsigned WATCHDOG_CYCLES = 300000;

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------

  typedef struct {
    string       name;
    int unsigned cycles;
    int unsigned active_subs;
    int unsigned active_classes;
    int unsigned enq_percent;
    int unsigned decide_percent;
    int unsigned deq_ready_percent;
    int unsigned event_ready_percent;
    int unsigned scrub_percent;
    int unsigned bad_length_percent;
    int unsigned range_percent;
    int unsigned lost_percent;
    int unsigned late_percent;
    int unsigned repeat_percent;
    int unsigned strip_percent;
    int unsigned foreign_percent;
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned timeout;
    int unsigned prefill;
    bit          reset_midway;
    bit          read_tables;
    bit          measure_rates;
    bit          overflow;
    bit          ram_errors;
    bit          cases;
    bit          full_hold;
    bit          tracker_hold;
    int unsigned fill_limit;
    int unsigned flood_cycles;
  } settings_t;

  settings_t cfg;

  // ---------------------------------------------------------------------------
  // Clock, reset and lanes
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic lane_event;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1.176 clk = !clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_event <= 1'b0;
    end else begin
      lane_event <= !lane_event;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------

  logic                        qtab_init_done;
  logic                        enq_valid;
  logic                        enq_ready;
  enq_t                        enq;
  logic                        rsp_valid;
  qm_rsp_t                     rsp;
  logic                        deq_valid;
  logic                        deq_ready;
  deq_cmd_t                    deq;
  logic                        decide_valid;
  logic                        decide_ready;
  decide_t                     decide;
  logic                        event_valid;
  logic                        event_ready;
  sub_event_t                  event_data;
  queue_ahead_t [ CLASSES-1:0] event_ahead;
  logic                        look_valid;
  look_fill_t                  look_fill;
  logic         [   LEN_W-1:0] reconcile_length;
  logic         [CYCLES_W-1:0] rsp_timeout_cycles;
  logic                        scrub_valid;
  logic                        scrub_ready;
  logic         [   SUB_W-1:0] scrub_row;
  logic                        ind_valid;
  ind_req_t                    ind_req;
  logic                        ind_rsp_valid;
  ind_rsp_t                    ind_rsp;
  logic                        errlog_valid;
  err_rec_t                    errlog_rec;
  logic         [        15:0] errlog_dropped;

  vhq_qtab #(
      .NUM_SUBS(NUM_SUBS)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lane_event            (lane_event),
      .init_done             (qtab_init_done),
      .qtab_init_done        (qtab_init_done),
      .enq_valid             (enq_valid),
      .enq_ready             (enq_ready),
      .enq                   (enq),
      .rsp_valid             (rsp_valid),
      .rsp                   (rsp),
      .deq_valid             (deq_valid),
      .deq_ready             (deq_ready),
      .deq                   (deq),
      .port_qtab_decide_valid(decide_valid),
      .port_qtab_decide_ready(decide_ready),
      .port_qtab_decide      (decide),
      .port_qtab_decide_armed(1'b0),
      .shaper_charge_ready   (1'b1),
      .qtab_csel_event_valid (event_valid),
      .qtab_csel_event_ready (event_ready),
      .qtab_csel_event       (event_data),
      .qtab_csel_ahead       (event_ahead),
      .qtab_csel_look_valid  (look_valid),
      .qtab_csel_look        (look_fill),
      .reconcile_length      (reconcile_length),
      .rsp_timeout_cycles    (rsp_timeout_cycles),
      .integ_qtab_scrub_valid(scrub_valid),
      .integ_qtab_scrub_ready(scrub_ready),
      .integ_qtab_scrub_row  (scrub_row),
      .csr_qtab_ind_valid    (ind_valid),
      .csr_qtab_ind          (ind_req),
      .qtab_csr_ind_valid    (ind_rsp_valid),
      .qtab_csr_ind          (ind_rsp),
      .qtab_errlog_valid     (errlog_valid),
      .qtab_errlog_rec       (errlog_rec),
      .qtab_errlog_dropped   (errlog_dropped)
  );

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------

  // frames of every queue in arrival order, with their true lengths
  int unsigned frame_length   [NUM_QUEUES] [      $];
  bit          frame_reconcile[NUM_QUEUES] [      $];
  int unsigned enqueued       [NUM_QUEUES];
  int unsigned decided        [NUM_QUEUES];
  int unsigned dequeued       [NUM_QUEUES];
  int unsigned in_flight      [NUM_QUEUES];
  int unsigned lost_open      [NUM_QUEUES];
  bit          open_frame     [NUM_QUEUES] [int unsigned];

  // what the class selector knows
  bit          known_valid    [  NUM_SUBS] [CLASSES];
  int unsigned known_length   [  NUM_SUBS] [CLASSES];
  bit          locked         [  NUM_SUBS];
  int          locked_class   [  NUM_SUBS];
  decide_t     pending_decide [         $];
  decide_t     served_expect  [  NUM_SUBS] [      $];
  bit          lone_marked    [NUM_QUEUES];
  int unsigned lone_seq       [NUM_QUEUES];
  int unsigned lone_marks;

  typedef struct {
    int unsigned due;
    qm_rsp_t     payload;
    bit          counted;
  } scheduled_t;

  scheduled_t                                     scheduled             [          $];
  scheduled_t                                     parked                [          $];
  scheduled_t                                     held                  [          $];
  bit                                             hold_responses        [ NUM_QUEUES];
  int unsigned                                    qm_ahead              [ NUM_QUEUES];
  int unsigned                                    activation_count      [ NUM_QUEUES];
  class_view_t                                    served_view           [   NUM_SUBS] [CLASSES];
  bit                                             log_served;
  int unsigned                                    log_sub;
  sub_look_t                                      served_log            [          $];
  deq_cmd_t                                       command_log           [          $];
  int unsigned                                    aliased;
  bit                                             rsp_should_match;
  bit          [                             1:0] match_valid;
  bit          [                             1:0] match_expected;

  // expected error counts
  int unsigned                                    expect_unmatched;
  int unsigned                                    expect_timeout;
  int unsigned                                    expect_length_invalid;
  int unsigned                                    expect_range;
  int unsigned                                    expect_overflow;
  int unsigned                                    expect_corrected;
  int unsigned                                    expect_uncorrected;
  logic        [$bits(err_cause_e)+4+QUEUE_W-1:0] ram_records           [          $];
  int unsigned                                    stripped;
  int unsigned                                    seen                  [err_cause_e];
  int unsigned                                    errors_found;

  // statistics
  int unsigned                                    enq_transfers;
  int unsigned                                    decide_transfers;
  int unsigned                                    deq_transfers;
  int unsigned                                    activations;
  int unsigned                                    collisions;
  int unsigned                                    fills;
  int unsigned                                    scrubs;
  int unsigned                                    turns_lent;
  int unsigned                                    decide_cycle          [          $];
  int unsigned                                    latency_deq_min;
  int unsigned                                    latency_deq_max;
  int unsigned                                    latency_event_min;
  int unsigned                                    latency_event_max;
  int unsigned                                    served_start          [   NUM_SUBS];
  bit                                             traffic_on;
  bit                                             model_reset;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic int unsigned chance(input int unsigned percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic int unsigned clamp(input int unsigned length);
    if (length < LEN_MIN) begin
      return LEN_MIN;
    end
    if (length > LEN_MAX) begin
      return LEN_MAX;
    end
    return length;
  endfunction

  // Commands of a queue not yet answered, from frame first on
  function automatic int unsigned open_from(input int unsigned queue, input int unsigned first);
    int unsigned total;
    bit          frames[int unsigned];
    total  = 0;
    frames = open_frame[queue];
    foreach (frames[frame]) begin
      total += int'(frame >= first);
    end
    return total;
  endfunction

  task automatic fail(input string message);
    errors_found++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Checks a length that the unit announced for the head of a queue.
  // Decisions of the queue made after the one a view belongs to are given in
  // later, because the view shows the queue as it stood at its own decision.
  task automatic check_head(input int unsigned queue, input int unsigned length, input string where,
                            input int unsigned later = 0);
    int unsigned index;
    index = decided[queue] - later;
    if (index >= enqueued[queue]) begin
      fail($sformatf(
           "%s: queue %0d announced a head beyond its %0d frames", where, queue, enqueued[queue]));
      return;
    end
    if (length == clamp(frame_length[queue][index])) begin
      return;
    end
    if (frame_reconcile[queue][index] && (length == reconcile_length)) begin
      return;
    end
    fail($sformatf(
         "%s: queue %0d frame %0d length %0d, model %0d",
         where,
         queue,
         index,
         length,
         clamp(
             frame_length[queue][index]
         )
         ));
  endtask

  function automatic void clear_model();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      frame_length[queue].delete();
      frame_reconcile[queue].delete();
      open_frame[queue].delete();
      enqueued[queue]  = 0;
      decided[queue]   = 0;
      dequeued[queue]  = 0;
      in_flight[queue] = 0;
      lost_open[queue] = 0;
    end
    lone_marked = '{default: 1'b0};
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      locked[sub] = 1'b0;
      served_expect[sub].delete();
      for (int cls = 0; cls < CLASSES; cls++) begin
        known_valid[sub][cls] = 1'b0;
      end
    end
    pending_decide.delete();
    scheduled.delete();
    parked.delete();
    held.delete();
    decide_cycle.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Settings per test
  // ---------------------------------------------------------------------------

  task automatic choose_settings();
    string name;
    if (!$value$plusargs("test=%s", name)) begin
      name = "basic";
    end
    cfg = '{
        name: name,
        cycles: 6000,
        active_subs: NUM_SUBS,
        active_classes: CLASSES,
        enq_percent: 45,
        decide_percent: 80,
        deq_ready_percent: 85,
        event_ready_percent: 85,
        scrub_percent: 30,
        bad_length_percent: 0,
        range_percent: 0,
        lost_percent: 0,
        late_percent: 0,
        repeat_percent: 0,
        strip_percent: 0,
        foreign_percent: 0,
        latency_min: 1,
        latency_max: RSP_LATENCY_MAX,
        timeout: RSP_TIMEOUT_RESET,
        prefill: 0,
        reset_midway: 1'b0,
        read_tables: 1'b0,
        measure_rates: 1'b0,
        overflow: 1'b0,
        ram_errors: 1'b0,
        cases: 1'b0,
        full_hold: 1'b0,
        tracker_hold: 1'b0,
        fill_limit: 0,
        flood_cycles: 0
    };
    case (name)
      "basic": begin
        cfg.bad_length_percent = 3;
        cfg.range_percent = 2;
        cfg.read_tables = 1'b1;
      end
      "collide": begin
        cfg.active_subs = 2;
        cfg.active_classes = 1;
        cfg.enq_percent = 22;
        cfg.decide_percent = 100;
        cfg.latency_max = 6;
        cfg.deq_ready_percent = 70;
        cfg.event_ready_percent = 70;
      end
      "faults": begin
        cfg.active_subs = 4;
        cfg.lost_percent = 3;
        cfg.late_percent = 3;
        cfg.repeat_percent = 4;
        cfg.strip_percent = 4;
        cfg.foreign_percent = 3;
        cfg.bad_length_percent = 3;
        cfg.latency_min = 8;
        cfg.timeout = 160;
        cfg.cycles = 8000;
      end
      "dr06_late_response": begin
        cfg.active_subs = 1;
        cfg.active_classes = 1;
        cfg.enq_percent = 10;
        cfg.late_percent = 10;
        cfg.repeat_percent = 10;
        cfg.latency_min = 12;
        cfg.timeout = 120;
        cfg.cycles = 6000;
      end
      "dr11_full_rate": begin
        cfg.enq_percent = 100;
        cfg.decide_percent = 100;
        cfg.deq_ready_percent = 100;
        cfg.event_ready_percent = 100;
        cfg.scrub_percent = 100;
        cfg.prefill = 12;
        cfg.cycles = 3000;
        cfg.measure_rates = 1'b1;
      end
      "protocol_cases": begin
        cfg.cases = 1'b1;
        cfg.enq_percent = 0;
        cfg.decide_percent = 0;
        cfg.scrub_percent = 0;
        cfg.deq_ready_percent = 100;
        cfg.event_ready_percent = 100;
        cfg.latency_max = 6;
      end
      "full_queue_hold": begin
        cfg.full_hold = 1'b1;
        cfg.enq_percent = 100;
        cfg.decide_percent = 100;
        cfg.deq_ready_percent = 100;
        cfg.event_ready_percent = 100;
        cfg.scrub_percent = 0;
        cfg.timeout = 4000;
        cfg.cycles = 1000;
      end
      "full_tracker_hold": begin
        cfg.tracker_hold = 1'b1;
        cfg.enq_percent = 0;
        cfg.decide_percent = 0;
        cfg.scrub_percent = 0;
        cfg.deq_ready_percent = 100;
        cfg.event_ready_percent = 100;
        cfg.latency_max = 6;
        cfg.timeout = 8000;
      end
      "fill_order": begin
        cfg.enq_percent = 100;
        cfg.decide_percent = 100;
        cfg.deq_ready_percent = 100;
        cfg.event_ready_percent = 100;
        cfg.scrub_percent = 100;
        cfg.prefill = 12;
        cfg.cycles = 6000;
        cfg.fill_limit = 200;
      end
      "errlog_flood": begin
        cfg.enq_percent = 100;
        cfg.range_percent = 100;
        cfg.decide_percent = 0;
        cfg.scrub_percent = 0;
        cfg.flood_cycles = 140000;
      end
      "ram_errors": begin
        cfg.ram_errors = 1'b1;
        cfg.cycles = 2000;
      end
      "count_overflow": begin
        cfg.overflow = 1'b1;
        cfg.cycles   = 400;
      end
      "reset": begin
        cfg.reset_midway = 1'b1;
        cfg.cycles = 6000;
      end
      default: begin
        $fatal(1, "unknown test %s", name);
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Error log monitor
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    if (rst_n && errlog_valid) begin
      if (errlog_rec.source != SRC_QTAB) begin
        fail("error record with a foreign source");
      end
      seen[errlog_rec.cause] = seen.exists(errlog_rec.cause) ? seen[errlog_rec.cause] + 1 : 1;
      if ((errlog_rec.cause == ERR_RAM_CORRECTED) || (errlog_rec.cause == ERR_RAM_UNCORRECTED)) begin
        ram_records.push_back({errlog_rec.cause, errlog_rec.ram, errlog_rec.index});
      end
      if (errlog_rec.cause == ERR_RSP_TIMEOUT) begin
        if ((32'(errlog_rec.index) >= NUM_QUEUES) || (lost_open[errlog_rec.index] == 0)) begin
          fail($sformatf("time-out on queue %0d without a lost response", errlog_rec.index));
        end else begin
          lost_open[errlog_rec.index]--;
          in_flight[errlog_rec.index]--;
        end
      end
    end
  end

  // A response is matched exactly when it is the first answer to a command
  // still outstanding, two cycles after it arrives.
  always @(negedge clk) begin
    if (rst_n && match_valid[1] && (u_dut.rsp_matched != match_expected[1])) begin
      fail($sformatf("response match %0d, expected %0d", u_dut.rsp_matched, match_expected[1]));
    end
    match_valid = {match_valid[0], rsp_valid && rst_n && qtab_init_done};
    match_expected = {match_expected[0], rsp_should_match};
    if (!rst_n) begin
      match_valid = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Class selector and decision driver
  // ---------------------------------------------------------------------------

  sub_event_t                 event_sample;
  queue_ahead_t [CLASSES-1:0] ahead_sample;
  deq_cmd_t                   deq_sample;

  // Checks the look-ahead of one queue: the frame number of its head, the
  // count in flight and every frame given behind the head.
  task automatic check_ahead(input int unsigned queue, input queue_ahead_t ahead,
                             input string where, input int unsigned later = 0);
    int unsigned head;
    int unsigned frame;
    int unsigned want;
    int unsigned want_reconcile;
    head = decided[queue] - later;
    if (ahead.head_seq != SLOT_W'(head)) begin
      fail($sformatf(
           "%s: queue %0d head frame %0d mod 4, model %0d", where, queue, ahead.head_seq, head));
    end
    if (ahead.inflight > INFLIGHT_W'(INFLIGHT_PER_QUEUE)) begin
      fail($sformatf("%s: queue %0d with %0d dequeues in flight", where, queue, ahead.inflight));
    end
    for (int i = 0; i < AHEAD_FRAMES; i++) begin
      frame = head + 1 + i;
      if (!ahead.ahead[i].valid) begin
        continue;
      end
      if (frame >= enqueued[queue]) begin
        fail($sformatf("%s: queue %0d gives frame %0d of %0d", where, queue, frame, enqueued[queue]
             ));
        continue;
      end
      want = clamp(frame_length[queue][frame]);
      want_reconcile = clamp(reconcile_length);
      if (!((ahead.ahead[i].length == LEN_W'(want)) ||
            (frame_reconcile[queue][frame] && (ahead.ahead[i].length == LEN_W'(want_reconcile)))))
      begin
        fail($sformatf(
             "%s: queue %0d frame %0d length %0d, model %0d",
             where,
             queue,
             frame,
             ahead.ahead[i].length,
             want
             ));
      end
    end
  endtask

  task automatic take_event();
    int unsigned sub;
    int unsigned cls;
    int unsigned queue;
    sub = event_sample.decide.sub;
    if (sub >= NUM_SUBS) begin
      fail("event for a subscriber beyond the build");
      return;
    end
    if (event_sample.kind == SUB_EV_ACTIVATE) begin
      cls   = event_sample.decide.cls;
      queue = sub * CLASSES + cls;
      activations++;
      activation_count[queue]++;
      if (known_valid[sub][cls]) begin
        fail($sformatf("activation of queue %0d that is already announced", queue));
      end
      // The model counts a dequeue from its command to its response, which
      // is never longer than the unit holds it. A time-out is counted only
      // when its error record arrives, so queues with one are left out.
      if (skip_queue[queue] ||
          ((in_flight[queue] >= INFLIGHT_PER_QUEUE) && (lost_open[queue] == 0))) begin
        fail($sformatf("activation of queue %0d with four dequeues in flight", queue));
      end
      if (locked[sub] && (locked_class[sub] == int'(cls))) begin
        fail($sformatf("activation of queue %0d before its served record", queue));
      end
      if (!event_sample.view[cls].head_valid ||
          (event_sample.view[cls].head_length != event_sample.decide.length)) begin
        fail("activation view does not carry its head");
      end
      check_head(queue, event_sample.decide.length, "activation");
      check_ahead(queue, ahead_sample[cls], "activation");
      if (lone_marked[queue]) begin
        if (ahead_sample[cls].head_seq != SLOT_W'(lone_seq[queue])) begin
          fail($sformatf("activation of queue %0d names another frame than its lone mark", queue));
        end
        lone_marked[queue] = 1'b0;
      end
      known_valid[sub][cls]  = 1'b1;
      known_length[sub][cls] = event_sample.decide.length;
    end else if (event_sample.kind == SUB_EV_SERVED) begin
      int unsigned later[CLASSES];
      int unsigned counted;
      if (!locked[sub] || (served_expect[sub].size() == 0)) begin
        fail($sformatf("served record for idle subscriber %0d", sub));
        return;
      end
      if (event_sample.decide != served_expect[sub].pop_front()) begin
        fail("served record does not carry its decision");
      end
      if (log_served && (sub == log_sub)) begin
        served_log.push_back('{base: event_sample, ahead: ahead_sample});
      end
      foreach (later[k]) begin
        later[k] = 0;
      end
      for (int item = 0; item < served_expect[sub].size(); item++) begin
        later[served_expect[sub][item].cls]++;
      end
      for (int k = 0; k < CLASSES; k++) begin
        queue   = sub * CLASSES + k;
        counted = in_flight[queue] - open_from(queue, decided[queue] - later[k]);
        if (event_sample.view[k].head_valid && !event_sample.view[k].backlogged) begin
          fail("view has a head on an idle queue");
        end
        if (event_sample.view[k].head_valid) begin
          check_head(queue, event_sample.view[k].head_length, "view", later[k]);
        end
        check_ahead(queue, ahead_sample[k], "view", later[k]);
        if ((k == int'(event_sample.decide.cls)) && (ahead_sample[k].inflight == '0)) begin
          fail($sformatf("view of queue %0d without its own dequeue in flight", queue));
        end
        if ((cfg.fill_limit != 0) && event_sample.view[k].backlogged &&
            !event_sample.view[k].head_valid && (in_flight[queue] < INFLIGHT_PER_QUEUE) &&
            delivered.exists(
                {32'(queue), decided[queue]}
            ) && (cycle > delivered[{32'(queue), decided[queue]}] + cfg.fill_limit)) begin
          fail($sformatf(
               "queue %0d frame %0d: length returned at cycle %0d still not in the view",
               queue,
               decided[queue],
               delivered[{
                 32'(queue), decided[queue]
               }]
               ));
        end
        if ((skip_queue[queue] || ((counted >= INFLIGHT_PER_QUEUE) && (lost_open[queue] == 0))) &&
            event_sample.view[k].head_valid) begin
          fail($sformatf("queue %0d announced with four dequeues in flight", queue));
        end
        served_view[sub][k]  = event_sample.view[k];
        known_valid[sub][k]  = event_sample.view[k].head_valid;
        known_length[sub][k] = event_sample.view[k].head_length;
      end
      locked[sub] = (served_expect[sub].size() != 0);
      if (cycle - served_start[sub] < latency_event_min) begin
        latency_event_min = cycle - served_start[sub];
      end
      if (cycle - served_start[sub] > latency_event_max) begin
        latency_event_max = cycle - served_start[sub];
      end
    end else begin
      fail($sformatf("event of an unknown kind %p", event_sample));
    end
  endtask

  task automatic offer_decision();
    int unsigned start;
    int unsigned sub;
    int unsigned cls;
    bit          found;
    found = 1'b0;
    start = $urandom_range(cfg.active_subs - 1);
    for (int step = 0; step < cfg.active_subs && !found; step++) begin
      sub = (start + step) % cfg.active_subs;
      if (!locked[sub]) begin
        int unsigned first;
        first = $urandom_range(CLASSES - 1);
        for (int k = 0; k < CLASSES && !found; k++) begin
          cls = (first + k) % CLASSES;
          if (known_valid[sub][cls]) begin
            found = 1'b1;
          end
        end
      end
    end
    if (!found) begin
      return;
    end
    decide_valid = 1'b1;
    decide = '{
        group: GROUP_W'($urandom),
        port: PORT_W'($urandom),
        sub: SUB_W'(sub),
        cls: CLASS_W'(cls),
        length: LEN_W'(known_length[sub][cls]),
        tier: tier_e'($urandom_range(1)),
        cfg_bank: 1'($urandom)
    };
  endtask

  task automatic decision_taken();
    int unsigned sub;
    int unsigned queue;
    sub   = decide.sub;
    queue = sub * CLASSES + decide.cls;
    if (decided[queue] >= enqueued[queue]) begin
      fail($sformatf("decision on queue %0d beyond its frames", queue));
    end
    decided[queue]++;
    locked[sub] = 1'b1;
    locked_class[sub] = decide.cls;
    known_valid[sub][decide.cls] = 1'b0;
    served_expect[sub].push_back(decide);
    served_start[sub] = cycle;
    pending_decide.push_back(decide);
    decide_cycle.push_back(cycle);
    decide_transfers++;
  endtask

  // ---------------------------------------------------------------------------
  // Queue manager
  // ---------------------------------------------------------------------------

  // returned lengths and held queues
  int unsigned frame_of_tag[int unsigned];
  int unsigned delivered   [longint unsigned];
  bit          skip_queue  [NUM_QUEUES];

  task automatic schedule(input int unsigned delay, input qm_rsp_t payload);
    scheduled.push_back('{due: cycle + delay, payload: payload, counted: 1'b0});
  endtask

  task automatic command_taken();
    decide_t     expected;
    int unsigned queue;
    int unsigned index;
    int unsigned delay;
    qm_rsp_t     answer;
    int unsigned fate;
    queue = deq_sample.queue;
    deq_transfers++;
    if (pending_decide.size() == 0) begin
      fail("dequeue command without a decision");
      return;
    end
    expected = pending_decide.pop_front();
    if ((deq_sample.queue != {expected.sub, expected.cls}) || (deq_sample.port != expected.port)) begin
      fail($sformatf(
           "dequeue command %0d/%0d, decision %0d/%0d",
           deq_sample.queue,
           deq_sample.port,
           {
             expected.sub, expected.cls
           },
           expected.port
           ));
    end
    begin
      int unsigned latency;
      latency = cycle - decide_cycle.pop_front();
      if (latency < latency_deq_min) latency_deq_min = latency;
      if (latency > latency_deq_max) latency_deq_max = latency;
    end
    if (queue >= NUM_QUEUES) begin
      fail("dequeue command beyond the build");
      return;
    end
    if (dequeued[queue] >= enqueued[queue]) begin
      fail($sformatf("queue %0d dequeued more frames than it holds", queue));
      return;
    end
    if (in_flight[queue] >= INFLIGHT_PER_QUEUE) begin
      fail($sformatf("fifth dequeue in flight on queue %0d", queue));
    end
    command_log.push_back(deq_sample);
    index = dequeued[queue];
    open_frame[queue][index] = 1'b1;
    frame_of_tag[32'({deq_sample.queue, deq_sample.tag})] = index + HEAD_SLOTS;
    extend(queue, index + HEAD_SLOTS + 1);
    dequeued[queue]++;
    in_flight[queue]++;
    answer = '{
        queue: deq_sample.queue,
        tag: deq_sample.tag,
        length_valid: (index + HEAD_SLOTS < enqueued[queue] + qm_ahead[queue]),
        length: '0
    };
    if (answer.length_valid) begin
      answer.length = LEN_W'(frame_length[queue][index+HEAD_SLOTS]);
    end
    delay = $urandom_range(cfg.latency_max, cfg.latency_min);
    for (int item = 0; item < parked.size(); item++) begin
      if ((parked[item].payload.queue == deq_sample.queue) && (cycle >= parked[item].due) &&
          (parked[item].payload.tag.index == deq_sample.tag.index) &&
          (parked[item].payload.tag.gen != deq_sample.tag.gen)) begin
        aliased++;
        schedule(1, parked[item].payload);
        parked.delete(item);
        if (delay < 3) begin
          delay = 3;
        end
        break;
      end
    end

    // fault choice
    fate = $urandom_range(99);
    if (fate < cfg.lost_percent) begin
      lost_open[queue]++;
      expect_timeout++;
      frame_reconcile[queue][index+HEAD_SLOTS] = 1'b1;
    end else if (fate < cfg.lost_percent + cfg.late_percent) begin
      lost_open[queue]++;
      expect_timeout++;
      expect_unmatched++;
      frame_reconcile[queue][index+HEAD_SLOTS] = 1'b1;
      // Half come back while the entry is fenced. The others are parked until
      // their tracker index is reused once by a command of the same queue. A
      // second reuse would bring the generation bit back, which one bit cannot
      // tell apart.
      if (chance(50) != 0) begin
        schedule(cfg.timeout + 40 + $urandom_range(20), answer);
      end else begin
        parked.push_back('{due: cycle + 2 * cfg.timeout + 40, payload: answer, counted: 1'b0});
      end
    end else begin
      if (fate < cfg.lost_percent + cfg.late_percent + cfg.strip_percent) begin
        if (answer.length_valid) begin
          stripped++;
          frame_reconcile[queue][index+HEAD_SLOTS] = 1'b1;
        end
        answer.length_valid = 1'b0;
        answer.length = '0;
      end
      if (hold_responses[queue]) begin
        held.push_back('{due: cycle, payload: answer, counted: 1'b1});
      end else begin
        schedule(delay, answer);
        scheduled[$].counted = 1'b1;
      end
      if (chance(cfg.repeat_percent) != 0) begin
        expect_unmatched++;
        schedule(delay + $urandom_range(8, 1), answer);
      end
      if (chance(cfg.foreign_percent) != 0) begin
        qm_rsp_t foreign;
        foreign = answer;
        foreign.queue = foreign.queue ^ QUEUE_W'(1);
        expect_unmatched++;
        schedule(delay > 1 ? delay - 1 : delay + 1, foreign);
      end
    end
  endtask

  // Grows the frame lists so that a reconcile flag can be set ahead.
  task automatic extend(input int unsigned queue, input int unsigned size);
    while (frame_length[queue].size() < size) begin
      frame_length[queue].push_back(0);
      frame_reconcile[queue].push_back(1'b0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Enqueue driver
  // ---------------------------------------------------------------------------

  task automatic offer_enqueue();
    int unsigned sub;
    int unsigned cls;
    int unsigned length;
    logic [QUEUE_W-1:0] queue;
    sub   = $urandom_range(cfg.active_subs - 1);
    cls   = $urandom_range(cfg.active_classes - 1);
    queue = QUEUE_W'(sub * CLASSES + cls);
    if (chance(cfg.range_percent) != 0) begin
      queue = QUEUE_W'($urandom_range((1 << QUEUE_W) - 1, NUM_QUEUES));
    end
    case ($urandom_range(
        3
    ))
      0: length = LEN_MIN;
      1: length = $urandom_range(1518, LEN_MIN);
      default: length = $urandom_range(LEN_MAX, LEN_MIN);
    endcase
    if (chance(cfg.bad_length_percent) != 0) begin
      length = chance(50) ? $urandom_range(LEN_MIN - 1) :
          $urandom_range((1 << LEN_W) - 1, LEN_MAX + 1);
    end
    enq_valid = 1'b1;
    enq = '{queue: queue, length: LEN_W'(length)};
  endtask

  task automatic enqueue_taken();
    int unsigned queue;
    queue = enq.queue;
    enq_transfers++;
    if (queue >= NUM_QUEUES) begin
      expect_range++;
      return;
    end
    if ((enq.length < LEN_MIN) || (enq.length > LEN_MAX)) begin
      expect_length_invalid++;
    end
    if (enqueued[queue] - decided[queue] == (1 << PKTS_W) - 1) begin
      expect_overflow++;
      return;
    end
    extend(queue, enqueued[queue] + 1);
    frame_length[queue][enqueued[queue]] = enq.length;
    enqueued[queue]++;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  // Transfers are sampled at the falling edge. After the rising edge the
  // model takes them in the order event, command, decision, enqueue, and the
  // next inputs are driven.
  task automatic step();
    bit enq_done;
    bit decide_done;
    bit deq_done;
    bit event_done;
    bit rsp_now;
    bit scrub_done;
    qm_rsp_t rsp_now_payload;
    @(negedge clk);
    enq_done        = enq_valid && enq_ready;
    decide_done     = decide_valid && decide_ready;
    deq_done        = deq_valid && deq_ready;
    event_done      = event_valid && event_ready;
    event_sample    = event_data;
    ahead_sample    = event_ahead;
    deq_sample      = deq;
    rsp_now         = rsp_valid;
    rsp_now_payload = rsp;
    if (rsp_now && decide_done && enq_done &&
        (rsp_now_payload.queue == {decide.sub, decide.cls}) &&
        (enq.queue == rsp_now_payload.queue)) begin
      collisions++;
    end
    scrub_done = scrub_valid && scrub_ready;
    if (scrub_done) begin
      scrubs++;
    end
    if (qtab_init_done) begin
      fills += int'(u_dut.u_event.enq_fill_write) + int'(u_dut.fill_wr_any);
    end
    @(posedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
    end
    #0.2;

    if (event_done) begin
      take_event();
    end
    if (deq_done) begin
      command_taken();
    end
    if (decide_done) begin
      decision_taken();
    end
    if (enq_done) begin
      enqueue_taken();
    end

    // next inputs
    // A parked response whose index was not reused in time is never sent,
    // because a second reuse could bring its generation back.
    for (int item = 0; item < parked.size(); item++) begin
      if (cycle > parked[item].due + 1500) begin
        expect_unmatched--;
        parked.delete(item);
        break;
      end
    end
    rsp_valid = 1'b0;
    for (int index = 0; index < scheduled.size(); index++) begin
      if (scheduled[index].due <= cycle) begin
        rsp_valid = 1'b1;
        rsp = scheduled[index].payload;
        rsp_should_match = scheduled[index].counted;
        if (scheduled[index].counted) begin
          in_flight[rsp.queue]--;
          if (frame_of_tag.exists(32'({rsp.queue, rsp.tag}))) begin
            delivered[{32'(rsp.queue), frame_of_tag[32'({rsp.queue, rsp.tag})]}] = cycle;
            open_frame[rsp.queue].delete(frame_of_tag[32'({rsp.queue, rsp.tag})] - HEAD_SLOTS);
          end
        end
        scheduled.delete(index);
        break;
      end
    end
    if (enq_done) begin
      enq_valid = 1'b0;
    end
    if (decide_done) begin
      decide_valid = 1'b0;
    end
    if (traffic_on && !enq_valid && (chance(cfg.enq_percent) != 0)) begin
      offer_enqueue();
    end
    if (traffic_on && !decide_valid && (chance(cfg.decide_percent) != 0)) begin
      offer_decision();
    end
    deq_ready   = chance(cfg.deq_ready_percent);
    event_ready = chance(cfg.event_ready_percent);
    if (!scrub_valid || scrub_done) begin
      scrub_valid = chance(cfg.scrub_percent);
      scrub_row   = SUB_W'($urandom_range(NUM_SUBS - 1));
    end
  endtask

  task automatic idle_inputs();
    enq_valid    = 1'b0;
    enq          = '0;
    rsp_valid    = 1'b0;
    rsp          = '0;
    decide_valid = 1'b0;
    decide       = '0;
    deq_ready    = 1'b0;
    event_ready  = 1'b0;
    scrub_valid  = 1'b0;
    scrub_row    = '0;
    ind_valid    = 1'b0;
    ind_req      = '0;
  endtask

  task automatic wait_init();
    while (!qtab_init_done) begin
      step();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Indirect reads
  // ---------------------------------------------------------------------------

  task automatic read_table(input table_e table_id, input int unsigned row, output ind_rsp_t data);
    int unsigned waited;
    @(posedge clk);
    #0.2;
    ind_valid = 1'b1;
    ind_req   = '{table_id: table_id, row: IND_ROW_W'(row), write: 1'b0, data: '0};
    @(posedge clk);
    #0.2;
    ind_valid = 1'b0;
    waited = 0;
    while (!ind_rsp_valid) begin
      @(posedge clk);
      #0.2;
      waited++;
      if (waited > 100) begin
        fail("indirect read got no answer");
        return;
      end
    end
    data = ind_rsp;
  endtask

  // Compares the stored rows with the model while no traffic moves.
  task automatic check_tables();
    ind_rsp_t      answer;
    queue_counts_t counts [CLASSES];
    for (int sub = 0; sub < int'(cfg.active_subs); sub++) begin
      read_table(TBL_COUNTS, sub, answer);
      for (int k = 0; k < CLASSES; k++) begin
        int unsigned queue;
        int unsigned bytes;
        queue = sub * CLASSES + k;
        counts[k] = answer.data[k*$bits(queue_counts_t)+:$bits(queue_counts_t)];
        bytes = 0;
        for (int index = int'(decided[queue]); index < int'(enqueued[queue]); index++) begin
          bytes += frame_length[queue][index];
        end
        if ((counts[k].packets != PKTS_W'(enqueued[queue] - decided[queue])) ||
            (counts[k].bytes != BYTES_W'(bytes)) ||
            (counts[k].head_seq != SLOT_W'(decided[queue]))) begin
          fail($sformatf(
               "counts of queue %0d: %0d/%0d/%0d, model %0d/%0d/%0d",
               queue,
               counts[k].packets,
               counts[k].bytes,
               counts[k].head_seq,
               enqueued[queue] - decided[queue],
               bytes,
               decided[queue] % 4
               ));
        end
      end
      read_table(TBL_BACKLOG, sub / CLASSES, answer);
      begin
        bit any;
        any = 1'b0;
        for (int k = 0; k < CLASSES; k++) begin
          any |= (enqueued[sub*CLASSES+k] != decided[sub*CLASSES+k]);
        end
        if (answer.data[sub%CLASSES] != any) begin
          fail($sformatf("backlog bit of subscriber %0d", sub));
        end
      end
    end
    read_table(TBL_TRACKER, 3, answer);
    if (answer.error || answer.data[$bits(tracker_entry_t)-1]) begin
      fail("idle tracker entry reads as valid");
    end
    read_table(TBL_GROUP_CFG, 0, answer);
    if (!answer.error) begin
      fail("foreign table read without an error");
    end
    read_table(TBL_COUNTS, NUM_SUBS, answer);
    if (!answer.error) begin
      fail("row beyond the build read without an error");
    end
  endtask

  // Stops new traffic and waits until every frame has left.
  task automatic drain(input int unsigned limit);
    int unsigned waited;
    bit busy;
    traffic_on = 1'b0;
    waited = 0;
    do begin
      step();
      waited++;
      busy = enq_valid || decide_valid || (scheduled.size() != 0) || (parked.size() != 0) ||
          (held.size() != 0) ||
          (pending_decide.size() != 0);
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        busy |= (decided[queue] != enqueued[queue]) || (in_flight[queue] != 0);
      end
      for (int sub = 0; sub < NUM_SUBS; sub++) begin
        busy |= locked[sub];
      end
      // keep deciding what is announced
      if (!decide_valid && (chance(cfg.decide_percent) != 0)) begin
        offer_decision();
      end
    end while (busy && waited < limit);
    if (busy) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if ((decided[queue] != enqueued[queue]) || (in_flight[queue] != 0)) begin
          fail($sformatf(
               "queue %0d stuck: %0d enqueued, %0d decided, %0d in flight",
               queue,
               enqueued[queue],
               decided[queue],
               in_flight[queue]
               ));
        end
      end
      fail("traffic did not drain");
    end
    repeat (8) step();
  endtask

  // ---------------------------------------------------------------------------
  // Rates
  // ---------------------------------------------------------------------------

  task automatic measure_rates();
    int unsigned enq_start;
    int unsigned decide_start;
    int unsigned fill_start;
    int unsigned scrub_start;
    int unsigned window;
    real         enq_rate;
    real         decide_rate;
    real         fill_rate;
    real         scrub_rate;
    real         target;
    window = cfg.cycles;
    repeat (200) step();
    enq_start = enq_transfers;
    decide_start = decide_transfers;
    fill_start = fills;
    scrub_start = scrubs;
    latency_deq_min = '1;
    latency_deq_max = 0;
    latency_event_min = '1;
    latency_event_max = 0;
    repeat (window) step();
    enq_rate = real'(enq_transfers - enq_start) / real'(window);
    decide_rate = real'(decide_transfers - decide_start) / real'(window);
    fill_rate = real'(fills - fill_start) / real'(window);
    scrub_rate = real'(scrubs - scrub_start) / real'(window);
    $display("MEASURE enqueue_per_cycle %0.4f", enq_rate);
    $display("MEASURE decision_per_cycle %0.4f", decide_rate);
    $display("MEASURE fill_per_cycle %0.4f", fill_rate);
    $display("MEASURE scrub_per_cycle %0.4f", scrub_rate);
    $display("MEASURE decision_to_deq_cycles_min %0d", latency_deq_min);
    $display("MEASURE decision_to_deq_cycles_max %0d", latency_deq_max);
    $display("MEASURE decision_to_event_cycles_min %0d", latency_event_min);
    $display("MEASURE decision_to_event_cycles_max %0d", latency_event_max);
    // one per two cycles, less one event slot in eight for the scrubber
    target = 0.5 * 7.0 / 8.0 - 0.005;
    if (enq_rate < target) fail($sformatf("enqueue rate %0.4f below %0.4f", enq_rate, target));
    if (fill_rate < target) fail($sformatf("fill rate %0.4f below %0.4f", fill_rate, target));
    if (decide_rate < target) begin
      fail($sformatf("decision rate %0.4f below %0.4f", decide_rate, target));
    end
    if (scrub_rate < 0.5 / 8.0 - 0.005) fail("scrub share not kept");
  endtask

  // Fills every active queue before the measurement.
  task automatic prefill();
    int unsigned saved;
    saved = cfg.decide_percent;
    cfg.decide_percent = 0;
    for (int round = 0; round < int'(cfg.prefill); round++) begin
      for (int queue = 0; queue < int'(cfg.active_subs * CLASSES); queue++) begin
        enq_valid = 1'b1;
        enq = '{queue: QUEUE_W'(queue), length: LEN_W'($urandom_range(LEN_MAX, LEN_MIN))};
        do begin
          step();
        end while (enq_valid);
      end
    end
    cfg.decide_percent = saved;
  endtask


  // ---------------------------------------------------------------------------
  // Protocol cases
  // ---------------------------------------------------------------------------

  // Event-lane cycle slot is the scrubber's when its phase comes to seven.
  function automatic bit slot_free(input int unsigned slot);
    int unsigned events;
    events = (slot - cycle) / 2;
    return ((int'(u_dut.event_phase_q) + events) % 8) != 7;
  endfunction

  task automatic wait_announced(input int unsigned queue);
    int unsigned waited;
    waited = 0;
    while (!known_valid[queue/CLASSES][queue%CLASSES] || locked[queue/CLASSES]) begin
      step();
      waited++;
      if (waited > 400) begin
        fail($sformatf("queue %0d not announced", queue));
        return;
      end
    end
  endtask

  task automatic wait_idle(input int unsigned sub);
    int unsigned waited;
    waited = 0;
    while (locked[sub] || decide_valid) begin
      step();
      waited++;
      if (waited > 400) begin
        fail($sformatf("subscriber %0d stays locked", sub));
        return;
      end
    end
  endtask

  task automatic put_enqueue(input int unsigned queue, input int unsigned length);
    if (enq_valid) begin
      fail("case enqueue while another waits");
    end
    enq_valid = 1'b1;
    enq = '{queue: QUEUE_W'(queue), length: LEN_W'(length)};
  endtask

  task automatic put_decision(input int unsigned queue);
    int unsigned sub;
    int unsigned cls;
    sub = queue / CLASSES;
    cls = queue % CLASSES;
    if (!known_valid[sub][cls] || locked[sub] || decide_valid) begin
      fail($sformatf("case decision on queue %0d that is not announced", queue));
      return;
    end
    decide_valid = 1'b1;
    decide = '{
        group: '0,
        port: PORT_W'(queue),
        sub: SUB_W'(sub),
        cls: CLASS_W'(cls),
        length: LEN_W'(known_length[sub][cls]),
        tier: TIER_COMMITTED,
        cfg_bank: 1'b0
    };
  endtask

  // Enqueues one frame at a time and waits until the last one has reached
  // the counts.
  task automatic enqueue_frames(input int unsigned queue, input int unsigned frames);
    for (int frame = 0; frame < int'(frames); frame++) begin
      put_enqueue(queue, $urandom_range(LEN_MAX, LEN_MIN));
      do begin
        step();
      end while (enq_valid);
    end
    repeat (8) step();
  endtask

  // Serves every announced queue until all traffic has left.
  task automatic settle();
    cfg.decide_percent = 100;
    drain(4 * cfg.timeout + 6000);
    cfg.decide_percent = 0;
  endtask

  // Places a decision read in a decision-lane cycle d and enqueue reads at
  // d + offset, each in an event slot the scrubber does not own.
  task automatic collide(input int decide_queue, input int offsets[$],
                         input int unsigned queues[$]);
    int unsigned d;
    int unsigned last;
    bit          ok;
    d = cycle + 8;
    if ((lane_event ^ 1'((d - cycle) % 2)) != 1'b0) begin
      d++;
    end
    do begin
      ok = 1'b1;
      foreach (offsets[item]) begin
        ok &= slot_free(d + offsets[item]);
      end
      if (!ok) begin
        d += 2;
      end
    end while (!ok);
    last = d + 1;
    foreach (offsets[item]) begin
      if (d + offsets[item] > last) begin
        last = d + offsets[item];
      end
    end
    while (cycle < last) begin
      if ((decide_queue >= 0) && (cycle == d - 1)) begin
        put_decision(decide_queue);
      end
      foreach (offsets[item]) begin
        if (cycle == d + offsets[item] - 1) begin
          put_enqueue(queues[item], $urandom_range(LEN_MAX, LEN_MIN));
        end
      end
      step();
      if ((decide_queue >= 0) && (cycle == d) && decide_valid) begin
        fail("case decision not taken in its cycle");
      end
    end
  endtask

  task automatic run_protocol_cases();
    int unsigned earlier;
    int unsigned released;
    scheduled_t  late;
    traffic_on = 1'b0;

    // 4.1 decision write during an enqueue
    for (int shift = -2; shift <= 2; shift += 2) begin
      enqueue_frames(0, 1);
      wait_announced(0);
      collide(0, {-1 + shift, 1 + shift}, {0, 0});
      settle();
    end
    $display("case 4.1 done");

    // 4.2 enqueue of another queue during a decision
    for (int shift = -2; shift <= 2; shift += 2) begin
      enqueue_frames(1, 1);
      wait_announced(1);
      collide(1, {-1 + shift}, {0});
      settle();
    end
    $display("case 4.2 done");

    // 4.3 back-to-back enqueues on one row
    for (int shift = -2; shift <= 2; shift += 2) begin
      enqueue_frames(1, 1);
      wait_announced(1);
      collide(1, {1 + shift, 3 + shift, 5 + shift, 7 + shift}, {0, 0, 0, 0});
      settle();
    end
    $display("case 4.3 done");

    // 4.4 fill during a decision. An enqueue due in the cycle the decision
    // is offered waits until the decision is read.
    for (int shift = -2; shift <= 2; shift += 2) begin
      enqueue_frames(0, 1);
      wait_announced(0);
      collide(0, {-1 + shift}, {0});
      wait_idle(0);
      if ((shift < 0) && !(served_view[0][0].backlogged && served_view[0][0].head_valid)) begin
        fail("case 4.4: filled head not in the served view");
      end
      if ((shift >= 0) && served_view[0][0].backlogged) begin
        fail("case 4.4: enqueue read ahead of the decision offered before it");
      end
      settle();
    end
    $display("case 4.4 done");

    // 4.5 parked queue woken by a response
    hold_responses[0] = 1'b1;
    enqueue_frames(0, 5);
    for (int frame = 0; frame < 4; frame++) begin
      wait_announced(0);
      put_decision(0);
      step();
    end
    wait_idle(0);
    if (!served_view[0][0].backlogged || served_view[0][0].head_valid) begin
      fail("case 4.5: queue not parked after the fourth decision");
    end
    earlier = activation_count[0];
    repeat (40) step();
    if ((activation_count[0] != earlier) || known_valid[0][0]) begin
      fail("case 4.5: parked queue announced before its response");
    end
    hold_responses[0] = 1'b0;
    while (held.size() != 0) begin
      held[0].due = cycle;
      scheduled.push_back(held[0]);
      held.delete(0);
    end
    wait_announced(0);
    if (activation_count[0] == earlier) begin
      fail("case 4.5: queue not announced by its fill");
    end
    settle();
    $display("case 4.5 done");

    // 4.6 fifth dequeue of one queue
    hold_responses[0] = 1'b1;
    enqueue_frames(0, 4);
    for (int frame = 0; frame < 4; frame++) begin
      wait_announced(0);
      put_decision(0);
      step();
    end
    wait_idle(0);
    earlier = activation_count[0];
    enqueue_frames(0, 1);
    repeat (40) step();
    if ((activation_count[0] != earlier) || known_valid[0][0]) begin
      fail("case 4.6: queue announced with four dequeues in flight");
    end
    hold_responses[0] = 1'b0;
    held[0].due = cycle;
    scheduled.push_back(held[0]);
    held.delete(0);
    wait_announced(0);
    if (activation_count[0] != earlier + 1) begin
      fail("case 4.6: queue not announced after the first response");
    end
    earlier = dequeued[0];
    put_decision(0);
    repeat (20) step();
    if (dequeued[0] != earlier + 1) begin
      fail("case 4.6: frame 4 not served after the response");
    end
    while (held.size() != 0) begin
      held[0].due = cycle;
      scheduled.push_back(held[0]);
      held.delete(0);
    end
    settle();
    $display("case 4.6 done");

    // 4.7 late response after a time-out
    rsp_timeout_cycles = CYCLES_W'(64);
    hold_responses[0]  = 1'b1;
    enqueue_frames(0, 1);
    wait_announced(0);
    put_decision(0);
    while (held.size() == 0) begin
      step();
    end
    late = held.pop_front();
    late.counted = 1'b0;
    hold_responses[0] = 1'b0;
    lost_open[0]++;
    expect_timeout++;
    expect_unmatched++;
    command_log.delete();
    while (lost_open[0] != 0) begin
      step();
    end
    released = cycle + 100;
    enqueue_frames(0, 6);
    enqueue_frames(1, 1);
    cfg.decide_percent = 100;
    traffic_on = 1'b1;
    while (cycle < released) begin
      step();
    end
    traffic_on = 1'b0;
    foreach (command_log[item]) begin
      if (command_log[item].tag == late.payload.tag) begin
        fail("case 4.7: tag of the timed-out dequeue issued again");
      end
    end
    late.due = cycle;
    scheduled.push_back(late);
    settle();
    rsp_timeout_cycles = CYCLES_W'(cfg.timeout);
    $display("case 4.7 done");

    // 4.8 length that is not expected
    enqueue_frames(0, 4);
    wait_announced(0);
    extend(0, decided[0] + HEAD_SLOTS + 1);
    frame_length[0][decided[0]+HEAD_SLOTS] = 700;
    qm_ahead[0] = 1;
    put_decision(0);
    do begin
      step();
    end while (decide_valid);
    while ((dequeued[0] != decided[0]) || (scheduled.size() != 0)) begin
      step();
    end
    repeat (4) step();
    qm_ahead[0] = 0;
    put_enqueue(0, 700);
    do begin
      step();
    end while (enq_valid);
    settle();
    $display("case 4.8 done");
  endtask

  // ---------------------------------------------------------------------------
  // Error-log flood
  // ---------------------------------------------------------------------------

  // An unmatched response in every cycle and enqueues to queues out of range
  // raise more records than the one that leaves per cycle. Every record not
  // seen on the log must be counted as lost, first exactly and then at the
  // saturated count.
  function automatic int unsigned records_seen();
    int unsigned total;
    total = 0;
    foreach (seen[cause]) begin
      total += seen[cause];
    end
    return total;
  endfunction

  task automatic flood_until(input int unsigned cycles);
    qm_rsp_t stray;
    repeat (cycles) begin
      stray = '{
          queue: QUEUE_W'($urandom_range(NUM_QUEUES - 1)),
          tag: '{
              gen: 1'($urandom_range(1)),
              index: TRACK_W'($urandom_range(TRACKER_ENTRIES - 1))
          },
          length_valid: 1'b0,
          length: '0
      };
      scheduled.push_back('{due: cycle, payload: stray, counted: 1'b0});
      expect_unmatched++;
      step();
    end
    traffic_on = 1'b0;
    repeat (40) step();
  endtask

  task automatic check_lost(input string phase);
    int unsigned raised;
    int unsigned lost;
    raised = expect_unmatched + expect_range;
    lost   = raised - records_seen();
    $display("MEASURE %s_records_raised %0d", phase, raised);
    $display("MEASURE %s_records_lost %0d", phase, lost);
    if (lost == 0) begin
      fail($sformatf("%s: the flood lost no record", phase));
    end
    if (32'(errlog_dropped) != ((lost > 65535) ? 65535 : lost)) begin
      fail($sformatf("%s: %0d records lost, count %0d", phase, lost, errlog_dropped));
    end
  endtask

  task automatic run_flood();
    flood_until(200);
    check_lost("short");
    traffic_on = 1'b1;
    flood_until(cfg.flood_cycles);
    check_lost("long");
  endtask

  // ---------------------------------------------------------------------------
  // Queue held at four in flight
  // ---------------------------------------------------------------------------

  // Queue 0 is taken to four dequeues in flight with its responses held and
  // a valid head left. Random traffic on the other subscribers must keep the
  // full decision rate while queue 0 stays out of the class selector, and
  // queue 0 must come back after its first response.
  task automatic run_full_hold();
    int unsigned earlier;
    int unsigned start;
    real         rate;
    traffic_on = 1'b0;
    cfg.active_subs = NUM_SUBS;
    // Frame 4 gets its length from its enqueue, so the head stays valid.
    hold_responses[0] = 1'b1;
    enqueue_frames(0, 4);
    wait_announced(0);
    put_decision(0);
    step();
    wait_idle(0);
    enqueue_frames(0, 2);
    for (int frame = 1; frame < 4; frame++) begin
      wait_announced(0);
      put_decision(0);
      step();
    end
    wait_idle(0);
    if (!served_view[0][0].backlogged || served_view[0][0].head_valid) begin
      fail("queue 0 reported with its head after the fourth decision");
    end
    skip_queue[0] = 1'b1;
    earlier = activation_count[0];

    // queue 0 must stay hidden from every later view of subscriber 0
    for (int cls = 1; cls < CLASSES; cls++) begin
      enqueue_frames(cls, 2);
    end
    enqueue_frames(0, 1);
    prefill_range(8, CLASSES, 5);
    start = decide_transfers;
    traffic_on = 1'b1;
    cfg.enq_percent = 0;
    repeat (cfg.cycles) step();
    traffic_on = 1'b0;
    rate = real'(decide_transfers - start) / real'(cfg.cycles);
    $display("MEASURE decision_per_cycle_while_held %0.4f", rate);
    if (rate < 0.45) begin
      fail($sformatf("decision rate %0.4f while queue 0 is held", rate));
    end
    if ((activation_count[0] != earlier) || known_valid[0][0]) begin
      fail("queue 0 announced while four dequeues are in flight");
    end

    // the first response brings queue 0 back
    skip_queue[0] = 1'b0;
    hold_responses[0] = 1'b0;
    held[0].due = cycle;
    scheduled.push_back(held[0]);
    held.delete(0);
    wait_announced(0);
    if (activation_count[0] != earlier + 1) begin
      fail("queue 0 not announced once after its first response");
    end
    while (held.size() != 0) begin
      held[0].due = cycle;
      scheduled.push_back(held[0]);
      held.delete(0);
    end
    cfg.decide_percent = 100;
  endtask

  // ---------------------------------------------------------------------------
  // Two decisions of one queue behind a full tracker
  // ---------------------------------------------------------------------------

  // Moves held responses back to the queue manager, at most count of them
  // and only those of queue, or of any other queue when others is set.
  task automatic release_held(input int unsigned queue, input bit others, input int unsigned count);
    int unsigned moved;
    int unsigned item;
    moved = 0;
    item  = 0;
    while ((item < held.size()) && (moved < count)) begin
      if ((int'(held[item].payload.queue) == int'(queue)) != others) begin
        held[item].due = cycle + moved;
        scheduled.push_back(held[item]);
        held.delete(item);
        moved++;
      end else begin
        item++;
      end
    end
  endtask

  // Queue 101 holds four frames, and two of them are in flight. Frames 2 and
  // 3 are decided while 62 other dequeues fill the tracker, so both wait at
  // the input and issue two cycles apart as two entries come free. Frame 2's
  // record must announce frame 3 with three dequeues in flight, frame 3's
  // record must leave the queue empty, and nothing may announce the queue
  // again until a fifth frame arrives. A sixth frame, enqueued with four
  // dequeues in flight, must wait for the next response.
  task automatic run_full_tracker_hold();
    localparam int unsigned QUEUE = 101;
    localparam int unsigned SUB = QUEUE / CLASSES;
    localparam int unsigned CLS = QUEUE % CLASSES;
    int unsigned fillers[$];
    int unsigned open;
    int unsigned earlier;
    int unsigned waited;
    int unsigned last_length;
    traffic_on = 1'b0;

    // frames 0 and 1 of queue 101 in flight
    hold_responses[QUEUE] = 1'b1;
    enqueue_frames(QUEUE, 4);
    for (int frame = 0; frame < 2; frame++) begin
      wait_announced(QUEUE);
      put_decision(QUEUE);
      step();
    end
    wait_idle(SUB);

    // four dequeues on class 0 of every other subscriber and two on queue 9
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      if (sub != SUB) begin
        fillers.push_back(sub * CLASSES);
      end
    end
    fillers.push_back(CLASSES + 1);
    foreach (fillers[item]) begin
      hold_responses[fillers[item]] = 1'b1;
      enqueue_frames(fillers[item], (item == fillers.size() - 1) ? 2 : 4);
    end
    foreach (fillers[item]) begin
      while (decided[fillers[item]] != enqueued[fillers[item]]) begin
        wait_announced(fillers[item]);
        put_decision(fillers[item]);
        do begin
          step();
        end while (decide_valid);
      end
    end
    waited = 0;
    while ((pending_decide.size() != 0) && (waited < 200)) begin
      step();
      waited++;
    end
    open = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      open += in_flight[queue];
    end
    if (open != TRACKER_ENTRIES) begin
      fail($sformatf("tracker case: %0d dequeues in flight, %0d wanted", open, TRACKER_ENTRIES));
      return;
    end

    // frames 2 and 3 wait for tracker entries
    served_log.delete();
    log_sub    = SUB;
    log_served = 1'b1;
    wait_announced(QUEUE);
    put_decision(QUEUE);
    do begin
      step();
    end while (decide_valid);
    last_length   = clamp(frame_length[QUEUE][decided[QUEUE]]);
    decide_valid  = 1'b1;
    decide.length = LEN_W'(last_length);
    repeat (12) step();
    if (!decide_valid || (dequeued[QUEUE] != 2)) begin
      fail("tracker case: a decision issued while the tracker was full");
    end
    release_held(QUEUE, 1'b1, 2);
    wait_idle(SUB);
    log_served = 1'b0;

    // frame 2's record, then frame 3's
    if (served_log.size() != 2) begin
      fail($sformatf("tracker case: %0d served records, 2 expected", served_log.size()));
    end else begin
      if (!served_log[0].base.view[CLS].head_valid ||
          (served_log[0].base.view[CLS].head_length != LEN_W'(last_length))) begin
        fail("tracker case: frame 2's record does not announce frame 3");
      end
      if (served_log[0].ahead[CLS].inflight != INFLIGHT_W'(3)) begin
        fail($sformatf(
             "tracker case: frame 2's record counts %0d in flight, 3 expected",
             served_log[0].ahead[CLS].inflight
             ));
      end
      if (served_log[1].base.view[CLS].backlogged || served_log[1].base.view[CLS].head_valid) begin
        fail("tracker case: queue not empty in frame 3's record");
      end
      if (served_log[1].ahead[CLS].inflight != INFLIGHT_W'(4)) begin
        fail($sformatf(
             "tracker case: frame 3's record counts %0d in flight, 4 expected",
             served_log[1].ahead[CLS].inflight
             ));
      end
    end

    // the empty queue stays quiet after its first response
    earlier = activation_count[QUEUE];
    release_held(QUEUE, 1'b0, 1);
    repeat (40) step();
    if ((activation_count[QUEUE] != earlier) || known_valid[SUB][CLS]) begin
      fail("tracker case: empty queue announced after its first response");
    end

    // a fifth frame is announced, a sixth waits for the next response
    enqueue_frames(QUEUE, 1);
    wait_announced(QUEUE);
    put_decision(QUEUE);
    do begin
      step();
    end while (decide_valid);
    wait_idle(SUB);
    earlier = activation_count[QUEUE];
    enqueue_frames(QUEUE, 1);
    repeat (40) step();
    if ((activation_count[QUEUE] != earlier) || known_valid[SUB][CLS]) begin
      fail("tracker case: sixth frame announced with four dequeues in flight");
    end
    hold_responses[QUEUE] = 1'b0;
    release_held(QUEUE, 1'b0, 1);
    wait_announced(QUEUE);
    if (activation_count[QUEUE] != earlier + 1) begin
      fail("tracker case: sixth frame not announced once after a response");
    end

    foreach (fillers[item]) begin
      hold_responses[fillers[item]] = 1'b0;
    end
    release_held(QUEUE, 1'b1, held.size());
    release_held(QUEUE, 1'b0, held.size());
  endtask

  // Enqueues rounds of frames on every queue from the first queue given.
  task automatic prefill_range(input int unsigned first, input int unsigned count,
                               input int unsigned rounds);
    for (int round = 0; round < int'(rounds); round++) begin
      for (
          int queue = int'(first);
          queue < int'(NUM_QUEUES) && queue < int'(first + count * NUM_SUBS);
          queue++
      ) begin
        enq_valid = 1'b1;
        enq = '{queue: QUEUE_W'(queue), length: LEN_W'($urandom_range(LEN_MAX, LEN_MIN))};
        do begin
          step();
        end while (enq_valid);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // RAM errors
  // ---------------------------------------------------------------------------

  // Checks that the last RAM record names the expected cause, RAM and row.
  task automatic expect_ram_record(input err_cause_e cause, input int unsigned ram,
                                   input int unsigned row);
    logic [$bits(err_cause_e)+4+QUEUE_W-1:0] record;
    repeat (4) step();
    if (ram_records.size() != 1) begin
      fail($sformatf("%0d RAM error records, one expected", ram_records.size()));
      ram_records.delete();
      return;
    end
    record = ram_records.pop_front();
    if (record != {cause, 4'(ram), QUEUE_W'(row)}) begin
      fail($sformatf(
           "RAM error record %h, expected %s in RAM %0d row %0d", record, cause.name(), ram, row));
    end
  endtask

  // Flips stored bits behind the RAM wrapper and reads the rows back.
  task automatic inject_ram_errors();
    ind_rsp_t answer;
    logic [CLASSES-1:0] backlog_before;
    ram_records.delete();

    // one bit in one copy of the backlog table
    read_table(TBL_BACKLOG, 0, answer);
    backlog_before = answer.data[CLASSES-1:0];
    u_dut.u_store.u_backlog.g_copy[0].u_array.g_flops.u_flops.mem[0][3] ^= 1'b1;
    read_table(TBL_BACKLOG, 0, answer);
    expect_corrected++;
    expect_ram_record(ERR_RAM_CORRECTED, 2, 0);
    if (answer.data[CLASSES-1:0] != backlog_before) begin
      fail("corrected backlog row differs");
    end
    // the wrapper has written the row back, so a second read is clean
    read_table(TBL_BACKLOG, 0, answer);
    repeat (4) step();
    if (ram_records.size() != 0) begin
      fail("corrected row was not repaired");
      ram_records.delete();
    end

    // one bit in the second copy of a head-cache slot, found by the scrubber
    u_dut.u_store.g_head[5].u_head.g_copy[1].u_array.g_flops.u_flops.mem[3][0] ^= 1'b1;
    scrub_row   = SUB_W'(3);
    scrub_valid = 1'b1;
    while (!(scrub_valid && scrub_ready)) begin
      @(posedge clk);
      #0.2;
    end
    @(posedge clk);
    #0.2;
    scrub_valid = 1'b0;
    expect_corrected++;
    expect_ram_record(ERR_RAM_CORRECTED, 1, 3);

    // two bits in both copies of the backlog table
    for (int copy = 0; copy < 2; copy++) begin
      if (copy == 0) begin
        u_dut.u_store.u_backlog.g_copy[0].u_array.g_flops.u_flops.mem[1][0] ^= 1'b1;
        u_dut.u_store.u_backlog.g_copy[0].u_array.g_flops.u_flops.mem[1][1] ^= 1'b1;
      end else begin
        u_dut.u_store.u_backlog.g_copy[1].u_array.g_flops.u_flops.mem[1][2] ^= 1'b1;
        u_dut.u_store.u_backlog.g_copy[1].u_array.g_flops.u_flops.mem[1][5] ^= 1'b1;
      end
    end
    read_table(TBL_BACKLOG, 1, answer);
    expect_uncorrected++;
    expect_ram_record(ERR_RAM_UNCORRECTED, 2, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    ind_rsp_t answer;
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset
    #0.05 rst_n = 1'b1;
    #0.05;
    choose_settings();
    cycle = 0;
    errors_found = 0;
    latency_deq_min = '1;
    latency_event_min = '1;
    traffic_on = 1'b0;
    idle_inputs();
    clear_model();
    reconcile_length = LEN_W'(1500);
    rsp_timeout_cycles = CYCLES_W'(cfg.timeout);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;
    wait_init();
    $display("test %s: %0d subscribers active", cfg.name, cfg.active_subs);

    if (cfg.prefill != 0) begin
      traffic_on = 1'b0;
      prefill();
    end
    traffic_on = 1'b1;

    if (cfg.overflow) begin
      // fill one queue to the top of its packet count and two beyond
      traffic_on = 1'b0;
      enq_valid = 1'b1;
      enq = '{queue: QUEUE_W'(9), length: LEN_MIN};
      while (enq_transfers < (1 << PKTS_W) + 1) begin
        step();
        enq_valid = 1'b1;
      end
      enq_valid = 1'b0;
      repeat (20) step();
      read_table(TBL_COUNTS, 1, answer);
      begin
        queue_counts_t counts;
        counts = answer.data[$bits(queue_counts_t)+:$bits(queue_counts_t)];
        if (counts.packets != '1) begin
          fail("packet count not held at its maximum");
        end
      end
      traffic_on = 1'b1;
      cfg.enq_percent = 0;
      repeat (cfg.cycles) step();
    end else if (cfg.cases) begin
      run_protocol_cases();
    end else if (cfg.full_hold) begin
      run_full_hold();
    end else if (cfg.tracker_hold) begin
      run_full_tracker_hold();
      settle();
    end else if (cfg.flood_cycles != 0) begin
      run_flood();
    end else if (cfg.ram_errors) begin
      repeat (cfg.cycles) step();
      cfg.scrub_percent = 0;
      drain(4 * cfg.timeout + 6000);
      inject_ram_errors();
    end else if (cfg.measure_rates) begin
      measure_rates();
    end else if (cfg.reset_midway) begin
      qm_rsp_t stale;
      repeat (cfg.cycles / 2) step();
      stale = '{queue: deq.queue, tag: deq.tag, length_valid: 1'b0, length: '0};
      #0.2 rst_n = 1'b0;
      repeat (2) @(posedge clk);
      clear_model();
      idle_inputs();
      #0.2 rst_n = 1'b1;
      // an enqueue and a stale response wait for the first cycle after init
      traffic_on = 1'b0;
      enq_valid = 1'b1;
      enq = '{queue: QUEUE_W'(5), length: LEN_W'(100)};
      while (!qtab_init_done) begin
        step();
        enq_valid = 1'b1;
        enq = '{queue: QUEUE_W'(5), length: LEN_W'(100)};
      end
      if (!enq_ready) begin
        fail("enqueue not taken in the first cycle after init");
      end
      rsp_valid = 1'b1;
      rsp = stale;
      rsp_should_match = 1'b0;
      expect_unmatched++;
      traffic_on = 1'b1;
      repeat (cfg.cycles / 2) step();
    end else if (cfg.read_tables) begin
      repeat (cfg.cycles / 2) step();
      drain(4 * cfg.timeout + 2000);
      check_tables();
      traffic_on = 1'b1;
      repeat (cfg.cycles / 2) step();
    end else begin
      repeat (cfg.cycles) step();
    end

    if (!cfg.overflow && !cfg.ram_errors && !cfg.cases && (cfg.flood_cycles == 0)) begin
      drain(4 * cfg.timeout + 6000);
    end
    if (cfg.read_tables) begin
      check_tables();
    end

    // error log totals
    begin
      int unsigned unmatched;
      int unsigned timeouts;
      int unsigned length_errors;
      int unsigned invalid;
      int unsigned range;
      unmatched = seen.exists(ERR_RSP_UNMATCHED) ? seen[ERR_RSP_UNMATCHED] : 0;
      timeouts = seen.exists(ERR_RSP_TIMEOUT) ? seen[ERR_RSP_TIMEOUT] : 0;
      length_errors = seen.exists(ERR_RSP_LENGTH) ? seen[ERR_RSP_LENGTH] : 0;
      invalid = seen.exists(ERR_LEN_INVALID) ? seen[ERR_LEN_INVALID] : 0;
      range = seen.exists(ERR_QUEUE_RANGE) ? seen[ERR_QUEUE_RANGE] : 0;
      $display("MEASURE enqueues %0d", enq_transfers);
      $display("MEASURE decisions %0d", decide_transfers);
      $display("MEASURE activations %0d", activations);
      $display("MEASURE collisions %0d", collisions);
      $display("MEASURE lone_marks %0d", lone_marks);
      $display("MEASURE scrub_turns_to_enqueue %0d", turns_lent);
      $display("MEASURE unmatched %0d", unmatched);
      $display("MEASURE timeouts %0d", timeouts);
      $display("MEASURE late_responses_on_reused_tags %0d", aliased);
      if ((cfg.name == "dr06_late_response") && (aliased == 0)) begin
        fail("no late response met a reused tracker index");
      end
      // A flood loses records on purpose and checks its own totals.
      if ((cfg.flood_cycles == 0) && (errlog_dropped != '0)) begin
        fail($sformatf("%0d error records lost", errlog_dropped));
      end
      if ((cfg.flood_cycles == 0) && (unmatched != expect_unmatched)) begin
        fail($sformatf("%0d unmatched responses logged, %0d expected", unmatched, expect_unmatched
             ));
      end
      if (timeouts != expect_timeout) begin
        fail($sformatf("%0d time-outs logged, %0d expected", timeouts, expect_timeout));
      end
      if (length_errors > stripped) begin
        fail($sformatf("%0d length errors logged, at most %0d expected", length_errors, stripped));
      end
      if (invalid != expect_length_invalid) begin
        fail($sformatf("%0d invalid lengths logged, %0d expected", invalid, expect_length_invalid));
      end
      if ((cfg.flood_cycles == 0) && (range != expect_range)) begin
        fail($sformatf("%0d range errors logged, %0d expected", range, expect_range));
      end
      if ((seen.exists(ERR_COUNT_OVERFLOW) ? seen[ERR_COUNT_OVERFLOW] : 0) != expect_overflow) begin
        fail($sformatf("count overflows logged differ from the %0d expected", expect_overflow));
      end
      if (cfg.overflow && (expect_overflow != 2)) begin
        fail("overflow test did not reach the packet limit");
      end
      if ((seen.exists(ERR_RAM_CORRECTED) ? seen[ERR_RAM_CORRECTED] : 0) != expect_corrected) begin
        fail($sformatf("corrected RAM errors logged differ from the %0d expected", expect_corrected
             ));
      end
      if ((seen.exists(
              ERR_RAM_UNCORRECTED
          ) ? seen[ERR_RAM_UNCORRECTED] : 0) != expect_uncorrected) begin
        fail($sformatf(
             "uncorrectable RAM errors logged differ from the %0d expected", expect_uncorrected));
      end
      if ((cfg.enq_percent != 0) && (cfg.flood_cycles == 0) && !cfg.overflow && (activations != 0) &&
          (lone_marks == 0)) begin
        fail("no enqueue marked its new head lone");
      end
      if (cfg.name == "collide" && collisions == 0) begin
        fail("no response, decision and enqueue met on one queue");
      end
      if ((decide_transfers == 0) && (cfg.flood_cycles == 0)) begin
        fail("no decision was made");
      end
    end

    if (errors_found == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Lone marks
  // ---------------------------------------------------------------------------

  // An enqueue that activates its queue marks the new head lone, with no
  // frame behind it, and the activation that follows names the same frame.
  // The monitor is the last process of the module, so that the random
  // streams of the processes above it keep their seeds.
  always @(negedge clk) begin
    if (rst_n && look_valid && !look_fill.notice && look_fill.ahead.lone) begin
      int unsigned queue;
      queue = int'(look_fill.sub) * CLASSES + int'(look_fill.cls);
      lone_marks++;
      if (queue >= NUM_QUEUES) begin
        fail("lone mark for a queue beyond the build");
      end else begin
        for (int i = 0; i < AHEAD_FRAMES; i++) begin
          if (look_fill.ahead.ahead[i].valid) begin
            fail($sformatf("lone mark of queue %0d gives a frame behind its head", queue));
          end
        end
        check_ahead(queue, look_fill.ahead, "lone mark");
        lone_marked[queue] = 1'b1;
        lone_seq[queue]    = look_fill.ahead.head_seq;
      end
    end
  end

  // Scrubber's turn taken by a held enqueue
  always @(negedge clk) begin
    if (rst_n && u_dut.lane_event_q && u_dut.scrub_turn && u_dut.enq_grant) begin
      turns_lent++;
    end
  end

endmodule
