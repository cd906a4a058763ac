// =============================================================================
// vhq_integ_rebuild.sv
// Quarantine and rebuild sequencer for damaged groups
// =============================================================================

module vhq_integ_rebuild
  import vhq_pkg::*;
  import vhq_integ_rebuild_pkg::*;
#(
    parameter  int unsigned NUM_SUBS      = 2048,
    parameter  int unsigned NUM_GROUPS    = 256,
    parameter  int unsigned NUM_HEAPS     = 8,
    localparam int unsigned ROWS          = mirror_rows(NUM_SUBS),
    localparam int unsigned ROW_W         = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic active_bank,
    output logic rebuild_init_done,
    // registers
    input unit_reg_req_t csr_unit_reg,
    output unit_reg_rsp_t rebuild_csr_reg,
    // records entering the error log
    input logic [ERR_SOURCES-1:0] err_valid,
    input err_rec_t [ERR_SOURCES-1:0] err_rec,
    // own records, in cycles the integrity unit leaves free
    input logic integ_errlog_valid,
    output logic rebuild_errlog_valid,
    output err_rec_t rebuild_errlog_rec,
    // engine of each group and group of each heap engine
    input logic [NUM_GROUPS-1:0] route_heap_mode,
    input logic [NUM_GROUPS-1:0][HEAP_W-1:0] route_heap_engine,
    input logic [NUM_HEAPS-1:0] reconf_heap_bind_valid,
    input logic [NUM_HEAPS-1:0][GROUP_W-1:0] reconf_heap_bind_group,
    // port stage
    output logic [NUM_GROUPS-1:0] rebuild_port_quarantine,
    // router and merge, taken over from the migration unit while busy
    input logic move_busy,
    input logic route_move_start,
    input logic route_hold_empty,
    input logic route_move_owed_none,
    output logic rebuild_busy,
    output logic [GROUP_W-1:0] rebuild_group,
    output logic rebuild_divert,
    output logic rebuild_heap,
    output logic [HEAP_W-1:0] rebuild_engine,
    output logic rebuild_route_valid,
    input logic rebuild_route_ready,
    output sub_head_t rebuild_route_head,
    input logic merge_move_valid,
    input group_head_t merge_move_head,
    input logic merge_route_taken,
    input group_head_t merge_route_head,
    // class selector records taken by the router
    input logic csel_rebuild_valid,
    input sub_head_t csel_rebuild_head,
    // subscriber table
    output logic rebuild_reconf_rd_en,
    output logic [SUB_W-1:0] rebuild_reconf_sub,
    input logic reconf_rebuild_grant,
    input logic reconf_rebuild_valid,
    input sub_cfg_t reconf_rebuild_subcfg,
    // head-length mirror
    output logic rebuild_mirror_rd_en,
    output logic [ROW_W-1:0] rebuild_mirror_row,
    input mirror_slot_t [MIRROR_SLOTS-1:0] mirror_rebuild_slots,
    input logic [MIRROR_SLOTS-1:0] mirror_rebuild_lost,
    // DWRR engine
    output logic rebuild_dwrr_flush_valid,
    output logic [GROUP_W-1:0] rebuild_dwrr_flush_group,
    input logic dwrr_rebuild_flush_done,
    output logic rebuild_dwrr_owner_valid,
    output logic [vhq_dwrr_pkg::BLOCK_W-1:0] rebuild_dwrr_owner_block,
    input logic dwrr_rebuild_owner_valid,
    input logic [vhq_dwrr_pkg::OWNER_W-1:0] dwrr_rebuild_owner,
    input logic dwrr_rebuild_owner_lost,
    input logic [NUM_SUBS+vhq_dwrr_pkg::BLOCK_SPARE-1:0] dwrr_rebuild_block_used,
    // heap engines
    output logic [NUM_HEAPS-1:0] rebuild_heap_flush,
    input logic [NUM_HEAPS-1:0] heap_reconf_clearing,
    // background scrub of the last-head and last-record RAMs
    output vhq_ram_pkg::scrub_report_t rebuild_loc_scrub,
    output vhq_ram_pkg::scrub_report_t rebuild_loc_owed_scrub,
    // refiles of groups that held a subscriber a commit moved
    input logic reconf_rebuild_refile_valid,
    input logic [GROUP_W-1:0] reconf_rebuild_refile_group,
    output logic rebuild_reconf_refile_busy,
    // port stage entry of the group, and its head withdrawn
    input logic port_rebuild_group_busy,
    input logic port_rebuild_group_head,
    output logic rebuild_port_withdraw_valid,
    output logic [GROUP_W-1:0] rebuild_port_withdraw_group,
    // merge and router counts
    output logic rebuild_merge_divert,
    output logic rebuild_hold_off,
    output logic rebuild_route_reports,
    output logic rebuild_route_leave,
    // moved subscribers, activated in their new groups through the router
    output logic rebuild_handoff_valid,
    input logic rebuild_handoff_ready,
    output sub_head_t rebuild_handoff_head,
    // class backlog of a moved subscriber, charged to its new group first
    output logic rebuild_charge_valid,
    input logic charge_rebuild_ready,
    output logic [SUB_W-1:0] rebuild_charge_sub,
    output logic [GROUP_W-1:0] rebuild_charge_group,
    input logic charge_rebuild_busy
);

  localparam logic [3:0] DWRR_RAM_LINK = 4'd4;
  localparam logic [3:0] DWRR_RAM_OWNER = 4'd5;
  localparam logic [3:0] DWRR_RAM_GROUP = 4'd7;
  localparam logic [3:0] HEAP_RAM_LAST = 4'd5;
  localparam int unsigned ANSWER_TIMEOUT = 1024;
  localparam int unsigned ANSWER_WAIT_W = $clog2(ANSWER_TIMEOUT + 1);
  localparam int unsigned OWED_TIMEOUT = 1024;
  localparam int unsigned OWED_WAIT_W = $clog2(OWED_TIMEOUT + 1);
  localparam int unsigned FEED_DEPTH = 4;
  localparam int unsigned FEED_W = $clog2(FEED_DEPTH + 1);
  localparam int unsigned REQUEST_OWNER = ERR_SOURCES;
  localparam int unsigned REQUEST_SOFTWARE = ERR_SOURCES + 1;
  localparam int unsigned REQUEST_SLOTS = ERR_SOURCES + 2;

  typedef enum logic [3:0] {
    REBUILD_IDLE,
    REBUILD_OWED,
    REBUILD_LOOKUP,
    REBUILD_HEAD,
    REBUILD_FLUSH,
    REBUILD_CLEARING,
    REBUILD_INSERT,
    REBUILD_ANSWER,
    REBUILD_REPLAY,
    REBUILD_CLOSE
  } rebuild_state_e;

  typedef struct packed {
    logic                 carried;
    logic [GROUP_W-1:0]   group;
    head_t                head;
    logic [RECIP_W-1:0]   recip_weight;
    logic [QUANTUM_W-1:0] quantum;
    logic [QRECIP_W-1:0]  quantum_recip;
  } feed_payload_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  rebuild_state_e                                                state_q;
  logic           [        GROUP_INDEX_W-1:0]                    group_q;
  logic                                                          heap_q;
  logic           [               HEAP_W-1:0]                    engine_q;
  head_t                                                         carried_q;
  logic                                                          answer_seen_q;
  logic           [        ANSWER_WAIT_W-1:0]                    answer_wait_q;
  logic           [     REBUILD_CYCLES_W-1:0]                    cycles_q;
  logic           [           CHILDREN_W-1:0]                    children_q;

  // registers
  logic                                                          enable_q;
  logic                                                          watchdog_q;
  logic           [        GROUP_INDEX_W-1:0]                    last_group_q;
  logic                                                          last_headless_q;
  logic                                                          last_seen_q;
  logic           [     REBUILD_CYCLES_W-1:0]                    last_cycles_q;
  logic           [      REBUILD_COUNT_W-1:0]                    count_q;
  logic           [           CHILDREN_W-1:0]                    last_children_q;

  // requests
  logic           [           NUM_GROUPS-1:0]                    pending_q;
  logic           [           NUM_GROUPS-1:0]                    request_set;
  logic           [        REQUEST_SLOTS-1:0]                    request_in_valid;
  logic           [        REQUEST_SLOTS-1:0][GROUP_INDEX_W-1:0] request_in_group;
  logic                                                          request_in_dwrr;
  logic           [        REQUEST_SLOTS-1:0]                    request_valid_q;
  logic           [        REQUEST_SLOTS-1:0][GROUP_INDEX_W-1:0] request_group_q;
  logic                                                          request_dwrr_q;
  logic                                                          lookup_valid;
  logic           [vhq_dwrr_pkg::BLOCK_W-1:0]                    lookup_block;
  logic                                                          lookup_valid_q;
  logic           [vhq_dwrr_pkg::BLOCK_W-1:0]                    lookup_block_q;
  logic                                                          pick_valid;
  logic           [        GROUP_INDEX_W-1:0]                    pick_group;
  logic                                                          pick_valid_q;
  logic           [        GROUP_INDEX_W-1:0]                    pick_group_q;
  logic                                                          start;

  // last head taken by the port stage
  logic                                                          last_wr_en;
  logic                                                          last_merge_wr;
  logic                                                          last_rd_en;
  head_t                                                         last_rd_head;
  logic                                                          last_rd_corrected;
  logic                                                          last_rd_lost;
  logic                                                          last_init_done;

  // scan
  logic                                                          scan_active_q;
  logic           [                  ROW_W:0]                    scan_row_q;
  logic                                                          scan_read_q;
  logic           [                  ROW_W:0]                    scan_taken_row_q;
  logic           [         MIRROR_SLOTS-1:0]                    scan_mask_q;
  mirror_slot_t   [         MIRROR_SLOTS-1:0]                    scan_slots_q;
  logic           [         MIRROR_SLOTS-1:0]                    scan_match;
  logic           [         MIRROR_SLOTS-1:0]                    scan_lost;
  logic           [         MIRROR_SLOTS-1:0]                    scan_pick;
  logic           [                      2:0]                    scan_pick_index;
  logic                                                          scan_pop;
  logic                                                          scan_done;

  // candidate, subscriber row read, stamp and feed queue
  logic                                                          candidate_valid_q;
  logic                                                          candidate_carried_q;
  logic                                                          read_carried_q;
  head_t                                                         candidate_q;
  logic                                                          candidate_read;
  logic                                                          read_wait_q;
  head_t                                                         read_head_q;
  logic                                                          subcfg_valid_q;
  logic                                                          subcfg_carried_q;
  head_t                                                         subcfg_head_q;
  sub_cfg_t                                                      subcfg_q;
  logic           [               FEED_W-1:0]                    inflight_q;
  feed_payload_t                                                 stamp_in_payload;
  logic                                                          stamp_out_valid;
  logic           [              STAMP_W-1:0]                    stamp_start;
  logic           [              STAMP_W-1:0]                    stamp_finish;
  feed_payload_t                                                 stamp_out_payload;
  logic           [               FEED_W-1:0]                    feed_count_q;
  sub_head_t                                                     feed_push_head;
  logic                                                          feed_pop;
  logic                                                          feed_valid;
  sub_head_t                                                     feed_head;
  logic                                                          feed_head_reports;
  logic                                                          feed_idle;

  // refiles and moved subscribers
  logic           [           NUM_GROUPS-1:0]                    refile_q;
  logic           [           NUM_GROUPS-1:0]                    refile_set;
  logic                                                          fault_q;
  logic                                                          refile_pass_q;
  logic                                                          withdraw_q;
  logic                                                          withdraw_now;
  logic                                                          member_sent_q;
  logic                                                          last_clear_q;
  logic                                                          owed_settled;
  logic                                                          moved;
  logic                                                          carried_elsewhere;
  logic           [               FEED_W-1:0]                    handoff_count;
  logic                                                          handoff_ready;
  logic                                                          handoff_pop;
  logic                                                          charged_q;
  sub_head_t                                                     handoff_push_head;
  logic                                                          feed_reports;

  // records
  logic                                                          record_valid_q;
  err_rec_t                                                      record_q;
  logic                                                          record_mirror;
  logic                                                          record_last_head;
  logic                                                          record_owed;

  // lost record
  logic                                                          owed_lost_q;
  logic           [          OWED_WAIT_W-1:0]                    owed_wait_q;
  logic                                                          owed_timeout;
  logic                                                          owed_wr_en;
  logic                                                          owed_write_q;
  sub_head_t                                                     owed_write_head_q;
  logic                                                          owed_forward_q;
  sub_head_t                                                     owed_forward_head_q;
  sub_head_t                                                     owed_ram_head;
  logic                                                          owed_ram_lost;
  sub_head_t                                                     owed_rd_head;
  logic                                                          owed_rd_corrected;
  logic                                                          owed_rd_lost;
  logic                                                          owed_init_done;
  logic                                                          replay_valid_q;
  sub_head_t                                                     replay_q;
  logic                                                          replay_offer;
  logic           [           NUM_GROUPS-1:0]                    owed_open_q;
  logic           [           NUM_GROUPS-1:0]                    owed_reselect_q;

  logic                                                          engine_clearing;
  logic                                                          unused_inputs;
  assign unused_inputs = ^{last_rd_corrected, stamp_start, dwrr_rebuild_owner[0], merge_move_head.cfg_bank,
                           owed_rd_corrected, merge_move_head.head, merge_route_head.cfg_bank,
                           subcfg_q.class_profile, subcfg_q.shaper_profile,
                           reconf_rebuild_refile_group};

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // An uncorrectable row of a group structure names its group directly (the
  // DWRR group RAM and every heap RAM) or through the owner of its block (the
  // DWRR banks and link RAM) while the block is in use. Reports that arrive while the group is being
  // rebuilt, up to the end of its flush, are the same fault and are dropped.
  // A refile pass mends no fault, so a report during a refile stays pending,
  // and one in the cycle a refile starts turns that pass into a rebuild.

  // A free block belongs to no group, and its rows are written again before
  // its next owner reads them, so its lost rows start no rebuild.
  function automatic logic block_used(input logic [vhq_dwrr_pkg::BLOCK_W-1:0] block);
    return (32'(block) < NUM_SUBS + vhq_dwrr_pkg::BLOCK_SPARE) && dwrr_rebuild_block_used[block];
  endfunction

  // Each record is taken as one group, every DWRR group or an owner lookup,
  // and registered. The pending bits are set from the registered requests,
  // so the sequencer sees a record a cycle after it enters the error log.
  always_comb begin
    request_in_valid = '0;
    request_in_group = '0;
    request_in_dwrr  = 1'b0;
    lookup_valid     = 1'b0;
    lookup_block     = '0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (err_valid[source] && enable_q && (err_rec[source].cause == ERR_RAM_UNCORRECTED)) begin
        if (err_rec[source].source == SRC_DWRR) begin
          if (err_rec[source].ram == DWRR_RAM_GROUP) begin
            request_in_valid[source] = 1'b1;
            request_in_group[source] = GROUP_INDEX_W'(err_rec[source].index);
          end else if ((err_rec[source].ram <= DWRR_RAM_LINK) && block_used(
                  vhq_dwrr_pkg::BLOCK_W'(err_rec[source].index)
              )) begin
            lookup_valid = 1'b1;
            lookup_block = vhq_dwrr_pkg::BLOCK_W'(err_rec[source].index);
          end else if (err_rec[source].ram == DWRR_RAM_OWNER) begin
            // The owner is lost, so every DWRR group is rebuilt
            request_in_dwrr = 1'b1;
          end
        end
        if ((err_rec[source].source == SRC_HEAP) && (err_rec[source].ram <= HEAP_RAM_LAST)) begin
          for (int engine = 0; engine < NUM_HEAPS; engine++) begin
            if ((err_rec[source].index[QUEUE_W-1-:3] == 3'(engine)) &&
                reconf_heap_bind_valid[engine]) begin
              request_in_valid[source] = 1'b1;
              request_in_group[source] = GROUP_INDEX_W'(reconf_heap_bind_group[engine]);
            end
          end
        end
      end
      if (err_valid[source] && watchdog_q && (err_rec[source].cause == ERR_WATCHDOG) &&
          (err_rec[source].source == SRC_INTEG)) begin
        request_in_valid[source] = 1'b1;
        request_in_group[source] = GROUP_INDEX_W'(err_rec[source].index);
      end
      if (err_valid[source] && enable_q && (err_rec[source].cause == ERR_AUDIT) &&
          (err_rec[source].source == SRC_INTEG)) begin
        request_in_valid[source] = 1'b1;
        request_in_group[source] = GROUP_INDEX_W'(err_rec[source].index);
      end
    end
    if (dwrr_rebuild_owner_valid && !dwrr_rebuild_owner_lost) begin
      request_in_valid[REQUEST_OWNER] = 1'b1;
      request_in_group[REQUEST_OWNER] =
          GROUP_INDEX_W'(dwrr_rebuild_owner[vhq_dwrr_pkg::OWNER_W-1:1]);
    end
    if (csr_unit_reg.write_valid && (csr_unit_reg.write_addr == RREG_START) &&
        csr_unit_reg.write_strb[3] && csr_unit_reg.write_strb[0] &&
        csr_unit_reg.write_data[START_REQUEST]) begin
      request_in_valid[REQUEST_SOFTWARE] = 1'b1;
      request_in_group[REQUEST_SOFTWARE] = GROUP_INDEX_W'(csr_unit_reg.write_data[GROUP_W-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= '0;
      request_group_q <= '0;
      request_dwrr_q  <= 1'b0;
      lookup_valid_q  <= 1'b0;
      lookup_block_q  <= '0;
    end else begin
      request_valid_q <= request_in_valid;
      request_group_q <= request_in_group;
      request_dwrr_q  <= request_in_dwrr;
      lookup_valid_q  <= lookup_valid;
      lookup_block_q  <= lookup_block;
    end
  end

  always_comb begin
    request_set = request_dwrr_q ? ~route_heap_mode : '0;
    for (int slot = 0; slot < REQUEST_SLOTS; slot++) begin
      if (request_valid_q[slot]) begin
        request_set[request_group_q[slot]] = 1'b1;
      end
    end
  end

  assign rebuild_dwrr_owner_valid = lookup_valid_q;
  assign rebuild_dwrr_owner_block = lookup_block_q;

  always_comb begin
    pick_valid = 1'b0;
    pick_group = '0;
    for (int group = NUM_GROUPS - 1; group >= 0; group--) begin
      if (pending_q[group] || refile_q[group]) begin
        pick_valid = 1'b1;
        pick_group = GROUP_INDEX_W'(group);
      end
    end
  end

  // The search is registered, and only a start clears a request. A start
  // leaves IDLE for at least four cycles, so the pick seen back in IDLE
  // already leaves out the group just started.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_group_q <= '0;
    end else begin
      pick_valid_q <= pick_valid;
      pick_group_q <= pick_group;
    end
  end

  assign start = (state_q == REBUILD_IDLE) && pick_valid_q && rebuild_init_done && !move_busy &&
      !route_move_start && route_hold_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        logic same_fault;
        same_fault = fault_q && (state_q inside {REBUILD_OWED, REBUILD_LOOKUP, REBUILD_HEAD,
                                                 REBUILD_FLUSH, REBUILD_CLEARING}) &&
            (group_q == GROUP_INDEX_W'(group));
        if (start && (pick_group_q == GROUP_INDEX_W'(group))) begin
          pending_q[group] <= 1'b0;
        end else if (request_set[group] && !same_fault) begin
          pending_q[group] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Last head taken by the port stage
  // ---------------------------------------------------------------------------
  // The port stage keeps its head when a reselect answer carries none, so
  // such a record leaves the row as it was.

  assign last_merge_wr = merge_route_taken &&
      !((merge_route_head.kind == GROUP_EV_RESELECT) && !merge_route_head.head.valid);
  assign last_wr_en = last_merge_wr || last_clear_q;
  assign last_rd_en = state_q == REBUILD_LOOKUP;

  vhq_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH($bits(head_t)),
      .SCRUB(1)
  ) u_last_head (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (last_rd_en),
      .rd_addr         (group_q),
      .rd_data         (last_rd_head),
      .rd_corrected    (last_rd_corrected),
      .rd_uncorrectable(last_rd_lost),
      .wr_en           (last_wr_en),
      .wr_addr         (last_merge_wr ? GROUP_INDEX_W'(merge_route_head.group) : group_q),
      .wr_data         (last_merge_wr ? merge_route_head.head : '0),
      .init_done       (last_init_done),
      .scrub_report    (rebuild_loc_scrub)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_init_done <= 1'b0;
    end else begin
      rebuild_init_done <= last_init_done && owed_init_done;
    end
  end

  always_comb begin
    engine_clearing = 1'b0;
    for (int engine = 0; engine < NUM_HEAPS; engine++) begin
      if (engine_q == HEAP_W'(engine)) begin
        engine_clearing = heap_reconf_clearing[engine];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // The group is taken over like a migration whose source and destination
  // are its own engine. Its new records wait in the router's hold buffer, and
  // the port stage keeps its head. Once no record is owed, the structure is
  // flushed, the held head is activated first so that it is the structure's
  // head again, and every other subscriber that the mirror shows in the
  // group follows. The answer to the first activation is dropped.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= REBUILD_IDLE;
      group_q   <= '0;
      heap_q    <= 1'b0;
      engine_q  <= '0;
      carried_q <= '0;
      cycles_q  <= '0;
    end else begin
      if ((state_q != REBUILD_IDLE) && (cycles_q != '1)) begin
        cycles_q <= cycles_q + 1'b1;
      end
      unique case (state_q)
        REBUILD_IDLE: begin
          if (start) begin
            group_q  <= pick_group_q;
            heap_q   <= route_heap_mode[pick_group_q];
            engine_q <= route_heap_engine[pick_group_q];
            cycles_q <= REBUILD_CYCLES_W'(1);
            state_q  <= REBUILD_OWED;
          end
        end
        REBUILD_OWED: begin
          if (owed_settled || owed_timeout) begin
            state_q <= REBUILD_LOOKUP;
          end
        end
        REBUILD_LOOKUP: begin
          state_q <= REBUILD_HEAD;
        end
        REBUILD_HEAD: begin
          carried_q <= last_rd_head;
          carried_q.valid <= last_rd_head.valid && !last_rd_lost &&
              (fault_q || port_rebuild_group_head);
          state_q         <= (fault_q || (last_rd_head.valid && !last_rd_lost &&
                                          port_rebuild_group_head)) ? REBUILD_FLUSH : REBUILD_CLOSE;
        end
        REBUILD_FLUSH: begin
          if (!heap_q || engine_clearing) begin
            state_q <= REBUILD_CLEARING;
          end
        end
        REBUILD_CLEARING: begin
          if (heap_q ? !engine_clearing : dwrr_rebuild_flush_done) begin
            state_q <= REBUILD_INSERT;
          end
        end
        REBUILD_INSERT: begin
          if (scan_done && !candidate_valid_q && feed_idle) begin
            state_q <= (carried_q.valid && !withdraw_q) ? REBUILD_ANSWER : REBUILD_CLOSE;
          end
        end
        REBUILD_ANSWER: begin
          if (answer_seen_q || (answer_wait_q == ANSWER_WAIT_W'(ANSWER_TIMEOUT))) begin
            state_q <= replay_valid_q ? REBUILD_REPLAY : REBUILD_CLOSE;
          end
        end
        REBUILD_REPLAY: begin
          if (rebuild_route_ready) begin
            state_q <= REBUILD_CLOSE;
          end
        end
        REBUILD_CLOSE: begin
          if (!record_valid_q && !last_clear_q) begin
            state_q <= REBUILD_IDLE;
          end
        end
        default: state_q <= REBUILD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_seen_q <= 1'b0;
    end else if (state_q == REBUILD_IDLE) begin
      answer_seen_q <= 1'b0;
    end else if (rebuild_divert && merge_move_valid &&
                 (merge_move_head.kind == GROUP_EV_ACTIVATE) &&
                 (GROUP_INDEX_W'(merge_move_head.group) == group_q)) begin
      answer_seen_q <= 1'b1;
    end
  end

  // The engine's answer to the held head is not waited for beyond the
  // time-out, so a lost answer cannot hold the group in quarantine.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_wait_q <= '0;
    end else if (state_q != REBUILD_ANSWER) begin
      answer_wait_q <= '0;
    end else if (answer_wait_q != ANSWER_WAIT_W'(ANSWER_TIMEOUT)) begin
      answer_wait_q <= answer_wait_q + 1'b1;
    end
  end

  always_comb begin
    rebuild_port_quarantine = '0;
    if (state_q != REBUILD_IDLE) begin
      rebuild_port_quarantine[group_q] = 1'b1;
    end
  end

  assign rebuild_busy = state_q != REBUILD_IDLE;
  assign rebuild_group = GROUP_W'(group_q);
  assign rebuild_divert = !(state_q inside {REBUILD_IDLE, REBUILD_OWED, REBUILD_REPLAY});
  assign rebuild_merge_divert = rebuild_divert && !withdraw_q;
  assign rebuild_heap = heap_q;
  assign rebuild_engine = engine_q;

  assign rebuild_dwrr_flush_valid = (state_q == REBUILD_FLUSH) && !heap_q;
  assign rebuild_dwrr_flush_group = GROUP_W'(group_q);

  always_comb begin
    rebuild_heap_flush = '0;
    for (int engine = 0; engine < NUM_HEAPS; engine++) begin
      rebuild_heap_flush[engine] = (state_q == REBUILD_FLUSH) && heap_q &&
          (engine_q == HEAP_W'(engine));
    end
  end

  // ---------------------------------------------------------------------------
  // Lost record
  // ---------------------------------------------------------------------------
  // An engine drops a served or reselect record that does not name its
  // group's head, so that record is never answered and the port stage keeps
  // the group locked. The wait for owed records therefore ends after
  // OWED_TIMEOUT cycles, and the group's last served or reselect record is
  // sent again once the rebuilt structure holds the head it names. Its answer
  // reaches the port stage and settles the router's owed count. The port
  // stage has at most one such record out per group, so the last one taken
  // is the lost one, and it is sent only while no answer of its kind has
  // reached the port stage since. A refile whose wait runs out goes on as a
  // rebuild, because a lost record shows a damaged structure.

  // Only cycles with a record owed count, so a refile that waits for the
  // port stage alone is never taken for a lost record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_wait_q <= '0;
      owed_lost_q <= 1'b0;
    end else if (state_q == REBUILD_IDLE) begin
      owed_wait_q <= '0;
      owed_lost_q <= 1'b0;
    end else if (state_q == REBUILD_OWED) begin
      if (!route_move_owed_none && !owed_timeout) begin
        owed_wait_q <= owed_wait_q + 1'b1;
      end
      owed_lost_q <= owed_timeout;
    end
  end

  assign owed_timeout = !route_move_owed_none && (owed_wait_q == OWED_WAIT_W'(OWED_TIMEOUT));

  assign owed_wr_en = csel_rebuild_valid && ((csel_rebuild_head.kind == SUB_EV_SERVED) ||
                                             (csel_rebuild_head.kind == SUB_EV_RESELECT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_open_q     <= '0;
      owed_reselect_q <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (owed_wr_en && (GROUP_INDEX_W'(csel_rebuild_head.decide.group) ==
                           GROUP_INDEX_W'(group))) begin
          owed_open_q[group]     <= 1'b1;
          owed_reselect_q[group] <= csel_rebuild_head.kind == SUB_EV_RESELECT;
        end else if (merge_route_taken &&
                     (GROUP_INDEX_W'(merge_route_head.group) == GROUP_INDEX_W'(group)) &&
                     (merge_route_head.kind ==
                      (owed_reselect_q[group] ? GROUP_EV_RESELECT : GROUP_EV_SERVED))) begin
          owed_open_q[group] <= 1'b0;
        end
      end
    end
  end

  // The record is registered before it is written, because the router's
  // ready reaches it late and the write feeds the SECDED encoder. A write in
  // the cycle of the read is forwarded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_write_q <= 1'b0;
    end else begin
      owed_write_q <= owed_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (owed_wr_en) begin
      owed_write_head_q <= csel_rebuild_head;
    end
  end

  vhq_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH($bits(sub_head_t)),
      .SCRUB(1)
  ) u_owed (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (last_rd_en),
      .rd_addr         (group_q),
      .rd_data         (owed_ram_head),
      .rd_corrected    (owed_rd_corrected),
      .rd_uncorrectable(owed_ram_lost),
      .wr_en           (owed_write_q),
      .wr_addr         (GROUP_INDEX_W'(owed_write_head_q.decide.group)),
      .wr_data         (owed_write_head_q),
      .init_done       (owed_init_done),
      .scrub_report    (rebuild_loc_owed_scrub)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_forward_q <= 1'b0;
    end else begin
      owed_forward_q <= last_rd_en && owed_write_q &&
          (GROUP_INDEX_W'(owed_write_head_q.decide.group) == group_q);
    end
  end

  always_ff @(posedge clk) begin
    if (last_rd_en) begin
      owed_forward_head_q <= owed_write_head_q;
    end
  end

  assign owed_rd_head = owed_forward_q ? owed_forward_head_q : owed_ram_head;
  assign owed_rd_lost = owed_ram_lost && !owed_forward_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q <= 1'b0;
    end else if (state_q == REBUILD_HEAD) begin
      replay_valid_q <= owed_lost_q && owed_open_q[group_q] && !owed_rd_lost &&
          last_rd_head.valid && !last_rd_lost &&
          (owed_rd_head.decide.sub == last_rd_head.sub) &&
          (GROUP_INDEX_W'(owed_rd_head.decide.group) == group_q);
    end else if (state_q == REBUILD_IDLE) begin
      replay_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == REBUILD_HEAD) begin
      replay_q <= owed_rd_head;
    end
  end

  assign replay_offer = state_q == REBUILD_REPLAY;

  // ---------------------------------------------------------------------------
  // Mirror scan
  // ---------------------------------------------------------------------------
  // One row of eight subscribers is read at a time and its members of the
  // group are taken one per cycle. The held head is not taken again. A slot
  // that cannot be read is skipped and reported.

  assign rebuild_mirror_rd_en = scan_active_q && (scan_row_q < (ROW_W + 1)'(ROWS)) &&
      !scan_read_q && ((scan_mask_q == '0) || (((scan_mask_q & ~scan_pick) == '0) && scan_pop));
  assign rebuild_mirror_row = ROW_W'(scan_row_q);

  always_comb begin
    for (int slot = 0; slot < MIRROR_SLOTS; slot++) begin
      logic [SUB_W-1:0] sub;
      sub = SUB_W'((int'(scan_taken_row_q) * MIRROR_SLOTS) + slot);
      scan_lost[slot] = mirror_rebuild_lost[slot];
      scan_match[slot] = !mirror_rebuild_lost[slot] && mirror_rebuild_slots[slot].member &&
          (GROUP_INDEX_W'(mirror_rebuild_slots[slot].group) == group_q) &&
          ((32'(scan_taken_row_q) * MIRROR_SLOTS + slot) < NUM_SUBS) &&
          !(carried_q.valid && (carried_q.sub == sub));
    end
  end

  assign scan_pick = scan_mask_q & (~scan_mask_q + 1'b1);
  assign scan_pop  = (scan_mask_q != '0) && (!candidate_valid_q || candidate_read);

  always_comb begin
    scan_pick_index = '0;
    for (int slot = 0; slot < MIRROR_SLOTS; slot++) begin
      if (scan_pick[slot]) begin
        scan_pick_index = 3'(slot);
      end
    end
  end

  assign scan_done = !scan_active_q ||
      ((scan_row_q >= (ROW_W + 1)'(ROWS)) && !scan_read_q && (scan_mask_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q    <= 1'b0;
      scan_row_q       <= '0;
      scan_read_q      <= 1'b0;
      scan_taken_row_q <= '0;
      scan_mask_q      <= '0;
    end else begin
      scan_read_q <= rebuild_mirror_rd_en;
      if ((state_q == REBUILD_CLEARING) &&
          (heap_q ? !engine_clearing : dwrr_rebuild_flush_done)) begin
        scan_active_q <= carried_q.valid;
        scan_row_q    <= '0;
      end else if (state_q == REBUILD_CLOSE) begin
        scan_active_q <= 1'b0;
      end
      if (rebuild_mirror_rd_en) begin
        scan_row_q       <= scan_row_q + 1'b1;
        scan_taken_row_q <= scan_row_q;
      end
      if (scan_read_q) begin
        scan_mask_q <= scan_match;
      end else if (scan_pop) begin
        scan_mask_q <= scan_mask_q & ~scan_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_read_q) begin
      scan_slots_q <= mirror_rebuild_slots;
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate and subscriber row
  // ---------------------------------------------------------------------------
  // Each subscriber's row of the active bank gives its quantum and weights.
  // A row is asked for only while the feed queue has room for its record.

  assign candidate_read = candidate_valid_q && reconf_rebuild_grant &&
      ((32'(feed_count_q) + 32'(handoff_count) + 32'(inflight_q)) < FEED_DEPTH);
  assign rebuild_reconf_rd_en = candidate_valid_q &&
      ((32'(feed_count_q) + 32'(handoff_count) + 32'(inflight_q)) < FEED_DEPTH);
  assign rebuild_reconf_sub = candidate_q.sub;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid_q   <= 1'b0;
      candidate_q         <= '0;
      candidate_carried_q <= 1'b0;
    end else begin
      if ((state_q == REBUILD_CLEARING) &&
          (heap_q ? !engine_clearing : dwrr_rebuild_flush_done)) begin
        candidate_valid_q   <= carried_q.valid;
        candidate_q         <= carried_q;
        candidate_carried_q <= 1'b1;
      end else if (scan_pop) begin
        candidate_valid_q <= 1'b1;
        candidate_carried_q <= 1'b0;
        candidate_q.valid <= 1'b1;
        candidate_q.sub <= SUB_W'((int'(scan_taken_row_q) * MIRROR_SLOTS) + int'(scan_pick_index));
        candidate_q.cls <= scan_slots_q[scan_pick_index].cls;
        candidate_q.length <= scan_slots_q[scan_pick_index].length;
        candidate_q.tier <= scan_slots_q[scan_pick_index].tier;
      end else if (candidate_read) begin
        candidate_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q <= 1'b0;
      inflight_q  <= '0;
    end else begin
      read_wait_q <= candidate_read;
      if (candidate_read != stamp_out_valid) begin
        inflight_q <= candidate_read ? inflight_q + 1'b1 : inflight_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (candidate_read) begin
      read_head_q    <= candidate_q;
      read_carried_q <= candidate_carried_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Finish stamp
  // ---------------------------------------------------------------------------
  // A heap engine starts every child of a flushed tree at V and takes the
  // service from finish minus start, as for a migration.

  // The subscriber row is registered before the multiply, because it
  // arrives through the reconfiguration manager's SECDED correction.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      subcfg_valid_q <= 1'b0;
    end else begin
      subcfg_valid_q <= read_wait_q && reconf_rebuild_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_wait_q && reconf_rebuild_valid) begin
      subcfg_q         <= reconf_rebuild_subcfg;
      subcfg_head_q    <= read_head_q;
      subcfg_carried_q <= read_carried_q;
    end
  end

  always_comb begin
    stamp_in_payload               = '0;
    stamp_in_payload.carried       = subcfg_carried_q;
    stamp_in_payload.group         = subcfg_q.group;
    stamp_in_payload.head          = subcfg_head_q;
    stamp_in_payload.recip_weight  = subcfg_q.recip_weight;
    stamp_in_payload.quantum       = subcfg_q.quantum;
    stamp_in_payload.quantum_recip = subcfg_q.quantum_recip;
  end

  vhq_tstamp #(
      .START_W  (STAMP_W),
      .LANES    (1),
      .PAYLOAD_W($bits(feed_payload_t))
  ) u_stamp (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (subcfg_valid_q),
      .in_start   ('0),
      .in_length  (subcfg_head_q.length),
      .in_recip   (subcfg_q.recip_weight),
      .in_payload (stamp_in_payload),
      .out_valid  (stamp_out_valid),
      .out_start  (stamp_start),
      .out_finish (stamp_finish),
      .out_payload(stamp_out_payload)
  );

  // ---------------------------------------------------------------------------
  // Feed queue
  // ---------------------------------------------------------------------------

  always_comb begin
    feed_push_head                 = '0;
    feed_push_head.kind            = SUB_EV_ACTIVATE;
    feed_push_head.decide.group    = GROUP_W'(group_q);
    feed_push_head.decide.port     = rebuild_group[GROUP_W-1-:PORT_W];
    feed_push_head.decide.sub      = stamp_out_payload.head.sub;
    feed_push_head.decide.cls      = stamp_out_payload.head.cls;
    feed_push_head.decide.length   = stamp_out_payload.head.length;
    feed_push_head.decide.tier     = stamp_out_payload.head.tier;
    feed_push_head.decide.cfg_bank = active_bank;
    feed_push_head.head            = stamp_out_payload.head;
    feed_push_head.stamps.start    = '0;
    feed_push_head.stamps.finish   = stamp_finish;
    feed_push_head.recip_weight    = stamp_out_payload.recip_weight;
    feed_push_head.quantum         = stamp_out_payload.quantum;
    feed_push_head.quantum_recip   = stamp_out_payload.quantum_recip;
  end

  assign feed_pop  = feed_valid && rebuild_route_ready && !replay_offer;
  assign feed_idle = (feed_count_q == '0) && (handoff_count == '0) && (inflight_q == '0);

  vhq_qtab_fifo #(
      .DEPTH(FEED_DEPTH),
      .WIDTH($bits(sub_head_t) + 1)
  ) u_feed (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (stamp_out_valid && !moved),
      .push_data({feed_reports, feed_push_head}),
      .pop_valid(feed_valid),
      .pop_ready(rebuild_route_ready && !replay_offer),
      .pop_data ({feed_head_reports, feed_head}),
      .count    (feed_count_q)
  );

  assign rebuild_route_valid   = feed_valid || replay_offer;
  assign rebuild_route_head    = replay_offer ? replay_q : feed_head;
  assign rebuild_route_reports = !replay_offer && feed_head_reports;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      children_q <= '0;
    end else begin
      if (start) begin
        children_q <= '0;
      end else if (feed_pop && (children_q != '1)) begin
        children_q <= children_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Refiles
  // ---------------------------------------------------------------------------
  // A commit that moves a subscriber asks for its old group to be refiled. A
  // refile is a rebuild that logs nothing and counts nothing, and a group
  // whose port stage holds no head is left as it is. Every pass files each
  // subscriber by the group of its row in the active bank. A subscriber of
  // another group leaves the old group's count and is handed to the router
  // as an activation of that group. A refile also has the port stage drop
  // its head, and the group's first answer goes to the port stage as a new
  // activation.

  always_comb begin
    refile_set = '0;
    if (reconf_rebuild_refile_valid) begin
      refile_set[GROUP_INDEX_W'(reconf_rebuild_refile_group)] = 1'b1;
    end
    if (carried_elsewhere) begin
      refile_set[group_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refile_q <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (refile_set[group]) begin
          refile_q[group] <= 1'b1;
        end else if (start && (pick_group_q == GROUP_INDEX_W'(group))) begin
          refile_q[group] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_q       <= 1'b0;
      refile_pass_q <= 1'b0;
    end else if (start) begin
      fault_q       <= pending_q[pick_group_q] || request_set[pick_group_q];
      refile_pass_q <= refile_q[pick_group_q];
    end else if ((state_q == REBUILD_OWED) && owed_timeout) begin
      fault_q <= 1'b1;
    end
  end

  assign rebuild_reconf_refile_busy = (refile_q != '0) ||
      ((state_q != REBUILD_IDLE) && refile_pass_q);

  // A refile drops the port stage's head only while no decision or
  // reselect of the group is in flight, so it also waits for the port
  // stage. The router passes the group's records until then, because the
  // record that ends a decision may still be on its way, and holds them
  // from the cycle the wait ends. A rebuild holds them from its start, so
  // that a decision in flight finds its head in the rebuilt structure, and
  // keeps a held head of another group, which a refile then moves.
  assign owed_settled = route_move_owed_none && (fault_q || !port_rebuild_group_busy);
  assign rebuild_hold_off = (state_q == REBUILD_OWED) && !fault_q && !owed_settled;

  assign carried_elsewhere = stamp_out_valid && stamp_out_payload.carried && fault_q &&
      (GROUP_INDEX_W'(stamp_out_payload.group) != group_q);

  assign moved = stamp_out_valid && !carried_elsewhere &&
      (GROUP_INDEX_W'(stamp_out_payload.group) != group_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withdraw_q    <= 1'b0;
      member_sent_q <= 1'b0;
    end else if (state_q == REBUILD_IDLE) begin
      withdraw_q    <= 1'b0;
      member_sent_q <= 1'b0;
    end else begin
      if (withdraw_now) begin
        withdraw_q <= 1'b1;
      end
      if (stamp_out_valid && !moved) begin
        member_sent_q <= 1'b1;
      end
    end
  end

  // A refile drops the port stage's head even when it stays in the group,
  // so the group starts again from the port's V. Kept, the group's old start
  // would win every choice until it caught up with the port's other groups.
  assign withdraw_now = stamp_out_valid && stamp_out_payload.carried && !fault_q;

  // The first member filed after the head was dropped owes the port stage
  // a group record, which the router counts
  assign feed_reports = (withdraw_q || withdraw_now) && !member_sent_q;

  assign rebuild_port_withdraw_valid = withdraw_now;

  assign rebuild_port_withdraw_group = GROUP_W'(group_q);
  assign rebuild_route_leave = moved;

  // A dropped head leaves the group's last head empty until the port stage
  // takes another
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_clear_q <= 1'b0;
    end else if (withdraw_now) begin
      last_clear_q <= 1'b1;
    end else if (!last_merge_wr || (GROUP_INDEX_W'(merge_route_head.group) == group_q)) begin
      last_clear_q <= 1'b0;
    end
  end

  always_comb begin
    handoff_push_head              = feed_push_head;
    handoff_push_head.decide.group = stamp_out_payload.group;
    handoff_push_head.decide.port  = stamp_out_payload.group[GROUP_W-1-:PORT_W];
  end

  vhq_qtab_fifo #(
      .DEPTH(FEED_DEPTH),
      .WIDTH($bits(sub_head_t))
  ) u_handoff (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (moved),
      .push_data(handoff_push_head),
      .pop_valid(handoff_ready),
      .pop_ready(handoff_pop),
      .pop_data (rebuild_handoff_head),
      .count    (handoff_count)
  );

  // The subscriber's class backlog is charged to its new group before its
  // activation leaves, so no change of its new group is counted down first
  assign rebuild_charge_valid  = handoff_ready && !charged_q;
  assign rebuild_charge_sub    = rebuild_handoff_head.decide.sub;
  assign rebuild_charge_group  = rebuild_handoff_head.decide.group;
  assign rebuild_handoff_valid = handoff_ready && charged_q && !charge_rebuild_busy;
  assign handoff_pop           = rebuild_handoff_valid && rebuild_handoff_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_q <= 1'b0;
    end else if (handoff_pop) begin
      charged_q <= 1'b0;
    end else if (rebuild_charge_valid && charge_rebuild_ready) begin
      charged_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  // The rebuild record goes first. A mirror or last-head record that finds
  // the buffer taken is dropped, because the rebuild it belongs to is
  // reported anyway.

  assign record_mirror    = scan_read_q && (scan_lost != '0);
  assign record_last_head = (state_q == REBUILD_HEAD) && last_rd_lost;
  assign record_owed      = (state_q == REBUILD_HEAD) && owed_lost_q && owed_rd_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
      record_q       <= '0;
    end else begin
      if ((state_q == REBUILD_CLOSE) && !record_valid_q && !last_clear_q && fault_q) begin
        record_valid_q  <= 1'b1;
        record_q.cause  <= ERR_REBUILD;
        record_q.source <= SRC_INTEG;
        record_q.ram    <= IRAM_REBUILD;
        record_q.index  <= QUEUE_W'(group_q);
      end else if (!record_valid_q && (record_mirror || record_last_head || record_owed)) begin
        record_valid_q <= 1'b1;
        record_q.cause <= ERR_RAM_UNCORRECTED;
        record_q.source <= SRC_INTEG;
        record_q.ram    <= record_mirror ? IRAM_MIRROR :
            (record_last_head ? IRAM_LAST_HEAD : IRAM_OWED);
        record_q.index <= record_mirror ? QUEUE_W'(scan_taken_row_q) : QUEUE_W'(group_q);
      end else if (rebuild_errlog_valid) begin
        record_valid_q <= 1'b0;
      end
    end
  end

  assign rebuild_errlog_valid = record_valid_q && !integ_errlog_valid;
  assign rebuild_errlog_rec   = record_q;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q        <= 1'b1;
      watchdog_q      <= 1'b0;
      last_group_q    <= '0;
      last_headless_q <= 1'b0;
      last_seen_q     <= 1'b0;
      last_cycles_q   <= '0;
      count_q         <= '0;
      last_children_q <= '0;
    end else begin
      if (csr_unit_reg.write_valid && (csr_unit_reg.write_addr == RREG_CTRL) &&
          csr_unit_reg.write_strb[0]) begin
        enable_q   <= csr_unit_reg.write_data[CTRL_ENABLE];
        watchdog_q <= csr_unit_reg.write_data[CTRL_WATCHDOG];
      end
      if ((state_q == REBUILD_CLOSE) && !record_valid_q && !last_clear_q && fault_q) begin
        last_group_q    <= group_q;
        last_headless_q <= !carried_q.valid;
        last_seen_q     <= 1'b1;
        last_cycles_q   <= cycles_q;
        last_children_q <= children_q;
        if (count_q != '1) begin
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  function automatic logic known_register(input logic [UNIT_REG_W-1:0] address);
    return (address >= RREG_CTRL) && (address <= RREG_CHILDREN);
  endfunction

  always_comb begin
    rebuild_csr_reg.write_hit = csr_unit_reg.write_valid && known_register(csr_unit_reg.write_addr);
    rebuild_csr_reg.read_hit = known_register(csr_unit_reg.read_addr);
    rebuild_csr_reg.read_data = '0;
    unique case (csr_unit_reg.read_addr)
      RREG_CTRL: begin
        rebuild_csr_reg.read_data[CTRL_ENABLE]   = enable_q;
        rebuild_csr_reg.read_data[CTRL_WATCHDOG] = watchdog_q;
      end
      RREG_LAST: begin
        rebuild_csr_reg.read_data[GROUP_W-1:0]   = GROUP_W'(last_group_q);
        rebuild_csr_reg.read_data[LAST_HEADLESS] = last_headless_q;
        rebuild_csr_reg.read_data[LAST_SEEN]     = last_seen_q;
      end
      RREG_CYCLES:   rebuild_csr_reg.read_data[REBUILD_CYCLES_W-1:0] = last_cycles_q;
      RREG_COUNT:    rebuild_csr_reg.read_data[REBUILD_COUNT_W-1:0] = count_q;
      RREG_CHILDREN: rebuild_csr_reg.read_data[CHILDREN_W-1:0] = last_children_q;
      default:       rebuild_csr_reg.read_data = '0;
    endcase
  end

endmodule
