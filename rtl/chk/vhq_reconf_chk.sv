// =============================================================================
// vhq_reconf_chk.sv
// Bank swap, copy and indirect response assertions
// =============================================================================

module vhq_reconf_chk
  import vhq_pkg::*;
  import vhq_reconf_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                active_bank,
    input logic                reconf_init_done,
    input logic                csel_reconf_subcfg_rd_en,
    input logic                port_reconf_grpcfg_rd_en,
    input logic          [1:0] port_reconf_bank_busy,
    input logic                csr_reconf_commit,
    input logic                reconf_csr_commit_busy,
    input logic                reconf_csr_commit_done,
    input logic                reconf_csr_commit_refused,
    input logic                csr_reconf_ind_valid,
    input logic                reconf_csr_ind_valid,
    input logic                ind_pending_q,
    input logic                sub_wr_en,
    input logic                group_wr_en,
    input logic                seq_copy_sub,
    input logic                seq_copy_group,
    input logic                ind_write_ok,
    input logic                copy_flops,
    input commit_state_e       seq_state
);

  // Units must not read before the banks are cleared
  a_no_early_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    !reconf_init_done |-> !csel_reconf_subcfg_rd_en && !port_reconf_grpcfg_rd_en);

  // The active bank changes only at the end of a clean check
  a_swap_point :
  assert property (@(posedge clk) disable iff (!rst_n) active_bank != $past(
      active_bank
  ) |-> $past(
      seq_state
  ) == ST_CHECK && seq_state == ST_SETTLE);

  // The old bank is drained before the copy writes it
  a_copy_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_flops |-> !port_reconf_bank_busy[!active_bank]);
  a_copy_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_copy_sub || seq_copy_group) |-> seq_state == ST_COPY);

  // Software writes and the copy never meet on a RAM write port
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
    ind_write_ok |-> !seq_copy_sub && !seq_copy_group && seq_state == ST_IDLE);

  // Commit results
  a_done_or_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(reconf_csr_commit_done && reconf_csr_commit_refused));
  a_busy_ends :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      reconf_csr_commit_busy
  ) |-> reconf_csr_commit_done || reconf_csr_commit_refused);
  a_done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) reconf_csr_commit_done |-> $past(
      reconf_csr_commit_busy
  ) && !reconf_csr_commit_busy);

  // One response per request, as a pulse
  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    reconf_csr_ind_valid |=> !reconf_csr_ind_valid);
  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) reconf_csr_ind_valid |-> $past(
      ind_pending_q
  ));
  a_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_reconf_ind_valid |-> !ind_pending_q);

  logic unused_inputs;
  assign unused_inputs = ^{csr_reconf_commit, sub_wr_en, group_wr_en};

endmodule
