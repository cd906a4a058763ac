// =============================================================================
// vhq_dwrr_credit.sv
// Lazy credits of a block and rounds of a filed entry
// =============================================================================

module vhq_dwrr_credit
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
(
    input  logic                                                clk,
    // stage 2: block as read and the entry to file
    input  logic                                                valid_p2,
    input  ring_entry_t [BLOCK_ENTRIES-1:0]                     entry_p2,
    input  ring_entry_t                                         entry_new_p2,
    // stage 3 and 4 enables
    input  logic                                                valid_p3,
    input  logic                                                valid_p4,
    input  logic        [      ROUND_W-1:0]                     base_new_p4,
    // stage 5: results
    output ring_entry_t [BLOCK_ENTRIES-1:0]                     entry_p5,
    output logic        [BLOCK_ENTRIES-1:0]                     can_send_p5,
    output logic        [BLOCK_ENTRIES-1:0][WORK_DEFICIT_W-1:0] deficit_p5,
    output logic        [      ROUND_W-1:0]                     lag_new_p5,
    output logic        [      ROUND_W-1:0]                     due_new_p5
);

  localparam int unsigned NEED_SUM_W = LEN_W + QRECIP_W;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  ring_entry_t [ BLOCK_ENTRIES-1:0]                entry_p3;
  logic        [ BLOCK_ENTRIES-1:0][DEFICIT_W-1:0] shortfall_p3;
  logic        [     DEFICIT_W-1:0]                shortfall_new_p3;
  logic        [      QRECIP_W-1:0]                recip_new_p3;

  ring_entry_t [ BLOCK_ENTRIES-1:0]                entry_p4;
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
  // Stage 2: shortfalls
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (valid_p2) begin
      entry_p3         <= entry_p2;
      recip_new_p3     <= entry_new_p2.quantum_recip;
      shortfall_new_p3 <= shortfall(entry_new_p2.length, entry_new_p2.deficit);
      for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
        shortfall_p3[pos] <= shortfall(entry_p2[pos].length, entry_p2[pos].deficit);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: credits and the rounds of the filed entry
  // ---------------------------------------------------------------------------
  // A filed entry needs floor(shortfall * quantum_recip / 2^24) + 1 rounds,
  // which never exceeds the exact count and falls short of it by one at most.
  // The multiply is split over stages 3 and 4 on the two halves of the
  // reciprocal.

  always_ff @(posedge clk) begin
    if (valid_p3) begin
      entry_p4 <= entry_p3;
      shortfall_p4 <= shortfall_p3;
      need_low_p4  <= HALF_PRODUCT_W'(shortfall_new_p3[LEN_W-1:0])
          * HALF_PRODUCT_W'(recip_new_p3[RECIP_HALF_W-1:0]);
      need_high_p4 <= HALF_PRODUCT_W'(shortfall_new_p3[LEN_W-1:0])
          * HALF_PRODUCT_W'(recip_new_p3[QRECIP_W-1:RECIP_HALF_W]);
      for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
        credit_p4[pos] <= PRODUCT_W'(entry_p3[pos].lag) * PRODUCT_W'(entry_p3[pos].quantum);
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
      entry_p5   <= entry_p4;
      lag_new_p5 <= ROUND_W'(need_new_p4) + ROUND_W'(1);
      due_new_p5 <= base_new_p4 + ROUND_W'(need_new_p4) + ROUND_W'(1);
      for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
        can_send_p5[pos] <= credit_p4[pos] > PRODUCT_W'(shortfall_p4[pos]);
        deficit_p5[pos] <= deficit_saturate(
            (PRODUCT_W + 1)'(entry_p4[pos].deficit) + (PRODUCT_W + 1)'(credit_p4[pos])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------
  // Shortfalls stay below 2^14, so their top bits are always zero.

  logic unused_fields;
  assign unused_fields = ^{entry_new_p2, shortfall_new_p3, shortfall_p3};

endmodule
