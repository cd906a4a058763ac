// =============================================================================
// vhq_port_bind.sv
// Binds the port stage checker
// =============================================================================

bind vhq_port vhq_port_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .GROUPS_PER_PORT(GROUPS_PER_PORT)
) u_chk (.*);
