// =============================================================================
// vhq_dwrr_bind.sv
// Binds the DWRR engine checker
// =============================================================================

bind vhq_dwrr vhq_dwrr_chk #(
    .NUM_SUBS  (NUM_SUBS),
    .NUM_GROUPS(NUM_GROUPS)
) u_chk (.*);
