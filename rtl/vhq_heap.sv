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
    input  logic                clk,
    input  logic                rst_n,
    input  logic                lane_event,
    output logic                heap_init_done,
    // binding
    input  logic                reconf_heap_bind_valid,
    input  logic [ GROUP_W-1:0] reconf_heap_bind_group,
    output logic                heap_reconf_clearing,
    output logic [ COUNT_W-1:0] heap_reconf_children,
    // subscriber records of the bound group
    input  logic                csel_heap_head_valid,
    output logic                csel_heap_head_ready,
    input  sub_head_t           csel_heap_head,
    // group records
    output logic                heap_port_head_valid,
    input  logic                heap_port_head_ready,
    output group_head_t         heap_port_head,
    // deletion through the map
    input  logic                integ_heap_delete_valid,
    output logic                integ_heap_delete_ready,
    input  logic [   SUB_W-1:0] integ_heap_delete_sub,
    output logic                heap_integ_delete_done,
    output logic                heap_integ_delete_found,
    output heap_node_t          heap_integ_delete_node,
    // integrity
    output logic                heap_integ_quarantine,
    // errors
    output logic                heap_errlog_valid,
    output err_rec_t            heap_errlog_rec
);

  localparam int unsigned SUB_INDEX_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned ENTRIES = heap_entries(HEAP_LEVELS);
  localparam int unsigned FREE_ADDR_W = $clog2(ENTRIES);
  localparam int unsigned OPQ_DEPTH = 4;
  localparam int unsigned OPQ_W = $clog2(OPQ_DEPTH + 1);
  localparam int unsigned SWEEP_W = SUB_INDEX_W + 1;
  localparam int unsigned SOURCES = HEAP_LEVELS + 1;

  typedef enum logic [1:0] {
    KIND_SERVED   = 2'd0,
    KIND_ACTIVATE = 2'd1,
    KIND_RESELECT = 2'd2,
    KIND_DELETE   = 2'd3
  } kind_e;

  typedef struct packed {
    kind_e     kind;
    sub_head_t record;
  } event_t;

  typedef enum logic [2:0] {
    STEP_STAMP  = 3'd0,
    STEP_ORDER  = 3'd1,
    STEP_CHOOSE = 3'd2,
    STEP_COMMIT = 3'd3,
    STEP_OLD    = 3'd4
  } step_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // group state
  logic                                 bound_valid_q;
  logic        [     GROUP_W-1:0]       bound_group_q;
  ext_stamp_t                           vtime_q;
  logic                                 head_valid_q;
  heap_pos_t                            head_pos_q;
  heap_node_t                           head_node_q;
  logic        [     COUNT_W-1:0]       children_q;
  logic                                 quarantine_q;
  logic                                 init_done_q;

  // clear sweep
  logic                                 sweep_busy_q;
  logic        [     SWEEP_W-1:0]       sweep_row_q;
  logic                                 sweep_start;
  logic                                 sweep_row_write;

  // accept and map read
  logic                                 accept;
  logic                                 accept_record;
  logic                                 accept_delete;
  logic                                 record_bound;
  logic                                 drop_record;
  event_t                               accept_event;
  logic                                 read_valid_q;
  event_t                               read_event_q;
  logic                                 hold_valid_q;
  event_t                               hold_event_q;
  heap_map_t                            hold_map_q;
  heap_map_t                            read_map;

  // execute stage
  logic                                 exec_valid_q;
  event_t                               exec_event_q;
  heap_map_t                            exec_map_q;
  step_e                                exec_step_q;
  logic                                 exec_done;
  logic                                 exec_take;

  // stamps
  logic        [     STAMP_W-1:0]       delta;
  logic                                 child_valid_q;
  heap_node_t                           child_node_q;
  ext_stamp_t                           vtime_base_q;
  logic                                 last_behind_q;
  logic        [     STAMP_W-1:0]       finish_last_q;
  logic        [     STAMP_W-1:0]       finish_now_q;
  logic                                 event_bad_q;

  // order flags
  heap_mins_t                           root_mins;
  heap_sum_t                            top_eligible;
  heap_sum_t                            top_waiting;
  heap_sum_t                            top_bound;
  tier_e                                tier_low;
  logic                                 eligible_in_q;
  logic                                 waiting_in_q;
  logic                                 child_in_q;
  logic                                 bound_in_q;
  logic                                 child_before_waiting_q;
  logic                                 waiting_before_child_q;
  logic                                 base_before_child_q;
  logic                                 base_before_waiting_q;
  logic                                 base_before_bound_q;
  logic                                 waiting_before_bound_q;
  logic                                 child_before_bound_q;
  logic                                 child_less_eligible_q;
  logic                                 bound_less_eligible_q;
  logic                                 bound_less_child_q;

  // choice
  logic                                 jump;
  logic                                 jump_to_child;
  ext_stamp_t                           vtime_next;
  logic                                 child_eligible;
  logic                                 bound_eligible;
  logic                                 waiting_eligible;
  logic                                 child_candidate;
  logic                                 bound_candidate;
  logic                                 pick_bound;
  logic                                 pick_child;
  logic                                 pick_eligible;
  logic                                 transfer;
  logic                                 transfer_q;
  logic                                 pick_bound_q;
  logic                                 pick_child_q;
  logic                                 pick_eligible_q;
  logic                                 child_eligible_q;
  ext_stamp_t                           vtime_next_q;
  heap_sum_t                            choice_eligible_q;
  heap_sum_t                            choice_bound_q;
  heap_sum_t                            choice_waiting_q;

  // commit
  logic                                 commit;
  logic                                 commit_room;
  logic        [               1:0]     commit_ops;
  heap_op_t    [               1:0]     commit_op;
  logic                                 new_head_valid;
  heap_pos_t                            new_head_pos;
  heap_node_t                           new_head_node;
  logic                                 emit;
  group_event_kind_e                    emit_kind;
  logic                                 map_wr_en;
  logic                                 map_write;
  logic                                 release_fire;
  logic        [ SUB_INDEX_W-1:0]       map_wr_sub;
  heap_map_t                            map_wr_data;
  logic                                 release_pos;
  heap_pos_t                            release_pos_at;
  logic                                 alloc;
  logic                                 vtime_write;
  ext_stamp_t                           vtime_write_value;
  logic                                 head_write;
  logic                                 event_error;
  heap_node_t                           activate_node;
  ext_stamp_t                           activate_start;
  logic                                 activate_eligible;
  heap_node_t                           delete_node;

  // op queue
  heap_op_t    [     OPQ_DEPTH-1:0]     opq_q;
  logic        [     OPQ_DEPTH-1:0]     opq_report_q;
  logic        [         OPQ_W-1:0]     opq_count_q;
  logic                                 opq_issue;
  logic                                 settled;
  logic                                 report_next;

  // tree and free list
  logic                                 tree_init_done;
  logic                                 tree_busy;
  logic                                 old_valid;
  slot_state_e                          old_state;
  heap_node_t                           old_node;
  logic        [   HEAP_LEVELS-1:0]     level_corrected;
  logic        [   HEAP_LEVELS-1:0]     level_lost;
  logic        [   HEAP_LEVELS-1:0][INDEX_W-1:0] level_row;
  logic                                 free_init_done;
  logic                                 free_alloc_valid;
  heap_pos_t                            free_alloc_pos;
  logic                                 free_corrected;
  logic                                 free_lost;
  logic        [   FREE_ADDR_W-1:0]     free_row;

  // map RAM
  logic                                 map_rd_en;
  logic        [ SUB_INDEX_W-1:0]       map_rd_sub;
  logic        [       MAP_W-1:0]       map_rd_data;
  logic                                 map_corrected;
  logic                                 map_lost;
  logic                                 map_init_done;
  logic                                 map_ram_wr_en;
  logic        [ SUB_INDEX_W-1:0]       map_ram_wr_sub;
  heap_map_t                            map_ram_wr_data;
  logic        [ SUB_INDEX_W-1:0]       map_rd_sub_q;
  logic                                 map_wr_en_q;
  logic        [ SUB_INDEX_W-1:0]       map_wr_sub_q;
  heap_map_t                            map_wr_data_q;

  // output
  logic                                 out_valid_q;
  group_head_t                          out_head_q;

  // errors
  logic        [       SOURCES-1:0]     source_corrected;
  logic        [       SOURCES-1:0]     source_lost;
  logic        [       SOURCES-1:0][10:0] source_row;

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

  assign sweep_start = init_done_q && !sweep_busy_q &&
      ((reconf_heap_bind_valid != bound_valid_q) ||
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
  // An event is taken every two cycles at most. Its map row is read as it is
  // taken, and any map write that lands before the event executes is merged
  // into the held row.

  assign record_bound = bound_valid_q && (csel_heap_head.decide.group == bound_group_q);
  assign accept = init_done_q && !sweep_busy_q && !sweep_start && !read_valid_q &&
      (!hold_valid_q || exec_take);
  assign csel_heap_head_ready = accept;
  assign accept_record = csel_heap_head_valid && accept;
  assign drop_record = accept_record && !record_bound;
  assign integ_heap_delete_ready = accept && !csel_heap_head_valid;
  assign accept_delete = integ_heap_delete_valid && integ_heap_delete_ready;

  always_comb begin
    accept_event = '0;
    if (accept_record) begin
      accept_event.record = csel_heap_head;
      unique case (csel_heap_head.kind)
        SUB_EV_ACTIVATE: accept_event.kind = KIND_ACTIVATE;
        SUB_EV_RESELECT: accept_event.kind = KIND_RESELECT;
        default:         accept_event.kind = KIND_SERVED;
      endcase
    end else begin
      accept_event.kind = KIND_DELETE;
      accept_event.record.decide.sub = integ_heap_delete_sub;
    end
  end

  assign map_rd_en = (accept_record && record_bound) || accept_delete;
  assign map_rd_sub = SUB_INDEX_W'((accept_record && (csel_heap_head.kind == SUB_EV_ACTIVATE)) ?
      csel_heap_head.head.sub : accept_event.record.decide.sub);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= map_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (map_rd_en) begin
      read_event_q <= accept_event;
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
  // cycle after lands before the held copy is taken.
  always_comb begin
    read_map = heap_map_t'(map_rd_data);
    if (map_wr_en_q && (map_wr_sub_q == map_rd_sub_q)) begin
      read_map = map_wr_data_q;
    end
    if (map_write && (map_wr_sub == map_rd_sub_q)) begin
      read_map = map_wr_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (read_valid_q) begin
      hold_valid_q <= 1'b1;
    end else if (exec_take) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      hold_event_q <= read_event_q;
      hold_map_q   <= read_map;
    end else if (hold_valid_q && map_write &&
                 (map_wr_sub == SUB_INDEX_W'(map_sub_of(hold_event_q)))) begin
      hold_map_q <= map_wr_data;
    end
  end

  function automatic logic [SUB_W-1:0] map_sub_of(input event_t event_in);
    return (event_in.kind == KIND_ACTIVATE) ? event_in.record.head.sub :
        event_in.record.decide.sub;
  endfunction

  // ---------------------------------------------------------------------------
  // Execute
  // ---------------------------------------------------------------------------

  assign exec_take = hold_valid_q && (!exec_valid_q || exec_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_valid_q <= 1'b0;
      exec_step_q  <= STEP_STAMP;
    end else if (exec_take) begin
      exec_valid_q <= 1'b1;
      exec_step_q  <= STEP_STAMP;
    end else if (exec_done) begin
      exec_valid_q <= 1'b0;
      exec_step_q  <= STEP_STAMP;
    end else if (exec_valid_q) begin
      unique case (exec_step_q)
        STEP_STAMP: begin
          exec_step_q <= (exec_event_q.kind == KIND_ACTIVATE) ? STEP_COMMIT : STEP_ORDER;
        end
        STEP_ORDER: begin
          if (exec_event_q.kind == KIND_DELETE) begin
            if (commit) begin
              exec_step_q <= STEP_OLD;
            end
          end else if (settled) begin
            exec_step_q <= STEP_CHOOSE;
          end
        end
        STEP_CHOOSE: exec_step_q <= STEP_COMMIT;
        STEP_COMMIT: begin
          if (commit && transfer_q) begin
            exec_step_q <= STEP_ORDER;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (exec_take) begin
      exec_event_q <= hold_event_q;
      exec_map_q   <= (map_write && (map_wr_sub == SUB_INDEX_W'(map_sub_of(hold_event_q)))) ?
          map_wr_data : hold_map_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stamps
  // ---------------------------------------------------------------------------
  // The class selector's stamps give only the service of the new head, so
  // the engine keeps its own start and finish of every child.

  assign delta = exec_event_q.record.stamps.finish - exec_event_q.record.stamps.start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      child_valid_q <= 1'b0;
      event_bad_q   <= 1'b0;
    end else if (exec_valid_q && (exec_step_q == STEP_STAMP)) begin
      child_valid_q <= exec_event_q.record.head.valid &&
          ((exec_event_q.kind == KIND_SERVED) || (exec_event_q.kind == KIND_RESELECT));
      unique case (exec_event_q.kind)
        KIND_ACTIVATE: begin
          event_bad_q <= exec_map_q.present || !exec_event_q.record.head.valid ||
              (32'(children_q) >= ENTRIES);
        end
        KIND_DELETE: begin
          event_bad_q <= !exec_map_q.present ||
              (head_valid_q && (exec_map_q.pos == head_pos_q));
        end
        default: begin
          event_bad_q <= !head_valid_q ||
              (exec_event_q.record.decide.sub != head_node_q.child);
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (exec_valid_q && (exec_step_q == STEP_STAMP)) begin
      child_node_q.child  <= head_node_q.child;
      child_node_q.cls    <= exec_event_q.record.head.cls;
      child_node_q.length <= exec_event_q.record.head.length;
      child_node_q.tier   <= exec_event_q.record.head.tier;
      if (exec_event_q.kind == KIND_SERVED) begin
        child_node_q.start  <= head_node_q.finish;
        child_node_q.finish <= head_node_q.finish + delta;
        vtime_base_q        <= ext_advance(vtime_q, exec_event_q.record.decide.length);
      end else begin
        child_node_q.start  <= head_node_q.start;
        child_node_q.finish <= head_node_q.start + delta;
        vtime_base_q        <= vtime_q;
      end
      last_behind_q <= !exec_map_q.known || ext_before(exec_map_q.last, vtime_q);
      finish_last_q <= exec_map_q.last.value + delta;
      finish_now_q  <= vtime_q.value + delta;
    end else if (commit && transfer_q) begin
      vtime_base_q <= vtime_next_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Order flags
  // ---------------------------------------------------------------------------
  // Every compare of the choice is made here in parallel against the settled
  // root, and the choice itself is a select on these flags.

  assign top_eligible = root_mins.eligible;
  assign top_waiting  = root_mins.waiting;
  assign top_bound    = root_mins.bound;

  always_comb begin
    tier_low = TIER_EXCESS;
    if ((top_eligible.valid && (top_eligible.node.tier == TIER_COMMITTED)) ||
        (top_waiting.valid && (top_waiting.node.tier == TIER_COMMITTED)) ||
        (child_valid_q && (child_node_q.tier == TIER_COMMITTED))) begin
      tier_low = TIER_COMMITTED;
    end
  end

  always_ff @(posedge clk) begin
    if (exec_valid_q && (exec_step_q == STEP_ORDER)) begin
      eligible_in_q <= top_eligible.valid && (top_eligible.node.tier == tier_low);
      waiting_in_q  <= top_waiting.valid && (top_waiting.node.tier == tier_low);
      bound_in_q    <= top_bound.valid && (top_bound.node.tier == tier_low);
      child_in_q    <= child_valid_q && (child_node_q.tier == tier_low);
      child_before_waiting_q <= stamp_before(child_node_q.start, top_waiting.node.start);
      waiting_before_child_q <= stamp_before(top_waiting.node.start, child_node_q.start);
      base_before_child_q    <= stamp_before(vtime_base_q.value, child_node_q.start);
      base_before_waiting_q  <= stamp_before(vtime_base_q.value, top_waiting.node.start);
      base_before_bound_q    <= stamp_before(vtime_base_q.value, top_bound.node.start);
      waiting_before_bound_q <= stamp_before(top_waiting.node.start, top_bound.node.start);
      child_before_bound_q   <= stamp_before(child_node_q.start, top_bound.node.start);
      child_less_eligible_q  <= stamp_before(child_node_q.finish, top_eligible.node.finish);
      bound_less_eligible_q  <= stamp_before(top_bound.node.finish, top_eligible.node.finish);
      bound_less_child_q     <= stamp_before(top_bound.node.finish, child_node_q.finish);
      choice_eligible_q      <= top_eligible;
      choice_waiting_q       <= top_waiting;
      choice_bound_q         <= top_bound;
    end
  end

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------
  // Only the lowest backlogged tier takes part. When none of its children has
  // reached V, V jumps to the smallest start of that tier. The waiting bound
  // is the smallest (tier, finish) of every waiting child: when its owner is
  // eligible it is a candidate itself, and when it is not and it still beats
  // the best candidate, the waiting top moves to the eligible heap and the
  // choice is made again on the settled root.

  assign jump_to_child = child_in_q && (!waiting_in_q || !waiting_before_child_q);
  assign jump = !eligible_in_q && (waiting_in_q || child_in_q) &&
      (jump_to_child ? base_before_child_q : base_before_waiting_q);

  always_comb begin
    vtime_next = vtime_base_q;
    if (jump) begin
      vtime_next = ext_ahead_of(vtime_base_q,
                                jump_to_child ? child_node_q.start : choice_waiting_q.node.start);
    end
  end

  always_comb begin
    if (!jump) begin
      child_eligible   = !base_before_child_q;
      bound_eligible   = !base_before_bound_q;
      waiting_eligible = !base_before_waiting_q;
    end else if (jump_to_child) begin
      child_eligible   = 1'b1;
      bound_eligible   = !child_before_bound_q;
      waiting_eligible = !child_before_waiting_q;
    end else begin
      child_eligible   = !waiting_before_child_q;
      bound_eligible   = !waiting_before_bound_q;
      waiting_eligible = 1'b1;
    end
  end

  assign child_candidate = child_in_q && child_eligible;
  assign bound_candidate = bound_in_q && bound_eligible;
  assign pick_bound = bound_candidate && (!eligible_in_q || bound_less_eligible_q) &&
      (!child_candidate || bound_less_child_q);
  assign pick_child = !pick_bound && child_candidate &&
      (!eligible_in_q || child_less_eligible_q);
  assign pick_eligible = !pick_bound && !pick_child && eligible_in_q;
  assign transfer = waiting_in_q && waiting_eligible && bound_in_q && !bound_candidate &&
      (!(pick_child || pick_eligible) || (pick_child && bound_less_child_q) ||
       (pick_eligible && bound_less_eligible_q));

  always_ff @(posedge clk) begin
    if (exec_valid_q && (exec_step_q == STEP_CHOOSE)) begin
      transfer_q       <= transfer;
      pick_bound_q     <= pick_bound;
      pick_child_q     <= pick_child;
      pick_eligible_q  <= pick_eligible;
      child_eligible_q <= child_valid_q && child_eligible;
      vtime_next_q     <= vtime_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------

  always_comb begin
    activate_start = last_behind_q ? vtime_q : exec_map_q.last;
    activate_eligible = last_behind_q || (exec_map_q.last == vtime_q);
    activate_node.child  = exec_event_q.record.head.sub;
    activate_node.cls    = exec_event_q.record.head.cls;
    activate_node.length = exec_event_q.record.head.length;
    activate_node.tier   = exec_event_q.record.head.tier;
    activate_node.start  = activate_start.value;
    activate_node.finish = last_behind_q ? finish_now_q : finish_last_q;
  end

  assign delete_node = old_node;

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
    vtime_write_value = vtime_next_q;
    event_error       = 1'b0;

    if (exec_valid_q) begin
      unique case (exec_event_q.kind)

        // activation: a new child, or the head of an idle group
        KIND_ACTIVATE: begin
          if (exec_step_q == STEP_COMMIT) begin
            if (event_bad_q) begin
              event_error = 1'b1;
            end else begin
              alloc                = 1'b1;
              commit_ops           = 2'd1;
              commit_op[0].pos     = free_alloc_pos;
              commit_op[0].write_node = 1'b1;
              commit_op[0].node    = activate_node;
              commit_op[0].state   = activate_eligible ? SLOT_ELIGIBLE : SLOT_WAITING;
              map_wr_en            = 1'b1;
              map_wr_sub           = SUB_INDEX_W'(activate_node.child);
              map_wr_data          = exec_map_q;
              map_wr_data.present  = 1'b1;
              map_wr_data.pos      = free_alloc_pos;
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

        // deletion of a child that is not the head
        KIND_DELETE: begin
          if ((exec_step_q == STEP_ORDER) && settled && !event_bad_q) begin
            commit_ops              = 2'd1;
            commit_op[0].pos        = exec_map_q.pos;
            commit_op[0].write_node = 1'b0;
            commit_op[0].state      = SLOT_EMPTY;
            report_next             = 1'b1;
          end
          if ((exec_step_q == STEP_OLD) && old_valid) begin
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
          if (exec_step_q == STEP_COMMIT) begin
            if (event_bad_q) begin
              event_error = 1'b1;
              emit        = 1'b1;
              emit_kind   = (exec_event_q.kind == KIND_RESELECT) ? GROUP_EV_RESELECT :
                  GROUP_EV_SERVED;
            end else if (transfer_q) begin
              commit_ops              = 2'd1;
              commit_op[0].pos        = choice_waiting_q.pos;
              commit_op[0].write_node = 1'b0;
              commit_op[0].state      = SLOT_ELIGIBLE;
              vtime_write             = 1'b1;
            end else begin
              commit_ops              = 2'd1;
              commit_op[0].pos        = head_pos_q;
              commit_op[0].write_node = 1'b1;
              commit_op[0].node       = child_node_q;
              if (!child_valid_q) begin
                commit_op[0].state = SLOT_EMPTY;
                release_pos        = 1'b1;
                release_pos_at     = head_pos_q;
                map_wr_en          = 1'b1;
                map_wr_sub         = SUB_INDEX_W'(head_node_q.child);
                map_wr_data.known  = 1'b1;
                map_wr_data.last   = ext_near(vtime_q, (exec_event_q.kind == KIND_SERVED) ?
                                              head_node_q.finish : head_node_q.start);
              end else if (pick_child_q) begin
                commit_op[0].state = SLOT_HEAD;
              end else begin
                commit_op[0].state = child_eligible_q ? SLOT_ELIGIBLE : SLOT_WAITING;
              end
              if (pick_bound_q || pick_eligible_q) begin
                commit_ops              = 2'd2;
                commit_op[1].pos        = pick_bound_q ? choice_bound_q.pos :
                    choice_eligible_q.pos;
                commit_op[1].write_node = 1'b0;
                commit_op[1].state      = SLOT_HEAD;
              end
              head_write     = 1'b1;
              new_head_valid = pick_bound_q || pick_child_q || pick_eligible_q;
              new_head_pos   = pick_bound_q ? choice_bound_q.pos :
                  (pick_eligible_q ? choice_eligible_q.pos : head_pos_q);
              new_head_node  = pick_bound_q ? choice_bound_q.node :
                  (pick_eligible_q ? choice_eligible_q.node : child_node_q);
              vtime_write    = 1'b1;
              emit           = 1'b1;
              emit_kind      = (exec_event_q.kind == KIND_RESELECT) ? GROUP_EV_RESELECT :
                  GROUP_EV_SERVED;
            end
          end
        end
      endcase
    end
  end

  // The commit waits for room in the op queue and for the output register.
  // A released position reaches the allocator a cycle later.
  assign commit_room = (32'(opq_count_q) + 32'(commit_ops) <= OPQ_DEPTH) &&
      (!emit || !out_valid_q || heap_port_head_ready) && (!alloc || free_alloc_valid);
  assign commit = exec_valid_q && commit_room &&
      ((exec_step_q == STEP_COMMIT) ||
       ((exec_event_q.kind == KIND_DELETE) && (exec_step_q == STEP_ORDER) && settled));

  always_comb begin
    exec_done = 1'b0;
    if (exec_valid_q) begin
      unique case (exec_event_q.kind)
        KIND_DELETE: begin
          exec_done = ((exec_step_q == STEP_ORDER) && settled && event_bad_q && commit_room) ||
              ((exec_step_q == STEP_OLD) && old_valid);
        end
        default: begin
          exec_done = commit && !transfer_q;
          if (exec_event_q.kind == KIND_ACTIVATE) begin
            exec_done = commit;
          end
        end
      endcase
    end
  end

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
      children_q <= children_q + COUNT_W'(commit && alloc) - COUNT_W'(release_fire);
    end
  end

  assign heap_reconf_children = children_q;

  // ---------------------------------------------------------------------------
  // Op queue
  // ---------------------------------------------------------------------------
  // Passes issue in decision-lane cycles only, so each level RAM is read in
  // decision-lane cycles and written in event-lane cycles.

  assign opq_issue = (opq_count_q != '0) && !lane_event && !sweep_busy_q;
  assign settled = (opq_count_q == '0) && !tree_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opq_count_q  <= '0;
      opq_q        <= '0;
      opq_report_q <= '0;
    end else if (sweep_start) begin
      opq_count_q <= '0;
    end else begin
      heap_op_t [OPQ_DEPTH-1:0] queue;
      logic [OPQ_DEPTH-1:0] report;
      logic [OPQ_W-1:0] count;
      queue  = opq_q;
      report = opq_report_q;
      count  = opq_count_q;
      if (opq_issue) begin
        for (int slot = 0; slot < OPQ_DEPTH - 1; slot++) begin
          queue[slot]  = queue[slot+1];
          report[slot] = report[slot+1];
        end
        count = count - 1'b1;
      end
      if (commit) begin
        for (int index = 0; index < 2; index++) begin
          if (index < int'(commit_ops)) begin
            queue[count]  = commit_op[index];
            report[count] = report_next;
            count         = count + 1'b1;
          end
        end
      end
      opq_q        <= queue;
      opq_report_q <= report;
      opq_count_q  <= count;
    end
  end

  // ---------------------------------------------------------------------------
  // Tree, free positions and map
  // ---------------------------------------------------------------------------

  vhq_heap_tree #(
      .LEVELS(HEAP_LEVELS)
  ) u_tree (
      .clk            (clk),
      .rst_n          (rst_n),
      .tree_init_done (tree_init_done),
      .op_valid       (opq_issue),
      .op             (opq_q[0]),
      .op_report      (opq_report_q[0]),
      .tree_busy      (tree_busy),
      .old_valid      (old_valid),
      .old_state      (old_state),
      .old_node       (old_node),
      .clear_start    (sweep_start),
      .root_mins      (root_mins),
      .level_corrected(level_corrected),
      .level_lost     (level_lost),
      .level_row      (level_row)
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
      .free_alloc      (commit && alloc),
      .free_release    (release_fire),
      .free_release_pos(release_pos_at),
      .free_corrected  (free_corrected),
      .free_lost       (free_lost),
      .free_row        (free_row)
  );

  assign map_write = map_wr_en && (commit || (exec_event_q.kind == KIND_DELETE));
  assign release_fire = release_pos && (commit || (exec_event_q.kind == KIND_DELETE));
  assign map_ram_wr_en = sweep_row_write || map_write;
  assign map_ram_wr_sub  = sweep_row_write ? SUB_INDEX_W'(sweep_row_q) : map_wr_sub;
  assign map_ram_wr_data = sweep_row_write ? '0 : map_wr_data;

  vhq_ram_1r1w #(
      .DEPTH(NUM_SUBS),
      .WIDTH(MAP_W)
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
      .init_done       (map_init_done)
  );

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
      heap_integ_delete_done  <= exec_done && (exec_event_q.kind == KIND_DELETE);
      heap_integ_delete_found <= exec_done && (exec_event_q.kind == KIND_DELETE) &&
          (exec_step_q == STEP_OLD);
    end
  end

  always_ff @(posedge clk) begin
    if (exec_done && (exec_event_q.kind == KIND_DELETE)) begin
      heap_integ_delete_node <= delete_node;
    end
  end

  // ---------------------------------------------------------------------------
  // Errors and quarantine
  // ---------------------------------------------------------------------------
  // One record per cycle: an uncorrectable read first, then the lowest RAM.
  // Any uncorrectable read quarantines the bound group until it is rebound.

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heap_errlog_valid <= 1'b0;
      heap_errlog_rec   <= '0;
    end else begin
      logic found;
      found             = 1'b0;
      heap_errlog_valid <= 1'b0;
      for (int source = 0; source < SOURCES; source++) begin
        if (!found && source_lost[source]) begin
          found                  = 1'b1;
          heap_errlog_valid      <= 1'b1;
          heap_errlog_rec.cause  <= ERR_RAM_UNCORRECTED;
          heap_errlog_rec.source <= SRC_HEAP;
          heap_errlog_rec.ram    <= 4'(source);
          heap_errlog_rec.index  <= {3'(ENGINE), source_row[source]};
        end
      end
      for (int source = 0; source < SOURCES; source++) begin
        if (!found && source_corrected[source]) begin
          found                  = 1'b1;
          heap_errlog_valid      <= 1'b1;
          heap_errlog_rec.cause  <= ERR_RAM_CORRECTED;
          heap_errlog_rec.source <= SRC_HEAP;
          heap_errlog_rec.ram    <= 4'(source);
          heap_errlog_rec.index  <= {3'(ENGINE), source_row[source]};
        end
      end
      if (!found && (drop_record || (commit && event_error))) begin
        heap_errlog_valid      <= 1'b1;
        heap_errlog_rec.cause  <= ERR_GROUP_EVENT;
        heap_errlog_rec.source <= SRC_HEAP;
        heap_errlog_rec.ram    <= '0;
        heap_errlog_rec.index  <= {3'(ENGINE), 11'(drop_record ? csel_heap_head.decide.sub :
                                                   exec_event_q.record.decide.sub)};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarantine_q <= 1'b0;
    end else if (sweep_start) begin
      quarantine_q <= 1'b0;
    end else if (|source_lost) begin
      quarantine_q <= 1'b1;
    end
  end

  assign heap_integ_quarantine = quarantine_q;

  logic unused_fields;
  assign unused_fields = ^{old_state, exec_event_q.record.quantum, exec_event_q.record.recip_weight,
                           exec_event_q.record.head.valid, choice_bound_q.valid,
                           choice_eligible_q.valid, choice_waiting_q.valid};

endmodule
