// =============================================================================
// vhq_succ_chk.sv
// Assertions for the head-choice loop and its passes
// =============================================================================

module vhq_succ_chk
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 256
) (
    input logic                      clk,
    input logic                      rst_n,
    // decision register of the port stage, high while it holds a decision
    input logic                      decide_valid,
    input decide_t                   decide,
    // views taken by the class selector
    input logic                      view_valid,
    input logic                      view_ready,
    input sub_event_t                view,
    // group records taken by the port stage
    input logic                      group_valid,
    input logic                      group_ready,
    input group_head_t               group_head,
    // RESELECT records at the port stage's table write, with the lock of
    // their group in that cycle
    input logic                      reselect_write_valid,
    input logic        [GROUP_W-1:0] reselect_write_group,
    input head_t                     reselect_write_head,
    input logic                      reselect_write_locked
);

  localparam int unsigned ROW_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned PASS_W = $clog2(LOOP_PASSES_MAX + 1);

  function automatic logic [ROW_W-1:0] row_of(input logic [GROUP_W-1:0] group);
    return ROW_W'(group);
  endfunction

  function automatic logic same_head(input decide_t a, input head_t b);
    return b.valid && (a.sub == b.sub) && (a.cls == b.cls) && (a.length == b.length) &&
           (a.tier == b.tier);
  endfunction

  function automatic logic same_decision(input decide_t a, input decide_t b);
    return (a.group == b.group) && (a.port == b.port) && (a.sub == b.sub) && (a.cls == b.cls) &&
           (a.length == b.length) && (a.tier == b.tier) && (a.cfg_bank == b.cfg_bank);
  endfunction

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  logic    decide_valid_q;
  decide_t decide_q;
  logic    decide_new;
  logic view_taken;
  logic group_taken;
  logic served_taken;
  logic group_sets_head;
  logic reselect_sets_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid_q <= 1'b0;
      decide_q       <= '0;
    end else begin
      decide_valid_q <= decide_valid;
      decide_q       <= decide;
    end
  end

  // The register is loaded only when empty, so a rise is one decision.
  // Armed commands follow each other without a gap, each of another group.
  assign decide_new = decide_valid && (!decide_valid_q || (decide.group != decide_q.group));
  assign view_taken = view_valid && view_ready && (view.kind == SUB_EV_SERVED);
  assign group_taken = group_valid && group_ready;
  assign served_taken = group_taken && (group_head.kind == GROUP_EV_SERVED);
  assign group_sets_head = group_taken && (group_head.kind != GROUP_EV_RESELECT);
  assign reselect_sets_head = reselect_write_valid && reselect_write_head.valid &&
                              !reselect_write_locked;

  // ---------------------------------------------------------------------------
  // Per-group state
  // ---------------------------------------------------------------------------
  // A loop runs from a decision to its GROUP_EV_SERVED record. A pass runs
  // from a decision to its view, and the oldest two are kept per group.

  logic    [NUM_GROUPS-1:0]                      loop_busy_q;
  logic    [NUM_GROUPS-1:0][         PASS_W-1:0] pass_count_q;
  decide_t [NUM_GROUPS-1:0][LOOP_PASSES_MAX-1:0] pass_decide_q;
  head_t   [NUM_GROUPS-1:0]                      head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_busy_q  <= '0;
      pass_count_q <= '0;
      head_q       <= '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        pass_decide_q[g] <= '0;
      end
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        logic                          push;
        logic                          pop;
        logic    [         PASS_W-1:0] count;
        decide_t [LOOP_PASSES_MAX-1:0] queue;

        push  = decide_new && (row_of(decide.group) == ROW_W'(g));
        pop   = view_taken && (row_of(view.decide.group) == ROW_W'(g)) && (pass_count_q[g] != '0);
        count = pass_count_q[g];
        queue = pass_decide_q[g];

        if (pop) begin
          for (int k = 0; k < LOOP_PASSES_MAX - 1; k++) begin
            queue[k] = queue[k+1];
          end
          count = count - 1'b1;
        end
        if (push && (count < PASS_W'(LOOP_PASSES_MAX))) begin
          queue[count] = decide;
          count        = count + 1'b1;
        end
        pass_count_q[g]  <= count;
        pass_decide_q[g] <= queue;

        if (push) begin
          loop_busy_q[g] <= 1'b1;
        end else if (served_taken && (row_of(group_head.group) == ROW_W'(g))) begin
          loop_busy_q[g] <= 1'b0;
        end

        if (group_sets_head && (row_of(group_head.group) == ROW_W'(g))) begin
          head_q[g] <= group_head.head;
        end else if (reselect_sets_head && (row_of(reselect_write_group) == ROW_W'(g))) begin
          head_q[g] <= reselect_write_head;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loop
  // ---------------------------------------------------------------------------

  group_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_new |-> 32'(decide.group) < 32'(NUM_GROUPS));

  // One loop per group: the group is locked until its record returns
  one_loop_per_group :
  assert property (@(posedge clk) disable iff (!rst_n) decide_new |-> !loop_busy_q[row_of(
      decide.group
  )]);

  served_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n) served_taken |-> loop_busy_q[row_of(
      group_head.group
  )]);

  // The head decided is the head of the group's last SERVED or ACTIVATE
  // record, or of a later RESELECT record written to the table. A group can
  // be decided while its RESELECT record is in the stamp pipeline, and the
  // port stage then drops the record at the write, because the group is
  // locked. Its SERVED record brings the newest head.
  decided_head_returned :
  assert property (@(posedge clk) disable iff (!rst_n) decide_new |-> same_head(
      decide, head_q[row_of(decide.group)]
  ));

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------

  passes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) decide_new |-> pass_count_q[row_of(
      decide.group
  )] < PASS_W'(LOOP_PASSES_MAX));

  view_has_decision :
  assert property (@(posedge clk) disable iff (!rst_n) view_taken |-> pass_count_q[row_of(
      view.decide.group
  )] != '0);

  // Views of one group arrive in decision order
  view_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) view_taken && (pass_count_q[row_of(
      view.decide.group
  )] != '0) |-> same_decision(
      view.decide, pass_decide_q[row_of(view.decide.group)][0]
  ));

endmodule
