// =============================================================================
// vhq_secded_dec.sv
// Hsiao SECDED syndrome, correction and error flags
// =============================================================================

module vhq_secded_dec
  import vhq_ram_pkg::*;
#(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = secded_check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_in,
    input  logic [CHECK_W-1:0] check_in,
    output logic [ DATA_W-1:0] data_out,
    output logic               corrected,
    output logic               uncorrectable
);

  logic [CHECK_W-1:0] check_expected;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] data_flip;
  logic [CHECK_W-1:0] check_flip;
  logic               syndrome_zero;
  logic               syndrome_known;

  // ---------------------------------------------------------------------------
  // Syndrome
  // ---------------------------------------------------------------------------

  vhq_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data_in),
      .check(check_expected)
  );

  assign syndrome = check_in ^ check_expected;

  // ---------------------------------------------------------------------------
  // Column match
  // ---------------------------------------------------------------------------

  for (genvar column = 0; column < DATA_W; column++) begin : g_data
    localparam logic [CHECK_MAX-1:0] COLUMN = secded_column(CHECK_W, column);
    assign data_flip[column] = (syndrome == COLUMN[CHECK_W-1:0]);
  end

  for (genvar row = 0; row < CHECK_W; row++) begin : g_check
    assign check_flip[row] = (syndrome == CHECK_W'(1 << row));
  end

  // ---------------------------------------------------------------------------
  // Correction and flags
  // ---------------------------------------------------------------------------

  assign data_out       = data_in ^ data_flip;
  assign syndrome_zero  = (syndrome == '0);
  assign syndrome_known = |{data_flip, check_flip};
  assign corrected      = syndrome_known;
  assign uncorrectable  = !syndrome_zero && !syndrome_known;

endmodule
