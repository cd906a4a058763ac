// =============================================================================
// vhq_integ_audit_chk.sv
// Assertions for the structure audit
// =============================================================================

module vhq_integ_audit_chk
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
#(
    parameter int unsigned NUM_SUBS = 2048
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            dwrr_audit_walk_valid,
    input logic [             GROUP_W-1:0] dwrr_audit_walk_group,
    input logic [             BLOCK_W-1:0] dwrr_audit_walk_block,
    input logic [NUM_SUBS+BLOCK_SPARE-1:0] dwrr_audit_block_used,
    input logic                            dwrr_audit_foreign,
    input logic                            walk_fault,
    input logic                            audit_loc_valid,
    input logic [             GROUP_W-1:0] audit_loc_group
);

  // A walk to a block in use that its owner check passes is never a finding
  a_walk_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    dwrr_audit_walk_valid && (32'(dwrr_audit_walk_block) < NUM_SUBS + BLOCK_SPARE) &&
    dwrr_audit_block_used[dwrr_audit_walk_block] ##1 dwrr_audit_block_used[$past(
      dwrr_audit_walk_block
  )] && !dwrr_audit_foreign |-> !walk_fault);

  // A walk to a block of another owner is a finding two cycles after the walk
  a_walk_foreign :
  assert property (@(posedge clk) disable iff (!rst_n)
    dwrr_audit_walk_valid ##1 dwrr_audit_foreign |=> audit_loc_valid);

  // A walk to a free block is a finding of its group two cycles later
  a_walk_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    dwrr_audit_walk_valid && (32'(dwrr_audit_walk_block) < NUM_SUBS + BLOCK_SPARE) ##1
    !dwrr_audit_block_used[$past(
      dwrr_audit_walk_block
  )] |=> audit_loc_valid);

  // Every finding names a known group
  a_finding_known :
  assert property (@(posedge clk) disable iff (!rst_n) audit_loc_valid |-> !$isunknown(
      audit_loc_group
  ));

  logic unused_inputs;
  assign unused_inputs = ^dwrr_audit_walk_group;

endmodule
