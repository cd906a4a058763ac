// =============================================================================
// vhq_heap_bind.sv
// Binds the heap engine checker
// =============================================================================

bind vhq_heap vhq_heap_chk #(
    .NUM_SUBS   (NUM_SUBS),
    .HEAP_LEVELS(HEAP_LEVELS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done_q(init_done_q),
    .csel_heap_head_valid(csel_heap_head_valid),
    .csel_heap_head_ready(csel_heap_head_ready),
    .heap_port_head_valid(heap_port_head_valid),
    .heap_port_head_ready(heap_port_head_ready),
    .heap_port_head(heap_port_head),
    .heap_reconf_clearing(heap_reconf_clearing),
    .sweep_start(sweep_start),
    .sweep_busy_q(sweep_busy_q),
    .opq_issue(opq_issue),
    .opq_head(opq_q[0]),
    .ops_queued(opq_count_q != '0),
    .delete_open(exec_valid_q && exec_unlink && (exec_step_q == STEP_OLD)),
    .head_valid_q(head_valid_q),
    .head_pos_q(head_pos_q),
    .head_node_q(head_node_q),
    .children_q(children_q),
    .map_ram_wr_en(map_ram_wr_en),
    .map_ram_wr_sub(map_ram_wr_sub),
    .map_ram_wr_data(map_ram_wr_data),
    .tree_busy(tree_busy),
    .fresh_count_full(fresh_count_q == '1),
    .choice_commit(commit && (exec_step_q == STEP_COMMIT) && !event_bad_q &&
                   ((exec_event_q.kind == KIND_SERVED) || (exec_event_q.kind == KIND_RESELECT))),
    .choice_fresh(pick_fresh),
    .fresh_not_head(!(head_valid_q && (fresh_best_pos == head_pos_q))),
    .fresh_kept_counted(fresh_count_q >= FRESH_W'(fresh_flying)),
    .ahead_idle_issue(transfer_push && ahead_idle && !ahead_room && !transfer_room),
    .firm_in_flight((opq_count_q != '0) || tree_busy_choice),
    .level_wr_en(u_tree.level_wr_en),
    .level_wr_row(u_tree.level_wr_row),
    .level_wr_data(u_tree.level_wr_data),
    .root_q(u_tree.root_q),
    .root_mins(root_mins),
    .heap_integ_quarantine(heap_integ_quarantine)
);
