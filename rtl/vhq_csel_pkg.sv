// =============================================================================
// vhq_csel_pkg.sv
// Class row layout and class selector pipeline records
// =============================================================================

package vhq_csel_pkg;

  import vhq_pkg::*;
  import vhq_stamp_pkg::*;

  // ---------------------------------------------------------------------------
  // Class row
  // ---------------------------------------------------------------------------
  // Starts of the shared classes are kept without an epoch because a
  // backlogged start always lies within 2^30 of the subscriber virtual time.

  typedef struct packed {
    logic [STAMP_W-1:0] start;
    ext_stamp_t         finish;
  } class_stamps_t;

  // A deferred subscriber has left its group and waits for its port to allow
  // one of its classes. A listed subscriber has an entry in its port's
  // deferred list, which can outlive the deferral.
  typedef struct packed {
    logic [CLASSES-1:0][SLOT_W-1:0]   head_seq;
    class_stamps_t [FAIR_CLASSES-1:0] fair;
    logic                             deferred;
    logic                             listed;
    logic [CLASSES-1:0]               announced;
    logic [CLASSES-1:0][LEN_W-1:0]    head_length;
    ext_stamp_t                       vtime;
    head_t                            head;
    ext_stamps_t                      sub;
  } class_row_t;

  localparam int unsigned CLASS_ROW_W = $bits(class_row_t);

  // ---------------------------------------------------------------------------
  // Pipeline records
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    OP_SERVED   = 3'd0,
    OP_ACTIVATE = 3'd1,
    OP_RESELECT = 3'd2,
    OP_TABLE    = 3'd3,
    OP_RESTORE  = 3'd4,
    OP_RETURN   = 3'd5
  } op_kind_e;

  // Subscriber returns of the shaper's wheel
  typedef enum logic [1:0] {
    ORIGIN_RECORD    = 2'd0,
    ORIGIN_UNSHAPED  = 2'd1,
    ORIGIN_COMMITTED = 2'd2
  } origin_e;

  // A served record keeps only the view of its own class. An activation
  // carries its length as a valid next head and the frame number of that
  // head. A loop record comes from the port without a view and takes its next
  // head from the look-ahead in stage 1, or parks. Behind is set when a view
  // of an earlier decision of its group was still owed when it was taken. A
  // return carries its kind in origin and its tier in decide.tier.
  typedef struct packed {
    op_kind_e           kind;
    origin_e            origin;
    decide_t            decide;
    logic [CLASSES-1:0] allowed;
    logic [CLASSES-1:0] excluded;
    logic [CLASSES-1:0] class_select;
    logic               next_valid;
    logic [LEN_W-1:0]   next_length;
    logic [SLOT_W-1:0]  next_seq;
    logic               loop;
    logic               behind;
  } op_t;

  // Output queue entry. The shaping state of the subscriber is applied when
  // the entry leaves, and an entry without send only updates that state. An
  // unshaped entry is of a subscriber with shaper profile 0, whose answer is
  // known before it arrives.
  typedef struct packed {
    origin_e   origin;
    logic      send;
    logic      unshaped;
    sub_head_t head;
  } out_entry_t;

  // Fair class index of a class number (classes 2 to 7 map to 0 to 5)
  function automatic logic [CLASS_W-1:0] fair_index(input logic [CLASS_W-1:0] cls);
    return cls - CLASS_W'(STRICT_CLASSES);
  endfunction

  function automatic logic is_fair(input logic [CLASS_W-1:0] cls);
    return cls >= CLASS_W'(STRICT_CLASSES);
  endfunction

  // ---------------------------------------------------------------------------
  // Head choice
  // ---------------------------------------------------------------------------
  // The candidates are the announced classes that are allowed, or every
  // announced class when none is allowed and the record may fall back. Class
  // 0, then class 1, goes first. Among the shared candidates the eligible one
  // with the smallest finish wins, and ties go to the lower class.

  typedef struct packed {
    logic [CLASSES-1:0] candidates;
    logic               valid;
    logic [CLASS_W-1:0] cls;
  } choice_t;

  function automatic choice_t choose_class(
      input logic [CLASSES-1:0] announced, input logic [CLASSES-1:0] allowed, input logic fall_back,
      input logic [FAIR_CLASSES-1:0] eligible, input logic [FAIR_CLASSES-1:0][STAMP_W-1:0] finish);
    choice_t                                      result;
    logic    [     CLASSES-1:0]                   allowed_ready;
    logic    [FAIR_CLASSES-1:0]                   fair_candidates;
    logic    [FAIR_CLASSES-1:0]                   fair_eligible;
    logic    [FAIR_CLASSES-1:0]                   pool;
    logic    [FAIR_CLASSES-1:0][FAIR_CLASSES-1:0] finish_before;
    logic    [FAIR_CLASSES-1:0]                   winner;
    logic    [     CLASS_W-1:0]                   winner_cls;

    // candidate set
    allowed_ready     = announced & allowed;
    result.candidates = (|allowed_ready || !fall_back) ? allowed_ready : announced;
    fair_candidates   = result.candidates[CLASSES-1:STRICT_CLASSES];
    fair_eligible     = fair_candidates & eligible;

    // A candidate set whose starts are all ahead of V (possible only when
    // blocking has removed the eligible classes) is ordered by finish as well.
    pool              = (|fair_eligible) ? fair_eligible : fair_candidates;

    // smallest finish
    finish_before     = '0;
    for (int later = 1; later < FAIR_CLASSES; later++) begin
      for (int earlier = 0; earlier < later; earlier++) begin
        finish_before[later][earlier] = stamp_before(finish[later], finish[earlier]);
      end
    end
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      winner[index] = pool[index];
      for (int other = 0; other < FAIR_CLASSES; other++) begin
        if (other < index) begin
          winner[index] &= !pool[other] || finish_before[index][other];
        end else if (other > index) begin
          winner[index] &= !pool[other] || !finish_before[other][index];
        end
      end
    end
    winner_cls = '0;
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      if (winner[index]) begin
        winner_cls = CLASS_W'(index + STRICT_CLASSES);
      end
    end

    // strict priority
    result.valid = 1'b1;
    if (result.candidates[0]) begin
      result.cls = CLASS_W'(0);
    end else if (result.candidates[1]) begin
      result.cls = CLASS_W'(1);
    end else begin
      result.cls   = winner_cls;
      result.valid = |pool;
    end
    return result;
  endfunction

endpackage
