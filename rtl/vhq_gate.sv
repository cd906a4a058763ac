// =============================================================================
// vhq_gate.sv
// Time-aware gate unit
// =============================================================================

module vhq_gate
  import vhq_pkg::*;
  import vhq_gate_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 16,
    localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,
    output logic gate_init_done,
    input logic [TOD_W-1:0] tod_ns,
    input logic active_bank,
    input port_cfg_t [1:0][NUM_PORTS-1:0] reconf_port_cfg,
    // registers and tables
    input unit_reg_req_t csr_unit_reg,
    output unit_reg_rsp_t gate_csr_reg,
    output logic [IRQ_CAUSES-1:0] gate_csr_irq,
    input logic csr_gate_ind_valid,
    input ind_req_t csr_gate_ind,
    output logic gate_csr_ind_valid,
    output ind_rsp_t gate_csr_ind,
    output logic gate_errlog_valid,
    output err_rec_t gate_errlog_rec,
    // port stage
    output logic [NUM_PORTS-1:0] gate_port_gated,
    output logic [NUM_PORTS-1:0] gate_port_hold,
    output logic [NUM_PORTS-1:0] gate_port_shut,
    output logic [NUM_PORTS-1:0][CLASSES-1:0] gate_port_preview,
    output logic [NUM_PORTS-1:0][CLASSES-1:0] gate_port_open,
    output logic [NUM_PORTS-1:0][CLASSES-1:0] gate_port_lead,
    output logic [NUM_PORTS-1:0][CLASSES-1:0][GTIME_W-1:0] gate_port_open_time,
    output logic [NUM_PORTS-1:0][CLASSES-1:0][GTIME_W-1:0] gate_port_close_time,
    input logic port_gate_fit_valid,
    input logic [PORT_IDX_W-1:0] port_gate_fit_port,
    input logic [CLASS_W-1:0] port_gate_fit_class,
    input logic [LEN_W-1:0] port_gate_fit_length,
    input rate_e port_gate_fit_rate,
    input logic [LATENCY_NS_W-1:0] port_gate_fit_latency,
    input logic [GTIME_W-1:0] port_gate_fit_now,
    output logic gate_port_fit_valid,
    output logic gate_port_fit,
    output logic [PORT_IDX_W-1:0] gate_port_fit_port,
    output logic [CLASS_W-1:0] gate_port_fit_class,
    output vhq_ram_pkg::scrub_report_t [1:0] gate_integ_scrub
);

  localparam int unsigned LIST_ROWS = NUM_PORTS * GATE_ENTRIES;
  localparam int unsigned RAM_ADDR_W = $clog2(LIST_ROWS);
  localparam int unsigned BANKS = 2;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // registers
  logic         [        HORIZON_W-1:0]                   lead_q;
  logic         [        HORIZON_W-1:0]                   horizon_q;
  logic         [        NUM_PORTS-1:0]                   change_request;
  logic         [        NUM_PORTS-1:0]                   late_clear;
  logic         [       AXI_DATA_W-1:0]                   write_mask;
  logic         [       AXI_DATA_W-1:0]                   write_bits;
  logic         [PORTS_MAX*CLASSES-1:0]                   open_bits;

  // shadow rows
  gate_shadow_t [        NUM_PORTS-1:0]                   shadow_q;

  // list RAMs
  logic         [            BANKS-1:0]                   ram_init_done;
  logic                                                   ram_ready;
  logic         [            BANKS-1:0]                   ram_rd_en;
  logic         [            BANKS-1:0][  RAM_ADDR_W-1:0] ram_rd_addr;
  gate_entry_t  [            BANKS-1:0]                   ram_rd_data;
  logic         [            BANKS-1:0]                   ram_rd_corrected;
  logic         [            BANKS-1:0]                   ram_rd_uncorrectable;
  logic         [            BANKS-1:0]                   ram_wr_en;
  logic         [       RAM_ADDR_W-1:0]                   ram_wr_addr;
  gate_entry_t                                            ram_wr_data;

  // walker
  logic                                                   walk_rd_en;
  logic                                                   walk_rd_bank;
  logic         [       PORT_IDX_W-1:0]                   walk_rd_port;
  logic         [          ENTRY_W-1:0]                   walk_rd_entry;
  logic                                                   walk_data_bank_q;
  logic                                                   spare_slot;
  logic                                                   win_valid;
  logic         [       PORT_IDX_W-1:0]                   win_port;
  win_update_t                                            win_update;
  logic         [        NUM_PORTS-1:0]                   win_hold;
  logic         [        NUM_PORTS-1:0]                   win_shut;
  logic         [        NUM_PORTS-1:0]                   win_shift;
  logic         [        NUM_PORTS-1:0]                   win_clear;
  logic         [        NUM_PORTS-1:0][     GTIME_W-1:0] win_shift_ns;
  logic         [       PORT_IDX_W-1:0]                   query_port;
  logic         [          CLASSES-1:0]                   query_gates;
  logic                                                   query_stall;
  logic         [        NUM_PORTS-1:0][     GTIME_W-1:0] wire_time_q;
  list_state_e  [        NUM_PORTS-1:0]                   list_state_q;
  logic         [        NUM_PORTS-1:0]                   walk_bank_q;
  logic         [        NUM_PORTS-1:0]                   wire_bank_q;
  logic         [        NUM_PORTS-1:0]                   change_pending;
  logic         [        NUM_PORTS-1:0]                   late_q;
  logic         [        NUM_PORTS-1:0][       TOD_W-1:0] take_time_q;
  logic         [        NUM_PORTS-1:0][  INTERVAL_W-1:0] run_cycle_q;
  logic         [        NUM_PORTS-1:0][  LIST_LEN_W-1:0] run_length_q;
  logic                                                   walk_irq_switch;
  logic                                                   walk_irq_error;
  logic         [        NUM_PORTS-1:0][LATENCY_NS_W-1:0] port_latency_ns;
  logic         [        NUM_PORTS-1:0]                   port_free;
  gate_window_t [        NUM_PORTS-1:0][     CLASSES-1:0] gate_port_window;

  // indirect access
  logic                                                   ind_busy_q;
  ind_req_t                                               ind_req_q;
  logic                                                   ind_list;
  logic                                                   ind_list_act;
  logic                                                   ind_port_table;
  logic                                                   ind_in_range;
  logic         [       PORT_IDX_W-1:0]                   ind_port;
  logic         [          ENTRY_W-1:0]                   ind_entry;
  logic                                                   ind_bank;
  logic                                                   ind_refused;
  logic                                                   ind_rd_fire;
  logic                                                   ind_finish;
  logic                                                   ind_read_wait_q;
  logic                                                   ind_read_bank_q;
  logic         [       IND_DATA_W-1:0]                   ind_port_row;

  // ---------------------------------------------------------------------------
  // Unit registers
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int byte_index = 0; byte_index < AXI_DATA_W / 8; byte_index++) begin
      write_mask[byte_index*8+:8] = {8{csr_unit_reg.write_strb[byte_index]}};
    end
  end

  assign write_bits = csr_unit_reg.write_data & write_mask;

  // Bits above the widest field are not stored anywhere
  logic unused_write_bits;

  assign unused_write_bits = ^write_bits[AXI_DATA_W-1:HORIZON_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q    <= '0;
      horizon_q <= HORIZON_RESET;
    end else if (csr_unit_reg.write_valid) begin
      if (csr_unit_reg.write_addr == GREG_LEAD) begin
        lead_q <= (lead_q & ~write_mask[HORIZON_W-1:0]) | write_bits[HORIZON_W-1:0];
      end
      if (csr_unit_reg.write_addr == GREG_HORIZON) begin
        horizon_q <= (horizon_q & ~write_mask[HORIZON_W-1:0]) | write_bits[HORIZON_W-1:0];
      end
    end
  end

  assign change_request = (csr_unit_reg.write_valid && (csr_unit_reg.write_addr == GREG_CHANGE)) ?
      write_bits[NUM_PORTS-1:0] : '0;
  assign late_clear = (csr_unit_reg.write_valid && (csr_unit_reg.write_addr == GREG_LATE)) ?
      write_bits[NUM_PORTS-1:0] : '0;

  always_comb begin
    open_bits = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      open_bits[port*CLASSES+:CLASSES] = gate_port_open[port];
    end
  end

  always_comb begin
    gate_csr_reg = '0;
    gate_csr_reg.write_hit = csr_unit_reg.write_valid &&
        (csr_unit_reg.write_addr >= GREG_LEAD) &&
        (csr_unit_reg.write_addr < GREG_OPEN + UNIT_REG_W'(OPEN_WORDS));
    gate_csr_reg.read_hit = 1'b1;
    unique case (csr_unit_reg.read_addr)
      GREG_LEAD:    gate_csr_reg.read_data = AXI_DATA_W'(lead_q);
      GREG_HORIZON: gate_csr_reg.read_data = AXI_DATA_W'(horizon_q);
      GREG_CHANGE:  gate_csr_reg.read_data = '0;
      GREG_PENDING: gate_csr_reg.read_data = AXI_DATA_W'(change_pending);
      GREG_BANK:    gate_csr_reg.read_data = AXI_DATA_W'(wire_bank_q);
      GREG_ACTIVE: begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          gate_csr_reg.read_data[port] = (list_state_q[port] == LIST_RUN);
        end
      end
      GREG_LATE:    gate_csr_reg.read_data = AXI_DATA_W'(late_q);
      GREG_HALTED: begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          gate_csr_reg.read_data[port] = (list_state_q[port] == LIST_HALT);
        end
      end
      default: begin
        gate_csr_reg.read_hit = 1'b0;
        for (int word = 0; word < OPEN_WORDS; word++) begin
          if (csr_unit_reg.read_addr == GREG_OPEN + UNIT_REG_W'(word)) begin
            gate_csr_reg.read_hit  = 1'b1;
            gate_csr_reg.read_data = open_bits[word*AXI_DATA_W+:AXI_DATA_W];
          end
        end
      end
    endcase
  end

  assign gate_csr_irq = (IRQ_CAUSES'(walk_irq_switch) << IRQ_CAUSE_GATE_SWITCH) |
      (IRQ_CAUSES'(walk_irq_error) << IRQ_CAUSE_GATE_ERROR);

  // ---------------------------------------------------------------------------
  // Indirect access
  // ---------------------------------------------------------------------------

  // One request is held at a time. A list read waits for a cycle in which the
  // walker does not use the RAMs, at most one round of visits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_busy_q <= 1'b0;
      ind_req_q  <= '0;
    end else if (csr_gate_ind_valid) begin
      ind_busy_q <= 1'b1;
      ind_req_q  <= csr_gate_ind;
    end else if (ind_finish) begin
      ind_busy_q <= 1'b0;
    end
  end

  assign ind_list = (ind_req_q.table_id == TBL_GATE_LIST);
  assign ind_list_act = (ind_req_q.table_id == TBL_GATE_LIST_ACT);
  assign ind_port_table = (ind_req_q.table_id == TBL_GATE_PORT);
  assign ind_in_range   = ind_port_table ? (ind_req_q.row < IND_ROW_W'(NUM_PORTS)) :
      (ind_req_q.row < IND_ROW_W'(LIST_ROWS));
  assign ind_port       = ind_port_table ? PORT_IDX_W'(ind_req_q.row) :
      PORT_IDX_W'(ind_req_q.row >> ENTRY_W);
  assign ind_entry = ENTRY_W'(ind_req_q.row);
  assign ind_bank = ind_list_act ? wire_bank_q[ind_port] : !wire_bank_q[ind_port];

  // Shadow rows of a port whose change is under way belong to the walker.
  assign ind_refused = !(ind_list || ind_list_act || ind_port_table) || !ind_in_range ||
      (ind_req_q.write && (ind_list_act || change_pending[ind_port]));

  assign ind_rd_fire = ind_busy_q && !ind_read_wait_q && !ind_refused && !ind_req_q.write &&
      !ind_port_table && spare_slot;
  assign ind_finish = ind_busy_q && (ind_refused || ind_read_wait_q ||
      (ind_req_q.write && (ind_port_table || ram_ready)) || (ind_port_table && !ind_req_q.write));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_read_wait_q <= 1'b0;
      ind_read_bank_q <= 1'b0;
    end else begin
      ind_read_wait_q <= ind_rd_fire;
      if (ind_rd_fire) begin
        ind_read_bank_q <= ind_bank;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (ind_finish && !ind_refused && ind_port_table && ind_req_q.write) begin
      shadow_q[ind_port].base_time  <= ind_req_q.data[63:0];
      shadow_q[ind_port].cycle_time <= ind_req_q.data[95:64];
      shadow_q[ind_port].length     <= ind_req_q.data[96+:LIST_LEN_W];
    end
  end

  always_comb begin
    ind_port_row                  = '0;
    ind_port_row[63:0]            = shadow_q[ind_port].base_time;
    ind_port_row[95:64]           = shadow_q[ind_port].cycle_time;
    ind_port_row[96+:LIST_LEN_W]  = shadow_q[ind_port].length;
    ind_port_row[191:128]         = take_time_q[ind_port];
    ind_port_row[223:192]         = run_cycle_q[ind_port];
    ind_port_row[224+:LIST_LEN_W] = run_length_q[ind_port];
    ind_port_row[240]             = change_pending[ind_port];
    ind_port_row[241]             = wire_bank_q[ind_port];
    ind_port_row[243:242]         = list_state_q[ind_port];
    ind_port_row[244]             = late_q[ind_port];
    ind_port_row[245]             = walk_bank_q[ind_port];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_csr_ind_valid <= 1'b0;
      gate_csr_ind       <= '0;
    end else begin
      gate_csr_ind_valid <= ind_finish;
      if (ind_finish) begin
        gate_csr_ind.error <= ind_refused ||
            (ind_read_wait_q && ram_rd_uncorrectable[ind_read_bank_q]);
        gate_csr_ind.data <= '0;
        if (!ind_refused && !ind_req_q.write) begin
          if (ind_port_table) begin
            gate_csr_ind.data <= ind_port_row;
          end else begin
            gate_csr_ind.data[GATE_ENTRY_W-1:0] <= ram_rd_data[ind_read_bank_q];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // List RAMs, one per physical bank
  // ---------------------------------------------------------------------------

  assign ram_ready   = &ram_init_done;
  assign ram_wr_addr = RAM_ADDR_W'({ind_port, ind_entry});
  assign ram_wr_data = gate_entry_t'(ind_req_q.data[GATE_ENTRY_W-1:0]);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign ram_rd_en[bank] = (walk_rd_en && (walk_rd_bank == bank[0])) ||
        (ind_rd_fire && (ind_bank == bank[0]));
    assign ram_rd_addr[bank] = walk_rd_en ? RAM_ADDR_W'({walk_rd_port, walk_rd_entry}) :
        RAM_ADDR_W'({ind_port, ind_entry});
    assign ram_wr_en[bank] = ind_finish && !ind_refused && ind_list && ind_req_q.write &&
        (ind_bank == bank[0]);

    vhq_ram_1r1w #(
        .DEPTH (LIST_ROWS),
        .WIDTH (GATE_ENTRY_W),
        .MIRROR(0),
        .SCRUB (1)
    ) u_list_ram (
        .clk             (clk),
        .rst_n           (rst_n),
        .rd_en           (ram_rd_en[bank]),
        .rd_addr         (ram_rd_addr[bank]),
        .rd_data         (ram_rd_data[bank]),
        .rd_corrected    (ram_rd_corrected[bank]),
        .rd_uncorrectable(ram_rd_uncorrectable[bank]),
        .wr_en           (ram_wr_en[bank]),
        .wr_addr         (ram_wr_addr),
        .wr_data         (ram_wr_data),
        .init_done       (ram_init_done[bank]),
        .scrub_report    (gate_integ_scrub[bank])
    );
  end

  assign gate_init_done = ram_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_data_bank_q <= 1'b0;
    end else if (walk_rd_en) begin
      walk_data_bank_q <= walk_rd_bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Walker and windows
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_cfg
    assign port_latency_ns[port] = reconf_port_cfg[active_bank][port].tx_latency_ns;
    assign port_free[port]       = (list_state_q[port] == LIST_FREE);
  end

  vhq_gate_walk #(
      .NUM_PORTS(NUM_PORTS)
  ) u_walk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ram_ready            (ram_ready),
      .tod_ns               (tod_ns),
      .horizon_ns           (horizon_q),
      .shadow               (shadow_q),
      .change_request       (change_request),
      .late_clear           (late_clear),
      .walk_rd_en           (walk_rd_en),
      .walk_rd_bank         (walk_rd_bank),
      .walk_rd_port         (walk_rd_port),
      .walk_rd_entry        (walk_rd_entry),
      .walk_rd_data         (ram_rd_data[walk_data_bank_q]),
      .walk_rd_corrected    (ram_rd_corrected[walk_data_bank_q]),
      .walk_rd_uncorrectable(ram_rd_uncorrectable[walk_data_bank_q]),
      .spare_slot           (spare_slot),
      .win_valid            (win_valid),
      .win_port             (win_port),
      .win_update           (win_update),
      .query_port           (query_port),
      .query_gates          (query_gates),
      .query_stall          (query_stall),
      .wire_time_q          (wire_time_q),
      .win_hold             (win_hold),
      .win_shut             (win_shut),
      .win_shift            (win_shift),
      .win_clear            (win_clear),
      .win_shift_ns         (win_shift_ns),
      .list_state_q         (list_state_q),
      .walk_bank_q          (walk_bank_q),
      .wire_bank_q          (wire_bank_q),
      .change_pending       (change_pending),
      .late_q               (late_q),
      .take_time_q          (take_time_q),
      .run_cycle_q          (run_cycle_q),
      .run_length_q         (run_length_q),
      .walk_err_valid       (gate_errlog_valid),
      .walk_err_rec         (gate_errlog_rec),
      .walk_irq_switch      (walk_irq_switch),
      .walk_irq_error       (walk_irq_error)
  );

  vhq_gate_window #(
      .NUM_PORTS(NUM_PORTS)
  ) u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .tod_ns           (tod_ns[GTIME_W-1:0]),
      .port_latency_ns  (port_latency_ns),
      .lead_ns          (lead_q),
      .port_free        (port_free),
      .win_valid        (win_valid),
      .win_port         (win_port),
      .win_update       (win_update),
      .win_hold         (win_hold),
      .win_shut         (win_shut),
      .win_shift        (win_shift),
      .win_clear        (win_clear),
      .win_shift_ns     (win_shift_ns),
      .query_port       (query_port),
      .query_gates      (query_gates),
      .query_stall      (query_stall),
      .wire_time_q      (wire_time_q),
      .gate_port_gated  (gate_port_gated),
      .gate_port_hold   (gate_port_hold),
      .gate_port_shut   (gate_port_shut),
      .gate_port_preview(gate_port_preview),
      .gate_port_open   (gate_port_open),
      .gate_port_lead   (gate_port_lead),
      .gate_port_window (gate_port_window)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_times
    for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class
      assign gate_port_open_time[port][cls]  = gate_port_window[port][cls].open_time;
      assign gate_port_close_time[port][cls] = gate_port_window[port][cls].close_time;
    end
  end

  // ---------------------------------------------------------------------------
  // Fit check
  // ---------------------------------------------------------------------------

  vhq_gate_fit #(
      .NUM_PORTS(NUM_PORTS)
  ) u_fit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .port_gate_fit_valid  (port_gate_fit_valid),
      .port_gate_fit_port   (port_gate_fit_port),
      .port_gate_fit_class  (port_gate_fit_class),
      .port_gate_fit_length (port_gate_fit_length),
      .port_gate_fit_rate   (port_gate_fit_rate),
      .port_gate_fit_latency(port_gate_fit_latency),
      .port_gate_fit_now    (port_gate_fit_now),
      .gate_port_gated      (gate_port_gated),
      .gate_port_window     (gate_port_window),
      .gate_port_fit_valid  (gate_port_fit_valid),
      .gate_port_fit        (gate_port_fit),
      .gate_port_fit_port   (gate_port_fit_port),
      .gate_port_fit_class  (gate_port_fit_class)
  );

endmodule
