// =============================================================================
// tb_regs_bind.sv
// Checker binds for the register testbench
// =============================================================================

bind vhq_csr vhq_csr_chk u_chk (.*);
bind vhq_errlog vhq_errlog_chk #(.DEPTH(DEPTH)) u_chk (.*);
bind vhq_reconf vhq_reconf_chk u_chk (.*);
bind vhq_ind_route vhq_ind_route_chk #(.IND_TAG_W(IND_TAG_W)) u_chk (.*);
