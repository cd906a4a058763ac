// =============================================================================
// vhq_csel_choose.sv
// Virtual time, head choice and deferral of stage 4
// =============================================================================

module vhq_csel_choose
  import vhq_pkg::*;
  import vhq_stamp_pkg::*;
  import vhq_csel_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16
) (
    // allowed classes per port
    input  logic       [   NUM_PORTS-1:0][CLASSES-1:0] port_csel_allowed,
    // stage 4 record and stamps
    input  logic                                       valid_s4,
    input  op_t                                        op_s4,
    input  sub_cfg_t                                   cfg_s4,
    input  class_row_t                                 row_s4,
    input  logic       [     CLASSES-1:0]              announced_old_s4,
    input  logic       [FAIR_CLASSES-1:0]              behind_s4,
    input  logic       [FAIR_CLASSES-1:0]              min_start_s4,
    input  logic       [FAIR_CLASSES-1:0]              unblocked_s4,
    input  ext_stamp_t [FAIR_CLASSES-1:0]              start_ext_s4,
    input  ext_stamp_t                                 advanced_s4,
    input  ext_stamp_t                                 sub_base_s4,
    input  ext_stamp_t [     CLASSES-1:0]              sub_finish_s4,
    // head choice
    output logic       [     CLASSES-1:0]              candidates_s4,
    output logic                                       choice_valid_s4,
    output logic       [     CLASS_W-1:0]              choice_cls_s4,
    // row update and outputs
    output class_row_t                                 row_new_s4,
    output sub_head_t                                  head_out_s4,
    output logic                                       emit_s4,
    output logic                                       send_s4,
    output logic                                       from_config_s4,
    output logic                                       append_s4,
    output logic       [      PORT_W-1:0]              config_port_s4,
    output logic                                       backlog_change_s4,
    output logic       [     GROUP_W-1:0]              group_s4
);

  localparam int unsigned PORT_SHIFT = $clog2(GROUPS_PER_PORT_MAX);

  logic       [FAIR_CLASSES-1:0]              fair_backlogged_s4;
  logic       [FAIR_CLASSES-1:0]              eligible_s4;
  logic                                       jump_s4;
  ext_stamp_t                                 min_start_ext_s4;
  ext_stamp_t                                 vtime_next_s4;
  logic       [      PORT_W-1:0]              port_s4;
  logic       [     CLASSES-1:0]              port_allowed_s4;
  logic       [     CLASSES-1:0]              reselect_mask_s4;
  logic                                       reselect_open_s4;
  logic       [     CLASSES-1:0]              choice_allowed_s4;
  logic                                       choice_fall_back_s4;
  logic       [FAIR_CLASSES-1:0][STAMP_W-1:0] choice_finish_s4;
  choice_t                                    choice_s4;
  head_t                                      choice_head_s4;
  logic                                       take_head_s4;
  logic                                       defer_s4;
  logic                                       return_s4;
  logic                                       unlist_s4;
  logic                                       present_s4;
  logic                                       unshaped_s4;

  // ---------------------------------------------------------------------------
  // Virtual time
  // ---------------------------------------------------------------------------

  // V' = max(V + L, smallest backlogged start). The jump is taken when no
  // backlogged class is behind V + L, which covers a lone activation above V.
  // Blocked classes take no part, so that they cannot hold V back.
  assign fair_backlogged_s4 = row_s4.announced[CLASSES-1:STRICT_CLASSES];
  assign eligible_s4        = fair_backlogged_s4 & (behind_s4 | min_start_s4);
  assign jump_s4            = |unblocked_s4 && !(|(unblocked_s4 & behind_s4));

  always_comb begin
    min_start_ext_s4 = '0;
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      if (min_start_s4[index]) begin
        min_start_ext_s4 |= start_ext_s4[index];
      end
    end
  end

  assign vtime_next_s4 = jump_s4 ? min_start_ext_s4 : advanced_s4;

  // ---------------------------------------------------------------------------
  // Allowed classes
  // ---------------------------------------------------------------------------

  // Deferral uses the configured port throughout, so the list that holds a
  // subscriber is always the one walked when its port gains a class.
  assign from_config_s4 = (op_s4.kind == OP_ACTIVATE) || (op_s4.kind == OP_RESTORE) ||
      (op_s4.kind == OP_RETURN);
  assign group_s4 = from_config_s4 ? cfg_s4.group : op_s4.decide.group;
  assign config_port_s4 = PORT_W'(cfg_s4.group >> PORT_SHIFT);
  assign port_s4 = (op_s4.kind == OP_SERVED) ? op_s4.decide.port : config_port_s4;

  always_comb begin
    port_allowed_s4 = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_s4 == PORT_W'(port)) begin
        port_allowed_s4 = port_csel_allowed[port];
      end
    end
  end

  // A reselect chooses among the classes of its mask that the port still
  // allows, or else among all that the port allows now, before it defers. A
  // class allowed after the port stage built the record is then not missed
  // by the restore walk, and a blocked class never takes part in the V jump
  // that decides eligibility. A class refused by the fit check in the
  // reselect's own group stays out of both.
  assign reselect_mask_s4 = op_s4.allowed & port_allowed_s4;
  assign reselect_open_s4 = |(row_s4.announced & reselect_mask_s4);
  assign choice_allowed_s4 = (op_s4.kind != OP_RESELECT) ? port_allowed_s4 :
      reselect_open_s4 ? reselect_mask_s4 : (port_allowed_s4 & ~op_s4.excluded);

  // A deferred subscriber returns only with an allowed class. One that
  // returns from the shaper's wheel is re-headed as an activation would be.
  assign choice_fall_back_s4 = (op_s4.kind == OP_SERVED) ||
      (((op_s4.kind == OP_ACTIVATE) || (op_s4.kind == OP_RETURN)) && !row_s4.deferred);

  // ---------------------------------------------------------------------------
  // Head choice
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      choice_finish_s4[index] = row_s4.fair[index].finish.value;
    end
  end

  assign choice_s4 = choose_class(
      row_s4.announced, choice_allowed_s4, choice_fall_back_s4, eligible_s4, choice_finish_s4
  );
  assign candidates_s4 = choice_s4.candidates;
  assign choice_valid_s4 = choice_s4.valid;
  assign choice_cls_s4 = choice_s4.cls;

  always_comb begin
    choice_head_s4.valid  = choice_valid_s4;
    choice_head_s4.sub    = op_s4.decide.sub;
    choice_head_s4.cls    = choice_cls_s4;
    choice_head_s4.length = row_s4.head_length[choice_cls_s4];
    choice_head_s4.tier   = TIER_COMMITTED;
  end

  // A served subscriber always takes the new choice. An activation keeps a
  // committed head. A reselect without an allowed class keeps the blocked
  // head and defers the subscriber, which an activation or a restore brings
  // back once one of its classes is allowed.
  //
  // A return always sends an entry, because the output stage applies it to
  // the subscriber's shaping state in order with the records ahead of it. It
  // is sent on only for a subscriber that holds a head and is not deferred.
  // An unshaped subscriber is re-headed from all its classes, since classes
  // announced while it waited took no part in the choice.
  assign present_s4  = row_s4.head.valid && !row_s4.deferred;
  assign unshaped_s4 = (op_s4.kind == OP_RETURN) && (op_s4.origin == ORIGIN_UNSHAPED);
  assign send_s4     = (op_s4.kind != OP_RETURN) || present_s4;

  always_comb begin
    take_head_s4 = 1'b0;
    emit_s4      = 1'b0;
    unique case (op_s4.kind)
      OP_SERVED: begin
        take_head_s4 = 1'b1;
        emit_s4      = 1'b1;
      end
      OP_ACTIVATE: begin
        take_head_s4 = row_s4.deferred ? choice_valid_s4 : !row_s4.head.valid;
        emit_s4      = (row_s4.deferred || !row_s4.head.valid) && choice_valid_s4;
      end
      OP_RESELECT: begin
        take_head_s4 = choice_valid_s4;
        emit_s4      = 1'b1;
      end
      OP_RESTORE: begin
        take_head_s4 = row_s4.deferred && choice_valid_s4;
        emit_s4      = row_s4.deferred && choice_valid_s4;
      end
      OP_RETURN: begin
        take_head_s4 = unshaped_s4 && present_s4 && choice_valid_s4;
        emit_s4      = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Deferral and row update
  // ---------------------------------------------------------------------------

  // A subscriber stays listed until a walk pops its entry, so it is never
  // appended twice. An entry whose subscriber has returned in the meantime is
  // dropped by the walk.
  assign defer_s4 = (op_s4.kind == OP_RESELECT) && !choice_valid_s4;
  assign return_s4 = from_config_s4 && row_s4.deferred && choice_valid_s4;
  assign append_s4 = (defer_s4 && !row_s4.listed) ||
      ((op_s4.kind == OP_RESTORE) && row_s4.deferred && !choice_valid_s4);
  assign unlist_s4 = (op_s4.kind == OP_RESTORE) && !append_s4;

  always_comb begin
    row_new_s4 = row_s4;
    if (op_s4.kind != OP_TABLE) begin
      row_new_s4.vtime = vtime_next_s4;
    end
    if (defer_s4) begin
      row_new_s4.deferred = 1'b1;
    end else if (return_s4) begin
      row_new_s4.deferred = 1'b0;
    end
    if (append_s4) begin
      row_new_s4.listed = 1'b1;
    end else if (unlist_s4) begin
      row_new_s4.listed = 1'b0;
    end
    if (take_head_s4) begin
      row_new_s4.head = choice_head_s4;
      if (choice_valid_s4) begin
        row_new_s4.sub.start  = sub_base_s4;
        row_new_s4.sub.finish = sub_finish_s4[choice_cls_s4];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head record and backlog change
  // ---------------------------------------------------------------------------

  always_comb begin
    head_out_s4.decide = op_s4.decide;
    head_out_s4.shaped = 1'b0;
    unique case (op_s4.kind)
      OP_ACTIVATE: head_out_s4.kind = SUB_EV_ACTIVATE;
      OP_RESTORE:  head_out_s4.kind = SUB_EV_ACTIVATE;
      OP_RESELECT: head_out_s4.kind = SUB_EV_RESELECT;
      OP_RETURN:   head_out_s4.kind = unshaped_s4 ? SUB_EV_ACTIVATE : SUB_EV_REKEY;
      default:     head_out_s4.kind = SUB_EV_SERVED;
    endcase
    if (from_config_s4) begin
      head_out_s4.decide.group = cfg_s4.group;
      head_out_s4.decide.port  = config_port_s4;
    end
    if ((op_s4.kind == OP_RESELECT) || (op_s4.kind == OP_RESTORE) || unshaped_s4) begin
      head_out_s4.decide.cls    = choice_head_s4.cls;
      head_out_s4.decide.length = choice_head_s4.length;
    end
    head_out_s4.head = choice_head_s4;

    // A re-key names the head that the group structure holds
    if (op_s4.kind == OP_RETURN) begin
      if (!unshaped_s4) begin
        head_out_s4.head          = row_s4.head;
        head_out_s4.decide.cls    = row_s4.head.cls;
        head_out_s4.decide.length = row_s4.head.length;
      end
      head_out_s4.head.valid = present_s4;
      head_out_s4.head.tier  = op_s4.decide.tier;
    end
    head_out_s4.stamps.start  = row_new_s4.sub.start.value;
    head_out_s4.stamps.finish = row_new_s4.sub.finish.value;
    head_out_s4.recip_weight  = cfg_s4.recip_weight;
    head_out_s4.quantum       = cfg_s4.quantum;
    head_out_s4.quantum_recip = cfg_s4.quantum_recip;
  end

  assign backlog_change_s4 = valid_s4 &&
      ((op_s4.kind == OP_SERVED) || (op_s4.kind == OP_ACTIVATE)) &&
      (announced_old_s4[op_s4.decide.cls] != row_s4.announced[op_s4.decide.cls]);

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------

  logic unused_fields;
  assign unused_fields = ^{op_s4, cfg_s4};

endmodule
