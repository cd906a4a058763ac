// =============================================================================
// tb_gate_top.sv
// Gate registers and tables through the top level
// =============================================================================

module tb_gate_top;
  import vhq_pkg::*;

  parameter bit GATES_EN = 1'b1;

  localparam logic [15:0] REG_STATUS = 16'h008;
  localparam logic [15:0] REG_IND_ADDR = 16'h080;
  localparam logic [15:0] REG_IND_CMD = 16'h084;
  localparam logic [15:0] REG_IND_DATA = 16'h100;
  localparam logic [15:0] GATE_FIRST = 16'h240;
  localparam logic [15:0] GATE_LAST = 16'h2BC;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic [       TOD_W-1:0] tod_ns;
  logic                    awvalid;
  logic                    awready;
  logic [  AXI_ADDR_W-1:0] awaddr;
  logic                    wvalid;
  logic                    wready;
  logic [  AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                    bvalid;
  logic                    bready;
  logic [             1:0] bresp;
  logic                    arvalid;
  logic                    arready;
  logic [  AXI_ADDR_W-1:0] araddr;
  logic                    rvalid;
  logic                    rready;
  logic [  AXI_DATA_W-1:0] rdata;
  logic [             1:0] rresp;
  logic                    enq_ready;
  logic                    deq_valid;
  logic [     QUEUE_W-1:0] deq_queue;
  logic [      PORT_W-1:0] deq_port;
  logic [       TAG_W-1:0] deq_tag;
  logic                    irq;

  vhq_top #(
      .NUM_SUBS (128),
      .NUM_HEAPS(2),
      .GATES_EN (GATES_EN)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .enq_valid       (1'b0),
      .enq_ready       (enq_ready),
      .enq_queue       ('0),
      .enq_length      ('0),
      .deq_valid       (deq_valid),
      .deq_ready       (1'b1),
      .deq_queue       (deq_queue),
      .deq_port        (deq_port),
      .deq_tag         (deq_tag),
      .rsp_valid       (1'b0),
      .rsp_queue       ('0),
      .rsp_tag         ('0),
      .rsp_length_valid(1'b0),
      .rsp_length      ('0),
      .port_xoff       ('0),
      .pfc_pause       ('0),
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

  vhq_tb_axi u_axi (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (rresp)
  );

  always @(posedge clk) tod_ns <= tod_ns + 64'd2;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int errors;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endfunction

  task automatic read_expect(input logic [15:0] addr, input logic [1:0] resp_expect,
                             output logic [31:0] data);
    logic [1:0] resp;
    u_axi.read(addr, data, resp);
    if (resp != resp_expect) fail($sformatf("read 0x%04h answered %0d", addr, resp));
  endtask

  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input logic [1:0] resp_expect);
    logic [1:0] resp;
    u_axi.write(addr, data, resp);
    if (resp != resp_expect) fail($sformatf("write 0x%04h answered %0d", addr, resp));
  endtask

  // Returns IND_CMD once the access has ended
  task automatic table_access(input table_e table_id, input int row, input bit write,
                              output logic [31:0] status);
    int polls;
    write_expect(REG_IND_ADDR, (32'(table_id) << 16) | 32'(row), AXI_RESP_OKAY);
    write_expect(REG_IND_CMD, write ? 32'h2 : 32'h1, AXI_RESP_OKAY);
    polls = 0;
    do begin
      read_expect(REG_IND_CMD, AXI_RESP_OKAY, status);
      polls++;
    end while (status[0] && polls < 500);
  endtask

  initial begin
    logic [31:0] data;
    logic [31:0] status;
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset.
    // The synchronizer is held released until then, so its output falls too
    // and resets every register at once, as a reset held low does in silicon.
    force u_dut.u_rst_sync.sync_q = '1;
    #0.05 rst_n = 1'b1;
    release u_dut.u_rst_sync.sync_q;
    #0.05;
    errors = 0;
    tod_ns = 64'd5000;
    rst_n  = 1'b0;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;

    do read_expect(REG_STATUS, AXI_RESP_OKAY, data); while (!data[0]);
    if (GATES_EN) begin
      while (!u_dut.gate_init_done) @(posedge clk);
    end

    if (GATES_EN) begin
      read_expect(GATE_FIRST + 16'h4, AXI_RESP_OKAY, data);
      if (data != 32'h0010_0000) fail($sformatf("GATE_HORIZON reads 0x%08h", data));
      read_expect(GATE_FIRST + 16'h20, AXI_RESP_OKAY, data);
      if (data != 32'hFFFF_FFFF) fail($sformatf("GATE_OPEN[0] reads 0x%08h", data));
      read_expect(GATE_LAST, AXI_RESP_SLVERR, data);
      write_expect(GATE_FIRST, 32'd500, AXI_RESP_OKAY);
      read_expect(GATE_FIRST, AXI_RESP_OKAY, data);
      if (data != 32'd500) fail("GATE_LEAD does not hold its value");

      write_expect(REG_IND_DATA, 32'h0000_0C81, AXI_RESP_OKAY);
      write_expect(REG_IND_DATA + 16'h4, 32'h0000_0000, AXI_RESP_OKAY);
      table_access(TBL_GATE_LIST, 3, 1'b1, status);
      if (status[2] || !status[1]) fail($sformatf("list write ended with 0x%08h", status));
      write_expect(REG_IND_DATA, 32'h0, AXI_RESP_OKAY);
      table_access(TBL_GATE_LIST, 3, 1'b0, status);
      read_expect(REG_IND_DATA, AXI_RESP_OKAY, data);
      if (status[2] || data != 32'h0000_0C81) fail($sformatf("list row reads 0x%08h", data));
      table_access(TBL_GATE_LIST_ACT, 3, 1'b1, status);
      if (!status[2]) fail("write of a running list accepted");
    end else begin
      for (logic [15:0] addr = GATE_FIRST; addr <= GATE_LAST; addr += 16'h4) begin
        read_expect(addr, AXI_RESP_SLVERR, data);
        if (data != '0) fail($sformatf("0x%04h reads 0x%08h without gates", addr, data));
      end
      write_expect(GATE_FIRST + 16'h8, 32'h1, AXI_RESP_SLVERR);
      for (int table_id = 18; table_id <= 20; table_id++) begin
        table_access(table_e'(table_id), 0, 1'b0, status);
        if (!status[2] || status[0]) fail($sformatf("table %0d answered without gates", table_id));
      end
      if (u_dut.gate_port_open != '1 || u_dut.gate_port_gated != '0)
        fail("gate nets are not idle without gates");
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
