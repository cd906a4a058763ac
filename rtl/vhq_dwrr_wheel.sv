// =============================================================================
// vhq_dwrr_wheel.sv
// Round wheel update of one operation
// =============================================================================

module vhq_dwrr_wheel
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
(
    // operation
    input  dwrr_op_t                                              op,
    input  group_state_t                                          state,
    input  head_action_e                                          head_action,
    input  logic         [WORK_DEFICIT_W-1:0]                     remainder,
    input  logic                                                  file,
    input  tier_e                                                 file_ring,
    input  ring_entry_t                                           file_entry,
    input  logic         [       ROUND_W-1:0]                     file_due,
    input  logic         [       ROUND_W-1:0]                     file_lag,
    input  logic                                                  file_sends,
    input  logic                                                  walk,
    // walk target found in stage 4
    input  tier_e                                                 walk_ring,
    input  walk_mode_e                                            mode,
    input  logic         [       STACK_W-1:0]                     source,
    input  logic         [       ROUND_W-1:0]                     round_next,
    input  slot_list_t                                            top,
    input  logic         [       STACK_W-1:0]                     pass_stack,
    input  logic                                                  pass_empty,
    // block read for the walk
    input  logic         [       BLOCK_W-1:0]                     block,
    input  logic         [       BLOCK_W-1:0]                     link_next,
    input  ring_entry_t  [ BLOCK_ENTRIES-1:0]                     entry,
    input  logic         [ BLOCK_ENTRIES-1:0]                     can_send,
    input  logic         [ BLOCK_ENTRIES-1:0]                     stale,
    input  logic         [ BLOCK_ENTRIES-1:0]                     kept,
    input  logic                                                  revive,
    input  logic         [         POS_W-1:0]                     revive_pos,
    input  ring_entry_t                                           revive_entry,
    input  logic         [ BLOCK_ENTRIES-1:0][WORK_DEFICIT_W-1:0] deficit,
    // new state, the top block of the pushed stack still to be allocated
    output group_state_t                                          state_next,
    output logic                                                  recirc,
    // pushes onto one stack
    output logic                                                  push_valid,
    output tier_e                                                 push_ring,
    output logic         [       STACK_W-1:0]                     push_stack,
    output logic                                                  push_new,
    output logic                                                  push_empty,
    output logic         [       BLOCK_W-1:0]                     push_block,
    output logic                                                  head_new,
    output logic         [ BLOCK_ENTRIES-1:0]                     bank_wr_en,
    output logic         [ BLOCK_ENTRIES-1:0]                     bank_wr_new,
    output ring_entry_t  [ BLOCK_ENTRIES-1:0]                     bank_wr_data,
    // entries taken from the block
    output logic         [ BLOCK_ENTRIES-1:0]                     pop_mask,
    output logic         [ BLOCK_ENTRIES-1:0]                     drop_mask,
    output logic                                                  pop_free,
    output logic                                                  revived
);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  group_state_t                                  after_file;
  group_state_t                                  state_wheel;
  logic                                          walk_slot_same;
  logic         [      STACK_W-1:0]              file_stack;
  logic                                          file_empty;
  ring_entry_t                                   filed;
  ring_state_t                                   ring_walk;
  logic         [BLOCK_ENTRIES-1:0]              considered;
  logic         [BLOCK_ENTRIES-1:0]              walkable;
  logic                                          cut;
  logic         [        POS_W-1:0]              cut_pos;
  logic         [BLOCK_ENTRIES-1:0]              sendable;
  logic                                          found;
  logic         [        POS_W-1:0]              chosen;
  logic         [BLOCK_ENTRIES-1:0]              passed;
  logic                                          unused_op;
  logic         [BLOCK_ENTRIES-1:0]              leading;
  logic         [          POS_W:0]              dropped;
  logic         [BLOCK_ENTRIES-1:0][STACK_W-1:0] dest;
  logic         [BLOCK_ENTRIES-1:0]              run;
  logic                                          walk_blocked;
  logic                                          filed_first;
  logic                                          walk_done;

  // appends gathered before they are placed
  logic         [          POS_W:0]              push_count;
  ring_entry_t  [BLOCK_ENTRIES-1:0]              push_entry;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Stack of an entry met while period is cascaded: its fine slot, the coarse
  // slot of its period, or the coarse slot 15 periods ahead when it is due
  // later still.
  function automatic logic [STACK_W-1:0] cascade_dest(input logic [PERIOD_W-1:0] period,
                                                      input logic [ROUND_W-1:0] due);
    logic [PERIOD_W-1:0] ahead;
    ahead = due[ROUND_W-1:WHEEL_INDEX_W] - period;
    if (ahead == '0) begin
      return {1'b0, due[WHEEL_INDEX_W-1:0]};
    end else if (ahead < PERIOD_W'(WHEEL_SLOTS)) begin
      return {1'b1, due[WHEEL_INDEX_W+:WHEEL_INDEX_W]};
    end
    return {1'b1, WHEEL_INDEX_W'(period + PERIOD_W'(WHEEL_SLOTS - 1))};
  endfunction

  // Move a uniform coarse slot into the fine slot of its round
  function automatic ring_state_t splice(input ring_state_t ring,
                                         input logic [WHEEL_INDEX_W-1:0] index);
    ring_state_t result;
    logic [WHEEL_INDEX_W-1:0] fine;
    result = ring;
    fine = ring.first_due[index][WHEEL_INDEX_W-1:0];
    result.lists[{1'b0, fine}] = ring.lists[{1'b1, index}];
    result.map[{1'b0, fine}] = 1'b1;
    result.map[{1'b1, index}] = 1'b0;
    result.uniform[index] = 1'b0;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Head action and the filed entry
  // ---------------------------------------------------------------------------

  always_comb begin
    after_file = state;

    unique case (head_action)
      HEAD_STAY, HEAD_CREDIT, HEAD_NEW: begin
        after_file.head_valid  = 1'b1;
        after_file.head_sub    = (head_action == HEAD_NEW) ? op.next.sub : state.head_sub;
        after_file.head_cls    = op.next.cls;
        after_file.head_length = op.next.length;
        after_file.head_tier   = op.next.tier;
        unique case (head_action)
          HEAD_STAY: after_file.head_deficit = remainder;
          default:   after_file.head_deficit = remainder + WORK_DEFICIT_W'(op.quantum);
        endcase
      end
      HEAD_CLEAR: begin
        after_file.head_valid   = 1'b0;
        after_file.head_deficit = '0;
      end
      HEAD_TIER: after_file.head_tier = op.next.tier;
      default:   ;
    endcase

    // A head credited for one more round advances its ring, and a new period
    // takes its coarse slot, which the plan only allows when it is uniform.
    if (head_action == HEAD_CREDIT) begin
      after_file.ring[op.next.tier].round = state.ring[op.next.tier].round + 1'b1;
      if (after_file.ring[op.next.tier].round[WHEEL_INDEX_W-1:0] == '0) begin
        automatic
        logic [WHEEL_INDEX_W-1:0]
        index = after_file.ring[op.next.tier].round[WHEEL_INDEX_W+:WHEEL_INDEX_W];
        if (state.ring[op.next.tier].map[{1'b1, index}] && !far_slot(
                state.ring[op.next.tier].first_due[index][ROUND_W-1:WHEEL_INDEX_W],
                after_file.ring[op.next.tier].round[ROUND_W-1:WHEEL_INDEX_W]
            )) begin
          after_file.ring[op.next.tier] = splice(after_file.ring[op.next.tier], index);
        end
      end
    end

    filed      = file_entry;
    filed.due  = file_due;
    filed.lag  = file_lag;
    file_stack = stack_for(state.ring[file_ring].round[ROUND_W-1:WHEEL_INDEX_W], filed.due);
    file_empty = !state.ring[file_ring].map[file_stack];
    if (file) begin
      after_file.ring[file_ring].map[file_stack] = 1'b1;
      after_file.ring[file_ring].count = state.ring[file_ring].count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk target
  // ---------------------------------------------------------------------------
  // The target was found in stage 4 without the filed entry. An entry filed
  // into the walked ring ahead of that slot comes first in walk order, and
  // the walk then waits for a pass of its own.

  // The naming check of an operation is made before the wheel
  assign unused_op = ^{op.named_sub, op.misnamed};

  assign ring_walk = after_file.ring[walk_ring];

  always_comb begin
    logic [WHEEL_INDEX_W-1:0] first;
    first = ring_walk.round[WHEEL_INDEX_W+:WHEEL_INDEX_W] + 1'b1;
    filed_first = 1'b0;
    if (file && (file_ring == walk_ring)) begin
      if (mode == WALK_NONE) begin
        filed_first = 1'b1;
      end else if (!file_stack[WHEEL_INDEX_W]) begin
        filed_first = source[WHEEL_INDEX_W]
            || (file_stack[WHEEL_INDEX_W-1:0] < source[WHEEL_INDEX_W-1:0]);
      end else if (source[WHEEL_INDEX_W]) begin
        filed_first = (file_stack[WHEEL_INDEX_W-1:0] - first) < (source[WHEEL_INDEX_W-1:0] - first);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block examination
  // ---------------------------------------------------------------------------
  // The first entry that covers its frame becomes the head. Entries ahead of
  // it fell one round short through the reciprocal and are filed one round
  // later, and stale entries ahead of it are dropped. A stale entry whose
  // subscriber waits for it is kept and filed one round later as well, and
  // the first one is revived with the head that the subscriber waits with. A
  // cascade takes the run of entries that share a destination, stale or not.

  always_comb begin
    for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
      considered[pos] = (POS_W'(pos) >= top.head_pos)
          && ((top.head_block != top.tail_block) || (POS_W'(pos) <= top.tail_pos));
    end
  end

  // A second kept entry ends what the walk may take in this access, so that
  // each kept entry is revived in the round it stands in.
  always_comb begin
    cut     = 1'b0;
    cut_pos = '0;
    for (int pos = BLOCK_ENTRIES - 1; pos >= 0; pos--) begin
      if (revive && considered[pos] && kept[pos] && (POS_W'(pos) > revive_pos)) begin
        cut     = 1'b1;
        cut_pos = POS_W'(pos);
      end
    end
    for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
      walkable[pos] = considered[pos] && (!cut || (POS_W'(pos) < cut_pos));
    end
  end

  assign sendable = walkable & can_send & ~stale;
  assign found = |sendable;

  always_comb begin
    chosen = '0;
    for (int pos = BLOCK_ENTRIES - 1; pos >= 0; pos--) begin
      if (sendable[pos]) begin
        chosen = POS_W'(pos);
      end
    end
  end

  always_comb begin
    dropped = '0;
    for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
      leading[pos] = walkable[pos] && (!found || (POS_W'(pos) < chosen));
      passed[pos]  = leading[pos] && (!stale[pos] || kept[pos]);
      dropped      = dropped + (POS_W + 1)'(leading[pos] && stale[pos] && !kept[pos]);
    end
  end

  always_comb begin
    logic [PERIOD_W-1:0] period;
    logic same;
    period = round_next[ROUND_W-1:WHEEL_INDEX_W];
    same   = 1'b1;
    for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
      dest[pos] = cascade_dest(period, entry[pos].due);
    end
    for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
      if (considered[pos] && (dest[pos] != dest[top.head_pos])) begin
        same = 1'b0;
      end
      run[pos] = considered[pos] && same;
    end
  end

  // A walk that would append a second group of entries beside the filed one,
  // or that finds only the filed entry in its slot, waits for a pass of its
  // own.
  always_comb begin
    walk_blocked = 1'b0;
    if (mode == WALK_REFILE) begin
      walk_blocked = (block != top.head_block);
    end else if ((mode == WALK_NONE) || filed_first
        || ((mode != WALK_SKIP) && (block != top.head_block))) begin
      walk_blocked = 1'b1;
    end
    if (file && (mode != WALK_REFILE)) begin
      if ((mode == WALK_CASCADE) || (mode == WALK_SKIP) || (|passed)
          || ((file_ring == walk_ring) && (file_stack == source)
          && ((mode == WALK_SPLICE) || file_empty))) begin
        walk_blocked = 1'b1;
      end
    end
  end

  assign walk_done = walk && !walk_blocked;

  // ---------------------------------------------------------------------------
  // Walk and appends
  // ---------------------------------------------------------------------------

  always_comb begin
    ring_state_t ring;
    logic [STACK_W-1:0] slot;
    logic [POS_W:0] stop;
    logic same_list;

    state_wheel = after_file;
    pop_mask = '0;
    drop_mask = '0;
    pop_free = 1'b0;
    head_new = 1'b0;
    push_count = '0;
    push_entry = '0;
    push_ring = file_ring;
    push_stack = file_stack;
    push_empty = file_empty;
    revived = 1'b0;
    recirc = walk && (mode != WALK_REFILE) && ((mode != WALK_NONE) || filed_first) && walk_blocked;

    if (file) begin
      push_count    = (POS_W + 1)'(1);
      push_entry[0] = filed;
    end

    ring = ring_walk;
    slot = source;
    stop = (POS_W + 1)'(BLOCK_ENTRIES);
    if (walk_done && (mode == WALK_SKIP)) begin
      // the round enters the period, and the far slot stands for 16 later
      ring.round = round_next;
      state_wheel.ring[walk_ring] = ring;
      recirc = 1'b1;
    end else if (walk_done) begin
      unique case (mode)
        WALK_REFILE: begin
          // the head entry of the slot leaves, to be filed by the next step
          stop = (POS_W + 1)'(top.head_pos) + 1'b1;
          pop_mask[top.head_pos] = 1'b1;
          ring.count = ring.count - 1'b1;
          recirc = 1'b0;
        end
        WALK_CASCADE: begin
          if (!ring.cascading) begin
            ring.round     = round_next;
            ring.cascading = 1'b1;
          end
          for (int pos = BLOCK_ENTRIES - 1; pos >= 0; pos--) begin
            if (considered[pos] && !run[pos]) begin
              stop = (POS_W + 1)'(pos);
            end
          end
          pop_mask   = run;
          push_ring  = walk_ring;
          push_stack = dest[top.head_pos];
          push_empty = !ring.map[dest[top.head_pos]];
          for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
            if (run[pos]) begin
              push_entry[push_count[POS_W-1:0]] = entry[pos];
              push_count = push_count + 1'b1;
            end
          end
          ring.map[push_stack] = 1'b1;
          recirc = 1'b1;
        end
        default: begin
          if (mode == WALK_SPLICE) begin
            ring = splice(ring, source[WHEEL_INDEX_W-1:0]);
            slot = {1'b0, round_next[WHEEL_INDEX_W-1:0]};
          end
          ring.round = round_next;
          ring.count = ring.count - COUNT_W'(dropped);
          drop_mask  = leading & stale & ~kept;
          if (cut) begin
            stop = (POS_W + 1)'(cut_pos);
          end
          if (found) begin
            stop                     = (POS_W + 1)'(chosen) + 1'b1;
            ring.count               = ring.count - 1'b1;
            state_wheel.head_valid   = 1'b1;
            state_wheel.head_sub     = entry[chosen].sub;
            state_wheel.head_cls     = entry[chosen].cls;
            state_wheel.head_length  = entry[chosen].length;
            state_wheel.head_tier    = walk_ring;
            state_wheel.head_deficit = deficit[chosen];
          end
          pop_mask = leading;
          if (found) begin
            pop_mask[chosen] = 1'b1;
          end
          if (|passed) begin
            push_ring = walk_ring;
            push_stack = pass_stack;
            push_empty = pass_empty;
            ring.map[push_stack] = 1'b1;
          end
          for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
            if (passed[pos]) begin
              push_entry[push_count[POS_W-1:0]]     = entry[pos];
              push_entry[push_count[POS_W-1:0]].due = entry[pos].due + 1'b1;
              push_entry[push_count[POS_W-1:0]].lag = entry[pos].lag + 1'b1;
              if (revive && (POS_W'(pos) == revive_pos)) begin
                push_entry[push_count[POS_W-1:0]]     = revive_entry;
                push_entry[push_count[POS_W-1:0]].due = entry[pos].due + 1'b1;
                push_entry[push_count[POS_W-1:0]].lag = ROUND_W'(1);
              end
              push_count = push_count + 1'b1;
            end
          end
          revived = revive && leading[revive_pos];
          recirc = !found;
        end
      endcase

      // Entries are taken from the head. A list that also takes the filed
      // entry in this access continues with it, in the old tail block or in
      // the block allocated for it.
      same_list = file && (file_ring == walk_ring) && (file_stack == slot);
      if ((top.head_block == top.tail_block) && (stop > (POS_W + 1)'(top.tail_pos))) begin
        if (same_list && (top.tail_pos != POS_W'(BLOCK_ENTRIES - 1))) begin
          ring.lists[slot].head_pos = top.tail_pos + 1'b1;
        end else if (same_list) begin
          pop_free = 1'b1;
          head_new = 1'b1;
          ring.lists[slot].head_pos = '0;
        end else begin
          pop_free = 1'b1;
          ring.map[slot] = 1'b0;
          if (slot[WHEEL_INDEX_W]) begin
            ring.uniform[slot[WHEEL_INDEX_W-1:0]] = 1'b0;
            ring.cascading = 1'b0;
          end
        end
      end else if (stop == (POS_W + 1)'(BLOCK_ENTRIES)) begin
        pop_free = 1'b1;
        ring.lists[slot].head_block = link_next;
        ring.lists[slot].head_pos = '0;
      end else begin
        ring.lists[slot].head_pos = stop[POS_W-1:0];
      end
      state_wheel.ring[walk_ring] = ring;
    end

    // Appends fill the tail block from the position after the tail, then a
    // new block from position 0. An empty slot starts in a new block.
    push_valid = (push_count != '0);
    push_new = 1'b0;
    push_block = state_wheel.ring[push_ring].lists[push_stack].tail_block;
    bank_wr_en = '0;
    bank_wr_new = '0;
    bank_wr_data = '0;
    if (push_valid) begin
      automatic logic [POS_W-1:0] old_pos = state_wheel.ring[push_ring].lists[push_stack].tail_pos;
      automatic
      logic [POS_W:0]
      room = push_empty ? '0 : (POS_W + 1)'(BLOCK_ENTRIES - 1) - (POS_W + 1)'(old_pos);
      for (int index = 0; index < BLOCK_ENTRIES; index++) begin
        if ((POS_W + 1)'(index) < push_count) begin
          automatic logic [POS_W-1:0] bank;
          if ((POS_W + 1)'(index) < room) begin
            bank = old_pos + 1'b1 + POS_W'(index);
          end else begin
            bank = POS_W'((POS_W + 1)'(index) - room);
            bank_wr_new[bank] = 1'b1;
          end
          bank_wr_en[bank]   = 1'b1;
          bank_wr_data[bank] = push_entry[index];
        end
      end
      if (push_count > room) begin
        push_new = 1'b1;
        state_wheel.ring[push_ring].lists[push_stack].tail_pos = POS_W'(push_count - room - 1'b1);
      end else begin
        state_wheel.ring[push_ring].lists[push_stack].tail_pos = old_pos + POS_W'(push_count);
      end
      if (push_empty) begin
        state_wheel.ring[push_ring].lists[push_stack].head_pos = '0;
      end

      // A coarse slot keeps its earliest due round, and stays uniform while
      // every entry is due in that round. Every distance from the current
      // round is formed at once, and the earliest is found by a tree of
      // compares rather than by one compare after another.
      if (push_stack[WHEEL_INDEX_W]) begin
        automatic logic [WHEEL_INDEX_W-1:0] index = push_stack[WHEEL_INDEX_W-1:0];
        automatic logic [ROUND_W-1:0] round = state_wheel.ring[push_ring].round;
        automatic
        logic [ROUND_W-1:0]
        first = push_empty ? push_entry[0].due : state_wheel.ring[push_ring].first_due[index];
        automatic logic keep = push_empty || state_wheel.ring[push_ring].uniform[index];
        automatic logic [ROUND_W-1:0] first_distance = first - round;
        automatic logic [BLOCK_ENTRIES-1:0] pushed;
        automatic logic [BLOCK_ENTRIES-1:0][ROUND_W-1:0] distance;
        automatic logic low_second;
        automatic logic high_second;
        automatic logic high_first;
        automatic logic [ROUND_W-1:0] low_due;
        automatic logic [ROUND_W-1:0] low_distance;
        automatic logic [ROUND_W-1:0] high_due;
        automatic logic [ROUND_W-1:0] high_distance;
        automatic logic [ROUND_W-1:0] pushed_due;
        automatic logic [ROUND_W-1:0] pushed_distance;
        for (int entry_index = 0; entry_index < BLOCK_ENTRIES; entry_index++) begin
          pushed[entry_index]   = (POS_W + 1)'(entry_index) < push_count;
          distance[entry_index] = push_entry[entry_index].due - round;
          if (pushed[entry_index] && (push_entry[entry_index].due != first)) begin
            keep = 1'b0;
          end
        end

        // pairs, then the pushed entries, then the slot's old earliest round
        low_second = pushed[1] && (distance[1] < distance[0]);
        low_due = low_second ? push_entry[1].due : push_entry[0].due;
        low_distance = low_second ? distance[1] : distance[0];
        high_second = pushed[3] && (distance[3] < distance[2]);
        high_due = high_second ? push_entry[3].due : push_entry[2].due;
        high_distance = high_second ? distance[3] : distance[2];
        high_first = pushed[2] && (high_distance < low_distance);
        pushed_due = high_first ? high_due : low_due;
        pushed_distance = high_first ? high_distance : low_distance;
        state_wheel.ring[push_ring].uniform[index] = keep;
        state_wheel.ring[push_ring].first_due[index] = (pushed_distance < first_distance) ?
            pushed_due : first;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  // A walk that takes a head from the current round keeps the next entry of
  // the block that can send, or the entry filed behind the head when the head
  // was the last of its slot. A filing into the empty slot of the round after
  // the current one is the next candidate, in the coarse slot of the next
  // period when the current round ends its period. Re-keys,
  // refiles, cascades and skips drop the candidates, because they move
  // entries without a walk that names the new ones.

  logic [BLOCK_ENTRIES-1:0] behind;
  logic [        POS_W-1:0] behind_pos;
  logic                     walk_taken;
  logic                     slot_last;
  logic                     next_moved;
  logic                     next_slot;
  logic [WHEEL_INDEX_W-1:0] file_round_index;

  always_comb begin
    behind_pos = '0;
    for (int pos = BLOCK_ENTRIES - 1; pos >= 0; pos--) begin
      behind[pos] = sendable[pos] && (POS_W'(pos) > chosen);
      if (behind[pos]) begin
        behind_pos = POS_W'(pos);
      end
    end
  end

  assign walk_slot_same = file && (file_ring == walk_ring) && (file_stack == ((mode == WALK_SPLICE) ?
      {1'b0, round_next[WHEEL_INDEX_W-1:0]} : source));
  assign walk_taken = walk_done && found && ((mode == WALK_FINE) || (mode == WALK_SPLICE));
  assign slot_last = (top.head_block == top.tail_block) && (chosen == top.tail_pos);
  assign next_moved = state_wheel.ring[state.next.ring].round != state.ring[state.next.ring].round;
  assign file_round_index = state_wheel.ring[file_ring].round[WHEEL_INDEX_W-1:0];
  assign next_slot = file && file_sends && file_empty && !op.refile && !op.rekey
      && (state_wheel.ring[file_ring].round[ROUND_W-1:WHEEL_INDEX_W]
      == state.ring[file_ring].round[ROUND_W-1:WHEEL_INDEX_W])
      && ((file_round_index != '1) ? (!file_stack[WHEEL_INDEX_W]
      && (file_stack[WHEEL_INDEX_W-1:0] == file_round_index + 1'b1)) :
      (filed.due == state_wheel.ring[file_ring].round + 1'b1));

  always_comb begin
    state_next = state_wheel;

    // current candidate
    if (walk_taken) begin
      state_next.current      = '0;
      state_next.current.ring = walk_ring;
      if (|behind) begin
        state_next.current.valid  = 1'b1;
        state_next.current.sub    = entry[behind_pos].sub;
        state_next.current.cls    = entry[behind_pos].cls;
        state_next.current.length = entry[behind_pos].length;
      end else if (slot_last && walk_slot_same && file_sends) begin
        state_next.current.valid  = 1'b1;
        state_next.current.sub    = filed.sub;
        state_next.current.cls    = filed.cls;
        state_next.current.length = filed.length;
      end
    end else if (walk || ((head_action != HEAD_STAY) && (head_action != HEAD_KEEP)
        && (head_action != HEAD_TIER))) begin
      state_next.current.valid = 1'b0;
    end

    // drained rounds
    if (head_action == HEAD_NEW) begin
      state_next.drained = 2'b11;
    end else if (head_action == HEAD_CREDIT) begin
      state_next.drained[op.next.tier] = 1'b1;
    end
    if (walk_taken) begin
      state_next.drained[walk_ring] = slot_last && !walk_slot_same;
    end else if (walk_done) begin
      state_next.drained[walk_ring] = 1'b0;
    end

    // next candidate
    if ((head_action == HEAD_NEW) || (head_action == HEAD_CREDIT) || next_moved) begin
      state_next.next.valid = 1'b0;
    end
    if (next_slot && !state_next.next.valid) begin
      state_next.next.valid  = 1'b1;
      state_next.next.ring   = file_ring;
      state_next.next.sub    = filed.sub;
      state_next.next.cls    = filed.cls;
      state_next.next.length = filed.length;
    end

    // An excess candidate is not walked while the committed ring holds entries.
    if (file && (file_ring == TIER_COMMITTED)) begin
      if (state_next.current.ring == TIER_EXCESS) begin
        state_next.current.valid = 1'b0;
      end
      if (state_next.next.ring == TIER_EXCESS) begin
        state_next.next.valid = 1'b0;
      end
    end
    if (op.refile || op.rekey) begin
      state_next.current.valid = 1'b0;
      state_next.next.valid    = 1'b0;
      state_next.drained       = '0;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{op.kind, op.out_kind, op.group, op.cfg_bank, op.served_length,
                           op.rekey, op.shaped,
                           op.next.valid, op.next.length, op.quantum_recip, op.refile,
                           op.refile_pop, op.refile_file, op.refile_ring, op.refile_stack, op.answered, op.followable,
                           file_entry.due, file_entry.lag, revive_entry.due, revive_entry.lag};

endmodule
