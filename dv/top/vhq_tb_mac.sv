// =============================================================================
// vhq_tb_mac.sv
// Port XOFF and PFC pause generators
// =============================================================================

module vhq_tb_mac
  import vhq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    output logic [PORTS_MAX-1:0]              port_xoff,
    output logic [PORTS_MAX-1:0][CLASSES-1:0] pfc_pause
);

  // Generator settings
  logic        [PORTS_MAX-1:0]              xoff_enable;
  logic        [PORTS_MAX-1:0][CLASSES-1:0] pause_enable;
  int unsigned                              on_min;
  int unsigned                              on_max;
  int unsigned                              off_min;
  int unsigned                              off_max;
  int unsigned                              xoff_timer        [PORTS_MAX];
  int unsigned                              pause_timer       [PORTS_MAX] [CLASSES];

  // Wire of each port: frames leave back to back at the port's rate, and with
  // a threshold set the port asserts XOFF while its queue is longer.
  rate_e                                    wire_rate         [PORTS_MAX];
  longint                                   wire_end_ps       [PORTS_MAX];
  longint                                   wire_bytes        [PORTS_MAX];
  longint                                   wire_threshold_ps;
  longint                                   now_ps;
  logic        [PORTS_MAX-1:0]              xoff_wire;

  // Forced levels, for directed tests
  logic        [PORTS_MAX-1:0]              xoff_force;
  logic        [PORTS_MAX-1:0][CLASSES-1:0] pause_force;

  logic        [PORTS_MAX-1:0]              xoff_toggle;
  logic        [PORTS_MAX-1:0][CLASSES-1:0] pause_toggle;

  initial begin
    xoff_enable = '0;
    pause_enable = '0;
    xoff_force = '0;
    pause_force = '0;
    xoff_toggle = '0;
    pause_toggle = '0;
    on_min = 50;
    on_max = 400;
    off_min = 200;
    off_max = 2000;
    wire_threshold_ps = 0;
    now_ps = 0;
    foreach (xoff_timer[p]) begin
      wire_rate[p]   = RATE_25G;
      wire_end_ps[p] = 0;
      wire_bytes[p]  = 0;
      xoff_timer[p]  = 0;
      for (int c = 0; c < CLASSES; c++) pause_timer[p][c] = 0;
    end
  end

  task automatic configure(input logic [PORTS_MAX-1:0] xoff_ports,
                           input logic [PORTS_MAX-1:0][CLASSES-1:0] pause_classes,
                           input int unsigned high_min, input int unsigned high_max,
                           input int unsigned low_min, input int unsigned low_max);
    xoff_enable = xoff_ports;
    pause_enable = pause_classes;
    on_min = high_min;
    on_max = high_max;
    off_min = low_min;
    off_max = low_max;
  endtask

  task automatic stop();
    xoff_enable  = '0;
    pause_enable = '0;
  endtask

  function automatic void transmit(input int port, input int length, input longint at_ps);
    longint start;
    start = (wire_end_ps[port] > at_ps) ? wire_end_ps[port] : at_ps;
    wire_end_ps[port] = start +
        longint'(length + WIRE_OVERHEAD_BYTES) * longint'(rate_byte_ps(wire_rate[port]));
    wire_bytes[port] += length;
  endfunction

  function automatic void set_time(input longint at_ps);
    now_ps = at_ps;
  endfunction

  function automatic int unsigned draw(input bit high);
    if (high) return on_min + $urandom % (on_max - on_min + 1);
    return off_min + $urandom % (off_max - off_min + 1);
  endfunction

  // Level toggles
  always @(posedge clk) begin
    for (int p = 0; p < PORTS_MAX; p++) begin
      if (!xoff_enable[p]) xoff_toggle[p] <= 1'b0;
      else if (xoff_timer[p] == 0) begin
        xoff_toggle[p] <= !xoff_toggle[p];
        xoff_timer[p] = draw(!xoff_toggle[p]);
      end else xoff_timer[p]--;
      for (int c = 0; c < CLASSES; c++) begin
        if (!pause_enable[p][c]) pause_toggle[p][c] <= 1'b0;
        else if (pause_timer[p][c] == 0) begin
          pause_toggle[p][c] <= !pause_toggle[p][c];
          pause_timer[p][c] = draw(!pause_toggle[p][c]);
        end else pause_timer[p][c]--;
      end
    end
  end

  // Wire XOFF changes after the edge, like the other levels
  always @(posedge clk)
    for (int p = 0; p < PORTS_MAX; p++)
      xoff_wire[p] <= wire_threshold_ps != 0 && wire_end_ps[p] - now_ps > wire_threshold_ps;

  assign port_xoff = xoff_toggle | xoff_force | xoff_wire;
  assign pfc_pause = pause_toggle | pause_force;

endmodule
