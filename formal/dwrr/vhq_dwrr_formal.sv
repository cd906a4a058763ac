// =============================================================================
// vhq_dwrr_formal.sv
// Formal harness of the DWRR engine for wheel membership
// =============================================================================

module vhq_dwrr_formal
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
#(
    parameter int unsigned NUM_SUBS   = 4,
    parameter int unsigned NUM_GROUPS = 2
) (
    input logic                clk,
    // choices of the class selector
    input logic                pick_valid,
    input logic  [        1:0] pick_kind,
    input logic  [        1:0] pick_sub,
    input logic                pick_next_valid,
    input tier_e               pick_tier,
    input logic  [        1:0] pick_length,
    input logic  [        1:0] pick_quantum,
    input logic  [CLASS_W-1:0] pick_cls,
    // port stage
    input logic                dwrr_port_head_ready
);

  localparam int unsigned BLOCKS = NUM_SUBS + BLOCK_SPARE;
  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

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
  logic        dwrr_errlog_valid;
  err_rec_t    dwrr_errlog_rec;

  vhq_dwrr #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dwrr_init_done      (dwrr_init_done),
      .csel_dwrr_head_valid(csel_dwrr_head_valid),
      .csel_dwrr_head_ready(csel_dwrr_head_ready),
      .csel_dwrr_head      (csel_dwrr_head),
      .dwrr_port_head_valid(dwrr_port_head_valid),
      .dwrr_port_head_ready(dwrr_port_head_ready),
      .dwrr_port_head      (dwrr_port_head),
      .csr_dwrr_ind_valid  (1'b0),
      .csr_dwrr_ind        ('0),
      .dwrr_csr_ind_valid  (dwrr_csr_ind_valid),
      .dwrr_csr_ind        (dwrr_csr_ind),
      .dwrr_errlog_valid   (dwrr_errlog_valid),
      .dwrr_errlog_rec     (dwrr_errlog_rec)
  );

  // ---------------------------------------------------------------------------
  // Class selector and port stage
  // ---------------------------------------------------------------------------
  // Subscriber s belongs to group s mod NUM_GROUPS. An event of a group is offered
  // only when the group has no record outstanding, as the port stage's lock
  // and the class selector's ordering give. A SUB_EV_SERVED or
  // SUB_EV_RESELECT names the group's head. Lengths and quanta come from
  // small tables, so that every reciprocal is exact.

  logic      [     NUM_SUBS-1:0]            active_q;
  logic      [   NUM_GROUPS-1:0]            head_valid_q;
  logic      [   NUM_GROUPS-1:0][SUB_W-1:0] head_sub_q;
  logic      [   NUM_GROUPS-1:0][LEN_W-1:0] head_length_q;
  logic      [   NUM_GROUPS-1:0]            expect_q;
  logic                                     offer_q;
  sub_head_t                                offer_event_q;
  sub_head_t                                pick_event;
  logic                                     pick_legal;
  logic      [GROUP_INDEX_W-1:0]            pick_group;
  logic      [        SUB_W-1:0]            pick_head_sub;
  logic                                     taken;
  logic      [GROUP_INDEX_W-1:0]            taken_group;
  logic      [GROUP_INDEX_W-1:0]            record_group;
  logic                                     record_out;

  function automatic logic [LEN_W-1:0] length_of(input logic [1:0] pick);
    unique case (pick)
      2'd0:    return LEN_W'(64);
      2'd1:    return LEN_W'(1500);
      2'd2:    return LEN_W'(9216);
      default: return LEN_W'(200);
    endcase
  endfunction

  function automatic logic [QUANTUM_W-1:0] quantum_of(input logic [1:0] pick);
    unique case (pick)
      2'd0:    return QUANTUM_W'(1);
      2'd1:    return QUANTUM_W'(64);
      2'd2:    return QUANTUM_W'(700);
      default: return QUANTUM_W'(20000);
    endcase
  endfunction

  function automatic logic [QRECIP_W-1:0] recip_of(input logic [1:0] pick);
    unique case (pick)
      2'd0:    return QRECIP_W'(16777215);
      2'd1:    return QRECIP_W'(262143);
      2'd2:    return QRECIP_W'(23967);
      default: return QRECIP_W'(838);
    endcase
  endfunction

  assign pick_group = GROUP_INDEX_W'(32'(pick_sub) % NUM_GROUPS);
  assign pick_head_sub = head_sub_q[pick_group];

  always_comb begin
    pick_event               = '0;
    pick_event.decide.group  = GROUP_W'(pick_group);
    pick_event.head.cls      = pick_cls;
    pick_event.head.length   = length_of(pick_length);
    pick_event.head.tier     = pick_tier;
    pick_event.quantum       = quantum_of(pick_quantum);
    pick_event.quantum_recip = recip_of(pick_quantum);
    pick_legal               = 1'b0;
    if (pick_kind == 2'd1) begin
      pick_event.kind       = SUB_EV_ACTIVATE;
      pick_event.head.valid = 1'b1;
      pick_event.head.sub   = SUB_W'(pick_sub);
      pick_legal            = !active_q[pick_sub];
    end else begin
      pick_event.kind          = (pick_kind == 2'd2) ? SUB_EV_RESELECT : SUB_EV_SERVED;
      pick_event.decide.sub    = pick_head_sub;
      pick_event.decide.length = (pick_kind == 2'd2) ? '0 : head_length_q[pick_group];
      pick_event.head.valid    = pick_next_valid;
      pick_event.head.sub      = pick_next_valid ? pick_head_sub : '0;
      pick_legal               = head_valid_q[pick_group] && (pick_kind != 2'd3);
    end
    pick_legal = pick_legal && !expect_q[pick_group] && (32'(pick_sub) < NUM_SUBS);
  end

  // An offer is held until it is taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else if (!offer_q || csel_dwrr_head_ready) begin
      offer_q <= pick_valid && pick_legal && dwrr_init_done && !(offer_q && csel_dwrr_head_ready
          && (GROUP_INDEX_W'(offer_event_q.decide.group) == pick_group));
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
  assign taken_group = GROUP_INDEX_W'(offer_event_q.decide.group);
  assign record_out = dwrr_port_head_valid && dwrr_port_head_ready;
  assign record_group = GROUP_INDEX_W'(dwrr_port_head.group);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q      <= '0;
      head_valid_q  <= '0;
      head_sub_q    <= '0;
      head_length_q <= '0;
      expect_q      <= '0;
    end else begin
      if (record_out) begin
        head_valid_q[record_group]  <= dwrr_port_head.head.valid;
        head_sub_q[record_group]    <= dwrr_port_head.head.sub;
        head_length_q[record_group] <= dwrr_port_head.head.length;
        expect_q[record_group]      <= 1'b0;
      end
      if (taken) begin
        if (offer_event_q.kind == SUB_EV_ACTIVATE) begin
          active_q[offer_event_q.head.sub] <= 1'b1;
          if (!head_valid_q[taken_group]) begin
            expect_q[taken_group] <= 1'b1;
          end
        end else begin
          expect_q[taken_group] <= 1'b1;
          if (!offer_event_q.head.valid) begin
            active_q[offer_event_q.decide.sub] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wheel membership
  // ---------------------------------------------------------------------------
  // Shadow copies of the subscriber in every block position follow the
  // write-back stage. While no event of its group is in the engine, an active
  // subscriber is exactly once on its group's wheel or its group's head, and
  // an idle one is on neither.

  logic [       BLOCKS-1:0][BLOCK_ENTRIES-1:0][SUB_W-1:0] slot_sub_q;
  logic [     NUM_SUBS-1:0]                               in_wheel_q;
  logic [     NUM_SUBS-1:0]                               in_wheel_next;
  logic [     NUM_SUBS-1:0][GROUP_INDEX_W-1:0]            wheel_group_q;
  logic [     NUM_SUBS-1:0][GROUP_INDEX_W-1:0]            wheel_group_next;
  logic [   NUM_GROUPS-1:0]                               dut_head_valid_q;
  logic [   NUM_GROUPS-1:0][        SUB_W-1:0]            dut_head_sub_q;
  logic [   NUM_GROUPS-1:0][              2:0]            pending_q;
  logic                                                   membership_error;
  logic                                                   presence_error;
  logic [GROUP_INDEX_W-1:0]                               done_group;
  logic                                                   op_done;

  assign done_group = GROUP_INDEX_W'(u_dut.op_p6.group);
  assign op_done = u_dut.valid_p6 && !u_dut.recirc_p6;

  always_comb begin
    in_wheel_next    = in_wheel_q;
    wheel_group_next = wheel_group_q;
    membership_error = 1'b0;
    if (u_dut.valid_p6) begin
      for (int pos = 0; pos < BLOCK_ENTRIES; pos++) begin
        if (u_dut.pop_mask_p6[pos]) begin
          if (!in_wheel_next[slot_sub_q[u_dut.pop_block_p6][pos]]
              || (wheel_group_next[slot_sub_q[u_dut.pop_block_p6][pos]] != done_group)) begin
            membership_error = 1'b1;
          end
          in_wheel_next[slot_sub_q[u_dut.pop_block_p6][pos]] = 1'b0;
        end
      end
      for (int bank = 0; bank < BLOCK_ENTRIES; bank++) begin
        if (u_dut.bank_wr_en[bank]) begin
          if (in_wheel_next[u_dut.bank_wr_data_p6[bank].sub]) begin
            membership_error = 1'b1;
          end
          in_wheel_next[u_dut.bank_wr_data_p6[bank].sub]    = 1'b1;
          wheel_group_next[u_dut.bank_wr_data_p6[bank].sub] = done_group;
        end
      end
      if (u_dut.state_final_p6.head_valid && in_wheel_next[u_dut.state_final_p6.head_sub]) begin
        membership_error = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_wheel_q       <= '0;
      wheel_group_q    <= '0;
      dut_head_valid_q <= '0;
      dut_head_sub_q   <= '0;
      pending_q        <= '0;
    end else begin
      in_wheel_q    <= in_wheel_next;
      wheel_group_q <= wheel_group_next;
      if (u_dut.valid_p6) begin
        dut_head_valid_q[done_group] <= u_dut.state_final_p6.head_valid;
        dut_head_sub_q[done_group]   <= u_dut.state_final_p6.head_sub;
      end
      for (int group = 0; group < NUM_GROUPS; group++) begin
        pending_q[group] <= pending_q[group]
            + 3'(taken && (taken_group == GROUP_INDEX_W'(group)))
            - 3'(op_done && (done_group == GROUP_INDEX_W'(group)));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BLOCK_ENTRIES; bank++) begin
      if (u_dut.bank_wr_en[bank]) begin
        slot_sub_q[u_dut.bank_wr_block[bank]][bank] <= u_dut.bank_wr_data_p6[bank].sub;
      end
    end
  end

  logic [NUM_SUBS-1:0] sub_settled;
  logic [NUM_SUBS-1:0] sub_as_head;
  logic [NUM_SUBS-1:0] sub_misplaced;

  for (genvar sub = 0; sub < NUM_SUBS; sub++) begin : g_presence
    localparam logic [GROUP_INDEX_W-1:0] GROUP = GROUP_INDEX_W'(sub % NUM_GROUPS);
    assign sub_settled[sub] = (pending_q[GROUP] == 3'd0);
    assign sub_as_head[sub] = dut_head_valid_q[GROUP] && (dut_head_sub_q[GROUP] == SUB_W'(sub));
    assign sub_misplaced[sub] = (sub_settled[sub] && (active_q[sub] != (in_wheel_q[sub] || sub_as_head[sub])))
        || (in_wheel_q[sub] && (wheel_group_q[sub] != GROUP));
  end

  assign presence_error = |sub_misplaced;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!membership_error);
      assert (!presence_error);
    end
  end

endmodule
