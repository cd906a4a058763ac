// =============================================================================
// vhq_csel_defer.sv
// Deferred lists, parked loop records and their look-ahead
// =============================================================================

module vhq_csel_defer
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_SUBS  = 2048,
    parameter int unsigned NUM_PORTS = 16
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    lane_event,
    output logic                                                    defer_init_done,
    // allowed classes per port
    input  logic                       [NUM_PORTS-1:0][CLASSES-1:0] port_csel_allowed,
    // append from stage 5
    input  logic                                                    defer_append,
    input  logic                       [   PORT_W-1:0]              defer_append_port,
    input  logic                       [    SUB_W-1:0]              defer_append_sub,
    // restore candidate for the next event slot
    output logic                                                    defer_restore_valid,
    output logic                       [   PORT_W-1:0]              defer_restore_port,
    output logic                       [    SUB_W-1:0]              defer_restore_sub,
    input  logic                                                    defer_restore_take,
    output logic                                                    defer_walking,
    // next-pointer RAM errors
    output logic                                                    defer_rd_corrected,
    output logic                                                    defer_rd_uncorrectable,
    output logic                       [    SUB_W-1:0]              defer_rd_sub,
    output logic                                                    defer_rd_look,
    // loop records taken and views owed per group
    input  logic                                                    loop_take,
    input  logic                       [  GROUP_W-1:0]              loop_take_group,
    input  logic                       [  GROUP_W-1:0]              loop_query_group,
    output logic                                                    loop_query_owed,
    input  logic                                                    view_take,
    input  logic                       [  GROUP_W-1:0]              view_take_group,
    input  logic                       [  GROUP_W-1:0]              view_query_group,
    output logic                                                    view_query_owed,
    output logic                                                    view_query_wakes,
    input  logic                       [    SUB_W-1:0]              view_query_sub,
    input  logic                       [  CLASS_W-1:0]              view_query_cls,
    input  logic                                                    view_query_frame,
    output logic                                                    view_query_converts,
    // look-ahead rows, written one cycle after their view is taken
    output logic                                                    look_init_done,
    input  logic                       [    SUB_W-1:0]              view_take_sub,
    input  queue_ahead_t               [  CLASSES-1:0]              view_take_ahead,
    input  logic                                                    look_fill_valid,
    input  look_fill_t                                              look_fill,
    input  logic                                                    look_read,
    input  logic                       [    SUB_W-1:0]              look_read_sub,
    output logic                                                    look_write_valid,
    output logic                       [    SUB_W-1:0]              look_write_sub,
    output logic                                                    retry_writing,
    output logic                                                    look_fill_waiting,
    // loop record in stage 1, which proceeds or parks
    input  logic                                                    loop_s1,
    input  decide_t                                                 loop_decide_s1,
    input  logic                                                    loop_behind_s1,
    input  logic                       [   SLOT_W-1:0]              loop_head_seq_s1,
    output logic                                                    park_s1,
    output logic                                                    lone_s1,
    output logic                       [    LEN_W-1:0]              look_length_s1,
    output logic                                                    park_full,
    output logic                                                    park_last,
    // parked records that try the look-ahead again
    output logic                                                    retry_valid,
    output decide_t                                                 retry_decide,
    input  logic                                                    retry_take,
    output vhq_ram_pkg::scrub_report_t [          1:0]              defer_scrub
);

  localparam int unsigned ROW_ADDR_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned COUNT_W = $clog2(NUM_SUBS + 1);

  typedef struct packed {
    logic [SUB_W-1:0]   head;
    logic [SUB_W-1:0]   tail;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] walk_left;
  } list_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // next-pointer RAM
  logic                                  next_rd_en;
  logic  [  ROW_ADDR_W-1:0]              next_rd_addr;
  logic  [       SUB_W-1:0]              next_rd_data;
  logic                                  next_rd_corrected;
  logic                                  next_rd_uncorrectable;
  logic                                  next_wr_en;
  logic  [  ROW_ADDR_W-1:0]              next_wr_addr;
  logic  [       SUB_W-1:0]              next_wr_data;

  // lists and walks
  list_t [   NUM_PORTS-1:0]              list_q;
  logic  [   NUM_PORTS-1:0][CLASSES-1:0] allowed_q;
  logic  [   NUM_PORTS-1:0][CLASSES-1:0] allowed_prev_q;
  logic  [   NUM_PORTS-1:0]              port_rise;
  logic  [   NUM_PORTS-1:0]              port_pop;
  logic  [   NUM_PORTS-1:0]              port_append;
  logic  [   NUM_PORTS-1:0][COUNT_W-1:0] count_next;
  logic  [   NUM_PORTS-1:0][COUNT_W-1:0] count_stay;
  logic  [   NUM_PORTS-1:0]              port_first;
  logic  [   NUM_PORTS-1:0]              walk_pop_q;
  logic  [   NUM_PORTS-1:0][COUNT_W-1:0] walk_now;
  logic  [   NUM_PORTS-1:0]              port_walking;
  logic                                  load_pending_q;
  logic  [PORT_INDEX_W-1:0]              load_port_q;
  logic  [       SUB_W-1:0]              load_sub_q;
  logic  [PORT_INDEX_W-1:0]              append_index;
  logic                                  append_in_range;

  // candidate
  logic  [PORT_INDEX_W-1:0]              last_port_q;
  logic                                  pick_found;
  logic  [PORT_INDEX_W-1:0]              pick_port;
  logic  [       SUB_W-1:0]              pick_sub;
  logic                                  candidate_valid_q;
  logic  [PORT_INDEX_W-1:0]              candidate_port_q;
  logic  [       SUB_W-1:0]              candidate_sub_q;

  // ---------------------------------------------------------------------------
  // Next-pointer RAM
  // ---------------------------------------------------------------------------

  vhq_ram_1r1w #(
      .DEPTH (NUM_SUBS),
      .WIDTH (SUB_W),
      .MIRROR(0),
      .SCRUB (1)
  ) u_next (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (next_rd_en),
      .rd_addr         (next_rd_addr),
      .rd_data         (next_rd_data),
      .rd_corrected    (next_rd_corrected),
      .rd_uncorrectable(next_rd_uncorrectable),
      .wr_en           (next_wr_en),
      .wr_addr         (next_wr_addr),
      .wr_data         (next_wr_data),
      .init_done       (defer_init_done),
      .scrub_report    (defer_scrub[0])
  );

  assign append_index    = PORT_INDEX_W'(defer_append_port);
  assign append_in_range = 32'(defer_append_port) < 32'(NUM_PORTS);

  assign next_rd_en      = defer_restore_take;
  assign next_rd_addr    = ROW_ADDR_W'(candidate_sub_q);

  // A pop of the only entry in the cycle of the append leaves the new entry
  // alone in the list, and its stale link is never read.
  assign next_wr_en      = defer_append && append_in_range && (list_q[append_index].count != '0);
  assign next_wr_addr    = ROW_ADDR_W'(list_q[append_index].tail);
  assign next_wr_data    = defer_append_sub;

  // ---------------------------------------------------------------------------
  // Rising allowed bits
  // ---------------------------------------------------------------------------

  // The rise is taken one cycle late, because an append lands one cycle after
  // the decision that saw the mask. A walk then always counts an entry whose
  // decision missed the new class.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed_q      <= '0;
      allowed_prev_q <= '0;
    end else begin
      allowed_q      <= port_csel_allowed;
      allowed_prev_q <= allowed_q;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_rise[port] = |(allowed_q[port] & ~allowed_prev_q[port]);
    end
  end

  // ---------------------------------------------------------------------------
  // List updates
  // ---------------------------------------------------------------------------

  // The stored walk count lags a pop by one cycle, and walk_pop_q takes it
  // off on the way out. The restore grant arrives late, so it must not reach
  // the walk count's adder.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_pop[port] = defer_restore_take && (candidate_port_q == PORT_INDEX_W'(port));
      port_append[port] = defer_append && append_in_range && (append_index == PORT_INDEX_W'(port));
      count_stay[port] = list_q[port].count + COUNT_W'(port_append[port]);
      count_next[port] = count_stay[port] - COUNT_W'(port_pop[port]);
      port_first[port] = port_pop[port] ? (count_stay[port] == COUNT_W'(2)) :
          (count_stay[port] == COUNT_W'(1));
      walk_now[port] = list_q[port].walk_left - COUNT_W'(walk_pop_q[port]);
      port_walking[port] = (list_q[port].walk_left != COUNT_W'(walk_pop_q[port]));
    end
  end

  // A walk covers the entries present when its rise is seen. Entries that go
  // back on the list during the walk are behind them and wait for the next
  // rise.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_q     <= '0;
      walk_pop_q <= '0;
    end else begin
      walk_pop_q <= port_pop;
      for (int port = 0; port < NUM_PORTS; port++) begin
        list_q[port].count     <= count_next[port];
        list_q[port].walk_left <= port_rise[port] ? count_stay[port] : walk_now[port];

        if (port_append[port]) begin
          list_q[port].tail <= defer_append_sub;
        end
        if (port_append[port] && port_first[port]) begin
          list_q[port].head <= defer_append_sub;
        end else if (load_pending_q && (load_port_q == PORT_INDEX_W'(port))) begin
          list_q[port].head <= next_rd_data;
        end
      end
    end
  end

  // The link of a popped entry arrives in the decision-lane cycle, before the
  // next pop can be taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= 1'b0;
    end else begin
      load_pending_q <= defer_restore_take && (list_q[candidate_port_q].count > COUNT_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (defer_restore_take) begin
      load_port_q <= candidate_port_q;
      load_sub_q  <= candidate_sub_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Restore candidate
  // ---------------------------------------------------------------------------

  // Ports take turns. The candidate is chosen in decision-lane cycles and
  // offered in the event-lane cycle that follows.
  always_comb begin
    pick_found = 1'b0;
    pick_port  = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!pick_found && port_walking[port] && (PORT_INDEX_W'(port) > last_port_q)) begin
        pick_found = 1'b1;
        pick_port  = PORT_INDEX_W'(port);
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!pick_found && port_walking[port]) begin
        pick_found = 1'b1;
        pick_port  = PORT_INDEX_W'(port);
      end
    end
  end

  assign pick_sub = (load_pending_q && (load_port_q == pick_port)) ? next_rd_data :
      list_q[pick_port].head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid_q <= 1'b0;
      last_port_q       <= '0;
    end else begin
      if (!lane_event) begin
        candidate_valid_q <= pick_found;
      end else if (defer_restore_take) begin
        candidate_valid_q <= 1'b0;
      end
      if (defer_restore_take) begin
        last_port_q <= candidate_port_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!lane_event) begin
      candidate_port_q <= pick_port;
      candidate_sub_q  <= pick_sub;
    end
  end

  assign defer_restore_valid = candidate_valid_q;
  assign defer_restore_port  = PORT_W'(candidate_port_q);
  assign defer_restore_sub   = candidate_sub_q;
  assign defer_walking       = (|port_walking) || candidate_valid_q;

  // ---------------------------------------------------------------------------
  // Views owed per group
  // ---------------------------------------------------------------------------

  // A group owes one view for every loop record taken, and at most two of its
  // decisions are in flight. Views of one group arrive in decision order.
  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT_MAX;
  localparam int unsigned GROUP_INDEX_W = $clog2(NUM_GROUPS);
  localparam int unsigned OWED_W = $clog2(LOOP_PASSES_MAX + 1);
  localparam int unsigned PARK_COUNT_W = $clog2(LOOP_PARK_SLOTS + 1);

  typedef struct packed {
    logic valid;
    logic behind;
    logic retry;
  } park_slot_t;

  logic       [     NUM_GROUPS-1:0][OWED_W-1:0] owed_q;
  logic       [     NUM_GROUPS-1:0]             owed_take;
  logic       [     NUM_GROUPS-1:0]             owed_give;
  park_slot_t [LOOP_PARK_SLOTS-1:0]             slot_q;
  decide_t    [LOOP_PARK_SLOTS-1:0]             slot_decide_q;
  logic       [LOOP_PARK_SLOTS-1:0]             slot_view;
  logic       [LOOP_PARK_SLOTS-1:0]             slot_free;
  logic       [LOOP_PARK_SLOTS-1:0]             slot_fill;
  logic       [LOOP_PARK_SLOTS-1:0]             slot_retry;
  logic       [   PARK_COUNT_W-1:0]             slots_used;

  function automatic logic [GROUP_INDEX_W-1:0] group_index(input logic [GROUP_W-1:0] group);
    return GROUP_INDEX_W'(group);
  endfunction

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      owed_take[group] = loop_take && (group_index(loop_take_group) == GROUP_INDEX_W'(group));
      owed_give[group] = view_take && (group_index(view_take_group) == GROUP_INDEX_W'(group)) &&
          (owed_q[group] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (owed_take[group] != owed_give[group]) begin
          owed_q[group] <= owed_take[group] ? owed_q[group] + 1'b1 : owed_q[group] - 1'b1;
        end
      end
    end
  end

  assign loop_query_owed = (owed_q[group_index(loop_query_group)] != '0);
  assign view_query_owed = (owed_q[group_index(view_query_group)] != '0);

  // ---------------------------------------------------------------------------
  // Parking slots
  // ---------------------------------------------------------------------------

  // A parked record waits for its own view. A slot whose record is not behind
  // an earlier view of its group is woken by the next view of the group, and
  // every other slot of the group moves one view closer. A record that parked
  // behind an earlier view tries the look-ahead again once that view is in,
  // unless its own view completes it first.
  always_comb begin
    view_query_wakes = 1'b0;
    slots_used       = '0;
    for (int slot = 0; slot < LOOP_PARK_SLOTS; slot++) begin
      view_query_wakes |= slot_q[slot].valid && !slot_q[slot].behind &&
          (slot_decide_q[slot].group == view_query_group);
      slot_view[slot] = view_take && slot_q[slot].valid &&
          (slot_decide_q[slot].group == view_take_group);
      slot_free[slot] = slot_view[slot] && !slot_q[slot].behind;
      slots_used += PARK_COUNT_W'(slot_q[slot].valid);
    end
  end

  always_comb begin
    logic placed;
    placed    = 1'b0;
    slot_fill = '0;
    for (int slot = 0; slot < LOOP_PARK_SLOTS; slot++) begin
      if (park_s1 && !placed && !slot_q[slot].valid) begin
        slot_fill[slot] = 1'b1;
        placed          = 1'b1;
      end
    end
  end

  always_comb begin
    logic found;
    found        = 1'b0;
    slot_retry   = '0;
    retry_decide = slot_decide_q[0];
    for (int slot = 0; slot < LOOP_PARK_SLOTS; slot++) begin
      if (!found && slot_q[slot].valid && slot_q[slot].retry) begin
        found            = 1'b1;
        slot_retry[slot] = 1'b1;
        retry_decide     = slot_decide_q[slot];
      end
    end
    retry_valid = found;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      for (int slot = 0; slot < LOOP_PARK_SLOTS; slot++) begin
        if (slot_fill[slot]) begin
          slot_q[slot].valid  <= 1'b1;
          slot_q[slot].behind <= loop_behind_s1;
          slot_q[slot].retry  <= 1'b0;
        end else if (slot_free[slot] || (retry_take && slot_retry[slot])) begin
          slot_q[slot].valid <= 1'b0;
        end else if (slot_view[slot]) begin
          slot_q[slot].behind <= 1'b0;
          slot_q[slot].retry  <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < LOOP_PARK_SLOTS; slot++) begin
      if (slot_fill[slot]) begin
        slot_decide_q[slot] <= loop_decide_s1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Emptied records
  // ---------------------------------------------------------------------------

  // A record that proceeded with its class emptied was not behind a view, so
  // its own view is the next one of its group, and a group holds at most one
  // such record. That view activates the class when it shows a head there.
  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    logic [SUB_W-1:0]   sub;
    logic [CLASS_W-1:0] cls;
  } empty_slot_t;

  empty_slot_t [LOOP_PARK_SLOTS-1:0] empty_q;
  logic        [LOOP_PARK_SLOTS-1:0] empty_fill;
  logic        [LOOP_PARK_SLOTS-1:0] empty_view;
  logic                              empty_full;

  always_comb begin
    logic placed;
    placed              = 1'b0;
    empty_fill          = '0;
    empty_full          = 1'b1;
    view_query_converts = 1'b0;
    for (int slot = 0; slot < LOOP_PARK_SLOTS; slot++) begin
      empty_full &= empty_q[slot].valid;
      if (lone_s1 && !placed && !empty_q[slot].valid) begin
        empty_fill[slot] = 1'b1;
        placed           = 1'b1;
      end
      empty_view[slot] = view_take && empty_q[slot].valid &&
          (empty_q[slot].group == view_take_group);
      view_query_converts |= empty_q[slot].valid && (empty_q[slot].group == view_query_group) &&
          (empty_q[slot].sub == view_query_sub) && (empty_q[slot].cls == view_query_cls) &&
          view_query_frame;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_q <= '0;
    end else begin
      for (int slot = 0; slot < LOOP_PARK_SLOTS; slot++) begin
        if (empty_fill[slot]) begin
          empty_q[slot] <= '{
              valid: 1'b1,
              group: loop_decide_s1.group,
              sub: loop_decide_s1.sub,
              cls: loop_decide_s1.cls
          };
        end else if (empty_view[slot]) begin
          empty_q[slot].valid <= 1'b0;
        end
      end
    end
  end

  // The record in stage 1 may still park, so it holds a slot as well.
  assign park_full = (slots_used + PARK_COUNT_W'(loop_s1)) >= PARK_COUNT_W'(LOOP_PARK_SLOTS);
  assign park_last = (slots_used + PARK_COUNT_W'(loop_s1)) >= PARK_COUNT_W'(LOOP_PARK_SLOTS - 1);

  // ---------------------------------------------------------------------------
  // Look-ahead RAM
  // ---------------------------------------------------------------------------

  // A loop record does not read a row in the cycle that row is written,
  // because the read would return the row before the view.
  logic                        look_wr_q;
  logic         [   SUB_W-1:0] look_wr_sub_q;
  queue_ahead_t [ CLASSES-1:0] look_wr_data_q;
  queue_ahead_t [ CLASSES-1:0] look_rd_data;
  logic                        look_rd_corrected;
  logic                        look_rd_uncorrectable;
  queue_ahead_t                look_s1;
  logic                        look_usable_s1;
  logic                        look_rd_en;
  logic         [   SUB_W-1:0] look_rd_sub;
  logic                        look_wr_en;
  logic         [   SUB_W-1:0] look_wr_sub;
  queue_ahead_t [ CLASSES-1:0] look_wr_data;

  // frame behind a lone head, merged into its row
  logic                        fill_pending_q;
  look_fill_t                  fill_q;
  logic                        fill_stale_q;
  logic                        fill_read;
  logic                        fill_load;
  logic                        merge_valid_q;
  look_fill_t                  merge_q;
  logic                        merge_stale_q;
  queue_ahead_t [ CLASSES-1:0] merge_row;
  logic                        fill_wr_q;
  logic         [   SUB_W-1:0] fill_wr_sub_q;
  queue_ahead_t [ CLASSES-1:0] fill_wr_data_q;
  logic                        fill_wr_go;
  logic         [ CLASS_W-1:0] fill_wr_cls_q;
  logic                        fill_done_q;
  logic         [   SUB_W-1:0] fill_done_sub_q;
  logic         [ CLASS_W-1:0] fill_done_cls_q;
  logic         [ CLASSES-1:0] view_unsure;
  queue_ahead_t [ CLASSES-1:0] view_wr_data;
  logic                        fill_near_s1;
  logic                        notice_load;
  logic                        fill_replaced;
  logic                        merge_lost;
  logic         [NUM_SUBS-1:0] doubt_q;

  // An announcement follows its notice by three cycles.
  localparam int unsigned NOTICE_STAGES = 3;

  typedef struct packed {
    logic [SUB_W-1:0]   sub;
    logic [CLASS_W-1:0] cls;
  } notice_t;

  logic    [NOTICE_STAGES-1:0] notice_valid_q;
  notice_t [NOTICE_STAGES-1:0] notice_q;
  logic                        lone_usable_s1;
  logic    [SUB_W+CLASS_W-1:0] loop_class_s1;

  vhq_ram_1r1w #(
      .DEPTH (NUM_SUBS),
      .WIDTH ($bits(queue_ahead_t) * CLASSES),
      .MIRROR(0),
      .SCRUB (1)
  ) u_look (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (look_rd_en),
      .rd_addr         (ROW_ADDR_W'(look_rd_sub)),
      .rd_data         (look_rd_data),
      .rd_corrected    (look_rd_corrected),
      .rd_uncorrectable(look_rd_uncorrectable),
      .wr_en           (look_wr_en),
      .wr_addr         (ROW_ADDR_W'(look_wr_sub)),
      .wr_data         (look_wr_data),
      .init_done       (look_init_done),
      .scrub_report    (defer_scrub[1])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_wr_q <= 1'b0;
    end else begin
      look_wr_q <= view_take;
    end
  end

  // A view written while an announcement of its subscriber is on its way
  // may be older than that frame, so it gives no lone head for that class.
  always_comb begin
    view_unsure = '0;
    if (fill_load && (look_fill.sub == view_take_sub)) begin
      view_unsure[look_fill.cls] = 1'b1;
    end
    if (fill_pending_q && (fill_q.sub == view_take_sub)) begin
      view_unsure[fill_q.cls] = 1'b1;
    end
    if (merge_valid_q && (merge_q.sub == view_take_sub)) begin
      view_unsure[merge_q.cls] = 1'b1;
    end
    if (fill_wr_q && (fill_wr_sub_q == view_take_sub)) begin
      view_unsure[fill_wr_cls_q] = 1'b1;
    end
    view_wr_data = view_take_ahead;
    for (int cls = 0; cls < CLASSES; cls++) begin
      view_wr_data[cls].lone = view_take_ahead[cls].lone && !view_unsure[cls];
    end
  end

  always_ff @(posedge clk) begin
    if (view_take) begin
      look_wr_sub_q  <= view_take_sub;
      look_wr_data_q <= view_wr_data;
    end
  end

  // A frame announced behind a lone head replaces its class in the row by a
  // read in a cycle without a loop record and a write in a cycle without a
  // view. It is dropped when a view of its subscriber is taken meanwhile or
  // takes the write port, because the read row would then be older than the
  // view. A newer announcement replaces one still waiting for its read. A
  // read may share the cycle of the write ahead of it, and its merge then
  // takes that written row, which the RAM does not return yet.
  assign fill_read = fill_pending_q && !fill_stale_q && !look_read && !merge_valid_q &&
      (!fill_wr_q || fill_wr_go) && !(look_wr_q && (look_wr_sub_q == fill_q.sub));
  assign fill_load = look_fill_valid && !look_fill.notice && look_init_done;
  assign notice_load = look_fill_valid && look_fill.notice;

  // Enqueue notices, held until the announcement they may precede is loaded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_valid_q <= '0;
    end else begin
      notice_valid_q <= {notice_valid_q[NOTICE_STAGES-2:0], notice_load};
    end
  end

  always_ff @(posedge clk) begin
    notice_q[0] <= '{sub: look_fill.sub, cls: look_fill.cls};
    for (int stage = 1; stage < NOTICE_STAGES; stage++) begin
      notice_q[stage] <= notice_q[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pending_q <= 1'b0;
      merge_valid_q  <= 1'b0;
      fill_wr_q      <= 1'b0;
      fill_done_q    <= 1'b0;
    end else begin
      fill_pending_q <= fill_load || (fill_pending_q && !fill_read && !fill_stale_q);
      merge_valid_q <= fill_read;
      fill_wr_q <= (merge_valid_q && !merge_stale_q && !look_rd_corrected &&
                    !look_rd_uncorrectable && !(view_take && (view_take_sub == merge_q.sub))) ||
          (fill_wr_q && !fill_wr_go && !(view_take && (view_take_sub == fill_wr_sub_q)));
      fill_done_q <= fill_wr_go;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_load) begin
      fill_q       <= look_fill;
      fill_stale_q <= view_take && (view_take_sub == look_fill.sub);
    end else if (view_take && (view_take_sub == fill_q.sub)) begin
      fill_stale_q <= 1'b1;
    end
    if (fill_read) begin
      merge_q       <= fill_q;
      merge_stale_q <= view_take && (view_take_sub == fill_q.sub);
    end
    if (merge_valid_q) begin
      fill_wr_sub_q  <= merge_q.sub;
      fill_wr_cls_q  <= merge_q.cls;
      fill_wr_data_q <= merge_row;
    end
    if (fill_wr_go) begin
      fill_done_sub_q <= fill_wr_sub_q;
      fill_done_cls_q <= fill_wr_cls_q;
    end
  end

  always_comb begin
    merge_row = look_rd_data;
    if (fill_done_q && (fill_wr_sub_q == merge_q.sub)) begin
      merge_row = fill_wr_data_q;
    end
    merge_row[merge_q.cls] = merge_q.ahead;
  end

  assign fill_wr_go = fill_wr_q && !look_wr_q;
  assign look_rd_en = look_read || fill_read;
  assign look_rd_sub = look_read ? look_read_sub : fill_q.sub;
  assign look_wr_en = look_wr_q || fill_wr_go;
  assign look_wr_sub = look_wr_q ? look_wr_sub_q : fill_wr_sub_q;
  assign look_wr_data = look_wr_q ? look_wr_data_q : fill_wr_data_q;

  // A loop record may read a row in the cycle a merge writes it, because the
  // row before the merge holds nothing untrue.
  assign look_write_valid = look_wr_q;
  assign look_write_sub = look_wr_sub_q;
  assign retry_writing = look_wr_q && (look_wr_sub_q == retry_decide.sub);

  // A waiting announcement takes the read port in the next event-lane cycle,
  // so the one behind it never replaces it.
  assign look_fill_waiting = fill_pending_q && !fill_stale_q;

  // A dropped announcement leaves a row that may still mark its head lone,
  // so the subscriber's lone marks are doubted until its next view, which is
  // newer than any announcement already out.
  assign fill_replaced = fill_load && fill_pending_q && !fill_read && !fill_stale_q;
  assign merge_lost = merge_valid_q && !merge_stale_q && (look_rd_corrected || look_rd_uncorrectable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doubt_q <= '0;
    end else begin
      if (fill_replaced) begin
        doubt_q[fill_q.sub] <= 1'b1;
      end
      if (merge_lost) begin
        doubt_q[merge_q.sub] <= 1'b1;
      end
      if (view_take) begin
        doubt_q[view_take_sub] <= 1'b0;
      end
    end
  end

  // A loop record proceeds with the frame behind its served head when the
  // look-ahead holds the view of the subscriber's last decision, that frame
  // is known and the queue cannot be held. Otherwise it parks until its own
  // view arrives and completes it.
  assign look_s1 = look_rd_data[loop_decide_s1.cls];
  assign look_usable_s1 = !loop_behind_s1 && !look_rd_uncorrectable &&
      (look_s1.head_seq == loop_head_seq_s1) && look_s1.ahead[0].valid &&
      (look_s1.inflight <= INFLIGHT_W'(INFLIGHT_PER_QUEUE - 2));

  // A head that the view showed alone in its queue is the end of the
  // backlog, and the record proceeds with its class emptied. The queue table
  // reads no enqueue of the queue between the decision's arrival there and
  // its read, so only an enqueue read before can still add a frame. An
  // enqueue of the class that was noticed, or an announcement that is still
  // on its way or was written after the row was read, parks the record.
  function automatic logic same_class(input logic valid, input logic [SUB_W-1:0] sub,
                                      input logic [CLASS_W-1:0] cls,
                                      input logic [SUB_W+CLASS_W-1:0] want);
    return valid && ({sub, cls} == want);
  endfunction

  assign loop_class_s1 = {loop_decide_s1.sub, loop_decide_s1.cls};

  always_comb begin
    fill_near_s1 = same_class(notice_load || fill_load, look_fill.sub, look_fill.cls, loop_class_s1)
        || same_class(fill_pending_q, fill_q.sub, fill_q.cls, loop_class_s1) ||
        same_class(merge_valid_q, merge_q.sub, merge_q.cls, loop_class_s1) ||
        same_class(fill_wr_q, fill_wr_sub_q, fill_wr_cls_q, loop_class_s1) ||
        same_class(fill_done_q, fill_done_sub_q, fill_done_cls_q, loop_class_s1);
    for (int stage = 0; stage < NOTICE_STAGES; stage++) begin
      fill_near_s1 |= same_class(notice_valid_q[stage], notice_q[stage].sub, notice_q[stage].cls,
                                 loop_class_s1);
    end
  end

  assign lone_usable_s1 = !loop_behind_s1 && !look_rd_uncorrectable &&
      (look_s1.head_seq == loop_head_seq_s1) && look_s1.lone && !look_s1.ahead[0].valid &&
      !fill_near_s1 && !doubt_q[loop_decide_s1.sub] && !empty_full;
  assign park_s1 = loop_s1 && !look_usable_s1 && !lone_usable_s1;
  assign lone_s1 = loop_s1 && !look_usable_s1 && lone_usable_s1;
  assign look_length_s1 = look_s1.ahead[0].length;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // Read errors of the look-ahead RAM leave on the same outputs as those of
  // the link RAM. One that meets a link error waits a cycle in a holding
  // register.
  logic             list_error_now;
  logic             look_error_now;
  logic             look_out;
  logic             look_lost;
  logic             look_hold_q;
  logic             look_hold_lost_q;
  logic [SUB_W-1:0] look_hold_sub_q;

  assign list_error_now = load_pending_q && (next_rd_corrected || next_rd_uncorrectable);
  assign look_error_now = (loop_s1 || merge_valid_q) && (look_rd_corrected || look_rd_uncorrectable);
  assign look_out = !list_error_now && (look_hold_q || look_error_now);
  assign look_lost = look_hold_q ? look_hold_lost_q : look_rd_uncorrectable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_hold_q <= 1'b0;
    end else begin
      look_hold_q <= look_out ? (look_hold_q && look_error_now) : (look_hold_q || look_error_now);
    end
  end

  always_ff @(posedge clk) begin
    if (look_error_now && (!look_hold_q || look_out)) begin
      look_hold_sub_q  <= merge_valid_q ? merge_q.sub : loop_decide_s1.sub;
      look_hold_lost_q <= look_rd_uncorrectable;
    end
  end

  assign defer_rd_look = look_out;
  assign defer_rd_corrected = list_error_now ? (load_pending_q && next_rd_corrected) :
      (look_out && !look_lost);
  assign defer_rd_uncorrectable = list_error_now ? (load_pending_q && next_rd_uncorrectable) :
      (look_out && look_lost);
  assign defer_rd_sub = list_error_now ? load_sub_q :
      (look_hold_q ? look_hold_sub_q : merge_valid_q ? merge_q.sub : loop_decide_s1.sub);

  // Only announcements are merged, so the notice bit of a merge is unread.
  logic unused_merge_notice;

  assign unused_merge_notice = merge_q.notice;

endmodule
