// =============================================================================
// vhq_reconf_seq.sv
// Commit check, bank swap and bank copy sequencer
// =============================================================================

module vhq_reconf_seq
  import vhq_pkg::*;
  import vhq_reconf_pkg::*;
#(
    parameter  int unsigned NUM_SUBS     = 2048,
    parameter  int unsigned NUM_GROUPS   = 256,
    localparam int unsigned SUB_ADDR_W   = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1,
    localparam int unsigned GROUP_ADDR_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             init_done,
    input  logic                             csr_reconf_commit,
    input  logic          [             1:0] port_reconf_bank_busy,
    input  logic                             dwrr_reconf_refile_busy,
    input  logic                             refile_busy,
    // rows known to be bad before the check
    input  logic                             bad_any,
    input  row_ref_t                         bad_ref,
    input  logic                             shadow_lost_any,
    input  row_ref_t                         shadow_lost_ref,
    // sequencer reads of the RAM tables
    input  logic                             sub_seq_grant,
    input  logic                             sub_seq_valid,
    input  logic                             sub_seq_lost,
    input  logic          [  SUB_ADDR_W-1:0] sub_seq_row,
    input  logic                             group_seq_grant,
    input  logic                             group_seq_valid,
    input  logic                             group_seq_lost,
    input  logic          [GROUP_ADDR_W-1:0] group_seq_row,
    output logic                             sub_seq_rd_en,
    output logic          [  SUB_ADDR_W-1:0] seq_sub_row,
    output logic                             group_seq_rd_en,
    output logic          [GROUP_ADDR_W-1:0] seq_group_row,
    output logic                             seq_bank,
    // state
    output commit_state_e                    seq_state,
    output logic                             active_bank,
    output logic                             copy_flops,
    output logic                             refuse,
    output row_ref_t                         refuse_ref,
    output logic                             reconf_csr_commit_busy,
    output logic                             reconf_csr_commit_done,
    output logic                             reconf_csr_commit_refused
);

  localparam int unsigned SETTLE_CYCLES = 2;

  commit_state_e                    state_q;
  logic                             active_bank_q;
  logic                             shadow_bank;
  logic          [  SUB_ADDR_W-1:0] sub_row_q;
  logic          [GROUP_ADDR_W-1:0] group_row_q;
  logic                             sub_all_q;
  logic                             group_all_q;
  logic          [             1:0] settle_q;
  logic                             reading;
  logic                             quiet;
  logic                             check_lost;
  row_ref_t                         check_ref;
  logic                             commit_done;
  logic                             copied_q;

  assign shadow_bank     = !active_bank_q;

  // ---------------------------------------------------------------------------
  // Row passes
  // ---------------------------------------------------------------------------
  // CHECK reads every shadow row and refuses on the first one that neither
  // copy can supply. The banks then swap, and once the old bank has no
  // operation left, COPY brings the new shadow up to the new active bank.

  assign reading         = (state_q == ST_CHECK) || ((state_q == ST_COPY) && !copied_q);
  assign seq_bank        = (state_q == ST_CHECK) ? shadow_bank : active_bank_q;
  assign sub_seq_rd_en   = reading && !sub_all_q;
  assign group_seq_rd_en = reading && !group_all_q;
  assign seq_sub_row     = sub_row_q;
  assign seq_group_row   = group_row_q;
  assign quiet           = sub_all_q && group_all_q && !sub_seq_valid && !group_seq_valid;

  always_comb begin
    check_lost = 1'b0;
    check_ref  = '{kind: KIND_SUB, row: IND_ROW_W'(sub_seq_row)};
    if (state_q == ST_CHECK) begin
      if (sub_seq_valid && sub_seq_lost) begin
        check_lost = 1'b1;
      end else if (group_seq_valid && group_seq_lost) begin
        check_lost = 1'b1;
        check_ref  = '{kind: KIND_GROUP, row: IND_ROW_W'(group_seq_row)};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_row_q   <= '0;
      group_row_q <= '0;
      sub_all_q   <= 1'b0;
      group_all_q <= 1'b0;
    end else if (!reading || quiet) begin
      sub_row_q   <= '0;
      group_row_q <= '0;
      sub_all_q   <= 1'b0;
      group_all_q <= 1'b0;
    end else begin
      if (sub_seq_grant) begin
        sub_row_q <= sub_row_q + 1'b1;
        if (sub_row_q == SUB_ADDR_W'(NUM_SUBS - 1)) begin
          sub_all_q <= 1'b1;
        end
      end
      if (group_seq_grant) begin
        group_row_q <= group_row_q + 1'b1;
        if (group_row_q == GROUP_ADDR_W'(NUM_GROUPS - 1)) begin
          group_all_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit states
  // ---------------------------------------------------------------------------
  // SETTLE gives an operation that captured the old bank in the swap cycle
  // time to show on port_reconf_bank_busy before DRAIN samples it.

  always_comb begin
    refuse      = 1'b0;
    refuse_ref  = bad_ref;
    commit_done = 1'b0;
    copy_flops  = 1'b0;
    unique case (state_q)
      ST_IDLE: begin
        if (csr_reconf_commit && init_done) begin
          if (bad_any) begin
            refuse = 1'b1;
          end else if (shadow_lost_any) begin
            refuse     = 1'b1;
            refuse_ref = shadow_lost_ref;
          end
        end
      end
      ST_CHECK: begin
        if (check_lost) begin
          refuse     = 1'b1;
          refuse_ref = check_ref;
        end else if (quiet && shadow_lost_any) begin
          refuse     = 1'b1;
          refuse_ref = shadow_lost_ref;
        end
      end
      ST_DRAIN: copy_flops = !port_reconf_bank_busy[shadow_bank];
      ST_COPY:
      commit_done = (quiet || copied_q) && !dwrr_reconf_refile_busy && !refile_busy;
      default:  ;
    endcase
  end

  // The copy ends once, and the commit then waits for the DWRR engine to
  // refile the groups whose quanta it changed, and for the groups that held
  // a moved subscriber to be refiled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copied_q <= 1'b0;
    end else if (state_q != ST_COPY) begin
      copied_q <= 1'b0;
    end else if (quiet) begin
      copied_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      active_bank_q <= 1'b0;
      settle_q      <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (csr_reconf_commit && init_done && !refuse) begin
            state_q <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          if (refuse) begin
            state_q <= ST_IDLE;
          end else if (quiet) begin
            state_q       <= ST_SETTLE;
            active_bank_q <= shadow_bank;
          end
        end
        ST_SETTLE: begin
          if (settle_q == 2'(SETTLE_CYCLES - 1)) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (copy_flops) begin
            state_q <= ST_COPY;
          end
        end
        ST_COPY: begin
          if (commit_done) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase

      if (state_q == ST_SETTLE) begin
        settle_q <= settle_q + 1'b1;
      end else begin
        settle_q <= '0;
      end
    end
  end

  assign seq_state              = state_q;
  assign active_bank            = active_bank_q;
  assign reconf_csr_commit_busy = (state_q != ST_IDLE);

  // ---------------------------------------------------------------------------
  // Commit results
  // ---------------------------------------------------------------------------

  logic done_q;
  logic refused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q    <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      done_q    <= commit_done;
      refused_q <= refuse;
    end
  end

  assign reconf_csr_commit_done    = done_q;
  assign reconf_csr_commit_refused = refused_q;

endmodule
