// =============================================================================
// vhq_shaper_chk.sv
// Assertions for the shaper unit
// =============================================================================

module vhq_shaper_chk
  import vhq_pkg::*;
  import vhq_shaper_pkg::*;
#(
    parameter  int unsigned NUM_SUBS    = 2048,
    parameter  int unsigned NUM_GROUPS  = 256,
    parameter  bit          CHARGE_FREE = 1'b0,
    localparam int unsigned ELEMS       = 2 * NUM_SUBS + NUM_GROUPS,
    localparam int unsigned ELEM_W      = $clog2(ELEMS)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        charge_valid,
    input logic                        charge_ready,
    input shaper_charge_t              charge,
    input logic                        return_valid,
    input logic                        return_ready,
    input shaper_return_t              return_node,
    input logic                        answer_valid,
    input shaper_answer_t              answer,
    input logic                        early_valid,
    input shaper_answer_t              early_answer,
    input logic                        issue_valid,
    input logic                        early_behind,
    input logic                        file_overrun,
    input logic           [ ELEMS-1:0] pending,
    input logic           [      15:0] filed_count,
    input logic                        entry_insert,
    input logic                        entry_refile,
    input logic           [ELEM_W-1:0] entry_elem,
    input logic           [ELEM_W-1:0] return_elem,
    input logic                        csr_ind_valid,
    input logic                        ind_answer_valid,
    input logic                        ind_idle
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------

  a_charge_held :
  assert property (charge_valid && !charge_ready |=> charge_valid && $stable(charge))
  else $error("charge changed before it was taken");

  // In the top the charge input taps decisions that cannot wait.
  if (CHARGE_FREE) begin : g_charge_free
    a_charge_taken :
    assert property (charge_valid |-> charge_ready)
    else $error("decision not charged");
  end

  a_return_held :
  assert property (return_valid && !return_ready |=> return_valid && $stable(return_node))
  else $error("return changed before it was taken");

  a_issue_spacing :
  assert property (issue_valid |=> !issue_valid)
  else $error("bucket operations closer than two cycles");

  // Answers to the class selector keep charge order, and a charge is never
  // answered by the buckets before its turn in that stream
  a_early_order :
  assert property (!early_behind)
  else $error("bucket answer ahead of the class selector's answer stream");

  // The n-th answer to the class selector and the n-th bucket answer belong
  // to one charge and carry the same tier, the one the wheel filings used.
  // An answer to the class selector leaves at most one cycle after its bucket
  // answer, so the bucket tier is compared two cycles late.
  localparam int unsigned TIER_SLOTS = 64;
  localparam int unsigned TIER_INDEX_W = $clog2(TIER_SLOTS);

  shaper_tier_e [  TIER_SLOTS-1:0]                   early_tier_q;
  logic         [TIER_INDEX_W-1:0]                   early_count_q;
  logic         [TIER_INDEX_W-1:0]                   answer_count_q;
  logic         [             1:0]                   answer_late_valid_q;
  shaper_tier_e [             1:0]                   answer_late_tier_q;
  logic         [             1:0][TIER_INDEX_W-1:0] answer_late_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_count_q       <= '0;
      answer_count_q      <= '0;
      answer_late_valid_q <= '0;
    end else begin
      if (early_valid) begin
        early_count_q <= early_count_q + 1'b1;
      end
      if (answer_valid) begin
        answer_count_q <= answer_count_q + 1'b1;
      end
      answer_late_valid_q <= {answer_late_valid_q[0], answer_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (early_valid) begin
      early_tier_q[early_count_q] <= early_answer.tier;
    end
    answer_late_tier_q  <= {answer_late_tier_q[0], answer.tier};
    answer_late_index_q <= {answer_late_index_q[0], answer_count_q};
  end

  a_answer_tiers_agree :
  assert property (answer_late_valid_q[1] |->
                   early_tier_q[answer_late_index_q[1]] == answer_late_tier_q[1])
  else $error("class selector and wheel filings were given different tiers for one charge");

  a_no_overrun :
  assert property (!file_overrun)
  else $error("wheel filing lost");

  // ---------------------------------------------------------------------------
  // Wheel conservation
  // ---------------------------------------------------------------------------

  a_insert_new :
  assert property (entry_insert && !entry_refile |-> !pending[entry_elem])
  else $error("node filed twice");

  a_refile_pending :
  assert property (entry_insert && entry_refile |-> pending[entry_elem])
  else $error("refiled node is not on the wheel");

  a_return_once :
  assert property (return_valid && return_ready |-> pending[return_elem])
  else $error("node returned that is not on the wheel");

  a_count :
  assert property ($countones(pending) == int'(filed_count))
  else $error("wheel count differs from its pending nodes");

  // ---------------------------------------------------------------------------
  // Indirect access
  // ---------------------------------------------------------------------------

  a_request_idle :
  assert property (csr_ind_valid |-> ind_idle)
  else $error("indirect request while one is open");

  a_answer_owed :
  assert property (ind_answer_valid |-> !ind_idle || csr_ind_valid)
  else $error("indirect answer without a request");

endmodule
