// =============================================================================
// vhq_qtab.sv
// Queue table and event unit
// =============================================================================

module vhq_qtab
  import vhq_pkg::*;
#(
    parameter  int unsigned NUM_SUBS = 2048,
    localparam int unsigned DROP_W   = 16
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        lane_event,
    input  logic                        init_done,
    output logic                        qtab_init_done,
    // enqueue
    input  logic                        enq_valid,
    output logic                        enq_ready,
    input  enq_t                        enq,
    // queue-manager response
    input  logic                        rsp_valid,
    input  qm_rsp_t                     rsp,
    // dequeue command
    output logic                        deq_valid,
    input  logic                        deq_ready,
    output deq_cmd_t                    deq,
    // decisions
    input  logic                        port_qtab_decide_valid,
    output logic                        port_qtab_decide_ready,
    input  decide_t                     port_qtab_decide,
    input  logic                        port_qtab_decide_armed,
    input  logic                        shaper_charge_ready,
    // class selector
    output logic                        qtab_csel_event_valid,
    input  logic                        qtab_csel_event_ready,
    output sub_event_t                  qtab_csel_event,
    output queue_ahead_t [ CLASSES-1:0] qtab_csel_ahead,
    output logic                        qtab_csel_look_valid,
    output look_fill_t                  qtab_csel_look,
    // registers
    input  logic         [   LEN_W-1:0] reconcile_length,
    input  logic         [CYCLES_W-1:0] rsp_timeout_cycles,
    // scrubber access, one event slot in eight
    input  logic                        integ_qtab_scrub_valid,
    output logic                        integ_qtab_scrub_ready,
    input  logic         [   SUB_W-1:0] integ_qtab_scrub_row,
    // indirect access (TBL_COUNTS, TBL_HEAD_CACHE, TBL_BACKLOG, TBL_TRACKER)
    input  logic                        csr_qtab_ind_valid,
    input  ind_req_t                    csr_qtab_ind,
    output logic                        qtab_csr_ind_valid,
    output ind_rsp_t                    qtab_csr_ind,
    // errors
    output logic                        qtab_errlog_valid,
    output err_rec_t                    qtab_errlog_rec,
    output logic         [  DROP_W-1:0] qtab_errlog_dropped
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned BANKS = CLASSES * HEAD_SLOTS;
  localparam int unsigned ROW_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned BL_ROWS = (NUM_SUBS + CLASSES - 1) / CLASSES;
  localparam int unsigned BL_ROW_W = (BL_ROWS > 1) ? $clog2(BL_ROWS) : 1;
  localparam int unsigned NUM_QUEUES = NUM_SUBS * CLASSES;
  localparam int unsigned DEQ_DEPTH = 4;
  localparam int unsigned DEQ_COUNT_W = $clog2(DEQ_DEPTH + 1);
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned ERR_QUEUES = 6;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam logic [2:0] SCRUB_TURN = 3'd7;

  typedef enum logic [1:0] {
    OP_DECIDE   = 2'd0,
    OP_ENQUEUE  = 2'd1,
    OP_SCRUB    = 2'd2,
    OP_INDIRECT = 2'd3
  } op_kind_e;

  // Operation carried through the read pipeline
  typedef struct packed {
    op_kind_e            kind;
    logic [ROW_W-1:0]    row;
    logic [BL_ROW_W-1:0] backlog_row;
    logic [CLASS_W-1:0]  backlog_bit;
    logic [CLASS_W-1:0]  cls;
    logic [LEN_W-1:0]    length;
    decide_t             decide;
    tag_t                tag;
    table_e              table_id;
  } op_t;

  // Enqueue waiting for its event slot
  typedef struct packed {
    logic [QUEUE_W-1:0] queue_index;
    logic [LEN_W-1:0]   length;
    logic               range_bad;
    logic               length_bad;
  } enq_hold_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // storage
  logic                                                   store_init_done;
  logic                                                   rd_en;
  logic           [          ROW_W-1:0]                   rd_row;
  logic           [       BL_ROW_W-1:0]                   rd_backlog_row;
  logic           [                2:0]                   rd_corrected;
  logic           [                2:0]                   rd_uncorrectable;
  logic                                                   counts_wr_en;
  logic           [          ROW_W-1:0]                   counts_wr_row;
  queue_counts_t  [        CLASSES-1:0]                   counts_wr_data;
  logic                                                   backlog_wr_en;
  logic           [       BL_ROW_W-1:0]                   backlog_wr_row;
  logic           [        CLASSES-1:0]                   backlog_wr_data;
  logic                                                   lane_wr_any;
  logic           [          ROW_W-1:0]                   lane_wr_row;
  logic           [         BANK_W-1:0]                   lane_wr_bank;
  head_slot_t                                             lane_wr_data;
  logic                                                   fill_wr_any;
  logic           [          ROW_W-1:0]                   fill_wr_row;
  logic           [         BANK_W-1:0]                   fill_wr_bank;
  head_slot_t                                             fill_wr_data;

  // lanes
  logic                                                   lane_event_q;

  // decisions
  logic                                                   ready_all;
  logic                                                   dec_accept;
  logic                                                   dec_hold_valid_q;
  decide_t                                                dec_hold_q;
  logic                                                   dec_hold_armed_q;
  logic                                                   dec_next_valid_q;
  decide_t                                                dec_next_q;
  logic                                                   dec_next_armed_q;
  logic                                                   dec_behind;
  logic                                                   dec_lane_ok;
  logic           [        QUEUE_W-1:0]                   hold_queue;
  logic           [        QUEUE_W-1:0]                   input_queue;
  logic           [        QUEUE_W-1:0]                   next_queue;
  logic                                                   enq_behind_decision;
  logic                                                   enq_notice;
  logic                                                   event_look_valid;
  look_fill_t                                             event_look;
  logic                                                   limit_ok_q;
  logic           [        QUEUE_W-1:0]                   query_queue;
  logic           [TRACKER_ENTRIES-1:0]                   query_match;
  logic                                                   query_full;
  logic           [TRACKER_ENTRIES-1:0]                   in_flight;
  logic                                                   dec_issue;
  logic                                                   alloc_ready;
  tag_t                                                   alloc_tag;

  // enqueues
  logic                                                   enq_accept;
  logic                                                   enq_hold_valid_q;
  logic                                                   enq_hold_new_q;
  enq_hold_t                                              enq_hold_q;
  enq_hold_t                                              enq_in;
  logic                                                   enq_drop;
  logic                                                   enq_wants;

  // event slots
  logic           [                2:0]                   event_phase_q;
  logic                                                   scrub_turn;
  logic                                                   scrub_grant;
  logic                                                   scrub_pending_q;
  logic                                                   scrub_owed_q;
  logic                                                   scrub_first;
  logic                                                   enq_released_q;
  logic                                                   enq_turn_ok;
  logic                                                   armed_waiting;
  logic                                                   ind_grant;
  logic                                                   enq_grant;

  // read pipeline
  op_t                                                    op_in;
  logic                                                   op_s1_valid_q;
  op_t                                                    op_s1_q;
  queue_counts_t  [        CLASSES-1:0]                   counts_capture;
  logic           [        CLASSES-1:0]                   backlog_capture;
  head_slot_t     [          BANKS-1:0]                   head_capture;
  logic                                                   op_s2_valid_q;
  op_t                                                    op_s2_q;
  queue_counts_t  [        CLASSES-1:0]                   counts_s2_q;
  logic           [        CLASSES-1:0]                   backlog_s2_q;
  head_slot_t     [          BANKS-1:0]                   head_s2_q;
  queue_counts_t                                          selected_s2_q;
  logic           [     HEAD_SLOTS-1:0]                   popped_onehot_s2_q;
  head_slot_t     [     HEAD_SLOTS-1:0]                   selected_head_s2_q;
  queue_counts_t                                          result_selected_q;
  logic                                                   counts_forward_s2_q;
  logic                                                   backlog_forward_s2_q;

  // stage 2 update
  queue_counts_t  [        CLASSES-1:0]                   counts_s2;
  logic           [        CLASSES-1:0]                   backlog_s2;
  logic           [        CLASSES-1:0]                   nonzero_read;
  logic           [        CLASSES-1:0]                   nonzero_s2;
  logic           [        CLASSES-1:0]                   above_one_s2;
  queue_counts_t                                          counts_selected;
  queue_counts_t                                          counts_updated;
  logic           [        CLASSES-1:0]                   class_onehot;
  logic                                                   dec_s2;
  logic                                                   enq_s2;
  logic           [         SLOT_W-1:0]                   popped_slot;
  logic           [          LEN_W-1:0]                   popped_length;
  logic           [          BYTES_W:0]                   bytes_sum;
  logic           [          BYTES_W:0]                   bytes_left;
  logic                                                   count_overflow;
  logic                                                   subscriber_backlogged;
  logic           [        CLASSES-1:0]                   nonzero_updated;
  queue_counts_t  [        CLASSES-1:0]                   counts_new;
  logic           [        CLASSES-1:0]                   backlog_new;
  logic                                                   result_write;
  logic                                                   result_load;

  // stage 3 write
  logic                                                   result_write_q;
  logic           [          ROW_W-1:0]                   result_row_q;
  queue_counts_t  [        CLASSES-1:0]                   result_counts_q;
  logic           [        CLASSES-1:0]                   result_nonzero_q;
  logic           [       BL_ROW_W-1:0]                   result_backlog_row_q;
  logic           [        CLASSES-1:0]                   result_backlog_q;
  logic           [        CLASSES-1:0][      SLOT_W-1:0] head_slot_s2;


  // tracker fill
  logic                                                   track_fill_valid;
  fill_t                                                  track_fill;
  logic                                                   track_fill_activate;
  logic                                                   track_fill_take;
  logic                                                   track_fill_write;
  logic           [          LEN_W-1:0]                   track_fill_activate_length;

  // queues held at four in flight
  logic                                                   served_push;
  logic           [          SUB_W-1:0]                   full_sub;
  logic           [        CLASSES-1:0]                   class_full;
  logic           [        CLASSES-1:0][  INFLIGHT_W-1:0] class_inflight;
  logic           [        CLASSES-1:0][      SLOT_W-1:0] hold_slot;
  logic           [         SLOT_W-1:0]                   track_fill_activate_slot;
  logic           [     INFLIGHT_W-1:0]                   track_fill_inflight;
  logic           [        CLASSES-1:0][AHEAD_FRAMES-1:0] frames_ahead_s2;
  logic                                                   hold_en;
  logic           [        CLASSES-1:0]                   hold_mask;
  logic           [        CLASSES-1:0][       LEN_W-1:0] hold_length;

  // class selector events
  logic                                                   event_push;
  logic           [  EVENT_COUNT_W-1:0]                   event_count;
  logic           [  EVENT_COUNT_W-1:0]                   credit_q;
  logic                                                   event_pop;
  logic                                                   activate_push;
  logic                                                   mark_en;
  logic           [        QUEUE_W-1:0]                   mark_next_queue;
  logic           [         SLOT_W-1:0]                   mark_slot;

  // dequeue commands
  logic           [    DEQ_COUNT_W-1:0]                   deq_count;
  deq_cmd_t                                               deq_push_data;

  // indirect access
  tracker_entry_t                                         ind_entry;
  logic                                                   ind_pending;
  table_e                                                 ind_table;
  logic           [          ROW_W-1:0]                   ind_row;
  logic           [       BL_ROW_W-1:0]                   ind_backlog_row;
  logic           [TRACKER_ENTRIES-1:0]                   ind_select;

  // errors
  logic           [     ERR_QUEUES-1:0]                   err_dropped;
  logic                                                   rsp_err_valid;
  err_cause_e                                             rsp_err_cause;
  logic           [        QUEUE_W-1:0]                   rsp_err_queue;
  logic                                                   timeout_err_valid;
  logic           [        QUEUE_W-1:0]                   timeout_err_queue;
  logic                                                   rsp_matched;

  // read only by the bound checker
  logic                                                   unused_ok;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic [ROW_W-1:0] queue_row(input logic [QUEUE_W-1:0] queue_index);
    return ROW_W'(queue_index >> CLASS_W);
  endfunction

  function automatic logic [BL_ROW_W-1:0] backlog_row(input logic [SUB_W-1:0] sub);
    return BL_ROW_W'(sub >> CLASS_W);
  endfunction

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  vhq_qtab_store #(
      .NUM_SUBS(NUM_SUBS)
  ) u_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (store_init_done),
      .rd_en              (rd_en),
      .rd_row             (rd_row),
      .rd_backlog_row     (rd_backlog_row),
      .capture_valid      (op_s1_valid_q),
      .capture_row        (op_s1_q.row),
      .capture_backlog_row(op_s1_q.backlog_row),
      .capture_counts     (counts_capture),
      .capture_head       (head_capture),
      .capture_backlog    (backlog_capture),
      .flags_corrected    (rd_corrected),
      .flags_uncorrectable(rd_uncorrectable),
      .counts_wr_en       (counts_wr_en),
      .counts_wr_row      (counts_wr_row),
      .counts_wr_data     (counts_wr_data),
      .backlog_wr_en      (backlog_wr_en),
      .backlog_wr_row     (backlog_wr_row),
      .backlog_wr_data    (backlog_wr_data),
      .lane_wr_any        (lane_wr_any),
      .lane_wr_row        (lane_wr_row),
      .lane_wr_bank       (lane_wr_bank),
      .lane_wr_data       (lane_wr_data),
      .fill_wr_any        (fill_wr_any),
      .fill_wr_row        (fill_wr_row),
      .fill_wr_bank       (fill_wr_bank),
      .fill_wr_data       (fill_wr_data)
  );

  assign qtab_init_done = store_init_done;
  assign ready_all      = init_done && store_init_done;

  // ---------------------------------------------------------------------------
  // Tracker
  // ---------------------------------------------------------------------------

  vhq_qtab_tracker u_tracker (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rsp_timeout_cycles  (rsp_timeout_cycles),
      .reconcile_length    (reconcile_length),
      .alloc_ready         (alloc_ready),
      .alloc_tag           (alloc_tag),
      .alloc_en            (dec_issue),
      .alloc_queue         ({dec_hold_q.sub, dec_hold_q.cls}),
      .expect_en           (dec_s2),
      .expect_index        (op_s2_q.tag.index),
      .expect_length       (counts_selected.packets > PKTS_W'(INFLIGHT_PER_QUEUE)),
      .expect_slot         (popped_slot),
      .query_queue         (query_queue),
      .query_match         (query_match),
      .query_full          (query_full),
      .in_flight           (in_flight),
      .mark_en             (mark_en),
      .mark_next_queue     (mark_next_queue),
      .mark_slot           (mark_slot),
      .full_sub            (full_sub),
      .class_full          (class_full),
      .class_inflight      (class_inflight),
      .hold_en             (hold_en),
      .hold_mask           (hold_mask),
      .hold_length         (hold_length),
      .hold_slot           (hold_slot),
      .rsp_valid           (rsp_valid && ready_all),
      .rsp                 (rsp),
      .rsp_matched         (rsp_matched),
      .rsp_err_valid       (rsp_err_valid),
      .rsp_err_cause       (rsp_err_cause),
      .rsp_err_queue       (rsp_err_queue),
      .timeout_err_valid   (timeout_err_valid),
      .timeout_err_queue   (timeout_err_queue),
      .fill_valid          (track_fill_valid),
      .fill                (track_fill),
      .fill_activate       (track_fill_activate),
      .fill_write          (track_fill_write),
      .fill_activate_length(track_fill_activate_length),
      .fill_activate_slot  (track_fill_activate_slot),
      .fill_inflight       (track_fill_inflight),
      .fill_take           (track_fill_take),
      .ind_select          (ind_select),
      .ind_entry           (ind_entry)
  );

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  // The top toggles lane_event from reset. A copy that toggles alongside it
  // keeps the grants and the issue off the input's delay.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_event_q <= 1'b0;
    end else begin
      lane_event_q <= !lane_event;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision input
  // ---------------------------------------------------------------------------
  // A decision waits in the hold register for its lane. An armed decision
  // may also take a second register behind a held one, so that the armed
  // commands of ports opening together leave one per cycle. It must name
  // another queue than the held decision, because the tracker has not yet
  // counted that one.

  assign hold_queue = {dec_hold_q.sub, dec_hold_q.cls};
  assign input_queue = {port_qtab_decide.sub, port_qtab_decide.cls};

  assign dec_behind = dec_hold_valid_q && !dec_next_valid_q && port_qtab_decide_armed &&
      (input_queue != hold_queue);
  // A decision is taken only while the shaper has room for its charge.
  assign port_qtab_decide_ready = ready_all && shaper_charge_ready &&
      (!dec_hold_valid_q || dec_behind);
  assign dec_accept = port_qtab_decide_valid && port_qtab_decide_ready;

  // The query looks at the decision that is at the front after this cycle.
  // The per-queue count only falls while a decision waits here, so the
  // registered result may be one cycle late but never too optimistic.
  always_comb begin
    query_queue = input_queue;
    if (dec_issue) begin
      if (dec_next_valid_q) query_queue = {dec_next_q.sub, dec_next_q.cls};
    end else if (dec_hold_valid_q) begin
      query_queue = hold_queue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_hold_valid_q <= 1'b0;
      dec_hold_armed_q <= 1'b0;
      dec_next_valid_q <= 1'b0;
      dec_next_armed_q <= 1'b0;
      limit_ok_q       <= 1'b0;
    end else begin
      if (dec_issue) begin
        dec_hold_valid_q <= dec_next_valid_q || dec_accept;
        dec_hold_armed_q <= dec_next_valid_q ? dec_next_armed_q : port_qtab_decide_armed;
        dec_next_valid_q <= dec_next_valid_q && dec_accept;
        dec_next_armed_q <= port_qtab_decide_armed;
      end else if (dec_accept && !dec_hold_valid_q) begin
        dec_hold_valid_q <= 1'b1;
        dec_hold_armed_q <= port_qtab_decide_armed;
      end else if (dec_accept) begin
        dec_next_valid_q <= 1'b1;
        dec_next_armed_q <= port_qtab_decide_armed;
      end
      limit_ok_q <= !query_full;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_issue) begin
      dec_hold_q <= dec_next_valid_q ? dec_next_q : port_qtab_decide;
      if (dec_accept) dec_next_q <= port_qtab_decide;
    end else if (dec_accept && !dec_hold_valid_q) begin
      dec_hold_q <= port_qtab_decide;
    end else if (dec_accept) begin
      dec_next_q <= port_qtab_decide;
    end
  end

  // An armed decision also issues in an event-lane cycle, ahead of the
  // enqueue, indirect access and scrub of that slot, and also at the
  // scrubber's turn. It gives the turn back only when the scrubber lost the
  // turn before and has not been served since, so the scrubber keeps at
  // least every second turn. It still waits while an enqueue is two stages
  // ahead, because that enqueue's fill and the decision's pop would write the
  // head cache in the same cycle. Enqueues are held off while an armed
  // decision waits (below), so this costs at most one cycle per opening.
  assign dec_lane_ok = !lane_event_q ||
      (dec_hold_armed_q && !(scrub_turn && scrub_pending_q && scrub_owed_q) && !enq_s2);

  assign dec_issue = dec_lane_ok && store_init_done && dec_hold_valid_q && limit_ok_q &&
      alloc_ready && (deq_count < DEQ_COUNT_W'(DEQ_DEPTH)) && (credit_q != '0);

  // ---------------------------------------------------------------------------
  // Enqueue input
  // ---------------------------------------------------------------------------

  assign enq_drop = enq_hold_valid_q && enq_hold_q.range_bad;
  // The last class selector place is kept for a waiting decision, so that
  // enqueues cannot hold back a port's choice while the class selector is
  // slow.
  assign enq_wants = enq_hold_valid_q && !enq_hold_q.range_bad &&
      (credit_q > (EVENT_COUNT_W'(dec_hold_valid_q) + EVENT_COUNT_W'(dec_next_valid_q)));

  // No enqueue is granted while an armed decision is at the input or held,
  // because it would reach its second stage in the event-lane cycle that the
  // armed decision after it needs.
  assign armed_waiting = (port_qtab_decide_valid && port_qtab_decide_armed) ||
      (dec_hold_valid_q && dec_hold_armed_q) || (dec_next_valid_q && dec_next_armed_q);
  // An enqueue waits while a decision of its queue is at the input or held,
  // so that it is read after that decision. The class selector may already
  // have taken the decision as the end of the class's backlog.
  assign next_queue = {dec_next_q.sub, dec_next_q.cls};
  assign enq_behind_decision =
      (port_qtab_decide_valid && (input_queue == enq_hold_q.queue_index)) ||
      (dec_hold_valid_q && (hold_queue == enq_hold_q.queue_index)) ||
      (dec_next_valid_q && (next_queue == enq_hold_q.queue_index));
  assign enq_ready = ready_all && (!enq_hold_valid_q || enq_grant || enq_drop);
  assign enq_accept = enq_valid && enq_ready;

  assign enq_in = '{
          queue_index: enq.queue,
          length: enq.length,
          range_bad: (32'(enq.queue) >= NUM_QUEUES),
          length_bad: (enq.length < LEN_MIN) || (enq.length > LEN_MAX)
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_hold_valid_q <= 1'b0;
      enq_hold_new_q   <= 1'b0;
    end else begin
      if (enq_accept) begin
        enq_hold_valid_q <= 1'b1;
      end else if (enq_grant || enq_drop) begin
        enq_hold_valid_q <= 1'b0;
      end
      enq_hold_new_q <= enq_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_accept) begin
      enq_hold_q <= enq_in;
    end
  end

  // Enqueue held behind its queue's decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_released_q <= 1'b0;
    end else if (enq_accept || enq_grant || enq_drop) begin
      enq_released_q <= 1'b0;
    end else if (enq_hold_valid_q && enq_behind_decision) begin
      enq_released_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Event slots
  // ---------------------------------------------------------------------------

  // Every eighth event slot belongs to the scrubber.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_phase_q <= '0;
    end else if (lane_event_q) begin
      event_phase_q <= event_phase_q + 1'b1;
    end
  end

  // A scrub request is taken from the cycle after it is raised. It stays
  // valid until it is taken, so the registered copy never grants a request
  // that was withdrawn, and the read enable does not wait for the input.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_pending_q <= 1'b0;
    end else begin
      scrub_pending_q <= integ_qtab_scrub_valid && !scrub_grant;
    end
  end

  assign scrub_turn = (event_phase_q == SCRUB_TURN);

  // Scrubber's turn lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_owed_q <= 1'b0;
    end else if (scrub_grant) begin
      scrub_owed_q <= 1'b0;
    end else if (lane_event_q && scrub_turn && scrub_pending_q && (dec_issue || enq_grant)) begin
      scrub_owed_q <= 1'b1;
    end
  end

  // An enqueue released from behind its queue's decision may take the
  // scrubber's turn, on the same terms as an armed decision, so that its
  // activation is not two cycles later still. Other enqueues never take it.
  assign enq_turn_ok = !scrub_turn || enq_released_q;

  // A scrubber that lost its turn goes ahead of the indirect access and the
  // enqueue in the next free slot.
  assign scrub_first = scrub_turn || scrub_owed_q;
  assign scrub_grant = lane_event_q && store_init_done && scrub_pending_q && !dec_issue &&
      !enq_grant && (scrub_first || (!ind_pending && !enq_wants));
  assign ind_grant = lane_event_q && store_init_done && ind_pending && !dec_issue &&
      !(scrub_first && scrub_pending_q);
  assign enq_grant = lane_event_q && store_init_done && enq_wants && enq_turn_ok && !ind_pending &&
      !dec_issue && !(scrub_owed_q && scrub_pending_q) && !armed_waiting && !enq_behind_decision;
  assign integ_qtab_scrub_ready = scrub_grant;

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  always_comb begin
    op_in = '0;
    if (dec_issue) begin
      op_in.kind   = OP_DECIDE;
      op_in.row    = ROW_W'(dec_hold_q.sub);
      op_in.backlog_row = backlog_row(dec_hold_q.sub);
      op_in.backlog_bit = dec_hold_q.sub[CLASS_W-1:0];
      op_in.cls    = dec_hold_q.cls;
      op_in.length = dec_hold_q.length;
      op_in.decide = dec_hold_q;
      op_in.tag    = alloc_tag;
    end else if (ind_grant) begin
      op_in.kind        = OP_INDIRECT;
      op_in.row         = ind_row;
      op_in.backlog_row = ind_backlog_row;
      op_in.table_id    = ind_table;
    end else if (enq_grant) begin
      op_in.kind        = OP_ENQUEUE;
      op_in.row         = queue_row(enq_hold_q.queue_index);
      op_in.backlog_row = backlog_row(enq_hold_q.queue_index[QUEUE_W-1:CLASS_W]);
      op_in.backlog_bit = enq_hold_q.queue_index[2*CLASS_W-1:CLASS_W];
      op_in.cls         = enq_hold_q.queue_index[CLASS_W-1:0];
      op_in.length      = enq_hold_q.length;
    end else begin
      op_in.kind = OP_SCRUB;
      op_in.row = ROW_W'(integ_qtab_scrub_row);
      op_in.backlog_row = backlog_row(integ_qtab_scrub_row);
    end
  end

  assign rd_en = dec_issue || ind_grant || enq_grant || scrub_grant;
  assign rd_row = op_in.row;
  assign rd_backlog_row = op_in.backlog_row;

  // ---------------------------------------------------------------------------
  // Stage 1: capture and first forward
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s1_valid_q <= 1'b0;
    end else begin
      op_s1_valid_q <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      op_s1_q <= op_in;
    end
  end


  // ---------------------------------------------------------------------------
  // Stage 2: second forward and update
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s2_valid_q <= 1'b0;
    end else begin
      op_s2_valid_q <= op_s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (op_s1_valid_q) begin
      op_s2_q              <= op_s1_q;
      counts_s2_q          <= counts_capture;
      backlog_s2_q         <= backlog_capture;
      head_s2_q            <= head_capture;
      selected_s2_q        <= counts_capture[op_s1_q.cls];
      selected_head_s2_q   <= head_capture[HEAD_SLOTS*op_s1_q.cls+:HEAD_SLOTS];
      popped_onehot_s2_q   <= HEAD_SLOTS'(1) << counts_capture[op_s1_q.cls].head_seq;
      counts_forward_s2_q  <= result_load && (op_s2_q.row == op_s1_q.row);
      backlog_forward_s2_q <= result_load && (op_s2_q.backlog_row == op_s1_q.backlog_row);
    end
  end

  // The operation just ahead has not written yet, so its result is taken
  // from the result register. An enqueue dropped for overflow leaves its
  // row unchanged there, so the forward does not wait for the overflow test.
  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_nonzero
    assign nonzero_read[cls] = (counts_s2_q[cls].packets != '0);
    assign above_one_s2[cls] = counts_forward_s2_q ?
        (result_counts_q[cls].packets > PKTS_W'(1)) : (counts_s2_q[cls].packets > PKTS_W'(1));
  end

  assign counts_s2 = counts_forward_s2_q ? result_counts_q : counts_s2_q;
  assign nonzero_s2 = counts_forward_s2_q ? result_nonzero_q : nonzero_read;
  assign backlog_s2 = backlog_forward_s2_q ? result_backlog_q : backlog_s2_q;

  assign dec_s2 = op_s2_valid_q && (op_s2_q.kind == OP_DECIDE);
  assign enq_s2 = op_s2_valid_q && (op_s2_q.kind == OP_ENQUEUE);

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_onehot
    assign class_onehot[cls] = (op_s2_q.cls == CLASS_W'(cls));
  end

  // The class is chosen as the row is captured, and the result just ahead
  // is kept for the class of the operation behind it, so the adders start
  // from registers.
  assign counts_selected = counts_forward_s2_q ? result_selected_q : selected_s2_q;

  // Head sequences change only in the decision lane, so the first capture
  // already holds them for a decision.
  assign popped_slot     = selected_s2_q.head_seq;
  // The popped slot is also kept one-hot, which spares the head sequence a
  // wide select in front of the byte count.
  always_comb begin
    popped_length = '0;
    for (int slot = 0; slot < HEAD_SLOTS; slot++) begin
      popped_length |= selected_head_s2_q[slot].length & {LEN_W{popped_onehot_s2_q[slot]}};
    end
  end
  assign bytes_sum      = {1'b0, counts_selected.bytes} + (BYTES_W + 1)'(op_s2_q.length);
  assign bytes_left     = {1'b0, counts_selected.bytes} - (BYTES_W + 1)'(popped_length);
  assign count_overflow = (&counts_selected.packets) || bytes_sum[BYTES_W];

  always_comb begin
    counts_updated  = counts_selected;
    nonzero_updated = nonzero_s2;
    if (op_s2_q.kind == OP_DECIDE) begin
      if (counts_selected.packets != '0) begin
        counts_updated.packets = counts_selected.packets - 1'b1;
      end
      // A reconciled head length is not the frame's own, so the byte count
      // can run short and is held at zero rather than wrapping.
      counts_updated.bytes    = bytes_left[BYTES_W] ? '0 : bytes_left[BYTES_W-1:0];
      counts_updated.head_seq = counts_selected.head_seq + 1'b1;
      nonzero_updated[op_s2_q.cls] = above_one_s2[op_s2_q.cls];
    end else if (!count_overflow) begin
      counts_updated.packets = counts_selected.packets + 1'b1;
      counts_updated.bytes = bytes_sum[BYTES_W-1:0];
      nonzero_updated[op_s2_q.cls] = 1'b1;
    end
  end

  assign subscriber_backlogged = |nonzero_updated;

  always_comb begin
    counts_new = counts_s2;
    counts_new[op_s2_q.cls] = counts_updated;
    backlog_new = backlog_s2;
    backlog_new[op_s2_q.backlog_bit] = subscriber_backlogged;
  end

  assign result_load  = dec_s2 || enq_s2;
  assign result_write = dec_s2 || (enq_s2 && !count_overflow);

  // ---------------------------------------------------------------------------
  // Stage 3: write
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_write_q <= 1'b0;
    end else begin
      result_write_q <= result_write;
    end
  end

  always_ff @(posedge clk) begin
    if (result_load) begin
      result_row_q <= op_s2_q.row;
      result_counts_q <= counts_new;
      result_selected_q <= (op_s1_q.cls == op_s2_q.cls) ? counts_updated : counts_s2[op_s1_q.cls];
      result_nonzero_q <= nonzero_updated;
      result_backlog_row_q <= op_s2_q.backlog_row;
      result_backlog_q <= backlog_new;
    end
  end

  assign counts_wr_en    = result_write_q;
  assign counts_wr_row   = result_row_q;
  assign counts_wr_data  = result_counts_q;
  assign backlog_wr_en   = result_write_q;
  assign backlog_wr_row  = result_backlog_row_q;
  assign backlog_wr_data = result_backlog_q;

  // ---------------------------------------------------------------------------
  // Decision view
  // ---------------------------------------------------------------------------

  // A decision's view gives the frames behind each head, so the queue must
  // hold them after the pop.
  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_view_s2
    assign head_slot_s2[cls] = counts_s2_q[cls].head_seq + SLOT_W'(class_onehot[cls]);
    for (genvar frame = 0; frame < AHEAD_FRAMES; frame++) begin : g_frames
      assign frames_ahead_s2[cls][frame] = counts_s2[cls].packets >
          PKTS_W'(frame + 1 + int'(class_onehot[cls]));
    end
  end

  // ---------------------------------------------------------------------------
  // Class selector events
  // ---------------------------------------------------------------------------

  vhq_qtab_event #(
      .ROW_W(ROW_W),
      .DEPTH(EVENT_DEPTH)
  ) u_event (
      .clk                  (clk),
      .rst_n                (rst_n),
      .served_valid         (dec_s2),
      .served_decide        (op_s2_q.decide),
      .served_popped_slot   (popped_slot),
      .served_nonzero       (nonzero_updated),
      .served_slot          (head_slot_s2),
      .served_row           (head_s2_q),
      .served_frames        (frames_ahead_s2),
      .enq_valid            (enq_s2),
      .enq_fill             (!count_overflow && (counts_selected.packets < PKTS_W'(HEAD_SLOTS))),
      .enq_activate         (!count_overflow && (counts_selected.packets == '0)),
      .enq_second           (!count_overflow && (counts_selected.packets == PKTS_W'(1))),
      .enq_row              (op_s2_q.row),
      .enq_cls              (op_s2_q.cls),
      .enq_slot             (counts_selected.head_seq + SLOT_W'(counts_selected.packets)),
      .enq_length           (op_s2_q.length),
      .fill_valid           (track_fill_valid),
      .fill                 (track_fill),
      .fill_write           (track_fill_write),
      .fill_activate        (track_fill_activate),
      .fill_activate_length (track_fill_activate_length),
      .fill_activate_slot   (track_fill_activate_slot),
      .fill_inflight        (track_fill_inflight),
      .fill_take            (track_fill_take),
      .lane_wr_any          (lane_wr_any),
      .lane_wr_row          (lane_wr_row),
      .lane_wr_bank         (lane_wr_bank),
      .lane_wr_data         (lane_wr_data),
      .fill_wr_any          (fill_wr_any),
      .fill_wr_row          (fill_wr_row),
      .fill_wr_bank         (fill_wr_bank),
      .fill_wr_data         (fill_wr_data),
      .mark_en              (mark_en),
      .mark_next_queue      (mark_next_queue),
      .mark_slot            (mark_slot),
      .served_push          (served_push),
      .full_sub             (full_sub),
      .class_full           (class_full),
      .class_inflight       (class_inflight),
      .hold_en              (hold_en),
      .hold_mask            (hold_mask),
      .hold_length          (hold_length),
      .hold_slot            (hold_slot),
      .take_decision        (dec_issue),
      .take_enqueue         (enq_grant),
      .credit               (credit_q),
      .activate_push        (activate_push),
      .event_push           (event_push),
      .event_pop            (event_pop),
      .event_count          (event_count),
      .qtab_csel_event_valid(qtab_csel_event_valid),
      .qtab_csel_event_ready(qtab_csel_event_ready),
      .qtab_csel_event      (qtab_csel_event),
      .qtab_csel_ahead      (qtab_csel_ahead),
      .qtab_csel_look_valid (event_look_valid),
      .qtab_csel_look       (event_look)
  );

  // Enqueue notices
  // Every enqueue is noticed to the class selector in the cycle after its
  // read, four cycles ahead of its announcement. Reads fall in event-lane
  // cycles, so a notice never meets an announcement.
  assign enq_notice = op_s1_valid_q && (op_s1_q.kind == OP_ENQUEUE);

  always_comb begin
    qtab_csel_look = event_look;
    if (enq_notice) begin
      qtab_csel_look        = '0;
      qtab_csel_look.notice = 1'b1;
      qtab_csel_look.sub    = SUB_W'(op_s1_q.row);
      qtab_csel_look.cls    = op_s1_q.cls;
    end
  end

  assign qtab_csel_look_valid = event_look_valid || enq_notice;

  // ---------------------------------------------------------------------------
  // Dequeue commands
  // ---------------------------------------------------------------------------

  assign deq_push_data = '{
          queue: {dec_hold_q.sub, dec_hold_q.cls},
          port: dec_hold_q.port,
          tag: alloc_tag
      };

  vhq_qtab_fifo #(
      .DEPTH(DEQ_DEPTH),
      .WIDTH($bits(deq_cmd_t))
  ) u_deq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dec_issue),
      .push_data(deq_push_data),
      .pop_valid(deq_valid),
      .pop_ready(deq_ready),
      .pop_data (deq),
      .count    (deq_count)
  );

  // ---------------------------------------------------------------------------
  // Indirect access
  // ---------------------------------------------------------------------------

  vhq_qtab_indirect #(
      .NUM_SUBS(NUM_SUBS),
      .ROW_W   (ROW_W),
      .BL_ROWS (BL_ROWS),
      .BL_ROW_W(BL_ROW_W)
  ) u_indirect (
      .clk                (clk),
      .rst_n              (rst_n),
      .store_init_done    (store_init_done),
      .csr_qtab_ind_valid (csr_qtab_ind_valid),
      .csr_qtab_ind       (csr_qtab_ind),
      .pending            (ind_pending),
      .pending_table      (ind_table),
      .pending_row        (ind_row),
      .pending_backlog_row(ind_backlog_row),
      .grant              (ind_grant),
      .read_done          (op_s2_valid_q && (op_s2_q.kind == OP_INDIRECT)),
      .read_table         (op_s2_q.table_id),
      .read_counts        (counts_s2),
      .read_head          (head_s2_q),
      .read_backlog       (backlog_s2),
      .tracker_select     (ind_select),
      .tracker_entry      (ind_entry),
      .qtab_csr_ind_valid (qtab_csr_ind_valid),
      .qtab_csr_ind       (qtab_csr_ind)
  );

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  vhq_qtab_errmux #(
      .ROW_W (ROW_W),
      .DEPTH (4),
      .DROP_W(DROP_W)
  ) u_errmux (
      .clk                (clk),
      .rst_n              (rst_n),
      .enq_error_valid    (enq_hold_new_q && (enq_hold_q.range_bad || enq_hold_q.length_bad)),
      .enq_error_range    (enq_hold_q.range_bad),
      .enq_error_queue    (enq_hold_q.queue_index),
      .overflow_valid     (enq_s2 && count_overflow),
      .overflow_queue     ({SUB_W'(op_s2_q.row), op_s2_q.cls}),
      .rsp_error_valid    (rsp_err_valid),
      .rsp_error_cause    (rsp_err_cause),
      .rsp_error_queue    (rsp_err_queue),
      .timeout_error_valid(timeout_err_valid),
      .timeout_error_queue(timeout_err_queue),
      .ram_read_valid     (op_s2_valid_q),
      .ram_read_decide    (op_s2_q.kind == OP_DECIDE),
      .ram_read_row       (op_s2_q.row),
      .ram_corrected      (rd_corrected),
      .ram_uncorrectable  (rd_uncorrectable),
      .source_dropped     (err_dropped),
      .dropped_count      (qtab_errlog_dropped),
      .errlog_valid       (qtab_errlog_valid),
      .errlog_rec         (qtab_errlog_rec)
  );

  assign unused_ok = ^{
      in_flight, query_match, event_count, event_push, event_pop, err_dropped, rsp_matched,
      activate_push,
      served_push
  };

endmodule
