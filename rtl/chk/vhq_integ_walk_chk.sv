// =============================================================================
// vhq_integ_walk_chk.sv
// Assertions for the background ring walk
// =============================================================================

module vhq_integ_walk_chk (
    input logic clk,
    input logic rst_n,
    input logic walk_dwrr_valid,
    input logic dwrr_walk_grant,
    input logic dwrr_walk_rsp_valid,
    input logic walk_loc_rd_valid,
    input logic loc_walk_rd_ready,
    input logic walk_fault_valid,
    input logic suspect_q,
    input logic held,
    input logic abandon,
    input logic fault_now
);

  // No read of a group that an operation holds
  a_read_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) walk_dwrr_valid |-> !held);

  // A read waits for its slot unless the walk is abandoned or has found a
  // fault
  a_read_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_dwrr_valid && !dwrr_walk_grant && !fault_now |=> walk_dwrr_valid || abandon);

  // A grant is answered in the next cycle
  a_grant_answered :
  assert property (@(posedge clk) disable iff (!rst_n) dwrr_walk_grant |=> dwrr_walk_rsp_valid);

  // Location lookups only while the move scan leaves the port
  a_lookup_ready :
  assert property (@(posedge clk) disable iff (!rst_n) walk_loc_rd_valid |-> loc_walk_rd_ready);

  // A fault is reported only by the walk that confirms an earlier one
  a_fault_confirmed :
  assert property (@(posedge clk) disable iff (!rst_n) walk_fault_valid |-> $past(suspect_q));

endmodule
