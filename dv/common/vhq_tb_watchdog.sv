// =============================================================================
// vhq_tb_watchdog.sv
// Cycle watchdog bound into every testbench top
// =============================================================================

module vhq_tb_watchdog (
    input logic clk
);

  longint unsigned cycles;
  longint unsigned limit;

  initial begin
    cycles = 0;
    if (!$value$plusargs("max_cycles=%d", limit)) begin
      limit = 64'd4_000_000;
    end
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == limit) begin
      $display("TEST FAILED: cycle watchdog after %0d cycles", limit);
      $fatal(1, "cycle watchdog");
    end
  end

endmodule
