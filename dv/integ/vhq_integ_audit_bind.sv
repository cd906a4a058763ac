// =============================================================================
// vhq_integ_audit_bind.sv
// Binds the RAM wrapper checker of the audit testbench
// =============================================================================

bind vhq_ram_1r1w vhq_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .SLOTS(REPAIR_SLOTS)
) u_chk (.*);
