// =============================================================================
// vhq_heap.sv
// WF2Q+ heap engine for one bound group
// =============================================================================

module vhq_heap
  import vhq_pkg::*;
  import vhq_stamp_pkg::*;
  import vhq_heap_pkg::*;
#(
    parameter int unsigned NUM_SUBS    = 2048,
    parameter int unsigned HEAP_LEVELS = 5,
    parameter int unsigned ENGINE      = 0
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    output logic                                           heap_init_done,
    // binding
    input  logic                                           reconf_heap_bind_valid,
    input  logic                       [      GROUP_W-1:0] reconf_heap_bind_group,
    output logic                                           heap_reconf_clearing,
    output logic                       [      COUNT_W-1:0] heap_reconf_children,
    // subscriber records of the bound group
    input  logic                                           csel_heap_head_valid,
    output logic                                           csel_heap_head_ready,
    input  sub_head_t                                      csel_heap_head,
    // group records
    output logic                                           heap_port_head_valid,
    input  logic                                           heap_port_head_ready,
    output group_head_t                                    heap_port_head,
    // deletion through the map
    input  logic                                           integ_heap_delete_valid,
    output logic                                           integ_heap_delete_ready,
    input  logic                       [        SUB_W-1:0] integ_heap_delete_sub,
    output logic                                           heap_integ_delete_done,
    output logic                                           heap_integ_delete_found,
    output heap_node_t                                     heap_integ_delete_node,
    // integrity
    output logic                                           heap_integ_quarantine,
    // re-keys applied, saturating
    output logic                       [REKEY_COUNT_W-1:0] heap_csr_rekeys,
    // structure audit: map reads and writes
    output logic                                           heap_integ_map_scan,
    output heap_map_t                                      heap_integ_map_data,
    output logic                                           heap_integ_map_write,
    output logic                       [        SUB_W-1:0] heap_integ_map_sub,
    output heap_map_t                                      heap_integ_map_wr_data,
    output logic                       [      GROUP_W-1:0] heap_integ_group,
    input  logic                                           integ_heap_flush = 1'b0,
    // errors
    output logic                                           heap_errlog_valid,
    output err_rec_t                                       heap_errlog_rec,
    output vhq_ram_pkg::scrub_report_t [    HEAP_LEVELS:0] heap_integ_scrub
);

  localparam int unsigned SUB_INDEX_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned ENTRIES = heap_entries(HEAP_LEVELS);
  localparam int unsigned FREE_ADDR_W = $clog2(ENTRIES);
  localparam int unsigned OPQ_DEPTH = 4;
  localparam int unsigned OPQ_W = $clog2(OPQ_DEPTH + 1);
  localparam int unsigned OPQ_INDEX_W = $clog2(OPQ_DEPTH);
  localparam int unsigned SWEEP_W = SUB_INDEX_W + 1;
  localparam int unsigned SOURCES = HEAP_LEVELS + 1;
  // inserted children's passes that can be queued or in flight at once
  localparam int unsigned FRESH_W = 4;
  // inserted children kept beside the roots
  localparam int unsigned FRESH_SLOTS = 2;

  typedef enum logic [2:0] {
    KIND_SERVED   = 3'd0,
    KIND_ACTIVATE = 3'd1,
    KIND_RESELECT = 3'd2,
    KIND_DELETE   = 3'd3,
    KIND_REKEY    = 3'd4
  } kind_e;

  typedef struct packed {
    kind_e     kind;
    sub_head_t record;
  } event_t;

  typedef enum logic [2:0] {
    STEP_STAMP    = 3'd0,
    STEP_ORDER    = 3'd1,
    STEP_COMMIT   = 3'd2,
    STEP_OLD      = 3'd3,
    STEP_TRANSFER = 3'd4,
    STEP_SWAP     = 3'd5
  } step_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // group state
  logic                                                bound_valid_q;
  logic              [       GROUP_W-1:0]              bound_group_q;
  ext_stamp_t                                          vtime_q;
  logic                                                head_valid_q;
  heap_pos_t                                           head_pos_q;
  heap_node_t                                          head_node_q;
  logic              [       COUNT_W-1:0]              children_q;
  logic                                                init_done_q;

  // clear sweep
  logic                                                sweep_busy_q;
  logic              [       SWEEP_W-1:0]              sweep_row_q;
  logic                                                sweep_start;
  logic                                                sweep_row_write;

  // accept
  logic                                                open_q;
  logic                                                record_bound;
  logic                                                record_direct;
  logic                                                take_direct;
  logic                                                accept_read;
  logic                                                accept_record;
  logic                                                accept_delete;
  logic                                                drop_record;
  event_t                                              input_event;
  event_t                                              read_input;

  // map read and hold
  logic                                                read_valid_q;
  event_t                                              read_event_q;
  logic                                                hold_valid_q;
  event_t                                              hold_event_q;
  heap_map_t                                           hold_map_q;
  heap_map_t                                           read_map;
  logic                                                take_read;
  logic                                                take_hold;

  // execute stage
  logic                                                exec_valid_q;
  event_t                                              exec_event_q;
  heap_map_t                                           exec_map_q;
  step_e                                               exec_step_q;
  logic                                                exec_done;
  logic                                                exec_idle;
  logic                                                advance_done_q;
  logic                                                event_bad_q;
  logic                                                rekey_head_q;

  // re-head on a tier change, and the head it replaced
  logic                                                rehead_trigger;
  logic                                                rehead_pending_q;
  logic                                                rehead_bank_q;
  logic                                                rehead_inject;
  event_t                                              rehead_event;
  logic                                                exec_rehead_q;
  logic                                                prev_valid_q;
  heap_pos_t                                           prev_pos_q;
  heap_node_t                                          prev_node_q;
  logic                                                swap_hit;
  logic                                                rekey_applied;
  logic              [ REKEY_COUNT_W-1:0]              rekeys_q;

  // activation stamps
  logic                                                last_behind_q;
  logic              [       STAMP_W-1:0]              finish_last_q;
  logic              [       STAMP_W-1:0]              finish_now_q;
  heap_node_t                                          activate_node;
  ext_stamp_t                                          activate_start;
  logic                                                activate_eligible;

  // choice
  logic                                                order_en;
  event_t                                              order_event;
  logic              [         LEN_W-1:0]              order_advance;
  heap_node_t                                          order_child;
  heap_mins_t                                          root_mins;
  heap_mins_t                                          root_view;
  heap_node_t                                          child_node;
  heap_sum_t                                           choice_eligible;
  heap_sum_t                                           choice_first;
  heap_sum_t                                           choice_bound;
  ext_stamp_t                                          vtime_next;
  logic                                                child_eligible;
  logic                                                pick_bound;
  logic                                                pick_waiting;
  logic                                                pick_child;
  logic                                                pick_eligible;
  logic                                                transfer;
  logic                                                demote;
  logic                                                pick_fresh;
  logic                                                hold;
  logic                                                settle_all_q;

  // inserted child whose pass may not yet be in the roots
  logic              [   FRESH_SLOTS-1:0]              fresh_valid_q;
  logic              [   FRESH_SLOTS-1:0]              fresh_eligible_q;
  logic              [   FRESH_SLOTS-1:0]              fresh_landed_q;
  heap_pos_t         [   FRESH_SLOTS-1:0]              fresh_pos_q;
  heap_node_t        [   FRESH_SLOTS-1:0]              fresh_node_q;
  logic                                                fresh_newer_q;
  logic                                                fresh_best_q;
  logic                                                fresh_lost_q;
  logic              [   FRESH_SLOTS-1:0]              fresh_leave;
  logic                                                fresh_slot;
  logic                                                fresh_other;
  logic                                                fresh_other_stays;
  logic                                                fresh_new_less;
  logic                                                fresh_ready;
  logic                                                fresh_offer;
  logic                                                fresh_spare_valid;
  logic              [               1:0]              fresh_flying;
  heap_pos_t                                           fresh_best_pos;
  heap_node_t                                          fresh_best_node;
  logic              [       FRESH_W-1:0]              fresh_count_q;
  logic                                                fresh_push;
  logic                                                fresh_landed;
  heap_pos_t                                           fresh_landed_pos;
  logic                                                tree_roots_whole;
  logic                                                child_valid;

  // commit
  logic                                                commit;
  logic                                                commit_room;
  logic              [               1:0]              commit_ops;
  heap_op_t          [               1:0]              commit_op;
  logic                                                report_next;
  logic                                                new_head_valid;
  heap_pos_t                                           new_head_pos;
  heap_node_t                                          new_head_node;
  logic                                                head_write;
  logic                                                emit;
  group_event_kind_e                                   emit_kind;
  logic                                                map_wr_en;
  logic              [   SUB_INDEX_W-1:0]              map_wr_sub;
  heap_map_t                                           map_wr_data;
  logic                                                map_write;
  logic                                                release_pos;
  logic                                                release_fire;
  logic                                                release_fire_q;
  heap_pos_t                                           release_pos_q;
  heap_pos_t                                           release_pos_at;
  logic                                                alloc;
  logic                                                alloc_commit;
  logic                                                vtime_write;
  ext_stamp_t                                          vtime_write_value;
  logic                                                event_error;
  logic                                                exec_unlink;

  // op queue
  heap_op_t          [     OPQ_DEPTH-1:0]              opq_q;
  logic              [     OPQ_DEPTH-1:0]              opq_report_q;
  logic              [         OPQ_W-1:0]              opq_count_q;
  logic                                                opq_issue;
  heap_op_t          [     OPQ_DEPTH-1:0]              opq_next;
  logic              [     OPQ_DEPTH-1:0]              opq_report_next;
  logic              [         OPQ_W-1:0]              opq_count_next;
  logic                                                settled;
  logic                                                opq_firm;
  logic                                                choice_settled;
  logic                                                choice_ready;

  // transfers
  logic                                                transfer_start;
  logic                                                transfer_room;
  logic                                                ahead_room;
  logic                                                ahead_idle;
  logic                                                ahead_clear;
  logic              [       LEVEL_W-1:0]              ahead_first_step;
  logic              [       LEVEL_W-1:0]              ahead_next_step;
  logic              [       LEVEL_W-1:0]              ahead_move_step;
  logic                                                ahead_start_q;
  logic                                                ahead_stop;
  logic                                                transfer_done;
  logic                                                transfer_push;
  heap_op_t                                            transfer_op;
  heap_min_t         [TRANSFER_LANES-1:0]              lane_waiting;
  logic              [TRANSFER_LANES-1:0]              lane_written;

  // tree and free list
  logic                                                tree_init_done;
  logic                                                tree_busy;
  logic                                                tree_busy_choice;
  logic                                                tree_op_ready;
  logic                                                old_valid;
  slot_state_e                                         old_state;
  heap_node_t                                          old_node;
  logic              [   HEAP_LEVELS-1:1]              level_corrected;
  logic              [   HEAP_LEVELS-1:1]              level_lost;
  logic              [   HEAP_LEVELS-1:1][INDEX_W-1:0] level_row;
  logic                                                free_init_done;
  logic                                                free_alloc_valid;
  heap_pos_t                                           free_alloc_pos;
  logic                                                free_corrected;
  logic                                                free_lost;
  logic              [   FREE_ADDR_W-1:0]              free_row;

  // map RAM
  logic                                                map_rd_en;
  logic              [   SUB_INDEX_W-1:0]              map_rd_sub;
  logic              [         MAP_W-1:0]              map_rd_data;
  logic                                                map_corrected;
  logic                                                map_lost;
  logic                                                map_init_done;
  logic                                                map_ram_wr_en;
  logic              [   SUB_INDEX_W-1:0]              map_ram_wr_sub;
  heap_map_t                                           map_ram_wr_data;
  logic              [   SUB_INDEX_W-1:0]              map_rd_sub_q;
  logic                                                map_wr_en_q;
  logic              [   SUB_INDEX_W-1:0]              map_wr_sub_q;
  heap_map_t                                           map_wr_data_q;

  // output
  logic                                                out_valid_q;
  group_head_t                                         out_head_q;

  // errors
  logic              [       SOURCES-1:0]              source_corrected;
  logic              [       SOURCES-1:0]              source_lost;
  logic              [       SOURCES-1:0][       10:0] source_row;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic [SUB_W-1:0] map_sub_of(input event_t event_in);
    return ((event_in.kind == KIND_ACTIVATE) || (event_in.kind == KIND_REKEY)) ?
        event_in.record.head.sub : event_in.record.decide.sub;
  endfunction

  // ---------------------------------------------------------------------------
  // Initialization and binding
  // ---------------------------------------------------------------------------
  // A change of binding clears the map and the tree, so that no stamp of a
  // group bound earlier reaches the new one.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= tree_init_done && free_init_done && map_init_done;
    end
  end

  assign heap_init_done = init_done_q;

  // A rebuild flush runs the same sweep once the engine is quiet.
  assign sweep_start = init_done_q && !sweep_busy_q &&
      ((integ_heap_flush && settled && !read_valid_q && !hold_valid_q && !exec_valid_q) ||
       (reconf_heap_bind_valid != bound_valid_q) ||
       (reconf_heap_bind_valid && (reconf_heap_bind_group != bound_group_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_valid_q <= 1'b0;
      bound_group_q <= '0;
      sweep_busy_q  <= 1'b0;
      sweep_row_q   <= '0;
    end else if (sweep_start) begin
      bound_valid_q <= reconf_heap_bind_valid;
      bound_group_q <= reconf_heap_bind_group;
      sweep_busy_q  <= 1'b1;
      sweep_row_q   <= '0;
    end else if (sweep_busy_q) begin
      sweep_busy_q <= !((32'(sweep_row_q) >= NUM_SUBS) && !tree_busy);
      if (32'(sweep_row_q) < NUM_SUBS) begin
        sweep_row_q <= sweep_row_q + 1'b1;
      end
    end
  end

  assign sweep_row_write = sweep_busy_q && (32'(sweep_row_q) < NUM_SUBS);
  assign heap_reconf_clearing = sweep_busy_q || !init_done_q;

  // ---------------------------------------------------------------------------
  // Accept
  // ---------------------------------------------------------------------------
  // A served record or a reselect goes straight to the order stage when
  // nothing older is waiting. An activation or a deletion first reads its
  // map row, one every two cycles, and any map write that lands before it
  // executes is merged into its copy of the row.

  assign open_q = init_done_q && !sweep_busy_q && !sweep_start;
  assign record_bound = bound_valid_q && (csel_heap_head.decide.group == bound_group_q);
  assign record_direct = (csel_heap_head.kind == SUB_EV_SERVED)
      || (csel_heap_head.kind == SUB_EV_RESELECT);
  assign exec_idle = !exec_valid_q || exec_done;

  always_comb begin
    input_event        = '0;
    input_event.record = csel_heap_head;
    unique case (csel_heap_head.kind)
      SUB_EV_ACTIVATE: input_event.kind = KIND_ACTIVATE;
      SUB_EV_RESELECT: input_event.kind = KIND_RESELECT;
      SUB_EV_REKEY:    input_event.kind = KIND_REKEY;
      default:         input_event.kind = KIND_SERVED;
    endcase
  end

  // Ready is taken from registers alone, so that the choice and the commit
  // stay off the input handshake. A served record or a reselect is taken
  // only while the execute stage is empty, and a record that reads the map
  // only while the hold register is.
  always_comb begin
    if (!record_bound || !record_direct) begin
      csel_heap_head_ready = open_q && !read_valid_q && !hold_valid_q;
    end else begin
      csel_heap_head_ready = open_q && !read_valid_q && !hold_valid_q && !exec_valid_q &&
          !rehead_pending_q;
    end
  end

  assign accept_record = csel_heap_head_valid && csel_heap_head_ready;
  assign drop_record = accept_record && !record_bound;
  assign take_direct = accept_record && record_bound && record_direct;
  assign integ_heap_delete_ready = open_q && !read_valid_q && !hold_valid_q &&
      !csel_heap_head_valid;
  assign accept_delete = integ_heap_delete_valid && integ_heap_delete_ready;
  assign accept_read = (accept_record && record_bound && !record_direct) || accept_delete;

  always_comb begin
    read_input = input_event;
    if (!accept_record) begin
      read_input                   = '0;
      read_input.kind              = KIND_DELETE;
      read_input.record.decide.sub = integ_heap_delete_sub;
    end
  end

  assign map_rd_en  = accept_read;
  assign map_rd_sub = SUB_INDEX_W'(map_sub_of(read_input));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= accept_read;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_read) begin
      read_event_q <= read_input;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_rd_sub_q  <= '0;
      map_wr_en_q   <= 1'b0;
      map_wr_sub_q  <= '0;
      map_wr_data_q <= '0;
    end else begin
      if (map_rd_en) begin
        map_rd_sub_q <= map_rd_sub;
      end
      map_wr_en_q <= map_write;
      if (map_write) begin
        map_wr_sub_q  <= map_wr_sub;
        map_wr_data_q <= map_wr_data;
      end
    end
  end

  // A write in the read cycle is not seen by the RAM read, and a write in the
  // cycle after lands before the copy is taken.
  always_comb begin
    read_map = heap_map_t'(map_rd_data);
    if (map_wr_en_q && (map_wr_sub_q == map_rd_sub_q)) begin
      read_map = map_wr_data_q;
    end
    if (map_write && (map_wr_sub == map_rd_sub_q)) begin
      read_map = map_wr_data;
    end
  end

  // An event goes from its map read to execution when nothing is held, and
  // waits in the hold register otherwise. A re-head goes first, so that it
  // follows the event that called for it.
  assign take_hold = hold_valid_q && exec_idle && !rehead_trigger && !rehead_pending_q;
  assign take_read = read_valid_q && !hold_valid_q && exec_idle && !rehead_trigger &&
      !rehead_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (read_valid_q && !take_read) begin
      hold_valid_q <= 1'b1;
    end else if (take_hold) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q && !take_read) begin
      hold_event_q <= read_event_q;
      hold_map_q   <= read_map;
    end else if (hold_valid_q && map_write && (map_wr_sub == SUB_INDEX_W'(map_sub_of(
            hold_event_q
        )))) begin
      hold_map_q <= map_wr_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Execute
  // ---------------------------------------------------------------------------
  // A served record or a reselect is ordered in the cycle it is taken and
  // commits in the next when the roots were settled and no older event was
  // committing. Otherwise it orders again every cycle until they are, and
  // again after each transfer.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_valid_q   <= 1'b0;
      exec_step_q    <= STEP_STAMP;
      advance_done_q <= 1'b0;
    end else if (take_direct) begin
      exec_valid_q <= 1'b1;
      if (swap_hit) begin
        exec_step_q <= STEP_SWAP;
      end else begin
        exec_step_q <= (choice_settled && !exec_valid_q) ? STEP_COMMIT : STEP_ORDER;
      end
      advance_done_q <= 1'b0;
    end else if (take_read || take_hold) begin
      exec_valid_q   <= 1'b1;
      exec_step_q    <= STEP_STAMP;
      advance_done_q <= 1'b0;
    end else if (rehead_inject) begin
      exec_valid_q   <= 1'b1;
      exec_step_q    <= STEP_ORDER;
      advance_done_q <= 1'b0;
    end else if (exec_done) begin
      exec_valid_q <= 1'b0;
      exec_step_q  <= STEP_STAMP;
    end else if (exec_valid_q) begin
      unique case (exec_step_q)
        STEP_STAMP: begin
          exec_step_q <= (exec_event_q.kind == KIND_ACTIVATE) ? STEP_COMMIT : STEP_ORDER;
        end
        STEP_ORDER: begin
          if (exec_unlink) begin
            if (commit) begin
              exec_step_q <= STEP_OLD;
            end
          end else if (choice_ready) begin
            exec_step_q <= STEP_COMMIT;
          end
        end
        STEP_COMMIT: begin
          if (commit && transfer && !event_bad_q) begin
            exec_step_q    <= STEP_TRANSFER;
            advance_done_q <= 1'b1;
          end else if (commit && (demote || hold) && !event_bad_q) begin
            exec_step_q <= STEP_ORDER;
          end
        end
        STEP_TRANSFER: begin
          if (transfer_done) begin
            exec_step_q <= STEP_ORDER;
          end
        end
        STEP_SWAP: begin
          if (commit) begin
            exec_step_q <= STEP_ORDER;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take_direct) begin
      exec_event_q <= input_event;
      exec_map_q   <= '0;
    end else if (rehead_inject) begin
      exec_event_q <= rehead_event;
      exec_map_q   <= '0;
    end else if (take_read) begin
      exec_event_q <= read_event_q;
      exec_map_q   <= read_map;
    end else if (take_hold) begin
      exec_event_q <= hold_event_q;
      exec_map_q <= (map_write && (map_wr_sub == SUB_INDEX_W'(map_sub_of(
          hold_event_q
      )))) ? map_wr_data : hold_map_q;
    end
  end

  // Sanity of each event against the group state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_bad_q <= 1'b0;
    end else if (take_direct) begin
      event_bad_q <= !head_valid_q ||
          ((csel_heap_head.decide.sub != head_node_q.child) && !swap_hit);
    end else if (rehead_inject) begin
      event_bad_q <= 1'b0;
    end else if (exec_valid_q && (exec_step_q == STEP_STAMP)) begin
      if (exec_event_q.kind == KIND_ACTIVATE) begin
        event_bad_q <= exec_map_q.present || !exec_event_q.record.head.valid ||
            (32'(children_q) >= ENTRIES);
      end else if (exec_event_q.kind == KIND_REKEY) begin
        event_bad_q <= !exec_map_q.present;
      end else begin
        event_bad_q <= !exec_map_q.present || (head_valid_q && (exec_map_q.pos == head_pos_q));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rekey_head_q <= 1'b0;
    end else if (exec_valid_q && (exec_step_q == STEP_STAMP)) begin
      rekey_head_q <= head_valid_q && (exec_map_q.pos == head_pos_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Activation stamps
  // ---------------------------------------------------------------------------
  // The class selector's stamps give only the service of the new head. The
  // engine keeps its own last stamp of every child in the map, and a child
  // starts at the later of that stamp and V.

  always_ff @(posedge clk) begin
    if (exec_valid_q && (exec_step_q == STEP_STAMP)) begin
      last_behind_q <= !exec_map_q.known || ext_before(exec_map_q.last, vtime_q);
      finish_last_q <= stamp_plus_service(
          exec_map_q.last.value, exec_event_q.record.stamps.finish, exec_event_q.record.stamps.start
      );
      finish_now_q <= stamp_plus_service(
          vtime_q.value, exec_event_q.record.stamps.finish, exec_event_q.record.stamps.start
      );
    end
  end

  always_comb begin
    activate_start       = last_behind_q ? vtime_q : exec_map_q.last;
    activate_eligible    = last_behind_q || (exec_map_q.last == vtime_q);
    activate_node.child  = exec_event_q.record.head.sub;
    activate_node.cls    = exec_event_q.record.head.cls;
    activate_node.length = exec_event_q.record.head.length;
    activate_node.tier   = exec_event_q.record.head.tier;
    activate_node.start  = activate_start.value;
    activate_node.finish = last_behind_q ? finish_now_q : finish_last_q;
  end

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------
  // The served child starts its next head at its finish, a re-headed child
  // keeps its start, and either is charged the service of the new head.

  // The order stage loads the input record whenever the execute stage is
  // empty, so its enable stays off the input handshake. A load that is not
  // taken is never committed.
  assign order_en    = !exec_valid_q || (exec_step_q == STEP_ORDER);
  // A served record or a reselect is taken only while the execute stage is
  // empty, so the select needs no handshake.
  assign order_event = exec_valid_q ? exec_event_q : input_event;

  always_comb begin
    order_child.child  = head_node_q.child;
    order_child.cls    = order_event.record.head.cls;
    order_child.length = order_event.record.head.length;
    order_child.tier   = order_event.record.head.tier;
    order_child.start  = head_node_q.start;
    order_child.finish = head_node_q.finish;
  end

  assign order_advance = ((order_event.kind == KIND_SERVED) && !(exec_valid_q && advance_done_q)) ?
      order_event.record.decide.length : '0;
  assign child_valid = exec_event_q.record.head.valid && !exec_event_q.record.shaped;

  vhq_heap_choose u_choose (
      .clk(clk),
      .order_en(order_en),
      .order_vtime(vtime_q),
      .order_advance(order_advance),
      .order_child_valid(order_event.record.head.valid && !order_event.record.shaped),
      .order_restart(order_event.kind == KIND_SERVED),
      .order_child(order_child),
      .order_service_start(order_event.record.stamps.start),
      .order_service_finish(order_event.record.stamps.finish),
      .order_roots(root_view),
      .order_fresh_valid   (fresh_valid_q[fresh_offer] &&
                            !(head_valid_q && (fresh_best_pos == head_pos_q))),
      .order_fresh_eligible(fresh_eligible_q[fresh_offer]),
      .order_fresh(fresh_best_node),
      .order_spare_valid(fresh_spare_valid),
      .order_spare(fresh_node_q[!fresh_offer]),
      .child_node(child_node),
      .choice_eligible(choice_eligible),
      .choice_first(choice_first),
      .choice_bound(choice_bound),
      .vtime_next(vtime_next),
      .child_eligible(child_eligible),
      .pick_bound(pick_bound),
      .pick_first(pick_waiting),
      .pick_child(pick_child),
      .pick_eligible(pick_eligible),
      .transfer(transfer),
      .demote(demote),
      .pick_fresh(pick_fresh),
      .hold(hold)
  );

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------

  always_comb begin
    commit_ops        = '0;
    commit_op         = '0;
    report_next       = 1'b0;
    new_head_valid    = head_valid_q;
    new_head_pos      = head_pos_q;
    new_head_node     = head_node_q;
    head_write        = 1'b0;
    emit              = 1'b0;
    emit_kind         = GROUP_EV_SERVED;
    map_wr_en         = 1'b0;
    map_wr_sub        = '0;
    map_wr_data       = '0;
    release_pos       = 1'b0;
    release_pos_at    = head_pos_q;
    alloc             = 1'b0;
    vtime_write       = 1'b0;
    vtime_write_value = vtime_next;
    event_error       = 1'b0;

    if (exec_valid_q) begin
      unique case (exec_event_q.kind)

        // activation: a new child, or the head of an idle group
        KIND_ACTIVATE: begin
          if ((exec_step_q == STEP_COMMIT) && !exec_event_q.record.shaped) begin
            if (event_bad_q) begin
              event_error = 1'b1;
            end else begin
              alloc                   = 1'b1;
              commit_ops              = 2'd1;
              commit_op[0].pos        = free_alloc_pos;
              commit_op[0].write_node = 1'b1;
              commit_op[0].node       = activate_node;
              commit_op[0].state      = activate_eligible ? SLOT_ELIGIBLE : SLOT_WAITING;
              commit_op[0].fresh      = head_valid_q;
              map_wr_en               = 1'b1;
              map_wr_sub              = SUB_INDEX_W'(activate_node.child);
              map_wr_data             = exec_map_q;
              map_wr_data.present     = 1'b1;
              map_wr_data.pos         = free_alloc_pos;
              if (!head_valid_q) begin
                commit_op[0].state = SLOT_HEAD;
                new_head_valid     = 1'b1;
                new_head_pos       = free_alloc_pos;
                new_head_node      = activate_node;
                head_write         = 1'b1;
                vtime_write        = 1'b1;
                vtime_write_value  = activate_start;
                emit               = 1'b1;
                emit_kind          = GROUP_EV_ACTIVATE;
              end
            end
          end
        end

        // deletion of a child that is not the head, and the first half of a
        // re-key
        KIND_DELETE, KIND_REKEY: begin
          // A re-key of the head changes only its tier, and the port is told
          // by a re-head when the tier moves.
          if ((exec_step_q == STEP_ORDER) && settled && !event_bad_q && rekey_head_q &&
              (exec_event_q.kind == KIND_REKEY)) begin
            if (head_node_q.tier != TIER_COMMITTED) begin
              head_write         = 1'b1;
              new_head_node.tier = TIER_COMMITTED;
              emit               = 1'b1;
              emit_kind          = GROUP_EV_RESELECT;
            end
          end else if ((exec_step_q == STEP_ORDER) && settled && !event_bad_q) begin
            commit_ops              = 2'd1;
            commit_op[0].pos        = exec_map_q.pos;
            commit_op[0].write_node = 1'b0;
            commit_op[0].state      = SLOT_EMPTY;
            report_next             = 1'b1;
          end

          // A re-keyed child goes back into its own entry in the committed
          // tier, with its stamps and state, so its map row stays as it is.
          if ((exec_step_q == STEP_OLD) && old_valid && (exec_event_q.kind == KIND_REKEY)) begin
            commit_ops              = 2'd1;
            commit_op[0].pos        = exec_map_q.pos;
            commit_op[0].write_node = 1'b1;
            commit_op[0].node       = old_node;
            commit_op[0].node.tier  = TIER_COMMITTED;
            commit_op[0].state      = old_state;
          end else if ((exec_step_q == STEP_OLD) && old_valid) begin
            map_wr_en           = 1'b1;
            map_wr_sub          = SUB_INDEX_W'(exec_event_q.record.decide.sub);
            map_wr_data.present = 1'b0;
            map_wr_data.known   = 1'b1;
            map_wr_data.last    = ext_near(vtime_q, old_node.start);
            release_pos         = 1'b1;
            release_pos_at      = exec_map_q.pos;
          end
        end

        // served or re-headed committed head
        default: begin
          // A record for the head that a re-head replaced makes it the head
          // again first, because the port had decided it before the re-head.
          if (exec_step_q == STEP_SWAP) begin
            commit_ops              = 2'd2;
            commit_op[0].pos        = head_pos_q;
            commit_op[0].write_node = 1'b0;
            commit_op[0].state      = SLOT_ELIGIBLE;
            commit_op[1].pos        = prev_pos_q;
            commit_op[1].write_node = 1'b0;
            commit_op[1].state      = SLOT_HEAD;
            head_write              = 1'b1;
            new_head_valid          = 1'b1;
            new_head_pos            = prev_pos_q;
            new_head_node           = prev_node_q;
          end
          if (exec_step_q == STEP_COMMIT) begin
            emit_kind = (exec_event_q.kind == KIND_RESELECT) ? GROUP_EV_RESELECT : GROUP_EV_SERVED;
            if (event_bad_q) begin
              event_error = 1'b1;
              emit        = 1'b1;
            end else if (transfer) begin
              vtime_write = 1'b1;
            end else if (demote) begin
              commit_ops              = 2'd1;
              commit_op[0].pos        = choice_eligible.pos;
              commit_op[0].write_node = 1'b0;
              commit_op[0].state      = SLOT_WAITING;
            end else if (hold) begin
              commit_ops = 2'd0;
            end else begin
              commit_ops              = 2'd1;
              commit_op[0].pos        = head_pos_q;
              commit_op[0].write_node = 1'b1;
              commit_op[0].node       = child_node;
              if (!child_valid) begin
                commit_op[0].state = SLOT_EMPTY;
                release_pos = 1'b1;
                release_pos_at = head_pos_q;
                map_wr_en = 1'b1;
                map_wr_sub = SUB_INDEX_W'(head_node_q.child);
                map_wr_data.known = 1'b1;
                map_wr_data.last = ext_near(
                  vtime_q,
                  (exec_event_q.kind == KIND_SERVED) ? head_node_q.finish : head_node_q.start
                );
              end else if (pick_child) begin
                commit_op[0].state = SLOT_HEAD;
              end else begin
                commit_op[0].state = child_eligible ? SLOT_ELIGIBLE : SLOT_WAITING;
              end
              if (pick_bound || pick_waiting || pick_eligible || pick_fresh) begin
                commit_ops              = 2'd2;
                commit_op[1].write_node = 1'b0;
                commit_op[1].state      = SLOT_HEAD;
              end
              head_write = 1'b1;
              new_head_valid = pick_bound || pick_waiting || pick_child || pick_eligible || pick_fresh;
              if (pick_fresh) begin
                commit_op[1].pos = fresh_best_pos;
                new_head_pos     = fresh_best_pos;
                new_head_node    = fresh_best_node;
              end else if (pick_bound) begin
                commit_op[1].pos = choice_bound.pos;
                new_head_pos     = choice_bound.pos;
                new_head_node    = choice_bound.node;
              end else if (pick_waiting) begin
                commit_op[1].pos = choice_first.pos;
                new_head_pos     = choice_first.pos;
                new_head_node    = choice_first.node;
              end else if (pick_eligible) begin
                commit_op[1].pos = choice_eligible.pos;
                new_head_pos     = choice_eligible.pos;
                new_head_node    = choice_eligible.node;
              end else begin
                new_head_pos  = head_pos_q;
                new_head_node = child_node;
              end
              vtime_write = 1'b1;
              emit        = 1'b1;
            end
          end
        end
      endcase
    end
  end

  // A released position reaches the allocator a cycle later.
  assign commit_room = (32'(opq_count_q) + 32'(commit_ops) <= OPQ_DEPTH) &&
      (!emit || !out_valid_q || heap_port_head_ready) && (!alloc || free_alloc_valid);
  // An allocation commits one pass and, into a group with no head, one
  // record, so its commit is formed from registers without the choice.
  assign alloc_commit = alloc && exec_valid_q && (32'(opq_count_q) + 1 <= OPQ_DEPTH) &&
      (head_valid_q || !out_valid_q || heap_port_head_ready) && free_alloc_valid;
  assign exec_unlink = (exec_event_q.kind == KIND_DELETE) || (exec_event_q.kind == KIND_REKEY);
  assign commit = exec_valid_q && commit_room &&
      ((exec_step_q == STEP_COMMIT) || (exec_step_q == STEP_SWAP) ||
       (exec_unlink && (exec_step_q == STEP_ORDER) && settled)
      || ((exec_event_q.kind == KIND_REKEY) && (exec_step_q == STEP_OLD) && old_valid));

  always_comb begin
    exec_done = 1'b0;
    if (exec_valid_q) begin
      unique case (exec_event_q.kind)
        KIND_DELETE: begin
          exec_done = ((exec_step_q == STEP_ORDER) && settled && event_bad_q) ||
              ((exec_step_q == STEP_OLD) && old_valid);
        end
        KIND_REKEY: begin
          exec_done = ((exec_step_q == STEP_ORDER) && settled && event_bad_q) ||
              ((exec_step_q == STEP_ORDER) && rekey_head_q && commit) ||
              ((exec_step_q == STEP_OLD) && old_valid && commit);
        end
        KIND_ACTIVATE: begin
          exec_done = commit;
        end
        default: begin
          exec_done = commit && (exec_step_q != STEP_SWAP) &&
              (event_bad_q || (!transfer && !demote && !hold));
        end
      endcase
    end
  end

  assign map_write    = map_wr_en && (commit || (exec_event_q.kind == KIND_DELETE));
  assign release_fire = release_pos && (commit || (exec_event_q.kind == KIND_DELETE));

  // A freed position is pushed a cycle after the commit, which keeps the
  // choice off the free list's write path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_fire_q <= 1'b0;
      release_pos_q  <= '0;
    end else begin
      release_fire_q <= release_fire && !sweep_start;
      if (release_fire) begin
        release_pos_q <= release_pos_at;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Re-head on a tier change
  // ---------------------------------------------------------------------------
  // A committed child that joins while the head is excess, by an activation,
  // a return or a re-key, must replace the head at the port. The engine then
  // reselects its own head with unchanged stamps, before any later event, and
  // sends the new head as GROUP_EV_RESELECT. The port drops that record while
  // the group is locked, so the replaced head is kept until the next served
  // record or reselect, which may still name it.

  assign rehead_trigger = commit && !event_error && head_valid_q &&
      (head_node_q.tier == TIER_EXCESS) &&
      (((exec_event_q.kind == KIND_ACTIVATE) && alloc && (activate_node.tier == TIER_COMMITTED)) ||
       ((exec_event_q.kind == KIND_REKEY) && (exec_step_q == STEP_OLD) && old_valid));
  assign rehead_inject = rehead_pending_q && !exec_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rehead_pending_q <= 1'b0;
      rehead_bank_q    <= 1'b0;
    end else if (sweep_start) begin
      rehead_pending_q <= 1'b0;
    end else if (rehead_trigger) begin
      rehead_pending_q <= 1'b1;
      rehead_bank_q    <= exec_event_q.record.decide.cfg_bank;
    end else if (rehead_inject) begin
      rehead_pending_q <= 1'b0;
    end
  end

  always_comb begin
    rehead_event                        = '0;
    rehead_event.kind                   = KIND_RESELECT;
    rehead_event.record.kind            = SUB_EV_RESELECT;
    rehead_event.record.decide.group    = bound_group_q;
    rehead_event.record.decide.sub      = head_node_q.child;
    rehead_event.record.decide.cls      = head_node_q.cls;
    rehead_event.record.decide.cfg_bank = rehead_bank_q;
    rehead_event.record.head.valid      = 1'b1;
    rehead_event.record.head.sub        = head_node_q.child;
    rehead_event.record.head.cls        = head_node_q.cls;
    rehead_event.record.head.length     = head_node_q.length;
    rehead_event.record.head.tier       = head_node_q.tier;
    rehead_event.record.stamps.start    = head_node_q.start;
    rehead_event.record.stamps.finish   = head_node_q.finish;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_rehead_q <= 1'b0;
    end else if (take_direct || take_read || take_hold) begin
      exec_rehead_q <= 1'b0;
    end else if (rehead_inject) begin
      exec_rehead_q <= 1'b1;
    end
  end

  // replaced head
  assign swap_hit = prev_valid_q && head_valid_q &&
      (csel_heap_head.decide.sub == prev_node_q.child) &&
      (csel_heap_head.decide.sub != head_node_q.child);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_pos_q   <= '0;
      prev_node_q  <= '0;
    end else if (sweep_start) begin
      prev_valid_q <= 1'b0;
    end else if (commit && exec_rehead_q && (exec_step_q == STEP_COMMIT) && !transfer &&
                 (pick_bound || pick_waiting || pick_eligible || pick_fresh)) begin
      prev_valid_q <= 1'b1;
      prev_pos_q   <= head_pos_q;
      prev_node_q  <= child_node;
    end else if (take_direct) begin
      prev_valid_q <= 1'b0;
    end else if (commit && exec_unlink && (exec_map_q.pos == prev_pos_q)) begin
      if (exec_event_q.kind == KIND_DELETE) begin
        prev_valid_q <= 1'b0;
      end else begin
        prev_node_q.tier <= TIER_COMMITTED;
      end
    end
  end

  // re-key count
  assign rekey_applied = commit && (exec_event_q.kind == KIND_REKEY) &&
      (((exec_step_q == STEP_OLD) && old_valid) ||
       ((exec_step_q == STEP_ORDER) && rekey_head_q && !event_bad_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rekeys_q <= '0;
    end else if (rekey_applied && (rekeys_q != '1)) begin
      rekeys_q <= rekeys_q + 1'b1;
    end
  end

  assign heap_csr_rekeys = rekeys_q;

  // ---------------------------------------------------------------------------
  // Group state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vtime_q      <= '0;
      head_valid_q <= 1'b0;
      head_pos_q   <= '0;
      head_node_q  <= '0;
      children_q   <= '0;
    end else if (sweep_start) begin
      vtime_q      <= '0;
      head_valid_q <= 1'b0;
      head_pos_q   <= '0;
      head_node_q  <= '0;
      children_q   <= '0;
    end else begin
      if (commit && vtime_write && !event_error) begin
        vtime_q <= vtime_write_value;
      end
      if (commit && head_write && !event_error) begin
        head_valid_q <= new_head_valid;
        head_pos_q   <= new_head_pos;
        head_node_q  <= new_head_node;
      end
      children_q <= children_q + COUNT_W'(alloc_commit) - COUNT_W'(release_fire);
    end
  end

  assign heap_reconf_children = children_q;

  // ---------------------------------------------------------------------------
  // Op queue
  // ---------------------------------------------------------------------------
  assign opq_issue = (opq_count_q != '0) && !sweep_busy_q && tree_op_ready;
  assign settled = (opq_count_q == '0) && !tree_busy;

  // Moves ahead and kept inserted children that are queued or in flight do
  // not hold up a choice. A choice made again after a transfer waits for
  // every pass.
  always_comb begin
    opq_firm = 1'b0;
    for (int slot = 0; slot < OPQ_DEPTH; slot++) begin
      if ((OPQ_W'(slot) < opq_count_q) && !opq_q[slot].ahead && !opq_q[slot].fresh) begin
        opq_firm = 1'b1;
      end
    end
  end

  assign choice_settled = !opq_firm && !tree_busy_choice && fresh_ready;
  assign choice_ready   = (advance_done_q || settle_all_q) ? settled : choice_settled;

  // A choice that could not take the inserted child from its registers is
  // made again once every pass has settled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_all_q <= 1'b0;
    end else if (take_direct || take_read || take_hold || rehead_inject) begin
      settle_all_q <= 1'b0;
    end else if (commit && hold && !event_bad_q && (exec_step_q == STEP_COMMIT)) begin
      settle_all_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Inserted child
  // ---------------------------------------------------------------------------
  // An activation that joins a group with a head marks its pass, and a choice
  // may go ahead while that pass climbs, taking the child from these
  // registers. Two children are kept, each until the roots that hold it are
  // whole or it heads. The smaller (tier, finish) of two eligible children
  // is found when the second is inserted. A third insertion drops the older
  // child, and choices then wait until its pass has landed in whole roots.

  assign fresh_push = alloc_commit && (exec_event_q.kind == KIND_ACTIVATE) && head_valid_q;

  always_comb begin
    for (int slot = 0; slot < FRESH_SLOTS; slot++) begin
      fresh_leave[slot] = fresh_valid_q[slot] &&
          ((fresh_landed_q[slot] && tree_roots_whole) ||
           (commit && head_write && !event_error && (new_head_pos == fresh_pos_q[slot])));
    end
  end

  // The choice is offered an eligible child ahead of a waiting one, and the
  // other child, when it is waiting, is checked for a hold.
  assign fresh_offer = ((&fresh_valid_q) && (fresh_eligible_q[0] != fresh_eligible_q[1])) ?
      !fresh_eligible_q[0] : fresh_best_q;
  assign fresh_spare_valid = (&fresh_valid_q) && !(&fresh_eligible_q) &&
      !(head_valid_q && (fresh_pos_q[!fresh_offer] == head_pos_q));
  assign fresh_best_pos = fresh_pos_q[fresh_offer];
  assign fresh_best_node = fresh_node_q[fresh_offer];

  // slot of a push
  assign fresh_slot = !fresh_valid_q[0] ? 1'b0 : !fresh_valid_q[1] ? 1'b1 : !fresh_newer_q;
  assign fresh_other = !fresh_slot;
  assign fresh_other_stays = fresh_valid_q[fresh_other] && !fresh_leave[fresh_other];
  always_comb begin
    if (activate_node.tier != fresh_node_q[fresh_other].tier) begin
      fresh_new_less = activate_node.tier == TIER_COMMITTED;
    end else begin
      fresh_new_less = stamp_less(activate_node.finish, fresh_node_q[fresh_other].finish);
    end
  end

  always_comb begin
    fresh_flying = '0;
    for (int slot = 0; slot < FRESH_SLOTS; slot++) begin
      fresh_flying = fresh_flying + 2'(fresh_valid_q[slot] && !fresh_landed_q[slot]);
    end
  end

  assign fresh_ready = !fresh_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_valid_q    <= '0;
      fresh_eligible_q <= '0;
      fresh_landed_q   <= '0;
      fresh_pos_q      <= '0;
      fresh_node_q     <= '0;
      fresh_newer_q    <= 1'b0;
      fresh_best_q     <= 1'b0;
      fresh_lost_q     <= 1'b0;
      fresh_count_q    <= '0;
    end else if (sweep_start) begin
      fresh_valid_q  <= '0;
      fresh_landed_q <= '0;
      fresh_lost_q   <= 1'b0;
      fresh_count_q  <= '0;
    end else begin
      fresh_count_q <= fresh_count_q + FRESH_W'(fresh_push) - FRESH_W'(fresh_landed);

      for (int slot = 0; slot < FRESH_SLOTS; slot++) begin
        if (fresh_landed && (fresh_landed_pos == fresh_pos_q[slot])) begin
          fresh_landed_q[slot] <= 1'b1;
        end
        if (fresh_leave[slot]) begin
          fresh_valid_q[slot] <= 1'b0;
        end
      end

      if (fresh_push) begin
        fresh_valid_q[fresh_slot] <= 1'b1;
        fresh_eligible_q[fresh_slot] <= activate_eligible;
        fresh_landed_q[fresh_slot] <= 1'b0;
        fresh_pos_q[fresh_slot] <= free_alloc_pos;
        fresh_node_q[fresh_slot] <= activate_node;
        fresh_newer_q <= fresh_slot;
        fresh_best_q <= (fresh_other_stays && !fresh_new_less) ? fresh_other : fresh_slot;
      end else if (fresh_leave[fresh_best_q]) begin
        fresh_best_q <= !fresh_best_q;
      end

      // A child dropped before its roots were whole is found only in the
      // roots, so choices wait until every pass but those of kept children
      // has landed and the roots are whole.
      if (fresh_push && (&fresh_valid_q) && !fresh_leave[fresh_slot]) begin
        fresh_lost_q <= 1'b1;
      end else if ((fresh_count_q == FRESH_W'(fresh_flying)) && tree_roots_whole) begin
        fresh_lost_q <= 1'b0;
      end
    end
  end

  always_comb begin
    opq_next        = opq_q;
    opq_report_next = opq_report_q;
    opq_count_next  = opq_count_q;
    if (opq_issue) begin
      for (int slot = 0; slot < OPQ_DEPTH - 1; slot++) begin
        opq_next[slot]        = opq_next[slot+1];
        opq_report_next[slot] = opq_report_next[slot+1];
      end
      opq_count_next = opq_count_next - 1'b1;
    end
    if (commit) begin
      for (int index = 0; index < 2; index++) begin
        if (index < int'(commit_ops)) begin
          opq_next[OPQ_INDEX_W'(opq_count_next)]        = commit_op[index];
          opq_report_next[OPQ_INDEX_W'(opq_count_next)] = report_next;
          opq_count_next                                = opq_count_next + 1'b1;
        end
      end
    end
    if (transfer_push) begin
      opq_next[OPQ_INDEX_W'(opq_count_next)]        = transfer_op;
      opq_report_next[OPQ_INDEX_W'(opq_count_next)] = 1'b0;
      opq_count_next                                = opq_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opq_count_q <= '0;
    end else if (sweep_start) begin
      opq_count_q <= '0;
    end else begin
      opq_count_q <= opq_count_next;
    end
  end

  always_ff @(posedge clk) begin
    opq_q        <= opq_next;
    opq_report_q <= opq_report_next;
  end

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------
  // A choice that finds several waiting children at V' keeps V' and moves
  // every waiting child that has reached it to the eligible heap, up to four
  // passes in flight at once, before the choice is made again.

  assign transfer_start = exec_valid_q && (exec_step_q == STEP_COMMIT) && commit && transfer &&
      !event_bad_q && !exec_unlink && (exec_event_q.kind != KIND_ACTIVATE);
  assign transfer_room = (exec_step_q == STEP_TRANSFER) && (opq_count_q <= OPQ_W'(1));

  // One move ahead is queued behind the passes of each choice, where it
  // takes no slot that a later choice's passes could want.
  assign ahead_room = commit && emit && !event_error && (exec_step_q == STEP_COMMIT) &&
      (exec_event_q.kind != KIND_ACTIVATE) && !exec_unlink &&
      (32'(opq_count_q) + 32'(commit_ops) < OPQ_DEPTH);

  // Further moves take the slots in which only moves and inserted children
  // are queued or in flight, the roots are whole, and no served record or
  // reselect is offered or executing. Such a move has read every level before
  // the next choice's passes read the nodes behind their roots, so it never
  // holds a level RAM's port that those reads need. A choice or deletion that
  // waits for every pass stops them.
  //
  // A pass waits while another arrives at its first step, so a deep move
  // could delay the next choice's passes by a cycle. The served child's pass
  // issues at least two cycles after the move and the head's pass a cycle
  // later, so the move is issued only when it has passed the first step of
  // the served child and of every candidate head by then.
  function automatic logic [LEVEL_W-1:0] pass_step(input logic [LEVEL_W-1:0] level);
    return (32'(level) + 2 >= HEAP_LEVELS) ? '0 : LEVEL_W'(HEAP_LEVELS - 2 - 32'(level));
  endfunction

  always_comb begin
    logic [LEVEL_W-1:0] head_step;
    ahead_first_step = '0;
    ahead_next_step  = '0;
    if (head_valid_q) begin
      ahead_first_step = pass_step(head_pos_q.level);
    end
    head_step = '0;
    if (root_mins.eligible.valid && (pass_step(root_mins.eligible.pos.level) > head_step)) begin
      head_step = pass_step(root_mins.eligible.pos.level);
    end
    if (root_mins.first.valid && (pass_step(root_mins.first.pos.level) > head_step)) begin
      head_step = pass_step(root_mins.first.pos.level);
    end
    if (root_mins.bound.valid && (pass_step(root_mins.bound.pos.level) > head_step)) begin
      head_step = pass_step(root_mins.bound.pos.level);
    end
    for (int slot = 0; slot < FRESH_SLOTS; slot++) begin
      if (fresh_valid_q[slot] && (pass_step(fresh_pos_q[slot].level) > head_step)) begin
        head_step = pass_step(fresh_pos_q[slot].level);
      end
    end
    ahead_next_step = head_step;
  end

  assign ahead_move_step = pass_step(transfer_op.pos.level);
  assign ahead_clear = ({1'b0, ahead_first_step} <= {1'b0, ahead_move_step} + 1'b1) &&
      ({1'b0, ahead_next_step} <= {1'b0, ahead_move_step} + (LEVEL_W + 1)'(2));

  assign ahead_idle = (opq_count_q == '0) && !tree_busy_choice && tree_roots_whole &&
      ahead_clear && !settle_all_q && !integ_heap_flush &&
      !(exec_valid_q && (exec_event_q.kind != KIND_ACTIVATE)) &&
      !(csel_heap_head_valid && record_direct);

  // The bound of the moves ahead is set from V and the head once both are
  // written, a cycle after the choice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_start_q <= 1'b0;
    end else begin
      ahead_start_q <= commit && emit && !event_error && new_head_valid && !sweep_start &&
          (exec_event_q.kind != KIND_ACTIVATE);
    end
  end

  assign ahead_stop = sweep_start || (commit && demote && !event_bad_q &&
      (exec_step_q == STEP_COMMIT) && !exec_unlink && (exec_event_q.kind != KIND_ACTIVATE));

  vhq_heap_transfer u_transfer (
      .clk           (clk),
      .rst_n         (rst_n),
      .transfer_start(transfer_start),
      .transfer_vtime(vtime_next.value),
      .transfer_done (transfer_done),
      .ahead_start   (ahead_start_q),
      .ahead_vtime   (vtime_q.value),
      .ahead_length  (head_node_q.length),
      .ahead_stop    (ahead_stop),
      .lane_waiting  (lane_waiting),
      .lane_written  (lane_written),
      .push_ready    (transfer_room || ahead_room || ahead_idle),
      .push_valid    (transfer_push),
      .push_op       (transfer_op)
  );

  // ---------------------------------------------------------------------------
  // Tree, free positions and map
  // ---------------------------------------------------------------------------

  vhq_heap_tree #(
      .LEVELS(HEAP_LEVELS)
  ) u_tree (
      .clk             (clk),
      .rst_n           (rst_n),
      .tree_init_done  (tree_init_done),
      .op_valid        (opq_issue),
      .op_ready        (tree_op_ready),
      .op              (opq_q[0]),
      .op_report       (opq_report_q[0]),
      .tree_busy       (tree_busy),
      .tree_busy_choice(tree_busy_choice),
      .fresh_landed    (fresh_landed),
      .fresh_landed_pos(fresh_landed_pos),
      .tree_roots_whole(tree_roots_whole),
      .old_valid       (old_valid),
      .old_state       (old_state),
      .old_node        (old_node),
      .clear_start     (sweep_start),
      .root_mins       (root_mins),
      .root_view       (root_view),
      .lane_waiting    (lane_waiting),
      .lane_written    (lane_written),
      .level_corrected (level_corrected),
      .level_lost      (level_lost),
      .level_row       (level_row),
      .level_scrub     (heap_integ_scrub[HEAP_LEVELS:2])
  );

  vhq_heap_free #(
      .LEVELS(HEAP_LEVELS)
  ) u_free (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_init_done  (free_init_done),
      .free_clear      (sweep_start),
      .free_alloc_valid(free_alloc_valid),
      .free_alloc_pos  (free_alloc_pos),
      .free_alloc      (alloc_commit),
      .free_release    (release_fire_q),
      .free_release_pos(release_pos_q),
      .free_corrected  (free_corrected),
      .free_lost       (free_lost),
      .free_row        (free_row),
      .free_scrub      (heap_integ_scrub[1])
  );

  assign map_ram_wr_en   = sweep_row_write || map_write;
  assign map_ram_wr_sub  = sweep_row_write ? SUB_INDEX_W'(sweep_row_q) : map_wr_sub;
  assign map_ram_wr_data = sweep_row_write ? '0 : map_wr_data;

  vhq_ram_1r1w #(
      .DEPTH(NUM_SUBS),
      .WIDTH(MAP_W),
      .SCRUB(1)
  ) u_map (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (map_rd_en),
      .rd_addr         (map_rd_sub),
      .rd_data         (map_rd_data),
      .rd_corrected    (map_corrected),
      .rd_uncorrectable(map_lost),
      .wr_en           (map_ram_wr_en),
      .wr_addr         (map_ram_wr_sub),
      .wr_data         (map_ram_wr_data),
      .init_done       (map_init_done),
      .scrub_report    (heap_integ_scrub[0])
  );

  assign heap_integ_map_scan    = map_init_done && !map_rd_en;
  assign heap_integ_map_data    = heap_map_t'(map_rd_data);
  assign heap_integ_map_write   = map_ram_wr_en;
  assign heap_integ_map_sub     = SUB_W'(map_ram_wr_sub);
  assign heap_integ_map_wr_data = map_ram_wr_data;
  assign heap_integ_group       = bound_group_q;

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (commit && emit) begin
      out_valid_q <= 1'b1;
    end else if (heap_port_head_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit && emit) begin
      out_head_q.kind        <= emit_kind;
      out_head_q.group       <= bound_group_q;
      out_head_q.cfg_bank    <= exec_event_q.record.decide.cfg_bank;
      out_head_q.head.valid  <= event_error ? head_valid_q : new_head_valid;
      out_head_q.head.sub    <= event_error ? head_node_q.child : new_head_node.child;
      out_head_q.head.cls    <= event_error ? head_node_q.cls : new_head_node.cls;
      out_head_q.head.length <= event_error ? head_node_q.length : new_head_node.length;
      out_head_q.head.tier   <= event_error ? head_node_q.tier : new_head_node.tier;
      if (event_error ? !head_valid_q : !new_head_valid) begin
        out_head_q.head <= '0;
      end
    end
  end

  assign heap_port_head_valid = out_valid_q;
  assign heap_port_head       = out_head_q;

  // ---------------------------------------------------------------------------
  // Deletion result
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heap_integ_delete_done  <= 1'b0;
      heap_integ_delete_found <= 1'b0;
    end else begin
      heap_integ_delete_done <= exec_done && (exec_event_q.kind == KIND_DELETE);
      heap_integ_delete_found <= exec_done && (exec_event_q.kind == KIND_DELETE) &&
          (exec_step_q == STEP_OLD);
    end
  end

  always_ff @(posedge clk) begin
    if (exec_done && (exec_event_q.kind == KIND_DELETE)) begin
      heap_integ_delete_node <= old_node;
    end
  end

  // ---------------------------------------------------------------------------
  // Errors and quarantine
  // ---------------------------------------------------------------------------

  assign source_corrected[0] = map_corrected;
  assign source_lost[0]      = map_lost;
  assign source_row[0]       = 11'(map_rd_sub_q);
  assign source_corrected[1] = free_corrected;
  assign source_lost[1]      = free_lost;
  assign source_row[1]       = 11'(free_row);
  for (genvar level = 1; level < HEAP_LEVELS; level++) begin : g_level_err
    assign source_corrected[level+1] = level_corrected[level];
    assign source_lost[level+1]      = level_lost[level];
    assign source_row[level+1]       = 11'(level_row[level]);
  end

  vhq_heap_report #(
      .SOURCES(SOURCES),
      .ENGINE (ENGINE)
  ) u_report (
      .clk(clk),
      .rst_n(rst_n),
      .clear(sweep_start),
      .source_corrected(source_corrected),
      .source_lost(source_lost),
      .source_row(source_row),
      .event_refused(drop_record || (commit && event_error)),
      .event_sub(drop_record ? csel_heap_head.decide.sub : exec_event_q.record.decide.sub),
      .heap_errlog_valid(heap_errlog_valid),
      .heap_errlog_rec(heap_errlog_rec),
      .heap_integ_quarantine(heap_integ_quarantine)
  );

  logic unused_fields;
  assign unused_fields = ^{exec_event_q.record.quantum, exec_event_q.record.recip_weight,
                           exec_event_q.record.quantum_recip, choice_bound.valid,
                           choice_eligible.valid, choice_first.valid, root_mins};

endmodule
