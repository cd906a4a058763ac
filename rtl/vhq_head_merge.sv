// =============================================================================
// vhq_head_merge.sv
// Group records of all engines merged to the port
// =============================================================================

module vhq_head_merge
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_HEAPS = 8
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // DWRR engine
    input  logic                                 dwrr_merge_head_valid,
    output logic                                 dwrr_merge_head_ready,
    input  group_head_t                          dwrr_merge_head,
    // heap engines
    input  logic        [NUM_HEAPS-1:0]          heap_merge_head_valid,
    output logic        [NUM_HEAPS-1:0]          heap_merge_head_ready,
    input  group_head_t [NUM_HEAPS-1:0]          heap_merge_head,
    // port stage
    output logic                                 merge_port_head_valid,
    input  logic                                 merge_port_head_ready,
    output group_head_t                          merge_port_head,
    // records taken, for the router's counts
    output logic                                 merge_route_taken,
    output logic        [  GROUP_W-1:0]          merge_route_group
);

  // Source 0 is the DWRR engine, source 1 + e is heap engine e
  localparam int unsigned SOURCES = NUM_HEAPS + 1;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic        [SOURCES-1:0] source_valid;
  group_head_t [SOURCES-1:0] source_head;
  logic        [SOURCES-1:0] turn_q;
  logic        [SOURCES-1:0] held_q;
  logic        [SOURCES-1:0] grant;
  logic        [SOURCES-1:0] grant_free;
  logic                      take;

  assign source_valid = {heap_merge_head_valid, dwrr_merge_head_valid};
  assign source_head  = {heap_merge_head, dwrr_merge_head};

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------
  // Sources take turns from the one after the last source served. An offer
  // that the port stage does not take stays granted, so the record on the
  // port's input never changes under a high valid.

  always_comb begin
    logic [SOURCES-1:0] from_turn;
    from_turn  = source_valid & ~(turn_q - 1'b1);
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

  assign dwrr_merge_head_ready = grant[0] && merge_port_head_ready;
  assign heap_merge_head_ready = grant[SOURCES-1:1] & {NUM_HEAPS{merge_port_head_ready}};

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

endmodule
