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
    // record presented to the checks, from the buffer or the input
    output logic                       record_valid,
    output group_head_t                record,
    // configuration banks of the records waiting in the buffer
    output logic         [        1:0] buffer_bank_busy,
    // table entry of the record's group, read by head_group
    output logic         [GROUP_W-1:0] head_group,
    input  group_state_t               head_state,
    input  logic                       head_update_pending,
    // finish of the locked group reached V, as of the last cycle
    input  logic                       head_finish_reached,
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
    // activation with its start, one cycle later
    output logic                       update_activate_s1,
    output logic         [GROUP_W-1:0] update_group_s1,
    output head_t                      update_head_s1,
    output logic         [STAMP_W-1:0] update_start_s1,
    output logic                       update_eligible_s1,
    // shaper profile of the record's group, with any record
    output logic                       update_valid_s1,
    output logic                       update_profiled_s1,
    // weight of the record's group and bank, ahead of the multiplier
    output logic                       update_valid_s2,
    output logic         [GROUP_W-1:0] update_group_s2,
    output logic                       update_bank_s2,
    output logic         [RECIP_W-1:0] update_recip_s2,
    // table write
    output logic                       update_valid_s4,
    output update_t                    update_s4,
    output logic         [STAMP_W-1:0] update_start_s4,
    output logic         [STAMP_W-1:0] update_finish_s4,
    // record refused or out of order
    output logic                       update_error_s0,
    output logic                       update_error_range_s0
);

  localparam int unsigned UPDATE_W = $bits(update_t);
  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned BUFFER_INDEX_W = $clog2(BUFFER_DEPTH);

  // ---------------------------------------------------------------------------
  // Input buffer
  // ---------------------------------------------------------------------------
  // The ready of the input comes from the buffer count alone, to keep the
  // record checks below off a path that starts in the group structure and
  // returns to it. An empty buffer passes the input straight through, and
  // two entries keep the input moving while a waiting record is taken.

  group_head_t [  BUFFER_DEPTH-1:0] buffer_q;
  logic        [BUFFER_COUNT_W-1:0] buffer_count_q;
  logic                             buffer_push;
  logic                             buffer_pop;
  logic                             buffer_empty;
  logic                             input_take;
  logic                             accept;
  logic        [BUFFER_INDEX_W-1:0] buffer_slot;

  assign buffer_empty         = buffer_count_q == '0;
  assign dwrr_port_head_ready = buffer_count_q < BUFFER_COUNT_W'(BUFFER_DEPTH);
  assign input_take           = dwrr_port_head_valid && dwrr_port_head_ready;

  assign record_valid         = !buffer_empty || dwrr_port_head_valid;
  assign record               = buffer_empty ? dwrr_port_head : buffer_q[0];

  assign buffer_pop           = !buffer_empty && accept;
  assign buffer_push          = input_take && !(buffer_empty && accept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_count_q <= '0;
    end else if (buffer_push || buffer_pop) begin
      buffer_count_q <= buffer_count_q + BUFFER_COUNT_W'(buffer_push) - BUFFER_COUNT_W'(buffer_pop);
    end
  end

  always_comb begin
    buffer_bank_busy = '0;
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      if (BUFFER_COUNT_W'(i) < buffer_count_q) buffer_bank_busy[buffer_q[i].cfg_bank] = 1'b1;
    end
  end

  assign buffer_slot = BUFFER_INDEX_W'(buffer_count_q - BUFFER_COUNT_W'(buffer_pop));

  always_ff @(posedge clk) begin
    if (buffer_pop) begin
      buffer_q[0] <= buffer_q[1];
    end
    if (buffer_push) begin
      buffer_q[buffer_slot] <= dwrr_port_head;
    end
  end

  // ---------------------------------------------------------------------------
  // Record checks
  // ---------------------------------------------------------------------------
  // Records of one group are taken one at a time. A second record for a group
  // whose update is still in the stamp pipeline waits, because it needs the
  // stamps that the first one writes.

  logic                   in_range;
  logic                   record_ready;
  logic                   apply;
  logic                   error;
  logic    [ STAMP_W-1:0] start_s0;
  logic                   valid_s1_q;
  update_t                update_s1_q;
  logic    [ STAMP_W-1:0] start_s1_q;
  logic    [ VTIME_W-1:0] last_finish_s1_q;
  logic    [ VTIME_W-1:0] vtime_s1_q;
  logic                   activate_s1;
  update_t                update_s1;
  logic    [ STAMP_W-1:0] start_s1;
  logic                   valid_s2_q;
  update_t                update_s2_q;
  logic    [ STAMP_W-1:0] start_s2_q;
  logic    [ RECIP_W-1:0] recip_s2_q;
  logic                   bank_s1_q;
  logic                   bank_s2_q;
  logic    [UPDATE_W-1:0] payload_s4;

  assign in_range     = 32'(record.group) < 32'(NUM_GROUPS);
  assign head_group   = in_range ? record.group : '0;

  assign record_ready = !in_range || !head_update_pending;
  assign accept       = record_valid && record_ready;

  // No compare follows the table lookup on the record input. The start of
  // an activation is formed in the next stage, and a SERVED record takes the
  // eligibility of its new start (the locked finish) from the comparator
  // trees, a cycle old. V only grows, so the flag can be late but never
  // wrong, and a late flag asks only for a jump that V has already made.
  always_comb begin
    apply    = in_range;
    error    = !in_range;
    start_s0 = head_state.start;
    unique case (record.kind)
      GROUP_EV_SERVED: begin
        start_s0 = head_state.finish;
        if (!head_state.locked) error = 1'b1;
      end
      GROUP_EV_ACTIVATE: begin
        if (head_state.backlogged || head_state.locked || !record.head.valid) begin
          error = 1'b1;
          apply = 1'b0;
        end
      end
      // A RESELECT record with no reselect out re-heads a backlogged group
      // whose structure changed its head or the head's tier (a re-key or a
      // return). It keeps the start. A re-head is taken in every state of the
      // group and goes down the stamp pipeline, and the table drops it if the
      // group is locked at the write, because the SERVED record of that loop
      // brings the head chosen after the change.
      GROUP_EV_RESELECT: begin
        if (head_state.reselect_pending) begin
          if (head_state.locked) begin
            error = 1'b1;
            apply = 1'b0;
          end
        end else if (!head_state.backlogged || !record.head.valid) begin
          error = 1'b1;
        end
      end
      default: begin
        error = 1'b1;
        apply = 1'b0;
      end
    endcase
  end

  assign update_start_s0          = accept && apply;
  assign update_head_start_s0     = start_s0;
  assign update_eligible_s0       = head_finish_reached;
  assign update_error_s0          = accept && error;
  assign update_error_range_s0    = !in_range;

  // The read does not wait for the record checks, to keep the table lookup
  // off this output. A read for a record that is not taken is not used.
  assign port_reconf_grpcfg_rd_en = record_valid;
  assign port_reconf_grpcfg_bank  = record.cfg_bank;
  assign port_reconf_grpcfg_group = head_group;

  // ---------------------------------------------------------------------------
  // Activation start and idle finish
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= accept && apply;
    end
  end

  // The data are taken with any record, to keep the checks off their enables
  always_ff @(posedge clk) begin
    if (record_valid) begin
      update_s1_q.kind        <= record.kind;
      update_s1_q.group       <= head_group;
      update_s1_q.head        <= record.head;
      update_s1_q.idle_finish <= '0;
      update_s1_q.bytes       <= '0;
      start_s1_q              <= start_s0;
      last_finish_s1_q        <= head_state.last_finish;
      vtime_s1_q              <= head_vtime;
      bank_s1_q               <= record.cfg_bank;
    end
  end

  assign activate_s1 = update_s1_q.kind == GROUP_EV_ACTIVATE;

  always_comb begin
    update_s1 = update_s1_q;
    update_s1.idle_finish = vtime_extend(start_s1_q, vtime_s1_q);
    update_s1.bytes = wire_bytes(update_s1_q.head.length);
    start_s1 = activate_s1 ? STAMP_W'(ext_activation_start(last_finish_s1_q, vtime_s1_q)) :
        start_s1_q;
  end

  assign update_activate_s1 = valid_s1_q && activate_s1;
  assign update_valid_s1    = valid_s1_q;
  assign update_group_s1    = update_s1_q.group;
  assign update_head_s1     = update_s1_q.head;
  assign update_start_s1    = start_s1;
  assign update_eligible_s1 = !ext_before(vtime_s1_q, last_finish_s1_q);
  assign update_profiled_s1 = reconf_port_grpcfg.shaper_profile != '0;

  // ---------------------------------------------------------------------------
  // Finish stamp
  // ---------------------------------------------------------------------------

  // The group row arrives late in the cycle, so its weight is registered
  // before the multiplier.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      update_s2_q <= update_s1;
      start_s2_q  <= start_s1;
      recip_s2_q  <= reconf_port_grpcfg.recip_weight;
      bank_s2_q   <= bank_s1_q;
    end
  end

  assign update_valid_s2 = valid_s2_q;
  assign update_group_s2 = update_s2_q.group;
  assign update_bank_s2  = bank_s2_q;
  assign update_recip_s2 = recip_s2_q;

  vhq_tstamp #(
      .START_W  (STAMP_W),
      .LANES    (1),
      .PAYLOAD_W(UPDATE_W)
  ) u_tstamp (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (valid_s2_q),
      .in_start   (start_s2_q),
      .in_length  (update_s2_q.head.length),
      .in_recip   (recip_s2_q),
      .in_payload (update_s2_q),
      .out_valid  (update_valid_s4),
      .out_start  (update_start_s4),
      .out_finish (update_finish_s4),
      .out_payload(payload_s4)
  );

  assign update_s4 = update_t'(payload_s4);

  logic unused_inputs;

  assign unused_inputs = ^{reconf_port_grpcfg.mode, reconf_port_grpcfg.heap, head_state.head,
                           head_state.lock_bank};

endmodule
