// =============================================================================
// vhq_dwrr_target.sv
// Slot that the next walk of a group takes
// =============================================================================

module vhq_dwrr_target
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
(
    input  ring_state_t [        1:0] rings,
    input  logic                      file,
    input  tier_e                     file_ring,
    output tier_e                     walk_ring,
    output walk_mode_e                mode,
    output logic        [STACK_W-1:0] source,
    output logic        [ROUND_W-1:0] round_next,
    output slot_list_t                top,
    output logic        [STACK_W-1:0] pass_stack,
    output logic                      pass_empty
);

  ring_state_t                       ring_walk;
  logic        [    WHEEL_INDEX_W:0] fine_hit;
  logic        [    WHEEL_INDEX_W:0] coarse_hit;
  logic        [       PERIOD_W-1:0] coarse_period;
  logic        [  WHEEL_INDEX_W-1:0] coarse_index;
  logic        [2*WHEEL_INDEX_W-1:0] round_low;

  // ---------------------------------------------------------------------------
  // Walk target
  // ---------------------------------------------------------------------------
  // The committed ring is walked while it holds entries, counting an entry
  // filed into it by the same operation. The walk takes the first occupied
  // fine slot from the current round, else the next occupied coarse slot,
  // which is skipped while its entries are due 16 periods later or more,
  // spliced when they are due in one round and cascaded otherwise. A slot
  // that the filed entry opens is found in stage 5.

  assign walk_ring = ((rings[TIER_COMMITTED].count != '0)
      || (file && (file_ring == TIER_COMMITTED))) ? TIER_COMMITTED : TIER_EXCESS;
  assign ring_walk = rings[walk_ring];
  assign fine_hit = first_from(
      ring_walk.map[WHEEL_SLOTS-1:0], ring_walk.round[WHEEL_INDEX_W-1:0], 1'b0
  );
  assign coarse_hit = first_from(
      ring_walk.map[STACKS-1:WHEEL_SLOTS],
      ring_walk.round[WHEEL_INDEX_W+:WHEEL_INDEX_W] + 1'b1,
      1'b1
  );
  assign coarse_period = ring_walk.round[ROUND_W-1:WHEEL_INDEX_W] + 1'b1
      + PERIOD_W'(coarse_hit[WHEEL_INDEX_W-1:0]);
  assign coarse_index = coarse_period[WHEEL_INDEX_W-1:0];

  // Entries one round short go to the slot of the next round, which is in
  // the same period or the next one. The slot then follows from the low bits
  // of the round alone, and is formed for each kind of walk side by side.
  function automatic logic [STACK_W-1:0] pass_slot(input logic [2*WHEEL_INDEX_W-1:0] round);
    logic [2*WHEEL_INDEX_W-1:0] after;
    after = round + 1'b1;
    if (round[WHEEL_INDEX_W-1:0] != '1) begin
      return {1'b0, after[WHEEL_INDEX_W-1:0]};
    end
    return {1'b1, after[WHEEL_INDEX_W+:WHEEL_INDEX_W]};
  endfunction

  assign round_low = ring_walk.round[2*WHEEL_INDEX_W-1:0];

  always_comb begin
    logic [STACK_W-1:0] fine_source;
    logic [STACK_W-1:0] splice_pass;
    fine_source = {1'b0, ring_walk.round[WHEEL_INDEX_W-1:0] + fine_hit[WHEEL_INDEX_W-1:0]};
    splice_pass = pass_slot(ring_walk.first_due[coarse_index][2*WHEEL_INDEX_W-1:0]);

    mode        = WALK_NONE;
    source      = '0;
    round_next  = ring_walk.round;
    pass_stack  = pass_slot(round_low);
    if (ring_walk.cascading) begin
      mode   = WALK_CASCADE;
      source = {1'b1, ring_walk.round[WHEEL_INDEX_W+:WHEEL_INDEX_W]};
    end else if (fine_hit[WHEEL_INDEX_W]) begin
      mode = WALK_FINE;
      source = fine_source;
      round_next = {ring_walk.round[ROUND_W-1:WHEEL_INDEX_W], fine_source[WHEEL_INDEX_W-1:0]};
      pass_stack =
          pass_slot({round_low[WHEEL_INDEX_W+:WHEEL_INDEX_W], fine_source[WHEEL_INDEX_W-1:0]});
    end else if (coarse_hit[WHEEL_INDEX_W]) begin
      source     = {1'b1, coarse_index};
      pass_stack = {1'b0, WHEEL_INDEX_W'(1)};
      if (far_slot(ring_walk.first_due[coarse_index][ROUND_W-1:WHEEL_INDEX_W], coarse_period)) begin
        mode       = WALK_SKIP;
        round_next = {coarse_period, WHEEL_INDEX_W'(0)};
      end else if (ring_walk.uniform[coarse_index]
          && (ring_walk.first_due[coarse_index][ROUND_W-1:WHEEL_INDEX_W] == coarse_period)) begin
        mode       = WALK_SPLICE;
        round_next = ring_walk.first_due[coarse_index];
        pass_stack = splice_pass;
      end else begin
        mode       = WALK_CASCADE;
        round_next = {coarse_period, WHEEL_INDEX_W'(0)};
      end
    end
  end

  assign top = ring_walk.lists[source];
  assign pass_empty = !ring_walk.map[pass_stack];

  // the entry count only chooses the ring
  logic unused_count;
  assign unused_count = ^ring_walk.count;

endmodule
