// =============================================================================
// vhq_integ_loc_chk.sv
// Location table assertions
// =============================================================================

module vhq_integ_loc_chk
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_SUBS = 2048
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        move_loc_rd_valid,
    input logic     [       SUB_W-4:0] move_loc_rd_row,
    input sub_loc_e [LOC_ROW_SUBS-1:0] loc_move_rd_data,
    input logic                        pending_push,
    input logic                        refile_push,
    input logic                        pending_pop,
    input logic     [             7:0] pending_valid_q,
    input logic                        check_start,
    input logic                        child_rd_valid,
    input logic                        errlog_slot_free,
    input logic                        loc_errlog_valid,
    input err_rec_t                    loc_errlog_rec
);

  localparam int unsigned PENDING_DEPTH = 8;

  // Head writes never overflow their queue
  a_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pending_push || refile_push) && !pending_pop |-> !(&pending_valid_q));
  a_pending_room_two :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_push && refile_push && !pending_pop |-> ($countones(
      pending_valid_q
  ) <= PENDING_DEPTH - 2));

  // Every location read back is a defined kind
  a_move_data_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      move_loc_rd_valid, 2
  ) |-> (loc_move_rd_data[0] inside {LOC_UNFILED, LOC_STRUCT, LOC_HEAD, LOC_WHEEL, LOC_DEFERRED}));

  // Service audit reads only take cycles the head check leaves free
  a_child_read_free :
  assert property (@(posedge clk) disable iff (!rst_n) child_rd_valid |-> !check_start);

  // Records only in free cycles of the unit's slot, at most one in 32
  a_record_free :
  assert property (@(posedge clk) disable iff (!rst_n) loc_errlog_valid |-> errlog_slot_free);
  a_record_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    loc_errlog_valid |-> (loc_errlog_rec.source == SRC_INTEG));
  a_record_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    loc_errlog_valid |=> !loc_errlog_valid [* 31]);

  logic unused_inputs;
  assign unused_inputs = ^{move_loc_rd_row, PENDING_DEPTH};

endmodule
