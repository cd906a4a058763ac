// =============================================================================
// tb_top_tests_loop_empty.svh
// Lone groups whose every decision empties its child
// =============================================================================

task automatic run_test_loop_empty(input string name, output bit found);
  found = 1'b1;
  case (name)
    "loop_empty_dwrr": test_loop_empty_dwrr();
    default:           found = 1'b0;
  endcase
endtask

// -----------------------------------------------------------------------------
// DWRR group, one frame per child
// -----------------------------------------------------------------------------

// The DWRR form of vheap_one_returns: 48 subscribers of one DWRR group alone
// on port 0 at 25 Gb/s hold one 64-byte frame each, so every decision
// empties its subscriber, and each gets its next frame 0 to 16 cycles after
// its command.
localparam int LOOP_EMPTY_SUBS = 48;
localparam int LOOP_EMPTY_FRAMES = 2400;
localparam int LOOP_EMPTY_DELAY_MAX = 16;
localparam int LOOP_EMPTY_QUANTUM = 300;

task automatic test_loop_empty_dwrr();
  int            subs   [$];
  int            stored;
  int            seen;
  vheap_return_t returns[$];
  start_block();
  cfg_equal_profile(0);
  cfg_ports('{0}, RATE_25G, LOOP_WF_LEAD_NS);
  cfg_group(0, 256);
  cfg_sub_range(0, LOOP_EMPTY_SUBS, 0, LOOP_EMPTY_QUANTUM);
  commit();
  keep_decisions = 1'b1;
  ref_model.dwrr_check_en = 1'b1;
  ref_model.max_len = 64;
  fast_responses();

  for (int s = 0; s < LOOP_EMPTY_SUBS; s++) subs.push_back(s);
  load_frames(subs, 8'(1 << VHEAP_CLASS), 1, VHEAP_LENGTH, VHEAP_LENGTH);
  stored = LOOP_EMPTY_SUBS;
  while (u_qm.waiting() != 0) @(posedge clk);
  sched_enable(1'b1);

  // returns after each command
  seen = 0;
  while (stored < LOOP_EMPTY_FRAMES) begin
    @(posedge clk);
    for (; seen < decisions.size(); seen++) begin
      vheap_return_t r;
      r.due   = decisions[seen].cycle + longint'($urandom_range(LOOP_EMPTY_DELAY_MAX, 0));
      r.queue = decisions[seen].queue;
      returns.push_back(r);
    end
    vheap_store_due(returns, stored, LOOP_EMPTY_FRAMES);
  end

  while (u_qm.waiting() != 0) @(posedge clk);
  wait_drain(longint'(LOOP_EMPTY_FRAMES) * 40 + 20000);
  loop_wf_measure();
endtask
