// =============================================================================
// vhq_qtab_chk.sv
// Assertions for the queue table
// =============================================================================

module vhq_qtab_chk
  import vhq_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             lane_event,
    input logic                                             lane_event_q,
    input logic                                             ready_all,
    // enqueue
    input logic                                             enq_valid,
    input logic                                             enq_ready,
    input enq_t                                             enq,
    input logic                                             enq_notice,
    input logic                                             event_look_valid,
    // dequeue commands
    input logic                                             deq_valid,
    input logic                                             deq_ready,
    input deq_cmd_t                                         deq,
    input logic                                             dec_issue,
    input logic          [                2:0]              deq_count,
    // decisions
    input logic                                             port_qtab_decide_valid,
    input logic                                             port_qtab_decide_ready,
    input decide_t                                          port_qtab_decide,
    input logic          [TRACKER_ENTRIES-1:0]              query_match,
    input logic          [TRACKER_ENTRIES-1:0]              in_flight,
    input logic          [TRACKER_ENTRIES-1:0][QUEUE_W-1:0] tracker_queue,
    input logic          [        QUEUE_W-1:0]              hold_queue,
    input logic                                             dec_hold_valid_q,
    input logic                                             dec_hold_armed_q,
    input logic                                             limit_ok_q,
    // class selector
    input logic                                             qtab_csel_event_valid,
    input logic                                             qtab_csel_event_ready,
    input sub_event_t                                       qtab_csel_event,
    input logic                                             event_push,
    input logic          [                3:0]              event_count,
    input logic                                             event_pop,
    input logic                                             served_push,
    input logic                                             activate_push,
    input sub_look_t                                        push_look,
    input logic                                             hold_en,
    input logic          [        CLASSES-1:0]              hold_mask,
    input logic                                             enq_hold,
    input logic                                             enq_announce,
    input logic          [        QUEUE_W-1:0]              enq_queue,
    input logic          [                3:0]              credit_q,
    // scrubber
    input logic                                             integ_qtab_scrub_valid,
    input logic                                             integ_qtab_scrub_ready,
    input logic          [          SUB_W-1:0]              integ_qtab_scrub_row,
    // responses
    input logic                                             rsp_valid,
    input logic                                             rsp_matched,
    input logic                                             rsp_match_outstanding,
    input logic                                             rsp_err_valid,
    input err_cause_e                                       rsp_err_cause,
    // head-cache writes
    input logic                                             lane_wr_any,
    input logic          [                4:0]              lane_wr_bank,
    input logic                                             fill_wr_any,
    input logic          [                4:0]              fill_wr_bank,
    // counts
    input logic                                             dec_s2,
    input queue_counts_t                                    counts_selected,
    input queue_counts_t                                    counts_updated,
    // event-lane grants
    input logic                                             scrub_grant,
    input logic                                             enq_grant,
    input logic                                             ind_grant,
    input logic                                             store_init_done,
    input logic                                             scrub_turn,
    input logic                                             scrub_pending_q,
    input logic                                             scrub_owed_q,
    input logic                                             enq_released_q,
    input logic                                             armed_waiting,
    // errors
    input logic          [                5:0]              err_dropped,
    input logic          [               15:0]              qtab_errlog_dropped
);

  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned DEQ_DEPTH = 4;

  function automatic int unsigned ones(input logic [TRACKER_ENTRIES-1:0] vector);
    int unsigned total;
    total = 0;
    for (int entry = 0; entry < TRACKER_ENTRIES; entry++) begin
      total += int'(vector[entry]);
    end
    return total;
  endfunction

  function automatic int unsigned lost_total(input logic [15:0] count, input logic [5:0] lost);
    int unsigned total;
    total = 32'(count) + ones(64'(lost));
    return (total > 65535) ? 65535 : total;
  endfunction

  // Dequeues issued in the last three cycles
  logic [2:0]              issued_valid_q;
  logic [2:0][QUEUE_W-1:0] issued_queue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid_q <= '0;
    end else begin
      issued_valid_q <= {issued_valid_q[1:0], dec_issue};
    end
  end

  always_ff @(posedge clk) begin
    issued_queue_q <= {issued_queue_q[1:0], hold_queue};
  end

  // Dequeues of each queue in flight that were issued no later than the read
  // four cycles ago, for the classes of the pushed record and for the
  // enqueue fill. The three issued since cannot have been answered yet.
  int   class_count[CLASSES];
  int   enq_count;
  logic served_ok;

  always_comb begin
    logic [QUEUE_W-1:0] queue;
    enq_count = 0;
    for (int entry = 0; entry < TRACKER_ENTRIES; entry++) begin
      enq_count += int'(in_flight[entry] && (tracker_queue[entry] == enq_queue));
    end
    for (int stage = 0; stage < 3; stage++) begin
      enq_count -= int'(issued_valid_q[stage] && (issued_queue_q[stage] == enq_queue));
    end

    served_ok = 1'b1;
    for (int cls = 0; cls < CLASSES; cls++) begin
      queue = {push_look.base.decide.sub, CLASS_W'(cls)};
      class_count[cls] = 0;
      for (int entry = 0; entry < TRACKER_ENTRIES; entry++) begin
        class_count[cls] += int'(in_flight[entry] && (tracker_queue[entry] == queue));
      end
      for (int stage = 0; stage < 3; stage++) begin
        class_count[cls] -= int'(issued_valid_q[stage] && (issued_queue_q[stage] == queue));
      end
      served_ok &= (int'(push_look.ahead[cls].inflight) == class_count[cls]);
      served_ok &= !(push_look.base.view[cls].head_valid &&
                     (class_count[cls] >= INFLIGHT_PER_QUEUE));
      served_ok &= !(hold_en && hold_mask[cls] && (class_count[cls] != INFLIGHT_PER_QUEUE));
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // One counts access per event slot, an armed decision included
  a_one_event_access :
  assert property ($onehot0({scrub_grant, enq_grant, ind_grant, dec_issue && lane_event_q}))
  else $error("two accesses granted in one event slot");

  default disable iff (!rst_n); a_lane_copy :
  assert property (lane_event_q == lane_event)
  else $error("lane copy out of step with lane_event");

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  a_notice_alone :
  assert property (!(enq_notice && event_look_valid))
  else $error("an enqueue notice met an announcement");

  a_enq_hold :
  assert property (enq_valid && !enq_ready |=> enq_valid && $stable(enq))
  else $error("enqueue dropped or changed while waiting");

  a_decide_hold :
  assert property (port_qtab_decide_valid && !port_qtab_decide_ready |=>
                   port_qtab_decide_valid && $stable(
      port_qtab_decide
  ))
  else $error("decision dropped or changed while waiting");

  a_deq_hold :
  assert property (deq_valid && !deq_ready |=> deq_valid && $stable(deq))
  else $error("dequeue command dropped or changed while waiting");

  a_event_hold :
  assert property (qtab_csel_event_valid && !qtab_csel_event_ready |=>
                   qtab_csel_event_valid && $stable(
      qtab_csel_event
  ))
  else $error("class selector event dropped or changed while waiting");

  a_scrub_hold :
  assert property (integ_qtab_scrub_valid && !integ_qtab_scrub_ready |=>
                   integ_qtab_scrub_valid && $stable(
      integ_qtab_scrub_row
  ))
  else $error("scrub request dropped or changed while waiting");

  a_outputs_known :
  assert property (!$isunknown(
      {enq_ready, deq_valid, port_qtab_decide_ready, qtab_csel_event_valid, integ_qtab_scrub_ready}
  ))
  else $error("handshake output unknown");

  a_deq_known :
  assert property (deq_valid |-> !$isunknown(deq))
  else $error("dequeue command unknown");

  a_event_known :
  assert property (qtab_csel_event_valid |-> !$isunknown(qtab_csel_event))
  else $error("class selector event unknown");

  // ---------------------------------------------------------------------------
  // FIFOs and credits
  // ---------------------------------------------------------------------------

  a_event_no_overflow :
  assert property (event_push |-> (event_count < 4'(EVENT_DEPTH)) || event_pop)
  else $error("class selector event FIFO overflow");

  a_event_credit :
  assert property (32'(credit_q) + 32'(event_count) <= EVENT_DEPTH)
  else $error("event credits exceed the FIFO");

  a_one_event_push :
  assert property (!(served_push && activate_push))
  else $error("served record and activation pushed in one cycle");

  a_head_writes_apart :
  assert property (lane_wr_any && fill_wr_any |-> lane_wr_bank != fill_wr_bank)
  else $error("two head-cache writes on one slot RAM");

  a_deq_no_overflow :
  assert property (dec_issue |-> deq_count < 3'(DEQ_DEPTH))
  else $error("dequeue FIFO overflow");

  a_issue_in_decision_lane :
  assert property (dec_issue && !dec_hold_armed_q |-> !lane_event)
  else $error("decision issued in the event lane");

  // Scrubber keeps every second turn
  a_scrub_turn_kept :
  assert property (lane_event_q && scrub_turn && scrub_pending_q && scrub_owed_q &&
                   store_init_done |-> scrub_grant)
  else $error("scrubber lost two turns in a row");

  // Only a released enqueue takes the scrubber's turn
  a_scrub_turn_enqueue :
  assert property (lane_event_q && scrub_turn && enq_grant |-> enq_released_q)
  else $error("enqueue granted in the scrubber's turn without waiting for a decision");

  a_enqueue_behind_armed :
  assert property (enq_grant |-> !armed_waiting)
  else $error("enqueue granted while an armed decision waits");

  // ---------------------------------------------------------------------------
  // Tracker
  // ---------------------------------------------------------------------------

  a_four_in_flight :
  assert property (dec_issue |-> ones(query_match) < INFLIGHT_PER_QUEUE)
  else $error("fifth dequeue in flight on one queue");

  a_queue_at_most_four :
  assert property (ones(query_match) <= INFLIGHT_PER_QUEUE)
  else $error("more than four dequeues in flight on one queue");

  // The tracker names the entry of the response's tag in this input.
  a_match_outstanding :
  assert property (rsp_matched |-> rsp_match_outstanding)
  else $error("response matched to an entry that is not its outstanding dequeue");

  // Queues at four are never announced, so a decision never names one and
  // the limit in front of the issue never holds a decision.
  a_no_full_decision :
  assert property (port_qtab_decide_valid && port_qtab_decide_ready |-> ones(
      query_match
  ) < INFLIGHT_PER_QUEUE)
  else $error("decision on a queue with four dequeues in flight");

  a_limit_never_waits :
  assert property (dec_hold_valid_q |-> limit_ok_q)
  else $error("decision held by the per-queue limit");

  // A view and its count in flight both stand at the read of the record.
  a_served_count :
  assert property (served_push |-> served_ok)
  else $error("served record counts a dequeue issued after its read");

  a_enqueue_count :
  assert property (enq_announce |-> (enq_count < INFLIGHT_PER_QUEUE) &&
                   (int'(push_look.ahead[enq_queue[CLASS_W-1:0]].inflight) == enq_count))
  else $error("enqueue announced against the count at its read");

  a_enqueue_hold :
  assert property (enq_hold |-> enq_count == INFLIGHT_PER_QUEUE)
  else $error("enqueue held against the count at its read");

  a_response_answered :
  assert property (rsp_valid && ready_all |-> ##2
                   (rsp_matched || (rsp_err_valid && (rsp_err_cause == ERR_RSP_UNMATCHED))))
  else $error("response neither matched nor logged");

  // Lost records are counted two cycles after they are lost, up to 65,535.
  a_lost_records_counted :
  assert property (##2 1 |-> 32'(qtab_errlog_dropped) == lost_total(
      $past(qtab_errlog_dropped), $past(err_dropped, 2)
  ))
  else $error("lost error records not counted");

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  a_no_packet_underflow :
  assert property (dec_s2 |-> counts_selected.packets != '0)
  else $error("decision on an empty queue");

  a_no_byte_underflow :
  assert property (dec_s2 |-> counts_updated.bytes <= counts_selected.bytes)
  else $error("byte count wrapped");

endmodule
