// =============================================================================
// tb_top_tests_integ.svh
// Top-level tests of error repair and rebuild
// =============================================================================

// -----------------------------------------------------------------------------
// Integrity registers
// -----------------------------------------------------------------------------

function automatic logic [15:0] integ_reg(input logic [UNIT_REG_W-1:0] word);
  return 16'(32'h200 + 4 * int'(word));
endfunction

function automatic logic [15:0] integ_count_reg(input int counter);
  return integ_reg(vhq_integ_pkg::IREG_COUNT_FIRST + UNIT_REG_W'(counter));
endfunction

task automatic integ_read_count(input int counter, output int value, output bit saturated);
  logic [31:0] data;
  reg_read(integ_count_reg(counter), data);
  value = int'(data[vhq_integ_pkg::COUNT_W-1:0]);
  saturated = data[vhq_integ_pkg::COUNT_SATURATED];
endtask

// -----------------------------------------------------------------------------
// Backdoor bit flips
// -----------------------------------------------------------------------------
// Both RAMs below are tiled with register files of at least 128 rows and 46
// columns, so rows 0 to 127 and stored bits 0 to 45 lie in the first tile.

task automatic flip_counts(input int copy, input int row, input int bit_index);
  if (row > 127 || bit_index > 45) tb_fail("counts flip outside the first tile");
  if (copy == 0)
    u_dut.u_qtab.u_store.u_counts.g_copy[0].u_array.g_tiles.g_row[0].g_col[0].g_macro.u_macro.mem[
        row][bit_index] ^= 1'b1;
  else
    u_dut.u_qtab.u_store.u_counts.g_copy[1].u_array.g_tiles.g_row[0].g_col[0].g_macro.u_macro.mem[
        row][bit_index] ^= 1'b1;
endtask

task automatic flip_class_row(input int row, input int bit_index);
  if (row > 127 || bit_index > 45) tb_fail("class row flip outside the first tile");
  u_dut.u_csel.u_ram.g_copy[0].u_array.g_tiles.g_row[0].g_col[0].g_macro.u_macro.mem[row][
      bit_index] ^= 1'b1;
endtask

// -----------------------------------------------------------------------------
// Record monitor
// -----------------------------------------------------------------------------
// Records are seen as they enter the error log, with their cycle.

bit     integ_watch_on;
int     integ_watch_cause;
int     integ_watch_source;
int     integ_watch_index;
longint integ_watch_seen;

always @(posedge clk) begin
  if (integ_watch_on && integ_watch_seen < 0) begin
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (u_dut.err_valid[source] && int'(u_dut.err_rec[source].cause) == integ_watch_cause &&
          int'(u_dut.err_rec[source].source) == integ_watch_source &&
          int'(u_dut.err_rec[source].index) == integ_watch_index)
        integ_watch_seen = cycle;
    end
  end
end

task automatic integ_wait_record(input err_cause_e cause, input err_source_e source,
                                 input int index, input longint limit, output longint cycles);
  longint start;
  integ_watch_cause  = int'(cause);
  integ_watch_source = int'(source);
  integ_watch_index  = index;
  integ_watch_seen   = -1;
  integ_watch_on     = 1'b1;
  start              = cycle;
  while (integ_watch_seen < 0 && cycle - start < limit) @(posedge clk);
  integ_watch_on = 1'b0;
  cycles = (integ_watch_seen < 0) ? -1 : integ_watch_seen - start;
endtask

// -----------------------------------------------------------------------------
// Rebuilt DWRR groups
// -----------------------------------------------------------------------------
// A rebuilt DWRR group starts every subscriber with a cleared deficit, as a
// migration does, so the model's deficits of the group restart at its
// rebuild record. The subscriber in its visit is the head the port stage
// holds through the rebuild, and the integrity datasheet does not say
// whether its deficit survives, so its visit may go on or start again with
// a fresh quantum.

bit integ_rebuild_follow;
int integ_rebuilds_followed;

initial begin
  integ_rebuild_follow    = 1'b0;
  integ_rebuilds_followed = 0;
end

function automatic void integ_model_rebuilt(input int group);
  int held;
  held = ref_model.group_run_sub[group];
  foreach (ref_model.group_subs[group][i]) begin
    if (ref_model.group_subs[group][i] != held)
      ref_model.sub_idle_dwrr[ref_model.group_subs[group][i]] = 1'b1;
  end
  if (held >= 0) begin
    ref_model.deficit_hi[held] += ref_model.sub_active[held].quantum;
    ref_model.order_either[held] = 1'b1;
  end
  $display("INTEG %0s: rebuild record of group %0d at cycle %0d, head in its visit %0d", test_name,
           group, cycle, held);
  integ_rebuilds_followed++;
endfunction

always @(posedge clk) begin
  if (integ_rebuild_follow) begin
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (u_dut.err_valid[source] && u_dut.err_rec[source].cause == ERR_REBUILD &&
          u_dut.err_rec[source].source == SRC_INTEG &&
          int'(u_dut.err_rec[source].index) < GROUPS_MAX)
        integ_model_rebuilt(int'(u_dut.err_rec[source].index));
    end
  end
end

// -----------------------------------------------------------------------------
// Use-case-1 traffic
// -----------------------------------------------------------------------------

// Every port at 25 Gb/s with two groups of four subscribers from first_sub,
// responses at 24 cycles, no random AXI delays and the time of day moved on
// to a whole second (plus the same 7 ns), so two runs from reset see the same
// cycles.
task automatic integ_uc1_setup(input int first_sub, output int queues[$], input bit mixed = 1'b0);
  int subs [$];
  int ports[$];
  int recip[4];
  u_axi.skew_max     = 0;
  u_axi.hold_percent = 0;
  u_tod.set_time_ns((u_tod.tod_ns / 64'd1_000_000_000 + 1) * 64'd1_000_000_000 + 7);
  start_block();
  u_qm.clear();
  cfg_equal_profile(0);
  for (int p = 0; p < PORTS_MAX; p++) begin
    cfg_port(p, RATE_25G, 65535);
    ports.push_back(p);
  end
  spread_subs(ports, 2, 4, 2048, subs, first_sub);

  // the first group of ports 0 to 7 in WF2Q+, one heap engine each
  if (mixed) begin
    recip = '{512, 1024, 2048, 2048};
    for (int p = 0; p < 8; p++) begin
      cfg_group(p * GROUPS_PER_PORT_MAX, 512, 1'b1, p);
      for (int k = 0; k < 4; k++)
      cfg_sub(first_sub + p * 8 + k, p * GROUPS_PER_PORT_MAX, 2048, 0, recip[k]);
    end
  end
  commit();
  u_qm.latency_min = 24;
  u_qm.latency_max = 24;
  ref_model.max_len = 200;
  ref_model.dwrr_check_en = 1'b1;
  queues_of(subs, 8'hFF, queues);
  load_frames(subs, 8'hFF, 6, 64, 200);
  while (u_qm.waiting() != 0) @(posedge clk);
endtask

// Decisions made in a window of use-case-1 traffic, with optional single-bit
// flips into the counts and class-row RAMs at fixed points of the window
task automatic integ_uc1_window(input int seed, input int cycles, input bit with_flips,
                                output longint decisions_made);
  int     queues[$];
  longint first;
  process::self().srandom(seed);
  integ_uc1_setup(0, queues);
  sched_enable(1'b1);
  first = ref_model.dequeued;
  fork
    refill(queues, 6, 64'd1_000_000_000, 64, 200);
  join_none
  for (int step = 0; step < cycles; step++) begin
    @(posedge clk);
    if (with_flips && step % 2000 == 1000) begin
      int n;
      n = step / 2000;
      // subscribers 0 to 127 carry traffic
      if (n % 2 == 0) flip_counts(n % 4 / 2, (n * 37) % 128, (n * 11) % 46);
      else flip_class_row((n * 53) % 128, (n * 7) % 46);
    end
  end
  decisions_made = ref_model.dequeued - first;
  disable fork;
endtask

// A single-bit flip costs no decision: the same window with and without
// flips makes the same number of decisions.
task automatic test_integ_single_flip();
  longint clean;
  longint flipped;
  int     corrected;
  bit     saturated;
  int     window;
  window = plusarg_int("window", 20000);

  // The first run after power-up configures at another pace than any run
  // after a reset, so a short run goes first and the two compared runs both
  // start from a reset.
  integ_uc1_window(11, 300, 1'b0, clean);
  integ_uc1_window(11, window, 1'b0, clean);
  integ_uc1_window(11, window, plusarg_int("flips", 1) != 0, flipped);
  measure("decisions_without_flips", real'(clean), "decisions", "equal with flips");
  measure("decisions_with_flips", real'(flipped), "decisions", "equal without flips");
  if (clean != flipped)
    tb_fail($sformatf("%0d decisions with single-bit flips, %0d without", flipped, clean));

  wait_drain(400000);
  errlog_collect();
  integ_read_count(vhq_integ_pkg::CNT_CORRECTED, corrected, saturated);
  $display("INTEG %0s: %0d corrected records counted, %0d in the log", test_name, corrected,
           errlog_count[ERR_RAM_CORRECTED]);
  if (corrected == 0) tb_fail("no corrected row was counted");
  if (errlog_count[ERR_RAM_UNCORRECTED] != 0) tb_fail("a single-bit flip was uncorrectable");

  // the flips are accounted for here, not in the closing log check
  errlog_count[ERR_RAM_CORRECTED] = 0;
endtask

// Double-bit flips: one copy of a busy counts row (corrected from the other
// copy) and both copies of an idle row (uncorrectable), each found within
// one scrub pass.
task automatic test_integ_double_flip();
  int            queues     [$];
  longint        found_busy;
  longint        found_idle;
  logic   [31:0] irq_status;
  logic   [31:0] scrub;
  int            count;
  bit            saturated;
  int            busy_row;
  int            idle_row;
  busy_row = 40;
  idle_row = 5;

  // subscribers 32 to 159 carry traffic, so row 5 is idle
  integ_uc1_setup(32, queues);
  sched_enable(1'b1);
  fork
    refill(queues, 6, 64'd1_000_000_000, 64, 200);
  join_none
  repeat (2000) @(posedge clk);

  flip_counts(0, busy_row, 3);
  flip_counts(0, busy_row, 40);
  integ_wait_record(ERR_RAM_CORRECTED, SRC_QTAB, busy_row, 70000, found_busy);
  measure("double_flip_one_copy_found", real'(found_busy), "cycles", "<= 65536");
  if (found_busy < 0 || found_busy > 65536)
    tb_fail($sformatf("double flip in one copy of row %0d not reported in 65,536 cycles", busy_row
            ));

  flip_counts(0, idle_row, 7);
  flip_counts(0, idle_row, 30);
  flip_counts(1, idle_row, 7);
  flip_counts(1, idle_row, 30);
  integ_wait_record(ERR_RAM_UNCORRECTED, SRC_QTAB, idle_row, 70000, found_idle);
  measure("double_flip_both_copies_found", real'(found_idle), "cycles", "<= 65536");
  if (found_idle < 0 || found_idle > 65536)
    tb_fail($sformatf(
            "double flip in both copies of row %0d not reported in 65,536 cycles", idle_row));

  disable fork;
  reg_read(integ_reg(vhq_integ_pkg::IREG_QTAB_SCRUB), scrub);
  $display("INTEG %0s: queue table scrub at row %0d after %0d passes", test_name, scrub[26:16],
           scrub[15:0]);
  reg_read(REG_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_CORRECTED]) tb_fail("IRQ_STATUS.CORRECTED not set");
  if (!irq_status[IRQ_UNCORRECTED]) tb_fail("IRQ_STATUS.UNCORRECTED not set");
  integ_read_count(vhq_integ_pkg::CNT_UNCORRECTED, count, saturated);
  if (count == 0) tb_fail("no uncorrectable record counted");

  // the idle row is rewritten so the closing checks see a clean table
  flip_counts(0, idle_row, 7);
  flip_counts(0, idle_row, 30);
  flip_counts(1, idle_row, 7);
  flip_counts(1, idle_row, 30);
  wait_drain(400000);
  errlog_collect();
  errlog_count[ERR_RAM_CORRECTED]   = 0;
  errlog_count[ERR_RAM_UNCORRECTED] = 0;
endtask

// An unmatched response and responses missing past 1,024 cycles under
// traffic are logged, raise PROTOCOL and are counted.
task automatic test_integ_protocol();
  int          subs       [$];
  logic [31:0] irq_status;
  int          count;
  bit          saturated;
  int          causes     [3];
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_25G, 65535);
  spread_subs('{0, 1, 2, 3}, 2, 2, 10000, subs);
  set_rsp_timeout(1024);
  commit();
  u_qm.lose_percent = 2;
  u_qm.dup_percent = 2;
  u_qm.strip_percent = 2;
  ref_model.strict_check_en = 1'b0;
  load_frames(subs, 8'hFF, 8, 64, 1518);
  sched_enable(1'b1);
  fork
    errlog_poll(400);
  join_none
  wait_drain(600000);
  errlog_stop = 1'b1;
  repeat (ref_model.rsp_timeout + 600) @(posedge clk);
  disable fork;
  errlog_collect();

  reg_read(REG_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_PROTOCOL]) tb_fail("IRQ_STATUS.PROTOCOL not set");
  causes = '{ERR_RSP_UNMATCHED, ERR_RSP_TIMEOUT, ERR_RSP_LENGTH};
  foreach (causes[i]) begin
    int counter;
    counter = (causes[i] == ERR_RSP_UNMATCHED) ? vhq_integ_pkg::CNT_UNMATCHED :
        (causes[i] == ERR_RSP_TIMEOUT) ? vhq_integ_pkg::CNT_TIMEOUT :
        vhq_integ_pkg::CNT_RSP_LENGTH;
    integ_read_count(counter, count, saturated);
    $display("INTEG %0s: cause %0d counted %0d, logged %0d, overflows %0d", test_name, causes[i],
             count, errlog_count[causes[i]], errlog_overflows);
    if (count < errlog_count[causes[i]] || count > errlog_count[causes[i]] + errlog_overflows)
      tb_fail(
          $sformatf(
          "cause %0d counted %0d against %0d in the log", causes[i], count, errlog_count[causes[i]]
          ));
  end
  if (errlog_count[ERR_RSP_UNMATCHED] == 0) tb_fail("no unmatched response was logged");
  if (errlog_count[ERR_RSP_TIMEOUT] == 0) tb_fail("no missing response was logged");
endtask

// Two groups of a 100 Mb/s port sending 1,518-byte frames wait about 100,000
// cycles between decisions and are reported against a limit of 20,000, while
// the groups of a 25 Gb/s port are not.
task automatic test_integ_watchdog();
  int          fast_subs  [         $];
  int          slow_subs  [         $];
  int          queues     [         $];
  int          slow_groups[         $];
  logic [31:0] irq_status;
  logic [31:0] last;
  int          reported   [GROUPS_MAX];
  int          count;
  bit          saturated;
  start_block();
  cfg_equal_profile(0);
  cfg_port(0, RATE_25G, 65535);
  cfg_port(5, RATE_100M, 4000);
  spread_subs('{0}, 2, 2, 10000, fast_subs);
  spread_subs('{5}, 2, 1, 10000, slow_subs, 100);
  commit();
  reg_write(integ_reg(vhq_integ_pkg::IREG_WATCHDOG_LIMIT), 32'd20000);
  slow_groups = '{5 * GROUPS_PER_PORT_MAX, 5 * GROUPS_PER_PORT_MAX + 1};
  load_frames(slow_subs, 8'h04, 3, 1518, 1518);
  queues_of(fast_subs, 8'h0F, queues);
  load_frames(fast_subs, 8'h0F, 4, 64, 512);
  foreach (reported[g]) reported[g] = 0;
  integ_watch_on = 1'b0;
  sched_enable(1'b1);
  fork
    refill(queues, 4, 64'd1_000_000_000, 64, 512);
    forever begin
      @(posedge clk);
      for (int source = 0; source < ERR_SOURCES; source++)
      if (u_dut.err_valid[source] && u_dut.err_rec[source].cause == ERR_WATCHDOG)
        reported[int'(u_dut.err_rec[source].index)]++;
    end
  join_none
  repeat (plusarg_int("watch_cycles", 160000)) @(posedge clk);
  disable fork;

  foreach (slow_groups[i])
    if (reported[slow_groups[i]] == 0)
      tb_fail($sformatf("starved group %0d was not reported", slow_groups[i]));
  foreach (reported[g])
    if (reported[g] != 0 && !(g inside {slow_groups}))
      tb_fail($sformatf("group %0d reported %0d times", g, reported[g]));
  reg_read(REG_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_WATCHDOG]) tb_fail("IRQ_STATUS.WATCHDOG not set");
  reg_read(integ_reg(vhq_integ_pkg::IREG_WATCHDOG_LAST), last);
  if (!last[31] || !(int'(last[7:0]) inside {slow_groups}))
    tb_fail($sformatf("WATCHDOG_LAST reads 0x%08h", last));
  integ_read_count(vhq_integ_pkg::CNT_WATCHDOG, count, saturated);
  $display("INTEG %0s: %0d watchdog reports, %0d for group %0d, %0d for group %0d", test_name,
           count, reported[slow_groups[0]], slow_groups[0], reported[slow_groups[1]],
           slow_groups[1]);
  if (count != reported[slow_groups[0]] + reported[slow_groups[1]])
    tb_fail($sformatf("watchdog counter reads %0d", count));

  reg_write(integ_reg(vhq_integ_pkg::IREG_WATCHDOG_LIMIT), 32'd0);
  wait_drain(2000000);
  errlog_collect();
  errlog_count[ERR_WATCHDOG] = 0;
endtask

// -----------------------------------------------------------------------------
// Scrub pass survey
// -----------------------------------------------------------------------------
// Under use-case-1 traffic, with DWRR groups only or with eight WF2Q+ groups,
// each RAM below is watched for the cycles its read port is idle. A wrapper scrub advances one row in each such cycle, so a pass
// ends once DEPTH idle cycles have gone by; the longest pass is printed.

localparam int SURVEY_RAMS = 25;

bit     survey_on;
int     survey_qtab_passes;
longint survey_qtab_start;
longint survey_qtab_longest;
string  survey_name         [SURVEY_RAMS];
int     survey_depth        [SURVEY_RAMS];
longint survey_idle         [SURVEY_RAMS];
longint survey_start        [SURVEY_RAMS];
longint survey_longest      [SURVEY_RAMS];
int     survey_passes       [SURVEY_RAMS];
longint survey_cycles;

function automatic void survey_step(input int index, input logic rd_en);
  if (rd_en) return;
  survey_idle[index]++;
  if (survey_idle[index] % survey_depth[index] == 0) begin
    if (survey_start[index] >= 0 && cycle - survey_start[index] > survey_longest[index])
      survey_longest[index] = cycle - survey_start[index];
    survey_start[index] = cycle;
    survey_passes[index]++;
  end
endfunction

// Passes of the queue table's own scrub port
always @(posedge clk) begin
  if (survey_on && int'(u_dut.u_integ.scrub_passes_q) != survey_qtab_passes) begin
    if (survey_qtab_start >= 0 && cycle - survey_qtab_start > survey_qtab_longest)
      survey_qtab_longest = cycle - survey_qtab_start;
    survey_qtab_start  = cycle;
    survey_qtab_passes = int'(u_dut.u_integ.scrub_passes_q);
  end
end

`define INTEG_SURVEY(INDEX, NAME, PATH) \
  initial begin \
    survey_name[INDEX]  = NAME; \
    survey_depth[INDEX] = PATH.DEPTH; \
  end \
  always @(posedge clk) if (survey_on) survey_step(INDEX, PATH.rd_en);

`INTEG_SURVEY(0, "qtab counts", u_dut.u_qtab.u_store.u_counts)
`INTEG_SURVEY(1, "qtab head bank 0", u_dut.u_qtab.u_store.g_head[0].u_head)
`INTEG_SURVEY(2, "qtab backlog", u_dut.u_qtab.u_store.u_backlog)
`INTEG_SURVEY(3, "csel class row", u_dut.u_csel.u_ram)
`INTEG_SURVEY(4, "csel deferred next", u_dut.u_csel.u_defer.u_next)
`INTEG_SURVEY(5, "csel look-ahead", u_dut.u_csel.u_defer.u_look)
`INTEG_SURVEY(6, "dwrr group", u_dut.u_dwrr.u_group)
`INTEG_SURVEY(7, "dwrr bank 0", u_dut.u_dwrr.g_bank[0].u_bank)
`INTEG_SURVEY(8, "dwrr link", u_dut.u_dwrr.u_link)
`INTEG_SURVEY(9, "dwrr owner", u_dut.u_dwrr.u_owner)
`INTEG_SURVEY(10, "dwrr free list", u_dut.u_dwrr.u_free.u_ram)
`INTEG_SURVEY(11, "heap 0 map", u_dut.g_heap[0].u_heap.u_map)
`INTEG_SURVEY(12, "heap 0 free", u_dut.g_heap[0].u_heap.u_free.u_ram)
`INTEG_SURVEY(13, "heap 0 level 4", u_dut.g_heap[0].u_heap.u_tree.g_level[4].u_ram)
`INTEG_SURVEY(14, "reconf sub bank 0", u_dut.u_reconf.u_sub_ram.g_bank[0].u_ram)
`INTEG_SURVEY(15, "error log", u_dut.u_errlog.u_ram)
`INTEG_SURVEY(16, "integ backlog", u_dut.u_integ.u_watch.u_backlog)
`INTEG_SURVEY(17, "integ age", u_dut.u_integ.u_watch.u_age)
`INTEG_SURVEY(18, "dwrr bank 3", u_dut.u_dwrr.g_bank[3].u_bank)
`INTEG_SURVEY(19, "heap 0 level 1", u_dut.g_heap[0].u_heap.u_tree.g_level[1].u_ram)
`INTEG_SURVEY(20, "heap 0 level 2", u_dut.g_heap[0].u_heap.u_tree.g_level[2].u_ram)
`INTEG_SURVEY(21, "heap 0 level 3", u_dut.g_heap[0].u_heap.u_tree.g_level[3].u_ram)
`INTEG_SURVEY(22, "reconf sub bank 1", u_dut.u_reconf.u_sub_ram.g_bank[1].u_ram)
`INTEG_SURVEY(23, "reconf group bank 0", u_dut.u_reconf.u_group_ram.g_bank[0].u_ram)
`INTEG_SURVEY(24, "reconf group bank 1", u_dut.u_reconf.u_group_ram.g_bank[1].u_ram)

`undef INTEG_SURVEY

task automatic test_integ_scrub_survey(input bit mixed = 1'b0);
  int            queues        [$];
  logic   [31:0] scrub;
  int            passes_before;
  longint        start;
  integ_uc1_setup(0, queues, mixed);

  // class order in mixed groups is checked by the use-case tests, not here
  if (mixed) ref_model.strict_check_en = 1'b0;
  for (int i = 0; i < SURVEY_RAMS; i++) begin
    survey_idle[i]    = 0;
    survey_start[i]   = -1;
    survey_longest[i] = 0;
    survey_passes[i]  = 0;
  end
  reg_read(integ_reg(vhq_integ_pkg::IREG_QTAB_SCRUB), scrub);
  passes_before       = int'(scrub[15:0]);
  survey_qtab_passes  = passes_before;
  survey_qtab_start   = -1;
  survey_qtab_longest = 0;
  sched_enable(1'b1);
  fork
    refill(queues, 6, 64'd1_000_000_000, 64, 200);
  join_none
  repeat (2000) @(posedge clk);
  start     = cycle;
  survey_on = 1'b1;
  repeat (plusarg_int("survey_cycles", 120000)) @(posedge clk);
  survey_on = 1'b0;
  reg_read(integ_reg(vhq_integ_pkg::IREG_QTAB_SCRUB), scrub);
  disable fork;
  for (int i = 0; i < SURVEY_RAMS; i++) begin
    real idle_share;
    idle_share = real'(survey_idle[i]) / real'(cycle - start);
    $display("SURVEY %0s: %-20s depth %5d idle reads %6.4f passes %0d longest pass %0d cycles",
             test_name, survey_name[i], survey_depth[i], idle_share, survey_passes[i],
             survey_longest[i]);
    if (survey_passes[i] >= 2)
      measure({"scrub_pass_", survey_name[i]}, real'(survey_longest[i]), "cycles", "<= 65536");
  end
  $display("SURVEY %0s: queue table scrub port passes %0d, longest whole pass %0d cycles",
           test_name, int'(scrub[15:0]) - passes_before, survey_qtab_longest);
  measure("scrub_pass_qtab_port", real'(survey_qtab_longest), "cycles", "<= 32768");
  if (survey_qtab_longest == 0) tb_fail("the queue table scrub made no whole pass");
  if (survey_qtab_longest > 32768)
    tb_fail($sformatf("queue table scrub pass of %0d cycles", survey_qtab_longest));
  wait_drain(400000);
endtask

// -----------------------------------------------------------------------------
// Wrapper scrub of every state RAM
// -----------------------------------------------------------------------------
// One RAM of each kind per unit (heap engine 0 for the heap engines) is
// flipped in its last row, which use-case-1 traffic from subscriber 0 leaves
// idle. The flip is found by a scrub read, by a user read or by a user write
// of the row, and the watch below keeps the first of these with its cycle.

localparam int SCRUB_TB_RAMS = 44;

string  scrub_name         [SCRUB_TB_RAMS];
int     scrub_slot         [SCRUB_TB_RAMS];
int     scrub_depth        [SCRUB_TB_RAMS];
int     scrub_copies       [SCRUB_TB_RAMS];
bit     scrub_armed        [SCRUB_TB_RAMS];
longint scrub_planted      [SCRUB_TB_RAMS];
longint scrub_found        [SCRUB_TB_RAMS];
string  scrub_how          [SCRUB_TB_RAMS];
longint scrub_logged       [SCRUB_TB_RAMS];
bit     scrub_undo_on_find;
longint scrub_pass_start   [SCRUB_TB_RAMS];
longint scrub_pass_longest [SCRUB_TB_RAMS];
int     scrub_pass_count   [SCRUB_TB_RAMS];
event   scrub_flip_event   [SCRUB_TB_RAMS];
int     scrub_flip_copy    [SCRUB_TB_RAMS];
bit     scrub_flip_double  [SCRUB_TB_RAMS];

function automatic void integ_scrub_watch(
    input int id, input vhq_ram_pkg::scrub_report_t report, input logic read_corrected,
    input logic read_lost, input int read_row, input logic write_en, input int write_row);
  int row;
  row = scrub_depth[id] - 1;
  if (report.pass_done) begin
    if (scrub_pass_start[id] >= 0 && cycle - scrub_pass_start[id] > scrub_pass_longest[id])
      scrub_pass_longest[id] = cycle - scrub_pass_start[id];
    scrub_pass_start[id] = cycle;
    scrub_pass_count[id]++;
  end
  if (!scrub_armed[id]) return;
  if ((report.corrected || report.uncorrectable) && int'(report.row) == row) begin
    scrub_how[id] = !report.uncorrectable ? "scrub corrected" :
        report.corrected ? "scrub repaired" : "scrub lost";
  end else if ((read_corrected || read_lost) && read_row == row) begin
    scrub_how[id] = read_lost ? "read lost" : "read corrected";
  end else if (write_en && write_row == row) begin
    scrub_how[id] = "rewritten";
  end else begin
    return;
  end
  scrub_found[id] = cycle - scrub_planted[id];
  scrub_armed[id] = 1'b0;
  if (scrub_undo_on_find && scrub_how[id] != "rewritten" && scrub_how[id] != "scrub repaired")
    ->scrub_flip_event[id];
endfunction

function automatic logic [QUEUE_W-1:0] integ_scrub_index(input int id);
  vhq_integ_pkg::scrub_origin_t               origin;
  logic                         [QUEUE_W-1:0] row;
  origin = vhq_integ_pkg::SCRUB_ORIGIN[scrub_slot[id]];
  row    = QUEUE_W'(scrub_depth[id] - 1);
  case (origin.index)
    vhq_integ_pkg::SCRUB_INDEX_ENGINE: return {origin.engine, row[QUEUE_W-4:0]};
    vhq_integ_pkg::SCRUB_INDEX_CLASS:  return {row[QUEUE_W-4:0], origin.engine};
    default:                           return row;
  endcase
endfunction

// Scrub records of the integrity unit as they enter the error log
always @(posedge clk) begin
  if (u_dut.err_valid[ERR_INTEG]) begin
    for (int id = 0; id < SCRUB_TB_RAMS; id++) begin
      vhq_integ_pkg::scrub_origin_t origin;
      origin = vhq_integ_pkg::SCRUB_ORIGIN[scrub_slot[id]];
      if (scrub_logged[id] < 0 && scrub_planted[id] >= 0 &&
          u_dut.err_rec[ERR_INTEG].source == origin.source &&
          u_dut.err_rec[ERR_INTEG].ram == origin.ram &&
          u_dut.err_rec[ERR_INTEG].index == integ_scrub_index(
              id
          ) && u_dut.err_rec[ERR_INTEG].cause inside {ERR_RAM_CORRECTED, ERR_RAM_UNCORRECTED,
                                                      ERR_RAM_REPAIRED})
        scrub_logged[id] = cycle - scrub_planted[id];
    end
  end
end

// The flip toggles data bit 0 of the last row, and bit 1 as well for a double
// flip. Both lie in the first column of macros.
`define INTEG_SCRUB_RAM(ID, NAME, SLOT, PATH, COPIES) \
  initial begin \
    scrub_name[ID]   = NAME; \
    scrub_slot[ID]   = SLOT; \
    scrub_depth[ID]  = PATH.DEPTH; \
    scrub_copies[ID] = COPIES; \
  end \
  always @(posedge clk) \
    integ_scrub_watch(ID, PATH.scrub_report, PATH.rd_corrected, PATH.rd_uncorrectable, \
                      int'(PATH.rd_addr_q), PATH.wr_en, int'(PATH.wr_addr));

`define INTEG_SCRUB_FLOPS(ID, NAME, SLOT, PATH, COPIES) \
  `INTEG_SCRUB_RAM(ID, NAME, SLOT, PATH, COPIES) \
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_scrub_flip_``ID \
    always @(scrub_flip_event[ID]) begin \
      if (scrub_flip_copy[ID] == copy) begin \
        PATH.g_copy[copy].u_array.g_flops.u_flops.mem[scrub_depth[ID] - 1][0] ^= 1'b1; \
        if (scrub_flip_double[ID]) \
          PATH.g_copy[copy].u_array.g_flops.u_flops.mem[scrub_depth[ID] - 1][1] ^= 1'b1; \
      end \
    end \
  end

`define INTEG_SCRUB_GRID(ID, NAME, SLOT, PATH, COPIES, TILE, TILE_ROWS) \
  `INTEG_SCRUB_RAM(ID, NAME, SLOT, PATH, COPIES) \
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_scrub_flip_``ID \
    always @(scrub_flip_event[ID]) begin \
      if (scrub_flip_copy[ID] == copy) begin \
        PATH.g_copy[copy].u_array.g_tiles.g_row[TILE].g_col[0].g_macro.u_macro.mem[ \
            (scrub_depth[ID] - 1) % TILE_ROWS][0] ^= 1'b1; \
        if (scrub_flip_double[ID]) \
          PATH.g_copy[copy].u_array.g_tiles.g_row[TILE].g_col[0].g_macro.u_macro.mem[ \
              (scrub_depth[ID] - 1) % TILE_ROWS][1] ^= 1'b1; \
      end \
    end \
  end

// The paths and tiles below are those of the full build, so the RAMs are
// watched only there.
localparam bit SCRUB_TB_FULL = (NUM_SUBS == 2048) && GATES_EN && STATS_EN;

if (SCRUB_TB_FULL) begin : g_scrub_rams
  `INTEG_SCRUB_GRID(0, "class row", vhq_integ_pkg::SCRUB_CSEL + 0, u_dut.u_csel.u_ram, 1, 15, 128)
  `INTEG_SCRUB_GRID(1, "deferred next", vhq_integ_pkg::SCRUB_CSEL + 1, u_dut.u_csel.u_defer.u_next,
                    1, 15, 128)
  `INTEG_SCRUB_GRID(2, "look-ahead", vhq_integ_pkg::SCRUB_CSEL + 2, u_dut.u_csel.u_defer.u_look, 1,
                    15, 128)
  `INTEG_SCRUB_GRID(3, "DWRR bank 0", vhq_integ_pkg::SCRUB_DWRR + 0, u_dut.u_dwrr.g_bank[0].u_bank,
                    1, 16, 128)
  `INTEG_SCRUB_GRID(4, "DWRR bank 1", vhq_integ_pkg::SCRUB_DWRR + 1, u_dut.u_dwrr.g_bank[1].u_bank,
                    1, 16, 128)
  `INTEG_SCRUB_GRID(5, "DWRR bank 2", vhq_integ_pkg::SCRUB_DWRR + 2, u_dut.u_dwrr.g_bank[2].u_bank,
                    1, 16, 128)
  `INTEG_SCRUB_GRID(6, "DWRR bank 3", vhq_integ_pkg::SCRUB_DWRR + 3, u_dut.u_dwrr.g_bank[3].u_bank,
                    1, 16, 128)
  `INTEG_SCRUB_GRID(7, "DWRR link", vhq_integ_pkg::SCRUB_DWRR + 4, u_dut.u_dwrr.u_link, 1, 16, 128)
  `INTEG_SCRUB_GRID(8, "DWRR owner", vhq_integ_pkg::SCRUB_DWRR + 5, u_dut.u_dwrr.u_owner, 1, 16,
                    128)
  `INTEG_SCRUB_GRID(9, "DWRR free list", vhq_integ_pkg::SCRUB_DWRR + 6, u_dut.u_dwrr.u_free.u_ram,
                    1, 16, 128)
  `INTEG_SCRUB_GRID(10, "DWRR group", vhq_integ_pkg::SCRUB_DWRR + 7, u_dut.u_dwrr.u_group, 1, 1,
                    128)
  `INTEG_SCRUB_GRID(11, "DWRR quantum", vhq_integ_pkg::SCRUB_DWRR + 8,
                    u_dut.u_dwrr.u_refile.u_quantum, 1, 15, 128)
  `INTEG_SCRUB_GRID(12, "subscriber bank 0", vhq_integ_pkg::SCRUB_RECONF + 0,
                    u_dut.u_reconf.u_sub_ram.g_bank[0].u_ram, 2, 15, 128)
  `INTEG_SCRUB_GRID(13, "subscriber bank 1", vhq_integ_pkg::SCRUB_RECONF + 1,
                    u_dut.u_reconf.u_sub_ram.g_bank[1].u_ram, 2, 15, 128)
  `INTEG_SCRUB_GRID(14, "group bank 0", vhq_integ_pkg::SCRUB_RECONF + 2,
                    u_dut.u_reconf.u_group_ram.g_bank[0].u_ram, 2, 1, 128)
  `INTEG_SCRUB_GRID(15, "group bank 1", vhq_integ_pkg::SCRUB_RECONF + 3,
                    u_dut.u_reconf.u_group_ram.g_bank[1].u_ram, 2, 1, 128)
  `INTEG_SCRUB_GRID(16, "mode move", vhq_integ_pkg::SCRUB_MOVE, u_dut.u_mode_move.u_last_head, 1, 1,
                    128)
  `INTEG_SCRUB_GRID(17, "sub buckets", vhq_integ_pkg::SCRUB_SHAPER + 0,
                    u_dut.u_shaper.u_bucket.u_sub_ram, 1, 15, 128)
  `INTEG_SCRUB_GRID(18, "group buckets", vhq_integ_pkg::SCRUB_SHAPER + 1,
                    u_dut.u_shaper.u_bucket.u_group_ram, 1, 1, 128)
  `INTEG_SCRUB_GRID(19, "wheel slots", vhq_integ_pkg::SCRUB_SHAPER + 2,
                    u_dut.u_shaper.u_wheel.u_head_ram, 1, 7, 128)
  `INTEG_SCRUB_GRID(20, "wheel elements", vhq_integ_pkg::SCRUB_SHAPER + 3,
                    u_dut.u_shaper.u_wheel.u_elem_ram, 1, 33, 128)
  `INTEG_SCRUB_GRID(21, "sub map 0", vhq_integ_pkg::SCRUB_SHAPER + 4,
                    u_dut.u_shaper.u_map.g_bank[0].u_sub_ram, 1, 15, 128)
  `INTEG_SCRUB_GRID(22, "sub map 1", vhq_integ_pkg::SCRUB_SHAPER + 5,
                    u_dut.u_shaper.u_map.g_bank[1].u_sub_ram, 1, 15, 128)
  `INTEG_SCRUB_FLOPS(23, "group map 0", vhq_integ_pkg::SCRUB_SHAPER + 6,
                     u_dut.u_shaper.u_map.g_bank[0].u_group_ram, 1)
  `INTEG_SCRUB_FLOPS(24, "group map 1", vhq_integ_pkg::SCRUB_SHAPER + 7,
                     u_dut.u_shaper.u_map.g_bank[1].u_group_ram, 1)
  `INTEG_SCRUB_GRID(25, "gate list 0", vhq_integ_pkg::SCRUB_GATE + 0,
                    u_dut.g_gates.u_gate.g_bank[0].u_list_ram, 1, 31, 128)
  `INTEG_SCRUB_GRID(26, "gate list 1", vhq_integ_pkg::SCRUB_GATE + 1,
                    u_dut.g_gates.u_gate.g_bank[1].u_list_ram, 1, 31, 128)
  `INTEG_SCRUB_GRID(27, "statistics 0", vhq_integ_pkg::SCRUB_STATS + 0,
                    u_dut.g_stats.u_stats.g_ram[0].u_ram, 1, 15, 128)
  `INTEG_SCRUB_GRID(28, "statistics 1", vhq_integ_pkg::SCRUB_STATS + 1,
                    u_dut.g_stats.u_stats.g_ram[1].u_ram, 1, 15, 128)
  `INTEG_SCRUB_GRID(29, "statistics 2", vhq_integ_pkg::SCRUB_STATS + 2,
                    u_dut.g_stats.u_stats.g_ram[2].u_ram, 1, 15, 128)
  `INTEG_SCRUB_GRID(30, "statistics 3", vhq_integ_pkg::SCRUB_STATS + 3,
                    u_dut.g_stats.u_stats.g_ram[3].u_ram, 1, 15, 128)
  `INTEG_SCRUB_GRID(31, "statistics 4", vhq_integ_pkg::SCRUB_STATS + 4,
                    u_dut.g_stats.u_stats.g_ram[4].u_ram, 1, 15, 128)
  `INTEG_SCRUB_GRID(32, "statistics 5", vhq_integ_pkg::SCRUB_STATS + 5,
                    u_dut.g_stats.u_stats.g_ram[5].u_ram, 1, 15, 128)
  `INTEG_SCRUB_GRID(33, "statistics 6", vhq_integ_pkg::SCRUB_STATS + 6,
                    u_dut.g_stats.u_stats.g_ram[6].u_ram, 1, 15, 128)
  `INTEG_SCRUB_GRID(34, "statistics 7", vhq_integ_pkg::SCRUB_STATS + 7,
                    u_dut.g_stats.u_stats.g_ram[7].u_ram, 1, 15, 128)
  `INTEG_SCRUB_FLOPS(35, "error log", vhq_integ_pkg::SCRUB_ERRLOG, u_dut.u_errlog.u_ram, 1)
  `INTEG_SCRUB_GRID(36, "integ backlog", vhq_integ_pkg::SCRUB_INTEG + 0,
                    u_dut.u_integ.u_watch.u_backlog, 1, 1, 128)
  `INTEG_SCRUB_GRID(37, "integ age", vhq_integ_pkg::SCRUB_INTEG + 1, u_dut.u_integ.u_watch.u_age, 1,
                    1, 128)
  `INTEG_SCRUB_GRID(38, "heap 0 map", vhq_integ_pkg::SCRUB_HEAP + 0, u_dut.g_heap[0].u_heap.u_map,
                    1, 15, 128)
  `INTEG_SCRUB_GRID(39, "heap 0 free list", vhq_integ_pkg::SCRUB_HEAP + 1,
                    u_dut.g_heap[0].u_heap.u_free.u_ram, 1, 2, 128)
  `INTEG_SCRUB_FLOPS(40, "heap 0 level 1", vhq_integ_pkg::SCRUB_HEAP + 2,
                     u_dut.g_heap[0].u_heap.u_tree.g_level[1].u_ram, 1)
  `INTEG_SCRUB_GRID(41, "heap 0 level 2", vhq_integ_pkg::SCRUB_HEAP + 3,
                    u_dut.g_heap[0].u_heap.u_tree.g_level[2].u_ram, 1, 0, 32)
  `INTEG_SCRUB_GRID(42, "heap 0 level 3", vhq_integ_pkg::SCRUB_HEAP + 4,
                    u_dut.g_heap[0].u_heap.u_tree.g_level[3].u_ram, 1, 0, 32)
  `INTEG_SCRUB_GRID(43, "heap 0 level 4", vhq_integ_pkg::SCRUB_HEAP + 5,
                    u_dut.g_heap[0].u_heap.u_tree.g_level[4].u_ram, 1, 1, 32)
end

`undef INTEG_SCRUB_GRID
`undef INTEG_SCRUB_FLOPS
`undef INTEG_SCRUB_RAM

task automatic integ_scrub_clear();
  for (int id = 0; id < SCRUB_TB_RAMS; id++) begin
    scrub_armed[id]        = 1'b0;
    scrub_planted[id]      = -1;
    scrub_found[id]        = -1;
    scrub_logged[id]       = -1;
    scrub_how[id]          = "not found";
    scrub_pass_start[id]   = -1;
    scrub_pass_longest[id] = 0;
    scrub_pass_count[id]   = 0;
  end
endtask

task automatic integ_scrub_plant(input bit double_flip);
  for (int id = 0; id < SCRUB_TB_RAMS; id++) begin
    scrub_flip_copy[id]   = 0;
    scrub_flip_double[id] = double_flip;
    scrub_planted[id]     = cycle;
    scrub_armed[id]       = 1'b1;
    ->scrub_flip_event[id];
  end
endtask

// The run goes on for hold cycles from the plant, or longer until every flip
// is found, so that each RAM makes whole passes to be timed.
task automatic integ_scrub_wait(input longint limit, input longint hold);
  longint start;
  bit     waiting;
  start = cycle;
  do begin
    @(posedge clk);
    waiting = 1'b0;
    foreach (scrub_armed[id]) waiting |= scrub_armed[id];
  end while ((waiting && cycle - start < limit) || cycle - start < hold);
  // scrub records follow the finds at one per 32 cycles
  repeat (64 * SCRUB_TB_RAMS) @(posedge clk);
endtask

// The log holds fewer records than the flips make, so it is read twice and
// the records of the flips are taken out of the closing check.
task automatic integ_scrub_collect();
  errlog_collect();
  repeat (1000) @(posedge clk);
  errlog_collect();
  errlog_count[ERR_RAM_CORRECTED]   = 0;
  errlog_count[ERR_RAM_UNCORRECTED] = 0;
  errlog_count[ERR_RAM_REPAIRED]    = 0;
endtask

// Every flip must be found within the specification's pass of 65,536 cycles,
// and a flip found by the scrub must reach the log as a record.
task automatic integ_scrub_report(input string kind);
  longint slowest;
  string  line;
  slowest = 0;
  for (int id = 0; id < SCRUB_TB_RAMS; id++) begin
    line = $sformatf(
        "SCRUB %0s: %0s, depth %0d, %0s after %0d cycles,",
        kind,
        scrub_name[id],
        scrub_depth[id],
        scrub_how[id],
        scrub_found[id]
    );
    $display("%0s logged after %0d, longest pass %0d in %0d", line, scrub_logged[id],
             scrub_pass_longest[id], scrub_pass_count[id]);
    if (scrub_found[id] < 0 || scrub_found[id] > 65536)
      tb_fail($sformatf("%0s flip in %0s not found within 65,536 cycles", kind, scrub_name[id]));
    else if (scrub_found[id] > slowest) slowest = scrub_found[id];
    if (scrub_how[id].substr(0, 4) == "scrub" && scrub_logged[id] < 0)
      tb_fail($sformatf("%0s flip in %0s found by the scrub but not logged", kind, scrub_name[id]));
    if (kind == "double" && scrub_copies[id] == 1 && scrub_how[id] inside {"scrub corrected",
                                                                           "read corrected"})
      tb_fail($sformatf("double flip in %0s reported as corrected", scrub_name[id]));
    if (kind == "double" && scrub_copies[id] == 2 && scrub_how[id] inside {"scrub lost",
                                                                           "read lost"})
      tb_fail($sformatf("double flip in one copy of %0s reported as lost", scrub_name[id]));
    if (scrub_pass_count[id] >= 2)
      measure({"scrub_pass_", scrub_name[id]}, real'(scrub_pass_longest[id]), "cycles", "<= 65536");
  end
  measure({"scrub_", kind, "_found_slowest"}, real'(slowest), "cycles", "<= 65536");
endtask

// Decisions of a use-case-1 window, with single flips planted in every RAM at
// cycle 1,000. The run goes on past the window until every flip is found.
task automatic integ_scrub_window(input int seed, input int cycles, input bit with_flips,
                                  output longint decisions_made);
  int     queues[$];
  longint first;
  process::self().srandom(seed);
  integ_uc1_setup(0, queues);
  integ_scrub_clear();
  sched_enable(1'b1);
  first = ref_model.dequeued;
  fork
    refill(queues, 6, 64'd1_000_000_000, 64, 200);
  join_none
  for (int step = 0; step < cycles; step++) begin
    @(posedge clk);
    if (with_flips && step == 1000) integ_scrub_plant(1'b0);
  end
  decisions_made = ref_model.dequeued - first;
  if (with_flips) integ_scrub_wait(65536, 0);
  disable fork;
endtask

task automatic test_integ_scrub_single();
  longint clean;
  longint flipped;
  int     window;
  if (!SCRUB_TB_FULL) tb_fail("the scrub tests need the full build");
  window = plusarg_int("window", 20000);
  scrub_undo_on_find = 1'b0;
  integ_scrub_window(13, 300, 1'b0, clean);
  integ_scrub_window(13, window, 1'b0, clean);
  integ_scrub_window(13, window, 1'b1, flipped);
  measure("scrub_decisions_without_flips", real'(clean), "decisions", "equal with flips");
  measure("scrub_decisions_with_flips", real'(flipped), "decisions", "equal without flips");
  if (clean != flipped)
    tb_fail($sformatf("%0d decisions with single flips in every RAM, %0d without", flipped, clean));
  integ_scrub_report("single");
  wait_drain(400000);
  errlog_collect();
  if (errlog_count[ERR_RAM_UNCORRECTED] != 0) tb_fail("a single-bit flip was uncorrectable");
  integ_scrub_collect();
endtask

// Double flips in copy 0 of every RAM under use-case-1 traffic. A lost row is
// flipped back as soon as it is found, so the traffic never reads it.
task automatic test_integ_scrub_double();
  int queues[$];
  if (!SCRUB_TB_FULL) tb_fail("the scrub tests need the full build");
  integ_uc1_setup(0, queues);
  integ_scrub_clear();
  scrub_undo_on_find   = 1'b1;
  integ_rebuild_follow = 1'b1;
  sched_enable(1'b1);
  fork
    refill(queues, 6, 64'd1_000_000_000, 64, 200);
  join_none
  repeat (2000) @(posedge clk);
  integ_scrub_plant(1'b1);
  integ_scrub_wait(65536, plusarg_int("scrub_hold", 65536));
  disable fork;
  scrub_undo_on_find = 1'b0;
  integ_scrub_report("double");
  wait_drain(400000);
  integ_rebuild_follow = 1'b0;
  integ_scrub_collect();

  // rebuild records are checked against the ones the model followed
  measure("rebuilds_followed", real'(integ_rebuilds_followed), "groups", "every rebuild record");
  if (errlog_count[ERR_REBUILD] > integ_rebuilds_followed)
    tb_fail($sformatf(
            "%0d rebuild records in the log, %0d seen as they were made",
            errlog_count[ERR_REBUILD],
            integ_rebuilds_followed
            ));
  errlog_count[ERR_REBUILD] = 0;
endtask

// -----------------------------------------------------------------------------
// Stored-row backdoor
// -----------------------------------------------------------------------------
// Rows are read, written or flipped in the storage of one copy, with data and
// check bits as stored. At full size every RAM below is a grid of 128 x 64
// register files except the heap root, which is a flop array, so the
// references are elaborated only when NUM_SUBS is 2,048.

typedef enum int {
  BACKDOOR_RING_BANK,
  BACKDOOR_RING_LINK,
  BACKDOOR_HEAP_MAP,
  BACKDOOR_HEAP_ROOT,
  BACKDOOR_SUB_BANK,
  BACKDOOR_GROUP_BANK,
  BACKDOOR_STATS
} backdoor_ram_e;

typedef enum int {
  BACKDOOR_READ,
  BACKDOOR_WRITE,
  BACKDOOR_FLIP
} backdoor_op_e;

localparam int RING_ENTRY_W = vhq_dwrr_pkg::ENTRY_W;
localparam int RING_SUB_LSB = RING_ENTRY_W - SUB_W;
localparam int RING_LINK_W = 12;
localparam int HEAP_MAP_W = 53;
localparam int HEAP_ROW_W = vhq_heap_pkg::ROW_W;
localparam int SUB_CFG_W = 82;
localparam int GROUP_CFG_W = 35;
localparam int STATS_ROW_W = 128;

backdoor_ram_e backdoor_ram;
backdoor_op_e  backdoor_op;
int            backdoor_index;
int            backdoor_row;
int            backdoor_width;
int            backdoor_stored;
int            backdoor_bit;
int            backdoor_second_bit;
integ_row_t    backdoor_data;
int            backdoor_hits;
int            backdoor_misfits;
event          backdoor_go;

`define INTEG_TILE_CELL(WRAPPER, COPY) \
  WRAPPER.g_copy[COPY].u_array.g_tiles.g_row[tile_row].g_col[tile_col].g_macro.u_macro.mem[ \
      backdoor_row % 128][b % 64]

`define INTEG_BACKDOOR_GRID(NAME, RAM, INDEX, WRAPPER, COPY, TILE_ROWS, TILE_COLS) \
  for (genvar tile_row = 0; tile_row < TILE_ROWS; tile_row++) begin : NAME \
    for (genvar tile_col = 0; tile_col < TILE_COLS; tile_col++) begin : g_col \
      always @(backdoor_go) begin \
        if (backdoor_ram == RAM && backdoor_index == INDEX && \
            backdoor_row / 128 == tile_row) begin \
          backdoor_hits++; \
          if (WRAPPER.WIDTH != backdoor_width || backdoor_row >= WRAPPER.DEPTH || \
              vhq_ram_pkg::store_kind(WRAPPER.DEPTH, backdoor_stored) != \
              vhq_ram_pkg::STORE_RF_128X64) begin \
            backdoor_misfits++; \
          end else begin \
            for (int b = 64 * tile_col; b < 64 * tile_col + 64 && b < backdoor_stored; b++) begin \
              case (backdoor_op) \
                BACKDOOR_READ:  backdoor_data[b] = `INTEG_TILE_CELL(WRAPPER, COPY); \
                BACKDOOR_WRITE: `INTEG_TILE_CELL(WRAPPER, COPY) = backdoor_data[b]; \
                default: \
                  if (b == backdoor_bit || b == backdoor_second_bit) \
                    `INTEG_TILE_CELL(WRAPPER, COPY) ^= 1'b1; \
              endcase \
            end \
          end \
        end \
      end \
    end \
  end

if (NUM_SUBS == SUBS_MAX) begin : g_backdoor
  for (genvar bank = 0; bank < 4; bank++) begin : g_ring
    `INTEG_BACKDOOR_GRID(g_grid, BACKDOOR_RING_BANK, bank, u_dut.u_dwrr.g_bank[bank].u_bank, 0, 17,
                         3)
  end
  `INTEG_BACKDOOR_GRID(g_link, BACKDOOR_RING_LINK, 0, u_dut.u_dwrr.u_link, 0, 17, 1)

  for (genvar engine = 0; engine < HEAPS_MAX; engine++) begin : g_heap
    `INTEG_BACKDOOR_GRID(g_map, BACKDOOR_HEAP_MAP, engine, u_dut.g_heap[engine].u_heap.u_map, 0, 16,
                         1)

    // the root level is one row of flops, flipped only
    always @(backdoor_go) begin
      if (backdoor_ram == BACKDOOR_HEAP_ROOT && backdoor_index == engine) begin
        backdoor_hits++;
        if (u_dut.g_heap[engine].u_heap.u_tree.g_level[1].u_ram.WIDTH != backdoor_width ||
            backdoor_op != BACKDOOR_FLIP || backdoor_row != 0)
          backdoor_misfits++;
        else begin
          u_dut.g_heap[engine].u_heap.u_tree.g_level[1].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[
              0][backdoor_bit] ^= 1'b1;
          u_dut.g_heap[engine].u_heap.u_tree.g_level[1].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[
              0][backdoor_second_bit] ^= 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_cfg
    for (genvar copy = 0; copy < 2; copy++) begin : g_copy
      `INTEG_BACKDOOR_GRID(g_sub, BACKDOOR_SUB_BANK, 2 * bank + copy,
                           u_dut.u_reconf.u_sub_ram.g_bank[bank].u_ram, copy, 16, 2)
      `INTEG_BACKDOOR_GRID(g_group, BACKDOOR_GROUP_BANK, 2 * bank + copy,
                           u_dut.u_reconf.u_group_ram.g_bank[bank].u_ram, copy, 2, 1)
    end
  end

  if (STATS_EN) begin : g_stats
    for (genvar class_index = 0; class_index < CLASSES; class_index++) begin : g_class
      `INTEG_BACKDOOR_GRID(g_grid, BACKDOOR_STATS, class_index,
                           u_dut.g_stats.u_stats.g_ram[class_index].u_ram, 0, 16, 3)
    end
  end
end

// Swap of the subtree keys of two root entries, for the auditor test of heap
// order
localparam int AUDIT_KEYS_W = $bits(vhq_heap_pkg::heap_keys_t);
localparam int AUDIT_ENTRY_W = vhq_heap_pkg::ENTRY_W;

int   audit_swap_engine;
bit   audit_swap_done;
event audit_swap_go;

if (NUM_SUBS == SUBS_MAX) begin : g_audit_heap
  for (genvar engine = 0; engine < HEAPS_MAX; engine++) begin : g_engine
    always @(audit_swap_go) begin
      if (audit_swap_engine == engine) begin
        integ_row_t stored;
        integ_row_t data;
        stored = '0;
        stored = integ_row_t'(
            u_dut.g_heap[engine].u_heap.u_tree.g_level[1].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[
            0]);
        data = stored;
        if (u_dut.g_heap[engine].u_heap.u_tree.g_level[1].u_ram.WIDTH == HEAP_ROW_W &&
            integ_row_clean(
                stored, HEAP_ROW_W
            )) begin
          for (int i = 0; i < 4 && !audit_swap_done; i++) begin
            for (int j = i + 1; j < 4 && !audit_swap_done; j++) begin
              if (data[i*AUDIT_ENTRY_W+:AUDIT_KEYS_W] == data[j*AUDIT_ENTRY_W+:AUDIT_KEYS_W])
                continue;
              data[i*AUDIT_ENTRY_W+:AUDIT_KEYS_W] = stored[j*AUDIT_ENTRY_W+:AUDIT_KEYS_W];
              data[j*AUDIT_ENTRY_W+:AUDIT_KEYS_W] = stored[i*AUDIT_ENTRY_W+:AUDIT_KEYS_W];
              audit_swap_done = 1'b1;
            end
          end
        end
        if (audit_swap_done)
          u_dut.g_heap[engine].u_heap.u_tree.g_level[1].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[
              0] = integ_encode(
            data, HEAP_ROW_W
          );
      end
    end
  end
end

`undef INTEG_BACKDOOR_GRID
`undef INTEG_TILE_CELL

// The storage is touched between clock edges, away from the RAM ports. A
// flip inverts two bits at once, so no read can repair the first alone.
task automatic backdoor(input backdoor_ram_e ram, input int index, input int row, input int width,
                        input backdoor_op_e op, inout integ_row_t data, input bit same_edge = 1'b0);
  int columns;
  if (NUM_SUBS != SUBS_MAX) begin
    tb_fail("the RAM backdoor needs NUM_SUBS at 2,048");
    return;
  end
  if (!same_edge) @(negedge clk);
  backdoor_ram        = ram;
  backdoor_op         = op;
  backdoor_index      = index;
  backdoor_row        = row;
  backdoor_width      = width;
  backdoor_stored     = int'(vhq_ram_pkg::stored_width(width));
  backdoor_bit        = 3;
  backdoor_second_bit = 10;
  backdoor_data       = data;
  backdoor_hits       = 0;
  backdoor_misfits    = 0;
  ->backdoor_go;
  #0;
  columns = (ram == BACKDOOR_HEAP_ROOT) ? 1 : (backdoor_stored + 63) / 64;
  if (backdoor_hits != columns || backdoor_misfits != 0)
    tb_fail($sformatf(
            "backdoor %0s %0d row %0d reached %0d of %0d tile columns, %0d misfits",
            ram.name(),
            index,
            row,
            backdoor_hits,
            columns,
            backdoor_misfits
            ));
  data = backdoor_data;
endtask

// Bits 3 and 10 lie in segment 0 of every row here, which then cannot be
// corrected in that copy.
task automatic backdoor_double_flip(input backdoor_ram_e ram, input int index, input int row,
                                    input int width);
  integ_row_t unused;
  unused = '0;
  backdoor(ram, index, row, width, BACKDOOR_FLIP, unused);
endtask

task automatic backdoor_read(input backdoor_ram_e ram, input int index, input int row,
                             input int width, output integ_row_t data, output bit clean,
                             input bit same_edge = 1'b0);
  data = '0;
  backdoor(ram, index, row, width, BACKDOOR_READ, data, same_edge);
  clean = integ_row_clean(data, width);
endtask

// A consistent code word, so no read flags it. Written in the time step of
// the read that came before it, so no write of the design falls between.
task automatic backdoor_write(input backdoor_ram_e ram, input int index, input int row,
                              input int width, input integ_row_t data);
  integ_row_t stored;
  stored = integ_encode(data, width);
  backdoor(ram, index, row, width, BACKDOOR_WRITE, stored, 1'b1);
endtask

// -----------------------------------------------------------------------------
// Ring and heap watches
// -----------------------------------------------------------------------------

// next write of an entry of a marked subscriber into a DWRR bank
bit            ring_seek_on;
bit            ring_seek_sub       [SUBS_MAX];
int            ring_seek_bank;
int            ring_seek_row;
int            ring_seek_found_sub;

// writes by the design to a row with a planted fault
backdoor_ram_e rewrite_ram;
int            rewrite_index;
int            rewrite_row;
bit            rewrite_on;
bit            rewrite_seen;

// A user read of the engine names a live entry as well as a write does, and
// its data is valid in the cycle after the read.
for (genvar bank = 0; bank < 4; bank++) begin : g_ring_watch
  bit read_last;
  int read_row;

  always @(posedge clk) begin
    if (ring_seek_on && read_last &&
        ring_seek_sub[int'(u_dut.u_dwrr.g_bank[bank].u_bank.rd_data[RING_SUB_LSB+:SUB_W])]) begin
      ring_seek_on        = 1'b0;
      ring_seek_bank      = bank;
      ring_seek_row       = read_row;
      ring_seek_found_sub = int'(u_dut.u_dwrr.g_bank[bank].u_bank.rd_data[RING_SUB_LSB+:SUB_W]);
    end
    read_last = u_dut.u_dwrr.g_bank[bank].u_bank.rd_en;
    read_row  = int'(u_dut.u_dwrr.g_bank[bank].u_bank.rd_addr);

    if (u_dut.u_dwrr.g_bank[bank].u_bank.wr_en) begin
      if (ring_seek_on &&
          ring_seek_sub[int'(u_dut.u_dwrr.g_bank[bank].u_bank.wr_data[RING_SUB_LSB+:SUB_W])]) begin
        ring_seek_on        = 1'b0;
        ring_seek_bank      = bank;
        ring_seek_row       = int'(u_dut.u_dwrr.g_bank[bank].u_bank.wr_addr);
        ring_seek_found_sub = int'(u_dut.u_dwrr.g_bank[bank].u_bank.wr_data[RING_SUB_LSB+:SUB_W]);
      end
      if (rewrite_on && rewrite_ram == BACKDOOR_RING_BANK && rewrite_index == bank &&
          int'(u_dut.u_dwrr.g_bank[bank].u_bank.wr_addr) == rewrite_row)
        rewrite_seen = 1'b1;
    end
  end
end

always @(posedge clk) begin
  if (rewrite_on && rewrite_ram == BACKDOOR_RING_LINK && u_dut.u_dwrr.u_link.wr_en &&
      int'(u_dut.u_dwrr.u_link.wr_addr) == rewrite_row)
    rewrite_seen = 1'b1;
end

for (genvar engine = 0; engine < HEAPS_MAX; engine++) begin : g_map_watch
  always @(posedge clk) begin
    if (rewrite_on && rewrite_ram == BACKDOOR_HEAP_MAP && rewrite_index == engine &&
        u_dut.g_heap[engine].u_heap.u_map.wr_en &&
        int'(u_dut.g_heap[engine].u_heap.u_map.wr_addr) == rewrite_row)
      rewrite_seen = 1'b1;
  end
end

function automatic void ring_seek_arm(input int subs[$]);
  foreach (ring_seek_sub[s]) ring_seek_sub[s] = 1'b0;
  foreach (subs[i]) ring_seek_sub[subs[i]] = 1'b1;
  ring_seek_bank = -1;
  ring_seek_on   = 1'b1;
endfunction

task automatic ring_seek(input int subs[$], input longint limit, output int bank, output int row,
                         output int sub);
  longint start;
  ring_seek_arm(subs);
  start = cycle;
  while (ring_seek_on && cycle - start < limit) @(posedge clk);
  ring_seek_on = 1'b0;
  bank = ring_seek_bank;
  row = ring_seek_row;
  sub = ring_seek_found_sub;
  if (bank < 0)
    tb_fail($sformatf("no ring entry of the marked subscribers written in %0d cycles", limit));
endtask

// -----------------------------------------------------------------------------
// Record watches
// -----------------------------------------------------------------------------
// A watch takes the first record that enters the log with its cause and, where
// not -1, its source, RAM and index. Records after `record_trace_from` are
// kept as text for the run's report.

typedef struct {
  int     cause;
  int     source;
  int     ram;
  int     index;
  longint seen;
} record_watch_t;

record_watch_t record_watches    [$];
longint        record_trace_from;
string         record_trace      [$];

initial record_trace_from = -1;

always @(posedge clk) begin
  for (int source = 0; source < ERR_SOURCES; source++) begin
    if (!u_dut.err_valid[source]) continue;
    foreach (record_watches[w]) begin
      if (record_watches[w].seen >= 0) continue;
      if (int'(u_dut.err_rec[source].cause) != record_watches[w].cause) continue;
      if (record_watches[w].source >= 0 &&
          int'(u_dut.err_rec[source].source) != record_watches[w].source)
        continue;
      if (record_watches[w].ram >= 0 && int'(u_dut.err_rec[source].ram) != record_watches[w].ram)
        continue;
      if (record_watches[w].index >= 0 &&
          int'(u_dut.err_rec[source].index) != record_watches[w].index)
        continue;
      record_watches[w].seen = cycle;
    end
    if (record_trace_from >= 0 && record_trace.size() < 24)
      record_trace.push_back($sformatf(
                             "cycle %0d (+%0d): cause %0d source %0d ram %0d index %0d",
                             cycle,
                             cycle - record_trace_from,
                             u_dut.err_rec[source].cause,
                             u_dut.err_rec[source].source,
                             u_dut.err_rec[source].ram,
                             u_dut.err_rec[source].index
                             ));
  end
end

function automatic int watch_record(input int cause, input int source, input int ram,
                                    input int index);
  record_watches.push_back('{cause: cause, source: source, ram: ram, index: index, seen: -1});
  return record_watches.size() - 1;
endfunction

function automatic void watch_clear();
  record_watches.delete();
  record_trace.delete();
  record_trace_from = -1;
endfunction

task automatic watch_wait(input int watch, input longint until_cycle);
  while (record_watches[watch].seen < 0 && cycle < until_cycle) @(posedge clk);
endtask

function automatic void trace_print();
  foreach (record_trace[i]) $display("INTEG %0s record %0s", test_name, record_trace[i]);
endfunction

// Records a fault explains are checked by its test and taken off the closing
// log check.
function automatic void errlog_forget_faults();
  errlog_count[ERR_RAM_CORRECTED]   = 0;
  errlog_count[ERR_RAM_UNCORRECTED] = 0;
  errlog_count[ERR_RAM_REPAIRED]    = 0;
  errlog_count[ERR_AUDIT]           = 0;
  errlog_count[ERR_WATCHDOG]        = 0;
  errlog_count[ERR_REBUILD]         = 0;
endfunction

// Error log collection that ends cleanly between runs, never inside an
// AXI access
bit integ_poll_run;
bit integ_poll_busy;

task automatic integ_poll();
  while (integ_poll_run) begin
    repeat (400) @(posedge clk);
    if (integ_poll_run) errlog_collect();
  end
  integ_poll_busy = 1'b0;
endtask

task automatic integ_poll_start();
  integ_poll_run  = 1'b1;
  integ_poll_busy = 1'b1;
  fork
    integ_poll();
  join_none
endtask

task automatic integ_poll_stop();
  integ_poll_run = 1'b0;
  wait (!integ_poll_busy);
endtask

// -----------------------------------------------------------------------------
// Use case 2 at the top level
// -----------------------------------------------------------------------------
// Use-case-1 traffic with modes mixed, every port at 10 Gb/s, runs twice
// from reset with the same seed, once clean and once with a fault planted
// after the warm-up. The fault must be found within one scrub pass and its
// group rebuilt within 4,096 cycles after that, and every other port must
// keep 90% of the decisions of the clean run over the window that starts
// at the fault.

typedef enum int {
  UC2_RING_FLIP,
  UC2_HEAP_FLIP,
  UC2_RING_LINK,
  UC2_HEAP_LINK,
  UC2_RING_TWICE,
  UC2_RING_LOOP,
  UC2_RING_CROSS,
  UC2_HEAP_KEYS
} uc2_fault_e;

// port 9 group 0 is DWRR (subscribers 72 to 75, and 76 to 79 for a broken
// link), port 3 group 0 is WF2Q+ (subscribers 24 to 27)
localparam int UC2_RING_PORT = 9;
localparam int UC2_HEAP_PORT = 3;
localparam int UC2_WARM_CYCLES = 3000;
localparam int UC2_EXTRA_FRAMES = 18;
localparam int UC2_LINK_SUBS = 8;

// A subscriber keeps the head for about 15 frames of its 2,048-byte quantum,
// so a round of eight at 10 Gb/s takes about 6,000 cycles.
localparam int UC2_LINK_SEEK_CYCLES = 30000;

// A link pointing into the upper half of the blocks, which the traffic here
// never allocates
task automatic ring_link_break(input int block, output bit planted);
  integ_row_t link;
  bit         clean;
  backdoor_read(BACKDOOR_RING_LINK, 0, block, RING_LINK_W, link, clean);
  planted = clean;
  if (!clean) begin
    tb_fail($sformatf("link row %0d is not a clean code word before the fault", block));
    return;
  end
  link[RING_LINK_W-1:0] ^= 12'h400;
  backdoor_write(BACKDOOR_RING_LINK, 0, block, RING_LINK_W, link);
endtask

// The map row of one child copied over that of another, a valid code word
// that points the second child at the first child's slot
task automatic heap_map_break(input int engine, input int from_sub, input int to_sub,
                              output bit planted);
  integ_row_t from_row;
  integ_row_t to_row;
  bit         from_clean;
  bit         to_clean;
  backdoor_read(BACKDOOR_HEAP_MAP, engine, from_sub, HEAP_MAP_W, from_row, from_clean);
  backdoor_read(BACKDOOR_HEAP_MAP, engine, to_sub, HEAP_MAP_W, to_row, to_clean, 1'b1);
  planted = from_clean && to_clean;
  if (!planted) begin
    tb_fail($sformatf(
            "map rows %0d and %0d of engine %0d are not clean code words", from_sub, to_sub, engine
            ));
    return;
  end
  backdoor_write(BACKDOOR_HEAP_MAP, engine, to_sub, HEAP_MAP_W, from_row);
endtask

// True when any position of the block holds an entry of the listed
// subscribers, which a freed block may still show
task automatic ring_block_holds(input int block, input int subs[$], output bit holds);
  integ_row_t entry;
  bit         clean;
  holds = 1'b0;
  for (int bank = 0; bank < 4; bank++) begin
    backdoor_read(BACKDOOR_RING_BANK, bank, block, RING_ENTRY_W, entry, clean);
    if (clean && int'(entry[RING_SUB_LSB+:SUB_W]) inside {subs}) holds = 1'b1;
  end
endtask

// A block in use that holds an entry of the listed subscribers and links to
// another such block, so the walk follows its link before it frees it.
// Blocks are read between edges, without a cycle between them.
task automatic ring_link_seek(input int subs[$], input longint limit, output int block);
  longint start;
  start = cycle;
  block = -1;
  while (block < 0 && cycle - start < limit) begin
    bit linked[int];
    repeat (16) @(posedge clk);
    @(negedge clk);
    for (int b = 0; b < $size(u_dut.dwrr_audit_block_used); b++) begin
      integ_row_t entry;
      bit         clean;
      if (!u_dut.dwrr_audit_block_used[b]) continue;
      for (int bank = 0; bank < 4; bank++) begin
        backdoor_read(BACKDOOR_RING_BANK, bank, b, RING_ENTRY_W, entry, clean, 1'b1);
        if (clean && int'(entry[RING_SUB_LSB+:SUB_W]) inside {subs}) linked[b] = 1'b1;
      end
    end
    foreach (linked[b]) begin
      integ_row_t link;
      bit         clean;
      int         next;
      backdoor_read(BACKDOOR_RING_LINK, 0, b, RING_LINK_W, link, clean, 1'b1);
      next = int'(link[RING_LINK_W-1:0]);
      if (clean && linked.exists(next) && next != b) begin
        block = b;
        break;
      end
    end
  end
endtask

// A broken link is put back each time the design rewrites its row, until the
// fault is reported, so the auditor sees it as a lasting fault.
task automatic uc2_keep_link(input uc2_fault_e fault, input int engine, input int subs[$],
                             input int found_watch, input longint until_cycle, output int plants);
  bit planted;
  plants = 1;
  while (record_watches[found_watch].seen < 0 && cycle < until_cycle) begin
    @(posedge clk);
    if (!rewrite_seen) continue;
    rewrite_seen = 1'b0;
    if (fault == UC2_RING_LINK) begin
      bit holds;
      ring_block_holds(rewrite_row, subs, holds);
      if (!holds) begin
        int bank;
        int sub;
        rewrite_on = 1'b0;
        ring_seek(subs, 4000, bank, rewrite_row, sub);
        if (bank < 0) break;
        rewrite_on = 1'b1;
      end
      ring_link_break(rewrite_row, planted);
    end else begin
      heap_map_break(engine, subs[0], subs[1], planted);
    end
    plants++;
  end
  rewrite_on = 1'b0;
endtask

task automatic uc2_run(input uc2_fault_e fault, input bit with_fault, input int window,
                       output longint counts[PORTS_MAX], output longint found,
                       output longint rebuilt);
  int            queues        [        $];
  int            subs          [        $];
  int            port;
  int            group;
  int            engine;
  int            bank;
  int            row;
  int            sub;
  int            found_watch;
  int            rebuild_watch;
  int            plants;
  bit            planted;
  logic   [31:0] binding;
  longint        planted_at;
  longint        at_plant      [PORTS_MAX];

  process::self().srandom(11);
  integ_uc1_setup(0, queues, 1'b1);
  watch_clear();
  ref_model.strict_check_en = 1'b0;
  port = (fault inside {UC2_RING_FLIP, UC2_RING_LINK, UC2_RING_TWICE, UC2_RING_LOOP, UC2_RING_CROSS})
      ? UC2_RING_PORT : UC2_HEAP_PORT;
  group = port * GROUPS_PER_PORT_MAX;
  for (int k = 0; k < 4; k++) subs.push_back(port * 8 + k);

  // eight subscribers with equal quanta, so a round's slot holds two blocks
  // and the walk follows the link of the first
  if (fault inside {UC2_RING_LINK, UC2_RING_TWICE, UC2_RING_LOOP, UC2_RING_CROSS, UC2_HEAP_KEYS})
  begin
    for (int k = 4; k < UC2_LINK_SUBS; k++) begin
      cfg_sub(port * 8 + k, group, 2048);
      subs.push_back(port * 8 + k);
    end
  end

  // At 25 Gb/s on every port the block runs at its decision rate, and the
  // last ports take what the first leave, so their counts swing with any
  // change of timing. At 10 Gb/s with a 2 us lead each port is paced by its
  // own wire instead. Every queue is loaded deep enough to stay backlogged
  // over the window.
  for (int p = 0; p < PORTS_MAX; p++) cfg_port(p, RATE_10G, 2000);
  commit();
  for (int n = 0; n < UC2_EXTRA_FRAMES; n++)
    foreach (queues[i]) u_qm.store(queues[i], draw_length(64, 200));
  while (u_qm.waiting() != 0) @(posedge clk);

  // deficits restart in a rebuilt ring
  ref_model.group_unchecked[group] = 1'b1;
  sched_enable(1'b1);
  integ_poll_start();
  fork
    refill(queues, 6, 64'd1_000_000_000, 64, 200);
  join_none
  repeat (UC2_WARM_CYCLES) @(posedge clk);
  read_binding(group, binding);
  engine = int'(binding[3:1]);
  if ((port == UC2_HEAP_PORT) != binding[0])
    tb_fail($sformatf("group %0d binding 0x%08h after the warm-up", group, binding));

  // plant
  found_watch = -1;
  planted     = 1'b0;
  case (fault)
    UC2_RING_FLIP: begin
      ring_seek(subs, 4000, bank, row, sub);
      if (with_fault && bank >= 0) begin
        backdoor_double_flip(BACKDOOR_RING_BANK, bank, row, RING_ENTRY_W);
        planted     = 1'b1;
        found_watch = watch_record(ERR_RAM_UNCORRECTED, SRC_DWRR, bank, row);
        $display("INTEG %0s: fault in ring block %0d (bank %0d, subscriber %0d) of group %0d",
                 test_name, row, bank, sub, group);
      end
    end
    UC2_RING_LINK: begin
      ring_link_seek(subs, UC2_LINK_SEEK_CYCLES, row);
      if (with_fault && row >= 0) begin
        ring_link_break(row, planted);
        found_watch = watch_record(ERR_AUDIT, -1, -1, group);
        $display("INTEG %0s: link of ring block %0d of group %0d broken", test_name, row, group);
      end else if (with_fault) begin
        tb_fail($sformatf(
                "no linked pair of blocks of the group found in %0d cycles", UC2_LINK_SEEK_CYCLES));
      end
    end
    UC2_HEAP_FLIP: begin
      if (with_fault) begin
        backdoor_double_flip(BACKDOOR_HEAP_ROOT, engine, 0, HEAP_ROW_W);
        planted     = 1'b1;
        found_watch = watch_record(ERR_RAM_UNCORRECTED, SRC_HEAP, 2, engine << (QUEUE_W - HEAP_W));
      end else @(negedge clk);
    end
    UC2_HEAP_KEYS: begin
      if (with_fault) begin
        audit_heap_swap(engine, planted);
        found_watch = watch_record(ERR_AUDIT, -1, -1, group);
        if (!planted) tb_fail($sformatf("no two root keys of engine %0d differ", engine));
      end else @(negedge clk);
    end
    UC2_RING_TWICE, UC2_RING_LOOP, UC2_RING_CROSS: begin
      if (with_fault) begin
        audit_plant(fault, subs, row, planted);
        found_watch = watch_record(ERR_AUDIT, -1, -1, (fault == UC2_RING_CROSS) ? -1 : group);
        if (!planted)
          tb_fail($sformatf("%0s could not be planted in group %0d", fault.name(), group));
      end else @(negedge clk);
    end
    default: begin
      if (with_fault) begin
        heap_map_break(engine, subs[0], subs[1], planted);
        found_watch = watch_record(ERR_AUDIT, -1, -1, group);
        row         = subs[1];
      end else @(negedge clk);
    end
  endcase
  planted_at        = cycle;
  record_trace_from = cycle;
  rebuild_watch     = watch_record(ERR_REBUILD, -1, -1, (fault == UC2_RING_CROSS) ? -1 : group);
  at_plant          = ref_model.port_decisions;

  // window, with a broken link held in place
  plants            = planted ? 1 : 0;
  if (planted && fault inside {UC2_RING_LINK, UC2_HEAP_LINK}) begin
    rewrite_ram   = (fault == UC2_RING_LINK) ? BACKDOOR_RING_LINK : BACKDOOR_HEAP_MAP;
    rewrite_index = engine;
    rewrite_row   = row;
    rewrite_seen  = 1'b0;
    rewrite_on    = 1'b1;
    fork
      uc2_keep_link(fault, engine, subs, found_watch, planted_at + INTEG_DETECT_LIMIT, plants);
    join_none
  end
  if (planted && fault == UC2_HEAP_KEYS) begin
    rewrite_on = 1'b1;
    fork
      audit_heap_keep(engine, found_watch, planted_at + INTEG_DETECT_LIMIT, plants);
    join_none
  end
  if (planted && fault inside {UC2_RING_TWICE, UC2_RING_LOOP, UC2_RING_CROSS}) begin
    rewrite_seen = 1'b0;
    rewrite_on   = 1'b1;
    fork
      audit_keep(fault, subs, found_watch, planted_at + INTEG_DETECT_LIMIT, plants);
    join_none
  end
  repeat (window) @(posedge clk);
  foreach (counts[p]) counts[p] = ref_model.port_decisions[p] - at_plant[p];

  // detection and rebuild past the window
  found   = -1;
  rebuilt = -1;
  if (with_fault && !planted) tb_fail("the fault could not be planted");
  if (planted) begin
    watch_wait(found_watch, planted_at + INTEG_DETECT_LIMIT + 64);
    if (record_watches[found_watch].seen >= 0) begin
      found = record_watches[found_watch].seen - planted_at;
      watch_wait(rebuild_watch, record_watches[found_watch].seen + INTEG_REBUILD_LIMIT + 64);
    end
    if (record_watches[rebuild_watch].seen >= 0 && found >= 0)
      rebuilt = record_watches[rebuild_watch].seen - record_watches[found_watch].seen;
    wait (!rewrite_on);
    $display("INTEG %0s: fault planted %0d times, found after %0d cycles, rebuilt %0d cycles later",
             test_name, plants, found, rebuilt);
    trace_print();
  end
  rewrite_on = 1'b0;
  integ_poll_stop();
  disable fork;
endtask

task automatic test_integ_uc2(input uc2_fault_e fault);
  longint clean      [PORTS_MAX];
  longint faulted    [PORTS_MAX];
  longint found;
  longint rebuilt;
  longint unused;
  string  lines      [        $];
  int     window;
  int     fault_port;
  int     over;
  real    kept;
  window = plusarg_int("window", 16384);
  fault_port = (fault inside {UC2_RING_FLIP, UC2_RING_LINK, UC2_RING_TWICE, UC2_RING_LOOP,
                             UC2_RING_CROSS}) ? UC2_RING_PORT : UC2_HEAP_PORT;

  // a short run first, so both compared runs start from a reset
  integ_uc1_window(11, 300, 1'b0, unused);
  uc2_run(fault, 1'b0, window, clean, found, rebuilt);
  uc2_run(fault, 1'b1, window, faulted, found, rebuilt);

  measure("fault_found", real'(found), "cycles", "<= 65536");
  measure("group_rebuilt", real'(rebuilt), "cycles", "<= 4096 after found");
  if (found < 0 || found > INTEG_DETECT_LIMIT)
    tb_fail($sformatf("fault not reported within %0d cycles", INTEG_DETECT_LIMIT));
  else if (rebuilt < 0 || rebuilt > INTEG_REBUILD_LIMIT)
    tb_fail($sformatf("group not rebuilt within %0d cycles of the report", INTEG_REBUILD_LIMIT));

  over = integ_port_losses(clean, faulted, fault_port, lines);
  foreach (lines[i]) $display("INTEG %0s %0s", test_name, lines[i]);
  kept = 1.0;
  foreach (clean[p])
    if (p != fault_port && clean[p] > 0 && real'(faulted[p]) / real'(clean[p]) < kept)
      kept = real'(faulted[p]) / real'(clean[p]);
  measure("other_ports_decisions_kept", kept, "of the clean run", ">= 0.90");
  if (over != 0)
    tb_fail($sformatf(
            "%0d other ports lost more than %0d%% of their decisions over %0d cycles",
            over,
            INTEG_LOSS_PERCENT,
            window
            ));

  // no queue lost or served twice: the model takes every frame back
  wait_drain(100000);
  errlog_collect();
  errlog_forget_faults();
endtask

// -----------------------------------------------------------------------------
// Rebuild of the R2-6 group
// -----------------------------------------------------------------------------
// Subscribers 0 to 2,046 send 9,216-byte frames and subscriber 2,047 sends
// 64-byte frames, all in group 0 with 64-byte quanta. A double flip in a
// ring block of a large sender must lead to a rebuild, after which the small
// sender's next head comes within the 12 cycles of R2-6 plus the decision
// latency. The large frames would take millions of cycles to drain, so the
// run ends in a block reset.
task automatic test_integ_dr17_rebuild();
  int     large_subs    [$];
  int     sender;
  int     queue;
  int     bank;
  int     row;
  int     sub;
  int     found_watch;
  int     rebuild_watch;
  longint planted_at;
  longint found;
  longint rebuilt;
  longint next_head;
  longint waited;
  sender = SUBS_MAX - 1;
  queue  = sender * CLASSES + 2;
  start_block();
  watch_clear();
  cfg_equal_profile(0);
  cfg_port(0, RATE_25G, 2000);
  cfg_group(0, 256);
  cfg_sub_range(0, SUBS_MAX, 0, 64);
  commit();
  keep_decisions = 1'b1;
  decisions.delete();

  // the small sender is the first head, the large ones join behind it
  u_qm.store(queue, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  repeat (20) @(posedge clk);
  // the first large entry filed is the one flipped later
  for (int s = 0; s < sender; s++) large_subs.push_back(s);
  ring_seek_arm(large_subs);
  foreach (large_subs[i]) u_qm.store(large_subs[i] * CLASSES + 2, 9216);
  for (int n = 0; n < 400; n++) u_qm.store(queue, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  integ_poll_start();

  waited = 0;
  while (ref_model.port_decisions[0] < 10 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  ring_seek_on = 1'b0;
  bank = ring_seek_bank;
  row = ring_seek_row;
  sub = ring_seek_found_sub;
  $display("INTEG %0s: %0d decisions on port 0 before the flip", test_name,
           ref_model.port_decisions[0]);
  if (bank < 0) tb_fail("no ring entry of a large sender was written");
  else begin
    integ_row_t entry;
    bit         clean;
    backdoor_read(BACKDOOR_RING_BANK, bank, row, RING_ENTRY_W, entry, clean);
    if (!clean || int'(entry[RING_SUB_LSB+:SUB_W]) == sender) begin
      tb_fail($sformatf("ring bank %0d row %0d no longer holds a large sender's entry", bank, row));
      bank = -1;
    end
  end
  if (bank >= 0) begin
    backdoor_double_flip(BACKDOOR_RING_BANK, bank, row, RING_ENTRY_W);
    planted_at        = cycle;
    record_trace_from = cycle;
    found_watch       = watch_record(ERR_RAM_UNCORRECTED, SRC_DWRR, bank, row);
    rebuild_watch     = watch_record(ERR_REBUILD, -1, -1, 0);
    $display("INTEG %0s: double flip in ring block %0d (bank %0d, subscriber %0d)", test_name, row,
             bank, sub);
    watch_wait(found_watch, planted_at + INTEG_DETECT_LIMIT + 64);
    found = (record_watches[found_watch].seen < 0) ? -1 :
        record_watches[found_watch].seen - planted_at;
    rebuilt = -1;
    if (found >= 0) begin
      watch_wait(rebuild_watch, record_watches[found_watch].seen + INTEG_REBUILD_LIMIT + 64);
      if (record_watches[rebuild_watch].seen >= 0)
        rebuilt = record_watches[rebuild_watch].seen - record_watches[found_watch].seen;
    end

    // the small sender's first command after the rebuild
    next_head = -1;
    if (rebuilt >= 0) begin
      longint rebuilt_at;
      rebuilt_at = record_watches[rebuild_watch].seen;
      repeat (200) @(posedge clk);
      foreach (decisions[i])
      if (next_head < 0 && decisions[i].cycle >= rebuilt_at && decisions[i].queue == queue)
        next_head = decisions[i].cycle - rebuilt_at;
    end
    trace_print();
    measure("ring_flip_found", real'(found), "cycles", "<= 65536");
    measure("group_rebuilt", real'(rebuilt), "cycles", "<= 4096 after found");
    measure("sender_next_head", real'(next_head), "cycles", $sformatf(
            "<= %0d after the rebuild", 12 + DECIDE_LATENCY));
    if (found < 0 || found > INTEG_DETECT_LIMIT)
      tb_fail($sformatf("double flip not reported within %0d cycles", INTEG_DETECT_LIMIT));
    else if (rebuilt < 0 || rebuilt > INTEG_REBUILD_LIMIT)
      tb_fail($sformatf("group 0 not rebuilt within %0d cycles of the report", INTEG_REBUILD_LIMIT
              ));
    else if (next_head < 0 || next_head > 12 + DECIDE_LATENCY)
      tb_fail($sformatf("small sender's next head %0d cycles after the rebuild", next_head));
  end

  integ_poll_stop();
  sched_enable(1'b0);
  repeat (200) @(posedge clk);
  apply_reset();
  wait_init_done();
endtask

// -----------------------------------------------------------------------------
// Child left out of its ring
// -----------------------------------------------------------------------------
// Under use-case-1 traffic, the ring entry of subscriber 85 (port 10, group
// 161) is rewritten as a valid entry of subscriber 84 of the same group, so
// subscriber 85 stays backlogged with no place in the ring and subscriber 84
// is listed twice. The watchdog (limit 20,000 cycles) or the auditor must
// report group 161, the group must be rebuilt and subscriber 85 served
// again, and no queue may be served beyond its frames meanwhile. The entry
// is planted again while the subscriber is still served from a copy the
// engine held.
// Every entry of the victim in a block in use is rewritten as the kept
// subscriber. An entry the walk has already passed is rewritten as well,
// which changes nothing the engine reads.
task automatic ring_replace_sub(input int victim, input int kept, output int replaced);
  integ_row_t entry;
  bit         clean;
  replaced = 0;
  @(negedge clk);
  for (int block = 0; block < $size(u_dut.dwrr_audit_block_used); block++) begin
    if (!u_dut.dwrr_audit_block_used[block]) continue;
    for (int bank = 0; bank < 4; bank++) begin
      backdoor_read(BACKDOOR_RING_BANK, bank, block, RING_ENTRY_W, entry, clean, 1'b1);
      if (!clean || int'(entry[RING_SUB_LSB+:SUB_W]) != victim) continue;
      entry[RING_SUB_LSB+:SUB_W] = SUB_W'(kept);
      backdoor_write(BACKDOOR_RING_BANK, bank, block, RING_ENTRY_W, entry);
      replaced++;
    end
  end
endtask

// earliest watchdog or audit record of the group
function automatic void starved_found(input int watchdog_watch, input int audit_watch,
                                      inout longint found_at);
  if (record_watches[watchdog_watch].seen >= 0 &&
      (found_at < 0 || record_watches[watchdog_watch].seen < found_at))
    found_at = record_watches[watchdog_watch].seen;
  if (record_watches[audit_watch].seen >= 0 &&
      (found_at < 0 || record_watches[audit_watch].seen < found_at))
    found_at = record_watches[audit_watch].seen;
endfunction

task automatic test_integ_starved_child();
  int     queues         [$];
  int     group;
  int     kept_sub;
  int     victim;
  int     replaced;
  int     plants;
  int     watchdog_watch;
  int     audit_watch;
  int     rebuild_watch;
  longint planted_at;
  longint found_at;
  longint found;
  longint rebuilt;
  longint served_again;
  longint victim_packets;
  group    = 10 * GROUPS_PER_PORT_MAX + 1;
  kept_sub = 84;
  victim   = 85;
  integ_uc1_setup(0, queues);
  watch_clear();
  ref_model.group_unchecked[group] = 1'b1;
  reg_write(integ_reg(vhq_integ_pkg::IREG_WATCHDOG_LIMIT), 32'd20000);
  sched_enable(1'b1);
  integ_poll_start();
  fork
    refill(queues, 6, 64'd1_000_000_000, 64, 200);
  join_none
  repeat (UC2_WARM_CYCLES) @(posedge clk);

  watchdog_watch = watch_record(ERR_WATCHDOG, -1, -1, group);
  audit_watch    = watch_record(ERR_AUDIT, -1, -1, group);
  rebuild_watch  = watch_record(ERR_REBUILD, -1, -1, group);
  plants         = 0;
  planted_at     = -1;
  found_at       = -1;
  while (found_at < 0 && plants < 16 && (planted_at < 0 || cycle - planted_at < 20000)) begin
    ring_replace_sub(victim, kept_sub, replaced);
    if (replaced == 0) begin
      // the victim is a head or a candidate for now
      repeat (16) @(posedge clk);
      starved_found(watchdog_watch, audit_watch, found_at);
      continue;
    end
    plants++;
    planted_at        = cycle;
    record_trace_from = cycle;
    victim_packets    = 0;
    for (int c = 0; c < CLASSES; c++) victim_packets += ref_model.queue_packets[victim*CLASSES+c];
    $display("INTEG %0s: %0d entries of subscriber %0d rewritten at cycle %0d", test_name,
             replaced, victim, cycle);

    // served after the plant settled: the engine still held the victim
    forever begin
      longint now_packets;
      @(posedge clk);
      starved_found(watchdog_watch, audit_watch, found_at);
      if (found_at >= 0 || cycle - planted_at >= INTEG_DETECT_LIMIT + 64) break;
      now_packets = 0;
      for (int c = 0; c < CLASSES; c++) now_packets += ref_model.queue_packets[victim*CLASSES+c];
      if (cycle - planted_at > 64 && now_packets != victim_packets) break;
      victim_packets = now_packets;
    end
  end

  found = (found_at < 0) ? -1 : found_at - planted_at;
  rebuilt = -1;
  served_again = -1;
  if (found_at >= 0) begin
    watch_wait(rebuild_watch, found_at + INTEG_REBUILD_LIMIT + 64);
    if (record_watches[rebuild_watch].seen >= 0) begin
      longint start_packets;
      rebuilt = record_watches[rebuild_watch].seen - found_at;
      start_packets = 0;
      for (int c = 0; c < CLASSES; c++) start_packets += ref_model.queue_packets[victim*CLASSES+c];
      for (int waited = 0; waited < INTEG_REBUILD_LIMIT && served_again < 0; waited++) begin
        longint now_packets;
        @(posedge clk);
        now_packets = 0;
        for (int c = 0; c < CLASSES; c++) now_packets += ref_model.queue_packets[victim*CLASSES+c];
        if (now_packets != start_packets) served_again = cycle - record_watches[rebuild_watch].seen;
      end
    end
  end
  $display("INTEG %0s: entry planted %0d times, watchdog at %0d, auditor at %0d", test_name,
           plants, record_watches[watchdog_watch].seen, record_watches[audit_watch].seen);
  trace_print();
  measure("starved_child_found", real'(found), "cycles", "<= 65536");
  measure("group_rebuilt", real'(rebuilt), "cycles", "<= 4096 after found");
  measure("starved_child_served_again", real'(served_again), "cycles", "after the rebuild");
  if (found < 0 || found > INTEG_DETECT_LIMIT)
    tb_fail($sformatf(
            "starved subscriber %0d not reported within %0d cycles", victim, INTEG_DETECT_LIMIT));
  else if (rebuilt < 0 || rebuilt > INTEG_REBUILD_LIMIT)
    tb_fail($sformatf(
            "group %0d not rebuilt within %0d cycles of the report", group, INTEG_REBUILD_LIMIT));
  else if (served_again < 0)
    tb_fail($sformatf("subscriber %0d not served after the rebuild", victim));

  integ_poll_stop();
  disable fork;
  reg_write(integ_reg(vhq_integ_pkg::IREG_WATCHDOG_LIMIT), 32'd0);
  wait_drain(100000);
  errlog_collect();
  errlog_forget_faults();

  // the engine refuses a served record of the victim that a rewritten
  // candidate no longer matches
  errlog_count[ERR_GROUP_EVENT] = 0;
endtask

// -----------------------------------------------------------------------------
// Configuration bank and statistics flips
// -----------------------------------------------------------------------------

typedef struct {
  string         what;
  string         key;
  backdoor_ram_e ram;
  int            bank;
  int            copy;
  int            row;
  int            width;
  table_e        table_id;
} cfg_flip_t;

// Double flips in one copy of an active subscriber row, a shadow subscriber
// row and an active group row, under use-case-1 traffic. Each is repaired
// from the other copy and reported by the configuration banks within one
// scrub pass, and every row reads back as written.
task automatic test_integ_cfg_flip();
  int                          queues    [$];
  cfg_flip_t                   flips     [3];
  logic       [          31:0] status;
  int                          active;
  logic       [IND_DATA_W-1:0] written   [3];
  logic       [IND_DATA_W-1:0] after;
  integ_row_t                  copy_rows [2];
  bit                          copy_clean[2];
  integ_uc1_setup(0, queues);
  watch_clear();
  reg_read(REG_STATUS, status);
  active = int'(status[STATUS_ACTIVE_BANK]);

  // subscriber 20 and group 33 carry traffic on port 2
  flips[0] = '{
      "active subscriber row",
      "active_sub_row",
      BACKDOOR_SUB_BANK,
      active,
      0,
      20,
      SUB_CFG_W,
      TBL_SUB_CFG_ACT
  };
  flips[1] = '{
      "shadow subscriber row",
      "shadow_sub_row",
      BACKDOOR_SUB_BANK,
      1 - active,
      1,
      21,
      SUB_CFG_W,
      TBL_SUB_CFG
  };
  flips[2] = '{
      "active group row",
      "active_group_row",
      BACKDOOR_GROUP_BANK,
      active,
      1,
      33,
      GROUP_CFG_W,
      TBL_GROUP_CFG_ACT
  };
  foreach (flips[i])
    table_access(flips[i].table_id, flips[i].row, '0, (flips[i].width + 31) / 32, 1'b0, written[i]);

  sched_enable(1'b1);
  integ_poll_start();
  fork
    refill(queues, 6, 64'd1_000_000_000, 64, 200);
  join_none
  repeat (2000) @(posedge clk);
  record_trace_from = cycle;

  foreach (flips[i]) begin
    int     corrected_watch;
    int     repaired_watch;
    int     seen_watch;
    longint planted_at;
    longint found;
    corrected_watch = watch_record(ERR_RAM_CORRECTED, SRC_RECONF, -1, flips[i].row);
    repaired_watch  = watch_record(ERR_RAM_REPAIRED, SRC_RECONF, -1, flips[i].row);
    backdoor_double_flip(flips[i].ram, 2 * flips[i].bank + flips[i].copy, flips[i].row,
                         flips[i].width);
    planted_at = cycle;
    while (record_watches[corrected_watch].seen < 0 && record_watches[repaired_watch].seen < 0 &&
           cycle - planted_at < INTEG_DETECT_LIMIT + 64)
    @(posedge clk);
    seen_watch = (record_watches[corrected_watch].seen >= 0) ? corrected_watch : repaired_watch;
    found = (record_watches[seen_watch].seen < 0) ? -1 :
        record_watches[seen_watch].seen - planted_at;
    measure({flips[i].key, "_found"}, real'(found), "cycles", "<= 65536");
    if (found < 0) begin
      tb_fail($sformatf("%0s %0d: no record within one scrub pass", flips[i].what, flips[i].row));

      // an indirect read reaches the row
      table_access(flips[i].table_id, flips[i].row, '0, (flips[i].width + 31) / 32, 1'b0, after);
      repeat (8) @(posedge clk);
      if (record_watches[corrected_watch].seen < 0 && record_watches[repaired_watch].seen < 0)
        tb_fail($sformatf("%0s %0d: no record after an indirect read", flips[i].what, flips[i].row
                ));
    end
    $display("INTEG %0s: %0s %0d in bank %0d copy %0d, record after %0d cycles", test_name,
             flips[i].what, flips[i].row, flips[i].bank, flips[i].copy, found);
  end
  repeat (64) @(posedge clk);

  // both copies repaired and every row as written
  foreach (flips[i]) begin
    for (int copy = 0; copy < 2; copy++)
    backdoor_read(flips[i].ram, 2 * flips[i].bank + copy, flips[i].row, flips[i].width,
                  copy_rows[copy], copy_clean[copy]);
    if (!copy_clean[0] || !copy_clean[1] || copy_rows[0] != copy_rows[1])
      tb_fail($sformatf(
              "%0s %0d: copies not repaired (clean %0b %0b)",
              flips[i].what,
              flips[i].row,
              copy_clean[0],
              copy_clean[1]
              ));
    table_access(flips[i].table_id, flips[i].row, '0, (flips[i].width + 31) / 32, 1'b0, after);
    if (after != written[i])
      tb_fail($sformatf(
              "%0s %0d reads 0x%0h, was 0x%0h", flips[i].what, flips[i].row, after, written[i]));
  end
  trace_print();

  // a repaired shadow row refuses no commit
  commit();
  integ_poll_stop();
  disable fork;
  wait_drain(100000);
  errlog_collect();
  errlog_forget_faults();
endtask

// Double flips in the statistics row of a busy queue (class 0, so the strict
// priority serves it under this load), found by its next charge, and of an
// idle queue, found by a table read that fails. Each row is
// cleared and logged once, and the busy row then holds only the frames
// charged from the clear on.
task automatic test_integ_stats_flip();
  int                      queues     [$];
  int                      busy_queue;
  int                      idle_queue;
  int                      busy_watch;
  int                      idle_watch;
  longint                  planted_at;
  longint                  found_at;
  longint                  found;
  longint                  bytes;
  longint                  packets;
  longint                  late;
  longint                  early;
  longint                  tail_bytes;
  logic   [          31:0] value;
  logic   [          31:0] irq_status;
  logic   [IND_DATA_W-1:0] row;
  int                      taken;
  int                      neighbours [$];
  busy_queue = 30 * CLASSES;
  idle_queue = 1500 * CLASSES;
  integ_uc1_setup(0, queues);
  watch_clear();
  keep_decisions = 1'b1;
  decisions.delete();
  sched_enable(1'b1);
  integ_poll_start();
  fork
    refill(queues, 6, 64'd1_000_000_000, 64, 200);
  join_none
  repeat (2000) @(posedge clk);
  record_trace_from = cycle;

  // busy queue: cleared by the charge that finds it
  busy_watch = watch_record(ERR_STATS_CLEARED, SRC_STATS, 0, busy_queue);
  backdoor_double_flip(BACKDOOR_STATS, busy_queue % CLASSES, busy_queue / CLASSES, STATS_ROW_W);
  planted_at = cycle;
  watch_wait(busy_watch, planted_at + INTEG_DETECT_LIMIT + 64);
  found_at = record_watches[busy_watch].seen;
  found = (found_at < 0) ? -1 : found_at - planted_at;
  measure("busy_row_found", real'(found), "cycles", "<= 65536");
  if (found < 0) tb_fail($sformatf("statistics row of queue %0d not cleared", busy_queue));

  // idle queue: the read that finds it fails and leaves the row at zero
  idle_watch = watch_record(ERR_STATS_CLEARED, SRC_STATS, 0, idle_queue);
  backdoor_double_flip(BACKDOOR_STATS, idle_queue % CLASSES, idle_queue / CLASSES, STATS_ROW_W);
  reg_write(REG_IND_ADDR, (32'(TBL_STATS) << IND_ADDR_TABLE_LSB) | 32'(idle_queue));
  reg_write(REG_IND_CMD, 32'(1) << IND_CMD_READ);
  taken = 0;
  do begin
    reg_read(REG_IND_CMD, value);
    taken++;
  end while (value[IND_CMD_BUSY] && taken < 2000);
  if (!value[IND_CMD_ERROR])
    tb_fail($sformatf(
            "read of the damaged row of queue %0d ended with IND_CMD 0x%08h", idle_queue, value));
  repeat (16) @(posedge clk);
  if (record_watches[idle_watch].seen < 0)
    tb_fail($sformatf("statistics row of queue %0d not logged", idle_queue));
  stats_read(idle_queue, bytes, packets);
  if (bytes != 0 || packets != 0)
    tb_fail($sformatf(
            "cleared row of queue %0d reads %0d bytes, %0d frames", idle_queue, bytes, packets));

  integ_poll_stop();
  disable fork;
  wait_drain(100000);

  // the busy row counts the frames of one charge on from the clear
  stats_read(busy_queue, bytes, packets);
  late  = 0;
  early = 0;
  foreach (decisions[i]) begin
    if (decisions[i].queue != busy_queue) continue;
    if (decisions[i].cycle >= planted_at - 32) early++;
    if (found_at >= 0 && decisions[i].cycle >= found_at) late++;
  end
  tail_bytes = 0;
  taken = 0;
  for (int i = decisions.size() - 1; i >= 0 && taken < packets; i--) begin
    if (decisions[i].queue != busy_queue) continue;
    tail_bytes += decisions[i].length;
    taken++;
  end
  $display("INTEG %0s: queue %0d row holds %0d frames, %0d bytes; frames from flip %0d, record %0d",
           test_name, busy_queue, packets, bytes, early, late);
  if (packets < late || packets > early || bytes != tail_bytes)
    tb_fail($sformatf(
            "queue %0d row holds %0d frames and %0d bytes, expected %0d to %0d frames",
            busy_queue,
            packets,
            bytes,
            late,
            early
            ));

  // neighbouring rows of the same RAM keep their counts
  for (int s = 28; s < 33; s++) if (s != 30) neighbours.push_back(s * CLASSES);
  stats_check_totals(neighbours);

  reg_read(STATS_REG_CLEARED, value);
  if (value[15:0] != 16'd2) tb_fail($sformatf("STATS_CLEARED reads %0d, 2 expected", value[15:0]));
  reg_read(REG_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_STATS_BIT]) tb_fail("IRQ_STATUS.STATS not set");
  trace_print();
  errlog_collect();
  if (errlog_count[ERR_STATS_CLEARED] != 2)
    tb_fail($sformatf(
            "%0d STATS_CLEARED records in the log, 2 expected", errlog_count[ERR_STATS_CLEARED]));
  errlog_count[ERR_STATS_CLEARED] = 0;

  // a scrub read may meet a flipped row before its owner does
  errlog_forget_faults();
endtask

// -----------------------------------------------------------------------------
// Response faults under traffic
// -----------------------------------------------------------------------------

typedef struct {
  int     queue;
  int     tag;
  longint xfer_cycle;
  int     carried_length;
  longint timeout_at;
} withheld_t;

// Withholds the queue manager's response to the next command of the queue
// that expects a length, as if it were lost.
task automatic withhold_response(input int queue, input longint limit, output withheld_t lost);
  longint start;
  lost.queue      = queue;
  lost.tag        = -1;
  lost.timeout_at = -1;
  start           = cycle;
  while (lost.tag < 0 && cycle - start < limit) begin
    int tag;
    @(posedge clk);
    if (!(deq_valid && deq_ready && int'(deq_queue) == queue)) continue;
    tag = int'(deq_tag);
    @(negedge clk);
    foreach (ref_model.open_cmds[i]) begin
      if (ref_model.open_cmds[i].tag != tag || !ref_model.open_cmds[i].expect_sure) continue;
      for (int f = 0; f < ref_model.frames[queue].size(); f++)
      if (ref_model.frames[queue][f].id == ref_model.open_cmds[i].carry_id)
        lost.carried_length = ref_model.frames[queue][f].length;
      for (int r = u_qm.responses.size() - 1; r >= 0; r--)
      if (u_qm.responses[r].tag == tag && !u_qm.responses[r].fault) begin
        u_qm.responses.delete(r);
        lost.tag        = tag;
        lost.xfer_cycle = cycle;
      end
    end
  end
  if (lost.tag < 0)
    tb_fail($sformatf("no command of queue %0d expecting a length to withhold", queue));
endtask

// An entry is free, or taken again by a younger command
task automatic check_tracker_free(input withheld_t lost, input string when);
  logic           [IND_DATA_W-1:0] data;
  tracker_entry_t                  entry;
  table_access(TBL_TRACKER, lost.tag % TRACKER_ENTRIES, '0, 1, 1'b0, data);
  entry = tracker_entry_t'(data[$bits(tracker_entry_t)-1:0]);
  $display("INTEG %0s: tracker entry %0d %0s: valid %0b queue %0d age %0d", test_name,
           lost.tag % TRACKER_ENTRIES, when, entry.valid, entry.queue, entry.age);
  if (entry.valid && int'(entry.queue) == lost.queue && int'(entry.age) >= ref_model.rsp_timeout)
    tb_fail($sformatf(
            "tracker entry %0d of queue %0d still held %0s",
            lost.tag % TRACKER_ENTRIES,
            lost.queue,
            when
            ));
endtask

// Under use-case-1 traffic with the 1,024-cycle time-out, the responses to a
// command of queue 40 and one of queue 48 (class 0 of subscribers 5 and 6)
// that expect a length are withheld. The late response of queue 48 is sent
// while its entry is fenced, and a response with a tag that is not
// outstanding comes for queue 56. Each is
// logged and counted, the tracker entries come free, and the carried slots
// are filled with RECONCILE_LEN (1,500 bytes, above every frame here), which
// the statistics rows show. Both queues go on.
task automatic test_integ_reconcile();
  int               queues       [$];
  withheld_t        lost         [2];
  int               timeout_watch[2];
  int               late_watch;
  int               stray_watch;
  int               stray_tag;
  int               after_timeout[2];
  int               count;
  bit               saturated;
  logic      [31:0] irq_status;
  integ_uc1_setup(0, queues);
  watch_clear();
  set_rsp_timeout(1024);
  set_reconcile_len(1500);
  keep_decisions = 1'b1;
  decisions.delete();
  sched_enable(1'b1);
  integ_poll_start();
  fork
    refill(queues, 6, 64'd1_000_000_000, 64, 200);
  join_none
  repeat (2000) @(posedge clk);
  record_trace_from = cycle;

  // two lost responses
  foreach (lost[k]) begin
    withhold_response(40 + 8 * k, 8000, lost[k]);
    timeout_watch[k] = watch_record(ERR_RSP_TIMEOUT, SRC_QTAB, -1, lost[k].queue);
  end
  foreach (lost[k]) begin
    longint taken;
    if (lost[k].tag < 0) continue;
    watch_wait(timeout_watch[k], lost[k].xfer_cycle + ref_model.rsp_timeout + 64);
    lost[k].timeout_at = record_watches[timeout_watch[k]].seen;
    taken = (lost[k].timeout_at < 0) ? -1 : lost[k].timeout_at - lost[k].xfer_cycle;
    measure($sformatf("queue%0d_timeout_logged", lost[k].queue), real'(taken), "cycles",
            "1024 to 1048 after the transfer");
    if (taken < ref_model.rsp_timeout - DECIDE_LATENCY ||
        taken > ref_model.rsp_timeout + TIMEOUT_SLACK + 16)
      tb_fail($sformatf(
              "queue %0d time-out logged %0d cycles after the transfer", lost[k].queue, taken));
  end

  // the late response frees the fenced entry of queue 48
  late_watch = watch_record(ERR_RSP_UNMATCHED, SRC_QTAB, -1, lost[1].queue);
  if (lost[1].timeout_at >= 0) begin
    repeat (64) @(posedge clk);
    u_qm.inject(lost[1].queue, lost[1].tag);
    watch_wait(late_watch, cycle + 64);
    if (record_watches[late_watch].seen < 0)
      tb_fail($sformatf("late response of queue %0d not logged as unmatched", lost[1].queue));
    check_tracker_free(lost[1], "after its late response");
  end

  // a response with a tag nobody waits for
  stray_tag = -1;
  for (int tag = 0; tag < 2 * TRACKER_ENTRIES && stray_tag < 0; tag++) begin
    bit used;
    used = u_qm.tag_in_use(tag);
    foreach (ref_model.open_cmds[i]) if (ref_model.open_cmds[i].tag == tag) used = 1'b1;
    if (!used) stray_tag = tag;
  end
  stray_watch = watch_record(ERR_RSP_UNMATCHED, SRC_QTAB, -1, 56);
  u_qm.inject(56, stray_tag);
  watch_wait(stray_watch, cycle + 64);
  if (record_watches[stray_watch].seen < 0) tb_fail("stray response not logged as unmatched");

  // the fence of queue 40 runs out
  if (lost[0].timeout_at >= 0) begin
    while (cycle < lost[0].xfer_cycle + 2 * ref_model.rsp_timeout + 64) @(posedge clk);
    check_tracker_free(lost[0], "after its fence");
  end
  repeat (3000) @(posedge clk);
  integ_poll_stop();
  disable fork;
  wait_drain(100000);
  trace_print();

  // both queues went on, and their reconciled frames were charged 1,500 bytes
  foreach (lost[k]) begin
    longint bytes;
    longint packets;
    longint sent_bytes;
    longint sent_packets;
    if (lost[k].timeout_at < 0) continue;
    after_timeout[k] = 0;
    sent_bytes       = 0;
    sent_packets     = 0;
    foreach (decisions[i]) begin
      if (decisions[i].queue != lost[k].queue) continue;
      sent_bytes += decisions[i].length;
      sent_packets++;
      if (decisions[i].cycle > lost[k].timeout_at) after_timeout[k]++;
    end
    stats_read(lost[k].queue, bytes, packets);
    $display("INTEG %0s: queue %0d sent %0d frames (%0d after its time-out), charged %0d bytes",
             test_name, lost[k].queue, sent_packets, after_timeout[k], bytes);
    $display("INTEG %0s: queue %0d sent %0d bytes, its reconciled frame held %0d bytes", test_name,
             lost[k].queue, sent_bytes, lost[k].carried_length);
    if (after_timeout[k] == 0)
      tb_fail($sformatf("queue %0d made no decision after its time-out", lost[k].queue));
    if (packets != sent_packets ||
        bytes != sent_bytes - lost[k].carried_length + ref_model.reconcile_len)
      tb_fail($sformatf(
              "queue %0d charged %0d frames and %0d bytes, %0d and %0d expected",
              lost[k].queue,
              packets,
              bytes,
              sent_packets,
              sent_bytes - lost[k].carried_length + ref_model.reconcile_len
              ));
  end

  reg_read(REG_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_PROTOCOL]) tb_fail("IRQ_STATUS.PROTOCOL not set");
  integ_read_count(vhq_integ_pkg::CNT_TIMEOUT, count, saturated);
  if (count != 2) tb_fail($sformatf("TIMEOUT counter reads %0d, 2 expected", count));
  integ_read_count(vhq_integ_pkg::CNT_UNMATCHED, count, saturated);
  if (count != 2) tb_fail($sformatf("UNMATCHED counter reads %0d, 2 expected", count));
endtask

// -----------------------------------------------------------------------------
// Quarantine and rebuild
// -----------------------------------------------------------------------------

function automatic logic [15:0] rebuild_reg(input logic [UNIT_REG_W-1:0] word);
  return 16'(32'h200 + 4 * int'(word));
endfunction

// Group 48 (port 3) is a DWRR group of use-case-1 traffic, and heap engine 0
// holds group 0 (port 0) in the mixed set-up.
localparam int REBUILD_DWRR_GROUP = 3 * GROUPS_PER_PORT_MAX;
localparam int REBUILD_HEAP_GROUP = 0;

// The bank is tiled with register files of 128 rows, so only blocks below
// 128 are reached by this path. Stored bits 2 and 5 hold data bits of the
// entry's quantum reciprocal.
task automatic flip_dwrr_block(input int block);
  if (block > 127) tb_fail($sformatf("block %0d outside the first tile", block));
  u_dut.u_dwrr.g_bank[0].u_bank.g_copy[0].u_array.g_tiles.g_row[0].g_col[0].g_macro.u_macro.mem[
      block][2] ^= 1'b1;
  u_dut.u_dwrr.g_bank[0].u_bank.g_copy[0].u_array.g_tiles.g_row[0].g_col[0].g_macro.u_macro.mem[
      block][5] ^= 1'b1;
endtask

// Level 1 of heap engine 0 is held in flops. Stored bits 1 and 2 are data
// bits of the first entry's waiting bound.
task automatic flip_heap_level(input int bit_index);
  u_dut.g_heap[0].u_heap.u_tree.g_level[1].u_ram.g_copy[0].u_array.g_flops.u_flops.mem[0][
      bit_index] ^= 1'b1;
endtask

// Use-case-1 traffic for a window from reset, with or without a double-bit
// flip in the structure of one group 2,000 cycles in. Decisions per port are
// counted over the window, and with the flip the cycles to the error record
// and from it to the rebuild record are returned.
task automatic integ_rebuild_window(input bit heap, input bit with_fault, input int cycles,
                                    output longint decisions[PORTS_MAX], output longint found,
                                    output longint rebuilt);
  int     queues[        $];
  longint first [PORTS_MAX];
  int     block;
  process::self().srandom(23);
  integ_uc1_setup(0, queues, heap);
  if (heap) ref_model.strict_check_en = 1'b0;
  sched_enable(1'b1);
  fork
    refill(queues, 6, 64'd1_000_000_000, 64, 200);
  join_none
  repeat (2000) @(posedge clk);
  foreach (first[p]) first[p] = ref_model.port_decisions[p];
  found   = -1;
  rebuilt = -1;
  fork
    begin
      if (with_fault) begin
        if (heap) begin
          // between edges, so that a pass writing the row in this cycle
          // does not overwrite the flip
          @(negedge clk);
          flip_heap_level(1);
          flip_heap_level(2);
          integ_wait_record(ERR_RAM_UNCORRECTED, SRC_HEAP, 0, longint'(cycles), found);
        end else begin
          block = int'(u_dut.u_dwrr.walk_block_q[REBUILD_DWRR_GROUP]);
          flip_dwrr_block(block);
          integ_wait_record(ERR_RAM_UNCORRECTED, SRC_DWRR, block, longint'(cycles), found);
        end
        if (found >= 0)
          integ_wait_record(ERR_REBUILD, SRC_INTEG, heap ? REBUILD_HEAP_GROUP : REBUILD_DWRR_GROUP,
                            longint'(cycles), rebuilt);
        if (rebuilt >= 0 && !heap) integ_model_rebuilt(REBUILD_DWRR_GROUP);
      end
    end
    repeat (cycles) @(posedge clk);
  join
  foreach (decisions[p]) decisions[p] = ref_model.port_decisions[p] - first[p];
  disable fork;
endtask

// A double-bit flip in a DWRR block or a heap level is found, the group is
// quarantined and rebuilt, no frame is lost or sent twice, and every other
// port keeps at least 90% of the decisions it makes without the flip.
task automatic test_integ_rebuild(input bit heap);
  longint        clean          [PORTS_MAX];
  longint        faulty         [PORTS_MAX];
  longint        found;
  longint        rebuilt;
  longint        unused_found;
  longint        unused_rebuilt;
  logic   [31:0] irq_status;
  logic   [31:0] last;
  logic   [31:0] cycles;
  logic   [31:0] children;
  logic   [31:0] count;
  int            fault_port;
  int            window;
  window = plusarg_int("window", 20000);
  fault_port = heap ? REBUILD_HEAP_GROUP / GROUPS_PER_PORT_MAX :
      REBUILD_DWRR_GROUP / GROUPS_PER_PORT_MAX;

  // a short run first, so both compared runs start from a reset
  integ_rebuild_window(heap, 1'b0, 300, clean, unused_found, unused_rebuilt);
  integ_rebuild_window(heap, 1'b0, window, clean, unused_found, unused_rebuilt);
  integ_rebuild_window(heap, 1'b1, window, faulty, found, rebuilt);

  $display("INTEG %0s: error record %0d cycles after the flip, rebuild record %0d cycles later",
           test_name, found, rebuilt);
  measure("rebuild_fault_found", real'(found), "cycles", "<= 65536");
  measure("rebuild_after_detection", real'(rebuilt), "cycles", "<= 4096");
  if (found < 0) tb_fail("the flipped row was not reported");
  else if (rebuilt < 0) tb_fail("the group was not rebuilt");
  else if (rebuilt > 4096) tb_fail($sformatf("rebuild took %0d cycles", rebuilt));

  for (int p = 0; p < PORTS_MAX; p++) begin
    $display("INTEG %0s: port %0d decisions %0d without the flip, %0d with it", test_name, p,
             clean[p], faulty[p]);
    if (p != fault_port && faulty[p] * 10 < clean[p] * 9)
      tb_fail($sformatf("port %0d lost more than 10%% of its decisions", p));
  end

  wait_drain(400000);
  reg_read(REG_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_REBUILT]) tb_fail("IRQ_STATUS.REBUILT not set");
  reg_read(rebuild_reg(vhq_integ_rebuild_pkg::RREG_LAST), last);
  reg_read(rebuild_reg(vhq_integ_rebuild_pkg::RREG_CYCLES), cycles);
  reg_read(rebuild_reg(vhq_integ_rebuild_pkg::RREG_CHILDREN), children);
  reg_read(rebuild_reg(vhq_integ_rebuild_pkg::RREG_COUNT), count);
  $display("INTEG %0s: REBUILD_LAST 0x%08h, %0d cycles, %0d subscribers inserted, %0d rebuilds",
           test_name, last, cycles, children, count);
  if (count != 1) tb_fail($sformatf("%0d rebuilds after one flip", count));
  if (!last[vhq_integ_rebuild_pkg::LAST_SEEN] ||
      int'(last[7:0]) != (heap ? REBUILD_HEAP_GROUP : REBUILD_DWRR_GROUP))
    tb_fail($sformatf("REBUILD_LAST reads 0x%08h", last));
  errlog_collect();
  errlog_count[ERR_RAM_UNCORRECTED] = 0;
  errlog_count[ERR_RAM_CORRECTED]   = 0;
  errlog_count[ERR_REBUILD]         = 0;
endtask

// One group as large as its structure allows (2,048 DWRR subscribers, or
// the 341 children of a full heap engine) on a 100 Mb/s port, so it stays
// backlogged, rebuilt on a register request. The time is taken from the
// request to the rebuild record.
task automatic test_integ_rebuild_time(input bit heap);
  int            subs;
  longint        waited;
  longint        asked;
  longint        called;
  longint        rebuilt;
  logic   [31:0] children;
  logic   [31:0] cycles;
  subs = heap ? vhq_heap_pkg::heap_entries(5) : NUM_SUBS;
  start_block();
  cfg_equal_profile(0);
  cfg_port(0, RATE_100M, 4000);
  if (heap) cfg_group(0, 256, 1'b1, 0);
  else cfg_group(0, 256);
  cfg_sub_range(0, subs, 0, 2048);
  commit();
  repeat (3 * NUM_SUBS) @(posedge clk);
  for (int n = 0; n < 2; n++) for (int s = 0; s < subs; s++) u_qm.store(s * CLASSES + 2, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  waited = 0;
  while (int'(u_dut.route_group_active[0]) < subs && waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  $display("INTEG %0s: %0d subscribers active in group 0 after %0d cycles", test_name,
           int'(u_dut.route_group_active[0]), waited);
  if (heap != u_dut.route_heap_mode[0]) tb_fail("group 0 is not in the mode the test set");

  asked = cycle;
  reg_write(rebuild_reg(vhq_integ_rebuild_pkg::RREG_START), 32'h8000_0000);
  called = cycle;
  integ_wait_record(ERR_REBUILD, SRC_INTEG, 0, 100000, rebuilt);
  if (rebuilt >= 0) rebuilt += called - asked;
  if (!heap) begin
    foreach (ref_model.group_subs[0][i]) ref_model.sub_idle_dwrr[ref_model.group_subs[0][i]] = 1'b1;
    ref_model.group_run_sub[0] = -1;
  end
  reg_read(rebuild_reg(vhq_integ_rebuild_pkg::RREG_CHILDREN), children);
  reg_read(rebuild_reg(vhq_integ_rebuild_pkg::RREG_CYCLES), cycles);
  $display("INTEG %0s: rebuild of %0d subscribers in %0d cycles (%0d in REBUILD_CYCLES)",
           test_name, children, rebuilt, cycles);
  measure(heap ? "rebuild_full_heap" : "rebuild_dwrr_2048", real'(rebuilt), "cycles", "<= 4096");
  if (rebuilt < 0) tb_fail("the group was not rebuilt");
  else if (rebuilt > 4096) tb_fail($sformatf("rebuild took %0d cycles", rebuilt));
  if (int'(children) < subs - 4)
    tb_fail($sformatf("%0d of %0d subscribers inserted", children, subs));

  // the rest drains at 25 Gb/s
  cfg_port(0, RATE_25G, 4000);
  commit();
  wait_drain(400000);
  errlog_collect();
  errlog_count[ERR_REBUILD] = 0;
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_test_integ(input string name, output bit found);
  found = 1'b1;
  case (name)
    "integ_scrub_single":       test_integ_scrub_single();
    "integ_scrub_double":       test_integ_scrub_double();
    "integ_single_flip":        test_integ_single_flip();
    "integ_double_flip":        test_integ_double_flip();
    "integ_protocol":           test_integ_protocol();
    "integ_watchdog":           test_integ_watchdog();
    // rebuild and audit
    "integ_rebuild_dwrr":       test_integ_rebuild(1'b0);
    "integ_rebuild_heap":       test_integ_rebuild(1'b1);
    "integ_rebuild_time_dwrr":  test_integ_rebuild_time(1'b0);
    "integ_rebuild_time_heap":  test_integ_rebuild_time(1'b1);
    "integ_scrub_survey":       test_integ_scrub_survey();
    "integ_scrub_survey_mixed": test_integ_scrub_survey(1'b1);
    "integ_uc2_ring_flip":      test_integ_uc2(UC2_RING_FLIP);
    "integ_uc2_heap_flip":      test_integ_uc2(UC2_HEAP_FLIP);
    "integ_uc2_ring_link":      test_integ_uc2(UC2_RING_LINK);
    "integ_uc2_heap_link":      test_integ_uc2(UC2_HEAP_LINK);
    "integ_dr17_rebuild":       test_integ_dr17_rebuild();
    "integ_starved_child":      test_integ_starved_child();
    "integ_cfg_flip":           test_integ_cfg_flip();
    "integ_stats_flip":         test_integ_stats_flip();
    "integ_reconcile":          test_integ_reconcile();
    default:                    found = 1'b0;
  endcase
endtask
