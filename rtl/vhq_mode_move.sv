// =============================================================================
// vhq_mode_move.sv
// Migration of a backlogged group between engines
// =============================================================================

module vhq_mode_move
  import vhq_pkg::*;
  import vhq_integ_rebuild_pkg::mirror_slot_t;
  import vhq_integ_rebuild_pkg::mirror_rows;
  import vhq_integ_rebuild_pkg::MIRROR_SLOTS;
#(
    parameter  int unsigned NUM_GROUPS   = 256,
    parameter  int unsigned NUM_SUBS     = 2048,
    localparam int unsigned SCAN_ROW_W   = SUB_W - 3,
    localparam int unsigned MIRROR_ROW_W = $clog2(mirror_rows(NUM_SUBS))
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          active_bank,
    // start, from the router
    input  logic                                          route_move_start,
    input  logic                       [     GROUP_W-1:0] route_move_group,
    input  logic                                          route_move_from_heap,
    input  logic                       [      HEAP_W-1:0] route_move_from_engine,
    input  logic                                          route_move_to_heap,
    input  logic                       [      HEAP_W-1:0] route_move_to_engine,
    input  logic                                          route_move_owed_none,
    input  logic                                          route_move_scan,
    input  logic                                          route_move_unfiled,
    // migration state, to the router and the merge
    output logic                                          move_busy,
    output logic                       [     GROUP_W-1:0] move_group,
    output logic                                          move_divert,
    output logic                                          move_carried,
    output logic                                          move_carried_seen,
    output logic                                          move_from_heap,
    output logic                       [      HEAP_W-1:0] move_from_engine,
    output logic                                          move_done,
    output logic                                          move_to_heap,
    output logic                       [      HEAP_W-1:0] move_to_engine,
    // records for the engines
    output logic                                          move_route_valid,
    input  logic                                          move_route_ready,
    output sub_head_t                                     move_route_head,
    output logic                                          move_route_heap,
    output logic                       [      HEAP_W-1:0] move_route_engine,
    // group records of the migrating group
    input  logic                                          merge_move_valid,
    input  group_head_t                                   merge_move_head,
    // group records taken by the port stage
    input  logic                                          merge_move_taken,
    input  group_head_t                                   merge_move_taken_head,
    // subscriber table
    output logic                                          move_reconf_rd_en,
    output logic                                          move_reconf_bank,
    output logic                       [       SUB_W-1:0] move_reconf_sub,
    input  logic                                          reconf_move_grant,
    input  logic                                          reconf_move_valid,
    input  sub_cfg_t                                      reconf_move_subcfg,
    // scan of the location table and the head-length mirror
    output logic                                          move_loc_rd_valid,
    output logic                       [  SCAN_ROW_W-1:0] move_loc_rd_row,
    input  sub_loc_e                   [LOC_ROW_SUBS-1:0] loc_move_rd_data,
    output logic                                          move_mirror_rd_en,
    output logic                       [MIRROR_ROW_W-1:0] move_mirror_row,
    input  mirror_slot_t               [MIRROR_SLOTS-1:0] mirror_move_slots,
    input  logic                       [MIRROR_SLOTS-1:0] mirror_move_lost,
    // figures of the last migration
    output logic                       [            15:0] move_last_cycles,
    output logic                       [         SUB_W:0] move_last_children,
    // errors
    output logic                                          move_errlog_valid,
    output err_rec_t                                      move_errlog_rec,
    output vhq_ram_pkg::scrub_report_t                    move_integ_scrub
);

  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam logic [3:0] RAM_LAST_HEAD = 4'd9;
  localparam int unsigned STAMP_PARTS = 4;
  localparam int unsigned STAMP_SLICE_W = RECIP_W / STAMP_PARTS;
  localparam int unsigned STAMP_PART_W = LEN_W + STAMP_SLICE_W;
  localparam int unsigned STAMP_PAIR_W = STAMP_PART_W + STAMP_SLICE_W;
  localparam int unsigned SCAN_ROWS = (NUM_SUBS + MIRROR_SLOTS - 1) / MIRROR_SLOTS;
  localparam int unsigned SCAN_COUNT_W = $clog2(SCAN_ROWS + 1);

  typedef enum logic [3:0] {
    MOVE_IDLE,
    MOVE_OWED,
    MOVE_LOOKUP,
    MOVE_HEAD,
    MOVE_RESELECT,
    MOVE_READ,
    MOVE_CONFIG,
    MOVE_MULTIPLY,
    MOVE_STAMP,
    MOVE_ACTIVATE,
    MOVE_WAIT,
    MOVE_SCAN,
    MOVE_CLOSE
  } move_state_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  move_state_e                                        state_q;
  logic         [      GROUP_W-1:0]                   group_q;
  logic                                               bank_q;
  logic                                               from_heap_q;
  logic         [       HEAP_W-1:0]                   from_engine_q;
  logic                                               to_heap_q;
  logic         [       HEAP_W-1:0]                   to_engine_q;
  head_t                                              child_q;
  sub_cfg_t                                           config_q;
  logic                                               reply_valid_q;
  head_t                                              reply_head_q;
  logic                                               carried_seen_q;
  logic                                               head_missing_q;
  logic         [             15:0]                   cycles_q;
  logic         [          SUB_W:0]                   children_q;
  logic                                               head_missing;
  logic                                               headless;
  logic                                               headless_q;
  logic                                               filing_q;

  // scan for subscribers left unfiled
  logic                                               scan_start;
  logic         [ SCAN_COUNT_W-1:0]                   scan_row_q;
  logic         [ SCAN_COUNT_W-1:0]                   scan_taken_row_q;
  logic         [ SCAN_COUNT_W-1:0]                   scan_row_s1;
  logic         [ SCAN_COUNT_W-1:0]                   scan_row_s2;
  logic                                               scan_needed_q;
  logic                                               scan_hit;
  logic                                               scan_read;
  logic                                               scan_read_s1;
  logic                                               scan_read_s2;
  mirror_slot_t [ MIRROR_SLOTS-1:0]                   scan_slots_s2;
  logic         [ MIRROR_SLOTS-1:0]                   scan_lost_s2;
  logic         [ MIRROR_SLOTS-1:0]                   scan_match;
  mirror_slot_t [ MIRROR_SLOTS-1:0]                   scan_slots_q;
  logic         [ MIRROR_SLOTS-1:0]                   scan_mask_q;
  logic         [ MIRROR_SLOTS-1:0]                   scan_pick;
  logic         [              2:0]                   scan_pick_index;
  logic                                               scan_pop;
  logic                                               scan_done;

  // last head per group
  logic                                               last_wr_en;
  logic         [GROUP_INDEX_W-1:0]                   last_wr_group;
  head_t                                              last_wr_head;
  logic                                               last_rd_en;
  head_t                                              last_rd_head;
  logic                                               last_rd_corrected;
  logic                                               last_rd_lost;
  logic                                               last_init_done;

  // finish stamp of the moved child
  logic                                               stamp_in_valid;
  logic                                               stamp_valid_s1;
  logic                                               stamp_valid_s2;
  logic                                               stamp_out_valid;
  logic         [  STAMP_PARTS-1:0][STAMP_PART_W-1:0] stamp_part_s1;
  logic         [ STAMP_PAIR_W-1:0]                   stamp_low_s2;
  logic         [ STAMP_PAIR_W-1:0]                   stamp_high_s2;
  logic         [      STAMP_W-1:0]                   stamp_finish;

  // Fields the migration does not use
  logic                                               unused_fields;
  assign unused_fields = ^{merge_move_taken_head.group, merge_move_taken_head.cfg_bank,
                               merge_move_head.group, merge_move_head.cfg_bank,
                               last_rd_corrected, last_init_done, config_q.group,
                               config_q.class_profile, config_q.shaper_profile};

  // ---------------------------------------------------------------------------
  // Last head taken by the port stage
  // ---------------------------------------------------------------------------
  // The port stage keeps its committed head when a reselect answer carries no
  // head, so such a record leaves the row as it was.

  assign last_wr_en    = merge_move_taken &&
      !((merge_move_taken_head.kind == GROUP_EV_RESELECT) && !merge_move_taken_head.head.valid);
  assign last_wr_group = GROUP_INDEX_W'(merge_move_taken_head.group);
  assign last_wr_head = merge_move_taken_head.head;
  assign last_rd_en = state_q == MOVE_LOOKUP;

  vhq_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH($bits(head_t)),
      .SCRUB(1)
  ) u_last_head (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (last_rd_en),
      .rd_addr         (GROUP_INDEX_W'(group_q)),
      .rd_data         (last_rd_head),
      .rd_corrected    (last_rd_corrected),
      .rd_uncorrectable(last_rd_lost),
      .wr_en           (last_wr_en),
      .wr_addr         (last_wr_group),
      .wr_data         (last_wr_head),
      .init_done       (last_init_done),
      .scrub_report    (move_integ_scrub)
  );

  // ---------------------------------------------------------------------------
  // Finish stamp
  // ---------------------------------------------------------------------------
  // The product is formed from four 14x6 partial products over two stages,
  // so the multiplier and each add take a stage of their own. The stamp
  // takes the registered row, not the RAM's read data.

  assign stamp_in_valid = state_q == MOVE_MULTIPLY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_valid_s1  <= 1'b0;
      stamp_valid_s2  <= 1'b0;
      stamp_out_valid <= 1'b0;
    end else begin
      stamp_valid_s1  <= stamp_in_valid;
      stamp_valid_s2  <= stamp_valid_s1;
      stamp_out_valid <= stamp_valid_s2;
    end
  end

  // stage 1: partial products
  always_ff @(posedge clk) begin
    if (stamp_in_valid) begin
      for (int part = 0; part < STAMP_PARTS; part++) begin
        stamp_part_s1[part] <= STAMP_PART_W'(child_q.length) *
            STAMP_PART_W'(config_q.recip_weight[part*STAMP_SLICE_W+:STAMP_SLICE_W]);
      end
    end
  end

  // stage 2: pairs
  always_ff @(posedge clk) begin
    if (stamp_valid_s1) begin
      stamp_low_s2  <= STAMP_PAIR_W'(stamp_part_s1[0]) +
          (STAMP_PAIR_W'(stamp_part_s1[1]) << STAMP_SLICE_W);
      stamp_high_s2 <= STAMP_PAIR_W'(stamp_part_s1[2]) +
          (STAMP_PAIR_W'(stamp_part_s1[3]) << STAMP_SLICE_W);
    end
  end

  // stage 3: scaled sum, held until the next child
  always_ff @(posedge clk) begin
    if (stamp_valid_s2) begin
      stamp_finish <= STAMP_W'(stamp_low_s2 >> RECIP_FRAC_W) +
          (STAMP_W'(stamp_high_s2) << (2 * STAMP_SLICE_W - RECIP_FRAC_W));
    end
  end

  // ---------------------------------------------------------------------------
  // Drain replies
  // ---------------------------------------------------------------------------
  // The source answers each reselect with the group's next head. The
  // destination answers the carried head's activation once, and that record
  // is dropped because the port stage already holds the head.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reply_valid_q  <= 1'b0;
      reply_head_q   <= '0;
      carried_seen_q <= 1'b0;
    end else begin
      if (merge_move_valid && (merge_move_head.kind == GROUP_EV_RESELECT)) begin
        reply_valid_q <= 1'b1;
        reply_head_q  <= merge_move_head.head;
      end else if ((state_q == MOVE_WAIT) && reply_valid_q) begin
        reply_valid_q <= 1'b0;
      end
      if ((merge_move_valid && (merge_move_head.kind == GROUP_EV_ACTIVATE)) || headless) begin
        carried_seen_q <= 1'b1;
      end else if (state_q == MOVE_IDLE) begin
        carried_seen_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Each child is taken off the source by a reselect without a head, which
  // the source answers with the group's next head, and is activated in the
  // destination with a cleared state. The committed head goes first, so it
  // is also the destination's head.

  assign head_missing = (state_q == MOVE_HEAD) && (!last_rd_head.valid || last_rd_lost);

  // A group moving to DWRR with no committed head has nothing left in its
  // heap, and only its unfiled subscribers move. The scan files them as the
  // group's own activations, answered to the port stage.
  assign headless = head_missing && !last_rd_lost && !to_heap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= MOVE_IDLE;
      group_q       <= '0;
      bank_q        <= 1'b0;
      from_heap_q   <= 1'b0;
      from_engine_q <= '0;
      to_heap_q     <= 1'b0;
      to_engine_q   <= '0;
      child_q       <= '0;
      config_q      <= '0;
      cycles_q      <= '0;
      children_q    <= '0;
    end else begin
      if (state_q != MOVE_IDLE) begin
        cycles_q <= cycles_q + ((cycles_q != '1) ? 16'd1 : 16'd0);
      end
      unique case (state_q)
        MOVE_IDLE: begin
          if (route_move_start) begin
            state_q       <= MOVE_OWED;
            group_q       <= route_move_group;
            bank_q        <= active_bank;
            from_heap_q   <= route_move_from_heap;
            from_engine_q <= route_move_from_engine;
            to_heap_q     <= route_move_to_heap;
            to_engine_q   <= route_move_to_engine;
            cycles_q      <= 16'd1;
            children_q    <= '0;
          end
        end
        MOVE_OWED: begin
          if (route_move_owed_none) begin
            state_q <= MOVE_LOOKUP;
          end
        end
        MOVE_LOOKUP: begin
          state_q <= MOVE_HEAD;
        end
        MOVE_HEAD: begin
          child_q <= last_rd_head;
          if (headless) begin
            state_q <= scan_start ? MOVE_SCAN : MOVE_CLOSE;
          end else begin
            state_q <= head_missing ? MOVE_CLOSE : MOVE_RESELECT;
          end
        end
        MOVE_RESELECT: begin
          if (move_route_ready) begin
            state_q <= MOVE_READ;
          end
        end
        MOVE_READ: begin
          if (reconf_move_grant) begin
            state_q <= MOVE_CONFIG;
          end
        end
        MOVE_CONFIG: begin
          if (reconf_move_valid) begin
            config_q <= reconf_move_subcfg;
            state_q  <= MOVE_MULTIPLY;
          end
        end
        MOVE_MULTIPLY: begin
          state_q <= MOVE_STAMP;
        end
        MOVE_STAMP: begin
          if (stamp_out_valid) begin
            state_q <= MOVE_ACTIVATE;
          end
        end
        MOVE_ACTIVATE: begin
          if (move_route_ready) begin
            children_q <= children_q + 1'b1;
            state_q    <= filing_q ? MOVE_SCAN : MOVE_WAIT;
          end
        end
        MOVE_WAIT: begin
          if (reply_valid_q) begin
            if (reply_head_q.valid) begin
              child_q <= reply_head_q;
              state_q <= MOVE_RESELECT;
            end else begin
              state_q <= scan_start ? MOVE_SCAN : MOVE_CLOSE;
            end
          end
        end
        MOVE_SCAN: begin
          if (scan_pop) begin
            child_q.valid <= 1'b1;
            child_q.sub <= SUB_W'((int'(scan_taken_row_q) * MIRROR_SLOTS) + int'(scan_pick_index));
            child_q.cls <= scan_slots_q[scan_pick_index].cls;
            child_q.length <= scan_slots_q[scan_pick_index].length;
            child_q.tier <= scan_slots_q[scan_pick_index].tier;
            state_q <= MOVE_READ;
          end else if (scan_done) begin
            state_q <= MOVE_CLOSE;
          end
        end
        MOVE_CLOSE: begin
          if (carried_seen_q || head_missing_q) begin
            state_q <= MOVE_IDLE;
          end
        end
        default: state_q <= MOVE_IDLE;
      endcase
    end
  end

  // A group moving to a heap with no committed head at the port stage, or
  // whose head row cannot be read, cannot be drained from its head, so it is
  // left where it is and reported.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_missing_q <= 1'b0;
      headless_q     <= 1'b0;
    end else if (state_q == MOVE_HEAD) begin
      head_missing_q <= head_missing && !headless;
      headless_q     <= headless;
    end else if (state_q == MOVE_IDLE) begin
      headless_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Scan for unfiled subscribers
  // ---------------------------------------------------------------------------
  // A move to DWRR of a group that has left activations unfiled ends with a
  // scan of every row of eight subscribers, one row a cycle. A subscriber of
  // the group is filed when the class selector has placed it in the
  // structure (LOC_STRUCT) and the mirror says the structure does not hold
  // it. One on the timing wheel, on a deferred list, at the head or idle is
  // left to its own return, restore or service. The mirror answers a cycle
  // after the read and the location table two, so the mirror row is
  // registered once.
  //
  // A row with subscribers to file stops the scan while they are filed. The
  // read behind it is dropped and issued again afterwards, because rows to
  // file are rare and this keeps one row register.

  assign scan_start = scan_needed_q && (headless ||
      ((state_q == MOVE_WAIT) && reply_valid_q && !reply_head_q.valid && !to_heap_q));
  assign scan_hit = scan_read_s2 && (scan_match != '0);
  assign scan_read = (state_q == MOVE_SCAN) && (scan_row_q < SCAN_COUNT_W'(SCAN_ROWS)) &&
      (scan_mask_q == '0) && !scan_hit;

  assign move_loc_rd_valid = scan_read;
  assign move_loc_rd_row = SCAN_ROW_W'(scan_row_q);
  assign move_mirror_rd_en = scan_read;
  assign move_mirror_row = MIRROR_ROW_W'(scan_row_q);

  always_comb begin
    for (int slot = 0; slot < MIRROR_SLOTS; slot++) begin
      scan_match[slot] = !scan_lost_s2[slot] && !scan_slots_s2[slot].member &&
          (scan_slots_s2[slot].group == group_q) && (loc_move_rd_data[slot] == LOC_STRUCT) &&
          ((32'(scan_row_s2) * MIRROR_SLOTS + slot) < NUM_SUBS);
    end
  end

  assign scan_pick = scan_mask_q & (~scan_mask_q + 1'b1);
  assign scan_pop  = (state_q == MOVE_SCAN) && (scan_mask_q != '0);

  always_comb begin
    scan_pick_index = '0;
    for (int slot = 0; slot < MIRROR_SLOTS; slot++) begin
      if (scan_pick[slot]) begin
        scan_pick_index = 3'(slot);
      end
    end
  end

  assign scan_done = (scan_row_q >= SCAN_COUNT_W'(SCAN_ROWS)) && !scan_read_s1 && !scan_read_s2 &&
      (scan_mask_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_row_q       <= '0;
      scan_row_s1      <= '0;
      scan_row_s2      <= '0;
      scan_taken_row_q <= '0;
      scan_read_s1     <= 1'b0;
      scan_read_s2     <= 1'b0;
      scan_mask_q      <= '0;
      filing_q         <= 1'b0;
      scan_needed_q    <= 1'b0;
    end else begin
      scan_read_s1 <= scan_read;
      scan_read_s2 <= scan_read_s1 && !scan_hit;
      if (scan_read) begin
        scan_row_s1 <= scan_row_q;
      end
      if (scan_read_s1) begin
        scan_row_s2 <= scan_row_s1;
      end
      if (scan_start) begin
        scan_row_q <= '0;
      end else if (scan_hit) begin
        scan_row_q <= scan_row_s2 + 1'b1;
      end else if (scan_read) begin
        scan_row_q <= scan_row_q + 1'b1;
      end
      if (scan_hit) begin
        scan_mask_q      <= scan_match;
        scan_taken_row_q <= scan_row_s2;
      end else if (scan_pop) begin
        scan_mask_q <= scan_mask_q & ~scan_pick;
      end
      if (scan_start) begin
        filing_q <= 1'b1;
      end else if (state_q == MOVE_IDLE) begin
        filing_q <= 1'b0;
      end
      if ((state_q == MOVE_IDLE) && route_move_start) begin
        scan_needed_q <= route_move_scan;
      end else if (route_move_unfiled) begin
        scan_needed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_slots_s2 <= '0;
      scan_lost_s2  <= '0;
    end else if (scan_read_s1) begin
      scan_slots_s2 <= mirror_move_slots;
      scan_lost_s2  <= mirror_move_lost;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_hit) begin
      scan_slots_q <= scan_slots_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Records for the engines
  // ---------------------------------------------------------------------------

  // The stamp pipeline holds its last result, so the finish stays valid
  // until the activation leaves.
  always_comb begin
    move_route_head                 = '0;
    move_route_head.decide.group    = group_q;
    move_route_head.decide.port     = group_q[GROUP_W-1-:PORT_W];
    move_route_head.decide.sub      = child_q.sub;
    move_route_head.decide.cls      = child_q.cls;
    move_route_head.decide.tier     = child_q.tier;
    move_route_head.decide.cfg_bank = bank_q;
    if (state_q == MOVE_ACTIVATE) begin
      move_route_head.kind          = SUB_EV_ACTIVATE;
      move_route_head.decide.length = child_q.length;
      move_route_head.head          = child_q;
      move_route_head.stamps.start  = '0;
      move_route_head.stamps.finish = stamp_finish;
      move_route_head.recip_weight  = config_q.recip_weight;
      move_route_head.quantum       = config_q.quantum;
      move_route_head.quantum_recip = config_q.quantum_recip;
    end else begin
      move_route_head.kind = SUB_EV_RESELECT;
    end
  end

  assign move_route_valid  = (state_q == MOVE_RESELECT) || (state_q == MOVE_ACTIVATE);
  assign move_route_heap   = (state_q == MOVE_ACTIVATE) ? to_heap_q : from_heap_q;
  assign move_route_engine = (state_q == MOVE_ACTIVATE) ? to_engine_q : from_engine_q;

  // A commit during the migration changes neither the bank its rows are read
  // from nor the bank its records name, so a moved child's weight and bank
  // always agree.
  assign move_reconf_rd_en = state_q == MOVE_READ;
  assign move_reconf_bank  = bank_q;
  assign move_reconf_sub   = child_q.sub;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  assign move_busy         = state_q != MOVE_IDLE;
  assign move_group        = group_q;
  assign move_divert       = (state_q != MOVE_IDLE) && (state_q != MOVE_OWED) && !headless_q;
  assign move_carried      = (state_q != MOVE_IDLE) && ((children_q != '0) || headless_q);
  assign move_done         = (state_q == MOVE_CLOSE) && carried_seen_q && !head_missing_q;
  assign move_carried_seen = carried_seen_q;
  assign move_from_heap    = from_heap_q;
  assign move_from_engine  = from_engine_q;
  assign move_to_heap      = to_heap_q;
  assign move_to_engine    = to_engine_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_last_cycles   <= '0;
      move_last_children <= '0;
    end else if (move_done) begin
      move_last_cycles   <= cycles_q;
      move_last_children <= children_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Error record
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_errlog_valid <= 1'b0;
      move_errlog_rec   <= '0;
    end else begin
      move_errlog_valid <= head_missing && !headless;
      if (state_q == MOVE_HEAD) begin
        move_errlog_rec.cause  <= ERR_MIGRATION;
        move_errlog_rec.source <= SRC_RECONF;
        move_errlog_rec.ram    <= RAM_LAST_HEAD;
        move_errlog_rec.index  <= QUEUE_W'(group_q);
      end
    end
  end

endmodule
