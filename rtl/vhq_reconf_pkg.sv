// =============================================================================
// vhq_reconf_pkg.sv
// Table kinds and commit states of the configuration banks
// =============================================================================

package vhq_reconf_pkg;

  import vhq_pkg::IND_ROW_W;

  // Low two bits of table_e for the configuration tables
  typedef enum logic [1:0] {
    KIND_SUB     = 2'd0,
    KIND_GROUP   = 2'd1,
    KIND_PROFILE = 2'd2,
    KIND_PORT    = 2'd3
  } kind_e;

  localparam int unsigned KINDS = 4;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_CHECK  = 3'd1,
    ST_SETTLE = 3'd2,
    ST_DRAIN  = 3'd3,
    ST_COPY   = 3'd4
  } commit_state_e;

  // A table row named in an error record or a bad-row register
  typedef struct packed {
    kind_e                kind;
    logic [IND_ROW_W-1:0] row;
  } row_ref_t;

endpackage
