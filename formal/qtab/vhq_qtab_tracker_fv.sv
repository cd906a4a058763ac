// =============================================================================
// vhq_qtab_tracker_fv.sv
// Formal harness of the outstanding-dequeue tracker
// =============================================================================

module vhq_qtab_tracker_fv
  import vhq_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic    [       CYCLES_W-1:0]            rsp_timeout_cycles,
    input logic    [          LEN_W-1:0]            reconcile_length,
    input logic                                     alloc_en,
    input logic    [        QUEUE_W-1:0]            alloc_queue,
    input logic                                     expect_en,
    input logic    [        TRACK_W-1:0]            expect_index,
    input logic                                     expect_length,
    input logic    [         SLOT_W-1:0]            expect_slot,
    input logic                                     mark_en,
    input logic    [        QUEUE_W-1:0]            mark_next_queue,
    input logic    [         SLOT_W-1:0]            mark_slot,
    input logic    [          SUB_W-1:0]            full_sub,
    input logic                                     hold_en,
    input logic    [        CLASSES-1:0]            hold_mask,
    input logic    [        CLASSES-1:0][LEN_W-1:0] hold_length,
    input logic                                     rsp_valid,
    input qm_rsp_t                                  rsp,
    input logic                                     fill_take,
    input logic    [TRACKER_ENTRIES-1:0]            ind_select,
    input logic    [        QUEUE_W-1:0]            watch_queue
);

  localparam int unsigned NUM_SUBS = 4;
  localparam int unsigned QUEUES = NUM_SUBS * CLASSES;

  logic                                  alloc_ready;
  tag_t                                  alloc_tag;
  logic           [ TRACKER_ENTRIES-1:0] query_match;
  logic                                  query_full;
  logic           [ TRACKER_ENTRIES-1:0] in_flight;
  logic           [         CLASSES-1:0] class_full;
  logic                                  rsp_matched;
  logic                                  rsp_err_valid;
  err_cause_e                            rsp_err_cause;
  logic           [         QUEUE_W-1:0] rsp_err_queue;
  logic                                  timeout_err_valid;
  logic           [         QUEUE_W-1:0] timeout_err_queue;
  logic                                  fill_valid;
  fill_t                                 fill;
  logic                                  fill_activate;
  logic                                  fill_write;
  logic           [           LEN_W-1:0] fill_activate_length;
  tracker_entry_t                        ind_entry;

  // any queue of the four-subscriber build, chosen in the first cycle
  logic           [         QUEUE_W-1:0] watched;

  // The harness alone starts from a known value, to hold reset in the
  // first cycle.
  logic                                  started_q = 1'b0;
  logic           [                 1:0] rsp_valid_past_q;
  logic           [ TRACKER_ENTRIES-1:0] watched_match;
  logic           [INFLIGHT_PER_QUEUE:0] watched_at_least;
  logic           [ TRACKER_ENTRIES-1:0] expired_idle;
  logic                                  snapshot_current;
  logic                                  select_current;

  vhq_qtab_tracker u_tracker (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rsp_timeout_cycles  (rsp_timeout_cycles),
      .reconcile_length    (reconcile_length),
      .alloc_ready         (alloc_ready),
      .alloc_tag           (alloc_tag),
      .alloc_en            (alloc_en),
      .alloc_queue         (alloc_queue),
      .expect_en           (expect_en),
      .expect_index        (expect_index),
      .expect_length       (expect_length),
      .expect_slot         (expect_slot),
      .query_queue         (watched),
      .query_match         (query_match),
      .query_full          (query_full),
      .in_flight           (in_flight),
      .mark_en             (mark_en),
      .mark_next_queue     (mark_next_queue),
      .mark_slot           (mark_slot),
      .full_sub            (full_sub),
      .class_full          (class_full),
      .hold_en             (hold_en),
      .hold_mask           (hold_mask),
      .hold_length         (hold_length),
      .rsp_valid           (rsp_valid),
      .rsp                 (rsp),
      .rsp_matched         (rsp_matched),
      .rsp_err_valid       (rsp_err_valid),
      .rsp_err_cause       (rsp_err_cause),
      .rsp_err_queue       (rsp_err_queue),
      .timeout_err_valid   (timeout_err_valid),
      .timeout_err_queue   (timeout_err_queue),
      .fill_valid          (fill_valid),
      .fill                (fill),
      .fill_activate       (fill_activate),
      .fill_write          (fill_write),
      .fill_activate_length(fill_activate_length),
      .fill_take           (fill_take),
      .ind_select          (ind_select),
      .ind_entry           (ind_entry)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // The queue table issues a decision only with a free entry and fewer than
  // four dequeues of its queue in flight, and takes only a waiting fill. The
  // tracker is queried for the watched queue, so the limit is checked where
  // the property looks.
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) begin
      watched <= watch_queue;
    end
  end

  always_comb begin
    assume (started_q || !rst_n);
    assume (rst_n || !alloc_en);
    assume (!alloc_en || alloc_ready);
    assume (!alloc_en || (alloc_queue != watched) || !query_full);
    assume (32'(alloc_queue) < QUEUES);
    assume (32'(watched) < QUEUES);
    assume (!fill_take || fill_valid);
    assume (rsp_timeout_cycles != '0);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_past_q <= '0;
    end else begin
      rsp_valid_past_q <= {rsp_valid_past_q[0], rsp_valid};
    end
  end

  // Saturating count of the watched queue's dequeues in flight, built as a
  // thermometer in the shape of the tracker's own count, up to five.
  function automatic logic [INFLIGHT_PER_QUEUE:0] at_least(
      input logic [TRACKER_ENTRIES-1:0] vector);
    logic [TRACKER_ENTRIES-1:0][INFLIGHT_PER_QUEUE:0] level;
    logic [INFLIGHT_PER_QUEUE:0] low;
    logic [INFLIGHT_PER_QUEUE:0] high;
    for (int entry = 0; entry < TRACKER_ENTRIES; entry++) begin
      level[entry] = {{INFLIGHT_PER_QUEUE{1'b0}}, vector[entry]};
    end
    for (int width = TRACKER_ENTRIES / 2; width >= 1; width = width / 2) begin
      for (int pair = 0; pair < width; pair++) begin
        low = level[2*pair];
        high = level[2*pair+1];
        level[pair] = low | high;
        for (int k = 1; k <= INFLIGHT_PER_QUEUE; k++) begin
          for (int i = 0; i < k; i++) begin
            level[pair][k] = level[pair][k] | (low[i] & high[k-1-i]);
          end
        end
      end
    end
    return level[0];
  endfunction

  for (genvar entry = 0; entry < TRACKER_ENTRIES; entry++) begin : g_watched
    assign watched_match[entry] = in_flight[entry] && (u_tracker.queue_q[entry] == watched);
  end

  assign watched_at_least = at_least(watched_match);

  // Helper invariants, proved with the rest, that make the induction hold:
  // the response's one-hot entry select matches its tag, an expired entry
  // is still outstanding or fenced, and an untouched response snapshot
  // equals its entry.
  for (genvar entry = 0; entry < TRACKER_ENTRIES; entry++) begin : g_idle
    assign expired_idle[entry] = u_tracker.expired_q[entry] &&
        (u_tracker.state_q[entry] != 2'd1) && (u_tracker.state_q[entry] != 2'd3);
  end

  assign snapshot_current = !u_tracker.rsp_valid_s2_q || u_tracker.snap_touched_s2_q ||
      ((u_tracker.state_q[u_tracker.rsp_s2_q.tag.index] == u_tracker.snap_state_s2_q) &&
       (u_tracker.gen_q[u_tracker.rsp_s2_q.tag.index] == u_tracker.snap_gen_s2_q) &&
       (u_tracker.queue_q[u_tracker.rsp_s2_q.tag.index] == u_tracker.snap_queue_s2_q));

  assign select_current = !u_tracker.rsp_valid_s1_q ||
      (u_tracker.rsp_select_s1_q == (TRACKER_ENTRIES'(1) << u_tracker.rsp_s1_q.tag.index));

  // Each proof takes one group of properties, with the helpers it needs.
  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef CHECK_COUNT
      // at most four dequeues in flight on any queue
      a_four_in_flight : assert (!watched_at_least[INFLIGHT_PER_QUEUE]);
      a_expired_live : assert (expired_idle == '0);
      a_select_current : assert (select_current);
      a_snapshot_current : assert (snapshot_current);
`endif
`ifdef CHECK_MATCH
      // every response is matched or logged as unmatched, two cycles later
      a_response_answered :
      assert (!rsp_valid_past_q[1] || rsp_matched ||
              (rsp_err_valid && (rsp_err_cause == ERR_RSP_UNMATCHED)));

      // a match retires an outstanding dequeue of the tag and queue
      a_match_outstanding :
      assert (!rsp_matched ||
              ((u_tracker.state_q[u_tracker.rsp_s2_q.tag.index] == 2'd1) &&
               (u_tracker.gen_q[u_tracker.rsp_s2_q.tag.index] == u_tracker.rsp_s2_q.tag.gen) &&
               (u_tracker.queue_q[u_tracker.rsp_s2_q.tag.index] == u_tracker.rsp_s2_q.queue)));
      a_select_current : assert (select_current);
      a_snapshot_current : assert (snapshot_current);
`endif
    end
  end

endmodule
