// =============================================================================
// vhq_integ_service_chk.sv
// Service bound of one backlogged child of a group
// =============================================================================

module vhq_integ_service_chk
  import vhq_pkg::*;
#(
    parameter int unsigned VISITS_MAX = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    // child under watch, steady after reset
    input logic        [SUB_W-1:0] watch_sub,
    // records taken by the engine
    input logic                    record_in_valid,
    input sub_head_t               record_in,
    // records taken from the engine
    input logic                    record_out_valid,
    input group_head_t             record_out
);

  localparam int unsigned VISIT_W = $clog2(VISITS_MAX + 2);

  logic               watch_filed_q;
  logic               head_valid_q;
  logic [  SUB_W-1:0] head_sub_q;
  logic               new_visit;
  logic               watch_visit;
  logic               watch_waiting;
  logic [VISIT_W-1:0] visits_q;

  // ---------------------------------------------------------------------------
  // Watched child and group head
  // ---------------------------------------------------------------------------
  // The child is filed from an unshaped activation until a served record
  // leaves it without a head. The head is the last one the engine named.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_filed_q <= 1'b0;
    end else if (record_in_valid) begin
      if ((record_in.kind == SUB_EV_ACTIVATE) && (record_in.head.sub == watch_sub) &&
          record_in.head.valid && !record_in.shaped) begin
        watch_filed_q <= 1'b1;
      end else if ((record_in.kind == SUB_EV_SERVED) && (record_in.decide.sub == watch_sub) &&
                   !record_in.head.valid) begin
        watch_filed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_sub_q   <= '0;
    end else if (record_out_valid) begin
      head_valid_q <= record_out.head.valid;
      head_sub_q   <= record_out.head.sub;
    end
  end

  assign new_visit = record_out_valid && record_out.head.valid &&
      !(head_valid_q && (head_sub_q == record_out.head.sub));
  assign watch_visit = new_visit && (record_out.head.sub == watch_sub);
  assign watch_waiting = watch_filed_q && !(head_valid_q && (head_sub_q == watch_sub));

  // ---------------------------------------------------------------------------
  // Visits of other children while the watched child waits
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visits_q <= '0;
    end else if (!watch_waiting || watch_visit) begin
      visits_q <= '0;
    end else if (new_visit && (visits_q <= VISIT_W'(VISITS_MAX))) begin
      visits_q <= visits_q + 1'b1;
    end
  end

  service_bound :
  assert property (@(posedge clk) disable iff (!rst_n) visits_q <= VISIT_W'(VISITS_MAX));

endmodule
