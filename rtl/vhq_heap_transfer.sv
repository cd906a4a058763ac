// =============================================================================
// vhq_heap_transfer.sv
// Transfers of waiting children that have reached V
// =============================================================================

module vhq_heap_transfer
  import vhq_pkg::*;
  import vhq_heap_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         transfer_clear,
    // transfers at the group's new V
    input  logic                         transfer_start,
    input  logic       [    STAMP_W-1:0] transfer_vtime,
    input  heap_code_t                   transfer_exclude,
    output logic                         transfer_done,
    // waiting minima of the level-1 subtrees and of the root entry
    input  heap_min_t  [ROW_ENTRIES-1:0] lane_waiting,
    input  logic       [ROW_ENTRIES-1:0] lane_written,
    input  heap_min_t                    root_waiting,
    input  logic                         root_written,
    // transfer passes
    input  logic                         push_ready,
    output logic                         push_valid,
    output heap_op_t                     push_op
);

  // the four level-1 subtrees, then the root entry
  localparam int unsigned LANES = ROW_ENTRIES + 1;
  localparam int unsigned ROOT_LANE = ROW_ENTRIES;

  logic                  active_q;
  logic      [LANES-1:0] busy_q;
  logic      [LANES-1:0] busy;
  logic      [LANES-1:0] written;
  heap_min_t [LANES-1:0] lane_key;
  logic      [LANES-1:0] candidate;
  logic      [LANES-1:0] pick;

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  // A lane is busy from the push of its transfer until that pass writes the
  // level-1 row (the root, for the root lane), where its new minimum appears.
  // Every waiting child whose start has reached V is moved, in whichever
  // lane it lies, one pass each.

  always_comb begin
    for (int lane = 0; lane < ROW_ENTRIES; lane++) begin
      lane_key[lane] = lane_waiting[lane];
      written[lane]  = lane_written[lane];
    end
    lane_key[ROOT_LANE] = root_waiting;
    written[ROOT_LANE]  = root_written;
  end

  assign busy = busy_q & ~written;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      candidate[lane] = !busy[lane] && (lane_key[lane].code != '0) &&
          (lane_key[lane].code != transfer_exclude) &&
          !stamp_before(transfer_vtime, lane_key[lane].stamp);
    end
  end

  // lowest lane first
  always_comb begin
    pick = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (candidate[lane]) begin
        pick = '0;
        pick[lane] = 1'b1;
      end
    end
  end

  assign push_valid = (|candidate) && push_ready;

  always_comb begin
    push_op = '0;
    push_op.write_node = 1'b0;
    push_op.state = SLOT_ELIGIBLE;
    for (int lane = 0; lane < LANES; lane++) begin
      if (pick[lane]) begin
        push_op.pos = code_pos(lane_key[lane].code);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  assign transfer_done = active_q && !(|candidate) && !(|busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      busy_q   <= '0;
    end else if (transfer_clear) begin
      active_q <= 1'b0;
      busy_q   <= '0;
    end else if (transfer_start) begin
      active_q <= 1'b1;
      busy_q   <= busy;
    end else begin
      if (transfer_done) begin
        active_q <= 1'b0;
      end
      busy_q <= busy | (push_valid ? pick : '0);
    end
  end

endmodule
