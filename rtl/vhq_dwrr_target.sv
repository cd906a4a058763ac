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

  ring_state_t                     ring_walk;
  logic        [  WHEEL_INDEX_W:0] fine_hit;
  logic        [  WHEEL_INDEX_W:0] coarse_hit;
  logic        [     PERIOD_W-1:0] coarse_period;
  logic        [WHEEL_INDEX_W-1:0] coarse_index;
  logic        [      ROUND_W-1:0] round_pass;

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

  always_comb begin
    mode       = WALK_NONE;
    source     = '0;
    round_next = ring_walk.round;
    if (ring_walk.cascading) begin
      mode   = WALK_CASCADE;
      source = {1'b1, ring_walk.round[WHEEL_INDEX_W+:WHEEL_INDEX_W]};
    end else if (fine_hit[WHEEL_INDEX_W]) begin
      mode = WALK_FINE;
      source = {1'b0, ring_walk.round[WHEEL_INDEX_W-1:0] + fine_hit[WHEEL_INDEX_W-1:0]};
      round_next = {ring_walk.round[ROUND_W-1:WHEEL_INDEX_W], source[WHEEL_INDEX_W-1:0]};
    end else if (coarse_hit[WHEEL_INDEX_W]) begin
      source = {1'b1, coarse_index};
      if (far_slot(ring_walk.first_due[coarse_index][ROUND_W-1:WHEEL_INDEX_W], coarse_period)) begin
        mode       = WALK_SKIP;
        round_next = {coarse_period, WHEEL_INDEX_W'(0)};
      end else if (ring_walk.uniform[coarse_index]
          && (ring_walk.first_due[coarse_index][ROUND_W-1:WHEEL_INDEX_W] == coarse_period)) begin
        mode       = WALK_SPLICE;
        round_next = ring_walk.first_due[coarse_index];
      end else begin
        mode       = WALK_CASCADE;
        round_next = {coarse_period, WHEEL_INDEX_W'(0)};
      end
    end
  end

  assign top = ring_walk.lists[source];

  // entries one round short go to the slot of the next round
  assign round_pass = round_next + 1'b1;
  assign pass_stack = stack_for(round_next[ROUND_W-1:WHEEL_INDEX_W], round_pass);
  assign pass_empty = !ring_walk.map[pass_stack];

  // the entry count only chooses the ring
  logic unused_count;
  assign unused_count = ^ring_walk.count;

endmodule
