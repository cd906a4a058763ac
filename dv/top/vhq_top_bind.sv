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
