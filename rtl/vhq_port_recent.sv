// =============================================================================
// vhq_port_recent.sv
// Recent groups and the decision candidate of each port
// =============================================================================

module vhq_port_recent
  import vhq_pkg::*;
  import vhq_port_pkg::*;
#(
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16,
    parameter int unsigned LOCAL_W         = $clog2(GROUPS_PER_PORT),
    parameter int unsigned FRAME_W         = LEN_W + 1
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic         [                NUM_PORTS-1:0][VTIME_W-1:0] port_vtime,
    // tree results formed before the last move of V
    input  logic         [                NUM_PORTS-1:0]              port_vtime_stale,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_settled,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]              update_write,
    // record taken from the group structure
    input  logic                                                      update_present_s0,
    input  logic                                                      update_early_s0,
    input  logic         [                  GROUP_W-1:0]              update_group_s0,
    input  head_t                                                     update_head_s0,
    input  logic                                                      update_bank_s0,
    input  logic         [                  STAMP_W-1:0]              update_start_s0,
    input  logic                                                      update_eligible_s0,
    // activation with its start, one cycle later
    input  logic                                                      update_activate_s1,
    input  logic         [                  GROUP_W-1:0]              update_group_s1,
    input  head_t                                                     update_head_s1,
    input  logic         [                  STAMP_W-1:0]              update_start_s1,
    input  logic                                                      update_eligible_s1,
    // weight of a record's group ahead of the multiplier
    input  logic                                                      update_valid_s2,
    input  logic         [                  GROUP_W-1:0]              update_group_s2,
    input  logic                                                      update_bank_s2,
    input  logic         [                  RECIP_W-1:0]              update_recip_s2,
    input  logic                                                      active_bank,
    input  logic         [                          1:0]              bank_busy,
    // record written to the table
    input  logic                                                      update_valid_s4,
    input  update_t                                                   update_s4,
    input  logic         [                  STAMP_W-1:0]              update_start_s4,
    input  logic         [                  STAMP_W-1:0]              update_finish_s4,
    // port state and comparator tree results
    input  logic         [                NUM_PORTS-1:0][CLASSES-1:0] port_allowed,
    input  logic         [                NUM_PORTS-1:0]              port_open,
    input  logic         [                NUM_PORTS-1:0]              select_best_valid,
    input  logic         [                NUM_PORTS-1:0][LOCAL_W-1:0] select_best_index,
    input  tier_e        [                NUM_PORTS-1:0]              select_best_tier,
    input  logic         [                NUM_PORTS-1:0][STAMP_W-1:0] select_best_finish,
    input  logic         [                NUM_PORTS-1:0]              select_busy_valid,
    input  logic         [                NUM_PORTS-1:0][LOCAL_W-1:0] select_busy_index,
    input  tier_e        [                NUM_PORTS-1:0]              select_busy_tier,
    input  logic         [                NUM_PORTS-1:0][STAMP_W-1:0] select_busy_finish,
    input  logic         [                NUM_PORTS-1:0]              select_first_valid,
    input  logic         [                NUM_PORTS-1:0][LOCAL_W-1:0] select_first_index,
    input  tier_e        [                NUM_PORTS-1:0]              select_first_tier,
    input  logic         [                NUM_PORTS-1:0][STAMP_W-1:0] select_first_start,
    input  logic         [                NUM_PORTS-1:0]              select_first_tie,
    input  logic         [                NUM_PORTS-1:0][        1:0] select_tier_eligible,
    // group table and status
    input  group_state_t [NUM_PORTS*GROUPS_PER_PORT-1:0]              table_state,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]              table_update_pending,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]              table_idle_free,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]              table_servable,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]              table_upcoming,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]              table_unsettled,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]              table_selectable,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]              table_shaped,
    input  logic         [NUM_PORTS*GROUPS_PER_PORT-1:0]              table_quarantine,
    // candidates
    output logic         [                NUM_PORTS-1:0]              cand_ready_q,
    output logic         [                NUM_PORTS-1:0]              cand_valid_q,
    output logic         [                NUM_PORTS-1:0][GROUP_W-1:0] cand_group_q,
    output head_t        [                NUM_PORTS-1:0]              cand_head_q,
    output logic         [                NUM_PORTS-1:0][FRAME_W-1:0] cand_bytes_q,
    output logic         [                NUM_PORTS-1:0]              cand_jump_q,
    output logic         [                NUM_PORTS-1:0][STAMP_W-1:0] cand_target_q,
    // early group taken ahead of an eligible group by the lead of its span
    output logic         [                NUM_PORTS-1:0]              early_lead_take,
    output logic         [                NUM_PORTS-1:0][GROUP_W-1:0] early_lead_group,
    // early group of a port, offered to the arbiter at once
    output logic         [                NUM_PORTS-1:0]              direct_ready,
    output logic         [                  GROUP_W-1:0]              direct_group,
    output head_t                                                     direct_head,
    output logic         [                  FRAME_W-1:0]              direct_bytes,
    output logic                                                      direct_jump,
    output logic         [                  STAMP_W-1:0]              direct_target
);

  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT;
  localparam int unsigned GROUP_HIGH_W = GROUP_W - LOCAL_W;
  localparam int unsigned ROW_W = $clog2(NUM_GROUPS);
  localparam int unsigned SPANS = LEN_W + 1;

  recent_t [NUM_PORTS-1:0]            recent_early_q;
  recent_t [NUM_PORTS-1:0]            recent_early_now;
  logic    [NUM_PORTS-1:0]            early_bank_q;
  logic    [NUM_PORTS-1:0]            early_bank_now;
  logic    [NUM_PORTS-1:0][SPANS-1:0] early_span_q;
  logic    [NUM_PORTS-1:0][SPANS-1:0] early_span_now;
  recent_t [NUM_PORTS-1:0]            recent_fresh_q;
  logic                               early_taken_valid_q;
  recent_t                            early_taken_q;
  logic    [NUM_PORTS-1:0]            early_taken_port;
  logic                               early_taken_bank_q;
  logic    [    SPANS-1:0]            early_taken_span_q;

  function automatic logic port_match(input logic [GROUP_W-1:0] group, input int unsigned port);
    return 32'(group >> LOCAL_W) == 32'(port);
  endfunction

  // ---------------------------------------------------------------------------
  // Early group
  // ---------------------------------------------------------------------------
  // A group taken from a SERVED or ACTIVATE record already has its head and
  // start, and only its finish waits for the stamp pipeline, so it is offered
  // before it is written. An activation comes a cycle later, since its start
  // needs a compare. Two records of one port are never alone, so either may
  // take the entry.
  //
  // The SERVED record arrives late from the group structure, so it is first
  // held in one register shared by the ports, written whenever a record is
  // presented and valid only if the record was taken. The port entries are
  // loaded from that register a cycle later, and the candidate of that cycle
  // takes it through a bypass, which keeps the entry as early as the record
  // allows and the port decode off the record path.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_taken_valid_q <= 1'b0;
    end else begin
      early_taken_valid_q <= update_early_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (update_present_s0) begin
      early_taken_q.valid    <= 1'b1;
      early_taken_q.group    <= update_group_s0;
      early_taken_q.head     <= update_head_s0;
      early_taken_q.start    <= update_start_s0;
      early_taken_q.finish   <= '0;
      early_taken_q.eligible <= update_eligible_s0;
      early_taken_q.bytes    <= wire_bytes(update_head_s0.length);
      early_taken_bank_q     <= update_bank_s0;
      for (int k = 0; k < SPANS; k++) begin
        early_taken_span_q[k] <= 32'(update_head_s0.length) <= (32'(1) << k);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      early_taken_port[p] = early_taken_valid_q && port_match(early_taken_q.group, p);
      recent_early_now[p] = early_taken_port[p] ? early_taken_q : recent_early_q[p];
      early_bank_now[p]   = early_taken_port[p] ? early_taken_bank_q : early_bank_q[p];
      early_span_now[p]   = early_taken_port[p] ? early_taken_span_q : early_span_q[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_early_q <= '0;
      early_bank_q   <= '0;
      early_span_q   <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (early_taken_port[p]) begin
          recent_early_q[p] <= early_taken_q;
          early_bank_q[p]   <= early_taken_bank_q;
          early_span_q[p]   <= early_taken_span_q;
        end else if (update_activate_s1 && port_match(update_group_s1, p)) begin
          recent_early_q[p].valid    <= 1'b1;
          recent_early_q[p].group    <= update_group_s1;
          recent_early_q[p].head     <= update_head_s1;
          recent_early_q[p].start    <= update_start_s1;
          recent_early_q[p].finish   <= '0;
          recent_early_q[p].eligible <= update_eligible_s1;
          recent_early_q[p].bytes    <= wire_bytes(update_head_s1.length);
          early_bank_q[p]            <= 1'b0;
          early_span_q[p]            <= '0;
        end else if (update_write[ROW_W'(recent_early_q[p].group)]) begin
          recent_early_q[p].valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Weight of the last recorded group
  // ---------------------------------------------------------------------------
  // Each port keeps the weight of the heaviest group whose record passed the
  // weight read, with its bank, because that group orders first most often.
  // A lighter group replaces it only once it is dropped. A bank's weights
  // change only while it is the shadow bank and no decision, record or
  // arming uses it, so the entry is dropped as soon as its bank is such, and
  // it is exact for as long as it is kept. It is also dropped when its group
  // is written idle.

  typedef struct packed {
    logic               valid;
    logic [LOCAL_W-1:0] index;
    logic               bank;
    logic [RECIP_W-1:0] recip;
  } weight_t;

  weight_t [NUM_PORTS-1:0] weight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (update_valid_s2 && port_match(
                update_group_s2, p
            ) && (!weight_q[p].valid || (weight_q[p].index == update_group_s2[LOCAL_W-1:0]) ||
                  (update_recip_s2 <= weight_q[p].recip))) begin
          weight_q[p].valid <= 1'b1;
          weight_q[p].index <= update_group_s2[LOCAL_W-1:0];
          weight_q[p].bank  <= update_bank_s2;
          weight_q[p].recip <= update_recip_s2;
        end else if (((weight_q[p].bank != active_bank) && !bank_busy[weight_q[p].bank]) ||
                     (update_valid_s4 && !update_s4.head.valid && port_match(
                update_s4.group, p
            ) && (update_s4.group[LOCAL_W-1:0] == weight_q[p].index))) begin
          weight_q[p].valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lead of the weighted group over the best eligible finish
  // ---------------------------------------------------------------------------
  // The next finish of that group is its present finish plus length times
  // weight. For every span 2^k the finish it would have with a head of 2^k
  // bytes is compared with the best eligible finish of the trees, so the
  // early entry of its next record is known to order first from its length
  // alone, with no multiply on the record's path. The table read, the room
  // and the span compares take one stage each, and the operands travel with
  // the result so that it is used only while they still hold.

  typedef struct packed {
    weight_t            weight;
    logic [STAMP_W-1:0] start;
    logic [STAMP_W-1:0] best;
  } lead_t;

  lead_t [NUM_PORTS-1:0]              lead_read_q;
  lead_t [NUM_PORTS-1:0]              lead_room_q;
  logic  [NUM_PORTS-1:0][STAMP_W-1:0] lead_room_span_q;
  lead_t [NUM_PORTS-1:0]              lead_q;
  logic  [NUM_PORTS-1:0][  SPANS-1:0] lead_span_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      lead_read_q[p].weight <= weight_q[p];
      lead_read_q[p].start  <= table_state[p*GROUPS_PER_PORT+32'(weight_q[p].index)].finish;
      lead_read_q[p].best   <= select_best_finish[p];

      lead_room_q[p]        <= lead_read_q[p];
      lead_room_span_q[p]   <= lead_read_q[p].best - lead_read_q[p].start;

      lead_q[p]             <= lead_room_q[p];
      for (int k = 0; k < SPANS; k++) begin
        logic [RECIP_W+SPANS-1:0] scaled;
        scaled = (RECIP_W + SPANS)'(lead_room_q[p].weight.recip) << k;
        lead_span_q[p][k] <= !lead_room_span_q[p][STAMP_W-1] &&
                             ((RECIP_W + SPANS)'(scaled >> RECIP_FRAC_W) <
                              (RECIP_W + SPANS)'(lead_room_span_q[p]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Freshly written group
  // ---------------------------------------------------------------------------
  // A group written by an update is missing from the tree results for as
  // long as its settle counter runs. The last one written on each port is
  // kept with its key, so a group that has just been served can be chosen
  // again without waiting for the trees.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_fresh_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (update_valid_s4 && update_s4.head.valid && port_match(update_s4.group, p)) begin
          recent_fresh_q[p].valid <= 1'b1;
          recent_fresh_q[p].group <= update_s4.group;
          recent_fresh_q[p].head <= update_s4.head;
          recent_fresh_q[p].start <= update_start_s4;
          recent_fresh_q[p].bytes <= update_s4.bytes;
          recent_fresh_q[p].finish <= update_finish_s4;
          recent_fresh_q[p].eligible <= stamp_not_after(
              update_start_s4, port_vtime[p][STAMP_W-1:0]
          );
        end else if (group_settled[ROW_W'(recent_fresh_q[p].group)]) begin
          recent_fresh_q[p].valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision candidate of each port
  // ---------------------------------------------------------------------------
  // The smallest finish among eligible groups is taken when it is in the
  // lowest backlogged tier. Otherwise that tier has no eligible group, and
  // the group with the smallest start is taken with a jump of V. The fresh
  // or early group is taken instead when it is eligible and ahead of the tree
  // result, or when it is the only servable group of its port. While the
  // tree results are older than the last move of V only the last case is
  // taken, because it does not depend on V.

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cand
    localparam int unsigned FIRST = p * GROUPS_PER_PORT;

    logic    [        STAMP_W-1:0] port_vtime_now;
    recent_t                       recent_fresh;
    recent_t                       recent_early;
    logic                          write_valid;
    head_t   [GROUPS_PER_PORT-1:0] group_head;
    logic    [GROUPS_PER_PORT-1:0] group_locked;
    logic    [GROUPS_PER_PORT-1:0] group_reselect_pending;
    logic    [GROUPS_PER_PORT-1:0] group_settling;
    logic    [GROUPS_PER_PORT-1:0] group_update_pending;
    logic    [GROUPS_PER_PORT-1:0] group_idle_free;
    logic    [GROUPS_PER_PORT-1:0] group_servable;
    logic    [GROUPS_PER_PORT-1:0] group_upcoming;
    logic    [GROUPS_PER_PORT-1:0] group_unsettled;
    logic    [GROUPS_PER_PORT-1:0] group_selectable;
    logic    [GROUPS_PER_PORT-1:0] group_shaped;
    logic    [GROUPS_PER_PORT-1:0] group_quarantine;
    logic                          ready_q;
    logic                          valid_q;
    logic    [        GROUP_W-1:0] chosen_q;
    head_t                         head_q;
    logic    [        FRAME_W-1:0] bytes_q;
    logic                          jump_q;
    logic    [        STAMP_W-1:0] target_q;

    assign port_vtime_now = port_vtime[p][STAMP_W-1:0];
    assign recent_fresh = recent_fresh_q[p];
    assign recent_early = recent_early_now[p];
    assign write_valid = update_valid_s4 && update_s4.head.valid && port_match(update_s4.group, p);

    always_comb begin
      for (int i = 0; i < GROUPS_PER_PORT; i++) begin
        group_head[i]             = table_state[FIRST+i].head;
        group_locked[i]           = table_state[FIRST+i].locked;
        group_reselect_pending[i] = table_state[FIRST+i].reselect_pending;
      end
    end

    assign group_settling       = ~group_settled[FIRST+:GROUPS_PER_PORT];
    assign group_update_pending = table_update_pending[FIRST+:GROUPS_PER_PORT];
    assign group_idle_free      = table_idle_free[FIRST+:GROUPS_PER_PORT];
    assign group_servable       = table_servable[FIRST+:GROUPS_PER_PORT];
    assign group_upcoming       = table_upcoming[FIRST+:GROUPS_PER_PORT];
    assign group_unsettled      = table_unsettled[FIRST+:GROUPS_PER_PORT];
    assign group_selectable     = table_selectable[FIRST+:GROUPS_PER_PORT];
    assign group_shaped         = table_shaped[FIRST+:GROUPS_PER_PORT];
    assign group_quarantine     = table_quarantine[FIRST+:GROUPS_PER_PORT];

    // tree result
    logic               tree_ok;
    logic               best_ok;
    logic               jump_ok;
    logic [LOCAL_W-1:0] index;

    assign best_ok = select_best_valid[p] && select_first_valid[p] &&
                     (select_best_tier[p] == select_first_tier[p]);
    assign jump_ok = select_first_valid[p] && !select_tier_eligible[p][select_first_tier[p]];
    assign tree_ok = !port_vtime_stale[p];
    assign index = best_ok ? select_best_index[p] : select_first_index[p];

    // A tree result that names the fresh or early group is trusted only with
    // the start that group carries now. A group decided again before its last
    // record was written is still keyed by the start of the frame in flight,
    // and a jump on that result would pass the smaller start of another group.
    // It is not trusted on a tie of starts either, because the tree broke the
    // tie on the finish the group had before its record.
    //
    // The group being written in this cycle stands in for the fresh entry,
    // because it can be chosen by the decision that this stage feeds.

    recent_t               fresh;
    logic    [LOCAL_W-1:0] fresh_index;
    logic    [LOCAL_W-1:0] early_index;
    logic                  write_free;
    logic                  fresh_alone;
    logic                  early_alone;
    logic                  fresh_only;
    logic                  early_only;
    logic                  fresh_live;
    logic                  fresh_ahead;
    logic                  fresh_before_best;
    logic                  fresh_first;
    logic                  early_first;
    logic                  fresh_jump;
    logic                  fresh_take;
    logic                  early_take;
    logic                  fresh_others_busy;
    logic                  early_others_busy;

    always_comb begin
      fresh = recent_fresh;
      if (write_valid) begin
        fresh.valid    = 1'b1;
        fresh.group    = update_s4.group;
        fresh.head     = update_s4.head;
        fresh.start    = update_start_s4;
        fresh.finish   = update_finish_s4;
        fresh.eligible = stamp_not_after(update_start_s4, port_vtime_now);
        fresh.bytes    = update_s4.bytes;
      end
    end

    assign fresh_index = fresh.group[LOCAL_W-1:0];
    assign early_index = recent_early.group[LOCAL_W-1:0];
    assign write_free = !group_locked[fresh_index] &&
                        ((update_s4.kind == GROUP_EV_RESELECT) ||
                         !group_reselect_pending[fresh_index]);

    always_comb begin
      fresh_alone = 1'b1;
      early_alone = 1'b1;
      fresh_only = 1'b1;
      early_only = 1'b1;
      fresh_others_busy = 1'b0;
      early_others_busy = 1'b0;
      for (int i = 0; i < GROUPS_PER_PORT; i++) begin
        if (LOCAL_W'(i) != fresh_index) begin
          if (group_unsettled[i]) fresh_alone = 1'b0;
          if (group_servable[i] || group_upcoming[i]) fresh_only = 1'b0;
          if (group_upcoming[i]) fresh_others_busy = 1'b1;
        end
        if (LOCAL_W'(i) != early_index) begin
          if (group_unsettled[i]) early_alone = 1'b0;
          if (group_servable[i] || group_upcoming[i]) early_only = 1'b0;
          if (group_upcoming[i]) early_others_busy = 1'b1;
        end
      end
    end

    // A tie on finish goes to the lower index, as in the trees
    assign fresh_before_best = stamp_before(
        fresh.finish, select_best_finish[p]
    ) || ((fresh.finish == select_best_finish[p]) && (fresh_index < select_best_index[p]));
    assign fresh_live = fresh_alone && fresh.valid && port_allowed[p][fresh.head.cls] &&
                        !group_shaped[fresh_index] && !group_quarantine[fresh_index] &&
                        (write_valid ? write_free :
                                       group_settling[fresh_index] && group_idle_free[fresh_index]);
    assign fresh_ahead = !select_best_valid[p] || (fresh.head.tier < select_best_tier[p]) ||
                         ((fresh.head.tier == select_best_tier[p]) && fresh_before_best);
    assign fresh_first = (select_first_index[p] == fresh_index) &&
                         (select_first_start[p] == fresh.start) && !select_first_tie[p];
    assign early_first = (select_first_index[p] == early_index) &&
                         (select_first_start[p] == recent_early.start) && !select_first_tie[p];
    assign fresh_jump = !fresh.eligible && !select_best_valid[p] &&
                        (!select_first_valid[p] || fresh_first);

    // The early group orders before the best eligible group when its new
    // start has reached V and the span of its length keeps its finish ahead
    // of that group's. The lead counts only with the weight, start and best
    // finish it was formed from, and while the weight entry is still kept.
    logic early_lead;

    assign early_lead = lead_q[p].weight.valid && weight_q[p].valid &&
                        (lead_q[p].weight.index == early_index) &&
                        (lead_q[p].weight.bank == early_bank_now[p]) &&
                        recent_early.eligible && select_best_valid[p] &&
                        (select_best_tier[p] == recent_early.head.tier) &&
                        (select_first_tier[p] == recent_early.head.tier) &&
                        (lead_q[p].start == recent_early.start) &&
                        (lead_q[p].best == select_best_finish[p]) &&
                        ((lead_span_q[p] & early_span_now[p]) != '0);

    // Groups in their update pass
    // The busy result is a lower bound of the key that each upcoming group
    // will have, and a group whose bound orders first holds the port's
    // decision until it can be chosen. When the result names the fresh or
    // early group and no other group of the port is busy or settling, that
    // entry's own key stands in for the bound.
    logic busy_is_fresh;
    logic busy_is_early;
    logic busy_before_best;
    logic busy_before_fresh;
    logic busy_before_early;
    logic fresh_busy_clear;
    logic early_busy_clear;
    logic best_busy_clear;

    assign busy_is_fresh = select_busy_valid[p] && (select_busy_index[p] == fresh_index) &&
                           fresh.valid && fresh_alone && !fresh_others_busy;
    assign busy_is_early = select_busy_valid[p] && (select_busy_index[p] == early_index) &&
                           recent_early.valid && early_alone && !early_others_busy;
    assign busy_before_best = select_busy_valid[p] &&
                              ((select_busy_tier[p] < select_best_tier[p]) ||
                               ((select_busy_tier[p] == select_best_tier[p]) &&
                                stamp_before(
        select_busy_finish[p], select_best_finish[p]
    )));
    assign busy_before_fresh = select_busy_valid[p] &&
                               ((select_busy_tier[p] < fresh.head.tier) ||
                                ((select_busy_tier[p] == fresh.head.tier) &&
                                 stamp_before(
        select_busy_finish[p], fresh.finish
    )));
    assign busy_before_early = select_busy_valid[p] &&
                               (select_busy_tier[p] <= recent_early.head.tier);
    assign fresh_busy_clear = busy_is_fresh || !busy_before_fresh;
    assign early_busy_clear = busy_is_early || !busy_before_early;
    assign best_busy_clear = busy_is_fresh ? !fresh_ahead : !busy_before_best;

    assign early_take = early_alone && recent_early.valid && group_update_pending[early_index] &&
                        !group_locked[early_index] && port_allowed[p][recent_early.head.cls] &&
                        !group_shaped[early_index] && !group_quarantine[early_index] &&
                        !fresh_live &&
                        (early_only || (tree_ok && early_busy_clear &&
                                        ((!select_best_valid[p] &&
                                          (!select_first_valid[p] || early_first)) ||
                                         early_lead)));
    assign fresh_take = fresh_live &&
                        (fresh_only || (tree_ok && fresh_busy_clear && (fresh_jump ||
                         (fresh.eligible && fresh_ahead &&
                          (!select_first_valid[p] || (fresh.head.tier <= select_first_tier[p]))))));

    logic [FRAME_W-1:0] tree_bytes;

    // The wire bytes of the fresh and early groups come with their entries, so
    // the only add here is on the tree side, ahead of the late source select.
    assign tree_bytes = FRAME_W'(wire_bytes(group_head[index].length));

    // The candidate is kept valid apart from the pacing, because a port is
    // armed whether or not its wire is free.
    logic chosen;

    assign chosen = early_take || fresh_take ||
                    (tree_ok && ((best_ok && best_busy_clear) || jump_ok) &&
                     group_selectable[index]);

    // The SERVED record taken in the last cycle skips the candidate register
    // whenever it is the early group's turn, which takes one cycle out of the
    // head-choice loop.
    assign direct_ready[p] = early_taken_port[p] && early_take && port_open[p];
    assign early_lead_take[p] = early_take && !early_only && early_lead;
    assign early_lead_group[p] = {GROUP_HIGH_W'(p), early_index};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_q  <= 1'b0;
        valid_q  <= 1'b0;
        chosen_q <= '0;
        head_q   <= '0;
        bytes_q  <= '0;
        jump_q   <= 1'b0;
        target_q <= '0;
      end else begin
        ready_q <= chosen && port_open[p];
        valid_q <= chosen;
        chosen_q <= {GROUP_HIGH_W'(p), early_take ? early_index : fresh_take ? fresh_index : index};
        head_q <= early_take ? recent_early.head : fresh_take ? fresh.head : group_head[index];
        bytes_q <= early_take ? FRAME_W'(recent_early.bytes) :
                        fresh_take ? FRAME_W'(fresh.bytes) : tree_bytes;
        jump_q <= early_take ? !recent_early.eligible : fresh_take ? !fresh.eligible : !best_ok;
        target_q <= early_take ? recent_early.start :
                         fresh_take ? fresh.start : select_first_start[p];
      end
    end

    // An early group has no finish yet
    logic unused_finish;

    assign unused_finish = ^recent_early.finish;

    assign cand_ready_q[p] = ready_q;
    assign cand_valid_q[p] = valid_q;
    assign cand_group_q[p] = chosen_q;
    assign cand_head_q[p] = head_q;
    assign cand_bytes_q[p] = bytes_q;
    assign cand_jump_q[p] = jump_q;
    assign cand_target_q[p] = target_q;
  end

  assign direct_group  = early_taken_q.group;
  assign direct_head   = early_taken_q.head;
  assign direct_bytes  = FRAME_W'(early_taken_q.bytes);
  assign direct_jump   = !early_taken_q.eligible;
  assign direct_target = early_taken_q.start;

  logic unused_recent;

  assign unused_recent = ^update_s4.idle_finish;

endmodule
