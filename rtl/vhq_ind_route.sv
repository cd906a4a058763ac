// =============================================================================
// vhq_ind_route.sv
// Indirect access routing and response tagging
// =============================================================================

module vhq_ind_route
  import vhq_pkg::*;
#(
    parameter int unsigned IND_TAG_W = 4,
    localparam int unsigned DROP_W = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // register file
    input  logic                     csr_ind_valid,
    input  table_e                   csr_ind_table,
    input  logic     [IND_TAG_W-1:0] csr_ind_tag,
    input  logic                     csr_ind_open,
    output logic                     ind_csr_valid,
    output ind_rsp_t                 ind_csr,
    output logic     [IND_TAG_W-1:0] ind_csr_tag,
    output logic     [   DROP_W-1:0] ind_csr_dropped,
    // queue table
    output logic                     csr_qtab_ind_valid,
    input  logic                     qtab_csr_ind_valid,
    input  ind_rsp_t                 qtab_csr_ind,
    // class selector
    output logic                     csr_csel_ind_valid,
    input  logic                     csel_csr_ind_valid,
    input  ind_rsp_t                 csel_csr_ind,
    // DWRR engine
    output logic                     csr_dwrr_ind_valid,
    input  logic                     dwrr_csr_ind_valid,
    input  ind_rsp_t                 dwrr_csr_ind,
    // group and port stage
    output logic                     csr_port_ind_valid,
    input  logic                     port_csr_ind_valid,
    input  ind_rsp_t                 port_csr_ind,
    // configuration banks
    output logic                     csr_reconf_ind_valid,
    input  logic                     reconf_csr_ind_valid,
    input  ind_rsp_t                 reconf_csr_ind,
    // shaper
    output logic                     csr_shaper_ind_valid,
    input  logic                     shaper_csr_ind_valid,
    input  ind_rsp_t                 shaper_csr_ind,
    // gates
    output logic                     csr_gate_ind_valid,
    input  logic                     gate_csr_ind_valid,
    input  ind_rsp_t                 gate_csr_ind,
    // statistics
    output logic                     csr_stats_ind_valid,
    input  logic                     stats_csr_ind_valid,
    input  ind_rsp_t                 stats_csr_ind,
    // integrity
    output logic                     csr_integ_ind_valid,
    input  logic                     integ_csr_ind_valid,
    input  ind_rsp_t                 integ_csr_ind,
    // heap engines and their binding
    output logic                     csr_mode_ind_valid,
    input  logic                     mode_csr_ind_valid,
    input  ind_rsp_t                 mode_csr_ind
);

  // Ten units, and the error answer for a table that no unit holds
  typedef enum logic [3:0] {
    UNIT_QTAB,
    UNIT_CSEL,
    UNIT_DWRR,
    UNIT_PORT,
    UNIT_RECONF,
    UNIT_SHAPER,
    UNIT_GATE,
    UNIT_STATS,
    UNIT_INTEG,
    UNIT_MODE,
    UNIT_NONE
  } unit_e;

  localparam int unsigned UNITS = 11;
  localparam int unsigned UNIT_CODES = 2 ** $bits(unit_e);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  unit_e                                    request_unit;
  logic                                     request_free;
  logic                                     held_q;
  unit_e                                    held_unit_q;
  logic                                     held_send;
  logic                                     send;
  unit_e                                    send_unit;
  logic     [     UNITS-1:0]                send_onehot;
  unit_e                                    last_unit_q;

  logic     [     UNITS-1:0]                unit_busy_q;
  logic     [UNIT_CODES-1:0]                unit_busy_code;
  logic     [     UNITS-1:0]                unit_live_q;
  logic     [     UNITS-1:0][IND_TAG_W-1:0] unit_tag_q;
  logic     [     UNITS-1:0]                unit_reuse;
  logic                                     none_valid_q;

  logic     [     UNITS-1:0]                rsp_valid;
  ind_rsp_t [     UNITS-1:0]                rsp;
  logic     [     UNITS-1:0]                rsp_live;
  logic     [UNIT_CODES-1:0]                rsp_live_code;
  logic     [     UNITS-1:0]                rsp_lower;
  logic     [     UNITS-1:0]                rsp_pick;
  logic     [    DROP_W-1:0]                rsp_count;

  // ---------------------------------------------------------------------------
  // Table decode
  // ---------------------------------------------------------------------------

  always_comb begin
    unique case (csr_ind_table)
      TBL_SUB_CFG, TBL_GROUP_CFG, TBL_CLASS_PROFILE, TBL_PORT_CFG, TBL_SUB_CFG_ACT,
      TBL_GROUP_CFG_ACT, TBL_CLASS_PROF_ACT, TBL_PORT_CFG_ACT:
      request_unit = UNIT_RECONF;
      TBL_COUNTS, TBL_HEAD_CACHE, TBL_BACKLOG, TBL_TRACKER: request_unit = UNIT_QTAB;
      TBL_CLASS_ROW: request_unit = UNIT_CSEL;
      TBL_RING: request_unit = UNIT_DWRR;
      TBL_GROUP_STATE: request_unit = UNIT_PORT;
      TBL_SHAPER_PROF, TBL_SHAPER_PROF_ACT, TBL_SHAPER_STATE: request_unit = UNIT_SHAPER;
      TBL_GATE_LIST, TBL_GATE_LIST_ACT, TBL_GATE_PORT: request_unit = UNIT_GATE;
      TBL_STATS: request_unit = UNIT_STATS;
      TBL_HEAD_LENGTH, TBL_INTEG: request_unit = UNIT_INTEG;
      TBL_HEAP_BIND, TBL_HEAP: request_unit = UNIT_MODE;
      default: request_unit = UNIT_NONE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // A unit gets one request at a time. A request for a unit that still owes
  // the answer to a timed-out access is held here until that answer arrives,
  // and is dropped if its own access times out first. The register file keeps
  // the request stable while the access is open.

  // Indexed over every code of unit_e, so no read passes the vector's end
  assign unit_busy_code = UNIT_CODES'(unit_busy_q);
  assign request_free   = !unit_busy_code[request_unit];
  assign held_send      = held_q && csr_ind_open && !unit_busy_code[held_unit_q];
  assign send           = (csr_ind_valid && request_free) || (!csr_ind_valid && held_send);
  assign send_unit      = csr_ind_valid ? request_unit : held_unit_q;

  always_comb begin
    send_onehot = '0;
    send_onehot[send_unit] = send;
  end

  assign csr_qtab_ind_valid   = send_onehot[UNIT_QTAB];
  assign csr_csel_ind_valid   = send_onehot[UNIT_CSEL];
  assign csr_dwrr_ind_valid   = send_onehot[UNIT_DWRR];
  assign csr_port_ind_valid   = send_onehot[UNIT_PORT];
  assign csr_reconf_ind_valid = send_onehot[UNIT_RECONF];
  assign csr_shaper_ind_valid = send_onehot[UNIT_SHAPER];
  assign csr_gate_ind_valid   = send_onehot[UNIT_GATE];
  assign csr_stats_ind_valid  = send_onehot[UNIT_STATS];
  assign csr_integ_ind_valid  = send_onehot[UNIT_INTEG];
  assign csr_mode_ind_valid   = send_onehot[UNIT_MODE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= 1'b0;
      held_unit_q <= UNIT_NONE;
      last_unit_q <= UNIT_NONE;
    end else begin
      if (csr_ind_valid) begin
        held_q      <= !request_free;
        held_unit_q <= request_unit;
      end else if (held_send || !csr_ind_open) begin
        held_q <= 1'b0;
      end

      if (send) begin
        last_unit_q <= send_unit;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------
  // Each unit keeps the tag of the access it is answering. A new access whose
  // tag equals the tag kept for another unit retires that tag, so a wrapped
  // tag never passes an old answer as the new one.

  assign unit_reuse = csr_ind_valid ? ~send_onehot : '0;

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unit_busy_q[unit] <= 1'b0;
        unit_live_q[unit] <= 1'b0;
        unit_tag_q[unit]  <= '0;
      end else begin
        if (send_onehot[unit]) begin
          unit_busy_q[unit] <= 1'b1;
        end else if (rsp_valid[unit]) begin
          unit_busy_q[unit] <= 1'b0;
        end

        if (send_onehot[unit]) begin
          unit_live_q[unit] <= 1'b1;
        end else if (unit_reuse[unit] && (unit_tag_q[unit] == csr_ind_tag)) begin
          unit_live_q[unit] <= 1'b0;
        end

        if (send_onehot[unit]) begin
          unit_tag_q[unit] <= csr_ind_tag;
        end
      end
    end
  end

  // A table without a unit answers with an error in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      none_valid_q <= 1'b0;
    end else begin
      none_valid_q <= send_onehot[UNIT_NONE];
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  assign rsp_valid[UNIT_QTAB]   = qtab_csr_ind_valid;
  assign rsp_valid[UNIT_CSEL]   = csel_csr_ind_valid;
  assign rsp_valid[UNIT_DWRR]   = dwrr_csr_ind_valid;
  assign rsp_valid[UNIT_PORT]   = port_csr_ind_valid;
  assign rsp_valid[UNIT_RECONF] = reconf_csr_ind_valid;
  assign rsp_valid[UNIT_SHAPER] = shaper_csr_ind_valid;
  assign rsp_valid[UNIT_GATE]   = gate_csr_ind_valid;
  assign rsp_valid[UNIT_STATS]  = stats_csr_ind_valid;
  assign rsp_valid[UNIT_INTEG]  = integ_csr_ind_valid;
  assign rsp_valid[UNIT_MODE]   = mode_csr_ind_valid;
  assign rsp_valid[UNIT_NONE]   = none_valid_q;

  assign rsp[UNIT_QTAB]         = qtab_csr_ind;
  assign rsp[UNIT_CSEL]         = csel_csr_ind;
  assign rsp[UNIT_DWRR]         = dwrr_csr_ind;
  assign rsp[UNIT_PORT]         = port_csr_ind;
  assign rsp[UNIT_RECONF]       = reconf_csr_ind;
  assign rsp[UNIT_SHAPER]       = shaper_csr_ind;
  assign rsp[UNIT_GATE]         = gate_csr_ind;
  assign rsp[UNIT_STATS]        = stats_csr_ind;
  assign rsp[UNIT_INTEG]        = integ_csr_ind;
  assign rsp[UNIT_MODE]         = mode_csr_ind;
  assign rsp[UNIT_NONE]         = '{error: 1'b1, data: '0};

  // One answer per cycle goes on, that of the unit sent to last when it is
  // there, because any other answer in the same cycle is stale.
  assign rsp_live               = rsp_valid & unit_live_q;
  assign rsp_live_code          = UNIT_CODES'(rsp_live);

  always_comb begin
    rsp_lower = '0;
    for (int unit = 1; unit < UNITS; unit++) begin
      rsp_lower[unit] = rsp_lower[unit-1] || rsp_live[unit-1];
    end
  end

  always_comb begin
    rsp_pick = rsp_live & ~rsp_lower;
    if (rsp_live_code[last_unit_q]) begin
      rsp_pick = '0;
      rsp_pick[last_unit_q] = 1'b1;
    end
  end

  always_comb begin
    ind_csr     = '0;
    ind_csr_tag = '0;
    for (int unit = 0; unit < UNITS; unit++) begin
      if (rsp_pick[unit]) begin
        ind_csr     = ind_csr | rsp[unit];
        ind_csr_tag = ind_csr_tag | unit_tag_q[unit];
      end
    end
  end

  assign ind_csr_valid = |rsp_live;

  // Answers not passed on
  always_comb begin
    rsp_count = '0;
    for (int unit = 0; unit < UNITS; unit++) begin
      rsp_count = rsp_count + DROP_W'(rsp_valid[unit]);
    end
  end

  assign ind_csr_dropped = rsp_count - DROP_W'(ind_csr_valid);

endmodule
