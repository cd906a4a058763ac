// =============================================================================
// vhq_dwrr_credit.sv
// Lazy credits and round needs for one block
// =============================================================================

module vhq_dwrr_credit
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
(
    input  logic                                                clk,
    // stage 2: block as read
    input  logic                                                valid_p2,
    input  logic                                                walk_p2,
    input  ring_state_t                                         ring_p2,
    input  logic        [          POS_W:0]                     limit_p2,
    input  ring_entry_t [BLOCK_ENTRIES-1:0]                     entry_p2,
    input  ring_entry_t                                         entry_new_p2,
    // stage 3 and 4 enables
    input  logic                                                valid_p3,
    input  logic                                                valid_p4,
    // stage 5: results
    output ring_entry_t [BLOCK_ENTRIES-1:0]                     entry_p5,
    output logic        [BLOCK_ENTRIES-1:0]                     consider_p5,
    output logic                                                wrap_p5,
    output logic        [      ROUND_W-1:0]                     step_p5,
    output logic        [BLOCK_ENTRIES-1:0]                     can_send_p5,
    output logic        [BLOCK_ENTRIES-1:0][WORK_DEFICIT_W-1:0] deficit_p5,
    output logic        [BLOCK_ENTRIES-1:0][       ROUND_W-1:0] still_needed_p5,
    output logic        [      ROUND_W-1:0]                     still_needed_new_p5
);

  localparam int unsigned NEED_SUM_W = LEN_W + QRECIP_W;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic        [ BLOCK_ENTRIES-1:0]                credited_p2;
  logic        [ BLOCK_ENTRIES-1:0]                in_range_p2;
  logic        [ BLOCK_ENTRIES-1:0]                consider_p2;
  logic                                            wrap_p2;
  logic        [           POS_W:0]                available_p2;
  logic        [           POS_W:0]                take_p2;
  logic        [       ROUND_W-1:0]                step_p2;

  ring_entry_t [ BLOCK_ENTRIES-1:0]                entry_p3;
  logic        [ BLOCK_ENTRIES-1:0]                consider_p3;
  logic                                            wrap_p3;
  logic        [       ROUND_W-1:0]                step_p3;
  logic        [ BLOCK_ENTRIES-1:0][DEFICIT_W-1:0] shortfall_p3;
  logic        [     DEFICIT_W-1:0]                shortfall_new_p3;
  logic        [      QRECIP_W-1:0]                recip_new_p3;
  logic        [ BLOCK_ENTRIES-1:0][  ROUND_W-1:0] rounds_p3;

  ring_entry_t [ BLOCK_ENTRIES-1:0]                entry_p4;
  logic        [ BLOCK_ENTRIES-1:0]                consider_p4;
  logic                                            wrap_p4;
  logic        [       ROUND_W-1:0]                step_p4;
  logic        [ BLOCK_ENTRIES-1:0][  ROUND_W-1:0] rounds_p4;
  logic        [ BLOCK_ENTRIES-1:0][DEFICIT_W-1:0] shortfall_p4;
  logic        [ BLOCK_ENTRIES-1:0][PRODUCT_W-1:0] credit_p4;
  logic        [HALF_PRODUCT_W-1:0]                need_low_p4;
  logic        [HALF_PRODUCT_W-1:0]                need_high_p4;
  logic        [    NEED_SUM_W-1:0]                need_new_sum_p4;
  logic        [         LEN_W-1:0]                need_new_p4;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // length - deficit - 1, or zero for an entry that already covers its frame
  // (a head moved to the excess ring while committed entries wait)
  function automatic logic [DEFICIT_W-1:0] shortfall(input logic [LEN_W-1:0] length,
                                                     input logic [DEFICIT_W-1:0] deficit);
    logic [DEFICIT_W:0] difference;
    difference = (DEFICIT_W + 1)'(length) + {1'b1, ~deficit};
    return difference[DEFICIT_W] ? '0 : difference[DEFICIT_W-1:0];
  endfunction

  function automatic logic [WORK_DEFICIT_W-1:0] deficit_saturate(input logic [PRODUCT_W:0] value);
    if (value[PRODUCT_W:WORK_DEFICIT_W] != '0) begin
      return '1;
    end
    return value[WORK_DEFICIT_W-1:0];
  endfunction


  // ---------------------------------------------------------------------------
  // Stage 2: examine the block
  // ---------------------------------------------------------------------------
  // The walk looks at entries from the head position up to the end of the
  // block, the end of the ring or the lookahead limit. An entry already
  // credited in the current round marks a round boundary. When the boundary
  // is the first entry, the round advances (by one, or by the skip when the
  // round chose no head) and every entry looked at belongs to the new round.
  // Otherwise the walk stops short of the boundary and meets it next access.

  for (genvar pos = 0; pos < BLOCK_ENTRIES; pos++) begin : g_examine
    assign credited_p2[pos] = (entry_p2[pos].round == ring_p2.round);
  end

  assign available_p2 = (POS_W + 1)'(BLOCK_ENTRIES) - (POS_W + 1)'(ring_p2.head_pos);

  always_comb begin
    take_p2 = available_p2;
    if (ring_p2.count < COUNT_W'(take_p2)) begin
      take_p2 = (POS_W + 1)'(ring_p2.count);
    end
    if (limit_p2 < take_p2) begin
      take_p2 = limit_p2;
    end
  end

  always_comb begin
    logic boundary_seen;
    boundary_seen = 1'b0;
    wrap_p2       = walk_p2 && credited_p2[ring_p2.head_pos];
    for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
      in_range_p2[pos] = ((POS_W + 1)'(pos) >= (POS_W + 1)'(ring_p2.head_pos))
          && ((POS_W + 1)'(pos) < (POS_W + 1)'(ring_p2.head_pos) + take_p2);
      if (in_range_p2[pos] && ((POS_W + 1)'(pos) != (POS_W + 1)'(ring_p2.head_pos))
          && credited_p2[pos]) begin
        boundary_seen = 1'b1;
      end
      consider_p2[pos] = walk_p2 && in_range_p2[pos] && (wrap_p2 || !boundary_seen);
    end
  end

  assign step_p2 = (ring_p2.sent || (ring_p2.skip == '0)) ? ROUND_W'(1) : ring_p2.skip;

  always_ff @(posedge clk) begin
    if (valid_p2) begin
      entry_p3         <= entry_p2;
      consider_p3      <= consider_p2;
      wrap_p3          <= wrap_p2;
      step_p3          <= step_p2;
      recip_new_p3     <= entry_new_p2.quantum_recip;
      shortfall_new_p3 <= shortfall(entry_new_p2.length, entry_new_p2.deficit);
      for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
        rounds_p3[pos]    <= wrap_p2 ? step_p2 : ring_p2.round - entry_p2[pos].round;
        shortfall_p3[pos] <= shortfall(entry_p2[pos].length, entry_p2[pos].deficit);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: credits and rounds still needed
  // ---------------------------------------------------------------------------
  // An entry is credited rounds x quantum, where rounds is the lag behind the
  // ring's round, or the step when this access crosses the boundary. A new
  // entry's need is floor(shortfall * quantum_recip / 2^24) + 1, which never
  // exceeds the exact count and falls short of it by one at most. The
  // multiply is split over stages 3 and 4 on the two halves of the reciprocal.

  always_ff @(posedge clk) begin
    if (valid_p3) begin
      entry_p4 <= entry_p3;
      consider_p4 <= consider_p3;
      wrap_p4 <= wrap_p3;
      step_p4 <= step_p3;
      rounds_p4 <= rounds_p3;
      shortfall_p4 <= shortfall_p3;
      need_low_p4  <= HALF_PRODUCT_W'(shortfall_new_p3[LEN_W-1:0])
          * HALF_PRODUCT_W'(recip_new_p3[RECIP_HALF_W-1:0]);
      need_high_p4 <= HALF_PRODUCT_W'(shortfall_new_p3[LEN_W-1:0])
          * HALF_PRODUCT_W'(recip_new_p3[QRECIP_W-1:RECIP_HALF_W]);
      for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
        credit_p4[pos] <= PRODUCT_W'(rounds_p3[pos]) * PRODUCT_W'(entry_p3[pos].quantum);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: compare credit against the frame
  // ---------------------------------------------------------------------------

  assign need_new_sum_p4 = (NEED_SUM_W'(need_high_p4) << RECIP_HALF_W) + NEED_SUM_W'(need_low_p4);
  assign need_new_p4 = LEN_W'(need_new_sum_p4 >> QRECIP_W);

  always_ff @(posedge clk) begin
    if (valid_p4) begin
      consider_p5         <= consider_p4;
      wrap_p5             <= wrap_p4;
      step_p5             <= step_p4;
      still_needed_new_p5 <= ROUND_W'(need_new_p4) + ROUND_W'(1);
      entry_p5            <= entry_p4;
      for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
        can_send_p5[pos] <= credit_p4[pos] > PRODUCT_W'(shortfall_p4[pos]);
        deficit_p5[pos] <= deficit_saturate(
            (PRODUCT_W + 1)'(entry_p4[pos].deficit) + (PRODUCT_W + 1)'(credit_p4[pos])
        );
        still_needed_p5[pos] <= (ROUND_W'(entry_p4[pos].need) > rounds_p4[pos]) ?
            ROUND_W'(entry_p4[pos].need) - rounds_p4[pos] : ROUND_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------
  // Shortfalls stay below 2^14, so their top bits are always zero.

  logic unused_fields;
  assign unused_fields = ^{ring_p2, entry_new_p2, shortfall_new_p3, shortfall_p3};

endmodule
