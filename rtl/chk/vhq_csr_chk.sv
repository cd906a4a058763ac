// =============================================================================
// vhq_csr_chk.sv
// AXI4-Lite and indirect access assertions for vhq_csr
// =============================================================================

module vhq_csr_chk
  import vhq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [AXI_DATA_W-1:0] s_axi_wdata,
    input logic [           3:0] s_axi_wstrb,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,
    input logic [AXI_DATA_W-1:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,
    input logic                  irq,
    input logic                  csr_ind_valid,
    input logic                  ind_csr_valid,
    input logic                  ind_busy_q,
    input logic                  ind_waiting_q,
    input logic [IRQ_CAUSES-1:0] irq_status_q,
    input logic [IRQ_CAUSES-1:0] irq_enable_q
);

  // ---------------------------------------------------------------------------
  // Open transfers
  // ---------------------------------------------------------------------------

  logic aw_open_q;
  logic w_open_q;
  logic ar_open_q;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_take;
  logic r_take;

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign w_take  = s_axi_wvalid && s_axi_wready;
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign b_take  = s_axi_bvalid && s_axi_bready;
  assign r_take  = s_axi_rvalid && s_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= 1'b0;
      w_open_q  <= 1'b0;
      ar_open_q <= 1'b0;
    end else begin
      if (aw_take) aw_open_q <= 1'b1;
      else if (b_take) aw_open_q <= 1'b0;
      if (w_take) w_open_q <= 1'b1;
      else if (b_take) w_open_q <= 1'b0;
      if (ar_take) ar_open_q <= 1'b1;
      else if (r_take) ar_open_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Master side
  // ---------------------------------------------------------------------------

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ));
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ));

  // ---------------------------------------------------------------------------
  // Slave side
  // ---------------------------------------------------------------------------

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ));
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ));
  a_one_aw :
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> !aw_open_q);
  a_one_w :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> !w_open_q);
  a_one_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> !ar_open_q);
  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> aw_open_q && w_open_q);
  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> ar_open_q);
  a_resp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s_axi_bvalid |-> s_axi_bresp inside {AXI_RESP_OKAY, AXI_RESP_SLVERR}) and
    (s_axi_rvalid |-> s_axi_rresp inside {AXI_RESP_OKAY, AXI_RESP_SLVERR}));

  // Nothing is offered or taken during reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !(s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid ||
                 s_axi_rvalid || irq || csr_ind_valid));

  // ---------------------------------------------------------------------------
  // Indirect access and interrupt
  // ---------------------------------------------------------------------------

  a_ind_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ind_valid |=> !csr_ind_valid);
  a_ind_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ind_valid |-> ind_busy_q && !ind_waiting_q);
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q));

endmodule
