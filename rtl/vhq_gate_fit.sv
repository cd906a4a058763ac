// =============================================================================
// vhq_gate_fit.sv
// Pipelined wire-occupancy fit check
// =============================================================================

module vhq_gate_fit
  import vhq_pkg::*;
  import vhq_gate_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 16,
    localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // request
    input  logic                                         port_gate_fit_valid,
    input  logic         [  PORT_IDX_W-1:0]              port_gate_fit_port,
    input  logic         [     CLASS_W-1:0]              port_gate_fit_class,
    input  logic         [       LEN_W-1:0]              port_gate_fit_length,
    input  rate_e                                        port_gate_fit_rate,
    input  logic         [LATENCY_NS_W-1:0]              port_gate_fit_latency,
    input  logic         [     GTIME_W-1:0]              port_gate_fit_now,
    // windows
    input  logic         [   NUM_PORTS-1:0]              gate_port_gated,
    input  gate_window_t [   NUM_PORTS-1:0][CLASSES-1:0] gate_port_window,
    // answer
    output logic                                         gate_port_fit_valid,
    output logic                                         gate_port_fit,
    output logic         [  PORT_IDX_W-1:0]              gate_port_fit_port,
    output logic         [     CLASS_W-1:0]              gate_port_fit_class
);

  localparam int unsigned WIRE_BYTES_W = LEN_W + 1;
  localparam int unsigned ODD_W = 10;
  localparam int unsigned HALF_ODD = ODD_W / 2;
  localparam int unsigned PART_W = WIRE_BYTES_W + HALF_ODD;
  localparam int unsigned PRODUCT_W = WIRE_BYTES_W + ODD_W;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned SLACK_W = 21;
  localparam int unsigned PS_W = 32;

  // ---------------------------------------------------------------------------
  // Stage types
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                    valid;
    logic [PORT_IDX_W-1:0]   port;
    logic [CLASS_W-1:0]      cls;
    logic                    gated;
    gate_window_t            window;
    logic [GTIME_W-1:0]      wire_now;
    logic [WIRE_BYTES_W-1:0] wire_bytes;
    logic [ODD_W-1:0]        odd;
    logic [SHIFT_W-1:0]      shift;
  } fit_a_t;

  typedef struct packed {
    logic                  valid;
    logic [PORT_IDX_W-1:0] port;
    logic [CLASS_W-1:0]    cls;
    logic                  gated;
    logic                  window_valid;
    logic [GTIME_W-1:0]    close_time;
    logic [GTIME_W-1:0]    start_time;
    logic [PART_W-1:0]     part_lo;
    logic [PART_W-1:0]     part_hi;
    logic [SHIFT_W-1:0]    shift;
  } fit_b_t;

  typedef struct packed {
    logic                  valid;
    logic [PORT_IDX_W-1:0] port;
    logic [CLASS_W-1:0]    cls;
    logic                  gated;
    logic                  window_valid;
    logic [GTIME_W-1:0]    slack_ns;
    logic [PRODUCT_W-1:0]  wire_product;
    logic [SHIFT_W-1:0]    shift;
  } fit_c_t;

  typedef struct packed {
    logic                  valid;
    logic [PORT_IDX_W-1:0] port;
    logic [CLASS_W-1:0]    cls;
    logic                  gated;
    logic                  usable;
    logic [SLACK_W-1:0]    slack_ns;
    logic [PS_W-1:0]       wire_ps;
  } fit_d_t;

  typedef struct packed {
    logic                  valid;
    logic [PORT_IDX_W-1:0] port;
    logic [CLASS_W-1:0]    cls;
    logic                  gated;
    logic                  usable;
    logic [PS_W-1:0]       slack_scaled;
    logic [PS_W-1:0]       wire_scaled;
  } fit_e_t;

  fit_a_t                            fit_a_q;
  fit_b_t                            fit_b_q;
  fit_c_t                            fit_c_q;
  fit_d_t                            fit_d_q;
  fit_e_t                            fit_e_q;
  logic   [               ODD_W-1:0] rate_odd;
  logic   [             SHIFT_W-1:0] rate_shift;
  logic   [           PRODUCT_W-1:0] product_high;
  logic   [           PRODUCT_W-1:0] product_sum;
  logic   [                PS_W-1:0] slack_wide;
  logic   [                PS_W-1:0] slack_by_1024;
  logic   [                PS_W-1:0] slack_by_16;
  logic   [                PS_W-1:0] slack_by_8;
  logic   [                PS_W-1:0] wire_ps;
  logic                              slack_negative;
  logic                              slack_large;
  logic   [          LATENCY_NS_W:0] wire_now_lo;
  (* keep *)
  logic   [GTIME_W-LATENCY_NS_W-1:0] wire_now_hi_carry;

  // ---------------------------------------------------------------------------
  // Byte time as odd factor and shift
  // ---------------------------------------------------------------------------

  // 80,000, 8,000, 800 and 320 ps per byte
  always_comb begin
    unique case (port_gate_fit_rate)
      RATE_100M: begin
        rate_odd   = ODD_W'(625);
        rate_shift = SHIFT_W'(7);
      end
      RATE_1G: begin
        rate_odd   = ODD_W'(125);
        rate_shift = SHIFT_W'(6);
      end
      RATE_10G: begin
        rate_odd   = ODD_W'(25);
        rate_shift = SHIFT_W'(5);
      end
      default: begin
        rate_odd   = ODD_W'(5);
        rate_shift = SHIFT_W'(6);
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Stage A: window, wire time of day, frame bytes on the wire
  // ---------------------------------------------------------------------------

  // The time of day comes from a port late in the cycle, so the latency is
  // added to its low bits only and the high bits take a kept increment chosen
  // by the carry, instead of one 32-bit carry chain.
  assign wire_now_lo = {1'b0, port_gate_fit_now[LATENCY_NS_W-1:0]} + {1'b0, port_gate_fit_latency};
  assign wire_now_hi_carry = port_gate_fit_now[GTIME_W-1:LATENCY_NS_W] + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_a_q <= '0;
    end else begin
      fit_a_q.valid <= port_gate_fit_valid;
      if (port_gate_fit_valid) begin
        fit_a_q.port <= port_gate_fit_port;
        fit_a_q.cls <= port_gate_fit_class;
        fit_a_q.gated <= gate_port_gated[port_gate_fit_port];
        fit_a_q.window <= gate_port_window[port_gate_fit_port][port_gate_fit_class];
        fit_a_q.wire_now <= {
          wire_now_lo[LATENCY_NS_W] ? wire_now_hi_carry : port_gate_fit_now[GTIME_W-1:LATENCY_NS_W],
          wire_now_lo[LATENCY_NS_W-1:0]
        };
        fit_a_q.wire_bytes <= WIRE_BYTES_W'(port_gate_fit_length) + WIRE_BYTES_W'(WIRE_OVERHEAD_BYTES);
        fit_a_q.odd <= rate_odd;
        fit_a_q.shift <= rate_shift;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: frame start in the window, partial products
  // ---------------------------------------------------------------------------

  // A frame asked about before its window opens starts at the opening.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_b_q <= '0;
    end else begin
      fit_b_q.valid <= fit_a_q.valid;
      if (fit_a_q.valid) begin
        fit_b_q.port <= fit_a_q.port;
        fit_b_q.cls <= fit_a_q.cls;
        fit_b_q.gated <= fit_a_q.gated;
        fit_b_q.window_valid <= fit_a_q.window.valid;
        fit_b_q.close_time <= fit_a_q.window.close_time;
        fit_b_q.start_time <= stamp_before(
            fit_a_q.wire_now, fit_a_q.window.open_time
        ) ? fit_a_q.window.open_time : fit_a_q.wire_now;
        fit_b_q.part_lo <= PART_W'(fit_a_q.wire_bytes * fit_a_q.odd[HALF_ODD-1:0]);
        fit_b_q.part_hi <= PART_W'(fit_a_q.wire_bytes * fit_a_q.odd[ODD_W-1:HALF_ODD]);
        fit_b_q.shift <= fit_a_q.shift;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: time left in the window, product
  // ---------------------------------------------------------------------------

  assign product_high = PRODUCT_W'(fit_b_q.part_hi) << HALF_ODD;
  assign product_sum  = PRODUCT_W'(fit_b_q.part_lo) + product_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_c_q <= '0;
    end else begin
      fit_c_q.valid <= fit_b_q.valid;
      if (fit_b_q.valid) begin
        fit_c_q.port         <= fit_b_q.port;
        fit_c_q.cls          <= fit_b_q.cls;
        fit_c_q.gated        <= fit_b_q.gated;
        fit_c_q.window_valid <= fit_b_q.window_valid;
        fit_c_q.slack_ns     <= fit_b_q.close_time - fit_b_q.start_time;
        fit_c_q.wire_product <= product_sum;
        fit_c_q.shift        <= fit_b_q.shift;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage D: slack clamped, wire time in ps
  // ---------------------------------------------------------------------------

  // Slack above 2^21 ns is clamped, which is beyond any frame at 100 Mb/s.
  assign slack_negative = fit_c_q.slack_ns[GTIME_W-1];
  assign wire_ps        = PS_W'(fit_c_q.wire_product) << fit_c_q.shift;
  assign slack_large    = |fit_c_q.slack_ns[GTIME_W-2:SLACK_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_d_q <= '0;
    end else begin
      fit_d_q.valid <= fit_c_q.valid;
      if (fit_c_q.valid) begin
        fit_d_q.port     <= fit_c_q.port;
        fit_d_q.cls      <= fit_c_q.cls;
        fit_d_q.gated    <= fit_c_q.gated;
        fit_d_q.usable   <= fit_c_q.window_valid && !slack_negative;
        fit_d_q.slack_ns <= slack_large ? '1 : fit_c_q.slack_ns[SLACK_W-1:0];
        fit_d_q.wire_ps  <= wire_ps;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage E: slack x 1000 against the wire time
  // ---------------------------------------------------------------------------

  // slack x 1000 >= wire is compared as slack x 1008 >= slack x 8 + wire, so
  // each side is one adder.
  assign slack_wide    = PS_W'(fit_d_q.slack_ns);
  assign slack_by_1024 = slack_wide << 10;
  assign slack_by_16   = slack_wide << 4;
  assign slack_by_8    = slack_wide << 3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_e_q <= '0;
    end else begin
      fit_e_q.valid <= fit_d_q.valid;
      if (fit_d_q.valid) begin
        fit_e_q.port         <= fit_d_q.port;
        fit_e_q.cls          <= fit_d_q.cls;
        fit_e_q.gated        <= fit_d_q.gated;
        fit_e_q.usable       <= fit_d_q.usable;
        fit_e_q.slack_scaled <= slack_by_1024 - slack_by_16;
        fit_e_q.wire_scaled  <= slack_by_8 + fit_d_q.wire_ps;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_port_fit_valid <= 1'b0;
      gate_port_fit       <= 1'b0;
      gate_port_fit_port  <= '0;
      gate_port_fit_class <= '0;
    end else begin
      gate_port_fit_valid <= fit_e_q.valid;
      if (fit_e_q.valid) begin
        gate_port_fit       <= !fit_e_q.gated ||
            (fit_e_q.usable && (fit_e_q.slack_scaled >= fit_e_q.wire_scaled));
        gate_port_fit_port <= fit_e_q.port;
        gate_port_fit_class <= fit_e_q.cls;
      end
    end
  end

endmodule
