// =============================================================================
// vhq_heap_choose.sv
// WF2Q+ choice of a heap group's next head
// =============================================================================

module vhq_heap_choose
  import vhq_pkg::*;
  import vhq_stamp_pkg::*;
  import vhq_heap_pkg::*;
(
    input  logic                     clk,
    // order stage: every compare against the settled roots
    input  logic                     order_en,
    input  ext_stamp_t               order_vtime,
    input  logic       [  LEN_W-1:0] order_advance,
    input  logic                     order_child_valid,
    input  logic                     order_restart,
    input  heap_node_t               order_child,
    input  logic       [STAMP_W-1:0] order_service_start,
    input  logic       [STAMP_W-1:0] order_service_finish,
    input  heap_mins_t               order_roots,
    input  logic                     order_fresh_valid,
    input  logic                     order_fresh_eligible,
    input  heap_node_t               order_fresh,
    input  logic                     order_spare_valid,
    input  heap_node_t               order_spare,
    // choice, one cycle later
    output heap_node_t               child_node,
    output heap_sum_t                choice_eligible,
    output heap_sum_t                choice_first,
    output heap_sum_t                choice_bound,
    output ext_stamp_t               vtime_next,
    output logic                     child_eligible,
    output logic                     pick_bound,
    output logic                     pick_first,
    output logic                     pick_child,
    output logic                     pick_eligible,
    output logic                     transfer,
    output logic                     demote,
    output logic                     pick_fresh,
    output logic                     hold
);

  // ---------------------------------------------------------------------------
  // Order stage
  // ---------------------------------------------------------------------------
  // Every flag is taken against the settled root keys. Each is the sign of a
  // sum of at most four stamps, two carry-save levels ahead of one adder, so
  // no finish or advanced V is formed before a compare. The child's finish is
  // its start plus the record's finish less its start.

  function automatic logic sum_negative(
      input logic [STAMP_W-1:0] plus_a, input logic [STAMP_W-1:0] plus_b,
      input logic [STAMP_W-1:0] minus_c, input logic [STAMP_W-1:0] minus_d);
    logic [STAMP_W-1:0] sum_first;
    logic [STAMP_W-1:0] carry_first;
    logic [STAMP_W-1:0] sum_second;
    logic [STAMP_W-1:0] carry_second;
    sum_first = plus_a ^ plus_b ^ ~minus_c;
    carry_first = {
      (plus_a[STAMP_W-2:0] & plus_b[STAMP_W-2:0]) | (plus_a[STAMP_W-2:0] & ~minus_c[STAMP_W-2:0]) |
          (plus_b[STAMP_W-2:0] & ~minus_c[STAMP_W-2:0]),
      1'b1
    };
    sum_second = sum_first ^ carry_first ^ ~minus_d;
    carry_second = {
      (sum_first[STAMP_W-2:0] & carry_first[STAMP_W-2:0]) |
          (sum_first[STAMP_W-2:0] & ~minus_d[STAMP_W-2:0]) |
          (carry_first[STAMP_W-2:0] & ~minus_d[STAMP_W-2:0]),
      1'b1
    };
    return sum_sign(sum_second, carry_second, 1'b0);
  endfunction

  heap_sum_t                choice_eligible_q;
  heap_sum_t                choice_first_q;
  heap_sum_t                choice_bound_q;
  logic       [STAMP_W-1:0] choice_waiting_start_q;
  heap_sum_t                top_eligible;
  heap_key_t                top_waiting;
  heap_key_t                top_later;
  heap_sum_t                top_first;
  heap_sum_t                top_bound;
  tier_e                    tier_low;
  logic       [STAMP_W-1:0] vtime_value;
  logic       [STAMP_W-1:0] advance;

  logic                     child_valid_q;
  ext_stamp_t               base_q;
  logic                     eligible_in_q;
  logic                     waiting_in_q;
  logic                     child_in_q;
  logic                     bound_in_q;
  logic                     child_before_waiting_q;
  logic                     waiting_before_child_q;
  logic                     base_before_child_q;
  logic                     base_before_waiting_q;
  logic                     child_less_eligible_q;
  logic                     bound_less_eligible_q;
  logic                     bound_less_child_q;
  logic                     base_before_bound;
  logic                     waiting_before_bound;
  logic                     child_before_bound;
  logic                     first_less_eligible_q;
  logic                     base_before_eligible_q;
  logic                     fresh_in_q;
  logic                     fresh_waiting_q;
  logic                     fresh_raises_q;
  logic                     base_before_fresh_q;
  logic                     fresh_less_eligible_q;
  logic                     fresh_less_first_q;
  logic                     fresh_less_bound_q;
  logic                     bound_less_fresh_q;
  logic                     fresh_less_child_q;
  logic                     spare_waiting_q;
  logic                     spare_raises_q;
  logic                     base_before_spare_q;
  tier_e                    tier_snapshot;
  logic                     first_less_child_q;
  logic                     first_ties_bound_q;
  logic                     later_in_q;
  logic                     base_before_later_q;
  logic                     child_before_later_q;
  logic                     waiting_before_later_q;

  assign top_eligible = order_roots.eligible;
  assign top_waiting  = order_roots.waiting;
  assign top_later    = order_roots.waiting_later;
  assign top_first    = order_roots.first;
  assign top_bound    = order_roots.bound;
  assign vtime_value  = order_vtime.value;
  assign advance      = STAMP_W'(order_advance);

  always_comb begin
    tier_low = TIER_EXCESS;
    if ((top_eligible.valid && (top_eligible.node.tier == TIER_COMMITTED)) ||
        (top_waiting.valid && (top_waiting.tier == TIER_COMMITTED)) ||
        (order_child_valid && (order_child.tier == TIER_COMMITTED))) begin
      tier_low = TIER_COMMITTED;
    end
  end

  assign tier_snapshot = tier_low;

  // The child restarts at its finish after a served record and keeps its
  // start otherwise, and V advances only on a served record. Both selects
  // come from the input record, so every sum is made for each start and
  // advance and the select is left to the end.
  logic [STAMP_W-1:0] start_kept;
  logic [STAMP_W-1:0] start_served;
  logic [STAMP_W-1:0] child_start;
  logic               advance_on;

  assign start_kept   = order_child.start;
  assign start_served = order_child.finish;
  assign child_start  = order_restart ? start_served : start_kept;
  assign advance_on   = order_advance != '0;

  // V + L, the epoch carried by a select on an increment made from V alone
  logic [STAMP_W:0] base_sum;
  ext_stamp_t       base_advanced;

  assign base_sum = fast_add(vtime_value, advance, 1'b0);
  always_comb begin
    base_advanced.value = base_sum[STAMP_W-1:0];
    base_advanced.epoch = base_sum[STAMP_W] ? order_vtime.epoch + 1'b1 : order_vtime.epoch;
  end

  function automatic logic base_before(input logic [STAMP_W-1:0] vtime,
                                       input logic [STAMP_W-1:0] step, input logic step_on,
                                       input logic [STAMP_W-1:0] stamp);
    logic with_step;
    logic without_step;
    with_step    = sum_negative(vtime, step, stamp, '0);
    without_step = stamp_less(vtime, stamp);
    return step_on ? with_step : without_step;
  endfunction

  function automatic logic pick_start(input logic restart, input logic served,
                                      input logic kept);
    return restart ? served : kept;
  endfunction

  always_ff @(posedge clk) begin
    if (order_en) begin
      child_valid_q <= order_child_valid;
      child_node <= order_child;
      child_node.start <= child_start;
      child_node.finish <= order_restart ?
          stamp_plus_service(start_served, order_service_finish, order_service_start) :
          stamp_plus_service(start_kept, order_service_finish, order_service_start);
      base_q <= advance_on ? base_advanced : order_vtime;
      eligible_in_q <= top_eligible.valid && (top_eligible.node.tier == tier_low);
      waiting_in_q <= top_waiting.valid && (top_waiting.tier == tier_low);
      bound_in_q <= top_bound.valid && (top_bound.node.tier == tier_low);
      child_in_q <= order_child_valid && (order_child.tier == tier_low);
      later_in_q <= top_later.valid && (top_later.tier == tier_low);

      // starts against V + L
      base_before_child_q <= pick_start(
          order_restart,
          base_before(vtime_value, advance, advance_on, start_served),
          base_before(vtime_value, advance, advance_on, start_kept)
      );
      base_before_waiting_q <= base_before(vtime_value, advance, advance_on, top_waiting.start);
      base_before_later_q <= base_before(vtime_value, advance, advance_on, top_later.start);
      base_before_eligible_q <=
          base_before(vtime_value, advance, advance_on, top_eligible.node.start);

      // a child inserted since the roots were taken
      fresh_in_q <= order_fresh_valid && order_fresh_eligible && (order_fresh.tier == tier_low);
      fresh_waiting_q <= order_fresh_valid && !order_fresh_eligible &&
          (order_fresh.tier == tier_low);
      fresh_raises_q <= order_fresh_valid && (order_fresh.tier == TIER_COMMITTED) &&
          (tier_snapshot == TIER_EXCESS);
      base_before_fresh_q <= base_before(vtime_value, advance, advance_on, order_fresh.start);
      fresh_less_eligible_q <= stamp_less(order_fresh.finish, top_eligible.node.finish);
      fresh_less_first_q <= stamp_less(order_fresh.finish, top_first.node.finish);
      fresh_less_bound_q <= stamp_less(order_fresh.finish, top_bound.node.finish);
      bound_less_fresh_q <= stamp_less(top_bound.node.finish, order_fresh.finish);
      spare_waiting_q <= order_spare_valid && (order_spare.tier == tier_low);
      spare_raises_q <= order_spare_valid && (order_spare.tier == TIER_COMMITTED) &&
          (tier_snapshot == TIER_EXCESS);
      base_before_spare_q <= base_before(vtime_value, advance, advance_on, order_spare.start);
      fresh_less_child_q <= pick_start(
          order_restart,
          sum_negative(order_fresh.finish, order_service_start, start_served, order_service_finish),
          sum_negative(order_fresh.finish, order_service_start, start_kept, order_service_finish)
      );

      // starts against each other, for a jump
      child_before_waiting_q <= pick_start(
          order_restart,
          stamp_less(start_served, top_waiting.start),
          stamp_less(start_kept, top_waiting.start)
      );
      waiting_before_child_q <= pick_start(
          order_restart,
          stamp_less(top_waiting.start, start_served),
          stamp_less(top_waiting.start, start_kept)
      );
      child_before_later_q <= pick_start(
          order_restart,
          stamp_less(start_served, top_later.start),
          stamp_less(start_kept, top_later.start)
      );
      waiting_before_later_q <= stamp_less(top_waiting.start, top_later.start);

      // finishes
      child_less_eligible_q <= pick_start(
          order_restart,
          sum_negative(start_served, order_service_finish, order_service_start,
                       top_eligible.node.finish),
          sum_negative(start_kept, order_service_finish, order_service_start,
                       top_eligible.node.finish)
      );
      bound_less_child_q <= pick_start(
          order_restart,
          sum_negative(top_bound.node.finish, order_service_start, start_served,
                       order_service_finish),
          sum_negative(top_bound.node.finish, order_service_start, start_kept,
                       order_service_finish)
      );
      bound_less_eligible_q <= stamp_less(top_bound.node.finish, top_eligible.node.finish);
      first_less_child_q <= pick_start(
          order_restart,
          sum_negative(top_first.node.finish, order_service_start, start_served,
                       order_service_finish),
          sum_negative(top_first.node.finish, order_service_start, start_kept,
                       order_service_finish)
      );
      first_less_eligible_q <= stamp_less(top_first.node.finish, top_eligible.node.finish);
      first_ties_bound_q <= top_first.node.finish == top_bound.node.finish;

      choice_eligible_q <= top_eligible;
      choice_waiting_start_q <= top_waiting.start;
      choice_first_q <= top_first;
      choice_bound_q <= top_bound;
    end
  end

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------
  // A node read may return only in the order cycle, so the root nodes are
  // registered there and the compares of the bound owner's start, which no
  // key holds, are made in the choice cycle. The roots do not change between
  // the order stage and the commit.

  assign choice_eligible = choice_eligible_q;
  assign choice_first = choice_first_q;
  assign choice_bound = choice_bound_q;

  assign base_before_bound = stamp_less(base_q.value, choice_bound.node.start);
  assign waiting_before_bound = stamp_less(choice_waiting_start_q, choice_bound.node.start);
  assign child_before_bound = stamp_less(child_node.start, choice_bound.node.start);

  // Only the lowest backlogged tier takes part. When none of its children has
  // reached V + L, V jumps to the smallest start of that tier. The waiting
  // bound is the smallest (tier, finish) of every waiting child, and the
  // first waiting minimum the smallest among those of the smallest start.
  // When the bound's owner has reached V it is a candidate itself. The first
  // minimum is one when no larger start has reached V, or when it ties the
  // bound. Otherwise, when the bound still beats the best candidate, a
  // waiting child might too, so every waiting child that has reached V moves
  // to the eligible heap and the choice is made again on the settled roots.

  logic jump;
  logic jump_to_child;
  logic bound_eligible;
  logic waiting_eligible;
  logic later_eligible;
  logic child_candidate;
  logic bound_candidate;
  logic later_reached;
  logic first_candidate;

  assign jump_to_child = child_in_q && (!waiting_in_q || !waiting_before_child_q);
  assign jump = !eligible_in_q && (waiting_in_q || child_in_q) &&
      (jump_to_child ? base_before_child_q : base_before_waiting_q);

  always_comb begin
    vtime_next = base_q;
    if (jump) begin
      vtime_next = ext_ahead_of(base_q, jump_to_child ? child_node.start : choice_waiting_start_q);
    end
  end

  always_comb begin
    if (!jump) begin
      child_eligible   = !base_before_child_q;
      bound_eligible   = !base_before_bound;
      waiting_eligible = !base_before_waiting_q;
      later_eligible   = !base_before_later_q;
    end else if (jump_to_child) begin
      child_eligible   = 1'b1;
      bound_eligible   = !child_before_bound;
      waiting_eligible = !child_before_waiting_q;
      later_eligible   = !child_before_later_q;
    end else begin
      child_eligible   = !waiting_before_child_q;
      bound_eligible   = !waiting_before_bound;
      waiting_eligible = 1'b1;
      later_eligible   = !waiting_before_later_q;
    end
  end

  // A child moved ahead sits in the eligible heap before its start is
  // reached. When the eligible root is such a child, no candidate below it
  // is known, so it goes back to waiting and the choice is made again.
  assign demote = eligible_in_q && base_before_eligible_q;

  assign child_candidate = child_in_q && child_eligible;
  assign bound_candidate = bound_in_q && bound_eligible;
  assign later_reached = later_in_q && later_eligible;
  assign first_candidate = waiting_in_q && waiting_eligible && !bound_candidate &&
      (!later_reached || (bound_in_q && first_ties_bound_q));
  logic pick_bound_any;
  logic pick_first_any;
  logic pick_child_any;
  logic pick_eligible_any;

  assign pick_bound_any = !demote && bound_candidate && (!eligible_in_q || bound_less_eligible_q) &&
      (!child_candidate || bound_less_child_q);
  assign pick_first_any = !demote && first_candidate && (!eligible_in_q || first_less_eligible_q) &&
      (!child_candidate || first_less_child_q);
  assign pick_child_any = !demote && !pick_bound_any && !pick_first_any && child_candidate &&
      (!eligible_in_q || child_less_eligible_q);
  assign pick_eligible_any = !demote && !pick_bound_any && !pick_first_any && !pick_child_any &&
      eligible_in_q;
  assign transfer = !demote && !hold && waiting_in_q && waiting_eligible && bound_in_q &&
      !bound_candidate && !first_candidate && (!fresh_in_q || bound_less_fresh_q) &&
      (!(pick_child_any || pick_eligible_any) || (pick_child_any && bound_less_child_q) ||
       (pick_eligible_any && bound_less_eligible_q));

  // A child inserted since the roots were taken is a candidate of its own
  // when it is eligible. The choice is made again on settled roots when it
  // could change the tier, the jump or the waiting children that have
  // reached V. A second inserted child, which is waiting, is checked for the
  // same.
  logic fresh_less_pick;

  assign hold = !demote && (fresh_raises_q || (fresh_in_q && jump) ||
                            (fresh_waiting_q && (jump || !base_before_fresh_q)) ||
                            spare_raises_q || (spare_waiting_q && (jump || !base_before_spare_q)));
  assign fresh_less_pick = pick_bound_any ? fresh_less_bound_q :
      pick_first_any ? fresh_less_first_q :
      pick_child_any ? fresh_less_child_q :
      pick_eligible_any ? fresh_less_eligible_q : 1'b1;
  assign pick_fresh = !demote && !hold && !transfer && fresh_in_q && fresh_less_pick;
  assign pick_bound = pick_bound_any && !pick_fresh && !hold;
  assign pick_first = pick_first_any && !pick_fresh && !hold;
  assign pick_child = pick_child_any && !pick_fresh && !hold;
  assign pick_eligible = pick_eligible_any && !pick_fresh && !hold;

  logic unused_child_valid;
  assign unused_child_valid = ^{child_valid_q, order_fresh.child, order_fresh.cls,
                                order_fresh.length, order_spare.child, order_spare.cls,
                                order_spare.length, order_spare.finish};

endmodule
