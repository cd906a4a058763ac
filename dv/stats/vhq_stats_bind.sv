// =============================================================================
// vhq_stats_bind.sv
// Binds the statistics checker
// =============================================================================

bind vhq_stats vhq_stats_chk #(
    .NUM_SUBS(NUM_SUBS)
) u_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .init_done_q            (init_done_q),
    .port_stats_charge_valid(port_stats_charge_valid),
    .port_stats_charge      (port_stats_charge),
    .csr_stats_ind_valid    (csr_stats_ind_valid),
    .stats_csr_ind_valid    (stats_csr_ind_valid),
    .csr_stats_reg          (csr_stats_reg),
    .stats_csr_reg          (stats_csr_reg),
    .stats_csr_irq          (stats_csr_irq),
    .stats_errlog_valid     (stats_errlog_valid),
    .stats_errlog_rec       (stats_errlog_rec),
    .sw_pending_q           (sw_pending_q),
    .issue_sw               (issue_sw),
    .ram_rd_en              (ram_rd_en),
    .ram_wr_en              (ram_wr_en)
);
