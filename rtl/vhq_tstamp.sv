// =============================================================================
// vhq_tstamp.sv
// Two-stage finish stamp pipeline
// =============================================================================

module vhq_tstamp
  import vhq_pkg::*;
#(
    parameter int unsigned START_W   = STAMP_W,
    parameter int unsigned LANES     = 1,
    parameter int unsigned PAYLOAD_W = 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic [    LANES-1:0][START_W-1:0] in_start,
    input  logic [    LANES-1:0][  LEN_W-1:0] in_length,
    input  logic [    LANES-1:0][RECIP_W-1:0] in_recip,
    input  logic [PAYLOAD_W-1:0]              in_payload,
    output logic                              out_valid,
    output logic [    LANES-1:0][START_W-1:0] out_start,
    output logic [    LANES-1:0][START_W-1:0] out_finish,
    output logic [PAYLOAD_W-1:0]              out_payload
);

  // The 14x24 product is split into two 14x12 partial products so that each
  // stage holds either a multiplier or one three-input add.
  localparam int unsigned RECIP_LO_W = RECIP_W / 2;
  localparam int unsigned RECIP_HI_W = RECIP_W - RECIP_LO_W;
  localparam int unsigned PART_LO_W = LEN_W + RECIP_LO_W;
  localparam int unsigned PART_HI_W = LEN_W + RECIP_HI_W;

  // ---------------------------------------------------------------------------
  // Stage 1: partial products
  // ---------------------------------------------------------------------------

  logic                                valid_s1;
  logic [    LANES-1:0][  START_W-1:0] start_s1;
  logic [    LANES-1:0][PART_LO_W-1:0] part_lo_s1;
  logic [    LANES-1:0][PART_HI_W-1:0] part_hi_s1;
  logic [PAYLOAD_W-1:0]                payload_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      payload_s1 <= in_payload;
      for (int lane = 0; lane < LANES; lane++) begin
        start_s1[lane] <= in_start[lane];
        part_lo_s1[lane] <= PART_LO_W'(in_length[lane]) *
            PART_LO_W'(in_recip[lane][RECIP_LO_W-1:0]);
        part_hi_s1[lane] <= PART_HI_W'(in_length[lane]) *
            PART_HI_W'(in_recip[lane][RECIP_W-1:RECIP_LO_W]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: scaled sum
  // ---------------------------------------------------------------------------

  // (lo + hi * 2^12) >> 8 equals (lo >> 8) + hi * 2^4 exactly, because the
  // high partial product has no bits below the shift.
  logic [LANES-1:0][START_W-1:0] finish_s1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      finish_s1[lane] = start_s1[lane] +
          START_W'(part_lo_s1[lane] >> RECIP_FRAC_W) +
          (START_W'(part_hi_s1[lane]) << (RECIP_LO_W - RECIP_FRAC_W));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      out_payload <= payload_s1;
      out_start   <= start_s1;
      out_finish  <= finish_s1;
    end
  end

endmodule
