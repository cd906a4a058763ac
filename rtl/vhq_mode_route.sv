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
    input  logic                                  clk,
    input  logic                                  rst_n,
    // records from the class selector
    input  logic                                  csel_route_head_valid,
    output logic                                  csel_route_head_ready,
    input  sub_head_t                             csel_route_head,
    // DWRR engine
    output logic                                  route_dwrr_head_valid,
    input  logic                                  route_dwrr_head_ready,
    output sub_head_t                             route_dwrr_head,
    // heap engines, one payload for all
    output logic      [ NUM_HEAPS-1:0]            route_heap_head_valid,
    input  logic      [ NUM_HEAPS-1:0]            route_heap_head_ready,
    output sub_head_t                             route_heap_head,
    // group records taken by the port stage
    input  logic                                  merge_route_taken,
    input  logic      [   GROUP_W-1:0]            merge_route_group,
    // mode changes
    input  logic                                  bind_route_valid,
    output logic                                  bind_route_ready,
    input  logic      [   GROUP_W-1:0]            bind_route_group,
    input  logic                                  bind_route_heap,
    input  logic      [    HEAP_W-1:0]            bind_route_engine,
    // migration of a backlogged group
    output logic                                  route_move_start,
    output logic      [   GROUP_W-1:0]            route_move_group,
    output logic                                  route_move_from_heap,
    output logic      [    HEAP_W-1:0]            route_move_from_engine,
    output logic                                  route_move_to_heap,
    output logic      [    HEAP_W-1:0]            route_move_to_engine,
    output logic                                  route_move_owed_none,
    output logic                                  route_guard_valid,
    output logic      [   GROUP_W-1:0]            route_guard_group,
    input  logic                                  move_busy,
    input  logic      [   GROUP_W-1:0]            move_group,
    input  logic                                  move_carried,
    input  logic                                  move_carried_seen,
    input  logic                                  move_done,
    input  logic                                  move_to_heap,
    input  logic      [    HEAP_W-1:0]            move_to_engine,
    input  logic                                  move_route_valid,
    output logic                                  move_route_ready,
    input  sub_head_t                             move_route_head,
    input  logic                                  move_route_heap,
    input  logic      [    HEAP_W-1:0]            move_route_engine,
    // group state
    output logic      [NUM_GROUPS-1:0]            route_heap_mode,
    output logic      [NUM_GROUPS-1:0][HEAP_W-1:0] route_heap_engine,
    output logic      [NUM_GROUPS-1:0]            route_group_quiet,
    output logic      [NUM_GROUPS-1:0][ACTIVE_W-1:0] route_group_active,
    output logic                                  route_hold_empty
);

  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned HOLD_DEPTH = 4;
  localparam int unsigned HOLD_INDEX_W = $clog2(HOLD_DEPTH);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic      [NUM_GROUPS-1:0]                mode_heap_q;
  logic      [NUM_GROUPS-1:0][   HEAP_W-1:0] engine_q;
  logic      [NUM_GROUPS-1:0][ ACTIVE_W-1:0] active_q;
  logic      [NUM_GROUPS-1:0][PENDING_W-1:0] pending_q;

  // input record
  logic      [GROUP_INDEX_W-1:0]             in_group;
  logic                                      in_moving;
  logic                                      in_guarded;
  logic                                      in_hold;
  logic                                      in_heap;
  logic      [       HEAP_W-1:0]             in_engine;

  // held records of the migrating group
  sub_head_t [   HOLD_DEPTH-1:0]             hold_q;
  logic      [ HOLD_INDEX_W-1:0]             hold_read_q;
  logic      [ HOLD_INDEX_W-1:0]             hold_write_q;
  logic      [   HOLD_INDEX_W:0]             hold_count_q;
  logic                                      hold_push;
  logic                                      hold_pop;
  logic                                      hold_release;
  logic      [GROUP_INDEX_W-1:0]             hold_group;

  // output choice
  logic                                      out_valid;
  sub_head_t                                 out_head;
  logic                                      out_heap;
  logic      [       HEAP_W-1:0]             out_engine;
  logic                                      out_ready;
  logic                                      out_normal;
  logic                                      use_release;
  logic                                      use_move;
  logic                                      use_input;

  // counts
  logic                                      in_taken;
  logic      [GROUP_INDEX_W-1:0]             count_group;
  logic                                      in_served;
  logic                                      in_joins;
  logic                                      in_leaves;
  logic                                      in_reports;
  logic      [GROUP_INDEX_W-1:0]             out_group;
  logic      [GROUP_INDEX_W-1:0]             flip_group;
  logic      [GROUP_INDEX_W-1:0]             moving_group;
  logic                                      flip;

  // Reduced builds use only the low group bits
  logic                                      unused_group_bits;
  assign unused_group_bits = ^{csel_route_head.decide.group, merge_route_group, bind_route_group,
                               move_group};

  assign in_group     = GROUP_INDEX_W'(csel_route_head.decide.group);
  assign out_group    = GROUP_INDEX_W'(merge_route_group);
  assign flip_group   = GROUP_INDEX_W'(bind_route_group);
  assign moving_group = GROUP_INDEX_W'(move_group);
  assign hold_group   = GROUP_INDEX_W'(hold_q[hold_read_q].decide.group);

  // ---------------------------------------------------------------------------
  // Input record
  // ---------------------------------------------------------------------------
  // Records of a migrating group wait in the hold buffer until the
  // destination has answered the activation of the committed head, and go to
  // the destination from then on. A heap engine checks a served record
  // against a head it has committed, so the record must not overtake that
  // activation. Held records leave first, and later records of the group
  // queue behind them.

  assign in_moving  = csel_route_head_valid && (in_group == moving_group) &&
      (move_busy || (hold_count_q != '0));
  assign in_heap    = (in_moving && move_busy) ? move_to_heap : mode_heap_q[in_group];
  assign in_engine  = (in_moving && move_busy) ? move_to_engine : engine_q[in_group];
  assign in_guarded = csel_route_head_valid && (csel_route_head.kind == SUB_EV_ACTIVATE) &&
      !csel_route_head.shaped && in_heap && (active_q[in_group] >= ACTIVE_W'(HEAP_ENTRIES));
  assign in_hold    = in_moving &&
      ((move_busy && !move_carried_seen) || (hold_count_q != '0) || in_guarded);

  // ---------------------------------------------------------------------------
  // Heap size guard
  // ---------------------------------------------------------------------------
  // An activation that would take a heap past its size is never sent to it.
  // The group is migrated to DWRR first, and the activation waits in the hold
  // buffer until the DWRR engine holds the committed head. Until the
  // migration starts, which needs the migration unit to be free, the input
  // waits.

  logic hold_guarded;
  logic guard_from_input;
  logic guard_from_hold;
  logic guard_start;
  logic [GROUP_INDEX_W-1:0] guard_group;

  assign hold_guarded     = (hold_q[hold_read_q].kind == SUB_EV_ACTIVATE) &&
      !hold_q[hold_read_q].shaped && (move_busy ? move_to_heap : mode_heap_q[hold_group]) &&
      (active_q[hold_group] >= ACTIVE_W'(HEAP_ENTRIES));
  assign guard_from_hold  = !move_busy && (hold_count_q != '0) && hold_guarded;
  assign guard_from_input = !move_busy && (hold_count_q == '0) && in_guarded && !in_moving;
  assign guard_start      = guard_from_hold || guard_from_input;
  assign guard_group      = guard_from_hold ? hold_group : in_group;

  assign route_guard_valid = guard_start;
  assign route_guard_group = GROUP_W'(guard_group);

  // ---------------------------------------------------------------------------
  // Hold buffer
  // ---------------------------------------------------------------------------

  assign hold_push    = in_hold && (32'(hold_count_q) < HOLD_DEPTH);
  assign hold_release = (hold_count_q != '0) && (!move_busy || move_carried_seen) &&
      !hold_guarded;
  assign hold_pop     = use_release && out_ready;

  always_ff @(posedge clk) begin
    if (hold_push) begin
      hold_q[hold_write_q] <= csel_route_head;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_read_q  <= '0;
      hold_write_q <= '0;
      hold_count_q <= '0;
    end else begin
      if (hold_push) begin
        hold_write_q <= hold_write_q + 1'b1;
      end
      if (hold_pop) begin
        hold_read_q <= hold_read_q + 1'b1;
      end
      if (hold_push != hold_pop) begin
        hold_count_q <= hold_pop ? hold_count_q - 1'b1 : hold_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output choice
  // ---------------------------------------------------------------------------
  // Released records go first, then the migration's own records, then the
  // input. A migration adds two records per child to the stream.

  assign use_release = hold_release;
  assign use_move    = !use_release && move_route_valid;
  assign use_input   = !use_release && !use_move && csel_route_head_valid && !in_hold &&
      !in_guarded;

  always_comb begin
    out_valid = 1'b0;
    out_head  = csel_route_head;
    out_heap  = in_heap;
    out_engine = in_engine;
    if (use_release) begin
      out_valid  = 1'b1;
      out_head   = hold_q[hold_read_q];
      out_heap   = move_busy ? move_to_heap : mode_heap_q[hold_group];
      out_engine = move_busy ? move_to_engine : engine_q[hold_group];
    end else if (use_move) begin
      out_valid  = 1'b1;
      out_head   = move_route_head;
      out_heap   = move_route_heap;
      out_engine = move_route_engine;
    end else if (use_input) begin
      out_valid  = 1'b1;
    end
  end

  always_comb begin
    out_ready = route_dwrr_head_ready;
    if (out_heap) begin
      out_ready = 1'b0;
      for (int engine = 0; engine < NUM_HEAPS; engine++) begin
        if (out_engine == HEAP_W'(engine)) begin
          out_ready = route_heap_head_ready[engine];
        end
      end
    end
  end

  always_comb begin
    route_heap_head_valid = '0;
    for (int engine = 0; engine < NUM_HEAPS; engine++) begin
      route_heap_head_valid[engine] = out_valid && out_heap && (out_engine == HEAP_W'(engine));
    end
  end

  assign route_dwrr_head_valid = out_valid && !out_heap;
  assign route_dwrr_head       = out_head;
  assign route_heap_head       = out_head;

  assign csel_route_head_ready = in_hold ? (32'(hold_count_q) < HOLD_DEPTH) :
      (use_input && out_ready);
  assign move_route_ready      = use_move && out_ready;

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
  logic                move_taken;
  logic                move_reports;

  assign out_normal   = out_valid && !use_move;
  assign in_taken     = out_normal && out_ready;
  assign move_taken   = use_move && out_ready;
  assign count_group  = GROUP_INDEX_W'(out_head.decide.group);
  assign dest_here    = move_busy && (count_group == moving_group);
  assign in_served    = (out_head.kind == SUB_EV_SERVED) || (out_head.kind == SUB_EV_RESELECT);
  assign in_joins     = (out_head.kind == SUB_EV_ACTIVATE) && !out_head.shaped;
  assign in_leaves    = in_served && (!out_head.head.valid || out_head.shaped);
  assign in_reports   = in_served || (in_joins &&
      (dest_here ? (dest_active_q == '0) : (active_q[count_group] == '0)));
  assign move_reports = move_taken && in_joins && move_carried && (dest_active_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= '0;
      pending_q <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        logic in_here;
        logic out_here;
        logic report_here;
        in_here     = in_taken && (count_group == GROUP_INDEX_W'(group));
        out_here    = merge_route_taken && (out_group == GROUP_INDEX_W'(group));
        report_here = (in_here && in_reports) ||
            (move_reports && (count_group == GROUP_INDEX_W'(group)));
        if (in_here && (in_joins || in_leaves)) begin
          active_q[group] <= in_joins ? active_q[group] + 1'b1 : active_q[group] - 1'b1;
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
    end else if ((in_taken && dest_here && (in_joins || in_leaves)) ||
                 (move_taken && in_joins)) begin
      dest_active_q <= in_joins ? dest_active_q + 1'b1 : dest_active_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Mode table
  // ---------------------------------------------------------------------------
  // A quiet group flips at once, but not in a cycle in which the input holds
  // a record of it, because such a record is routed by the old mode. A group
  // with children is migrated, and flips when the migration ends.

  logic flip_blocked;

  assign flip_blocked = (move_busy || (hold_count_q != '0)) && (moving_group == flip_group);
  assign flip = bind_route_valid && bind_route_ready;

  always_comb begin
    bind_route_ready = (active_q[flip_group] == '0) && (pending_q[flip_group] == '0) &&
        !(csel_route_head_valid && (in_group == flip_group)) && !flip_blocked;
  end

  // A group enters a heap only with room for one more activation, which can
  // reach its old engine in the cycle the migration starts.
  logic bind_start;

  assign bind_start = bind_route_valid && !bind_route_ready && !move_busy &&
      (hold_count_q == '0) && (active_q[flip_group] != '0) &&
      (mode_heap_q[flip_group] != bind_route_heap) &&
      !(bind_route_heap && (active_q[flip_group] >= ACTIVE_W'(HEAP_ENTRIES - 1)));

  assign route_move_start       = guard_start || bind_start;
  assign route_move_group       = guard_start ? GROUP_W'(guard_group) : bind_route_group;
  assign route_move_from_heap   = guard_start ? mode_heap_q[guard_group] : mode_heap_q[flip_group];
  assign route_move_from_engine = guard_start ? engine_q[guard_group] : engine_q[flip_group];
  assign route_move_to_heap     = !guard_start && bind_route_heap;
  assign route_move_to_engine   = guard_start ? '0 : bind_route_engine;
  assign route_move_owed_none   = pending_q[moving_group] == '0;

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
      route_group_quiet[group] = (active_q[group] == '0) && (pending_q[group] == '0);
    end
  end

  assign route_heap_mode    = mode_heap_q;
  assign route_heap_engine  = engine_q;
  assign route_group_active = active_q;
  assign route_hold_empty   = hold_count_q == '0;

endmodule
