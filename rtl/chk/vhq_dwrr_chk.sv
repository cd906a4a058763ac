// =============================================================================
// vhq_dwrr_chk.sv
// Assertions for the DWRR engine
// =============================================================================

module vhq_dwrr_chk
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
#(
    parameter int unsigned NUM_SUBS   = 2048,
    parameter int unsigned NUM_GROUPS = 256
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          init_done_q,
    input logic                                          csel_dwrr_head_valid,
    input logic                                          csel_dwrr_head_ready,
    input sub_head_t                                     csel_dwrr_head,
    input logic                                          dwrr_port_head_valid,
    input logic                                          dwrr_port_head_ready,
    input group_head_t                                   dwrr_port_head,
    input group_state_t [   NUM_GROUPS-1:0]              group_state_q,
    input logic         [   NUM_GROUPS-1:0]              group_busy_q,
    input logic                                          valid_p6,
    input dwrr_op_t                                      op_p6,
    input logic                                          walk_ring_p6,
    input logic                                          append_ring_p6,
    input group_state_t                                  state_final_p6,
    input logic         [BLOCK_ENTRIES-1:0]              bank_wr_en,
    input logic         [BLOCK_ENTRIES-1:0][BLOCK_W-1:0] bank_wr_block,
    input ring_entry_t  [BLOCK_ENTRIES-1:0]              bank_wr_data_p6,
    input logic                                          free_pop,
    input logic                                          free_pop_valid,
    input logic         [      BLOCK_W-1:0]              free_pop_block,
    input logic                                          free_push,
    input logic         [      BLOCK_W-1:0]              free_push_block,
    input logic         [              3:0]              park_valid,
    input logic                                          park_event,
    input logic         [              3:0]              outq_count
);

  localparam int unsigned RINGS = 2 * NUM_GROUPS;
  localparam int unsigned BLOCKS = NUM_SUBS / BLOCK_ENTRIES + 2 * RINGS + 4;
  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam logic [OWNER_W:0] OWNER_FREE = {1'b1, {OWNER_W{1'b0}}};

  // ---------------------------------------------------------------------------
  // Stream handshakes
  // ---------------------------------------------------------------------------

  a_head_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    csel_dwrr_head_valid && !csel_dwrr_head_ready
    |=> csel_dwrr_head_valid && $stable(
      csel_dwrr_head
  ));

  a_head_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dwrr_port_head_valid && !dwrr_port_head_ready
    |=> dwrr_port_head_valid && $stable(
      dwrr_port_head
  ));

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) csel_dwrr_head_ready |-> init_done_q);

  a_no_output_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_q |-> !dwrr_port_head_valid);

  // ---------------------------------------------------------------------------
  // Parked events and output queue
  // ---------------------------------------------------------------------------

  a_park_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!park_valid[3] || park_valid[2]) && (!park_valid[2] || park_valid[1])
    && (!park_valid[1] || park_valid[0]));

  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_event |-> !park_valid[3]);

  a_outq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outq_count <= 4'd8);

  // ---------------------------------------------------------------------------
  // One GROUP_EV_SERVED per SUB_EV_SERVED
  // ---------------------------------------------------------------------------

  logic [   NUM_GROUPS-1:0] served_open_q;
  logic                     served_in;
  logic                     served_out;
  logic [GROUP_INDEX_W-1:0] served_in_group;
  logic [GROUP_INDEX_W-1:0] served_out_group;

  assign served_in = csel_dwrr_head_valid && csel_dwrr_head_ready
      && (csel_dwrr_head.kind == SUB_EV_SERVED);
  assign served_out = dwrr_port_head_valid && dwrr_port_head_ready
      && (dwrr_port_head.kind == GROUP_EV_SERVED);
  assign served_in_group = GROUP_INDEX_W'(csel_dwrr_head.decide.group);
  assign served_out_group = GROUP_INDEX_W'(dwrr_port_head.group);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_open_q <= '0;
    end else begin
      if (served_out) begin
        served_open_q[served_out_group] <= 1'b0;
      end
      if (served_in) begin
        served_open_q[served_in_group] <= 1'b1;
      end
    end
  end

  a_served_once_in :
  assert property (@(posedge clk) disable iff (!rst_n)
    served_in |-> !served_open_q[served_in_group]);

  a_served_once_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    served_out |-> served_open_q[served_out_group]);

  // ---------------------------------------------------------------------------
  // Group state
  // ---------------------------------------------------------------------------

  logic idle_group_with_entries;

  always_comb begin
    idle_group_with_entries = 1'b0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (!group_busy_q[group] && !group_state_q[group].head_valid
          && ((group_state_q[group].ring[0].count != '0)
          || (group_state_q[group].ring[1].count != '0))) begin
        idle_group_with_entries = 1'b1;
      end
    end
  end

  a_head_while_backlogged :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_group_with_entries);

  // ---------------------------------------------------------------------------
  // Ring membership and block ownership
  // ---------------------------------------------------------------------------
  // Shadow copies of the sub in every ring slot and the owner of every block
  // follow the write-back stage.

  logic         [  BLOCKS-1:0][BLOCK_ENTRIES-1:0][SUB_W-1:0] slot_sub_q;
  logic         [  BLOCKS-1:0][        OWNER_W:0]            owner_q;
  logic         [NUM_SUBS-1:0]                               in_ring_q;
  logic         [NUM_SUBS-1:0]                               in_ring_next;
  logic         [  BLOCKS-1:0][        OWNER_W:0]            owner_next;
  group_state_t                                              state_before;
  ring_state_t                                               walk_before;
  ring_state_t                                               walk_after;
  int unsigned                                               written;
  int unsigned                                               consumed;
  logic         [   OWNER_W:0]                               append_owner;
  logic         [   OWNER_W:0]                               walk_owner;
  logic                                                      membership_error;
  logic                                                      ownership_error;

  assign state_before = group_state_q[GROUP_INDEX_W'(op_p6.group)];
  assign walk_before  = state_before.ring[walk_ring_p6];
  assign walk_after   = state_final_p6.ring[walk_ring_p6];
  assign append_owner = {1'b0, op_p6.group, append_ring_p6};
  assign walk_owner   = {1'b0, op_p6.group, walk_ring_p6};

  always_comb begin
    in_ring_next     = in_ring_q;
    owner_next       = owner_q;
    membership_error = 1'b0;
    ownership_error  = 1'b0;
    written          = 0;
    consumed         = 0;
    if (valid_p6) begin
      written  = $countones(bank_wr_en);
      consumed = int'(walk_before.count) - int'(walk_after.count);
      if (append_ring_p6 == walk_ring_p6) begin
        consumed = consumed + written;
      end
      for (int step = 0; step < BLOCK_ENTRIES; step++) begin
        if (step < consumed) begin
          automatic int unsigned pos = int'(walk_before.head_pos) + step;
          automatic logic [SUB_W-1:0] sub = slot_sub_q[walk_before.head_block][pos%BLOCK_ENTRIES];
          if (!in_ring_next[sub]) begin
            membership_error = 1'b1;
          end
          in_ring_next[sub] = 1'b0;
        end
      end
      if (free_pop) begin
        if (!free_pop_valid || (owner_next[free_pop_block] != OWNER_FREE)) begin
          ownership_error = 1'b1;
        end
        owner_next[free_pop_block] = append_owner;
      end
      for (int bank = 0; bank < BLOCK_ENTRIES; bank++) begin
        if (bank_wr_en[bank]) begin
          if (in_ring_next[bank_wr_data_p6[bank].sub]) begin
            membership_error = 1'b1;
          end
          in_ring_next[bank_wr_data_p6[bank].sub] = 1'b1;
          if (owner_next[bank_wr_block[bank]] != append_owner) begin
            ownership_error = 1'b1;
          end
        end
      end
      if (free_push) begin
        if (owner_next[free_push_block] != walk_owner) begin
          ownership_error = 1'b1;
        end
        owner_next[free_push_block] = OWNER_FREE;
      end
      if (state_final_p6.head_valid && in_ring_next[state_final_p6.head_sub]) begin
        membership_error = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ring_q <= '0;
      for (int block = 0; block < BLOCKS; block++) begin
        owner_q[block] <= (block < RINGS) ? (OWNER_W + 1)'(block) : OWNER_FREE;
      end
    end else begin
      in_ring_q <= in_ring_next;
      owner_q   <= owner_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BLOCK_ENTRIES; bank++) begin
      if (bank_wr_en[bank]) begin
        slot_sub_q[bank_wr_block[bank]][bank] <= bank_wr_data_p6[bank].sub;
      end
    end
  end

  a_one_ring_position :
  assert property (@(posedge clk) disable iff (!rst_n) !membership_error);

  a_block_ownership :
  assert property (@(posedge clk) disable iff (!rst_n) !ownership_error);

  logic unused_fields;
  assign unused_fields = ^{op_p6, state_final_p6, state_before, walk_before, walk_after};

endmodule
