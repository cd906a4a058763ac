// =============================================================================
// tb_top_tests_shaper.svh
// Top-level tests of shaping
// =============================================================================

// -----------------------------------------------------------------------------
// Shaper registers and rows
// -----------------------------------------------------------------------------

localparam logic [15:0] SHAPER_REG_FILED = 16'h02C8;
localparam logic [15:0] SHAPER_REG_CHARGES = 16'h02DC;
localparam int SHAPER_STATE_WORDS = 3;
localparam int SHAPER_TAT_W = 44;
localparam int SHAPER_FRAC_W = 12;
localparam int SHAPER_TIME_W = 28;
localparam int SHAPER_BURST_W = 24;
localparam int SHAPER_PROF_BITS = 2 * (SHAPER_TIME_W + SHAPER_BURST_W);

// Byte times in 1/4096 ns: 8,000 ns per byte at 1 Mb/s
localparam longint SHAPER_TIME_1M = 64'd32_768_000;
localparam longint SHAPER_TIME_2M = 64'd16_384_000;

// -----------------------------------------------------------------------------
// Bucket state after a known number of frames
// -----------------------------------------------------------------------------

// Subscriber 0 is shaped at 1 Mb/s committed and 2 Mb/s peak with no burst, so
// its first frame takes both buckets and leaves it without peak tokens. A
// second frame would wait about 880 us on the wheel for them, and its charge
// would then start from its return rather than from the peak state, so the
// test sends one frame. Both buckets start from the time of the first charge,
// which the difference of the two cancels.
task automatic test_shaper_state();
  int                              subs          [$];
  sub_cfg_t                        sub_row;
  logic     [SHAPER_PROF_BITS-1:0] profile;
  logic     [      IND_DATA_W-1:0] state;
  logic     [                31:0] value;
  longint                          start_ns;
  longint                          end_ns;
  longint                          wire_bytes;
  longint                          tat_committed;
  longint                          tat_peak;
  longint                          first_ns;
  longint                          mask;
  int                              frames;
  int                              length;

  frames = plusarg_int("frames", 1);
  length = 200;
  mask   = (64'd1 << SHAPER_TAT_W) - 1;

  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_10G, 4000);
  spread_subs('{0}, 1, 2, 10000, subs);

  // committed byte time, committed burst, peak byte time, peak burst
  profile = {
    SHAPER_BURST_W'(0),
    SHAPER_TIME_W'(SHAPER_TIME_2M),
    SHAPER_BURST_W'(0),
    SHAPER_TIME_W'(SHAPER_TIME_1M)
  };
  table_write(TBL_SHAPER_PROF, 1, IND_DATA_W'(profile), SHAPER_PROF_BITS);

  sub_row                = '0;
  sub_row.group          = GROUP_W'(0);
  sub_row.recip_weight   = RECIP_W'(256);
  sub_row.quantum        = QUANTUM_W'(10000);
  sub_row.quantum_recip  = QRECIP_W'(quantum_reciprocal(10000));
  sub_row.shaper_profile = SHAPER_PROFILE_W'(1);
  table_write(TBL_SUB_CFG, subs[0], IND_DATA_W'(sub_row), $bits(sub_cfg_t));
  commit();
  sched_enable(1'b1);
  fast_responses();

  start_ns = longint'(tod_ns[31:0]);
  for (int frame = 0; frame < frames; frame++) u_qm.store(subs[0] * CLASSES + 2, length);
  wait_drain(200000);
  end_ns = longint'(tod_ns[31:0]);

  table_access(TBL_SHAPER_STATE, subs[0], '0, SHAPER_STATE_WORDS, 1'b0, state);
  tat_committed = longint'(state[SHAPER_TAT_W-1:0]);
  tat_peak      = longint'(state[2*SHAPER_TAT_W-1:SHAPER_TAT_W]);
  wire_bytes    = length + WIRE_OVERHEAD_BYTES;

  if (((tat_peak - tat_committed) & mask) !=
      ((frames * wire_bytes * SHAPER_TIME_2M - wire_bytes * SHAPER_TIME_1M) & mask))
    tb_fail(
        $sformatf(
        "peak and committed state 0x%011h 0x%011h after %0d frames", tat_peak, tat_committed, frames
        ));
  first_ns = ((tat_committed - wire_bytes * SHAPER_TIME_1M) & mask) >> SHAPER_FRAC_W;
  if (first_ns < start_ns || first_ns > end_ns)
    tb_fail($sformatf("first charge at %0d ns, outside %0d to %0d ns", first_ns, start_ns, end_ns));
  // Peak tokens come back first, so only the peak return is filed yet, and
  // the committed one follows it.
  if (state[2*SHAPER_TAT_W+1:2*SHAPER_TAT_W] !== 2'b10)
    tb_fail($sformatf(
            "subscriber 0 wheel bits %b, expected 10", state[2*SHAPER_TAT_W+1:2*SHAPER_TAT_W]));
  measure("first_charge_delay", real'(first_ns - start_ns), "ns", "none");

  reg_read(SHAPER_REG_CHARGES, value);
  if (value != 32'(frames)) tb_fail($sformatf("%0d charges for %0d frames", value, frames));
  reg_read(SHAPER_REG_FILED, value);
  if (value != 32'd1) tb_fail($sformatf("%0d nodes on the wheel, expected 1", value));

  // the unshaped subscriber and its group keep no debt
  table_access(TBL_SHAPER_STATE, subs[1], '0, SHAPER_STATE_WORDS, 1'b0, state);
  if (state[2*SHAPER_TAT_W+1:2*SHAPER_TAT_W] !== 2'b00)
    tb_fail("unshaped subscriber 1 is on the wheel");
  if ((longint'(state[SHAPER_TAT_W-1:SHAPER_FRAC_W]) - longint'(tod_ns[31:0])) > 0)
    tb_fail("unshaped subscriber 1 was charged");
endtask

task automatic run_test_shaper(input string name, output bit found);
  found = 1'b1;
  case (name)
    "shaper_state": test_shaper_state();
    "uc4_shaping": test_uc4_shaping();
    "r2_4_committed_first": test_r2_4_committed_first();
    "r2_3_shaped_return": test_r2_3_shaped_return();
    "uc4_group_peak": test_uc4_group_peak();
    "uc4_peak_competing": test_uc4_peak_competing();
    "shaper_model_state": test_shaper_model_state();
    default: found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Use case 4: committed and peak rates
// -----------------------------------------------------------------------------

localparam longint UC4_BYTE_TIME_1M = 64'd32_768_000;
localparam int UC4_MAX_FRAME = 1518;

// Profile row with both buckets. Each burst covers one maximum frame with its
// preamble and gap plus 2 µs at the bucket's rate, so a return that is late
// by up to a wheel slot and a walk costs no rate.
task automatic uc4_profile(input int profile, input int committed_mbps, input int peak_mbps);
  logic   [IND_DATA_W-1:0] row;
  longint                  committed_time;
  longint                  peak_time;
  committed_time = (UC4_BYTE_TIME_1M + committed_mbps / 2) / committed_mbps;
  peak_time      = (UC4_BYTE_TIME_1M + peak_mbps / 2) / peak_mbps;
  row            = '0;
  row[27:0]      = 28'(committed_time);
  row[51:28]     = 24'(UC4_MAX_FRAME + WIRE_OVERHEAD_BYTES + committed_mbps / 4);
  row[79:52]     = 28'(peak_time);
  row[103:80]    = 24'(UC4_MAX_FRAME + WIRE_OVERHEAD_BYTES + peak_mbps / 4);
  table_write(TBL_SHAPER_PROF, profile, row, 104);
endtask

task automatic uc4_sub(input int sub, input int group, input int recip, input int profile);
  sub_cfg_t row;
  row                = '0;
  row.group          = GROUP_W'(group);
  row.recip_weight   = RECIP_W'(recip);
  row.quantum        = QUANTUM_W'(2048);
  row.quantum_recip  = QRECIP_W'(quantum_reciprocal(2048));
  row.shaper_profile = SHAPER_PROFILE_W'(profile);
  table_write(TBL_SUB_CFG, sub, IND_DATA_W'(row), $bits(sub_cfg_t));
  ref_model.set_sub(sub, group, recip, 2048, 0);
endtask

// Port 0 (25 Gb/s) holds DWRR group 0 with four subscribers shaped at peak
// rates of 1, 2, 5 and 10 Gb/s (committed at half), 18 Gb/s in all, so each
// must receive its peak rate. Port 1 (25 Gb/s) holds WF2Q+ group 16 with four
// subscribers committed at 1, 2.5, 4 and 6 Gb/s (peak at twice) beside an
// unshaped subscriber that always has committed traffic, so excess is never
// served and each must receive its committed rate. Rates are measured over
// 200 µs windows after 50 µs of warm-up, with the 20 bytes of preamble and
// gap that the buckets count.
task automatic test_uc4_shaping();
  int     subs     [$];
  int     queues   [$];
  int     peak     [4];
  int     committed[4];
  longint start_ns;
  longint end_ns;
  int     fd;
  int     rc;
  int     windows;
  peak      = '{1000, 2000, 5000, 10000};
  committed = '{1000, 2500, 4000, 6000};
  windows   = plusarg_int("windows", 2);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_25G, 2000);
  cfg_group(0, 256);
  cfg_group(GROUPS_PER_PORT_MAX, 256, 1'b1);
  for (int k = 0; k < 4; k++) begin
    uc4_profile(1 + k, peak[k] / 2, peak[k]);
    uc4_profile(5 + k, committed[k], 2 * committed[k]);
    uc4_sub(k, 0, 1024, 1 + k);
    uc4_sub(4 + k, GROUPS_PER_PORT_MAX, 1280, 5 + k);
  end
  uc4_sub(8, GROUPS_PER_PORT_MAX, 1280, 0);
  for (int s = 0; s < 9; s++) subs.push_back(s);
  commit();
  keep_decisions = 1'b1;
  ref_model.max_len = UC4_MAX_FRAME;
  queues_of(subs, 8'h04, queues);
  load_frames(subs, 8'h04, 4, 64, UC4_MAX_FRAME);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  start_ns = longint'(tod_ns) + 50_000;
  end_ns   = start_ns + longint'(windows) * 200_000;
  fork
    refill(queues, 4, 64'd1 << 40, 64, UC4_MAX_FRAME);
    while (longint'(tod_ns) < end_ns + 1000) @(posedge clk);
  join_any
  disable fork;
  wait_drain(800000);

  fd = $fopen({out_dir, "/shaping.csv"}, "w");
  if (fd == 0) begin
    tb_fail({"cannot write ", out_dir, "/shaping.csv"});
    return;
  end
  $fdisplay(fd, "subscriber,rate_bps,kind");
  for (int k = 0; k < 4; k++) begin
    $fdisplay(fd, "%0d,%0d,peak", k, longint'(peak[k]) * 1_000_000);
    $fdisplay(fd, "%0d,%0d,committed", 4 + k, longint'(committed[k]) * 1_000_000);
  end
  $fclose(fd);
  $fflush(ref_model.log_fd);
  rc = $system(
      $sformatf(
          "python3 dv/analysis/shaping.py %0s --start-ns %0d --end-ns %0d --window-us 200 --tolerance 0.01 --overhead %0d",
          out_dir,
          start_ns,
          end_ns,
          WIRE_OVERHEAD_BYTES
      )
  );
  if (rc != 0) tb_fail($sformatf("shaped rates outside 1%% (analysis status %0d)", rc));
endtask

// -----------------------------------------------------------------------------
// Shaped configuration, told to the model
// -----------------------------------------------------------------------------

localparam logic [15:0] SHAPE_REG_CTRL = 16'h02C0;
localparam longint SHAPE_BYTE_TIME_1M = 64'd32_768_000;
localparam int SHAPE_EXCESS_ONLY = 63;

// A rate of 0 Mb/s gives a byte time of 0: no committed rate, or no peak
// limit.
function automatic longint shape_byte_time(input int rate_mbps);
  if (rate_mbps == 0) return 0;
  return (SHAPE_BYTE_TIME_1M + rate_mbps / 2) / rate_mbps;
endfunction

task automatic shape_profile(input int profile, input int committed_mbps, input int committed_burst,
                             input int peak_mbps, input int peak_burst);
  logic   [IND_DATA_W-1:0] row;
  longint                  committed_time;
  longint                  peak_time;
  committed_time = shape_byte_time(committed_mbps);
  peak_time      = shape_byte_time(peak_mbps);
  row            = '0;
  row[27:0]      = 28'(committed_time);
  row[51:28]     = 24'(committed_burst);
  row[79:52]     = 28'(peak_time);
  row[103:80]    = 24'(peak_burst);
  table_write(TBL_SHAPER_PROF, profile, row, 104);
  ref_model.set_shaper_profile(profile, committed_time, committed_burst, peak_time, peak_burst);
endtask

task automatic shape_sub(input int sub, input int group, input int recip, input int quantum,
                         input int profile);
  sub_cfg_t row;
  row                = '0;
  row.group          = GROUP_W'(group);
  row.recip_weight   = RECIP_W'(recip);
  row.quantum        = QUANTUM_W'(quantum);
  row.quantum_recip  = QRECIP_W'(quantum_reciprocal(quantum));
  row.shaper_profile = SHAPER_PROFILE_W'(profile);
  table_write(TBL_SUB_CFG, sub, IND_DATA_W'(row), $bits(sub_cfg_t));
  ref_model.set_sub(sub, group, recip, quantum, 0);
  ref_model.set_sub_shaper(sub, profile);
endtask

task automatic shape_group(input int group, input int recip, input bit wf2q, input int profile);
  group_cfg_t row;
  row                = '0;
  row.mode           = wf2q ? MODE_WF2QP : MODE_DWRR;
  row.recip_weight   = RECIP_W'(recip);
  row.shaper_profile = SHAPER_PROFILE_W'(profile);
  table_write(TBL_GROUP_CFG, group, IND_DATA_W'(row), $bits(group_cfg_t));
  ref_model.set_group(group, recip, wf2q, 0);
  ref_model.set_group_shaper(group, profile);
endtask

// Burst of one maximum frame with its preamble and gap, plus 2 us at the rate
task automatic shape_rate_profile(input int profile, input int committed_mbps, input int peak_mbps,
                                  input int max_frame);
  shape_profile(profile, committed_mbps, max_frame + WIRE_OVERHEAD_BYTES + committed_mbps / 4,
                peak_mbps, max_frame + WIRE_OVERHEAD_BYTES + peak_mbps / 4);
endtask

task automatic shape_targets(input int nodes[$], input longint rates_mbps[$],
                             input string kinds[$]);
  int fd;
  fd = $fopen({out_dir, "/shaping.csv"}, "w");
  if (fd == 0) begin
    tb_fail({"cannot write ", out_dir, "/shaping.csv"});
    return;
  end
  $fdisplay(fd, "subscriber,rate_bps,kind");
  foreach (nodes[i]) $fdisplay(fd, "%0d,%0d,%0s", nodes[i], rates_mbps[i] * 1_000_000, kinds[i]);
  $fclose(fd);
endtask

task automatic shape_measure(input longint start_ns, input longint end_ns, input int window_us);
  int rc;
  $fflush(ref_model.log_fd);
  rc = $system(
      $sformatf(
          "python3 dv/analysis/shaping.py %0s --start-ns %0d --end-ns %0d --window-us %0d --tolerance 0.01 --overhead %0d",
          out_dir,
          start_ns,
          end_ns,
          window_us,
          WIRE_OVERHEAD_BYTES
      )
  );
  if (rc != 0) tb_fail($sformatf("shaped rates outside 1%% (analysis status %0d)", rc));
endtask

task automatic shape_run(input int queues[$], input longint until_ns, input int length_min,
                         input int length_max);
  fork
    refill(queues, 4, 64'd1 << 40, length_min, length_max);
    while (longint'(tod_ns) < until_ns) @(posedge clk);
  join_any
  disable fork;
endtask

function automatic void shape_report_tiers();
  $display(
      "TIERS %0s: committed %0d excess %0d shaped %0d unsure %0d", test_name,
      ref_model.tier_decisions[int'(SHAPE_COMMITTED)], ref_model.tier_decisions[int'(SHAPE_EXCESS)],
      ref_model.tier_decisions[int'(SHAPE_SHAPED)], ref_model.tier_decisions[int'(SHAPE_UNSURE)]);
endfunction

// -----------------------------------------------------------------------------
// Committed before excess (second review R2-4)
// -----------------------------------------------------------------------------

// Three 1 Gb/s ports paced with no lead window, so a group's update pass ends
// long before its port is ready again. Subscribers of profiles 1 and 2 are
// committed at 300 and 200 Mb/s and turn excess once their committed tokens
// are spent, and profile 63 has no committed rate and no peak limit, so its
// subscribers are always excess.
//   port 0: DWRR group 0, two committed subscribers and two excess ones
//   port 1: WF2Q+ group 16, a committed subscriber of weight 1/8 beside an
//           excess one of weight 0.8, so the committed one is often not yet
//           eligible by start
//   port 2: group 32 with one committed subscriber and weight 1/8, group 33
//           with one excess subscriber and weight 1
// The model checks every decision of an excess subscriber against the tiers
// of its group and of the other groups of its port. A subscriber whose
// committed tokens come back must be re-keyed and served before the excess
// ones (design-review finding DR-04), which the same check covers. The
// re-keys the shaper sent (SHAPER_REKEYS) and the ones the group structures
// applied (REKEYS) must be equal and above zero, and a read of either that
// is not answered OKAY fails the test.
task automatic test_r2_4_committed_first();
  int     subs     [$];
  int     queues   [$];
  longint until_ns;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2}, RATE_1G, 0);
  shape_profile(1, 300, 3000, 0, 0);
  shape_profile(2, 200, 3000, 0, 0);
  shape_profile(SHAPE_EXCESS_ONLY, 0, 0, 0, 0);

  shape_group(0, 256, 1'b0, 0);
  shape_sub(0, 0, 256, 2048, 1);
  shape_sub(1, 0, 256, 2048, 2);
  shape_sub(2, 0, 256, 2048, SHAPE_EXCESS_ONLY);
  shape_sub(3, 0, 256, 2048, SHAPE_EXCESS_ONLY);

  shape_group(GROUPS_PER_PORT_MAX, 256, 1'b1, 0);
  shape_sub(4, GROUPS_PER_PORT_MAX, 2048, 2048, 1);
  shape_sub(5, GROUPS_PER_PORT_MAX, 320, 2048, SHAPE_EXCESS_ONLY);

  shape_group(2 * GROUPS_PER_PORT_MAX, 2048, 1'b0, 0);
  shape_group(2 * GROUPS_PER_PORT_MAX + 1, 256, 1'b0, 0);
  shape_sub(6, 2 * GROUPS_PER_PORT_MAX, 256, 2048, 1);
  shape_sub(7, 2 * GROUPS_PER_PORT_MAX + 1, 256, 2048, SHAPE_EXCESS_ONLY);
  for (int s = 0; s < 8; s++) subs.push_back(s);
  commit();

  keep_decisions = 1'b1;
  ref_model.shaper_check_en = 1'b1;
  ref_model.max_len = 1518;
  fast_responses();
  queues_of(subs, 8'h04, queues);
  load_frames(subs, 8'h04, 4, 64, 1518);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  until_ns = longint'(tod_ns) + longint'(plusarg_int("run_us", 600)) * 1000;
  shape_run(queues, until_ns, 64, 1518);
  wait_drain(800000);

  shape_report_tiers();
  measure("excess_decisions_checked", real'(ref_model.cover_count.exists("tier_subscriber_checked"
          ) ? ref_model.cover_count["tier_subscriber_checked"] : 0), "decisions", "> 0");
  if (!ref_model.cover_count.exists(
          "tier_subscriber_checked"
      ) || !ref_model.cover_count.exists(
          "tier_group_checked"
      ))
    tb_fail("no excess decision was checked at both levels");
  if (!ref_model.cover_count.exists("tier_committed_after_return"))
    tb_fail("no subscriber came back from the excess tier to committed tokens");
  r2_4_rekey_counts();
endtask

task automatic r2_4_rekey_counts();
  logic [31:0] sent;
  logic [31:0] applied;
  logic [ 1:0] sent_resp;
  logic [ 1:0] applied_resp;
  measure("committed_returns_served", real'(ref_model.cover_count.exists(
          "tier_committed_after_return"
          ) ? ref_model.cover_count["tier_committed_after_return"] : 0), "decisions", "> 0");
  u_axi.read(REG_SHAPER_REKEYS, sent, sent_resp);
  u_axi.read(REG_REKEYS, applied, applied_resp);
  if (sent_resp != AXI_RESP_OKAY || applied_resp != AXI_RESP_OKAY) begin
    tb_fail($sformatf(
            "no re-key count in the register map (read of 0x%04h answered %0d, of 0x%04h %0d)",
            REG_SHAPER_REKEYS,
            sent_resp,
            REG_REKEYS,
            applied_resp
            ));
    return;
  end
  measure("rekeys_sent", real'(sent), "re-keys", "> 0");
  measure("rekeys_applied", real'(applied), "re-keys", "equal to sent");
  if (sent == 0) tb_fail("the shaper sent no re-key");
  if (applied != sent) tb_fail($sformatf("%0d re-keys sent, %0d applied", sent, applied));
endtask

// -----------------------------------------------------------------------------
// Shaped return after the virtual time wrapped (second review R2-3)
// -----------------------------------------------------------------------------

localparam int R2_3_UNSHAPED_RECIP = 24'hFF_FFFF;
localparam longint R2_3_STAMP_HALF = 64'd1 << 31;

// One WF2Q+ group on a 25 Gb/s port. Subscriber 0 is shaped to 1 Gb/s
// committed and peak with frames of 2,000 to 4,000 bytes, so it waits at
// least 16 us on the wheel after each frame. Subscriber 1 is unshaped with
// the largest reciprocal weight, so each of its 1,518-byte frames moves the
// group's virtual time by about 2^26.6 and the virtual time passes the
// shaped child's stamps by 2^31 or more during every wait. The shaped child
// must keep 1 Gb/s over 600 us.
task automatic test_r2_3_shaped_return();
  int     subs     [$];
  int     queues   [$];
  int     nodes    [$];
  longint rates    [$];
  string  kinds    [$];
  longint start_ns;
  longint end_ns;
  longint advance;
  longint worst;
  int     wrapped;
  int     waits;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  shape_rate_profile(1, 1000, 1000, 4000);
  shape_group(0, 256, 1'b1, 0);
  shape_sub(0, 0, 256, 2048, 1);
  shape_sub(1, 0, R2_3_UNSHAPED_RECIP, 2048, 0);
  subs = '{0, 1};
  commit();

  keep_decisions = 1'b1;
  ref_model.shaper_check_en = 1'b1;
  ref_model.max_len = 4000;
  fast_responses();
  load_frames('{0}, 8'h04, 4, 2000, 4000);
  load_frames('{1}, 8'h04, 4, 1518, 1518);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  start_ns = longint'(tod_ns) + 50_000;
  end_ns   = start_ns + longint'(plusarg_int("window_us", 600)) * 1000;
  fork
    refill('{0 * CLASSES + 2}, 4, 64'd1 << 40, 2000, 4000);
    refill('{1 * CLASSES + 2}, 4, 64'd1 << 40, 1518, 1518);
    while (longint'(tod_ns) < end_ns + 1000) @(posedge clk);
  join_any
  disable fork;
  wait_drain(800000);

  // virtual time the unshaped child's stamps moved between shaped frames
  advance = 0;
  worst   = 0;
  wrapped = 0;
  waits   = 0;
  foreach (decisions[i]) begin
    if (decisions[i].queue / CLASSES == 1) begin
      advance += (longint'(decisions[i].length) * R2_3_UNSHAPED_RECIP) >> 8;
    end else begin
      if (waits > 0 && advance >= R2_3_STAMP_HALF) wrapped++;
      if (advance > worst) worst = advance;
      advance = 0;
      waits++;
    end
  end
  measure("shaped_returns_past_half_range", real'(wrapped), "returns", $sformatf(
          "> 0 of %0d", waits - 1));
  measure("largest_stamp_advance_during_wait", real'(worst) / real'(R2_3_STAMP_HALF), "x 2^31",
          "> 1");
  if (wrapped == 0) tb_fail("the virtual time never passed 2^31 during a shaped wait");

  nodes = '{0};
  rates = '{1000};
  kinds = '{"peak"};
  shape_targets(nodes, rates, kinds);
  shape_measure(start_ns, end_ns, plusarg_int("window_us", 600));
endtask

// -----------------------------------------------------------------------------
// Use case 4: group peak rate and shaped subscribers beside other traffic
// -----------------------------------------------------------------------------

// Port 0 (25 Gb/s) holds DWRR group 0, held to 5 Gb/s by its own peak
// bucket, with three unshaped subscribers, and DWRR group 1 with two
// unshaped subscribers that take the rest of the port. The groups have
// shares of one half each, because the port's shares must sum to at most one
// (interface specification, Section 4.7). Group 0 must receive 5 Gb/s within
// 1% over each 200 us window.
task automatic test_uc4_group_peak();
  int     subs     [$];
  int     queues   [$];
  int     nodes    [$];
  longint rates    [$];
  string  kinds    [$];
  longint start_ns;
  longint end_ns;
  int     windows;
  windows = plusarg_int("windows", 2);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  shape_rate_profile(1, 0, 5000, 1518);
  shape_group(0, 512, 1'b0, 1);
  shape_group(1, 512, 1'b0, 0);
  for (int s = 0; s < 3; s++) shape_sub(s, 0, 256, 2048, 0);
  for (int s = 3; s < 5; s++) shape_sub(s, 1, 256, 2048, 0);
  for (int s = 0; s < 5; s++) subs.push_back(s);
  commit();

  keep_decisions = 1'b1;
  ref_model.shaper_check_en = 1'b1;
  ref_model.max_len = 1518;
  queues_of(subs, 8'h04, queues);
  load_frames(subs, 8'h04, 4, 64, 1518);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  start_ns = longint'(tod_ns) + 50_000;
  end_ns   = start_ns + longint'(windows) * 200_000;
  shape_run(queues, end_ns + 1000, 64, 1518);
  wait_drain(800000);

  nodes = '{0};
  rates = '{5000};
  kinds = '{"group_peak"};
  shape_targets(nodes, rates, kinds);
  shape_measure(start_ns, end_ns, 200);
endtask

// Port 0 (25 Gb/s): DWRR group 0 with four subscribers shaped at peak rates
// of 1, 2, 5 and 10 Gb/s (committed at half) beside subscriber 4, which is
// always excess and unlimited, so the excess share left to the shaped
// subscribers covers their peaks and each must receive its peak rate.
// Port 1 (25 Gb/s): WF2Q+ group 16 of share 0.8 with four subscribers
// committed at 1, 2.5, 4 and 6 Gb/s (peak at twice) beside DWRR group 17 of
// share 0.2, whose one unshaped subscriber is always backlogged and
// committed. Group 16 takes the port only with a committed head, so each of
// its subscribers must receive its committed rate.
task automatic test_uc4_peak_competing();
  int     subs     [$];
  int     queues   [$];
  int     nodes    [$];
  longint rates    [$];
  string  kinds    [$];
  int     peak     [4];
  int     committed[4];
  longint start_ns;
  longint end_ns;
  int     windows;
  peak      = '{1000, 2000, 5000, 10000};
  committed = '{1000, 2500, 4000, 6000};
  windows   = plusarg_int("windows", 2);
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_25G, 2000);
  shape_profile(SHAPE_EXCESS_ONLY, 0, 0, 0, 0);
  shape_group(0, 256, 1'b0, 0);
  shape_group(GROUPS_PER_PORT_MAX, 320, 1'b1, 0);
  shape_group(GROUPS_PER_PORT_MAX + 1, 1280, 1'b0, 0);
  for (int k = 0; k < 4; k++) begin
    shape_rate_profile(1 + k, peak[k] / 2, peak[k], 1518);
    shape_rate_profile(5 + k, committed[k], 2 * committed[k], 1518);
    shape_sub(k, 0, 256, 2048, 1 + k);
    shape_sub(5 + k, GROUPS_PER_PORT_MAX, 1280, 2048, 5 + k);
  end
  shape_sub(4, 0, 256, 2048, SHAPE_EXCESS_ONLY);
  shape_sub(9, GROUPS_PER_PORT_MAX + 1, 256, 2048, 0);
  for (int s = 0; s < 10; s++) subs.push_back(s);
  commit();

  keep_decisions = 1'b1;
  ref_model.shaper_check_en = 1'b1;
  ref_model.max_len = 1518;
  queues_of(subs, 8'h04, queues);
  load_frames(subs, 8'h04, 4, 64, 1518);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  start_ns = longint'(tod_ns) + 50_000;
  end_ns   = start_ns + longint'(windows) * 200_000;
  shape_run(queues, end_ns + 1000, 64, 1518);
  wait_drain(800000);

  for (int k = 0; k < 4; k++) begin
    nodes.push_back(k);
    rates.push_back(peak[k]);
    kinds.push_back("peak");
  end
  for (int k = 0; k < 4; k++) begin
    nodes.push_back(5 + k);
    rates.push_back(committed[k]);
    kinds.push_back("committed");
  end
  shape_targets(nodes, rates, kinds);
  shape_measure(start_ns, end_ns, 200);
endtask

// -----------------------------------------------------------------------------
// Bucket state against the model
// -----------------------------------------------------------------------------

localparam longint SHAPE_TAT_RANGE = 64'd1 << 44;

// A bucket read back lies in the model's range for its TAT, or at the time
// of the read when the bucket is behind it. Both are compared modulo the 44
// bits of the row.
function automatic bit shape_tat_matches(input longint value, input longint tat_lo,
                                         input longint tat_hi, input longint read_lo,
                                         input longint read_hi);
  longint lower;
  longint upper;
  longint delta;
  lower = (tat_lo < read_lo) ? tat_lo : read_lo;
  upper = (tat_hi > read_hi) ? tat_hi : read_hi;
  if (tat_lo >= read_hi) lower = tat_lo;
  if (tat_hi <= read_lo) upper = read_hi;
  delta = (value - lower) & (SHAPE_TAT_RANGE - 1);
  return delta <= upper - lower;
endfunction

task automatic shape_check_bucket(input string name, input longint value, input longint tat_lo,
                                  input longint tat_hi, input longint read_lo,
                                  input longint read_hi, inout int compared);
  compared++;
  $display("BUCKET %0s %0s: 0x%011h read, model 0x%011h to 0x%011h, read at 0x%011h", test_name,
           name, value, tat_lo & (SHAPE_TAT_RANGE - 1), tat_hi & (SHAPE_TAT_RANGE - 1),
           read_lo & (SHAPE_TAT_RANGE - 1));
  if (!shape_tat_matches(value, tat_lo, tat_hi, read_lo, read_hi))
    tb_fail($sformatf("%0s TAT 0x%011h outside the model's range", name, value));
endtask

// Port 0 (25 Gb/s) holds DWRR group 0 with four shaped subscribers of
// different profiles and a group profile, and DWRR group 1 with an
// unshaped subscriber. Traffic runs for 100 us and drains. Every bucket is
// then read from the state table and compared with the model, which decides
// for each charge whether the committed bucket is taken. The decision path
// need not act on shaping for this, because every decision is charged.
// With +overhead=0 the charges leave out the preamble and gap.
task automatic test_shaper_model_state();
  int                      subs     [$];
  int                      queues   [$];
  logic   [IND_DATA_W-1:0] state;
  longint                  read_lo;
  longint                  read_hi;
  int                      compared;
  start_block();
  if (plusarg_int("overhead", 1) == 0) begin
    reg_write(SHAPE_REG_CTRL, 32'h0);
    ref_model.shaper_overhead = 0;
  end
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, 2000);
  shape_profile(1, 1000, 3000, 2000, 5000);
  shape_profile(2, 0, 0, 500, 2000);
  shape_profile(3, 300, 4000, 0, 0);
  shape_profile(4, 5000, 20000, 10000, 1538);
  shape_profile(5, 0, 0, 20000, 9000);
  shape_group(0, 256, 1'b0, 5);
  shape_group(1, 256, 1'b0, 0);
  for (int s = 0; s < 4; s++) shape_sub(s, 0, 256, 2048, 1 + s);
  shape_sub(4, 1, 256, 2048, 0);
  for (int s = 0; s < 5; s++) subs.push_back(s);
  commit();

  keep_decisions = 1'b1;
  ref_model.max_len = 1518;
  fast_responses();
  queues_of(subs, 8'h04, queues);
  load_frames(subs, 8'h04, 4, 64, 1518);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  shape_run(queues, longint'(tod_ns) + 100_000, 64, 1518);
  wait_drain(400000);
  repeat (64) @(posedge clk);

  compared = 0;
  for (int s = 0; s < 4; s++) begin
    read_lo = longint'(tod_ns) * SHAPER_FRAC;
    table_access(TBL_SHAPER_STATE, s, '0, SHAPER_STATE_WORDS, 1'b0, state);
    read_hi = (longint'(tod_ns) + 1) * SHAPER_FRAC;
    if (ref_model.shaper_active[1+s].committed_time != 0)
      shape_check_bucket($sformatf("subscriber %0d committed", s),
                         longint'(state[SHAPER_TAT_W-1:0]), ref_model.committed_tat_lo[s],
                         ref_model.committed_tat_hi[s], read_lo, read_hi, compared);
    if (ref_model.shaper_active[1+s].peak_time != 0)
      shape_check_bucket($sformatf("subscriber %0d peak", s),
                         longint'(state[2*SHAPER_TAT_W-1:SHAPER_TAT_W]), ref_model.peak_tat_lo[s],
                         ref_model.peak_tat_hi[s], read_lo, read_hi, compared);
  end
  read_lo = longint'(tod_ns) * SHAPER_FRAC;
  table_access(TBL_SHAPER_STATE, NUM_SUBS, '0, SHAPER_STATE_WORDS, 1'b0, state);
  read_hi = (longint'(tod_ns) + 1) * SHAPER_FRAC;
  shape_check_bucket("group 0 peak", longint'(state[SHAPER_TAT_W-1:0]), ref_model.group_tat_lo[0],
                     ref_model.group_tat_hi[0], read_lo, read_hi, compared);
  measure("buckets_compared", real'(compared), "buckets", "7");
  shape_report_tiers();
endtask
