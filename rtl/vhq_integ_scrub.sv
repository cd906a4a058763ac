// =============================================================================
// vhq_integ_scrub.sv
// Scrub reports of every state RAM into records
// =============================================================================

module vhq_integ_scrub
  import vhq_pkg::*;
  import vhq_ram_pkg::*;
  import vhq_integ_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // reports, one per scrubbed RAM
    input  scrub_report_t [SCRUB_RAMS-1:0] ram_scrub,
    // records to the unit's record path
    output logic                           scrub_rec_valid,
    output err_rec_t                       scrub_rec,
    input  logic                           scrub_rec_taken,
    // status
    output logic                           scrub_dropped
);

  localparam int unsigned SWEEP_W = $clog2(SCRUB_RAMS);
  localparam int unsigned GAP_W = $clog2(SCRUB_RECORD_GAP);
  localparam logic [SWEEP_W-1:0] LAST_SWEEP = SWEEP_W'(SCRUB_RAMS - 1);

  typedef enum logic [1:0] {
    FOUND_CORRECTED = 2'd0,
    FOUND_LOST      = 2'd1,
    FOUND_REPAIRED  = 2'd2
  } found_e;

  // ---------------------------------------------------------------------------
  // Pending finding per RAM
  // ---------------------------------------------------------------------------

  logic     [SCRUB_RAMS-1:0]              report_flagged;
  logic     [SCRUB_RAMS-1:0]              pending_valid_q;
  found_e   [SCRUB_RAMS-1:0]              pending_found_q;
  logic     [SCRUB_RAMS-1:0][QUEUE_W-1:0] pending_row_q;
  logic     [SCRUB_RAMS-1:0]              pending_take;
  logic     [   SWEEP_W-1:0]              place_q;
  logic                                   place_pick;
  logic                                   out_valid_q;
  err_rec_t                               out_rec_q;
  logic     [     GAP_W-1:0]              gap_q;

  for (genvar ram = 0; ram < SCRUB_RAMS; ram++) begin : g_pending
    assign report_flagged[ram] = ram_scrub[ram].corrected || ram_scrub[ram].uncorrectable;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_valid_q[ram] <= 1'b0;
        pending_found_q[ram] <= FOUND_CORRECTED;
        pending_row_q[ram]   <= '0;
      end else if (report_flagged[ram] && (!pending_valid_q[ram] || pending_take[ram])) begin
        pending_valid_q[ram] <= 1'b1;
        pending_found_q[ram] <= !ram_scrub[ram].uncorrectable ? FOUND_CORRECTED :
            ram_scrub[ram].corrected ? FOUND_REPAIRED : FOUND_LOST;
        pending_row_q[ram] <= ram_scrub[ram].row[QUEUE_W-1:0];
      end else if (pending_take[ram]) begin
        pending_valid_q[ram] <= 1'b0;
      end
    end

    // passes are timed by the testbench at the wrappers
    logic unused_report;
    assign unused_report = ^{ram_scrub[ram].pass_done, ram_scrub[ram].row[SCRUB_ROW_W-1:QUEUE_W]};
  end

  // A finding that meets a full pending register is dropped and counted, and the next pass
  // finds the row again. The count is registered to keep the sweep decode off
  // the RECORDS_LOST adder.
  logic dropped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
    end else begin
      dropped_q <= |(report_flagged & pending_valid_q & ~pending_take);
    end
  end

  assign scrub_dropped = dropped_q;

  // ---------------------------------------------------------------------------
  // Place sweep
  // ---------------------------------------------------------------------------
  // The sweep visits one place per cycle while no record waits and the gap
  // after the last record has run out. The gap keeps the unit's holding
  // register in the error log from being overrun by scrub records.

  assign place_pick = pending_valid_q[place_q] && !out_valid_q && (gap_q == '0);

  always_comb begin
    pending_take = '0;
    pending_take[place_q] = place_pick;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_q <= '0;
    end else if (!out_valid_q && (gap_q == '0)) begin
      place_q <= (place_q == LAST_SWEEP) ? '0 : place_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Record
  // ---------------------------------------------------------------------------

  function automatic err_rec_t make_record(input int unsigned ram, input found_e found,
                                           input logic [QUEUE_W-1:0] row);
    err_rec_t rec;
    rec.source = SCRUB_ORIGIN[ram].source;
    rec.ram    = SCRUB_ORIGIN[ram].ram;
    unique case (found)
      FOUND_LOST:     rec.cause = ERR_RAM_UNCORRECTED;
      FOUND_REPAIRED: rec.cause = ERR_RAM_REPAIRED;
      default:        rec.cause = ERR_RAM_CORRECTED;
    endcase
    unique case (SCRUB_ORIGIN[ram].index)
      SCRUB_INDEX_ENGINE: rec.index = {SCRUB_ORIGIN[ram].engine, row[QUEUE_W-4:0]};
      SCRUB_INDEX_CLASS:  rec.index = {row[QUEUE_W-4:0], SCRUB_ORIGIN[ram].engine};
      default:            rec.index = row;
    endcase
    return rec;
  endfunction

  err_rec_t place_rec;

  always_comb begin
    place_rec = '0;
    for (int ram = 0; ram < SCRUB_RAMS; ram++) begin
      if (place_q == SWEEP_W'(ram)) begin
        place_rec = make_record(ram, pending_found_q[ram], pending_row_q[ram]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_rec_q   <= '0;
      gap_q       <= '0;
    end else begin
      if (place_pick) begin
        out_valid_q <= 1'b1;
        out_rec_q   <= place_rec;
      end else if (scrub_rec_taken) begin
        out_valid_q <= 1'b0;
      end
      if (out_valid_q && scrub_rec_taken) begin
        gap_q <= '1;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  assign scrub_rec_valid = out_valid_q;
  assign scrub_rec       = out_rec_q;

endmodule
