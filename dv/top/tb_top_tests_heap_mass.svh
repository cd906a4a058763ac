// =============================================================================
// tb_top_tests_heap_mass.svh
// Top-level tests of mass eligibility in heap groups
// =============================================================================

task automatic run_test_heap_mass(input string name, output bit found);
  found = 1'b1;
  case (name)
    "heap_mass_eight": test_heap_mass_eight();
    "heap_mass_tiers": test_heap_mass_tiers();
    "heap_mass_wrap":  test_heap_mass_wrap();
    "heap_mass_flip":  test_heap_mass_flip();
    default:           found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------

localparam int MASS_CLASS = 2;
localparam int MASS_LENGTH = 64;
localparam int MASS_HEAVY_RECIP = 1024;
localparam int MASS_QUANTUM = 64;
localparam int MASS_LEAD_NS = 2000;
localparam int MASS_EDGE = 50;

// Ceiling of 256 x share_den x total / (share_num x parts), the reciprocal of a
// child that holds `parts` of `total` parts of a share_num / share_den slice
function automatic int mass_recip(input int parts, input int total, input int share_num,
                                  input int share_den);
  longint numerator;
  longint denominator;
  numerator   = 256 * longint'(share_den) * longint'(total);
  denominator = longint'(share_num) * longint'(parts);
  return int'((numerator + denominator - 1) / denominator);
endfunction

// Light children hold 1, 2 or 4 parts, in three blocks of equal size with
// the rest in the last block
function automatic int mass_parts(input int light, input int index);
  int block;
  block = light / 3;
  if (index < block) return 1;
  if (index < 2 * block) return 2;
  return 4;
endfunction

function automatic int mass_total_parts(input int light);
  int total;
  total = 0;
  for (int i = 0; i < light; i++) total += mass_parts(light, i);
  return total;
endfunction

// A WF2Q+ group whose child 0 holds a quarter of the group and whose other
// children share three quarters in parts of 1, 2 and 4. The heavy child is
// served every fourth decision, so its start stays one frame above V and
// holds the waiting bound while the light children cross V together.
task automatic mass_cfg_group(input int group, input int engine, input int children,
                              input int first_sub, output int subs[$]);
  int light;
  int total;
  int first;
  int count;
  light = children - 1;
  total = mass_total_parts(light);
  cfg_group(group, 256, 1'b1, engine);
  cfg_sub(first_sub, group, MASS_QUANTUM, 0, MASS_HEAVY_RECIP);
  subs.delete();
  subs.push_back(first_sub);
  first = 0;
  for (int parts = 1; parts <= 4; parts *= 2) begin
    count = 0;
    while (first + count < light && mass_parts(light, first + count) == parts) count++;
    if (count > 0)
      cfg_sub_range(first_sub + 1 + first, count, group, MASS_QUANTUM, 0, mass_recip(
                    parts, total, 3, 4));
    first += count;
  end
  for (int i = 0; i < light; i++) subs.push_back(first_sub + 1 + i);
endtask

// Each light child gets `light_frames` per part it holds and the heavy
// child a third of the light frames and one more, so that every child of
// the group stays backlogged until the group drains, as the WF2Q+ bound
// needs. Frames go in round robin, so every child is activated in the first
// round.
task automatic mass_load(input int subs[$], input int light_frames);
  int light;
  int total;
  int heavy;
  light = subs.size() - 1;
  total = mass_total_parts(light);
  heavy = (light_frames * total + 1) / 3 + 1;
  for (int n = 0; n < heavy || n < 4 * light_frames; n++) begin
    if (n < heavy) u_qm.store(subs[0] * CLASSES + MASS_CLASS, MASS_LENGTH);
    for (int i = 0; i < light; i++)
    if (n < light_frames * mass_parts(light, i))
      u_qm.store(subs[1+i] * CLASSES + MASS_CLASS, MASS_LENGTH);
  end
endtask

// Decision indices of one port, in order
function automatic void mass_port_indices(input int port, output int indices[$]);
  indices.delete();
  foreach (decisions[i]) if (decisions[i].port == port) indices.push_back(i);
endfunction

// Spacing of a port's decisions between its MASS_EDGE-th decision and the
// MASS_EDGE-th before its last, against the wire time of a 64-byte frame
task automatic mass_check_rate(input int port, input rate_e rate);
  int  indices [$];
  int  count;
  int  taken;
  real spacing;
  real limit;
  mass_port_indices(port, indices);
  limit = real'(wire_ps(MASS_LENGTH, rate)) / real'(CLOCK_PS);
  if (indices.size() < 3 * MASS_EDGE) begin
    tb_fail($sformatf("port %0d made only %0d decisions", port, indices.size()));
    return;
  end
  count   = indices.size() - 2 * MASS_EDGE;
  spacing = port_spacing(port, indices[MASS_EDGE-1], count, taken);
  measure($sformatf("port%0d_cycles_per_decision", port), spacing, "cycles", $sformatf(
          "<= %0.2f over %0d decisions", limit, count));
  // the pacer rounds the lead window to whole nanoseconds
  if (taken < count || spacing > limit * 1.001)
    tb_fail($sformatf(
            "port %0d: %0d decisions %0.3f cycles apart, its line rate is one every %0.3f",
            port,
            taken,
            spacing,
            limit
            ));
endtask

// -----------------------------------------------------------------------------
// Eight heap groups beside DWRR groups
// -----------------------------------------------------------------------------

localparam int MASS_EIGHT_DWRR_SUBS = 4;
localparam int MASS_EIGHT_DWRR_FRAMES = 16;
localparam int MASS_EIGHT_DWRR_QUANTUM = 128;

// Ports 0 to 2 run at 25 Gb/s and ports 3 to 7 at 10 Gb/s, each with one
// WF2Q+ group on its own engine, of 40 to 300 children. Every frame is 64
// bytes and stored before the start, and the frames per part are set so
// that each port stays backlogged for a similar time. Ports 8 and 9 run
// at 1 Gb/s with a DWRR group of four subscribers each. The eight ports
// together ask for 0.44 decisions per cycle.
task automatic test_heap_mass_eight();
  int    children  [8];
  int    frames    [8];
  rate_e rates     [8];
  int    subs      [$];
  int    dwrr_subs [$];
  int    indices   [$];
  int    first_sub;
  int    expected;
  real   share;
  children = '{300, 200, 120, 40, 80, 160, 240, 96};
  frames   = '{1, 2, 3, 4, 2, 1, 1, 2};
  rates    = '{RATE_25G, RATE_25G, RATE_25G, RATE_10G, RATE_10G, RATE_10G, RATE_10G, RATE_10G};
  start_block();
  cfg_equal_profile(0);
  for (int p = 0; p < 8; p++) cfg_port(p, rates[p], MASS_LEAD_NS);
  cfg_ports('{8, 9}, RATE_1G, MASS_LEAD_NS);
  first_sub = 0;
  for (int p = 0; p < 8; p++) begin
    int group_subs[$];
    mass_cfg_group(p * GROUPS_PER_PORT_MAX, p, children[p], first_sub, group_subs);
    first_sub += children[p];
  end
  spread_subs('{8, 9}, 1, MASS_EIGHT_DWRR_SUBS, MASS_EIGHT_DWRR_QUANTUM, dwrr_subs, first_sub);
  commit();

  keep_decisions          = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.max_len       = MASS_LENGTH;
  fast_responses();
  first_sub = 0;
  for (int p = 0; p < 8; p++) begin
    subs.delete();
    for (int s = 0; s < children[p]; s++) subs.push_back(first_sub + s);
    mass_load(subs, frames[p]);
    first_sub += children[p];
  end
  load_frames(dwrr_subs, 8'(1 << MASS_CLASS), MASS_EIGHT_DWRR_FRAMES, MASS_LENGTH, MASS_LENGTH);
  while (u_qm.waiting() != 0) @(posedge clk);
  repeat (32) @(posedge clk);
  sched_enable(1'b1);
  wait_drain(400000);

  for (int p = 0; p < 8; p++) mass_check_rate(p, rates[p]);

  // DWRR ports keep their line rate and send every frame
  for (int port = 8; port <= 9; port++) begin
    mass_port_indices(port, indices);
    expected = MASS_EIGHT_DWRR_SUBS * MASS_EIGHT_DWRR_FRAMES;
    if (indices.size() != expected) begin
      tb_fail($sformatf("DWRR port %0d sent %0d of %0d frames", port, indices.size(), expected));
      continue;
    end
    share = port_utilisation(port, indices[4], indices[indices.size()-5], RATE_1G);
    measure($sformatf("port%0d_dwrr_utilisation", port), share, "", ">= 0.995");
    if (share < 0.995) tb_fail($sformatf("DWRR port %0d used %0.4f of its line rate", port, share));
  end

  run_fairness     = 1'b1;
  fairness_args    = "--wf2q-subs --dwrr --dwrr-rounds";
  eligibility_args = "--subs";
endtask

// -----------------------------------------------------------------------------
// Committed and excess children at V together
// -----------------------------------------------------------------------------

localparam int MASS_TIERS_CHILDREN = 200;
localparam int MASS_TIERS_ROUNDS = 3;
localparam int MASS_TIERS_FRAMES = 3;

// Port 0 at 25 Gb/s holds WF2Q+ group 0 of 200 subscribers with weights of
// 1, 2 and 4 parts. The odd subscribers have shaper profile 63, which has
// no committed rate, so they are always excess, and the even ones are
// unshaped and so committed. In every round each subscriber gets three
// frames while the scheduler is stopped, so the returning subscribers of
// both tiers start at V together. Every committed frame of a round must be
// decided before its first excess frame.
task automatic test_heap_mass_tiers();
  int subs        [                  $];
  int excess      [MASS_TIERS_CHILDREN];
  int total;
  int fd;
  int round_first;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, MASS_LEAD_NS);
  shape_profile(SHAPE_EXCESS_ONLY, 0, 0, 0, 0);
  shape_group(0, 256, 1'b1, 0);
  total = mass_total_parts(MASS_TIERS_CHILDREN);
  for (int s = 0; s < MASS_TIERS_CHILDREN; s++) begin
    excess[s] = s % 2;
    shape_sub(s, 0, mass_recip(mass_parts(MASS_TIERS_CHILDREN, s), total, 1, 1), MASS_QUANTUM,
              excess[s] ? SHAPE_EXCESS_ONLY : 0);
    subs.push_back(s);
  end
  commit();
  begin
    logic [31:0] copy_status;
    longint copy_from;
    copy_from = cycle;
    reg_read(SHAPE_REG_CTRL + 16'h4, copy_status);
    while (copy_status[0] && cycle - copy_from < 100000) begin
      reg_read(SHAPE_REG_CTRL + 16'h4, copy_status);
    end
    measure("shaper_copy_after_commit", real'(cycle - copy_from), "cycles",
            "ends before the first frame");
  end

  fd = $fopen({out_dir, "/tiers.csv"}, "w");
  if (fd == 0) tb_fail({"cannot write ", out_dir, "/tiers.csv"});
  else begin
    $fdisplay(fd, "subscriber,tier");
    foreach (excess[s]) $fdisplay(fd, "%0d,%0d", s, excess[s]);
    $fclose(fd);
  end

  keep_decisions            = 1'b1;
  ref_model.shaper_check_en = 1'b1;
  ref_model.max_len         = MASS_LENGTH;
  fast_responses();
  for (int round = 0; round < MASS_TIERS_ROUNDS; round++) begin
    int last_committed;
    int first_excess;
    int committed_count;
    int late;
    round_first = decisions.size();
    load_frames(subs, 8'(1 << MASS_CLASS), MASS_TIERS_FRAMES, MASS_LENGTH, MASS_LENGTH);
    while (u_qm.waiting() != 0) @(posedge clk);
    repeat (32) @(posedge clk);
    sched_enable(1'b1);
    wait_drain(200000);
    repeat (64) @(posedge clk);
    sched_enable(1'b0);
    repeat (64) @(posedge clk);

    last_committed  = -1;
    first_excess    = -1;
    committed_count = 0;
    for (int d = round_first; d < decisions.size(); d++) begin
      if (excess[decisions[d].queue/CLASSES]) begin
        if (first_excess < 0) first_excess = d;
      end else begin
        last_committed = d;
        committed_count++;
      end
    end
    late = (first_excess >= 0 && last_committed > first_excess) ? last_committed - first_excess : 0;
    measure($sformatf("round%0d_committed_after_first_excess", round), real'(late), "decisions",
            "0");
    if (committed_count != MASS_TIERS_FRAMES * MASS_TIERS_CHILDREN / 2)
      tb_fail($sformatf("round %0d decided %0d committed frames", round, committed_count));
    if (first_excess < 0) tb_fail($sformatf("round %0d decided no excess frame", round));
    else if (last_committed > first_excess)
      tb_fail($sformatf(
              "round %0d: committed subscriber %0d decided at cycle %0d after excess subscriber %0d at cycle %0d",
              round,
              decisions[last_committed].queue / CLASSES,
              decisions[last_committed].cycle,
              decisions[first_excess].queue / CLASSES,
              decisions[first_excess].cycle
              ));
  end
  shape_report_tiers();
  eligibility_args = {"--subs --tiers ", out_dir, "/tiers.csv"};
endtask

// -----------------------------------------------------------------------------
// Mass eligibility across the wrap of V
// -----------------------------------------------------------------------------

localparam int MASS_WRAP_CHILDREN = 200;
localparam int MASS_WRAP_FRAMES = 8;
localparam int MASS_WRAP_PACER_RECIP = 24'hFFFFFF;
localparam int MASS_WRAP_PACER_LENGTH = 8190;
localparam int MASS_WRAP_PACER_FRAMES = 9;

// A pacer alone in WF2Q+ group 0 of port 0 (25 Gb/s) sends nine frames of
// 8,190 bytes at the largest reciprocal weight, so V jumps to its start at
// every choice and ends 1,040,642 below 2^32. Then 200 subscribers with
// reciprocal weights of 2^20, 2^21 and 2^22 return while the scheduler is
// stopped, all start at V together, and their eight frames each take their
// stamps and V across 2^32.
task automatic test_heap_mass_wrap();
  int     subs       [$];
  int     recips     [3];
  int     pacer;
  int     first;
  longint pacer_step;
  longint v_end;
  longint reach;
  recips = '{1 << 20, 1 << 21, 1 << 22};
  pacer  = MASS_WRAP_CHILDREN;
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, MASS_LEAD_NS);
  cfg_group(0, 256, 1'b1, 0);
  first = 0;
  foreach (recips[k]) begin
    int count;
    count = (k < 2) ? MASS_WRAP_CHILDREN / 3 : MASS_WRAP_CHILDREN - 2 * (MASS_WRAP_CHILDREN / 3);
    cfg_sub_range(first, count, 0, MASS_QUANTUM, 0, recips[k]);
    first += count;
  end
  for (int s = 0; s < MASS_WRAP_CHILDREN; s++) subs.push_back(s);
  cfg_sub(pacer, 0, MASS_QUANTUM, 0, MASS_WRAP_PACER_RECIP);
  commit();

  // stamps the mass relies on
  pacer_step = (longint'(MASS_WRAP_PACER_LENGTH) * MASS_WRAP_PACER_RECIP) >> 8;
  v_end = (MASS_WRAP_PACER_FRAMES - 1) * pacer_step + MASS_WRAP_PACER_LENGTH;
  reach = v_end + MASS_WRAP_FRAMES * ((longint'(MASS_LENGTH) * recips[0]) >> 8);
  measure("v_below_wrap", real'((64'd1 << 32) - v_end), "", "> 0");
  if (!(v_end < (64'd1 << 32) && reach > (64'd1 << 32) + (64'd1 << 19)))
    tb_fail($sformatf("stimulus stamps V %0d and reach %0d do not straddle 2^32", v_end, reach));

  keep_decisions    = 1'b1;
  ref_model.max_len = MASS_WRAP_PACER_LENGTH;
  fast_responses();
  for (int n = 0; n < MASS_WRAP_PACER_FRAMES; n++)
    u_qm.store(pacer * CLASSES + MASS_CLASS, MASS_WRAP_PACER_LENGTH);
  while (u_qm.waiting() != 0) @(posedge clk);
  repeat (32) @(posedge clk);
  sched_enable(1'b1);
  wait_drain(200000);
  repeat (64) @(posedge clk);
  sched_enable(1'b0);
  repeat (64) @(posedge clk);

  load_frames(subs, 8'(1 << MASS_CLASS), MASS_WRAP_FRAMES, MASS_LENGTH, MASS_LENGTH);
  while (u_qm.waiting() != 0) @(posedge clk);
  repeat (32) @(posedge clk);
  sched_enable(1'b1);
  wait_drain(400000);
  if (decisions.size() != MASS_WRAP_PACER_FRAMES + MASS_WRAP_CHILDREN * MASS_WRAP_FRAMES)
    tb_fail($sformatf("%0d decisions", decisions.size()));

  // the shares sum to far less than one, so the GPS deviation is a measure
  run_fairness     = 1'b1;
  fairness_args    = "--wf2q-subs --report-only";
  eligibility_args = "--subs";
endtask

// -----------------------------------------------------------------------------
// Single-bit flips in heap rows during mass transfers
// -----------------------------------------------------------------------------

localparam int MASS_FLIP_CHILDREN = 200;
localparam int MASS_FLIP_FRAMES = 4;
localparam int MASS_FLIP_LIGHT_RECIP = 512 * (MASS_FLIP_CHILDREN - 1);
localparam int MASS_FLIP_ROUND = 2 * (MASS_FLIP_CHILDREN - 1);

// Levels 1 to 3 of heap engine 0: level 1 is one row of flops, levels 2 and
// 3 sit in the first tile of their register files. Stored bits 0 to 63 lie
// in the first column of macros.
task automatic mass_flip_row(input int level, input int row, input int bit_index);
  case (level)
    1:
    u_dut.g_heap[0].u_heap.u_tree.g_level[1].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[0][
        bit_index] ^= 1'b1;
    2:
    u_dut.g_heap[0].u_heap.u_tree.g_level[2].u_ram.g_copy[0].u_array.g_tiles.g_row[0].g_col[0].g_macro.u_macro.mem[
        row][bit_index] ^= 1'b1;
    default:
    u_dut.g_heap[0].u_heap.u_tree.g_level[3].u_ram.g_copy[0].u_array.g_tiles.g_row[0].g_col[0].g_macro.u_macro.mem[
        row][bit_index] ^= 1'b1;
  endcase
endtask

// One run from reset: WF2Q+ group 0 of port 0 (25 Gb/s) on engine 0 with a
// heavy subscriber of half the group and 199 light ones sharing the other
// half, as in the mass-eligibility case of the heap tests. The light
// subscribers cross V together every 398 decisions. With flips, one stored
// bit of a level-1, level-2 or level-3 row is inverted between clock edges
// at decisions 0, 6 and 12 after each crossing, each flip in its own row.
task automatic mass_flip_run(input bit with_flips, output int queues[$], output longint offsets[$]);
  int     subs    [$];
  longint enabled;
  int     flips;
  u_axi.skew_max     = 0;
  u_axi.hold_percent = 0;
  u_tod.set_time_ns((u_tod.tod_ns / 64'd1_000_000_000 + 1) * 64'd1_000_000_000 + 7);
  decisions.delete();
  start_block();
  u_qm.clear();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, MASS_LEAD_NS);
  cfg_group(0, 256, 1'b1, 0);
  cfg_sub(0, 0, MASS_QUANTUM, 0, 512);
  cfg_sub_range(1, MASS_FLIP_CHILDREN - 1, 0, MASS_QUANTUM, 0, MASS_FLIP_LIGHT_RECIP);
  for (int s = 0; s < MASS_FLIP_CHILDREN; s++) subs.push_back(s);
  commit();
  keep_decisions    = 1'b1;
  ref_model.max_len = MASS_LENGTH;
  u_qm.latency_min  = 2;
  u_qm.latency_max  = 2;
  load_frames(subs, 8'(1 << MASS_CLASS), MASS_FLIP_FRAMES, MASS_LENGTH, MASS_LENGTH);
  for (int n = 0; n < (MASS_FLIP_CHILDREN - 2) * MASS_FLIP_FRAMES; n++)
    u_qm.store(MASS_CLASS, MASS_LENGTH);
  while (u_qm.waiting() != 0) @(posedge clk);
  repeat (32) @(posedge clk);
  sched_enable(1'b1);
  enabled = cycle;
  flips   = 0;
  if (with_flips) begin
    for (int round = 1; round < MASS_FLIP_FRAMES; round++) begin
      for (int k = 0; k < 3; k++) begin
        while (decisions.size() < round * MASS_FLIP_ROUND + 6 * k) @(posedge clk);
        @(negedge clk);
        if (flips == 0) mass_flip_row(1, 0, 1);
        else mass_flip_row(2 + (flips - 1) % 2, (flips - 1) / 2, 1 + (5 * flips) % 40);
        flips++;
      end
    end
  end
  wait_drain(200000);
  if (with_flips) measure("flips", real'(flips), "", "9, each in its own row");
  queues.delete();
  offsets.delete();
  foreach (decisions[i]) begin
    queues.push_back(decisions[i].queue);
    offsets.push_back(decisions[i].cycle - enabled);
  end
endtask

// The same input twice from reset, the second time with nine single-bit
// flips during mass transfers. Every decision must name the same queue at
// the same cycle after SCHED_ENABLE in both runs. The logs hold the second
// run, whose choices are replayed.
task automatic test_heap_mass_flip();
  int     clean_queues   [$];
  int     flip_queues    [$];
  longint clean_offsets  [$];
  longint flip_offsets   [$];
  int     mismatches;
  int     first_mismatch;
  int     corrected;
  bit     saturated;

  // the first configuration after power-up runs at its own pace
  start_block();
  mass_flip_run(1'b0, clean_queues, clean_offsets);
  ref_model.close_logs();
  ref_model.open_logs(out_dir);
  mass_flip_run(1'b1, flip_queues, flip_offsets);

  mismatches     = 0;
  first_mismatch = -1;
  for (int i = 0; i < clean_queues.size() && i < flip_queues.size(); i++) begin
    if (clean_queues[i] != flip_queues[i] || clean_offsets[i] != flip_offsets[i]) begin
      if (first_mismatch < 0) first_mismatch = i;
      mismatches++;
    end
  end
  measure("decisions_without_flips", real'(clean_queues.size()), "decisions", "equal with flips");
  measure("decisions_with_flips", real'(flip_queues.size()), "decisions", "equal without flips");
  measure("decisions_differing", real'(mismatches), "decisions", "0");
  if (clean_queues.size() != flip_queues.size())
    tb_fail($sformatf(
            "%0d decisions with flips, %0d without", flip_queues.size(), clean_queues.size()));
  if (mismatches != 0)
    tb_fail($sformatf(
            "%0d decisions differ, first at %0d: queue %0d at +%0d with flips, queue %0d at +%0d without",
            mismatches,
            first_mismatch,
            flip_queues[first_mismatch],
            flip_offsets[first_mismatch],
            clean_queues[first_mismatch],
            clean_offsets[first_mismatch]
            ));

  errlog_collect();
  integ_read_count(vhq_integ_pkg::CNT_CORRECTED, corrected, saturated);
  $display("INTEG %0s: %0d corrected records counted, %0d in the log", test_name, corrected,
           errlog_count[ERR_RAM_CORRECTED]);
  if (corrected == 0) tb_fail("no corrected row was counted");
  if (errlog_count[ERR_RAM_UNCORRECTED] != 0) tb_fail("a single-bit flip was uncorrectable");
  if (errlog_count[ERR_REBUILD] != 0) tb_fail("a single-bit flip led to a rebuild");

  // the flips are accounted for here, not in the closing log check
  errlog_count[ERR_RAM_CORRECTED] = 0;
  run_fairness                    = 1'b1;
  fairness_args                   = "--wf2q-subs";
  eligibility_args                = "--subs";
endtask
