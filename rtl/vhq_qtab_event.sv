// =============================================================================
// vhq_qtab_event.sv
// Served views and activations for the class selector
// =============================================================================

module vhq_qtab_event
  import vhq_pkg::*;
#(
    parameter  int unsigned ROW_W   = 11,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned BANKS   = CLASSES * HEAD_SLOTS
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // decision after its update
    input  logic                                 served_valid,
    input  decide_t                              served_decide,
    input  logic       [CLASSES-1:0]             served_nonzero,
    input  logic       [CLASSES-1:0][SLOT_W-1:0] served_slot,
    input  head_slot_t [CLASSES-1:0]             served_head,
    // head-cache writes of this cycle
    input  logic       [  BANKS-1:0]             head_wr_en,
    input  logic       [  BANKS-1:0][ ROW_W-1:0] head_wr_row,
    input  head_slot_t [  BANKS-1:0]             head_wr_data,
    // activation from a fill written in this cycle
    input  logic                                 activate_valid,
    input  logic       [  SUB_W-1:0]             activate_sub,
    input  logic       [CLASS_W-1:0]             activate_cls,
    input  logic       [  LEN_W-1:0]             activate_length,
    // waiting head of the served queue
    output logic                                 mark_en,
    output logic       [QUEUE_W-1:0]             mark_queue,
    output logic       [ SLOT_W-1:0]             mark_slot,
    // queues of the served subscriber with four in flight
    output logic                                 served_push,
    output logic       [  SUB_W-1:0]             view_sub,
    input  logic       [CLASSES-1:0]             class_full,
    output logic                                 hold_en,
    output logic       [CLASSES-1:0]             hold_mask,
    output logic       [CLASSES-1:0][ LEN_W-1:0] hold_length,
    // space promised ahead of a push
    input  logic                                 take_decision,
    input  logic                                 take_enqueue,
    input  logic                                 take_fill,
    input  logic                                 release_enqueue,
    output logic       [COUNT_W-1:0]             credit,
    // class selector
    output logic                                 event_push,
    output logic                                 event_pop,
    output logic       [COUNT_W-1:0]             event_count,
    output logic                                 qtab_csel_event_valid,
    input  logic                                 qtab_csel_event_ready,
    output sub_event_t                           qtab_csel_event
);

  logic                                  view_valid_q;
  decide_t                               view_decide_q;
  logic        [CLASSES-1:0]             view_nonzero_q;
  logic        [CLASSES-1:0][SLOT_W-1:0] view_slot_q;
  head_slot_t  [CLASSES-1:0]             view_head_q;
  class_view_t [CLASSES-1:0]             view;
  head_slot_t  [CLASSES-1:0]             served_merged;
  logic                                  push_served_q;
  decide_t                               push_decide_q;
  class_view_t [CLASSES-1:0]             push_view_q;
  class_view_t [CLASSES-1:0]             push_view;
  logic                                  push_waiting_q;
  logic        [ SLOT_W-1:0]             push_slot_q;
  logic        [  LEN_W-1:0]             activate_clamped;
  sub_event_t                            event_push_data;
  logic        [COUNT_W-1:0]             credit_q;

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
  // the view. The pop of the served class is in another slot.
  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_served
    logic [CLASS_W+SLOT_W-1:0] bank;

    assign bank = {CLASS_W'(cls), served_slot[cls]};
    assign served_merged[cls] = (head_wr_en[bank] &&
                                 (head_wr_row[bank] == ROW_W'(served_decide.sub))) ?
        head_wr_data[bank] : served_head[cls];
  end

  always_ff @(posedge clk) begin
    if (served_valid) begin
      view_decide_q  <= served_decide;
      view_nonzero_q <= served_nonzero;
      view_slot_q    <= served_slot;
      view_head_q    <= served_merged;
    end
  end

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_view
    logic       [CLASS_W+SLOT_W-1:0] bank;
    head_slot_t                      head;

    assign bank = {CLASS_W'(cls), view_slot_q[cls]};
    assign head = (head_wr_en[bank] && (head_wr_row[bank] == ROW_W'(view_decide_q.sub))) ?
        head_wr_data[bank] : view_head_q[cls];

    assign view[cls] = '{
            backlogged: view_nonzero_q[cls],
            head_valid: view_nonzero_q[cls] && head.valid,
            head_length: clamp_length(head.length)
        };
  end

  always_ff @(posedge clk) begin
    if (view_valid_q) begin
      push_decide_q  <= view_decide_q;
      push_view_q    <= view;
      push_waiting_q <= view[view_decide_q.cls].backlogged && !view[view_decide_q.cls].head_valid;
      push_slot_q    <= view_slot_q[view_decide_q.cls];
    end
  end

  assign view_sub   = view_decide_q.sub;
  assign served_push = push_served_q;
  assign mark_en    = push_served_q && push_waiting_q;
  assign mark_queue = {push_decide_q.sub, push_decide_q.cls};
  assign mark_slot  = push_slot_q;

  // A queue with four dequeues in flight is reported without its head and
  // held until one of them leaves the tracker.
  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_hold
    assign hold_mask[cls] = push_view_q[cls].head_valid && class_full[cls];
    assign hold_length[cls] = push_view_q[cls].head_length;
    assign push_view[cls] = '{
            backlogged: push_view_q[cls].backlogged,
            head_valid: push_view_q[cls].head_valid && !class_full[cls],
            head_length: push_view_q[cls].head_length
        };
  end

  assign hold_en = push_served_q && (|hold_mask);

  // ---------------------------------------------------------------------------
  // Event FIFO
  // ---------------------------------------------------------------------------

  assign activate_clamped = clamp_length(activate_length);

  always_comb begin
    event_push_data = '0;
    if (push_served_q) begin
      event_push_data.kind   = SUB_EV_SERVED;
      event_push_data.decide = push_decide_q;
      event_push_data.view   = push_view;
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
    end
  end

  // An activation never comes in the cycle of a served record.
  assign event_push = push_served_q || activate_valid;
  assign event_pop  = qtab_csel_event_valid && qtab_csel_event_ready;

  vhq_qtab_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(sub_event_t))
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (event_push),
      .push_data(event_push_data),
      .pop_valid(qtab_csel_event_valid),
      .pop_ready(qtab_csel_event_ready),
      .pop_data (qtab_csel_event),
      .count    (event_count)
  );

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  // Space is promised when a decision issues and when an enqueue is granted,
  // because both push four cycles later without a way to wait.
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
