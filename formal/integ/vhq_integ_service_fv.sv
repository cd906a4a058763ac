// =============================================================================
// vhq_integ_service_fv.sv
// Formal harness of the service bound, four-subscriber DWRR group
// =============================================================================

module vhq_integ_service_fv
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
#(
    parameter int unsigned NUM_SUBS   = 4,
    parameter int unsigned VISITS_MAX = 3
) (
    input logic               clk,
    // choices of the class selector
    input logic               pick_valid,
    input logic [        1:0] pick_kind,
    input logic [        1:0] pick_sub,
    input logic               pick_next_valid,
    input logic [CLASS_W-1:0] pick_cls,
    // child under watch, taken during reset
    input logic [        1:0] watch_pick
);

  localparam int unsigned NUM_GROUPS = 1;
  localparam int unsigned FRAME = 9216;

  // ---------------------------------------------------------------------------
  // Reset and engine
  // ---------------------------------------------------------------------------

  logic       rst_n;
  logic [1:0] reset_count_q = '0;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) begin
      reset_count_q <= reset_count_q + 1'b1;
    end
  end

  assign rst_n = reset_count_q == 2'd3;

  logic        dwrr_init_done;
  logic        csel_dwrr_head_valid;
  logic        csel_dwrr_head_ready;
  sub_head_t   csel_dwrr_head;
  logic        dwrr_port_head_valid;
  group_head_t dwrr_port_head;
  logic        dwrr_csr_ind_valid;
  ind_rsp_t    dwrr_csr_ind;
  logic        dwrr_reconf_refile_busy;
  logic        dwrr_errlog_valid;
  err_rec_t    dwrr_errlog_rec;

  vhq_dwrr #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dwrr_init_done          (dwrr_init_done),
      .csel_dwrr_head_valid    (csel_dwrr_head_valid),
      .csel_dwrr_head_ready    (csel_dwrr_head_ready),
      .csel_dwrr_head          (csel_dwrr_head),
      .dwrr_port_head_valid    (dwrr_port_head_valid),
      .dwrr_port_head_ready    (1'b1),
      .dwrr_port_head          (dwrr_port_head),
      .csr_dwrr_ind_valid      (1'b0),
      .csr_dwrr_ind            ('0),
      .dwrr_csr_ind_valid      (dwrr_csr_ind_valid),
      .dwrr_csr_ind            (dwrr_csr_ind),
      .reconf_dwrr_subcfg_valid(1'b0),
      .reconf_dwrr_subcfg_sub  ('0),
      .reconf_dwrr_subcfg      ('0),
      .dwrr_reconf_refile_busy (dwrr_reconf_refile_busy),
      .dwrr_errlog_valid       (dwrr_errlog_valid),
      .dwrr_errlog_rec         (dwrr_errlog_rec)
  );

  // ---------------------------------------------------------------------------
  // Class selector
  // ---------------------------------------------------------------------------
  // One group of committed, unshaped children with full-size frames and a
  // quantum of one frame, so every visit is one decision. Served and
  // re-selected events name the head and wait for its record, as the port
  // stage's lock gives. Other children may leave and join again. The watched
  // child stays backlogged once it has joined.

  logic      [NUM_SUBS-1:0] active_q;
  logic                     head_valid_q;
  logic      [   SUB_W-1:0] head_sub_q;
  logic                     expect_q;
  logic                     expect_join_q;
  logic                     offer_q;
  sub_head_t                offer_event_q;
  sub_head_t                pick_event;
  logic                     pick_legal;
  logic                     taken;
  logic      [   SUB_W-1:0] watch_sub_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_sub_q <= SUB_W'(watch_pick);
    end
  end

  always_comb begin
    pick_event               = '0;
    pick_event.head.cls      = pick_cls;
    pick_event.head.length   = LEN_W'(FRAME);
    pick_event.head.tier     = TIER_COMMITTED;
    pick_event.quantum       = QUANTUM_W'(FRAME);
    pick_event.quantum_recip = QRECIP_W'(1820);
    if (pick_kind == 2'd1) begin
      pick_event.kind       = SUB_EV_ACTIVATE;
      pick_event.head.valid = 1'b1;
      pick_event.head.sub   = SUB_W'(pick_sub);
      pick_legal            = !active_q[pick_sub] && (!expect_q || expect_join_q);
    end else begin
      pick_event.kind          = (pick_kind == 2'd2) ? SUB_EV_RESELECT : SUB_EV_SERVED;
      pick_event.decide.sub    = head_sub_q;
      pick_event.decide.length = (pick_kind == 2'd2) ? '0 : LEN_W'(FRAME);
      pick_event.head.valid    = pick_next_valid || (head_sub_q == watch_sub_q);
      pick_event.head.sub      = pick_event.head.valid ? head_sub_q : '0;
      pick_legal               = head_valid_q && !expect_q && (pick_kind != 2'd3);
    end
    pick_legal = pick_legal && (32'(pick_sub) < NUM_SUBS);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else if (!offer_q || csel_dwrr_head_ready) begin
      offer_q <= pick_valid && pick_legal && dwrr_init_done && !taken;
    end
  end

  always_ff @(posedge clk) begin
    if (!offer_q || csel_dwrr_head_ready) begin
      offer_event_q <= pick_event;
    end
  end

  assign csel_dwrr_head_valid = offer_q;
  assign csel_dwrr_head = offer_event_q;
  assign taken = offer_q && csel_dwrr_head_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q      <= '0;
      head_valid_q  <= 1'b0;
      head_sub_q    <= '0;
      expect_q      <= 1'b0;
      expect_join_q <= 1'b0;
    end else begin
      if (dwrr_port_head_valid) begin
        head_valid_q <= dwrr_port_head.head.valid;
        head_sub_q   <= dwrr_port_head.head.sub;
        expect_q     <= 1'b0;
      end
      if (taken) begin
        if (offer_event_q.kind == SUB_EV_ACTIVATE) begin
          active_q[offer_event_q.head.sub[1:0]] <= 1'b1;
          if (active_q == '0) begin
            expect_q      <= 1'b1;
            expect_join_q <= 1'b1;
          end
        end else begin
          expect_q      <= 1'b1;
          expect_join_q <= 1'b0;
          if (!offer_event_q.head.valid) begin
            active_q[offer_event_q.decide.sub[1:0]] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Service bound
  // ---------------------------------------------------------------------------

  vhq_integ_service_chk #(
      .VISITS_MAX(VISITS_MAX)
  ) u_service_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .watch_sub       (watch_sub_q),
      .record_in_valid (taken),
      .record_in       (offer_event_q),
      .record_out_valid(dwrr_port_head_valid),
      .record_out      (dwrr_port_head)
  );

endmodule
