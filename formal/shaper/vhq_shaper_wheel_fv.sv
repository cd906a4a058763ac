// =============================================================================
// vhq_shaper_wheel_fv.sv
// Formal harness of the timing wheel
// =============================================================================

module vhq_shaper_wheel_fv
  import vhq_pkg::*;
  import vhq_shaper_pkg::*;
#(
    parameter  int unsigned NUM_SUBS   = 2,
    parameter  int unsigned NUM_GROUPS = 1,
    parameter  int unsigned SLOTS      = 2,
    localparam int unsigned ELEMS      = 2 * NUM_SUBS + NUM_GROUPS
) (
    input logic       clk,
    input logic       file_valid,
    input logic [1:0] file_kind,
    input logic       file_node,
    input logic [2:0] file_ahead,
    input logic       file_now,
    input logic       advance
);

  localparam int unsigned SPACING = 6;

  // ---------------------------------------------------------------------------
  // Reset and time of day
  // ---------------------------------------------------------------------------

  logic       rst_n;
  logic [1:0] reset_count_q = '0;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) begin
      reset_count_q <= reset_count_q + 1'b1;
    end
  end

  assign rst_n = reset_count_q == 2'd3;

  // The slot moves on at most once every SPACING cycles, faster than the walk
  // can keep up with five nodes in a slot, so the walk also runs behind.
  logic [DUE_W-1:0] now_slot_q;
  logic [      4:0] slot_age_q;
  logic             step;

  assign step = advance && (slot_age_q >= 5'(SPACING));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_slot_q <= '0;
      slot_age_q <= '0;
    end else if (step) begin
      now_slot_q <= now_slot_q + 1'b1;
      slot_age_q <= '0;
    end else if (slot_age_q != '1) begin
      slot_age_q <= slot_age_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Filings, one every second cycle
  // ---------------------------------------------------------------------------

  logic          filed_last_q;
  logic          file_take;
  wheel_filing_t filing;
  logic          filing_now;
  logic          sub_file_valid;
  logic          group_file_valid;

  assign file_take = file_valid && !filed_last_q && (file_kind != 2'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filed_last_q <= 1'b0;
    end else begin
      filed_last_q <= file_take;
    end
  end

  always_comb begin
    filing             = '0;
    filing.kind        = elem_kind_e'(file_kind);
    filing.node        = SUB_W'(file_node);
    filing.due         = filing_now ? now_slot_q - 1'b1 : now_slot_q + DUE_W'(file_ahead);
    filing.tier        = TIER_COMMITTED;
    filing.later_valid = 1'b0;
  end

  // A committed filing whose tokens are back is due in a slot already passed
  assign filing_now = file_now && (elem_kind_e'(file_kind) == ELEM_SUB_COMMITTED);

  assign sub_file_valid   = file_take && (filing.kind != ELEM_GROUP);
  assign group_file_valid = file_take && (filing.kind == ELEM_GROUP) && (file_node == 1'b0);

  // ---------------------------------------------------------------------------
  // Wheel
  // ---------------------------------------------------------------------------

  logic                     wheel_init_done;
  logic                     file_overrun;
  logic                     return_valid;
  shaper_return_t           return_node;
  logic [        ELEMS-1:0] pending;
  logic [             15:0] filed_count;
  logic [             31:0] returned_count;
  logic [             31:0] refiled_count;
  logic [             31:0] merged_count;
  logic [WHEEL_INDEX_W-1:0] cursor_index;
  logic [        DUE_W-1:0] cursor_lag;
  logic [              1:0] ram_corrected;
  logic [              1:0] ram_uncorrectable;
  logic [        SUB_W+1:0] ram_error_index;

  vhq_shaper_wheel #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS),
      .SLOTS     (SLOTS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .wheel_init_done  (wheel_init_done),
      .now_slot         (now_slot_q),
      .tod_step         (1'b0),
      .sub_file_valid   (sub_file_valid),
      .sub_file         (filing),
      .sub_file_now     (filing_now),
      .group_file_valid (group_file_valid),
      .group_file       (filing),
      .file_stale       (1'b0),
      .file_overrun     (file_overrun),
      .return_valid     (return_valid),
      .return_ready     (1'b1),
      .return_node      (return_node),
      .pending          (pending),
      .filed_count      (filed_count),
      .returned_count   (returned_count),
      .refiled_count    (refiled_count),
      .merged_count     (merged_count),
      .cursor_index     (cursor_index),
      .cursor_lag       (cursor_lag),
      .ram_corrected    (ram_corrected),
      .ram_uncorrectable(ram_uncorrectable),
      .ram_error_index  (ram_error_index)
  );

  // ---------------------------------------------------------------------------
  // Due slot of every node on the wheel
  // ---------------------------------------------------------------------------

  // A filing enters the wheel in the next cycle, and it is kept exactly when
  // its node is not pending in that cycle, so the due slot of the node on the
  // wheel is known here without looking inside.
  logic                        entry_valid_q;
  wheel_filing_t               entry_q;
  logic [$clog2(ELEMS)-1:0]    entry_elem;
  logic [ELEMS-1:0][DUE_W-1:0] due_q;
  logic [$clog2(ELEMS)-1:0]    return_elem;

  function automatic logic [$clog2(ELEMS)-1:0] elem_of(input logic [1:0] kind,
                                                     input logic [SUB_W-1:0] node);
    return $clog2(ELEMS)'(kind) * $clog2(ELEMS)'(NUM_SUBS) + $clog2(ELEMS)'(node);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= sub_file_valid || group_file_valid;
    end
  end

  always_ff @(posedge clk) begin
    entry_q <= filing;
  end

  assign entry_elem  = elem_of(entry_q.kind, entry_q.node);
  assign return_elem = elem_of(return_node.kind, return_node.node);

  always_ff @(posedge clk) begin
    if (entry_valid_q && !pending[entry_elem]) begin
      due_q[entry_elem] <= entry_q.due;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!file_overrun);
      assert ($countones(pending) == int'(filed_count));
      if (return_valid) begin
        assert (pending[return_elem]);
        assert (due_before(due_q[return_elem], now_slot_q));
      end
    end
  end

endmodule
