// =============================================================================
// vhq_qtab_event.sv
// Head-cache writes, served views and activations
// =============================================================================

module vhq_qtab_event
  import vhq_pkg::*;
#(
    parameter  int unsigned ROW_W   = 11,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned BANKS   = CLASSES * HEAD_SLOTS,
    localparam int unsigned BANK_W  = $clog2(BANKS)
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // decision after its update
    input  logic                                                    served_valid,
    input  decide_t                                                 served_decide,
    input  logic         [            SLOT_W-1:0]                   served_popped_slot,
    input  logic         [           CLASSES-1:0]                   served_nonzero,
    input  logic         [           CLASSES-1:0][      SLOT_W-1:0] served_slot,
    input  head_slot_t   [CLASSES*HEAD_SLOTS-1:0]                   served_row,
    input  logic         [           CLASSES-1:0][AHEAD_FRAMES-1:0] served_frames,
    // enqueue after its update
    input  logic                                                    enq_valid,
    input  logic                                                    enq_fill,
    input  logic                                                    enq_activate,
    input  logic                                                    enq_second,
    input  logic         [             ROW_W-1:0]                   enq_row,
    input  logic         [           CLASS_W-1:0]                   enq_cls,
    input  logic         [            SLOT_W-1:0]                   enq_slot,
    input  logic         [             LEN_W-1:0]                   enq_length,
    // tracker fill
    input  logic                                                    fill_valid,
    input  fill_t                                                   fill,
    input  logic                                                    fill_write,
    input  logic                                                    fill_activate,
    input  logic         [             LEN_W-1:0]                   fill_activate_length,
    input  logic         [            SLOT_W-1:0]                   fill_activate_slot,
    input  logic         [        INFLIGHT_W-1:0]                   fill_inflight,
    output logic                                                    fill_take,
    // head-cache writes: the lane write and a tracker fill on another bank
    output logic                                                    lane_wr_any,
    output logic         [             ROW_W-1:0]                   lane_wr_row,
    output logic         [            BANK_W-1:0]                   lane_wr_bank,
    output head_slot_t                                              lane_wr_data,
    output logic                                                    fill_wr_any,
    output logic         [             ROW_W-1:0]                   fill_wr_row,
    output logic         [            BANK_W-1:0]                   fill_wr_bank,
    output head_slot_t                                              fill_wr_data,
    // waiting head of the served queue
    output logic                                                    mark_en,
    output logic         [           QUEUE_W-1:0]                   mark_next_queue,
    output logic         [            SLOT_W-1:0]                   mark_slot,
    // queues with four in flight, from the tracker one cycle after full_sub
    output logic                                                    served_push,
    output logic         [             SUB_W-1:0]                   full_sub,
    input  logic         [           CLASSES-1:0]                   class_full,
    input  logic         [           CLASSES-1:0][  INFLIGHT_W-1:0] class_inflight,
    output logic                                                    hold_en,
    output logic         [           CLASSES-1:0]                   hold_mask,
    output logic         [           CLASSES-1:0][       LEN_W-1:0] hold_length,
    output logic         [           CLASSES-1:0][      SLOT_W-1:0] hold_slot,
    // space promised ahead of a push
    input  logic                                                    take_decision,
    input  logic                                                    take_enqueue,
    output logic         [           COUNT_W-1:0]                   credit,
    // class selector
    output logic                                                    activate_push,
    output logic                                                    event_push,
    output logic                                                    event_pop,
    output logic         [           COUNT_W-1:0]                   event_count,
    output logic                                                    qtab_csel_event_valid,
    input  logic                                                    qtab_csel_event_ready,
    output sub_event_t                                              qtab_csel_event,
    output queue_ahead_t [           CLASSES-1:0]                   qtab_csel_ahead,
    output logic                                                    qtab_csel_look_valid,
    output look_fill_t                                              qtab_csel_look
);

  // Enqueue fill on its way to the head cache
  typedef struct packed {
    logic               fill;
    logic               activate;
    logic               second;
    logic [ROW_W-1:0]   row;
    logic [CLASS_W-1:0] cls;
    logic [SLOT_W-1:0]  slot;
    logic [LEN_W-1:0]   length;
  } enq_fill_t;

  // enqueue fill
  logic                                         enq_s3_valid_q;
  enq_fill_t                                    enq_s3_q;
  logic                                         enq_s4_valid_q;
  enq_fill_t                                    enq_s4_q;
  logic                                         enq_fill_write;
  logic                                         enq_hold;
  logic                                         enq_announce;
  logic                                         pop_fresh_q;

  // tracker fill, written one cycle after it is taken
  logic                                         fill_write_now;
  logic                                         fill_wr_now;
  logic                                         fill_wr_free;
  logic                                         fill_wr_valid_q;
  logic         [  ROW_W-1:0]                   fill_wr_row_q;
  logic         [ BANK_W-1:0]                   fill_wr_bank_q;
  head_slot_t                                   fill_wr_data_q;

  // views
  logic                                         view_valid_q;
  decide_t                                      view_decide_q;
  logic         [CLASSES-1:0]                   view_nonzero_q;
  logic         [CLASSES-1:0][      SLOT_W-1:0] view_slot_q;
  head_slot_t   [  BANKS-1:0]                   view_row_q;
  head_slot_t   [  BANKS-1:0]                   view_row;
  logic         [CLASSES-1:0][AHEAD_FRAMES-1:0] view_frames_q;
  queue_ahead_t [CLASSES-1:0]                   view_ahead;
  class_view_t  [CLASSES-1:0]                   view;
  head_slot_t   [  BANKS-1:0]                   served_merged;
  logic                                         push_served_q;
  decide_t                                      push_decide_q;
  class_view_t  [CLASSES-1:0]                   push_view_q;
  class_view_t  [CLASSES-1:0]                   push_view;
  logic                                         push_waiting_q;
  logic         [ SLOT_W-1:0]                   push_slot_q;
  logic         [CLASSES-1:0][      SLOT_W-1:0] push_slots_q;
  queue_ahead_t [CLASSES-1:0]                   push_ahead_q;
  queue_ahead_t [CLASSES-1:0]                   push_ahead;
  sub_look_t                                    look_push_data;
  sub_look_t                                    look_pop_data;
  logic         [CLASSES-1:0]                   served_hold_mask;
  logic         [CLASSES-1:0]                   push_hit;
  class_view_t  [CLASSES-1:0]                   push_head;

  // activations and credits
  logic         [  SUB_W-1:0]                   activate_sub;
  logic         [CLASS_W-1:0]                   activate_cls;
  logic         [  LEN_W-1:0]                   activate_length;
  logic         [  LEN_W-1:0]                   activate_clamped;
  sub_event_t                                   event_push_data;
  logic         [COUNT_W-1:0]                   credit_q;
  logic                                         take_fill;
  logic                                         release_enqueue;

  function automatic logic [LEN_W-1:0] clamp_length(input logic [LEN_W-1:0] length);
    if (length < LEN_MIN) begin
      return LEN_MIN;
    end
    if (length > LEN_MAX) begin
      return LEN_MAX;
    end
    return length;
  endfunction

  // ---------------------------------------------------------------------------
  // Enqueue fill
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_s3_valid_q <= 1'b0;
      enq_s4_valid_q <= 1'b0;
    end else begin
      enq_s3_valid_q <= enq_valid;
      enq_s4_valid_q <= enq_s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_valid) begin
      enq_s3_q <= '{
          fill: enq_fill,
          activate: enq_activate,
          second: enq_second,
          row: enq_row,
          cls: enq_cls,
          slot: enq_slot,
          length: enq_length
      };
    end
    if (enq_s3_valid_q) begin
      enq_s4_q <= enq_s3_q;
    end
  end

  assign enq_fill_write = enq_s4_valid_q && enq_s4_q.fill;

  // ---------------------------------------------------------------------------
  // Head-cache write
  // ---------------------------------------------------------------------------

  // The lane write is the pop of a decision or the fill of an enqueue, which
  // always has its slot four cycles after its read. A fill from the tracker
  // is written in any cycle, to another bank, one cycle after it is taken,
  // so that the take decides only the tracker and the event FIFO.
  always_comb begin
    lane_wr_any  = 1'b0;
    lane_wr_row  = ROW_W'(served_decide.sub);
    lane_wr_bank = {served_decide.cls, served_popped_slot};
    lane_wr_data = '0;
    if (served_valid) begin
      lane_wr_any = 1'b1;
    end else if (enq_fill_write) begin
      lane_wr_any  = 1'b1;
      lane_wr_row  = enq_s4_q.row;
      lane_wr_bank = {enq_s4_q.cls, enq_s4_q.slot};
      lane_wr_data = '{valid: 1'b1, length: enq_s4_q.length};
    end
  end

  // A taken fill waits in the write register while the lane write uses its
  // slot RAM, and the register takes no other fill meanwhile.
  assign fill_wr_now = fill_wr_valid_q && !(lane_wr_any && (lane_wr_bank == fill_wr_bank_q));
  assign fill_wr_free = !fill_wr_valid_q || fill_wr_now;

  // A tracker fill stays off the subscriber whose served record is in this
  // cycle and off the subscriber of this cycle's enqueue fill, because the
  // mark or hold set now would miss its entry. Its activation needs the event
  // FIFO, which a served record or an enqueue activation may hold.
  assign fill_take = fill_valid && (!fill_write || fill_wr_free) &&
      (!fill_activate ||
       (credit_q > (COUNT_W'(take_enqueue) + COUNT_W'(take_decision)))) &&
      !(push_served_q && (fill.queue[QUEUE_W-1:CLASS_W] == push_decide_q.sub)) &&
      !(enq_s4_valid_q && (ROW_W'(fill.queue[QUEUE_W-1:CLASS_W]) == enq_s4_q.row)) &&
      !(fill_activate && (push_served_q || (enq_fill_write && enq_s4_q.activate)));

  assign fill_write_now = fill_take && fill_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_wr_valid_q <= 1'b0;
    end else if (fill_wr_free) begin
      fill_wr_valid_q <= fill_write_now;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_write_now) begin
      fill_wr_row_q  <= ROW_W'(fill.queue[QUEUE_W-1:CLASS_W]);
      fill_wr_bank_q <= {fill.queue[CLASS_W-1:0], fill.slot};
      fill_wr_data_q <= '{valid: 1'b1, length: fill.length};
    end
  end

  assign fill_wr_any  = fill_wr_now;
  assign fill_wr_row  = fill_wr_row_q;
  assign fill_wr_bank = fill_wr_bank_q;
  assign fill_wr_data = fill_wr_data_q;

  // ---------------------------------------------------------------------------
  // View
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_valid_q  <= 1'b0;
      push_served_q <= 1'b0;
    end else begin
      view_valid_q  <= served_valid;
      push_served_q <= view_valid_q;
    end
  end

  // Fills written in the update cycle and the cycle after still belong to
  // the view, and so does the pop of the served class. The whole row is
  // kept, because the frames behind each head go with the view.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_served
    logic lane_hit;
    logic fill_hit;

    assign lane_hit = lane_wr_any && (lane_wr_bank == BANK_W'(bank)) &&
        (lane_wr_row == ROW_W'(served_decide.sub));
    assign fill_hit = fill_wr_any && (fill_wr_bank == BANK_W'(bank)) &&
        (fill_wr_row == ROW_W'(served_decide.sub));
    assign served_merged[bank] = lane_hit ? lane_wr_data : fill_hit ? fill_wr_data : served_row[bank];
  end

  always_ff @(posedge clk) begin
    if (served_valid) begin
      view_decide_q  <= served_decide;
      view_nonzero_q <= served_nonzero;
      view_slot_q    <= served_slot;
      view_frames_q  <= served_frames;
      view_row_q     <= served_merged;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_view_row
    logic lane_hit;
    logic fill_hit;

    assign lane_hit = lane_wr_any && (lane_wr_bank == BANK_W'(bank)) &&
        (lane_wr_row == ROW_W'(view_decide_q.sub));
    assign fill_hit = fill_wr_any && (fill_wr_bank == BANK_W'(bank)) &&
        (fill_wr_row == ROW_W'(view_decide_q.sub));
    assign view_row[bank] = lane_hit ? lane_wr_data : fill_hit ? fill_wr_data : view_row_q[bank];
  end

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_view
    head_slot_t head;

    assign head = view_row[{CLASS_W'(cls), view_slot_q[cls]}];

    assign view[cls] = '{
            backlogged: view_nonzero_q[cls],
            head_valid: view_nonzero_q[cls] && head.valid,
            head_length: clamp_length(head.length)
        };

    // Frames behind the head, valid when the queue holds them and their
    // slots are filled. The count in flight is added at the push.
    assign view_ahead[cls].lone = view_nonzero_q[cls] && !view_frames_q[cls][0];
    assign view_ahead[cls].head_seq = view_slot_q[cls];
    assign view_ahead[cls].inflight = '0;
    for (genvar frame = 0; frame < AHEAD_FRAMES; frame++) begin : g_ahead
      head_slot_t slot;

      assign slot = view_row[{CLASS_W'(cls), view_slot_q[cls]+SLOT_W'(frame+1)}];
      assign view_ahead[cls].ahead[frame] = '{
              valid: view_frames_q[cls][frame] && slot.valid,
              length: clamp_length(slot.length)
          };
    end
  end

  always_ff @(posedge clk) begin
    if (view_valid_q) begin
      push_decide_q  <= view_decide_q;
      push_view_q    <= view;
      push_ahead_q   <= view_ahead;
      push_waiting_q <= view[view_decide_q.cls].backlogged && !view[view_decide_q.cls].head_valid;
      push_slot_q    <= view_slot_q[view_decide_q.cls];
      push_slots_q   <= view_slot_q;
    end
  end

  assign served_push     = push_served_q;
  assign mark_en         = push_served_q && push_waiting_q && !push_hit[push_decide_q.cls];
  assign mark_next_queue = {view_decide_q.sub, view_decide_q.cls};
  assign mark_slot       = push_slot_q;

  // ---------------------------------------------------------------------------
  // Queues held at four in flight
  // ---------------------------------------------------------------------------

  // The tracker counts the subscriber's queues one cycle after it is given
  // the subscriber: the served view or the enqueue fill, which never come in
  // one cycle because they were read in different cycles.
  assign full_sub        = view_valid_q ? view_decide_q.sub : SUB_W'(enq_s3_q.row);

  // A queue with four dequeues in flight is reported without its head and
  // held until one of them leaves the tracker.
  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_hold
    // A fill taken up to the view's last cycle and not yet written is in the
    // write register, and it joins the head of the record pushed now.
    assign push_hit[cls] = fill_wr_valid_q && push_view_q[cls].backlogged &&
        (fill_wr_bank == {CLASS_W'(cls), push_slots_q[cls]}) &&
        (fill_wr_row == ROW_W'(push_decide_q.sub));
    assign push_head[cls] = '{
            backlogged: push_view_q[cls].backlogged,
            head_valid: push_view_q[cls].head_valid || push_hit[cls],
            head_length:
            push_hit[cls]
            ?
            clamp_length(fill_wr_data.length)
            :
            push_view_q[cls].head_length
        };
    assign served_hold_mask[cls] = push_head[cls].head_valid && class_full[cls];
    assign push_view[cls] = '{
            backlogged: push_head[cls].backlogged,
            head_valid: push_head[cls].head_valid && !class_full[cls],
            head_length: push_head[cls].head_length
        };
    assign push_ahead[cls] = '{
            lone: push_ahead_q[cls].lone,
            head_seq: push_ahead_q[cls].head_seq,
            inflight: class_inflight[cls],
            ahead: push_ahead_q[cls].ahead
        };
  end

  assign enq_hold     = enq_fill_write && enq_s4_q.activate && class_full[enq_s4_q.cls];
  assign enq_announce = enq_fill_write && enq_s4_q.activate && !class_full[enq_s4_q.cls];

  // A served hold and an enqueue hold never come in one cycle.
  always_comb begin
    hold_en   = (push_served_q && (|served_hold_mask)) || enq_hold;
    hold_mask = served_hold_mask;
    for (int cls = 0; cls < CLASSES; cls++) begin
      hold_length[cls] = push_head[cls].head_length;
    end
    hold_slot = push_slots_q;
    if (!push_served_q) begin
      hold_mask = '0;
      hold_mask[enq_s4_q.cls] = 1'b1;
      hold_length = {CLASSES{enq_s4_q.length}};
      hold_slot = {CLASSES{enq_s4_q.slot}};
    end
  end

  // ---------------------------------------------------------------------------
  // Activations
  // ---------------------------------------------------------------------------

  assign activate_push = enq_announce || (fill_take && fill_activate);
  assign activate_sub = enq_announce ? SUB_W'(enq_s4_q.row) : fill.queue[QUEUE_W-1:CLASS_W];
  assign activate_cls = enq_announce ? enq_s4_q.cls : fill.queue[CLASS_W-1:0];
  assign activate_length = enq_announce ? enq_s4_q.length : fill_activate_length;
  assign activate_clamped = clamp_length(activate_length);

  // ---------------------------------------------------------------------------
  // Event FIFO
  // ---------------------------------------------------------------------------

  // An activation carries its head's frame number and the count in flight.
  // It reads no head-cache row, so it gives no frame behind the head.
  always_comb begin
    event_push_data = '0;
    look_push_data  = '0;
    if (push_served_q) begin
      event_push_data.kind   = SUB_EV_SERVED;
      event_push_data.decide = push_decide_q;
      event_push_data.view   = push_view;
      look_push_data.ahead   = push_ahead;
    end else begin
      event_push_data.kind = SUB_EV_ACTIVATE;
      event_push_data.decide.sub = activate_sub;
      event_push_data.decide.cls = activate_cls;
      event_push_data.decide.length = activate_clamped;
      event_push_data.view[activate_cls] = '{
          backlogged: 1'b1,
          head_valid: 1'b1,
          head_length: activate_clamped
      };
      look_push_data.ahead[activate_cls].head_seq = enq_announce ? enq_s4_q.slot :
          fill_activate_slot;
      look_push_data.ahead[activate_cls].inflight = enq_announce ? class_inflight[enq_s4_q.cls] :
          fill_inflight;
    end
    look_push_data.base = event_push_data;
  end

  // A lone mark holds only for a view taken in its first cycle out of the
  // FIFO. An enqueue read after the view's decision is announced from its
  // fourth cycle, which the class selector then still sees, and a view
  // that waited longer could overwrite that announcement.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_fresh_q <= 1'b0;
    end else begin
      pop_fresh_q <= event_push &&
          ((event_count == '0) || ((event_count == COUNT_W'(1)) && event_pop));
    end
  end

  assign qtab_csel_event = look_pop_data.base;

  always_comb begin
    qtab_csel_ahead = look_pop_data.ahead;
    for (int cls = 0; cls < CLASSES; cls++) begin
      qtab_csel_ahead[cls].lone = look_pop_data.ahead[cls].lone && pop_fresh_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame behind a lone head
  // ---------------------------------------------------------------------------

  // An enqueue behind a head that is alone in its queue gives the class
  // selector that frame at once. Otherwise the first decision of every
  // backlog waits for its own view, because no view has shown the frame.
  // An enqueue that activates its queue marks the new head lone instead, so
  // the decision that empties the queue again needs no view either.
  always_comb begin
    qtab_csel_look                = '0;
    qtab_csel_look.sub            = SUB_W'(enq_s4_q.row);
    qtab_csel_look.cls            = enq_s4_q.cls;
    qtab_csel_look.ahead.inflight = class_inflight[enq_s4_q.cls];
    if (enq_s4_q.second) begin
      qtab_csel_look.ahead.head_seq        = enq_s4_q.slot - SLOT_W'(1);
      qtab_csel_look.ahead.ahead[0].valid  = 1'b1;
      qtab_csel_look.ahead.ahead[0].length = clamp_length(enq_s4_q.length);
    end else begin
      qtab_csel_look.ahead.lone     = 1'b1;
      qtab_csel_look.ahead.head_seq = enq_s4_q.slot;
    end
  end

  assign qtab_csel_look_valid = (enq_fill_write && enq_s4_q.second) || enq_announce;

  // An activation never comes in the cycle of a served record.
  assign event_push = push_served_q || activate_push;
  assign event_pop = qtab_csel_event_valid && qtab_csel_event_ready;

  // The event reaches the class selector and the configuration banks in the
  // cycle it is popped, so it leaves from a register.
  vhq_qtab_fifo #(
      .DEPTH  (DEPTH),
      .WIDTH  ($bits(sub_look_t)),
      .OUT_REG(1)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (event_push),
      .push_data(look_push_data),
      .pop_valid(qtab_csel_event_valid),
      .pop_ready(qtab_csel_event_ready),
      .pop_data (look_pop_data),
      .count    (event_count)
  );

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  // Space is promised when a decision issues and when an enqueue is granted,
  // because both push four cycles later without a way to wait.
  assign take_fill = fill_take && fill_activate;
  assign release_enqueue = enq_s4_valid_q && !enq_announce;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= COUNT_W'(DEPTH);
    end else begin
      credit_q <= credit_q - COUNT_W'(take_decision) - COUNT_W'(take_enqueue) -
          COUNT_W'(take_fill) + COUNT_W'(release_enqueue) + COUNT_W'(event_pop);
    end
  end

  assign credit = credit_q;

endmodule
