// =============================================================================
// vhq_stats_regs.sv
// Statistics words of the unit register window
// =============================================================================

module vhq_stats_regs
  import vhq_pkg::*;
#(
    parameter int unsigned QUEUES = 16384
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  unit_reg_req_t        csr_stats_reg,
    output unit_reg_rsp_t        stats_csr_reg,
    input  logic          [15:0] cleared_count,
    output logic                 count_enable,
    output logic                 clear_on_read
);

  localparam logic [UNIT_REG_W-1:0] WORD_CTRL = UREG_STATS_BASE + 7'd0;
  localparam logic [UNIT_REG_W-1:0] WORD_CLEARED = UREG_STATS_BASE + 7'd1;
  localparam logic [UNIT_REG_W-1:0] WORD_QUEUES = UREG_STATS_BASE + 7'd2;

  localparam int unsigned CTRL_COUNT_ENABLE = 0;
  localparam int unsigned CTRL_CLEAR_ON_READ = 1;

  logic count_enable_q;
  logic clear_on_read_q;
  logic ctrl_write;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  assign ctrl_write = csr_stats_reg.write_valid && (csr_stats_reg.write_addr == WORD_CTRL) &&
      csr_stats_reg.write_strb[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_enable_q  <= 1'b1;
      clear_on_read_q <= 1'b0;
    end else if (ctrl_write) begin
      count_enable_q  <= csr_stats_reg.write_data[CTRL_COUNT_ENABLE];
      clear_on_read_q <= csr_stats_reg.write_data[CTRL_CLEAR_ON_READ];
    end
  end

  assign count_enable  = count_enable_q;
  assign clear_on_read = clear_on_read_q;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------

  always_comb begin
    stats_csr_reg = '0;
    unique case (csr_stats_reg.write_addr)
      WORD_CTRL, WORD_CLEARED, WORD_QUEUES: begin
        stats_csr_reg.write_hit = csr_stats_reg.write_valid;
      end
      default: begin
        stats_csr_reg.write_hit = 1'b0;
      end
    endcase
    unique case (csr_stats_reg.read_addr)
      WORD_CTRL: begin
        stats_csr_reg.read_hit                      = 1'b1;
        stats_csr_reg.read_data[CTRL_COUNT_ENABLE]  = count_enable_q;
        stats_csr_reg.read_data[CTRL_CLEAR_ON_READ] = clear_on_read_q;
      end
      WORD_CLEARED: begin
        stats_csr_reg.read_hit  = 1'b1;
        stats_csr_reg.read_data = AXI_DATA_W'(cleared_count);
      end
      WORD_QUEUES: begin
        stats_csr_reg.read_hit  = 1'b1;
        stats_csr_reg.read_data = AXI_DATA_W'(QUEUES);
      end
      default: begin
        stats_csr_reg.read_hit = 1'b0;
      end
    endcase
  end

  logic unused_write;
  assign unused_write = ^{csr_stats_reg.write_data[AXI_DATA_W-1:2], csr_stats_reg.write_strb[3:1]};

endmodule
