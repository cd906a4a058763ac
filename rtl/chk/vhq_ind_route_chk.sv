// =============================================================================
// vhq_ind_route_chk.sv
// Assertions for the indirect access routing
// =============================================================================

module vhq_ind_route_chk #(
    parameter int unsigned IND_TAG_W = 4,
    localparam int unsigned UNITS = 11,
    localparam int unsigned DROP_W = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             csr_ind_valid,
    input logic                             csr_ind_open,
    input logic                             ind_csr_valid,
    input logic [DROP_W-1:0]                ind_csr_dropped,
    input logic                             held_q,
    input logic [ UNITS-1:0]                send_onehot,
    input logic [ UNITS-1:0]                unit_busy_q,
    input logic [ UNITS-1:0]                unit_live_q,
    input logic [ UNITS-1:0][IND_TAG_W-1:0] unit_tag_q,
    input logic [ UNITS-1:0]                rsp_valid,
    input logic [ UNITS-1:0]                rsp_pick
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  a_one_request_per_unit :
  assert property ((send_onehot & unit_busy_q) == '0)
  else $error("request to a unit that has not answered");

  a_send_onehot :
  assert property ($onehot0(send_onehot))
  else $error("request to several units");

  a_send_while_open :
  assert property (send_onehot != '0 |-> csr_ind_open)
  else $error("request sent for an access that is not open");

  a_hold_gone :
  assert property (csr_ind_valid |-> !held_q)
  else $error("new access while a request is held");

  // ---------------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------------

  a_answer_owed :
  assert property ((rsp_valid & ~unit_busy_q) == '0)
  else $error("answer from a unit that owes none");

  a_one_answer_out :
  assert property ($onehot0(rsp_pick) && (ind_csr_valid == (rsp_pick != '0)))
  else $error("answers merged");

  a_dropped_count :
  assert property (ind_csr_dropped == DROP_W'($countones(rsp_valid) - 32'(ind_csr_valid)))
  else $error("dropped answers miscounted");

  // No two units keep one live tag, so a tag names at most one access
  for (genvar first = 0; first < UNITS; first++) begin : g_first
    for (genvar second = first + 1; second < UNITS; second++) begin : g_second
      a_live_tags_distinct :
      assert property (!(unit_live_q[first] && unit_live_q[second] &&
                         (unit_tag_q[first] == unit_tag_q[second])))
      else $error("units %0d and %0d keep one live tag", first, second);
    end
  end

endmodule
