// =============================================================================
// vhq_head_merge.sv
// Group records of all engines merged to the port
// =============================================================================

module vhq_head_merge
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_HEAPS = 8
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // DWRR engine
    input  logic                        dwrr_merge_head_valid,
    output logic                        dwrr_merge_head_ready,
    input  group_head_t                 dwrr_merge_head,
    // heap engines
    input  logic        [NUM_HEAPS-1:0] heap_merge_head_valid,
    output logic        [NUM_HEAPS-1:0] heap_merge_head_ready,
    input  group_head_t [NUM_HEAPS-1:0] heap_merge_head,
    // port stage
    output logic                        merge_port_head_valid,
    input  logic                        merge_port_head_ready,
    output group_head_t                 merge_port_head,
    // records taken, for the router's counts
    output logic                        merge_route_taken,
    output logic        [  GROUP_W-1:0] merge_route_group,
    output group_head_t                 merge_route_head,
    // records of a migrating group
    input  logic                        move_divert,
    input  logic        [  GROUP_W-1:0] move_group,
    input  logic                        move_from_heap,
    input  logic        [   HEAP_W-1:0] move_from_engine,
    input  logic                        move_to_heap,
    input  logic        [   HEAP_W-1:0] move_to_engine,
    input  logic                        move_carried_seen,
    output logic                        merge_move_valid,
    output group_head_t                 merge_move_head
);

  // Source 0 is the DWRR engine, source 1 + e is heap engine e
  localparam int unsigned SOURCES = NUM_HEAPS + 1;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic        [SOURCES-1:0] offer_valid;
  logic        [SOURCES-1:0] divert_valid;
  logic        [SOURCES-1:0] divert_pick;
  logic        [SOURCES-1:0] source_valid;
  group_head_t [SOURCES-1:0] source_head;
  logic        [SOURCES-1:0] turn_q;
  logic        [SOURCES-1:0] held_q;
  logic        [SOURCES-1:0] grant;
  logic        [SOURCES-1:0] grant_free;
  logic                      take;

  assign offer_valid = {heap_merge_head_valid, dwrr_merge_head_valid};
  assign source_head = {heap_merge_head, dwrr_merge_head};

  // ---------------------------------------------------------------------------
  // Migration records
  // ---------------------------------------------------------------------------
  // Records of a migrating group from its old engine answer the migration and
  // never reach the port stage, and so does the first record of the group
  // from its new engine, the activation of the head the port stage already
  // holds. One is taken per cycle, lowest source first.

  logic [SOURCES-1:0] from_source;
  logic [SOURCES-1:0] to_source;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      from_source[source] = (source == 0) ? !move_from_heap :
          (move_from_heap && (move_from_engine == HEAP_W'(source - 1)));
      to_source[source]   = (source == 0) ? !move_to_heap :
          (move_to_heap && (move_to_engine == HEAP_W'(source - 1)));
      divert_valid[source] = offer_valid[source] && move_divert &&
          (source_head[source].group == move_group) &&
          (from_source[source] || (to_source[source] && !move_carried_seen &&
           (source_head[source].kind == GROUP_EV_ACTIVATE)));
    end
  end

  assign divert_pick      = divert_valid & (~divert_valid + 1'b1);
  assign source_valid     = offer_valid & ~divert_valid;
  assign merge_move_valid = divert_valid != '0;

  always_comb begin
    merge_move_head = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (divert_pick[source]) begin
        merge_move_head = source_head[source];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------
  // Sources take turns from the one after the last source served. An offer
  // that the port stage does not take stays granted, so the record on the
  // port's input never changes under a high valid.

  always_comb begin
    logic [SOURCES-1:0] from_turn;
    from_turn = source_valid & ~(turn_q - 1'b1);
    grant_free = (from_turn != '0) ? (from_turn & (~from_turn + 1'b1)) :
        (source_valid & (~source_valid + 1'b1));
  end

  assign grant = (held_q != '0) ? held_q : grant_free;
  assign merge_port_head_valid = |(grant & source_valid);
  assign take = merge_port_head_valid && merge_port_head_ready;

  always_comb begin
    merge_port_head = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (grant[source]) begin
        merge_port_head = source_head[source];
      end
    end
  end

  assign dwrr_merge_head_ready = (grant[0] && merge_port_head_ready) || divert_pick[0];
  assign heap_merge_head_ready = (grant[SOURCES-1:1] & {NUM_HEAPS{merge_port_head_ready}}) |
      divert_pick[SOURCES-1:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= SOURCES'(1);
      held_q <= '0;
    end else begin
      if (take) begin
        turn_q <= {grant[SOURCES-2:0], grant[SOURCES-1]};
        held_q <= '0;
      end else if (merge_port_head_valid) begin
        held_q <= grant;
      end
    end
  end

  assign merge_route_taken = take;
  assign merge_route_group = merge_port_head.group;
  assign merge_route_head  = merge_port_head;

endmodule
