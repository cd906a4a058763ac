// =============================================================================
// vhq_reconf_ram.sv
// Two configuration banks of one RAM table
// =============================================================================

module vhq_reconf_ram #(
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    output logic                                    init_done,
    // unit read port, highest priority
    input  logic                                    unit_rd_en,
    input  logic                                    unit_rd_bank,
    input  logic                       [ADDR_W-1:0] unit_rd_addr,
    output logic                       [ WIDTH-1:0] unit_rd_data,
    // indirect read
    input  logic                                    ind_rd_en,
    input  logic                                    ind_rd_bank,
    input  logic                       [ADDR_W-1:0] ind_rd_addr,
    output logic                                    ind_rd_grant,
    output logic                                    ind_rd_valid,
    output logic                       [ WIDTH-1:0] ind_rd_data,
    output logic                                    ind_rd_uncorrectable,
    // migration read
    input  logic                                    aux_rd_en,
    input  logic                                    aux_rd_bank,
    input  logic                       [ADDR_W-1:0] aux_rd_addr,
    output logic                                    aux_rd_grant,
    output logic                                    aux_rd_valid,
    output logic                       [ WIDTH-1:0] aux_rd_data,
    // sequencer read, lowest priority
    input  logic                                    seq_rd_en,
    input  logic                                    seq_rd_bank,
    input  logic                       [ADDR_W-1:0] seq_rd_addr,
    output logic                                    seq_rd_grant,
    output logic                                    seq_rd_valid,
    output logic                       [ADDR_W-1:0] seq_rd_row,
    output logic                       [ WIDTH-1:0] seq_rd_data,
    output logic                                    seq_rd_uncorrectable,
    // the other bank's row, read beside the sequencer's when asked
    input  logic                                    seq_rd_pair = 1'b0,
    output logic                       [ WIDTH-1:0] seq_rd_other_data,
    output logic                                    seq_rd_other_uncorrectable,
    // write port
    input  logic                                    wr_en,
    input  logic                                    wr_bank,
    input  logic                       [ADDR_W-1:0] wr_addr,
    input  logic                       [ WIDTH-1:0] wr_data,
    // read errors seen on either bank
    output logic                                    err_valid,
    output logic                                    err_uncorrectable,
    output logic                                    err_bank,
    output logic                       [ADDR_W-1:0] err_row,
    output vhq_ram_pkg::scrub_report_t [       1:0] bank_scrub
);

  localparam int unsigned BANKS = 2;

  // ---------------------------------------------------------------------------
  // Read arbitration
  // ---------------------------------------------------------------------------

  logic [BANKS-1:0]             unit_hit;
  logic [BANKS-1:0]             ind_hit;
  logic [BANKS-1:0]             aux_hit;
  logic [BANKS-1:0]             seq_hit;
  logic [BANKS-1:0]             seq_free;
  logic [BANKS-1:0]             bank_rd_en;
  logic [BANKS-1:0][ADDR_W-1:0] bank_rd_addr;
  logic [BANKS-1:0][ WIDTH-1:0] bank_rd_data;
  logic [BANKS-1:0]             bank_corrected;
  logic [BANKS-1:0]             bank_uncorrectable;
  logic [BANKS-1:0]             bank_init_done;
  logic [BANKS-1:0]             bank_wr_en;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      unit_hit[bank] = unit_rd_en && (unit_rd_bank == bank[0]);
    end
  end

  assign ind_rd_grant = ind_rd_en && !unit_hit[ind_rd_bank];
  assign aux_rd_grant = aux_rd_en && !unit_hit[aux_rd_bank] &&
      !(ind_rd_grant && (ind_rd_bank == aux_rd_bank));
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      seq_free[bank] = !unit_hit[bank] && !(ind_rd_grant && (ind_rd_bank == bank[0])) &&
          !(aux_rd_grant && (aux_rd_bank == bank[0]));
    end
  end

  assign seq_rd_grant = seq_rd_en && seq_free[seq_rd_bank] &&
      (!seq_rd_pair || seq_free[!seq_rd_bank]);

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      ind_hit[bank] = ind_rd_grant && (ind_rd_bank == bank[0]);
      aux_hit[bank] = aux_rd_grant && (aux_rd_bank == bank[0]);
      seq_hit[bank] = seq_rd_grant && ((seq_rd_bank == bank[0]) || seq_rd_pair);
      bank_rd_en[bank] = unit_hit[bank] || ind_hit[bank] || aux_hit[bank] || seq_hit[bank];
      if (unit_hit[bank]) begin
        bank_rd_addr[bank] = unit_rd_addr;
      end else if (ind_hit[bank]) begin
        bank_rd_addr[bank] = ind_rd_addr;
      end else if (aux_hit[bank]) begin
        bank_rd_addr[bank] = aux_rd_addr;
      end else begin
        bank_rd_addr[bank] = seq_rd_addr;
      end
      bank_wr_en[bank] = wr_en && (wr_bank == bank[0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    vhq_ram_1r1w #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .MIRROR(1),
        .SCRUB (1)
    ) u_ram (
        .clk             (clk),
        .rst_n           (rst_n),
        .rd_en           (bank_rd_en[bank]),
        .rd_addr         (bank_rd_addr[bank]),
        .rd_data         (bank_rd_data[bank]),
        .rd_corrected    (bank_corrected[bank]),
        .rd_uncorrectable(bank_uncorrectable[bank]),
        .wr_en           (bank_wr_en[bank]),
        .wr_addr         (wr_addr),
        .wr_data         (wr_data),
        .init_done       (bank_init_done[bank]),
        .scrub_report    (bank_scrub[bank])
    );
  end

  assign init_done = &bank_init_done;

  // ---------------------------------------------------------------------------
  // Read results
  // ---------------------------------------------------------------------------

  logic                          unit_bank_q;
  logic                          ind_valid_q;
  logic                          ind_bank_q;
  logic                          aux_valid_q;
  logic                          aux_bank_q;
  logic                          seq_valid_q;
  logic                          seq_bank_q;
  logic [ADDR_W-1:0]             seq_row_q;
  logic [ BANKS-1:0]             bank_valid_q;
  logic [ BANKS-1:0][ADDR_W-1:0] bank_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_bank_q  <= 1'b0;
      ind_valid_q  <= 1'b0;
      ind_bank_q   <= 1'b0;
      aux_valid_q  <= 1'b0;
      aux_bank_q   <= 1'b0;
      seq_valid_q  <= 1'b0;
      seq_bank_q   <= 1'b0;
      seq_row_q    <= '0;
      bank_valid_q <= '0;
      bank_row_q   <= '0;
    end else begin
      ind_valid_q  <= ind_rd_grant;
      aux_valid_q  <= aux_rd_grant;
      seq_valid_q  <= seq_rd_grant;
      bank_valid_q <= bank_rd_en;
      if (unit_rd_en) begin
        unit_bank_q <= unit_rd_bank;
      end
      if (ind_rd_grant) begin
        ind_bank_q <= ind_rd_bank;
      end
      if (aux_rd_grant) begin
        aux_bank_q <= aux_rd_bank;
      end
      if (seq_rd_grant) begin
        seq_bank_q <= seq_rd_bank;
        seq_row_q  <= seq_rd_addr;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_rd_en[bank]) begin
          bank_row_q[bank] <= bank_rd_addr[bank];
        end
      end
    end
  end

  assign unit_rd_data         = bank_rd_data[unit_bank_q];
  assign ind_rd_valid         = ind_valid_q;
  assign aux_rd_valid         = aux_valid_q;
  assign aux_rd_data          = bank_rd_data[aux_bank_q];
  assign seq_rd_valid         = seq_valid_q;
  assign seq_rd_row           = seq_row_q;

  assign ind_rd_data          = bank_rd_data[ind_bank_q];
  assign ind_rd_uncorrectable = bank_uncorrectable[ind_bank_q];
  assign seq_rd_data          = bank_rd_data[seq_bank_q];
  assign seq_rd_uncorrectable = bank_uncorrectable[seq_bank_q];
  assign seq_rd_other_data    = bank_rd_data[!seq_bank_q];
  assign seq_rd_other_uncorrectable = bank_uncorrectable[!seq_bank_q];

  // ---------------------------------------------------------------------------
  // Error report
  // ---------------------------------------------------------------------------

  logic [BANKS-1:0] bank_error;

  assign bank_error = bank_valid_q & (bank_corrected | bank_uncorrectable);

  // Uncorrectable before corrected, then bank 0 first
  assign err_valid = |bank_error;
  assign err_bank = bank_error[1] &&
      (!bank_error[0] || (bank_uncorrectable[1] && !bank_uncorrectable[0]));
  assign err_uncorrectable = bank_uncorrectable[err_bank];
  assign err_row = bank_row_q[err_bank];

endmodule
