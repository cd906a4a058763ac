// =============================================================================
// vhq_csel_stamp.sv
// Class stamping, virtual-time advance and candidate stamps
// =============================================================================

module vhq_csel_stamp
  import vhq_pkg::*;
  import vhq_stamp_pkg::*;
  import vhq_csel_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // stage 1 input
    input  logic                                                  valid_s1,
    input  op_t                                                   op_s1,
    input  class_row_t                                            row_s1,
    input  sub_cfg_t                                              cfg_s1,
    input  class_profile_t [             1:0][CLASS_PROFILES-1:0] reconf_class_profile,
    input  logic           [   NUM_PORTS-1:0][       CLASSES-1:0] port_csel_allowed,
    // stage 2 input
    input  logic                                                  valid_s2,
    input  op_t                                                   op_s2,
    input  class_row_t                                            row_s2,
    input  sub_cfg_t                                              cfg_s2,
    // stage 4 output
    output logic                                                  valid_s4,
    output op_t                                                   op_s4,
    output sub_cfg_t                                              cfg_s4,
    output class_row_t                                            row_s4,
    output logic           [     CLASSES-1:0]                     announced_old_s4,
    output logic           [FAIR_CLASSES-1:0]                     behind_s4,
    output logic           [FAIR_CLASSES-1:0]                     min_start_s4,
    output logic           [FAIR_CLASSES-1:0]                     unblocked_s4,
    output ext_stamp_t     [FAIR_CLASSES-1:0]                     start_ext_s4,
    output ext_stamp_t                                            advanced_s4,
    output ext_stamp_t                                            sub_base_s4,
    output ext_stamp_t     [     CLASSES-1:0]                     sub_finish_s4
);

  localparam int unsigned LANES = CLASSES + 1;
  localparam int unsigned CLASS_LANE = 0;

  typedef struct packed {
    op_t                op;
    sub_cfg_t           cfg;
    class_row_t         row;
    logic [CLASSES-1:0] announced_old;
    logic               stamped;
    logic [CLASS_W-1:0] stamped_index;
    ext_stamp_t         advanced;
  } carry_t;

  // ---------------------------------------------------------------------------
  // Stage 1: class reciprocal
  // ---------------------------------------------------------------------------

  // The class reciprocal is selected here to keep the profile mux out of the
  // multiply stage.
  class_profile_t               profile_s1;
  logic           [RECIP_W-1:0] class_recip_s1;
  logic           [RECIP_W-1:0] sub_recip_s1;

  always_comb begin
    profile_s1     = reconf_class_profile[op_s1.decide.cfg_bank][cfg_s1.class_profile];
    class_recip_s1 = '0;
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      if (op_s1.decide.cls == CLASS_W'(index + STRICT_CLASSES)) begin
        class_recip_s1 = profile_s1.recip_weight[index];
      end
    end
  end

  assign sub_recip_s1 = cfg_s1.recip_weight;

  // ---------------------------------------------------------------------------
  // Stage 1: lengths, V + L and lag of each class
  // ---------------------------------------------------------------------------

  // These need only the row and the record, and the row leaves the RAM early
  // in stage 1, so they are taken off the multiply and compare stages.
  logic       [     CLASSES-1:0][  LEN_W-1:0] head_length_s1;
  logic       [       LEN_W-1:0]              advance_length_s1;
  logic       [     CLASSES-1:0]              announced_s1;
  logic       [FAIR_CLASSES-1:0]              lagging_s1;
  logic       [FAIR_CLASSES-1:0][STAMP_W-1:0] restamp_delta_s1;
  logic       [     CLASSES-1:0][  LEN_W-1:0] head_length_s2;
  ext_stamp_t                                 advanced_s2;
  logic       [FAIR_CLASSES-1:0]              lagging_s2;
  logic       [FAIR_CLASSES-1:0][STAMP_W-1:0] restamp_delta_s2;
  logic       [       LANES-1:0][RECIP_W-1:0] lane_recip_s2;

  // Each subscriber lane keeps its own copy of the reciprocal, cleared when
  // its class has no head, so that no register drives all eight multipliers
  // and an idle lane does not toggle.
  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      announced_s1[cls] = op_s1.class_select[cls] ? op_s1.next_valid : row_s1.announced[cls];
    end
  end

  always_comb begin
    head_length_s1 = row_s1.head_length;
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (op_s1.class_select[cls] && op_s1.next_valid &&
          !((op_s1.kind == OP_ACTIVATE) && row_s1.announced[cls])) begin
        head_length_s1[cls] = op_s1.next_length;
      end
    end
  end

  assign advance_length_s1 = ((op_s1.kind == OP_SERVED) && is_fair(
      op_s1.decide.cls
  )) ? op_s1.decide.length : '0;

  always_comb begin
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      lagging_s1[index]       = stamp_before(row_s1.fair[index].start, row_s1.vtime.value);
      restamp_delta_s1[index] = row_s1.vtime.value - row_s1.fair[index].start;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      head_length_s2            <= head_length_s1;
      advanced_s2               <= ext_advance(row_s1.vtime, advance_length_s1);
      lagging_s2                <= lagging_s1;
      restamp_delta_s2          <= restamp_delta_s1;
      lane_recip_s2[CLASS_LANE] <= class_recip_s1;
      for (int cls = 0; cls < CLASSES; cls++) begin
        lane_recip_s2[cls+1] <= announced_s1[cls] ? sub_recip_s1 : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: allowed classes
  // ---------------------------------------------------------------------------

  // Allowed classes for the re-stamp of blocked classes, from the same port
  // as the head choice
  localparam int unsigned PORT_SHIFT = $clog2(GROUPS_PER_PORT_MAX);

  logic [ PORT_W-1:0] port_s2;
  logic [CLASSES-1:0] allowed_s2;

  assign port_s2 = (op_s2.kind == OP_SERVED) ? op_s2.decide.port :
      PORT_W'(cfg_s2.group >> PORT_SHIFT);

  always_comb begin
    allowed_s2 = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_s2 == PORT_W'(port)) begin
        allowed_s2 = port_csel_allowed[port];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: served or activated class
  // ---------------------------------------------------------------------------

  logic       [     CLASS_W-1:0] cls_s2;
  logic       [     CLASS_W-1:0] index_s2;
  logic                          fair_s2;
  ext_stamp_t                    class_finish_s2;
  class_row_t                    row_next_s2;
  logic                          stamped_s2;
  ext_stamp_t                    class_start_s2;
  carry_t                        carry_s2;
  logic       [FAIR_CLASSES-1:0] restamp_s2;
  logic       [     CLASSES-1:0] announced_next_s2;

  assign cls_s2   = op_s2.decide.cls;
  assign fair_s2  = is_fair(cls_s2);
  assign index_s2 = fair_s2 ? fair_index(cls_s2) : '0;

  always_comb begin
    class_finish_s2 = '0;
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      if (index_s2 == CLASS_W'(index)) begin
        class_finish_s2 = row_s2.fair[index].finish;
      end
    end
  end

  always_comb begin
    row_next_s2             = row_s2;
    row_next_s2.head_length = head_length_s2;
    stamped_s2              = 1'b0;
    class_start_s2          = class_finish_s2;

    // The head frame number moves on with every service of the class and is
    // set by the activation that announces it.
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (op_s2.class_select[cls]) begin
        row_next_s2.announced[cls] = op_s2.next_valid;
      end
      if (op_s2.class_select[cls] && (op_s2.kind == OP_SERVED)) begin
        row_next_s2.head_seq[cls] = row_s2.head_seq[cls] + 1'b1;
      end
      if (op_s2.class_select[cls] && (op_s2.kind == OP_ACTIVATE) && !row_s2.announced[cls]) begin
        row_next_s2.head_seq[cls] = op_s2.next_seq;
      end
    end

    unique case (op_s2.kind)
      OP_SERVED: begin
        stamped_s2 = fair_s2 && op_s2.next_valid;
      end

      // A repeated activation of an announced class changes nothing.
      OP_ACTIVATE: begin
        stamped_s2     = fair_s2 && !row_s2.announced[cls_s2];
        class_start_s2 = ext_activation_start(class_finish_s2, row_s2.vtime);
      end

      default: begin
      end
    endcase

    for (int index = 0; index < FAIR_CLASSES; index++) begin
      if (stamped_s2 && (index_s2 == CLASS_W'(index))) begin
        row_next_s2.fair[index].start = class_start_s2.value;
      end
      if (restamp_s2[index]) begin
        row_next_s2.fair[index].start = row_s2.vtime.value;
      end
    end
  end

  // A blocked class is kept at or ahead of V, so that it returns at
  // max(start, V) and its start never falls 2^31 behind while the other
  // classes are served. The finish moves by the same amount in stage 3.
  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      announced_next_s2[cls] = op_s2.class_select[cls] ? op_s2.next_valid : row_s2.announced[cls];
    end
  end

  always_comb begin
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      restamp_s2[index] = (op_s2.kind != OP_TABLE) &&
          announced_next_s2[index+STRICT_CLASSES] && !allowed_s2[index+STRICT_CLASSES] &&
          !(stamped_s2 && (index_s2 == CLASS_W'(index))) && lagging_s2[index];
    end
  end

  always_comb begin
    carry_s2.op            = op_s2;
    carry_s2.cfg           = cfg_s2;
    carry_s2.row           = row_next_s2;
    carry_s2.announced_old = row_s2.announced;
    carry_s2.stamped       = stamped_s2;
    carry_s2.stamped_index = index_s2;
    carry_s2.advanced      = advanced_s2;
  end

  // ---------------------------------------------------------------------------
  // Stages 2 and 3: class and subscriber multiplies
  // ---------------------------------------------------------------------------

  // Lane 0 stamps the class. Lanes 1 to 8 compute the subscriber finish for
  // every class that could become the head, so the choice needs no multiply.
  logic       [LANES-1:0][EXT_W-1:0] lane_start_s2;
  logic       [LANES-1:0][LEN_W-1:0] lane_length_s2;
  logic       [LANES-1:0][EXT_W-1:0] lane_start_s4;
  logic       [LANES-1:0][EXT_W-1:0] lane_finish_s4;
  ext_stamp_t                        sub_base_s2;
  carry_t                            carry_s4;

  // A reselected, restored or unshaped subscriber keeps the start of its
  // unserved head.
  assign sub_base_s2 = ((op_s2.kind == OP_RESELECT) || (op_s2.kind == OP_RESTORE) ||
      (op_s2.kind == OP_RETURN) || row_s2.deferred) ? row_s2.sub.start : row_s2.sub.finish;

  always_comb begin
    lane_start_s2[CLASS_LANE]  = class_start_s2;
    lane_length_s2[CLASS_LANE] = op_s2.next_length;
    for (int cls = 0; cls < CLASSES; cls++) begin
      lane_start_s2[cls+1]  = sub_base_s2;
      lane_length_s2[cls+1] = head_length_s2[cls];
    end
  end

  vhq_tstamp #(
      .START_W  (EXT_W),
      .LANES    (LANES),
      .PAYLOAD_W($bits(carry_t))
  ) u_tstamp (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (valid_s2),
      .in_start   (lane_start_s2),
      .in_length  (lane_length_s2),
      .in_recip   (lane_recip_s2),
      .in_payload (carry_s2),
      .out_valid  (valid_s4),
      .out_start  (lane_start_s4),
      .out_finish (lane_finish_s4),
      .out_payload(carry_s4)
  );

  // ---------------------------------------------------------------------------
  // Stage 3: start order and virtual-time tests
  // ---------------------------------------------------------------------------

  logic                                            valid_s3;
  logic       [FAIR_CLASSES-1:0][     STAMP_W-1:0] start_s3;
  logic       [FAIR_CLASSES-1:0]                   unblocked_s3;
  ext_stamp_t                                      vtime_s3;
  ext_stamp_t                                      advanced_s3;
  logic       [FAIR_CLASSES-1:0][FAIR_CLASSES-1:0] start_before_s3;
  logic       [FAIR_CLASSES-1:0]                   behind_s3;
  logic       [FAIR_CLASSES-1:0]                   min_start_s3;
  ext_stamp_t [FAIR_CLASSES-1:0]                   start_ext_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      vtime_s3 <= row_s2.vtime;
      advanced_s3 <= advanced_s2;
      unblocked_s3 <= announced_next_s2[CLASSES-1:STRICT_CLASSES] &
          allowed_s2[CLASSES-1:STRICT_CLASSES];
      for (int index = 0; index < FAIR_CLASSES; index++) begin
        start_s3[index] <= row_next_s2.fair[index].start;
      end
    end
  end

  // Finish of each re-stamped class
  logic       [FAIR_CLASSES-1:0] restamp_s3;
  ext_stamp_t [FAIR_CLASSES-1:0] restamp_finish_s3;
  logic       [FAIR_CLASSES-1:0] restamp_s4;
  ext_stamp_t [FAIR_CLASSES-1:0] restamp_finish_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restamp_s3 <= '0;
      restamp_s4 <= '0;
    end else begin
      restamp_s3 <= valid_s2 ? restamp_s2 : '0;
      restamp_s4 <= valid_s3 ? restamp_s3 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int index = 0; index < FAIR_CLASSES; index++) begin
        restamp_finish_s3[index] <= row_s2.fair[index].finish + EXT_W'(restamp_delta_s2[index]);
      end
    end
    if (valid_s3) begin
      restamp_finish_s4 <= restamp_finish_s3;
    end
  end

  logic [FAIR_CLASSES-1:0][FAIR_CLASSES-1:0] start_equal_s3;

  // Only pairs with the later index first are compared
  always_comb begin
    start_before_s3 = '0;
    start_equal_s3  = '0;
    for (int later = 1; later < FAIR_CLASSES; later++) begin
      for (int earlier = 0; earlier < later; earlier++) begin
        start_before_s3[later][earlier] = stamp_before(start_s3[later], start_s3[earlier]);
        start_equal_s3[later][earlier]  = (start_s3[later] == start_s3[earlier]);
      end
    end
  end

  // Every class tied on the smallest start is marked, because a jump of V
  // onto that start makes all of them eligible. Their extended starts are
  // equal, so the marks can be ORed into V in stage 4.

  always_comb begin
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      behind_s3[index]    = stamp_not_after(start_s3[index], advanced_s3.value);
      start_ext_s3[index] = ext_ahead_of(vtime_s3, start_s3[index]);
      min_start_s3[index] = unblocked_s3[index];
      for (int other = 0; other < FAIR_CLASSES; other++) begin
        if (other < index) begin
          min_start_s3[index] &= !unblocked_s3[other] || start_before_s3[index][other] ||
              start_equal_s3[index][other];
        end else if (other > index) begin
          min_start_s3[index] &= !unblocked_s3[other] || !start_before_s3[other][index];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      behind_s4    <= behind_s3;
      min_start_s4 <= min_start_s3;
      unblocked_s4 <= unblocked_s3;
      start_ext_s4 <= start_ext_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4 outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    op_s4            = carry_s4.op;
    cfg_s4           = carry_s4.cfg;
    row_s4           = carry_s4.row;
    announced_old_s4 = carry_s4.announced_old;
    advanced_s4      = carry_s4.advanced;
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      if (carry_s4.stamped && (carry_s4.stamped_index == CLASS_W'(index))) begin
        row_s4.fair[index].finish = lane_finish_s4[CLASS_LANE];
      end
      if (restamp_s4[index]) begin
        row_s4.fair[index].finish = restamp_finish_s4[index];
      end
    end
    sub_base_s4 = lane_start_s4[1];
    for (int cls = 0; cls < CLASSES; cls++) begin
      sub_finish_s4[cls] = lane_finish_s4[cls+1];
    end
  end

  // ---------------------------------------------------------------------------
  // Unused fields
  // ---------------------------------------------------------------------------

  logic unused_fields;
  assign unused_fields = ^{lane_start_s4, advanced_s3.epoch, op_s1, row_s1, cfg_s1};

endmodule
