// =============================================================================
// tb_integ_loc.sv
// Unit testbench of the location table and head audit
// =============================================================================

`timescale 1ns / 1ps

module tb_integ_loc;
  import vhq_pkg::*;

  localparam int unsigned NUM_SUBS = 64;
  localparam int unsigned ROWS = NUM_SUBS / LOC_ROW_SUBS;
  localparam int unsigned RECORDS = 20000;
  localparam int unsigned CHILD_LIMIT = 1000;
  localparam int unsigned PORTS = 16;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                                                    clk;
  logic                                                    rst_n;
  logic                                                    rst_sync_n;
  logic                                                    loc_init_done;
  logic                                                    csel_valid;
  sub_head_t                                               csel_head;
  logic                                                    merge_valid;
  group_head_t                                             merge_head;
  logic                                                    rebuild_busy;
  logic                                                    move_busy;
  logic                                                    read_valid;
  logic                       [                 SUB_W-4:0] read_row;
  sub_loc_e                   [          LOC_ROW_SUBS-1:0] read_data;
  vhq_ram_pkg::scrub_report_t [          LOC_ROW_SUBS-1:0] mirror_scrub;
  vhq_ram_pkg::scrub_report_t                              last_scrub;
  logic                                                    slot_free;
  logic                       [vhq_integ_pkg::LIMIT_W-1:0] child_limit;
  logic                       [                 PORTS-1:0] port_held;
  logic                                                    watch_valid;
  logic                       [               GROUP_W-1:0] watch_group;
  longint                                                  cycle;
  longint                                                  first_audit_at;
  logic                                                    errlog_valid;
  err_rec_t                                                errlog_rec;

  initial begin
    clk = 1'b0;
    forever #1.176 clk = !clk;
  end

  vhq_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  vhq_integ_loc #(
      .NUM_SUBS(NUM_SUBS)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .loc_init_done         (loc_init_done),
      .csel_loc_valid        (csel_valid),
      .csel_loc_head         (csel_head),
      .merge_loc_valid       (merge_valid),
      .merge_loc_head        (merge_head),
      .rebuild_busy          (rebuild_busy),
      .rebuild_group         (GROUP_W'(7)),
      .move_busy             (move_busy),
      .move_group            (GROUP_W'(6)),
      .audit_loc_valid       (1'b0),
      .audit_loc_group       ('0),
      .dwrr_loc_event_valid  (1'b0),
      .dwrr_loc_event_sub    ('0),
      .integ_loc_limit       (child_limit),
      .integ_loc_held        (port_held),
      .integ_loc_watch_valid (watch_valid),
      .integ_loc_watch_group (watch_group),
      .move_loc_rd_valid     (read_valid),
      .move_loc_rd_row       (read_row),
      .loc_move_rd_data      (read_data),
      .mirror_loc_scrub      (mirror_scrub),
      .rebuild_loc_scrub     (last_scrub),
      .rebuild_loc_owed_scrub('0),
      .errlog_slot_free      (slot_free),
      .loc_errlog_valid      (errlog_valid),
      .loc_errlog_rec        (errlog_rec)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // Locations as the class selector records left them. A record is written
  // one cycle after it is taken, a read sees the table before the writes of
  // its own cycle, and the answer comes two cycles later.

  bit        csel_valid_d;
  sub_head_t csel_head_d;
  sub_loc_e  model            [NUM_SUBS];
  sub_loc_e  snapshot         [       2] [LOC_ROW_SUBS];
  bit        pending          [       2];
  int        errors;
  int        reads_checked;
  int        audits;
  int        last_audit_group;

  function automatic sub_loc_e loc_of(input sub_head_t head);
    case (head.kind)
      SUB_EV_ACTIVATE: return head.shaped ? LOC_WHEEL : LOC_STRUCT;
      SUB_EV_SERVED: return !head.head.valid ? LOC_UNFILED : (head.shaped ? LOC_WHEEL : LOC_STRUCT);
      SUB_EV_RESELECT:
      return !head.head.valid ? LOC_DEFERRED : (head.shaped ? LOC_WHEEL : LOC_STRUCT);
      default: return LOC_STRUCT;
    endcase
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (pending[1]) begin
      reads_checked++;
      foreach (snapshot[1][slot]) begin
        if (read_data[slot] != snapshot[1][slot]) begin
          errors++;
          $error("slot %0d reads %s, expected %s", slot, read_data[slot].name(),
                 snapshot[1][slot].name());
        end
      end
    end
    pending[1]  = pending[0];
    snapshot[1] = snapshot[0];
    pending[0]  = read_valid;
    if (read_valid) begin
      foreach (snapshot[0][slot]) snapshot[0][slot] = model[int'(read_row)*LOC_ROW_SUBS+slot];
    end
    if (csel_valid_d) model[int'(csel_head_d.decide.sub)] = loc_of(csel_head_d);
    csel_valid_d = csel_valid;
    csel_head_d  = csel_head;
    if (errlog_valid) begin
      if (errlog_rec.cause == ERR_AUDIT) begin
        if (first_audit_at < 0) first_audit_at = cycle;
        audits++;
        last_audit_group = int'(errlog_rec.index);
      end else begin
        errors++;
        $error("unexpected record %p", errlog_rec);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic idle();
    csel_valid  = 1'b0;
    merge_valid = 1'b0;
    read_valid  = 1'b0;
  endtask

  function automatic sub_head_t csel_record(input sub_event_kind_e kind, input int sub,
                                            input int group, input bit head_valid, input bit shaped,
                                            input int cls, input int length);
    sub_head_t head;
    head              = '0;
    head.kind         = kind;
    head.decide.sub   = SUB_W'(sub);
    head.decide.group = GROUP_W'(group);
    head.shaped       = shaped;
    head.head.valid   = head_valid;
    head.head.sub     = SUB_W'(sub);
    head.head.cls     = CLASS_W'(cls);
    head.head.length  = LEN_W'(length);
    return head;
  endfunction

  task automatic send_csel(input sub_head_t head);
    @(negedge clk);
    csel_valid = 1'b1;
    csel_head  = head;
    @(negedge clk);
    csel_valid = 1'b0;
  endtask

  task automatic send_head(input int sub, input int group, input int cls, input int length);
    @(negedge clk);
    merge_valid            = 1'b1;
    merge_head             = '0;
    merge_head.kind        = GROUP_EV_SERVED;
    merge_head.group       = GROUP_W'(group);
    merge_head.head.valid  = 1'b1;
    merge_head.head.sub    = SUB_W'(sub);
    merge_head.head.cls    = CLASS_W'(cls);
    merge_head.head.length = LEN_W'(length);
    @(negedge clk);
    merge_valid = 1'b0;
  endtask

  function automatic group_head_t group_record(input group_event_kind_e kind, input int sub,
                                               input int group, input int cls, input int length);
    group_head_t head;
    head             = '0;
    head.kind        = kind;
    head.group       = GROUP_W'(group);
    head.head.valid  = 1'b1;
    head.head.sub    = SUB_W'(sub);
    head.head.cls    = CLASS_W'(cls);
    head.head.length = LEN_W'(length);
    return head;
  endfunction

  task automatic send_group(input group_head_t head);
    @(negedge clk);
    merge_valid = 1'b1;
    merge_head  = head;
    @(negedge clk);
    merge_valid                = 1'b0;
    model[int'(head.head.sub)] = LOC_HEAD;
  endtask

  // Reads the row of a subscriber through the move port, with the model set
  // to the location the test expects
  task automatic expect_loc(input int sub, input sub_loc_e loc, input string what);
    int earlier;
    earlier    = errors;
    model[sub] = loc;
    repeat (12) @(negedge clk);
    read_valid = 1'b1;
    read_row   = (SUB_W - 3)'(sub / LOC_ROW_SUBS);
    @(negedge clk);
    read_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (errors != earlier) $error("%s: subscriber %0d is not %s", what, sub, loc.name());
  endtask

  // Random class selector records and move reads, checked against the model
  task automatic test_move();
    for (int n = 0; n < RECORDS; n++) begin
      @(negedge clk);
      csel_valid = ($urandom_range(2) != 0);
      csel_head = csel_record(
          sub_event_kind_e'($urandom_range(
              3
          )),
          $urandom_range(
              NUM_SUBS - 1
          ),
          $urandom_range(
              15
          ),
          $urandom_range(
              3
          ) != 0,
          $urandom_range(
              5
          ) == 0,
          $urandom_range(
              7
          ),
          $urandom_range(
              64, 9216)
      );
      read_valid = ($urandom_range(1) == 0);
      read_row = (SUB_W - 3)'($urandom_range(ROWS - 1));
    end
    idle();
    repeat (4) @(negedge clk);
    if (reads_checked < RECORDS / 4) begin
      errors++;
      $error("only %0d reads checked", reads_checked);
    end
    if (audits != 0) begin
      errors++;
      $error("%0d audit records without heads", audits);
    end
  endtask

  task automatic expect_audit(input int earlier, input int group, input string what);
    repeat (40) @(negedge clk);
    if (audits != earlier + 1 || last_audit_group != group) begin
      errors++;
      $error("%s: %0d audit records (group %0d), expected one for group %0d", what,
             audits - earlier, last_audit_group, group);
    end
    repeat (40) @(negedge clk);
  endtask

  task automatic expect_none(input int earlier, input string what);
    repeat (40) @(negedge clk);
    if (audits != earlier) begin
      errors++;
      $error("%s: %0d audit records, expected none", what, audits - earlier);
    end
  endtask

  // Heads filed as the records left them pass, every other head is reported
  task automatic test_audit();
    int earlier;

    // a filed subscriber taken as head, served and filed again, taken again
    send_csel(csel_record(SUB_EV_ACTIVATE, 9, 3, 1'b1, 1'b0, 2, 100));
    earlier = audits;
    send_head(9, 3, 2, 100);
    send_csel(csel_record(SUB_EV_SERVED, 9, 3, 1'b1, 1'b0, 4, 300));
    send_head(9, 3, 4, 300);
    expect_none(earlier, "filed heads");

    // the same head again while the port stage holds it
    earlier = audits;
    send_head(9, 3, 4, 300);
    expect_audit(earlier, 3, "head taken twice");

    // idle, deferred and shaped subscribers
    send_csel(csel_record(SUB_EV_SERVED, 9, 3, 1'b0, 1'b0, 0, 0));
    earlier = audits;
    send_head(9, 3, 4, 300);
    expect_audit(earlier, 3, "idle subscriber");
    send_csel(csel_record(SUB_EV_RESELECT, 10, 4, 1'b0, 1'b0, 0, 0));
    earlier = audits;
    send_head(10, 4, 0, 0);
    expect_audit(earlier, 4, "deferred subscriber");
    send_csel(csel_record(SUB_EV_ACTIVATE, 11, 5, 1'b1, 1'b1, 1, 64));
    earlier = audits;
    send_head(11, 5, 1, 64);
    expect_audit(earlier, 5, "shaped subscriber");

    // another group, and a stale head of a filed subscriber
    send_csel(csel_record(SUB_EV_ACTIVATE, 12, 8, 1'b1, 1'b0, 3, 200));
    earlier = audits;
    send_head(12, 9, 3, 200);
    expect_audit(earlier, 9, "head of another group");
    send_csel(csel_record(SUB_EV_ACTIVATE, 13, 8, 1'b1, 1'b0, 3, 200));
    earlier = audits;
    send_head(13, 8, 5, 200);
    expect_audit(earlier, 8, "stale head");

    // a head write that waits behind class selector writes of its slot RAM
    // still lands, and a newer record of its subscriber cancels it
    send_csel(csel_record(SUB_EV_ACTIVATE, 25, 3, 1'b1, 1'b0, 1, 500));
    send_csel(csel_record(SUB_EV_ACTIVATE, 33, 3, 1'b1, 1'b0, 1, 600));
    earlier = audits;
    @(negedge clk);
    merge_valid            = 1'b1;
    merge_head             = '0;
    merge_head.group       = GROUP_W'(3);
    merge_head.head.valid  = 1'b1;
    merge_head.head.sub    = SUB_W'(25);
    merge_head.head.cls    = CLASS_W'(1);
    merge_head.head.length = LEN_W'(500);
    csel_valid             = 1'b1;
    csel_head              = csel_record(SUB_EV_ACTIVATE, 17, 3, 1'b1, 1'b0, 0, 64);
    @(negedge clk);
    merge_valid = 1'b0;
    repeat (4) @(negedge clk);
    csel_head = csel_record(SUB_EV_SERVED, 33, 3, 1'b1, 1'b0, 2, 700);
    @(negedge clk);
    csel_valid = 1'b0;
    expect_none(earlier, "filed head behind writes of its slot");
    send_head(25, 3, 1, 500);
    expect_audit(earlier, 3, "waiting head write");

    // groups under rebuild or migration are not checked
    rebuild_busy = 1'b1;
    move_busy    = 1'b1;
    earlier      = audits;
    send_head(20, 7, 0, 64);
    send_head(21, 6, 0, 64);
    expect_none(earlier, "rebuild and migration");
    rebuild_busy = 1'b0;
    move_busy    = 1'b0;
  endtask

  // Re-heads of group 32 (subscribers 16 and 17), group 40 (24 and 25) and
  // group 56 (40 and 41).
  // A head replaced by another is filed in the structure again and can be
  // taken later without a finding. A head that the class selector filed
  // again keeps that location, and a re-head naming the held head keeps it
  // as the head.
  task automatic test_rehead();
    int earlier;
    earlier = audits;
    send_csel(csel_record(SUB_EV_ACTIVATE, 16, 32, 1'b1, 1'b0, 2, 128));
    send_csel(csel_record(SUB_EV_ACTIVATE, 17, 32, 1'b1, 1'b1, 5, 96));
    send_group(group_record(GROUP_EV_ACTIVATE, 16, 32, 2, 128));
    expect_loc(16, LOC_HEAD, "first head");

    // a return of 17 takes the place of head 16
    send_csel(csel_record(SUB_EV_REKEY, 17, 32, 1'b1, 1'b0, 5, 96));
    send_group(group_record(GROUP_EV_RESELECT, 17, 32, 5, 96));
    expect_loc(16, LOC_STRUCT, "head replaced after a return");
    expect_loc(17, LOC_HEAD, "returned head");

    // 17 served, 16 taken again from the structure
    send_csel(csel_record(SUB_EV_SERVED, 17, 32, 1'b1, 1'b0, 2, 64));
    send_group(group_record(GROUP_EV_SERVED, 16, 32, 2, 128));
    expect_none(earlier, "replaced head taken again");

    // a re-key names the held head 16 with a new tier
    send_csel(csel_record(SUB_EV_REKEY, 16, 32, 1'b1, 1'b0, 2, 128));
    send_group(group_record(GROUP_EV_RESELECT, 16, 32, 2, 128));
    expect_loc(16, LOC_HEAD, "held head named again");

    // a reselect defers head 16 and names 17
    send_csel(csel_record(SUB_EV_RESELECT, 16, 32, 1'b0, 1'b0, 0, 0));
    send_group(group_record(GROUP_EV_RESELECT, 17, 32, 2, 64));
    expect_loc(16, LOC_DEFERRED, "head deferred by a reselect");
    expect_none(earlier, "reselect");

    // a re-head in the cycle after the head is taken, while its head write
    // still waits behind class selector writes of its slot RAM
    send_csel(csel_record(SUB_EV_ACTIVATE, 24, 40, 1'b1, 1'b0, 1, 300));
    send_csel(csel_record(SUB_EV_ACTIVATE, 25, 40, 1'b1, 1'b0, 3, 400));
    @(negedge clk);
    merge_valid = 1'b1;
    merge_head  = group_record(GROUP_EV_ACTIVATE, 24, 40, 1, 300);
    csel_valid  = 1'b1;
    csel_head   = csel_record(SUB_EV_ACTIVATE, 32, 9, 1'b1, 1'b0, 0, 64);
    @(negedge clk);
    merge_head = group_record(GROUP_EV_RESELECT, 25, 40, 3, 400);
    csel_head  = csel_record(SUB_EV_ACTIVATE, 48, 9, 1'b1, 1'b0, 0, 64);
    @(negedge clk);
    merge_valid = 1'b0;
    csel_head   = csel_record(SUB_EV_ACTIVATE, 56, 9, 1'b1, 1'b0, 0, 64);
    @(negedge clk);
    csel_valid = 1'b0;
    model[25]  = LOC_HEAD;
    expect_loc(24, LOC_STRUCT, "head replaced in the next cycle");
    send_csel(csel_record(SUB_EV_SERVED, 25, 40, 1'b1, 1'b0, 3, 400));
    send_group(group_record(GROUP_EV_SERVED, 24, 40, 1, 300));
    expect_none(earlier, "head replaced in the next cycle taken again");

    // the check still finds a replaced head that is taken twice
    send_group(group_record(GROUP_EV_SERVED, 24, 40, 1, 300));
    expect_audit(earlier, 40, "head taken twice after a re-head");

    // group 56: a re-key of 40 re-heads it in place of 41, and the answer to
    // the served record of 41 names 40 again
    earlier = audits;
    send_csel(csel_record(SUB_EV_ACTIVATE, 40, 56, 1'b1, 1'b0, 2, 160));
    send_csel(csel_record(SUB_EV_ACTIVATE, 41, 56, 1'b1, 1'b0, 5, 40));
    send_group(group_record(GROUP_EV_ACTIVATE, 41, 56, 5, 40));
    send_csel(csel_record(SUB_EV_REKEY, 40, 56, 1'b1, 1'b0, 2, 160));
    send_group(group_record(GROUP_EV_RESELECT, 40, 56, 2, 160));
    send_csel(csel_record(SUB_EV_SERVED, 41, 56, 1'b1, 1'b0, 5, 96));
    send_group(group_record(GROUP_EV_SERVED, 40, 56, 2, 160));
    expect_none(earlier, "re-head named again by a served answer");
    expect_loc(40, LOC_HEAD, "re-head named again");
    expect_loc(41, LOC_STRUCT, "head replaced by a re-key");

    // a third record naming 40 with no refile is a double take
    send_group(group_record(GROUP_EV_SERVED, 40, 56, 2, 160));
    expect_audit(earlier, 56, "re-head taken twice");
  endtask

  // Heads of group 3 taken in turn from the listed subscribers, each filed
  // again by its served record, one about every 50 cycles
  task automatic child_turns(input int subs[$], input int cycles);
    longint start;
    start = cycle;
    while (cycle - start < cycles) begin
      foreach (subs[i]) begin
        send_head(subs[i], 3, 0, 100);
        send_csel(csel_record(SUB_EV_SERVED, subs[i], 3, 1'b1, 1'b0, 0, 100));
        repeat (46) @(negedge clk);
      end
    end
  endtask

  // Service audit: subscribers 40 to 43 of group 3 (port 0) served in turn
  // give no finding. Subscriber 43 left out is found after at least the limit
  // and at most twice the limit and one sweep, but not while port 0 is
  // held. A watchdog report of group 3 finds its filed subscribers at once,
  // and one of a group with none filed finds nothing.
  task automatic test_child();
    int     earlier;
    longint last_touch;
    longint waited;
    child_limit = vhq_integ_pkg::LIMIT_W'(CHILD_LIMIT);
    for (int sub = 40; sub < 44; sub++)
      send_csel(csel_record(SUB_EV_ACTIVATE, sub, 3, 1'b1, 1'b0, 0, 100));
    earlier = audits;
    child_turns('{40, 41, 42, 43}, 5 * CHILD_LIMIT);
    expect_none(earlier, "every subscriber served");

    send_csel(csel_record(SUB_EV_SERVED, 43, 3, 1'b1, 1'b0, 0, 100));
    earlier        = audits;
    last_touch     = cycle;
    first_audit_at = -1;
    child_turns('{40, 41, 42}, 3 * CHILD_LIMIT);
    waited = first_audit_at - last_touch;
    $display("child left out found %0d cycles after its last head", waited);
    if (audits == earlier || last_audit_group != 3) begin
      errors++;
      $error("left-out child: %0d audit records (group %0d)", audits - earlier, last_audit_group);
    end else if (waited < CHILD_LIMIT || waited > 2 * CHILD_LIMIT + 400) begin
      errors++;
      $error("left-out child found after %0d cycles, limit %0d", waited, CHILD_LIMIT);
    end

    send_csel(csel_record(SUB_EV_SERVED, 43, 3, 1'b1, 1'b0, 0, 100));
    repeat (40) @(negedge clk);
    earlier   = audits;
    port_held = PORTS'(1);
    child_turns('{40, 41, 42}, 3 * CHILD_LIMIT);
    expect_none(earlier, "held port");
    port_held   = '0;

    // long epochs, so only the reports start sweeps
    child_limit = '0;
    repeat (4) @(negedge clk);
    child_limit = vhq_integ_pkg::LIMIT_W'(100 * CHILD_LIMIT);
    repeat (4) @(negedge clk);
    earlier     = audits;
    watch_valid = 1'b1;
    watch_group = GROUP_W'(3);
    @(negedge clk);
    watch_valid = 1'b0;
    repeat (400) @(negedge clk);
    if (audits != earlier + 1 || last_audit_group != 3) begin
      errors++;
      $error("watchdog report: %0d audit records (group %0d), expected one for group 3",
             audits - earlier, last_audit_group);
    end
    earlier     = audits;
    watch_valid = 1'b1;
    watch_group = GROUP_W'(5);
    @(negedge clk);
    watch_valid = 1'b0;
    repeat (400) @(negedge clk);
    expect_none(earlier, "report of a group with none filed");
    child_limit = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string test;
    int seed;
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset.
    // The synchronizer is held released until then, so its output falls too
    // and resets every register at once, as a reset held low does in silicon.
    force u_rst_sync.sync_q = '1;
    #0.05 rst_n = 1'b1;
    release u_rst_sync.sync_q;
    #0.05;
    if (!$value$plusargs("test=%s", test)) test = "move";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors        = 0;
    reads_checked = 0;
    audits        = 0;
    pending       = '{default: 1'b0};
    csel_valid_d  = 1'b0;
    foreach (model[sub]) model[sub] = LOC_UNFILED;
    idle();
    rebuild_busy   = 1'b0;
    move_busy      = 1'b0;
    mirror_scrub   = '0;
    last_scrub     = '0;
    slot_free      = 1'b1;
    child_limit    = '0;
    port_held      = '0;
    watch_valid    = 1'b0;
    watch_group    = '0;
    cycle          = 0;
    first_audit_at = -1;
    csel_head      = '0;
    merge_head     = '0;
    read_row       = '0;
    rst_n          = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (loc_init_done);
    @(negedge clk);
    case (test)
      "move":   test_move();
      "audit":  test_audit();
      "child":  test_child();
      "rehead": test_rehead();
      default: begin
        errors++;
        $error("unknown test %s", test);
      end
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
