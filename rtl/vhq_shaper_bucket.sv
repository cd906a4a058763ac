// =============================================================================
// vhq_shaper_bucket.sv
// Token bucket charge pipeline with forwarding
// =============================================================================

module vhq_shaper_bucket
  import vhq_pkg::*;
  import vhq_shaper_pkg::*;
#(
    parameter int unsigned NUM_SUBS   = 2048,
    parameter int unsigned NUM_GROUPS = 256
) (
    input logic clk,
    input logic rst_n,
    output logic bucket_init_done,
    // operations, at most one every two cycles
    input logic op_valid,
    input bucket_op_e op_kind,
    input logic op_has_sub,
    input logic op_has_group,
    input logic [SUB_W-1:0] op_sub,
    input logic [GROUP_W-1:0] op_group,
    input logic [PORT_W-1:0] op_port,
    input logic [LEN_W-1:0] op_length,
    input logic op_bank,
    input logic [NOW_W-1:0] op_now,
    input logic tod_step,
    input early_state_e op_early,
    input logic op_generation,
    // profile numbers, one cycle after the operation
    input logic [SHAPER_PROFILE_W-1:0] sub_profile,
    input logic [SHAPER_PROFILE_W-1:0] group_profile,
    input profile_rate_t [1:0][SHAPER_PROFILES-1:0] profile_rates,
    // answers and filings
    output logic answer_valid,
    output shaper_answer_t answer,
    output logic early_done_valid,
    output early_done_t early_done,
    output logic settle_valid,
    output logic [SUB_W-1:0] settle_sub,
    output logic settle_generation,
    input early_state_e settle_early,
    output logic sub_file_valid,
    output wheel_filing_t sub_file,
    output logic sub_file_now,
    output logic group_file_valid,
    output wheel_filing_t group_file,
    output logic file_stale,
    // state read back
    output logic read_valid,
    output sub_bucket_t read_sub_state,
    output logic [TAT_W-1:0] read_group_state,
    // RAM errors
    output logic [1:0] ram_corrected,
    output logic [1:0] ram_uncorrectable,
    output logic [SUB_W-1:0] ram_error_sub,
    output logic [GROUP_W-1:0] ram_error_group,
    output vhq_ram_pkg::scrub_report_t [1:0] bucket_scrub
);

  localparam int unsigned SUB_ADDR_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned GROUP_ADDR_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned STAGES = 13;
  localparam int unsigned FIRST_RESULT = 7;
  localparam int unsigned LAST_RESULT = 12;
  localparam int unsigned FORWARDS = LAST_RESULT - FIRST_RESULT + 1;
  localparam int unsigned SLICES = 4;
  localparam int unsigned SLICE_W = BYTE_TIME_W / SLICES;
  localparam int unsigned PART_W = LEN_W + SLICE_W;
  localparam int unsigned PAIR_W = LEN_W + 2 * SLICE_W;
  localparam int unsigned TAT_LO_W = TAT_W / 2;
  localparam int unsigned TAT_HI_W = TAT_W - TAT_LO_W;

  typedef struct packed {
    bucket_op_e         kind;
    logic               has_sub;
    logic               has_group;
    logic [SUB_W-1:0]   sub;
    logic [GROUP_W-1:0] group;
    logic [PORT_W-1:0]  port;
    logic [LEN_W-1:0]   length;
    logic               bank;
    logic [NOW_W-1:0]   now;
    early_state_e       early;
    logic               generation;
    logic               epoch;
  } stage_op_t;

  typedef struct packed {
    logic sub_shaped;
    logic group_shaped;
    logic committed_on;
    logic peak_on;
    logic group_on;
  } stage_flags_t;

  typedef struct packed {
    logic [TAT_W-1:0] committed;
    logic [TAT_W-1:0] peak;
    logic [TAT_W-1:0] group;
  } stage_tat_t;

  typedef struct packed {
    logic [NOW_W-1:0] committed;
    logic [NOW_W-1:0] peak;
    logic [NOW_W-1:0] group;
  } stage_time_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic          [              STAGES-1:1]                         valid_q;
  stage_op_t     [              STAGES-1:1]                         op_q;
  stage_op_t                                                        op_in;

  // stage 1
  sub_bucket_t                                                      sub_rd_data;
  logic          [               TAT_W-1:0]                         group_rd_data;
  logic                                                             sub_rd_corrected;
  logic                                                             sub_rd_uncorrectable;
  logic                                                             group_rd_corrected;
  logic                                                             group_rd_uncorrectable;
  logic                                                             sub_init_done;
  logic                                                             group_init_done;
  stage_tat_t                                                       ram_tat;

  // rows left behind by a step
  logic                                                             epoch_q;
  logic                                                             epoch_now;
  logic          [            NUM_SUBS-1:0]                         sub_stale_q;
  logic          [          NUM_GROUPS-1:0]                         group_stale_q;
  logic                                                             sub_write;
  logic                                                             group_write;
  logic                                                             sub_stale_s2;
  logic                                                             group_stale_s2;
  logic          [               TAT_W-1:0]                         now_tat_s2;

  // stages 2 to 6
  stage_tat_t                                                       tat_s2;
  stage_tat_t                                                       tat_s3;
  stage_tat_t                                                       tat_s4;
  stage_tat_t                                                       tat_s5;
  logic          [    SHAPER_PROFILE_W-1:0]                         sub_profile_s2;
  logic          [    SHAPER_PROFILE_W-1:0]                         group_profile_s2;
  profile_rate_t                                                    sub_rate;
  bucket_rate_t                                                     group_rate;
  bucket_rate_t  [                     2:0]                         rate_s3;
  (* keep *)
  logic          [                     2:0][SLICES-1:0][ LEN_W-1:0] length_s3;
  stage_flags_t                                                     flags_s3;
  stage_flags_t                                                     flags_s4;
  stage_flags_t                                                     flags_s5;
  stage_flags_t                                                     flags_s6;
  stage_flags_t                                                     flags_s7;
  logic          [                     2:0][SLICES-1:0][PART_W-1:0] part_s4;
  logic          [                     2:0][       1:0][PAIR_W-1:0] pair_s5;
  logic          [                     2:0][ NOW_W-1:0]             limit_s4;
  logic          [                     2:0][ NOW_W-1:0]             limit_s5;
  logic          [                     2:0][ NOW_W-1:0]             limit_s6;
  logic          [                     2:0][ NOW_W-1:0]             limit_s7;
  logic          [                     2:0][ TAU_W-1:0]             tau_s4;
  logic          [                     2:0][ TAU_W-1:0]             tau_s5;
  logic          [                     2:0][ TAU_W-1:0]             tau_s6;
  logic          [                     2:0][ TAU_W-1:0]             tau_s7;
  logic          [                     2:0][COST_W-1:0]             cost_s6;

  // forwarding
  stage_tat_t    [LAST_RESULT:FIRST_RESULT]                         result_q;
  logic          [            FORWARDS-1:0]                         sub_match;
  logic          [            FORWARDS-1:0]                         group_match;
  logic          [            FORWARDS-1:0]                         sub_pick_s5;
  logic          [            FORWARDS-1:0]                         group_pick_s5;
  stage_tat_t                                                       tat_forward;
  stage_tat_t                                                       tat_s6;
  logic          [                     2:0]                         at_or_after_now_s6;
  logic          [                     2:0]                         far_ahead_s6;
  logic          [                     2:0][ NOW_W-1:0]             lead;
  logic                                                             conforming_s6;
  stage_tat_t                                                       tat_new;
  logic          [               TAT_W-1:0]                         now_s6;
  logic          [                     2:0][ TAT_W-1:0]             tat_each_s6;
  logic          [                     2:0][ TAT_W-1:0]             sum_tat_s6;
  logic          [                     2:0][ TAT_W-1:0]             sum_now_s6;
  logic          [                     2:0][ TAT_W-1:0]             tat_next_s6;
  logic          [                     2:0]                         charge_s6;
  logic          [               TAT_W-1:0]                         now_tat;

  // stages 7 and 8
  logic          [                     2:0]                         left_s8;
  stage_time_t                                                      ready_s8;
  stage_flags_t                                                     flags_s8;
  logic                                                             unused_flags;
  shaper_tier_e                                                     tier_s8;
  logic                                                             return_committed_s8;
  logic                                                             later_s8;
  shaper_tier_e                                                     tier_used_s8;
  early_state_e                                                     settle_s8;
  logic                                                             file_peak_s8;
  logic                                                             file_committed_s8;

  // ---------------------------------------------------------------------------
  // Operation pipeline
  // ---------------------------------------------------------------------------

  assign op_in.kind       = op_kind;
  assign op_in.has_sub    = op_has_sub;
  assign op_in.has_group  = op_has_group;
  assign op_in.sub        = op_sub;
  assign op_in.group      = op_group;
  assign op_in.port       = op_port;
  assign op_in.length     = op_length;
  assign op_in.bank       = op_bank;
  assign op_in.now        = op_now;
  assign op_in.early      = op_early;
  assign op_in.generation = op_generation;
  assign op_in.epoch      = 1'b0;  // set in stage 2

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:1], op_valid};
    end
  end

  always_ff @(posedge clk) begin
    op_q[1].kind       <= op_in.kind;
    op_q[1].has_sub    <= op_in.has_sub && op_valid;
    op_q[1].has_group  <= op_in.has_group && op_valid;
    op_q[1].sub        <= op_in.sub;
    op_q[1].group      <= op_in.group;
    op_q[1].port       <= op_in.port;
    op_q[1].length     <= op_in.length;
    op_q[1].bank       <= op_in.bank;
    op_q[1].now        <= op_in.now;
    op_q[1].early      <= op_in.early;
    op_q[1].generation <= op_in.generation;
    op_q[1].epoch      <= op_in.epoch;
    for (int stage = 2; stage < STAGES; stage++) begin
      op_q[stage].kind       <= op_q[stage-1].kind;
      op_q[stage].has_sub    <= op_q[stage-1].has_sub;
      op_q[stage].has_group  <= op_q[stage-1].has_group;
      op_q[stage].sub        <= op_q[stage-1].sub;
      op_q[stage].group      <= op_q[stage-1].group;
      op_q[stage].port       <= op_q[stage-1].port;
      op_q[stage].length     <= op_q[stage-1].length;
      op_q[stage].bank       <= op_q[stage-1].bank;
      op_q[stage].now        <= op_q[stage-1].now;
      op_q[stage].early      <= op_q[stage-1].early;
      op_q[stage].generation <= op_q[stage-1].generation;
      op_q[stage].epoch      <= (stage == 3) ? epoch_now : op_q[stage-1].epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Bucket RAMs
  // ---------------------------------------------------------------------------

  vhq_ram_1r1w #(
      .DEPTH (NUM_SUBS),
      .WIDTH ($bits(sub_bucket_t)),
      .MIRROR(0),
      .SCRUB (1)
  ) u_sub_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (op_valid && op_has_sub),
      .rd_addr         (SUB_ADDR_W'(op_sub)),
      .rd_data         (sub_rd_data),
      .rd_corrected    (sub_rd_corrected),
      .rd_uncorrectable(sub_rd_uncorrectable),
      .wr_en           (sub_write),
      .wr_addr         (SUB_ADDR_W'(op_q[FIRST_RESULT].sub)),
      .wr_data         ({result_q[FIRST_RESULT].peak, result_q[FIRST_RESULT].committed}),
      .init_done       (sub_init_done),
      .scrub_report    (bucket_scrub[0])
  );

  vhq_ram_1r1w #(
      .DEPTH (NUM_GROUPS),
      .WIDTH (TAT_W),
      .MIRROR(0),
      .SCRUB (1)
  ) u_group_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (op_valid && op_has_group),
      .rd_addr         (GROUP_ADDR_W'(op_group)),
      .rd_data         (group_rd_data),
      .rd_corrected    (group_rd_corrected),
      .rd_uncorrectable(group_rd_uncorrectable),
      .wr_en           (group_write),
      .wr_addr         (GROUP_ADDR_W'(op_q[FIRST_RESULT].group)),
      .wr_data         (result_q[FIRST_RESULT].group),
      .init_done       (group_init_done),
      .scrub_report    (bucket_scrub[1])
  );

  assign bucket_init_done = sub_init_done && group_init_done;

  assign sub_write = valid_q[FIRST_RESULT] && op_q[FIRST_RESULT].has_sub &&
      (op_q[FIRST_RESULT].kind != OP_EARLY);
  assign group_write = valid_q[FIRST_RESULT] && op_q[FIRST_RESULT].has_group;

  // ---------------------------------------------------------------------------
  // Rows left behind by a step of the time of day
  // ---------------------------------------------------------------------------
  // A step pulse comes two cycles after tod_ns moved, so an operation takes
  // its epoch in stage 2, where the pulse already covers one that entered
  // with the new time. Every row is then marked stale, and a stale row is
  // read as a full bucket, because its time would compare wrongly with the
  // new one. A write clears the mark only for an operation of the current
  // epoch, and forwarding never crosses epochs.
  assign epoch_now = epoch_q ^ tod_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q       <= 1'b0;
      sub_stale_q   <= '0;
      group_stale_q <= '0;
    end else begin
      epoch_q <= epoch_now;
      if (tod_step) begin
        sub_stale_q   <= '1;
        group_stale_q <= '1;
      end else begin
        if (sub_write) begin
          sub_stale_q[SUB_ADDR_W'(op_q[FIRST_RESULT].sub)] <= op_q[FIRST_RESULT].epoch != epoch_q;
        end
        if (group_write) begin
          group_stale_q[GROUP_ADDR_W'(op_q[FIRST_RESULT].group)] <=
              op_q[FIRST_RESULT].epoch != epoch_q;
        end
      end
    end
  end

  assign sub_stale_s2      = tod_step || sub_stale_q[SUB_ADDR_W'(op_q[2].sub)];
  assign group_stale_s2    = tod_step || group_stale_q[GROUP_ADDR_W'(op_q[2].group)];
  assign now_tat_s2        = {op_q[2].now, BYTE_FRAC_W'(0)};

  assign ram_corrected     = {group_rd_corrected, sub_rd_corrected};
  assign ram_uncorrectable = {group_rd_uncorrectable, sub_rd_uncorrectable};
  assign ram_error_sub     = op_q[1].sub;
  assign ram_error_group   = op_q[1].group;

  // ---------------------------------------------------------------------------
  // Stage 1: bucket rows and profile numbers
  // ---------------------------------------------------------------------------

  // A row that cannot be read restarts as a full bucket.
  assign now_tat           = {op_q[1].now, BYTE_FRAC_W'(0)};

  always_comb begin
    ram_tat.committed = sub_rd_uncorrectable ? now_tat : sub_rd_data.committed;
    ram_tat.peak      = sub_rd_uncorrectable ? now_tat : sub_rd_data.peak;
    ram_tat.group     = group_rd_uncorrectable ? now_tat : group_rd_data;
  end

  always_ff @(posedge clk) begin
    tat_s2           <= ram_tat;
    sub_profile_s2   <= sub_profile;
    group_profile_s2 <= group_profile;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: profile rates
  // ---------------------------------------------------------------------------

  assign sub_rate   = profile_rates[op_q[2].bank][sub_profile_s2];
  assign group_rate = profile_rates[op_q[2].bank][group_profile_s2].peak;

  always_ff @(posedge clk) begin
    tat_s3.committed <= sub_stale_s2 ? now_tat_s2 : tat_s2.committed;
    tat_s3.peak <= sub_stale_s2 ? now_tat_s2 : tat_s2.peak;
    tat_s3.group <= group_stale_s2 ? now_tat_s2 : tat_s2.group;
    rate_s3[0] <= sub_rate.committed;
    rate_s3[1] <= sub_rate.peak;
    rate_s3[2] <= group_rate;
    flags_s3.sub_shaped   <= (sub_profile_s2 != '0) &&
        ((op_q[2].kind == OP_CHARGE) || (op_q[2].kind == OP_EARLY));
    flags_s3.group_shaped <= (group_profile_s2 != '0) && (op_q[2].kind == OP_CHARGE);
    flags_s3.committed_on <= (sub_rate.committed.byte_time != '0);
    flags_s3.peak_on <= (sub_rate.peak.byte_time != '0);
    flags_s3.group_on <= (group_rate.byte_time != '0);
  end

  // Every multiplier slice gets its own kept copy of the length, because a
  // single register would drive all twelve of them.
  always_ff @(posedge clk) begin
    for (int bucket = 0; bucket < 3; bucket++) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        length_s3[bucket][slice] <= op_q[2].length;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: partial products and token limits
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    tat_s4   <= tat_s3;
    flags_s4 <= flags_s3;
    for (int bucket = 0; bucket < 3; bucket++) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        part_s4[bucket][slice] <= PART_W'(length_s3[bucket][slice]) *
            PART_W'(rate_s3[bucket].byte_time[slice*SLICE_W+:SLICE_W]);
      end
      limit_s4[bucket] <= op_q[3].now + NOW_W'(rate_s3[bucket].tau);
      tau_s4[bucket]   <= rate_s3[bucket].tau;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: slice pairs and forwarding choice
  // ---------------------------------------------------------------------------

  // The op in stage 6 and the results in stages 7 to 11 move one stage on
  // before this op reads them, so the youngest match is chosen here. Early
  // answers charge nothing and are never written, so they are passed over.
  always_comb begin
    for (int slot = 0; slot < FORWARDS; slot++) begin
      sub_match[slot] = valid_q[FIRST_RESULT-1+slot] &&
          op_q[FIRST_RESULT-1+slot].has_sub && op_q[4].has_sub &&
          (op_q[FIRST_RESULT-1+slot].kind != OP_EARLY) &&
          (op_q[FIRST_RESULT-1+slot].epoch == op_q[4].epoch) &&
          (op_q[FIRST_RESULT-1+slot].sub == op_q[4].sub);
      group_match[slot] = valid_q[FIRST_RESULT-1+slot] &&
          op_q[FIRST_RESULT-1+slot].has_group && op_q[4].has_group &&
          (op_q[FIRST_RESULT-1+slot].epoch == op_q[4].epoch) &&
          (op_q[FIRST_RESULT-1+slot].group == op_q[4].group);
    end
  end

  always_ff @(posedge clk) begin
    tat_s5        <= tat_s4;
    flags_s5      <= flags_s4;
    limit_s5      <= limit_s4;
    tau_s5        <= tau_s4;
    sub_pick_s5   <= sub_match & (~sub_match + 1'b1);
    group_pick_s5 <= group_match & (~group_match + 1'b1);
    for (int bucket = 0; bucket < 3; bucket++) begin
      for (int pair = 0; pair < 2; pair++) begin
        pair_s5[bucket][pair] <= PAIR_W'(part_s4[bucket][2*pair]) +
            (PAIR_W'(part_s4[bucket][2*pair+1]) << SLICE_W);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: forwarded state, compares and costs
  // ---------------------------------------------------------------------------

  always_comb begin
    tat_forward = tat_s5;
    for (int slot = 0; slot < FORWARDS; slot++) begin
      if (sub_pick_s5[slot]) begin
        tat_forward.committed = result_q[FIRST_RESULT+slot].committed;
        tat_forward.peak      = result_q[FIRST_RESULT+slot].peak;
      end
      if (group_pick_s5[slot]) begin
        tat_forward.group = result_q[FIRST_RESULT+slot].group;
      end
    end
  end

  always_comb begin
    lead[0] = tat_forward.committed[TAT_W-1-:NOW_W] - op_q[5].now;
    lead[1] = tat_forward.peak[TAT_W-1-:NOW_W] - op_q[5].now;
    lead[2] = tat_forward.group[TAT_W-1-:NOW_W] - op_q[5].now;
  end

  // A bucket 0x6000_0000 ns (1.61 s) or more ahead takes no more cost. Only
  // frames sent after their node was shaped get there, and stopping them
  // keeps the wrapped compare of every bucket valid.
  always_ff @(posedge clk) begin
    tat_s6        <= tat_forward;
    flags_s6      <= flags_s5;
    limit_s6      <= limit_s5;
    tau_s6        <= tau_s5;
    conforming_s6 <= !now_before(limit_s5[0], tat_forward.committed[TAT_W-1-:NOW_W]);
    for (int bucket = 0; bucket < 3; bucket++) begin
      cost_s6[bucket] <= COST_W'(pair_s5[bucket][0]) +
          (COST_W'(pair_s5[bucket][1]) << (2 * SLICE_W));
      at_or_after_now_s6[bucket] <= !lead[bucket][NOW_W-1];
      far_ahead_s6[bucket] <= (lead[bucket][NOW_W-1-:3] == 3'b011);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: charge
  // ---------------------------------------------------------------------------

  // A frame is charged to the committed bucket only when it had committed
  // tokens, so excess traffic never eats into the committed rate. Both sums
  // are formed before the charge and base selects, and each is split into
  // halves whose high sums are kept and chosen by the low carry. Synthesis
  // otherwise builds one 44-bit carry chain that misses the clock.
  assign now_s6 = {op_q[6].now, BYTE_FRAC_W'(0)};
  assign tat_each_s6[0] = tat_s6.committed;
  assign tat_each_s6[1] = tat_s6.peak;
  assign tat_each_s6[2] = tat_s6.group;

  assign charge_s6[0]   = flags_s6.sub_shaped && flags_s6.committed_on && conforming_s6 &&
      !far_ahead_s6[0];
  assign charge_s6[1] = flags_s6.sub_shaped && !far_ahead_s6[1];
  assign charge_s6[2] = flags_s6.group_shaped && !far_ahead_s6[2];

  for (genvar bucket = 0; bucket < 3; bucket++) begin : g_charge
    logic [TAT_W-1:0] cost;
    logic [1:0] pick;
    logic [TAT_LO_W:0] tat_lo;
    logic [TAT_LO_W:0] now_lo;
    (* keep *)
    logic [TAT_HI_W-1:0] tat_hi;
    (* keep *)
    logic [TAT_HI_W-1:0] tat_hi_carry;
    (* keep *)
    logic [TAT_HI_W-1:0] now_hi;
    (* keep *)
    logic [TAT_HI_W-1:0] now_hi_carry;

    assign cost = TAT_W'(cost_s6[bucket]);
    assign tat_lo = {1'b0, tat_each_s6[bucket][TAT_LO_W-1:0]} + {1'b0, cost[TAT_LO_W-1:0]};
    assign tat_hi = tat_each_s6[bucket][TAT_W-1:TAT_LO_W] + cost[TAT_W-1:TAT_LO_W];
    assign tat_hi_carry = tat_each_s6[bucket][TAT_W-1:TAT_LO_W] + cost[TAT_W-1:TAT_LO_W] + 1'b1;
    assign now_lo = {1'b0, now_s6[TAT_LO_W-1:0]} + {1'b0, cost[TAT_LO_W-1:0]};
    assign now_hi = now_s6[TAT_W-1:TAT_LO_W] + cost[TAT_W-1:TAT_LO_W];
    assign now_hi_carry = now_s6[TAT_W-1:TAT_LO_W] + cost[TAT_W-1:TAT_LO_W] + 1'b1;

    assign sum_tat_s6[bucket] = {tat_lo[TAT_LO_W] ? tat_hi_carry : tat_hi, tat_lo[TAT_LO_W-1:0]};
    assign sum_now_s6[bucket] = {now_lo[TAT_LO_W] ? now_hi_carry : now_hi, now_lo[TAT_LO_W-1:0]};

    assign pick = {charge_s6[bucket], at_or_after_now_s6[bucket]};

    always_comb begin
      unique case (pick)
        2'b11:   tat_next_s6[bucket] = sum_tat_s6[bucket];
        2'b10:   tat_next_s6[bucket] = sum_now_s6[bucket];
        2'b01:   tat_next_s6[bucket] = tat_each_s6[bucket];
        default: tat_next_s6[bucket] = now_s6;
      endcase
    end
  end

  assign tat_new.committed = tat_next_s6[0];
  assign tat_new.peak      = tat_next_s6[1];
  assign tat_new.group     = tat_next_s6[2];

  always_ff @(posedge clk) begin
    result_q[FIRST_RESULT] <= tat_new;
    flags_s7               <= flags_s6;
    limit_s7               <= limit_s6;
    tau_s7                 <= tau_s6;
    for (int stage = FIRST_RESULT + 1; stage <= LAST_RESULT; stage++) begin
      result_q[stage] <= result_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: tokens left and ready times
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    flags_s8 <= flags_s7;
    left_s8[0] <= flags_s7.committed_on && !now_before(
        limit_s7[0], result_q[FIRST_RESULT].committed[TAT_W-1-:NOW_W]
    );
    left_s8[1] <= !flags_s7.peak_on || !now_before(
        limit_s7[1], result_q[FIRST_RESULT].peak[TAT_W-1-:NOW_W]
    );
    left_s8[2] <= !flags_s7.group_on || !now_before(
        limit_s7[2], result_q[FIRST_RESULT].group[TAT_W-1-:NOW_W]
    );
    ready_s8.committed <= result_q[FIRST_RESULT].committed[TAT_W-1-:NOW_W] - NOW_W'(tau_s7[0]);
    ready_s8.peak <= result_q[FIRST_RESULT].peak[TAT_W-1-:NOW_W] - NOW_W'(tau_s7[1]);
    ready_s8.group <= result_q[FIRST_RESULT].group[TAT_W-1-:NOW_W] - NOW_W'(tau_s7[2]);
  end

  assign read_valid       = valid_q[FIRST_RESULT] && (op_q[FIRST_RESULT].kind == OP_READ);
  assign read_sub_state   = {result_q[FIRST_RESULT].peak, result_q[FIRST_RESULT].committed};
  assign read_group_state = result_q[FIRST_RESULT].group;

  // ---------------------------------------------------------------------------
  // Stage 8: tier and filings
  // ---------------------------------------------------------------------------

  assign unused_flags     = flags_s8.peak_on ^ flags_s8.group_on;

  always_comb begin
    if (!flags_s8.sub_shaped) begin
      tier_s8 = SHAPER_TIER_COMMITTED;
    end else if (!left_s8[1]) begin
      tier_s8 = SHAPER_TIER_SHAPED;
    end else if (left_s8[0]) begin
      tier_s8 = SHAPER_TIER_COMMITTED;
    end else begin
      tier_s8 = SHAPER_TIER_EXCESS;
    end
    return_committed_s8 = left_s8[0] ||
        (flags_s8.committed_on && !now_before(ready_s8.peak, ready_s8.committed));
    later_s8 = flags_s8.committed_on && !return_committed_s8;
  end

  // Filings by the tier the class selector was given
  // An early answer was worked out before the decision, with fewer tokens, so
  // it can hold back a node that the charge finds servable. Such a node is
  // still filed, for a ready time already passed, so the wheel hands it back
  // instead of leaving it held with nothing to return it. A committed filing
  // of this kind is marked to be returned at once, because a committed
  // subscriber kept excess until the next slot lets excess traffic past it.
  // The kept early tier is looked up in stage 7 and registered, so the
  // subscriber select stays out of the filing logic.
  assign settle_valid      = valid_q[FIRST_RESULT] && (op_q[FIRST_RESULT].kind == OP_CHARGE);
  assign settle_sub        = op_q[FIRST_RESULT].sub;
  assign settle_generation = op_q[FIRST_RESULT].generation;

  always_ff @(posedge clk) begin
    settle_s8 <= settle_early;
  end

  always_comb begin
    tier_used_s8 = tier_s8;
    if (early_known(op_q[8].early)) begin
      tier_used_s8 = shaper_tier_e'(op_q[8].early[1:0]);
    end else if (early_known(settle_s8)) begin
      tier_used_s8 = shaper_tier_e'(settle_s8[1:0]);
    end
    file_peak_s8 = (tier_used_s8 == SHAPER_TIER_SHAPED) || (tier_s8 == SHAPER_TIER_SHAPED);
    file_committed_s8 = !file_peak_s8 && flags_s8.committed_on &&
        ((tier_used_s8 == SHAPER_TIER_EXCESS) || (tier_s8 == SHAPER_TIER_EXCESS));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid     <= 1'b0;
      early_done_valid <= 1'b0;
      sub_file_valid   <= 1'b0;
      group_file_valid <= 1'b0;
    end else begin
      answer_valid <= valid_q[8] && (op_q[8].kind == OP_CHARGE);
      early_done_valid <= valid_q[8] && (op_q[8].kind == OP_EARLY);
      sub_file_valid <= valid_q[8] && (op_q[8].kind == OP_CHARGE) &&
          ((flags_s8.sub_shaped && (file_peak_s8 || file_committed_s8)) ||
           (tier_used_s8 == SHAPER_TIER_SHAPED));
      group_file_valid <= valid_q[8] && flags_s8.group_shaped && !left_s8[2];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      answer.group              <= op_q[8].group;
      answer.port               <= op_q[8].port;
      answer.sub                <= op_q[8].sub;
      answer.tier               <= tier_used_s8;
      answer.group_shaped       <= flags_s8.group_shaped && !left_s8[2];
      answer.peak_ready_ns      <= ready_s8.peak;
      answer.committed_ready_ns <= ready_s8.committed;
      answer.group_ready_ns     <= ready_s8.group;

      early_done.sub            <= op_q[8].sub;
      early_done.generation     <= op_q[8].generation;
      early_done.tier           <= tier_s8;

      sub_file.node             <= op_q[8].sub;
      if (file_peak_s8) begin
        sub_file.kind <= ELEM_SUB_UNSHAPED;
        sub_file.due         <= flags_s8.sub_shaped ? ready_s8.peak[NOW_W-1:SLOT_SHIFT] :
            op_q[8].now[NOW_W-1:SLOT_SHIFT];
        sub_file.tier        <= (return_committed_s8 || !flags_s8.sub_shaped) ? TIER_COMMITTED :
            TIER_EXCESS;
        sub_file.later_valid <= later_s8 && flags_s8.sub_shaped;
      end else begin
        sub_file.kind        <= ELEM_SUB_COMMITTED;
        sub_file.due         <= ready_s8.committed[NOW_W-1:SLOT_SHIFT];
        sub_file.tier        <= TIER_COMMITTED;
        sub_file.later_valid <= 1'b0;
      end
      sub_file.later_due     <= ready_s8.committed[NOW_W-1:SLOT_SHIFT];
      sub_file_now           <= !file_peak_s8 && (tier_s8 == SHAPER_TIER_COMMITTED);

      group_file.kind        <= ELEM_GROUP;
      group_file.node        <= SUB_W'(op_q[8].group);
      group_file.due         <= ready_s8.group[NOW_W-1:SLOT_SHIFT];
      group_file.tier        <= TIER_COMMITTED;
      group_file.later_valid <= 1'b0;
      group_file.later_due   <= '0;
    end
  end

  // Filings of an operation older than the last step carry times from
  // before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      file_stale <= 1'b0;
    end else begin
      file_stale <= op_q[8].epoch != epoch_now;
    end
  end

endmodule
