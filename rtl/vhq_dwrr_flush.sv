// =============================================================================
// vhq_dwrr_flush.sv
// DWRR group flush and block reclaim for the rebuild
// =============================================================================

module vhq_dwrr_flush
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
#(
    parameter  int unsigned NUM_GROUPS    = 256,
    parameter  int unsigned BLOCKS        = 2056,
    parameter  int unsigned PARK_SLOTS    = 4,
    localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // requests
    input  logic                     integ_dwrr_flush_valid,
    input  logic [      GROUP_W-1:0] integ_dwrr_flush_group,
    output logic                     dwrr_integ_flush_done,
    input  logic                     integ_dwrr_owner_valid,
    input  logic [      BLOCK_W-1:0] integ_dwrr_owner_block,
    output logic                     dwrr_integ_owner_valid,
    output logic [      OWNER_W-1:0] dwrr_integ_owner,
    output logic                     dwrr_integ_owner_lost,
    // engine state
    input  logic [   NUM_GROUPS-1:0] group_busy,
    input  logic [   PARK_SLOTS-1:0] park_valid,
    output logic [   NUM_GROUPS-1:0] flush_hold,
    input  logic                     group_write_busy,
    output logic                     flush_group_clear,
    output logic [GROUP_INDEX_W-1:0] flush_group_index,
    // owner RAM read port
    input  logic                     owner_port_busy,
    output logic                     flush_owner_rd_en,
    output logic [      BLOCK_W-1:0] flush_owner_block,
    input  logic [      OWNER_W-1:0] owner_rd_data,
    input  logic                     owner_rd_uncorrectable,
    // free list
    input  logic                     free_pop,
    input  logic [      BLOCK_W-1:0] free_pop_block,
    input  logic                     free_push_engine,
    input  logic [      BLOCK_W-1:0] free_push_engine_block,
    output logic                     flush_push,
    output logic [      BLOCK_W-1:0] flush_push_block,
    output logic [       BLOCKS-1:0] flush_block_used
);

  localparam logic [BLOCK_W-1:0] LAST_BLOCK = BLOCK_W'(BLOCKS - 1);

  typedef enum logic [2:0] {
    FLUSH_IDLE,
    FLUSH_DRAIN,
    FLUSH_CLEAR,
    FLUSH_WALK,
    FLUSH_LAST
  } flush_state_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  flush_state_e                                  state_q;
  logic         [GROUP_INDEX_W-1:0]              group_q;
  logic         [      BLOCK_W-1:0]              walk_block_q;
  logic         [       BLOCKS-1:0]              in_use_q;
  logic         [       BLOCKS-1:0]              stale_q;
  logic                                          request_waiting_q;
  logic         [GROUP_INDEX_W-1:0]              request_group_q;

  // owner reads in flight, one cycle
  logic                                          walk_read;
  logic                                          walk_read_q;
  logic         [      BLOCK_W-1:0]              walk_read_block_q;
  logic                                          walk_read_used_q;
  logic                                          walk_stale;
  logic                                          lookup_read;
  logic                                          lookup_wait_q;
  logic         [      BLOCK_W-1:0]              lookup_block_q;
  logic                                          lookup_read_q;

  // blocks to give back, two at most
  logic         [              1:0]              reclaim_count_q;
  logic         [              1:0][BLOCK_W-1:0] reclaim_block_q;
  logic                                          reclaim_found;

  logic                                          unused_group_bits;
  assign unused_group_bits = ^integ_dwrr_flush_group;

  // ---------------------------------------------------------------------------
  // Blocks in use
  // ---------------------------------------------------------------------------
  // The owner RAM keeps the last owner of a free block, so a block counts as
  // owned only while this bit is set.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q <= '0;
    end else begin
      for (int block = 0; block < BLOCKS; block++) begin
        if (free_pop && (free_pop_block == BLOCK_W'(block))) begin
          in_use_q[block] <= 1'b1;
        end else if ((free_push_engine && (free_push_engine_block == BLOCK_W'(block))) ||
                     (flush_push && (flush_push_block == BLOCK_W'(block)))) begin
          in_use_q[block] <= 1'b0;
        end
      end
    end
  end

  assign flush_block_used = in_use_q;

  // A block that was in use when the group row was cleared and has not been
  // handed out since is stale. Only stale blocks are reclaimed, so the walk
  // can run while the group is filled again with new blocks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else if (flush_group_clear) begin
      stale_q <= in_use_q;
    end else begin
      for (int block = 0; block < BLOCKS; block++) begin
        if ((free_pop && (free_pop_block == BLOCK_W'(block))) ||
            (flush_push && (flush_push_block == BLOCK_W'(block)))) begin
          stale_q[block] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // The rebuild holds every new record of the group upstream, so the group
  // is flushed once its last operation has left the pipeline and the parking
  // slots are empty. It is held while its row is cleared and is done then.
  // The walk that gives its blocks back runs on behind it, and a request
  // that arrives meanwhile waits for the walk to end.

  assign walk_read = (state_q == FLUSH_WALK) && !owner_port_busy && (reclaim_count_q == '0) &&
      !lookup_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= FLUSH_IDLE;
      group_q      <= '0;
      walk_block_q <= '0;
    end else begin
      unique case (state_q)
        FLUSH_IDLE: begin
          if (integ_dwrr_flush_valid || request_waiting_q) begin
            group_q <= request_waiting_q ? request_group_q : GROUP_INDEX_W'(integ_dwrr_flush_group);
            state_q <= FLUSH_DRAIN;
          end
        end
        FLUSH_DRAIN: begin
          if (!group_busy[group_q] && (park_valid == '0)) begin
            state_q <= FLUSH_CLEAR;
          end
        end
        FLUSH_CLEAR: begin
          if (!group_write_busy) begin
            walk_block_q <= '0;
            state_q      <= FLUSH_WALK;
          end
        end
        FLUSH_WALK: begin
          if (walk_read) begin
            walk_block_q <= walk_block_q + 1'b1;
            if (walk_block_q == LAST_BLOCK) begin
              state_q <= FLUSH_LAST;
            end
          end
        end
        FLUSH_LAST: begin
          if (!walk_read_q && (reclaim_count_q == '0)) begin
            state_q <= FLUSH_IDLE;
          end
        end
        default: state_q <= FLUSH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_waiting_q <= 1'b0;
      request_group_q   <= '0;
    end else if (integ_dwrr_flush_valid && (state_q != FLUSH_IDLE)) begin
      request_waiting_q <= 1'b1;
      request_group_q   <= GROUP_INDEX_W'(integ_dwrr_flush_group);
    end else if (state_q == FLUSH_IDLE) begin
      request_waiting_q <= 1'b0;
    end
  end

  always_comb begin
    flush_hold = '0;
    if (state_q == FLUSH_CLEAR) begin
      flush_hold[group_q] = 1'b1;
    end
  end

  assign flush_group_clear     = (state_q == FLUSH_CLEAR) && !group_write_busy;
  assign flush_group_index     = group_q;
  assign dwrr_integ_flush_done = flush_group_clear;

  // ---------------------------------------------------------------------------
  // Owner reads
  // ---------------------------------------------------------------------------
  // A block popped in the cycle of its owner read has its owner written in
  // that cycle, and the read returns the old one. Its stale bit is taken at
  // the read for that reason, before the pop clears it.

  always_comb begin
    walk_stale = 1'b0;
    for (int block = 0; block < BLOCKS; block++) begin
      if (walk_block_q == BLOCK_W'(block)) begin
        walk_stale = stale_q[block];
      end
    end
  end

  assign lookup_read       = lookup_wait_q && !owner_port_busy;
  assign flush_owner_rd_en = walk_read || lookup_read;
  assign flush_owner_block = lookup_read ? lookup_block_q : walk_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_read_q      <= 1'b0;
      walk_read_used_q <= 1'b0;
      lookup_wait_q    <= 1'b0;
      lookup_read_q    <= 1'b0;
    end else begin
      walk_read_q      <= walk_read;
      walk_read_used_q <= walk_read && walk_stale;
      lookup_read_q    <= lookup_read;
      if (integ_dwrr_owner_valid) begin
        lookup_wait_q <= 1'b1;
      end else if (lookup_read) begin
        lookup_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_read) begin
      walk_read_block_q <= walk_block_q;
    end
    if (integ_dwrr_owner_valid) begin
      lookup_block_q <= integ_dwrr_owner_block;
    end
  end

  assign dwrr_integ_owner_valid = lookup_read_q;
  assign dwrr_integ_owner = owner_rd_data;
  assign dwrr_integ_owner_lost = owner_rd_uncorrectable;

  // ---------------------------------------------------------------------------
  // Reclaim
  // ---------------------------------------------------------------------------
  // A block goes back in a cycle without a write-back, and its bank and link
  // rows are written to zero then, so that a row that was damaged is not
  // read again by the next owner. A block whose owner row cannot be read is
  // left out of the free list. Reads stop while a block waits, so at most two
  // are ever held.

  assign reclaim_found = walk_read_q && walk_read_used_q && !owner_rd_uncorrectable &&
      (GROUP_INDEX_W'(owner_rd_data[OWNER_W-1:1]) == group_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclaim_count_q <= '0;
    end else if (reclaim_found != flush_push) begin
      reclaim_count_q <= reclaim_found ? reclaim_count_q + 1'b1 : reclaim_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_push) begin
      reclaim_block_q[0] <= reclaim_block_q[1];
    end
    if (reclaim_found) begin
      reclaim_block_q[(flush_push||(reclaim_count_q=='0))?0 : 1] <= walk_read_block_q;
    end
  end

  assign flush_push       = (reclaim_count_q != '0) && !group_write_busy;
  assign flush_push_block = reclaim_block_q[0];

endmodule
