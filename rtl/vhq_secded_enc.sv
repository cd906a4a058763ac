// =============================================================================
// vhq_secded_enc.sv
// Hsiao SECDED check bit generator
// =============================================================================

module vhq_secded_enc
  import vhq_ram_pkg::*;
#(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = secded_check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    output logic [CHECK_W-1:0] check
);

  // ---------------------------------------------------------------------------
  // Parity rows
  // ---------------------------------------------------------------------------

  for (genvar row = 0; row < CHECK_W; row++) begin : g_row
    logic [DATA_W-1:0] row_mask;

    for (genvar column = 0; column < DATA_W; column++) begin : g_column
      localparam logic [CHECK_MAX-1:0] COLUMN = secded_column(CHECK_W, column);
      assign row_mask[column] = COLUMN[row];
    end

    assign check[row] = ^(data & row_mask);
  end

endmodule
