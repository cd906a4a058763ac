// =============================================================================
// vhq_csel_bind.sv
// Binds the class selector checker
// =============================================================================

bind vhq_csel vhq_csel_chk #(
    .OUTQ_DEPTH   (OUTQ_DEPTH),
    .HAZARD_STAGES(HAZARD_STAGES),
    .SERVE_SLOTS  (SERVE_SLOTS)
) u_chk (.*);

bind vhq_csel_shape vhq_csel_shape_chk #(
    .NUM_SUBS    (NUM_SUBS),
    .ANSWER_SLOTS(ANSWER_SLOTS)
) u_chk (.*);

bind vhq_csel_outq vhq_csel_outq_chk #(.DEPTH(DEPTH)) u_chk (.*);
