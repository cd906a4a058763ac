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
// Wrapper scrub of every state RAM
// -----------------------------------------------------------------------------
// One RAM of each kind per unit (heap engine 0 for the heap engines) is
// flipped in its last row, which use-case-1 traffic from subscriber 0 leaves
// idle. The flip is found by a scrub read, by a user read or by a user write
// of the row, and the watch below keeps the first of these with its cycle.

localparam int SCRUB_TB_RAMS = 44;

string  scrub_name        [SCRUB_TB_RAMS];
int     scrub_slot        [SCRUB_TB_RAMS];
int     scrub_depth       [SCRUB_TB_RAMS];
int     scrub_copies      [SCRUB_TB_RAMS];
bit     scrub_armed       [SCRUB_TB_RAMS];
longint scrub_planted     [SCRUB_TB_RAMS];
longint scrub_found       [SCRUB_TB_RAMS];
string  scrub_how         [SCRUB_TB_RAMS];
longint scrub_logged      [SCRUB_TB_RAMS];
bit     scrub_undo_on_find;
longint scrub_pass_start  [SCRUB_TB_RAMS];
longint scrub_pass_longest[SCRUB_TB_RAMS];
int     scrub_pass_count  [SCRUB_TB_RAMS];
event   scrub_flip_event  [SCRUB_TB_RAMS];
int     scrub_flip_copy   [SCRUB_TB_RAMS];
bit     scrub_flip_double [SCRUB_TB_RAMS];

function automatic void integ_scrub_watch(input int id, input vhq_ram_pkg::scrub_report_t report,
                                          input logic read_corrected, input logic read_lost,
                                          input int read_row, input logic write_en,
                                          input int write_row);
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
  vhq_integ_pkg::scrub_origin_t origin;
  logic [QUEUE_W-1:0]           row;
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
          u_dut.err_rec[ERR_INTEG].index == integ_scrub_index(id) &&
          u_dut.err_rec[ERR_INTEG].cause inside {ERR_RAM_CORRECTED, ERR_RAM_UNCORRECTED,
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
  `INTEG_SCRUB_GRID(0, "class row", vhq_integ_pkg::SCRUB_CSEL + 0,
                   u_dut.u_csel.u_ram, 1, 15, 128)
  `INTEG_SCRUB_GRID(1, "deferred next", vhq_integ_pkg::SCRUB_CSEL + 1,
                   u_dut.u_csel.u_defer.u_next, 1, 15, 128)
  `INTEG_SCRUB_GRID(2, "look-ahead", vhq_integ_pkg::SCRUB_CSEL + 2,
                   u_dut.u_csel.u_defer.u_look, 1, 15, 128)
  `INTEG_SCRUB_GRID(3, "DWRR bank 0", vhq_integ_pkg::SCRUB_DWRR + 0,
                   u_dut.u_dwrr.g_bank[0].u_bank, 1, 16, 128)
  `INTEG_SCRUB_GRID(4, "DWRR bank 1", vhq_integ_pkg::SCRUB_DWRR + 1,
                   u_dut.u_dwrr.g_bank[1].u_bank, 1, 16, 128)
  `INTEG_SCRUB_GRID(5, "DWRR bank 2", vhq_integ_pkg::SCRUB_DWRR + 2,
                   u_dut.u_dwrr.g_bank[2].u_bank, 1, 16, 128)
  `INTEG_SCRUB_GRID(6, "DWRR bank 3", vhq_integ_pkg::SCRUB_DWRR + 3,
                   u_dut.u_dwrr.g_bank[3].u_bank, 1, 16, 128)
  `INTEG_SCRUB_GRID(7, "DWRR link", vhq_integ_pkg::SCRUB_DWRR + 4,
                   u_dut.u_dwrr.u_link, 1, 16, 128)
  `INTEG_SCRUB_GRID(8, "DWRR owner", vhq_integ_pkg::SCRUB_DWRR + 5,
                   u_dut.u_dwrr.u_owner, 1, 16, 128)
  `INTEG_SCRUB_GRID(9, "DWRR free list", vhq_integ_pkg::SCRUB_DWRR + 6,
                   u_dut.u_dwrr.u_free.u_ram, 1, 16, 128)
  `INTEG_SCRUB_GRID(10, "DWRR group", vhq_integ_pkg::SCRUB_DWRR + 7,
                   u_dut.u_dwrr.u_group, 1, 1, 128)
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
  `INTEG_SCRUB_GRID(16, "mode move", vhq_integ_pkg::SCRUB_MOVE,
                   u_dut.u_mode_move.u_last_head, 1, 1, 128)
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
  `INTEG_SCRUB_FLOPS(35, "error log", vhq_integ_pkg::SCRUB_ERRLOG,
                    u_dut.u_errlog.u_ram, 1)
  `INTEG_SCRUB_GRID(36, "integ backlog", vhq_integ_pkg::SCRUB_INTEG + 0,
                   u_dut.u_integ.u_watch.u_backlog, 1, 1, 128)
  `INTEG_SCRUB_GRID(37, "integ age", vhq_integ_pkg::SCRUB_INTEG + 1,
                   u_dut.u_integ.u_watch.u_age, 1, 1, 128)
  `INTEG_SCRUB_GRID(38, "heap 0 map", vhq_integ_pkg::SCRUB_HEAP + 0,
                   u_dut.g_heap[0].u_heap.u_map, 1, 15, 128)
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
    line = $sformatf("SCRUB %0s: %0s, depth %0d, %0s after %0d cycles,", kind, scrub_name[id],
                     scrub_depth[id], scrub_how[id], scrub_found[id]);
    $display("%0s logged after %0d, longest pass %0d in %0d", line, scrub_logged[id],
             scrub_pass_longest[id], scrub_pass_count[id]);
    if (scrub_found[id] < 0 || scrub_found[id] > 65536)
      tb_fail($sformatf("%0s flip in %0s not found within 65,536 cycles", kind, scrub_name[id]));
    else if (scrub_found[id] > slowest) slowest = scrub_found[id];
    if (scrub_how[id].substr(0, 4) == "scrub" && scrub_logged[id] < 0)
      tb_fail($sformatf("%0s flip in %0s found by the scrub but not logged", kind,
                        scrub_name[id]));
    if (kind == "double" && scrub_copies[id] == 1 && scrub_how[id] inside {"scrub corrected",
                                                                           "read corrected"})
      tb_fail($sformatf("double flip in %0s reported as corrected", scrub_name[id]));
    if (kind == "double" && scrub_copies[id] == 2 && scrub_how[id] inside {"scrub lost",
                                                                           "read lost"})
      tb_fail($sformatf("double flip in one copy of %0s reported as lost", scrub_name[id]));
    if (scrub_pass_count[id] >= 2)
      measure({"scrub_pass_", scrub_name[id]}, real'(scrub_pass_longest[id]), "cycles",
              "<= 65536");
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
    tb_fail($sformatf("%0d decisions with single flips in every RAM, %0d without", flipped,
                      clean));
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
  scrub_undo_on_find = 1'b1;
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
  integ_scrub_collect();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_test_integ(input string name, output bit found);
  found = 1'b1;
  case (name)
    "integ_scrub_single": test_integ_scrub_single();
    "integ_scrub_double": test_integ_scrub_double();
    "integ_single_flip":  test_integ_single_flip();
    "integ_double_flip":  test_integ_double_flip();
    "integ_protocol":     test_integ_protocol();
    "integ_watchdog":     test_integ_watchdog();
    "integ_scrub_survey": test_integ_scrub_survey();
    "integ_scrub_survey_mixed": test_integ_scrub_survey(1'b1);
    default:              found = 1'b0;
  endcase
endtask
