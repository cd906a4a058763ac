// =============================================================================
// vhq_gate_bind.sv
// Checker bind of the gate unit
// =============================================================================

bind vhq_gate vhq_gate_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_gate_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .port_gate_fit_valid  (port_gate_fit_valid),
    .port_gate_fit_port   (port_gate_fit_port),
    .port_gate_fit_class  (port_gate_fit_class),
    .port_gate_fit_length (port_gate_fit_length),
    .port_gate_fit_rate   (port_gate_fit_rate),
    .port_gate_fit_latency(port_gate_fit_latency),
    .port_gate_fit_now    (port_gate_fit_now),
    .gate_port_fit_valid  (gate_port_fit_valid),
    .gate_port_fit        (gate_port_fit),
    .gate_port_gated      (gate_port_gated),
    .gate_port_hold       (gate_port_hold),
    .gate_port_shut       (gate_port_shut),
    .gate_port_preview    (gate_port_preview),
    .gate_port_open       (gate_port_open),
    .gate_port_lead       (gate_port_lead),
    .gate_port_window     (gate_port_window),
    .csr_unit_reg         (csr_unit_reg),
    .gate_csr_reg         (gate_csr_reg),
    .gate_csr_irq         (gate_csr_irq),
    .csr_gate_ind_valid   (csr_gate_ind_valid),
    .gate_csr_ind_valid   (gate_csr_ind_valid),
    .ind_busy_q           (ind_busy_q),
    .ram_wr_en            (ram_wr_en),
    .ind_port             (ind_port),
    .walk_bank_q          (walk_bank_q),
    .list_state_q         (list_state_q)
);
