// =============================================================================
// vhq_mode_route.sv
// Subscriber records routed to the group's engine
// =============================================================================

module vhq_mode_route
  import vhq_pkg::*;
#(
    parameter  int unsigned NUM_GROUPS   = 256,
    parameter  int unsigned NUM_HEAPS    = 8,
    parameter  int unsigned HEAP_ENTRIES = 341,
    localparam int unsigned ACTIVE_W   = SUB_W + 1,
    localparam int unsigned PENDING_W  = 3
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // records from the class selector
    input  logic                                     csel_route_head_valid,
    output logic                                     csel_route_head_ready,
    input  sub_head_t                                csel_route_head,
    // DWRR engine
    output logic                                     route_dwrr_head_valid,
    input  logic                                     route_dwrr_head_ready,
    output sub_head_t                                route_dwrr_head,
    // heap engines, one register per engine
    output logic      [ NUM_HEAPS-1:0]               route_heap_head_valid,
    input  logic      [ NUM_HEAPS-1:0]               route_heap_head_ready,
    output sub_head_t [ NUM_HEAPS-1:0]               route_heap_head,
    // group records taken by the port stage
    input  logic                                     merge_route_taken,
    input  logic      [   GROUP_W-1:0]               merge_route_group,
    input  logic                                     merge_route_reselect,
    // mode changes
    input  logic                                     bind_route_valid,
    output logic                                     bind_route_ready,
    input  logic      [   GROUP_W-1:0]               bind_route_group,
    input  logic                                     bind_route_heap,
    input  logic      [    HEAP_W-1:0]               bind_route_engine,
    // migration of a backlogged group
    output logic                                     route_move_start,
    output logic      [   GROUP_W-1:0]               route_move_group,
    output logic                                     route_move_from_heap,
    output logic      [    HEAP_W-1:0]               route_move_from_engine,
    output logic                                     route_move_to_heap,
    output logic      [    HEAP_W-1:0]               route_move_to_engine,
    output logic                                     route_move_owed_none,
    output logic                                     route_move_scan,
    output logic                                     route_move_unfiled,
    output logic                                     route_guard_valid,
    output logic      [   GROUP_W-1:0]               route_guard_group,
    input  logic                                     move_busy,
    input  logic      [   GROUP_W-1:0]               move_group,
    input  logic                                     move_carried,
    input  logic                                     move_carried_seen,
    input  logic                                     move_done,
    input  logic                                     move_to_heap,
    input  logic      [    HEAP_W-1:0]               move_to_engine,
    input  logic                                     move_route_valid,
    output logic                                     move_route_ready,
    input  sub_head_t                                move_route_head,
    input  logic                                     move_route_heap,
    input  logic      [    HEAP_W-1:0]               move_route_engine,
    input  logic                                     move_route_reports = 1'b0,
    input  logic                                     move_leave = 1'b0,
    input  logic                                     move_hold_off = 1'b0,
    // group state
    output logic      [NUM_GROUPS-1:0]               route_heap_mode,
    output logic      [NUM_GROUPS-1:0][  HEAP_W-1:0] route_heap_engine,
    output logic      [NUM_GROUPS-1:0]               route_group_quiet,
    output logic      [NUM_GROUPS-1:0][ACTIVE_W-1:0] route_group_active,
    output logic                                     route_hold_empty,
    // every record taken, one cycle later
    output logic                                     route_mirror_valid,
    output sub_head_t                                route_mirror_head
);

  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned HOLD_DEPTH = 4;
  localparam int unsigned HOLD_COUNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned HEAP_OUT_DEPTH = 2;
  localparam int unsigned HEAP_OUT_COUNT_W = $clog2(HEAP_OUT_DEPTH + 1);
  localparam int unsigned PICK_LEAVES = 1 << GROUP_INDEX_W;

  // Heap size compares of one group, after its next count change
  typedef struct packed {
    logic above;
    logic at;
    logic below;
  } full_t;

  // Record taken, for the counts and the head-length mirror
  typedef struct packed {
    logic      move;
    logic      drop;
    logic      dest;
    logic      carried;
    logic      reports;
    sub_head_t head;
  } taken_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic      [   NUM_GROUPS-1:0]                       mode_heap_q;
  logic      [   NUM_GROUPS-1:0][          HEAP_W-1:0] engine_q;
  logic      [   NUM_GROUPS-1:0][        ACTIVE_W-1:0] active_q;
  logic      [   NUM_GROUPS-1:0][       PENDING_W-1:0] pending_q;

  // input record
  logic      [GROUP_INDEX_W-1:0]                       in_group;
  logic                                                in_moving;
  logic                                                in_guarded;
  logic                                                in_hold;
  logic                                                in_heap;
  logic      [       HEAP_W-1:0]                       in_engine;

  // held records of the migrating group
  logic                                                hold_push;
  logic                                                hold_pop;
  logic                                                hold_release;
  logic                                                hold_valid;
  sub_head_t                                           hold_head;
  logic      [ HOLD_COUNT_W-1:0]                       hold_count;
  logic                                                hold_room;
  logic      [GROUP_INDEX_W-1:0]                       hold_group_q;
  logic                                                hold_heap_q;
  logic      [       HEAP_W-1:0]                       hold_engine_q;

  // heap output registers
  logic      [    NUM_HEAPS-1:0]                       heap_out_push;
  logic      [    NUM_HEAPS-1:0][HEAP_OUT_COUNT_W-1:0] heap_out_count;
  logic      [    NUM_HEAPS-1:0]                       heap_out_free;
  logic                                                heap_out_room;
  logic                                                heap_out_empty;

  // heap size compares per group
  full_t     [   NUM_GROUPS-1:0]                       full_q;

  // output choice
  logic                                                out_valid;
  sub_head_t                                           out_head;
  logic                                                out_heap;
  logic      [       HEAP_W-1:0]                       out_engine;
  logic                                                out_ready;
  logic                                                out_normal;
  logic                                                out_waits;
  logic                                                use_release;
  logic                                                use_move;
  logic                                                use_input;
  logic                                                out_drop;
  logic                                                bind_due;

  // groups with an activation left unfiled
  logic      [   NUM_GROUPS-1:0]                       overflow_q;
  logic                                                overflow_pick_valid_q;
  logic      [GROUP_INDEX_W-1:0]                       overflow_pick_q;

  // counts, one cycle after the record is taken
  logic                                                taken_valid_q;
  taken_t                                              taken_q;
  logic                                                in_taken;
  logic                                                move_taken;
  logic      [GROUP_INDEX_W-1:0]                       count_group;
  logic                                                in_served;
  logic                                                in_joins;
  logic                                                in_leaves;
  logic                                                in_reports;
  logic                                                move_reports;
  logic      [GROUP_INDEX_W-1:0]                       out_group;
  logic      [GROUP_INDEX_W-1:0]                       flip_group;
  logic      [GROUP_INDEX_W-1:0]                       moving_group;
  logic                                                flip;

  // Reduced builds use only the low group bits
  logic                                                unused_group_bits;
  assign unused_group_bits = ^{csel_route_head.decide.group, merge_route_group, bind_route_group,
                               move_group};

  assign in_group = GROUP_INDEX_W'(csel_route_head.decide.group);
  assign out_group = GROUP_INDEX_W'(merge_route_group);
  assign flip_group = GROUP_INDEX_W'(bind_route_group);
  assign moving_group = GROUP_INDEX_W'(move_group);

  // ---------------------------------------------------------------------------
  // Counts in flight
  // ---------------------------------------------------------------------------
  // The counts follow a taken record one cycle later. A decision on a count
  // in the cycle after a record of the same group was taken adds that record.

  logic                     taken_normal;
  logic                     taken_joins;
  logic                     taken_leaves;
  logic [GROUP_INDEX_W-1:0] taken_group;

  assign taken_group = GROUP_INDEX_W'(taken_q.head.decide.group);
  assign taken_normal = taken_valid_q && !taken_q.move;
  assign taken_joins = (taken_q.head.kind == SUB_EV_ACTIVATE) && !taken_q.head.shaped;
  assign taken_leaves = ((taken_q.head.kind == SUB_EV_SERVED) ||
                         (taken_q.head.kind == SUB_EV_RESELECT)) &&
      (!taken_q.head.head.valid || taken_q.head.shaped);

  // A group is full when one more activation would take its heap past its size
  function automatic logic group_full(input full_t full, input logic joining, input logic leaving);
    logic result;
    result = full.at;
    if (joining && !leaving) begin
      result = full.below;
    end else if (leaving && !joining) begin
      result = full.above;
    end
    return result;
  endfunction

  // Compares of a count after one join or leave, taken against constants so
  // that they run beside the count's adder and not behind it
  function automatic full_t full_after(input logic [ACTIVE_W-1:0] active, input logic joining);
    full_t result;
    if (joining) begin
      result.above = active >= ACTIVE_W'(HEAP_ENTRIES);
      result.at    = active >= ACTIVE_W'(HEAP_ENTRIES - 1);
      result.below = active >= ACTIVE_W'(HEAP_ENTRIES - 2);
    end else begin
      result.above = active >= ACTIVE_W'(HEAP_ENTRIES + 2);
      result.at    = active >= ACTIVE_W'(HEAP_ENTRIES + 1);
      result.below = active >= ACTIVE_W'(HEAP_ENTRIES);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Input record
  // ---------------------------------------------------------------------------
  // Records of a migrating group wait in the hold buffer until the
  // destination has answered the activation of the committed head, and go to
  // the destination from then on. A heap engine checks a served record
  // against a head it has committed, so the record must not overtake that
  // activation. Held records leave first, and later records of the group
  // queue behind them.

  logic in_taken_ahead;
  logic hold_mine;
  logic hold_ok;

  assign in_taken_ahead = taken_normal && (taken_group == in_group);
  assign hold_mine = hold_valid && (in_group == hold_group_q);
  assign hold_ok = !hold_valid || hold_mine;
  assign in_moving  = csel_route_head_valid &&
      ((move_busy && (in_group == moving_group)) || (!move_busy && hold_mine));
  assign in_heap = (in_moving && move_busy) ? move_to_heap : mode_heap_q[in_group];
  assign in_engine = (in_moving && move_busy) ? move_to_engine : engine_q[in_group];
  assign in_guarded = csel_route_head_valid && (csel_route_head.kind == SUB_EV_ACTIVATE) &&
      !csel_route_head.shaped && in_heap &&
      group_full(
      full_q[in_group], in_taken_ahead && taken_joins, in_taken_ahead && taken_leaves
  );
  assign in_hold = in_moving && !move_hold_off && ((move_busy && !move_carried_seen) || hold_mine);

  // ---------------------------------------------------------------------------
  // Heap size guard
  // ---------------------------------------------------------------------------
  // An activation that would take a heap past its size is taken from the
  // class selector and dropped. It is counted as a child, its subscriber stays
  // backlogged in the queue table, and the group is flagged. The group's move
  // to DWRR starts when the sequencer is free and files the subscriber from
  // its scan, so no record waits for another group's migration.

  logic hold_guarded;
  logic hold_taken_ahead;
  logic guard_start;
  logic [GROUP_INDEX_W-1:0] guard_group;
  logic [NUM_GROUPS-1:0] overflow_set;
  logic [NUM_GROUPS-1:0] overflow_clear;
  logic [NUM_GROUPS-1:0] overflow_heap;

  assign hold_taken_ahead = taken_normal && (taken_group == hold_group_q);
  assign hold_guarded     = (hold_head.kind == SUB_EV_ACTIVATE) && !hold_head.shaped &&
      hold_heap_q && group_full(
      full_q[hold_group_q], hold_taken_ahead && taken_joins, hold_taken_ahead && taken_leaves
  );
  assign out_drop = (use_release && hold_guarded) || (use_input && in_guarded);

  // A flag is dropped once its group starts a move to DWRR, or when its group
  // is in DWRR and not moving to a heap. The move's scan finds every
  // activation dropped before it starts.
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      overflow_set[group] = taken_valid_q && taken_q.drop && (taken_group == GROUP_INDEX_W'(group));
      overflow_clear[group] = (route_move_start && !route_move_to_heap &&
          (GROUP_INDEX_W'(route_move_group) == GROUP_INDEX_W'(group))) ||
          (!mode_heap_q[group] && !(move_busy && move_to_heap &&
          (moving_group == GROUP_INDEX_W'(group))));
    end
  end

  assign overflow_heap = overflow_q & mode_heap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
    end else begin
      overflow_q <= (overflow_q | overflow_set) & ~overflow_clear;
    end
  end

  // Lowest flagged group, found by a binary tree
  logic [PICK_LEAVES-1:0]                    pick_any  [GROUP_INDEX_W+1];
  logic [PICK_LEAVES-1:0][GROUP_INDEX_W-1:0] pick_index[GROUP_INDEX_W+1];

  always_comb begin
    for (int level = 0; level <= GROUP_INDEX_W; level++) begin
      pick_any[level]   = '0;
      pick_index[level] = '0;
    end
    for (int leaf = 0; leaf < NUM_GROUPS; leaf++) begin
      pick_any[0][leaf] = overflow_heap[leaf];
    end
    for (int level = 1; level <= GROUP_INDEX_W; level++) begin
      for (int node = 0; node < (PICK_LEAVES >> level); node++) begin
        pick_any[level][node] = pick_any[level-1][2*node] || pick_any[level-1][2*node+1];
        if (pick_any[level-1][2*node]) begin
          pick_index[level][node] = pick_index[level-1][2*node];
        end else begin
          pick_index[level][node] = pick_index[level-1][2*node+1] |
              GROUP_INDEX_W'(1 << (level - 1));
        end
      end
    end
  end

  // Flagged group picked a cycle ahead of its move
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_pick_valid_q <= 1'b0;
      overflow_pick_q       <= '0;
    end else begin
      overflow_pick_valid_q <= pick_any[GROUP_INDEX_W][0];
      overflow_pick_q       <= pick_any[GROUP_INDEX_W][0] ? pick_index[GROUP_INDEX_W][0] : '0;
    end
  end

  assign guard_start = !move_busy && !hold_valid && overflow_pick_valid_q &&
      overflow_heap[overflow_pick_q];
  assign guard_group = overflow_pick_q;

  assign route_guard_valid = guard_start;
  assign route_guard_group = GROUP_W'(guard_group);

  // ---------------------------------------------------------------------------
  // Hold buffer
  // ---------------------------------------------------------------------------
  // Only one group is held at a time. Its destination is taken with its
  // first record, follows the migration while the group migrates, and is
  // kept afterwards, when it is also the group's mode.

  assign hold_room = 32'(hold_count) < HOLD_DEPTH;
  assign hold_push = in_hold && hold_room && hold_ok;
  assign hold_release = hold_valid && (!move_busy || move_carried_seen);
  assign hold_pop = use_release && out_ready;

  vhq_qtab_fifo #(
      .DEPTH(HOLD_DEPTH),
      .WIDTH($bits(sub_head_t))
  ) u_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (hold_push),
      .push_data(csel_route_head),
      .pop_valid(hold_valid),
      .pop_ready(hold_pop),
      .pop_data (hold_head),
      .count    (hold_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_group_q  <= '0;
      hold_heap_q   <= 1'b0;
      hold_engine_q <= '0;
    end else if (hold_push && !hold_valid) begin
      hold_group_q  <= in_group;
      hold_heap_q   <= in_heap;
      hold_engine_q <= in_engine;
    end else if (move_busy && (hold_group_q == moving_group)) begin
      hold_heap_q   <= move_to_heap;
      hold_engine_q <= move_to_engine;
    end
  end

  // ---------------------------------------------------------------------------
  // Output choice
  // ---------------------------------------------------------------------------
  // Released records go first, then the migration's own records, then the
  // input. A migration adds two records per child to the stream. A record of
  // the migration for the DWRR engine waits until the heap output register
  // is empty, so it never overtakes the reselect sent to a heap before it.

  assign use_release = hold_release;
  assign use_move = !use_release && move_route_valid;
  assign use_input = !use_release && !use_move && csel_route_head_valid && !in_hold &&
      !(bind_due && (in_group == flip_group));

  always_comb begin
    out_valid  = 1'b0;
    out_head   = csel_route_head;
    out_heap   = in_heap;
    out_engine = in_engine;
    if (use_release) begin
      out_valid  = 1'b1;
      out_head   = hold_head;
      out_heap   = hold_heap_q;
      out_engine = hold_engine_q;
    end else if (use_move) begin
      out_valid  = 1'b1;
      out_head   = move_route_head;
      out_heap   = move_route_heap;
      out_engine = move_route_engine;
    end else if (use_input) begin
      out_valid = 1'b1;
    end
  end

  assign out_waits = use_move && !out_heap && !heap_out_empty;
  assign out_ready = out_drop || (out_heap ? heap_out_room : (route_dwrr_head_ready && !out_waits));

  assign route_dwrr_head_valid = out_valid && !out_heap && !out_waits;
  assign route_dwrr_head = out_head;

  assign csel_route_head_ready = in_hold ? (hold_room && hold_ok) : (use_input && out_ready);
  assign move_route_ready = use_move && out_ready;

  // ---------------------------------------------------------------------------
  // Heap output registers
  // ---------------------------------------------------------------------------
  // Each heap engine takes its records from its own two-entry register, so
  // the router's choice and the register's read select reach one engine's
  // input and not all of them.

  always_comb begin
    heap_out_room  = 1'b0;
    heap_out_empty = 1'b1;
    for (int engine = 0; engine < NUM_HEAPS; engine++) begin
      heap_out_free[engine] = 32'(heap_out_count[engine]) < HEAP_OUT_DEPTH;
      heap_out_push[engine] = out_valid && out_heap && !out_drop &&
          (out_engine == HEAP_W'(engine)) && heap_out_free[engine];
      if (out_engine == HEAP_W'(engine)) begin
        heap_out_room = heap_out_free[engine];
      end
      if (heap_out_count[engine] != '0) begin
        heap_out_empty = 1'b0;
      end
    end
  end

  for (genvar engine = 0; engine < NUM_HEAPS; engine++) begin : g_heap_out
    vhq_qtab_fifo #(
        .DEPTH(HEAP_OUT_DEPTH),
        .WIDTH($bits(sub_head_t))
    ) u_heap_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (heap_out_push[engine]),
        .push_data(out_head),
        .pop_valid(route_heap_head_valid[engine]),
        .pop_ready(route_heap_head_ready[engine]),
        .pop_data (route_heap_head[engine]),
        .count    (heap_out_count[engine])
    );
  end

  // ---------------------------------------------------------------------------
  // Taken records
  // ---------------------------------------------------------------------------

  assign out_normal = out_valid && !use_move;
  assign in_taken   = out_normal && out_ready;
  assign move_taken = use_move && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid_q <= 1'b0;
    end else begin
      taken_valid_q <= in_taken || move_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (in_taken || move_taken) begin
      taken_q.move    <= use_move;
      taken_q.drop    <= out_drop;
      taken_q.dest    <= move_busy && !move_hold_off &&
          (GROUP_INDEX_W'(out_head.decide.group) == moving_group);
      taken_q.carried <= move_carried;
      taken_q.reports <= use_move && move_route_reports;
      taken_q.head    <= out_head;
    end
  end

  // A dropped activation is written to the mirror as a subscriber that its
  // structure does not hold, so the move scan finds it by its group
  always_comb begin
    route_mirror_head = taken_q.head;
    if (taken_q.drop) begin
      route_mirror_head.kind       = SUB_EV_SERVED;
      route_mirror_head.head.valid = 1'b0;
    end
  end

  assign route_mirror_valid = taken_valid_q;

  // ---------------------------------------------------------------------------
  // Active children and records owed per group
  // ---------------------------------------------------------------------------
  // Both engines send a group record for every served record and reselect,
  // and for an activation into an empty group. A shaped activation and a
  // re-key send none and leave the count as it is, and a shaped service takes
  // its child out. A group with no child and no record owed has nothing left
  // in either engine, so its mode can change.
  //
  // While a group migrates, its records to the destination report by the
  // destination's own child count. The migration's records move children
  // between engines and leave the active count as it is. Its reselects are
  // answered to the migration only, and so is the activation of the carried
  // head, the first record into the destination.

  logic [ACTIVE_W-1:0] dest_active_q;
  logic                dest_here;

  assign count_group = taken_group;
  assign dest_here = taken_q.dest;
  assign in_served = (taken_q.head.kind == SUB_EV_SERVED) || (taken_q.head.kind == SUB_EV_RESELECT);
  assign in_joins = taken_joins;
  assign in_leaves = taken_leaves;
  assign in_reports   = in_served || (in_joins && !taken_q.drop &&
      (dest_here ? (dest_active_q == '0) : (active_q[count_group] == '0)));
  assign move_reports = taken_valid_q && taken_q.move && in_joins &&
      ((taken_q.carried && (dest_active_q == '0)) || taken_q.reports);

  // An engine may send a reselect record unasked when the tier of a group's
  // head changes (a re-head). A reselect record taken while the group owes
  // none is such a re-head and leaves the counts alone. When a re-head meets
  // an owed reselect, the first of the two taken counts as the answer and
  // the second as the re-head, which gives the same counts once both are in.
  logic [NUM_GROUPS-1:0][PENDING_W-1:0] reselect_owed_q;
  logic                                 taken_reselect;
  logic                                 out_rehead;

  assign taken_reselect = taken_q.head.kind == SUB_EV_RESELECT;
  assign out_rehead = merge_route_taken && merge_route_reselect &&
      (reselect_owed_q[out_group] == '0) &&
      !(taken_normal && taken_reselect && (taken_group == out_group));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reselect_owed_q <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        logic owed_here;
        logic answered_here;
        owed_here = taken_normal && taken_reselect && (count_group == GROUP_INDEX_W'(group));
        answered_here = merge_route_taken && merge_route_reselect && !out_rehead &&
            (out_group == GROUP_INDEX_W'(group));
        if (owed_here != answered_here) begin
          reselect_owed_q[group] <= owed_here ? reselect_owed_q[group] + 1'b1 :
              reselect_owed_q[group] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= '0;
      full_q    <= '0;
      pending_q <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        logic in_here;
        logic out_here;
        logic report_here;
        in_here = taken_normal && (count_group == GROUP_INDEX_W'(group));
        out_here = merge_route_taken && !out_rehead && (out_group == GROUP_INDEX_W'(group));
        report_here = (in_here && in_reports) ||
            (move_reports && (count_group == GROUP_INDEX_W'(group)));
        if (in_here && (in_joins || in_leaves)) begin
          active_q[group] <= in_joins ? active_q[group] + 1'b1 : active_q[group] - 1'b1;
          full_q[group]   <= full_after(active_q[group], in_joins);
        end else if (move_leave && (moving_group == GROUP_INDEX_W'(group))) begin
          active_q[group] <= active_q[group] - 1'b1;
          full_q[group]   <= full_after(active_q[group], 1'b0);
        end
        if (report_here != out_here) begin
          pending_q[group] <= out_here ? pending_q[group] - 1'b1 : pending_q[group] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dest_active_q <= '0;
    end else if (route_move_start) begin
      dest_active_q <= '0;
    end else if ((taken_normal && dest_here && !taken_q.drop && (in_joins || in_leaves)) ||
                 (taken_valid_q && taken_q.move && in_joins)) begin
      dest_active_q <= in_joins ? dest_active_q + 1'b1 : dest_active_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Mode table
  // ---------------------------------------------------------------------------
  // A quiet group flips at once, but not in a cycle in which the input holds
  // a record of it, because such a record is routed by the old mode. Records
  // still in the heap output register or not yet counted also hold the flip.
  // A group with children is migrated, and flips when the migration ends.

  logic flip_blocked;
  logic flip_counting;

  assign flip_blocked  = (move_busy && (moving_group == flip_group)) ||
      (hold_valid && (hold_group_q == flip_group));
  assign flip_counting = taken_valid_q && (taken_group == flip_group);
  assign flip = bind_route_valid && bind_route_ready;

  always_comb begin
    bind_route_ready = (active_q[flip_group] == '0) && (pending_q[flip_group] == '0) &&
        !(csel_route_head_valid && (in_group == flip_group)) && !flip_blocked &&
        !flip_counting && heap_out_empty;
  end

  // A group enters a heap only with room for one more activation, which can
  // reach its old engine in the cycle the migration starts. A group with a
  // record still to be counted waits a cycle, so its count is exact.
  logic bind_start;

  // A busy group that is due to migrate takes no record for a cycle, so its
  // last record is counted and the migration can start. Without this a group
  // whose records come back to back would wait for a gap.
  assign bind_due = bind_route_valid && !bind_route_ready && !move_busy && !hold_valid &&
      (active_q[flip_group] != '0) && (mode_heap_q[flip_group] != bind_route_heap) &&
      !(bind_route_heap && full_q[flip_group].below);

  assign bind_start = bind_due && !flip_counting;

  assign route_move_start = guard_start || bind_start;
  assign route_move_group = guard_start ? GROUP_W'(guard_group) : bind_route_group;
  assign route_move_from_heap = guard_start ? mode_heap_q[guard_group] : mode_heap_q[flip_group];
  assign route_move_from_engine = guard_start ? engine_q[guard_group] : engine_q[flip_group];
  assign route_move_to_heap = !guard_start && bind_route_heap;
  assign route_move_to_engine = guard_start ? '0 : bind_route_engine;
  // The move files unfiled subscribers when its group had left any, and one
  // dropped in the cycle the move starts is seen by the flag a cycle later
  assign route_move_scan = guard_start || overflow_q[flip_group];
  assign route_move_unfiled = overflow_q[moving_group];

  assign route_move_owed_none   = (pending_q[moving_group] == '0) &&
      !(taken_valid_q && (taken_group == moving_group));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_heap_q <= '0;
      engine_q    <= '0;
    end else begin
      if (flip) begin
        mode_heap_q[flip_group] <= bind_route_heap;
        engine_q[flip_group]    <= bind_route_engine;
      end
      if (move_done) begin
        mode_heap_q[moving_group] <= move_to_heap;
        engine_q[moving_group]    <= move_to_engine;
      end
    end
  end

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      route_group_quiet[group] = (active_q[group] == '0) && (pending_q[group] == '0) &&
          !(taken_valid_q && (taken_group == GROUP_INDEX_W'(group)));
    end
  end

  assign route_heap_mode    = mode_heap_q;
  assign route_heap_engine  = engine_q;
  assign route_group_active = active_q;
  assign route_hold_empty   = !hold_valid && heap_out_empty;

endmodule
