// =============================================================================
// vhq_reconf_bind.sv
// Heap engine binding and group mode changes
// =============================================================================

module vhq_reconf_bind
  import vhq_pkg::*;
#(
    parameter  int unsigned NUM_GROUPS   = 256,
    parameter  int unsigned NUM_HEAPS    = 8,
    parameter  int unsigned HEAP_ENTRIES = 341,
    localparam int unsigned ACTIVE_W     = SUB_W + 1,
    localparam int unsigned LEVEL_W      = 9
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    // configured modes, from the rows of each commit's bank copy
    input  logic                                       reconf_bind_cfg_valid,
    input  logic        [   GROUP_W-1:0]               reconf_bind_cfg_group,
    input  group_mode_e                                reconf_bind_cfg_mode,
    // commit
    input  logic                                       reconf_bind_commit_busy,
    input  logic                                       reconf_bind_commit_done,
    output logic                                       bind_csr_commit_busy,
    output logic                                       bind_csr_commit_done,
    // router
    output logic                                       bind_route_valid,
    input  logic                                       bind_route_ready,
    output logic        [   GROUP_W-1:0]               bind_route_group,
    output logic                                       bind_route_heap,
    output logic        [    HEAP_W-1:0]               bind_route_engine,
    input  logic        [NUM_GROUPS-1:0]               route_heap_mode,
    input  logic        [NUM_GROUPS-1:0][  HEAP_W-1:0] route_heap_engine,
    input  logic        [NUM_GROUPS-1:0]               route_group_quiet,
    input  logic        [NUM_GROUPS-1:0][ACTIVE_W-1:0] route_group_active,
    // groups moved off a heap that was about to overflow
    input  logic                                       route_guard_valid,
    input  logic        [   GROUP_W-1:0]               route_guard_group,
    // migration in progress
    input  logic                                       move_busy,
    input  logic                                       move_to_heap,
    input  logic        [    HEAP_W-1:0]               move_to_engine,
    // automatic mode thresholds
    input  logic        [   LEVEL_W-1:0]               regs_bind_low,
    input  logic        [   LEVEL_W-1:0]               regs_bind_high,
    // heap engines
    output logic        [ NUM_HEAPS-1:0]               reconf_heap_bind_valid,
    output logic        [ NUM_HEAPS-1:0][ GROUP_W-1:0] reconf_heap_bind_group,
    input  logic        [ NUM_HEAPS-1:0]               heap_reconf_clearing,
    // status
    output logic        [          15:0]               bind_refused_count,
    output logic                                       bind_refuse_valid,
    output logic                                       bind_high_refuse_valid,
    output logic                                       bind_high_held,
    output logic        [   GROUP_W-1:0]               bind_refuse_group,
    output logic        [NUM_GROUPS-1:0]               bind_group_waiting,
    output logic        [NUM_GROUPS-1:0]               bind_group_wants,
    output logic        [NUM_GROUPS-1:0]               bind_group_guarded,
    output group_mode_e [NUM_GROUPS-1:0]               bind_group_mode,
    output logic        [ NUM_HEAPS-1:0]               bind_engine_bound,
    // errors
    input  logic                                       move_errlog_valid,
    input  err_rec_t                                   move_errlog_rec,
    output logic                                       bind_errlog_valid,
    output err_rec_t                                   bind_errlog_rec
);

  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned ENGINE_INDEX_W = (NUM_HEAPS > 1) ? $clog2(NUM_HEAPS) : 1;
  localparam logic [3:0] RAM_BINDING = 4'd8;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  group_mode_e [    NUM_GROUPS-1:0]                    cfg_mode_q;
  logic        [    NUM_GROUPS-1:0]                    want_q;
  logic        [    NUM_GROUPS-1:0]                    guard_q;
  logic        [    NUM_GROUPS-1:0]                    refused_q;
  logic        [    NUM_GROUPS-1:0]                    high_held_q;
  logic        [     NUM_HEAPS-1:0]                    bound_q;
  logic        [     NUM_HEAPS-1:0][GROUP_INDEX_W-1:0] bound_group_q;
  logic        [     NUM_HEAPS-1:0]                    fresh_q;
  logic        [     NUM_HEAPS-1:0]                    engine_free;
  logic        [     NUM_HEAPS-1:0]                    engine_waits;
  logic        [              15:0]                    refused_count_q;

  // group scan
  logic        [ GROUP_INDEX_W-1:0]                    scan_q;
  logic                                                scan_reserved;
  logic                                                scan_wants;
  logic                                                free_any;
  logic        [ENGINE_INDEX_W-1:0]                    free_engine;
  logic                                                bind_new;
  logic                                                refuse;
  logic                                                high_refuse;

  // engine walk
  logic        [ENGINE_INDEX_W-1:0]                    walk_q;
  logic        [ GROUP_INDEX_W-1:0]                    walk_group;
  logic                                                walk_settled;
  logic                                                walk_in_heap;
  logic                                                walk_wants_heap;
  logic                                                walk_release;
  logic                                                walk_cancel;
  logic                                                walk_over_high;

  // commit
  logic                                                mode_change;
  logic                                                mode_changed_q;
  logic                                                done_hold;
  logic                                                done_wait_q;
  logic        [   GROUP_INDEX_W:0]                    done_scan_q;

  logic                                                cfg_here;
  logic        [ GROUP_INDEX_W-1:0]                    cfg_group;
  group_mode_e                                         cfg_mode;
  logic        [ GROUP_INDEX_W-1:0]                    guard_group;

  // policy
  logic        [      ACTIVE_W-1:0]                    scan_active;
  logic                                                scan_low;
  logic                                                scan_high;
  logic                                                scan_fits;
  logic                                                scan_want;

  // Reduced builds use only the low group bits
  logic                                                unused_group_bits;
  assign unused_group_bits = ^{reconf_bind_cfg_group, route_guard_group};

  // ---------------------------------------------------------------------------
  // Copied rows and commit, registered
  // ---------------------------------------------------------------------------
  // The mode comes straight from the group RAM's read mux, so it is
  // registered before it is decoded over the groups. The commit's busy and
  // done follow it by the same cycle.

  logic                            copy_valid_q;
  logic        [GROUP_INDEX_W-1:0] copy_group_q;
  group_mode_e                     copy_mode_q;
  logic                            commit_busy_q;
  logic                            commit_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_q  <= 1'b0;
      copy_group_q  <= '0;
      copy_mode_q   <= MODE_DWRR;
      commit_busy_q <= 1'b0;
      commit_done_q <= 1'b0;
    end else begin
      copy_valid_q  <= reconf_bind_cfg_valid;
      commit_busy_q <= reconf_bind_commit_busy;
      commit_done_q <= reconf_bind_commit_done;
      if (reconf_bind_cfg_valid) begin
        copy_group_q <= GROUP_INDEX_W'(reconf_bind_cfg_group);
        copy_mode_q  <= reconf_bind_cfg_mode;
      end
    end
  end

  assign cfg_group = copy_group_q;
  assign cfg_here = copy_valid_q;
  assign guard_group = GROUP_INDEX_W'(route_guard_group);

  // The reserved mode value is taken as DWRR
  assign cfg_mode = ((copy_mode_q == MODE_WF2QP) || (copy_mode_q == MODE_AUTO)) ?
      copy_mode_q : MODE_DWRR;

  // ---------------------------------------------------------------------------
  // Configured modes
  // ---------------------------------------------------------------------------
  // Every commit copies each group row of the new active bank, so the mode is
  // taken here row by row. A group refused an engine is reported again after
  // its row is copied by a later commit.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_mode_q <= '0;
    end else if (cfg_here) begin
      cfg_mode_q[cfg_group] <= cfg_mode;
    end
  end

  assign mode_change = cfg_here && (cfg_mode_q[cfg_group] != cfg_mode);

  // ---------------------------------------------------------------------------
  // Mode policy
  // ---------------------------------------------------------------------------
  // Each group is visited by the group scan. A WF2Q+ group wants its engine
  // unless the router moved it to DWRR to keep its heap within size, and then
  // wants it back once its active count falls to the low threshold. An
  // automatic group wants an engine from the low threshold down and gives it
  // up above the high one. An automatic group with no active child stays
  // where it is, so idle groups do not take the engines.

  assign scan_active = route_group_active[scan_q];
  assign scan_low    = (scan_active <= ACTIVE_W'(regs_bind_low)) &&
      (scan_active <= ACTIVE_W'(regs_bind_high));
  assign scan_high = scan_active > ACTIVE_W'(regs_bind_high);
  assign scan_fits = scan_active < ACTIVE_W'(HEAP_ENTRIES);

  always_comb begin
    unique case (cfg_mode_q[scan_q])
      MODE_WF2QP: scan_want = !guard_q[scan_q] || scan_low;
      MODE_AUTO:
      scan_want = want_q[scan_q] ? !scan_high && scan_fits : scan_low && (scan_active != '0);
      default: scan_want = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_q  <= '0;
      guard_q <= '0;
    end else begin
      want_q[scan_q] <= scan_want;
      if (scan_low || (cfg_mode_q[scan_q] == MODE_DWRR)) begin
        guard_q[scan_q] <= 1'b0;
      end
      if (cfg_here) begin
        unique case (cfg_mode)
          MODE_WF2QP: want_q[cfg_group] <= !guard_q[cfg_group];
          MODE_AUTO:  want_q[cfg_group] <= want_q[cfg_group];
          default:    want_q[cfg_group] <= 1'b0;
        endcase
      end
      if (route_guard_valid) begin
        want_q[guard_group]  <= 1'b0;
        guard_q[guard_group] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_changed_q <= 1'b0;
    end else if (commit_done_q) begin
      mode_changed_q <= 1'b0;
    end else if (mode_change) begin
      mode_changed_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine state
  // ---------------------------------------------------------------------------
  // An engine clears its map after every change of binding. It is counted
  // busy from the change until its clearing flag has been seen and fallen.

  always_comb begin
    for (int engine = 0; engine < NUM_HEAPS; engine++) begin
      engine_free[engine] = !bound_q[engine] && !fresh_q[engine] && !heap_reconf_clearing[engine];
    end
  end

  always_comb begin
    free_any    = 1'b0;
    free_engine = '0;
    for (int engine = NUM_HEAPS - 1; engine >= 0; engine--) begin
      if (engine_free[engine]) begin
        free_any    = 1'b1;
        free_engine = ENGINE_INDEX_W'(engine);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group scan
  // ---------------------------------------------------------------------------
  // One group a cycle. A WF2Q+ group still in DWRR without an engine takes
  // the lowest free engine, or is refused and stays in DWRR.

  always_comb begin
    scan_reserved = 1'b0;
    for (int engine = 0; engine < NUM_HEAPS; engine++) begin
      if (bound_q[engine] && (bound_group_q[engine] == scan_q)) begin
        scan_reserved = 1'b1;
      end
    end
  end

  assign scan_wants = want_q[scan_q] && !route_heap_mode[scan_q] && !scan_reserved;
  assign bind_new = scan_wants && !scan_high && free_any;
  assign refuse = scan_wants && !scan_high && !free_any && !refused_q[scan_q];
  assign high_refuse = scan_wants && scan_high && (cfg_mode_q[scan_q] == MODE_WF2QP) &&
      !high_held_q[scan_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q          <= '0;
      refused_q       <= '0;
      refused_count_q <= '0;
    end else begin
      scan_q <= (32'(scan_q) == NUM_GROUPS - 1) ? '0 : scan_q + 1'b1;
      if (refuse) begin
        refused_q[scan_q] <= 1'b1;
        refused_count_q   <= refused_count_q + ((refused_count_q != '1) ? 16'd1 : 16'd0);
      end
      if (bind_new || !want_q[scan_q]) begin
        refused_q[scan_q] <= 1'b0;
      end
      if (cfg_here) begin
        refused_q[cfg_group] <= 1'b0;
      end
    end
  end

  // A WF2Q+ group above the high threshold takes no engine and is held in
  // DWRR until its active count falls to the threshold. Its heap would
  // otherwise fill while the migration runs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_held_q <= '0;
    end else begin
      if (high_refuse) begin
        high_held_q[scan_q] <= 1'b1;
      end else if (!(scan_wants && scan_high)) begin
        high_held_q[scan_q] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Engine walk
  // ---------------------------------------------------------------------------
  // One bound engine a cycle, once it has cleared. Its group is moved to the
  // engine, or back to DWRR, when the router finds the group quiet, and an
  // engine whose group no longer wants it is released.

  assign walk_group = bound_group_q[walk_q];
  assign walk_settled = bound_q[walk_q] && !fresh_q[walk_q] && !heap_reconf_clearing[walk_q];
  assign walk_in_heap    = route_heap_mode[walk_group] &&
      (route_heap_engine[walk_group] == HEAP_W'(walk_q));
  assign walk_wants_heap = want_q[walk_group];

  // A group that has grown past the high threshold while its engine cleared
  // waits for its count to fall before it moves to the engine.
  assign walk_over_high  = walk_wants_heap &&
      (route_group_active[walk_group] > ACTIVE_W'(regs_bind_high));

  assign bind_route_valid = walk_settled && (walk_in_heap != walk_wants_heap) && !walk_over_high;
  assign bind_route_group = GROUP_W'(walk_group);
  assign bind_route_heap = walk_wants_heap;
  assign bind_route_engine = HEAP_W'(walk_q);

  assign walk_release = bind_route_valid && bind_route_ready && !walk_wants_heap;
  // An engine that a migration is filling is kept, whatever its group wants
  // by then, and is released once the group has arrived and left again.
  assign walk_cancel  = walk_settled && !walk_in_heap && !walk_wants_heap &&
      !(move_busy && move_to_heap && (move_to_engine == HEAP_W'(walk_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q        <= '0;
      bound_q       <= '0;
      bound_group_q <= '0;
      fresh_q       <= '0;
    end else begin
      walk_q <= (32'(walk_q) == NUM_HEAPS - 1) ? '0 : walk_q + 1'b1;
      for (int engine = 0; engine < NUM_HEAPS; engine++) begin
        if (fresh_q[engine] && heap_reconf_clearing[engine]) begin
          fresh_q[engine] <= 1'b0;
        end
      end
      if (bind_new) begin
        bound_q[free_engine]       <= 1'b1;
        bound_group_q[free_engine] <= scan_q;
        fresh_q[free_engine]       <= 1'b1;
      end
      if (walk_release || walk_cancel) begin
        bound_q[walk_q] <= 1'b0;
        fresh_q[walk_q] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int engine = 0; engine < NUM_HEAPS; engine++) begin
      reconf_heap_bind_valid[engine] = bound_q[engine];
      reconf_heap_bind_group[engine] = GROUP_W'(bound_group_q[engine]);
    end
  end

  // ---------------------------------------------------------------------------
  // Commit completion
  // ---------------------------------------------------------------------------
  // A commit that changes a mode, or finds an engine still settling, is
  // reported done once every quiet group has reached its mode and every group
  // has been scanned since the engines last settled, so a group waiting for
  // an engine that was being cleared has taken it. Any other commit is done
  // as soon as its copy is. A group that stays busy keeps its old mode and
  // does not hold the commit.

  always_comb begin
    for (int engine = 0; engine < NUM_HEAPS; engine++) begin
      logic [GROUP_INDEX_W-1:0] group;
      logic                     in_heap;
      group = bound_group_q[engine];
      in_heap = route_heap_mode[group] && (route_heap_engine[group] == HEAP_W'(engine));
      engine_waits[engine] = fresh_q[engine] || heap_reconf_clearing[engine] ||
          (bound_q[engine] && (in_heap != want_q[group]) && route_group_quiet[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wait_q <= 1'b0;
      done_scan_q <= '0;
    end else if (done_hold) begin
      done_wait_q <= 1'b1;
      done_scan_q <= '0;
    end else if (done_wait_q) begin
      if (engine_waits != '0) begin
        done_scan_q <= '0;
      end else if (32'(done_scan_q) <= NUM_GROUPS) begin
        done_scan_q <= done_scan_q + 1'b1;
      end else begin
        done_wait_q <= 1'b0;
      end
    end
  end

  assign done_hold = commit_done_q && (mode_changed_q || mode_change || (engine_waits != '0));

  assign bind_csr_commit_busy = reconf_bind_commit_busy || commit_busy_q || done_hold ||
      done_wait_q;
  assign bind_csr_commit_done = (commit_done_q && !done_hold) ||
      (done_wait_q && (32'(done_scan_q) > NUM_GROUPS) && (engine_waits == '0));
  assign bind_refused_count = refused_count_q;
  assign bind_refuse_valid = refuse;
  assign bind_refuse_group = GROUP_W'(scan_q);
  assign bind_high_refuse_valid = high_refuse;
  assign bind_high_held = high_held_q != '0;
  assign bind_group_waiting = refused_q;
  assign bind_group_wants = want_q;
  assign bind_group_guarded = guard_q;
  assign bind_group_mode = cfg_mode_q;
  assign bind_engine_bound = bound_q;

  // ---------------------------------------------------------------------------
  // Error record
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_errlog_valid <= 1'b0;
      bind_errlog_rec   <= '0;
    end else begin
      bind_errlog_valid <= refuse || move_errlog_valid;
      if (refuse) begin
        bind_errlog_rec.cause  <= (cfg_mode_q[scan_q] == MODE_AUTO) ? ERR_MOVE_REFUSED :
            ERR_NO_ENGINE;
        bind_errlog_rec.source <= SRC_RECONF;
        bind_errlog_rec.ram <= RAM_BINDING;
        bind_errlog_rec.index <= QUEUE_W'(scan_q);
      end else if (move_errlog_valid) begin
        bind_errlog_rec <= move_errlog_rec;
      end
    end
  end

endmodule
