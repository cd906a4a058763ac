// =============================================================================
// vhq_gate_fit_fv.sv
// Formal harness of the gate fit check
// =============================================================================

module vhq_gate_fit_fv
  import vhq_pkg::*;
  import vhq_gate_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         fit_valid,
    input logic                                         fit_port,
    input logic         [     CLASS_W-1:0]              fit_class,
    input logic         [       LEN_W-1:0]              fit_length,
    input rate_e                                        fit_rate,
    input logic         [LATENCY_NS_W-1:0]              fit_latency,
    input logic         [     GTIME_W-1:0]              fit_now,
    input logic         [             1:0]              port_gated,
    input gate_window_t [             1:0][CLASSES-1:0] port_window
);

  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned LATENCY = 6;

  logic                       answer_valid;
  logic                       answer_fit;
  logic                       answer_port;
  logic         [CLASS_W-1:0] answer_class;

  // The harness alone starts from a known value, to hold reset in the
  // first cycle.
  logic                       started_q = 1'b0;
  logic         [LATENCY-1:0] expect_valid_q;
  logic         [LATENCY-1:0] expect_fit_q;

  gate_window_t               window;
  logic         [GTIME_W-1:0] wire_now;
  logic         [GTIME_W-1:0] start_time;
  logic         [GTIME_W-1:0] slack_ns;
  logic         [       63:0] slack_ps;
  logic         [       63:0] wire_ps;
  logic         [       63:0] byte_ps;
  logic                       expect_fit;

  vhq_gate_fit #(
      .NUM_PORTS(NUM_PORTS)
  ) u_fit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .port_gate_fit_valid  (fit_valid),
      .port_gate_fit_port   (fit_port),
      .port_gate_fit_class  (fit_class),
      .port_gate_fit_length (fit_length),
      .port_gate_fit_rate   (fit_rate),
      .port_gate_fit_latency(fit_latency),
      .port_gate_fit_now    (fit_now),
      .gate_port_gated      (port_gated),
      .gate_port_window     (port_window),
      .gate_port_fit_valid  (answer_valid),
      .gate_port_fit        (answer_fit),
      .gate_port_fit_port   (answer_port),
      .gate_port_fit_class  (answer_class)
  );

  // ---------------------------------------------------------------------------
  // Rule, in picoseconds and without clamping
  // ---------------------------------------------------------------------------

  always_comb begin
    unique case (fit_rate)
      RATE_100M: byte_ps = 64'd80000;
      RATE_1G:   byte_ps = 64'd8000;
      RATE_10G:  byte_ps = 64'd800;
      default:   byte_ps = 64'd320;
    endcase
  end

  assign window = port_window[fit_port][fit_class];
  assign wire_now = fit_now + GTIME_W'(fit_latency);
  assign start_time = stamp_before(wire_now, window.open_time) ? window.open_time : wire_now;
  assign slack_ns = window.close_time - start_time;
  assign slack_ps = 64'(slack_ns) * 64'd1000;
  assign wire_ps = (64'(fit_length) + 64'(WIRE_OVERHEAD_BYTES)) * byte_ps;
  assign expect_fit = !port_gated[fit_port] ||
      (window.valid && !slack_ns[GTIME_W-1] && (wire_ps <= slack_ps));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
      expect_fit_q   <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[LATENCY-2:0], fit_valid};
      expect_fit_q   <= {expect_fit_q[LATENCY-2:0], expect_fit};
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q || !rst_n);
  end

  // Every answer comes six cycles after its request and gives the rule's value
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (answer_valid == expect_valid_q[LATENCY-1]);
      if (answer_valid) begin
        assert (answer_fit == expect_fit_q[LATENCY-1]);
      end
    end
  end

  logic unused_answer;

  assign unused_answer = ^{answer_port, answer_class};

endmodule
