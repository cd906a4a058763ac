// =============================================================================
// vhq_reconf_bind_checks.sv
// Binds the router, merge and binding checkers
// =============================================================================

bind vhq_mode_route vhq_mode_route_chk #(
    .NUM_GROUPS  (NUM_GROUPS),
    .NUM_HEAPS   (NUM_HEAPS),
    .HEAP_ENTRIES(HEAP_ENTRIES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csel_route_head_valid(csel_route_head_valid),
    .csel_route_head_ready(csel_route_head_ready),
    .route_dwrr_head_valid(route_dwrr_head_valid),
    .route_heap_head_valid(route_heap_head_valid),
    .heap_out_push(heap_out_push),
    .merge_route_taken(merge_route_taken),
    .merge_route_group(merge_route_group),
    .report_ahead         (((taken_normal && in_reports) || move_reports) &&
                           (taken_q.head.decide.group == merge_route_group)),
    .bind_route_valid(bind_route_valid),
    .bind_route_ready(bind_route_ready),
    .bind_route_group(bind_route_group),
    .route_group_quiet(route_group_quiet),
    .active_q(active_q),
    .pending_q(pending_q),
    .full_q(full_q),
    .in_taken(taken_normal),
    .in_leaves(taken_leaves),
    .mode_heap_q(mode_heap_q),
    .in_group_full(taken_q.head.decide.group),
    .csel_group_full(csel_route_head.decide.group),
    .move_busy(move_busy),
    .move_group(move_group),
    .move_done(move_done),
    .move_route_valid(move_route_valid),
    .hold_push(hold_push),
    .in_hold(in_hold),
    .hold_group(hold_group_q),
    .hold_count_q(hold_count),
    .out_drop(out_drop),
    .out_rehead(out_rehead)
);

bind vhq_head_merge vhq_head_merge_chk #(
    .NUM_HEAPS(NUM_HEAPS)
) u_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .source_valid         (source_valid),
    .grant                (grant),
    .merge_port_head_valid(merge_port_head_valid),
    .merge_port_head_ready(merge_port_head_ready),
    .merge_port_head      (merge_port_head)
);

bind vhq_reconf_bind vhq_reconf_bind_chk #(
    .NUM_GROUPS(NUM_GROUPS),
    .NUM_HEAPS (NUM_HEAPS)
) u_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .bound_q                (bound_q),
    .reconf_heap_bind_group (reconf_heap_bind_group),
    .heap_reconf_clearing   (heap_reconf_clearing),
    .route_heap_mode        (route_heap_mode),
    .route_heap_engine      (route_heap_engine),
    .bind_route_valid       (bind_route_valid),
    .bind_route_ready       (bind_route_ready),
    .bind_route_heap        (bind_route_heap),
    .bind_route_engine      (bind_route_engine),
    .reconf_bind_commit_done(commit_done_q),
    .bind_csr_commit_done   (bind_csr_commit_done),
    .done_wait_q            (done_wait_q)
);

bind vhq_mode_move vhq_mode_move_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .move_busy        (move_busy),
    .move_divert      (move_divert),
    .move_done        (move_done),
    .move_carried     (move_carried),
    .move_carried_seen(move_carried_seen),
    .move_route_valid (move_route_valid),
    .move_route_ready (move_route_ready),
    .move_route_head  (move_route_head),
    .move_route_heap  (move_route_heap),
    .move_route_engine(move_route_engine),
    .merge_move_valid (merge_move_valid),
    .merge_move_head  (merge_move_head),
    .group_q          (group_q),
    .reply_valid_q    (reply_valid_q),
    .move_loc_rd_valid(move_loc_rd_valid),
    .move_to_heap     (move_to_heap)
);
