// =============================================================================
// vhq_mode_move_chk.sv
// Migration unit assertions
// =============================================================================

module vhq_mode_move_chk
  import vhq_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      move_busy,
    input logic                      move_divert,
    input logic                      move_done,
    input logic                      move_carried,
    input logic                      move_carried_seen,
    input logic                      move_route_valid,
    input logic                      move_route_ready,
    input sub_head_t                 move_route_head,
    input logic                      move_route_heap,
    input logic        [ HEAP_W-1:0] move_route_engine,
    input logic                      merge_move_valid,
    input group_head_t               merge_move_head,
    input logic        [GROUP_W-1:0] group_q,
    input logic                      reply_valid_q,
    input logic                      move_loc_rd_valid,
    input logic                      move_to_heap
);

  // Records offered to the router hold still until taken
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_route_valid && !move_route_ready |=> move_route_valid &&
        $stable(
      move_route_head
  ) && $stable(
      move_route_heap
  ) && $stable(
      move_route_engine
  ));

  // Only a migration in its drain is answered, one reply at a time, and the
  // new engine answers the carried head once
  a_reply_when_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_move_valid |-> move_divert && (merge_move_head.group == group_q));
  a_one_reply :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_move_valid && (merge_move_head.kind == GROUP_EV_RESELECT) |-> !reply_valid_q);
  a_carried_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_move_valid && (merge_move_head.kind == GROUP_EV_ACTIVATE) |->
        move_carried && !move_carried_seen && merge_move_head.head.valid);
  a_no_served_reply :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_move_valid |-> merge_move_head.kind != GROUP_EV_SERVED);

  // Only a move to DWRR scans for unfiled subscribers
  a_scan_to_dwrr :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_loc_rd_valid |-> move_busy && !move_to_heap);

  // A migration ends only after the carried head was answered
  a_done_after_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_done |-> move_busy && move_carried_seen);

endmodule
