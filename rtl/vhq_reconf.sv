// =============================================================================
// vhq_reconf.sv
// Configuration banks, commit and bank copy
// =============================================================================

module vhq_reconf
  import vhq_pkg::*;
  import vhq_reconf_pkg::*;
#(
    parameter int unsigned NUM_SUBS        = 2048,
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16
) (
    input logic clk,
    input logic rst_n,
    output logic reconf_init_done,
    output logic active_bank,
    // subscriber table
    input logic csel_reconf_subcfg_rd_en,
    input logic csel_reconf_subcfg_bank,
    input logic [SUB_W-1:0] csel_reconf_subcfg_sub,
    output sub_cfg_t reconf_csel_subcfg,
    // subscriber table, active bank, for group migration
    input logic move_reconf_subcfg_rd_en = 1'b0,
    input logic move_reconf_subcfg_bank = 1'b0,
    input logic [SUB_W-1:0] move_reconf_subcfg_sub = '0,
    output logic reconf_move_subcfg_grant,
    output logic reconf_move_subcfg_valid,
    output sub_cfg_t reconf_move_subcfg,
    // group table
    input logic port_reconf_grpcfg_rd_en,
    input logic port_reconf_grpcfg_bank,
    input logic [GROUP_W-1:0] port_reconf_grpcfg_group,
    output group_cfg_t reconf_port_grpcfg,
    // group rows of the new active bank, as the commit copies them
    output logic reconf_bind_cfg_valid,
    output logic [GROUP_W-1:0] reconf_bind_cfg_group,
    output group_mode_e reconf_bind_cfg_mode,
    // class profiles and port configuration, both banks
    output class_profile_t [1:0][CLASS_PROFILES-1:0] reconf_class_profile,
    output port_cfg_t [1:0][NUM_PORTS-1:0] reconf_port_cfg,
    input logic [1:0] port_reconf_bank_busy,
    // subscriber rows of the new active bank, as the commit copies them
    output logic reconf_dwrr_subcfg_valid,
    output logic [SUB_W-1:0] reconf_dwrr_subcfg_sub,
    output sub_cfg_t reconf_dwrr_subcfg,
    input logic dwrr_reconf_refile_busy = 1'b0,
    // groups that held a subscriber the commit moved, to be refiled
    output logic reconf_rebuild_refile_valid,
    output logic [GROUP_W-1:0] reconf_rebuild_refile_group,
    input logic rebuild_reconf_refile_busy = 1'b0,
    // commit
    input logic csr_reconf_commit,
    output logic reconf_csr_commit_busy,
    output logic reconf_csr_commit_done,
    output logic reconf_csr_commit_refused,
    // indirect access (TBL_SUB_CFG to TBL_PORT_CFG_ACT)
    input logic csr_reconf_ind_valid,
    input ind_req_t csr_reconf_ind,
    output logic reconf_csr_ind_valid,
    output ind_rsp_t reconf_csr_ind,
    // errors
    output logic reconf_errlog_valid,
    output err_rec_t reconf_errlog_rec,
    output vhq_ram_pkg::scrub_report_t [3:0] reconf_integ_scrub
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT;
  localparam int unsigned SUB_ADDR_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned GROUP_ADDR_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned PROFILE_ROW_W = $clog2(CLASS_PROFILES);
  localparam int unsigned PORT_ROW_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned SUB_BITS = $bits(sub_cfg_t);
  localparam int unsigned GROUP_BITS = $bits(group_cfg_t);
  localparam int unsigned PROFILE_BITS = $bits(class_profile_t);
  localparam int unsigned PORT_BITS = $bits(port_cfg_t);
  localparam int unsigned ROW_BITS = PROFILE_BITS;
  localparam int unsigned TABLE_W = $bits(table_e);

  // Row bits carried by an indirect request
  typedef logic [ROW_BITS-1:0] row_bits_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  commit_state_e                                                           seq_state;
  logic                                                                    active_bank_q;
  logic                                                                    shadow_bank;
  logic                                                                    init_done;
  logic                                                                    commit_busy;

  // indirect request
  logic                                                                    ind_pending_q;
  logic                                                                    ind_issued_q;
  logic          [      TABLE_W-1:0]                                       ind_table_q;
  logic          [    IND_ROW_W-1:0]                                       ind_row_q;
  logic                                                                    ind_write_q;
  row_bits_t                                                               ind_data_q;
  kind_e                                                                   ind_kind;
  logic                                                                    ind_to_active;
  logic                                                                    ind_bank;
  logic                                                                    ind_in_range;
  logic                                                                    ind_reject;
  logic                                                                    ind_active;
  logic                                                                    ind_write_ok;
  logic                                                                    ind_respond;
  logic                                                                    ind_rsp_error;
  row_bits_t                                                               ind_rsp_data;

  // subscriber RAM
  logic                                                                    sub_ind_rd_en;
  logic                                                                    sub_ind_grant;
  logic                                                                    sub_ind_valid;
  logic          [     SUB_BITS-1:0]                                       sub_ind_data;
  logic                                                                    sub_ind_lost;
  logic                                                                    sub_seq_rd_en;
  logic                                                                    sub_seq_grant;
  logic                                                                    sub_seq_valid;
  logic          [   SUB_ADDR_W-1:0]                                       sub_seq_row;
  logic          [     SUB_BITS-1:0]                                       sub_seq_data;
  logic                                                                    sub_seq_lost;
  logic          [     SUB_BITS-1:0]                                       sub_seq_old_data;
  logic                                                                    sub_seq_old_lost;
  logic                                                                    sub_wr_en;
  logic          [   SUB_ADDR_W-1:0]                                       sub_wr_addr;
  logic          [     SUB_BITS-1:0]                                       sub_wr_data;
  logic          [     SUB_BITS-1:0]                                       sub_unit_data;
  logic          [     SUB_BITS-1:0]                                       sub_move_data;
  logic                                                                    sub_err_valid;
  logic                                                                    sub_err_lost;
  logic                                                                    sub_err_bank;
  logic          [   SUB_ADDR_W-1:0]                                       sub_err_row;
  logic                                                                    sub_init_done;

  // group RAM
  logic                                                                    group_ind_rd_en;
  logic                                                                    group_ind_grant;
  logic                                                                    group_ind_valid;
  logic          [   GROUP_BITS-1:0]                                       group_ind_data;
  logic                                                                    group_ind_lost;
  logic                                                                    group_seq_rd_en;
  logic                                                                    group_seq_grant;
  logic                                                                    group_seq_valid;
  logic          [ GROUP_ADDR_W-1:0]                                       group_seq_row;
  logic          [   GROUP_BITS-1:0]                                       group_seq_data;
  logic                                                                    group_seq_lost;
  logic                                                                    group_wr_en;
  logic          [ GROUP_ADDR_W-1:0]                                       group_wr_addr;
  logic          [   GROUP_BITS-1:0]                                       group_wr_data;
  logic          [   GROUP_BITS-1:0]                                       group_unit_data;
  logic                                                                    group_err_valid;
  logic                                                                    group_err_lost;
  logic                                                                    group_err_bank;
  logic          [ GROUP_ADDR_W-1:0]                                       group_err_row;
  logic                                                                    group_init_done;
  logic                                                                    group_aux_grant;
  logic                                                                    group_aux_valid;
  logic          [   GROUP_BITS-1:0]                                       group_aux_data;
  logic          [   GROUP_BITS-1:0]                                       group_seq_other_data;
  logic                                                                    group_seq_other_lost;

  // flop tables
  logic          [              1:0][CLASS_PROFILES-1:0][PROFILE_BITS-1:0] profile_data;
  logic          [              1:0][CLASS_PROFILES-1:0]                   profile_lost;
  logic                                                                    profile_wr_en;
  logic                                                                    profile_repair_valid;
  logic                                                                    profile_repair_bank;
  logic          [PROFILE_ROW_W-1:0]                                       profile_repair_row;
  logic          [              1:0][     NUM_PORTS-1:0][   PORT_BITS-1:0] port_data;
  logic          [              1:0][     NUM_PORTS-1:0]                   port_lost;
  logic                                                                    port_wr_en;
  logic                                                                    port_repair_valid;
  logic                                                                    port_repair_bank;
  logic          [   PORT_ROW_W-1:0]                                       port_repair_row;
  logic                                                                    copy_flops;

  // sequencer
  logic          [   SUB_ADDR_W-1:0]                                       seq_sub_row;
  logic          [ GROUP_ADDR_W-1:0]                                       seq_group_row;
  logic                                                                    seq_bank;
  logic                                                                    refuse;
  row_ref_t                                                                refuse_ref;

  // bad rows and lost flop rows
  logic          [        KINDS-1:0]                                       bad_valid_q;
  logic          [        KINDS-1:0][     IND_ROW_W-1:0]                   bad_row_q;
  logic                                                                    bad_any;
  row_ref_t                                                                bad_ref;
  logic                                                                    shadow_lost_any;
  row_ref_t                                                                shadow_lost_ref;
  logic                                                                    active_lost_any;
  row_ref_t                                                                active_lost_ref;

  assign init_done        = sub_init_done && group_init_done;
  assign reconf_init_done = init_done;
  assign shadow_bank      = !active_bank_q;
  assign active_bank      = active_bank_q;

  // ---------------------------------------------------------------------------
  // Subscriber and group RAMs
  // ---------------------------------------------------------------------------

  vhq_reconf_ram #(
      .DEPTH(NUM_SUBS),
      .WIDTH(SUB_BITS)
  ) u_sub_ram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (sub_init_done),
      .unit_rd_en          (csel_reconf_subcfg_rd_en && init_done),
      .unit_rd_bank        (csel_reconf_subcfg_bank),
      .unit_rd_addr        (SUB_ADDR_W'(csel_reconf_subcfg_sub)),
      .unit_rd_data        (sub_unit_data),
      .ind_rd_en           (sub_ind_rd_en),
      .ind_rd_bank         (ind_bank),
      .ind_rd_addr         (SUB_ADDR_W'(ind_row_q)),
      .ind_rd_grant        (sub_ind_grant),
      .ind_rd_valid        (sub_ind_valid),
      .ind_rd_data         (sub_ind_data),
      .ind_rd_uncorrectable(sub_ind_lost),
      .aux_rd_en           (move_reconf_subcfg_rd_en && init_done),
      .aux_rd_bank         (move_reconf_subcfg_bank),
      .aux_rd_addr         (SUB_ADDR_W'(move_reconf_subcfg_sub)),
      .aux_rd_grant        (reconf_move_subcfg_grant),
      .aux_rd_valid        (reconf_move_subcfg_valid),
      .aux_rd_data         (sub_move_data),
      .seq_rd_en           (sub_seq_rd_en),
      .seq_rd_bank         (seq_bank),
      .seq_rd_addr         (seq_sub_row),
      .seq_rd_grant        (sub_seq_grant),
      .seq_rd_valid        (sub_seq_valid),
      .seq_rd_row          (sub_seq_row),
      .seq_rd_data         (sub_seq_data),
      .seq_rd_uncorrectable(sub_seq_lost),
      .seq_rd_pair         (seq_state == ST_COPY),
      .seq_rd_other_data   (sub_seq_old_data),
      .seq_rd_other_uncorrectable(sub_seq_old_lost),
      .wr_en               (sub_wr_en),
      .wr_bank             (shadow_bank),
      .wr_addr             (sub_wr_addr),
      .wr_data             (sub_wr_data),
      .err_valid           (sub_err_valid),
      .err_uncorrectable   (sub_err_lost),
      .err_bank            (sub_err_bank),
      .err_row             (sub_err_row),
      .bank_scrub          (reconf_integ_scrub[1:0])
  );

  vhq_reconf_ram #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(GROUP_BITS)
  ) u_group_ram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (group_init_done),
      .unit_rd_en          (port_reconf_grpcfg_rd_en && init_done),
      .unit_rd_bank        (port_reconf_grpcfg_bank),
      .unit_rd_addr        (GROUP_ADDR_W'(port_reconf_grpcfg_group)),
      .unit_rd_data        (group_unit_data),
      .ind_rd_en           (group_ind_rd_en),
      .ind_rd_bank         (ind_bank),
      .ind_rd_addr         (GROUP_ADDR_W'(ind_row_q)),
      .ind_rd_grant        (group_ind_grant),
      .ind_rd_valid        (group_ind_valid),
      .ind_rd_data         (group_ind_data),
      .ind_rd_uncorrectable(group_ind_lost),
      .aux_rd_en           (1'b0),
      .aux_rd_bank         (1'b0),
      .aux_rd_addr         ('0),
      .aux_rd_grant        (group_aux_grant),
      .aux_rd_valid        (group_aux_valid),
      .aux_rd_data         (group_aux_data),
      .seq_rd_en           (group_seq_rd_en),
      .seq_rd_bank         (seq_bank),
      .seq_rd_addr         (seq_group_row),
      .seq_rd_grant        (group_seq_grant),
      .seq_rd_valid        (group_seq_valid),
      .seq_rd_row          (group_seq_row),
      .seq_rd_data         (group_seq_data),
      .seq_rd_uncorrectable(group_seq_lost),
      .seq_rd_pair         (1'b0),
      .seq_rd_other_data   (group_seq_other_data),
      .seq_rd_other_uncorrectable(group_seq_other_lost),
      .wr_en               (group_wr_en),
      .wr_bank             (shadow_bank),
      .wr_addr             (group_wr_addr),
      .wr_data             (group_wr_data),
      .err_valid           (group_err_valid),
      .err_uncorrectable   (group_err_lost),
      .err_bank            (group_err_bank),
      .err_row             (group_err_row),
      .bank_scrub          (reconf_integ_scrub[3:2])
  );

  // Reduced builds use only the low address bits
  logic unused_address_bits;
  assign unused_address_bits = ^{csel_reconf_subcfg_sub, port_reconf_grpcfg_group,
                                 move_reconf_subcfg_sub};

  // The group table has no migration reader and no paired read
  logic unused_group_aux;
  assign unused_group_aux   = ^{group_aux_grant, group_aux_valid, group_aux_data,
                                group_seq_other_data, group_seq_other_lost};

  assign reconf_csel_subcfg = sub_cfg_t'(sub_unit_data);
  assign reconf_port_grpcfg = group_cfg_t'(group_unit_data);
  assign reconf_move_subcfg = sub_cfg_t'(sub_move_data);

  // ---------------------------------------------------------------------------
  // Class profiles and port configuration
  // ---------------------------------------------------------------------------

  vhq_reconf_flops #(
      .ROWS (CLASS_PROFILES),
      .WIDTH(PROFILE_BITS)
  ) u_profile_flops (
      .clk          (clk),
      .rst_n        (rst_n),
      .row_data     (profile_data),
      .row_lost     (profile_lost),
      .wr_en        (profile_wr_en),
      .wr_bank      (shadow_bank),
      .wr_row       (PROFILE_ROW_W'(ind_row_q)),
      .wr_data      (ind_data_q[PROFILE_BITS-1:0]),
      .copy_en      (copy_flops),
      .copy_src_bank(active_bank_q),
      .repair_valid (profile_repair_valid),
      .repair_bank  (profile_repair_bank),
      .repair_row   (profile_repair_row)
  );

  vhq_reconf_flops #(
      .ROWS (NUM_PORTS),
      .WIDTH(PORT_BITS)
  ) u_port_flops (
      .clk          (clk),
      .rst_n        (rst_n),
      .row_data     (port_data),
      .row_lost     (port_lost),
      .wr_en        (port_wr_en),
      .wr_bank      (shadow_bank),
      .wr_row       (PORT_ROW_W'(ind_row_q)),
      .wr_data      (ind_data_q[PORT_BITS-1:0]),
      .copy_en      (copy_flops),
      .copy_src_bank(active_bank_q),
      .repair_valid (port_repair_valid),
      .repair_bank  (port_repair_bank),
      .repair_row   (port_repair_row)
  );

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < CLASS_PROFILES; row++) begin
        reconf_class_profile[bank][row] = class_profile_t'(profile_data[bank][row]);
      end
      for (int row = 0; row < NUM_PORTS; row++) begin
        reconf_port_cfg[bank][row] = port_cfg_t'(port_data[bank][row]);
      end
    end
  end

  // First lost flop row of each bank, profiles before ports
  always_comb begin
    shadow_lost_any = 1'b0;
    shadow_lost_ref = '{kind: KIND_PROFILE, row: '0};
    active_lost_any = 1'b0;
    active_lost_ref = '{kind: KIND_PROFILE, row: '0};
    for (int row = NUM_PORTS - 1; row >= 0; row--) begin
      if (port_lost[shadow_bank][row]) begin
        shadow_lost_any = 1'b1;
        shadow_lost_ref = '{kind: KIND_PORT, row: IND_ROW_W'(row)};
      end
      if (port_lost[active_bank_q][row]) begin
        active_lost_any = 1'b1;
        active_lost_ref = '{kind: KIND_PORT, row: IND_ROW_W'(row)};
      end
    end
    for (int row = CLASS_PROFILES - 1; row >= 0; row--) begin
      if (profile_lost[shadow_bank][row]) begin
        shadow_lost_any = 1'b1;
        shadow_lost_ref = '{kind: KIND_PROFILE, row: IND_ROW_W'(row)};
      end
      if (profile_lost[active_bank_q][row]) begin
        active_lost_any = 1'b1;
        active_lost_ref = '{kind: KIND_PROFILE, row: IND_ROW_W'(row)};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Indirect requests
  // ---------------------------------------------------------------------------

  assign ind_kind      = kind_e'(ind_table_q[1:0]);
  assign ind_to_active = ind_table_q[2];
  assign ind_bank      = ind_to_active ? active_bank_q : shadow_bank;
  assign ind_active    = ind_pending_q && !ind_issued_q;

  always_comb begin
    unique case (ind_kind)
      KIND_SUB:     ind_in_range = (ind_row_q < IND_ROW_W'(NUM_SUBS));
      KIND_GROUP:   ind_in_range = (ind_row_q < IND_ROW_W'(NUM_GROUPS));
      KIND_PROFILE: ind_in_range = (ind_row_q < IND_ROW_W'(CLASS_PROFILES));
      default:      ind_in_range = (ind_row_q < IND_ROW_W'(NUM_PORTS));
    endcase
  end

  // The register file holds shadow writes back during a commit, so a write
  // that still arrives then is refused.
  assign ind_reject = (ind_table_q > TABLE_W'(TBL_PORT_CFG_ACT)) || !ind_in_range ||
      !init_done || (ind_write_q && (ind_to_active || commit_busy));
  assign ind_write_ok = ind_active && !ind_reject && ind_write_q;

  assign sub_ind_rd_en = ind_active && !ind_reject && !ind_write_q && (ind_kind == KIND_SUB);
  assign group_ind_rd_en = ind_active && !ind_reject && !ind_write_q && (ind_kind == KIND_GROUP);
  assign profile_wr_en = ind_write_ok && (ind_kind == KIND_PROFILE);
  assign port_wr_en = ind_write_ok && (ind_kind == KIND_PORT);

  always_comb begin
    ind_respond   = 1'b0;
    ind_rsp_error = 1'b0;
    ind_rsp_data  = '0;
    if (sub_ind_valid) begin
      ind_respond   = 1'b1;
      ind_rsp_error = sub_ind_lost;
      ind_rsp_data  = ROW_BITS'(sub_ind_data);
    end else if (group_ind_valid) begin
      ind_respond   = 1'b1;
      ind_rsp_error = group_ind_lost;
      ind_rsp_data  = ROW_BITS'(group_ind_data);
    end else if (ind_active) begin
      if (ind_reject) begin
        ind_respond   = 1'b1;
        ind_rsp_error = 1'b1;
      end else if (ind_write_q) begin
        ind_respond = 1'b1;
      end else if (ind_kind == KIND_PROFILE) begin
        ind_respond   = 1'b1;
        ind_rsp_error = profile_lost[ind_bank][PROFILE_ROW_W'(ind_row_q)];
        ind_rsp_data  = ROW_BITS'(profile_data[ind_bank][PROFILE_ROW_W'(ind_row_q)]);
      end else if (ind_kind == KIND_PORT) begin
        // NUM_PORTS need not be a power of two
        ind_respond = 1'b1;
        for (int row = 0; row < NUM_PORTS; row++) begin
          if (ind_row_q == IND_ROW_W'(row)) begin
            ind_rsp_error = port_lost[ind_bank][row];
            ind_rsp_data  = ROW_BITS'(port_data[ind_bank][row]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_pending_q <= 1'b0;
      ind_issued_q  <= 1'b0;
      ind_table_q   <= '0;
      ind_row_q     <= '0;
      ind_write_q   <= 1'b0;
    end else begin
      if (csr_reconf_ind_valid) begin
        ind_pending_q <= 1'b1;
        ind_issued_q  <= 1'b0;
        ind_table_q   <= csr_reconf_ind.table_id;
        ind_row_q     <= csr_reconf_ind.row;
        ind_write_q   <= csr_reconf_ind.write;
      end else begin
        if (ind_respond) begin
          ind_pending_q <= 1'b0;
        end
        if (sub_ind_grant || group_ind_grant) begin
          ind_issued_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (csr_reconf_ind_valid) begin
      ind_data_q <= csr_reconf_ind.data[ROW_BITS-1:0];
    end
  end

  // Response
  logic      rsp_valid_q;
  logic      rsp_error_q;
  row_bits_t rsp_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_data_q  <= '0;
    end else begin
      rsp_valid_q <= ind_respond;
      if (ind_respond) begin
        rsp_error_q <= ind_rsp_error;
        rsp_data_q  <= ind_rsp_data;
      end
    end
  end

  assign reconf_csr_ind_valid = rsp_valid_q;
  assign reconf_csr_ind.error = rsp_error_q;
  assign reconf_csr_ind.data  = IND_DATA_W'(rsp_data_q);

  // ---------------------------------------------------------------------------
  // RAM writes
  // ---------------------------------------------------------------------------
  // Software writes and the bank copy both target the shadow bank. They never
  // meet, because software writes are held back for the whole commit.

  logic seq_copy_sub;
  logic seq_copy_group;

  assign seq_copy_sub = (seq_state == ST_COPY) && sub_seq_valid && !sub_seq_lost;
  assign seq_copy_group = (seq_state == ST_COPY) && group_seq_valid && !group_seq_lost;

  assign sub_wr_en = (ind_write_ok && (ind_kind == KIND_SUB)) || seq_copy_sub;
  assign sub_wr_addr = seq_copy_sub ? sub_seq_row : SUB_ADDR_W'(ind_row_q);
  assign sub_wr_data = seq_copy_sub ? sub_seq_data : ind_data_q[SUB_BITS-1:0];

  assign group_wr_en = (ind_write_ok && (ind_kind == KIND_GROUP)) || seq_copy_group;

  // The mode is the top bit of a group row
  assign reconf_dwrr_subcfg_valid = seq_copy_sub;
  assign reconf_dwrr_subcfg_sub = SUB_W'(sub_seq_row);
  assign reconf_dwrr_subcfg = sub_cfg_t'(sub_seq_data);
  assign reconf_bind_cfg_valid = seq_copy_group;
  assign reconf_bind_cfg_group = GROUP_W'(group_seq_row);
  assign reconf_bind_cfg_mode = group_mode_e'(group_seq_data[GROUP_BITS-1-:$bits(group_mode_e)]);
  assign group_wr_addr = seq_copy_group ? group_seq_row : GROUP_ADDR_W'(ind_row_q);
  assign group_wr_data = seq_copy_group ? group_seq_data : ind_data_q[GROUP_BITS-1:0];

  // ---------------------------------------------------------------------------
  // Moved subscribers
  // ---------------------------------------------------------------------------
  // The copy reads each subscriber row of the old bank beside the new one,
  // before it overwrites it. A subscriber whose group changed may be filed in
  // its old group, which is therefore refiled. A lost old row names no group
  // and asks for nothing.

  sub_cfg_t sub_seq_new_row;
  sub_cfg_t sub_seq_old_row;

  assign sub_seq_new_row = sub_cfg_t'(sub_seq_data);
  assign sub_seq_old_row = sub_cfg_t'(sub_seq_old_data);

  // Only the group fields are compared
  logic unused_seq_rows;
  assign unused_seq_rows = ^{sub_seq_new_row, sub_seq_old_row};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reconf_rebuild_refile_valid <= 1'b0;
      reconf_rebuild_refile_group <= '0;
    end else begin
      reconf_rebuild_refile_valid <= seq_copy_sub && !sub_seq_old_lost &&
          (sub_seq_old_row.group != sub_seq_new_row.group);
      reconf_rebuild_refile_group <= sub_seq_old_row.group;
    end
  end

  // ---------------------------------------------------------------------------
  // Bad rows
  // ---------------------------------------------------------------------------
  // A shadow row whose content cannot be trusted refuses every commit until
  // software writes it. One row is remembered per table.

  logic [KINDS-1:0]                bad_set;
  logic [KINDS-1:0][IND_ROW_W-1:0] bad_set_row;
  logic [KINDS-1:0]                bad_clear;

  always_comb begin
    bad_set     = '0;
    bad_set_row = '0;

    // Shadow rows that a read found unreadable
    if (sub_ind_valid && sub_ind_lost && !ind_to_active) begin
      bad_set[KIND_SUB]     = 1'b1;
      bad_set_row[KIND_SUB] = ind_row_q;
    end
    if (group_ind_valid && group_ind_lost && !ind_to_active) begin
      bad_set[KIND_GROUP]     = 1'b1;
      bad_set_row[KIND_GROUP] = ind_row_q;
    end

    // Active rows that the copy could not carry over
    if ((seq_state == ST_COPY) && sub_seq_valid && sub_seq_lost) begin
      bad_set[KIND_SUB]     = 1'b1;
      bad_set_row[KIND_SUB] = IND_ROW_W'(sub_seq_row);
    end
    if ((seq_state == ST_COPY) && group_seq_valid && group_seq_lost) begin
      bad_set[KIND_GROUP]     = 1'b1;
      bad_set_row[KIND_GROUP] = IND_ROW_W'(group_seq_row);
    end
    if (copy_flops && active_lost_any) begin
      bad_set[active_lost_ref.kind]     = 1'b1;
      bad_set_row[active_lost_ref.kind] = active_lost_ref.row;
    end

    for (int kind = 0; kind < KINDS; kind++) begin
      bad_clear[kind] = ind_write_ok && (ind_kind == kind_e'(kind)) &&
          (ind_row_q == bad_row_q[kind]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_valid_q <= '0;
      bad_row_q   <= '0;
    end else begin
      for (int kind = 0; kind < KINDS; kind++) begin
        if (bad_set[kind] && !bad_valid_q[kind]) begin
          bad_valid_q[kind] <= 1'b1;
          bad_row_q[kind]   <= bad_set_row[kind];
        end else if (bad_clear[kind]) begin
          bad_valid_q[kind] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    bad_any = |bad_valid_q;
    bad_ref = '{kind: KIND_SUB, row: '0};
    for (int kind = KINDS - 1; kind >= 0; kind--) begin
      if (bad_valid_q[kind]) begin
        bad_ref = '{kind: kind_e'(kind), row: bad_row_q[kind]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit sequencer
  // ---------------------------------------------------------------------------

  vhq_reconf_seq #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_seq (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .init_done                (init_done),
      .csr_reconf_commit        (csr_reconf_commit),
      .dwrr_reconf_refile_busy  (dwrr_reconf_refile_busy),
      .refile_busy              (reconf_rebuild_refile_valid || rebuild_reconf_refile_busy),
      .port_reconf_bank_busy    (port_reconf_bank_busy),
      .bad_any                  (bad_any),
      .bad_ref                  (bad_ref),
      .shadow_lost_any          (shadow_lost_any),
      .shadow_lost_ref          (shadow_lost_ref),
      .sub_seq_grant            (sub_seq_grant),
      .sub_seq_valid            (sub_seq_valid),
      .sub_seq_lost             (sub_seq_lost),
      .sub_seq_row              (sub_seq_row),
      .group_seq_grant          (group_seq_grant),
      .group_seq_valid          (group_seq_valid),
      .group_seq_lost           (group_seq_lost),
      .group_seq_row            (group_seq_row),
      .seq_state                (seq_state),
      .active_bank              (active_bank_q),
      .seq_bank                 (seq_bank),
      .sub_seq_rd_en            (sub_seq_rd_en),
      .seq_sub_row              (seq_sub_row),
      .group_seq_rd_en          (group_seq_rd_en),
      .seq_group_row            (seq_group_row),
      .copy_flops               (copy_flops),
      .refuse                   (refuse),
      .refuse_ref               (refuse_ref),
      .reconf_csr_commit_busy   (commit_busy),
      .reconf_csr_commit_done   (reconf_csr_commit_done),
      .reconf_csr_commit_refused(reconf_csr_commit_refused)
  );

  assign reconf_csr_commit_busy = commit_busy;

  // ---------------------------------------------------------------------------
  // Error records
  // ---------------------------------------------------------------------------
  // One record per cycle. A refusal goes first, then RAM read errors, then
  // rows lost by the flop copy, then flop repairs.

  logic     record_valid;
  err_rec_t record;
  logic     record_valid_q;
  err_rec_t record_q;

  function automatic err_rec_t make_record(input err_cause_e cause, input logic bank,
                                           input kind_e kind, input logic [QUEUE_W-1:0] row);
    err_rec_t rec;
    rec.cause  = cause;
    rec.source = SRC_RECONF;
    rec.ram    = {1'b0, bank, kind};
    rec.index  = row;
    return rec;
  endfunction

  always_comb begin
    record_valid = 1'b1;
    if (refuse) begin
      record =
          make_record(ERR_CFG_SHADOW_BAD, shadow_bank, refuse_ref.kind, QUEUE_W'(refuse_ref.row));
    end else if (sub_err_valid) begin
      record = make_record(
        sub_err_lost ? ERR_RAM_UNCORRECTED : ERR_RAM_CORRECTED,
        sub_err_bank,
        KIND_SUB,
        QUEUE_W'(sub_err_row)
      );
    end else if (group_err_valid) begin
      record = make_record(
        group_err_lost ? ERR_RAM_UNCORRECTED : ERR_RAM_CORRECTED,
        group_err_bank,
        KIND_GROUP,
        QUEUE_W'(group_err_row)
      );
    end else if (copy_flops && active_lost_any) begin
      record = make_record(ERR_RAM_UNCORRECTED, active_bank_q, active_lost_ref.kind,
                           QUEUE_W'(active_lost_ref.row));
    end else if (profile_repair_valid) begin
      record = make_record(ERR_RAM_CORRECTED, profile_repair_bank, KIND_PROFILE,
                           QUEUE_W'(profile_repair_row));
    end else begin
      record_valid = port_repair_valid;
      record =
          make_record(ERR_RAM_CORRECTED, port_repair_bank, KIND_PORT, QUEUE_W'(port_repair_row));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
      record_q       <= '0;
    end else begin
      record_valid_q <= record_valid;
      if (record_valid) begin
        record_q <= record;
      end
    end
  end

  assign reconf_errlog_valid = record_valid_q;
  assign reconf_errlog_rec   = record_q;

endmodule
