// =============================================================================
// vhq_shaper_bind.sv
// Checker bind of the shaper unit testbench
// =============================================================================

bind vhq_shaper vhq_shaper_chk #(
    .NUM_SUBS  (NUM_SUBS),
    .NUM_GROUPS(NUM_GROUPS)
) u_shaper_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .charge_valid    (charge_valid),
    .charge_ready    (charge_ready),
    .charge          (charge),
    .return_valid    (return_valid),
    .return_ready    (return_ready),
    .return_node     (return_node),
    .answer_valid    (answer_valid),
    .answer          (answer),
    .early_valid     (early_answer_valid),
    .early_answer    (early_answer),
    .issue_valid     (issue_valid),
    .early_behind    (u_early.emit_count_q > u_early.held_count_q),
    .file_overrun    (file_overrun),
    .pending         (pending),
    .filed_count     (filed_count),
    .entry_insert    (u_wheel.entry_valid && !u_wheel.entry_op.detach),
    .entry_refile    (u_wheel.insert_refile),
    .entry_elem      (u_wheel.insert_elem),
    .return_elem     (u_wheel.return_elem_q),
    .csr_ind_valid   (csr_shaper_ind_valid),
    .ind_answer_valid(ind_answer_valid),
    .ind_idle        (ind_state_q == IND_IDLE)
);
