// =============================================================================
// vhq_top_bind.sv
// Checker binds of the top level
// =============================================================================

bind vhq_top vhq_succ_chk #(
    .NUM_GROUPS(NUM_GROUPS)
) u_succ_chk (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .decide_valid         (port_csel_serve_valid || port_qtab_decide_valid),
    .decide               (port_qtab_decide),
    .view_valid           (qtab_csel_event_valid),
    .view_ready           (qtab_csel_event_ready),
    .view                 (qtab_csel_event),
    .group_valid          (merge_port_head_valid),
    .group_ready          (merge_port_head_ready),
    .group_head           (merge_port_head),
    .reselect_write_valid (u_port.update_valid_s4 && (u_port.update_s4.kind == GROUP_EV_RESELECT)),
    .reselect_write_group (u_port.update_s4.group),
    .reselect_write_head  (u_port.update_s4.head),
    .reselect_write_locked(u_port.group_q[u_port.update_s4.group].locked)
);

bind vhq_shaper vhq_shaper_chk #(
    .NUM_SUBS(NUM_SUBS),
    .NUM_GROUPS(NUM_GROUPS),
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

bind vhq_integ vhq_integ_chk #(.NUM_SUBS(NUM_SUBS)) u_integ_chk (.*);

bind vhq_integ_loc vhq_integ_loc_chk #(.NUM_SUBS(NUM_SUBS)) u_loc_chk (.*);

bind vhq_integ_rebuild vhq_integ_rebuild_chk #(
    .NUM_SUBS  (NUM_SUBS),
    .NUM_GROUPS(NUM_GROUPS)
) u_rebuild_chk (.*);

bind vhq_top vhq_slot_mon #(
    .NUM_PORTS      (NUM_PORTS),
    .GROUPS_PER_PORT(GROUPS_PER_PORT)
) u_slot_mon (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .lane_event          (lane_event),
    .qtab_issue          (u_qtab.dec_issue),
    .qtab_hold_valid     (u_qtab.dec_hold_valid_q),
    .qtab_limit_ok       (u_qtab.limit_ok_q),
    .qtab_alloc_ready    (u_qtab.alloc_ready),
    .qtab_deq_full       (u_qtab.deq_count == u_qtab.DEQ_COUNT_W'(u_qtab.DEQ_DEPTH)),
    .qtab_credit_empty   (u_qtab.credit_q == '0),
    .sched_enable        (sched_enable),
    .decide_fire         (u_port.u_decide.decide_fire),
    .decide_valid        (port_csel_serve_valid || port_qtab_decide_valid),
    .serve_valid         (port_csel_serve_valid),
    .serve_ready         (port_csel_serve_ready),
    .port_xoff           (port_xoff[NUM_PORTS-1:0]),
    .cand_ready          (u_port.cand_ready_q),
    .port_open           (u_port.pace_port_open),
    .group_state         (u_port.group_q),
    .group_update_pending(u_port.group_update_pending_q),
    .group_settled       (u_port.group_settled),
    .group_blocked       (u_port.group_blocked),
    .group_selectable    (u_port.group_selectable),
    .head_valid          (merge_port_head_valid),
    .head_ready          (merge_port_head_ready),
    .csel_event_valid    (qtab_csel_event_valid),
    .csel_event_ready    (qtab_csel_event_ready),
    .csel_event_activate (qtab_csel_event.kind == vhq_pkg::SUB_EV_ACTIVATE),
    .csel_event_busy     (u_csel.event_busy),
    .csel_credit_free    (u_csel.credit_free),
    .csel_reselect_grant (u_csel.grant_reselect),
    .dwrr_head_valid     (csel_dwrr_head_valid),
    .dwrr_head_ready     (csel_dwrr_head_ready)
);

// The top-level testbench builds eight heap engines
bind vhq_top vhq_port_pass_chk #(
    .NUM_GROUPS(NUM_GROUPS),
    .NUM_HEAPS (8)
) u_pass_chk (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .decide_lock        (u_port.decide_lock),
    .serve_valid        (port_csel_serve_valid),
    .serve_ready        (port_csel_serve_ready),
    .serve              (port_csel_serve),
    .csel_leave_valid   (u_csel.queue_valid && u_csel.queue_ready &&
                         (u_csel.queue_entry.origin == vhq_csel_pkg::ORIGIN_RECORD) &&
                         (u_csel.queue_entry.head.kind == SUB_EV_SERVED)),
    .csel_leave_group   (u_csel.queue_entry.head.decide.group),
    .csel_leave_unshaped(u_csel.queue_entry.unshaped),
    .csel_head_valid    (csel_dwrr_head_valid),
    .csel_head_ready    (csel_dwrr_head_ready),
    .csel_head          (csel_dwrr_head),
    .merge_head_valid   (merge_port_head_valid),
    .merge_head_ready   (merge_port_head_ready),
    .merge_head         (merge_port_head),
    .record_start       (u_port.update_start_s0),
    .record             (u_port.record),
    .walk_issue         (u_dwrr.issue_walk),
    .transfer_issue     ({g_heap[7].u_heap.transfer_push, g_heap[6].u_heap.transfer_push,
                          g_heap[5].u_heap.transfer_push, g_heap[4].u_heap.transfer_push,
                          g_heap[3].u_heap.transfer_push, g_heap[2].u_heap.transfer_push,
                          g_heap[1].u_heap.transfer_push, g_heap[0].u_heap.transfer_push}),
    .move_busy          (group_move_busy),
    .quarantine         (rebuild_port_quarantine),
    .refile_busy        (dwrr_reconf_refile_busy),
    .view_held          (port_qtab_decide_valid && !port_qtab_decide_ready)
);
