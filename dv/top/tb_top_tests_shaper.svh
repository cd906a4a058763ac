// =============================================================================
// tb_top_tests_shaper.svh
// Top-level tests of shaping
// =============================================================================

// -----------------------------------------------------------------------------
// Shaper registers and rows
// -----------------------------------------------------------------------------

localparam logic [15:0] SHAPER_REG_FILED   = 16'h02C8;
localparam logic [15:0] SHAPER_REG_CHARGES = 16'h02DC;
localparam int          SHAPER_STATE_WORDS = 3;
localparam int          SHAPER_TAT_W       = 44;
localparam int          SHAPER_FRAC_W      = 12;
localparam int          SHAPER_TIME_W      = 28;
localparam int          SHAPER_BURST_W     = 24;
localparam int          SHAPER_PROF_BITS   = 2 * (SHAPER_TIME_W + SHAPER_BURST_W);

// Byte times in 1/4096 ns: 8,000 ns per byte at 1 Mb/s
localparam longint SHAPER_TIME_1M = 64'd32_768_000;
localparam longint SHAPER_TIME_2M = 64'd16_384_000;

// -----------------------------------------------------------------------------
// Bucket state after a known number of frames
// -----------------------------------------------------------------------------

// Subscriber 0 is shaped at 1 Mb/s committed and 2 Mb/s peak with no burst, so
// its first frame takes the committed bucket and every frame the peak bucket,
// because the decision path does not hold shaped subscribers back yet.
// Both buckets start from the time of the first charge, which the difference
// of the two cancels.
task automatic test_shaper_state();
  int                              subs         [$];
  sub_cfg_t                        sub_row;
  logic [SHAPER_PROF_BITS-1:0]     profile;
  logic [IND_DATA_W-1:0]           state;
  logic [31:0]                     value;
  longint                          start_ns;
  longint                          end_ns;
  longint                          wire_bytes;
  longint                          tat_committed;
  longint                          tat_peak;
  longint                          first_ns;
  longint                          mask;
  int                              frames;
  int                              length;

  frames = plusarg_int("frames", 24);
  length = 200;
  mask   = (64'd1 << SHAPER_TAT_W) - 1;

  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_10G, 4000);
  spread_subs('{0}, 1, 2, 10000, subs);

  // committed byte time, committed burst, peak byte time, peak burst
  profile = {SHAPER_BURST_W'(0), SHAPER_TIME_W'(SHAPER_TIME_2M), SHAPER_BURST_W'(0),
             SHAPER_TIME_W'(SHAPER_TIME_1M)};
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
    tb_fail($sformatf("peak and committed state 0x%011h 0x%011h after %0d frames", tat_peak,
                      tat_committed, frames));
  first_ns = ((tat_committed - wire_bytes * SHAPER_TIME_1M) & mask) >> SHAPER_FRAC_W;
  if (first_ns < start_ns || first_ns > end_ns)
    tb_fail($sformatf("first charge at %0d ns, outside %0d to %0d ns", first_ns, start_ns,
                      end_ns));
  // Peak tokens come back first, so only the peak return is filed yet, and
  // the committed one follows it.
  if (state[2*SHAPER_TAT_W+1:2*SHAPER_TAT_W] !== 2'b10)
    tb_fail($sformatf("subscriber 0 wheel bits %b, expected 10",
                      state[2*SHAPER_TAT_W+1:2*SHAPER_TAT_W]));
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
  logic [IND_DATA_W-1:0] row;
  longint                committed_time;
  longint                peak_time;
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
  int     subs      [$];
  int     queues    [$];
  int     peak      [4];
  int     committed [4];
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
  rc = $system($sformatf(
               "python3 dv/analysis/shaping.py %0s --start-ns %0d --end-ns %0d --window-us 200 --tolerance 0.01 --overhead %0d",
               out_dir,
               start_ns,
               end_ns,
               WIRE_OVERHEAD_BYTES
               ));
  if (rc != 0) tb_fail($sformatf("shaped rates outside 1%% (analysis status %0d)", rc));
endtask
