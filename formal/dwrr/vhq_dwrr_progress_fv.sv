// =============================================================================
// vhq_dwrr_progress_fv.sv
// Formal harness of the DWRR engine for service progress
// =============================================================================

module vhq_dwrr_progress_fv
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
#(
    parameter int unsigned NUM_SUBS   = 4,
    parameter int unsigned TURNAROUND = 12
) (
    input logic               clk,
    // choices of the class selector
    input logic               pick_valid,
    input logic [        1:0] pick_kind,
    input logic [        1:0] pick_sub,
    input logic               pick_next_valid,
    input logic [        1:0] pick_length,
    input logic               pick_quantum,
    input logic [CLASS_W-1:0] pick_cls,
    // subscriber under watch, taken during reset
    input logic [        1:0] watch_pick
);

  localparam int unsigned NUM_GROUPS = 1;
  localparam int unsigned WAIT_W = 5;

  // ---------------------------------------------------------------------------
  // Reset and DUT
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
  // One group of committed subscribers. Quanta are at least the largest
  // frame, so one credit always covers a subscriber's head, and the group
  // has a head exactly while a subscriber is active. Served and re-selected
  // events name the head and are offered only while no record is
  // outstanding, as the port stage's lock gives. Joiners may also arrive
  // while the record of the joiner that formed the group is outstanding,
  // which brings the first waits within the depth of the proof.

  logic      [NUM_SUBS-1:0] active_q;
  logic                     head_valid_q;
  logic      [   SUB_W-1:0] head_sub_q;
  logic      [   LEN_W-1:0] head_length_q;
  logic                     expect_q;
  logic                     expect_join_q;
  logic                     offer_q;
  sub_head_t                offer_event_q;
  sub_head_t                pick_event;
  logic                     pick_legal;
  logic                     taken;
  logic                     record_out;
  logic                     new_visit;

  function automatic logic [LEN_W-1:0] length_of(input logic [1:0] pick);
    unique case (pick)
      2'd0:    return LEN_W'(64);
      2'd1:    return LEN_W'(1500);
      2'd2:    return LEN_W'(9216);
      default: return LEN_W'(200);
    endcase
  endfunction

  always_comb begin
    pick_event               = '0;
    pick_event.head.cls      = pick_cls;
    pick_event.head.length   = length_of(pick_length);
    pick_event.head.tier     = TIER_COMMITTED;
    pick_event.quantum       = pick_quantum ? QUANTUM_W'(20000) : QUANTUM_W'(9216);
    pick_event.quantum_recip = pick_quantum ? QRECIP_W'(838) : QRECIP_W'(1820);
    if (pick_kind == 2'd1) begin
      pick_event.kind       = SUB_EV_ACTIVATE;
      pick_event.head.valid = 1'b1;
      pick_event.head.sub   = SUB_W'(pick_sub);
      pick_legal            = !active_q[pick_sub] && (!expect_q || expect_join_q);
    end else begin
      pick_event.kind          = (pick_kind == 2'd2) ? SUB_EV_RESELECT : SUB_EV_SERVED;
      pick_event.decide.sub    = head_sub_q;
      pick_event.decide.length = (pick_kind == 2'd2) ? '0 : head_length_q;
      pick_event.head.valid    = pick_next_valid;
      pick_event.head.sub      = pick_next_valid ? head_sub_q : '0;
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
  assign record_out = dwrr_port_head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q      <= '0;
      head_valid_q  <= 1'b0;
      head_sub_q    <= '0;
      head_length_q <= '0;
      expect_q      <= 1'b0;
      expect_join_q <= 1'b0;
    end else begin
      if (record_out) begin
        head_valid_q  <= dwrr_port_head.head.valid;
        head_sub_q    <= dwrr_port_head.head.sub;
        head_length_q <= dwrr_port_head.head.length;
        expect_q      <= 1'b0;
      end
      if (taken) begin
        if (offer_event_q.kind == SUB_EV_ACTIVATE) begin
          active_q[offer_event_q.head.sub] <= 1'b1;
          if (active_q == '0) begin
            expect_q      <= 1'b1;
            expect_join_q <= 1'b1;
          end
        end else begin
          expect_q      <= 1'b1;
          expect_join_q <= 1'b0;
          if (!offer_event_q.head.valid) begin
            active_q[offer_event_q.decide.sub] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Turnaround
  // ---------------------------------------------------------------------------
  // Every event that owes a record gets it within TURNAROUND cycles.

  logic [WAIT_W-1:0] record_wait_q;
  logic              turnaround_error;

  always_ff @(posedge clk) begin
    if (!rst_n || !expect_q || record_out) begin
      record_wait_q <= '0;
    end else if (record_wait_q != '1) begin
      record_wait_q <= record_wait_q + 1'b1;
    end
  end

  assign turnaround_error = expect_q && (32'(record_wait_q) >= TURNAROUND);

  // ---------------------------------------------------------------------------
  // Visits while the watched subscriber waits
  // ---------------------------------------------------------------------------
  // A visit starts with a record that names a new head. While the watched
  // subscriber is active and not the head, no other subscriber that has
  // stayed in the group starts a second visit. The visit under way when the
  // watched subscriber joins or gives way counts as the first. A subscriber
  // that left and joined again is held to the same rule.

  logic [   SUB_W-1:0] watch_sub_q;
  logic                watch_active;
  logic                watch_joins;
  logic                watch_served;
  logic [NUM_SUBS-1:0] visited_q;
  logic                visit_error;
  logic [   SUB_W-1:0] visit_sub;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_sub_q <= SUB_W'(watch_pick);
    end
  end

  assign watch_active = active_q[watch_sub_q[1:0]];
  assign watch_joins = taken && (offer_event_q.kind == SUB_EV_ACTIVATE)
      && (offer_event_q.head.sub == watch_sub_q);
  assign new_visit = record_out && dwrr_port_head.head.valid
      && !(head_valid_q && (head_sub_q == dwrr_port_head.head.sub));
  assign visit_sub = dwrr_port_head.head.sub;
  assign watch_served = new_visit && (visit_sub == watch_sub_q);

  always_ff @(posedge clk) begin
    if (!rst_n || watch_served || !(watch_active || watch_joins)) begin
      visited_q <= '0;
    end else begin
      if (watch_joins && head_valid_q && !expect_q) begin
        visited_q[head_sub_q[1:0]] <= 1'b1;
      end
      if (new_visit) begin
        visited_q[visit_sub[1:0]] <= 1'b1;
      end
    end
  end

  assign visit_error = watch_active && new_visit && (visit_sub != watch_sub_q)
      && visited_q[visit_sub[1:0]];

  // ---------------------------------------------------------------------------
  // Round order
  // ---------------------------------------------------------------------------
  // Deficit round robin by rounds: a joiner and a head that gives way are due
  // in the next round, and within a round entries leave in the
  // order they were filed. Every new head must be the one this order names.
  // A head that stays is not checked here, because that depends on its deficit.

  localparam int unsigned RANK_W = 2;

  logic [NUM_SUBS-1:0]             filed_q;
  logic [NUM_SUBS-1:0]             late_q;
  logic [NUM_SUBS-1:0][RANK_W-1:0] rank_q;
  logic [NUM_SUBS-1:0]             filed_next;
  logic [NUM_SUBS-1:0]             late_next;
  logic [NUM_SUBS-1:0][RANK_W-1:0] rank_next;
  logic                            event_served_q;
  logic                            event_stays_q;
  logic [   SUB_W-1:0]             event_sub_q;
  logic                            expected_valid;
  logic [         1:0]             expected_sub;
  logic                            order_error;
  logic                            order_check;

  function automatic logic [RANK_W-1:0] filed_count(input logic [NUM_SUBS-1:0] filed);
    logic [RANK_W:0] count;
    count = '0;
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      count = count + (RANK_W + 1)'(filed[sub]);
    end
    return count[RANK_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (taken && (offer_event_q.kind != SUB_EV_ACTIVATE)) begin
      event_served_q <= 1'b1;
      event_stays_q  <= offer_event_q.head.valid;
      event_sub_q    <= offer_event_q.decide.sub;
    end else if (record_out || !rst_n) begin
      event_served_q <= 1'b0;
    end
  end

  assign order_check = record_out && event_served_q
      && !(dwrr_port_head.head.valid && (dwrr_port_head.head.sub == event_sub_q));

  always_comb begin
    filed_next     = filed_q;
    late_next      = late_q;
    rank_next      = rank_q;
    expected_valid = 1'b0;
    expected_sub   = '0;
    if (taken && (offer_event_q.kind == SUB_EV_ACTIVATE) && (active_q != '0)) begin
      filed_next[offer_event_q.head.sub[1:0]] = 1'b1;
      late_next[offer_event_q.head.sub[1:0]]  = 1'b1;
      rank_next[offer_event_q.head.sub[1:0]]  = filed_count(filed_q);
    end
    if (order_check) begin
      if (event_stays_q) begin
        filed_next[event_sub_q[1:0]] = 1'b1;
        late_next[event_sub_q[1:0]]  = 1'b1;
        rank_next[event_sub_q[1:0]]  = filed_count(filed_q);
      end
      for (int sub = 0; sub < NUM_SUBS; sub++) begin
        if (filed_next[sub] && !late_next[sub]
            && (!expected_valid || late_next[expected_sub] || (rank_next[sub] < rank_next[expected_sub]))) begin
          expected_valid = 1'b1;
          expected_sub   = 2'(sub);
        end else if (filed_next[sub] && late_next[sub]
            && (!expected_valid || (late_next[expected_sub] && (rank_next[sub] < rank_next[expected_sub])))) begin
          expected_valid = 1'b1;
          expected_sub   = 2'(sub);
        end
      end
      if (expected_valid) begin
        if (late_next[expected_sub]) begin
          late_next = '0;
        end
        for (int sub = 0; sub < NUM_SUBS; sub++) begin
          if (filed_next[sub] && (rank_next[sub] > rank_next[expected_sub])) begin
            rank_next[sub] = rank_next[sub] - 1'b1;
          end
        end
        filed_next[expected_sub] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filed_q <= '0;
      late_q  <= '0;
      rank_q  <= '0;
    end else begin
      filed_q <= filed_next;
      late_q  <= late_next;
      rank_q  <= rank_next;
    end
  end

  assign order_error = order_check && ((dwrr_port_head.head.valid != expected_valid)
      || (expected_valid && (dwrr_port_head.head.sub[1:0] != expected_sub)));

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!turnaround_error);
      assert (!visit_error);
      assert (!order_error);
      cover (watch_served && (visited_q != '0));
    end
  end

endmodule
