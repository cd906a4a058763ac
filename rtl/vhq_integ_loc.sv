// =============================================================================
// vhq_integ_loc.sv
// Subscriber location table and head membership audit
// =============================================================================

module vhq_integ_loc
  import vhq_pkg::*;
#(
    parameter  int unsigned NUM_SUBS      = 2048,
    parameter  int unsigned NUM_PORTS     = 16,
    localparam int unsigned ROWS          = (NUM_SUBS + LOC_ROW_SUBS - 1) / LOC_ROW_SUBS,
    localparam int unsigned ROW_W         = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned SCAN_ROW_W    = SUB_W - 3,
    localparam int unsigned MIRROR_PLACES = LOC_ROW_SUBS,
    localparam int unsigned GROUPS        = NUM_PORTS * GROUPS_PER_PORT_MAX,
    localparam int unsigned GROUP_ROW_W   = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    output logic                                                    loc_init_done,
    // class selector records taken by the router
    input  logic                                                    csel_loc_valid,
    input  sub_head_t                                               csel_loc_head,
    // group records taken by the port stage
    input  logic                                                    merge_loc_valid,
    input  group_head_t                                             merge_loc_head,
    // groups taken over by a rebuild or a migration
    input  logic                                                    rebuild_busy,
    input  logic                       [               GROUP_W-1:0] rebuild_group,
    input  logic                                                    move_busy,
    input  logic                       [               GROUP_W-1:0] move_group,
    // findings of the structure walk
    input  logic                                                    audit_loc_valid,
    input  logic                       [               GROUP_W-1:0] audit_loc_group,
    // events the DWRR engine could not match to its group's head
    input  logic                                                    dwrr_loc_event_valid,
    input  logic                       [                 SUB_W-1:0] dwrr_loc_event_sub,
    // service audit
    input  logic                       [vhq_integ_pkg::LIMIT_W-1:0] integ_loc_limit,
    input  logic                       [             NUM_PORTS-1:0] integ_loc_held,
    input  logic                                                    integ_loc_watch_valid,
    input  logic                       [               GROUP_W-1:0] integ_loc_watch_group,
    // move scan, data two cycles after the request
    input  logic                                                    move_loc_rd_valid,
    input  logic                       [            SCAN_ROW_W-1:0] move_loc_rd_row,
    output sub_loc_e                   [          LOC_ROW_SUBS-1:0] loc_move_rd_data,
    // ring walk lookups in cycles the move scan leaves free, data a cycle later
    input  logic                                                    walk_loc_rd_valid = 1'b0,
    input  logic                       [                 SUB_W-1:0] walk_loc_rd_sub = '0,
    output logic                                                    loc_walk_rd_ready,
    output logic                       [               GROUP_W-1:0] loc_walk_rd_group,
    output sub_loc_e                                                loc_walk_rd_loc,
    output logic                                                    loc_walk_rd_lost,
    // scrub reports of the head-length mirror
    input  vhq_ram_pkg::scrub_report_t [         MIRROR_PLACES-1:0] mirror_loc_scrub,
    // scrub reports of the sequencer's last-head and last-record RAMs
    input  vhq_ram_pkg::scrub_report_t                              rebuild_loc_scrub,
    input  vhq_ram_pkg::scrub_report_t                              rebuild_loc_owed_scrub,
    // records, sent in cycles the integrity unit and the sequencer leave free
    input  logic                                                    errlog_slot_free,
    output logic                                                    loc_errlog_valid,
    output err_rec_t                                                loc_errlog_rec
);

  localparam int unsigned COPIES = 2;
  localparam int unsigned PLACES = COPIES * LOC_ROW_SUBS + MIRROR_PLACES + 2;
  localparam int unsigned PLACE_W = $clog2(PLACES);
  localparam int unsigned PENDING_DEPTH = 8;
  localparam int unsigned RECORD_GAP = 32;
  localparam int unsigned GAP_W = $clog2(RECORD_GAP + 1);
  localparam int unsigned PLACE_MIRROR = COPIES * LOC_ROW_SUBS;
  localparam int unsigned PLACE_LAST_HEAD = PLACE_MIRROR + MIRROR_PLACES;
  localparam int unsigned PLACE_OWED = PLACE_LAST_HEAD + 1;
  localparam logic [3:0] IRAM_MIRROR = 4'd5;
  localparam logic [3:0] IRAM_LAST_HEAD = 4'd6;
  localparam logic [3:0] IRAM_LOC = 4'd7;
  localparam logic [3:0] IRAM_OWED = 4'd8;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0]   length;
    sub_loc_e           loc;
  } loc_entry_t;

  localparam int unsigned ENTRY_W = $bits(loc_entry_t);

  typedef struct packed {
    logic [SUB_W-1:0] sub;
    loc_entry_t       entry;
  } loc_write_t;

  typedef struct packed {
    logic [SUB_W-1:0]   sub;
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0]   length;
  } held_head_t;

  localparam int unsigned HELD_W = $bits(held_head_t);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // class selector writes
  logic                                                                        csel_in;
  loc_write_t                                                                  csel_rec_in;
  logic                                                                        csel_write;
  loc_write_t                                                                  csel_write_rec;
  logic                                                                        csel_write_served;

  // head writes, waiting for a free slot RAM
  loc_write_t                 [PENDING_DEPTH-1:0]                              pending_q;
  logic                       [PENDING_DEPTH-1:0]                              pending_valid_q;
  loc_write_t                 [PENDING_DEPTH-1:0]                              pending_next;
  logic                       [PENDING_DEPTH-1:0]                              pending_valid_next;
  logic                       [PENDING_DEPTH-1:0]                              pending_live_next;
  loc_write_t                                                                  pending_in;
  logic                                                                        pending_push;
  logic                                                                        pending_pop;
  logic                                                                        pending_write;
  logic                       [PENDING_DEPTH-1:0]                              pending_live_q;
  loc_write_t                                                                  pending_first;

  // heads held by the port stage, per group
  logic                                                                        replace_valid_q;
  logic                       [      GROUP_W-1:0]                              replace_group_q;
  head_t                                                                       replace_head_q;
  logic                                                                        held_wr_en;
  held_head_t                                                                  held_wr_data;
  logic                                                                        held_last_valid_q;
  logic                       [      GROUP_W-1:0]                              held_last_group_q;
  held_head_t                                                                  held_last_q;
  logic                                                                        held_prev_valid_q;
  logic                       [      GROUP_W-1:0]                              held_prev_group_q;
  held_head_t                                                                  held_prev_q;
  logic                       [       GROUPS-1:0]                              held_filed_q;
  logic                       [       GROUPS-1:0]                              held_filed_next;
  logic                                                                        replace_rehead_q;
  logic                       [       GROUPS-1:0]                              held_rehead_q;
  logic                       [       GROUPS-1:0]                              held_rehead_next;
  logic                       [       HELD_W-1:0]                              held_take_rd_data;
  logic                                                                        held_take_rd_lost;
  logic                       [        SUB_W-1:0]                              held_csel_rd_sub;
  logic                                                                        held_csel_rd_lost;
  logic                       [              1:0]                              held_init_done;
  logic                       [              1:0]                              held_corrected;
  vhq_ram_pkg::scrub_report_t [              1:0]                              held_scrub;
  held_head_t                                                                  prior_head;
  logic                                                                        prior_lost;
  logic                                                                        prior_filed;
  logic                                                                        prior_reheaded;
  logic                       [        SUB_W-1:0]                              csel_held_sub;
  logic                                                                        csel_held_lost;
  logic                                                                        csel_refiles_head;
  logic                                                                        refile_push;
  loc_write_t                                                                  refile_in;
  logic                       [       GROUPS-1:0]                              held_decided_q;
  logic                       [       GROUPS-1:0]                              held_decided_next;
  logic                                                                        csel_decides_head;
  logic                                                                        prior_decided;
  logic                                                                        rehead_late;
  logic                                                                        replace_taken;

  // slot RAMs
  logic                       [       COPIES-1:0][LOC_ROW_SUBS-1:0]            slot_wr_en;
  logic                       [       COPIES-1:0][LOC_ROW_SUBS-1:0][ROW_W-1:0] slot_wr_row;
  loc_entry_t                 [       COPIES-1:0][LOC_ROW_SUBS-1:0]            slot_wr_data;
  logic                       [       COPIES-1:0][LOC_ROW_SUBS-1:0]            slot_rd_en;
  logic                       [       COPIES-1:0][LOC_ROW_SUBS-1:0][ROW_W-1:0] slot_rd_row;
  loc_entry_t                 [       COPIES-1:0][LOC_ROW_SUBS-1:0]            slot_rd_data;
  logic                       [       COPIES-1:0][LOC_ROW_SUBS-1:0]            slot_rd_lost;
  logic                       [       COPIES-1:0][LOC_ROW_SUBS-1:0]            slot_init_done;
  vhq_ram_pkg::scrub_report_t [       COPIES-1:0][LOC_ROW_SUBS-1:0]            slot_scrub;

  // move scan
  loc_entry_t                 [ LOC_ROW_SUBS-1:0]                              move_rd_q;

  // head check
  logic                                                                        check_start;
  logic                                                                        check_valid_q;
  logic                       [        SUB_W-1:0]                              check_sub_q;
  logic                       [      GROUP_W-1:0]                              check_group_q;
  logic                                                                        check_rehead_q;
  logic                                                                        check_place_bad;
  logic                                                                        check_held_again;
  logic                       [      CLASS_W-1:0]                              check_cls_q;
  logic                       [        LEN_W-1:0]                              check_length_q;
  logic                                                                        forward_valid_q;
  loc_write_t                                                                  forward_q;
  loc_entry_t                                                                  check_entry;
  logic                                                                        check_lost;
  logic                                                                        check_fault;

  // unmatched engine events
  logic                                                                        event_pending_q;
  logic                       [        SUB_W-1:0]                              event_sub_q;
  logic                                                                        event_read;
  logic                                                                        event_valid_q;
  logic                       [              2:0]                              event_slot_q;
  logic                       [      GROUP_W-1:0]                              event_group;
  logic                                                                        event_lost;
  logic                                                                        event_fault;

  // service audit
  logic                                                                        child_rd_valid;
  logic                       [        ROW_W-1:0]                              child_rd_row;
  logic                       [ LOC_ROW_SUBS-1:0][     GROUP_W-1:0]            child_rd_group;
  sub_loc_e                   [ LOC_ROW_SUBS-1:0]                              child_rd_loc;
  logic                                                                        child_fault_valid;
  logic                       [      GROUP_W-1:0]                              child_fault_group;

  // records
  logic                                                                        audit_valid_q;
  logic                       [      GROUP_W-1:0]                              audit_group_q;
  vhq_ram_pkg::scrub_report_t [       PLACES-1:0]                              place_scrub;
  logic                                                                        finding_pick_valid;
  logic                       [      PLACE_W-1:0]                              finding_pick;
  logic                                                                        finding_valid_q;
  err_rec_t                                                                    finding_q;
  logic                       [        GAP_W-1:0]                              gap_q;
  logic                                                                        send;
  logic                                                                        send_audit;
  logic                                                                        walk_fault;

  logic                                                                        unused_fields;
  logic                                                                        unused_reports;
  logic                                                                        unused_held;

  // The held heads are written at every head taken, so they are not scrubbed
  assign unused_held = ^{held_corrected, held_scrub};

  // A lost slot is answered to the move scan as read, and pass ends are not
  // used
  always_comb begin
    unused_reports = 1'b0;
    for (int place = 0; place < PLACES; place++) begin
      unused_reports = unused_reports ^ place_scrub[place].pass_done;
    end
  end
  assign unused_fields = ^{csel_loc_head.decide.port, csel_loc_head.decide.cls,
                           csel_loc_head.decide.length, csel_loc_head.decide.tier,
                           csel_loc_head.decide.cfg_bank, csel_loc_head.head.sub,
                           csel_loc_head.head.tier, csel_loc_head.stamps,
                           csel_loc_head.recip_weight, csel_loc_head.quantum,
                           csel_loc_head.quantum_recip,
                           merge_loc_head.cfg_bank, merge_loc_head.head.tier,
                           replace_head_q.tier};

  // ---------------------------------------------------------------------------
  // Location from the class selector records
  // ---------------------------------------------------------------------------
  // A reselect that finds no class has put the subscriber on its port's
  // deferred list, and a served record without a head has left it idle. A
  // re-key files the subscriber again with the head it carries.

  always_comb begin
    csel_in                  = csel_loc_valid;
    csel_rec_in.sub          = csel_loc_head.decide.sub;
    csel_rec_in.entry.group  = csel_loc_head.decide.group;
    csel_rec_in.entry.cls    = csel_loc_head.head.cls;
    csel_rec_in.entry.length = csel_loc_head.head.length;
    csel_rec_in.entry.loc    = LOC_UNFILED;
    unique case (csel_loc_head.kind)
      SUB_EV_ACTIVATE: begin
        csel_rec_in.entry.loc = csel_loc_head.shaped ? LOC_WHEEL : LOC_STRUCT;
      end
      SUB_EV_SERVED: begin
        if (csel_loc_head.head.valid) begin
          csel_rec_in.entry.loc = csel_loc_head.shaped ? LOC_WHEEL : LOC_STRUCT;
        end
      end
      SUB_EV_RESELECT: begin
        if (!csel_loc_head.head.valid) begin
          csel_rec_in.entry.loc = LOC_DEFERRED;
        end else begin
          csel_rec_in.entry.loc = csel_loc_head.shaped ? LOC_WHEEL : LOC_STRUCT;
        end
      end
      default: csel_rec_in.entry.loc = LOC_STRUCT;
    endcase
  end

  // The record is registered before it is written, because the write feeds
  // the SECDED encoder of every slot RAM.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csel_write <= 1'b0;
    end else begin
      csel_write <= csel_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csel_write_rec    <= '0;
      csel_write_served <= 1'b0;
    end else if (csel_in) begin
      csel_write_rec    <= csel_rec_in;
      csel_write_served <= (csel_loc_head.kind == SUB_EV_SERVED);
    end
  end

  // ---------------------------------------------------------------------------
  // Head writes
  // ---------------------------------------------------------------------------
  // A head write gives way to a class selector write of the same slot RAM
  // and waits here, as does the write that files a replaced head back in its
  // structure. A class selector write of the same subscriber is newer, so it
  // cancels the waiting write.

  // The queue shifts toward place 0 on a pop, so the waiting write is read
  // without a pointer.
  assign pending_first = pending_q[0];
  assign pending_pop = pending_valid_q[0] && (!pending_live_q[0] ||
      !(csel_write && (csel_write_rec.sub[2:0] == pending_first.sub[2:0])));
  assign pending_write = pending_pop && pending_live_q[0];
  assign pending_push = check_valid_q && !rehead_late;

  always_comb begin
    logic placed_head;
    logic placed_refile;
    for (int place = 0; place < PENDING_DEPTH; place++) begin
      pending_live_next[place] = pending_live_q[place] &&
          !(csel_write && (pending_q[place].sub == csel_write_rec.sub));
    end
    pending_valid_next = pending_valid_q;
    pending_next       = pending_q;
    if (pending_pop) begin
      pending_valid_next = pending_valid_q >> 1;
      pending_live_next  = pending_live_next >> 1;
      for (int place = 0; place < PENDING_DEPTH - 1; place++) begin
        pending_next[place] = pending_q[place+1];
      end
    end
    placed_head   = !pending_push;
    placed_refile = !refile_push;
    for (int place = 0; place < PENDING_DEPTH; place++) begin
      if (!pending_valid_next[place] && !placed_head) begin
        placed_head               = 1'b1;
        pending_valid_next[place] = 1'b1;
        pending_live_next[place]  = 1'b1;
        pending_next[place]       = pending_in;
      end else if (!pending_valid_next[place] && !placed_refile) begin
        placed_refile             = 1'b1;
        pending_valid_next[place] = 1'b1;
        pending_live_next[place]  = 1'b1;
        pending_next[place]       = refile_in;
      end
    end
  end

  assign pending_in = '{
          sub: check_sub_q,
          entry: '{
              group: check_group_q,
              cls: check_cls_q,
              length: check_length_q,
              loc: LOC_HEAD
          }
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
      pending_live_q  <= '0;
    end else begin
      pending_valid_q <= pending_valid_next;
      pending_live_q  <= pending_live_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_push || refile_push || pending_pop) begin
      pending_q <= pending_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Replaced heads
  // ---------------------------------------------------------------------------
  // The table keeps the head that the port stage holds for every group, and
  // a flag that stays set until a class selector record of that subscriber
  // files it again. A group record that names another head while the flag is
  // set has replaced the held head without serving it (a re-head after a
  // re-key or a return), and the engine has put it back in its structure, so
  // it is written back as LOC_STRUCT. A rebuild or a migration leaves the
  // held head in place, and their records do not reach the table.
  //
  // A second flag marks a held head that a re-head put in place. The engine's
  // answer to the served record of the head it replaced can name that same
  // head again without taking it from the structure, so the head check
  // accepts it once. The flag clears at the next group record or when the
  // subscriber is filed again, so a later record naming it is a fault.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replace_valid_q <= 1'b0;
    end else begin
      replace_valid_q <= merge_loc_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replace_group_q  <= '0;
      replace_head_q   <= '0;
      replace_rehead_q <= 1'b0;
    end else if (merge_loc_valid) begin
      replace_group_q  <= merge_loc_head.group;
      replace_head_q   <= merge_loc_head.head;
      replace_rehead_q <= (merge_loc_head.kind == GROUP_EV_RESELECT);
    end
  end

  assign held_wr_en = replace_taken && replace_head_q.valid;
  assign held_wr_data = '{
          sub: replace_head_q.sub,
          cls: replace_head_q.cls,
          length: replace_head_q.length
      };

  // The held head is registered before it is written, because whether it
  // is taken depends on the read of the head it replaces. A write lands a
  // cycle after its record, and the held heads of the last two records are
  // forwarded over the read data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_last_valid_q <= 1'b0;
      held_last_group_q <= '0;
      held_last_q       <= '0;
      held_prev_valid_q <= 1'b0;
      held_prev_group_q <= '0;
      held_prev_q       <= '0;
    end else begin
      held_last_valid_q <= held_wr_en;
      if (held_wr_en) begin
        held_last_group_q <= replace_group_q;
        held_last_q       <= held_wr_data;
      end
      held_prev_valid_q <= held_last_valid_q;
      if (held_last_valid_q) begin
        held_prev_group_q <= held_last_group_q;
        held_prev_q       <= held_last_q;
      end
    end
  end

  // Copy 0 is read by group records and copy 1 by class selector records
  vhq_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(HELD_W)
  ) u_held_take (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (merge_loc_valid),
      .rd_addr         (GROUP_ROW_W'(merge_loc_head.group)),
      .rd_data         (held_take_rd_data),
      .rd_corrected    (held_corrected[0]),
      .rd_uncorrectable(held_take_rd_lost),
      .wr_en           (held_last_valid_q),
      .wr_addr         (GROUP_ROW_W'(held_last_group_q)),
      .wr_data         (held_last_q),
      .init_done       (held_init_done[0]),
      .scrub_report    (held_scrub[0])
  );

  vhq_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(SUB_W)
  ) u_held_csel (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (csel_in),
      .rd_addr         (GROUP_ROW_W'(csel_rec_in.entry.group)),
      .rd_data         (held_csel_rd_sub),
      .rd_corrected    (held_corrected[1]),
      .rd_uncorrectable(held_csel_rd_lost),
      .wr_en           (held_last_valid_q),
      .wr_addr         (GROUP_ROW_W'(held_last_group_q)),
      .wr_data         (held_last_q.sub),
      .init_done       (held_init_done[1]),
      .scrub_report    (held_scrub[1])
  );

  // Class selector record of a held head
  always_comb begin
    csel_held_sub  = held_csel_rd_sub;
    csel_held_lost = held_csel_rd_lost;
    if (held_prev_valid_q && (held_prev_group_q == csel_write_rec.entry.group)) begin
      csel_held_sub  = held_prev_q.sub;
      csel_held_lost = 1'b0;
    end
    if (held_last_valid_q && (held_last_group_q == csel_write_rec.entry.group)) begin
      csel_held_sub  = held_last_q.sub;
      csel_held_lost = 1'b0;
    end
  end

  // A held head that cannot be read is taken as filed again, because a
  // wrong write-back would hide the subscriber from the audit.
  assign csel_refiles_head = csel_write && (csel_held_lost || (csel_held_sub == csel_write_rec.sub));

  // Group record replacing a held head
  always_comb begin
    prior_head = held_head_t'(held_take_rd_data);
    prior_lost = held_take_rd_lost;
    if (held_prev_valid_q && (held_prev_group_q == replace_group_q)) begin
      prior_head = held_prev_q;
      prior_lost = 1'b0;
    end
    if (held_last_valid_q && (held_last_group_q == replace_group_q)) begin
      prior_head = held_last_q;
      prior_lost = 1'b0;
    end
  end

  assign prior_filed = held_filed_q[GROUP_ROW_W'(replace_group_q)] &&
      !(csel_refiles_head && (csel_write_rec.entry.group == replace_group_q));

  assign prior_reheaded = held_rehead_q[GROUP_ROW_W'(replace_group_q)] && prior_filed;

  assign refile_push = replace_taken && replace_head_q.valid && prior_filed && !prior_lost &&
      (prior_head.sub != replace_head_q.sub);

  // Late re-heads
  // A re-key of the held head is answered with a re-head, which can leave
  // the engine after the port stage has decided that head. The port stage
  // then drops it, and the served record of the decision has already filed
  // the subscriber with its next head. Such a re-head is neither checked
  // nor taken as the held head. A served record of the held head's
  // subscriber marks its group as decided until the next group record.
  assign csel_decides_head = csel_refiles_head && csel_write_served;

  assign prior_decided = held_decided_q[GROUP_ROW_W'(replace_group_q)] ||
      (csel_decides_head && (csel_write_rec.entry.group == replace_group_q));

  assign rehead_late = replace_valid_q && replace_rehead_q && replace_head_q.valid &&
      prior_decided && !prior_lost && (prior_head.sub == replace_head_q.sub);

  assign replace_taken = replace_valid_q && !rehead_late;

  always_comb begin
    held_decided_next = held_decided_q;
    if (replace_taken) begin
      held_decided_next[GROUP_ROW_W'(replace_group_q)] = 1'b0;
    end
    if (csel_decides_head) begin
      held_decided_next[GROUP_ROW_W'(csel_write_rec.entry.group)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_decided_q <= '0;
    end else begin
      held_decided_q <= held_decided_next;
    end
  end

  assign refile_in = '{
          sub: prior_head.sub,
          entry: '{
              group: replace_group_q,
              cls: prior_head.cls,
              length: prior_head.length,
              loc: LOC_STRUCT
          }
      };

  // A new head sets its group's flag even when its subscriber is filed by
  // the class selector in the same cycle, as the head write is queued after
  // that record.
  always_comb begin
    held_filed_next = held_filed_q;
    if (csel_refiles_head) begin
      held_filed_next[GROUP_ROW_W'(csel_write_rec.entry.group)] = 1'b0;
    end
    if (replace_taken) begin
      held_filed_next[GROUP_ROW_W'(replace_group_q)] = replace_head_q.valid;
    end
  end

  always_comb begin
    held_rehead_next = held_rehead_q;
    if (csel_refiles_head) begin
      held_rehead_next[GROUP_ROW_W'(csel_write_rec.entry.group)] = 1'b0;
    end
    if (replace_taken) begin
      held_rehead_next[GROUP_ROW_W'(replace_group_q)] = replace_head_q.valid && replace_rehead_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_filed_q  <= '0;
      held_rehead_q <= '0;
    end else begin
      held_filed_q  <= held_filed_next;
      held_rehead_q <= held_rehead_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot RAMs
  // ---------------------------------------------------------------------------
  // Both copies take every write. Copy 0 answers the move scan and copy 1
  // the head check, so neither read waits for the other.

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int slot = 0; slot < LOC_ROW_SUBS; slot++) begin
        slot_wr_en[copy][slot]   = 1'b0;
        slot_wr_row[copy][slot]  = ROW_W'(csel_write_rec.sub >> 3);
        slot_wr_data[copy][slot] = csel_write_rec.entry;
        if (csel_write && (csel_write_rec.sub[2:0] == 3'(slot))) begin
          slot_wr_en[copy][slot] = 1'b1;
        end else if (pending_write && (pending_first.sub[2:0] == 3'(slot))) begin
          slot_wr_en[copy][slot]   = 1'b1;
          slot_wr_row[copy][slot]  = ROW_W'(pending_first.sub >> 3);
          slot_wr_data[copy][slot] = pending_first.entry;
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < LOC_ROW_SUBS; slot++) begin
      slot_rd_en[0][slot]  = move_loc_rd_valid;
      slot_rd_row[0][slot] = ROW_W'(move_loc_rd_row);
      if (!move_loc_rd_valid) begin
        slot_rd_en[0][slot]  = walk_loc_rd_valid && (walk_loc_rd_sub[2:0] == 3'(slot));
        slot_rd_row[0][slot] = ROW_W'(walk_loc_rd_sub >> 3);
      end
      if (check_start) begin
        slot_rd_en[1][slot]  = (merge_loc_head.head.sub[2:0] == 3'(slot));
        slot_rd_row[1][slot] = ROW_W'(merge_loc_head.head.sub >> 3);
      end else if (event_read) begin
        slot_rd_en[1][slot]  = (event_sub_q[2:0] == 3'(slot));
        slot_rd_row[1][slot] = ROW_W'(event_sub_q >> 3);
      end else begin
        slot_rd_en[1][slot]  = child_rd_valid;
        slot_rd_row[1][slot] = child_rd_row;
      end
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    for (genvar slot = 0; slot < LOC_ROW_SUBS; slot++) begin : g_slot
      logic [ENTRY_W-1:0] rd_data;
      logic               rd_corrected;
      logic               unused_corrected;

      // Corrected reads are repaired by the wrapper and found by the scrub
      assign unused_corrected = rd_corrected;

      vhq_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(ENTRY_W),
          .SCRUB(1)
      ) u_ram (
          .clk             (clk),
          .rst_n           (rst_n),
          .rd_en           (slot_rd_en[copy][slot]),
          .rd_addr         (slot_rd_row[copy][slot]),
          .rd_data         (rd_data),
          .rd_corrected    (rd_corrected),
          .rd_uncorrectable(slot_rd_lost[copy][slot]),
          .wr_en           (slot_wr_en[copy][slot]),
          .wr_addr         (slot_wr_row[copy][slot]),
          .wr_data         (slot_wr_data[copy][slot]),
          .init_done       (slot_init_done[copy][slot]),
          .scrub_report    (slot_scrub[copy][slot])
      );

      assign slot_rd_data[copy][slot] = loc_entry_t'(rd_data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loc_init_done <= 1'b0;
    end else begin
      loc_init_done <= (&slot_init_done) && (&held_init_done);
    end
  end

  // ---------------------------------------------------------------------------
  // Move scan answer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_rd_q <= '0;
    end else begin
      move_rd_q <= slot_rd_data[0];
    end
  end

  always_comb begin
    for (int slot = 0; slot < LOC_ROW_SUBS; slot++) begin
      loc_move_rd_data[slot] = move_rd_q[slot].loc;
    end
  end

  // ---------------------------------------------------------------------------
  // Ring walk answer
  // ---------------------------------------------------------------------------

  logic [2:0] walk_slot_q;

  assign loc_walk_rd_ready = !move_loc_rd_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_slot_q <= '0;
    end else if (walk_loc_rd_valid) begin
      walk_slot_q <= walk_loc_rd_sub[2:0];
    end
  end

  always_comb begin
    loc_walk_rd_group = '0;
    loc_walk_rd_loc   = LOC_UNFILED;
    loc_walk_rd_lost  = 1'b0;
    for (int slot = 0; slot < LOC_ROW_SUBS; slot++) begin
      if (walk_slot_q == 3'(slot)) begin
        loc_walk_rd_group = slot_rd_data[0][slot].group;
        loc_walk_rd_loc   = slot_rd_data[0][slot].loc;
        loc_walk_rd_lost  = slot_rd_lost[0][slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head check
  // ---------------------------------------------------------------------------
  // Every head that the port stage takes from a group structure must be a
  // subscriber filed in that group's structure with that head. The writes of
  // the cycle of the read and of the next cycle (the class selector record
  // taken with the head) are not in the read data and are forwarded, and the
  // newest write still waiting stands for the entry. Groups held by a rebuild
  // or a migration are not checked.

  assign check_start = merge_loc_valid && merge_loc_head.head.valid &&
      !(rebuild_busy && (merge_loc_head.group == rebuild_group)) &&
      !(move_busy && (merge_loc_head.group == move_group));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q   <= 1'b0;
      forward_valid_q <= 1'b0;
    end else begin
      check_valid_q   <= check_start;
      forward_valid_q <= csel_write || pending_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_sub_q    <= '0;
      check_group_q  <= '0;
      check_rehead_q <= 1'b0;
      check_cls_q    <= '0;
      check_length_q <= '0;
    end else if (check_start) begin
      check_sub_q    <= merge_loc_head.head.sub;
      check_group_q  <= merge_loc_head.group;
      check_rehead_q <= (merge_loc_head.kind == GROUP_EV_RESELECT);
      check_cls_q    <= merge_loc_head.head.cls;
      check_length_q <= merge_loc_head.head.length;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_q <= '0;
    end else if (csel_write || pending_write) begin
      forward_q <= csel_write ? csel_write_rec : pending_first;
    end
  end

  always_comb begin
    check_entry = '0;
    check_lost  = 1'b0;
    for (int slot = 0; slot < LOC_ROW_SUBS; slot++) begin
      if (check_sub_q[2:0] == 3'(slot)) begin
        check_entry = slot_rd_data[1][slot];
        check_lost  = slot_rd_lost[1][slot];
      end
    end
    if (forward_valid_q && (forward_q.sub == check_sub_q)) begin
      check_entry = forward_q.entry;
      check_lost  = 1'b0;
    end
    for (int place = 0; place < PENDING_DEPTH; place++) begin
      if (pending_valid_q[place] && pending_live_q[place] &&
          (pending_q[place].sub == check_sub_q)) begin
        check_entry = pending_q[place].entry;
        check_lost  = 1'b0;
      end
    end
    if (csel_write && (csel_write_rec.sub == check_sub_q)) begin
      check_entry = csel_write_rec.entry;
      check_lost  = 1'b0;
    end
  end

  // A reselect record may name the head it replaces, when a re-key or a
  // return changed only that head's tier, so its subscriber may already be
  // filed as the head. Any record may name a held head that a re-head put in
  // place and that no record has named or filed since.
  assign check_held_again = prior_reheaded && !prior_lost && (prior_head.sub == check_sub_q);

  assign check_place_bad = (check_rehead_q || check_held_again) ?
      !((check_entry.loc == LOC_STRUCT) || (check_entry.loc == LOC_HEAD)) :
      (check_entry.loc != LOC_STRUCT);

  assign check_fault = check_valid_q && !check_lost && !rehead_late &&
      (check_place_bad || (check_entry.group != check_group_q) ||
       (check_entry.cls != check_cls_q) || (check_entry.length != check_length_q));

  // ---------------------------------------------------------------------------
  // Unmatched engine events
  // ---------------------------------------------------------------------------
  // A served or reselect record that does not name its group's head leaves
  // the group without an answer, so its structure no longer matches the
  // records. The subscriber's group is read from copy 1 in a cycle the head
  // check leaves free, and the group is an audit finding. One event waits at
  // a time, and one that meets it is dropped.

  assign event_read = event_pending_q && !check_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_pending_q <= 1'b0;
      event_sub_q     <= '0;
    end else if (dwrr_loc_event_valid && (!event_pending_q || event_read)) begin
      event_pending_q <= 1'b1;
      event_sub_q     <= dwrr_loc_event_sub;
    end else if (event_read) begin
      event_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_slot_q  <= '0;
    end else begin
      event_valid_q <= event_read;
      if (event_read) begin
        event_slot_q <= event_sub_q[2:0];
      end
    end
  end

  always_comb begin
    event_group = '0;
    event_lost  = 1'b0;
    for (int slot = 0; slot < LOC_ROW_SUBS; slot++) begin
      if (event_slot_q == 3'(slot)) begin
        event_group = slot_rd_data[1][slot].group;
        event_lost  = slot_rd_lost[1][slot];
      end
    end
  end

  assign event_fault = event_valid_q && !event_lost &&
      !(rebuild_busy && (event_group == rebuild_group)) &&
      !(move_busy && (event_group == move_group));

  // ---------------------------------------------------------------------------
  // Service audit
  // ---------------------------------------------------------------------------
  // Its sweep reads copy 1 in the cycles the head check leaves free. Every
  // location write and every head taken touches its subscriber.

  always_comb begin
    for (int slot = 0; slot < LOC_ROW_SUBS; slot++) begin
      child_rd_group[slot] = slot_rd_data[1][slot].group;
      child_rd_loc[slot]   = slot_rd_data[1][slot].loc;
    end
  end

  vhq_integ_child #(
      .NUM_SUBS (NUM_SUBS),
      .NUM_PORTS(NUM_PORTS),
      .TOUCHES  (3)
  ) u_child (
      .clk              (clk),
      .rst_n            (rst_n),
      .watchdog_limit   (integ_loc_limit),
      .port_held        (integ_loc_held),
      .touch_valid      ({check_start, pending_write, csel_write}),
      .touch_sub        ({merge_loc_head.head.sub, pending_first.sub, csel_write_rec.sub}),
      .head_valid       (merge_loc_valid && merge_loc_head.head.valid),
      .head_group       (merge_loc_head.group),
      .watch_child_valid(integ_loc_watch_valid),
      .watch_child_group(integ_loc_watch_group),
      .rebuild_busy     (rebuild_busy),
      .rebuild_group    (rebuild_group),
      .move_busy        (move_busy),
      .move_group       (move_group),
      .child_rd_room    (!check_start && !event_read),
      .child_rd_valid   (child_rd_valid),
      .child_rd_row     (child_rd_row),
      .loc_child_group  (child_rd_group),
      .loc_child_loc    (child_rd_loc),
      .loc_child_lost   (slot_rd_lost[1]),
      .child_fault_valid(child_fault_valid),
      .child_fault_group(child_fault_group)
  );

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  // One audit finding waits at a time, and a finding that meets it is the
  // same fault or is found again. RAM findings of the table and the mirror
  // are taken from the scrub reports one at a time, and a record is sent at
  // most once in 32 cycles so that the unit's holding register in the error
  // log is empty.

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int slot = 0; slot < LOC_ROW_SUBS; slot++) begin
        place_scrub[copy*LOC_ROW_SUBS+slot] = slot_scrub[copy][slot];
      end
    end
    for (int slot = 0; slot < MIRROR_PLACES; slot++) begin
      place_scrub[PLACE_MIRROR+slot] = mirror_loc_scrub[slot];
    end
    place_scrub[PLACE_LAST_HEAD] = rebuild_loc_scrub;
    place_scrub[PLACE_OWED] = rebuild_loc_owed_scrub;
  end

  always_comb begin
    finding_pick_valid = 1'b0;
    finding_pick       = '0;
    for (int place = PLACES - 1; place >= 0; place--) begin
      if (place_scrub[place].corrected || place_scrub[place].uncorrectable) begin
        finding_pick_valid = 1'b1;
        finding_pick       = PLACE_W'(place);
      end
    end
  end

  // A walk finding of a group that a rebuild or a migration holds is the
  // fault being mended.
  assign walk_fault = audit_loc_valid && !(rebuild_busy && (audit_loc_group == rebuild_group)) &&
      !(move_busy && (audit_loc_group == move_group));

  assign send = errlog_slot_free && (gap_q == '0) && (audit_valid_q || finding_valid_q);
  assign send_audit = audit_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      audit_valid_q <= 1'b0;
      audit_group_q <= '0;
    end else if (send && send_audit) begin
      audit_valid_q <= 1'b0;
    end else if (check_fault && !audit_valid_q) begin
      audit_valid_q <= 1'b1;
      audit_group_q <= check_group_q;
    end else if (walk_fault && !audit_valid_q) begin
      audit_valid_q <= 1'b1;
      audit_group_q <= audit_loc_group;
    end else if (event_fault && !audit_valid_q) begin
      audit_valid_q <= 1'b1;
      audit_group_q <= event_group;
    end else if (child_fault_valid && !audit_valid_q) begin
      audit_valid_q <= 1'b1;
      audit_group_q <= child_fault_group;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finding_valid_q <= 1'b0;
      finding_q       <= '0;
    end else if (send && !send_audit) begin
      finding_valid_q <= 1'b0;
    end else if (finding_pick_valid && !finding_valid_q) begin
      finding_valid_q  <= 1'b1;
      finding_q.source <= SRC_INTEG;
      if (finding_pick == PLACE_W'(PLACE_OWED)) begin
        finding_q.ram <= IRAM_OWED;
      end else if (finding_pick == PLACE_W'(PLACE_LAST_HEAD)) begin
        finding_q.ram <= IRAM_LAST_HEAD;
      end else if (finding_pick >= PLACE_W'(PLACE_MIRROR)) begin
        finding_q.ram <= IRAM_MIRROR;
      end else begin
        finding_q.ram <= IRAM_LOC;
      end
      finding_q.index <= QUEUE_W'(place_scrub[finding_pick].row);
      if (place_scrub[finding_pick].corrected && place_scrub[finding_pick].uncorrectable) begin
        finding_q.cause <= ERR_RAM_REPAIRED;
      end else if (place_scrub[finding_pick].uncorrectable) begin
        finding_q.cause <= ERR_RAM_UNCORRECTED;
      end else begin
        finding_q.cause <= ERR_RAM_CORRECTED;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (send) begin
      gap_q <= GAP_W'(RECORD_GAP);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  assign loc_errlog_valid = send;

  always_comb begin
    loc_errlog_rec = finding_q;
    if (send_audit) begin
      loc_errlog_rec = '{
          cause: ERR_AUDIT,
          source: SRC_INTEG,
          ram: IRAM_LOC,
          index: QUEUE_W'(audit_group_q)
      };
    end
  end

endmodule
