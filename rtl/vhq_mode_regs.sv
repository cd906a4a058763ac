// =============================================================================
// vhq_mode_regs.sv
// Group mode registers and engine binding table
// =============================================================================

module vhq_mode_regs
  import vhq_pkg::*;
#(
    parameter  int unsigned NUM_GROUPS   = 256,
    parameter  int unsigned NUM_HEAPS    = 8,
    parameter  int unsigned HEAP_ENTRIES = 341,
    localparam int unsigned ACTIVE_W     = SUB_W + 1,
    localparam int unsigned LEVEL_W      = 9
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // register window
    input  unit_reg_req_t                                csr_mode_reg,
    output unit_reg_rsp_t                                mode_csr_reg,
    output logic          [IRQ_CAUSES-1:0]               mode_csr_irq,
    // indirect access (TBL_HEAP_BIND, TBL_HEAP)
    input  logic                                         csr_mode_ind_valid,
    input  ind_req_t                                     csr_mode_ind,
    output logic                                         mode_csr_ind_valid,
    output ind_rsp_t                                     mode_csr_ind,
    // thresholds
    output logic          [   LEVEL_W-1:0]               regs_bind_low,
    output logic          [   LEVEL_W-1:0]               regs_bind_high,
    // events
    input  logic                                         bind_route_flip,
    input  logic                                         move_done,
    input  logic                                         route_guard_valid,
    input  logic                                         bind_refuse_valid,
    input  logic          [   GROUP_W-1:0]               bind_refuse_group,
    input  logic                                         bind_high_refuse_valid,
    input  logic                                         bind_high_held,
    // state
    input  logic          [          15:0]               bind_refused_count,
    input  logic          [NUM_GROUPS-1:0]               bind_group_waiting,
    input  logic          [NUM_GROUPS-1:0]               bind_group_wants,
    input  logic          [NUM_GROUPS-1:0]               bind_group_guarded,
    input  group_mode_e   [NUM_GROUPS-1:0]               bind_group_mode,
    input  logic          [ NUM_HEAPS-1:0]               bind_engine_bound,
    input  logic          [ NUM_HEAPS-1:0]               heap_reconf_clearing,
    input  logic          [ NUM_HEAPS-1:0]               heap_quarantine,
    input  logic          [NUM_GROUPS-1:0]               route_heap_mode,
    input  logic          [NUM_GROUPS-1:0][  HEAP_W-1:0] route_heap_engine,
    input  logic          [NUM_GROUPS-1:0][ACTIVE_W-1:0] route_group_active,
    input  logic                                         move_busy,
    input  logic          [   GROUP_W-1:0]               move_group,
    input  logic          [          15:0]               move_last_cycles,
    input  logic          [       SUB_W:0]               move_last_children
);

  localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

  // ---------------------------------------------------------------------------
  // Words
  // ---------------------------------------------------------------------------

  localparam logic [UNIT_REG_W-1:0] WORD_STATUS = UREG_MODE_BASE + 7'd0;
  localparam logic [UNIT_REG_W-1:0] WORD_REFUSED = UREG_MODE_BASE + 7'd1;
  localparam logic [UNIT_REG_W-1:0] WORD_THRESHOLD = UREG_MODE_BASE + 7'd2;
  localparam logic [UNIT_REG_W-1:0] WORD_MOVES = UREG_MODE_BASE + 7'd3;
  localparam logic [UNIT_REG_W-1:0] WORD_MOVE_LAST = UREG_MODE_BASE + 7'd4;
  localparam logic [UNIT_REG_W-1:0] WORD_ENGINES = UREG_MODE_BASE + 7'd5;
  localparam logic [UNIT_REG_W-1:0] WORD_HELD = UREG_MODE_BASE + 7'd6;

  localparam logic [LEVEL_W-1:0] LOW_RESET = LEVEL_W'(64);
  localparam logic [LEVEL_W-1:0] HIGH_RESET = LEVEL_W'((HEAP_ENTRIES < 256) ? HEAP_ENTRIES : 256);
  localparam logic [LEVEL_W-1:0] HIGH_MAX = LEVEL_W'(HEAP_ENTRIES);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic [LEVEL_W-1:0] low_q;
  logic [LEVEL_W-1:0] high_q;
  logic [LEVEL_W-1:0] high_written;
  logic [       15:0] moves_q;
  logic [       15:0] flips_q;
  logic [       15:0] guards_q;
  logic [GROUP_W-1:0] refused_group_q;
  logic [       15:0] high_refused_q;
  logic [GROUP_W-1:0] high_group_q;
  logic               threshold_write;

  // ---------------------------------------------------------------------------
  // Thresholds
  // ---------------------------------------------------------------------------
  // A high threshold above the heap size is taken as the heap size.

  assign threshold_write = csr_mode_reg.write_valid && (csr_mode_reg.write_addr == WORD_THRESHOLD);

  always_comb begin
    high_written = high_q;
    if (csr_mode_reg.write_strb[2]) high_written[7:0] = csr_mode_reg.write_data[23:16];
    if (csr_mode_reg.write_strb[3]) high_written[8] = csr_mode_reg.write_data[24];
    if (high_written > HIGH_MAX) high_written = HIGH_MAX;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q  <= LOW_RESET;
      high_q <= HIGH_RESET;
    end else if (threshold_write) begin
      if (csr_mode_reg.write_strb[0]) low_q[7:0] <= csr_mode_reg.write_data[7:0];
      if (csr_mode_reg.write_strb[1]) low_q[8] <= csr_mode_reg.write_data[8];
      high_q <= high_written;
    end
  end

  assign regs_bind_low  = low_q;
  assign regs_bind_high = high_q;

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moves_q         <= '0;
      flips_q         <= '0;
      guards_q        <= '0;
      refused_group_q <= '0;
      high_refused_q  <= '0;
      high_group_q    <= '0;
    end else begin
      if (move_done && (moves_q != '1)) moves_q <= moves_q + 1'b1;
      if (bind_route_flip && (flips_q != '1)) flips_q <= flips_q + 1'b1;
      if (route_guard_valid && (guards_q != '1)) guards_q <= guards_q + 1'b1;
      if (bind_refuse_valid) refused_group_q <= bind_refuse_group;
      if (bind_high_refuse_valid && (high_refused_q != '1)) high_refused_q <= high_refused_q + 1'b1;
      if (bind_high_refuse_valid) high_group_q <= bind_refuse_group;
    end
  end

  always_comb begin
    mode_csr_irq                         = '0;
    mode_csr_irq[IRQ_CAUSE_MODE_MOVED]   = move_done || bind_route_flip;
    mode_csr_irq[IRQ_CAUSE_MODE_REFUSED] = bind_refuse_valid;
  end

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------

  always_comb begin
    mode_csr_reg = '0;
    unique case (csr_mode_reg.write_addr)
      WORD_STATUS, WORD_REFUSED, WORD_THRESHOLD, WORD_MOVES, WORD_MOVE_LAST, WORD_ENGINES,
          WORD_HELD: begin
        mode_csr_reg.write_hit = csr_mode_reg.write_valid;
      end
      default: begin
        mode_csr_reg.write_hit = 1'b0;
      end
    endcase
    unique case (csr_mode_reg.read_addr)
      WORD_STATUS: begin
        mode_csr_reg.read_hit         = 1'b1;
        mode_csr_reg.read_data[0]     = bind_group_waiting != '0;
        mode_csr_reg.read_data[1]     = move_busy;
        mode_csr_reg.read_data[2]     = bind_high_held;
        mode_csr_reg.read_data[15:8]  = move_group;
        mode_csr_reg.read_data[23:16] = refused_group_q;
        mode_csr_reg.read_data[31:24] = high_group_q;
      end
      WORD_REFUSED: begin
        mode_csr_reg.read_hit  = 1'b1;
        mode_csr_reg.read_data = {guards_q, bind_refused_count};
      end
      WORD_THRESHOLD: begin
        mode_csr_reg.read_hit         = 1'b1;
        mode_csr_reg.read_data[8:0]   = low_q;
        mode_csr_reg.read_data[24:16] = high_q;
      end
      WORD_MOVES: begin
        mode_csr_reg.read_hit  = 1'b1;
        mode_csr_reg.read_data = {flips_q, moves_q};
      end
      WORD_MOVE_LAST: begin
        mode_csr_reg.read_hit         = 1'b1;
        mode_csr_reg.read_data[15:0]  = move_last_cycles;
        mode_csr_reg.read_data[27:16] = 12'(move_last_children);
      end
      WORD_HELD: begin
        mode_csr_reg.read_hit        = 1'b1;
        mode_csr_reg.read_data[15:0] = high_refused_q;
      end
      WORD_ENGINES: begin
        mode_csr_reg.read_hit         = 1'b1;
        mode_csr_reg.read_data[7:0]   = 8'(bind_engine_bound);
        mode_csr_reg.read_data[15:8]  = 8'(heap_reconf_clearing);
        mode_csr_reg.read_data[23:16] = 8'(heap_quarantine);
      end
      default: begin
        mode_csr_reg.read_hit = 1'b0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Binding table
  // ---------------------------------------------------------------------------
  // One row per group, answered in the cycle after the request. Writes, rows
  // past the last group and the heap rows, which this build cannot read, end
  // with an error.

  logic [GROUP_INDEX_W-1:0] row_group;
  logic                     row_in_range;
  logic [             31:0] row_bits;

  assign row_group    = GROUP_INDEX_W'(csr_mode_ind.row);
  assign row_in_range = 32'(csr_mode_ind.row) < NUM_GROUPS;

  always_comb begin
    row_bits        = '0;
    row_bits[0]     = route_heap_mode[row_group];
    row_bits[3:1]   = route_heap_engine[row_group];
    row_bits[5:4]   = bind_group_mode[row_group];
    row_bits[6]     = bind_group_wants[row_group];
    row_bits[7]     = bind_group_waiting[row_group];
    row_bits[8]     = bind_group_guarded[row_group];
    row_bits[9]     = move_busy && (GROUP_INDEX_W'(move_group) == row_group);
    row_bits[21:10] = 12'(route_group_active[row_group]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_csr_ind_valid <= 1'b0;
      mode_csr_ind       <= '0;
    end else begin
      mode_csr_ind_valid <= csr_mode_ind_valid;
      if (csr_mode_ind_valid) begin
        mode_csr_ind.error <= (csr_mode_ind.table_id != TBL_HEAP_BIND) || csr_mode_ind.write ||
            !row_in_range;
        mode_csr_ind.data <= IND_DATA_W'(row_bits);
      end
    end
  end

  logic unused_request;
  assign unused_request = ^{csr_mode_ind.data, csr_mode_ind.row, csr_mode_reg.write_data,
                            csr_mode_reg.write_strb};

endmodule
