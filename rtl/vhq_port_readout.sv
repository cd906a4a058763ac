// =============================================================================
// vhq_port_readout.sv
// Group state readout for indirect access
// =============================================================================

module vhq_port_readout
  import vhq_pkg::*;
  import vhq_port_pkg::*;
#(
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16,
    parameter int unsigned PACE_W          = 32
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      csr_port_ind_valid,
    input  ind_req_t                                                  csr_port_ind,
    input  group_state_t [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_q,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0][CLASSES-1:0] group_backlog_mask,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_blocked,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_update_pending_q,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_settled,
    input  logic         [                NUM_PORTS-1:0][VTIME_W-1:0] port_vtime_q,
    input  logic         [                NUM_PORTS-1:0][ PACE_W-1:0] pace_port_time_q,
    output logic                                                      port_csr_ind_valid,
    output ind_rsp_t                                                  port_csr_ind
);

  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT;
  localparam int unsigned LOCAL_W = $clog2(GROUPS_PER_PORT);
  localparam int unsigned PORT_INDEX_W = $clog2(NUM_PORTS);
  localparam int unsigned ROW_W = $clog2(NUM_GROUPS);

  logic                            ind_in_range;
  logic         [     GROUP_W-1:0] ind_group;
  logic         [       ROW_W-1:0] ind_row;
  logic         [PORT_INDEX_W-1:0] ind_port;
  group_state_t                    ind_state;
  logic         [            31:0] ind_head_word;
  logic         [            31:0] ind_flag_word;
  logic                            unused_inputs;

  // ---------------------------------------------------------------------------
  // Row fields
  // ---------------------------------------------------------------------------

  assign ind_in_range = csr_port_ind.row < IND_ROW_W'(NUM_GROUPS);
  assign ind_group = ind_in_range ? GROUP_W'(csr_port_ind.row) : '0;
  assign ind_row = ROW_W'(ind_group);
  assign ind_port = PORT_INDEX_W'(ind_group >> LOCAL_W);
  assign ind_state = group_q[ind_row];
  assign ind_head_word = {
    ind_state.head.valid,
    2'b0,
    ind_state.head.tier,
    ind_state.head.cls,
    ind_state.head.sub,
    ind_state.head.length
  };
  assign ind_flag_word = {
    16'b0,
    group_backlog_mask[ind_row],
    ind_state.backlogged,
    ind_state.locked,
    ind_state.lock_bank,
    ind_state.reselect_pending,
    group_blocked[ind_row],
    group_update_pending_q[ind_row],
    !group_settled[ind_row],
    1'b0
  };

  assign unused_inputs = ^csr_port_ind.data;

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_csr_ind_valid <= 1'b0;
      port_csr_ind       <= '0;
    end else begin
      port_csr_ind_valid <= csr_port_ind_valid;
      if (csr_port_ind_valid) begin
        port_csr_ind.error         <= !ind_in_range || csr_port_ind.write ||
                                      (csr_port_ind.table_id != TBL_GROUP_STATE);
        port_csr_ind.data <= '0;
        port_csr_ind.data[31:0] <= ind_state.start;
        port_csr_ind.data[63:32] <= ind_state.finish;
        port_csr_ind.data[103:64] <= ind_state.last_finish;
        port_csr_ind.data[159:128] <= ind_head_word;
        port_csr_ind.data[191:160] <= ind_flag_word;
        port_csr_ind.data[231:192] <= port_vtime_q[ind_port];
        port_csr_ind.data[287:256] <= pace_port_time_q[ind_port];
      end
    end
  end

endmodule
