// =============================================================================
// vhq_integ_rebuild_chk.sv
// Quarantine and rebuild sequencer assertions
// =============================================================================

module vhq_integ_rebuild_chk
  import vhq_pkg::*;
#(
    parameter  int unsigned NUM_SUBS      = 2048,
    parameter  int unsigned NUM_GROUPS    = 256,
    localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic      [   NUM_GROUPS-1:0] rebuild_port_quarantine,
    input logic                          move_busy,
    input logic                          route_move_start,
    input logic                          rebuild_busy,
    input logic      [      GROUP_W-1:0] rebuild_group,
    input logic                          rebuild_divert,
    input logic                          rebuild_route_valid,
    input logic                          rebuild_route_ready,
    input sub_head_t                     rebuild_route_head,
    input logic                          rebuild_dwrr_flush_valid,
    input logic                          integ_errlog_valid,
    input logic                          rebuild_errlog_valid,
    input logic                          rebuild_handoff_valid,
    input logic                          rebuild_handoff_ready,
    input sub_head_t                     rebuild_handoff_head,
    input logic                          rebuild_port_withdraw_valid,
    input logic                          port_rebuild_group_busy,
    input logic      [   NUM_GROUPS-1:0] request_set,
    input logic      [   NUM_GROUPS-1:0] pending_q,
    input logic      [   NUM_GROUPS-1:0] refile_q,
    input logic                          fault_q,
    input logic                          start,
    input logic      [GROUP_INDEX_W-1:0] pick_group_q
);

  localparam int unsigned SUB_INDEX_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;

  logic [NUM_SUBS-1:0] inserted_q;
  logic                insert_again;
  logic                handoff_again;

  // One group at a time, quarantined for the whole rebuild
  a_one_quarantine :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rebuild_port_quarantine));
  a_quarantine_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rebuild_port_quarantine != '0) == rebuild_busy);
  a_quarantine_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_busy |-> rebuild_port_quarantine[GROUP_INDEX_W'(rebuild_group)]);

  // A fault request is kept pending unless the rebuild of its group is
  // running, and a refile of the group is no such rebuild
  logic [NUM_GROUPS-1:0] fault_mask;

  always_comb begin
    fault_mask = '0;
    if (rebuild_busy && fault_q) begin
      fault_mask[GROUP_INDEX_W'(rebuild_group)] = 1'b1;
    end
  end

  a_request_kept :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ($past(
      request_set & ~fault_mask
  ) & ~(pending_q | fault_mask)) == '0);

  // The registered pick still names a waiting group when it starts
  a_start_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> (pending_q[pick_group_q] || refile_q[pick_group_q]));

  // A rebuild and a migration never share the router
  a_not_beside_move :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rebuild_busy) |-> !move_busy);
  a_no_move_start :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_busy |-> !route_move_start);

  // Inserts are activations of the group, held until taken, and only
  // after the flush has started. A replayed record names a subscriber
  // already inserted and is sent with the answers going to the port stage.
  a_insert_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_route_valid && rebuild_divert |-> rebuild_busy &&
        (rebuild_route_head.kind == SUB_EV_ACTIVATE) && rebuild_route_head.head.valid &&
        (rebuild_route_head.decide.group == rebuild_group) &&
        (rebuild_route_head.decide.sub == rebuild_route_head.head.sub));
  a_replay_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_route_valid && !rebuild_divert |-> rebuild_busy &&
        ((rebuild_route_head.kind == SUB_EV_SERVED) ||
         (rebuild_route_head.kind == SUB_EV_RESELECT)) &&
        (rebuild_route_head.decide.group == rebuild_group) &&
        inserted_q[SUB_INDEX_W'(rebuild_route_head.decide.sub)]);
  a_insert_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_route_valid && !rebuild_route_ready |=> rebuild_route_valid &&
        $stable(
      rebuild_route_head
  ));

  // A moved subscriber is handed to its new group as an activation
  a_handoff_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_handoff_valid |-> rebuild_busy &&
        (rebuild_handoff_head.kind == SUB_EV_ACTIVATE) && rebuild_handoff_head.head.valid &&
        !rebuild_handoff_head.shaped &&
        (rebuild_handoff_head.decide.group != rebuild_group) &&
        (rebuild_handoff_head.decide.sub == rebuild_handoff_head.head.sub));
  a_handoff_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_handoff_valid && !rebuild_handoff_ready |=> rebuild_handoff_valid &&
        $stable(
      rebuild_handoff_head
  ));

  // The port stage's head is dropped only with nothing of the group in flight
  a_withdraw_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_port_withdraw_valid |-> rebuild_busy && !port_rebuild_group_busy);

  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_dwrr_flush_valid |=> !rebuild_dwrr_flush_valid);

  // Records never collide with the integrity unit's own
  a_record_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_errlog_valid |-> !integ_errlog_valid);

  // ---------------------------------------------------------------------------
  // Each subscriber inserted or handed on at most once per rebuild
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inserted_q <= '0;
    end else if (!rebuild_busy) begin
      inserted_q <= '0;
    end else begin
      if (rebuild_route_valid && rebuild_route_ready &&
          (rebuild_route_head.kind == SUB_EV_ACTIVATE)) begin
        inserted_q[SUB_INDEX_W'(rebuild_route_head.decide.sub)] <= 1'b1;
      end
      if (rebuild_handoff_valid && rebuild_handoff_ready) begin
        inserted_q[SUB_INDEX_W'(rebuild_handoff_head.decide.sub)] <= 1'b1;
      end
    end
  end

  assign insert_again = rebuild_route_valid && rebuild_route_ready &&
      (rebuild_route_head.kind == SUB_EV_ACTIVATE) && inserted_q[SUB_INDEX_W'(rebuild_route_head.decide.sub)];
  assign handoff_again = rebuild_handoff_valid && rebuild_handoff_ready &&
      inserted_q[SUB_INDEX_W'(rebuild_handoff_head.decide.sub)];

  a_insert_once :
  assert property (@(posedge clk) disable iff (!rst_n) !insert_again);
  a_handoff_once :
  assert property (@(posedge clk) disable iff (!rst_n) !handoff_again);

endmodule
