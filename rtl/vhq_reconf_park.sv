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
    // parking in the router
    output logic                            park_route_park,
    input  logic                            route_park_taken,
    // activations of parked subscribers, ahead of the class selector's records
    output logic                            park_route_valid,
    input  logic                            park_route_ready,
    output sub_head_t                       park_route_head,
    // class backlog moved from the parked group to the filed one
    output logic                            park_backlog_valid,
    input  logic                            park_backlog_ready,
    output logic         [     GROUP_W-1:0] park_backlog_group,
    output logic         [     CLASS_W-1:0] park_backlog_cls,
    output logic                            park_backlog_up,
    // the other users of the scan ports
    input  logic                            move_busy,
    input  logic                            rebuild_busy,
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
    PARK_LEAVE,
    PARK_JOIN,
    PARK_ACTIVATE
  } park_state_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  park_state_e                                       state_q;
  logic                                              enable_q;
  logic                                              parked_q;
  logic         [SCAN_DELAY_W-1:0]                   delay_q;
  logic                                              scan_allowed;
  logic                                              ports_free;
  head_t                                             child_q;
  logic         [     GROUP_W-1:0]                   parked_group_q;
  sub_cfg_t                                          config_q;
  logic                                              bank_q;
  logic                                              config_pending_q;

  // scan
  logic         [SCAN_COUNT_W-1:0]                   scan_row_q;
  logic         [SCAN_COUNT_W-1:0]                   scan_taken_row_q;
  logic         [SCAN_COUNT_W-1:0]                   scan_row_s1;
  logic         [SCAN_COUNT_W-1:0]                   scan_row_s2;
  logic                                              scan_hit;
  logic                                              scan_read;
  logic                                              scan_read_s1;
  logic                                              scan_read_s2;
  mirror_slot_t [MIRROR_SLOTS-1:0]                   scan_slots_s2;
  logic         [MIRROR_SLOTS-1:0]                   scan_lost_s2;
  logic         [MIRROR_SLOTS-1:0]                   scan_match;
  mirror_slot_t [MIRROR_SLOTS-1:0]                   scan_slots_q;
  logic         [MIRROR_SLOTS-1:0]                   scan_mask_q;
  logic         [MIRROR_SLOTS-1:0]                   scan_pick;
  logic         [             2:0]                   scan_pick_index;
  logic                                              scan_pop;
  logic                                              scan_done;

  // finish stamp
  logic                                              stamp_in_valid;
  logic                                              stamp_valid_s1;
  logic                                              stamp_valid_s2;
  logic                                              stamp_out_valid;
  logic         [ STAMP_PARTS-1:0][STAMP_PART_W-1:0] stamp_part_s1;
  logic         [STAMP_PAIR_W-1:0]                   stamp_low_s2;
  logic         [STAMP_PAIR_W-1:0]                   stamp_high_s2;
  logic         [     STAMP_W-1:0]                   stamp_finish;

  // Fields the activation does not use
  logic                                              unused_fields;
  assign unused_fields = ^{config_q.class_profile, config_q.shaper_profile};

  // ---------------------------------------------------------------------------
  // Enable and parking
  // ---------------------------------------------------------------------------
  // The scan waits SCAN_DELAY cycles after the rise, so the mirror and
  // location writes of the last parked activation have landed before any
  // row is read.

  assign park_route_park = !enable_q;
  assign scan_allowed = enable_q && (delay_q == '0);
  assign ports_free = !move_busy && !rebuild_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      delay_q  <= SCAN_DELAY_W'(SCAN_DELAY);
      parked_q <= 1'b0;
    end else begin
      enable_q <= sched_enable;
      if (!enable_q) begin
        delay_q <= SCAN_DELAY_W'(SCAN_DELAY);
      end else if (delay_q != '0) begin
        delay_q <= delay_q - 1'b1;
      end
      if (route_park_taken) begin
        parked_q <= 1'b1;
      end else if (scan_done) begin
        parked_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // A fall of the enable drops the scan, and the next rise starts it again
  // from row 0. Subscribers filed before the fall stay filed, because their
  // mirror slots now say so.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= PARK_IDLE;
      child_q          <= '0;
      parked_group_q   <= '0;
      config_q         <= '0;
      bank_q           <= 1'b0;
      config_pending_q <= 1'b0;
    end else if (!scan_allowed) begin
      state_q          <= PARK_IDLE;
      config_pending_q <= 1'b0;
    end else begin
      unique case (state_q)
        PARK_IDLE: begin
          if (parked_q) begin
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
            parked_group_q <= scan_slots_q[scan_pick_index].group;
            state_q <= PARK_READ;
          end else if (scan_done) begin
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
          state_q <= PARK_STAMP;
        end
        PARK_STAMP: begin
          if (stamp_out_valid) begin
            state_q <= (parked_group_q == config_q.group) ? PARK_ACTIVATE : PARK_LEAVE;
          end
        end
        PARK_LEAVE: begin
          if (park_backlog_ready) begin
            state_q <= PARK_JOIN;
          end
        end
        PARK_JOIN: begin
          if (park_backlog_ready) begin
            state_q <= PARK_ACTIVATE;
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
  assign park_reconf_rd_en = (state_q == PARK_READ) && scan_allowed && ports_free;
  assign park_reconf_sub = child_q.sub;

  // ---------------------------------------------------------------------------
  // Scan for parked subscribers
  // ---------------------------------------------------------------------------
  // A parked subscriber is filed by the class selector (LOC_STRUCT) and held
  // by no structure in the mirror. Every other subscriber is left alone, so
  // none is filed twice. The mirror answers a cycle after the read and the
  // location table two. A row with subscribers to file stops the scan while
  // they are filed, and the read issued behind it is issued again.

  assign scan_hit = scan_read_s2 && (scan_match != '0);
  assign scan_read = (state_q == PARK_SCAN) && scan_allowed && ports_free &&
      (scan_row_q < SCAN_COUNT_W'(SCAN_ROWS)) && (scan_mask_q == '0) && !scan_hit;

  assign park_loc_rd_valid = scan_read;
  assign park_loc_rd_row = SCAN_ROW_W'(scan_row_q);
  assign park_mirror_rd_en = scan_read;
  assign park_mirror_row = MIRROR_ROW_W'(scan_row_q);

  always_comb begin
    for (int slot = 0; slot < MIRROR_SLOTS; slot++) begin
      scan_match[slot] = !scan_lost_s2[slot] && !scan_slots_s2[slot].member &&
          (loc_park_rd_data[slot] == LOC_STRUCT) &&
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
    end else if (!scan_allowed || (state_q == PARK_IDLE)) begin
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
      scan_slots_s2 <= '0;
      scan_lost_s2  <= '0;
    end else if (scan_read_s1) begin
      scan_slots_s2 <= mirror_park_slots;
      scan_lost_s2  <= mirror_park_lost;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_hit) begin
      scan_slots_q <= scan_slots_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Finish stamp
  // ---------------------------------------------------------------------------
  // Four 14x6 partial products, their pairs and the scaled sum, one stage
  // each, from the registered row.

  assign stamp_in_valid = (state_q == PARK_MULTIPLY) && scan_allowed;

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

  assign park_route_valid = (state_q == PARK_ACTIVATE) && scan_allowed;

  // ---------------------------------------------------------------------------
  // Class backlog
  // ---------------------------------------------------------------------------
  // The class selector counted the head's class in the group of the parked
  // activation. The count is moved to the filed group before the activation
  // leaves, so it is in place before the subscriber can be served there.

  assign park_backlog_valid = ((state_q == PARK_LEAVE) || (state_q == PARK_JOIN)) && scan_allowed;
  assign park_backlog_group = (state_q == PARK_LEAVE) ? parked_group_q : config_q.group;
  assign park_backlog_cls   = child_q.cls;
  assign park_backlog_up    = state_q == PARK_JOIN;

endmodule
