// =============================================================================
// tb_shaper_tests.svh
// Shaper unit tests
// =============================================================================

// Byte time in 1/4096 ns for a rate in Mb/s
function automatic longint byte_time_of(input real mbps);
  return longint'(8000.0 * 4096.0 / mbps);
endfunction

function automatic real rate_of(input longint byte_time);
  return 8000.0 * 4096.0 / real'(byte_time);
endfunction

// ---------------------------------------------------------------------------
// Traffic through the testbench's own decision path
// ---------------------------------------------------------------------------

// Subscribers that are shaped, or whose group is, wait for their return. A
// few charges in every hundred go to a shaped subscriber anyway, as a
// successor decided before the answer would.
task automatic traffic(input int charges, input int length_max, input int stray_percent,
                       input bit random_ready);
  int sent;
  int idle;
  sent = 0;
  idle = 0;
  while (sent < charges) begin
    int candidates[$];
    int sub;
    if (random_ready) begin
      return_ready <= ($urandom_range(0, 3) != 0);
    end
    for (int index = 0; index < NUM_SUBS; index++) begin
      if (!path_subs[index].in_flight && ((!path_subs[index].shaped &&
          !path_group_shaped[index % NUM_GROUPS]) || ($urandom_range(
              0, 99
          ) < stray_percent))) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) begin
      @(posedge clk);
      idle++;
      if (idle > 2000000) begin
        fail("no subscriber became eligible");
        return;
      end
      continue;
    end
    sub = candidates[$urandom_range(0, candidates.size()-1)];
    path_subs[sub].in_flight = 1'b1;
    send_charge(sub, sub % NUM_GROUPS, $urandom_range(64, length_max));
    repeat ($urandom_range(0, 4)) @(posedge clk);
    sent++;
  end
  return_ready <= 1'b1;
endtask

task automatic random_profiles(input real mbps_min, input real mbps_max, input int burst_min,
                               input int burst_max);
  for (int row = 1; row < 8; row++) begin
    real committed_mbps;
    real peak_mbps;
    committed_mbps = mbps_min + (mbps_max - mbps_min) * real'($urandom_range(0, 1000)) / 1000.0;
    peak_mbps = committed_mbps * (1.0 + real'($urandom_range(0, 200)) / 100.0);
    write_profile(row, ($urandom_range(0, 9) == 0) ? 0 : byte_time_of(committed_mbps),
                  $urandom_range(burst_min, burst_max), ($urandom_range(0, 19
                  ) == 0) ? 0 : byte_time_of(peak_mbps), $urandom_range(burst_min, burst_max));
  end
  for (int sub = 0; sub < NUM_SUBS; sub++) begin
    map_write(1'b0, sub, ($urandom_range(0, 7) == 0) ? 0 : $urandom_range(1, 7));
  end
  for (int group = 0; group < NUM_GROUPS; group++) begin
    map_write(1'b1, group, ($urandom_range(0, 2) == 0) ? $urandom_range(1, 7) : 0);
  end
endtask

// ---------------------------------------------------------------------------
// Rate measurement
// ---------------------------------------------------------------------------

// The rate of a subscriber is taken from the start of its first frame in the
// window to the start of its last, over the bytes of every frame before the
// last one.
function automatic void check_rate(input int sub, input bit committed_only,
                                   input real expected_mbps, input real tolerance);
  longint first_start;
  longint last_start;
  longint bytes;
  longint pending_bytes;
  int     counted;
  real    measured;
  first_start   = -1;
  pending_bytes = 0;
  bytes         = 0;
  counted       = 0;
  foreach (frames[sub][index]) begin
    if (committed_only && !frames[sub][index].committed) begin
      continue;
    end
    if (first_start < 0) begin
      first_start = frames[sub][index].start;
    end else begin
      bytes += pending_bytes;
    end
    last_start    = frames[sub][index].start;
    pending_bytes = frames[sub][index].wire_bytes;
    counted++;
  end
  if (counted < 3) begin
    fail($sformatf("subscriber %0d sent %0d frames in the window", sub, counted));
    return;
  end
  measured = real'(bytes) * 8000.0 / real'(((last_start - first_start) & NOW_MASK));
  $display("MEASURE sub %0d %s rate %.2f Mb/s, expected %.2f Mb/s, error %.3f %%", sub,
           committed_only ? "committed" : "total", measured, expected_mbps,
           100.0 * (measured - expected_mbps) / expected_mbps);
  if (measured > expected_mbps * (1.0 + tolerance) ||
      measured < expected_mbps * (1.0 - tolerance)) begin
    fail($sformatf("subscriber %0d rate %.2f Mb/s, expected %.2f Mb/s", sub, measured, expected_mbps
         ));
  end
endfunction

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

task automatic test_basic(input longint start_ns, input int charges);
  reset_block(start_ns);
  random_profiles(100.0, 25000.0, 1600, 20000);
  commit();
  traffic(charges, 9216, 3, 1'b1);
  tod_step_ps = 20000;
  drain(200000);
endtask

task automatic test_horizon();
  logic [31:0] refiles;
  reset_block(64'd5_000_000);
  tod_step_ps = 20000;
  write_profile(1, byte_time_of(10.0), 100, byte_time_of(20.0), 100);
  write_profile(2, 0, 0, byte_time_of(10.0), 100);
  for (int sub = 0; sub < NUM_SUBS; sub++) begin
    map_write(1'b0, sub, 1 + (sub % 2));
  end
  map_write(1'b1, 1, 2);
  commit();
  traffic(3 * NUM_SUBS, 1518, 0, 1'b0);
  drain(400000);
  reg_read(5, refiles);
  $display("MEASURE refiles %0d", refiles);
  if (refiles == 0) begin
    fail("no node was due beyond the horizon");
  end
endtask

task automatic test_many_returns();
  logic [31:0] returned;
  reset_block(64'd1_000_000);
  write_profile(1, byte_time_of(1000.0), 2000, byte_time_of(1000.0), 2000);
  for (int sub = 0; sub < NUM_SUBS; sub++) begin
    map_write(1'b0, sub, 1);
  end
  for (int group = 0; group < NUM_GROUPS; group++) begin
    map_write(1'b1, group, 1);
  end
  commit();
  return_ready <= 1'b0;
  for (int round = 0; round < 2; round++) begin
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      send_charge(sub, sub % NUM_GROUPS, 1500);
    end
  end
  repeat (8000) @(posedge clk);
  for (int cycle = 0; cycle < 4000; cycle++) begin
    return_ready <= ($urandom_range(0, 2) == 0);
    @(posedge clk);
  end
  drain(200000);
  reg_read(4, returned);
  $display("MEASURE returns %0d", returned);
  if (returned < NUM_SUBS + NUM_GROUPS) begin
    fail($sformatf("only %0d returns", returned));
  end
endtask

task automatic test_rate_change();
  reset_block(64'd2_000_000);
  random_profiles(500.0, 10000.0, 4000, 20000);
  commit();
  for (int step = 0; step < 6; step++) begin
    fork
      traffic(150, 1518, 2, 1'b1);
      begin
        repeat (200) @(posedge clk);
        write_profile($urandom_range(1, 7), byte_time_of(real'($urandom_range(500, 10000))),
                      $urandom_range(4000, 20000), byte_time_of(real'($urandom_range(10000, 20000))
                      ), $urandom_range(4000, 20000));
        map_write(1'b0, $urandom_range(0, NUM_SUBS - 1), $urandom_range(0, 7));
        commit();
      end
    join
  end
  tod_step_ps = 20000;
  drain(200000);
endtask

task automatic test_state();
  ind_rsp_t        rsp;
  logic     [31:0] charges_seen;
  longint          before_ns;
  reset_block(64'd3_000_000);
  write_profile(1, byte_time_of(100.0), 3000, byte_time_of(200.0), 3000);
  write_profile(2, 0, 0, byte_time_of(5000.0), 9000);
  map_write(1'b0, 3, 1);
  map_write(1'b0, 4, 1);
  map_write(1'b1, 3, 2);
  commit();

  // profile banks read back
  ind_access(TBL_SHAPER_PROF_ACT, 1, 1'b0, '0, rsp);
  if (rsp.error || rsp.data[PROFILE_ROW_W-1:0] !== {BURST_W'(3000), BYTE_TIME_W'(byte_time_of(
          200.0
      )), BURST_W'(3000), BYTE_TIME_W'(byte_time_of(
          100.0
      ))}) begin
    fail("active profile read back");
  end
  ind_access(TBL_SHAPER_PROF, 2, 1'b0, '0, rsp);
  if (rsp.error || rsp.data[PROFILE_ROW_W-1:0] !== {BURST_W'(9000), BYTE_TIME_W'(byte_time_of(
          5000.0
      )), BURST_W'(0), BYTE_TIME_W'(0)}) begin
    fail("shadow profile after the copy");
  end
  ind_access(TBL_SHAPER_PROF_ACT, 2, 1'b1, '0, rsp);
  if (!rsp.error) begin
    fail("write of an active profile taken");
  end
  ind_access(TBL_SHAPER_STATE, NUM_SUBS + NUM_GROUPS, 1'b0, '0, rsp);
  if (!rsp.error) begin
    fail("state row past the table taken");
  end

  for (int frame = 0; frame < 6; frame++) begin
    send_charge(3, 3, 1000 + frame);
    send_charge(4, 3, 64);
  end
  repeat (40) @(posedge clk);

  before_ns = longint'(tod_ns[NOW_W-1:0]);
  for (int sub = 3; sub <= 4; sub++) begin
    ind_access(TBL_SHAPER_STATE, sub, 1'b0, '0, rsp);
    if (rsp.data[TAT_W-1:0] !== TAT_W'(tat_committed[sub]) ||
        rsp.data[2*TAT_W-1:TAT_W] !== TAT_W'(tat_peak[sub])) begin
      fail($sformatf(
           "state of subscriber %0d: %h %h, expected %h %h",
           sub,
           rsp.data[TAT_W-1:0],
           rsp.data[2*TAT_W-1:TAT_W],
           tat_committed[sub],
           tat_peak[sub]
           ));
    end
    if (rsp.data[2*TAT_W+1] !== (filings[elem_of(
            1, sub
        )].size() != 0) || rsp.data[2*TAT_W] !== (filings[elem_of(
            0, sub
        )].size() != 0)) begin
      fail($sformatf("wheel bits of subscriber %0d", sub));
    end
  end
  ind_access(TBL_SHAPER_STATE, NUM_SUBS + 3, 1'b0, '0, rsp);
  if (rsp.data[TAT_W-1:0] !== TAT_W'(tat_group[3])) begin
    fail("state of group 3");
  end
  if (before32(tat_group[3] >> BYTE_FRAC_W, before_ns)) begin
    fail("group 3 was not charged ahead of the time of day");
  end

  reg_read(7, charges_seen);
  if (charges_seen != 12) begin
    fail($sformatf("charge count %0d", charges_seen));
  end
  drain(200000);
endtask

task automatic test_rate(input int length_max);
  real    committed_mbps[4];
  real    peak_mbps     [4];
  longint start_ns;
  int     turn;
  committed_mbps = '{1000.0, 2500.0, 4000.0, 5000.0};
  peak_mbps      = '{2000.0, 5000.0, 8000.0, 10000.0};
  reset_block(64'd4_000_000);
  for (int sub = 0; sub < 4; sub++) begin
    write_profile(sub + 1, byte_time_of(committed_mbps[sub]), 4000, byte_time_of(peak_mbps[sub]),
                  4000);
    map_write(1'b0, sub, sub + 1);
  end
  commit();

  // Committed subscribers go first, then excess ones, one decision every
  // four cycles at most.
  start_ns = longint'(tod_ns);
  turn     = 0;
  while (longint'(tod_ns) - start_ns < 250000) begin
    int pick;
    pick = -1;
    measuring = (longint'(tod_ns) - start_ns >= 50000);
    for (int pass = 0; pass < 2 && pick < 0; pass++) begin
      for (int offset = 0; offset < 4; offset++) begin
        int sub;
        sub = (turn + offset) % 4;
        if (!path_subs[sub].in_flight && !path_subs[sub].shaped &&
            (path_subs[sub].excess == (pass == 1))) begin
          pick = sub;
          break;
        end
      end
    end
    turn = (turn + 1) % 4;
    if (pick >= 0) begin
      path_subs[pick].in_flight = 1'b1;
      send_charge(pick, pick, $urandom_range(64, length_max));
      repeat (3) @(posedge clk);
    end else begin
      @(posedge clk);
    end
  end
  measuring = 1'b0;
  repeat (50) @(posedge clk);
  for (int sub = 0; sub < 4; sub++) begin
    check_rate(sub, 1'b1, committed_mbps[sub], 0.01);
    check_rate(sub, 1'b0, peak_mbps[sub], 0.01);
  end
  tod_step_ps = 20000;
  drain(200000);
endtask

// Charges one per cycle, as armed gate commands come, then a subscriber sent
// far past its peak rate until its bucket stops taking cost.
task automatic test_far();
  ind_rsp_t rsp;
  longint   lead;
  reset_block(64'd6_000_000);
  write_profile(1, 0, 0, byte_time_of(10.0), 0);
  map_write(1'b0, 5, 1);
  commit();

  for (int sub = 8; sub < 14; sub++) begin
    send_charge(sub, sub % NUM_GROUPS, 64);
  end
  repeat (40) @(posedge clk);

  for (int frame = 0; frame < 300; frame++) begin
    send_charge(5, 5, 9216);
  end
  repeat (40) @(posedge clk);
  ind_access(TBL_SHAPER_STATE, 5, 1'b0, '0, rsp);
  lead = ((longint'(rsp.data[2*TAT_W-1:TAT_W+BYTE_FRAC_W]) - longint'(tod_ns[NOW_W-1:0])) &
          NOW_MASK);
  $display("MEASURE lead of the peak bucket %0d ns", lead);
  if (lead < 64'h6000_0000 - 64'd100_000 || lead > 64'h6000_0000 + 64'd7_400_000) begin
    fail($sformatf("peak bucket %0d ns ahead", lead));
  end
  if (answer_queue.size() != 0) begin
    fail("charges left without answers");
  end
endtask

task automatic run_test(input string name);
  case (name)
    "basic":        test_basic(64'd1_000_000, 3000);
    "tod_wrap":     test_basic(64'h0000_0003_FFFF_8000, 3000);
    "horizon":      test_horizon();
    "many_returns": test_many_returns();
    "rate_change":  test_rate_change();
    "state":        test_state();
    "rate":         test_rate(1518);
    "rate_small":   test_rate(256);
    "far":          test_far();
    default:        fail($sformatf("unknown test %s", name));
  endcase
endtask
