// =============================================================================
// vhq_integ_walk.sv
// Background walk of the DWRR rings against locations
// =============================================================================

module vhq_integ_walk
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
#(
    parameter  int unsigned NUM_SUBS    = 2048,
    parameter  int unsigned NUM_GROUPS  = 256,
    // cycles between a walk that finds a fault and the walk that confirms it
    parameter  int unsigned CONFIRM_GAP = 256,
    // walks of one group in a row that an operation may abandon
    parameter  int unsigned RETRIES     = 8,
    localparam int unsigned BLOCKS      = NUM_SUBS + BLOCK_SPARE
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              walk_enable,
    // groups that are not walked
    input  logic        [   NUM_GROUPS-1:0]                   group_heap_mode,
    input  logic                                              rebuild_busy,
    input  logic        [      GROUP_W-1:0]                   rebuild_group,
    input  logic                                              move_busy,
    input  logic        [      GROUP_W-1:0]                   move_group,
    // DWRR engine reads
    output logic                                              walk_dwrr_valid,
    output logic                                              walk_dwrr_block_read,
    output logic        [      GROUP_W-1:0]                   walk_dwrr_group,
    output logic        [      BLOCK_W-1:0]                   walk_dwrr_block,
    output logic        [BLOCK_ENTRIES-1:0][       SUB_W-1:0] walk_dwrr_gen_sub,
    input  logic                                              dwrr_walk_grant,
    input  logic                                              dwrr_walk_busy,
    input  logic                                              dwrr_walk_rsp_valid,
    input  logic                                              dwrr_walk_rsp_lost,
    input  ring_state_t [              1:0]                   dwrr_walk_rings,
    input  ring_entry_t [BLOCK_ENTRIES-1:0]                   dwrr_walk_entries,
    input  logic        [      BLOCK_W-1:0]                   dwrr_walk_link,
    input  logic        [      OWNER_W-1:0]                   dwrr_walk_owner,
    input  logic        [BLOCK_ENTRIES-1:0][GENERATION_W-1:0] dwrr_walk_gen,
    // location table lookups
    output logic                                              walk_loc_rd_valid,
    output logic        [        SUB_W-1:0]                   walk_loc_rd_sub,
    input  logic                                              loc_walk_rd_ready,
    input  logic        [      GROUP_W-1:0]                   loc_walk_rd_group,
    input  sub_loc_e                                          loc_walk_rd_loc,
    input  logic                                              loc_walk_rd_lost,
    // confirmed faults
    output logic                                              walk_fault_valid,
    output logic        [      GROUP_W-1:0]                   walk_fault_group,
    output logic                                              walk_pass_done
);

  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned SUB_INDEX_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned WALKED_W = COUNT_W + 3;
  localparam int unsigned GAP_W = $clog2(CONFIRM_GAP + 1);
  localparam int unsigned RETRY_W = $clog2(RETRIES + 1);
  localparam logic [GROUP_INDEX_W-1:0] LAST_GROUP = GROUP_INDEX_W'(NUM_GROUPS - 1);

  typedef enum logic [3:0] {
    WALK_IDLE       = 4'd0,
    WALK_ROW        = 4'd1,
    WALK_ROW_WAIT   = 4'd2,
    WALK_LIST       = 4'd3,
    WALK_BLOCK      = 4'd4,
    WALK_BLOCK_WAIT = 4'd5,
    WALK_ENTRY      = 4'd6,
    WALK_END        = 4'd7,
    WALK_GAP        = 4'd8
  } walk_state_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  walk_state_e                     state_q;
  walk_state_e                     state_next;
  logic        [GROUP_INDEX_W-1:0] group_q;
  logic                            suspect_q;
  logic        [        GAP_W-1:0] gap_q;
  ring_state_t [              1:0] rings_q;
  logic                            ring_q;
  logic        [        STACK_W:0] stack_q;
  logic        [      BLOCK_W-1:0] block_q;
  logic        [        POS_W-1:0] pos_q;
  logic        [        POS_W-1:0] last_q;
  logic                            list_end_q;
  ring_entry_t [BLOCK_ENTRIES-1:0] entries_q;
  logic        [BLOCK_ENTRIES-1:0] current_q;
  logic        [      BLOCK_W-1:0] link_q;
  logic        [     WALKED_W-1:0] walked_q;
  logic        [     NUM_SUBS-1:0] seen_q;
  logic        [       BLOCKS-1:0] visited_q;
  logic                            fault_q;
  logic                            check_valid_q;
  logic                            abandoned_q;
  logic        [      RETRY_W-1:0] retry_q;

  logic        [      GROUP_W-1:0] group;
  logic                            walking;
  logic                            held;
  logic                            mended;
  logic                            abandon;
  logic                            retry;
  logic                            skip;
  logic                            start;
  logic        [       STACKS-1:0] stacks_left;
  logic                            list_found;
  logic        [      STACK_W-1:0] list_stack;
  slot_list_t                      list;
  slot_list_t                      block_list;
  logic                            block_bad;
  logic                            owner_bad;
  logic                            entry_current;
  ring_entry_t                     entry;
  logic                            entry_step;
  logic                            seen_again;
  logic                            count_bad;
  logic                            loc_bad;
  logic                            fault_now;
  logic                            finish;
  logic                            advance;

  assign group = GROUP_W'(group_q);

  // ---------------------------------------------------------------------------
  // Group held by an operation
  // ---------------------------------------------------------------------------
  // An operation that changes the walked group's lists, or a rebuild or a
  // migration of it, may change what the walk has read, so the walk is
  // abandoned. A walk that an operation ends is started again at once, up to
  // RETRIES times in a row, because a busy group would otherwise be cut off
  // on every pass. A group under rebuild or migration is left to the next
  // pass.

  assign walking = (state_q != WALK_IDLE) && (state_q != WALK_GAP);
  assign mended = (rebuild_busy && (rebuild_group == group)) ||
      (move_busy && (move_group == group));
  assign held = dwrr_walk_busy || mended;
  assign abandon = walking && (held || (dwrr_walk_rsp_valid && dwrr_walk_rsp_lost));

  assign skip = group_heap_mode[group_q] || mended;
  assign start = (state_q == WALK_IDLE) && walk_enable && !skip && !dwrr_walk_busy;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  assign walk_dwrr_valid = !abandon && ((state_q == WALK_ROW) || (state_q == WALK_BLOCK && !block_bad));
  assign walk_dwrr_block_read = (state_q == WALK_BLOCK);
  assign walk_dwrr_group = group;
  assign walk_dwrr_block = block_q;

  always_comb begin
    for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
      walk_dwrr_gen_sub[pos] = dwrr_walk_entries[pos].sub;
    end
  end

  // ---------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------
  // The next occupied slot of the ring at or after stack_q is found by a
  // priority encoder on the ring's map.

  always_comb begin
    for (int stack = 0; stack < STACKS; stack++) begin
      stacks_left[stack] = rings_q[ring_q].map[stack] && ((STACK_W + 1)'(stack) >= stack_q);
    end
    list_found = 1'b0;
    list_stack = '0;
    for (int stack = STACKS - 1; stack >= 0; stack--) begin
      if (stacks_left[stack]) begin
        list_found = 1'b1;
        list_stack = STACK_W'(stack);
      end
    end
  end

  assign list = rings_q[ring_q].lists[list_stack];
  assign block_list = rings_q[ring_q].lists[STACK_W'(stack_q)];

  // A block past the RAM, or one this group walk has met before (a loop or
  // two lists sharing a block), ends the walk.
  assign block_bad = (32'(block_q) >= BLOCKS) || visited_q[block_q];

  assign owner_bad = dwrr_walk_owner != {group, ring_q};

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // Stale entries, left by a re-key, are counted but neither looked up nor
  // marked. A current entry must be the only one of its subscriber, and the
  // location table must place the subscriber in this group's structure or
  // as its head.

  assign entry = entries_q[pos_q];
  assign entry_current = current_q[pos_q];
  assign entry_step = (state_q == WALK_ENTRY) && !abandon && (!entry_current || loc_walk_rd_ready);
  assign seen_again = entry_step && entry_current && seen_q[SUB_INDEX_W'(entry.sub)];

  assign walk_loc_rd_valid = entry_step && entry_current;
  assign walk_loc_rd_sub = entry.sub;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= walk_loc_rd_valid;
    end
  end

  assign loc_bad = check_valid_q && !loc_walk_rd_lost &&
      ((loc_walk_rd_group != group) ||
       !((loc_walk_rd_loc == LOC_STRUCT) || (loc_walk_rd_loc == LOC_HEAD)));

  assign count_bad = (state_q == WALK_LIST) && !list_found &&
      (walked_q != WALKED_W'(rings_q[ring_q].count));

  assign fault_now = !abandon && (loc_bad || seen_again || count_bad ||
      ((state_q == WALK_BLOCK) && block_bad) ||
      ((state_q == WALK_BLOCK_WAIT) && dwrr_walk_rsp_valid && owner_bad));

  // ---------------------------------------------------------------------------
  // Walk sequence
  // ---------------------------------------------------------------------------

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      WALK_IDLE:       if (start) state_next = WALK_ROW;
      WALK_ROW:        if (dwrr_walk_grant) state_next = WALK_ROW_WAIT;
      WALK_ROW_WAIT:   if (dwrr_walk_rsp_valid) state_next = WALK_LIST;
      WALK_LIST: begin
        if (list_found) begin
          state_next = WALK_BLOCK;
        end else if (ring_q) begin
          state_next = WALK_END;
        end
      end
      WALK_BLOCK:      if (dwrr_walk_grant) state_next = WALK_BLOCK_WAIT;
      WALK_BLOCK_WAIT: if (dwrr_walk_rsp_valid) state_next = WALK_ENTRY;
      WALK_ENTRY: begin
        if (entry_step && (pos_q == last_q)) begin
          state_next = list_end_q ? WALK_LIST : WALK_BLOCK;
        end
      end
      WALK_END:        state_next = WALK_IDLE;
      WALK_GAP:        if (gap_q == '0) state_next = WALK_IDLE;
      default:         state_next = WALK_IDLE;
    endcase
    if (walking && (state_q != WALK_END) && (abandon || fault_now || fault_q)) begin
      state_next = WALK_END;
    end
  end

  // The walk ends a cycle after its last lookup, which is checked then
  assign finish = (state_q == WALK_END);

  // A first fault is walked again after a gap, so that a location write
  // still on its way is not taken for a fault. The group moves on after a
  // clean walk, a confirmed fault, a lost read or its last retry.
  assign retry = finish && abandoned_q && (retry_q != RETRY_W'(RETRIES));
  assign advance = (finish && !(fault_q && !suspect_q) && !retry) ||
      ((state_q == WALK_IDLE) && walk_enable && skip);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= WALK_IDLE;
      group_q          <= '0;
      suspect_q        <= 1'b0;
      gap_q            <= '0;
      fault_q          <= 1'b0;
      abandoned_q      <= 1'b0;
      retry_q          <= '0;
      walk_fault_valid <= 1'b0;
      walk_fault_group <= '0;
      walk_pass_done   <= 1'b0;
    end else begin
      state_q          <= state_next;
      walk_fault_valid <= 1'b0;
      walk_pass_done   <= 1'b0;
      if (start) begin
        fault_q     <= 1'b0;
        abandoned_q <= 1'b0;
      end else begin
        if (fault_now) begin
          fault_q <= 1'b1;
        end
        if (walking && held) begin
          abandoned_q <= 1'b1;
        end
      end
      if (retry) begin
        retry_q <= retry_q + 1'b1;
      end
      if (finish) begin
        if (fault_q && !suspect_q) begin
          suspect_q <= 1'b1;
          gap_q     <= GAP_W'(CONFIRM_GAP);
          state_q   <= WALK_GAP;
        end else begin
          suspect_q <= 1'b0;
          if (fault_q) begin
            walk_fault_valid <= 1'b1;
            walk_fault_group <= group;
          end
        end
      end
      if ((state_q == WALK_GAP) && (gap_q != '0)) begin
        gap_q <= gap_q - 1'b1;
      end
      if (advance) begin
        retry_q        <= '0;
        suspect_q      <= 1'b0;
        group_q        <= (group_q == LAST_GROUP) ? '0 : group_q + 1'b1;
        walk_pass_done <= (group_q == LAST_GROUP);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q    <= '0;
      visited_q <= '0;
    end else if (start) begin
      seen_q    <= '0;
      visited_q <= '0;
    end else begin
      if (seen_again || (entry_step && entry_current)) begin
        seen_q[SUB_INDEX_W'(entry.sub)] <= 1'b1;
      end
      if ((state_q == WALK_BLOCK) && dwrr_walk_grant) begin
        visited_q[block_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rings_q    <= '0;
      ring_q     <= 1'b0;
      stack_q    <= '0;
      block_q    <= '0;
      pos_q      <= '0;
      last_q     <= '0;
      list_end_q <= 1'b0;
      entries_q  <= '0;
      current_q  <= '0;
      link_q     <= '0;
      walked_q   <= '0;
    end else begin
      unique case (state_q)
        WALK_ROW_WAIT: begin
          if (dwrr_walk_rsp_valid) begin
            rings_q  <= dwrr_walk_rings;
            ring_q   <= 1'b0;
            stack_q  <= '0;
            walked_q <= '0;
          end
        end
        WALK_LIST: begin
          if (list_found) begin
            stack_q <= {1'b0, list_stack};
            block_q <= list.head_block;
            pos_q   <= list.head_pos;
          end else if (!ring_q) begin
            ring_q   <= 1'b1;
            stack_q  <= '0;
            walked_q <= '0;
          end
        end
        WALK_BLOCK_WAIT: begin
          if (dwrr_walk_rsp_valid) begin
            entries_q <= dwrr_walk_entries;
            link_q <= dwrr_walk_link;
            list_end_q <= (block_q == block_list.tail_block);
            last_q     <= (block_q == block_list.tail_block) ? block_list.tail_pos :
                POS_W'(BLOCK_ENTRIES - 1);
            for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
              current_q[pos] <= dwrr_walk_entries[pos].generation == dwrr_walk_gen[pos];
            end
          end
        end
        WALK_ENTRY: begin
          if (entry_step) begin
            walked_q <= walked_q + 1'b1;
            if (pos_q != last_q) begin
              pos_q <= pos_q + 1'b1;
            end else if (list_end_q) begin
              stack_q <= stack_q + 1'b1;
            end else begin
              block_q <= link_q;
              pos_q   <= '0;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------

  logic unused_fields;

  assign unused_fields = ^{list, block_list, entry};

endmodule
