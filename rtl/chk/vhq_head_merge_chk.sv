// =============================================================================
// vhq_head_merge_chk.sv
// Group record merge assertions
// =============================================================================

module vhq_head_merge_chk
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_HEAPS = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic        [NUM_HEAPS:0] source_valid,
    input logic        [NUM_HEAPS:0] grant,
    input logic                      merge_port_head_valid,
    input logic                      merge_port_head_ready,
    input group_head_t               merge_port_head
);

  // The offer holds until the port stage takes it
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_port_head_valid && !merge_port_head_ready |=>
        merge_port_head_valid && $stable(
      merge_port_head
  ));

  // One source at a time, and only a valid one
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) merge_port_head_valid |-> $onehot(
      grant
  ) && ((grant & source_valid) == grant));
  a_no_idle_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    (source_valid != '0) |-> merge_port_head_valid);

endmodule
