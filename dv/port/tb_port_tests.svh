// =============================================================================
// tb_port_tests.svh
// Directed and random tests of the port stage
// =============================================================================

// -----------------------------------------------------------------------------
// Shares and throughput
// -----------------------------------------------------------------------------

task automatic test_wf2q();
  // weights 1:2:4:8 and 1:1:2:4, each summing to the port's rate
  int unsigned recips[2][4] = '{'{3840, 1920, 960, 480}, '{2048, 2048, 1024, 512}};
  int unsigned min_frame = 256;
  void'($value$plusargs("min_frame=%d", min_frame));

  // all groups start together, as the fluid reference assumes
  sched_enable <= 1'b0;
  for (int p = 0; p < 4; p++) begin
    for (int i = 0; i < 4; i++) begin
      int unsigned g;
      g = p * GPP + i;
      setup_group(g, recips[p%2][(i+p)%4], 1'b1, min_frame, max_frame, 1'b0);
      fill_group(g, 3);
    end
  end
  wait_cycles(40);
  sched_enable <= 1'b1;
  wait_cycles(run_cycles);
  for (int p = 0; p < 4; p++) begin
    for (int i = 0; i < 4; i++) begin
      int unsigned g;
      g = p * GPP + i;
      $display(
          "MEASURE wf2q frames %0d-%0d port %0d group %0d recip %0d bytes %0d ahead_of_fluid %0.0f behind_fluid %0.0f rounding %0.1f ahead_less_rounding %0.1f behind_less_rounding %0.1f",
          min_frame, max_frame, p, g, recip[0][g], served_bytes[g], max_lead_dev[g],
          max_lag_dev[g], start_rounding[g], max_lead_excess[g], max_lag_excess[g]);
      if (max_lead_excess[g] > real'(max_frame) || max_lag_excess[g] > real'(max_frame))
        fail($sformatf(
             "group %0d strays more than one frame and its stamp rounding from its fluid share", g
             ));
    end
    if (port_decisions[p] < 50)
      fail($sformatf("port %0d made only %0d decisions", p, port_decisions[p]));
  end
endtask

task automatic test_rate();
  longint unsigned start_cycle;
  longint unsigned start_decisions;
  for (int p = 0; p < NP; p++) begin
    lead_ns[0][p] = 65535;
    lead_ns[1][p] = 65535;
    for (int i = 0; i < 4; i++) begin
      setup_group(p * GPP + i, 1024, 1'b1, 64, 64, 1'b0);
      fill_group(p * GPP + i, 3);
    end
  end
  wait_cycles(200);
  start_cycle = cyc;
  start_decisions = decisions;
  wait_cycles(4000);
  $display("MEASURE rate decisions %0d cycles %0d cycles_per_decision %0.2f",
           decisions - start_decisions, cyc - start_cycle,
           real'(cyc - start_cycle) / real'(decisions - start_decisions));
  if (real'(cyc - start_cycle) / real'(decisions - start_decisions) > 2.2)
    fail("decision rate below one every 2.2 cycles with every port ready");

  // one group alone on a port, 64-byte frames
  for (int p = 1; p < NP; p++) begin
    for (int i = 0; i < 4; i++) refill[p*GPP+i] = 1'b0;
  end
  for (int i = 1; i < 4; i++) refill[i] = 1'b0;
  wait_cycles(400);
  start_cycle = cyc;
  start_decisions = port_decisions[0];
  wait_cycles(2000);
  $display(
      "MEASURE rate lone_group cycles_per_decision %0.2f (served record %0d to %0d cycles after the decide)",
      real'(cyc - start_cycle) / real'(port_decisions[0] - start_decisions), served_delay_min,
      served_delay_max);
endtask

// -----------------------------------------------------------------------------
// Design review cases
// -----------------------------------------------------------------------------

// Lone group re-activating above V
task automatic test_dr01();
  int unsigned g = 16;
  int unsigned worst = 0;
  setup_group(g, 1 << 20, 1'b0, 64, max_frame, 1'b0);
  lead_ns[0][1] = 65535;
  lead_ns[1][1] = 65535;
  for (int round = 0; round < 40; round++) begin
    longint unsigned start;
    while (active[g] || in_flight[g] || records_left() != 0) @(posedge clk);
    wait_cycles($urandom_range(20, 1));
    first_decide_at[g] = 0;
    start = cyc;
    fill_group(g, 1);
    while (first_decide_at[g] == 0 && cyc < start + 200) @(posedge clk);
    if (first_decide_at[g] == 0) begin
      fail("lone group re-activated above V was never decided");
      return;
    end
    if (first_decide_at[g] - start > worst) worst = first_decide_at[g] - start;
  end
  $display("MEASURE dr01 activation_to_decide_worst_cycles %0d", worst);
endtask

// Back-to-back decisions with slow update passes
task automatic test_dr02();
  served_delay_min = 2;
  served_delay_max = 40;
  ready_percent = 60;
  for (int p = 0; p < 8; p++) begin
    lead_ns[0][p] = 65535;
    lead_ns[1][p] = 65535;
    for (int i = 0; i < 3; i++) begin
      setup_group(p * GPP + i, 512 * (i + 1), 1'b1, 64, 256, 1'b0);
      fill_group(p * GPP + i, 3);
    end
  end
  wait_cycles(run_cycles);
  $display("MEASURE dr02 decisions %0d cycles %0d", decisions, cyc);
  if (decisions < 1000) fail("too few decisions");
endtask

// Rate change between decisions
task automatic test_dr07();
  int unsigned g = 32;
  longint unsigned fires[$];
  longint unsigned gaps[$];
  rate_e used[$];
  setup_group(g, 1024, 1'b1, 1000, 1000, 1'b0);
  rate[0][2] = RATE_10G;
  rate[1][2] = RATE_25G;
  fill_group(g, 3);
  for (int n = 0; n < 18; n++) begin
    longint unsigned seen;
    seen = port_decisions[2];
    while (port_decisions[2] == seen) @(posedge clk);
    fires.push_back(last_fire[2]);
    used.push_back(rate[active_bank][2]);
    if (n == 5) rate[0][2] = RATE_1G;
    if (n == 11) active_bank <= 1'b1;
  end
  for (int n = 1; n < fires.size(); n++) begin
    longint unsigned gap_ps;
    longint unsigned wire_ps;
    gap_ps  = (fires[n] - fires[n-1]) * CLOCK_PS;
    wire_ps = 1020 * rate_byte_ps(used[n-1]);
    if (n % 6 == 0 || n % 6 == 1)
      $display(
          "MEASURE dr07 decision %0d gap_ns %0d wire_ns %0d", n, gap_ps / 1000, wire_ps / 1000
      );
    if (gap_ps + 2 * CLOCK_PS < wire_ps || gap_ps > wire_ps + 8 * CLOCK_PS)
      fail($sformatf("decision %0d spaced %0d ps, wire time at its rate %0d ps", n, gap_ps, wire_ps
           ));
  end
endtask

// Epoch bits and virtual-time wrap
task automatic test_dr10();
  int unsigned fast = 48;
  int unsigned slow = 49;
  logic [IND_DATA_W-1:0] data;
  longint unsigned start;
  lead_ns[0][3] = 65535;
  lead_ns[1][3] = 65535;
  setup_group(fast, 24'hFF_FFFF, 1'b0, 9216, 9216, 1'b0);
  setup_group(slow, 256, 1'b0, 64, 64, 1'b0);
  fill_group(slow, 1);
  while (active[slow] || in_flight[slow]) @(posedge clk);
  for (int n = 0; n < 18; n++) begin
    fill_group(fast, 1);
    while (active[fast] || in_flight[fast] || records_left() != 0) @(posedge clk);
  end
  read_state(fast, data);
  $display("MEASURE dr10 port_vtime %h epoch_steps %0d", data[231:192], epoch_steps);
  if (data[231:224] < 8'd2) fail("virtual time did not wrap twice");
  start = cyc;
  first_decide_at[slow] = 0;
  fill_group(slow, 1);
  while (first_decide_at[slow] == 0 && cyc < start + 200) @(posedge clk);
  if (first_decide_at[slow] == 0) fail("idle group from an old epoch was not decided");
  if (model_start[slow] != data[223:192] && stamp_before(data[223:192], model_start[slow]))
    fail("idle group from an old epoch started ahead of V");
  $display("MEASURE dr10 reactivation_to_decide_cycles %0d start %h",
           first_decide_at[slow] - start, model_start[slow]);
endtask

// -----------------------------------------------------------------------------
// Epoch carry
// -----------------------------------------------------------------------------

task automatic read_stamps(int unsigned g, output logic [31:0] start,
                           output logic [39:0] last_finish, output logic [39:0] vtime);
  logic [IND_DATA_W-1:0] data;
  read_state(g, data);
  start       = data[31:0];
  last_finish = data[103:64];
  vtime       = data[231:192];
endtask

task automatic wait_group_idle(int unsigned g, int unsigned limit);
  longint unsigned give_up;
  give_up = cyc + limit;
  while ((active[g] || in_flight[g] || records_left() != 0) && cyc < give_up) @(posedge clk);
  if (active[g] || in_flight[g]) fail($sformatf("group %0d still busy after %0d cycles", g, limit));
  wait_cycles(8);
endtask

task automatic wait_port_idle(int unsigned p, int unsigned limit);
  longint unsigned give_up;
  bit busy;
  give_up = cyc + limit;
  do begin
    @(posedge clk);
    busy = records_left() != 0;
    for (int i = 0; i < GPP; i++) if (active[p*GPP+i] || in_flight[p*GPP+i]) busy = 1'b1;
  end while (busy && cyc < give_up);
  if (busy) fail($sformatf("port %0d still busy after %0d cycles", p, limit));
  wait_cycles(8);
endtask

task automatic wait_announced(int unsigned g);
  longint unsigned give_up;
  give_up = cyc + 200;
  while (!announced[g] && cyc < give_up) @(posedge clk);
  if (!announced[g]) fail($sformatf("group %0d not activated", g));
  wait_cycles(8);
endtask

// Releases a port held by XOFF for the decision of one group and holds it
// again in the cycle of that decision
task automatic decide_held(int unsigned p, int unsigned g);
  longint unsigned give_up;
  bit fired;
  port_xoff[p] <= 1'b0;
  give_up = cyc + 2000;
  fired   = 1'b0;
  while (!fired && cyc < give_up) begin
    @(posedge clk);
    if (dut.decide_fire && dut.arb_port == p) begin
      if (dut.cand_group_q[p] != GROUP_W'(g))
        fail($sformatf("group %0d decided while group %0d was awaited", dut.cand_group_q[p], g));
      fired = 1'b1;
    end
  end
  port_xoff[p] <= 1'b1;
  if (!fired) fail($sformatf("group %0d not decided", g));
endtask

// The idle sweep raises a last finish behind V to V, one group per cycle.
// A crossing is started just after the sweep has passed the group, so the
// activation that follows still reads the finish from the older epoch.
task automatic wait_sweep_past(int unsigned g);
  longint unsigned give_up;
  give_up = cyc + 2 * NG;
  while (dut.sweep_index_q != GROUP_W'((g + 2) % NG) && cyc < give_up) @(posedge clk);
endtask

// The step of V that changes its epoch
task automatic watch_epoch(int unsigned p, int unsigned limit, output logic [39:0] from,
                           output logic [39:0] to);
  longint unsigned give_up;
  give_up = cyc + limit;
  from = vtime_now[p];
  to = from;
  while (to[39:32] == from[39:32] && cyc < give_up) begin
    from = to;
    @(posedge clk);
    to = vtime_now[p];
  end
  if (to[39:32] == from[39:32])
    fail($sformatf("V of port %0d stayed in epoch %0d for %0d cycles", p, to[39:32], limit));
endtask

// Steps a lone group until V stands at the target. A lone group that is
// locked counts with its finish, so V jumps to each finish on its own and
// the next frame starts there. Frames of 256, 1,024 and 9,216 bytes are
// whole multiples of 256 bytes, so no step drops a fraction of its finish.
task automatic step_vtime(int unsigned g, logic [39:0] target, output int unsigned steps);
  localparam longint unsigned RecipMax = (1 << RECIP_W) - 1;
  localparam longint unsigned Margin = 1 << 25;
  logic [31:0] start;
  logic [39:0] last_finish;
  logic [39:0] vtime;
  logic [39:0] next_start;
  longint unsigned gap;
  steps = 0;
  read_stamps(g, start, last_finish, vtime);
  next_start = vtime_before(last_finish, vtime) ? vtime : last_finish;
  gap = 64'(target - next_start);
  if (gap < Margin || gap >= 64'h1_0000_0000) begin
    fail($sformatf("target %h too close to or too far from V %h", target, next_start));
    return;
  end

  // coarse steps, then exact ones of 256 bytes
  while (gap != 0) begin
    int unsigned     length;
    longint unsigned weight_recip;
    longint unsigned advance;
    weight_recip = RecipMax;
    if (gap >= 36 * RecipMax + Margin) begin
      length = 9216;
    end else if (gap >= 4 * RecipMax + Margin) begin
      length = 1024;
    end else begin
      length = 256;
      if (gap < Margin) weight_recip = (gap > RecipMax) ? gap / 2 : gap;
    end
    advance = (64'(length) * weight_recip) >> RECIP_FRAC_W;
    setup_group(g, 32'(weight_recip), 1'b0, length, length, 1'b0);
    fill_group(g, 1);
    wait_group_idle(g, 2000);
    read_stamps(g, start, last_finish, vtime);
    if (start != next_start[31:0] || last_finish != next_start + 40'(advance))
      fail($sformatf(
           "step %0d of group %0d stamped %h with last finish %h, expected %h and %h",
           steps,
           g,
           start,
           last_finish,
           next_start[31:0],
           next_start + 40'(advance)
           ));
    next_start += 40'(advance);
    gap -= advance;
    steps++;
  end
  if (vtime != target) fail($sformatf("V %h after %0d steps, expected %h", vtime, steps, target));
endtask

// An idle group activated while its port is held by XOFF, so that V stands
// still until its start is read. It must then be decided within four
// decisions of its port against a rival of the same share.
task automatic check_restart(int unsigned p, int unsigned g, int unsigned rival, bit start_rival,
                             logic [7:0] epoch, string phase);
  logic [31:0] start;
  logic [39:0] last_finish;
  logic [39:0] stored;
  logic [39:0] vtime;
  longint unsigned decided;
  longint unsigned give_up;
  port_xoff[p] <= 1'b1;
  wait_cycles(3);

  // last finish as the activation reads it
  setup_group(g, 256, 1'b0, 512, 512, 1'b0);
  first_decide_at[g] = 0;
  fill_group(g, 1);
  if (start_rival) begin
    setup_group(rival, 256, 1'b1, 64, max_frame, 1'b0);
    fill_group(rival, 3);
  end
  stored  = '0;
  give_up = cyc + 200;
  while (!announced[g] && cyc < give_up) begin
    @(posedge clk);
    if (dwrr_port_head_valid && dwrr_port_head_ready && dwrr_port_head.group == GROUP_W'(g))
      stored = dut.group_q[g].last_finish;
  end
  wait_cycles(8);
  read_stamps(g, start, last_finish, vtime);
  if (stored[39:32] != epoch - 8'd1)
    fail($sformatf("last finish %h of group %0d is not from the older epoch", stored, g));
  if (!announced[g] || start != vtime[31:0] || vtime[39:32] != epoch)
    fail($sformatf("group %0d with last finish %h started at %h, V %h", g, stored, start, vtime));

  port_xoff[p] <= 1'b0;
  decided = port_decisions[p];
  give_up = cyc + 5000;
  while (first_decide_at[g] == 0 && port_decisions[p] < decided + 4 && cyc < give_up)
    @(posedge clk);
  $display(
      "MEASURE epoch_carry %s restart group %0d last_finish %h start %h vtime %h decisions %0d",
      phase, g, stored, start, vtime, port_decisions[p] - decided);
  if (first_decide_at[g] == 0)
    fail($sformatf("group %0d not decided within 4 decisions of its port", g));
endtask

// V crosses 2^32 first by ordinary advances of a group of share one, then
// by a decision that jumps to a start 128 below 2^32 and adds its length.
// After each crossing an idle group from the older epoch restarts at V. To
// leave a last finish ahead of V, the group is decided beside a holding group
// of the largest reciprocal weight and the port is then held by XOFF. The
// holding group stays eligible, so V does not jump to the locked finish.
task automatic test_epoch_carry();
  int unsigned p = 5;
  int unsigned old_group = 80;
  int unsigned stepper = 81;
  int unsigned busy_group = 82;
  int unsigned ahead_group = 83;
  int unsigned holder = 84;
  int unsigned steps;
  logic [39:0] from;
  logic [39:0] to;
  logic [39:0] ahead_finish;
  logic [39:0] vtime;
  logic [39:0] last_finish;
  logic [31:0] start;
  lead_ns[0][p] = 65535;
  lead_ns[1][p] = 65535;
  class_choice[holder].push_back(3);
  setup_group(holder, (1 << RECIP_W) - 1, 1'b0, 64, 64, 1'b0);

  // -------------------------------------------------------------------------
  // Crossing by advances
  // -------------------------------------------------------------------------

  // idle group with its last finish in epoch 0
  setup_group(old_group, 256, 1'b0, 512, 512, 1'b0);
  fill_group(old_group, 1);
  wait_group_idle(old_group, 2000);

  step_vtime(stepper, 40'h00_FFFF_F448, steps);
  $display("MEASURE epoch_carry advance steps %0d to vtime %h", steps, vtime_now[p]);

  // last finish in epoch 1 while V is still in epoch 0
  port_xoff[p] <= 1'b1;
  fill_group(holder, 1);
  setup_group(ahead_group, 256000, 1'b0, 256, 256, 1'b0);
  fill_group(ahead_group, 1);
  wait_announced(ahead_group);
  decide_held(p, ahead_group);
  wait_group_idle(ahead_group, 2000);
  read_stamps(ahead_group, start, ahead_finish, vtime);
  if (ahead_finish != 40'h01_0003_DC48 || vtime != 40'h00_FFFF_F548)
    fail($sformatf(
         "last finish %h and V %h, expected 010003dc48 and 00fffff548", ahead_finish, vtime));

  setup_group(busy_group, 256, 1'b1, 64, max_frame, 1'b0);
  fill_group(busy_group, 3);
  wait_announced(busy_group);
  wait_sweep_past(old_group);
  port_xoff[p] <= 1'b0;
  watch_epoch(p, 2000, from, to);
  $display("MEASURE epoch_carry advance vtime %h to %h", from, to);
  if (to[39:32] != 8'h01 || to - from > 40'(max_frame))
    fail($sformatf("V advanced from %h to %h, expected one frame into epoch 1", from, to));

  check_restart(p, old_group, busy_group, 1'b0, 8'h01, "advance");

  // ahead of V in the same epoch, so the last finish is kept
  setup_group(ahead_group, 256, 1'b0, 256, 256, 1'b0);
  fill_group(ahead_group, 1);
  wait_announced(ahead_group);
  read_stamps(ahead_group, start, last_finish, vtime);
  $display("MEASURE epoch_carry kept group %0d last_finish %h start %h vtime %h", ahead_group,
           ahead_finish, start, vtime);
  if (!vtime_before(vtime, ahead_finish))
    fail($sformatf("V %h passed the last finish %h before it was read", vtime, ahead_finish));
  if (start != ahead_finish[31:0])
    fail($sformatf(
         "group %0d with its last finish %h ahead of V %h started at %h",
         ahead_group,
         ahead_finish,
         vtime,
         start
         ));
  refill[busy_group] = 1'b0;
  wait_port_idle(p, 20000);

  // -------------------------------------------------------------------------
  // Crossing by a decision with a jump
  // -------------------------------------------------------------------------

  step_vtime(stepper, 40'h01_FFFF_EF80, steps);
  $display("MEASURE epoch_carry jump steps %0d to vtime %h", steps, vtime_now[p]);

  // last finish 128 below 2^32 and ahead of V, held by the holding group
  port_xoff[p] <= 1'b1;
  fill_group(holder, 1);
  setup_group(stepper, 4096, 1'b0, 256, 256, 1'b0);
  fill_group(stepper, 1);
  wait_announced(stepper);
  decide_held(p, stepper);
  wait_group_idle(stepper, 2000);
  read_stamps(stepper, start, last_finish, vtime);
  if (last_finish != 40'h01_FFFF_FF80 || vtime != 40'h01_FFFF_F080)
    fail($sformatf("last finish %h and V %h, expected 01ffffff80 and 01fffff080", last_finish, vtime
         ));

  // The holding group is paused out of the choice, and the lone group then
  // comes back ahead of V, so its decision makes the jump.
  pfc_pause[p][3] <= 1'b1;
  wait_cycles(40);
  wait_sweep_past(old_group);
  port_xoff[p] <= 1'b0;
  setup_group(stepper, 256, 1'b0, 256, 256, 1'b0);
  fill_group(stepper, 1);
  watch_epoch(p, 2000, from, to);
  $display("MEASURE epoch_carry jump vtime %h to %h", from, to);
  if (from != 40'h01_FFFF_F080)
    fail($sformatf("V stood at %h before the crossing, not at 01fffff080", from));
  if (to != 40'h02_0000_0080)
    fail($sformatf("V %h after the decision that jumped from %h, expected 0200000080", to, from));
  check_restart(p, old_group, busy_group, 1'b1, 8'h02, "jump");
  pfc_pause[p][3] <= 1'b0;
  refill[busy_group] = 1'b0;
  wait_port_idle(p, 20000);
  $display("MEASURE epoch_carry epoch_steps %0d cycles %0d", epoch_steps, cyc);
endtask

// -----------------------------------------------------------------------------
// Pacing, pause and latency
// -----------------------------------------------------------------------------

task automatic test_pacing();
  rate_e       rates[4] = '{RATE_1G, RATE_10G, RATE_25G, RATE_10G};
  int unsigned leads[4] = '{0, 500, 0, 3000};
  for (int k = 0; k < 4; k++) begin
    int unsigned p;
    p = 4 + k;
    rate[0][p] = rates[k];
    rate[1][p] = rates[k];
    lead_ns[0][p] = leads[k];
    lead_ns[1][p] = leads[k];
    setup_group(p * GPP, 1024, 1'b1, 64, max_frame, 1'b0);
    setup_group(p * GPP + 1, 2048, 1'b1, 64, max_frame, 1'b0);
    fill_group(p * GPP, 3);
    fill_group(p * GPP + 1, 3);
  end
  wait_cycles(2000);
  window_open = 1'b1;
  wait_cycles(run_cycles);
  window_open = 1'b0;

  // wire time of the frames decided between the first and last decision of
  // the window, over the time between them
  for (int k = 0; k < 4; k++) begin
    int unsigned p;
    real busy;
    p = 4 + k;
    busy = real'(window_last_sum[p] - window_first_sum[p]) / real'(window_last_ps[p] - window_first_ps[p]);
    $display("MEASURE pacing port %0d rate %s lead_ns %0d decisions %0d wire_occupancy %0.4f", p,
             rates[k].name(), leads[k], port_decisions[p], busy);
    if (busy > 1.002 || busy < 0.9) fail($sformatf("port %0d paced at %0.4f of its rate", p, busy));
  end
endtask

// Frames of up to 9,216 bytes against lead windows of up to 4,000 ns, with
// every port contending and the queue table slow to take decisions, so that a
// decision waits in the output register as it does in the block
task automatic test_lead();
  int unsigned leads[4] = '{4000, 4000, 250, 0};
  rate_e       rates[4] = '{RATE_25G, RATE_25G, RATE_10G, RATE_25G};
  ready_percent = 30;
  for (int p = 0; p < NP; p++) begin
    rate[0][p] = rates[p%4];
    rate[1][p] = rates[p%4];
    lead_ns[0][p] = leads[p%4];
    lead_ns[1][p] = leads[p%4];
    for (int i = 0; i < 2; i++) begin
      int unsigned g;
      g = p * GPP + i;
      if (p % 4 == 0) setup_group(g, 512, 1'b1, 9216, 9216, 1'b0);
      else setup_group(g, 512, 1'b1, 64, 9216, 1'b0);
      fill_group(g, 3);
    end
  end
  wait_cycles(run_cycles);

  // restarts come from the ports with short windows and from the first frame
  for (int p = 0; p < NP; p++) begin
    $display(
        "MEASURE lead port %0d rate %s lead_ns %0d decisions %0d restarts %0d largest_lead_ps %0d",
        p, rates[p%4].name(), leads[p%4], port_decisions[p], exact_restarts[p], exact_lead_max[p]);
    if (port_decisions[p] < 5)
      fail($sformatf("port %0d made only %0d decisions", p, port_decisions[p]));
    if (exact_restarts[p] == 0) fail($sformatf("port %0d never restarted from tod_ns", p));
  end
  for (int p = 0; p < NP; p += 4) begin
    if (exact_lead_max[p] < longint'(leads[0]) * 1000 - 2955520)
      fail($sformatf("port %0d never filled its lead window", p));
  end
endtask

task automatic test_xoff_pfc();
  int unsigned blocked_group = 128;
  int unsigned other_group = 129;
  longint unsigned served_before;
  logic [39:0] vtime_before_pause;
  setup_group(blocked_group, 1024, 1'b0, 64, 512, 1'b0);
  setup_group(other_group, 1024, 1'b1, 64, 512, 1'b0);
  class_choice[blocked_group].delete();
  class_choice[blocked_group].push_back(5);
  class_choice[other_group].delete();
  class_choice[other_group].push_back(2);
  lead_ns[0][8] = 1000;
  lead_ns[1][8] = 1000;
  fill_group(other_group, 3);
  fill_group(blocked_group, 4);
  wait_cycles(400);

  // class 5 paused with all of the group's backlog in it
  pfc_pause[8][5] <= 1'b1;
  wait_cycles(50);
  fill_group(blocked_group, 4);
  served_before = served_bytes[other_group];
  vtime_before_pause = vtime_now[8];
  wait_cycles(3000);
  if (served_bytes[other_group] == served_before)
    fail("a blocked group stopped the other group of its port");
  if (!vtime_before(vtime_before_pause, vtime_now[8])) fail("a blocked group held V back");
  if (reselects != 0) fail("reselect sent with no allowed backlog");

  // allowed backlog appears, so the blocked head is reselected
  class_choice[blocked_group].delete();
  class_choice[blocked_group].push_back(6);
  served_before = served_bytes[blocked_group];
  fill_group(blocked_group, 2);
  wait_cycles(2000);
  $display("MEASURE xoff_pfc reselects %0d", reselects);
  if (reselects == 0) fail("no reselect with backlog in an allowed class");
  if (served_bytes[blocked_group] == served_before) fail("reselected group was not served");

  // pause and XOFF toggling under traffic
  class_choice[blocked_group].push_back(5);
  refill[blocked_group] = 1'b1;
  for (int n = 0; n < 60; n++) begin
    wait_cycles($urandom_range(300, 20));
    if ($urandom_range(1, 0)) port_xoff[8] <= ~port_xoff[8];
    else pfc_pause[8][5] <= ~pfc_pause[8][5];
  end
  port_xoff[8] <= 1'b0;
  pfc_pause[8][5] <= 1'b0;
  wait_cycles(1000);
  $display("MEASURE xoff_pfc decisions %0d reselects %0d", port_decisions[8], reselects);
endtask

task automatic test_latency();
  int unsigned g = 144;
  int unsigned worst = 0;
  int unsigned best = 1000;
  setup_group(g, 1024, 1'b1, 64, 128, 1'b0);
  lead_ns[0][9] = 65535;
  lead_ns[1][9] = 65535;
  port_xoff[9] <= 1'b1;
  fill_group(g, 3);
  for (int n = 0; n < 20; n++) begin
    longint unsigned start;
    longint unsigned seen;
    port_xoff[9] <= 1'b1;
    wait_cycles($urandom_range(100, 60));
    seen = port_decisions[9];
    port_xoff[9] <= 1'b0;
    @(posedge clk);
    start = cyc;
    while (port_decisions[9] == seen) @(posedge clk);
    if (cyc - start > worst) worst = cyc - start;
    if (cyc - start < best) best = cyc - start;
  end
  $display("MEASURE decision_latency xoff_release_to_decide_transfer best %0d worst %0d cycles",
           best, worst);
  if (worst > 2) fail("decision latency above 2 cycles");
endtask

task automatic test_backpressure();
  int unsigned total = 0;
  ready_percent = 25;
  for (int p = 0; p < 8; p++) begin
    lead_ns[0][p] = 20000;
    lead_ns[1][p] = 20000;
    for (int i = 0; i < 4; i++) begin
      setup_group(p * GPP + i, 256 * (i + 1), 1'b0, 64, 300, 1'b0);
      fill_group(p * GPP + i, 20);
      total += 20;
    end
  end
  while (decisions < total && cyc < 60000) @(posedge clk);
  wait_cycles(100);
  if (decisions != total) fail($sformatf("%0d of %0d frames decided", decisions, total));
  if (!all_idle()) fail("groups still in flight after the drain");
  for (int g = 0; g < NG; g++) if (active[g]) fail($sformatf("group %0d still active", g));
endtask

task automatic test_random();
  served_delay_min = 2;
  served_delay_max = 16;
  ready_percent = $urandom_range(100, 40);
  for (int p = 0; p < NP; p++) begin
    rate[0][p] = rate_e'($urandom_range(3, 1));
    rate[1][p] = rate_e'($urandom_range(3, 1));
    lead_ns[0][p] = $urandom_range(4000, 0);
    lead_ns[1][p] = $urandom_range(4000, 0);
    for (int i = 0; i < GPP; i++) begin
      int unsigned g;
      g = p * GPP + i;
      if ($urandom_range(3, 0) == 0) begin
        setup_group(g, $urandom_range(1 << 16, 128), $urandom_range(1, 0), 64, max_frame,
                    $urandom_range(1, 0));
        class_choice[g].delete();
        class_choice[g].push_back($urandom_range(7, 0));
        class_choice[g].push_back($urandom_range(7, 0));
        fill_group(g, $urandom_range(6, 1));
      end
    end
  end
  for (int n = 0; n < 100; n++) begin
    int unsigned p;
    wait_cycles($urandom_range(400, 50));
    p = $urandom_range(NP - 1, 0);
    unique case ($urandom_range(
        4, 0
    ))
      0: port_xoff[p] <= ~port_xoff[p];
      1: pfc_pause[p][$urandom_range(7, 0)] <= ~pfc_pause[p][$urandom_range(7, 0)];
      2: rate[active_bank][p] = rate_e'($urandom_range(3, 1));
      3:
      for (int k = 0; k < 4; k++) begin
        int unsigned g;
        g = $urandom_range(NG - 1, 0);
        if (frame_max[g] != 0 && class_choice[g].size() != 0) fill_group(g, 2);
      end
      default: begin
        active_bank <= ~active_bank;
        bank_changed_at = cyc;
      end
    endcase
  end
  port_xoff <= '0;
  pfc_pause <= '0;
  wait_cycles(3000);
  $display("MEASURE random decisions %0d reselects %0d epoch_steps %0d", decisions, reselects,
           epoch_steps);
endtask

// Groups 0 and 1 go idle with the same finish while group 2 keeps V behind
// it. They return under one pause with that finish as their start, ahead of
// V, and group 1 has the smaller finish. The release puts both into the
// start tree at once, V jumps onto the tied start, and group 1 must win.
task automatic test_tie();
  int unsigned want[$] = '{1, 0};
  int unsigned lengths[2][2] = '{'{500, 1500}, '{1000, 100}};
  setup_group(0, 8192, 1'b0, 64, 64, 1'b0);
  setup_group(1, 4096, 1'b0, 64, 64, 1'b0);
  setup_group(2, 256, 1'b1, 64, 64, 1'b0);
  class_choice[2].delete();
  class_choice[2].push_back(3);
  lead_ns[0][0] = 65535;
  lead_ns[1][0] = 65535;
  fill_group(2, 3);
  for (int n = 0; n < 2; n++) begin
    pfc_pause[0][2] <= 1'b1;
    wait_cycles(2);
    for (int g = 0; g < 2; g++) begin
      frame_t frame;
      frame = new_frame(g);
      frame.length = lengths[g][n];
      add_frame(g, frame);
    end
    wait_cycles(100);
    if (n == 1) decide_order.delete();
    pfc_pause[0][2] <= 1'b0;
    wait_cycles(2);
    while (active[0] || active[1]) @(posedge clk);
    refill[2] = 1'b0;
    while (!all_idle() || active[2]) @(posedge clk);
  end
  $display("MEASURE tie order %p, V %0d", decide_order, vtime_now[0]);
  if (decide_order != want) fail($sformatf("groups decided %p, want %p", decide_order, want));
endtask

// A re-key turns the head of an excess group committed while the group waits
// for its port. The group structure re-heads it with a RESELECT record that
// has no reselect outstanding, which must be taken without an error and
// change the head's tier in the table.
task automatic test_rehead();
  int unsigned g = 48;
  logic [IND_DATA_W-1:0] data;
  setup_group(g, 1024, 1'b0, 64, 256, 1'b1);
  lead_ns[0][3] = 65535;
  lead_ns[1][3] = 65535;
  port_xoff[3] <= 1'b1;
  wait_cycles(2);
  fill_group(g, 3);
  wait_cycles(100);
  foreach (frames[g][i]) frames[g][i].tier = 0;
  tier_of[g] = 0;
  push_record(GROUP_EV_RESELECT, g, head_of(frames[g][0]), active_bank, 1);
  wait_cycles(50);
  read_state(g, data);
  if (data[128+28] != 1'b0) fail("re-headed group kept the excess tier");
  if (error_records.size() != 0) fail("re-head logged as an error");
  port_xoff[3] <= 1'b0;
  wait_cycles(2);
  while (!all_idle() || active[g]) @(posedge clk);
  $display("MEASURE rehead served_bytes %0d", served_bytes[g]);
endtask

task automatic test_tier();
  setup_group(160, 1024, 1'b1, 64, 512, 1'b0);
  setup_group(161, 256, 1'b1, 64, 512, 1'b1);
  setup_group(162, 256, 1'b1, 64, 512, 1'b1);
  lead_ns[0][10] = 65535;
  lead_ns[1][10] = 65535;
  fill_group(161, 3);
  fill_group(162, 3);
  wait_cycles(500);
  fill_group(160, 3);
  wait_cycles(3000);
  refill[160] = 1'b0;
  wait_cycles(2000);
  $display("MEASURE tier committed_bytes %0d excess_bytes %0d %0d", served_bytes[160],
           served_bytes[161], served_bytes[162]);
  if (served_bytes[160] == 0 || served_bytes[161] == 0) fail("a tier was never served");
endtask

// Out-of-order records and count errors are logged
task automatic test_errors();
  head_t head;
  expect_errors = 1'b1;
  setup_group(200, 1024, 1'b0, 64, 64, 1'b0);
  head = '0;
  head.valid = 1'b1;
  head.length = 64;
  push_record(GROUP_EV_SERVED, 201, head, 1'b0, 1);
  push_record(GROUP_EV_RESELECT, 202, head, 1'b0, 1);
  wait_cycles(20);
  backlog_events.push_back({1'b0, GROUP_W'(203), CLASS_W'(4)});
  wait_cycles(20);
  foreach (error_records[i]) begin
    $display("MEASURE errors cause %0d source %0d index %0d", error_records[i].cause,
             error_records[i].source, error_records[i].index);
    if (error_records[i].source != SRC_PORT) fail("error record from another source");
  end
  if (error_records.size() != 3)
    fail($sformatf("%0d error records, 3 expected", error_records.size()));
  else if (error_records[0].index != 201 || error_records[1].index != 202 || error_records[2].index != 203 ||
           error_records[2].cause != ERR_COUNT_OVERFLOW)
    fail("error records do not name the faulty groups");
endtask

// -----------------------------------------------------------------------------
// Head-choice loop
// -----------------------------------------------------------------------------

// Group records follow the class selector's copy of each decision, and both
// streams are held back at random. Every frame is decided once, in WF2Q+
// order, and the queue table never sees a decision first.
task automatic test_serve();
  int unsigned total = 0;
  loop_from_serve = 1'b1;
  ready_percent = 60;
  serve_ready_percent = 40;
  served_delay_min = 1;
  served_delay_max = 12;
  for (int p = 0; p < 8; p++) begin
    lead_ns[0][p] = 20000;
    lead_ns[1][p] = 20000;
    for (int i = 0; i < 4; i++) begin
      setup_group(p * GPP + i, 256 * (i + 1), 1'b0, 64, 600, i == 3);
      fill_group(p * GPP + i, 30);
      total += 30;
    end
  end
  while (decisions < total && cyc < 80000) @(posedge clk);
  wait_cycles(100);
  $display("MEASURE serve decisions %0d of %0d in %0d cycles, %0d records ahead of their view",
           decisions, total, cyc, records_ahead_of_view);
  if (decisions != total) fail($sformatf("%0d of %0d frames decided", decisions, total));
  if (records_ahead_of_view == 0)
    fail("no group record came back before the queue table took its decision");
  if (served_copies.size() != 0) fail("a decision never reached the queue table");
  if (!all_idle()) fail("groups still in flight after the drain");
  for (int g = 0; g < NG; g++) if (active[g]) fail($sformatf("group %0d still active", g));
endtask

// One group alone on its port with 64-byte frames. Its record returns in the
// sixth cycle after the class selector takes the decision, as the loop
// budget allows, so the port's share of the loop is what is measured.
task automatic test_loop();
  int unsigned g = 32;
  longint unsigned first;
  longint unsigned count;
  loop_from_serve = 1'b1;
  served_delay_min = 5;
  served_delay_max = 5;
  lead_ns[0][2] = 65535;
  lead_ns[1][2] = 65535;
  setup_group(g, 1024, 1'b1, 64, 64, 1'b0);
  fill_group(g, 3);
  wait_cycles(100);
  first = cyc;
  count = port_decisions[2];
  wait_cycles(2000);
  count = port_decisions[2] - count;
  $display("MEASURE loop lone_group cycles_per_decision %0.2f (record 6 cycles after the take)",
           real'(cyc - first) / real'(count));
  if (real'(cyc - first) / real'(count) > 9.05)
    fail("a lone group is decided less often than every 9 cycles");
endtask

// Groups that go idle and are activated again at once send an activation
// behind their own idle record, which waits in the stamp pipeline. Records
// of other groups pile up behind it, so the input buffer fills and the
// stream is held.
task automatic test_buffer();
  int unsigned total = 0;
  longint unsigned held = 0;
  longint unsigned buffered = 0;
  served_delay_min = 0;
  served_delay_max = 1;
  for (int p = 4; p < 8; p++) begin
    lead_ns[0][p] = 65535;
    lead_ns[1][p] = 65535;
  end
  fork
    begin
      forever begin
        @(posedge clk);
        if (dwrr_port_head_valid && !dwrr_port_head_ready) held++;
        if (dut.u_update.buffer_count_q != 0) buffered++;
      end
    end
  join_none
  for (int p = 4; p < 8; p++) begin
    for (int i = 0; i < 8; i++) setup_group(p * GPP + i, 512 * (i + 1), 1'b0, 64, 128, 1'b0);
  end
  for (int n = 0; n < 3000; n++) begin
    int unsigned g;
    g = $urandom_range(7, 4) * GPP + $urandom_range(7, 0);
    fill_group(g, 1);
    wait_cycles($urandom_range(2, 0));
  end
  for (int p = 4; p < 8; p++) wait_port_idle(p, 20000);
  disable fork;
  for (int p = 4; p < 8; p++) total += int'(port_decisions[p]);
  $display("MEASURE buffer decisions %0d cycles_buffered %0d cycles_held %0d", total, buffered,
           held);
  if (total != 3000) fail($sformatf("%0d decisions for 3,000 frames", total));
  if (held == 0) fail("the input buffer never filled");
  if (!all_idle()) fail("groups still in flight after the drain");
endtask

// -----------------------------------------------------------------------------
// Gates
// -----------------------------------------------------------------------------

// A gated class shares its port with an open class. Frames of 64 to 1,518
// bytes at 10 Gb/s meet a 5 us window, so the ones near its close are
// refused. Then one 1,522-byte frame meets a 15 us window at 1 Gb/s and is
// refused at 100 Mb/s.
task automatic test_gate();
  int unsigned gated_group = 160;
  int unsigned open_group = 161;
  longint unsigned open_before;
  longint unsigned sent_before;
  longint unsigned first_open;
  rate[0][gate_port] = RATE_10G;
  rate[1][gate_port] = RATE_10G;
  lead_ns[0][gate_port] = 2000;
  lead_ns[1][gate_port] = 2000;
  setup_group(gated_group, 1024, 1'b1, 64, 1518, 1'b0);
  setup_group(open_group, 1024, 1'b1, 64, 1518, 1'b0);
  class_choice[gated_group].delete();
  class_choice[gated_group].push_back(gate_class);
  class_choice[open_group].delete();
  class_choice[open_group].push_back(2);
  gate_on = 1'b1;
  wait_cycles(10);
  fill_group(gated_group, 3);
  fill_group(open_group, 3);
  wait_cycles(6 * 20000000 / CLOCK_PS);
  $display("MEASURE gate random fit_requests %0d refused %0d gated_frames %0d port_frames %0d",
           fit_requests, fit_refused, gated_sent, gated_checked);

  // opening to the first gated decision, with a backlog waiting and the wire
  // free
  refill[open_group] = 1'b0;
  frame_min[gated_group] = 64;
  frame_max[gated_group] = 64;
  opening_backlog = 1'b1;
  window_seen_ns = 0;
  wait_cycles(4 * 20000000 / CLOCK_PS);
  opening_backlog = 1'b0;
  $display("MEASURE gate opening_to_first_decision_worst_ns %0d cycles %0.1f", opening_worst_ns,
           real'(opening_worst_ns) * 1000.0 / real'(CLOCK_PS));
  if (gated_sent < 20) fail("the gated class sent fewer than 20 frames in six windows");
  if (fit_refused == 0) fail("no frame was refused at a close");
  if (gated_checked - gated_sent < 50) fail("the open class was held by the gated one");

  // the worked example, 15 us window every 40 us
  refill[gated_group] = 1'b0;
  refill[open_group]  = 1'b0;
  while (frames[gated_group].size() != 0 || frames[open_group].size() != 0 ||
         in_flight[gated_group] || in_flight[open_group] || records_left() != 0)
    @(posedge clk);
  gate_cycle_ns = 40000;
  gate_window_ns = 15000;
  rate[0][gate_port] = RATE_1G;
  rate[1][gate_port] = RATE_1G;
  frame_min[gated_group] = 1522;
  frame_max[gated_group] = 1522;
  wait_cycles(10);
  sent_before = gated_sent;
  fill_group(gated_group, 1);
  wait_cycles(2 * 40000000 / CLOCK_PS);
  if (gated_sent != sent_before + 1) fail("the 1,522-byte frame was not sent at 1 Gb/s");
  rate[0][gate_port] = RATE_100M;
  rate[1][gate_port] = RATE_100M;
  wait_cycles(10);
  sent_before = gated_sent;
  open_before = fit_refused;
  fill_group(gated_group, 1);
  wait_cycles(3 * 40000000 / CLOCK_PS);
  $display("MEASURE gate example_100m frames_sent %0d refusals %0d", gated_sent - sent_before,
           fit_refused - open_before);
  if (gated_sent != sent_before) fail("the 1,522-byte frame was sent at 100 Mb/s");
  if (fit_refused - open_before < 2)
    fail("the frame at 100 Mb/s was refused in fewer than two windows");
  rate[0][gate_port] = RATE_1G;
  rate[1][gate_port] = RATE_1G;
  first_open = cyc;
  while (gated_sent == sent_before && cyc < first_open + 2 * 40000000 / CLOCK_PS) @(posedge clk);
  if (gated_sent == sent_before) fail("the frame was not sent after the return to 1 Gb/s");
endtask

// -----------------------------------------------------------------------------
// Armed decisions
// -----------------------------------------------------------------------------

localparam int unsigned ARM_GATED_GROUP = 160;
localparam int unsigned ARM_OPEN_GROUP = 161;
localparam int unsigned ARM_START_CYCLES = 3;

// Opening of the gated class after the time of day
function automatic longint unsigned arm_next_open_ns();
  longint unsigned now_ns;
  longint unsigned open_ns;
  now_ns  = 64'(tod_ns);
  open_ns = now_ns - (now_ns % gate_cycle_ns) + gate_offset_ns;
  if (open_ns <= now_ns) open_ns += gate_cycle_ns;
  return open_ns;
endfunction

task automatic arm_setup(rate_e port_rate, int unsigned gated_bytes, bit with_open_group);
  rate[0][gate_port] = port_rate;
  rate[1][gate_port] = port_rate;
  lead_ns[0][gate_port] = 2000;
  lead_ns[1][gate_port] = 2000;
  setup_group(ARM_GATED_GROUP, 1024, 1'b1, gated_bytes, gated_bytes, 1'b0);
  class_choice[ARM_GATED_GROUP].delete();
  class_choice[ARM_GATED_GROUP].push_back(gate_class);
  if (with_open_group) begin
    setup_group(ARM_OPEN_GROUP, 1024, 1'b1, 64, 1518, 1'b0);
    class_choice[ARM_OPEN_GROUP].delete();
    class_choice[ARM_OPEN_GROUP].push_back(2);
  end
  gate_lead_ns = 2000;
  gate_on = 1'b1;
  wait_cycles(10);
  fill_group(ARM_GATED_GROUP, 3);
  if (with_open_group) fill_group(ARM_OPEN_GROUP, 3);
endtask

// Waits until the gated port is armed ahead of the next opening
task automatic arm_wait_armed(output longint unsigned open_ns);
  open_ns = arm_next_open_ns();
  while (!dut.arm_held[gate_port] && 64'(tod_ns) < open_ns) @(posedge clk);
  if (!dut.arm_held[gate_port])
    fail($sformatf("the port was not armed before the opening at %0d ns", open_ns));
endtask

// A gated class with a 64-byte backlog held over the closed part of the
// cycle, beside an open class on the same port. Each opening is announced
// 2 us ahead, longer than a 1,518-byte frame of the open class, and the first gated frame of every window must be decided
// within ARM_START_CYCLES of the opening.
task automatic test_arm();
  arm_setup(RATE_10G, 64, 1'b1);
  wait_cycles(20000000 / CLOCK_PS);
  opening_backlog = 1'b1;
  window_seen_ns  = arm_next_open_ns() - gate_cycle_ns;
  wait_cycles(6 * 20000000 / CLOCK_PS);
  opening_backlog = 1'b0;
  $display("MEASURE arm opening_to_first_decision_worst_ns %0d cycles %0.1f", opening_worst_ns,
           real'(opening_worst_ns) * 1000.0 / real'(CLOCK_PS));
  $display("MEASURE arm locks %0d issued %0d withdrawn %0d gated_frames %0d port_frames %0d",
           armed_locks, armed_issued, armed_releases, gated_sent, gated_checked);
  if (armed_issued < 6) fail("fewer than six armed commands issued in six windows");
  if (opening_worst_ns * 1000 > ARM_START_CYCLES * CLOCK_PS)
    fail($sformatf("a gated window started %0d ns after its opening", opening_worst_ns));
  if (gated_checked - gated_sent < 50) fail("the open class was held by the gated one");
endtask

// An armed 1,522-byte frame at 1 Gb/s no longer fits once the port moves to
// 100 Mb/s before the opening. The command is withdrawn, its group unlocked
// and the class refused for that window, and the frame leaves at the first
// opening after the return to 1 Gb/s.
task automatic test_arm_withdraw();
  longint unsigned open_ns;
  longint unsigned releases;
  longint unsigned sent;
  gate_cycle_ns  = 40000;
  gate_window_ns = 15000;
  arm_setup(RATE_1G, 1522, 1'b0);
  refill[ARM_GATED_GROUP] = 1'b0;
  arm_wait_armed(open_ns);
  if (!dut.group_q[ARM_GATED_GROUP].locked) fail("the armed group is not locked");
  releases = armed_releases;
  sent = gated_sent;
  rate[0][gate_port] = RATE_100M;
  rate[1][gate_port] = RATE_100M;
  while (64'(tod_ns) < open_ns + gate_window_ns) @(posedge clk);
  $display("MEASURE arm_withdraw withdrawn %0d sent_in_window %0d refused %0d",
           armed_releases - releases, gated_sent - sent, fit_refused);
  if (armed_releases == releases) fail("the armed command was not withdrawn after the rate change");
  if (gated_sent != sent) fail("the frame was sent at 100 Mb/s");
  if (dut.group_q[ARM_GATED_GROUP].locked && !dut.arm_held[gate_port])
    fail("the withdrawn group stayed locked");
  if (fit_refused == 0) fail("the frame was not refused at 100 Mb/s");
  rate[0][gate_port] = RATE_1G;
  rate[1][gate_port] = RATE_1G;
  open_ns = arm_next_open_ns();
  window_seen_ns = open_ns - gate_cycle_ns;
  opening_backlog = 1'b1;
  while (gated_sent == sent && 64'(tod_ns) < open_ns + gate_cycle_ns) @(posedge clk);
  opening_backlog = 1'b0;
  if (gated_sent == sent) fail("the frame was not sent after the return to 1 Gb/s");
  else if (opening_worst_ns * 1000 > ARM_START_CYCLES * CLOCK_PS)
    fail($sformatf("the frame left %0d ns after the opening", opening_worst_ns));
endtask

// The gated class is paused from before an armed opening to 200 ns after it.
// The command waits and is withdrawn once its check no longer holds, no
// decision is made for the paused class, and its frames leave in the same
// window after the pause.
task automatic test_arm_pause();
  longint unsigned open_ns;
  longint unsigned releases;
  longint unsigned sent;
  longint unsigned held_cycles;
  arm_setup(RATE_10G, 64, 1'b1);
  wait_cycles(20000000 / CLOCK_PS);
  arm_wait_armed(open_ns);
  releases = armed_releases;
  sent = gated_sent;
  pfc_pause[gate_port][gate_class] <= 1'b1;
  held_cycles = 0;
  while (64'(tod_ns) < open_ns + 200) begin
    @(posedge clk);
    if (dut.arm_held[gate_port] && 64'(tod_ns) >= open_ns) held_cycles++;
  end
  pfc_pause[gate_port][gate_class] <= 1'b0;
  $display("MEASURE arm_pause held_after_pause_cycles %0d withdrawn %0d sent_in_pause %0d",
           held_cycles, armed_releases - releases, gated_sent - sent);
  if (armed_releases == releases) fail("the waiting command was never withdrawn");
  if (gated_sent != sent) fail("a gated frame was decided while its class was paused");
  while (gated_sent == sent && 64'(tod_ns) < open_ns + gate_window_ns) @(posedge clk);
  if (gated_sent == sent) fail("the gated class sent nothing after the pause in its window");
  wait_cycles(2 * 20000000 / CLOCK_PS);
  if (gated_checked - gated_sent < 20) fail("the open class was held by the gated one");
endtask

// Two groups of the gated class share the port at 1 Gb/s. One holds
// 1,518-byte frames that never fit the 5 us window, the other 64-byte frames
// that do. The refused head blocks only its own group, which is checked once
// per window, and the other group keeps sending in the same window until its
// own head is refused at the close.
task automatic test_fit_block();
  int unsigned     large_group = 160;
  int unsigned     small_group = 161;
  longint unsigned small_sent;
  longint unsigned large_sent;
  longint unsigned refused_before;
  int unsigned     windows;
  rate[0][gate_port] = RATE_1G;
  rate[1][gate_port] = RATE_1G;
  lead_ns[0][gate_port] = 2000;
  lead_ns[1][gate_port] = 2000;
  setup_group(large_group, 1024, 1'b1, 1518, 1518, 1'b0);
  setup_group(small_group, 1024, 1'b1, 64, 64, 1'b0);
  class_choice[large_group].delete();
  class_choice[large_group].push_back(gate_class);
  class_choice[small_group].delete();
  class_choice[small_group].push_back(gate_class);
  gate_on = 1'b1;
  wait_cycles(10);
  fill_group(large_group, 3);
  fill_group(small_group, 3);
  wait_cycles(20000000 / CLOCK_PS);
  small_sent = 0;
  large_sent = 0;
  refused_before = fit_refused;
  windows = 4;
  repeat (windows * 20000000 / CLOCK_PS) begin
    @(posedge clk);
    if (dut.decide_fire && dut.decide_group[dut.arb_port] == GROUP_W'(small_group)) small_sent++;
    if (dut.decide_fire && dut.decide_group[dut.arb_port] == GROUP_W'(large_group)) large_sent++;
  end
  $display("MEASURE fit_block small_frames %0d large_frames %0d refusals %0d windows %0d",
           small_sent, large_sent, fit_refused - refused_before, windows);
  if (large_sent != 0) fail("a 1,518-byte frame was sent into a 5 us window at 1 Gb/s");
  if (small_sent < windows * 4) fail("the group of small frames was held by the refused group");
  if (fit_refused - refused_before > 2 * windows + 1)
    fail("a refused head was checked more than once per window");
endtask

// -----------------------------------------------------------------------------
// Port arbitration and time of day
// -----------------------------------------------------------------------------

// Every port at 25 Gb/s with a lone group of 64-byte frames asks for more
// than the stage can decide, so the ports must share the decisions evenly.
task automatic test_share();
  longint unsigned counted[NP];
  longint unsigned least;
  longint unsigned total;
  for (int p = 0; p < NP; p++) begin
    lead_ns[0][p] = 2000;
    lead_ns[1][p] = 2000;
    setup_group(p * GPP, 1024, 1'b1, 64, 64, 1'b0);
    fill_group(p * GPP, 3);
  end
  wait_cycles(400);
  for (int p = 0; p < NP; p++) counted[p] = port_decisions[p];
  wait_cycles(2000);
  least = '1;
  total = 0;
  for (int p = 0; p < NP; p++) begin
    longint unsigned count;
    count = port_decisions[p] - counted[p];
    total += count;
    if (count < least) least = count;
    $display("MEASURE share port %0d decisions %0d", p, count);
  end
  $display("MEASURE share total %0d least %0d", total, least);
  if (least * 2 * NP < total) fail("a ready port received less than half of an even share");
endtask

// Forward steps of the time of day under traffic on four ports
task automatic test_tod_step();
  longint unsigned steps_ps[3] = '{64'd1_000_000_000, 64'd3_000_000_000, 64'd2_500_000_000_000};
  for (int p = 0; p < 4; p++) begin
    lead_ns[0][p] = 500;
    lead_ns[1][p] = 500;
    for (int i = 0; i < 2; i++) begin
      setup_group(p * GPP + i, 1024, 1'b1, 64, 1500, 1'b0);
      fill_group(p * GPP + i, 3);
    end
  end
  wait_cycles(2000);
  foreach (steps_ps[k]) begin
    longint unsigned counted[4];
    longint unsigned step_cycle;
    for (int p = 0; p < 4; p++) counted[p] = port_decisions[p];
    tod_jump_ps <= steps_ps[k];
    @(posedge clk);
    tod_jump_ps <= 0;
    step_cycle = cyc;
    for (int p = 0; p < 4; p++) begin
      while (port_decisions[p] == counted[p] && cyc < step_cycle + 64) @(posedge clk);
      if (port_decisions[p] == counted[p])
        fail($sformatf("port %0d not decided within 64 cycles of a %0d ps step", p, steps_ps[k]));
    end
    $display("MEASURE tod_step step_ps %0d all ports decided after %0d cycles", steps_ps[k],
             cyc - step_cycle);
    for (int p = 0; p < 4; p++) counted[p] = port_decisions[p];
    wait_cycles(3000);
    for (int p = 0; p < 4; p++) begin
      if (port_decisions[p] - counted[p] < 10)
        fail($sformatf(
             "port %0d made %0d decisions in 3,000 cycles after a step",
             p,
             port_decisions[p] - counted[p]
             ));
    end
  end
endtask

// A group made eligible by the advance of V that follows a decision must be
// seen by the next decision of its port. Group A has half the port's weight
// and frames of 100 to 3,010 bytes, so after a long frame it waits until an
// advance of V reaches its start while B and C stay eligible.
task automatic test_stale_vtime();
  int unsigned group_a = 0;
  int unsigned group_b = 1;
  int unsigned group_c = 2;
  frame_t long_frame;
  vtime_lag = 3;
  served_delay_min = 1;
  served_delay_max = 3;
  sched_enable <= 1'b0;
  lead_ns[0][0] = 65535;
  lead_ns[1][0] = 65535;
  setup_group(group_a, 512, 1'b1, 100, 3010, 1'b0);
  setup_group(group_b, 1024, 1'b1, 150, 150, 1'b0);
  setup_group(group_c, 1024, 1'b1, 150, 150, 1'b0);
  long_frame = new_frame(group_a);
  long_frame.length = 3010;
  add_frame(group_a, long_frame);
  fill_group(group_a, 2);
  fill_group(group_b, 3);
  fill_group(group_c, 3);
  wait_cycles(40);
  sched_enable <= 1'b1;
  wait_cycles(run_cycles);
  $display("MEASURE stale_vtime decisions %0d a %0d b %0d c %0d", port_decisions[0],
           served_bytes[group_a], served_bytes[group_b], served_bytes[group_c]);
endtask

// A heavy group against two light ones on ports with the largest lead
// window, so each port is decided faster than a group's update pass. The
// heavy group must keep within one frame of its fluid share throughout.
task automatic test_gps_lead();
  int unsigned recips[3][3] = '{'{320, 2560, 2560}, '{384, 768, 0}, '{320, 2560, 2560}};
  int unsigned lows[3] = '{1500, 1500, 64};
  served_delay_min = 9;
  served_delay_max = 12;
  max_frame = 1500;
  sched_enable <= 1'b0;
  for (int p = 0; p < 3; p++) begin
    lead_ns[0][p] = 65535;
    lead_ns[1][p] = 65535;
    for (int i = 0; i < 3; i++) begin
      if (recips[p][i] != 0) begin
        setup_group(p * GPP + i, recips[p][i], 1'b1, lows[p], max_frame, 1'b0);
        fill_group(p * GPP + i, 3);
      end
    end
  end
  wait_cycles(40);
  sched_enable <= 1'b1;
  wait_cycles(run_cycles);
  for (int p = 0; p < 3; p++) begin
    for (int i = 0; i < 3; i++) begin
      int unsigned g;
      g = p * GPP + i;
      if (recips[p][i] == 0) continue;
      $display(
          "MEASURE gps_lead port %0d group %0d recip %0d bytes %0d ahead_of_fluid %0.0f behind_fluid %0.0f ahead_less_rounding %0.1f behind_less_rounding %0.1f",
          p, g, recip[0][g], served_bytes[g], max_lead_dev[g], max_lag_dev[g], max_lead_excess[g],
          max_lag_excess[g]);
      if (max_lead_excess[g] > real'(max_frame) || max_lag_excess[g] > real'(max_frame))
        fail($sformatf(
             "group %0d strays more than one frame and its stamp rounding from its fluid share", g
             ));
    end
    if (port_decisions[p] < 50)
      fail($sformatf("port %0d made only %0d decisions", p, port_decisions[p]));
  end
endtask

// Four ports at 25 Gb/s, each with a heavy group and two light ones, 64-byte
// frames and the record returned as in the head-choice loop of the top level.
// Every port must keep its wire rate while each group stays within one frame
// of its fluid share, with a short and a long lead window, and then with the
// heavy group at nearly the whole port.
task automatic test_group_rate();
  int unsigned recips[2][3] = '{'{320, 2560, 2560}, '{258, 66048, 66048}};
  int unsigned base;
  int unsigned leads[2] = '{32, 2000};
  int unsigned delay = 8;
  real limit = 11.5;
  void'($value$plusargs("loop_delay=%d", delay));
  loop_from_serve = 1'b1;
  served_delay_min = delay;
  served_delay_max = delay;
  max_frame = 64;
  base = 0;
  for (int k = 0; k < 2; k++) begin
    for (int n = 0; n < 2; n++) begin
      longint unsigned counted[4];
      longint unsigned first;
      real worst;
      for (int p = 0; p < 4; p++) begin
        for (int i = 0; i < 3; i++) refill[p*GPP+base+i] = 1'b0;
      end
      for (int p = 0; p < 4; p++) wait_port_idle(p, 20000);
      base = 3 * (2 * k + n);
      sched_enable <= 1'b0;
      for (int p = 0; p < 4; p++) begin
        lead_ns[0][p] = leads[n];
        lead_ns[1][p] = leads[n];
        for (int i = 0; i < 3; i++) begin
          int unsigned g;
          g = p * GPP + base + i;
          served_bytes[g] = 0;
          max_lead_dev[g] = 0.0;
          max_lag_dev[g] = 0.0;
          max_lead_excess[g] = 0.0;
          max_lag_excess[g] = 0.0;
          start_rounding[g] = 0.0;
          setup_group(g, recips[k][i], 1'b1, 64, 64, 1'b0);
        end
        port_bytes[p] = 0;
      end
      for (int p = 0; p < 4; p++) begin
        for (int i = 0; i < 3; i++) fill_group(p * GPP + base + i, 3);
      end
      wait_cycles(40);
      sched_enable <= 1'b1;
      wait_cycles(300);
      for (int p = 0; p < 4; p++) counted[p] = port_decisions[p];
      first = cyc;
      wait_cycles(4000);
      worst = 0.0;
      for (int p = 0; p < 4; p++) begin
        real spacing;
        spacing = real'(cyc - first) / real'(port_decisions[p] - counted[p]);
        if (spacing > worst) worst = spacing;
        $display("MEASURE group_rate recip %0d lead_ns %0d port %0d cycles_per_decision %0.2f",
                 recips[k][0], leads[n], p, spacing);
        for (int i = 0; i < 3; i++) begin
          int unsigned g;
          g = p * GPP + base + i;
          $display(
              "MEASURE group_rate recip %0d lead_ns %0d group %0d bytes %0d ahead_less_rounding %0.1f behind_less_rounding %0.1f",
              recips[k][0], leads[n], g, served_bytes[g], max_lead_excess[g], max_lag_excess[g]);
          if (max_lead_excess[g] > real'(max_frame) || max_lag_excess[g] > real'(max_frame))
            fail($sformatf(
                 "group %0d strays more than one frame and its stamp rounding from its fluid share",
                 g));
        end
      end
      if (worst > limit)
        fail($sformatf(
             "a port of unequal groups decided every %0.2f cycles, slower than its wire rate",
             worst));
    end
  end
endtask

// Four ports at 25 Gb/s, each with two groups and 64-byte frames, the record
// returned as in the head-choice loop of the top level and a lead window of
// 32 ns. The groups are two halves, and then a share of about 15/16 beside
// one of 1/16. Each port must be decided at its wire time (84 bytes at
// 0.32 ns), as use case 1 asks, and stay within one frame of the fluid
// shares.
task automatic test_pair_rate();
  int unsigned recips[2][2] = '{'{512, 512}, '{273, 4112}};
  int unsigned base;
  int unsigned delay = 8;
  real limit;
  void'($value$plusargs("loop_delay=%d", delay));
  limit = real'((64 + WIRE_OVERHEAD_BYTES) * rate_byte_ps(RATE_25G)) / real'(CLOCK_PS) * 1.001;
  loop_from_serve = 1'b1;
  served_delay_min = delay;
  served_delay_max = delay;
  max_frame = 64;
  base = 0;
  for (int k = 0; k < 2; k++) begin
    longint unsigned counted[4];
    longint unsigned first;
    real worst;
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < 2; i++) refill[p*GPP+base+i] = 1'b0;
    end
    for (int p = 0; p < 4; p++) wait_port_idle(p, 20000);
    base = 2 * k;
    sched_enable <= 1'b0;
    for (int p = 0; p < 4; p++) begin
      lead_ns[0][p] = 32;
      lead_ns[1][p] = 32;
      for (int i = 0; i < 2; i++) begin
        int unsigned g;
        g = p * GPP + base + i;
        served_bytes[g] = 0;
        max_lead_dev[g] = 0.0;
        max_lag_dev[g] = 0.0;
        max_lead_excess[g] = 0.0;
        max_lag_excess[g] = 0.0;
        start_rounding[g] = 0.0;
        setup_group(g, recips[k][i], 1'b1, 64, 64, 1'b0);
      end
      port_bytes[p] = 0;
    end
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < 2; i++) fill_group(p * GPP + base + i, 3);
    end
    wait_cycles(40);
    sched_enable <= 1'b1;
    wait_cycles(300);
    for (int p = 0; p < 4; p++) counted[p] = port_decisions[p];
    first = cyc;
    wait_cycles(4000);
    worst = 0.0;
    for (int p = 0; p < 4; p++) begin
      real spacing;
      spacing = real'(cyc - first) / real'(port_decisions[p] - counted[p]);
      if (spacing > worst) worst = spacing;
      $display("MEASURE pair_rate recip %0d port %0d cycles_per_decision %0.2f", recips[k][0], p,
               spacing);
      for (int i = 0; i < 2; i++) begin
        int unsigned g;
        g = p * GPP + base + i;
        $display(
            "MEASURE pair_rate recip %0d group %0d bytes %0d ahead_less_rounding %0.1f behind_less_rounding %0.1f",
            recips[k][0], g, served_bytes[g], max_lead_excess[g], max_lag_excess[g]);
        if (max_lead_excess[g] > real'(max_frame) || max_lag_excess[g] > real'(max_frame))
          fail($sformatf(
               "group %0d strays more than one frame and its stamp rounding from its fluid share",
               g));
      end
    end
    if (worst > limit)
      fail($sformatf(
           "a port of two groups of reciprocal %0d and %0d decided every %0.2f cycles, its wire time is %0.2f",
           recips[k][0], recips[k][1], worst, limit));
  end
endtask

task automatic run_test(string name);
  void'($value$plusargs("cycles=%d", run_cycles));
  unique case (name)
    "wf2q":         test_wf2q();
    "rate":         test_rate();
    "dr01":         test_dr01();
    "dr02":         test_dr02();
    "dr07":         test_dr07();
    "dr10":         test_dr10();
    "epoch_carry":  test_epoch_carry();
    "pacing":       test_pacing();
    "lead":         test_lead();
    "xoff_pfc":     test_xoff_pfc();
    "gate":         test_gate();
    "arm":          test_arm();
    "arm_withdraw": test_arm_withdraw();
    "arm_pause":    test_arm_pause();
    "fit_block":    test_fit_block();
    "latency":      test_latency();
    "backpressure": test_backpressure();
    "random":       test_random();
    "tier":         test_tier();
    "tie":          test_tie();
    "rehead":       test_rehead();
    "errors":       test_errors();
    "serve":        test_serve();
    "loop":         test_loop();
    "buffer":       test_buffer();
    "share":        test_share();
    "tod_step":     test_tod_step();
    "stale_vtime":  test_stale_vtime();
    "gps_lead":     test_gps_lead();
    "group_rate":   test_group_rate();
    "pair_rate":    test_pair_rate();
    default:        fail({"unknown test ", name});
  endcase
endtask
