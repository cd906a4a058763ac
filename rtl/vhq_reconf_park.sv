// =============================================================================
// vhq_reconf_park.sv
// Activations parked while scheduling is off
// =============================================================================

module vhq_reconf_park
  import vhq_pkg::*;
  import vhq_integ_rebuild_pkg::mirror_slot_t;
  import vhq_integ_rebuild_pkg::mirror_rows;
  import vhq_integ_rebuild_pkg::MIRROR_SLOTS;
#(
    parameter  int unsigned NUM_SUBS     = 2048,
    localparam int unsigned SCAN_ROW_W   = SUB_W - 3,
    localparam int unsigned MIRROR_ROW_W = $clog2(mirror_rows(NUM_SUBS))
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            sched_enable,
    input  logic                            active_bank,
    output logic                            park_init_done,
    // decisions wait until every parked subscriber is filed
    output logic                            park_port_hold,
    // parking in the router
    output logic                            park_route_park,
    input  logic                            route_park_taken,
    // activations of parked subscribers, ahead of the class selector's records
    output logic                            park_route_valid,
    input  logic                            park_route_ready,
    output sub_head_t                       park_route_head,
    // class backlog changes of the class selector, and those of the scan
    input  logic                            csel_backlog_valid,
    input  logic         [       SUB_W-1:0] csel_backlog_sub,
    input  logic         [     CLASS_W-1:0] csel_backlog_cls,
    input  logic                            csel_backlog_up,
    output logic                            park_backlog_drop,
    output logic                            park_backlog_valid,
    output logic         [     GROUP_W-1:0] park_backlog_group,
    output logic         [     CLASS_W-1:0] park_backlog_cls,
    output logic                            park_backlog_up,
    // reads of the scan ports by the migration and the rebuild this cycle
    input  logic                            other_mirror_rd_en,
    input  logic                            other_reconf_rd_en,
    // subscriber table
    output logic                            park_reconf_rd_en,
    output logic         [       SUB_W-1:0] park_reconf_sub,
    input  logic                            reconf_park_grant,
    input  logic                            reconf_park_valid,
    input  sub_cfg_t                        reconf_park_subcfg,
    // scan of the location table and the head-length mirror
    output logic                            park_loc_rd_valid,
    output logic         [  SCAN_ROW_W-1:0] park_loc_rd_row,
    input  sub_loc_e     [LOC_ROW_SUBS-1:0] loc_park_rd_data,
    output logic                            park_mirror_rd_en,
    output logic         [MIRROR_ROW_W-1:0] park_mirror_row,
    input  mirror_slot_t [MIRROR_SLOTS-1:0] mirror_park_slots,
    input  logic         [MIRROR_SLOTS-1:0] mirror_park_lost
);

  localparam int unsigned SCAN_ROWS = (NUM_SUBS + MIRROR_SLOTS - 1) / MIRROR_SLOTS;
  localparam int unsigned SCAN_COUNT_W = $clog2(SCAN_ROWS + 1);
  localparam int unsigned MASK_ROWS = mirror_rows(NUM_SUBS);
  localparam int unsigned MASK_W = MIRROR_SLOTS * CLASSES;
  localparam int unsigned SCAN_DELAY = 16;
  localparam int unsigned SCAN_DELAY_W = $clog2(SCAN_DELAY + 1);
  localparam int unsigned STAMP_PARTS = 4;
  localparam int unsigned STAMP_SLICE_W = RECIP_W / STAMP_PARTS;
  localparam int unsigned STAMP_PART_W = LEN_W + STAMP_SLICE_W;
  localparam int unsigned STAMP_PAIR_W = STAMP_PART_W + STAMP_SLICE_W;

  typedef enum logic [3:0] {
    PARK_IDLE,
    PARK_SCAN,
    PARK_READ,
    PARK_CONFIG,
    PARK_MULTIPLY,
    PARK_STAMP,
    PARK_COUNT,
    PARK_ACTIVATE
  } park_state_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  park_state_e                                                     state_q;
  logic                                                            enable_q;
  logic                                                            pending_q;
  logic                       [SCAN_DELAY_W-1:0]                   delay_q;
  logic                                                            scan_allowed;
  head_t                                                           child_q;
  logic                                                            child_parked_q;
  logic                       [     GROUP_W-1:0]                   child_group_q;
  logic                       [     CLASSES-1:0]                   child_classes_q;
  logic                                                            leave_q;
  logic                       [     GROUP_W-1:0]                   target_group;
  sub_cfg_t                                                        config_q;
  logic                                                            bank_q;
  logic                                                            config_pending_q;

  // classes held back from the counts while parking
  logic                                                            hold_event;
  logic                                                            mask_rd_en;
  logic                       [  SCAN_ROW_W-1:0]                   mask_rd_row;
  logic                       [      MASK_W-1:0]                   mask_rd_data;
  logic                                                            mask_wr_en;
  logic                       [  SCAN_ROW_W-1:0]                   mask_wr_row;
  logic                       [      MASK_W-1:0]                   mask_wr_data;
  logic                                                            hold_s1_q;
  logic                       [  SCAN_ROW_W-1:0]                   hold_row_s1_q;
  logic                       [      MASK_W-1:0]                   hold_bit_s1_q;
  logic                                                            hold_s2_q;
  logic                       [  SCAN_ROW_W-1:0]                   hold_row_s2_q;
  logic                       [      MASK_W-1:0]                   hold_row_data_s2_q;
  logic                                                            last_wr_q;
  logic                       [  SCAN_ROW_W-1:0]                   last_wr_row_q;
  logic                       [      MASK_W-1:0]                   last_wr_data_q;
  logic                       [      MASK_W-1:0]                   hold_merged;
  logic                                                            unused_mask;
  logic                                                            mask_rd_corrected;
  logic                                                            mask_rd_lost;
  vhq_ram_pkg::scrub_report_t                                      mask_scrub;

  // scan
  logic                       [SCAN_COUNT_W-1:0]                   scan_row_q;
  logic                       [SCAN_COUNT_W-1:0]                   scan_taken_row_q;
  logic                       [SCAN_COUNT_W-1:0]                   scan_row_s1;
  logic                       [SCAN_COUNT_W-1:0]                   scan_row_s2;
  logic                                                            scan_hit;
  logic                                                            scan_read;
  logic                                                            scan_read_s1;
  logic                                                            scan_read_s2;
  mirror_slot_t               [MIRROR_SLOTS-1:0]                   scan_slots_s2;
  logic                       [MIRROR_SLOTS-1:0]                   scan_lost_s2;
  logic                       [      MASK_W-1:0]                   scan_classes_s2;
  logic                       [MIRROR_SLOTS-1:0]                   scan_parked;
  logic                       [MIRROR_SLOTS-1:0]                   scan_match;
  mirror_slot_t               [MIRROR_SLOTS-1:0]                   scan_slots_q;
  logic                       [      MASK_W-1:0]                   scan_classes_q;
  logic                       [MIRROR_SLOTS-1:0]                   scan_parked_q;
  logic                       [MIRROR_SLOTS-1:0]                   scan_mask_q;
  logic                       [MIRROR_SLOTS-1:0]                   scan_pick;
  logic                       [             2:0]                   scan_pick_index;
  logic                       [     CLASSES-1:0]                   pick_classes;
  logic                                                            scan_pop;
  logic                                                            scan_done;

  // class backlog changes of the scan
  logic                       [     CLASSES-1:0]                   count_pick;
  logic                       [     CLASS_W-1:0]                   count_pick_class;
  logic                                                            count_step;
  logic                                                            count_done;

  // finish stamp
  logic                                                            stamp_in_valid;
  logic                                                            stamp_valid_s1;
  logic                                                            stamp_valid_s2;
  logic                                                            stamp_out_valid;
  logic                       [ STAMP_PARTS-1:0][STAMP_PART_W-1:0] stamp_part_s1;
  logic                       [STAMP_PAIR_W-1:0]                   stamp_low_s2;
  logic                       [STAMP_PAIR_W-1:0]                   stamp_high_s2;
  logic                       [     STAMP_W-1:0]                   stamp_finish;

  // Fields the activation does not use
  logic                                                            unused_fields;
  assign unused_fields = ^{config_q.class_profile, config_q.shaper_profile};

  // ---------------------------------------------------------------------------
  // Enable and parking
  // ---------------------------------------------------------------------------
  // The scan waits SCAN_DELAY cycles after the rise, so the mirror, location
  // and mask writes of the last parked activation have landed before any row
  // is read. Decisions wait until the scan has filed every parked subscriber
  // and given back every class held from the counts, so no fall of a count
  // can come before its rise.

  assign park_route_park = !enable_q && (state_q != PARK_ACTIVATE);
  assign scan_allowed = enable_q && (delay_q == '0);
  assign park_port_hold = pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q  <= 1'b0;
      delay_q   <= SCAN_DELAY_W'(SCAN_DELAY);
      pending_q <= 1'b0;
    end else begin
      enable_q <= sched_enable;
      if (!enable_q) begin
        delay_q <= SCAN_DELAY_W'(SCAN_DELAY);
      end else if (delay_q != '0) begin
        delay_q <= delay_q - 1'b1;
      end
      if (route_park_taken || hold_event) begin
        pending_q <= 1'b1;
      end else if (scan_done) begin
        pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Classes held from the counts
  // ---------------------------------------------------------------------------
  // While parking, every rise of a class count is held back and set in a
  // mask of eight classes per subscriber, eight subscribers a row. The scan
  // gives each back in the group that will serve the subscriber. A row is
  // read, merged with the two writes still on their way and written two
  // cycles after its event, because the RAM shows a write only to later
  // reads.

  assign hold_event = csel_backlog_valid && csel_backlog_up && !enable_q && (state_q == PARK_IDLE);
  assign park_backlog_drop = hold_event;

  assign mask_rd_en = hold_event || scan_read;
  assign mask_rd_row = hold_event ? SCAN_ROW_W'(csel_backlog_sub >> 3) : SCAN_ROW_W'(scan_row_q);

  always_comb begin
    hold_merged = mask_rd_data;
    if (hold_s2_q && (hold_row_s2_q == hold_row_s1_q)) begin
      hold_merged = hold_merged | hold_row_data_s2_q;
    end
    if (last_wr_q && (last_wr_row_q == hold_row_s1_q)) begin
      hold_merged = hold_merged | last_wr_data_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_s1_q          <= 1'b0;
      hold_row_s1_q      <= '0;
      hold_bit_s1_q      <= '0;
      hold_s2_q          <= 1'b0;
      hold_row_s2_q      <= '0;
      hold_row_data_s2_q <= '0;
      last_wr_q          <= 1'b0;
      last_wr_row_q      <= '0;
      last_wr_data_q     <= '0;
    end else begin
      hold_s1_q <= hold_event;
      if (hold_event) begin
        hold_row_s1_q <= SCAN_ROW_W'(csel_backlog_sub >> 3);
        hold_bit_s1_q <= MASK_W'(1) << (int'(csel_backlog_sub[2:0]) * CLASSES +
                                         int'(csel_backlog_cls));
      end
      hold_s2_q <= hold_s1_q;
      if (hold_s1_q) begin
        hold_row_s2_q      <= hold_row_s1_q;
        hold_row_data_s2_q <= hold_merged | hold_bit_s1_q;
      end
      last_wr_q <= mask_wr_en;
      if (mask_wr_en) begin
        last_wr_row_q  <= mask_wr_row;
        last_wr_data_q <= mask_wr_data;
      end
    end
  end

  // A row hit by the scan is cleared at once, because the scan holds its
  // classes until every subscriber of the row is done
  assign mask_wr_en   = hold_s2_q || scan_hit;
  assign mask_wr_row  = hold_s2_q ? hold_row_s2_q : SCAN_ROW_W'(scan_row_s2);
  assign mask_wr_data = hold_s2_q ? hold_row_data_s2_q : '0;

  vhq_ram_1r1w #(
      .DEPTH(MASK_ROWS),
      .WIDTH(MASK_W)
  ) u_mask (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (mask_rd_en),
      .rd_addr         (mask_rd_row),
      .rd_data         (mask_rd_data),
      .rd_corrected    (mask_rd_corrected),
      .rd_uncorrectable(mask_rd_lost),
      .wr_en           (mask_wr_en),
      .wr_addr         (mask_wr_row),
      .wr_data         (mask_wr_data),
      .init_done       (park_init_done),
      .scrub_report    (mask_scrub)
  );

  // A lost mask row is read as it comes, and the RAM repairs a corrected one
  assign unused_mask = ^{mask_scrub, mask_rd_corrected, mask_rd_lost};

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // A row once hit is finished even if the enable falls, and the router does
  // not park the scan's own activation. The next rise starts the scan again
  // from row 0.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= PARK_IDLE;
      child_q          <= '0;
      child_parked_q   <= 1'b0;
      child_group_q    <= '0;
      child_classes_q  <= '0;
      leave_q          <= 1'b0;
      config_q         <= '0;
      bank_q           <= 1'b0;
      config_pending_q <= 1'b0;
    end else begin
      unique case (state_q)
        PARK_IDLE: begin
          if (scan_allowed && pending_q) begin
            state_q <= PARK_SCAN;
          end
        end
        PARK_SCAN: begin
          if (scan_pop) begin
            child_q.valid <= 1'b1;
            child_q.sub <= SUB_W'((int'(scan_taken_row_q) * MIRROR_SLOTS) + int'(scan_pick_index));
            child_q.cls <= scan_slots_q[scan_pick_index].cls;
            child_q.length <= scan_slots_q[scan_pick_index].length;
            child_q.tier <= scan_slots_q[scan_pick_index].tier;
            child_parked_q <= scan_parked_q[scan_pick_index];
            child_group_q <= scan_slots_q[scan_pick_index].group;
            child_classes_q <= pick_classes;
            leave_q <= 1'b0;
            state_q <= scan_parked_q[scan_pick_index] ? PARK_READ : PARK_COUNT;
          end else if (scan_done || (!scan_allowed && !scan_read_s1 && !scan_read_s2)) begin
            state_q <= PARK_IDLE;
          end
        end
        PARK_READ: begin
          if (park_reconf_rd_en && reconf_park_grant) begin
            bank_q           <= active_bank;
            config_pending_q <= 1'b1;
            state_q          <= PARK_CONFIG;
          end
        end
        PARK_CONFIG: begin
          if (reconf_park_valid && config_pending_q) begin
            config_q         <= reconf_park_subcfg;
            config_pending_q <= 1'b0;
            state_q          <= PARK_MULTIPLY;
          end
        end
        PARK_MULTIPLY: begin
          // The head's class was counted in the parked group when its rise
          // came before parking began, so it moves to the filed group
          if (!child_classes_q[child_q.cls] && (child_group_q != config_q.group)) begin
            leave_q         <= 1'b1;
            child_classes_q <= child_classes_q | (CLASSES'(1) << child_q.cls);
          end
          state_q <= PARK_STAMP;
        end
        PARK_STAMP: begin
          if (stamp_out_valid) begin
            state_q <= PARK_COUNT;
          end
        end
        PARK_COUNT: begin
          if (count_step && leave_q) begin
            leave_q <= 1'b0;
          end else if (count_step) begin
            child_classes_q <= child_classes_q & ~count_pick;
          end
          if (count_done) begin
            state_q <= child_parked_q ? PARK_ACTIVATE : PARK_SCAN;
          end
        end
        PARK_ACTIVATE: begin
          if (park_route_ready) begin
            state_q <= PARK_SCAN;
          end
        end
        default: state_q <= PARK_IDLE;
      endcase
    end
  end

  // The subscriber row is read from the bank active at the read, and the
  // activation names that bank
  assign park_reconf_rd_en = (state_q == PARK_READ) && !other_reconf_rd_en;
  assign park_reconf_sub = child_q.sub;

  // ---------------------------------------------------------------------------
  // Scan
  // ---------------------------------------------------------------------------
  // A parked subscriber is filed by the class selector (LOC_STRUCT) and held
  // by no structure in the mirror. Every other subscriber is left where it
  // is, so none is filed twice, and only the classes held from its counts
  // are given back to the group its mirror slot names. The mirror and the
  // mask answer a cycle after the read and the location table two. A row
  // with subscribers to visit stops the scan while they are done, and the
  // read issued behind it is issued again.

  assign scan_hit = scan_read_s2 && (scan_match != '0);
  assign scan_read = (state_q == PARK_SCAN) && scan_allowed && !other_mirror_rd_en &&
      (scan_row_q < SCAN_COUNT_W'(SCAN_ROWS)) && (scan_mask_q == '0) && !scan_hit;

  assign park_loc_rd_valid = scan_read;
  assign park_loc_rd_row = SCAN_ROW_W'(scan_row_q);
  assign park_mirror_rd_en = scan_read;
  assign park_mirror_row = MIRROR_ROW_W'(scan_row_q);

  always_comb begin
    for (int slot = 0; slot < MIRROR_SLOTS; slot++) begin
      scan_parked[slot] = !scan_lost_s2[slot] && !scan_slots_s2[slot].member &&
          (loc_park_rd_data[slot] == LOC_STRUCT);
      scan_match[slot] = (scan_parked[slot] ||
          (!scan_lost_s2[slot] && (scan_classes_s2[slot*CLASSES+:CLASSES] != '0))) &&
          ((32'(scan_row_s2) * MIRROR_SLOTS + slot) < NUM_SUBS);
    end
  end

  assign scan_pick = scan_mask_q & (~scan_mask_q + 1'b1);
  assign scan_pop  = (state_q == PARK_SCAN) && (scan_mask_q != '0);

  always_comb begin
    scan_pick_index = '0;
    for (int slot = 0; slot < MIRROR_SLOTS; slot++) begin
      if (scan_pick[slot]) begin
        scan_pick_index = 3'(slot);
      end
    end
  end

  assign pick_classes = scan_classes_q[int'(scan_pick_index)*CLASSES+:CLASSES];

  assign scan_done = scan_allowed && (state_q == PARK_SCAN) &&
      (scan_row_q >= SCAN_COUNT_W'(SCAN_ROWS)) && !scan_read_s1 && !scan_read_s2 &&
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
    end else if (state_q == PARK_IDLE) begin
      scan_row_q   <= '0;
      scan_read_s1 <= 1'b0;
      scan_read_s2 <= 1'b0;
      scan_mask_q  <= '0;
    end else begin
      scan_read_s1 <= scan_read;
      scan_read_s2 <= scan_read_s1 && !scan_hit;
      if (scan_read) begin
        scan_row_s1 <= scan_row_q;
      end
      if (scan_read_s1) begin
        scan_row_s2 <= scan_row_s1;
      end
      if (scan_hit) begin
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
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_slots_s2   <= '0;
      scan_lost_s2    <= '0;
      scan_classes_s2 <= '0;
    end else if (scan_read_s1) begin
      scan_slots_s2   <= mirror_park_slots;
      scan_lost_s2    <= mirror_park_lost;
      scan_classes_s2 <= mask_rd_data;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_hit) begin
      scan_slots_q   <= scan_slots_s2;
      scan_classes_q <= scan_classes_s2;
      scan_parked_q  <= scan_parked;
    end
  end

  // ---------------------------------------------------------------------------
  // Finish stamp
  // ---------------------------------------------------------------------------
  // Four 14x6 partial products, their pairs and the scaled sum, one stage
  // each, from the registered row.

  assign stamp_in_valid = state_q == PARK_MULTIPLY;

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

  always_ff @(posedge clk) begin
    if (stamp_in_valid) begin
      for (int part = 0; part < STAMP_PARTS; part++) begin
        stamp_part_s1[part] <= STAMP_PART_W'(child_q.length) *
            STAMP_PART_W'(config_q.recip_weight[part*STAMP_SLICE_W+:STAMP_SLICE_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stamp_valid_s1) begin
      stamp_low_s2  <= STAMP_PAIR_W'(stamp_part_s1[0]) +
          (STAMP_PAIR_W'(stamp_part_s1[1]) << STAMP_SLICE_W);
      stamp_high_s2 <= STAMP_PAIR_W'(stamp_part_s1[2]) +
          (STAMP_PAIR_W'(stamp_part_s1[3]) << STAMP_SLICE_W);
    end
  end

  always_ff @(posedge clk) begin
    if (stamp_valid_s2) begin
      stamp_finish <= STAMP_W'(stamp_low_s2 >> RECIP_FRAC_W) +
          (STAMP_W'(stamp_high_s2) << (2 * STAMP_SLICE_W - RECIP_FRAC_W));
    end
  end

  // ---------------------------------------------------------------------------
  // Class backlog
  // ---------------------------------------------------------------------------
  // One change a cycle, in cycles the class selector leaves free: the fall of
  // a moved head's class first, then one rise per held class, all before the
  // activation leaves.

  assign target_group = child_parked_q ? config_q.group : child_group_q;
  assign count_pick   = child_classes_q & (~child_classes_q + 1'b1);
  assign count_done   = !leave_q && (child_classes_q == '0);
  assign count_step   = park_backlog_valid && !csel_backlog_valid;

  always_comb begin
    count_pick_class = '0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (count_pick[cls]) begin
        count_pick_class = CLASS_W'(cls);
      end
    end
  end

  assign park_backlog_valid = (state_q == PARK_COUNT) && !count_done;
  assign park_backlog_group = leave_q ? child_group_q : target_group;
  assign park_backlog_cls   = leave_q ? child_q.cls : count_pick_class;
  assign park_backlog_up    = !leave_q;

  // ---------------------------------------------------------------------------
  // Activation
  // ---------------------------------------------------------------------------
  // The record enters the router as a class selector activation of the
  // group in the subscriber's row, so it is counted, routed by the group's
  // mode and written to the mirror and the location table as any other.

  always_comb begin
    park_route_head                 = '0;
    park_route_head.kind            = SUB_EV_ACTIVATE;
    park_route_head.decide.group    = config_q.group;
    park_route_head.decide.port     = config_q.group[GROUP_W-1-:PORT_W];
    park_route_head.decide.sub      = child_q.sub;
    park_route_head.decide.cls      = child_q.cls;
    park_route_head.decide.length   = child_q.length;
    park_route_head.decide.tier     = child_q.tier;
    park_route_head.decide.cfg_bank = bank_q;
    park_route_head.head            = child_q;
    park_route_head.stamps.start    = '0;
    park_route_head.stamps.finish   = stamp_finish;
    park_route_head.recip_weight    = config_q.recip_weight;
    park_route_head.quantum         = config_q.quantum;
    park_route_head.quantum_recip   = config_q.quantum_recip;
  end

  assign park_route_valid = state_q == PARK_ACTIVATE;

endmodule
