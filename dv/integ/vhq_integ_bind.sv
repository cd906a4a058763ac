// =============================================================================
// vhq_integ_bind.sv
// Binds the integrity unit and RAM wrapper checkers
// =============================================================================

bind vhq_integ vhq_integ_chk #(.NUM_SUBS(NUM_SUBS)) u_chk (.*);

bind vhq_ram_1r1w vhq_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .SLOTS(REPAIR_SLOTS)
) u_chk (.*);
