// =============================================================================
// vhq_stats_chk.sv
// Assertions for the statistics counters
// =============================================================================

module vhq_stats_chk
  import vhq_pkg::*;
#(
    parameter  int unsigned NUM_SUBS = 2048,
    localparam int unsigned QUEUES   = NUM_SUBS * CLASSES
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           init_done_q,
    input logic                           port_stats_charge_valid,
    input stats_charge_t                  port_stats_charge,
    input logic                           csr_stats_ind_valid,
    input logic                           stats_csr_ind_valid,
    input unit_reg_req_t                  csr_stats_reg,
    input unit_reg_rsp_t                  stats_csr_reg,
    input logic          [IRQ_CAUSES-1:0] stats_csr_irq,
    input logic                           stats_errlog_valid,
    input err_rec_t                       stats_errlog_rec,
    input logic                           sw_pending_q,
    input logic                           issue_sw,
    input logic          [   CLASSES-1:0] ram_rd_en,
    input logic          [   CLASSES-1:0] ram_wr_en
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Access owed an answer, kept here from the request to the answer
  logic busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (csr_stats_ind_valid) begin
      busy_q <= 1'b1;
    end else if (stats_csr_ind_valid) begin
      busy_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Charges
  // ---------------------------------------------------------------------------

  a_charge_known :
  assert property (!$isunknown(port_stats_charge_valid))
  else $error("charge valid unknown");

  a_charge_after_init :
  assert property (port_stats_charge_valid |-> init_done_q)
  else $error("charge before the counters are cleared");

  a_charge_in_range :
  assert property (port_stats_charge_valid |-> (32'(port_stats_charge.queue) < QUEUES))
  else $error("charge of queue %0d outside the build", port_stats_charge.queue);

  // Charges come every second cycle, except for the armed commands of up to
  // sixteen ports opening together
  a_charge_spacing :
  assert property (not (port_stats_charge_valid [* 17]))
  else $error("charges in 17 cycles in a row");

  // ---------------------------------------------------------------------------
  // Table accesses
  // ---------------------------------------------------------------------------

  a_request_one_at_a_time :
  assert property (csr_stats_ind_valid |-> !busy_q)
  else $error("request before the previous answer");

  a_answer_owed :
  assert property (stats_csr_ind_valid |-> busy_q)
  else $error("answer without a request");

  a_request_waits_one_cycle :
  assert property (sw_pending_q && init_done_q && !issue_sw |=> issue_sw)
  else $error("table access waited more than one cycle");

  a_answer_latency :
  assert property (csr_stats_ind_valid && init_done_q |-> ##[1:8] stats_csr_ind_valid)
  else $error("table access not answered within 8 cycles");

  // ---------------------------------------------------------------------------
  // RAM ports
  // ---------------------------------------------------------------------------

  a_read_one_class :
  assert property ($onehot0(ram_rd_en))
  else $error("two class RAMs read at once");

  a_write_one_class :
  assert property ($onehot0(ram_wr_en))
  else $error("two class RAMs written at once");

  // ---------------------------------------------------------------------------
  // Registers, interrupts and errors
  // ---------------------------------------------------------------------------

  a_window_own_read :
  assert property ((csr_stats_reg.read_addr >= UREG_GATE_BASE) |->
                   (!stats_csr_reg.read_hit && (stats_csr_reg.read_data == '0)))
  else $error("read answered outside the statistics words");

  a_window_own_write :
  assert property ((!csr_stats_reg.write_valid || (csr_stats_reg.write_addr >= UREG_GATE_BASE)) |->
                   !stats_csr_reg.write_hit)
  else $error("write answered outside the statistics words");

  a_irq_own_cause :
  assert property ((stats_csr_irq & ~(IRQ_CAUSES'(1) << IRQ_CAUSE_STATS)) == '0)
  else $error("interrupt cause of another unit");

  a_irq_with_record :
  assert property (stats_csr_irq[IRQ_CAUSE_STATS] == stats_errlog_valid)
  else $error("interrupt and error record apart");

  a_record_fields :
  assert property (stats_errlog_valid |-> (stats_errlog_rec.source == SRC_STATS) &&
                   (stats_errlog_rec.cause == ERR_STATS_CLEARED) &&
                   (32'(stats_errlog_rec.index) < QUEUES))
  else $error("malformed error record");

endmodule
