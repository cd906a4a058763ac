// =============================================================================
// vhq_tb_axi.sv
// AXI4-Lite master driver
// =============================================================================

module vhq_tb_axi
  import vhq_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    awvalid,
    input  logic                    awready,
    output logic [  AXI_ADDR_W-1:0] awaddr,
    output logic                    wvalid,
    input  logic                    wready,
    output logic [  AXI_DATA_W-1:0] wdata,
    output logic [AXI_DATA_W/8-1:0] wstrb,
    input  logic                    bvalid,
    output logic                    bready,
    input  logic [             1:0] bresp,
    output logic                    arvalid,
    input  logic                    arready,
    output logic [  AXI_ADDR_W-1:0] araddr,
    input  logic                    rvalid,
    output logic                    rready,
    input  logic [  AXI_DATA_W-1:0] rdata,
    input  logic [             1:0] rresp
);

  // Backpressure and ordering settings
  int unsigned hold_percent;
  int unsigned skew_max;
  int unsigned timeout_cycles;
  int          errors;
  semaphore    write_lock;
  semaphore    read_lock;

  // Handshake cycles of the last transfers
  longint      clock_count;
  longint      aw_cycle;
  longint      w_cycle;
  longint      ar_cycle;

  initial clock_count = 0;
  always @(posedge clk) clock_count++;

  initial begin
    awvalid        = 1'b0;
    awaddr         = '0;
    wvalid         = 1'b0;
    wdata          = '0;
    wstrb          = '0;
    bready         = 1'b0;
    arvalid        = 1'b0;
    araddr         = '0;
    rready         = 1'b0;
    hold_percent   = 30;
    skew_max       = 3;
    timeout_cycles = 20000;
    errors         = 0;
    write_lock     = new(1);
    read_lock      = new(1);
  end

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------

  task automatic write(input logic [AXI_ADDR_W-1:0] addr, input logic [AXI_DATA_W-1:0] data,
                       output logic [1:0] resp, input logic [AXI_DATA_W/8-1:0] strb = '1);
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned waited;
    int unsigned w_waited;
    write_lock.get(1);
    aw_delay = $urandom % (skew_max + 1);
    w_delay = $urandom % (skew_max + 1);
    resp = 2'b11;
    fork
      begin
        repeat (aw_delay) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr;
        waited = 0;
        do begin
          @(posedge clk);
          waited++;
        end while (!(awvalid && awready) && waited < timeout_cycles);
        aw_cycle = clock_count;
        awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        w_waited = 0;
        do begin
          @(posedge clk);
          w_waited++;
        end while (!(wvalid && wready) && w_waited < timeout_cycles);
        w_cycle = clock_count;
        wvalid <= 1'b0;
      end
    join
    if (waited >= timeout_cycles || w_waited >= timeout_cycles) begin
      errors++;
      $error("AXI write 0x%04h: address or data never accepted", addr);
    end
    waited = 0;
    forever begin
      bready <= ($urandom % 100) >= hold_percent;
      @(posedge clk);
      if (bvalid && bready) break;
      if (++waited >= timeout_cycles) begin
        errors++;
        $error("AXI write 0x%04h: no response", addr);
        break;
      end
    end
    resp = bresp;
    bready <= 1'b0;
    write_lock.put(1);
  endtask

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------

  task automatic read(input logic [AXI_ADDR_W-1:0] addr, output logic [AXI_DATA_W-1:0] data,
                      output logic [1:0] resp);
    int unsigned waited;
    read_lock.get(1);
    repeat ($urandom % (skew_max + 1)) @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= addr;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(arvalid && arready) && waited < timeout_cycles);
    ar_cycle = clock_count;
    arvalid <= 1'b0;
    if (waited >= timeout_cycles) begin
      errors++;
      $error("AXI read 0x%04h: address never accepted", addr);
    end
    waited = 0;
    forever begin
      rready <= ($urandom % 100) >= hold_percent;
      @(posedge clk);
      if (rvalid && rready) break;
      if (++waited >= timeout_cycles) begin
        errors++;
        $error("AXI read 0x%04h: no data", addr);
        break;
      end
    end
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
    read_lock.put(1);
  endtask

endmodule
