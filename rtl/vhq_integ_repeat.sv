// =============================================================================
// vhq_integ_repeat.sv
// Drops repeated uncorrectable records of one RAM row
// =============================================================================

module vhq_integ_repeat
  import vhq_pkg::*;
#(
    parameter int unsigned SPAN = 65536
) (
    input  logic     clk,
    input  logic     rst_n,
    // records of the source
    input  logic     source_valid,
    input  err_rec_t source_rec,
    // a rebuild has ended
    input  logic     rebuild_done,
    // records passed on
    output logic     repeat_valid,
    output err_rec_t repeat_rec
);

  localparam int unsigned AGE_W = $clog2(SPAN);

  logic               held_valid_q;
  logic [        3:0] held_ram_q;
  logic [QUEUE_W-1:0] held_index_q;
  logic [  AGE_W-1:0] held_age_q;
  logic               source_lost;
  logic               drop;

  // ---------------------------------------------------------------------------
  // Repeat filter
  // ---------------------------------------------------------------------------
  // An engine reads a lost row again on every visit until the row is
  // rewritten, which for a group structure is its rebuild. The row is logged
  // once, and again after a rebuild or after SPAN cycles, so a row whose
  // rebuild is not enabled is still seen once per scrub pass.

  assign source_lost = source_valid && (source_rec.cause == ERR_RAM_UNCORRECTED);
  assign drop = source_lost && held_valid_q && (source_rec.ram == held_ram_q) &&
      (source_rec.index == held_index_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      held_ram_q   <= '0;
      held_index_q <= '0;
      held_age_q   <= '0;
    end else if (source_lost && !drop) begin
      held_valid_q <= 1'b1;
      held_ram_q   <= source_rec.ram;
      held_index_q <= source_rec.index;
      held_age_q   <= '0;
    end else if (rebuild_done || (held_age_q == AGE_W'(SPAN - 1))) begin
      held_valid_q <= 1'b0;
      held_age_q   <= '0;
    end else if (held_valid_q) begin
      held_age_q <= held_age_q + 1'b1;
    end
  end

  assign repeat_valid = source_valid && !drop;
  assign repeat_rec   = source_rec;

endmodule
