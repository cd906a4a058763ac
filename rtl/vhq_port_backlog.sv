// =============================================================================
// vhq_port_backlog.sv
// Per-group class backlog counts
// =============================================================================

module vhq_port_backlog
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 256
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               csel_port_backlog_valid,
    input  logic [   GROUP_W-1:0]              csel_port_backlog_group,
    input  logic [   CLASS_W-1:0]              csel_port_backlog_cls,
    input  logic                               csel_port_backlog_up,
    output logic [NUM_GROUPS-1:0][CLASSES-1:0] backlog_group_mask,
    output logic                               backlog_error,
    output logic [   GROUP_W-1:0]              backlog_error_group,
    output logic                               backlog_in_range
);

  localparam int unsigned ROW_W = $clog2(NUM_GROUPS);
  localparam int unsigned COUNT_W = SUB_W + 1;

  logic [NUM_GROUPS-1:0][CLASSES-1:0][COUNT_W-1:0] count_q;
  logic [   COUNT_W-1:0]                           count_read;
  logic [   COUNT_W-1:0]                           count_step;
  logic                                            count_forward;
  logic                                            event_valid_q;
  logic [   GROUP_W-1:0]                           event_group_q;
  logic [   CLASS_W-1:0]                           event_cls_q;
  logic                                            event_up_q;
  logic [   COUNT_W-1:0]                           event_count_q;

  // ---------------------------------------------------------------------------
  // Count read on entry
  // ---------------------------------------------------------------------------
  // The count is read with the change as it enters, so the next stage holds
  // only the step and the write. A change to the count being written in the
  // same cycle takes the written value.

  assign count_read = count_q[ROW_W'(csel_port_backlog_group)][csel_port_backlog_cls];
  assign count_forward = event_valid_q && !backlog_error &&
                         (event_group_q == csel_port_backlog_group) &&
                         (event_cls_q == csel_port_backlog_cls);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_group_q <= '0;
      event_cls_q   <= '0;
      event_up_q    <= 1'b0;
      event_count_q <= '0;
    end else begin
      event_valid_q <= csel_port_backlog_valid;
      if (csel_port_backlog_valid) begin
        event_group_q <= csel_port_backlog_group;
        event_cls_q   <= csel_port_backlog_cls;
        event_up_q    <= csel_port_backlog_up;
        event_count_q <= count_forward ? count_step : count_read;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step and write
  // ---------------------------------------------------------------------------

  assign backlog_in_range = 32'(event_group_q) < 32'(NUM_GROUPS);
  assign backlog_error_group = event_group_q;
  assign count_step = event_up_q ? event_count_q + 1'b1 : event_count_q - 1'b1;

  // A count that would wrap is left as it is and reported
  assign backlog_error = event_valid_q &&
                         (!backlog_in_range ||
                          (event_up_q && (event_count_q == '1)) ||
                          (!event_up_q && (event_count_q == '0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        count_q[g] <= '0;
      end
    end else if (event_valid_q && !backlog_error) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (event_group_q == GROUP_W'(g)) begin
          count_q[g][event_cls_q] <= count_step;
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < CLASSES; c++) begin
        backlog_group_mask[g][c] = count_q[g][c] != '0;
      end
    end
  end

endmodule
