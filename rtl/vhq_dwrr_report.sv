// =============================================================================
// vhq_dwrr_report.sv
// Block table reads and RAM error records
// =============================================================================

module vhq_dwrr_report
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
#(
    parameter int unsigned BLOCKS = 1540
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // indirect access (TBL_RING)
    input  logic                                      csr_dwrr_ind_valid,
    input  ind_req_t                                  csr_dwrr_ind,
    output logic                                      dwrr_csr_ind_valid,
    output ind_rsp_t                                  dwrr_csr_ind,
    // bank port sharing
    input  logic                                      block_rd_en,
    output logic                                      ind_pending_q,
    output logic                                      ind_read,
    output logic     [      BLOCK_W-1:0]              ind_block_q,
    // read data and flags
    input  logic     [BLOCK_ENTRIES-1:0][ENTRY_W-1:0] bank_rd_data,
    input  logic     [      BLOCK_W-1:0]              link_rd_data,
    input  logic     [      OWNER_W-1:0]              owner_rd_data,
    input  logic     [      BLOCK_W-1:0]              block_rd_block_q,
    input  logic     [BLOCK_ENTRIES-1:0]              bank_rd_corrected,
    input  logic     [BLOCK_ENTRIES-1:0]              bank_rd_uncorrectable,
    input  logic                                      link_rd_corrected,
    input  logic                                      link_rd_uncorrectable,
    input  logic                                      owner_rd_corrected,
    input  logic                                      owner_rd_uncorrectable,
    input  logic                                      free_rd_corrected,
    input  logic                                      free_rd_uncorrectable,
    input  logic     [      BLOCK_W-1:0]              free_rd_row,
    input  logic                                      group_rd_corrected,
    input  logic                                      group_rd_uncorrectable,
    input  logic     [      BLOCK_W-1:0]              group_rd_row,
    input  logic                                      quanta_rd_corrected,
    input  logic                                      quanta_rd_uncorrectable,
    input  logic     [        SUB_W-1:0]              quanta_rd_row,
    input  logic                                      saved_rd_corrected,
    input  logic                                      saved_rd_uncorrectable,
    input  logic     [        SUB_W-1:0]              saved_rd_row,
    // records that name another subscriber than the head
    input  logic                                      misnamed_valid,
    input  logic     [        SUB_W-1:0]              misnamed_sub,
    // errors
    output logic                                      dwrr_errlog_valid,
    output err_rec_t                                  dwrr_errlog_rec
);

  localparam int unsigned RAMS = 10;

  logic                                  ind_bad_q;
  logic                                  ind_read_q;
  logic                                  ind_reply_bad;
  logic       [   RAMS-1:0]              ram_corrected;
  logic       [   RAMS-1:0]              ram_uncorrectable;
  logic       [   RAMS-1:0][BLOCK_W-1:0] ram_row;
  logic                                  error_found;
  err_cause_e                            error_cause;
  logic       [        3:0]              error_ram;
  logic       [BLOCK_W-1:0]              error_row;
  logic                                  misnamed_pending_q;
  logic       [  SUB_W-1:0]              misnamed_sub_q;
  logic                                  misnamed_sent;
  logic                                  unused_fields;

  // ---------------------------------------------------------------------------
  // Indirect access
  // ---------------------------------------------------------------------------
  // A TBL_RING read borrows the bank port in a cycle without a walk read.
  // Writes, other tables and rows past the last block answer with an error.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_pending_q <= 1'b0;
      ind_bad_q     <= 1'b0;
      ind_block_q   <= '0;
    end else if (csr_dwrr_ind_valid) begin
      ind_pending_q <= 1'b1;
      ind_bad_q     <= (csr_dwrr_ind.table_id != TBL_RING) || csr_dwrr_ind.write
          || (csr_dwrr_ind.row >= IND_ROW_W'(BLOCKS));
      ind_block_q <= BLOCK_W'(csr_dwrr_ind.row);
    end else if (ind_read || ind_reply_bad) begin
      ind_pending_q <= 1'b0;
    end
  end

  assign ind_reply_bad = ind_pending_q && ind_bad_q;
  assign ind_read = ind_pending_q && !ind_bad_q && !block_rd_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_read_q <= 1'b0;
    end else begin
      ind_read_q <= ind_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwrr_csr_ind_valid <= 1'b0;
      dwrr_csr_ind       <= '0;
    end else begin
      dwrr_csr_ind_valid <= ind_read_q || ind_reply_bad;
      if (ind_read_q) begin
        dwrr_csr_ind.error <= 1'b0;
        dwrr_csr_ind.data  <= IND_DATA_W'({owner_rd_data, link_rd_data, bank_rd_data});
      end else if (ind_reply_bad) begin
        dwrr_csr_ind.error <= 1'b1;
        dwrr_csr_ind.data  <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  // One record per cycle. An uncorrectable read is reported ahead of a
  // corrected one, and the lower RAM number goes first.

  always_comb begin
    for (int bank = 0; bank < BLOCK_ENTRIES; bank++) begin
      ram_corrected[RAM_ID_BANK0+bank]     = bank_rd_corrected[bank];
      ram_uncorrectable[RAM_ID_BANK0+bank] = bank_rd_uncorrectable[bank];
    end
    ram_corrected[RAM_ID_LINK]       = link_rd_corrected;
    ram_uncorrectable[RAM_ID_LINK]   = link_rd_uncorrectable;
    ram_corrected[RAM_ID_OWNER]      = owner_rd_corrected;
    ram_uncorrectable[RAM_ID_OWNER]  = owner_rd_uncorrectable;
    ram_corrected[RAM_ID_FREE]       = free_rd_corrected;
    ram_uncorrectable[RAM_ID_FREE]   = free_rd_uncorrectable;
    ram_corrected[RAM_ID_GROUP]      = group_rd_corrected;
    ram_uncorrectable[RAM_ID_GROUP]  = group_rd_uncorrectable;
    ram_corrected[RAM_ID_QUANTA]     = quanta_rd_corrected;
    ram_uncorrectable[RAM_ID_QUANTA] = quanta_rd_uncorrectable;
    ram_corrected[RAM_ID_SAVED]      = saved_rd_corrected;
    ram_uncorrectable[RAM_ID_SAVED]  = saved_rd_uncorrectable;
  end

  always_comb begin
    for (int ram = 0; ram < RAMS; ram++) begin
      ram_row[ram] = block_rd_block_q;
    end
    ram_row[RAM_ID_FREE]   = free_rd_row;
    ram_row[RAM_ID_GROUP]  = group_rd_row;
    ram_row[RAM_ID_QUANTA] = BLOCK_W'(quanta_rd_row);
    ram_row[RAM_ID_SAVED]  = BLOCK_W'(saved_rd_row);
  end

  always_comb begin
    error_found = 1'b0;
    error_cause = ERR_RAM_CORRECTED;
    error_ram   = '0;
    error_row   = '0;
    for (int ram = RAMS - 1; ram >= 0; ram--) begin
      if (ram_corrected[ram]) begin
        error_found = 1'b1;
        error_ram   = 4'(ram);
        error_row   = ram_row[ram];
      end
    end
    for (int ram = RAMS - 1; ram >= 0; ram--) begin
      if (ram_uncorrectable[ram]) begin
        error_found = 1'b1;
        error_cause = ERR_RAM_UNCORRECTED;
        error_ram   = 4'(ram);
        error_row   = ram_row[ram];
      end
    end
  end

  // A dropped record waits for a cycle without a RAM error. One that is
  // dropped while another still waits is merged into it.
  assign misnamed_sent = misnamed_pending_q && !error_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misnamed_pending_q <= 1'b0;
      misnamed_sub_q     <= '0;
    end else begin
      if (misnamed_valid && (!misnamed_pending_q || misnamed_sent)) begin
        misnamed_pending_q <= 1'b1;
        misnamed_sub_q     <= misnamed_sub;
      end else if (misnamed_sent) begin
        misnamed_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwrr_errlog_valid <= 1'b0;
      dwrr_errlog_rec   <= '0;
    end else begin
      dwrr_errlog_valid <= error_found || misnamed_sent;
      if (error_found) begin
        dwrr_errlog_rec.cause  <= error_cause;
        dwrr_errlog_rec.source <= SRC_DWRR;
        dwrr_errlog_rec.ram    <= error_ram;
        dwrr_errlog_rec.index  <= QUEUE_W'(error_row);
      end else if (misnamed_sent) begin
        dwrr_errlog_rec.cause  <= ERR_GROUP_EVENT;
        dwrr_errlog_rec.source <= SRC_DWRR;
        dwrr_errlog_rec.ram    <= '0;
        dwrr_errlog_rec.index  <= QUEUE_W'(misnamed_sub_q);
      end
    end
  end

  assign unused_fields = ^csr_dwrr_ind.data;

endmodule
