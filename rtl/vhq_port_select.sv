// =============================================================================
// vhq_port_select.sv
// Pipelined group comparator trees of one port
// =============================================================================

module vhq_port_select
  import vhq_pkg::*;
#(
    parameter int unsigned GROUPS  = 16,
    parameter int unsigned INDEX_W = $clog2(GROUPS)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic  [STAMP_W-1:0]              port_vtime,
    input  logic  [ GROUPS-1:0]              group_servable,
    // locked or being written, with its finish as the coming start
    input  logic  [ GROUPS-1:0]              group_upcoming,
    input  tier_e [ GROUPS-1:0]              group_tier,
    input  logic  [ GROUPS-1:0][STAMP_W-1:0] group_start,
    input  logic  [ GROUPS-1:0][STAMP_W-1:0] group_finish,
    // smallest (tier, finish) among groups eligible by start
    output logic                             select_best_valid_q,
    output logic  [INDEX_W-1:0]              select_best_index_q,
    output tier_e                            select_best_tier_q,
    output logic  [STAMP_W-1:0]              select_best_finish_q,
    // smallest (tier, finish) among upcoming groups whose finish has reached
    // the virtual time, a lower bound of the key each will have
    output logic                             select_busy_valid_q,
    output logic  [INDEX_W-1:0]              select_busy_index_q,
    output tier_e                            select_busy_tier_q,
    output logic  [STAMP_W-1:0]              select_busy_finish_q,
    // smallest (tier, start, finish) among servable and upcoming groups,
    // ties to the lower index
    output logic                             select_first_valid_q,
    output logic  [INDEX_W-1:0]              select_first_index_q,
    output tier_e                            select_first_tier_q,
    output logic  [STAMP_W-1:0]              select_first_start_q,
    // another group shares the first group's tier and start
    output logic                             select_first_tie_q,
    // some servable or upcoming group of the tier is eligible by start
    output logic  [        1:0]              select_tier_eligible_q,
    // upcoming group whose finish has reached the virtual time
    output logic  [ GROUPS-1:0]              select_finish_reached_q
);

  localparam int unsigned LEVELS = INDEX_W;
  localparam int unsigned LEAVES = 1 << LEVELS;

  typedef struct packed {
    logic               valid;
    logic [INDEX_W-1:0] index;
    tier_e              tier;
    logic [STAMP_W-1:0] stamp;
  } node_t;

  typedef struct packed {
    node_t              node;
    logic [STAMP_W-1:0] finish;
    logic               tie;
  } start_node_t;

  function automatic node_t node_min(input node_t left, input node_t right);
    logic left_wins;
    left_wins = left.valid && (!right.valid || (left.tier < right.tier) ||
                               ((left.tier == right.tier) && stamp_not_after(left.stamp,
                                                                             right.stamp)));
    return left_wins ? left : right;
  endfunction

  // The compares run side by side, so the level stays one compare deep
  function automatic start_node_t start_min(input start_node_t left, input start_node_t right);
    logic left_wins;
    logic tier_less;
    logic tier_same;
    logic start_less;
    logic start_same;
    logic finish_not_after;
    tier_less = left.node.tier < right.node.tier;
    tier_same = left.node.tier == right.node.tier;
    start_less = stamp_before(left.node.stamp, right.node.stamp);
    start_same = left.node.stamp == right.node.stamp;
    finish_not_after = stamp_not_after(left.finish, right.finish);
    left_wins = left.node.valid &&
                (!right.node.valid || tier_less ||
                 (tier_same && (start_less || (start_same && finish_not_after))));
    start_min = left_wins ? left : right;
    start_min.tie = (left_wins ? left.tie : right.tie) ||
                    (left.node.valid && right.node.valid && tier_same && start_same);
  endfunction

  // ---------------------------------------------------------------------------
  // Eligibility by start
  // ---------------------------------------------------------------------------

  logic [LEAVES-1:0] eligible_s1_q;
  logic [LEAVES-1:0] servable_s1_q;
  logic [LEAVES-1:0] upcoming_s1_q;
  logic [LEAVES-1:0] upcoming_eligible_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_s1_q <= '0;
      servable_s1_q <= '0;
      upcoming_s1_q <= '0;
      upcoming_eligible_s1_q <= '0;
    end else begin
      eligible_s1_q <= '0;
      servable_s1_q <= '0;
      upcoming_s1_q <= '0;
      upcoming_eligible_s1_q <= '0;
      for (int i = 0; i < GROUPS; i++) begin
        servable_s1_q[i] <= group_servable[i];
        eligible_s1_q[i] <= group_servable[i] && stamp_not_after(group_start[i], port_vtime);
        upcoming_s1_q[i] <= group_upcoming[i];
        upcoming_eligible_s1_q[i] <= group_upcoming[i] && stamp_not_after(
            group_finish[i], port_vtime
        );
      end
    end
  end

  // Start-tree key, registered with the eligibility bits so that the first
  // compare level starts from a flop
  logic [LEAVES-1:0][STAMP_W-1:0] start_key_s1_q;
  logic [LEAVES-1:0][STAMP_W-1:0] start_finish_s1_q;

  always_ff @(posedge clk) begin
    start_key_s1_q <= '0;
    start_finish_s1_q <= '0;
    for (int i = 0; i < GROUPS; i++) begin
      start_key_s1_q[i] <= group_upcoming[i] ? group_finish[i] : group_start[i];
      start_finish_s1_q[i] <= group_finish[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Leaves
  // ---------------------------------------------------------------------------
  // The finish leaves and the tiers are read from the group table one cycle
  // after the eligibility bits. A group written in between is held out of
  // every decision by its settle counter, so the mismatch is never used.

  node_t       [LEAVES-1:0] leaf_finish;
  node_t       [LEAVES-1:0] leaf_busy;
  start_node_t [LEAVES-1:0] leaf_start;

  always_comb begin
    for (int i = 0; i < LEAVES; i++) begin
      leaf_finish[i] = '0;
      leaf_busy[i]   = '0;
      leaf_start[i]  = '0;
      if (i < GROUPS) begin
        leaf_finish[i].valid     = eligible_s1_q[i];
        leaf_finish[i].index     = INDEX_W'(i);
        leaf_finish[i].tier      = group_tier[i];
        leaf_finish[i].stamp     = group_finish[i];
        leaf_busy[i].valid       = upcoming_eligible_s1_q[i];
        leaf_busy[i].index       = INDEX_W'(i);
        leaf_busy[i].tier        = group_tier[i];
        leaf_busy[i].stamp       = group_finish[i];
        leaf_start[i].node.valid = servable_s1_q[i] || upcoming_s1_q[i];
        leaf_start[i].node.index = INDEX_W'(i);
        leaf_start[i].node.tier  = group_tier[i];
        leaf_start[i].node.stamp = start_key_s1_q[i];
        leaf_start[i].finish     = start_finish_s1_q[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Comparator levels
  // ---------------------------------------------------------------------------

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;
    node_t       [2*NODES-1:0] finish_in;
    node_t       [2*NODES-1:0] busy_in;
    start_node_t [2*NODES-1:0] start_in;
    node_t       [  NODES-1:0] finish_q;
    node_t       [  NODES-1:0] busy_q;
    start_node_t [  NODES-1:0] start_q;

    if (level == 1) begin : g_first
      assign finish_in = leaf_finish;
      assign busy_in   = leaf_busy;
      assign start_in  = leaf_start;
    end else begin : g_next
      assign finish_in = g_level[level-1].finish_q;
      assign busy_in   = g_level[level-1].busy_q;
      assign start_in  = g_level[level-1].start_q;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        finish_q <= '0;
        busy_q   <= '0;
        start_q  <= '0;
      end else begin
        for (int k = 0; k < NODES; k++) begin
          finish_q[k] <= node_min(finish_in[2*k], finish_in[2*k+1]);
          busy_q[k]   <= node_min(busy_in[2*k], busy_in[2*k+1]);
          start_q[k]  <= start_min(start_in[2*k], start_in[2*k+1]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tier flags aligned with the trees
  // ---------------------------------------------------------------------------

  logic [LEVELS-1:0][1:0] tier_eligible_q;
  logic [       1:0]      tier_eligible_s1;

  always_comb begin
    tier_eligible_s1 = '0;
    for (int i = 0; i < GROUPS; i++) begin
      if (eligible_s1_q[i] || upcoming_eligible_s1_q[i]) begin
        tier_eligible_s1[group_tier[i]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tier_eligible_q <= '0;
    end else begin
      tier_eligible_q[0] <= tier_eligible_s1;
      for (int level = 1; level < LEVELS; level++) begin
        tier_eligible_q[level] <= tier_eligible_q[level-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  node_t       best_root;
  node_t       busy_root;
  start_node_t first_start_root;
  node_t       first_root;

  assign best_root               = g_level[LEVELS].finish_q[0];
  assign busy_root               = g_level[LEVELS].busy_q[0];
  assign first_start_root        = g_level[LEVELS].start_q[0];
  assign first_root              = first_start_root.node;

  assign select_best_valid_q     = best_root.valid;
  assign select_best_index_q     = best_root.index;
  assign select_best_tier_q      = best_root.tier;
  assign select_best_finish_q    = best_root.stamp;
  assign select_busy_valid_q     = busy_root.valid;
  assign select_busy_index_q     = busy_root.index;
  assign select_busy_tier_q      = busy_root.tier;
  assign select_busy_finish_q    = busy_root.stamp;
  assign select_first_valid_q    = first_root.valid;
  assign select_first_index_q    = first_root.index;
  assign select_first_tier_q     = first_root.tier;
  assign select_first_start_q    = first_root.stamp;
  assign select_first_tie_q      = first_start_root.tie;
  assign select_tier_eligible_q  = tier_eligible_q[LEVELS-1];
  assign select_finish_reached_q = upcoming_eligible_s1_q[GROUPS-1:0];

  logic unused_first;

  assign unused_first = ^first_start_root.finish;

endmodule
