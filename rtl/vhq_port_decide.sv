// =============================================================================
// vhq_port_decide.sv
// Port arbiter, decision register and streams
// =============================================================================

module vhq_port_decide
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16,
    parameter int unsigned PORT_INDEX_W    = $clog2(NUM_PORTS)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   sched_enable,
    input  logic                                                   active_bank,
    input  logic    [                NUM_PORTS-1:0]                port_xoff,
    // candidates and pacing order
    input  logic    [                NUM_PORTS-1:0]                cand_ready_q,
    input  logic    [                NUM_PORTS-1:0][  GROUP_W-1:0] cand_group_q,
    input  head_t   [                NUM_PORTS-1:0]                cand_head_q,
    input  logic    [                NUM_PORTS-1:0]                cand_jump_q,
    input  logic    [                NUM_PORTS-1:0][  STAMP_W-1:0] cand_target_q,
    input  logic    [                NUM_PORTS-1:0][NUM_PORTS-1:0] pace_port_earlier_q,
    input  logic                                                   decide_armed,
    // decision
    output logic                                                   decide_fire,
    output logic    [             PORT_INDEX_W-1:0]                arb_port,
    output logic    [NUM_PORTS*GROUPS_PER_PORT-1:0]                decide_lock,
    // virtual time add of the decision
    output logic                                                   vtime_add_valid_q,
    output logic    [             PORT_INDEX_W-1:0]                vtime_add_port_q,
    output logic    [                    LEN_W-1:0]                vtime_add_length_q,
    output logic                                                   vtime_add_jump_q,
    output logic    [                  STAMP_W-1:0]                vtime_add_target_q,
    // decision streams
    output logic                                                   port_csel_serve_valid,
    input  logic                                                   port_csel_serve_ready,
    output decide_t                                                port_csel_serve,
    output logic                                                   port_qtab_decide_valid,
    input  logic                                                   port_qtab_decide_ready,
    output decide_t                                                port_qtab_decide,
    output logic                                                   port_qtab_decide_armed
);

  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT;

  logic    [NUM_PORTS-1:0] arb_request;
  logic    [NUM_PORTS-1:0] arb_grant;
  decide_t                 decide_q;
  logic                    decide_serve_valid_q;
  logic                    decide_view_valid_q;
  logic                    decide_serve_take;
  logic                    decide_view_take;
  logic                    decide_armed_q;
  logic                    decide_free;

  // ---------------------------------------------------------------------------
  // Port arbiter
  // ---------------------------------------------------------------------------

  always_comb begin
    arb_request = cand_ready_q & ~port_xoff;
    arb_port = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      arb_grant[i] = arb_request[i];
      for (int j = 0; j < NUM_PORTS; j++) begin
        if ((j != i) && arb_request[j] && !pace_port_earlier_q[i][j]) begin
          arb_grant[i] = 1'b0;
        end
      end
      if (arb_grant[i]) begin
        arb_port = arb_port | PORT_INDEX_W'(i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision register
  // ---------------------------------------------------------------------------
  // A decision is loaded only into an empty output register, so decisions
  // are at least two cycles apart and the registered readiness always sees
  // the lock and pacing of the one before. The register feeds both streams
  // and is empty once each has taken the decision. Armed commands are the
  // exception: each belongs to another port and its group is already
  // locked, so one is loaded in the cycle in which both streams take the
  // decision before it.

  assign decide_free = (!decide_serve_valid_q || decide_serve_take) &&
                       (!decide_view_valid_q || decide_view_take);
  assign decide_fire = sched_enable && (arb_request != '0) &&
                       ((!decide_serve_valid_q && !decide_view_valid_q) ||
                        (decide_armed && decide_free));

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      decide_lock[g] = decide_fire && (cand_group_q[arb_port] == GROUP_W'(g));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_serve_valid_q <= 1'b0;
      decide_view_valid_q  <= 1'b0;
      decide_armed_q       <= 1'b0;
      decide_q             <= '0;
      vtime_add_valid_q    <= 1'b0;
      vtime_add_port_q     <= '0;
      vtime_add_length_q   <= '0;
      vtime_add_jump_q     <= 1'b0;
      vtime_add_target_q   <= '0;
    end else begin
      vtime_add_valid_q <= decide_fire;
      if (decide_fire) begin
        decide_serve_valid_q <= 1'b1;
        decide_view_valid_q  <= 1'b1;
        decide_armed_q       <= decide_armed;
        decide_q.group       <= cand_group_q[arb_port];
        decide_q.port        <= PORT_W'(arb_port);
        decide_q.sub         <= cand_head_q[arb_port].sub;
        decide_q.cls         <= cand_head_q[arb_port].cls;
        decide_q.length      <= cand_head_q[arb_port].length;
        decide_q.tier        <= cand_head_q[arb_port].tier;
        decide_q.cfg_bank    <= active_bank;
        vtime_add_port_q     <= arb_port;
        vtime_add_length_q   <= cand_head_q[arb_port].length;
        vtime_add_jump_q     <= cand_jump_q[arb_port];
        vtime_add_target_q   <= cand_target_q[arb_port];
      end else begin
        if (decide_serve_take) decide_serve_valid_q <= 1'b0;
        if (decide_view_take) decide_view_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision streams
  // ---------------------------------------------------------------------------
  // The queue table sees a decision no earlier than the cycle in which the
  // class selector takes it, so the view of a decision never reaches the
  // class selector ahead of its served record.

  assign decide_serve_take = decide_serve_valid_q && port_csel_serve_ready;
  assign decide_view_take = port_qtab_decide_valid && port_qtab_decide_ready;

  assign port_csel_serve_valid = decide_serve_valid_q;
  assign port_csel_serve = decide_q;
  assign port_qtab_decide_valid = decide_view_valid_q &&
                                  (!decide_serve_valid_q || port_csel_serve_ready);
  assign port_qtab_decide = decide_q;
  assign port_qtab_decide_armed = decide_armed_q;

endmodule
