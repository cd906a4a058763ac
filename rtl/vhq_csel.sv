// =============================================================================
// vhq_csel.sv
// Class selector: class rows, stamping and head choice
// =============================================================================

module vhq_csel
  import vhq_pkg::*;
  import vhq_stamp_pkg::*;
  import vhq_csel_pkg::*;
  import vhq_shaper_pkg::*;
#(
    parameter int unsigned NUM_SUBS  = 2048,
    parameter int unsigned NUM_PORTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic lane_event,
    output logic csel_init_done,
    input logic active_bank,
    // queue table
    input logic qtab_csel_event_valid,
    output logic qtab_csel_event_ready,
    input sub_event_t qtab_csel_event,
    input queue_ahead_t [CLASSES-1:0] qtab_csel_ahead,
    input logic qtab_csel_look_valid,
    input look_fill_t qtab_csel_look,
    // served records of the head-choice loop
    input logic port_csel_serve_valid,
    output logic port_csel_serve_ready,
    input decide_t port_csel_serve,
    // reselects from the port stage
    input logic port_csel_reselect_valid,
    output logic port_csel_reselect_ready,
    input reselect_t port_csel_reselect,
    // allowed classes per port (gate open and not paused)
    input logic [NUM_PORTS-1:0][CLASSES-1:0] port_csel_allowed,
    // configuration
    output logic csel_reconf_subcfg_rd_en,
    output logic csel_reconf_subcfg_bank,
    output logic [SUB_W-1:0] csel_reconf_subcfg_sub,
    input sub_cfg_t reconf_csel_subcfg,
    input class_profile_t [1:0][CLASS_PROFILES-1:0] reconf_class_profile,
    // shaper answers and subscriber returns
    input logic shaper_csel_answer_valid,
    input shaper_answer_t shaper_csel_answer,
    input logic shaper_csel_return_valid,
    output logic shaper_csel_return_ready,
    input shaper_return_t shaper_csel_return,
    // group structure
    output logic csel_dwrr_head_valid,
    input logic csel_dwrr_head_ready,
    output sub_head_t csel_dwrr_head,
    // class backlog changes
    output logic csel_port_backlog_valid,
    output logic [GROUP_W-1:0] csel_port_backlog_group,
    output logic [CLASS_W-1:0] csel_port_backlog_cls,
    output logic csel_port_backlog_up,
    output logic [SUB_W-1:0] csel_port_backlog_sub,
    // indirect access (TBL_CLASS_ROW)
    input logic csr_csel_ind_valid,
    input ind_req_t csr_csel_ind,
    output logic csel_csr_ind_valid,
    output ind_rsp_t csel_csr_ind,
    output logic [REKEY_COUNT_W-1:0] csel_csr_rekeys,
    // errors
    output logic csel_errlog_valid,
    output err_rec_t csel_errlog_rec,
    output vhq_ram_pkg::scrub_report_t [2:0] csel_integ_scrub
);

  localparam int unsigned ROW_ADDR_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned OUTQ_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(OUTQ_DEPTH + 1);
  localparam int unsigned HAZARD_STAGES = 5;
  localparam int unsigned FORWARD_STAGES = 2;
  localparam int unsigned SERVE_SLOTS = 8;
  localparam int unsigned SERVE_COUNT_W = $clog2(SERVE_SLOTS + 1);
  localparam int unsigned SERVE_CHOICES = SERVE_SLOTS + 1;
  localparam int unsigned SERVE_INDEX_W = $clog2(SERVE_CHOICES);
  // An answer can arrive for any record taken and not yet paired, which is
  // one in the input buffer or one holding an output-queue entry.
  localparam int unsigned ANSWER_SLOTS = SERVE_SLOTS + OUTQ_DEPTH;
  localparam int unsigned EVENT_SOURCES = 4;

  typedef enum logic [1:0] {
    SOURCE_ACTIVATE = 2'd0,
    SOURCE_TABLE    = 2'd1,
    SOURCE_RESTORE  = 2'd2,
    SOURCE_RETURN   = 2'd3
  } event_source_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // class-row RAM
  logic                                          ram_rd_en;
  logic           [   ROW_ADDR_W-1:0]            ram_rd_addr;
  class_row_t                                    ram_rd_data;
  logic                                          ram_rd_corrected;
  logic                                          ram_rd_uncorrectable;
  logic                                          ram_wr_en;
  logic           [   ROW_ADDR_W-1:0]            ram_wr_addr;
  class_row_t                                    ram_wr_data;
  logic                                          ram_init_done;

  // entry and arbitration
  logic                                          event_activate;
  logic                                          event_busy;
  logic                                          reselect_busy;
  logic                                          table_busy;
  logic                                          restore_busy;
  logic                                          return_busy;
  logic                                          event_go;
  logic                                          reselect_go;
  logic                                          table_go;
  logic                                          restore_go;
  logic                                          return_go;
  logic                                          return_owed;
  logic                                          return_held_q;
  shaper_return_t                                return_q;
  logic                                          activate_go;
  logic                                          grant_served;
  logic                                          grant_activate;
  logic                                          grant_reselect;
  logic                                          grant_table;
  logic                                          grant_restore;
  logic                                          grant_return;
  logic           [EVENT_SOURCES-1:0]            event_request;
  logic           [EVENT_SOURCES-1:0]            event_grant;
  logic                                          prefer_reselect_q;
  event_source_e                                 event_last_q;
  logic                                          init_done;
  logic                                          credit_free;
  logic                                          valid_s0;
  op_t                                           op_s0;

  // serve input buffer
  logic           [  SERVE_SLOTS-1:0]            serve_held_q;
  decide_t        [  SERVE_SLOTS-1:0]            serve_slot_q;
  logic           [  SERVE_SLOTS-1:0]            serve_held_next;
  decide_t        [  SERVE_SLOTS-1:0]            serve_slot_next;
  logic           [SERVE_COUNT_W-1:0]            serve_count;
  logic           [SERVE_CHOICES-1:0]            serve_offered;
  decide_t        [SERVE_CHOICES-1:0]            serve_offer;
  logic           [SERVE_CHOICES-1:0]            serve_blocked;
  logic           [SERVE_CHOICES-1:0]            serve_pick;
  logic           [SERVE_INDEX_W-1:0]            serve_index;
  logic                                          serve_valid;
  logic                                          serve_passing;
  decide_t                                       serve_head;
  logic                                          serve_push;
  logic                                          serve_pop;
  logic                                          view_buffered;
  logic                                          look_write_valid;
  logic           [        SUB_W-1:0]            look_write_sub;

  // head-choice loop
  logic                                          retry_writing;
  logic                                          look_init_done;
  logic                                          event_view;
  logic                                          view_owed;
  logic                                          view_wakes;
  logic                                          view_hold;
  logic                                          view_refresh;
  logic                                          view_taken;
  logic                                          wake_go;
  logic                                          serve_go;
  logic                                          serve_owed;
  logic                                          grant_serve;
  logic                                          grant_wake;
  logic                                          grant_retry;
  logic                                          retry_valid;
  decide_t                                       retry_decide;
  logic                                          retry_go;
  logic                                          retry_busy;
  logic                                          event_idle;
  logic                                          park_full;
  logic                                          park_last;
  logic                                          park_s1;
  logic                                          lone_s1;
  logic                                          view_converts;
  logic                                          view_activates;
  logic                                          look_fill_waiting;
  logic           [        LEN_W-1:0]            look_length_s1;
  op_t                                           op_next_s1;

  // deferred lists
  logic                                          defer_init_done;
  logic                                          restore_valid;
  logic           [       PORT_W-1:0]            restore_port;
  logic           [        SUB_W-1:0]            restore_sub;
  logic                                          defer_walking;
  logic                                          defer_rd_corrected;
  logic                                          defer_rd_uncorrectable;
  logic           [        SUB_W-1:0]            defer_rd_sub;
  logic                                          defer_rd_look;

  // hazards and credits
  logic           [HAZARD_STAGES-1:0]            inflight_valid_q;
  logic           [HAZARD_STAGES-1:0][SUB_W-1:0] inflight_sub_q;
  logic           [     CREDIT_W-1:0]            credit_used_q;
  logic                                          credit_take;

  // row forwarding into stage 1
  logic                                          written_q;
  logic           [        SUB_W-1:0]            written_sub_q;
  class_row_t                                    written_row_q;
  logic                                          forward_s5;
  logic                                          forward_written;
  class_row_t                                    row_s1;
  logic                                          corrected_s1;
  logic                                          uncorrectable_s1;

  // stages 1 and 2
  logic                                          valid_s1;
  op_t                                           op_s1;
  logic                                          valid_s2;
  op_t                                           op_s2;
  class_row_t                                    row_s2;
  sub_cfg_t                                      cfg_s2;
  logic                                          corrected_s2;
  logic                                          uncorrectable_s2;

  // stage 4
  logic                                          valid_s4;
  op_t                                           op_s4;
  sub_cfg_t                                      cfg_s4;
  class_row_t                                    row_s4;
  logic           [      CLASSES-1:0]            announced_old_s4;
  logic           [ FAIR_CLASSES-1:0]            behind_s4;
  logic           [ FAIR_CLASSES-1:0]            min_start_s4;
  logic           [ FAIR_CLASSES-1:0]            unblocked_s4;
  ext_stamp_t     [ FAIR_CLASSES-1:0]            start_ext_s4;
  ext_stamp_t                                    advanced_s4;
  ext_stamp_t                                    sub_base_s4;
  ext_stamp_t     [      CLASSES-1:0]            sub_finish_s4;
  logic           [       PORT_W-1:0]            config_port_s4;
  logic           [      GROUP_W-1:0]            group_s4;
  logic           [      CLASSES-1:0]            candidates_s4;
  logic                                          choice_valid_s4;
  logic           [      CLASS_W-1:0]            choice_cls_s4;
  logic                                          emit_s4;
  logic                                          send_s4;
  class_row_t                                    row_new_s4;
  sub_head_t                                     head_out_s4;
  logic                                          backlog_change_s4;
  logic                                          from_config_s4;
  logic                                          append_s4;

  // stage 5
  logic                                          valid_s5;
  op_t                                           op_s5;
  class_row_t                                    row_new_s5;
  sub_head_t                                     head_out_s5;
  logic                                          emit_s5;
  logic                                          send_s5;
  out_entry_t                                    entry_s5;
  logic                                          unshaped_s5;
  logic                                          queue_valid;
  logic                                          queue_ready;
  out_entry_t                                    queue_entry;
  logic                                          drop_s5;
  logic                                          append_s5;
  logic           [       PORT_W-1:0]            append_port_s5;
  logic                                          backlog_valid_q;
  logic           [      GROUP_W-1:0]            backlog_group_q;
  logic           [      CLASS_W-1:0]            backlog_cls_q;
  logic                                          backlog_up_q;
  logic           [        SUB_W-1:0]            backlog_sub_q;
  logic           [     CREDIT_W-1:0]            outq_count;

  // table access
  logic                                          table_request;
  logic                                          table_refuse;
  logic                                          table_pending_q;
  logic                                          table_write_q;
  logic           [        SUB_W-1:0]            table_row_q;
  class_row_t                                    table_data_q;
  logic                                          table_error_q;
  logic                                          table_refused_q;

  // ---------------------------------------------------------------------------
  // Class-row RAM
  // ---------------------------------------------------------------------------

  vhq_ram_1r1w #(
      .DEPTH (NUM_SUBS),
      .WIDTH (CLASS_ROW_W),
      .MIRROR(0),
      .SCRUB (1)
  ) u_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (ram_rd_en),
      .rd_addr         (ram_rd_addr),
      .rd_data         (ram_rd_data),
      .rd_corrected    (ram_rd_corrected),
      .rd_uncorrectable(ram_rd_uncorrectable),
      .wr_en           (ram_wr_en),
      .wr_addr         (ram_wr_addr),
      .wr_data         (ram_wr_data),
      .init_done       (ram_init_done),
      .scrub_report    (csel_integ_scrub[0])
  );

  assign init_done = ram_init_done && defer_init_done && look_init_done;

  assign csel_init_done = init_done;

  // ---------------------------------------------------------------------------
  // Deferred lists
  // ---------------------------------------------------------------------------

  vhq_csel_defer #(
      .NUM_SUBS (NUM_SUBS),
      .NUM_PORTS(NUM_PORTS)
  ) u_defer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lane_event            (lane_event),
      .defer_init_done       (defer_init_done),
      .port_csel_allowed     (port_csel_allowed),
      .defer_append          (append_s5),
      .defer_append_port     (append_port_s5),
      .defer_append_sub      (op_s5.decide.sub),
      .defer_restore_valid   (restore_valid),
      .defer_restore_port    (restore_port),
      .defer_restore_sub     (restore_sub),
      .defer_restore_take    (grant_restore),
      .defer_walking         (defer_walking),
      .defer_rd_corrected    (defer_rd_corrected),
      .defer_rd_uncorrectable(defer_rd_uncorrectable),
      .defer_rd_sub          (defer_rd_sub),
      .defer_rd_look         (defer_rd_look),
      .loop_take             (grant_serve),
      .loop_take_group       (serve_head.group),
      .loop_query_group      (serve_head.group),
      .loop_query_owed       (serve_owed),
      .view_take             (view_taken),
      .view_take_group       (qtab_csel_event.decide.group),
      .view_query_group      (qtab_csel_event.decide.group),
      .view_query_owed       (view_owed),
      .view_query_wakes      (view_wakes),
      .view_query_sub        (qtab_csel_event.decide.sub),
      .view_query_cls        (qtab_csel_event.decide.cls),
      .view_query_frame      (qtab_csel_event.view[qtab_csel_event.decide.cls].head_valid),
      .view_query_converts   (view_converts),
      .look_init_done        (look_init_done),
      .view_take_sub         (qtab_csel_event.decide.sub),
      .view_take_ahead       (qtab_csel_ahead),
      .look_fill_valid       (qtab_csel_look_valid),
      .look_fill             (qtab_csel_look),
      .look_read             (grant_serve || grant_retry),
      .look_read_sub         (grant_retry ? retry_decide.sub : serve_head.sub),
      .look_write_valid      (look_write_valid),
      .look_write_sub        (look_write_sub),
      .retry_writing         (retry_writing),
      .look_fill_waiting     (look_fill_waiting),
      .loop_s1               (valid_s1 && op_s1.loop),
      .loop_decide_s1        (op_s1.decide),
      .loop_behind_s1        (op_s1.behind),
      .loop_head_seq_s1      (row_s1.head_seq[op_s1.decide.cls]),
      .park_s1               (park_s1),
      .lone_s1               (lone_s1),
      .look_length_s1        (look_length_s1),
      .park_full             (park_full),
      .park_last             (park_last),
      .retry_valid           (retry_valid),
      .retry_decide          (retry_decide),
      .retry_take            (grant_retry),
      .defer_scrub           (csel_integ_scrub[2:1])
  );

  // ---------------------------------------------------------------------------
  // Serve input buffer
  // ---------------------------------------------------------------------------

  // The port's decision register is freed whenever a slot is free, so a
  // subscriber hazard or full parking slots stall this buffer and not every
  // later decision. Slot 0 is the oldest record, and the record offered by
  // the port counts as the youngest. The oldest record that is free of
  // hazards goes first, unless an older record of its group is still held,
  // so records of one group keep their order and never wait for another
  // group.
  always_comb begin
    serve_count = '0;
    for (int slot = 0; slot < SERVE_SLOTS; slot++) begin
      serve_count += SERVE_COUNT_W'(serve_held_q[slot]);
    end
  end

  assign port_csel_serve_ready = init_done && !serve_held_q[SERVE_SLOTS-1];

  always_comb begin
    serve_offered = {port_csel_serve_valid && port_csel_serve_ready, serve_held_q};
    serve_offer   = {port_csel_serve, serve_slot_q};
    for (int choice = 0; choice < SERVE_CHOICES; choice++) begin
      serve_blocked[choice] = look_write_valid && (look_write_sub == serve_offer[choice].sub);
      for (int stage = 0; stage < HAZARD_STAGES - FORWARD_STAGES; stage++) begin
        serve_blocked[choice] |= inflight_valid_q[stage] &&
            (inflight_sub_q[stage] == serve_offer[choice].sub);
      end
      for (int older = 0; older < choice; older++) begin
        serve_blocked[choice] |= serve_offered[older] &&
            (serve_offer[older].group == serve_offer[choice].group);
      end
    end
  end

  always_comb begin
    serve_pick  = '0;
    serve_index = '0;
    for (int choice = SERVE_CHOICES - 1; choice >= 0; choice--) begin
      if (serve_offered[choice] && !serve_blocked[choice]) begin
        serve_pick = '0;
        serve_pick[choice] = 1'b1;
        serve_index = SERVE_INDEX_W'(choice);
      end
    end
  end

  assign serve_valid = serve_pick != '0;
  assign serve_passing = serve_held_q[0] && !serve_pick[0];
  assign serve_head = serve_offer[serve_index];
  assign serve_pop = grant_serve && !serve_pick[SERVE_SLOTS];
  assign serve_push = port_csel_serve_valid && port_csel_serve_ready &&
      !(grant_serve && serve_pick[SERVE_SLOTS]);

  always_comb begin
    serve_held_next = serve_held_q;
    serve_slot_next = serve_slot_q;
    if (serve_pop) begin
      for (int slot = 0; slot < SERVE_SLOTS; slot++) begin
        if (32'(slot) >= 32'(serve_index)) begin
          serve_held_next[slot] = (slot < SERVE_SLOTS - 1) ? serve_held_q[slot+1] : 1'b0;
          if (slot < SERVE_SLOTS - 1) begin
            serve_slot_next[slot] = serve_slot_q[slot+1];
          end
        end
      end
    end
    if (serve_push) begin
      for (int slot = 0; slot < SERVE_SLOTS; slot++) begin
        if (32'(slot) == 32'(serve_count) - 32'(serve_pop)) begin
          serve_held_next[slot] = 1'b1;
          serve_slot_next[slot] = port_csel_serve;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serve_held_q <= '0;
    end else begin
      serve_held_q <= serve_held_next;
    end
  end

  always_ff @(posedge clk) begin
    if (serve_push || serve_pop) begin
      serve_slot_q <= serve_slot_next;
    end
  end

  // A view with no record owed belongs to a record still in the buffer.
  always_comb begin
    view_buffered = 1'b0;
    for (int slot = 0; slot < SERVE_SLOTS; slot++) begin
      view_buffered |= serve_held_q[slot] &&
          (serve_slot_q[slot].group == qtab_csel_event.decide.group);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: lanes, hazards and arbitration
  // ---------------------------------------------------------------------------

  // A record whose subscriber is in stages 1 to 3 waits. One in stage 4 or 5
  // writes its row by the time the new record reaches stage 1, which takes
  // the row from the write instead of the RAM. An indirect access waits for
  // every stage to stay off the forwarding path.
  always_comb begin
    event_busy    = 1'b0;
    reselect_busy = 1'b0;
    table_busy    = 1'b0;
    restore_busy  = 1'b0;
    return_busy   = 1'b0;
    retry_busy    = 1'b0;
    for (int stage = 0; stage < HAZARD_STAGES - FORWARD_STAGES; stage++) begin
      event_busy |= inflight_valid_q[stage] &&
          (inflight_sub_q[stage] == qtab_csel_event.decide.sub);
      reselect_busy |= inflight_valid_q[stage] && (inflight_sub_q[stage] == port_csel_reselect.sub);
      restore_busy |= inflight_valid_q[stage] && (inflight_sub_q[stage] == restore_sub);
      return_busy |= inflight_valid_q[stage] && (inflight_sub_q[stage] == return_q.node);
      retry_busy |= inflight_valid_q[stage] && (inflight_sub_q[stage] == retry_decide.sub);
    end
    for (int stage = 0; stage < HAZARD_STAGES; stage++) begin
      table_busy |= inflight_valid_q[stage] && (inflight_sub_q[stage] == table_row_q);
    end
  end

  assign event_activate = (qtab_csel_event.kind == SUB_EV_ACTIVATE);

  // A view of a decision whose loop record has been taken only refreshes the
  // look-ahead, unless it completes a parked record. A view that no loop
  // record waits for is a served record of its own, as the queue table sends
  // them while the port's decisions do not reach the class selector. A view
  // waits while its own record is buffered, while a record of its group may
  // enter stage 0 and while one is in stage 1, where it may still park.
  assign event_view = (qtab_csel_event.kind == SUB_EV_SERVED);
  assign view_hold = (valid_s1 && op_s1.loop &&
                     (op_s1.decide.group == qtab_csel_event.decide.group)) ||
      (serve_go && (serve_head.group == qtab_csel_event.decide.group)) ||
      (view_buffered && !view_owed);
  assign view_refresh = init_done && qtab_csel_event_valid && event_view && view_owed &&
      !view_wakes && !view_converts && !view_hold;

  // The view of a record that proceeded with its class emptied and that shows
  // a head in that class enters as an activation of the class.
  assign view_activates = event_view && view_owed && view_converts && !view_wakes && !view_hold;

  assign event_go = init_done && qtab_csel_event_valid && credit_free &&
      (event_activate == lane_event) && !event_busy && !(event_view && (view_owed || view_hold));
  assign wake_go = init_done && qtab_csel_event_valid && event_view && view_owed && view_wakes &&
      !view_hold && !event_busy;
  assign retry_go = init_done && retry_valid && !retry_busy && !retry_writing;
  // A record that passes an older held record never takes the last parking
  // slot. Its view queues behind the view of the older record, which is held
  // while that record is buffered, so parked passers alone could keep the
  // older record out for good.
  assign serve_go = init_done && serve_valid && credit_free && !park_full &&
      !(serve_passing && park_last);
  assign reselect_go = init_done && port_csel_reselect_valid && credit_free &&
      !lane_event && !reselect_busy;
  assign table_go = table_pending_q && lane_event && !table_busy;
  assign restore_go = init_done && restore_valid && credit_free && lane_event && !restore_busy;
  assign return_go = init_done && return_held_q && credit_free && lane_event && !return_busy &&
      !return_owed;
  // An activation never depends on the views owed, which keeps the group
  // lookup off the event-lane grants.
  assign activate_go = init_done && qtab_csel_event_valid && credit_free && lane_event &&
      (event_activate || view_activates) && !event_busy;
  assign event_idle = lane_event && !activate_go && !table_go && !restore_go && !return_go;

  // The decision lane alternates served records and reselects when both are
  // waiting. Views that complete records go before new loop records, because
  // they are older. Served records also take event-lane cycles that no event
  // source claims. The event lane serves its four sources in turn after the
  // last one granted.
  assign grant_served = !lane_event && event_go && !(reselect_go && prefer_reselect_q);
  assign grant_wake = (!lane_event || event_idle) && wake_go &&
      !(!lane_event && reselect_go && prefer_reselect_q);
  assign grant_retry = (!lane_event || (event_idle && !look_fill_waiting)) && retry_go && !wake_go &&
      !(!lane_event && (event_go || (reselect_go && prefer_reselect_q)));
  assign grant_serve = (!lane_event || (event_idle && !look_fill_waiting)) && serve_go &&
      !wake_go && !retry_go &&
      !(!lane_event && (event_go || (reselect_go && prefer_reselect_q)));
  assign grant_reselect = reselect_go &&
      !((event_go || wake_go || retry_go || serve_go) && !prefer_reselect_q);

  assign event_request = {return_go, restore_go, table_go, activate_go};

  always_comb begin
    logic [1:0] source;
    event_grant = '0;
    for (int step = 1; step <= EVENT_SOURCES; step++) begin
      source = 2'(event_last_q) + 2'(step);
      if (event_request[source] && (event_grant == '0)) begin
        event_grant[source] = 1'b1;
      end
    end
  end

  assign grant_activate = event_grant[SOURCE_ACTIVATE];
  assign grant_table    = event_grant[SOURCE_TABLE];
  assign grant_restore  = event_grant[SOURCE_RESTORE];
  assign grant_return   = event_grant[SOURCE_RETURN];

  assign view_taken = qtab_csel_event_valid && event_view && qtab_csel_event_ready;
  assign qtab_csel_event_ready = grant_served || grant_activate || grant_wake || view_refresh;
  assign port_csel_reselect_ready = grant_reselect;

  // A return is held in a register before it competes, so that its subscriber
  // compares start from a flop. Returns use event-lane cycles only, so taking
  // one every other cycle costs nothing.
  assign shaper_csel_return_ready = !return_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_held_q <= 1'b0;
    end else if (grant_return) begin
      return_held_q <= 1'b0;
    end else if (shaper_csel_return_valid) begin
      return_held_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (shaper_csel_return_valid && !return_held_q) begin
      return_q <= shaper_csel_return;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_reselect_q <= 1'b0;
      event_last_q      <= SOURCE_RESTORE;
    end else begin
      if (!lane_event && (grant_served || grant_wake || grant_retry || grant_serve ||
                          grant_reselect)) begin
        prefer_reselect_q <= !grant_reselect;
      end
      if (grant_activate) begin
        event_last_q <= SOURCE_ACTIVATE;
      end else if (grant_table) begin
        event_last_q <= SOURCE_TABLE;
      end else if (grant_restore) begin
        event_last_q <= SOURCE_RESTORE;
      end else if (grant_return) begin
        event_last_q <= SOURCE_RETURN;
      end
    end
  end

  always_comb begin
    op_s0             = '0;
    op_s0.decide.tier = TIER_COMMITTED;
    if (grant_served || grant_wake || grant_activate) begin
      op_s0.kind = grant_activate ? OP_ACTIVATE : OP_SERVED;
      op_s0.decide = qtab_csel_event.decide;
      op_s0.next_valid = qtab_csel_event.view[qtab_csel_event.decide.cls].head_valid;
      op_s0.next_length = qtab_csel_event.view[qtab_csel_event.decide.cls].head_length;
      op_s0.class_select[qtab_csel_event.decide.cls] = 1'b1;
      if (grant_activate && event_view) begin
        op_s0.decide        = '0;
        op_s0.decide.sub    = qtab_csel_event.decide.sub;
        op_s0.decide.cls    = qtab_csel_event.decide.cls;
        op_s0.decide.length = qtab_csel_event.view[qtab_csel_event.decide.cls].head_length;
        op_s0.decide.tier   = TIER_COMMITTED;
      end
      if (grant_activate) begin
        op_s0.decide.cfg_bank = active_bank;
        op_s0.next_valid      = 1'b1;
        op_s0.next_length     = op_s0.decide.length;
        op_s0.next_seq        = qtab_csel_ahead[qtab_csel_event.decide.cls].head_seq;
      end
    end else if (grant_retry) begin
      op_s0.kind                           = OP_SERVED;
      op_s0.decide                         = retry_decide;
      op_s0.class_select[retry_decide.cls] = 1'b1;
      op_s0.loop                           = 1'b1;
    end else if (grant_serve) begin
      op_s0.kind                         = OP_SERVED;
      op_s0.decide                       = serve_head;
      op_s0.class_select[serve_head.cls] = 1'b1;
      op_s0.loop                         = 1'b1;
      op_s0.behind                       = serve_owed;
    end else if (grant_reselect) begin
      op_s0.kind            = OP_RESELECT;
      op_s0.decide.group    = port_csel_reselect.group;
      op_s0.decide.port     = port_csel_reselect.port;
      op_s0.decide.sub      = port_csel_reselect.sub;
      op_s0.decide.cfg_bank = port_csel_reselect.cfg_bank;
      op_s0.allowed         = port_csel_reselect.allowed;
      op_s0.excluded        = port_csel_reselect.excluded;
    end else if (grant_restore) begin
      op_s0.kind            = OP_RESTORE;
      op_s0.decide.port     = restore_port;
      op_s0.decide.sub      = restore_sub;
      op_s0.decide.cfg_bank = active_bank;
    end else if (grant_return) begin
      op_s0.kind            = OP_RETURN;
      op_s0.decide.sub      = return_q.node;
      op_s0.decide.cfg_bank = active_bank;
      if (return_q.kind == RETURN_SUB_UNSHAPED) begin
        op_s0.origin      = ORIGIN_UNSHAPED;
        op_s0.decide.tier = return_q.tier;
      end else begin
        op_s0.origin = ORIGIN_COMMITTED;
      end
    end else begin
      op_s0.kind       = OP_TABLE;
      op_s0.decide.sub = table_row_q;
    end
  end

  assign valid_s0    = grant_served || grant_wake || grant_retry || grant_serve || grant_activate ||
      grant_reselect || grant_table || grant_restore || grant_return;

  assign ram_rd_en = valid_s0;
  assign ram_rd_addr = ROW_ADDR_W'(op_s0.decide.sub);

  assign csel_reconf_subcfg_rd_en = valid_s0 && (op_s0.kind != OP_TABLE);
  assign csel_reconf_subcfg_bank = op_s0.decide.cfg_bank;
  assign csel_reconf_subcfg_sub = op_s0.decide.sub;

  // ---------------------------------------------------------------------------
  // Hazard window and output reservations
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_valid_q <= '0;
    end else begin
      inflight_valid_q <= {inflight_valid_q[HAZARD_STAGES-2:0], valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    inflight_sub_q <= {inflight_sub_q[HAZARD_STAGES-2:0], op_s0.decide.sub};
  end

  // Every record that can produce a head reserves a queue entry on entry. An
  // activation or restore that sends nothing returns its entry in stage 5.
  // A parked record keeps its entry, so the view that completes it takes
  // none.
  assign credit_take = grant_served || grant_serve || grant_activate || grant_reselect ||
      grant_restore || grant_return;

  // ---------------------------------------------------------------------------
  // Stages 1 and 2: row and configuration read
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
      valid_s2 <= valid_s1 && !park_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      op_s1 <= op_s0;
    end
  end

  // Row forwarding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= 1'b0;
    end else begin
      written_q <= ram_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_wr_en) begin
      written_sub_q <= op_s5.decide.sub;
      written_row_q <= ram_wr_data;
    end
  end

  assign forward_s5 = ram_wr_en && (op_s5.decide.sub == op_s1.decide.sub);
  assign forward_written = written_q && (written_sub_q == op_s1.decide.sub);

  always_comb begin
    row_s1           = ram_rd_data;
    corrected_s1     = ram_rd_corrected;
    uncorrectable_s1 = ram_rd_uncorrectable;
    if (forward_s5 || forward_written) begin
      row_s1           = forward_s5 ? ram_wr_data : written_row_q;
      corrected_s1     = 1'b0;
      uncorrectable_s1 = 1'b0;
    end
  end

  always_comb begin
    op_next_s1 = op_s1;
    if (op_s1.loop) begin
      op_next_s1.next_valid  = !lone_s1;
      op_next_s1.next_length = look_length_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      op_s2            <= op_next_s1;
      row_s2           <= row_s1;
      cfg_s2           <= reconf_csel_subcfg;
      corrected_s2     <= corrected_s1;
      uncorrectable_s2 <= uncorrectable_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 4: stamps and virtual-time tests
  // ---------------------------------------------------------------------------

  vhq_csel_stamp #(
      .NUM_PORTS(NUM_PORTS)
  ) u_stamp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .valid_s1            (valid_s1),
      .op_s1               (op_next_s1),
      .row_s1              (row_s1),
      .valid_s2            (valid_s2),
      .op_s2               (op_s2),
      .row_s2              (row_s2),
      .cfg_s2              (cfg_s2),
      .cfg_s1              (reconf_csel_subcfg),
      .reconf_class_profile(reconf_class_profile),
      .port_csel_allowed   (port_csel_allowed),
      .valid_s4            (valid_s4),
      .op_s4               (op_s4),
      .cfg_s4              (cfg_s4),
      .row_s4              (row_s4),
      .announced_old_s4    (announced_old_s4),
      .behind_s4           (behind_s4),
      .min_start_s4        (min_start_s4),
      .unblocked_s4        (unblocked_s4),
      .start_ext_s4        (start_ext_s4),
      .advanced_s4         (advanced_s4),
      .sub_base_s4         (sub_base_s4),
      .sub_finish_s4       (sub_finish_s4)
  );

  // ---------------------------------------------------------------------------
  // Stage 4: virtual time and head choice
  // ---------------------------------------------------------------------------

  vhq_csel_choose #(
      .NUM_PORTS(NUM_PORTS)
  ) u_choose (
      .port_csel_allowed(port_csel_allowed),
      .valid_s4         (valid_s4),
      .op_s4            (op_s4),
      .cfg_s4           (cfg_s4),
      .row_s4           (row_s4),
      .announced_old_s4 (announced_old_s4),
      .behind_s4        (behind_s4),
      .min_start_s4     (min_start_s4),
      .unblocked_s4     (unblocked_s4),
      .start_ext_s4     (start_ext_s4),
      .advanced_s4      (advanced_s4),
      .sub_base_s4      (sub_base_s4),
      .sub_finish_s4    (sub_finish_s4),
      .candidates_s4    (candidates_s4),
      .choice_valid_s4  (choice_valid_s4),
      .choice_cls_s4    (choice_cls_s4),
      .row_new_s4       (row_new_s4),
      .head_out_s4      (head_out_s4),
      .emit_s4          (emit_s4),
      .send_s4          (send_s4),
      .from_config_s4   (from_config_s4),
      .append_s4        (append_s4),
      .config_port_s4   (config_port_s4),
      .backlog_change_s4(backlog_change_s4),
      .group_s4         (group_s4)
  );

  // ---------------------------------------------------------------------------
  // Stage 5: row write, head and backlog outputs
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5        <= 1'b0;
      emit_s5         <= 1'b0;
      drop_s5         <= 1'b0;
      append_s5       <= 1'b0;
      backlog_valid_q <= 1'b0;
    end else begin
      valid_s5        <= valid_s4;
      emit_s5         <= valid_s4 && emit_s4;
      drop_s5         <= valid_s4 && from_config_s4 && !emit_s4;
      append_s5       <= valid_s4 && append_s4;
      backlog_valid_q <= backlog_change_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      op_s5          <= op_s4;
      send_s5        <= send_s4;
      unshaped_s5    <= cfg_s4.shaper_profile == '0;
      append_port_s5 <= config_port_s4;
      row_new_s5     <= row_new_s4;
      head_out_s5    <= head_out_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (backlog_change_s4) begin
      backlog_group_q <= group_s4;
      backlog_cls_q   <= op_s4.decide.cls;
      backlog_up_q    <= row_s4.announced[op_s4.decide.cls];
      backlog_sub_q   <= op_s4.decide.sub;
    end
  end

  assign ram_wr_en         = valid_s5 && ((op_s5.kind != OP_TABLE) || table_write_q);
  assign ram_wr_addr       = ROW_ADDR_W'(op_s5.decide.sub);
  assign ram_wr_data       = (op_s5.kind == OP_TABLE) ? table_data_q : row_new_s5;

  assign entry_s5.origin   = op_s5.origin;
  assign entry_s5.send     = send_s5;
  assign entry_s5.unshaped = unshaped_s5;
  assign entry_s5.head     = head_out_s5;

  vhq_csel_outq #(
      .DEPTH(OUTQ_DEPTH),
      .WIDTH($bits(out_entry_t))
  ) u_outq (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (emit_s5),
      .in_data     (entry_s5),
      .out_valid   (queue_valid),
      .out_ready   (queue_ready),
      .out_data    (queue_entry),
      .count       (outq_count),
      .reserve     (credit_take),
      .unreserve   (drop_s5),
      .reserve_free(credit_free),
      .reserved    (credit_used_q)
  );

  // ---------------------------------------------------------------------------
  // Shaper answers and output register
  // ---------------------------------------------------------------------------

  vhq_csel_shape #(
      .NUM_SUBS    (NUM_SUBS),
      .ANSWER_SLOTS(ANSWER_SLOTS)
  ) u_shape (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .shaper_csel_answer_valid(shaper_csel_answer_valid),
      .shaper_csel_answer      (shaper_csel_answer),
      .return_sub              (return_q.node),
      .return_owed             (return_owed),
      .queue_valid             (queue_valid),
      .queue_entry             (queue_entry),
      .queue_ready             (queue_ready),
      .csel_dwrr_head_valid    (csel_dwrr_head_valid),
      .csel_dwrr_head_ready    (csel_dwrr_head_ready),
      .csel_dwrr_head          (csel_dwrr_head),
      .shape_rekeys            (csel_csr_rekeys)
  );

  assign csel_port_backlog_valid = backlog_valid_q;
  assign csel_port_backlog_group = backlog_group_q;
  assign csel_port_backlog_cls = backlog_cls_q;
  assign csel_port_backlog_up = backlog_up_q;
  assign csel_port_backlog_sub = backlog_sub_q;

  // ---------------------------------------------------------------------------
  // Indirect table access
  // ---------------------------------------------------------------------------

  // One request is outstanding in the block, so a single holding register
  // serves it. A read returns the row captured in stage 2. A write keeps the
  // deferral fields of the row it replaces, because they must match the
  // per-port lists. Only a row that cannot be read takes them from the data.
  assign table_request = csr_csel_ind_valid && (csr_csel_ind.table_id == TBL_CLASS_ROW);
  assign table_refuse  = csr_csel_ind_valid && (!table_request || !init_done ||
      (csr_csel_ind.row >= IND_ROW_W'(NUM_SUBS)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_pending_q <= 1'b0;
      table_refused_q <= 1'b0;
    end else begin
      table_refused_q <= table_refuse;
      if (csr_csel_ind_valid && !table_refuse) begin
        table_pending_q <= 1'b1;
      end else if (grant_table) begin
        table_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (csr_csel_ind_valid && !table_refuse) begin
      table_row_q   <= SUB_W'(csr_csel_ind.row);
      table_write_q <= csr_csel_ind.write;
      table_data_q  <= class_row_t'(csr_csel_ind.data[CLASS_ROW_W-1:0]);
      table_error_q <= 1'b0;
    end else if (valid_s2 && (op_s2.kind == OP_TABLE) && !table_write_q) begin
      table_error_q <= uncorrectable_s2;
      table_data_q  <= row_s2;
    end else if (valid_s2 && (op_s2.kind == OP_TABLE) && !uncorrectable_s2) begin
      table_data_q.deferred <= row_s2.deferred;
      table_data_q.listed   <= row_s2.listed;
    end
  end

  assign csel_csr_ind_valid = table_refused_q || (valid_s5 && (op_s5.kind == OP_TABLE));
  assign csel_csr_ind.error = table_refused_q || table_error_q;
  assign csel_csr_ind.data  = IND_DATA_W'(table_data_q);

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  // The class-row RAM is RAM 0, the list RAM is RAM 1 and the look-ahead RAM
  // is RAM 2. A list or look-ahead error that meets a row error waits in a
  // holding register for the next free cycle.
  localparam logic [3:0] RAM_CLASS_ROW = 4'd0;
  localparam logic [3:0] RAM_DEFER_LIST = 4'd1;
  localparam logic [3:0] RAM_LOOK_AHEAD = 4'd2;

  logic             log_row;
  logic             log_list;
  logic             list_error_now;
  logic             list_hold_q;
  logic             list_hold_lost_q;
  logic             list_hold_look_q;
  logic [SUB_W-1:0] list_hold_sub_q;
  logic [SUB_W-1:0] errlog_sub_q;
  logic [      3:0] errlog_ram_q;

  assign list_error_now = defer_rd_corrected || defer_rd_uncorrectable;
  assign log_row        = valid_s2 && (corrected_s2 || uncorrectable_s2);
  assign log_list       = !log_row && (list_hold_q || list_error_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csel_errlog_valid <= 1'b0;
      list_hold_q       <= 1'b0;
    end else begin
      csel_errlog_valid <= log_row || log_list;
      list_hold_q <= log_list ? (list_hold_q && list_error_now) : (list_hold_q || list_error_now);
    end
  end

  always_ff @(posedge clk) begin
    if (list_error_now && (!list_hold_q || log_list)) begin
      list_hold_sub_q  <= defer_rd_sub;
      list_hold_lost_q <= defer_rd_uncorrectable;
      list_hold_look_q <= defer_rd_look;
    end
  end

  always_ff @(posedge clk) begin
    if (log_row) begin
      errlog_sub_q          <= op_s2.decide.sub;
      errlog_ram_q          <= RAM_CLASS_ROW;
      csel_errlog_rec.cause <= uncorrectable_s2 ? ERR_RAM_UNCORRECTED : ERR_RAM_CORRECTED;
    end else if (log_list) begin
      errlog_sub_q <= list_hold_q ? list_hold_sub_q : defer_rd_sub;
      errlog_ram_q <= (list_hold_q ? list_hold_look_q : defer_rd_look) ? RAM_LOOK_AHEAD :
          RAM_DEFER_LIST;
      csel_errlog_rec.cause <= (list_hold_q ? list_hold_lost_q : defer_rd_uncorrectable) ?
          ERR_RAM_UNCORRECTED : ERR_RAM_CORRECTED;
    end
  end

  assign csel_errlog_rec.source = SRC_CSEL;
  assign csel_errlog_rec.ram    = errlog_ram_q;
  assign csel_errlog_rec.index  = QUEUE_W'(errlog_sub_q);

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------

  logic unused_fields;
  assign unused_fields = ^{qtab_csel_event.allowed, outq_count, credit_used_q, op_s5,
      candidates_s4, choice_valid_s4, choice_cls_s4, defer_walking};

endmodule
