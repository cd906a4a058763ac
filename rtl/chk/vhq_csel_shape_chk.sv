// =============================================================================
// vhq_csel_shape_chk.sv
// Assertions for the class selector's shaping output stage
// =============================================================================

module vhq_csel_shape_chk
  import vhq_pkg::*;
  import vhq_csel_pkg::*;
  import vhq_shaper_pkg::*;
#(
    parameter  int unsigned NUM_SUBS       = 2048,
    parameter  int unsigned ANSWER_SLOTS   = 16,
    parameter  int unsigned GROUPS         = 1 << GROUP_W,
    localparam int unsigned ANSWER_INDEX_W = $clog2(ANSWER_SLOTS),
    localparam int unsigned SKIP_W         = 4
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          shaper_csel_answer_valid,
    input shaper_answer_t                                shaper_csel_answer,
    input logic                                          queue_valid,
    input out_entry_t                                    queue_entry,
    input logic                                          take,
    input logic                                          send,
    input logic                                          needs_answer,
    input logic                                          stored_found,
    input logic                                          bypass_found,
    input logic                                          slot_store,
    input logic                                          slot_write_any,
    input logic           [ANSWER_SLOTS-1:0]             slot_valid_q,
    input logic           [ANSWER_SLOTS-1:0]             slot_match,
    input logic           [ANSWER_SLOTS-1:0]             slot_group_head,
    input logic                                          shaped_now,
    input logic           [      GROUPS-1:0][SKIP_W-1:0] skip_q,
    input logic                                          skip_up,
    input logic                                          skip_head,
    input sub_head_t                                     head_out,
    input logic                                          csel_dwrr_head_valid,
    input logic                                          csel_dwrr_head_ready,
    input sub_head_t                                     csel_dwrr_head
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Answer slots
  // ---------------------------------------------------------------------------

  a_skip_bounded :
  assert property (skip_up |-> skip_q[queue_entry.head.decide.group] != '1)
  else $error("answers to drop of group %0d overflow", queue_entry.head.decide.group);

  a_skip_not_stored :
  assert property (shaper_csel_answer_valid && (skip_q[shaper_csel_answer.group] != '0) |->
                   !slot_store)
  else $error("answer of an unshaped record stored");

  a_skip_none_held :
  assert property (queue_valid && skip_head |-> slot_group_head == '0)
  else $error("answers held for a group that has answers to drop");

  a_answer_kept :
  assert property (slot_store |-> slot_write_any)
  else $error("shaper answer lost, every answer slot is full");

  a_one_oldest :
  assert property ($onehot0(slot_match))
  else $error("two answers of one group both taken as the oldest");

  a_oldest_exists :
  assert property (queue_valid && needs_answer && (slot_group_head != '0) |-> stored_found)
  else $error("answers of the group held but none is the oldest");

  a_answer_sub :
  assert property (take && needs_answer && bypass_found |->
                   shaper_csel_answer.sub == queue_entry.head.decide.sub)
  else
    $error(
        "answer for sub %0d paired with the record of sub %0d",
        shaper_csel_answer.sub,
        queue_entry.head.decide.sub
    );

  // ---------------------------------------------------------------------------
  // Records sent on
  // ---------------------------------------------------------------------------

  a_served_unshaped :
  assert property (take && needs_answer |-> !shaped_now)
  else $error("served record of a shaped subscriber");

  a_no_activate_shaped :
  assert property (take && send && (head_out.kind == SUB_EV_ACTIVATE) &&
                   (queue_entry.origin == ORIGIN_RECORD) |-> !shaped_now)
  else $error("shaped subscriber activated before its return");

  a_return_activates_shaped :
  assert property (take && send && (queue_entry.origin == ORIGIN_UNSHAPED) |-> shaped_now)
  else $error("unshaped return activated a subscriber that was not shaped");

  a_rekey_excess :
  assert property (csel_dwrr_head_valid && (csel_dwrr_head.kind == SUB_EV_REKEY) |->
                   csel_dwrr_head.head.valid && (csel_dwrr_head.head.tier == TIER_COMMITTED))
  else $error("re-key without a committed head");

  a_head_hold :
  assert property (csel_dwrr_head_valid && !csel_dwrr_head_ready |=>
                   csel_dwrr_head_valid && $stable(
      csel_dwrr_head
  ))
  else $error("subscriber head changed or dropped before transfer");

endmodule
