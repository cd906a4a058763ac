// =============================================================================
// vhq_top.sv
// Shell of the synthesized top for netlist simulation
// =============================================================================

// The synthesized netlist is renamed vhq_top_netlist. This shell stands in
// for vhq_top, so that the testbench binds it unchanged, and stops the run
// when the testbench asks for another size than the netlist was built at.

module vhq_top
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16,
    parameter int unsigned NUM_SUBS        = 128,
    parameter int unsigned NUM_CLASSES     = 8,
    parameter int unsigned NUM_HEAPS       = 2,
    parameter int unsigned HEAP_LEVELS     = 5,
    parameter bit          GATES_EN        = 1'b1,
    parameter bit          STATS_EN        = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Enqueue events
    input  logic               enq_valid,
    output logic               enq_ready,
    input  logic [QUEUE_W-1:0] enq_queue,
    input  logic [  LEN_W-1:0] enq_length,

    // Dequeue commands
    output logic               deq_valid,
    input  logic               deq_ready,
    output logic [QUEUE_W-1:0] deq_queue,
    output logic [ PORT_W-1:0] deq_port,
    output logic [  TAG_W-1:0] deq_tag,

    // Queue-manager responses
    input logic               rsp_valid,
    input logic [QUEUE_W-1:0] rsp_queue,
    input logic [  TAG_W-1:0] rsp_tag,
    input logic               rsp_length_valid,
    input logic [  LEN_W-1:0] rsp_length,

    // Pause and time
    input logic [PORTS_MAX-1:0]              port_xoff,
    input logic [PORTS_MAX-1:0][CLASSES-1:0] pfc_pause,
    input logic [    TOD_W-1:0]              tod_ns,

    // AXI4-Lite
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [  AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    input  logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_DATA_W/8-1:0] s_axi_wstrb,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    output logic [             1:0] s_axi_bresp,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    input  logic [  AXI_ADDR_W-1:0] s_axi_araddr,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,
    output logic [  AXI_DATA_W-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Size of the netlist
  // ---------------------------------------------------------------------------

  localparam int unsigned NETLIST_SUBS = 128;
  localparam int unsigned NETLIST_HEAPS = 2;

  initial begin
    if (NUM_PORTS != 16 || GROUPS_PER_PORT != 16 || NUM_SUBS != NETLIST_SUBS ||
        NUM_CLASSES != 8 || NUM_HEAPS != NETLIST_HEAPS || HEAP_LEVELS != 5 || !GATES_EN ||
        !STATS_EN) begin
      $fatal(1, "the netlist is built at NUM_SUBS=%0d NUM_HEAPS=%0d with every unit", NETLIST_SUBS,
             NETLIST_HEAPS);
    end
  end

  vhq_top_netlist u_netlist (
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
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (s_axi_awready),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (s_axi_wready),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    (s_axi_bready),
      .s_axi_bresp     (s_axi_bresp),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    (s_axi_rready),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp),
      .irq             (irq)
  );

endmodule
