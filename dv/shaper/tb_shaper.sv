// =============================================================================
// tb_shaper.sv
// Shaper unit testbench with its own bucket and wheel model
// =============================================================================

module tb_shaper;
  import vhq_pkg::*;
  import vhq_shaper_pkg::*;

  localparam int unsigned NUM_SUBS = 32;
  localparam int unsigned NUM_GROUPS = 8;
  localparam int unsigned ELEMS = 2 * NUM_SUBS + NUM_GROUPS;
  localparam longint TAT_MASK = (64'd1 << TAT_W) - 1;
  localparam longint NOW_MASK = (64'd1 << NOW_W) - 1;
  localparam longint DUE_MASK = (64'd1 << DUE_W) - 1;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic                                  shaper_init_done;
  logic           [           TOD_W-1:0] tod_ns;
  logic                                  active_bank;
  logic                                  commit_busy;
  logic           [                 1:0] bank_busy;
  logic                                  cfg_write_valid;
  logic                                  cfg_write_group;
  logic           [           SUB_W-1:0] cfg_write_row;
  logic           [SHAPER_PROFILE_W-1:0] cfg_write_profile;
  logic                                  charge_valid;
  logic                                  charge_ready;
  shaper_charge_t                        charge;
  logic                                  answer_valid;
  shaper_answer_t                        answer;
  logic                                  head_valid;
  shaper_charge_t                        head;
  logic                                  early_answer_valid;
  shaper_answer_t                        early_answer;
  logic                                  return_valid;
  logic                                  return_ready;
  shaper_return_t                        return_node;
  unit_reg_req_t                         csr_shaper_reg;
  unit_reg_rsp_t                         shaper_csr_reg;
  logic           [      IRQ_CAUSES-1:0] shaper_csr_irq;
  logic                                  csr_shaper_ind_valid;
  ind_req_t                              csr_shaper_ind;
  logic                                  shaper_csr_ind_valid;
  ind_rsp_t                              shaper_csr_ind;
  logic                                  shaper_errlog_valid;
  err_rec_t                              shaper_errlog_rec;

  vhq_shaper #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .shaper_init_done    (shaper_init_done),
      .tod_ns              (tod_ns),
      .active_bank         (active_bank),
      .commit_busy         (commit_busy),
      .bank_busy           (bank_busy),
      .cfg_write_valid     (cfg_write_valid),
      .cfg_write_group     (cfg_write_group),
      .cfg_write_row       (cfg_write_row),
      .cfg_write_profile   (cfg_write_profile),
      .charge_valid        (charge_valid),
      .charge_ready        (charge_ready),
      .charge              (charge),
      .answer_valid        (answer_valid),
      .answer              (answer),
      .head_valid          (head_valid),
      .head                (head),
      .early_answer_valid  (early_answer_valid),
      .early_answer        (early_answer),
      .return_valid        (return_valid),
      .return_ready        (return_ready),
      .return_node         (return_node),
      .csr_shaper_reg      (csr_shaper_reg),
      .shaper_csr_reg      (shaper_csr_reg),
      .shaper_csr_irq      (shaper_csr_irq),
      .csr_shaper_ind_valid(csr_shaper_ind_valid),
      .csr_shaper_ind      (csr_shaper_ind),
      .shaper_csr_ind_valid(shaper_csr_ind_valid),
      .shaper_csr_ind      (shaper_csr_ind),
      .shaper_errlog_valid (shaper_errlog_valid),
      .shaper_errlog_rec   (shaper_errlog_rec)
  );

  // ---------------------------------------------------------------------------
  // Time of day
  // ---------------------------------------------------------------------------

  longint unsigned tod_ps;
  longint unsigned tod_step_ps;

  always @(posedge clk) begin
    tod_ps <= tod_ps + tod_step_ps;
    tod_ns <= (tod_ps + tod_step_ps) / 1000;
  end

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  typedef struct {
    longint byte_time;
    longint burst;
    longint tau;
  } model_bucket_t;

  typedef struct {
    model_bucket_t committed;
    model_bucket_t peak;
  } model_profile_t;

  typedef struct {
    int sub;
    int group;
    int port;
    int length;
    bit bank;
  } model_charge_t;

  typedef struct {
    longint entry;
    longint due;
    bit     tier_committed;
    bit     later_valid;
    longint later_due;
  } model_filing_t;

  typedef struct {
    bit            sub_valid;
    int            sub_elem;
    model_filing_t sub;
    bit            group_valid;
    int            group_elem;
    model_filing_t group;
  } model_files_t;

  model_profile_t profiles        [         2] [SHAPER_PROFILES];
  int             sub_map         [         2] [       NUM_SUBS];
  int             group_map       [         2] [     NUM_GROUPS];
  longint         tat_committed   [  NUM_SUBS];
  longint         tat_peak        [  NUM_SUBS];
  longint         tat_group       [NUM_GROUPS];
  model_charge_t  issue_queue     [         $];
  shaper_answer_t answer_queue    [         $];
  model_filing_t  filings         [     ELEMS] [              $];
  model_files_t   files_queue     [         $];
  longint         cycle;
  bit             model_bank;
  int             overhead;
  int             errors;
  int             answers_checked;
  int             returns_checked;
  longint         late_slots;
  longint         delay_max;

  // the testbench as the decision path, for the rate test
  typedef struct {
    bit shaped;
    bit excess;
    bit in_flight;
  } path_sub_t;

  typedef struct {
    longint start;
    longint wire_bytes;
    bit     committed;
  } frame_t;

  path_sub_t path_subs        [  NUM_SUBS];
  bit        path_group_shaped[NUM_GROUPS];
  frame_t    frames           [  NUM_SUBS] [$];
  bit        measuring;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR: %s (time %0d ns)", message, tod_ns);
  endfunction

  function automatic bit before32(input longint a, input longint b);
    return (((a - b) & NOW_MASK) >> (NOW_W - 1)) != 0;
  endfunction

  function automatic bit before_due(input longint a, input longint b);
    return (((a - b) & DUE_MASK) >> (DUE_W - 1)) != 0;
  endfunction

  function automatic bit far_ahead(input longint tat, input longint now);
    return ((((tat >> BYTE_FRAC_W) - now) & NOW_MASK) >> (NOW_W - 3)) == 3;
  endfunction

  function automatic longint tau_of(input longint burst, input longint byte_time);
    longint whole;
    whole = (burst * byte_time) >> BYTE_FRAC_W;
    return (whole >= (64'd1 << 29)) ? (64'd1 << 29) : whole;
  endfunction

  function automatic int elem_of(input int kind, input int node);
    return (kind == 0) ? node : (kind == 1) ? NUM_SUBS + node : 2 * NUM_SUBS + node;
  endfunction

  // ---------------------------------------------------------------------------
  // Model of one charge
  // ---------------------------------------------------------------------------

  function automatic model_filing_t make_filing(input longint due, input bit tier_committed,
                                                input bit later_valid, input longint later_due);
    model_filing_t filing;
    filing.entry          = 0;
    filing.due            = due & DUE_MASK;
    filing.tier_committed = tier_committed;
    filing.later_valid    = later_valid;
    filing.later_due      = later_due & DUE_MASK;
    return filing;
  endfunction

  function automatic void model_charge(input model_charge_t op, input longint now);
    model_profile_t sub_profile;
    model_profile_t group_profile;
    int             sub_number;
    int             group_number;
    longint         wire_bytes;
    longint         base;
    longint         limit_committed;
    longint         limit_peak;
    longint         limit_group;
    bit             charged;
    bit             left_committed;
    bit             left_peak;
    bit             left_group;
    longint         ready_committed;
    longint         ready_peak;
    longint         ready_group;
    shaper_answer_t expected;
    bit             return_committed;
    model_files_t   files;

    sub_number = sub_map[op.bank][op.sub];
    group_number = group_map[op.bank][op.group];
    sub_profile = profiles[op.bank][sub_number];
    group_profile = profiles[op.bank][group_number];
    wire_bytes = op.length + overhead;

    limit_committed = (now + sub_profile.committed.tau) & NOW_MASK;
    limit_peak = (now + sub_profile.peak.tau) & NOW_MASK;
    limit_group = (now + group_profile.peak.tau) & NOW_MASK;

    // committed bucket, charged only when it had tokens
    base = before32(tat_committed[op.sub] >> BYTE_FRAC_W, now) ? (now << BYTE_FRAC_W) :
        tat_committed[op.sub];
    charged = (sub_number != 0) && (sub_profile.committed.byte_time != 0) &&
        !before32(limit_committed, tat_committed[op.sub] >> BYTE_FRAC_W);
    tat_committed[op.sub] = (base + (charged ? wire_bytes * sub_profile.committed.byte_time : 0)) &
        TAT_MASK;

    base = before32(tat_peak[op.sub] >> BYTE_FRAC_W, now) ? (now << BYTE_FRAC_W) : tat_peak[op.sub];
    tat_peak[op.sub] = (base + ((sub_number != 0 && !far_ahead(tat_peak[op.sub], now)) ?
                                wire_bytes * sub_profile.peak.byte_time : 0)) & TAT_MASK;

    base = before32(tat_group[op.group] >> BYTE_FRAC_W, now) ? (now << BYTE_FRAC_W) :
        tat_group[op.group];
    tat_group[op.group] = (base + ((group_number != 0 && !far_ahead(tat_group[op.group], now)) ?
                                   wire_bytes * group_profile.peak.byte_time : 0)) & TAT_MASK;

    left_committed = (sub_profile.committed.byte_time != 0) &&
        !before32(limit_committed, tat_committed[op.sub] >> BYTE_FRAC_W);
    left_peak = (sub_profile.peak.byte_time == 0) ||
        !before32(limit_peak, tat_peak[op.sub] >> BYTE_FRAC_W);
    left_group = (group_profile.peak.byte_time == 0) ||
        !before32(limit_group, tat_group[op.group] >> BYTE_FRAC_W);
    ready_committed = ((tat_committed[op.sub] >> BYTE_FRAC_W) - sub_profile.committed.tau) &
        NOW_MASK;
    ready_peak = ((tat_peak[op.sub] >> BYTE_FRAC_W) - sub_profile.peak.tau) & NOW_MASK;
    ready_group = ((tat_group[op.group] >> BYTE_FRAC_W) - group_profile.peak.tau) & NOW_MASK;

    expected.group = GROUP_W'(op.group);
    expected.port = PORT_W'(op.port);
    expected.sub = SUB_W'(op.sub);
    if (sub_number == 0) begin
      expected.tier = SHAPER_TIER_COMMITTED;
    end else if (!left_peak) begin
      expected.tier = SHAPER_TIER_SHAPED;
    end else if (left_committed) begin
      expected.tier = SHAPER_TIER_COMMITTED;
    end else begin
      expected.tier = SHAPER_TIER_EXCESS;
    end
    expected.group_shaped       = (group_number != 0) && !left_group;
    expected.peak_ready_ns      = NOW_W'(ready_peak);
    expected.committed_ready_ns = NOW_W'(ready_committed);
    expected.group_ready_ns     = NOW_W'(ready_group);
    answer_queue.push_back(expected);
    if (measuring) begin
      frames[op.sub].push_back('{start: now, wire_bytes: wire_bytes, committed: charged});
    end

    return_committed = left_committed ||
        ((sub_profile.committed.byte_time != 0) && !before32(ready_peak, ready_committed));
    files = '{default: '0};
    if (sub_number != 0 && expected.tier == SHAPER_TIER_SHAPED) begin
      files.sub_valid = 1'b1;
      files.sub_elem = elem_of(1, op.sub);
      files.sub = make_filing(
          ready_peak >> SLOT_SHIFT,
          return_committed,
          (sub_profile.committed.byte_time != 0) && !return_committed,
          ready_committed >> SLOT_SHIFT
      );
    end else if (sub_number != 0 && expected.tier == SHAPER_TIER_EXCESS &&
                 sub_profile.committed.byte_time != 0) begin
      files.sub_valid = 1'b1;
      files.sub_elem  = elem_of(0, op.sub);
      files.sub       = make_filing(ready_committed >> SLOT_SHIFT, 1'b1, 1'b0, 0);
    end
    if (expected.group_shaped) begin
      files.group_valid = 1'b1;
      files.group_elem  = elem_of(2, op.group);
      files.group       = make_filing(ready_group >> SLOT_SHIFT, 1'b1, 1'b0, 0);
    end
    files_queue.push_back(files);
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && dut.issue_charge) begin
      if (issue_queue.size() == 0) begin
        fail("charge issued that was never sent");
      end else begin
        model_charge(issue_queue.pop_front(), longint'(tod_ns[NOW_W-1:0]));
      end
    end
  end

  // No head is sent here, so every answer to the class selector waits for
  // the bucket and must repeat its tier, in the same order. The check sits
  // in the answer monitor, because another process would reseed the stimulus.
  shaper_answer_t bucket_answers[$];

  always @(posedge clk) begin
    if (rst_n && early_answer_valid) begin
      if (bucket_answers.size() == 0) begin
        fail("answer to the class selector ahead of the bucket's answer");
      end else if ({early_answer.group, early_answer.sub, early_answer.tier} !==
                   {bucket_answers[0].group, bucket_answers[0].sub, bucket_answers[0].tier}) begin
        fail($sformatf(
             "answer to the class selector sub %0d tier %0d, bucket sub %0d tier %0d",
             early_answer.sub,
             early_answer.tier,
             bucket_answers[0].sub,
             bucket_answers[0].tier
             ));
      end
      if (bucket_answers.size() != 0) begin
        void'(bucket_answers.pop_front());
      end
    end
    if (rst_n && answer_valid) begin
      bucket_answers.push_back(answer);
    end
    if (rst_n && answer_valid) begin
      shaper_answer_t expected;
      model_files_t   files;
      if (answer_queue.size() == 0) begin
        fail("answer without a charge");
      end else begin
        expected = answer_queue.pop_front();
        if (answer !== expected) begin
          fail($sformatf(
               "answer sub %0d: got tier %0d ready %0d/%0d/%0d, expected tier %0d ready %0d/%0d/%0d",
               answer.sub,
               answer.tier,
               answer.committed_ready_ns,
               answer.peak_ready_ns,
               answer.group_ready_ns,
               expected.tier,
               expected.committed_ready_ns,
               expected.peak_ready_ns,
               expected.group_ready_ns
               ));
        end
        answers_checked++;
        files = files_queue.pop_front();
        if (files.sub_valid) begin
          files.sub.entry = cycle + 1;
          filings[files.sub_elem].push_back(files.sub);
        end
        if (files.group_valid) begin
          files.group.entry = cycle + (files.sub_valid ? 2 : 1);
          filings[files.group_elem].push_back(files.group);
        end
        path_answer(answer);
      end
    end
  end

  // The filing that the wheel holds is the first one that entered since the
  // last return, and every filing that entered before this return merged into
  // it.
  always @(posedge clk) begin
    if (rst_n && return_valid && return_ready) begin
      int            elem;
      int            kind;
      longint        slot;
      int            first;
      longint        latest;
      model_filing_t held;
      model_filing_t later;
      longint        delay;
      bit            later_due;
      kind = (return_node.kind == RETURN_SUB_COMMITTED) ? 0 :
          (return_node.kind == RETURN_SUB_UNSHAPED) ? 1 : 2;
      elem = elem_of(kind, int'(return_node.node));
      slot = longint'(tod_ns[NOW_W-1:SLOT_SHIFT]);
      first = -1;
      latest = 0;
      foreach (filings[elem][index]) begin
        if (filings[elem][index].entry <= cycle) begin
          if (first < 0 || filings[elem][index].entry < filings[elem][first].entry) begin
            first = index;
          end
          if (first == index || before_due(latest, filings[elem][index].due)) begin
            latest = filings[elem][index].due;
          end
        end
      end
      if (first < 0) begin
        fail($sformatf("return of kind %0d node %0d that was not filed", kind, return_node.node));
      end else begin
        held  = filings[elem][first];
        delay = (longint'(tod_ns[NOW_W-1:0]) - (held.due << SLOT_SHIFT)) & NOW_MASK;
        if (delay > delay_max) begin
          delay_max = delay;
        end
        if (!before_due(held.due, slot)) begin
          fail($sformatf(
               "return of kind %0d node %0d in slot %0d, not after its due slot %0d",
               kind,
               return_node.node,
               slot,
               held.due
               ));
        end
        if (before_due(latest + late_slots, slot)) begin
          fail($sformatf(
               "return of kind %0d node %0d in slot %0d, due %0d",
               kind,
               return_node.node,
               slot,
               latest
               ));
        end
        later_due = held.later_valid && !before_due(slot - 1, held.later_due);
        if (kind == 1 && (return_node.tier == TIER_COMMITTED) != (held.tier_committed || later_due))
        begin
          fail($sformatf(
               "return tier of node %0d: tier %0d in slot %0d, filed due %0d tier %0d later %0d at %0d, %0d filings",
               return_node.node,
               return_node.tier,
               slot,
               held.due,
               held.tier_committed,
               held.later_valid,
               held.later_due,
               filings[elem].size()
               ));
        end
        for (int index = filings[elem].size() - 1; index >= 0; index--) begin
          if (filings[elem][index].entry <= cycle) begin
            filings[elem].delete(index);
          end
        end
        if (kind == 1 && held.later_valid && !later_due) begin
          later       = make_filing(held.later_due, 1'b1, 1'b0, 0);
          later.entry = cycle + 1;
          filings[elem_of(0, int'(return_node.node))].push_back(later);
        end
        returns_checked++;
        path_return(return_node);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && shaper_errlog_valid) begin
      fail($sformatf(
           "error record cause %0d ram %0d", shaper_errlog_rec.cause, shaper_errlog_rec.ram));
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic reg_read(input int word, output logic [31:0] data);
    csr_shaper_reg.read_addr <= UREG_SHAPER_BASE + UNIT_REG_W'(word);
    @(posedge clk);
    #0.1;
    data = shaper_csr_reg.read_data;
    if (!shaper_csr_reg.read_hit) begin
      fail($sformatf("register word %0d not mapped", word));
    end
  endtask

  task automatic reg_write(input int word, input logic [31:0] data);
    csr_shaper_reg.write_valid <= 1'b1;
    csr_shaper_reg.write_addr  <= UREG_SHAPER_BASE + UNIT_REG_W'(word);
    csr_shaper_reg.write_data  <= data;
    csr_shaper_reg.write_strb  <= '1;
    @(posedge clk);
    csr_shaper_reg.write_valid <= 1'b0;
  endtask

  task automatic ind_access(input table_e table_id, input int row, input bit write,
                            input logic [IND_DATA_W-1:0] data, output ind_rsp_t rsp);
    int waited;
    csr_shaper_ind_valid    <= 1'b1;
    csr_shaper_ind.table_id <= table_id;
    csr_shaper_ind.row      <= IND_ROW_W'(row);
    csr_shaper_ind.write    <= write;
    csr_shaper_ind.data     <= data;
    @(posedge clk);
    csr_shaper_ind_valid <= 1'b0;
    waited = 0;
    while (!shaper_csr_ind_valid) begin
      @(posedge clk);
      waited++;
      if (waited > 100000) begin
        fail("indirect access not answered");
        return;
      end
    end
    rsp = shaper_csr_ind;
  endtask

  task automatic write_profile(input int row, input longint committed_time,
                               input longint committed_burst, input longint peak_time,
                               input longint peak_burst);
    shaper_profile_t row_data;
    ind_rsp_t        rsp;
    row_data.committed.byte_time = BYTE_TIME_W'(committed_time);
    row_data.committed.burst     = BURST_W'(committed_burst);
    row_data.peak.byte_time      = BYTE_TIME_W'(peak_time);
    row_data.peak.burst          = BURST_W'(peak_burst);
    ind_access(TBL_SHAPER_PROF, row, 1'b1, IND_DATA_W'(row_data), rsp);
    if (rsp.error) begin
      fail($sformatf("profile %0d write refused", row));
    end
    profiles[!model_bank][row].committed.byte_time = committed_time;
    profiles[!model_bank][row].committed.burst     = committed_burst;
    profiles[!model_bank][row].committed.tau       = tau_of(committed_burst, committed_time);
    profiles[!model_bank][row].peak.byte_time      = peak_time;
    profiles[!model_bank][row].peak.burst          = peak_burst;
    profiles[!model_bank][row].peak.tau            = tau_of(peak_burst, peak_time);
  endtask

  task automatic map_write(input bit group, input int row, input int profile);
    cfg_write_valid   <= 1'b1;
    cfg_write_group   <= group;
    cfg_write_row     <= SUB_W'(row);
    cfg_write_profile <= SHAPER_PROFILE_W'(profile);
    @(posedge clk);
    cfg_write_valid <= 1'b0;
    if (group) begin
      group_map[!model_bank][row] = profile;
    end else begin
      sub_map[!model_bank][row] = profile;
    end
  endtask

  task automatic commit();
    logic [31:0] status;
    commit_busy <= 1'b1;
    repeat (20) @(posedge clk);
    active_bank <= !active_bank;
    bank_busy   <= 2'b11;
    model_bank = !model_bank;
    repeat (5) @(posedge clk);
    bank_busy <= 2'b00;
    repeat (40) @(posedge clk);
    commit_busy <= 1'b0;
    do begin
      reg_read(1, status);
    end while (status[0]);
    profiles[!model_bank]  = profiles[model_bank];
    sub_map[!model_bank]   = sub_map[model_bank];
    group_map[!model_bank] = group_map[model_bank];
  endtask

  task automatic send_charge(input int sub, input int group, input int length);
    model_charge_t op;
    charge_valid    <= 1'b1;
    charge.sub      <= SUB_W'(sub);
    charge.group    <= GROUP_W'(group);
    charge.port     <= PORT_W'(group % PORTS_MAX);
    charge.length   <= LEN_W'(length);
    charge.cfg_bank <= model_bank;
    op.sub    = sub;
    op.group  = group;
    op.port   = group % PORTS_MAX;
    op.length = length;
    op.bank   = model_bank;
    @(posedge clk);
    while (!charge_ready) begin
      @(posedge clk);
    end
    charge_valid <= 1'b0;
    issue_queue.push_back(op);
  endtask

  task automatic reset_block(input longint start_ns);
    int init_cycles;
    rst_n                = 1'b0;
    tod_ps               = start_ns * 1000;
    tod_ns               = TOD_W'(start_ns);
    active_bank          = 1'b0;
    commit_busy          = 1'b0;
    bank_busy            = '0;
    cfg_write_valid      = 1'b0;
    cfg_write_group      = 1'b0;
    cfg_write_row        = '0;
    cfg_write_profile    = '0;
    charge_valid         = 1'b0;
    charge               = '0;
    head_valid           = 1'b0;
    head                 = '0;
    return_ready         = 1'b1;
    csr_shaper_reg       = '0;
    csr_shaper_ind_valid = 1'b0;
    csr_shaper_ind       = '0;
    model_bank           = 1'b0;
    overhead             = WIRE_OVERHEAD_BYTES;
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < SHAPER_PROFILES; row++) begin
        profiles[bank][row] = '{default: '0};
      end
      foreach (sub_map[bank][sub]) sub_map[bank][sub] = 0;
      foreach (group_map[bank][group]) group_map[bank][group] = 0;
    end
    foreach (tat_committed[sub]) begin
      tat_committed[sub] = 0;
      tat_peak[sub]      = 0;
    end
    foreach (tat_group[group]) tat_group[group] = 0;
    for (int elem = 0; elem < ELEMS; elem++) begin
      filings[elem].delete();
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    init_cycles = 0;
    while (!shaper_init_done) begin
      @(posedge clk);
      init_cycles++;
    end

    // the deepest RAM holds one element row per node of the wheel
    if (init_cycles < ELEMS) begin
      fail($sformatf(
           "initialization over after %0d cycles, before %0d rows were cleared", init_cycles, ELEMS
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // The testbench as the decision path
  // ---------------------------------------------------------------------------

  function automatic void path_answer(input shaper_answer_t got);
    int sub;
    sub = int'(got.sub);
    path_subs[sub].in_flight = 1'b0;
    path_subs[sub].shaped    = (got.tier == SHAPER_TIER_SHAPED);
    path_subs[sub].excess    = (got.tier == SHAPER_TIER_EXCESS);
    if (got.group_shaped) begin
      path_group_shaped[got.group] = 1'b1;
    end
  endfunction

  function automatic void path_return(input shaper_return_t node);
    unique case (node.kind)
      RETURN_SUB_UNSHAPED: begin
        path_subs[node.node].shaped = 1'b0;
        path_subs[node.node].excess = (node.tier == TIER_EXCESS);
      end
      RETURN_SUB_COMMITTED: begin
        path_subs[node.node].excess = 1'b0;
      end
      default: begin
        path_group_shaped[node.node] = 1'b0;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Drain and final checks
  // ---------------------------------------------------------------------------

  function automatic bit model_empty();
    for (int elem = 0; elem < ELEMS; elem++) begin
      if (filings[elem].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain(input longint limit_cycles);
    logic   [31:0] filed;
    longint        waited;
    return_ready <= 1'b1;
    repeat (30) @(posedge clk);
    waited = 0;
    do begin
      reg_read(2, filed);
      waited++;
    end while ((filed != 0 || !model_empty()) && waited < limit_cycles);
    repeat (30) @(posedge clk);
    if (filed != 0) begin
      fail($sformatf("%0d nodes still on the wheel", filed));
    end
    for (int elem = 0; elem < ELEMS; elem++) begin
      if (filings[elem].size() != 0) begin
        fail($sformatf(
             "element %0d filed for slot %0d and never returned, now slot %0d",
             elem,
             filings[elem][0].due,
             tod_ns[NOW_W-1:SLOT_SHIFT]
             ));
      end
    end
    if (issue_queue.size() != 0 || answer_queue.size() != 0) begin
      fail("charges left without answers");
    end
  endtask

  `include "tb_shaper_tests.svh"

  initial begin
    string name;
    // Reset rises after time zero and falls 50 ps later, so the random start
    // state sees an edge and no clock edge at time zero meets a high reset
    #0.05 rst_n = 1'b1;
    #0.05;
    errors          = 0;
    answers_checked = 0;
    returns_checked = 0;
    delay_max       = 0;
    tod_step_ps     = 2353;
    if (!$value$plusargs("late_slots=%d", late_slots)) begin
      late_slots = 3;
    end
    if (!$value$plusargs("test=%s", name)) begin
      name = "basic";
    end
    run_test(name);
    $display("answers checked %0d, returns checked %0d", answers_checked, returns_checked);
    $display("MEASURE return after the start of the due slot, at most %0d ns", delay_max);
    if (errors == 0 && answers_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
