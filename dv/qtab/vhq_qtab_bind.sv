// =============================================================================
// vhq_qtab_bind.sv
// Binds the queue-table checker into every instance
// =============================================================================

bind vhq_qtab vhq_qtab_chk u_chk (.*);
