// =============================================================================
// vhq_port_pass_chk.sv
// Bound on a group's update pass
// =============================================================================

module vhq_port_pass_chk
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_GROUPS    = 256,
    parameter int unsigned NUM_HEAPS     = 8,
    parameter int unsigned PASS_BASE     = 31,
    parameter int unsigned PASS_PER_AHEAD = 7
) (
    input logic                                     clk,
    input logic                                     rst_n,
    // decisions of the port stage
    input logic        [NUM_GROUPS-1:0]             decide_lock,
    input logic                                     serve_valid,
    input logic                                     serve_ready,
    input decide_t                                  serve,
    // served records leaving the class selector's output queue
    input logic                                     csel_leave_valid,
    input logic        [   GROUP_W-1:0]             csel_leave_group,
    input logic                                     csel_leave_unshaped,
    // served records on their way to the group structures
    input logic                                     csel_head_valid,
    input logic                                     csel_head_ready,
    input sub_head_t                                csel_head,
    // group records at the port stage's input buffer and its take
    input logic                                     merge_head_valid,
    input logic                                     merge_head_ready,
    input group_head_t                              merge_head,
    input logic                                     record_start,
    input group_head_t                              record,
    // walk steps that re-enter the DWRR engine's issue, and moves of
    // waiting children into the eligible heap of each heap engine
    input logic                                     walk_issue,
    input logic        [ NUM_HEAPS-1:0]             transfer_issue,
    // conditions of the bound
    input logic                                     move_busy,
    input logic        [NUM_GROUPS-1:0]             quarantine,
    input logic                                     refile_busy,
    input logic                                     view_held
);

  localparam int unsigned TIME_W = 32;
  localparam int unsigned SEGMENTS = 4;

  typedef enum logic [1:0] {
    SEG_SERVE = 2'd0,
    SEG_CSEL  = 2'd1,
    SEG_GROUP = 2'd2,
    SEG_PORT  = 2'd3
  } segment_e;

  function automatic logic [$clog2(NUM_GROUPS)-1:0] row_of(input logic [GROUP_W-1:0] group);
    return $clog2(NUM_GROUPS)'(group);
  endfunction

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  logic serve_taken;
  logic csel_out;
  logic merge_taken;
  logic served_taken;
  logic csel_any;
  logic merge_any;

  assign serve_taken  = serve_valid && serve_ready;
  assign csel_out     = csel_head_valid && csel_head_ready && (csel_head.kind == SUB_EV_SERVED);
  assign merge_taken  = merge_head_valid && merge_head_ready &&
                        (merge_head.kind == GROUP_EV_SERVED);
  assign served_taken = record_start && (record.kind == GROUP_EV_SERVED);
  assign csel_any     = csel_head_valid && csel_head_ready;
  assign merge_any    = merge_head_valid && merge_head_ready;

  // ---------------------------------------------------------------------------
  // Pass state per group
  // ---------------------------------------------------------------------------
  // A pass runs from the decision to the take of its SERVED record, and is
  // held to the bound only when no condition was broken in that time.

  logic [TIME_W-1:0] cycle_q;
  logic [NUM_GROUPS-1:0] pass_open_q;
  logic [NUM_GROUPS-1:0] pass_outside_q;
  logic [NUM_GROUPS-1:0] pass_shaped_q;
  logic [TIME_W-1:0] pass_mark_q[NUM_GROUPS][SEGMENTS];
  logic outside;
  logic [NUM_GROUPS-1:0][TIME_W-1:0] pass_ahead_q;
  logic [TIME_W-1:0] ahead_step;
  logic [TIME_W-1:0] pass_limit;
  logic [TIME_W-1:0] pass_length;
  logic [TIME_W-1:0] port_mark;

  // operations of this cycle, the pass's own records taken off per group
  assign ahead_step = TIME_W'(csel_any) + TIME_W'(merge_any) + TIME_W'(walk_issue) +
                      TIME_W'($countones(transfer_issue));

  assign outside = move_busy || (quarantine != '0) || refile_busy || view_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q        <= '0;
      pass_open_q    <= '0;
      pass_outside_q <= '0;
      pass_shaped_q  <= '0;
      pass_ahead_q   <= '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int s = 0; s < SEGMENTS; s++) pass_mark_q[g][s] <= '0;
      end
    end else begin
      cycle_q <= cycle_q + 1'b1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (decide_lock[g]) begin
          pass_open_q[g]    <= 1'b1;
          pass_outside_q[g] <= outside;
          pass_shaped_q[g]  <= 1'b0;
          pass_mark_q[g][SEG_SERVE] <= cycle_q;
          pass_ahead_q[g] <= '0;
        end else if (pass_open_q[g]) begin
          if (outside) pass_outside_q[g] <= 1'b1;
          pass_ahead_q[g] <= pass_ahead_q[g] + ahead_step -
              TIME_W'(csel_out && (32'(row_of(csel_head.decide.group)) == 32'(g))) -
              TIME_W'(merge_taken && (32'(row_of(merge_head.group)) == 32'(g)));
        end
        if (served_taken && (32'(row_of(record.group)) == 32'(g))) begin
          pass_open_q[g] <= 1'b0;
        end
      end
      if (serve_taken) pass_mark_q[row_of(serve.group)][SEG_CSEL] <= cycle_q;
      if (csel_out) pass_mark_q[row_of(csel_head.decide.group)][SEG_GROUP] <= cycle_q;
      if (merge_taken) pass_mark_q[row_of(merge_head.group)][SEG_PORT] <= cycle_q;
      if (csel_leave_valid && !csel_leave_unshaped) pass_shaped_q[row_of(csel_leave_group)] <= 1'b1;
    end
  end

  // An empty input buffer passes the record to the checks in the cycle it
  // arrives, before its mark is written.
  assign pass_length = cycle_q - pass_mark_q[row_of(record.group)][SEG_SERVE];
  assign pass_limit  = TIME_W'(PASS_BASE) + TIME_W'(PASS_PER_AHEAD) * pass_ahead_q[row_of(record.group)];
  assign port_mark   = (merge_taken && (merge_head.group == record.group)) ? cycle_q :
                       pass_mark_q[row_of(record.group)][SEG_PORT];

  // ---------------------------------------------------------------------------
  // Bound
  // ---------------------------------------------------------------------------

  // The action block runs after the clock edge, so the report takes the
  // sampled values that the check saw rather than those of the next cycle.
  logic [GROUP_W-1:0] report_group;
  logic [ TIME_W-1:0] report_ahead;
  logic [ TIME_W-1:0] report_serve;
  logic [ TIME_W-1:0] report_csel;
  logic [ TIME_W-1:0] report_structure;
  logic [ TIME_W-1:0] report_port;

  assign report_group     = record.group;
  assign report_ahead     = pass_ahead_q[row_of(record.group)];
  assign report_serve     = pass_mark_q[row_of(record.group)][SEG_CSEL] -
                            pass_mark_q[row_of(record.group)][SEG_SERVE];
  assign report_csel      = pass_mark_q[row_of(record.group)][SEG_GROUP] -
                            pass_mark_q[row_of(record.group)][SEG_CSEL];
  assign report_structure = port_mark - pass_mark_q[row_of(record.group)][SEG_GROUP];
  assign report_port      = cycle_q - port_mark;

  pass_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    served_taken && pass_open_q[row_of(record.group)] && !pass_outside_q[row_of(record.group)] &&
    !pass_shaped_q[row_of(record.group)] |-> pass_length <= pass_limit)
  else
    $error(
        "update pass of group %0d took %0d cycles, limit %0d with %0d operations ahead (serve %0d, class selector %0d, group structure %0d, port %0d)",
        $sampled(report_group), $sampled(pass_length), $sampled(pass_limit),
        $sampled(report_ahead), $sampled(report_serve), $sampled(report_csel),
        $sampled(report_structure), $sampled(report_port));

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------

  int unsigned passes_held;
  int unsigned passes_outside;
  int unsigned longest_held;
  int unsigned longest_outside;
  int unsigned longest_group;
  int unsigned longest_ahead;
  int unsigned ahead_worst;
  int unsigned excess_worst;
  int unsigned excess_length;
  int unsigned excess_ahead;
  int unsigned longest_segment[SEGMENTS];
  int unsigned segment_worst[SEGMENTS];

  always_ff @(posedge clk) begin
    if (rst_n && served_taken && pass_open_q[row_of(record.group)]) begin
      if (pass_outside_q[row_of(record.group)] || pass_shaped_q[row_of(record.group)]) begin
        passes_outside <= passes_outside + 1;
        if (pass_length > longest_outside) longest_outside <= pass_length;
      end else begin
        passes_held <= passes_held + 1;
        if (pass_length > longest_held) begin
          longest_held <= pass_length;
          longest_group <= 32'(record.group);
          longest_ahead <= pass_ahead_q[row_of(record.group)];
          longest_segment[SEG_SERVE] <= pass_mark_q[row_of(record.group)][SEG_CSEL] -
                                        pass_mark_q[row_of(record.group)][SEG_SERVE];
          longest_segment[SEG_CSEL] <= pass_mark_q[row_of(record.group)][SEG_GROUP] -
                                       pass_mark_q[row_of(record.group)][SEG_CSEL];
          longest_segment[SEG_GROUP] <= port_mark - pass_mark_q[row_of(record.group)][SEG_GROUP];
          longest_segment[SEG_PORT] <= cycle_q - port_mark;
        end
        if (pass_ahead_q[row_of(record.group)] > ahead_worst) begin
          ahead_worst <= pass_ahead_q[row_of(record.group)];
        end
        if (pass_length > pass_ahead_q[row_of(record.group)] * PASS_PER_AHEAD + excess_worst) begin
          excess_worst  <= pass_length - pass_ahead_q[row_of(record.group)] * PASS_PER_AHEAD;
          excess_length <= pass_length;
          excess_ahead  <= pass_ahead_q[row_of(record.group)];
        end
        for (int s = 0; s < SEGMENTS; s++) begin
          int unsigned span;
          if (s == 32'(SEG_PORT)) span = cycle_q - port_mark;
          else if (s == 32'(SEG_GROUP)) span = port_mark - pass_mark_q[row_of(record.group)][s];
          else span = pass_mark_q[row_of(record.group)][s+1] - pass_mark_q[row_of(record.group)][s];
          if (span > segment_worst[s]) segment_worst[s] <= span;
        end
      end
    end
  end

  final begin
    $display("PASS summary: %0d passes within the conditions, longest %0d cycles (group %0d, %0d ahead)",
             passes_held, longest_held, longest_group, longest_ahead);
    $display("PASS summary: limit %0d + %0d per operation ahead, most ahead %0d, largest base used %0d (%0d cycles, %0d ahead)",
             PASS_BASE, PASS_PER_AHEAD, ahead_worst, excess_worst, excess_length, excess_ahead);
    $display("PASS summary: longest pass split %0d serve, %0d class selector, %0d group structure, %0d port",
             longest_segment[SEG_SERVE], longest_segment[SEG_CSEL], longest_segment[SEG_GROUP],
             longest_segment[SEG_PORT]);
    $display("PASS summary: worst segments %0d serve, %0d class selector, %0d group structure, %0d port",
             segment_worst[SEG_SERVE], segment_worst[SEG_CSEL], segment_worst[SEG_GROUP],
             segment_worst[SEG_PORT]);
    $display("PASS summary: %0d passes outside the conditions, longest %0d cycles", passes_outside,
             longest_outside);
  end

endmodule
