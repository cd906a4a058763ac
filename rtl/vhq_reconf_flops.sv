// =============================================================================
// vhq_reconf_flops.sv
// Two configuration banks of one flop table
// =============================================================================

module vhq_reconf_flops #(
    parameter  int unsigned ROWS  = 16,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // rows of both banks
    output logic [      1:0][ROWS-1:0][WIDTH-1:0] row_data,
    output logic [      1:0][ROWS-1:0]            row_lost,
    // one-row write
    input  logic                                  wr_en,
    input  logic                                  wr_bank,
    input  logic [ROW_W-1:0]                      wr_row,
    input  logic [WIDTH-1:0]                      wr_data,
    // whole-bank copy, lost rows are left alone
    input  logic                                  copy_en,
    input  logic                                  copy_src_bank,
    // first repair of the cycle
    output logic                                  repair_valid,
    output logic                                  repair_bank,
    output logic [ROW_W-1:0]                      repair_row
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned COPIES = 2;

  typedef struct packed {
    logic [WIDTH-1:0] data;
    logic             parity;
  } word_t;

  // ---------------------------------------------------------------------------
  // Storage and check
  // ---------------------------------------------------------------------------

  word_t [BANKS-1:0][COPIES-1:0][ROWS-1:0] word_q;
  logic  [BANKS-1:0][COPIES-1:0][ROWS-1:0] word_ok;
  logic  [BANKS-1:0][COPIES-1:0][ROWS-1:0] word_repair;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int copy = 0; copy < COPIES; copy++) begin
          word_ok[bank][copy][row] = !(^word_q[bank][copy][row]);
        end
        for (int copy = 0; copy < COPIES; copy++) begin
          word_repair[bank][copy][row] = !word_ok[bank][copy][row] && word_ok[bank][1-copy][row];
        end
        row_lost[bank][row] = !word_ok[bank][0][row] && !word_ok[bank][1][row];
        row_data[bank][row] = word_ok[bank][0][row] ?
            word_q[bank][0][row].data : word_q[bank][1][row].data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  // A write or copy lands in both copies of a row. Otherwise a copy that fails
  // its parity is reloaded from the other copy of the same bank.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int copy = 0; copy < COPIES; copy++) begin
          for (int row = 0; row < ROWS; row++) begin
            word_q[bank][copy][row] <= '0;
          end
        end
      end
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int row = 0; row < ROWS; row++) begin
          for (int copy = 0; copy < COPIES; copy++) begin
            if (wr_en && (wr_bank == bank[0]) && (wr_row == ROW_W'(row))) begin
              word_q[bank][copy][row].data   <= wr_data;
              word_q[bank][copy][row].parity <= ^wr_data;
            end else if (copy_en && (copy_src_bank != bank[0]) && !row_lost[1-bank][row]) begin
              word_q[bank][copy][row].data   <= row_data[1-bank][row];
              word_q[bank][copy][row].parity <= ^row_data[1-bank][row];
            end else if (word_repair[bank][copy][row]) begin
              word_q[bank][copy][row] <= word_q[bank][1-copy][row];
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Repair report
  // ---------------------------------------------------------------------------

  always_comb begin
    repair_valid = 1'b0;
    repair_bank  = 1'b0;
    repair_row   = '0;
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      for (int row = ROWS - 1; row >= 0; row--) begin
        if (word_repair[bank][0][row] || word_repair[bank][1][row]) begin
          repair_valid = 1'b1;
          repair_bank  = bank[0];
          repair_row   = ROW_W'(row);
        end
      end
    end
  end

endmodule
