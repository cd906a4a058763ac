// =============================================================================
// vhq_gate_chk.sv
// Gate unit assertions
// =============================================================================

module vhq_gate_chk
  import vhq_pkg::*;
  import vhq_gate_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 16,
    localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic                                          clk,
    input logic                                          rst_n,
    // fit check
    input logic                                          port_gate_fit_valid,
    input logic          [  PORT_IDX_W-1:0]              port_gate_fit_port,
    input logic          [     CLASS_W-1:0]              port_gate_fit_class,
    input logic          [       LEN_W-1:0]              port_gate_fit_length,
    input rate_e                                         port_gate_fit_rate,
    input logic          [LATENCY_NS_W-1:0]              port_gate_fit_latency,
    input logic          [     GTIME_W-1:0]              port_gate_fit_now,
    input logic                                          gate_port_fit_valid,
    input logic                                          gate_port_fit,
    // windows
    input logic          [   NUM_PORTS-1:0]              gate_port_gated,
    input logic          [   NUM_PORTS-1:0]              gate_port_hold,
    input logic          [   NUM_PORTS-1:0]              gate_port_shut,
    input logic          [   NUM_PORTS-1:0][CLASSES-1:0] gate_port_preview,
    input logic          [   NUM_PORTS-1:0][CLASSES-1:0] gate_port_open,
    input logic          [   NUM_PORTS-1:0][CLASSES-1:0] gate_port_lead,
    input gate_window_t  [   NUM_PORTS-1:0][CLASSES-1:0] gate_port_window,
    // registers, tables and lists
    input unit_reg_req_t                                 csr_unit_reg,
    input unit_reg_rsp_t                                 gate_csr_reg,
    input logic          [  IRQ_CAUSES-1:0]              gate_csr_irq,
    input logic                                          csr_gate_ind_valid,
    input logic                                          gate_csr_ind_valid,
    input logic                                          ind_busy_q,
    input logic          [             1:0]              ram_wr_en,
    input logic          [  PORT_IDX_W-1:0]              ind_port,
    input logic          [   NUM_PORTS-1:0]              walk_bank_q,
    input list_state_e   [   NUM_PORTS-1:0]              list_state_q
);

  localparam int unsigned FIT_LATENCY = 6;

  // Half of the two-bit steps of the largest move
  localparam int unsigned SHUT_MAX = 16;

  logic [FIT_LATENCY-1:0] fit_expect_valid_q;
  logic [FIT_LATENCY-1:0] fit_expect_q;
  logic                   fit_expect;
  logic                   own_read;

  // ---------------------------------------------------------------------------
  // Fit rule
  // ---------------------------------------------------------------------------

  // The frame, its 20 bytes of preamble and gap at the port rate, and the
  // transmit latency end at or before the close of the window it would use.
  function automatic logic fit_rule(
      input logic gated, input gate_window_t window, input logic [LEN_W-1:0] length,
      input rate_e rate, input logic [LATENCY_NS_W-1:0] latency, input logic [GTIME_W-1:0] now);
    logic [GTIME_W-1:0] wire_now;
    logic [GTIME_W-1:0] start_time;
    logic [GTIME_W-1:0] slack_ns;
    logic [       63:0] wire_ps;
    wire_now   = now + GTIME_W'(latency);
    start_time = stamp_before(wire_now, window.open_time) ? window.open_time : wire_now;
    slack_ns   = window.close_time - start_time;
    wire_ps    = (64'(length) + 64'(WIRE_OVERHEAD_BYTES)) * 64'(rate_byte_ps(rate));
    return !gated ||
        (window.valid && !slack_ns[GTIME_W-1] && (wire_ps <= 64'(slack_ns) * 64'd1000));
  endfunction

  assign fit_expect = fit_rule(
      gate_port_gated[port_gate_fit_port],
      gate_port_window[port_gate_fit_port][port_gate_fit_class],
      port_gate_fit_length,
      port_gate_fit_rate,
      port_gate_fit_latency,
      port_gate_fit_now
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_expect_valid_q <= '0;
      fit_expect_q       <= '0;
    end else begin
      fit_expect_valid_q <= {fit_expect_valid_q[FIT_LATENCY-2:0], port_gate_fit_valid};
      fit_expect_q       <= {fit_expect_q[FIT_LATENCY-2:0], fit_expect};
    end
  end

  a_fit_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    gate_port_fit_valid == fit_expect_valid_q[FIT_LATENCY-1]);
  a_fit_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    gate_port_fit_valid |-> (gate_port_fit == fit_expect_q[FIT_LATENCY-1]));

  // ---------------------------------------------------------------------------
  // Windows
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_free_open :
    assert property (@(posedge clk) disable iff (!rst_n)
      !gate_port_gated[port] |-> (gate_port_open[port] == '1) && (gate_port_lead[port] == '0));
    a_lead_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
      (gate_port_open[port] & gate_port_lead[port]) == '0);
    a_hold_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
      gate_port_hold[port] |->
          gate_port_gated[port] && (gate_port_open[port] == '0) && (gate_port_lead[port] == '0));

    // Shut after a move
    a_shut_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
      gate_port_shut[port] |->
          gate_port_gated[port] && !gate_port_hold[port] && (gate_port_open[port] == '0));
    a_preview_shut :
    assert property (@(posedge clk) disable iff (!rst_n)
      (gate_port_preview[port] != '0) |-> gate_port_shut[port]);
    a_preview_lead :
    assert property (@(posedge clk) disable iff (!rst_n)
      (gate_port_preview[port] & gate_port_lead[port]) == '0);
    a_shut_after_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      !gate_port_shut[port] ##1 gate_port_shut[port] |-> $past(
        gate_port_hold[port]
    ));
    a_shut_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      !gate_port_shut[port] ##1 gate_port_shut[port] |-> ##[1:SHUT_MAX] !gate_port_shut[port]);

    for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class
      a_gated_open_window :
      assert property (@(posedge clk) disable iff (!rst_n)
        gate_port_gated[port] && gate_port_open[port][cls] |->
            gate_port_window[port][cls].valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Registers, tables and lists
  // ---------------------------------------------------------------------------

  assign own_read = (csr_unit_reg.read_addr >= UREG_GATE_BASE) &&
      (csr_unit_reg.read_addr < UREG_SHAPER_BASE);

  a_reg_quiet_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
    !own_read |-> !gate_csr_reg.read_hit && (gate_csr_reg.read_data == '0));
  a_irq_own_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
    (gate_csr_irq & ~((IRQ_CAUSES'(1) << IRQ_CAUSE_GATE_SWITCH) |
                      (IRQ_CAUSES'(1) << IRQ_CAUSE_GATE_ERROR))) == '0);

  // One indirect request at a time, one answer for each
  a_ind_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) csr_gate_ind_valid |-> !ind_busy_q);
  a_ind_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) gate_csr_ind_valid |-> $past(
      ind_busy_q
  ) && !ind_busy_q);

  // A list write never lands in the list the walker is running on that port
  a_write_not_walked :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ram_wr_en != '0) && (list_state_q[ind_port] == LIST_RUN) |->
        !ram_wr_en[walk_bank_q[ind_port]]);
  a_one_bank_written :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wr_en != 2'b11);

endmodule
