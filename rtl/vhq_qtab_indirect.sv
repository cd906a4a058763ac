// =============================================================================
// vhq_qtab_indirect.sv
// Indirect reads of the queue-table tables
// =============================================================================

module vhq_qtab_indirect
  import vhq_pkg::*;
#(
    parameter  int unsigned NUM_SUBS = 2048,
    parameter  int unsigned ROW_W    = 11,
    parameter  int unsigned BL_ROWS  = 256,
    parameter  int unsigned BL_ROW_W = 8
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    store_init_done,
    // request
    input  logic                                    csr_qtab_ind_valid,
    input  ind_req_t                                csr_qtab_ind,
    // table read in an event slot
    output logic                                    pending,
    output table_e                                  pending_table,
    output logic           [             ROW_W-1:0] pending_row,
    output logic           [          BL_ROW_W-1:0] pending_backlog_row,
    input  logic                                    grant,
    input  logic                                    read_done,
    input  table_e                                  read_table,
    input  queue_counts_t  [           CLASSES-1:0] read_counts,
    input  head_slot_t     [CLASSES*HEAD_SLOTS-1:0] read_head,
    input  logic           [           CLASSES-1:0] read_backlog,
    // tracker entry
    output logic           [   TRACKER_ENTRIES-1:0] tracker_select,
    input  tracker_entry_t                          tracker_entry,
    // response
    output logic                                    qtab_csr_ind_valid,
    output ind_rsp_t                                qtab_csr_ind
);

  logic                           pending_q;
  table_e                         table_q;
  logic     [          ROW_W-1:0] row_q;
  logic                           quick_q;
  logic                           refused_q;
  logic                           request_bad;
  logic                           ram_table;
  logic     [TRACKER_ENTRIES-1:0] select_q;
  logic                           response_valid_q;
  ind_rsp_t                       response_q;

  // write data, refused
  logic                           unused_data;

  // ---------------------------------------------------------------------------
  // Request check
  // ---------------------------------------------------------------------------

  always_comb begin
    ram_table   = 1'b0;
    request_bad = 1'b1;
    unique case (csr_qtab_ind.table_id)
      TBL_COUNTS, TBL_HEAD_CACHE: begin
        ram_table   = 1'b1;
        request_bad = (32'(csr_qtab_ind.row) >= NUM_SUBS);
      end
      TBL_BACKLOG: begin
        ram_table   = 1'b1;
        request_bad = (32'(csr_qtab_ind.row) >= BL_ROWS);
      end
      TBL_TRACKER: begin
        request_bad = (32'(csr_qtab_ind.row) >= TRACKER_ENTRIES);
      end
      default: begin
        request_bad = 1'b1;
      end
    endcase
    if (csr_qtab_ind.write || !store_init_done) begin
      request_bad = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      quick_q   <= 1'b0;
    end else begin
      quick_q <= csr_qtab_ind_valid && (request_bad || !ram_table);
      if (csr_qtab_ind_valid && !request_bad && ram_table) begin
        pending_q <= 1'b1;
      end else if (grant) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (csr_qtab_ind_valid) begin
      table_q   <= csr_qtab_ind.table_id;
      row_q     <= ROW_W'(csr_qtab_ind.row);
      refused_q <= request_bad;
      for (int entry = 0; entry < TRACKER_ENTRIES; entry++) begin
        select_q[entry] <= (csr_qtab_ind.row == IND_ROW_W'(entry));
      end
    end
  end

  assign unused_data         = ^csr_qtab_ind.data;

  assign pending             = pending_q;
  assign pending_table       = table_q;
  assign pending_row         = row_q;
  assign pending_backlog_row = BL_ROW_W'(row_q);
  assign tracker_select      = select_q;

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= quick_q || read_done;
    end
  end

  always_ff @(posedge clk) begin
    if (quick_q) begin
      response_q.error <= refused_q;
      response_q.data  <= refused_q ? '0 : IND_DATA_W'(tracker_entry);
    end else if (read_done) begin
      response_q.error <= 1'b0;
      unique case (read_table)
        TBL_COUNTS:     response_q.data <= IND_DATA_W'(read_counts);
        TBL_HEAD_CACHE: response_q.data <= IND_DATA_W'(read_head);
        default:        response_q.data <= IND_DATA_W'(read_backlog);
      endcase
    end
  end

  assign qtab_csr_ind_valid = response_valid_q;
  assign qtab_csr_ind       = response_q;

endmodule
