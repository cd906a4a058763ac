// =============================================================================
// vhq_csel_chk.sv
// Assertions for the class selector
// =============================================================================

module vhq_csel_chk
  import vhq_pkg::*;
  import vhq_csel_pkg::*;
#(
    parameter  int unsigned OUTQ_DEPTH    = 8,
    parameter  int unsigned HAZARD_STAGES = 5,
    parameter  int unsigned SERVE_SLOTS   = 4,
    localparam int unsigned COUNT_W       = $clog2(OUTQ_DEPTH + 1),
    localparam int unsigned PARK_WAIT_MAX = 256,
    localparam int unsigned PARK_WAIT_W   = $clog2(PARK_WAIT_MAX + 1)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      lane_event,
    // streams
    input logic                                      qtab_csel_event_valid,
    input logic                                      qtab_csel_event_ready,
    input sub_event_t                                qtab_csel_event,
    input logic                                      port_csel_serve_valid,
    input logic                                      port_csel_serve_ready,
    input decide_t                                   port_csel_serve,
    input logic                                      port_csel_reselect_valid,
    input logic                                      port_csel_reselect_ready,
    input reselect_t                                 port_csel_reselect,
    input logic                                      csel_dwrr_head_valid,
    input logic                                      csel_dwrr_head_ready,
    input sub_head_t                                 csel_dwrr_head,
    input logic                                      csel_port_backlog_valid,
    input logic                                      csel_csr_ind_valid,
    // internals
    input logic                                      ram_init_done,
    input logic                                      init_done,
    input logic       [  SERVE_SLOTS-1:0]            serve_held_q,
    input logic       [    SERVE_SLOTS:0]            serve_offered,
    input logic       [    SERVE_SLOTS:0]            serve_blocked,
    input logic                                      serve_valid,
    input logic                                      park_full,
    input logic                                      view_buffered,
    input logic                                      view_owed,
    input logic                                      grant_served,
    input logic                                      grant_wake,
    input logic                                      grant_serve,
    input logic                                      grant_retry,
    input logic                                      park_s1,
    input logic                                      view_converts,
    input logic                                      event_view,
    input logic                                      view_taken,
    input logic                                      view_hold,
    input logic                                      valid_s1,
    input op_t                                       op_s1,
    input logic                                      valid_s0,
    input op_t                                       op_s0,
    input logic       [HAZARD_STAGES-1:0]            inflight_valid_q,
    input logic       [HAZARD_STAGES-1:0][SUB_W-1:0] inflight_sub_q,
    input logic                                      valid_s4,
    input op_t                                       op_s4,
    input class_row_t                                row_s4,
    input logic       [      CLASSES-1:0]            candidates_s4,
    input logic       [ FAIR_CLASSES-1:0]            unblocked_s4,
    input class_row_t                                row_new_s4,
    input logic                                      choice_valid_s4,
    input logic       [      CLASS_W-1:0]            choice_cls_s4,
    input logic                                      valid_s5,
    input op_t                                       op_s5,
    input class_row_t                                row_new_s5,
    input logic                                      emit_s5,
    input logic       [      COUNT_W-1:0]            credit_used_q,
    input logic       [      COUNT_W-1:0]            outq_count,
    input logic                                      queue_valid,
    input logic                                      queue_ready,
    input out_entry_t                                queue_entry
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Stream handshakes
  // ---------------------------------------------------------------------------

  a_event_hold :
  assert property (qtab_csel_event_valid && !qtab_csel_event_ready |=>
                   qtab_csel_event_valid && $stable(
      qtab_csel_event
  ))
  else $error("queue-table record changed or dropped before transfer");

  a_reselect_hold :
  assert property (port_csel_reselect_valid && !port_csel_reselect_ready |=>
                   port_csel_reselect_valid && $stable(
      port_csel_reselect
  ))
  else $error("reselect changed or dropped before transfer");

  a_head_hold :
  assert property (csel_dwrr_head_valid && !csel_dwrr_head_ready |=>
                   csel_dwrr_head_valid && $stable(
      csel_dwrr_head
  ))
  else $error("subscriber head changed or dropped before transfer");

  a_head_known :
  assert property (!$isunknown(
      csel_dwrr_head_valid
  ) && (!csel_dwrr_head_valid || !$isunknown(
      csel_dwrr_head
  )))
  else $error("subscriber head valid or payload unknown");

  a_outputs_known :
  assert property (!$isunknown(
      {qtab_csel_event_ready, port_csel_reselect_ready, csel_port_backlog_valid, csel_csr_ind_valid}
  ))
  else $error("control output unknown");

  a_ready_after_init :
  assert property (qtab_csel_event_ready || port_csel_reselect_ready || port_csel_serve_ready |->
                   ram_init_done)
  else $error("record taken before the class rows were cleared");

  // ---------------------------------------------------------------------------
  // Lanes and row hazards
  // ---------------------------------------------------------------------------

  a_event_lane :
  assert property (qtab_csel_event_valid && qtab_csel_event_ready &&
                   (qtab_csel_event.kind == SUB_EV_ACTIVATE) |-> lane_event)
  else $error("activation taken in the decision lane");

  a_served_lane :
  assert property (grant_served |-> !lane_event)
  else $error("served record of the queue table taken in the event lane");

  a_reselect_lane :
  assert property (port_csel_reselect_valid && port_csel_reselect_ready |-> !lane_event)
  else $error("reselect taken in the event lane");

  a_table_lane :
  assert property (valid_s0 && (op_s0.kind == OP_TABLE) |-> lane_event)
  else $error("table access in the decision lane");

  // Stages 4 and 5 forward their row write into stage 1, except to a table
  // access.
  for (genvar stage = 0; stage < HAZARD_STAGES; stage++) begin : g_hazard
    a_row_free :
    assert property (valid_s0 && inflight_valid_q[stage] &&
                     ((stage < HAZARD_STAGES - 2) || (op_s0.kind == OP_TABLE)) |->
                     (inflight_sub_q[stage] != op_s0.decide.sub))
    else $error("row read while an older record of the subscriber is in stage %0d", stage + 1);
  end

  // ---------------------------------------------------------------------------
  // Output queue and credits
  // ---------------------------------------------------------------------------

  a_credit_bound :
  assert property (credit_used_q <= COUNT_W'(OUTQ_DEPTH))
  else $error("head queue credits exceed the queue depth");

  a_queue_room :
  assert property (emit_s5 |-> outq_count < COUNT_W'(OUTQ_DEPTH))
  else $error("head queue overflow");

  a_queue_covered :
  assert property (outq_count <= credit_used_q)
  else $error("head queue holds more entries than reserved credits");

  // ---------------------------------------------------------------------------
  // Head choice
  // ---------------------------------------------------------------------------

  a_candidates_announced :
  assert property (valid_s4 |-> (candidates_s4 & ~row_s4.announced) == '0)
  else $error("candidate class without an announced head");

  a_choice_candidate :
  assert property (valid_s4 && choice_valid_s4 |-> candidates_s4[choice_cls_s4])
  else $error("chosen class %0d is not a candidate", choice_cls_s4);

  a_choice_exists :
  assert property (valid_s4 && (candidates_s4 != '0) |-> choice_valid_s4)
  else $error("no head chosen although a candidate exists");

  a_strict_first :
  assert property (valid_s4 && candidates_s4[0] |-> choice_cls_s4 == CLASS_W'(0))
  else $error("class 0 is a candidate but class %0d was chosen", choice_cls_s4);

  a_strict_second :
  assert property (valid_s4 && !candidates_s4[0] && candidates_s4[1] |->
                   choice_cls_s4 == CLASS_W'(1))
  else $error("class 1 is the best candidate but class %0d was chosen", choice_cls_s4);

  a_committed_announced :
  assert property (valid_s5 && (op_s5.kind != OP_TABLE) && row_new_s5.head.valid |->
                   row_new_s5.announced[row_new_s5.head.cls])
  else $error("committed head class %0d is not announced", row_new_s5.head.cls);

  a_committed_sub :
  assert property (valid_s5 && (op_s5.kind != OP_TABLE) && row_new_s5.head.valid |->
                   row_new_s5.head.sub == op_s5.decide.sub)
  else $error("committed head names another subscriber");

  // Every shared candidate whose start has reached the new V is eligible,
  // including all of those tied on the start that V jumped to. Candidates the
  // port blocked when the record was stamped are left out, because the port
  // may allow them again before stage 4.
  logic [FAIR_CLASSES-1:0] fair_reached_s4;
  logic [FAIR_CLASSES-1:0] fair_beaten_s4;
  logic [     CLASS_W-1:0] fair_chosen_s4;
  logic                    fair_checked_s4;

  always_comb begin
    fair_chosen_s4 = choice_cls_s4 - CLASS_W'(STRICT_CLASSES);
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      fair_reached_s4[index] = candidates_s4[index+STRICT_CLASSES] &&
          stamp_not_after(row_new_s4.fair[index].start, row_new_s4.vtime.value);
      fair_beaten_s4[index] = fair_reached_s4[index] && stamp_before(
          row_new_s4.fair[index].finish.value, row_new_s4.fair[fair_chosen_s4].finish.value);
    end
  end

  assign fair_checked_s4 = valid_s4 && (op_s4.kind != OP_TABLE) && choice_valid_s4 &&
      !candidates_s4[0] && !candidates_s4[1] && (fair_reached_s4 != '0) &&
      ((candidates_s4[CLASSES-1:STRICT_CLASSES] & ~unblocked_s4) == '0);

  a_fair_choice :
  assert property (fair_checked_s4 |-> fair_reached_s4[fair_chosen_s4] && (fair_beaten_s4 == '0))
  else $error("class %0d chosen although an eligible class has a smaller finish", choice_cls_s4);

  // ---------------------------------------------------------------------------
  // Head-choice loop
  // ---------------------------------------------------------------------------

  a_serve_hold :
  assert property (port_csel_serve_valid && !port_csel_serve_ready |=>
                   port_csel_serve_valid && $stable(
      port_csel_serve
  ))
  else $error("loop record changed or dropped before transfer");

  a_serve_ready_free :
  assert property (init_done && !port_csel_serve_ready |-> serve_held_q[SERVE_SLOTS-1])
  else $error("loop record refused while the input buffer has a free slot");

  a_serve_slots_packed :
  assert property ((serve_held_q & (serve_held_q + 1'b1)) == '0)
  else $error("input buffer slots not filled from the oldest");

  // A held record that is free of hazards and has no older record of its
  // group waiting is offered, whatever records of other groups are ahead.
  a_serve_not_behind :
  assert property ((serve_offered & ~serve_blocked) != '0 |-> serve_valid)
  else $error("loop record waits behind records of other groups");

  // A served record of a shaped subscriber that reaches the output with no
  // answer paired waits for the shaper inside the head-choice loop. The
  // shaper's early answer removes the wait only for a head sent long enough
  // before its decision, so the case is counted rather than ruled out.
  c_served_waits_answer :
  cover property (queue_valid && !queue_ready && (!csel_dwrr_head_valid || csel_dwrr_head_ready) &&
                  (queue_entry.origin == ORIGIN_RECORD) &&
                  (queue_entry.head.kind == SUB_EV_SERVED) && !queue_entry.unshaped);

  a_one_served :
  assert property ($onehot0({grant_served, grant_wake, grant_retry, grant_serve}))
  else $error("two served records entered in one cycle");

  a_view_not_held :
  assert property (view_taken && !grant_served |-> !view_hold)
  else $error("view taken while a loop record of its group may still park");

  // A view held for its buffered record while every parking slot is taken
  // must clear. The parked records then include one whose view is already
  // in, so the wait is a few passes. A record that passed the buffered one
  // and parked has its view queued behind the held view, and slots held only
  // by such records never clear.
  logic                   park_wait;
  logic [PARK_WAIT_W-1:0] park_wait_cycles_q;

  assign park_wait = park_full && qtab_csel_event_valid && view_buffered && !view_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_wait_cycles_q <= '0;
    end else if (!park_wait) begin
      park_wait_cycles_q <= '0;
    end else if (park_wait_cycles_q != PARK_WAIT_W'(PARK_WAIT_MAX)) begin
      park_wait_cycles_q <= park_wait_cycles_q + 1'b1;
    end
  end

  a_park_wait_bound :
  assert property (park_wait_cycles_q < PARK_WAIT_W'(PARK_WAIT_MAX))
  else $error("buffered loop record kept out of full parking slots by its own view");

  a_park_loop :
  assert property (park_s1 |-> valid_s1 && op_s1.loop)
  else $error("a record other than a loop record parked");

  a_emptied_view :
  assert property (!(init_done && qtab_csel_event_valid && event_view && view_owed &&
                     view_converts))
  else $error("the view of a record that emptied its class shows a head there");

  // ---------------------------------------------------------------------------
  // Deferral
  // ---------------------------------------------------------------------------

  a_restore_lane :
  assert property (valid_s0 && (op_s0.kind == OP_RESTORE) |-> lane_event)
  else $error("restore in the decision lane");

  a_served_present :
  assert property (valid_s4 && (op_s4.kind == OP_SERVED) |-> !row_s4.deferred)
  else $error("served record for a deferred subscriber");

  a_reselect_present :
  assert property (valid_s4 && (op_s4.kind == OP_RESELECT) |-> !row_s4.deferred)
  else $error("reselect for a deferred subscriber");

  a_restore_listed :
  assert property (valid_s4 && (op_s4.kind == OP_RESTORE) |-> row_s4.listed)
  else $error("restore popped a subscriber that was not listed");

  a_deferred_listed :
  assert property (valid_s5 && (op_s5.kind != OP_TABLE) && row_new_s5.deferred |->
                   row_new_s5.listed)
  else $error("deferred subscriber without a list entry");

endmodule
