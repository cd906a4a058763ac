// =============================================================================
// vhq_port_reselect.sv
// Reselect requests for blocked group heads
// =============================================================================

module vhq_port_reselect
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   active_bank,
    input  logic      [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_reselect_need,
    // decision candidates, which a reselect must not overtake
    input  logic      [                NUM_PORTS-1:0]              cand_ready,
    input  logic      [                NUM_PORTS-1:0][GROUP_W-1:0] cand_group,
    input  logic      [                NUM_PORTS-1:0][CLASSES-1:0] port_allowed,
    input  logic      [                  CLASSES-1:0]              reselect_excluded,
    // head subscriber of reselect_group
    input  logic      [                    SUB_W-1:0]              reselect_sub,
    output logic      [                  GROUP_W-1:0]              reselect_group,
    output logic      [NUM_PORTS*GROUPS_PER_PORT-1:0]              reselect_issue,
    output logic                                                   port_csel_reselect_valid,
    input  logic                                                   port_csel_reselect_ready,
    output reselect_t                                              port_csel_reselect
);

  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT;
  localparam int unsigned LOCAL_W = $clog2(GROUPS_PER_PORT);
  localparam int unsigned PORT_INDEX_W = $clog2(NUM_PORTS);
  localparam int unsigned ROW_W = $clog2(NUM_GROUPS);

  // ---------------------------------------------------------------------------
  // Two-level search
  // ---------------------------------------------------------------------------
  // The search runs two cycles behind the need bits, so the choice is checked
  // against the current bit before it is issued.

  logic      [  NUM_GROUPS-1:0]              need_s1_q;
  logic      [   NUM_PORTS-1:0]              any_s2_q;
  logic      [   NUM_PORTS-1:0][LOCAL_W-1:0] local_s2_q;
  logic                                      found;
  logic      [PORT_INDEX_W-1:0]              found_port;
  logic                                      load;
  logic                                      valid_q;
  reselect_t                                 reselect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_s1_q  <= '0;
      any_s2_q   <= '0;
      local_s2_q <= '0;
    end else begin
      need_s1_q <= group_reselect_need;
      for (int p = 0; p < NUM_PORTS; p++) begin
        any_s2_q[p]   <= need_s1_q[p*GROUPS_PER_PORT+:GROUPS_PER_PORT] != '0;
        local_s2_q[p] <= '0;
        for (int i = GROUPS_PER_PORT - 1; i >= 0; i--) begin
          if (need_s1_q[p*GROUPS_PER_PORT+i]) begin
            local_s2_q[p] <= LOCAL_W'(i);
          end
        end
      end
    end
  end

  always_comb begin
    found      = 1'b0;
    found_port = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (any_s2_q[p]) begin
        found      = 1'b1;
        found_port = PORT_INDEX_W'(p);
      end
    end
    reselect_group = (GROUP_W'(found_port) << LOCAL_W) | GROUP_W'(local_s2_q[found_port]);
  end

  // A group that is its port's ready candidate may be decided in this very
  // cycle, so it is left alone.
  assign load = found && !valid_q && group_reselect_need[ROW_W'(reselect_group)] &&
                !(cand_ready[found_port] && (cand_group[found_port] == reselect_group));

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      reselect_issue[g] = load && (reselect_group == GROUP_W'(g));
    end
  end

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= 1'b0;
      reselect_q <= '0;
    end else begin
      if (load) begin
        valid_q             <= 1'b1;
        reselect_q.group    <= reselect_group;
        reselect_q.port     <= PORT_W'(found_port);
        reselect_q.sub      <= reselect_sub;
        reselect_q.allowed  <= port_allowed[found_port] & ~reselect_excluded;
        reselect_q.excluded <= reselect_excluded;
        reselect_q.cfg_bank <= active_bank;
      end else if (port_csel_reselect_ready) begin
        valid_q <= 1'b0;
      end
    end
  end

  assign port_csel_reselect_valid = valid_q;
  assign port_csel_reselect       = reselect_q;

endmodule
