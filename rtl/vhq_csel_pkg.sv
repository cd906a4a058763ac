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
    OP_RESTORE  = 3'd4
  } op_kind_e;

  // A served record keeps only the view of its own class. An activation
  // carries its length as a valid next head.
  typedef struct packed {
    op_kind_e           kind;
    decide_t            decide;
    logic [CLASSES-1:0] allowed;
    logic [CLASSES-1:0] class_select;
    logic               next_valid;
    logic [LEN_W-1:0]   next_length;
  } op_t;

  // Fair class index of a class number (classes 2 to 7 map to 0 to 5)
  function automatic logic [CLASS_W-1:0] fair_index(input logic [CLASS_W-1:0] cls);
    return cls - CLASS_W'(STRICT_CLASSES);
  endfunction

  function automatic logic is_fair(input logic [CLASS_W-1:0] cls);
    return cls >= CLASS_W'(STRICT_CLASSES);
  endfunction

endpackage
