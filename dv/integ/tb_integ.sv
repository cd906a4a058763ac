// =============================================================================
// tb_integ.sv
// Unit testbench of the integrity unit
// =============================================================================

`timescale 1ns / 1ps

module tb_integ;
  import vhq_pkg::*;
  import vhq_integ_pkg::*;

  localparam int unsigned NUM_SUBS = 64;
  localparam int unsigned NUM_PORTS = 16;
  localparam int unsigned GROUPS_PER_PORT = 16;
  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT;
  localparam int unsigned SWEEP = 256;
  localparam int unsigned REPORT_SLACK = 8;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                                                                 clk;
  logic                                                                 rst_n;
  logic                                                                 rst_sync_n;
  logic                                                                 init_done;
  logic                                                                 integ_init_done;
  unit_reg_req_t                                                        csr_unit_reg;
  unit_reg_rsp_t                                                        integ_csr_reg;
  logic                       [            IRQ_CAUSES-1:0]              integ_csr_irq;
  logic                                                                 csr_integ_ind_valid;
  ind_req_t                                                             csr_integ_ind;
  logic                                                                 integ_csr_ind_valid;
  ind_rsp_t                                                             integ_csr_ind;
  logic                       [           ERR_SOURCES-1:0]              err_valid;
  err_rec_t                   [           ERR_SOURCES-1:0]              err_rec;
  logic                                                                 integ_errlog_valid;
  err_rec_t                                                             integ_errlog_rec;
  logic                       [vhq_integ_pkg::LIMIT_W-1:0]              loc_limit;
  logic                       [             NUM_PORTS-1:0]              loc_held;
  logic                                                                 loc_watch_valid;
  logic                       [               GROUP_W-1:0]              loc_watch_group;
  logic                                                                 scrub_valid;
  logic                                                                 scrub_ready;
  logic                       [                 SUB_W-1:0]              scrub_row;
  logic                                                                 decide_valid;
  logic                                                                 decide_ready;
  decide_t                                                              decide;
  logic                                                                 backlog_valid;
  logic                       [               GROUP_W-1:0]              backlog_group;
  logic                       [               CLASS_W-1:0]              backlog_cls;
  logic                                                                 backlog_up;
  logic                       [             NUM_PORTS-1:0]              port_xoff;
  logic                       [             NUM_PORTS-1:0][CLASSES-1:0] pfc_pause;
  vhq_ram_pkg::scrub_report_t [            SCRUB_RAMS-1:0]              ram_scrub;

  initial begin
    clk = 1'b0;
    forever #1.176 clk = !clk;
  end

  vhq_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // The own records of the unit go back into the record inputs, as in the top
  always_comb begin
    err_valid = stim_valid;
    err_rec = stim_rec;
    err_valid[ERR_INTEG] = integ_errlog_valid;
    err_rec[ERR_INTEG] = integ_errlog_rec;
  end

  vhq_integ #(
      .NUM_SUBS       (NUM_SUBS),
      .NUM_PORTS      (NUM_PORTS),
      .GROUPS_PER_PORT(GROUPS_PER_PORT)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .init_done              (init_done),
      .integ_init_done        (integ_init_done),
      .csr_unit_reg           (csr_unit_reg),
      .integ_csr_reg          (integ_csr_reg),
      .integ_csr_irq          (integ_csr_irq),
      .csr_integ_ind_valid    (csr_integ_ind_valid),
      .csr_integ_ind          (csr_integ_ind),
      .integ_csr_ind_valid    (integ_csr_ind_valid),
      .integ_csr_ind          (integ_csr_ind),
      .err_valid              (err_valid),
      .err_rec                (err_rec),
      .integ_errlog_valid     (integ_errlog_valid),
      .integ_errlog_rec       (integ_errlog_rec),
      .integ_loc_limit        (loc_limit),
      .integ_loc_held         (loc_held),
      .integ_loc_watch_valid  (loc_watch_valid),
      .integ_loc_watch_group  (loc_watch_group),
      .ram_integ_scrub        (ram_scrub),
      .integ_qtab_scrub_valid (scrub_valid),
      .integ_qtab_scrub_ready (scrub_ready),
      .integ_qtab_scrub_row   (scrub_row),
      .port_qtab_decide_valid (decide_valid),
      .port_qtab_decide_ready (decide_ready),
      .port_qtab_decide       (decide),
      .csel_port_backlog_valid(backlog_valid),
      .csel_port_backlog_group(backlog_group),
      .csel_port_backlog_cls  (backlog_cls),
      .csel_port_backlog_up   (backlog_up),
      .port_xoff              (port_xoff),
      .pfc_pause              (pfc_pause)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  logic        [ERR_SOURCES-1:0] stim_valid;
  err_rec_t    [ERR_SOURCES-1:0] stim_rec;
  int unsigned                   errors;
  longint                        cycle;
  string                         test_name;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) cycle++;

  // ---------------------------------------------------------------------------
  // Register access, answered in the cycle of the request
  // ---------------------------------------------------------------------------

  task automatic reg_write(input logic [UNIT_REG_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_hit = 1'b1);
    @(negedge clk);
    csr_unit_reg.write_valid = 1'b1;
    csr_unit_reg.write_addr  = addr;
    csr_unit_reg.write_data  = data;
    csr_unit_reg.write_strb  = strb;
    #0.1;
    if (integ_csr_reg.write_hit !== expect_hit) begin
      fail($sformatf("write to word %0d answered hit %b", addr, integ_csr_reg.write_hit));
    end
    @(negedge clk);
    csr_unit_reg.write_valid = 1'b0;
  endtask

  task automatic reg_read(input logic [UNIT_REG_W-1:0] addr, output logic [31:0] data,
                          input bit expect_hit = 1'b1);
    @(negedge clk);
    csr_unit_reg.read_addr = addr;
    #0.1;
    data = integ_csr_reg.read_data;
    if (integ_csr_reg.read_hit !== expect_hit) begin
      fail($sformatf("read of word %0d answered hit %b", addr, integ_csr_reg.read_hit));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Counter and interrupt model
  // ---------------------------------------------------------------------------

  longint model_count  [COUNTERS];
  bit     model_sat    [COUNTERS];
  int     irq_expect   [       $];
  bit     check_counts;

  function automatic logic [IRQ_CAUSES-1:0] causes_of(input logic [ERR_SOURCES-1:0] valid,
                                                      input err_rec_t [ERR_SOURCES-1:0] rec);
    logic [IRQ_CAUSES-1:0] causes;
    causes = '0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (valid[source]) begin
        case (rec[source].cause)
          ERR_RAM_CORRECTED, ERR_RAM_REPAIRED: causes[IRQ_CAUSE_CORRECTED] = 1'b1;
          ERR_RAM_UNCORRECTED: causes[IRQ_CAUSE_UNCORRECTED] = 1'b1;
          ERR_RSP_UNMATCHED, ERR_RSP_TIMEOUT, ERR_RSP_LENGTH: causes[IRQ_CAUSE_PROTOCOL] = 1'b1;
          ERR_WATCHDOG: causes[IRQ_CAUSE_WATCHDOG] = 1'b1;
          ERR_AUDIT: causes[IRQ_CAUSE_AUDIT] = 1'b1;
          ERR_REBUILD: causes[IRQ_CAUSE_REBUILT] = 1'b1;
          default: ;
        endcase
      end
    end
    return causes;
  endfunction

  // The causes follow the records by one cycle, the counts by three
  logic [IRQ_CAUSES-1:0] causes_expected_q;

  always @(posedge clk) begin
    if (!rst_sync_n) begin
      causes_expected_q <= '0;
    end else begin
      if (integ_csr_irq !== causes_expected_q) begin
        fail($sformatf("interrupt causes %h, expected %h", integ_csr_irq, causes_expected_q));
      end
      causes_expected_q <= causes_of(err_valid, err_rec);
      for (int source = 0; source < ERR_SOURCES; source++) begin
        if (err_valid[source]) begin
          for (int counter = 0; counter < COUNTERS; counter++) begin
            if (err_rec[source].cause == COUNTER_CAUSE[counter]) begin
              model_count[counter]++;
            end
          end
        end
      end
    end
  end

  task automatic settle();
    repeat (4) @(posedge clk);
  endtask

  task automatic check_counters();
    logic   [31:0] value;
    longint        expected;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      reg_read(IREG_COUNT_FIRST + UNIT_REG_W'(counter), value);
      expected = (model_count[counter] >= (1 << COUNT_W)) ? (1 << COUNT_W) - 1 :
          model_count[counter];
      if ((value[COUNT_W-1:0] != expected) ||
          (value[COUNT_SATURATED] != (model_count[counter] >= (1 << COUNT_W)))) begin
        fail($sformatf("counter %0d reads %h, expected %0d", counter, value, expected));
      end
    end
  endtask

  task automatic clear_counter(input int counter);
    reg_write(IREG_COUNT_FIRST + UNIT_REG_W'(counter), 32'h8000_0000, 4'h8);
    model_count[counter] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog model
  // ---------------------------------------------------------------------------

  int     backlog_count[NUM_GROUPS] [CLASSES];
  longint wait_start   [NUM_GROUPS];
  bit     wait_reported[NUM_GROUPS];
  longint prev_start   [NUM_GROUPS];
  longint prev_end     [NUM_GROUPS];
  bit     prev_reported[NUM_GROUPS];
  int     limit;
  longint limit_since;
  int     reports;
  bit     watch_check;

  function automatic bit model_waiting(input int group);
    int port;
    bit any;
    port = group / GROUPS_PER_PORT;
    if (port_xoff[port]) return 1'b0;
    any = 1'b0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      if ((backlog_count[group][cls] != 0) && !pfc_pause[port][cls]) any = 1'b1;
    end
    return any;
  endfunction

  function automatic void restart(input int group);
    if (wait_start[group] >= 0) begin
      prev_start[group]    = wait_start[group];
      prev_end[group]      = cycle;
      prev_reported[group] = wait_reported[group];
    end
    wait_start[group]    = -1;
    wait_reported[group] = 1'b0;
  endfunction

  // Waits are tracked whatever the limit. Decisions end a wait in their cycle.
  // The mask of the unit lags the model by two cycles, which REPORT_SLACK
  // covers.
  always @(posedge clk) begin
    if (rst_sync_n && watch_check) begin
      if (integ_errlog_valid && (integ_errlog_rec.cause == ERR_WATCHDOG)) begin
        int group;
        group = int'(integ_errlog_rec.index);
        reports++;
        if ((wait_start[group] >= 0) && !wait_reported[group] &&
            (cycle - wait_start[group] >= limit)) begin
          wait_reported[group] = 1'b1;
        end else if ((cycle - prev_end[group] <= REPORT_SLACK) && !prev_reported[group] &&
                     (prev_end[group] - prev_start[group] >= limit)) begin
          prev_reported[group] = 1'b1;
        end else begin
          fail($sformatf(
               "group %0d reported after waiting %0d cycles, limit %0d",
               group,
               (wait_start[group] >= 0) ? cycle - wait_start[group] : -1,
               limit
               ));
        end
      end

      for (int group = 0; group < NUM_GROUPS; group++) begin
        if ((decide_valid && decide_ready && (int'(decide.group) == group)) || !model_waiting(
                group
            )) begin
          restart(group);
        end else if (wait_start[group] < 0) begin
          wait_start[group] = cycle;
        end
        // a wait that began before the limit was set counts from the write
        if ((limit != 0) && (wait_start[group] >= 0) && !wait_reported[group] &&
            (cycle - ((wait_start[group] > limit_since) ? wait_start[group] : limit_since) >
             limit + 2 * SWEEP + REPORT_SLACK)) begin
          fail($sformatf(
               "group %0d waited %0d cycles unreported, limit %0d",
               group,
               cycle - wait_start[group],
               limit
               ));
          wait_reported[group] = 1'b1;
        end
      end
    end
  end

  task automatic watch_reset_model();
    foreach (wait_start[group]) begin
      wait_start[group] = -1;
      wait_reported[group] = 1'b0;
      prev_start[group] = 0;
      prev_end[group] = -1000;
      prev_reported[group] = 1'b1;
      for (int cls = 0; cls < CLASSES; cls++) backlog_count[group][cls] = 0;
    end
    reports = 0;
  endtask

  task automatic set_limit(input int cycles);
    reg_write(IREG_WATCHDOG_LIMIT, 32'(cycles));
    limit = cycles;
    limit_since = cycle;
  endtask

  // One backlog change, in the cycle after the call
  task automatic backlog_event(input int group, input int cls, input bit up);
    @(negedge clk);
    backlog_valid = 1'b1;
    backlog_group = GROUP_W'(group);
    backlog_cls   = CLASS_W'(cls);
    backlog_up    = up;
    if (up) backlog_count[group][cls]++;
    else if (backlog_count[group][cls] > 0) backlog_count[group][cls]--;
    @(negedge clk);
    backlog_valid = 1'b0;
  endtask

  task automatic check_mask();
    settle();
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        if (dut.u_watch.mask_q[group][cls] != (backlog_count[group][cls] != 0)) begin
          fail($sformatf(
               "backlog of group %0d class %0d is %b, count %0d",
               group,
               cls,
               dut.u_watch.mask_q[group][cls],
               backlog_count[group][cls]
               ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Backdoor bit flips into the RAM models
  // ---------------------------------------------------------------------------
  // The age RAM and the backlog RAM are each two row tiles of the 128 x 64
  // register file, one and two tiles wide.

  task automatic flip_age(input int row, input int bit_index);
    if (row < 128)
      dut.u_watch.u_age.g_copy[0].u_array.g_tiles.g_row[0].g_col[0].g_macro.u_macro.mem[row][bit_index] ^= 1'b1;
    else
      dut.u_watch.u_age.g_copy[0].u_array.g_tiles.g_row[1].g_col[0].g_macro.u_macro.mem[row-128][bit_index] ^= 1'b1;
  endtask

  task automatic flip_backlog(input int row, input int bit_index);
    case ({
      row >= 128, bit_index >= 64
    })
      2'b00:
      dut.u_watch.u_backlog.g_copy[0].u_array.g_tiles.g_row[0].g_col[0].g_macro.u_macro.mem[row][bit_index] ^= 1'b1;
      2'b01:
      dut.u_watch.u_backlog.g_copy[0].u_array.g_tiles.g_row[0].g_col[1].g_macro.u_macro.mem[row][bit_index-64] ^= 1'b1;
      2'b10:
      dut.u_watch.u_backlog.g_copy[0].u_array.g_tiles.g_row[1].g_col[0].g_macro.u_macro.mem[row-128][bit_index] ^= 1'b1;
      default:
      dut.u_watch.u_backlog.g_copy[0].u_array.g_tiles.g_row[1].g_col[1].g_macro.u_macro.mem[row-128][bit_index-64] ^= 1'b1;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  task automatic reset_block();
    rst_n = 1'b0;
    init_done = 1'b0;
    repeat (4) @(negedge clk);
    foreach (model_count[counter]) model_count[counter] = 0;
    watch_reset_model();
    rst_n = 1'b1;
    while (!integ_init_done) @(negedge clk);
    init_done = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Random records on every source, counts read back and cleared, and a
  // counter driven into saturation from a backdoor start value
  task automatic test_counters();
    err_cause_e causes[$];
    logic [31:0] value;
    causes = '{
        ERR_RSP_UNMATCHED,
        ERR_RSP_TIMEOUT,
        ERR_LEN_INVALID,
        ERR_RAM_CORRECTED,
        ERR_RAM_UNCORRECTED,
        ERR_RSP_LENGTH,
        ERR_AUDIT,
        ERR_WATCHDOG,
        ERR_REBUILD,
        ERR_RAM_REPAIRED,
        ERR_GATE_FIT
    };
    check_counts = 1'b1;
    repeat (3000) begin
      @(negedge clk);
      for (int source = 0; source < ERR_SOURCES; source++) begin
        stim_valid[source] = (source != ERR_INTEG) && ($urandom_range(3) == 0);
        stim_rec[source].cause = causes[$urandom_range(causes.size()-1)];
        stim_rec[source].source = err_source_e'(source % 11);
        stim_rec[source].ram = 4'($urandom);
        stim_rec[source].index = QUEUE_W'($urandom);
      end
    end
    @(negedge clk);
    stim_valid = '0;
    settle();
    check_counters();

    // clear one counter while records of its cause arrive
    for (int counter = 0; counter < COUNTERS; counter += 3) clear_counter(counter);
    settle();
    check_counters();

    // saturation of the correction count
    @(negedge clk);
    dut.u_count.count_q[CNT_CORRECTED] = COUNT_W'((1 << COUNT_W) - 40);
    model_count[CNT_CORRECTED] = (1 << COUNT_W) - 40;
    repeat (10) begin
      @(negedge clk);
      for (int source = 0; source < ERR_SOURCES; source++) begin
        stim_valid[source] = (source != ERR_INTEG);
        stim_rec[source].cause = ERR_RAM_CORRECTED;
      end
    end
    @(negedge clk);
    stim_valid = '0;
    settle();
    check_counters();
    reg_read(IREG_COUNT_FIRST + UNIT_REG_W'(CNT_CORRECTED), value);
    if (!value[COUNT_SATURATED]) fail("saturated counter does not say so");
    clear_counter(CNT_CORRECTED);
    settle();
    check_counters();
  endtask

  // Registers, strobes, the window edges and the indirect tables
  task automatic test_regs();
    logic [31:0] value;
    reg_read(IREG_CTRL, value);
    if (value != 32'h1) fail($sformatf("CTRL resets to %h", value));
    reg_read(IREG_WATCHDOG_LIMIT, value);
    if (value != 32'h0) fail($sformatf("WATCHDOG_LIMIT resets to %h", value));
    reg_write(IREG_WATCHDOG_LIMIT, 32'hFFFF_FFFF, 4'b0101);
    reg_read(IREG_WATCHDOG_LIMIT, value);
    if (value != 32'h007F_00FF) fail($sformatf("WATCHDOG_LIMIT after strobes %h", value));
    reg_write(IREG_WATCHDOG_LIMIT, 32'h0);
    reg_write(IREG_QTAB_SCRUB, 32'hFFFF_FFFF);
    reg_read(IREG_RECORDS_LOST, value);
    if (value != 0) fail($sformatf("RECORDS_LOST reads %h", value));
    for (int word = 0; word < 128; word++) begin
      bit inside_unit;
      inside_unit = ((word >= IREG_CTRL) && (word <= IREG_RECORDS_LOST)) ||
          ((word >= IREG_COUNT_FIRST) && (word < IREG_COUNT_FIRST + COUNTERS));
      reg_read(UNIT_REG_W'(word), value, inside_unit);
      if (!inside_unit && (value != 0)) fail($sformatf("word %0d reads %h", word, value));
      if (!inside_unit) reg_write(UNIT_REG_W'(word), 32'hFFFF_FFFF, 4'hF, 1'b0);
    end

    // tables 22 and 23 fail at once
    for (int table_id = 22; table_id <= 23; table_id++) begin
      @(negedge clk);
      csr_integ_ind_valid = 1'b1;
      csr_integ_ind.table_id = table_e'(table_id);
      csr_integ_ind.row = 16'($urandom);
      @(negedge clk);
      csr_integ_ind_valid = 1'b0;
      if (!integ_csr_ind_valid || !integ_csr_ind.error) fail("indirect access not refused");
    end
  endtask

  // Queue table scrub requests against a ready with random gaps
  task automatic test_scrub();
    int          expected_row;
    int          passes;
    logic [31:0] value;
    expected_row = 0;
    passes = 0;
    repeat (NUM_SUBS * 20) begin
      @(negedge clk);
      scrub_ready = scrub_valid && ($urandom_range(3) == 0);
      if (scrub_ready) begin
        if (int'(scrub_row) != expected_row) begin
          fail($sformatf("scrub row %0d, expected %0d", scrub_row, expected_row));
        end
        expected_row = (expected_row + 1) % NUM_SUBS;
        if (expected_row == 0) passes++;
      end
    end
    @(negedge clk);
    scrub_ready = 1'b0;
    reg_read(IREG_QTAB_SCRUB, value);
    if ((int'(value[15:0]) != passes) || (int'(value[16+:SUB_W]) != expected_row)) begin
      fail($sformatf("QTAB_SCRUB reads %h after %0d passes, row %0d", value, passes, expected_row));
    end
    $display("tb_integ: %0d queue table scrub passes", passes);

    // cleared enable: the waiting request is taken, then no more
    reg_write(IREG_CTRL, 32'h0);
    @(negedge clk);
    scrub_ready = scrub_valid;
    @(negedge clk);
    scrub_ready = 1'b0;
    repeat (8) begin
      @(negedge clk);
      if (scrub_valid) fail("scrub request with the enable cleared");
    end
    reg_write(IREG_CTRL, 32'h1);
    repeat (3) @(negedge clk);
    if (!scrub_valid) fail("scrub requests do not resume");
  endtask

  // Random decisions, backlog and pause over all groups, with the limit
  // changed once. Starved groups must be reported within the bound and no
  // group early.
  task automatic watch_phase(input int cycles, input int serve_gap, input int starved_first,
                             input int starved_count);
    int next_serve[NUM_GROUPS];
    foreach (next_serve[group]) next_serve[group] = $urandom_range(serve_gap);
    for (int step = 0; step < cycles; step++) begin
      @(negedge clk);
      decide_valid  = 1'b0;
      backlog_valid = 1'b0;
      if ($urandom_range(2000) == 0) begin
        port_xoff[$urandom_range(NUM_PORTS-1)] ^= 1'b1;
      end
      if ($urandom_range(500) == 0) begin
        pfc_pause[$urandom_range(NUM_PORTS-1)][$urandom_range(CLASSES-1)] ^= 1'b1;
      end
      if ($urandom_range(3) == 0) begin
        int group;
        int cls;
        group = $urandom_range(NUM_GROUPS - 1);
        cls   = $urandom_range(CLASSES - 1);
        if ($urandom_range(4) == 0) group = int'(backlog_group);
        backlog_valid = 1'b1;
        backlog_group = GROUP_W'(group);
        backlog_cls = CLASS_W'(cls);
        backlog_up = (backlog_count[group][cls] == 0) || ($urandom_range(2) != 0);
        if (backlog_up) backlog_count[group][cls]++;
        else backlog_count[group][cls]--;
      end
      for (int offset = 0; offset < NUM_GROUPS; offset++) begin
        int group;
        group = (int'(cycle) + offset) % NUM_GROUPS;
        if ((group >= starved_first) && (group < starved_first + starved_count)) continue;
        if (next_serve[group] <= step) begin
          decide_valid = $urandom_range(1);
          decide_ready = 1'b1;
          decide.group = GROUP_W'(group);
          next_serve[group] = step + 1 + $urandom_range(serve_gap);
          break;
        end
      end
    end
    @(negedge clk);
    decide_valid  = 1'b0;
    backlog_valid = 1'b0;
  endtask

  task automatic test_watchdog();
    logic [31:0] value;
    watch_check = 1'b1;

    // back-to-back changes of one group, read back as the class mask
    for (int step = 0; step < 40; step++) begin
      @(negedge clk);
      backlog_valid = 1'b1;
      backlog_group = GROUP_W'(7);
      backlog_cls = CLASS_W'(step % 3);
      backlog_up = (step < 30);
      if (backlog_up) backlog_count[7][step%3]++;
      else backlog_count[7][step%3]--;
    end
    @(negedge clk);
    backlog_valid = 1'b0;
    check_mask();

    set_limit(1000);
    watch_phase(12000, 600, 40, 6);
    check_mask();
    if (reports == 0) fail("no group was reported");
    reg_read(IREG_WATCHDOG_LAST, value);
    if (!value[31]) fail("WATCHDOG_LAST not set");
    $display("tb_integ: %0d watchdog reports with a limit of 1000", reports);

    set_limit(300);
    watch_phase(8000, 200, 100, 20);
    check_mask();
    $display("tb_integ: %0d watchdog reports in all", reports);

    set_limit(0);
    settle();
    reports = 0;
    watch_phase(3000, 5000, 0, NUM_GROUPS);
    if (reports != 0) fail("reports with the watchdog off");
  endtask

  // Single and double flips in both RAMs of the watchdog, logged with the
  // unit as source, the RAM and the row
  task automatic expect_record(input err_cause_e cause, input logic [3:0] ram, input int row,
                               input int cycles_allowed);
    bit seen;
    seen = 1'b0;
    repeat (cycles_allowed) begin
      @(posedge clk);
      if (integ_errlog_valid && (integ_errlog_rec.cause == cause) &&
          (integ_errlog_rec.ram == ram) && (int'(integ_errlog_rec.index) == row)) begin
        seen = 1'b1;
        break;
      end
    end
    if (!seen) begin
      fail($sformatf("no record of cause %0d for RAM %0d row %0d", cause, ram, row));
    end
  endtask

  task automatic test_ram_errors();
    int row;
    for (int round = 0; round < 4; round++) begin
      row = $urandom_range(NUM_GROUPS - 1);
      @(negedge clk);
      flip_age(row, $urandom_range(16));
      expect_record(ERR_RAM_CORRECTED, IRAM_AGE, row, SWEEP + 4);
      row = $urandom_range(NUM_GROUPS - 1);
      @(negedge clk);
      flip_age(row, 0);
      flip_age(row, 18);
      expect_record(ERR_RAM_UNCORRECTED, IRAM_AGE, row, SWEEP + 4);

      // backlog RAM: the row just passed by its own scrub, then read
      @(negedge clk);
      row = (int'(dut.u_watch.u_backlog.scrub_row) + NUM_GROUPS - 2) % NUM_GROUPS;
      flip_backlog(row, $urandom_range(95));
      backlog_event(row, 0, 1'b1);
      expect_record(ERR_RAM_CORRECTED, IRAM_BACKLOG, row, 6);
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Scrub reports of the state RAMs
  // ---------------------------------------------------------------------------
  // Random findings on every place outside the unit's own two. Every record
  // must match a finding still open on its place, with source, RAM and index
  // from the table of the datasheet. A finding is either logged or counted in
  // RECORDS_LOST, and scrub records are at least 32 cycles apart.

  typedef struct {
    err_cause_e cause;
    int         row;
  } finding_t;

  finding_t scrub_open        [SCRUB_RAMS][$];
  int       scrub_sent;
  int       scrub_logged;
  int       scrub_skipped;
  longint   scrub_last_record;
  bit       scrub_check;

  // Origin of a place, written out from the datasheet table
  function automatic void scrub_expected(input int place, input int row, output err_source_e source,
                                         output logic [3:0] ram, output int index);
    int offset;
    index = row;
    if (place < 3) begin
      source = SRC_CSEL;
      ram    = 4'(place);
    end else if (place < 12) begin
      source = SRC_DWRR;
      ram    = 4'(place - 3);
    end else if (place < 16) begin
      source = SRC_RECONF;
      ram    = (place == 12) ? 4'd0 : (place == 13) ? 4'd4 : (place == 14) ? 4'd1 : 4'd5;
    end else if (place == 16) begin
      source = SRC_RECONF;
      ram    = 4'd9;
    end else if (place < 25) begin
      source = SRC_SHAPER;
      ram    = 4'(place - 17);
    end else if (place < 27) begin
      source = SRC_GATE;
      ram    = 4'(place - 25 + 2);
    end else if (place < 35) begin
      source = SRC_STATS;
      ram    = 4'd0;
      index  = (row % 2048) * 8 + (place - 27);
    end else if (place == 35) begin
      source = SRC_INTEG;
      ram    = 4'd3;
    end else if (place < 38) begin
      source = SRC_INTEG;
      ram    = 4'(place - 35);
    end else begin
      offset = place - 38;
      source = SRC_HEAP;
      ram    = 4'(offset % 6);
      index  = (offset / 6) * 2048 + row % 2048;
    end
  endfunction

  always @(posedge clk) begin
    if (scrub_check && integ_errlog_valid &&
        integ_errlog_rec.cause inside {ERR_RAM_CORRECTED, ERR_RAM_UNCORRECTED, ERR_RAM_REPAIRED} &&
        !(integ_errlog_rec.source == SRC_INTEG && integ_errlog_rec.ram inside {IRAM_BACKLOG,
                                                                               IRAM_AGE})) begin
      bit matched;
      matched = 1'b0;
      if (scrub_last_record >= 0 && cycle - scrub_last_record < 32) begin
        fail($sformatf("scrub records %0d cycles apart", cycle - scrub_last_record));
      end
      scrub_last_record = cycle;
      for (int place = 0; place < SCRUB_RAMS && !matched; place++) begin
        for (int item = 0; item < scrub_open[place].size() && !matched; item++) begin
          err_source_e       source;
          logic        [3:0] ram;
          int                index;
          scrub_expected(place, scrub_open[place][item].row, source, ram, index);
          if (integ_errlog_rec.source == source && integ_errlog_rec.ram == ram &&
              int'(integ_errlog_rec.index) == index &&
              integ_errlog_rec.cause == scrub_open[place][item].cause) begin
            // the findings passed over were dropped
            repeat (item + 1) void'(scrub_open[place].pop_front());
            scrub_skipped += item;
            matched = 1'b1;
          end
        end
      end
      if (!matched) fail($sformatf("scrub record %p matches no finding", integ_errlog_rec));
      scrub_logged++;
    end
  end

  task automatic scrub_send(input int place, input int kind, input int row);
    finding_t finding;
    @(negedge clk);
    ram_scrub[place].corrected = (kind != 2);
    ram_scrub[place].uncorrectable = (kind != 0);
    ram_scrub[place].row = 16'(row);
    finding.cause = (kind == 0) ? ERR_RAM_CORRECTED : (kind == 1) ? ERR_RAM_REPAIRED :
        ERR_RAM_UNCORRECTED;
    finding.row = row;
    scrub_open[place].push_back(finding);
    scrub_sent++;
    @(negedge clk);
    ram_scrub[place] = '0;
  endtask

  task automatic test_scrub_reports();
    logic [31:0] lost_before;
    logic [31:0] lost_after;
    int          place;
    int          open_left;
    scrub_sent        = 0;
    scrub_logged      = 0;
    scrub_skipped     = 0;
    scrub_last_record = -1;
    scrub_check       = 1'b1;
    reg_read(IREG_RECORDS_LOST, lost_before);

    // one finding on every outside place, with pass ends beside them
    for (int round = 0; round < 2; round++) begin
      for (place = 0; place < SCRUB_RAMS; place++) begin
        if (place inside {[SCRUB_INTEG : SCRUB_INTEG + SCRUB_INTEG_RAMS - 1]}) continue;
        @(negedge clk);
        ram_scrub[(place+7)%SCRUB_RAMS].pass_done = 1'b1;
        scrub_send(place, $urandom_range(2), $urandom_range(4095));
      end
      repeat (40 * SCRUB_RAMS) @(posedge clk);
    end

    // bursts on a few places, so findings meet full pending registers
    repeat (200) begin
      do
      place = $urandom_range(SCRUB_RAMS - 1);
      while (place inside {[SCRUB_INTEG : SCRUB_INTEG + SCRUB_INTEG_RAMS - 1]});
      scrub_send(place, $urandom_range(2), $urandom_range(4095));
      repeat ($urandom_range(20)) @(negedge clk);
    end
    repeat (40 * SCRUB_RAMS) @(posedge clk);

    reg_read(IREG_RECORDS_LOST, lost_after);
    $display("tb_integ: %0d scrub findings, %0d logged, %0d lost", scrub_sent, scrub_logged,
             lost_after[15:0] - lost_before[15:0]);
    if (scrub_logged + int'(lost_after[15:0] - lost_before[15:0]) != scrub_sent) begin
      fail($sformatf(
           "%0d findings, %0d logged and %0d lost",
           scrub_sent,
           scrub_logged,
           lost_after[15:0] - lost_before[15:0]
           ));
    end
    if (lost_after == lost_before) fail("no finding met a full pending register");
    // the findings dropped are the ones passed over or left without a record
    open_left = 0;
    foreach (scrub_open[index]) open_left += scrub_open[index].size();
    if (open_left + scrub_skipped != int'(lost_after[15:0] - lost_before[15:0])) begin
      fail($sformatf(
           "%0d findings passed over and %0d left without a record", scrub_skipped, open_left));
    end
    scrub_check = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset.
    // The synchronizer is held released until then, so its output falls too
    // and resets every register at once, as a reset held low does in silicon.
    force u_rst_sync.sync_q = '1;
    #0.05 rst_n = 1'b1;
    release u_rst_sync.sync_q;
    #0.05;
    errors = 0;
    cycle = 0;
    limit = 0;
    watch_check = 1'b0;
    check_counts = 1'b0;
    csr_unit_reg = '0;
    csr_integ_ind_valid = 1'b0;
    csr_integ_ind = '0;
    stim_valid = '0;
    stim_rec = '0;
    scrub_ready = 1'b0;
    decide_valid = 1'b0;
    decide_ready = 1'b1;
    decide = '0;
    backlog_valid = 1'b0;
    backlog_group = '0;
    backlog_cls = '0;
    backlog_up = 1'b0;
    port_xoff = '0;
    pfc_pause = '0;
    ram_scrub = '0;
    scrub_check = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "counters";
    reset_block();

    case (test_name)
      "counters": test_counters();
      "regs": test_regs();
      "scrub": test_scrub();
      "watchdog": test_watchdog();
      "ram_errors": test_ram_errors();
      "scrub_reports": test_scrub_reports();
      "reset": begin
        fork
          test_counters();
          begin
            repeat (500 + $urandom_range(500)) @(negedge clk);
          end
        join_any
        disable fork;
        #($urandom_range(2000) * 1ps);
        stim_valid = '0;
        reset_block();
        check_counters();
        test_scrub();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    settle();
    check_counters();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(20ms);
    $display("TEST FAILED");
    $fatal(1, "timeout");
  end

endmodule
