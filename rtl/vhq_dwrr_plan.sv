// =============================================================================
// vhq_dwrr_plan.sv
// Stage 1 plan of a DWRR operation
// =============================================================================

module vhq_dwrr_plan
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
(
    input  dwrr_op_t                            op_p1,
    input  group_state_t                        state_p1,
    input  ring_entry_t                         refile_entry_p1,
    input  saved_deficit_t                      saved_p1,
    input  logic                                rekey_files_p1,
    output logic                                plan_walk_p1,
    output logic                                plan_file_p1,
    output logic                                plan_output_p1,
    output head_action_e                        plan_head_p1,
    output ring_entry_t                         plan_entry_p1,
    output logic                                plan_misnamed_p1,
    output logic           [WORK_DEFICIT_W-1:0] remainder_p1,
    output logic                                plan_file_sends_p1,
    output logic                                plan_answer_p1,
    output head_t                               plan_answer_head_p1
);

  logic                             served_p1;
  logic                             rekey_head_p1;
  logic                             charge_p1;
  tier_e                            next_tier_p1;
  logic                             committed_waiting_p1;
  logic                             tier_blocked_p1;
  logic                             credit_room_p1;
  ring_state_t                      ring_next_p1;
  logic        [ WHEEL_INDEX_W-1:0] period_next_p1;
  logic        [      PERIOD_W-1:0] period_full_next_p1;
  logic        [         LEN_W-1:0] charge_length_p1;
  logic signed [WORK_DEFICIT_W+2:0] stay_margin_p1;
  logic signed [WORK_DEFICIT_W+2:0] credit_margin_p1;
  logic signed [WORK_DEFICIT_W+1:0] remainder_wide_p1;
  logic        [     DEFICIT_W-1:0] saved_deficit_p1;
  logic signed [WORK_DEFICIT_W+1:0] join_margin_p1;

  // ---------------------------------------------------------------------------
  // Stay, credit or give way
  // ---------------------------------------------------------------------------
  // A head that gives way is credited one more round at once when it would
  // be the only entry of that round: its own slot and the next are empty, or
  // the next round starts a period whose coarse slot is due later.

  assign served_p1 = (op_p1.kind == OP_SERVED) || (op_p1.kind == OP_RESELECT);

  // A re-key of the head moves it to the committed tier where it stands.
  assign rekey_head_p1 = (op_p1.kind == OP_ACTIVATE) && op_p1.rekey && !op_p1.refile
      && state_p1.head_valid && (state_p1.head_sub == op_p1.next.sub);

  // A served or re-selected record that does not name the head is dropped.
  assign plan_misnamed_p1 = served_p1 && !op_p1.refile
      && !(state_p1.head_valid && (state_p1.head_sub == op_p1.named_sub));
  assign charge_p1 = (op_p1.kind == OP_SERVED);
  assign charge_length_p1 = charge_p1 ? op_p1.served_length : '0;
  assign next_tier_p1 = op_p1.next.tier;
  assign committed_waiting_p1 = (state_p1.ring[TIER_COMMITTED].count != '0);
  assign tier_blocked_p1 = (next_tier_p1 == TIER_EXCESS) && committed_waiting_p1;
  assign ring_next_p1 = state_p1.ring[next_tier_p1];
  assign period_full_next_p1 = ring_next_p1.round[ROUND_W-1:WHEEL_INDEX_W] + 1'b1;
  assign period_next_p1 = period_full_next_p1[WHEEL_INDEX_W-1:0];
  assign credit_room_p1 = !ring_next_p1.map[{1'b0, ring_next_p1.round[WHEEL_INDEX_W-1:0]}]
      && ((ring_next_p1.round[WHEEL_INDEX_W-1:0] != '1) ?
      !ring_next_p1.map[{1'b0, ring_next_p1.round[WHEEL_INDEX_W-1:0] + 1'b1}] :
      (!ring_next_p1.map[{1'b1, period_next_p1}]
      || far_slot(
      ring_next_p1.first_due[period_next_p1][ROUND_W-1:WHEEL_INDEX_W], period_full_next_p1
  ) || (ring_next_p1.uniform[period_next_p1] &&
        (ring_next_p1.first_due[period_next_p1] > {period_full_next_p1, WHEEL_INDEX_W'(0)}) &&
        (ring_next_p1.first_due[period_next_p1][ROUND_W-1:WHEEL_INDEX_W] == period_full_next_p1))));

  assign remainder_wide_p1 = $signed(
      {2'b00, state_p1.head_deficit}
  ) - $signed(
      {{(WORK_DEFICIT_W + 2 - LEN_W) {1'b0}}, charge_length_p1}
  );
  // A subscriber back from the shaper joins with the deficit it left with.
  assign saved_deficit_p1 = saved_p1.valid ? saved_p1.deficit : '0;
  assign join_margin_p1 = $signed(
      {{(WORK_DEFICIT_W + 2 - DEFICIT_W) {1'b0}}, saved_deficit_p1}
  ) + $signed(
      {{(WORK_DEFICIT_W + 2 - QUANTUM_W) {1'b0}}, op_p1.quantum}
  ) - $signed(
      {{(WORK_DEFICIT_W + 2 - LEN_W) {1'b0}}, op_p1.next.length}
  );

  always_comb begin
    if (op_p1.kind == OP_ACTIVATE) begin
      remainder_p1 = WORK_DEFICIT_W'(saved_deficit_p1);
    end else begin
      remainder_p1 = remainder_wide_p1[WORK_DEFICIT_W+1] ? '0 :
          remainder_wide_p1[WORK_DEFICIT_W-1:0];
    end
  end
  assign stay_margin_p1 = $signed(
      {3'b000, state_p1.head_deficit}
  ) - $signed(
      {{(WORK_DEFICIT_W + 3 - LEN_W) {1'b0}}, charge_length_p1}
  ) - $signed(
      {{(WORK_DEFICIT_W + 3 - LEN_W) {1'b0}}, op_p1.next.length}
  );
  assign credit_margin_p1 = stay_margin_p1 + $signed(
      {{(WORK_DEFICIT_W + 3 - QUANTUM_W) {1'b0}}, op_p1.quantum}
  );

  always_comb begin
    plan_walk_p1   = 1'b0;
    plan_file_p1   = 1'b0;
    plan_output_p1 = 1'b1;
    plan_head_p1   = HEAD_KEEP;

    unique case (op_p1.kind)
      OP_WALK: begin
        if (op_p1.refile) begin
          plan_walk_p1   = op_p1.refile_pop;
          plan_file_p1   = op_p1.refile_file;
          plan_output_p1 = 1'b0;
        end else begin
          plan_walk_p1 = 1'b1;
        end
      end
      OP_ACTIVATE: begin
        if (rekey_head_p1) begin
          plan_head_p1   = HEAD_TIER;
          plan_output_p1 = 1'b0;
        end else if (op_p1.shaped || (op_p1.rekey && !rekey_files_p1)) begin
          // a re-key of a subscriber committed or shaped changes nothing
          plan_output_p1 = 1'b0;
        end else if (state_p1.head_valid) begin
          plan_file_p1   = 1'b1;
          plan_output_p1 = 1'b0;
        end else if (!join_margin_p1[WORK_DEFICIT_W+1]) begin
          plan_head_p1 = HEAD_NEW;
        end else begin
          plan_file_p1 = 1'b1;
          plan_walk_p1 = 1'b1;
          plan_head_p1 = HEAD_CLEAR;
        end
      end
      default: begin
        plan_head_p1 = HEAD_CLEAR;
        plan_walk_p1 = 1'b1;
        if (plan_misnamed_p1) begin
          plan_head_p1   = HEAD_KEEP;
          plan_walk_p1   = 1'b0;
          plan_output_p1 = 1'b0;
        end else if (served_p1 && op_p1.next.valid && !op_p1.shaped && state_p1.head_valid) begin
          if (!tier_blocked_p1 && !stay_margin_p1[WORK_DEFICIT_W+2]) begin
            plan_head_p1 = HEAD_STAY;
            plan_walk_p1 = 1'b0;
          end else if (!tier_blocked_p1 && credit_room_p1
              && !credit_margin_p1[WORK_DEFICIT_W+2]) begin
            plan_head_p1 = HEAD_CREDIT;
            plan_walk_p1 = 1'b0;
          end else begin
            plan_file_p1 = 1'b1;
          end
        end
      end
    endcase
  end

  // Joiners and heads that give way count as credited for the current round,
  // so a joiner lands at the tail of a later round than the current one.
  always_comb begin
    plan_entry_p1        = '0;
    plan_entry_p1.sub    = (op_p1.kind == OP_ACTIVATE) ? op_p1.next.sub : state_p1.head_sub;
    plan_entry_p1.cls    = op_p1.next.cls;
    plan_entry_p1.length = op_p1.next.length;
    if (op_p1.kind == OP_ACTIVATE) begin
      plan_entry_p1.deficit = saved_deficit_p1;
      plan_entry_p1.due     = ring_next_p1.round;
    end else begin
      plan_entry_p1.deficit = (remainder_p1[WORK_DEFICIT_W-1:DEFICIT_W] != '0) ? '1 :
          remainder_p1[DEFICIT_W-1:0];
      plan_entry_p1.due = ring_next_p1.round;
    end
    plan_entry_p1.quantum       = op_p1.quantum;
    plan_entry_p1.quantum_recip = op_p1.quantum_recip;
    if (op_p1.refile) begin
      plan_entry_p1 = refile_entry_p1;
    end
  end

  // ---------------------------------------------------------------------------
  // Answer in stage 1
  // ---------------------------------------------------------------------------
  // A served or re-selected record is answered here when its next head is
  // already known: the head itself when it stays or is credited one more
  // round, the current candidate, or, when the head's round is drained, the
  // next candidate. The old head is filed one round later at least, so it
  // never comes ahead of either. A group left without entries answers with no
  // head. The walk behind the answer takes the same entry.

  tier_e                            walk_ring_p1;
  logic                             walk_committed_p1;
  logic                             wheel_empty_p1;
  candidate_t                       candidate_p1;
  logic       [2*WHEEL_INDEX_W-1:0] next_round_p1;
  logic       [  WHEEL_INDEX_W-1:0] next_index_p1;
  logic                             next_spliced_p1;

  // A filed entry credited one quantum covers its frame in the next round.
  always_comb begin
    unique case (op_p1.kind)
      OP_ACTIVATE: plan_file_sends_p1 = !op_p1.rekey && !join_margin_p1[WORK_DEFICIT_W+1];
      OP_SERVED, OP_RESELECT: plan_file_sends_p1 = !credit_margin_p1[WORK_DEFICIT_W+2];
      default: plan_file_sends_p1 = 1'b0;
    endcase
    if (op_p1.refile) begin
      plan_file_sends_p1 = 1'b0;
    end
  end

  assign walk_committed_p1 = committed_waiting_p1
      || (plan_file_p1 && (next_tier_p1 == TIER_COMMITTED));
  assign walk_ring_p1 = walk_committed_p1 ? TIER_COMMITTED : TIER_EXCESS;
  assign wheel_empty_p1 = !committed_waiting_p1 && (state_p1.ring[TIER_EXCESS].count == '0)
      && !plan_file_p1;

  // A next candidate kept in the last round of a period waits in the coarse
  // slot of the next period. The walk splices that slot only while it stays
  // uniform, so the candidate is used only then.
  assign next_round_p1 = state_p1.ring[state_p1.next.ring].round[2*WHEEL_INDEX_W-1:0];
  assign next_index_p1 = next_round_p1[WHEEL_INDEX_W+:WHEEL_INDEX_W] + 1'b1;
  assign next_spliced_p1 = (next_round_p1[WHEEL_INDEX_W-1:0] != '1)
      || state_p1.ring[state_p1.next.ring].uniform[next_index_p1];

  always_comb begin
    candidate_p1 = '0;
    if (state_p1.current.valid && (state_p1.current.ring == walk_ring_p1)) begin
      candidate_p1 = state_p1.current;
    end else if (state_p1.drained[walk_ring_p1] && state_p1.next.valid
        && (state_p1.next.ring == walk_ring_p1) && next_spliced_p1) begin
      candidate_p1 = state_p1.next;
    end
    if (state_p1.ring[walk_ring_p1].cascading) begin
      candidate_p1.valid = 1'b0;
    end
  end

  always_comb begin
    plan_answer_p1      = 1'b0;
    plan_answer_head_p1 = '0;
    if (served_p1 && !op_p1.refile && !plan_misnamed_p1) begin
      unique case (plan_head_p1)
        HEAD_STAY, HEAD_CREDIT: begin
          plan_answer_p1            = 1'b1;
          plan_answer_head_p1       = op_p1.next;
          plan_answer_head_p1.valid = 1'b1;
          plan_answer_head_p1.sub   = state_p1.head_sub;
        end
        HEAD_CLEAR: begin
          if (wheel_empty_p1) begin
            plan_answer_p1 = 1'b1;
          end else if (candidate_p1.valid) begin
            plan_answer_p1             = 1'b1;
            plan_answer_head_p1.valid  = 1'b1;
            plan_answer_head_p1.sub    = candidate_p1.sub;
            plan_answer_head_p1.cls    = candidate_p1.cls;
            plan_answer_head_p1.length = candidate_p1.length;
            plan_answer_head_p1.tier   = candidate_p1.ring;
          end
        end
        default: ;
      endcase
    end

    // The port stage is told of a head whose tier changes.
    if (rekey_head_p1 && (state_p1.head_tier != op_p1.next.tier)) begin
      plan_answer_p1             = 1'b1;
      plan_answer_head_p1.valid  = 1'b1;
      plan_answer_head_p1.sub    = state_p1.head_sub;
      plan_answer_head_p1.cls    = state_p1.head_cls;
      plan_answer_head_p1.length = state_p1.head_length;
      plan_answer_head_p1.tier   = op_p1.next.tier;
    end
  end

  // the ring fields the plan does not read
  logic unused_fields;
  assign unused_fields = ^{ring_next_p1.count, ring_next_p1.cascading, ring_next_p1.lists,
                           op_p1.out_kind, op_p1.misnamed, op_p1.group, op_p1.cfg_bank, op_p1.refile_ring,
                           op_p1.refile_stack, op_p1.answered, op_p1.followable,
                           state_p1.ring[TIER_EXCESS]};

endmodule
