// =============================================================================
// vhq_reconf_bind_chk.sv
// Heap engine binding assertions
// =============================================================================

module vhq_reconf_bind_chk
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 256,
    parameter int unsigned NUM_HEAPS  = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [ NUM_HEAPS-1:0]              bound_q,
    input logic [ NUM_HEAPS-1:0][GROUP_W-1:0] reconf_heap_bind_group,
    input logic [ NUM_HEAPS-1:0]              heap_reconf_clearing,
    input logic [NUM_GROUPS-1:0]              route_heap_mode,
    input logic [NUM_GROUPS-1:0][ HEAP_W-1:0] route_heap_engine,
    input logic                               bind_route_valid,
    input logic                               bind_route_ready,
    input logic                               bind_route_heap,
    input logic [    HEAP_W-1:0]              bind_route_engine,
    input logic                               reconf_bind_commit_done,
    input logic                               bind_csr_commit_done,
    input logic                               done_wait_q
);

  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

  logic one_group_per_engine;
  logic heap_groups_bound;

  always_comb begin
    one_group_per_engine = 1'b1;
    for (int first = 0; first < NUM_HEAPS; first++) begin
      for (int second = first + 1; second < NUM_HEAPS; second++) begin
        if (bound_q[first] && bound_q[second] &&
            (reconf_heap_bind_group[first] == reconf_heap_bind_group[second])) begin
          one_group_per_engine = 1'b0;
        end
      end
    end
  end

  // A group in WF2Q+ mode owns the engine it is routed to
  always_comb begin
    heap_groups_bound = 1'b1;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (route_heap_mode[group]) begin
        heap_groups_bound = 0;
        for (int engine = 0; engine < NUM_HEAPS; engine++) begin
          if (bound_q[engine] && (route_heap_engine[group] == HEAP_W'(engine)) &&
              (GROUP_INDEX_W'(reconf_heap_bind_group[engine]) == GROUP_INDEX_W'(group))) begin
            heap_groups_bound = 1'b1;
          end
        end
        if (!heap_groups_bound) begin
          break;
        end
      end
    end
  end

  a_one_group_per_engine :
  assert property (@(posedge clk) disable iff (!rst_n) one_group_per_engine);
  a_heap_groups_bound :
  assert property (@(posedge clk) disable iff (!rst_n) heap_groups_bound);

  // A group moves to an engine only once it has been cleared for it
  a_move_to_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    bind_route_valid && bind_route_ready && bind_route_heap |->
        bound_q[bind_route_engine] && !heap_reconf_clearing[bind_route_engine]);

  // Commit done follows the bank copy's own done
  a_done_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    bind_csr_commit_done |-> done_wait_q != reconf_bind_commit_done);

endmodule
