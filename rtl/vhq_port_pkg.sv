// =============================================================================
// vhq_port_pkg.sv
// Group table types of the port stage
// =============================================================================

package vhq_port_pkg;

  import vhq_pkg::*;

  localparam int unsigned VTIME_W = EPOCH_W + STAMP_W;
  localparam int unsigned WIRE_BYTES_W = LEN_W + 1;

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
    group_event_kind_e       kind;
    logic [GROUP_W-1:0]      group;
    head_t                   head;
    logic [VTIME_W-1:0]      idle_finish;
    logic [WIRE_BYTES_W-1:0] bytes;
  } update_t;

  // Group offered beside the comparator trees
  typedef struct packed {
    logic                    valid;
    logic [GROUP_W-1:0]      group;
    head_t                   head;
    logic [STAMP_W-1:0]      start;
    logic [STAMP_W-1:0]      finish;
    logic                    eligible;
    logic [WIRE_BYTES_W-1:0] bytes;
  } recent_t;

  // Bytes a frame takes on the wire
  function automatic logic [WIRE_BYTES_W-1:0] wire_bytes(input logic [LEN_W-1:0] length);
    return WIRE_BYTES_W'(length) + WIRE_BYTES_W'(WIRE_OVERHEAD_BYTES);
  endfunction

  // A short length added to a long time. The upper part is incremented
  // beside the low add and chosen by its carry, to keep a long carry chain
  // out of the virtual-time update.
  function automatic logic [VTIME_W-1:0] vtime_add_length(input logic [VTIME_W-1:0] vtime,
                                                          input logic [LEN_W-1:0] length);
    logic [LEN_W:0] low;
    logic [VTIME_W-LEN_W-1:0] high;
    low  = {1'b0, vtime[LEN_W-1:0]} + {1'b0, length};
    high = vtime[VTIME_W-1:LEN_W];
    if (low[LEN_W]) high = high + 1'b1;
    return {high, low[LEN_W-1:0]};
  endfunction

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
