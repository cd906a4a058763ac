// =============================================================================
// vhq_integ_audit_bind.sv
// Binds the audit and RAM wrapper checkers
// =============================================================================

bind vhq_ram_1r1w vhq_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .SLOTS(REPAIR_SLOTS)
) u_chk (.*);

bind vhq_integ_audit vhq_integ_audit_chk #(.NUM_SUBS(NUM_SUBS)) u_chk (.*);
