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
// Use-case-1 traffic
// -----------------------------------------------------------------------------

// Every port at 25 Gb/s with two groups of four subscribers from first_sub,
// responses at 24 cycles, no random AXI delays and the time of day moved on
// to a whole second (plus the same 7 ns), so two runs from reset see the same
// cycles.
task automatic integ_uc1_setup(input int first_sub, output int queues[$],
                               input bit mixed = 1'b0);
  int subs[$];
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
  int          queues[$];
  longint      found_busy;
  longint      found_idle;
  logic [31:0] irq_status;
  logic [31:0] scrub;
  int          count;
  bit          saturated;
  int          busy_row;
  int          idle_row;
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
    tb_fail($sformatf("double flip in one copy of row %0d not reported in 65,536 cycles",
                      busy_row));

  flip_counts(0, idle_row, 7);
  flip_counts(0, idle_row, 30);
  flip_counts(1, idle_row, 7);
  flip_counts(1, idle_row, 30);
  integ_wait_record(ERR_RAM_UNCORRECTED, SRC_QTAB, idle_row, 70000, found_idle);
  measure("double_flip_both_copies_found", real'(found_idle), "cycles", "<= 65536");
  if (found_idle < 0 || found_idle > 65536)
    tb_fail($sformatf("double flip in both copies of row %0d not reported in 65,536 cycles",
                      idle_row));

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
  int          subs[$];
  logic [31:0] irq_status;
  int          count;
  bit          saturated;
  int          causes[3];
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0, 1, 2, 3}, RATE_25G, 65535);
  spread_subs('{0, 1, 2, 3}, 2, 2, 10000, subs);
  set_rsp_timeout(1024);
  commit();
  u_qm.lose_percent  = 2;
  u_qm.dup_percent   = 2;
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
      tb_fail($sformatf("cause %0d counted %0d against %0d in the log", causes[i], count,
                        errlog_count[causes[i]]));
  end
  if (errlog_count[ERR_RSP_UNMATCHED] == 0) tb_fail("no unmatched response was logged");
  if (errlog_count[ERR_RSP_TIMEOUT] == 0) tb_fail("no missing response was logged");
endtask

// Two groups of a 100 Mb/s port sending 1,518-byte frames wait about 100,000
// cycles between decisions and are reported against a limit of 20,000, while
// the groups of a 25 Gb/s port are not.
task automatic test_integ_watchdog();
  int          fast_subs[$];
  int          slow_subs[$];
  int          queues[$];
  int          slow_groups[$];
  logic [31:0] irq_status;
  logic [31:0] last;
  int          reported[GROUPS_MAX];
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
string  survey_name     [SURVEY_RAMS];
int     survey_depth    [SURVEY_RAMS];
longint survey_idle     [SURVEY_RAMS];
longint survey_start    [SURVEY_RAMS];
longint survey_longest  [SURVEY_RAMS];
int     survey_passes   [SURVEY_RAMS];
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
  int          queues[$];
  logic [31:0] scrub;
  int          passes_before;
  longint      start;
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
  int     queues[$];
  longint first[PORTS_MAX];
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
        // A rebuilt DWRR group starts every subscriber with a cleared deficit,
        // as a migration does, so the model's deficits restart there.
        if (rebuilt >= 0 && !heap) begin
          foreach (ref_model.group_subs[REBUILD_DWRR_GROUP][i])
            ref_model.sub_idle_dwrr[ref_model.group_subs[REBUILD_DWRR_GROUP][i]] = 1'b1;
          ref_model.group_run_sub[REBUILD_DWRR_GROUP] = -1;
        end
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
  longint      clean[PORTS_MAX];
  longint      faulty[PORTS_MAX];
  longint      found;
  longint      rebuilt;
  longint      unused_found;
  longint      unused_rebuilt;
  logic [31:0] irq_status;
  logic [31:0] last;
  logic [31:0] cycles;
  logic [31:0] children;
  logic [31:0] count;
  int          fault_port;
  int          window;
  window     = plusarg_int("window", 20000);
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
  int          subs;
  longint      waited;
  longint      asked;
  longint      called;
  longint      rebuilt;
  logic [31:0] children;
  logic [31:0] cycles;
  subs = heap ? vhq_heap_pkg::heap_entries(5) : NUM_SUBS;
  start_block();
  cfg_equal_profile(0);
  cfg_port(0, RATE_100M, 4000);
  if (heap) cfg_group(0, 256, 1'b1, 0);
  else cfg_group(0, 256);
  cfg_sub_range(0, subs, 0, 2048);
  commit();
  repeat (3 * NUM_SUBS) @(posedge clk);
  for (int n = 0; n < 2; n++)
    for (int s = 0; s < subs; s++) u_qm.store(s * CLASSES + 2, 64);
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
  measure(heap ? "rebuild_full_heap" : "rebuild_dwrr_2048", real'(rebuilt), "cycles",
          "<= 4096");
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
    "integ_single_flip":  test_integ_single_flip();
    "integ_double_flip":  test_integ_double_flip();
    "integ_protocol":     test_integ_protocol();
    "integ_watchdog":     test_integ_watchdog();
    // rebuild and audit
    "integ_rebuild_dwrr": test_integ_rebuild(1'b0);
    "integ_rebuild_heap": test_integ_rebuild(1'b1);
    "integ_rebuild_time_dwrr": test_integ_rebuild_time(1'b0);
    "integ_rebuild_time_heap": test_integ_rebuild_time(1'b1);
    "integ_scrub_survey": test_integ_scrub_survey();
    "integ_scrub_survey_mixed": test_integ_scrub_survey(1'b1);
    default:              found = 1'b0;
  endcase
endtask
