// =============================================================================
// vhq_mode_route_chk.sv
// Mode router and record merge assertions
// =============================================================================

module vhq_mode_route_chk
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_GROUPS   = 256,
    parameter int unsigned NUM_HEAPS    = 8,
    parameter int unsigned HEAP_ENTRIES = 341
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           csel_route_head_valid,
    input logic                           csel_route_head_ready,
    input logic                           route_dwrr_head_valid,
    input logic [ NUM_HEAPS-1:0]          route_heap_head_valid,
    input logic [ NUM_HEAPS-1:0]          heap_out_push,
    input logic                           merge_route_taken,
    input logic [   GROUP_W-1:0]          merge_route_group,
    input logic                           report_ahead,
    input logic                           bind_route_valid,
    input logic                           bind_route_ready,
    input logic [   GROUP_W-1:0]          bind_route_group,
    input logic [NUM_GROUPS-1:0]          route_group_quiet,
    input logic [NUM_GROUPS-1:0][SUB_W:0] active_q,
    input logic [NUM_GROUPS-1:0][    2:0] pending_q,
    input logic [NUM_GROUPS-1:0][    2:0] full_q,
    input logic                           in_taken,
    input logic                           in_leaves,
    input logic [NUM_GROUPS-1:0]          mode_heap_q,
    input logic [   GROUP_W-1:0]          in_group_full,
    input logic [   GROUP_W-1:0]          csel_group_full,
    input logic                           move_busy,
    input logic [   GROUP_W-1:0]          move_group,
    input logic                           move_done,
    input logic                           move_route_valid,
    input logic                           hold_push,
    input logic                           in_hold,
    input logic [   GROUP_W-1:0]          hold_group,
    input logic [           2:0]          hold_count_q,
    input logic                           out_drop,
    input logic                           out_rehead
);

  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

  logic [GROUP_INDEX_W-1:0] in_group;
  logic [GROUP_INDEX_W-1:0] csel_group;
  logic [GROUP_INDEX_W-1:0] out_group;
  logic [GROUP_INDEX_W-1:0] flip_group;
  logic [GROUP_INDEX_W-1:0] moving_group;

  assign in_group     = GROUP_INDEX_W'(in_group_full);
  assign csel_group   = GROUP_INDEX_W'(csel_group_full);
  assign out_group    = GROUP_INDEX_W'(merge_route_group);
  assign flip_group   = GROUP_INDEX_W'(bind_route_group);
  assign moving_group = GROUP_INDEX_W'(move_group);

  // A record goes to at most one heap engine, and the hold buffer holds one
  // group at a time
  a_one_heap :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(heap_out_push));
  a_hold_one_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_push && (hold_count_q != '0) |-> csel_group == GROUP_INDEX_W'(hold_group));
  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) hold_push |-> hold_count_q < 3'd4);
  a_drop_no_engine :
  assert property (@(posedge clk) disable iff (!rst_n) out_drop |-> heap_out_push == '0);
  a_move_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) move_route_valid |-> move_busy);

  // Counts never wrap. A record is counted one cycle after it is taken, and
  // its engine may answer in that cycle.
  a_no_record_unowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_route_taken |-> (pending_q[out_group] != '0) || report_ahead || out_rehead);
  a_no_child_unheld :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_taken && in_leaves |-> active_q[in_group] != '0);
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_taken |-> pending_q[in_group] != '1);

  // Heap size compares follow the active counts
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_full
    a_full_compares :
    assert property (@(posedge clk) disable iff (!rst_n)
      full_q[group] == {active_q[group] >= (SUB_W + 1)'(HEAP_ENTRIES + 1),
                        active_q[group] >= (SUB_W + 1)'(HEAP_ENTRIES),
                        active_q[group] >= (SUB_W + 1)'(HEAP_ENTRIES - 1)});
  end

  // A mode changes only for a quiet group with no record at the input
  a_flip_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    bind_route_valid && bind_route_ready |-> route_group_quiet[flip_group] &&
        !(csel_route_head_valid && (in_group == flip_group)));
  a_flip_only_then :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      mode_heap_q
  ) |-> $past(
      (bind_route_valid && bind_route_ready) || move_done
  ));
  a_flip_not_moving :
  assert property (@(posedge clk) disable iff (!rst_n)
    bind_route_valid && bind_route_ready |-> !(move_busy && (flip_group == moving_group)));

endmodule
