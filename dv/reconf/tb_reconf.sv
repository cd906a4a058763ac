// =============================================================================
// tb_reconf.sv
// Mode router, record merge and engine binding testbench
// =============================================================================

module tb_reconf;
  import vhq_pkg::*;

  localparam int unsigned NUM_GROUPS = 16;
  localparam int unsigned NUM_HEAPS = 2;
  localparam int unsigned ENGINES = NUM_HEAPS + 1;
  localparam int unsigned CLEAR_CYCLES = 40;
  localparam int unsigned HEAP_ENTRIES = 12;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic                                      csel_route_head_valid;
  logic                                      csel_route_head_ready;
  sub_head_t                                 csel_route_head;
  logic                                      route_dwrr_head_valid;
  logic                                      route_dwrr_head_ready;
  sub_head_t                                 route_dwrr_head;
  logic        [ NUM_HEAPS-1:0]              route_heap_head_valid;
  logic        [ NUM_HEAPS-1:0]              route_heap_head_ready;
  sub_head_t   [ NUM_HEAPS-1:0]              route_heap_head;
  logic                                      merge_route_taken;
  logic        [   GROUP_W-1:0]              merge_route_group;
  logic                                      bind_route_valid;
  logic                                      bind_route_ready;
  logic        [   GROUP_W-1:0]              bind_route_group;
  logic                                      bind_route_heap;
  logic        [    HEAP_W-1:0]              bind_route_engine;
  logic        [NUM_GROUPS-1:0]              route_heap_mode;
  logic        [NUM_GROUPS-1:0][ HEAP_W-1:0] route_heap_engine;
  logic        [NUM_GROUPS-1:0]              route_group_quiet;
  logic        [NUM_GROUPS-1:0][    SUB_W:0] route_group_active;
  logic                                      dwrr_merge_head_valid;
  logic                                      dwrr_merge_head_ready;
  group_head_t                               dwrr_merge_head;
  logic        [ NUM_HEAPS-1:0]              heap_merge_head_valid;
  logic        [ NUM_HEAPS-1:0]              heap_merge_head_ready;
  group_head_t [ NUM_HEAPS-1:0]              heap_merge_head;
  logic                                      merge_port_head_valid;
  logic                                      merge_port_head_ready;
  group_head_t                               merge_port_head;
  logic                                      reconf_bind_cfg_valid;
  logic        [   GROUP_W-1:0]              reconf_bind_cfg_group;
  group_mode_e                               reconf_bind_cfg_mode;
  logic                                      reconf_bind_commit_busy;
  logic                                      reconf_bind_commit_done;
  logic                                      bind_csr_commit_busy;
  logic                                      bind_csr_commit_done;
  logic        [ NUM_HEAPS-1:0]              reconf_heap_bind_valid;
  logic        [ NUM_HEAPS-1:0][GROUP_W-1:0] reconf_heap_bind_group;
  logic        [ NUM_HEAPS-1:0]              heap_reconf_clearing;
  logic        [          15:0]              bind_refused_count;
  logic                                      bind_errlog_valid;
  err_rec_t                                  bind_errlog_rec;
  group_head_t                               merge_route_head;
  logic                                      route_move_start;
  logic        [   GROUP_W-1:0]              route_move_group;
  logic                                      route_move_from_heap;
  logic        [    HEAP_W-1:0]              route_move_from_engine;
  logic                                      route_move_to_heap;
  logic        [    HEAP_W-1:0]              route_move_to_engine;
  logic                                      route_move_owed_none;
  logic                                      route_move_scan;
  logic                                      route_move_unfiled;
  logic                                      move_busy;
  logic        [   GROUP_W-1:0]              move_group;
  logic                                      move_divert;
  logic                                      move_carried;
  logic                                      move_carried_seen;
  logic                                      move_done;
  logic                                      move_from_heap;
  logic        [    HEAP_W-1:0]              move_from_engine;
  logic                                      move_to_heap;
  logic        [    HEAP_W-1:0]              move_to_engine;
  logic                                      move_route_valid;
  logic                                      move_route_ready;
  sub_head_t                                 move_route_head;
  logic                                      move_route_heap;
  logic        [    HEAP_W-1:0]              move_route_engine;
  logic                                      merge_move_valid;
  group_head_t                               merge_move_head;
  logic                                      move_errlog_valid;
  err_rec_t                                  move_errlog_rec;
  logic                                      route_guard_valid;
  logic        [   GROUP_W-1:0]              route_guard_group;
  logic        [           8:0]              regs_bind_low;
  logic        [           8:0]              regs_bind_high;
  logic                                      bind_refuse_valid;
  logic        [   GROUP_W-1:0]              bind_refuse_group;
  logic        [NUM_GROUPS-1:0]              bind_group_waiting;
  logic                                      bind_high_refuse_valid;
  logic                                      bind_high_held;
  logic        [NUM_GROUPS-1:0]              bind_group_wants;
  logic        [NUM_GROUPS-1:0]              bind_group_guarded;
  group_mode_e [NUM_GROUPS-1:0]              bind_group_mode;
  logic        [ NUM_HEAPS-1:0]              bind_engine_bound;

  vhq_mode_route #(
      .NUM_GROUPS  (NUM_GROUPS),
      .NUM_HEAPS   (NUM_HEAPS),
      .HEAP_ENTRIES(HEAP_ENTRIES)
  ) u_mode_route (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csel_route_head_valid (csel_route_head_valid),
      .csel_route_head_ready (csel_route_head_ready),
      .csel_route_head       (csel_route_head),
      .route_dwrr_head_valid (route_dwrr_head_valid),
      .route_dwrr_head_ready (route_dwrr_head_ready),
      .route_dwrr_head       (route_dwrr_head),
      .route_heap_head_valid (route_heap_head_valid),
      .route_heap_head_ready (route_heap_head_ready),
      .route_heap_head       (route_heap_head),
      .merge_route_taken     (merge_route_taken),
      .merge_route_group     (merge_route_group),
      .merge_route_reselect  (merge_route_head.kind == GROUP_EV_RESELECT),
      .bind_route_valid      (bind_route_valid),
      .bind_route_ready      (bind_route_ready),
      .bind_route_group      (bind_route_group),
      .bind_route_heap       (bind_route_heap),
      .bind_route_engine     (bind_route_engine),
      .route_move_start      (route_move_start),
      .route_move_group      (route_move_group),
      .route_move_from_heap  (route_move_from_heap),
      .route_move_from_engine(route_move_from_engine),
      .route_move_to_heap    (route_move_to_heap),
      .route_move_to_engine  (route_move_to_engine),
      .route_move_owed_none  (route_move_owed_none),
      .route_move_scan       (route_move_scan),
      .route_move_unfiled    (route_move_unfiled),
      .route_guard_valid     (route_guard_valid),
      .route_guard_group     (route_guard_group),
      .move_busy             (move_busy),
      .move_group            (move_group),
      .move_carried          (move_carried),
      .move_carried_seen     (move_carried_seen),
      .move_done             (move_done),
      .move_to_heap          (move_to_heap),
      .move_to_engine        (move_to_engine),
      .move_route_valid      (move_route_valid),
      .move_route_ready      (move_route_ready),
      .move_route_head       (move_route_head),
      .move_route_heap       (move_route_heap),
      .move_route_engine     (move_route_engine),
      .route_heap_mode       (route_heap_mode),
      .route_heap_engine     (route_heap_engine),
      .route_group_quiet     (route_group_quiet),
      .route_group_active    (route_group_active),
      .route_hold_empty      (),
      .route_mirror_valid    (),
      .route_mirror_head     ()
  );

  vhq_head_merge #(
      .NUM_HEAPS(NUM_HEAPS)
  ) u_head_merge (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dwrr_merge_head_valid(dwrr_merge_head_valid),
      .dwrr_merge_head_ready(dwrr_merge_head_ready),
      .dwrr_merge_head      (dwrr_merge_head),
      .heap_merge_head_valid(heap_merge_head_valid),
      .heap_merge_head_ready(heap_merge_head_ready),
      .heap_merge_head      (heap_merge_head),
      .merge_port_head_valid(merge_port_head_valid),
      .merge_port_head_ready(merge_port_head_ready),
      .merge_port_head      (merge_port_head),
      .merge_route_taken    (merge_route_taken),
      .merge_route_group    (merge_route_group),
      .merge_route_head     (merge_route_head),
      .move_divert          (move_divert),
      .move_group           (move_group),
      .move_from_heap       (move_from_heap),
      .move_from_engine     (move_from_engine),
      .move_to_heap         (move_to_heap),
      .move_to_engine       (move_to_engine),
      .move_carried_seen    (move_carried_seen),
      .merge_move_valid     (merge_move_valid),
      .merge_move_head      (merge_move_head)
  );

  vhq_reconf_bind #(
      .NUM_GROUPS  (NUM_GROUPS),
      .NUM_HEAPS   (NUM_HEAPS),
      .HEAP_ENTRIES(HEAP_ENTRIES)
  ) u_reconf_bind (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .reconf_bind_cfg_valid  (reconf_bind_cfg_valid),
      .reconf_bind_cfg_group  (reconf_bind_cfg_group),
      .reconf_bind_cfg_mode   (reconf_bind_cfg_mode),
      .reconf_bind_commit_busy(reconf_bind_commit_busy),
      .reconf_bind_commit_done(reconf_bind_commit_done),
      .bind_csr_commit_busy   (bind_csr_commit_busy),
      .bind_csr_commit_done   (bind_csr_commit_done),
      .bind_route_valid       (bind_route_valid),
      .bind_route_ready       (bind_route_ready),
      .bind_route_group       (bind_route_group),
      .bind_route_heap        (bind_route_heap),
      .bind_route_engine      (bind_route_engine),
      .route_heap_mode        (route_heap_mode),
      .route_heap_engine      (route_heap_engine),
      .route_group_quiet      (route_group_quiet),
      .route_group_active     (route_group_active),
      .route_guard_valid      (route_guard_valid),
      .route_guard_group      (route_guard_group),
      .move_busy              (move_busy),
      .move_to_heap           (move_to_heap),
      .move_to_engine         (move_to_engine),
      .regs_bind_low          (regs_bind_low),
      .regs_bind_high         (regs_bind_high),
      .reconf_heap_bind_valid (reconf_heap_bind_valid),
      .reconf_heap_bind_group (reconf_heap_bind_group),
      .heap_reconf_clearing   (heap_reconf_clearing),
      .bind_refused_count     (bind_refused_count),
      .bind_refuse_valid      (bind_refuse_valid),
      .bind_refuse_group      (bind_refuse_group),
      .bind_high_refuse_valid (bind_high_refuse_valid),
      .bind_high_held         (bind_high_held),
      .bind_group_waiting     (bind_group_waiting),
      .bind_group_wants       (bind_group_wants),
      .bind_group_guarded     (bind_group_guarded),
      .bind_group_mode        (bind_group_mode),
      .bind_engine_bound      (bind_engine_bound),
      .move_errlog_valid      (move_errlog_valid),
      .move_errlog_rec        (move_errlog_rec),
      .bind_errlog_valid      (bind_errlog_valid),
      .bind_errlog_rec        (bind_errlog_rec)
  );

  logic                 active_bank;
  logic                 move_reconf_rd_en;
  logic                 move_reconf_bank;
  logic     [SUB_W-1:0] move_reconf_sub;
  logic                 reconf_move_grant;
  logic                 reconf_move_valid;
  sub_cfg_t             reconf_move_subcfg;
  logic     [     15:0] move_last_cycles;
  logic     [  SUB_W:0] move_last_children;

  // Commits swap the banks at random, also in the middle of a migration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
    end else if ($urandom_range(0, 199) == 0) begin
      active_bank <= !active_bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Head-length mirror and location table models
  // ---------------------------------------------------------------------------
  // The mirror follows every record an engine takes and answers a row in the
  // next cycle. The location table follows the records taken from the class
  // selector, one cycle late as in the block, and answers in two cycles.

  typedef vhq_integ_rebuild_pkg::mirror_slot_t mirror_slot_t;
  localparam int unsigned SLOTS = vhq_integ_rebuild_pkg::MIRROR_SLOTS;

  logic                            move_loc_rd_valid;
  logic         [       SUB_W-4:0] move_loc_rd_row;
  sub_loc_e     [LOC_ROW_SUBS-1:0] loc_move_rd_data;
  sub_loc_e     [LOC_ROW_SUBS-1:0] loc_answer_s1;
  logic                            move_mirror_rd_en;
  logic         [       SUB_W-4:0] move_mirror_row;
  mirror_slot_t [       SLOTS-1:0] mirror_move_slots;
  mirror_slot_t                    mirror_model      [SUBS_MAX];
  sub_loc_e                        loc_model         [SUBS_MAX];
  logic                            loc_write_valid;
  sub_head_t                       loc_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (mirror_model[sub]) mirror_model[sub] = '0;
      foreach (loc_model[sub]) loc_model[sub] = LOC_UNFILED;
      loc_write_valid <= 1'b0;
    end else begin
      if (move_mirror_rd_en)
        for (int slot = 0; slot < SLOTS; slot++)
        mirror_move_slots[slot] <= mirror_model[int'(move_mirror_row)*SLOTS+slot];
      if (move_loc_rd_valid)
        for (int slot = 0; slot < LOC_ROW_SUBS; slot++)
        loc_answer_s1[slot] <= loc_model[int'(move_loc_rd_row)*LOC_ROW_SUBS+slot];
      loc_move_rd_data <= loc_answer_s1;
      if (u_mode_route.route_mirror_valid) begin
        sub_head_t    record;
        mirror_slot_t slot;
        record = u_mode_route.route_mirror_head;
        slot.group = record.decide.group;
        slot.cls = record.head.cls;
        slot.length = record.head.length;
        slot.tier = record.head.tier;
        slot.member  = (record.kind == SUB_EV_ACTIVATE) ? !record.shaped :
            (record.kind == SUB_EV_SERVED) ? record.head.valid && !record.shaped : record.head.valid;
        mirror_model[int'(record.decide.sub)] = slot;
      end
      if (loc_write_valid)
        loc_model[int'(loc_write.decide.sub)] = (loc_write.kind == SUB_EV_ACTIVATE) ? LOC_STRUCT :
            loc_write.head.valid ? LOC_STRUCT :
            (loc_write.kind == SUB_EV_RESELECT) ? LOC_DEFERRED : LOC_UNFILED;
      loc_write_valid <= csel_route_head_valid && csel_route_head_ready;
      loc_write       <= csel_route_head;
    end
  end

  vhq_mode_move #(
      .NUM_GROUPS(NUM_GROUPS),
      .NUM_SUBS  (SUBS_MAX)
  ) u_mode_move (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .active_bank           (active_bank),
      .route_move_start      (route_move_start),
      .route_move_group      (route_move_group),
      .route_move_from_heap  (route_move_from_heap),
      .route_move_from_engine(route_move_from_engine),
      .route_move_to_heap    (route_move_to_heap),
      .route_move_to_engine  (route_move_to_engine),
      .route_move_owed_none  (route_move_owed_none),
      .route_move_scan       (route_move_scan),
      .route_move_unfiled    (route_move_unfiled),
      .move_busy             (move_busy),
      .move_group            (move_group),
      .move_divert           (move_divert),
      .move_carried          (move_carried),
      .move_carried_seen     (move_carried_seen),
      .move_from_heap        (move_from_heap),
      .move_from_engine      (move_from_engine),
      .move_done             (move_done),
      .move_to_heap          (move_to_heap),
      .move_to_engine        (move_to_engine),
      .move_route_valid      (move_route_valid),
      .move_route_ready      (move_route_ready),
      .move_route_head       (move_route_head),
      .move_route_heap       (move_route_heap),
      .move_route_engine     (move_route_engine),
      .merge_move_valid      (merge_move_valid),
      .merge_move_head       (merge_move_head),
      .merge_move_taken      (merge_route_taken),
      .merge_move_taken_head (merge_route_head),
      .move_reconf_rd_en     (move_reconf_rd_en),
      .move_reconf_bank      (move_reconf_bank),
      .move_reconf_sub       (move_reconf_sub),
      .reconf_move_grant     (reconf_move_grant),
      .reconf_move_valid     (reconf_move_valid),
      .reconf_move_subcfg    (reconf_move_subcfg),
      .move_loc_rd_valid     (move_loc_rd_valid),
      .move_loc_rd_row       (move_loc_rd_row),
      .loc_move_rd_data      (loc_move_rd_data),
      .move_mirror_rd_en     (move_mirror_rd_en),
      .move_mirror_row       (move_mirror_row),
      .mirror_move_slots     (mirror_move_slots),
      .mirror_move_lost      ('0),
      .move_last_cycles      (move_last_cycles),
      .move_last_children    (move_last_children),
      .move_errlog_valid     (move_errlog_valid),
      .move_errlog_rec       (move_errlog_rec)
  );

  // Subscriber table: a read is granted at random and answered in the next
  // cycle with a row drawn from the subscriber number. The reciprocal spans
  // all four slices of the mover's stamp multiply.
  logic grant_roll;

  function automatic logic [RECIP_W-1:0] row_recip(input int sub);
    return RECIP_W'(256 + sub * 4099);
  endfunction

  always_ff @(posedge clk) begin
    grant_roll <= $urandom_range(0, 99) < 70;
    reconf_move_valid <= move_reconf_rd_en && grant_roll && rst_n;
    reconf_move_subcfg <= '0;
    reconf_move_subcfg.recip_weight <= row_recip(int'(move_reconf_sub));
    reconf_move_subcfg.quantum <= QUANTUM_W'(64 + move_reconf_sub + (move_reconf_bank ? 512 : 0));
    reconf_move_subcfg.quantum_recip <= QRECIP_W'(move_reconf_sub);
  end

  assign reconf_move_grant = move_reconf_rd_en && grant_roll;

  // ---------------------------------------------------------------------------
  // Engine models
  // ---------------------------------------------------------------------------
  // Engine 0 is the DWRR engine and engine 1 + e heap engine e. Each keeps
  // the subscribers of every group in a list whose front is the group's head,
  // and owes a group record for every served record and reselect and for an
  // activation into an empty group. A served record or reselect must name
  // the head. A head that stays goes to the back of the list, and one that
  // leaves is removed. Records for the port stage carry their sequence number
  // within the group in the length field. Records that answer the migration
  // carry no number.

  localparam logic [LEN_W-1:0] UNNUMBERED = '1;

  // A heap engine commits an activation a few cycles after taking it, and
  // checks a served record or reselect against the heads it has committed
  localparam int unsigned HEAP_COMMIT_CYCLES = 4;

  longint tb_cycle;
  longint head_ready_cycle[ENGINES][NUM_GROUPS];

  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  int                        failures;
  int                        rehead_percent;
  int                        reheads;
  int                        held           [   ENGINES] [NUM_GROUPS];
  int                        children       [   ENGINES] [NUM_GROUPS] [$];
  int                        moved_children;
  int                        model_active   [NUM_GROUPS];
  int                        model_owed     [NUM_GROUPS];
  head_t                     port_head      [NUM_GROUPS];
  group_head_t               owed           [   ENGINES] [         $];
  int                        owed_delay     [   ENGINES] [         $];
  int                        next_seq       [NUM_GROUPS];
  int                        want_seq       [NUM_GROUPS];
  int                        ready_percent;
  int                        delivered;
  int                        clear_left     [ NUM_HEAPS];
  logic                      bound_seen     [ NUM_HEAPS];
  logic        [GROUP_W-1:0] group_seen     [ NUM_HEAPS];

  function automatic void fail(input string text);
    failures++;
    $error("%s", text);
  endfunction

  function automatic void engine_take(input int engine, input sub_head_t record,
                                      input logic from_move, input logic numbered);
    int          group;
    group_head_t out;
    logic        owes;
    group = int'(record.decide.group);
    owes  = (record.kind != SUB_EV_ACTIVATE) || (held[engine][group] == 0);
    if (engine > 0 && record.kind != SUB_EV_ACTIVATE && tb_cycle < head_ready_cycle[engine][group])
      fail($sformatf(
           "heap engine %0d took a record of group %0d before its head's activation committed",
           engine - 1,
           group
           ));
    if (record.kind == SUB_EV_ACTIVATE) begin
      if (held[engine][group] == 0) head_ready_cycle[engine][group] = tb_cycle + HEAP_COMMIT_CYCLES;
      held[engine][group]++;
      children[engine][group].push_back(int'(record.head.sub));
      if (from_move) moved_children++;
      if (from_move && (record.recip_weight != row_recip(
              int'(record.head.sub)
          ) || int'(record.quantum) !=
              64 + int'(record.head.sub) + (record.decide.cfg_bank ? 512 : 0)))
        fail($sformatf("subscriber %0d moved with the row of another", record.head.sub));
      if (from_move && record.stamps.finish !=
          STAMP_W'((longint'(record.decide.length) * longint'(record.recip_weight)) >> RECIP_FRAC_W))
        fail($sformatf(
             "subscriber %0d moved with finish %0d for length %0d and reciprocal %0d",
             record.head.sub,
             record.stamps.finish,
             record.decide.length,
             record.recip_weight
             ));
    end else if (children[engine][group].size() == 0 ||
                 children[engine][group][0] != int'(record.decide.sub)) begin
      fail($sformatf(
           "engine %0d took a record of subscriber %0d of group %0d, not its head",
           engine,
           record.decide.sub,
           group
           ));
    end else begin
      int head;
      head = children[engine][group].pop_front();
      if (record.head.valid) children[engine][group].push_back(head);
      else held[engine][group]--;
    end
    if (held[engine][group] < 0)
      fail($sformatf("engine %0d lost a child of group %0d", engine, group));
    if (engine > 0 && held[engine][group] > HEAP_ENTRIES)
      fail($sformatf(
           "heap engine %0d holds %0d children of group %0d, past its size",
           engine - 1,
           held[engine][group],
           group
           ));
    if (engine > 0 && (!bound_seen[engine-1] || group_seen[engine-1] != GROUP_W'(group)))
      fail($sformatf(
           "heap engine %0d took a record of group %0d it is not bound to", engine - 1, group));
    if (engine > 0 && clear_left[engine-1] != 0)
      fail($sformatf("heap engine %0d took a record while clearing", engine - 1));
    if (owes) begin
      out = '0;
      out.kind       = (record.kind == SUB_EV_ACTIVATE) ? GROUP_EV_ACTIVATE :
          (record.kind == SUB_EV_RESELECT) ? GROUP_EV_RESELECT : GROUP_EV_SERVED;
      out.group = record.decide.group;
      out.head.valid = held[engine][group] != 0;
      out.head.sub = (held[engine][group] != 0) ? SUB_W'(children[engine][group][0]) : '0;
      if (numbered) begin
        out.head.length = LEN_W'(next_seq[group]);
        next_seq[group]++;
        model_owed[group]++;
      end else begin
        out.head.length = UNNUMBERED;
      end
      owed[engine].push_back(out);
      owed_delay[engine].push_back(
          ((engine > 0) && (record.kind == SUB_EV_ACTIVATE)) ? HEAP_COMMIT_CYCLES + $urandom_range(
          0, 6) : $urandom_range(0, 6));
    end
  endfunction

  // A record from the migration is answered to the port stage only when it
  // activates a child into an empty destination after the carried head
  function automatic logic record_numbered(input sub_head_t record, input logic from_move);
    return !from_move || ((record.kind == SUB_EV_ACTIVATE) && move_carried);
  endfunction

  // Engine inputs, with random backpressure
  logic dwrr_in_ready_q;
  logic [NUM_HEAPS-1:0] heap_in_ready_q;

  always_ff @(posedge clk) begin
    dwrr_in_ready_q <= $urandom_range(0, 99) < 80;
    for (int engine = 0; engine < NUM_HEAPS; engine++) begin
      heap_in_ready_q[engine] <= $urandom_range(0, 99) < 80;
    end
  end

  assign route_dwrr_head_ready = dwrr_in_ready_q;
  assign route_heap_head_ready = heap_in_ready_q;

  // Engine outputs, in order per engine
  always_comb begin
    dwrr_merge_head_valid = owed[0].size() != 0 && owed_delay[0][0] == 0;
    dwrr_merge_head       = (owed[0].size() != 0) ? owed[0][0] : '0;
    for (int engine = 0; engine < NUM_HEAPS; engine++) begin
      heap_merge_head_valid[engine] = owed[engine+1].size() != 0 && owed_delay[engine+1][0] == 0;
      heap_merge_head[engine]       = (owed[engine+1].size() != 0) ? owed[engine+1][0] : '0;
    end
  end

  always_ff @(posedge clk) begin
    merge_port_head_ready <= $urandom_range(0, 99) < ready_percent;
  end

  // Heap records leave the router one cycle or more after its choice, so
  // whether each is numbered is kept from the cycle of the choice
  logic heap_out_numbered [NUM_HEAPS][$];
  logic heap_out_from_move[NUM_HEAPS][$];

  always @(posedge clk) begin
    if (rst_n) begin
      logic from_move;
      from_move = u_mode_route.use_move;
      for (int engine = 0; engine < NUM_HEAPS; engine++) begin
        if (u_mode_route.heap_out_push[engine]) begin
          heap_out_numbered[engine].push_back(record_numbered(u_mode_route.out_head, from_move));
          heap_out_from_move[engine].push_back(from_move);
        end
      end
      if (route_dwrr_head_valid && route_dwrr_head_ready)
        engine_take(0, route_dwrr_head, from_move, record_numbered(route_dwrr_head, from_move));
      for (int engine = 0; engine < NUM_HEAPS; engine++) begin
        if (route_heap_head_valid[engine] && route_heap_head_ready[engine]) begin
          engine_take(engine + 1, route_heap_head[engine], heap_out_from_move[engine][0],
                      heap_out_numbered[engine][0]);
          void'(heap_out_numbered[engine].pop_front());
          void'(heap_out_from_move[engine].pop_front());
        end
      end
      // unasked re-heads of DWRR groups, numbered like any head record
      if (rehead_percent != 0 && !move_busy && $urandom_range(0, 99) < rehead_percent) begin
        int          group;
        group_head_t out;
        group = $urandom_range(0, NUM_GROUPS - 1);
        if (!route_heap_mode[group] && held[0][group] != 0) begin
          out             = '0;
          out.kind        = GROUP_EV_RESELECT;
          out.group       = GROUP_W'(group);
          out.head.valid  = 1'b1;
          out.head.sub    = SUB_W'(children[0][group][0]);
          out.head.length = LEN_W'(next_seq[group]);
          next_seq[group]++;
          model_owed[group]++;
          owed[0].push_back(out);
          owed_delay[0].push_back($urandom_range(0, 6));
          reheads++;
        end
      end
      if (dwrr_merge_head_valid && dwrr_merge_head_ready) begin
        void'(owed[0].pop_front());
        void'(owed_delay[0].pop_front());
      end
      for (int engine = 0; engine < NUM_HEAPS; engine++) begin
        if (heap_merge_head_valid[engine] && heap_merge_head_ready[engine]) begin
          void'(owed[engine+1].pop_front());
          void'(owed_delay[engine+1].pop_front());
        end
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (owed_delay[engine].size() != 0 && owed_delay[engine][0] > 0) owed_delay[engine][0]--;
      end

      // port stage: every record in order within its group
      if (merge_port_head_valid && merge_port_head_ready) begin
        int group;
        group = int'(merge_port_head.group);
        port_head[group] = merge_port_head.head;
        model_owed[group]--;
        if (int'(merge_port_head.head.length) != want_seq[group])
          fail($sformatf(
               "group %0d record %0d arrived, %0d expected",
               group,
               merge_port_head.head.length,
               want_seq[group]
               ));
        want_seq[group] = int'(merge_port_head.head.length) + 1;
        delivered++;
      end
    end
  end

  // Clearing after every change of binding. The count is a register, so the
  // clearing flags change only after the clock edge, as a design output does.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int engine = 0; engine < NUM_HEAPS; engine++) begin
        clear_left[engine] <= 0;
        bound_seen[engine] <= 1'b0;
        group_seen[engine] <= '0;
      end
    end else begin
      for (int engine = 0; engine < NUM_HEAPS; engine++) begin
        if (clear_left[engine] > 0) clear_left[engine] <= clear_left[engine] - 1;
        if (reconf_heap_bind_valid[engine] != bound_seen[engine] ||
            (reconf_heap_bind_valid[engine] && reconf_heap_bind_group[engine] != group_seen[engine]))
        begin
          if (held[engine+1][int'(group_seen[engine])] != 0 && bound_seen[engine])
            fail($sformatf("heap engine %0d unbound while it holds children", engine));
          bound_seen[engine] <= reconf_heap_bind_valid[engine];
          group_seen[engine] <= reconf_heap_bind_group[engine];
          clear_left[engine] <= CLEAR_CYCLES;
        end
      end
    end
  end

  always_comb begin
    for (int engine = 0; engine < NUM_HEAPS; engine++) begin
      heap_reconf_clearing[engine] = clear_left[engine] != 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Class selector model
  // ---------------------------------------------------------------------------
  // A group takes a served record or a reselect only when nothing is owed to
  // it, as the port stage's lock gives. Activations come at any time.

  // A served record or reselect names the head the port stage holds. Every
  // activation brings a subscriber that no engine holds.

  int   next_sub;
  int   max_children;
  int   group_weight;
  logic traffic_on;

  function automatic sub_head_t draw_record(output logic found);
    sub_head_t record;
    int        group;
    record = '0;
    found  = 1'b0;
    for (int attempt = 0; attempt < 8 && !found; attempt++) begin
      group = $urandom_range(0, NUM_GROUPS - 1);
      record.decide.group = GROUP_W'(group);
      if (model_active[group] < max_children && $urandom_range(0, 99) < group_weight) begin
        record.kind       = SUB_EV_ACTIVATE;
        record.decide.sub = SUB_W'(next_sub);
        record.head.valid = 1'b1;
        record.head.sub   = SUB_W'(next_sub);
        found             = 1'b1;
      end else if (model_active[group] > 0 && model_owed[group] == 0 &&
                   port_head[group].valid) begin
        record.kind       = ($urandom_range(0, 9) == 0) ? SUB_EV_RESELECT : SUB_EV_SERVED;
        record.decide.sub = port_head[group].sub;
        record.head.valid = $urandom_range(0, 2) != 0;
        record.head.sub   = port_head[group].sub;
        found             = 1'b1;
      end
    end
    return record;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csel_route_head_valid <= 1'b0;
      csel_route_head       <= '0;
    end else begin
      if (csel_route_head_valid && csel_route_head_ready) begin
        int group;
        group = int'(csel_route_head.decide.group);
        if (csel_route_head.kind == SUB_EV_ACTIVATE) begin
          model_active[group]++;
          next_sub = (next_sub + 1) % SUBS_MAX;
        end else begin
          // the port stage holds no head until the answer arrives
          port_head[group].valid = 1'b0;
          if (!csel_route_head.head.valid) model_active[group]--;
        end
        csel_route_head_valid <= 1'b0;
      end
      if (!(csel_route_head_valid && !csel_route_head_ready) && traffic_on && $urandom_range(
              0, 99
          ) < 70) begin
        logic      found;
        sub_head_t record;
        record = draw_record(found);
        csel_route_head_valid <= found;
        csel_route_head       <= record;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commits
  // ---------------------------------------------------------------------------

  group_mode_e modes        [NUM_GROUPS];
  logic        done_seen;
  logic        busy_seen;

  // A migration reads every row from the bank it started in and names that
  // bank in every record
  logic        move_bank_tb;

  always @(posedge clk) begin
    if (rst_n) begin
      if (route_move_start && !move_busy) move_bank_tb <= active_bank;
      if (move_busy && move_route_valid && move_route_ready) begin
        if (move_route_head.decide.cfg_bank != move_bank_tb)
          fail($sformatf(
               "migration record of group %0d names bank %0d, started in bank %0d",
               move_route_head.decide.group,
               move_route_head.decide.cfg_bank,
               move_bank_tb
               ));
        if (move_route_head.kind == SUB_EV_ACTIVATE &&
            move_route_head.quantum !=
            QUANTUM_W'(64 + move_route_head.decide.sub + (move_bank_tb ? 512 : 0)))
          fail($sformatf(
               "migration of subscriber %0d carries a row of the other bank",
               move_route_head.decide.sub
               ));
      end
    end
  end

  // No group starts a move to a heap engine above the high threshold
  int high_refusals;
  int parked;
  int scan_filed;

  always @(posedge clk) begin
    if (rst_n) begin
      if (route_move_start && route_move_to_heap &&
          route_group_active[route_move_group] > (SUB_W + 1)'(regs_bind_high))
        fail($sformatf(
             "group %0d starts a move to WF2Q+ with %0d active, above %0d",
             route_move_group,
             route_group_active[route_move_group],
             regs_bind_high
             ));
      if (bind_high_refuse_valid) high_refusals++;
      if (move_route_valid && move_route_ready && u_mode_move.filing_q) scan_filed++;
      if (u_mode_route.out_drop && move_busy && (u_mode_route.out_head.decide.group != move_group))
        parked++;
    end
  end

  // The commit outputs are sampled at the clock, as the register file does
  always @(posedge clk) begin
    if (bind_csr_commit_done) done_seen <= 1'b1;
    busy_seen <= bind_csr_commit_busy;
  end

  task automatic commit(input int heap_groups, input group_mode_e heap_mode = MODE_WF2QP);
    int pick[$];
    int waited;
    for (int group = 0; group < NUM_GROUPS; group++) modes[group] = MODE_DWRR;
    for (int count = 0; count < heap_groups; count++) begin
      int group;
      do group = $urandom_range(0, NUM_GROUPS - 1); while (modes[group] != MODE_DWRR);
      modes[group] = heap_mode;
    end
    @(negedge clk);
    reconf_bind_commit_busy = 1'b1;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      reconf_bind_cfg_valid = 1'b1;
      reconf_bind_cfg_group = GROUP_W'(group);
      reconf_bind_cfg_mode  = modes[group];
      @(negedge clk);
    end
    reconf_bind_cfg_valid   = 1'b0;
    reconf_bind_commit_busy = 1'b0;
    reconf_bind_commit_done = 1'b1;
    done_seen               = 1'b0;
    @(negedge clk);
    reconf_bind_commit_done = 1'b0;
    waited = 0;
    while (!done_seen && waited < 20000) begin
      @(negedge clk);
      if (!done_seen && !busy_seen) fail("commit not busy before its done");
      waited++;
    end
    if (!done_seen) fail("commit never done");
  endtask

  // Every idle group is in its mode, as far as the engines go round
  task automatic check_modes(input int heap_groups, input logic all_idle);
    int on_heap;
    on_heap = 0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (route_heap_mode[group]) on_heap++;
      if (route_heap_mode[group] && modes[group] == MODE_DWRR && route_group_quiet[group])
        fail($sformatf("idle DWRR group %0d still on a heap engine", group));
    end
    if (all_idle && on_heap != ((heap_groups < NUM_HEAPS) ? heap_groups : NUM_HEAPS))
      fail(
          $sformatf(
          "%0d groups on engines, %0d WF2Q+ groups for %0d engines", on_heap, heap_groups, NUM_HEAPS
          ));
  endtask

  // Busy groups migrate, so every group reaches its mode as far as the
  // engines go round
  task automatic wait_settled(input int heap_groups);
    int waited;
    int on_heap;
    int wrong;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      on_heap = 0;
      wrong   = 0;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (route_heap_mode[group]) on_heap++;
        if (route_heap_mode[group] && modes[group] == MODE_DWRR) wrong++;
      end
    end while ((wrong != 0 || on_heap != ((heap_groups < NUM_HEAPS) ? heap_groups : NUM_HEAPS) ||
                move_busy) && waited < 40000);
    if (waited >= 40000)
      fail($sformatf(
           "groups not in their modes after %0d cycles: %0d on engines, %0d wrong",
           waited,
           on_heap,
           wrong
           ));
  endtask

  // Every child is in exactly one engine, the one its group is routed to
  task automatic check_children();
    for (int group = 0; group < NUM_GROUPS; group++) begin
      int routed;
      routed = route_heap_mode[group] ? 1 + int'(route_heap_engine[group]) : 0;
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (engine != routed && held[engine][group] != 0 && !(move_busy && move_group == group))
          fail($sformatf(
               "engine %0d holds %0d children of group %0d, routed to engine %0d",
               engine,
               held[engine][group],
               group,
               routed
               ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  int refusals;
  int guards;

  always @(posedge clk) begin
    if (rst_n && bind_errlog_valid) begin
      refusals++;
      if (!(bind_errlog_rec.cause inside {ERR_NO_ENGINE, ERR_MOVE_REFUSED}) ||
          bind_errlog_rec.source != SRC_RECONF)
        fail("refusal record with the wrong cause or source");
      if ((bind_errlog_rec.cause == ERR_MOVE_REFUSED) !=
          (modes[int'(bind_errlog_rec.index)] == MODE_AUTO))
        fail($sformatf(
             "group %0d refused with cause %0d in mode %0d",
             bind_errlog_rec.index,
             bind_errlog_rec.cause,
             modes[int'(bind_errlog_rec.index)]
             ));
    end
    if (rst_n && route_guard_valid) guards++;
  end

  // Automatic groups sit where their active counts put them, once the counts
  // hold still: on an engine at most the high threshold, and in DWRR from the
  // low threshold down only while no engine is free
  task automatic check_auto();
    int free_engines;
    int waited;
    waited = 0;
    while (waited < 8 * NUM_GROUPS || move_busy) begin
      @(negedge clk);
      waited++;
    end
    free_engines = NUM_HEAPS;
    for (int engine = 0; engine < NUM_HEAPS; engine++)
      if (bind_engine_bound[engine]) free_engines--;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      int active;
      active = int'(route_group_active[group]);
      if (modes[group] != MODE_AUTO) continue;
      if (route_heap_mode[group] && active > int'(regs_bind_high))
        fail($sformatf("automatic group %0d on an engine with %0d children", group, active));
      if (!route_heap_mode[group] && active != 0 && active <= int'(regs_bind_low) &&
          free_engines != 0)
        fail($sformatf(
             "automatic group %0d in DWRR with %0d children and %0d engines free",
             group,
             active,
             free_engines
             ));
    end
  endtask

  task automatic drain();
    int waited;
    traffic_on = 1'b0;
    waited = 0;
    while (waited < 5000) begin
      logic busy;
      busy = csel_route_head_valid || !u_mode_route.route_hold_empty || u_mode_route.taken_valid_q;
      for (int engine = 0; engine < ENGINES; engine++) if (owed[engine].size() != 0) busy = 1'b1;
      if (!busy) break;
      @(negedge clk);
      waited++;
    end
    if (waited >= 5000) fail("records still owed after traffic stopped");
  endtask

  // Remove every child so that the groups go idle
  task automatic empty_groups();
    int waited;
    waited = 0;
    group_weight = 0;
    traffic_on = 1'b1;
    while (waited < 20000) begin
      int left;
      left = 0;
      for (int group = 0; group < NUM_GROUPS; group++) left += model_active[group];
      if (left == 0) break;
      @(negedge clk);
      waited++;
    end
    drain();
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (!route_group_quiet[group]) fail($sformatf("group %0d not quiet when empty", group));
    end
  endtask

  initial begin
    string test;
    int    rounds;
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset
    #0.05 rst_n = 1'b1;
    #0.05;
    failures                = 0;
    rehead_percent          = 0;
    reheads                 = 0;
    tb_cycle                = 0;
    guards                  = 0;
    regs_bind_low           = 9'd3;
    regs_bind_high          = 9'd6;
    moved_children          = 0;
    next_sub                = 0;
    max_children            = 6;
    delivered               = 0;
    refusals                = 0;
    high_refusals           = 0;
    parked                  = 0;
    scan_filed              = 0;
    ready_percent           = 70;
    group_weight            = 50;
    traffic_on              = 1'b0;
    reconf_bind_cfg_valid   = 1'b0;
    reconf_bind_cfg_group   = '0;
    reconf_bind_cfg_mode    = MODE_DWRR;
    reconf_bind_commit_busy = 1'b0;
    reconf_bind_commit_done = 1'b0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      next_seq[group]     = 0;
      want_seq[group]     = 0;
      model_active[group] = 0;
      model_owed[group]   = 0;
      port_head[group]    = '0;
      for (int engine = 0; engine < ENGINES; engine++) begin
        held[engine][group]             = 0;
        head_ready_cycle[engine][group] = 0;
      end
    end
    if (!$value$plusargs("test=%s", test)) test = "modes";
    rounds = 6;
    void'($value$plusargs("rounds=%d", rounds));
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    case (test)
      // commits between idle periods: every idle group takes its mode
      "modes": begin
        for (int round = 0; round < rounds; round++) begin
          int heap_groups;
          int refused_before;
          heap_groups    = $urandom_range(0, NUM_HEAPS + 2);
          refused_before = refusals;
          commit(heap_groups);
          check_modes(heap_groups, 1'b1);
          if (heap_groups > NUM_HEAPS && refusals == refused_before)
            fail("no refusal record for a WF2Q+ group without an engine");
          group_weight = 50;
          traffic_on   = 1'b1;
          repeat (2000) @(negedge clk);
          empty_groups();
        end
      end
      // commits under traffic: busy groups migrate, nothing is lost or
      // reordered
      // DWRR groups whose engine sends re-heads that no record asked for
      "rehead": begin
        rehead_percent = 5;
        traffic_on     = 1'b1;
        for (int round = 0; round < rounds; round++) begin
          commit(0);
          wait_settled(0);
          repeat ($urandom_range(1000, 3000)) @(negedge clk);
          check_children();
        end
        rehead_percent = 0;
        empty_groups();
        if (reheads == 0) fail("no re-head was sent");
        $display("re-heads sent: %0d", reheads);
      end
      "traffic": begin
        traffic_on = 1'b1;
        for (int round = 0; round < rounds; round++) begin
          int heap_groups;
          heap_groups   = $urandom_range(0, NUM_HEAPS + 1);
          ready_percent = $urandom_range(20, 100);
          commit(heap_groups);
          check_modes(heap_groups, 1'b0);
          wait_settled(heap_groups);
          check_children();
          repeat ($urandom_range(100, 1500)) @(negedge clk);
          if (round % 2 == 1) empty_groups();
          group_weight = 50;
          traffic_on   = 1'b1;
        end
        empty_groups();
        if (moved_children == 0) fail("no child was migrated");
      end
      // large groups moved back and forth under traffic, the engines always
      // enough for the WF2Q+ groups
      "move": begin
        max_children = HEAP_ENTRIES - 2;
        regs_bind_high = 9'(HEAP_ENTRIES - 2);
        group_weight = 80;
        traffic_on = 1'b1;
        repeat (3000) @(negedge clk);
        for (int round = 0; round < rounds; round++) begin
          ready_percent = $urandom_range(30, 100);
          commit(NUM_HEAPS);
          wait_settled(NUM_HEAPS);
          check_children();
          repeat ($urandom_range(200, 2000)) @(negedge clk);
        end
        empty_groups();
        if (moved_children < 4 * rounds)
          fail($sformatf("only %0d children migrated in %0d rounds", moved_children, rounds));
      end
      // WF2Q+ groups grown past the heap size are moved to DWRR first and come
      // back at the low threshold
      "guard": begin
        max_children = 3 * HEAP_ENTRIES;
        commit(NUM_HEAPS);
        for (int round = 0; round < rounds; round++) begin
          group_weight = 90;
          traffic_on   = 1'b1;
          repeat ($urandom_range(1000, 3000)) @(negedge clk);
          group_weight = 5;
          repeat ($urandom_range(1000, 3000)) @(negedge clk);
          check_children();
        end
        empty_groups();
        wait_settled(NUM_HEAPS);
        if (guards == 0) fail("no group was moved off a full heap");
        $display("activations left unfiled while another group migrated: %0d", parked);
      end
      // WF2Q+ groups committed above the high threshold stay in DWRR until
      // their counts fall to it
      "high": begin
        max_children = HEAP_ENTRIES - 2;
        group_weight = 95;
        traffic_on   = 1'b1;
        repeat (3000) @(negedge clk);
        commit(NUM_HEAPS);
        repeat (300) @(negedge clk);
        if (high_refusals == 0) fail("no WF2Q+ group was refused above the high threshold");
        group_weight = 5;
        wait_settled(NUM_HEAPS);
        if (bind_high_held) fail("a group is still held above the high threshold");
        check_children();
        empty_groups();
      end
      // WF2Q+ groups that fill their heaps while another group migrates leave
      // their activations unfiled and migrate in turn
      "park": begin
        for (int round = 0; round < rounds; round++) begin
          // every round starts from empty groups on a fresh choice of engines
          if (round != 0) empty_groups();
          commit(NUM_HEAPS);
          wait_settled(NUM_HEAPS);
          max_children = HEAP_ENTRIES - 1;
          group_weight = 95;
          traffic_on   = 1'b1;
          repeat (2000) @(negedge clk);
          max_children = 3 * HEAP_ENTRIES;
          repeat ($urandom_range(1000, 3000)) @(negedge clk);
          group_weight = 5;
          repeat ($urandom_range(1000, 3000)) @(negedge clk);
          check_children();
        end
        empty_groups();
        wait_settled(NUM_HEAPS);
        if (parked == 0) fail("no activation was left unfiled while another group migrated");
        if (scan_filed == 0) fail("no unfiled subscriber was filed by a move's scan");
        $display("subscribers filed by the scans of moves to DWRR: %0d", scan_filed);
        $display("activations left unfiled while another group migrated: %0d", parked);
      end
      // automatic groups follow their active counts
      "auto": begin
        max_children = HEAP_ENTRIES;
        commit(NUM_GROUPS, MODE_AUTO);
        for (int round = 0; round < rounds; round++) begin
          group_weight = $urandom_range(10, 90);
          traffic_on   = 1'b1;
          repeat ($urandom_range(500, 2000)) @(negedge clk);
          drain();
          check_auto();
          check_children();
        end
        empty_groups();
        if (moved_children == 0) fail("no child was migrated");
      end
      default: fail($sformatf("unknown test %s", test));
    endcase
    check_children();

    $display(
        "RESULT %s: %0d group records delivered, %0d refusals, refusal count %0d, %0d children migrated, %0d heap guards",
        test, delivered, refusals, bind_refused_count, moved_children, guards);
    if (delivered == 0) fail("no record delivered");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
