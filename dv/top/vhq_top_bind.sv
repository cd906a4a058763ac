// =============================================================================
// vhq_top_bind.sv
// Checker binds of the top level
// =============================================================================

bind vhq_top vhq_succ_chk #(
    .NUM_GROUPS(NUM_GROUPS)
) u_succ_chk (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .decide_valid(port_csel_serve_valid || port_qtab_decide_valid),
    .decide      (port_qtab_decide),
    .view_valid  (qtab_csel_event_valid),
    .view_ready  (qtab_csel_event_ready),
    .view        (qtab_csel_event),
    .group_valid (merge_port_head_valid),
    .group_ready (merge_port_head_ready),
    .group_head  (merge_port_head)
);

bind vhq_shaper vhq_shaper_chk #(
    .NUM_SUBS  (NUM_SUBS),
    .NUM_GROUPS (NUM_GROUPS),
    .CHARGE_FREE(1'b1)
) u_shaper_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .charge_valid    (charge_valid),
    .charge_ready    (charge_ready),
    .charge          (charge),
    .return_valid    (return_valid),
    .return_ready    (return_ready),
    .return_node     (return_node),
    .issue_valid     (issue_valid),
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

bind vhq_integ vhq_integ_chk #(.NUM_SUBS(NUM_SUBS)) u_integ_chk (.*);
