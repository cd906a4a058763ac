// =============================================================================
// vhq_mode_route.sv
// Subscriber records routed to the group's engine
// =============================================================================

module vhq_mode_route
  import vhq_pkg::*;
#(
    parameter  int unsigned NUM_GROUPS = 256,
    parameter  int unsigned NUM_HEAPS  = 8,
    localparam int unsigned ACTIVE_W   = SUB_W + 1,
    localparam int unsigned PENDING_W  = 3
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // records from the class selector
    input  logic                                  csel_route_head_valid,
    output logic                                  csel_route_head_ready,
    input  sub_head_t                             csel_route_head,
    // DWRR engine
    output logic                                  route_dwrr_head_valid,
    input  logic                                  route_dwrr_head_ready,
    output sub_head_t                             route_dwrr_head,
    // heap engines, one payload for all
    output logic      [ NUM_HEAPS-1:0]            route_heap_head_valid,
    input  logic      [ NUM_HEAPS-1:0]            route_heap_head_ready,
    output sub_head_t                             route_heap_head,
    // group records taken by the port stage
    input  logic                                  merge_route_taken,
    input  logic      [   GROUP_W-1:0]            merge_route_group,
    // mode changes of quiet groups
    input  logic                                  bind_route_valid,
    output logic                                  bind_route_ready,
    input  logic      [   GROUP_W-1:0]            bind_route_group,
    input  logic                                  bind_route_heap,
    input  logic      [    HEAP_W-1:0]            bind_route_engine,
    // group state
    output logic      [NUM_GROUPS-1:0]            route_heap_mode,
    output logic      [NUM_GROUPS-1:0][HEAP_W-1:0] route_heap_engine,
    output logic      [NUM_GROUPS-1:0]            route_group_quiet,
    output logic      [NUM_GROUPS-1:0][ACTIVE_W-1:0] route_group_active
);

  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic      [NUM_GROUPS-1:0]                mode_heap_q;
  logic      [NUM_GROUPS-1:0][   HEAP_W-1:0] engine_q;
  logic      [NUM_GROUPS-1:0][ ACTIVE_W-1:0] active_q;
  logic      [NUM_GROUPS-1:0][PENDING_W-1:0] pending_q;

  logic      [GROUP_INDEX_W-1:0]             in_group;
  logic                                      in_heap;
  logic      [       HEAP_W-1:0]             in_engine;
  logic                                      in_taken;
  logic                                      in_joins;
  logic                                      in_leaves;
  logic                                      in_reports;
  logic      [GROUP_INDEX_W-1:0]             out_group;
  logic      [GROUP_INDEX_W-1:0]             flip_group;
  logic                                      flip;

  // Reduced builds use only the low group bits
  logic                                      unused_group_bits;
  assign unused_group_bits = ^{csel_route_head.decide.group, merge_route_group, bind_route_group};

  assign in_group   = GROUP_INDEX_W'(csel_route_head.decide.group);
  assign out_group  = GROUP_INDEX_W'(merge_route_group);
  assign flip_group = GROUP_INDEX_W'(bind_route_group);

  // ---------------------------------------------------------------------------
  // Demultiplexer
  // ---------------------------------------------------------------------------

  assign in_heap   = mode_heap_q[in_group];
  assign in_engine = engine_q[in_group];

  always_comb begin
    route_heap_head_valid = '0;
    for (int engine = 0; engine < NUM_HEAPS; engine++) begin
      route_heap_head_valid[engine] = csel_route_head_valid && in_heap &&
          (in_engine == HEAP_W'(engine));
    end
  end

  always_comb begin
    csel_route_head_ready = route_dwrr_head_ready;
    if (in_heap) begin
      csel_route_head_ready = 1'b0;
      for (int engine = 0; engine < NUM_HEAPS; engine++) begin
        if (in_engine == HEAP_W'(engine)) begin
          csel_route_head_ready = route_heap_head_ready[engine];
        end
      end
    end
  end

  assign route_dwrr_head_valid = csel_route_head_valid && !in_heap;
  assign route_dwrr_head       = csel_route_head;
  assign route_heap_head       = csel_route_head;

  // ---------------------------------------------------------------------------
  // Active children and records owed per group
  // ---------------------------------------------------------------------------
  // Both engines send a group record for every served record and reselect,
  // and for an activation into an empty group. A group with no child and no
  // record owed has nothing left in either engine, so its mode can change.

  assign in_taken   = csel_route_head_valid && csel_route_head_ready;
  assign in_joins   = csel_route_head.kind == SUB_EV_ACTIVATE;
  assign in_leaves  = (csel_route_head.kind != SUB_EV_ACTIVATE) && !csel_route_head.head.valid;
  assign in_reports = !in_joins || (active_q[in_group] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= '0;
      pending_q <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        logic in_here;
        logic out_here;
        in_here  = in_taken && (in_group == GROUP_INDEX_W'(group));
        out_here = merge_route_taken && (out_group == GROUP_INDEX_W'(group));
        if (in_here && (in_joins || in_leaves)) begin
          active_q[group] <= in_joins ? active_q[group] + 1'b1 : active_q[group] - 1'b1;
        end
        if ((in_here && in_reports) != out_here) begin
          pending_q[group] <= out_here ? pending_q[group] - 1'b1 : pending_q[group] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Mode table
  // ---------------------------------------------------------------------------
  // A record taken in the flip cycle was routed by the old mode, so a flip
  // waits while the input holds a record of its group.

  assign flip = bind_route_valid && bind_route_ready;

  always_comb begin
    bind_route_ready = (active_q[flip_group] == '0) && (pending_q[flip_group] == '0) &&
        !(csel_route_head_valid && (in_group == flip_group));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_heap_q <= '0;
      engine_q    <= '0;
    end else if (flip) begin
      mode_heap_q[flip_group] <= bind_route_heap;
      engine_q[flip_group]    <= bind_route_engine;
    end
  end

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      route_group_quiet[group] = (active_q[group] == '0) && (pending_q[group] == '0);
    end
  end

  assign route_heap_mode    = mode_heap_q;
  assign route_heap_engine  = engine_q;
  assign route_group_active = active_q;

endmodule
