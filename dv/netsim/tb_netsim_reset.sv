// =============================================================================
// tb_netsim_reset.sv
// Reset check of the top from unknown state
// =============================================================================

`timescale 1ns / 1ps

module tb_netsim_reset
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_SUBS     = 128,
    parameter int unsigned NUM_HEAPS    = 2,
    parameter int unsigned RESET_CYCLES = 8,
    parameter int unsigned CHECK_CYCLES = 4000
);

  // ---------------------------------------------------------------------------
  // Clock, reset and idle inputs
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever begin
      #1.176 clk = 1'b1;
      #1.177 clk = 1'b0;
    end
  end

  logic                                 enq_valid;
  logic                                 enq_ready;
  logic [     QUEUE_W-1:0]              enq_queue;
  logic [       LEN_W-1:0]              enq_length;
  logic                                 deq_valid;
  logic                                 deq_ready;
  logic [     QUEUE_W-1:0]              deq_queue;
  logic [      PORT_W-1:0]              deq_port;
  logic [       TAG_W-1:0]              deq_tag;
  logic                                 rsp_valid;
  logic [     QUEUE_W-1:0]              rsp_queue;
  logic [       TAG_W-1:0]              rsp_tag;
  logic                                 rsp_length_valid;
  logic [       LEN_W-1:0]              rsp_length;
  logic [   PORTS_MAX-1:0]              port_xoff;
  logic [   PORTS_MAX-1:0][CLASSES-1:0] pfc_pause;
  logic [       TOD_W-1:0]              tod_ns;
  logic                                 awvalid;
  logic                                 awready;
  logic [  AXI_ADDR_W-1:0]              awaddr;
  logic                                 wvalid;
  logic                                 wready;
  logic [  AXI_DATA_W-1:0]              wdata;
  logic [AXI_DATA_W/8-1:0]              wstrb;
  logic                                 bvalid;
  logic                                 bready;
  logic [             1:0]              bresp;
  logic                                 arvalid;
  logic                                 arready;
  logic [  AXI_ADDR_W-1:0]              araddr;
  logic                                 rvalid;
  logic                                 rready;
  logic [  AXI_DATA_W-1:0]              rdata;
  logic [             1:0]              rresp;
  logic                                 irq;

  // Every input but the reset is known from time zero, so an unknown output
  // can only come from a register that the reset left unknown.
  assign enq_valid        = 1'b0;
  assign enq_queue        = '0;
  assign enq_length       = '0;
  assign deq_ready        = 1'b1;
  assign rsp_valid        = 1'b0;
  assign rsp_queue        = '0;
  assign rsp_tag          = '0;
  assign rsp_length_valid = 1'b0;
  assign rsp_length       = '0;
  assign port_xoff        = '0;
  assign pfc_pause        = '0;
  assign awvalid          = 1'b0;
  assign awaddr           = '0;
  assign wvalid           = 1'b0;
  assign wdata            = '0;
  assign wstrb            = '0;
  assign bready           = 1'b1;
  assign arvalid          = 1'b0;
  assign araddr           = '0;
  assign rready           = 1'b1;
  assign tod_ns           = '0;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  vhq_top #(
      .NUM_SUBS (NUM_SUBS),
      .NUM_HEAPS(NUM_HEAPS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq_queue       (enq_queue),
      .enq_length      (enq_length),
      .deq_valid       (deq_valid),
      .deq_ready       (deq_ready),
      .deq_queue       (deq_queue),
      .deq_port        (deq_port),
      .deq_tag         (deq_tag),
      .rsp_valid       (rsp_valid),
      .rsp_queue       (rsp_queue),
      .rsp_tag         (rsp_tag),
      .rsp_length_valid(rsp_length_valid),
      .rsp_length      (rsp_length),
      .port_xoff       (port_xoff),
      .pfc_pause       (pfc_pause),
      .tod_ns          (tod_ns),
      .s_axi_awvalid   (awvalid),
      .s_axi_awready   (awready),
      .s_axi_awaddr    (awaddr),
      .s_axi_wvalid    (wvalid),
      .s_axi_wready    (wready),
      .s_axi_wdata     (wdata),
      .s_axi_wstrb     (wstrb),
      .s_axi_bvalid    (bvalid),
      .s_axi_bready    (bready),
      .s_axi_bresp     (bresp),
      .s_axi_arvalid   (arvalid),
      .s_axi_arready   (arready),
      .s_axi_araddr    (araddr),
      .s_axi_rvalid    (rvalid),
      .s_axi_rready    (rready),
      .s_axi_rdata     (rdata),
      .s_axi_rresp     (rresp),
      .irq             (irq)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------

  logic [7:0] control;
  string control_names[8] = '{
      "enq_ready",
      "deq_valid",
      "s_axi_awready",
      "s_axi_wready",
      "s_axi_bvalid",
      "s_axi_arready",
      "s_axi_rvalid",
      "irq"
  };

  assign control = {irq, rvalid, arready, bvalid, wready, awready, deq_valid, enq_ready};

  int unsigned errors;
  int unsigned unknown_cycles[8];

  // Sampled at the falling edge, half a period after the registers load
  task automatic check_known(input string phase);
    @(negedge clk);
    for (int i = 0; i < 8; i++) begin
      if ($isunknown(control[i])) begin
        if (unknown_cycles[i] == 0) $display("ERROR: %0s is unknown %0s", control_names[i], phase);
        unknown_cycles[i]++;
        errors++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  // The reset is unknown at time zero and falls a little later, so that the
  // registers of the netlist start unknown and only the reset can set them.
  initial begin
    errors = 0;
    foreach (unknown_cycles[i]) unknown_cycles[i] = 0;
    rst_n = 1'bx;
    #0.3 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    check_known("at the end of reset");
    @(posedge clk);
    #0.3 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) check_known("after reset");
    for (int i = 0; i < 8; i++) begin
      $display("RESULT %0s unknown in %0d of %0d cycles", control_names[i], unknown_cycles[i],
               CHECK_CYCLES + 1);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d unknown samples of the control outputs", errors);
    $finish;
  end

endmodule
