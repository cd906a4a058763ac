// =============================================================================
// vhq_integ_chk.sv
// Integrity unit handshake and counter assertions
// =============================================================================

module vhq_integ_chk
  import vhq_pkg::*;
  import vhq_integ_pkg::*;
#(
    parameter int unsigned NUM_SUBS = 2048
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        integ_init_done,
    input logic                                        integ_qtab_scrub_valid,
    input logic                                        integ_qtab_scrub_ready,
    input logic          [     SUB_W-1:0]              integ_qtab_scrub_row,
    input logic          [IRQ_CAUSES-1:0]              integ_csr_irq,
    input unit_reg_req_t                               csr_unit_reg,
    input unit_reg_rsp_t                               integ_csr_reg,
    input logic                                        csr_integ_ind_valid,
    input logic                                        integ_csr_ind_valid,
    input logic                                        csel_port_backlog_valid,
    input logic          [  COUNTERS-1:0]              count_clear,
    input logic          [  COUNTERS-1:0][COUNT_W-1:0] count_value,
    input logic          [  COUNTERS-1:0]              count_saturated,
    input logic                                        scrub_rec_valid,
    input err_rec_t                                    scrub_rec,
    input logic                                        scrub_rec_taken,
    input logic                                        integ_errlog_valid,
    input err_rec_t                                    integ_errlog_rec
);

  localparam logic [IRQ_CAUSES-1:0] OWN_CAUSES = IRQ_CAUSES'((1 << IRQ_CAUSE_CORRECTED) |
      (1 << IRQ_CAUSE_UNCORRECTED) | (1 << IRQ_CAUSE_AUDIT) | (1 << IRQ_CAUSE_WATCHDOG) |
      (1 << IRQ_CAUSE_PROTOCOL) | (1 << IRQ_CAUSE_REBUILT));

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Queue table scrub requests
  // ---------------------------------------------------------------------------

  a_scrub_hold :
  assert property (integ_qtab_scrub_valid && !integ_qtab_scrub_ready |=>
                   integ_qtab_scrub_valid && $stable(
      integ_qtab_scrub_row
  ))
  else $error("scrub request dropped or changed while waiting");

  a_scrub_row_range :
  assert property (integ_qtab_scrub_valid |-> 32'(integ_qtab_scrub_row) < NUM_SUBS)
  else $error("scrub row %0d past the last subscriber", integ_qtab_scrub_row);

  // ---------------------------------------------------------------------------
  // Registers, tables and interrupts
  // ---------------------------------------------------------------------------

  a_irq_own_causes :
  assert property ((integ_csr_irq & ~OWN_CAUSES) == '0)
  else $error("interrupt cause outside the unit raised");

  a_reg_window :
  assert property (((csr_unit_reg.read_addr < UREG_INTEG_BASE) ||
                    (csr_unit_reg.read_addr >= UREG_MODE_BASE)) |->
                   !integ_csr_reg.read_hit && (integ_csr_reg.read_data == '0))
  else $error("register answer outside the integrity window");

  a_write_hit_valid :
  assert property (integ_csr_reg.write_hit |-> csr_unit_reg.write_valid)
  else $error("write hit without a write");

  a_ind_answer :
  assert property (csr_integ_ind_valid |=> integ_csr_ind_valid)
  else $error("indirect request not answered in the next cycle");

  a_ind_requested :
  assert property (integ_csr_ind_valid |-> $past(csr_integ_ind_valid))
  else $error("indirect answer without a request");

  // ---------------------------------------------------------------------------
  // Watchdog input and counters
  // ---------------------------------------------------------------------------

  a_backlog_after_init :
  assert property (csel_port_backlog_valid |-> integ_init_done)
  else $error("backlog change before the integrity RAMs are cleared");

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    a_count_saturates :
    assert property ((count_value[counter] == '1) && !count_clear[counter] |=>
                     (count_value[counter] == '1))
    else $error("counter %0d left saturation without a clear", counter);

    a_count_monotonic :
    assert property (!count_clear[counter] |=> count_value[counter] >= $past(count_value[counter]))
    else $error("counter %0d went down without a clear", counter);

    a_saturated_flag :
    assert property (count_saturated[counter] && !count_clear[counter] |=>
                     count_saturated[counter] && (count_value[counter] == '1))
    else $error("counter %0d dropped its saturation flag", counter);
  end

  // ---------------------------------------------------------------------------
  // Scrub records
  // ---------------------------------------------------------------------------

  a_scrub_rec_cause :
  assert property (scrub_rec_valid |-> scrub_rec.cause inside {ERR_RAM_CORRECTED,
                                                               ERR_RAM_UNCORRECTED,
                                                               ERR_RAM_REPAIRED})
  else $error("scrub record of cause %0d", scrub_rec.cause);

  a_scrub_rec_held :
  assert property (scrub_rec_valid && !scrub_rec_taken |=> scrub_rec_valid && $stable(scrub_rec))
  else $error("scrub record changed before it was taken");

  a_scrub_rec_sent :
  assert property (scrub_rec_taken |-> integ_errlog_valid && (integ_errlog_rec == scrub_rec))
  else $error("scrub record taken but not sent");

  a_scrub_rec_gap :
  assert property (scrub_rec_taken |=> !scrub_rec_valid [* SCRUB_RECORD_GAP - 1])
  else $error("scrub records closer than the gap");

endmodule
