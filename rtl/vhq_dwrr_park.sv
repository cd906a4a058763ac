// =============================================================================
// vhq_dwrr_park.sv
// Parking slots for events of busy groups
// =============================================================================

module vhq_dwrr_park
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
#(
    parameter  int unsigned NUM_GROUPS    = 256,
    parameter  int unsigned SLOTS         = 4,
    localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // arrival
    input  logic                         park_push,
    input  dwrr_op_t                     park_push_op,
    input  logic     [GROUP_INDEX_W-1:0] park_query_group,
    output logic                         park_holds_group,
    output logic                         park_full,
    // departure
    input  logic     [   NUM_GROUPS-1:0] group_busy_q,
    input  logic     [   NUM_GROUPS-1:0] group_file_open,
    input  logic     [   NUM_GROUPS-1:0] group_head_q,
    output logic                         park_found,
    output dwrr_op_t                     park_pick_op,
    input  logic                         park_pop,
    // slot status
    output logic     [        SLOTS-1:0] park_valid
);

  localparam int unsigned INDEX_W = $clog2(SLOTS);

  logic     [  SLOTS-1:0] valid_q;
  dwrr_op_t [  SLOTS-1:0] op_q;
  logic     [  SLOTS-1:0] valid_next;
  dwrr_op_t [  SLOTS-1:0] op_next;
  logic     [INDEX_W-1:0] pick;
  logic     [INDEX_W-1:0] free_slot;

  assign park_valid = valid_q;
  assign park_full = valid_q[SLOTS-1];
  assign park_pick_op = op_q[pick];

  // ---------------------------------------------------------------------------
  // Oldest slot whose group is free
  // ---------------------------------------------------------------------------
  // A slot waits behind an older slot of the same group, so the events of one
  // group leave in arrival order. An activation that only files may leave
  // while its group is busy with others of its kind.

  always_comb begin
    park_found = 1'b0;
    pick       = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      logic older_same_group;
      older_same_group = 1'b0;
      for (int older = 0; older < slot; older++) begin
        if (valid_q[older] && (op_q[older].group == op_q[slot].group)) begin
          older_same_group = 1'b1;
        end
      end
      if (valid_q[slot] && !older_same_group
          && (!group_busy_q[GROUP_INDEX_W'(op_q[slot].group)]
          || (group_file_open[GROUP_INDEX_W'(op_q[slot].group)]
          && file_only(
              op_q[slot], group_head_q[GROUP_INDEX_W'(op_q[slot].group)]
          )))) begin
        park_found = 1'b1;
        pick       = INDEX_W'(slot);
      end
    end
  end

  always_comb begin
    park_holds_group = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (valid_q[slot] && (GROUP_INDEX_W'(op_q[slot].group) == park_query_group)) begin
        park_holds_group = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot update
  // ---------------------------------------------------------------------------
  // Slots fill from 0 in arrival order. The chosen slot leaves and the slots
  // above it move down one.

  always_comb begin
    valid_next = valid_q;
    op_next    = op_q;
    free_slot  = '0;
    if (park_pop) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (INDEX_W'(slot) >= pick) begin
          if (slot < SLOTS - 1) begin
            valid_next[slot] = valid_q[slot+1];
            op_next[slot]    = op_q[slot+1];
          end else begin
            valid_next[slot] = 1'b0;
          end
        end
      end
    end
    if (park_push) begin
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (!valid_next[slot]) begin
          free_slot = INDEX_W'(slot);
        end
      end
      valid_next[free_slot] = 1'b1;
      op_next[free_slot]    = park_push_op;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_next;
    end
  end

  always_ff @(posedge clk) begin
    op_q <= op_next;
  end

endmodule
