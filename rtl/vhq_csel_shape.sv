// =============================================================================
// vhq_csel_shape.sv
// Shaper answers and subscriber tiers at the selector output
// =============================================================================

module vhq_csel_shape
  import vhq_pkg::*;
  import vhq_csel_pkg::*;
  import vhq_shaper_pkg::*;
#(
    parameter int unsigned NUM_SUBS     = 2048,
    parameter int unsigned ANSWER_SLOTS = 16,
    parameter int unsigned GROUPS       = 1 << GROUP_W
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // shaper answers, one per decision
    input  logic                       shaper_csel_answer_valid,
    input  shaper_answer_t             shaper_csel_answer,
    // subscriber return waiting for entry
    input  logic           [SUB_W-1:0] return_sub,
    output logic                       return_owed,
    // head of the output queue
    input  logic                       queue_valid,
    input  out_entry_t                 queue_entry,
    output logic                       queue_ready,
    // group structure
    output logic                       csel_dwrr_head_valid,
    input  logic                       csel_dwrr_head_ready,
    output sub_head_t                  csel_dwrr_head,
    // re-keys applied here and not sent on
    output logic [REKEY_COUNT_W-1:0]   shape_rekeys
);

  localparam int unsigned ROW_ADDR_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned ANSWER_INDEX_W = $clog2(ANSWER_SLOTS);
  localparam int unsigned SKIP_W = 4;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [SUB_W-1:0]   sub;
    shaper_tier_e       tier;
  } answer_slot_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // answer slots
  logic         [  ANSWER_SLOTS-1:0]                     slot_valid_q;
  logic         [  ANSWER_SLOTS-1:0][ANSWER_INDEX_W-1:0] slot_ahead_q;
  logic         [ANSWER_INDEX_W-1:0]                     slot_ahead_new;
  logic         [ANSWER_INDEX_W-1:0]                     slot_ahead_held;
  logic                                                  slot_answer_match;
  logic                                                  answer_head_group;
  answer_slot_t [  ANSWER_SLOTS-1:0]                     slot_q;
  logic         [  ANSWER_SLOTS-1:0]                     slot_match;
  logic         [  ANSWER_SLOTS-1:0]                     slot_group_head;
  logic         [  ANSWER_SLOTS-1:0]                     slot_group_answer;
  logic         [  ANSWER_SLOTS-1:0]                     slot_consume;
  logic         [  ANSWER_SLOTS-1:0]                     slot_free;
  logic         [ANSWER_INDEX_W-1:0]                     slot_write_index;
  logic                                                  slot_write_any;
  logic                                                  slot_store;
  answer_slot_t                                          answer_in;
  answer_slot_t                                          answer_stored;
  shaper_tier_e                                          tier_answered;
  logic                                                  stored_found;
  logic                                                  bypass_found;

  // answers of records that left without them
  logic         [        GROUPS-1:0][        SKIP_W-1:0] skip_q;
  logic                                                  skip_answer;
  logic                                                  skip_head;
  logic                                                  skip_cancel;
  logic                                                  skip_up;
  logic                                                  skip_down;

  // head of the queue
  sub_head_t                                             head;
  logic                                                  served;
  logic                                                  needs_answer;
  logic                                                  paired;
  logic                                                  out_free;
  logic                                                  take;
  logic                                                  send;
  sub_head_t                                             head_out;

  // subscriber state
  logic         [      NUM_SUBS-1:0]                     sub_shaped_q;
  logic         [      NUM_SUBS-1:0]                     sub_excess_q;
  logic         [    ROW_ADDR_W-1:0]                     row;
  logic                                                  shaped_now;
  logic                                                  excess_now;
  logic                                                  shaped_next;
  logic                                                  excess_next;
  tier_e                                                 tier_held;

  // output register
  logic                                                  out_valid_q;
  sub_head_t                                             out_head_q;

  // re-keys kept
  logic                                                  rekey_kept;
  logic         [ REKEY_COUNT_W-1:0]                     rekeys_q;

  // ---------------------------------------------------------------------------
  // Answer slots
  // ---------------------------------------------------------------------------
  // Answers come in decision order, and the records of one group leave in
  // that order too, but a parked record lets records of other groups pass.
  // A record therefore takes the oldest answer of its group. Each slot counts
  // the older answers of its group still held, and the one with none ahead
  // is the oldest.

  assign head = queue_entry.head;
  assign served = (queue_entry.origin == ORIGIN_RECORD) && (head.kind == SUB_EV_SERVED);
  assign needs_answer = served && !queue_entry.unshaped;

  assign answer_in.group = shaper_csel_answer.group;
  assign answer_in.sub = shaper_csel_answer.sub;
  assign answer_in.tier = shaper_csel_answer.tier;

  always_comb begin
    answer_stored = '0;
    for (int slot = 0; slot < ANSWER_SLOTS; slot++) begin
      slot_group_head[slot]   = slot_valid_q[slot] && (slot_q[slot].group == head.decide.group);
      slot_group_answer[slot] = slot_valid_q[slot] && (slot_q[slot].group == answer_in.group);
      slot_match[slot]        = slot_group_head[slot] && (slot_ahead_q[slot] == '0);
      if (slot_match[slot]) begin
        answer_stored |= slot_q[slot];
      end
    end
  end

  assign stored_found = |slot_match;
  assign answer_head_group = (answer_in.group == head.decide.group);
  assign bypass_found = shaper_csel_answer_valid && !stored_found && !skip_head && answer_head_group;
  assign tier_answered = stored_found ? answer_stored.tier : answer_in.tier;
  assign paired = !needs_answer || stored_found || bypass_found;

  assign slot_consume = (take && served) ? slot_match : '0;
  // An answer that is not dropped has no skip count in its group, so the skip
  // test of the bypass is left out here to keep it off the store path.
  assign slot_store = shaper_csel_answer_valid && !skip_answer &&
      !(take && served && !stored_found && answer_head_group);
  assign slot_free = ~slot_valid_q;

  always_comb begin
    slot_write_index = '0;
    slot_write_any   = 1'b0;
    for (int slot = ANSWER_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_free[slot]) begin
        slot_write_index = ANSWER_INDEX_W'(slot);
        slot_write_any   = 1'b1;
      end
    end
  end

  // Older answers of the new answer's group
  // The count is taken before the head leaves and one is taken off at the
  // end, so the take is not on the adder path. At most one slot matches.
  always_comb begin
    slot_ahead_held = '0;
    for (int slot = 0; slot < ANSWER_SLOTS; slot++) begin
      slot_ahead_held += ANSWER_INDEX_W'(slot_group_answer[slot]);
    end
  end

  assign slot_answer_match = |(slot_group_answer & slot_match);
  assign slot_ahead_new = (take && served && slot_answer_match) ? slot_ahead_held - 1'b1 :
      slot_ahead_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_ahead_q <= '0;
    end else begin
      for (int slot = 0; slot < ANSWER_SLOTS; slot++) begin
        if (slot_consume[slot]) begin
          slot_valid_q[slot] <= 1'b0;
        end else if ((slot_consume != '0) && slot_group_head[slot]) begin
          slot_ahead_q[slot] <= slot_ahead_q[slot] - 1'b1;
        end
      end
      if (slot_store && slot_write_any) begin
        slot_valid_q[slot_write_index] <= 1'b1;
        slot_ahead_q[slot_write_index] <= slot_ahead_new;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_store && slot_write_any) begin
      slot_q[slot_write_index] <= answer_in;
    end
  end

  // An unshaped record leaves without its answer. It takes the oldest answer
  // of its group when one is held, and otherwise the group counts one answer
  // to drop, which is the next to arrive, because answers and records of a
  // group keep decision order.
  assign skip_answer   = shaper_csel_answer_valid && (skip_q[answer_in.group] != '0);
  assign skip_head     = skip_q[head.decide.group] != '0;

  // An unshaped record that leaves beside an answer of its own group either
  // drops that answer or takes it, and its skip count holds both ways. The
  // update therefore leaves that case alone and does not wait for the skip
  // test of the head.
  assign skip_cancel = take && served && !needs_answer && !stored_found &&
      shaper_csel_answer_valid && answer_head_group;
  assign skip_up = take && served && !needs_answer && !stored_found &&
      !(shaper_csel_answer_valid && answer_head_group);
  assign skip_down = skip_answer && !skip_cancel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        logic up;
        logic down;
        up   = skip_up && (head.decide.group == GROUP_W'(g));
        down = skip_down && (answer_in.group == GROUP_W'(g));
        if (up && !down) begin
          skip_q[g] <= skip_q[g] + 1'b1;
        end else if (down && !up) begin
          skip_q[g] <= skip_q[g] - 1'b1;
        end
      end
    end
  end

  // A subscriber return waits while an answer of that subscriber is held, so
  // the record that answer belongs to reaches the output first.
  always_comb begin
    return_owed = shaper_csel_answer_valid && (answer_in.sub == return_sub);
    for (int slot = 0; slot < ANSWER_SLOTS; slot++) begin
      return_owed |= slot_valid_q[slot] && (slot_q[slot].sub == return_sub);
    end
  end

  // ---------------------------------------------------------------------------
  // Subscriber shaping state
  // ---------------------------------------------------------------------------
  // Shaped is set from an answer and cleared by the unshaped return. Excess
  // holds the tier of the last charge. Both change only as entries leave, so
  // every entry sees the state left by the entries ahead of it.

  assign row        = ROW_ADDR_W'(head.decide.sub);
  assign shaped_now = sub_shaped_q[row];
  assign excess_now = sub_excess_q[row];
  assign tier_held  = excess_now ? TIER_EXCESS : TIER_COMMITTED;

  always_comb begin
    head_out    = head;
    send        = queue_entry.send;
    shaped_next = shaped_now;
    excess_next = excess_now;
    unique case (queue_entry.origin)
      ORIGIN_UNSHAPED: begin
        send = queue_entry.send && shaped_now;
        if (shaped_now) begin
          shaped_next = 1'b0;
          excess_next = (head.head.tier == TIER_EXCESS);
        end
      end
      ORIGIN_COMMITTED: begin
        send               = queue_entry.send && !shaped_now && excess_now;
        excess_next        = excess_now && shaped_now;
        head_out.head.tier = TIER_COMMITTED;
      end
      default: begin
        head_out.head.tier = tier_held;
        if (served && !needs_answer) begin
          excess_next        = 1'b0;
          head_out.head.tier = TIER_COMMITTED;
        end else if (needs_answer) begin
          if (tier_answered == SHAPER_TIER_SHAPED) begin
            head_out.shaped = 1'b1;
            shaped_next     = 1'b1;
          end else begin
            excess_next        = (tier_answered == SHAPER_TIER_EXCESS);
            head_out.head.tier = excess_next ? TIER_EXCESS : TIER_COMMITTED;
          end
        end else if (head.kind == SUB_EV_ACTIVATE) begin
          // A shaped subscriber rejoins only by its return
          send = !shaped_now;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_shaped_q <= '0;
      sub_excess_q <= '0;
    end else if (take) begin
      sub_shaped_q[row] <= shaped_next;
      sub_excess_q[row] <= excess_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  assign out_free    = !out_valid_q || csel_dwrr_head_ready;
  assign queue_ready = out_free && paired;
  assign take        = queue_valid && queue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= take && send;
    end
  end

  always_ff @(posedge clk) begin
    if (take && send) begin
      out_head_q <= head_out;
    end
  end

  assign csel_dwrr_head_valid = out_valid_q;
  assign csel_dwrr_head       = out_head_q;

  // ---------------------------------------------------------------------------
  // Re-keys kept
  // ---------------------------------------------------------------------------
  // A committed return that is not sent on is applied here alone. A
  // subscriber without a head rejoins in the committed tier it leaves, and
  // one held by the shaper rejoins in the tier of its own return.

  assign rekey_kept = take && (queue_entry.origin == ORIGIN_COMMITTED) && !send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rekeys_q <= '0;
    end else if (rekey_kept && (rekeys_q != '1)) begin
      rekeys_q <= rekeys_q + 1'b1;
    end
  end

  assign shape_rekeys = rekeys_q;

  // Only the tier is taken here. The port stage takes the group mark.
  logic unused_answer;

  assign unused_answer = ^{shaper_csel_answer.port, shaper_csel_answer.group_shaped,
                           shaper_csel_answer.peak_ready_ns, shaper_csel_answer.committed_ready_ns,
                           shaper_csel_answer.group_ready_ns};

endmodule
