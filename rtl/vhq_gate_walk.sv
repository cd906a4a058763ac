// =============================================================================
// vhq_gate_walk.sv
// Gate list walker, list takeover and port list state
// =============================================================================

module vhq_gate_walk
  import vhq_pkg::*;
  import vhq_gate_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 16,
    localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned SLOTS      = (NUM_PORTS + 1 > 8) ? NUM_PORTS + 1 : 8,
    localparam int unsigned VISIT_W    = $clog2(SLOTS)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          ram_ready,
    input  logic         [     TOD_W-1:0]                 tod_ns,
    input  logic         [ HORIZON_W-1:0]                 horizon_ns,
    input  gate_shadow_t [ NUM_PORTS-1:0]                 shadow,
    input  logic         [ NUM_PORTS-1:0]                 change_request,
    input  logic         [ NUM_PORTS-1:0]                 late_clear,
    // list RAM
    output logic                                          walk_rd_en,
    output logic                                          walk_rd_bank,
    output logic         [PORT_IDX_W-1:0]                 walk_rd_port,
    output logic         [   ENTRY_W-1:0]                 walk_rd_entry,
    input  gate_entry_t                                   walk_rd_data,
    input  logic                                          walk_rd_corrected,
    input  logic                                          walk_rd_uncorrectable,
    output logic                                          spare_slot,
    // windows
    output logic                                          win_valid,
    output logic         [PORT_IDX_W-1:0]                 win_port,
    output win_update_t                                   win_update,
    output logic         [PORT_IDX_W-1:0]                 query_port,
    output logic         [   CLASSES-1:0]                 query_gates,
    input  logic                                          query_stall,
    input  logic         [ NUM_PORTS-1:0][   GTIME_W-1:0] wire_time_q,
    output logic         [ NUM_PORTS-1:0]                 win_hold,
    output logic         [ NUM_PORTS-1:0]                 win_shut,
    output logic         [ NUM_PORTS-1:0]                 win_shift,
    output logic         [ NUM_PORTS-1:0]                 win_clear,
    output logic         [ NUM_PORTS-1:0][   GTIME_W-1:0] win_shift_ns,
    // status
    output list_state_e  [ NUM_PORTS-1:0]                 list_state_q,
    output logic         [ NUM_PORTS-1:0]                 walk_bank_q,
    output logic         [ NUM_PORTS-1:0]                 wire_bank_q,
    output logic         [ NUM_PORTS-1:0]                 change_pending,
    output logic         [ NUM_PORTS-1:0]                 late_q,
    output logic         [ NUM_PORTS-1:0][     TOD_W-1:0] take_time_q,
    output logic         [ NUM_PORTS-1:0][INTERVAL_W-1:0] run_cycle_q,
    output logic         [ NUM_PORTS-1:0][LIST_LEN_W-1:0] run_length_q,
    // errors and interrupts
    output logic                                          walk_err_valid,
    output err_rec_t                                      walk_err_rec,
    output logic                                          walk_irq_switch,
    output logic                                          walk_irq_error
);

  localparam int unsigned HALF_W = TOD_W / 2;
  localparam int unsigned STAMP_HALF_W = GTIME_W / 2;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                  valid;
    logic [PORT_IDX_W-1:0] port;
    list_state_e           state;
    logic                  pending;
    logic [ENTRY_W-1:0]    entry;
    logic [INTERVAL_W-1:0] offset;
    logic [LIST_LEN_W-1:0] length;
    logic [INTERVAL_W-1:0] cycle_time;
    logic                  swap_borrow;
    logic                  take_borrow;
    logic                  passed_borrow;
    logic [HALF_W-1:0]     horizon_hi;
    logic [HALF_W-1:0]     tod_hi;
  } visit_a_t;

  typedef struct packed {
    logic                  valid;
    logic [PORT_IDX_W-1:0] port;
    list_state_e           state;
    logic                  pending;
    logic [ENTRY_W-1:0]    entry;
    logic [INTERVAL_W-1:0] offset;
    logic [INTERVAL_W-1:0] cycle_time;
    logic [CLASSES-1:0]    gates;
    logic [INTERVAL_W:0]   end_raw;
    logic                  last;
    logic                  corrected;
    logic                  uncorrectable;
    logic                  swap_due;
    logic                  take_due;
    logic                  base_passed;
  } visit_b_t;

  typedef struct packed {
    logic                  valid;
    logic [PORT_IDX_W-1:0] port;
    list_state_e           state;
    logic                  pending;
    logic [ENTRY_W-1:0]    entry;
    logic [INTERVAL_W-1:0] offset;
    logic [INTERVAL_W-1:0] end_offset;
    logic                  wrap;
    logic                  empty;
    logic [CLASSES-1:0]    gates;
    logic                  corrected;
    logic                  uncorrectable;
    logic                  swap_due;
    logic                  take_due;
    logic                  base_passed;
    logic [INTERVAL_W-1:0] cycle_time;
    logic [GTIME_W-1:0]    cycle_start_lo;
    logic [HALF_W-1:0]     cycle_end_lo;
    logic [INTERVAL_W-1:0] shadow_cycle;
    logic [HALF_W-1:0]     shadow_base_lo;
    logic                  stall;
  } visit_c_t;

  typedef struct packed {
    logic                  valid;
    logic [PORT_IDX_W-1:0] port;
    list_state_e           state;
    logic                  pending;
    logic [ENTRY_W-1:0]    entry;
    logic [INTERVAL_W-1:0] end_offset;
    logic                  wrap;
    logic                  empty;
    logic [CLASSES-1:0]    gates;
    logic [GTIME_W-1:0]    start_time;
    logic [GTIME_W-1:0]    end_time;
    logic                  stall;
    logic [HALF_W:0]       next_end_keep;
    logic [HALF_W:0]       next_end_swap;
    logic [HALF_W:0]       next_end_take;
    logic                  corrected;
    logic                  uncorrectable;
    logic                  swap_due;
    logic                  take_due;
    logic                  base_passed;
  } visit_d_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic         [     VISIT_W-1:0]                 slot_q;
  logic         [       TOD_W-1:0]                 tod_q;
  logic         [      HALF_W-1:0]                 horizon_lo_q;
  logic                                            horizon_carry_q;
  logic         [      HALF_W-1:0]                 tod_hi_delay_q;
  logic         [       TOD_W-1:0]                 horizon_end_q;
  logic         [       TOD_W-1:0]                 tod_prev_q;
  logic         [             1:0]                 tod_seen_q;
  logic                                            tod_step_q;
  logic         [       TOD_W-1:0]                 step_ns_q;

  // lists moved after a step
  logic         [   NUM_PORTS-1:0]                 port_running;
  logic         [   NUM_PORTS-1:0]                 resync_busy;
  logic         [   NUM_PORTS-1:0]                 resync_done;
  logic         [   NUM_PORTS-1:0]                 resync_move;
  logic         [   NUM_PORTS-1:0]                 resync_clear;
  logic         [   NUM_PORTS-1:0]                 resync_taken;
  logic         [   NUM_PORTS-1:0][     TOD_W-1:0] resync_start;
  logic         [   NUM_PORTS-1:0][     TOD_W-1:0] resync_end;
  logic         [   NUM_PORTS-1:0]                 catch_up_q;
  logic                                            visit_live;

  list_state_e  [   NUM_PORTS-1:0]                 state_q;
  logic         [   NUM_PORTS-1:0]                 pending_q;
  logic         [   NUM_PORTS-1:0]                 take_valid_q;
  logic         [   NUM_PORTS-1:0][   ENTRY_W-1:0] entry_q;
  logic         [   NUM_PORTS-1:0][INTERVAL_W-1:0] offset_q;
  logic         [   NUM_PORTS-1:0][     TOD_W-1:0] cycle_start_q;
  logic         [   NUM_PORTS-1:0][     TOD_W-1:0] cycle_end_q;

  visit_a_t                                        visit_a_q;
  visit_b_t                                        visit_b_q;
  visit_c_t                                        visit_c_q;
  visit_d_t                                        visit_d_q;
  logic         [   NUM_PORTS-1:0]                 visit_d_port_q;

  logic                                            visit_now;
  logic         [  PORT_IDX_W-1:0]                 visit_port;
  logic         [        HALF_W:0]                 swap_lo;
  logic         [        HALF_W:0]                 take_lo;
  logic         [        HALF_W:0]                 passed_lo;
  logic         [        HALF_W:0]                 swap_hi;
  logic         [        HALF_W:0]                 take_hi;
  logic         [        HALF_W:0]                 passed_hi;
  logic         [    INTERVAL_W:0]                 end_limit;
  logic                                            end_clipped;

  // decision stage
  gate_shadow_t                                    decide_shadow;
  logic                                            decide_beyond;
  logic                                            decide_late;
  logic         [     GTIME_W-1:0]                 decide_wire_time;
  logic         [             4:0][   GTIME_W-1:0] sum_d_a;
  logic         [             4:0][   GTIME_W-1:0] sum_d_b;
  logic         [             4:0][     GTIME_W:0] sum_d;
  logic                                            late_lo_borrow;
  (* keep *)
  logic         [STAMP_HALF_W-1:0]                 late_hi;
  (* keep *)
  logic         [STAMP_HALF_W-1:0]                 late_hi_borrow;
  logic                                            decide_halt;
  logic                                            decide_take;
  logic                                            decide_refuse;
  logic                                            decide_entry;
  logic                                            decide_advance;
  logic                                            decide_swap;
  logic         [        HALF_W:0]                 decide_end_lo;
  logic         [      HALF_W-1:0]                 end_hi_base;
  logic                                            end_hi_valid_q;
  logic         [  PORT_IDX_W-1:0]                 end_hi_port_q;
  logic         [      HALF_W-1:0]                 end_hi_base_q;
  logic                                            end_hi_carry_q;

  // requests, takeovers and errors
  logic         [   NUM_PORTS-1:0]                 request_ok;
  logic         [   NUM_PORTS-1:0]                 request_bad;
  logic         [   NUM_PORTS-1:0]                 wire_take;
  logic                                            refuse_hold_q;
  logic         [  PORT_IDX_W-1:0]                 refuse_port_q;
  logic                                            refuse_port_valid;
  logic         [  PORT_IDX_W-1:0]                 refuse_port;
  logic                                            decide_err_valid;
  logic                                            hold_emit;
  err_rec_t                                        decide_err_rec;

  // ---------------------------------------------------------------------------
  // Time of day and horizon
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_q           <= '0;
      horizon_lo_q    <= '0;
      horizon_carry_q <= 1'b0;
      tod_hi_delay_q  <= '0;
      horizon_end_q   <= '0;
      tod_prev_q      <= '0;
      tod_seen_q      <= '0;
      tod_step_q      <= 1'b0;
      step_ns_q       <= '0;
    end else begin
      tod_q                           <= tod_ns;
      {horizon_carry_q, horizon_lo_q} <= {1'b0, tod_q[HALF_W-1:0]} + (HALF_W + 1)'(horizon_ns);
      tod_hi_delay_q                  <= tod_q[TOD_W-1:HALF_W];
      horizon_end_q                   <= {tod_hi_delay_q + HALF_W'(horizon_carry_q), horizon_lo_q};
      tod_prev_q                      <= tod_q;
      tod_seen_q                      <= {tod_seen_q[0], 1'b1};
      tod_step_q                      <= tod_seen_q[1] && (|((tod_q - tod_prev_q) >> STEP_NS_LOG));
      step_ns_q                       <= tod_q - tod_prev_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Lists after a step of the time of day
  // ---------------------------------------------------------------------------
  // Every running list is moved by its own unit to the cycle of its grid
  // that holds the new time, and its windows move with it. The port's gates
  // are held closed until then, and its visits stay void until the visits
  // issued before the move have left the pipeline.

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_resync
    assign port_running[port] = (state_q[port] == LIST_RUN);

    vhq_gate_resync u_resync (
        .clk            (clk),
        .rst_n          (rst_n),
        .tod_step       (tod_step_q),
        .step_ns        (step_ns_q),
        .tod_q          (tod_q),
        .port_running   (port_running[port]),
        .cycle_start_q  (cycle_start_q[port]),
        .cycle_end_q    (cycle_end_q[port]),
        .run_cycle_q    (run_cycle_q[port]),
        .take_valid_q   (take_valid_q[port]),
        .take_time_q    (take_time_q[port]),
        .resync_busy    (resync_busy[port]),
        .resync_hold    (win_hold[port]),
        .resync_shut    (win_shut[port]),
        .resync_done    (resync_done[port]),
        .resync_move    (resync_move[port]),
        .resync_clear   (resync_clear[port]),
        .resync_taken   (resync_taken[port]),
        .resync_start   (resync_start[port]),
        .resync_end     (resync_end[port]),
        .resync_shift_ns(win_shift_ns[port])
    );

    assign win_shift[port] = resync_done[port] && resync_move[port] && !resync_clear[port];
    assign win_clear[port] = resync_done[port] && resync_clear[port];
  end

  // ---------------------------------------------------------------------------
  // Visit slots
  // ---------------------------------------------------------------------------

  // Port p is visited in slot p. The last slot is never a port's, so an
  // indirect read always finds the RAM free within one round.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (slot_q == VISIT_W'(SLOTS - 1)) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  assign visit_now = ram_ready && (slot_q < VISIT_W'(NUM_PORTS));
  assign visit_port = PORT_IDX_W'(slot_q);
  assign spare_slot = ram_ready && !(visit_now && (state_q[visit_port] == LIST_RUN));
  assign walk_rd_en = visit_now && (state_q[visit_port] == LIST_RUN);
  assign walk_rd_bank = walk_bank_q[visit_port];
  assign walk_rd_port = visit_port;
  assign walk_rd_entry = entry_q[visit_port];

  // ---------------------------------------------------------------------------
  // Stage A: low halves of the base-time compares
  // ---------------------------------------------------------------------------

  assign swap_lo = {1'b0, cycle_end_q[visit_port][HALF_W-1:0]} -
      {1'b0, shadow[visit_port].base_time[HALF_W-1:0]};
  assign take_lo = {1'b0, horizon_end_q[HALF_W-1:0]} -
      {1'b0, shadow[visit_port].base_time[HALF_W-1:0]};
  assign passed_lo = {1'b0, shadow[visit_port].base_time[HALF_W-1:0]} - {1'b0, tod_q[HALF_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_a_q <= '0;
    end else begin
      visit_a_q.valid <= visit_now;
      if (visit_now) begin
        visit_a_q.port          <= visit_port;
        visit_a_q.state         <= state_q[visit_port];
        visit_a_q.pending       <= pending_q[visit_port];
        visit_a_q.entry         <= entry_q[visit_port];
        visit_a_q.offset        <= offset_q[visit_port];
        visit_a_q.length        <= run_length_q[visit_port];
        visit_a_q.cycle_time    <= run_cycle_q[visit_port];
        visit_a_q.swap_borrow   <= swap_lo[HALF_W];
        visit_a_q.take_borrow   <= take_lo[HALF_W];
        visit_a_q.passed_borrow <= passed_lo[HALF_W];
        visit_a_q.horizon_hi    <= horizon_end_q[TOD_W-1:HALF_W];
        visit_a_q.tod_hi        <= tod_q[TOD_W-1:HALF_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: entry read, high halves, raw entry end
  // ---------------------------------------------------------------------------

  // The base time is stable while a change is pending, because the port row
  // cannot be written then, so the halves of one compare always match.
  assign swap_hi = {1'b0, cycle_end_q[visit_a_q.port][TOD_W-1:HALF_W]} -
      {1'b0, shadow[visit_a_q.port].base_time[TOD_W-1:HALF_W]} - (HALF_W + 1)'(visit_a_q.swap_borrow);
  assign take_hi = {1'b0, visit_a_q.horizon_hi} -
      {1'b0, shadow[visit_a_q.port].base_time[TOD_W-1:HALF_W]} - (HALF_W + 1)'(visit_a_q.take_borrow);
  assign passed_hi = {1'b0, shadow[visit_a_q.port].base_time[TOD_W-1:HALF_W]} -
      {1'b0, visit_a_q.tod_hi} - (HALF_W + 1)'(visit_a_q.passed_borrow);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_b_q <= '0;
    end else begin
      visit_b_q.valid <= visit_a_q.valid;
      if (visit_a_q.valid) begin
        visit_b_q.port          <= visit_a_q.port;
        visit_b_q.state         <= visit_a_q.state;
        visit_b_q.pending       <= visit_a_q.pending;
        visit_b_q.entry         <= visit_a_q.entry;
        visit_b_q.offset        <= visit_a_q.offset;
        visit_b_q.cycle_time    <= visit_a_q.cycle_time;
        visit_b_q.gates         <= walk_rd_data.gates;
        visit_b_q.end_raw       <= {1'b0, visit_a_q.offset} + {1'b0, walk_rd_data.interval};
        visit_b_q.last          <= (LIST_LEN_W'(visit_a_q.entry) + 1'b1) >= visit_a_q.length;
        visit_b_q.corrected     <= walk_rd_corrected && (visit_a_q.state == LIST_RUN);
        visit_b_q.uncorrectable <= walk_rd_uncorrectable && (visit_a_q.state == LIST_RUN);
        visit_b_q.swap_due      <= !swap_hi[HALF_W];
        visit_b_q.take_due      <= !take_hi[HALF_W];
        visit_b_q.base_passed   <= passed_hi[HALF_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: entry end, clipped to the cycle, slot check
  // ---------------------------------------------------------------------------

  // A port's slots are filled only by its own visit, which lies a round
  // apart, and can only be freed before the decision. A check that passes
  // here therefore still passes there, and a slot freed in between is used
  // at the next visit.
  assign query_port  = visit_b_q.port;
  assign query_gates = visit_b_q.gates;

  // The last entry runs to the end of the cycle, and an entry that crosses
  // the end is cut there.
  assign end_limit   = {1'b0, visit_b_q.cycle_time};
  assign end_clipped = visit_b_q.last || (visit_b_q.end_raw >= end_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_c_q <= '0;
    end else begin
      visit_c_q.valid <= visit_b_q.valid;
      if (visit_b_q.valid) begin
        visit_c_q.port <= visit_b_q.port;
        visit_c_q.state <= visit_b_q.state;
        visit_c_q.pending <= visit_b_q.pending;
        visit_c_q.entry <= visit_b_q.entry;
        visit_c_q.offset <= visit_b_q.offset;
        visit_c_q.end_offset    <= end_clipped ? visit_b_q.cycle_time :
            visit_b_q.end_raw[INTERVAL_W-1:0];
        visit_c_q.wrap <= end_clipped;
        visit_c_q.empty <= !end_clipped && (visit_b_q.end_raw[INTERVAL_W-1:0] == visit_b_q.offset);
        visit_c_q.gates <= visit_b_q.gates;
        visit_c_q.corrected <= visit_b_q.corrected;
        visit_c_q.uncorrectable <= visit_b_q.uncorrectable;
        visit_c_q.swap_due <= visit_b_q.swap_due;
        visit_c_q.take_due <= visit_b_q.take_due;
        visit_c_q.base_passed <= visit_b_q.base_passed;
        visit_c_q.cycle_time <= visit_b_q.cycle_time;
        visit_c_q.cycle_start_lo <= cycle_start_q[visit_b_q.port][GTIME_W-1:0];
        visit_c_q.cycle_end_lo <= cycle_end_q[visit_b_q.port][HALF_W-1:0];
        visit_c_q.shadow_cycle <= shadow[visit_b_q.port].cycle_time;
        visit_c_q.shadow_base_lo <= shadow[visit_b_q.port].base_time[HALF_W-1:0];
        visit_c_q.stall <= query_stall;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage D: entry times at the wire, next cycle ends
  // ---------------------------------------------------------------------------

  // Stage D sums, each split into halves with the high half kept and summed
  // with and without the low carry, so no 32-bit carry chain is left here
  assign sum_d_a[0] = visit_c_q.cycle_start_lo;
  assign sum_d_b[0] = visit_c_q.offset;
  assign sum_d_a[1] = visit_c_q.cycle_start_lo;
  assign sum_d_b[1] = visit_c_q.end_offset;
  assign sum_d_a[2] = visit_c_q.cycle_end_lo;
  assign sum_d_b[2] = visit_c_q.cycle_time;
  assign sum_d_a[3] = visit_c_q.cycle_end_lo;
  assign sum_d_b[3] = visit_c_q.shadow_cycle;
  assign sum_d_a[4] = visit_c_q.shadow_base_lo;
  assign sum_d_b[4] = visit_c_q.shadow_cycle;

  for (genvar sum = 0; sum < 5; sum++) begin : g_sum_d
    logic [STAMP_HALF_W:0] low;
    (* keep *)
    logic [STAMP_HALF_W:0] high;
    (* keep *)
    logic [STAMP_HALF_W:0] high_carry;

    assign low = {1'b0, sum_d_a[sum][STAMP_HALF_W-1:0]} + {1'b0, sum_d_b[sum][STAMP_HALF_W-1:0]};
    assign high = {1'b0, sum_d_a[sum][GTIME_W-1:STAMP_HALF_W]} +
        {1'b0, sum_d_b[sum][GTIME_W-1:STAMP_HALF_W]};
    assign high_carry = {1'b0, sum_d_a[sum][GTIME_W-1:STAMP_HALF_W]} +
        {1'b0, sum_d_b[sum][GTIME_W-1:STAMP_HALF_W]} + 1'b1;
    assign sum_d[sum] = {low[STAMP_HALF_W] ? high_carry : high, low[STAMP_HALF_W-1:0]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_d_q      <= '0;
      visit_d_port_q <= '0;
    end else begin
      visit_d_q.valid <= visit_c_q.valid;
      if (visit_c_q.valid) begin
        visit_d_port_q <= NUM_PORTS'(1) << visit_c_q.port;
        visit_d_q.port <= visit_c_q.port;
        visit_d_q.state <= visit_c_q.state;
        visit_d_q.pending <= visit_c_q.pending;
        visit_d_q.entry <= visit_c_q.entry;
        visit_d_q.end_offset <= visit_c_q.end_offset;
        visit_d_q.wrap <= visit_c_q.wrap;
        visit_d_q.empty <= visit_c_q.empty;
        visit_d_q.gates <= visit_c_q.gates;
        visit_d_q.start_time <= sum_d[0][GTIME_W-1:0];
        visit_d_q.end_time <= sum_d[1][GTIME_W-1:0];
        visit_d_q.stall <= visit_c_q.stall;
        visit_d_q.next_end_keep <= sum_d[2];
        visit_d_q.next_end_swap <= sum_d[3];
        visit_d_q.next_end_take <= sum_d[4];
        visit_d_q.corrected <= visit_c_q.corrected;
        visit_d_q.uncorrectable <= visit_c_q.uncorrectable;
        visit_d_q.swap_due <= visit_c_q.swap_due;
        visit_d_q.take_due <= visit_c_q.take_due;
        visit_d_q.base_passed <= visit_c_q.base_passed;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage E: decision
  // ---------------------------------------------------------------------------

  assign decide_shadow = shadow[visit_d_q.port];
  assign decide_beyond = stamp_before(horizon_end_q[GTIME_W-1:0], visit_d_q.start_time);

  // The late check takes the wire time by a one-hot port register, and splits
  // the wrapped compare into halves with both high differences kept, so the
  // port select and one 32-bit borrow chain do not sit in front of the error
  // record.
  always_comb begin
    decide_wire_time = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      decide_wire_time |= {GTIME_W{visit_d_port_q[port]}} & wire_time_q[port];
    end
  end

  assign late_lo_borrow = decide_wire_time[STAMP_HALF_W-1:0] < visit_d_q.end_time[STAMP_HALF_W-1:0];
  assign late_hi = decide_wire_time[GTIME_W-1:STAMP_HALF_W] -
      visit_d_q.end_time[GTIME_W-1:STAMP_HALF_W];
  assign late_hi_borrow = decide_wire_time[GTIME_W-1:STAMP_HALF_W] -
      visit_d_q.end_time[GTIME_W-1:STAMP_HALF_W] - 1'b1;
  assign decide_late = late_lo_borrow ? !late_hi_borrow[STAMP_HALF_W-1] : !late_hi[STAMP_HALF_W-1];

  assign visit_live = visit_d_q.valid && !tod_step_q && !resync_busy[visit_d_q.port];

  always_comb begin
    decide_halt    = 1'b0;
    decide_take    = 1'b0;
    decide_refuse  = 1'b0;
    decide_entry   = 1'b0;
    decide_advance = 1'b0;
    decide_swap    = 1'b0;
    win_update     = '0;

    if (visit_live) begin
      unique case (visit_d_q.state)
        LIST_RUN: begin
          if (visit_d_q.uncorrectable) begin
            decide_halt    = 1'b1;
            win_update.cmd = WIN_CLEAR;
          end else if (!decide_beyond) begin
            decide_entry = !visit_d_q.empty;
            decide_swap = visit_d_q.wrap && visit_d_q.pending && visit_d_q.swap_due &&
                !visit_d_q.stall;
            win_update.cmd = (visit_d_q.empty || visit_d_q.stall) ? WIN_NONE : WIN_ENTRY;
            win_update.start_time = visit_d_q.start_time;
            win_update.end_time = visit_d_q.end_time;
            win_update.gates = visit_d_q.gates;
            decide_advance = !visit_d_q.stall;
          end
        end
        default: begin
          if (visit_d_q.pending && visit_d_q.base_passed) begin
            decide_refuse = 1'b1;
          end else if (visit_d_q.pending && visit_d_q.take_due) begin
            decide_take           = 1'b1;
            win_update.cmd        = WIN_START;
            win_update.start_time = tod_q[GTIME_W-1:0];
            win_update.end_time   = decide_shadow.base_time[GTIME_W-1:0];
            win_update.gates      = (visit_d_q.state == LIST_FREE) ? '1 : '0;
          end
        end
      endcase
    end
  end

  assign win_valid = visit_d_q.valid;
  assign win_port  = visit_d_q.port;

  // Cycle end of the next cycle, low half now and high half in the next stage
  always_comb begin
    if (decide_take) begin
      decide_end_lo = visit_d_q.next_end_take;
      end_hi_base   = decide_shadow.base_time[TOD_W-1:HALF_W];
    end else begin
      decide_end_lo = decide_swap ? visit_d_q.next_end_swap : visit_d_q.next_end_keep;
      end_hi_base   = cycle_end_q[visit_d_q.port][TOD_W-1:HALF_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_hi_valid_q <= 1'b0;
      end_hi_port_q  <= '0;
      end_hi_base_q  <= '0;
      end_hi_carry_q <= 1'b0;
    end else begin
      end_hi_valid_q <= decide_take || (decide_advance && visit_d_q.wrap);
      end_hi_port_q  <= visit_d_q.port;
      end_hi_base_q  <= end_hi_base;
      end_hi_carry_q <= decide_end_lo[HALF_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Change requests and takeover at the wire
  // ---------------------------------------------------------------------------

  // A request is taken only for a port with no change under way and a usable
  // shadow row. Any other request is ignored, and a bad row is also reported.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_request
    logic shadow_ok;

    assign shadow_ok = (shadow[port].length != '0) &&
        (shadow[port].length <= LIST_LEN_W'(GATE_ENTRIES)) && (shadow[port].cycle_time != '0);
    assign request_ok[port] = change_request[port] && !change_pending[port] && shadow_ok;
    assign request_bad[port] = change_request[port] && !change_pending[port] && !shadow_ok;
    assign wire_take[port] = take_valid_q[port] && (stamp_not_after(
        take_time_q[port][GTIME_W-1:0], wire_time_q[port]
    ) || (resync_done[port] && resync_taken[port]));
    assign change_pending[port] = pending_q[port] || take_valid_q[port];
  end

  // ---------------------------------------------------------------------------
  // Port list state
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic here;
    logic moved;

    assign here  = visit_live && (visit_d_q.port == PORT_IDX_W'(port));
    assign moved = resync_done[port] && resync_move[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[port]       <= LIST_FREE;
        pending_q[port]     <= 1'b0;
        take_valid_q[port]  <= 1'b0;
        take_time_q[port]   <= '0;
        walk_bank_q[port]   <= 1'b0;
        wire_bank_q[port]   <= 1'b0;
        run_cycle_q[port]   <= '0;
        run_length_q[port]  <= '0;
        entry_q[port]       <= '0;
        offset_q[port]      <= '0;
        cycle_start_q[port] <= '0;
        cycle_end_q[port]   <= '0;
        late_q[port]        <= 1'b0;
        catch_up_q[port]    <= 1'b0;
      end else begin
        if (request_ok[port]) begin
          pending_q[port] <= 1'b1;
        end else if (here && (decide_take || decide_refuse || decide_swap)) begin
          pending_q[port] <= 1'b0;
        end

        if (here && (decide_take || decide_swap)) begin
          take_valid_q[port] <= 1'b1;
        end else if (wire_take[port]) begin
          take_valid_q[port] <= 1'b0;
        end

        if (wire_take[port]) begin
          wire_bank_q[port] <= walk_bank_q[port];
        end

        if (moved) begin
          cycle_start_q[port] <= resync_start[port];
          cycle_end_q[port]   <= resync_end[port];
        end else if (here && decide_halt) begin
          state_q[port] <= LIST_HALT;
        end else if (here && decide_take) begin
          state_q[port]                 <= LIST_RUN;
          walk_bank_q[port]             <= !wire_bank_q[port];
          run_cycle_q[port]             <= decide_shadow.cycle_time;
          run_length_q[port]            <= decide_shadow.length;
          take_time_q[port]             <= decide_shadow.base_time;
          entry_q[port]                 <= '0;
          offset_q[port]                <= '0;
          cycle_start_q[port]           <= decide_shadow.base_time;
          cycle_end_q[port][HALF_W-1:0] <= decide_end_lo[HALF_W-1:0];
        end else if (here && decide_advance) begin
          if (visit_d_q.wrap) begin
            entry_q[port]                 <= '0;
            offset_q[port]                <= '0;
            cycle_start_q[port]           <= cycle_end_q[port];
            cycle_end_q[port][HALF_W-1:0] <= decide_end_lo[HALF_W-1:0];
            if (decide_swap) begin
              walk_bank_q[port]  <= !wire_bank_q[port];
              run_cycle_q[port]  <= decide_shadow.cycle_time;
              run_length_q[port] <= decide_shadow.length;
              take_time_q[port]  <= cycle_end_q[port];
            end
          end else begin
            entry_q[port]  <= visit_d_q.entry + 1'b1;
            offset_q[port] <= visit_d_q.end_offset;
          end
        end

        if (end_hi_valid_q && (end_hi_port_q == PORT_IDX_W'(port)) && !moved) begin
          cycle_end_q[port][TOD_W-1:HALF_W] <= end_hi_base_q + HALF_W'(end_hi_carry_q);
        end

        if (here && decide_entry && decide_advance && decide_late && !catch_up_q[port]) begin
          late_q[port] <= 1'b1;
        end else if (late_clear[port]) begin
          late_q[port] <= 1'b0;
        end

        if (resync_done[port]) begin
          catch_up_q[port] <= 1'b1;
        end else if (here && decide_entry && decide_advance && !decide_late) begin
          catch_up_q[port] <= 1'b0;
        end
      end
    end
  end

  assign list_state_q = state_q;

  // ---------------------------------------------------------------------------
  // Error records and interrupts
  // ---------------------------------------------------------------------------

  always_comb begin
    refuse_port_valid = 1'b0;
    refuse_port       = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (request_bad[port]) begin
        refuse_port_valid = 1'b1;
        refuse_port       = PORT_IDX_W'(port);
      end
    end
  end

  always_comb begin
    decide_err_valid      = visit_d_q.valid;
    decide_err_rec        = '0;
    decide_err_rec.source = SRC_GATE;
    decide_err_rec.ram    = GATE_RAM_LIST;
    decide_err_rec.index  = QUEUE_W'({PORT_W'(visit_d_q.port), visit_d_q.entry});
    if (decide_halt) begin
      decide_err_rec.cause = ERR_GATE_LIST;
    end else if (decide_refuse) begin
      decide_err_rec.cause = ERR_GATE_LIST;
      decide_err_rec.ram   = GATE_RAM_PORT;
      decide_err_rec.index = QUEUE_W'({PORT_W'(visit_d_q.port), ENTRY_W'(0)});
    end else if (decide_entry && decide_advance && decide_late && !late_q[visit_d_q.port] &&
                 !catch_up_q[visit_d_q.port]) begin
      decide_err_rec.cause = ERR_GATE_LATE;
    end else if (visit_d_q.corrected) begin
      decide_err_rec.cause = ERR_RAM_CORRECTED;
    end else begin
      decide_err_valid = 1'b0;
    end

    hold_emit = refuse_hold_q && !decide_err_valid;
    if (hold_emit) begin
      decide_err_valid     = 1'b1;
      decide_err_rec.cause = ERR_GATE_LIST;
      decide_err_rec.ram   = GATE_RAM_PORT;
      decide_err_rec.index = QUEUE_W'({PORT_W'(refuse_port_q), ENTRY_W'(0)});
    end
  end

  // A bad request waits here while the walker reports, and a second one
  // arriving meanwhile is not reported.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_hold_q <= 1'b0;
      refuse_port_q <= '0;
    end else if (!refuse_hold_q && refuse_port_valid) begin
      refuse_hold_q <= 1'b1;
      refuse_port_q <= refuse_port;
    end else if (hold_emit) begin
      refuse_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_err_valid  <= 1'b0;
      walk_err_rec    <= '0;
      walk_irq_switch <= 1'b0;
      walk_irq_error  <= 1'b0;
    end else begin
      walk_err_valid  <= decide_err_valid;
      walk_err_rec    <= decide_err_rec;
      walk_irq_switch <= |wire_take;
      walk_irq_error  <= decide_err_valid && (decide_err_rec.cause != ERR_RAM_CORRECTED);
    end
  end

endmodule
