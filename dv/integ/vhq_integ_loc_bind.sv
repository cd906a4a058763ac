// =============================================================================
// vhq_integ_loc_bind.sv
// Binds the location table and RAM wrapper checkers
// =============================================================================

bind vhq_integ_loc vhq_integ_loc_chk #(.NUM_SUBS(NUM_SUBS)) u_chk (.*);

bind vhq_ram_1r1w vhq_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .SLOTS(REPAIR_SLOTS)
) u_chk (.*);
