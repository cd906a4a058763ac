// =============================================================================
// vhq_slot_mon.sv
// Causes of empty decision-lane slots
// =============================================================================

module vhq_slot_mon
  import vhq_pkg::*;
  import vhq_port_pkg::*;
#(
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         lane_event,
    // queue table decision input
    input logic                                         qtab_issue,
    input logic                                         qtab_hold_valid,
    input logic                                         qtab_limit_ok,
    input logic                                         qtab_alloc_ready,
    input logic                                         qtab_deq_full,
    input logic                                         qtab_credit_empty,
    // port stage
    input logic                                         sched_enable,
    input logic                                         decide_fire,
    input logic                                         decide_valid,
    input logic                                         serve_valid,
    input logic                                         serve_ready,
    input logic         [                NUM_PORTS-1:0] port_xoff,
    input logic         [                NUM_PORTS-1:0] cand_ready,
    input logic         [                NUM_PORTS-1:0] port_open,
    input group_state_t [NUM_PORTS*GROUPS_PER_PORT-1:0] group_state,
    input logic         [NUM_PORTS*GROUPS_PER_PORT-1:0] group_update_pending,
    input logic         [NUM_PORTS*GROUPS_PER_PORT-1:0] group_settled,
    input logic         [NUM_PORTS*GROUPS_PER_PORT-1:0] group_blocked,
    input logic         [NUM_PORTS*GROUPS_PER_PORT-1:0] group_selectable,
    input logic                                         head_valid,
    input logic                                         head_ready,
    // class selector intake of served records
    input logic                                         csel_event_valid,
    input logic                                         csel_event_ready,
    input logic                                         csel_event_activate,
    input logic                                         csel_event_busy,
    input logic                                         csel_credit_free,
    input logic                                         csel_reselect_grant,
    input logic                                         dwrr_head_valid,
    input logic                                         dwrr_head_ready
);

  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT;
  localparam int unsigned HISTORY = 4;
  localparam int unsigned WARM_ISSUES = 256;

  typedef enum logic [3:0] {
    PORT_IDLE,
    PORT_READY,
    PORT_XOFF,
    PORT_PACED,
    PORT_LOCKED,
    PORT_SETTLING,
    PORT_BLOCKED,
    PORT_RESELECT,
    PORT_STALE
  } port_code_e;

  typedef enum int {
    SLOT_QUEUE_LIMIT,
    SLOT_TRACKER_FULL,
    SLOT_DEQ_FULL,
    SLOT_EVENT_FULL,
    SLOT_HOLD_OTHER,
    SLOT_DISABLED,
    SLOT_OUTPUT_BUSY,
    SLOT_NO_PORT,
    SLOT_PHASE,
    SLOT_SERVE_WAIT,
    SLOT_CAUSES
  } slot_cause_e;

  function automatic string cause_name(input slot_cause_e cause);
    unique case (cause)
      SLOT_QUEUE_LIMIT:  return "queue at four in flight";
      SLOT_TRACKER_FULL: return "tracker full";
      SLOT_DEQ_FULL:     return "dequeue output full";
      SLOT_EVENT_FULL:   return "class selector event credit empty";
      SLOT_HOLD_OTHER:   return "decision held in queue table";
      SLOT_DISABLED:     return "scheduling disabled";
      SLOT_OUTPUT_BUSY:  return "port output register full";
      SLOT_NO_PORT:      return "no ready port";
      SLOT_PHASE:        return "decision fired but not taken";
      SLOT_SERVE_WAIT:   return "decision waits for the class selector";
      default:           return "?";
    endcase
  endfunction

  function automatic byte code_char(input port_code_e code);
    unique case (code)
      PORT_IDLE:     return "-";
      PORT_READY:    return "R";
      PORT_XOFF:     return "X";
      PORT_PACED:    return "P";
      PORT_LOCKED:   return "L";
      PORT_SETTLING: return "S";
      PORT_BLOCKED:  return "B";
      PORT_RESELECT: return "r";
      default:       return "t";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Port state per cycle
  // ---------------------------------------------------------------------------

  port_code_e [NUM_PORTS-1:0] port_code;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int backlogged;
      int free;
      int settling;
      int blocked;
      int reselect;
      int selectable;
      backlogged = 0;
      free = 0;
      settling = 0;
      blocked = 0;
      reselect = 0;
      selectable = 0;
      for (int i = 0; i < GROUPS_PER_PORT; i++) begin
        int g;
        g = p * GROUPS_PER_PORT + i;
        if (group_state[g].backlogged && group_state[g].head.valid) begin
          backlogged++;
          if (!group_state[g].locked && !group_update_pending[g]) begin
            free++;
            if (group_state[g].reselect_pending) reselect++;
            else if (group_blocked[g]) blocked++;
            else if (!group_settled[g]) settling++;
          end
          if (group_selectable[g]) selectable++;
        end
      end
      if (cand_ready[p] && !port_xoff[p]) port_code[p] = PORT_READY;
      else if (backlogged == 0) port_code[p] = PORT_IDLE;
      else if (port_xoff[p]) port_code[p] = PORT_XOFF;
      else if (!port_open[p]) port_code[p] = PORT_PACED;
      else if (free == 0) port_code[p] = PORT_LOCKED;
      else if (selectable != 0) port_code[p] = PORT_STALE;
      else if (settling != 0) port_code[p] = PORT_SETTLING;
      else if (reselect != 0) port_code[p] = PORT_RESELECT;
      else port_code[p] = PORT_BLOCKED;
    end
  end

  port_code_e [HISTORY-1:0][NUM_PORTS-1:0] code_q;
  logic       [HISTORY-1:0]                fire_q;
  logic       [HISTORY-1:0]                valid_q;
  logic       [HISTORY-1:0]                enable_q;
  logic       [HISTORY-1:0]                head_stall_q;
  logic       [HISTORY-1:0]                serve_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q       <= '0;
      fire_q       <= '0;
      valid_q      <= '0;
      enable_q     <= '0;
      head_stall_q <= '0;
      serve_wait_q <= '0;
    end else begin
      code_q       <= {code_q[HISTORY-2:0], port_code};
      fire_q       <= {fire_q[HISTORY-2:0], decide_fire};
      valid_q      <= {valid_q[HISTORY-2:0], decide_valid};
      enable_q     <= {enable_q[HISTORY-2:0], sched_enable};
      head_stall_q <= {head_stall_q[HISTORY-2:0], head_valid && !head_ready};
      serve_wait_q <= {serve_wait_q[HISTORY-2:0], serve_valid && !serve_ready};
    end
  end

  // ---------------------------------------------------------------------------
  // Empty slots
  // ---------------------------------------------------------------------------
  // A decision-lane cycle without an issue is an empty slot once the first
  // WARM_ISSUES decisions have filled the pipeline. With the hold register
  // empty, the port stage did not fire two cycles earlier.

  int unsigned issues;
  int unsigned slots;
  int unsigned empty;
  int unsigned by_cause    [SLOT_CAUSES];
  int unsigned head_stalls;
  bit          log_en;

  initial log_en = $test$plusargs("slot_log");

  always @(posedge clk) begin
    if (rst_n && head_valid && !head_ready) head_stalls <= head_stalls + 1;
    if (rst_n && !lane_event && sched_enable) begin
      if (qtab_issue) begin
        issues <= issues + 1;
      end
      if (issues >= WARM_ISSUES) begin
        slots <= slots + 1;
        if (!qtab_issue) begin
          slot_cause_e cause;
          string       ports;
          if (qtab_hold_valid) begin
            if (!qtab_limit_ok) cause = SLOT_QUEUE_LIMIT;
            else if (!qtab_alloc_ready) cause = SLOT_TRACKER_FULL;
            else if (qtab_deq_full) cause = SLOT_DEQ_FULL;
            else if (qtab_credit_empty) cause = SLOT_EVENT_FULL;
            else cause = SLOT_HOLD_OTHER;
          end else if (!enable_q[1]) begin
            cause = SLOT_DISABLED;
          end else if (serve_wait_q[0]) begin
            cause = SLOT_SERVE_WAIT;
          end else if (fire_q[1]) begin
            cause = SLOT_PHASE;
          end else if (valid_q[1]) begin
            cause = SLOT_OUTPUT_BUSY;
          end else begin
            cause = SLOT_NO_PORT;
          end
          empty <= empty + 1;
          by_cause[cause] <= by_cause[cause] + 1;
          ports = "";
          for (int p = 0; p < NUM_PORTS; p++) begin
            ports = {ports, string'(code_char(code_q[1][p]))};
          end
          if (log_en) begin
            $display(
                "SLOT %0t: empty decision slot, %0s; ports at fire [%0s] fire %b valid %b head stall %b",
                $time, cause_name(cause), ports, fire_q, valid_q, head_stall_q);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Class selector slots
  // ---------------------------------------------------------------------------
  // A served record that waits in a decision-lane cycle costs a slot of the
  // class selector, which takes served records no faster than decisions come.

  typedef enum int {
    CSEL_ACTIVATE_HEAD,
    CSEL_BUSY,
    CSEL_CREDIT,
    CSEL_RESELECT,
    CSEL_OTHER,
    CSEL_CAUSES
  } csel_cause_e;

  function automatic string csel_name(input csel_cause_e cause);
    unique case (cause)
      CSEL_ACTIVATE_HEAD: return "activation ahead of the served record";
      CSEL_BUSY:          return "subscriber still in the class selector";
      CSEL_CREDIT:        return "class selector output full";
      CSEL_RESELECT:      return "reselect took the slot";
      default:            return "other";
    endcase
  endfunction

  int unsigned csel_by_cause[CSEL_CAUSES];
  int unsigned dwrr_stalls;

  always @(posedge clk) begin
    if (rst_n && dwrr_head_valid && !dwrr_head_ready) dwrr_stalls <= dwrr_stalls + 1;
    if (rst_n && !lane_event && sched_enable && (issues >= WARM_ISSUES) && csel_event_valid &&
        !csel_event_ready) begin
      csel_cause_e cause;
      if (csel_event_activate) cause = CSEL_ACTIVATE_HEAD;
      else if (csel_event_busy) cause = CSEL_BUSY;
      else if (!csel_credit_free) cause = CSEL_CREDIT;
      else if (csel_reselect_grant) cause = CSEL_RESELECT;
      else cause = CSEL_OTHER;
      csel_by_cause[cause] <= csel_by_cause[cause] + 1;
      if (log_en) begin
        $display("SLOT %0t: class selector slot lost, %0s", $time, csel_name(cause));
      end
    end
    if (rst_n && lane_event && sched_enable && (issues >= WARM_ISSUES) && csel_event_valid &&
        csel_event_activate && !csel_event_ready && log_en) begin
      $display(
          "SLOT %0t: activation waits in the event lane, %0s", $time,
          csel_event_busy ? "subscriber still in the class selector" : !csel_credit_free ? "class selector output full" : "another event source");
    end
  end

  final begin
    if (log_en) begin
      $display("SLOT summary: %0d cycles of csel_dwrr_head held", dwrr_stalls);
      for (int c = 0; c < int'(CSEL_CAUSES); c++) begin
        if (csel_by_cause[c] != 0) begin
          $display("SLOT summary: class selector slots lost, %0d %0s", csel_by_cause[c], csel_name(
                   csel_cause_e'(c)));
        end
      end
      $display("SLOT summary: %0d empty of %0d decision slots, %0d head stall cycles", empty,
               slots, head_stalls);
      for (int c = 0; c < int'(SLOT_CAUSES); c++) begin
        if (by_cause[c] != 0) begin
          $display("SLOT summary: %0d %0s", by_cause[c], cause_name(slot_cause_e'(c)));
        end
      end
    end
  end

endmodule
