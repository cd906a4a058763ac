// =============================================================================
// vhq_qtab_tracker.sv
// Outstanding-dequeue tracker of the queue table
// =============================================================================

module vhq_qtab_tracker
  import vhq_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic           [       CYCLES_W-1:0]                 rsp_timeout_cycles,
    input  logic           [          LEN_W-1:0]                 reconcile_length,
    // allocation
    output logic                                                 alloc_ready,
    output tag_t                                                 alloc_tag,
    input  logic                                                 alloc_en,
    input  logic           [        QUEUE_W-1:0]                 alloc_queue,
    // expectation, known two cycles after allocation
    input  logic                                                 expect_en,
    input  logic           [        TRACK_W-1:0]                 expect_index,
    input  logic                                                 expect_length,
    input  logic           [         SLOT_W-1:0]                 expect_slot,
    // in-flight query
    input  logic           [        QUEUE_W-1:0]                 query_queue,
    output logic           [TRACKER_ENTRIES-1:0]                 query_match,
    output logic                                                 query_full,
    output logic           [TRACKER_ENTRIES-1:0]                 in_flight,
    // waiting head
    input  logic                                                 mark_en,
    input  logic           [        QUEUE_W-1:0]                 mark_next_queue,
    input  logic           [         SLOT_W-1:0]                 mark_slot,
    // queues held at four in flight
    input  logic           [          SUB_W-1:0]                 full_sub,
    output logic           [        CLASSES-1:0]                 class_full,
    output logic           [        CLASSES-1:0][INFLIGHT_W-1:0] class_inflight,
    input  logic                                                 hold_en,
    input  logic           [        CLASSES-1:0]                 hold_mask,
    input  logic           [        CLASSES-1:0][     LEN_W-1:0] hold_length,
    input  logic           [        CLASSES-1:0][    SLOT_W-1:0] hold_slot,
    // queue-manager responses
    input  logic                                                 rsp_valid,
    input  qm_rsp_t                                              rsp,
    output logic                                                 rsp_matched,
    output logic                                                 rsp_err_valid,
    output err_cause_e                                           rsp_err_cause,
    output logic           [        QUEUE_W-1:0]                 rsp_err_queue,
    output logic                                                 timeout_err_valid,
    output logic           [        QUEUE_W-1:0]                 timeout_err_queue,
    // fills
    output logic                                                 fill_valid,
    output fill_t                                                fill,
    output logic                                                 fill_activate,
    output logic                                                 fill_write,
    output logic           [          LEN_W-1:0]                 fill_activate_length,
    output logic           [         SLOT_W-1:0]                 fill_activate_slot,
    output logic           [     INFLIGHT_W-1:0]                 fill_inflight,
    input  logic                                                 fill_take,
    // indirect read
    input  logic           [TRACKER_ENTRIES-1:0]                 ind_select,
    output tracker_entry_t                                       ind_entry
);

  localparam int unsigned ENTRIES = TRACKER_ENTRIES;

  // Result of the candidate search
  typedef struct packed {
    logic               found;
    logic [TRACK_W-1:0] index;
    fill_t              fill;
  } fill_pick_t;

  typedef enum logic [1:0] {
    ENTRY_FREE  = 2'd0,
    ENTRY_OUT   = 2'd1,
    ENTRY_FILL  = 2'd2,
    ENTRY_FENCE = 2'd3
  } entry_state_e;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  entry_state_e [ ENTRIES-1:0]               state_q;
  logic         [ ENTRIES-1:0]               gen_q;
  logic         [ ENTRIES-1:0][ QUEUE_W-1:0] queue_q;
  logic         [ ENTRIES-1:0][  SLOT_W-1:0] slot_q;
  logic         [ ENTRIES-1:0]               expect_q;
  logic         [ ENTRIES-1:0]               waiting_q;
  logic         [ ENTRIES-1:0]               hold_q;
  logic         [ ENTRIES-1:0][   LEN_W-1:0] hold_length_q;
  logic         [ ENTRIES-1:0][  SLOT_W-1:0] hold_slot_q;
  logic         [ ENTRIES-1:0]               fill_members;
  logic         [ ENTRIES-1:0][ CLASSES-1:0] class_q;
  logic         [ ENTRIES-1:0]               mark_match_q;
  logic         [ ENTRIES-1:0]               expired_q;
  logic         [ ENTRIES-1:0]               timed_out_q;
  logic         [ ENTRIES-1:0][CYCLES_W-1:0] stamp_q;
  logic         [ ENTRIES-1:0][CYCLES_W-1:0] deadline_q;
  logic         [ ENTRIES-1:0][   LEN_W-1:0] fill_length_q;

  logic         [CYCLES_W-1:0]               now_q;

  // allocation
  logic         [ TRACK_W-1:0]               alloc_index_q;
  logic                                      alloc_ready_q;
  logic         [ TRACK_W-1:0]               alloc_pointer_q;
  logic         [ ENTRIES-1:0]               free_vector;
  logic         [ ENTRIES-1:0]               free_after_alloc;
  logic         [   TRACK_W:0]               alloc_pick_stay;
  logic         [   TRACK_W:0]               alloc_pick_next;
  logic         [   TRACK_W:0]               alloc_next;

  // responses
  logic                                      rsp_valid_s1_q;
  qm_rsp_t                                   rsp_s1_q;
  logic         [ ENTRIES-1:0]               rsp_select_s1_q;
  logic                                      rsp_valid_s2_q;
  qm_rsp_t                                   rsp_s2_q;
  entry_state_e                              snap_state_s2_q;
  logic                                      snap_gen_s2_q;
  logic         [ QUEUE_W-1:0]               snap_queue_s2_q;
  logic                                      snap_expect_s2_q;
  logic                                      snap_touched_s2_q;
  logic                                      rsp_hit;
  logic                                      rsp_act;
  logic                                      rsp_to_fill;
  logic         [   LEN_W-1:0]               rsp_fill_length;

  // time-outs
  logic         [ ENTRIES-1:0]               expire_now;
  logic                                      timeout_pick_valid_q;
  logic         [ TRACK_W-1:0]               timeout_pick_q;
  logic         [ ENTRIES-1:0]               timeout_pending;
  logic         [   TRACK_W:0]               timeout_next;
  logic                                      timeout_act;
  logic                                      timeout_from_out;

  // fill candidate
  logic                                      candidate_valid_q;
  logic         [ ENTRIES-1:0]               candidate_q;
  logic         [ TRACK_W-1:0]               candidate_index_q;
  logic         [ ENTRIES-1:0]               candidate_pending;
  logic         [   TRACK_W:0]               candidate_pick;
  logic         [ ENTRIES-1:0]               candidate_next;
  logic                                      candidate_load;
  fill_t                                     candidate_fill_q;
  fill_t                                     candidate_fill_next;
  fill_t        [ ENTRIES-1:0]               candidate_fields;
  fill_pick_t                                candidate_after;
  fill_pick_t                                candidate_any;

  // state writes this cycle
  logic         [ ENTRIES-1:0]               state_write;

  // held queues
  logic         [ ENTRIES-1:0]               sub_match;
  logic         [ ENTRIES-1:0]               sub_match_q;
  logic         [ ENTRIES-1:0]               recent_alloc;
  logic         [         1:0]               recent_valid_q;
  logic         [         1:0][ TRACK_W-1:0] recent_index_q;
  logic         [ ENTRIES-1:0]               release_clear;
  logic                                      release_now;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Saturating count as a thermometer, bit k-1 set for at least k ones. Two
  // halves merge in one AND-OR level, so 64 entries take six levels.
  function automatic logic [INFLIGHT_PER_QUEUE-1:0] at_least(input logic [ENTRIES-1:0] vector);
    logic [ENTRIES-1:0][INFLIGHT_PER_QUEUE-1:0] level;
    logic [INFLIGHT_PER_QUEUE-1:0] low;
    logic [INFLIGHT_PER_QUEUE-1:0] high;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      level[entry] = {{(INFLIGHT_PER_QUEUE - 1) {1'b0}}, vector[entry]};
    end
    for (int width = ENTRIES / 2; width >= 1; width = width / 2) begin
      for (int pair = 0; pair < width; pair++) begin
        low = level[2*pair];
        high = level[2*pair+1];
        level[pair] = low | high;
        for (int k = 1; k < INFLIGHT_PER_QUEUE; k++) begin
          for (int i = 0; i < k; i++) begin
            level[pair][k] = level[pair][k] | (low[i] & high[k-1-i]);
          end
        end
      end
    end
    return level[0];
  endfunction

  function automatic logic [INFLIGHT_W-1:0] count_of(
      input logic [INFLIGHT_PER_QUEUE-1:0] thermometer);
    logic [INFLIGHT_W-1:0] count;
    count = '0;
    for (int k = 0; k < INFLIGHT_PER_QUEUE; k++) begin
      if (thermometer[k]) begin
        count = INFLIGHT_W'(k + 1);
      end
    end
    return count;
  endfunction

  // Lowest set bit as {found, index}, by a tree of six 2:1 levels
  function automatic logic [TRACK_W:0] lowest(input logic [ENTRIES-1:0] vector);
    logic [ENTRIES-1:0] found;
    logic [ENTRIES-1:0][TRACK_W-1:0] index;
    found = vector;
    index = '0;
    for (int level = 0; level < TRACK_W; level++) begin
      for (int node = 0; node < (ENTRIES >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1];
        index[node][level] = !found[2*node];
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // The same tree carrying each entry's fill fields with its index
  function automatic fill_pick_t lowest_fill(input logic [ENTRIES-1:0] vector,
                                             input fill_t [ENTRIES-1:0] fields);
    logic  [ENTRIES-1:0]              found;
    logic  [ENTRIES-1:0][TRACK_W-1:0] index;
    fill_t [ENTRIES-1:0]              payload;
    found   = vector;
    index   = '0;
    payload = fields;
    for (int level = 0; level < TRACK_W; level++) begin
      for (int node = 0; node < (ENTRIES >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1];
        index[node][level] = !found[2*node];
        payload[node] = found[2*node] ? payload[2*node] : payload[2*node+1];
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return '{found: found[0], index: index[0], fill: payload[0]};
  endfunction

  // Lowest set bit of vector among those in first, else lowest of vector
  function automatic logic [TRACK_W:0] pick(input logic [ENTRIES-1:0] vector,
                                            input logic [ENTRIES-1:0] first);
    logic [TRACK_W:0] preferred;
    preferred = lowest(vector & first);
    return preferred[TRACK_W] ? preferred : lowest(vector);
  endfunction

  // Entries above an index, or from it on. The index is split in two
  // halves whose comparisons each reach only the entries of one half.
  function automatic logic [ENTRIES-1:0] above(input logic [TRACK_W-1:0] index,
                                               input logic inclusive);
    localparam int unsigned HALF_W = TRACK_W / 2;
    localparam int unsigned PARTS = 1 << HALF_W;
    logic [ENTRIES-1:0] mask;
    logic [  PARTS-1:0] high_above;
    logic [  PARTS-1:0] high_equal;
    logic [  PARTS-1:0] low_above;
    logic [  PARTS-1:0] low_equal;
    for (int part = 0; part < PARTS; part++) begin
      high_above[part] = HALF_W'(part) > index[TRACK_W-1:HALF_W];
      high_equal[part] = HALF_W'(part) == index[TRACK_W-1:HALF_W];
      low_above[part]  = HALF_W'(part) > index[HALF_W-1:0];
      low_equal[part]  = HALF_W'(part) == index[HALF_W-1:0];
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      mask[entry] = high_above[entry/PARTS] || (high_equal[entry/PARTS] &&
          (low_above[entry%PARTS] || (inclusive && low_equal[entry%PARTS])));
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle counter
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_free
    assign free_vector[entry] = (state_q[entry] == ENTRY_FREE);
    assign free_after_alloc[entry] = free_vector[entry] && (alloc_index_q != TRACK_W'(entry));
    assign in_flight[entry] = (state_q[entry] == ENTRY_OUT) || (state_q[entry] == ENTRY_FILL);
    assign query_match[entry] = in_flight[entry] && (queue_q[entry] == query_queue);
  end

  assign query_full = at_least(query_match) [INFLIGHT_PER_QUEUE-1];

  // Both next entries are chosen before it is known whether this cycle
  // allocates, which keeps the issue off the search.
  assign alloc_pick_stay = pick(free_vector, above(alloc_pointer_q, 1'b1));
  assign alloc_pick_next = pick(free_after_alloc, above(alloc_index_q, 1'b0));
  assign alloc_next = alloc_en ? alloc_pick_next : alloc_pick_stay;

  // The round-robin pointer makes a tracker index come back only after the
  // other free entries were used, which keeps a one-bit generation useful.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_index_q   <= '0;
      alloc_ready_q   <= 1'b0;
      alloc_pointer_q <= '0;
    end else begin
      alloc_index_q <= alloc_next[TRACK_W-1:0];
      alloc_ready_q <= alloc_next[TRACK_W];
      if (alloc_en) begin
        alloc_pointer_q <= alloc_index_q + 1'b1;
      end
    end
  end

  assign alloc_ready = alloc_ready_q;
  assign alloc_tag   = '{gen: !gen_q[alloc_index_q], index: alloc_index_q};

  // ---------------------------------------------------------------------------
  // Response match
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s1_q <= 1'b0;
      rsp_valid_s2_q <= 1'b0;
    end else begin
      rsp_valid_s1_q <= rsp_valid;
      rsp_valid_s2_q <= rsp_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      rsp_s1_q <= rsp;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        rsp_select_s1_q[entry] <= (rsp.tag.index == TRACK_W'(entry));
      end
    end
    if (rsp_valid_s1_q) begin
      rsp_s2_q          <= rsp_s1_q;
      snap_state_s2_q   <= state_q[rsp_s1_q.tag.index];
      snap_gen_s2_q     <= gen_q[rsp_s1_q.tag.index];
      snap_queue_s2_q   <= queue_q[rsp_s1_q.tag.index];
      snap_expect_s2_q  <= expect_q[rsp_s1_q.tag.index];
      snap_touched_s2_q <= |(state_write & rsp_select_s1_q);
    end
  end

  assign rsp_hit = rsp_valid_s2_q && !snap_touched_s2_q &&
      (snap_gen_s2_q == rsp_s2_q.tag.gen) && (snap_queue_s2_q == rsp_s2_q.queue);
  assign rsp_matched = rsp_hit && (snap_state_s2_q == ENTRY_OUT);
  assign rsp_act = rsp_hit && ((snap_state_s2_q == ENTRY_OUT) || (snap_state_s2_q == ENTRY_FENCE));
  assign rsp_to_fill = rsp_matched && snap_expect_s2_q;

  // The true length is kept, because the byte count is charged with it.
  assign rsp_fill_length = rsp_s2_q.length_valid ? rsp_s2_q.length : reconcile_length;

  // A late response to a fenced entry frees it, but it is still unmatched.
  always_comb begin
    rsp_err_valid = 1'b0;
    rsp_err_cause = ERR_RSP_UNMATCHED;
    if (rsp_valid_s2_q && !rsp_matched) begin
      rsp_err_valid = 1'b1;
    end else if (rsp_to_fill && !rsp_s2_q.length_valid) begin
      rsp_err_valid = 1'b1;
      rsp_err_cause = ERR_RSP_LENGTH;
    end
  end

  assign rsp_err_queue = rsp_s2_q.queue;

  // ---------------------------------------------------------------------------
  // Time-outs
  // ---------------------------------------------------------------------------

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_expire
    assign expire_now[entry] = (deadline_q[entry] == now_q) &&
        ((state_q[entry] == ENTRY_OUT) || (state_q[entry] == ENTRY_FENCE));
  end

  always_comb begin
    timeout_pending = expired_q;
    if (timeout_pick_valid_q) begin
      timeout_pending[timeout_pick_q] = 1'b0;
    end
  end

  assign timeout_next = lowest(timeout_pending);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_pick_valid_q <= 1'b0;
      timeout_pick_q       <= '0;
    end else begin
      timeout_pick_valid_q <= timeout_next[TRACK_W];
      timeout_pick_q       <= timeout_next[TRACK_W-1:0];
    end
  end

  // A response acting on the same entry in this cycle wins.
  assign timeout_act = timeout_pick_valid_q && expired_q[timeout_pick_q] &&
      !(rsp_act && (rsp_s2_q.tag.index == timeout_pick_q));
  assign timeout_from_out = timeout_act && (state_q[timeout_pick_q] == ENTRY_OUT);

  assign timeout_err_valid = timeout_from_out;
  assign timeout_err_queue = queue_q[timeout_pick_q];

  // ---------------------------------------------------------------------------
  // Fill candidate
  // ---------------------------------------------------------------------------

  assign candidate_load = !candidate_valid_q || fill_take;

  // The candidate is kept as a one-hot vector, empty while no entry waits.
  // Its index stays in place then, so the search goes on after the entry
  // taken last.
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_pending
    assign candidate_pending[entry] = (state_q[entry] == ENTRY_FILL) && !candidate_q[entry];
  end

  // The fields travel with the search, so no select follows it.
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_fields
    assign candidate_fields[entry] = '{
            queue: queue_q[entry],
            slot: slot_q[entry],
            length: fill_length_q[entry]
        };
  end

  assign candidate_after = lowest_fill(
      candidate_pending & above(candidate_index_q, 1'b0), candidate_fields
  );
  assign candidate_any = lowest_fill(candidate_pending, candidate_fields);
  assign {candidate_pick, candidate_fill_next} = candidate_after.found ?
      candidate_after : candidate_any;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_candidate_next
    assign candidate_next[entry] = candidate_pick[TRACK_W] &&
        (candidate_pick[TRACK_W-1:0] == TRACK_W'(entry));
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid_q <= 1'b0;
      candidate_q       <= '0;
      candidate_index_q <= '0;
    end else if (candidate_load) begin
      candidate_valid_q <= candidate_pick[TRACK_W];
      candidate_q       <= candidate_next;
      if (candidate_pick[TRACK_W]) begin
        candidate_index_q <= candidate_pick[TRACK_W-1:0];
      end
    end
  end

  // The candidate's fields are copied so that the head-cache write starts
  // from flops. They do not change while the entry waits in Fill.
  always_ff @(posedge clk) begin
    if (candidate_load) begin
      candidate_fill_q <= candidate_fill_next;
    end
  end

  assign fill_valid = candidate_valid_q;
  assign fill = candidate_fill_q;
  assign fill_write = |(expect_q & candidate_q);
  assign fill_activate = |((waiting_q | hold_q) & candidate_q);

  // A waiting head is the slot being filled. A held queue's head was valid
  // when it was held and stays in place while it is held.
  always_comb begin
    fill_activate_length = '0;
    fill_activate_slot   = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      fill_activate_length |= hold_length_q[entry] & {LEN_W{candidate_q[entry]}};
      fill_activate_slot |= hold_slot_q[entry] & {SLOT_W{candidate_q[entry]}};
    end
    if (|(waiting_q & candidate_q)) begin
      fill_activate_length = candidate_fill_q.length;
      fill_activate_slot   = candidate_fill_q.slot;
    end
  end

  // Dequeues in flight on the candidate's queue, the candidate included
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_fill_members
    assign fill_members[entry] = in_flight[entry] && (queue_q[entry] == candidate_fill_q.queue);
  end

  assign fill_inflight = count_of(at_least(fill_members));

  // ---------------------------------------------------------------------------
  // Held queues
  // ---------------------------------------------------------------------------

  // Allocations of the last two cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid_q <= '0;
    end else begin
      recent_valid_q <= {recent_valid_q[0], alloc_en};
    end
  end

  always_ff @(posedge clk) begin
    recent_index_q <= {recent_index_q[0], alloc_index_q};
  end

  // The subscriber match is taken one cycle ahead, from the served view in
  // event-lane cycles and from the enqueue fill in decision-lane cycles.
  // Entries allocated in this cycle and the two before it are left out,
  // because their decisions were read after the view or the enqueue that
  // asks. The count then stands at the same read as the view.
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_sub_match
    assign recent_alloc[entry] = (alloc_en && (alloc_index_q == TRACK_W'(entry))) ||
        (recent_valid_q[0] && (recent_index_q[0] == TRACK_W'(entry))) ||
        (recent_valid_q[1] && (recent_index_q[1] == TRACK_W'(entry)));
    assign sub_match[entry] = !recent_alloc[entry] &&
        (queue_q[entry][QUEUE_W-1:CLASS_W] == full_sub);
  end

  always_ff @(posedge clk) begin
    sub_match_q <= sub_match;
  end

  // The served queue is known one cycle before its mark, so the entries are
  // compared with it then. An entry allocated meanwhile has no expected
  // length yet and cannot be marked.
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_mark_match
    always_ff @(posedge clk) begin
      mark_match_q[entry] <= (queue_q[entry] == mark_next_queue);
    end
  end

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class_full
    logic [ENTRIES-1:0] members;
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_member
      assign members[entry] = sub_match_q[entry] && in_flight[entry] && class_q[entry][cls];
    end
    logic [INFLIGHT_PER_QUEUE-1:0] thermometer;
    assign thermometer = at_least(members);
    assign class_full[cls] = thermometer[INFLIGHT_PER_QUEUE-1];
    assign class_inflight[cls] = count_of(thermometer);
  end

  // The first entry of a held queue to leave announces it, and the others
  // of that queue then retire quietly.
  assign release_now = fill_take && (|(hold_q & candidate_q));

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_release
    assign release_clear[entry] = release_now && (queue_q[entry] == candidate_fill_q.queue);
  end

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    localparam logic [TRACK_W-1:0] INDEX = TRACK_W'(entry);

    logic do_alloc;
    logic do_expect;
    logic do_response;
    logic do_timeout;
    logic do_fill;
    logic do_mark;
    logic do_hold;
    logic held;

    assign do_alloc = alloc_en && (alloc_index_q == INDEX);
    assign do_expect = expect_en && (expect_index == INDEX);
    assign do_response = rsp_act && (rsp_s2_q.tag.index == INDEX);
    assign do_timeout = timeout_act && (timeout_pick_q == INDEX);
    assign do_fill = fill_take && candidate_q[entry];
    assign do_mark     = mark_en && in_flight[entry] && expect_q[entry] && mark_match_q[entry] &&
        (slot_q[entry] == mark_slot);

    assign do_hold = hold_en && sub_match_q[entry] && in_flight[entry] &&
        (|(hold_mask & class_q[entry]));
    assign held = hold_q[entry] || do_hold;

    assign state_write[entry] = do_alloc || do_response || do_timeout || do_fill;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[entry]     <= ENTRY_FREE;
        gen_q[entry]       <= 1'b0;
        expired_q[entry]   <= 1'b0;
        timed_out_q[entry] <= 1'b0;
        waiting_q[entry]   <= 1'b0;
        hold_q[entry]      <= 1'b0;
        expect_q[entry]    <= 1'b0;
      end else begin
        if (do_alloc) begin
          state_q[entry]     <= ENTRY_OUT;
          gen_q[entry]       <= !gen_q[entry];
          timed_out_q[entry] <= 1'b0;
          waiting_q[entry]   <= 1'b0;
          expect_q[entry]    <= 1'b0;
        end else if (do_response) begin
          // A held entry leaves through Fill, so that its queue is announced
          // in an event-lane cycle and stays counted until then.
          if (state_q[entry] == ENTRY_FENCE) begin
            state_q[entry] <= ENTRY_FREE;
          end else begin
            state_q[entry] <= (expect_q[entry] || held) ? ENTRY_FILL : ENTRY_FREE;
          end
        end else if (do_timeout) begin
          if (state_q[entry] == ENTRY_FENCE) begin
            state_q[entry] <= ENTRY_FREE;
          end else begin
            state_q[entry]     <= (expect_q[entry] || held) ? ENTRY_FILL : ENTRY_FENCE;
            timed_out_q[entry] <= 1'b1;
          end
        end else if (do_fill) begin
          state_q[entry] <= timed_out_q[entry] ? ENTRY_FENCE : ENTRY_FREE;
        end

        if (do_expect) begin
          expect_q[entry] <= expect_length;
        end

        if (do_mark) begin
          waiting_q[entry] <= 1'b1;
        end

        if (do_alloc || release_clear[entry]) begin
          hold_q[entry] <= 1'b0;
        end else if (do_hold) begin
          hold_q[entry] <= 1'b1;
        end

        if (state_write[entry]) begin
          expired_q[entry] <= 1'b0;
        end else if (expire_now[entry]) begin
          expired_q[entry] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (do_alloc) begin
        queue_q[entry]    <= alloc_queue;
        class_q[entry]    <= CLASSES'(1) << alloc_queue[CLASS_W-1:0];
        stamp_q[entry]    <= now_q;
        deadline_q[entry] <= now_q + rsp_timeout_cycles;
      end else if (do_timeout || do_fill) begin
        deadline_q[entry] <= now_q + rsp_timeout_cycles;
      end

      if (do_expect) begin
        slot_q[entry] <= expect_slot;
      end

      if (do_hold) begin
        hold_length_q[entry] <= '0;
        hold_slot_q[entry]   <= '0;
        for (int cls = 0; cls < CLASSES; cls++) begin
          if (class_q[entry][cls]) begin
            hold_length_q[entry] <= hold_length[cls];
            hold_slot_q[entry]   <= hold_slot[cls];
          end
        end
      end

      if (do_response) begin
        fill_length_q[entry] <= rsp_fill_length;
      end else if (do_timeout) begin
        fill_length_q[entry] <= reconcile_length;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Indirect read
  // ---------------------------------------------------------------------------

  always_comb begin
    tracker_entry_t entry_or;
    logic [CYCLES_W-1:0] stamp;
    entry_or = '0;
    stamp = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_or.valid = entry_or.valid | (in_flight[entry] & ind_select[entry]);
      entry_or.queue = entry_or.queue | (queue_q[entry] & {QUEUE_W{ind_select[entry]}});
      entry_or.expect_length = entry_or.expect_length | (expect_q[entry] & ind_select[entry]);
      stamp = stamp | (stamp_q[entry] & {CYCLES_W{ind_select[entry]}});
    end
    entry_or.age = now_q - stamp;
    ind_entry = entry_or;
  end

endmodule
