// =============================================================================
// vhq_stamp_pkg.sv
// Epoch-extended stamps and virtual-time steps
// =============================================================================

package vhq_stamp_pkg;

  import vhq_pkg::*;

  // ---------------------------------------------------------------------------
  // Extended stamps
  // ---------------------------------------------------------------------------
  // The epoch counts wraps of the 32-bit value. Extended stamps are used only
  // for the activation test and for carrying a virtual time across a wrap.
  // Heap and comparator keys stay 32 bits.

  localparam int unsigned EXT_W = EPOCH_W + STAMP_W;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [STAMP_W-1:0] value;
  } ext_stamp_t;

  typedef struct packed {
    ext_stamp_t start;
    ext_stamp_t finish;
  } ext_stamps_t;

  // ---------------------------------------------------------------------------
  // Comparison
  // ---------------------------------------------------------------------------

  function automatic logic ext_before(input ext_stamp_t a, input ext_stamp_t b);
    logic [EXT_W-1:0] difference;
    difference = a - b;
    return difference[EXT_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Activation start
  // ---------------------------------------------------------------------------
  // A node that becomes active starts at the later of its last finish and the
  // parent's virtual time. A finish from an older epoch is always behind.

  function automatic ext_stamp_t ext_activation_start(input ext_stamp_t last_finish,
                                                      input ext_stamp_t vtime);
    return ext_before(last_finish, vtime) ? vtime : last_finish;
  endfunction

  // ---------------------------------------------------------------------------
  // Virtual-time steps
  // ---------------------------------------------------------------------------
  // The update V = max(V + L, smallest backlogged start) is split into three
  // steps so that a pipeline can place one add or compare per stage:
  //   1. advanced = ext_advance(V, L)
  //   2. per child, behind = stamp_not_after(start, advanced.value) and
  //      start_ext = ext_ahead_of(V, start)
  //   3. V' = advanced when any backlogged child is behind, otherwise the
  //      start_ext of the smallest backlogged start (the jump).

  function automatic ext_stamp_t ext_advance(input ext_stamp_t vtime,
                                             input logic [LEN_W-1:0] length);
    return vtime + EXT_W'(length);
  endfunction

  // Extends a 32-bit stamp known to lie less than 2^31 ahead of the base.
  function automatic ext_stamp_t ext_ahead_of(input ext_stamp_t base,
                                              input logic [STAMP_W-1:0] value);
    ext_stamp_t result;
    result.value = value;
    result.epoch = base.epoch + EPOCH_W'(value < base.value);
    return result;
  endfunction

endpackage
