// =============================================================================
// vhq_port_pkg.sv
// Group table types of the port stage
// =============================================================================

package vhq_port_pkg;

  import vhq_pkg::*;

  localparam int unsigned VTIME_W = EPOCH_W + STAMP_W;

  typedef struct packed {
    head_t              head;
    logic [STAMP_W-1:0] start;
    logic [STAMP_W-1:0] finish;
    logic [VTIME_W-1:0] last_finish;
    logic               backlogged;
    logic               locked;
    logic               lock_bank;
    logic               reselect_pending;
  } group_state_t;

  // Group record on its way through the stamp pipeline
  typedef struct packed {
    group_event_kind_e  kind;
    logic [GROUP_W-1:0] group;
    head_t              head;
    logic [VTIME_W-1:0] idle_finish;
  } update_t;

  // Group offered beside the comparator trees
  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    head_t              head;
    logic [STAMP_W-1:0] start;
    logic [STAMP_W-1:0] finish;
    logic               eligible;
  } recent_t;

  // Epoch of a stamp that lies within 2^31 of the virtual time, ahead or
  // behind it
  function automatic logic [VTIME_W-1:0] vtime_extend(input logic [STAMP_W-1:0] stamp,
                                                      input logic [VTIME_W-1:0] vtime);
    logic [EPOCH_W-1:0] epoch;
    epoch = vtime[VTIME_W-1:STAMP_W];
    if (stamp_before(vtime[STAMP_W-1:0], stamp)) begin
      if (stamp < vtime[STAMP_W-1:0]) epoch = epoch + 1'b1;
    end else begin
      if (stamp > vtime[STAMP_W-1:0]) epoch = epoch - 1'b1;
    end
    return {epoch, stamp};
  endfunction

endpackage
