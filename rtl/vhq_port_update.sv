// =============================================================================
// vhq_port_update.sv
// Group records from the group structure
// =============================================================================

module vhq_port_update
  import vhq_pkg::*;
  import vhq_stamp_pkg::*;
  import vhq_port_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 256
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       dwrr_port_head_valid,
    output logic                       dwrr_port_head_ready,
    input  group_head_t                dwrr_port_head,
    // table entry of the record's group, read by head_group
    output logic         [GROUP_W-1:0] head_group,
    input  group_state_t               head_state,
    input  logic                       head_update_pending,
    input  logic         [VTIME_W-1:0] head_vtime,
    // configuration
    output logic                       port_reconf_grpcfg_rd_en,
    output logic                       port_reconf_grpcfg_bank,
    output logic         [GROUP_W-1:0] port_reconf_grpcfg_group,
    input  group_cfg_t                 reconf_port_grpcfg,
    // record taken into the pipeline
    output logic                       update_start_s0,
    output logic         [STAMP_W-1:0] update_head_start_s0,
    output logic                       update_eligible_s0,
    // table write
    output logic                       update_valid_s3,
    output update_t                    update_s3,
    output logic         [STAMP_W-1:0] update_start_s3,
    output logic         [STAMP_W-1:0] update_finish_s3,
    // record refused or out of order
    output logic                       update_error_s0,
    output logic                       update_error_range_s0
);

  localparam int unsigned UPDATE_W = $bits(update_t);

  // ---------------------------------------------------------------------------
  // Record checks and start stamp
  // ---------------------------------------------------------------------------
  // Records of one group are taken one at a time. A second record for a group
  // whose update is still in the stamp pipeline waits, because it needs the
  // stamps that the first one writes.

  group_head_t                record;
  logic                       in_range;
  logic                       accept;
  logic                       apply;
  logic                       error;
  update_t                    update_s0;
  logic        [ STAMP_W-1:0] start_s0;
  logic                       valid_s1_q;
  update_t                    update_s1_q;
  logic        [ STAMP_W-1:0] start_s1_q;
  logic        [UPDATE_W-1:0] payload_s3;

  assign record               = dwrr_port_head;
  assign in_range             = 32'(record.group) < 32'(NUM_GROUPS);
  assign head_group           = in_range ? record.group : '0;

  assign dwrr_port_head_ready = !in_range || !head_update_pending;
  assign accept               = dwrr_port_head_valid && dwrr_port_head_ready;

  always_comb begin
    apply                 = in_range;
    error                 = !in_range;
    update_s0             = '0;
    update_s0.kind        = record.kind;
    update_s0.group       = head_group;
    update_s0.head        = record.head;
    update_s0.idle_finish = vtime_extend(head_state.finish, head_vtime);
    start_s0              = head_state.start;
    unique case (record.kind)
      GROUP_EV_SERVED: begin
        start_s0 = head_state.finish;
        if (!head_state.locked) error = 1'b1;
      end
      GROUP_EV_ACTIVATE: begin
        start_s0 = STAMP_W'(ext_activation_start(head_state.last_finish, head_vtime));
        if (head_state.backlogged || head_state.locked || !record.head.valid) begin
          error = 1'b1;
          apply = 1'b0;
        end
      end
      GROUP_EV_RESELECT: begin
        if (!head_state.reselect_pending || head_state.locked) error = 1'b1;
        if (head_state.locked) apply = 1'b0;
      end
      default: begin
        error = 1'b1;
        apply = 1'b0;
      end
    endcase
  end

  assign update_start_s0 = accept && apply;
  assign update_head_start_s0 = start_s0;
  assign update_eligible_s0 = (record.kind == GROUP_EV_ACTIVATE) ? !ext_before(
      head_vtime, head_state.last_finish
  ) : stamp_not_after(
      head_state.finish, head_vtime[STAMP_W-1:0]
  );
  assign update_error_s0 = accept && error;
  assign update_error_range_s0 = !in_range;

  // The read does not wait for the record checks, to keep the table lookup
  // off this output. A read for a record that is not taken is not used.
  assign port_reconf_grpcfg_rd_en = dwrr_port_head_valid;
  assign port_reconf_grpcfg_bank = record.cfg_bank;
  assign port_reconf_grpcfg_group = head_group;

  // ---------------------------------------------------------------------------
  // Finish stamp
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q  <= 1'b0;
      update_s1_q <= '0;
      start_s1_q  <= '0;
    end else begin
      valid_s1_q <= accept && apply;
      if (accept && apply) begin
        update_s1_q <= update_s0;
        start_s1_q  <= start_s0;
      end
    end
  end

  vhq_tstamp #(
      .START_W  (STAMP_W),
      .LANES    (1),
      .PAYLOAD_W(UPDATE_W)
  ) u_tstamp (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (valid_s1_q),
      .in_start   (start_s1_q),
      .in_length  (update_s1_q.head.length),
      .in_recip   (reconf_port_grpcfg.recip_weight),
      .in_payload (update_s1_q),
      .out_valid  (update_valid_s3),
      .out_start  (update_start_s3),
      .out_finish (update_finish_s3),
      .out_payload(payload_s3)
  );

  assign update_s3 = update_t'(payload_s3);

  logic unused_inputs;

  assign unused_inputs = ^{reconf_port_grpcfg.mode, reconf_port_grpcfg.heap,
                           reconf_port_grpcfg.shaper_profile, head_state.head, head_state.lock_bank};

endmodule
