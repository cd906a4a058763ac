// =============================================================================
// vhq_heap_transfer.sv
// Transfers of waiting children that have reached V
// =============================================================================

module vhq_heap_transfer
  import vhq_pkg::*;
  import vhq_heap_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // transfers at the group's new V
    input  logic                           transfer_start,
    input  logic      [       STAMP_W-1:0] transfer_vtime,
    output logic                           transfer_done,
    // moves ahead to V plus the length of the new head
    input  logic                           ahead_start,
    input  logic      [       STAMP_W-1:0] ahead_vtime,
    input  logic      [         LEN_W-1:0] ahead_length,
    input  logic                           ahead_stop,
    // waiting minima of the transfer lanes
    input  heap_min_t [TRANSFER_LANES-1:0] lane_waiting,
    input  logic      [TRANSFER_LANES-1:0] lane_written,
    // transfer passes
    input  logic                           push_ready,
    output logic                           push_valid,
    output heap_op_t                       push_op
);

  localparam int unsigned LANES = TRANSFER_LANES;

  logic                    active_q;
  logic                    moving_q;
  logic      [STAMP_W-1:0] bound_q;
  logic      [STAMP_W-1:0] ahead_bound;
  logic                    room;
  logic      [  LANES-1:0] busy_q;
  logic      [  LANES-1:0] busy;
  logic      [  LANES-1:0] written;
  heap_min_t [  LANES-1:0] lane_key;
  logic      [  LANES-1:0] candidate;
  logic      [  LANES-1:0] pick;

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  // A lane is a level-2 subtree, a level-1 entry or the root entry. It is
  // busy from the push of its move until that pass writes the lane's row
  // (the root, for the root lane), where its new minimum appears. Every
  // waiting child whose start has reached the bound is moved, in whichever
  // lane it lies, one pass each. A transfer moves to the group's new V and
  // is waited for. A move ahead goes on beside the records, only while the
  // engine leaves it room, until the next bound or a demotion.

  assign lane_key = lane_waiting;
  assign written = lane_written;

  assign busy = busy_q & ~written;
  assign room = active_q && push_ready;

  // A pass whose lane minimum was stale finds its entry no longer waiting
  // and leaves it as it is, so moves need not wait for other passes.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      candidate[lane] = active_q && !busy[lane] && (lane_key[lane].code != '0) &&
          !stamp_before(bound_q, lane_key[lane].stamp);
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

  assign push_valid = (|candidate) && room;

  always_comb begin
    push_op            = '0;
    push_op.ahead      = 1'b1;
    push_op.write_node = 1'b0;
    push_op.state      = SLOT_ELIGIBLE;
    push_op.node.start = bound_q;
    for (int lane = 0; lane < LANES; lane++) begin
      if (pick[lane]) begin
        push_op.pos = code_pos(lane_key[lane].code);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  assign transfer_done = active_q && moving_q && !(|candidate) && !(|busy);
  assign ahead_bound   = ahead_vtime + STAMP_W'(ahead_length);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      moving_q <= 1'b0;
      bound_q  <= '0;
      busy_q   <= '0;
    end else if (transfer_start) begin
      active_q <= 1'b1;
      moving_q <= 1'b1;
      bound_q  <= transfer_vtime;
      busy_q   <= busy;
    end else begin
      if (transfer_done || ahead_stop) begin
        active_q <= 1'b0;
        moving_q <= 1'b0;
      end else if (ahead_start && !moving_q) begin
        active_q <= 1'b1;
        bound_q  <= ahead_bound;
      end
      busy_q <= busy | (push_valid ? pick : '0);
    end
  end

endmodule
