// =============================================================================
// tb_top_tests_stats.svh
// Top-level tests of the statistics counters
// =============================================================================

// -----------------------------------------------------------------------------
// Statistics registers and table rows
// -----------------------------------------------------------------------------

localparam logic [15:0] STATS_REG_CTRL = 16'h0200;
localparam logic [15:0] STATS_REG_CLEARED = 16'h0204;
localparam logic [15:0] STATS_REG_QUEUES = 16'h0208;
localparam logic [15:0] STATS_REG_LAST = 16'h023C;
localparam int STATS_ROW_WORDS = 4;
localparam int IRQ_STATS_BIT = 15;

typedef struct {
  int     queue;
  longint bytes;
  longint packets;
} stats_snapshot_t;

task automatic stats_read(input int queue, output longint bytes, output longint packets);
  logic [IND_DATA_W-1:0] row;
  table_access(TBL_STATS, queue, '0, STATS_ROW_WORDS, 1'b0, row);
  bytes   = longint'(row[63:0]);
  packets = longint'(row[127:64]);
endtask

task automatic stats_load(input int queue, input longint bytes, input longint packets);
  logic [IND_DATA_W-1:0] row;
  row         = '0;
  row[63:0]   = bytes;
  row[127:64] = packets;
  table_write(TBL_STATS, queue, row, 2 * 64);
endtask

// Totals of every queue from the dequeue commands the testbench saw, with the
// lengths the reference model gave them
task automatic stats_observed(output longint bytes[int], output longint packets[int],
                              output longint prefix[int][$]);
  bytes.delete();
  packets.delete();
  prefix.delete();
  foreach (decisions[i]) begin
    int queue;
    queue = decisions[i].queue;
    if (!bytes.exists(queue)) begin
      bytes[queue]   = 0;
      packets[queue] = 0;
    end
    bytes[queue] += decisions[i].length;
    packets[queue]++;
    prefix[queue].push_back(bytes[queue]);
  end
endtask

// Every listed queue read through the table and compared with the totals
task automatic stats_check_totals(input int queues[$]);
  longint observed_bytes  [int];
  longint observed_packets[int];
  longint prefix          [int] [$];
  int     mismatches;
  stats_observed(observed_bytes, observed_packets, prefix);
  mismatches = 0;
  foreach (queues[i]) begin
    longint bytes;
    longint packets;
    longint expected_bytes;
    longint expected_packets;
    stats_read(queues[i], bytes, packets);
    expected_bytes   = observed_bytes.exists(queues[i]) ? observed_bytes[queues[i]] : 0;
    expected_packets = observed_packets.exists(queues[i]) ? observed_packets[queues[i]] : 0;
    if (bytes != expected_bytes || packets != expected_packets) begin
      mismatches++;
      if (mismatches <= 5)
        tb_fail($sformatf(
                "queue %0d counts %0d bytes %0d packets, commands %0d bytes %0d packets",
                queues[i],
                bytes,
                packets,
                expected_bytes,
                expected_packets
                ));
    end
  end
  $display("STATS %0s: %0d queues read, %0d mismatches", test_name, queues.size(), mismatches);
endtask

// A snapshot belongs together when its bytes are the sum of the lengths of
// the first frames of its queue, as many as it counts packets.
task automatic stats_check_snapshots(input stats_snapshot_t snapshots[$]);
  longint observed_bytes  [int];
  longint observed_packets[int];
  longint prefix          [int] [$];
  int     moving;
  stats_observed(observed_bytes, observed_packets, prefix);
  moving = 0;
  foreach (snapshots[i]) begin
    stats_snapshot_t snap;
    longint          expected;
    snap = snapshots[i];
    if (snap.packets == 0) expected = 0;
    else if (!prefix.exists(snap.queue) || snap.packets > prefix[snap.queue].size()) expected = -1;
    else expected = prefix[snap.queue][snap.packets-1];
    if (snap.bytes != expected)
      tb_fail($sformatf(
              "snapshot of queue %0d: %0d bytes with %0d packets, the commands give %0d",
              snap.queue,
              snap.bytes,
              snap.packets,
              expected
              ));
    if (snap.packets != 0 && prefix.exists(snap.queue) && snap.packets < prefix[snap.queue].size())
      moving++;
  end
  $display("STATS %0s: %0d snapshots, %0d taken while their queue was moving", test_name,
           snapshots.size(), moving);
  if (moving == 0) tb_fail("no snapshot was taken under traffic");
endtask

task automatic stats_snapshot_stream(input int queues[$], ref bit stop,
                                     ref stats_snapshot_t snapshots[$]);
  while (!stop) begin
    stats_snapshot_t snap;
    snap.queue = queues[$urandom_range(queues.size()-1)];
    stats_read(snap.queue, snap.bytes, snap.packets);
    snapshots.push_back(snap);
    repeat ($urandom_range(40)) @(posedge clk);
  end
endtask

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------

// Use case 1 traffic on every port, the counters of every queue checked
// against the commands, and snapshots read while the queues move
task automatic test_stats_counters();
  int              subs     [$];
  int              queues   [$];
  int              checked  [$];
  int              count;
  bit              stop;
  stats_snapshot_t snapshots[$];
  count = plusarg_int("decisions", 12000);
  start_block();
  if (!u_dut.STATS_EN) tb_fail("the build has no statistics unit");
  cfg_equal_profile(0);
  for (int p = 0; p < PORTS_MAX; p++) cfg_port(p, RATE_25G, 65535);
  begin
    int ports[$];
    for (int p = 0; p < PORTS_MAX; p++) ports.push_back(p);
    spread_subs(ports, 2, 4, 2048, subs);
  end
  commit();
  keep_decisions = 1'b1;
  u_qm.latency_min = 24;
  u_qm.latency_max = 24;
  ref_model.max_len = 200;
  ref_model.dwrr_check_en = 1'b1;
  queues_of(subs, 8'hFF, queues);
  load_frames(subs, 8'hFF, 6, 64, 200);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  stop = 1'b0;
  fork
    refill(queues, 6, longint'(count), 64, 200);
    stats_snapshot_stream(queues, stop, snapshots);
  join_any
  stop = 1'b1;
  wait fork;
  wait_drain(200000);
  repeat (16) @(posedge clk);

  // every configured queue, and a few that never sent
  checked = queues;
  for (int n = 0; n < 16; n++) checked.push_back(NUM_SUBS * CLASSES - 1 - n);
  stats_check_totals(checked);
  stats_check_snapshots(snapshots);
endtask

// Registers of the unit window and table rows written, read and cleared
task automatic test_stats_window();
  logic   [31:0] value;
  logic   [ 1:0] resp;
  longint        bytes;
  longint        packets;
  int            subs    [$];
  int            queues  [$];
  start_block();
  if (!u_dut.STATS_EN) tb_fail("the build has no statistics unit");

  // reset values, and the words that name no register
  reg_read(STATS_REG_CTRL, value);
  if (value != 32'h1) tb_fail($sformatf("STATS_CTRL reads 0x%08h after reset", value));
  reg_read(STATS_REG_CLEARED, value);
  if (value != 0) tb_fail($sformatf("STATS_CLEARED reads %0d after reset", value));
  reg_read(STATS_REG_QUEUES, value);
  if (value != NUM_SUBS * CLASSES) tb_fail($sformatf("STATS_QUEUES reads %0d", value));
  for (logic [15:0] addr = 16'h020C; addr <= STATS_REG_LAST; addr += 4) begin
    u_axi.read(addr, value, resp);
    if (resp != AXI_RESP_SLVERR || value != 0)
      tb_fail($sformatf("read of 0x%04h answered %0d with 0x%08h", addr, resp, value));
    u_axi.write(addr, 32'hFFFF_FFFF, resp);
    if (resp != AXI_RESP_SLVERR) tb_fail($sformatf("write of 0x%04h answered %0d", addr, resp));
  end
  reg_write(STATS_REG_QUEUES, 32'h0);
  reg_read(STATS_REG_QUEUES, value);
  if (value != NUM_SUBS * CLASSES) tb_fail("STATS_QUEUES changed by a write");

  // a row loaded, read back, and cleared by its read
  stats_load(37, 64'h0123_4567_89AB_CDEF, 64'h0000_0001_FFFF_FFFF);
  stats_read(37, bytes, packets);
  if (bytes != 64'h0123_4567_89AB_CDEF || packets != 64'h0000_0001_FFFF_FFFF)
    tb_fail($sformatf("row 37 reads 0x%016h bytes 0x%016h packets after a load", bytes, packets));
  reg_write(STATS_REG_CTRL, 32'h3);
  stats_read(37, bytes, packets);
  if (packets != 64'h0000_0001_FFFF_FFFF) tb_fail("clear on read returned a changed row");
  stats_read(37, bytes, packets);
  if (bytes != 0 || packets != 0) tb_fail("row 37 not cleared by its read");
  reg_write(STATS_REG_CTRL, 32'h1);

  // a row past the last queue fails
  if (NUM_SUBS * CLASSES < 65536) begin
    logic [IND_DATA_W-1:0] row;
    logic [          31:0] status;
    int                    polls;
    reg_write(REG_IND_ADDR, (32'(TBL_STATS) << IND_ADDR_TABLE_LSB) | 32'(NUM_SUBS * CLASSES));
    reg_write(REG_IND_CMD, 32'(1) << IND_CMD_READ);
    polls = 0;
    do begin
      reg_read(REG_IND_CMD, status);
      polls++;
    end while (status[IND_CMD_BUSY] && polls < 100);
    if (status[IND_CMD_BUSY] || !status[IND_CMD_ERROR] || !status[IND_CMD_DONE])
      tb_fail($sformatf("read past the last queue ended with IND_CMD 0x%08h", status));
  end

  // traffic counted, then traffic with counting off
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_10G, 4000);
  spread_subs('{0, 1}, 1, 2, 10000, subs);
  commit();
  keep_decisions = 1'b1;
  fast_responses();
  sched_enable(1'b1);
  load_frames(subs, 8'hFF, 3, 64, 1518);
  wait_drain(200000);
  repeat (16) @(posedge clk);
  queues_of(subs, 8'hFF, queues);
  stats_check_totals(queues);
  reg_write(STATS_REG_CTRL, 32'h0);
  load_frames(subs, 8'hFF, 2, 64, 1518);
  wait_drain(200000);
  foreach (queues[i]) begin
    longint before_bytes;
    longint before_packets;
    stats_read(queues[i], bytes, packets);
    before_bytes   = 0;
    before_packets = 0;
    foreach (decisions[d]) begin
      if (decisions[d].queue == queues[i] && before_packets < 3) begin
        before_bytes += decisions[d].length;
        before_packets++;
      end
    end
    if (bytes != before_bytes || packets != before_packets)
      tb_fail($sformatf("queue %0d counted with counting off", queues[i]));
  end
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_STATS_BIT]) tb_fail("STATS interrupt cause set without a damaged row");
endtask

// Without the unit its words are unmapped and its table times out
task automatic test_stats_absent();
  logic [31:0] value;
  logic [31:0] status;
  logic [ 1:0] resp;
  int          polls;
  int          subs   [$];
  start_block();
  if (u_dut.STATS_EN) tb_fail("the build has the statistics unit");
  for (logic [15:0] addr = STATS_REG_CTRL; addr <= STATS_REG_LAST; addr += 4) begin
    u_axi.read(addr, value, resp);
    if (resp != AXI_RESP_SLVERR || value != 0)
      tb_fail($sformatf("read of 0x%04h answered %0d with 0x%08h", addr, resp, value));
    u_axi.write(addr, 32'h1, resp);
    if (resp != AXI_RESP_SLVERR) tb_fail($sformatf("write of 0x%04h answered %0d", addr, resp));
  end

  // the access ends by its time-out, with ERROR
  reg_write(REG_IND_ADDR, (32'(TBL_STATS) << IND_ADDR_TABLE_LSB) | 32'd5);
  reg_write(REG_IND_CMD, 32'(1) << IND_CMD_READ);
  polls = 0;
  do begin
    reg_read(REG_IND_CMD, status);
    polls++;
  end while (status[IND_CMD_BUSY] && polls < 400);
  if (status[IND_CMD_BUSY] || !status[IND_CMD_ERROR] || !status[IND_CMD_DONE])
    tb_fail($sformatf("TBL_STATS access ended with IND_CMD 0x%08h", status));

  // the scheduler runs as before
  cfg_equal_profile(0);
  cfg_ports('{0, 1}, RATE_10G, 4000);
  spread_subs('{0, 1}, 1, 2, 10000, subs);
  commit();
  fast_responses();
  sched_enable(1'b1);
  load_frames(subs, 8'hFF, 3, 64, 1518);
  wait_drain(200000);
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_STATS_BIT]) tb_fail("STATS interrupt cause set in a build without the unit");
endtask

// -----------------------------------------------------------------------------
// Counters against the reference model
// -----------------------------------------------------------------------------

// One snapshot under traffic, checked at once against the model's log of the
// queue. The unit charges at the decision, which the model sees only when the
// command leaves, so a snapshot may count a few frames the model has not yet
// seen. It may never count fewer than the model had before the read began.
task automatic stats_model_snapshot(input int queue, inout int moving);
  longint count_before;
  longint bytes;
  longint packets;
  longint expected;
  int     waited;
  count_before = ref_model.queue_packets[queue];
  stats_read(queue, bytes, packets);
  waited = 0;
  while (ref_model.queue_packets[queue] < packets && waited < 64) begin
    @(posedge clk);
    waited++;
  end
  if (packets < count_before || packets > ref_model.queue_packets[queue]) begin
    tb_fail($sformatf(
            "snapshot of queue %0d counts %0d frames, the model had %0d before the read and %0d after",
            queue,
            packets,
            count_before,
            ref_model.queue_packets[queue]
            ));
    return;
  end
  expected = (packets == 0) ? 0 : ref_model.queue_prefix[queue][packets-1];
  if (bytes != expected)
    tb_fail($sformatf(
            "snapshot of queue %0d: %0d bytes with %0d frames, the model's first %0d frames hold %0d",
            queue,
            bytes,
            packets,
            packets,
            expected
            ));
  if (packets != 0 && packets < ref_model.queue_packets[queue]) moving++;
endtask

// Use case 1 traffic with modes mixed (group 0 of ports 0 to 7 on a heap
// engine), lengths of 64 to 1,518 bytes and the queue manager at 24 cycles.
// Port 15 carries one subscriber of 64-byte frames, decided every few
// cycles, so that half the snapshots, which are taken of its queue, race its
// charges. The other half are of random queues. Every queue of the build is
// read once the traffic has drained.
task automatic test_stats_model();
  int subs       [$];
  int queues     [$];
  int ports      [$];
  int per_group;
  int hot_queue;
  int count;
  int snapshots;
  int moving;
  int mismatches;
  bit stop;
  int recip      [4];
  count = plusarg_int("decisions", 12000);
  recip = '{512, 1024, 2048, 2048};
  start_block();

  // a build whose unit does not answer stops here, not after 2,048 time-outs
  begin
    logic [31:0] queue_count;
    reg_read(STATS_REG_QUEUES, queue_count);
    if (queue_count != 32'(NUM_SUBS * CLASSES)) begin
      tb_fail($sformatf(
              "STATS_QUEUES reads %0d, the build has %0d queues", queue_count, NUM_SUBS * CLASSES));
      return;
    end
  end

  cfg_equal_profile(0);
  for (int p = 0; p < PORTS_MAX; p++) begin
    cfg_port(p, RATE_25G, 65535);
    if (p < PORTS_MAX - 1) ports.push_back(p);
  end
  per_group = NUM_SUBS / (2 * PORTS_MAX);
  spread_subs(ports, 2, per_group, 2048, subs);
  for (int p = 0; p < 8; p++) begin
    int first;
    first = p * 2 * per_group;
    cfg_group(p * GROUPS_PER_PORT_MAX, 512, 1'b1, p);
    for (int k = 0; k < 4; k++) cfg_sub(first + k, p * GROUPS_PER_PORT_MAX, 2048, 0, recip[k]);
    for (int k = 4; k < per_group; k++) cfg_sub(first + k, p * GROUPS_PER_PORT_MAX + 1, 2048);
  end
  cfg_group((PORTS_MAX - 1) * GROUPS_PER_PORT_MAX, 256);
  cfg_sub(subs.size(), (PORTS_MAX - 1) * GROUPS_PER_PORT_MAX, 2048);
  hot_queue = subs.size() * CLASSES + 2;
  commit();
  u_qm.latency_min = 24;
  u_qm.latency_max = 24;
  ref_model.max_len = 1518;
  ref_model.keep_prefix = 1'b1;
  queues_of(subs, 8'hFF, queues);
  load_frames(subs, 8'hFF, 4, 64, 1518);
  load_frames('{hot_queue / CLASSES}, 8'h04, 8, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  stop = 1'b0;
  snapshots = 0;
  moving = 0;
  fork
    begin
      refill(queues, 4, longint'(count), 64, 1518);
      stop = 1'b1;
    end
    while (!stop) begin
      @(posedge clk);
      if (u_qm.held(hot_queue) + count_waiting(hot_queue) < 8 && u_qm.waiting() <= 8)
        u_qm.store(hot_queue, 64);
    end
    while (!stop) begin
      stats_model_snapshot(snapshots % 2 ? hot_queue : queues[$urandom_range(queues.size()-1)],
                           moving);
      snapshots++;
      repeat ($urandom_range(40)) @(posedge clk);
    end
  join
  wait_drain(400000);
  repeat (16) @(posedge clk);
  measure("snapshots_while_moving", real'(moving), "snapshots", $sformatf("> 0 of %0d", snapshots));
  if (moving == 0) tb_fail("no snapshot was taken while its queue was moving");

  // every queue of the build, sent or not
  mismatches = 0;
  for (int q = 0; q < NUM_SUBS * CLASSES; q++) begin
    longint bytes;
    longint packets;
    stats_read(q, bytes, packets);
    if (bytes != ref_model.queue_bytes[q] || packets != ref_model.queue_packets[q]) begin
      mismatches++;
      if (mismatches <= 5)
        tb_fail($sformatf(
                "queue %0d counts %0d bytes %0d frames, the model %0d bytes %0d frames",
                q,
                bytes,
                packets,
                ref_model.queue_bytes[q],
                ref_model.queue_packets[q]
                ));
    end
  end
  measure("queues_differing_from_model", real'(mismatches), "queues", $sformatf(
          "0 of %0d", NUM_SUBS * CLASSES));
  if (mismatches > 5) tb_fail($sformatf("%0d queues differ from the model", mismatches));
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_test_stats(input string name, output bit found);
  found = 1'b1;
  case (name)
    "stats_counters": test_stats_counters();
    "stats_window":   test_stats_window();
    "stats_absent":   test_stats_absent();
    "stats_model":    test_stats_model();
    "stats_wrap_model": test_stats_wrap_model();
    default: found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// Counters loaded near the wrap, against the reference model
// -----------------------------------------------------------------------------

localparam longint STATS_LOW_WRAP = 64'h0000_0001_0000_0000;

// A snapshot under traffic, less the value the row was loaded with, checked
// against the model as in the test above
task automatic stats_wrap_snapshot(input int queue, input longint loaded_bytes,
                                   input longint loaded_packets, inout int moving);
  longint count_before;
  longint bytes;
  longint packets;
  longint expected;
  int     waited;
  count_before = ref_model.queue_packets[queue];
  stats_read(queue, bytes, packets);
  bytes -= loaded_bytes;
  packets -= loaded_packets;
  waited = 0;
  while (ref_model.queue_packets[queue] < packets && waited < 64) begin
    @(posedge clk);
    waited++;
  end
  if (packets < count_before || packets > ref_model.queue_packets[queue]) begin
    tb_fail($sformatf(
            "snapshot of queue %0d counts %0d frames past its load, the model %0d to %0d",
            queue,
            packets,
            count_before,
            ref_model.queue_packets[queue]
            ));
    return;
  end
  expected = (packets == 0) ? 0 : ref_model.queue_prefix[queue][packets-1];
  if (bytes != expected)
    tb_fail($sformatf(
            "snapshot of queue %0d: %0d bytes past its load with %0d frames, model %0d",
            queue,
            bytes,
            packets,
            expected
            ));
  if (packets != 0 && packets < ref_model.queue_packets[queue]) moving++;
endtask

// The traffic of the test above, with every row of a configured queue loaded
// a few frames below 2^32 in both counts, so that the low halves carry into
// the high halves under traffic. The hot queue is loaded a few frames below
// 2^64 and wraps. Snapshots of the hot queue and of random queues are taken
// while the traffic runs, and every row of the build is compared with the
// model's totals at the end.
task automatic test_stats_wrap_model();
  int     subs          [$];
  int     queues        [$];
  int     ports         [$];
  longint loaded_bytes  [int];
  longint loaded_packets[int];
  int     per_group;
  int     hot_queue;
  int     count;
  int     snapshots;
  int     moving;
  int     mismatches;
  int     carried;
  bit     stop;
  int     recip         [4];
  count = plusarg_int("decisions", 12000);
  recip = '{512, 1024, 2048, 2048};
  start_block();
  begin
    logic [31:0] queue_count;
    reg_read(STATS_REG_QUEUES, queue_count);
    if (queue_count != 32'(NUM_SUBS * CLASSES)) begin
      tb_fail($sformatf(
              "STATS_QUEUES reads %0d, the build has %0d queues", queue_count, NUM_SUBS * CLASSES));
      return;
    end
  end

  cfg_equal_profile(0);
  for (int p = 0; p < PORTS_MAX; p++) begin
    cfg_port(p, RATE_25G, 65535);
    if (p < PORTS_MAX - 1) ports.push_back(p);
  end
  per_group = NUM_SUBS / (2 * PORTS_MAX);
  spread_subs(ports, 2, per_group, 2048, subs);
  for (int p = 0; p < 8; p++) begin
    int first;
    first = p * 2 * per_group;
    cfg_group(p * GROUPS_PER_PORT_MAX, 512, 1'b1, p);
    for (int k = 0; k < 4; k++) cfg_sub(first + k, p * GROUPS_PER_PORT_MAX, 2048, 0, recip[k]);
    for (int k = 4; k < per_group; k++) cfg_sub(first + k, p * GROUPS_PER_PORT_MAX + 1, 2048);
  end
  cfg_group((PORTS_MAX - 1) * GROUPS_PER_PORT_MAX, 256);
  cfg_sub(subs.size(), (PORTS_MAX - 1) * GROUPS_PER_PORT_MAX, 2048);
  hot_queue = subs.size() * CLASSES + 2;
  commit();

  // rows loaded below the carry
  queues_of(subs, 8'hFF, queues);
  foreach (queues[i]) begin
    loaded_bytes[queues[i]]   = STATS_LOW_WRAP - longint'(draw_length(1, 3000));
    loaded_packets[queues[i]] = STATS_LOW_WRAP - longint'($urandom_range(1, 6));
  end
  loaded_bytes[hot_queue]   = -64'd2000;
  loaded_packets[hot_queue] = -64'd20;
  foreach (loaded_bytes[q]) stats_load(q, loaded_bytes[q], loaded_packets[q]);

  u_qm.latency_min = 24;
  u_qm.latency_max = 24;
  ref_model.max_len = 1518;
  ref_model.keep_prefix = 1'b1;
  keep_decisions = 1'b1;
  load_frames(subs, 8'hFF, 4, 64, 1518);
  load_frames('{hot_queue / CLASSES}, 8'h04, 8, 64, 64);
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);
  stop = 1'b0;
  snapshots = 0;
  moving = 0;
  fork
    begin
      refill(queues, 4, longint'(count), 64, 1518);
      stop = 1'b1;
    end
    while (!stop) begin
      @(posedge clk);
      if (u_qm.held(hot_queue) + count_waiting(hot_queue) < 8 && u_qm.waiting() <= 8)
        u_qm.store(hot_queue, 64);
    end
    while (!stop) begin
      int queue;
      queue = snapshots % 2 ? hot_queue : queues[$urandom_range(queues.size()-1)];
      stats_wrap_snapshot(queue, loaded_bytes[queue], loaded_packets[queue], moving);
      snapshots++;
      repeat ($urandom_range(40)) @(posedge clk);
    end
  join
  wait_drain(400000);
  repeat (16) @(posedge clk);
  measure("snapshots_while_moving", real'(moving), "snapshots", $sformatf("> 0 of %0d", snapshots));
  if (moving == 0) tb_fail("no snapshot was taken while its queue was moving");

  // every queue of the build, less its load
  mismatches = 0;
  carried = 0;
  for (int q = 0; q < NUM_SUBS * CLASSES; q++) begin
    longint bytes;
    longint packets;
    longint base_bytes;
    longint base_packets;
    base_bytes   = loaded_bytes.exists(q) ? loaded_bytes[q] : 0;
    base_packets = loaded_packets.exists(q) ? loaded_packets[q] : 0;
    stats_read(q, bytes, packets);
    if (loaded_bytes.exists(q) && bytes[63:32] != base_bytes[63:32]) carried++;
    if (bytes - base_bytes != ref_model.queue_bytes[q] ||
        packets - base_packets != ref_model.queue_packets[q]) begin
      mismatches++;
      if (mismatches <= 5)
        tb_fail($sformatf(
                "queue %0d counts 0x%016h bytes 0x%016h frames, loaded 0x%016h 0x%016h, model %0d bytes %0d frames",
                q,
                bytes,
                packets,
                base_bytes,
                base_packets,
                ref_model.queue_bytes[q],
                ref_model.queue_packets[q]
                ));
    end
  end
  measure("rows_carried_past_low_half", real'(carried), "rows", $sformatf(
          "> 0 of %0d", loaded_bytes.size()));
  measure("queues_differing_from_model", real'(mismatches), "queues", $sformatf(
          "0 of %0d", NUM_SUBS * CLASSES));
  if (carried == 0) tb_fail("no byte count carried out of its low half");
  if (mismatches > 5) tb_fail($sformatf("%0d queues differ from the model", mismatches));
endtask
