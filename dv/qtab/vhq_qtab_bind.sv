// =============================================================================
// vhq_qtab_bind.sv
// Binds the queue-table checker into every instance
// =============================================================================

// A match is checked against the entry its tag names, inside the tracker.
bind vhq_qtab vhq_qtab_chk u_chk (
    .*,
    .tracker_queue(u_tracker.queue_q),
    .push_look(u_event.look_push_data),
    .enq_hold(u_event.enq_hold),
    .enq_announce(u_event.enq_announce),
    .enq_queue({SUB_W'(u_event.enq_s4_q.row), u_event.enq_s4_q.cls}),
    .rsp_match_outstanding(
        (u_tracker.state_q[u_tracker.rsp_s2_q.tag.index] == 2'd1) &&
        (u_tracker.gen_q[u_tracker.rsp_s2_q.tag.index] == u_tracker.rsp_s2_q.tag.gen) &&
        (u_tracker.queue_q[u_tracker.rsp_s2_q.tag.index] == u_tracker.rsp_s2_q.queue))
);
