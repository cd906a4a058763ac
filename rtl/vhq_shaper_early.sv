// =============================================================================
// vhq_shaper_early.sv
// Charge buffer, head intake and early answers
// =============================================================================

module vhq_shaper_early
  import vhq_pkg::*;
  import vhq_shaper_pkg::*;
#(
    parameter int unsigned NUM_SUBS     = 2048,
    parameter int unsigned ISSUE_DEPTH  = 16,
    parameter int unsigned CHARGE_DEPTH = 32,
    parameter int unsigned HEAD_DEPTH   = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // decisions to charge
    input  logic                       charge_valid,
    output logic                       charge_ready,
    input  shaper_charge_t             charge,
    // heads sent to the group engines
    input  logic                       head_valid,
    input  shaper_charge_t             head,
    // bucket operations
    output logic                       charge_pending,
    output shaper_charge_t             charge_next,
    output early_state_e               charge_next_early,
    output logic                       charge_next_generation,
    input  logic                       charge_issue,
    output logic                       head_pending,
    output shaper_charge_t             head_next,
    output logic                       head_next_generation,
    input  logic                       head_issue,
    // bucket results
    input  logic                       answer_valid,
    input  shaper_answer_t             answer,
    input  logic                       early_done_valid,
    input  early_done_t                early_done,
    // tier settled for a charge in the bucket's stage 7
    input  logic                       settle_valid,
    input  logic           [SUB_W-1:0] settle_sub,
    input  logic                       settle_generation,
    output early_state_e               settle_early,
    // answers in charge order
    output logic                       early_answer_valid,
    output shaper_answer_t             early_answer
);

  localparam int unsigned ROW_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned CHARGE_INDEX_W = $clog2(CHARGE_DEPTH);
  localparam int unsigned CHARGE_COUNT_W = $clog2(CHARGE_DEPTH + 1);
  localparam int unsigned HEAD_INDEX_W = $clog2(HEAD_DEPTH);
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);

  typedef struct packed {
    shaper_charge_t charge;
    early_state_e   early;
    logic           generation;
  } charge_entry_t;

  typedef struct packed {
    shaper_charge_t head;
    logic           generation;
  } head_entry_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // charge buffer
  charge_entry_t  [  CHARGE_DEPTH-1:0] charge_q;
  logic           [CHARGE_INDEX_W-1:0] write_q;
  logic           [CHARGE_INDEX_W-1:0] issue_q;
  logic           [CHARGE_INDEX_W-1:0] emit_q;
  logic           [CHARGE_INDEX_W-1:0] answered_q;
  logic           [CHARGE_INDEX_W-1:0] settle_q;
  logic           [CHARGE_COUNT_W-1:0] held_count_q;
  logic           [CHARGE_COUNT_W-1:0] issue_count_q;
  logic           [CHARGE_COUNT_W-1:0] emit_count_q;
  logic                                charge_take;
  charge_entry_t                       charge_in;
  charge_entry_t                       emit_entry;
  logic                                emit_known;
  logic                                emit_late;
  logic                                emit_answered;
  logic                                emit_settled;
  shaper_tier_e                        emit_tier;
  logic                                emit;

  // head intake
  logic                                head_valid_q;
  shaper_charge_t                      head_in_q;
  head_entry_t    [    HEAD_DEPTH-1:0] head_q;
  logic           [  HEAD_INDEX_W-1:0] head_write_q;
  logic           [  HEAD_INDEX_W-1:0] head_read_q;
  logic           [  HEAD_COUNT_W-1:0] head_count_q;
  logic                                head_take;

  // early answers per subscriber
  early_state_e   [      NUM_SUBS-1:0] early_q;
  logic           [      NUM_SUBS-1:0] generation_q;
  logic           [         ROW_W-1:0] head_row;
  logic           [         ROW_W-1:0] charge_row;
  logic           [         ROW_W-1:0] done_row;
  logic           [         ROW_W-1:0] emit_row;
  logic           [         ROW_W-1:0] settle_row;
  logic           [      NUM_SUBS-1:0] done_hit;
  logic           [      NUM_SUBS-1:0] settle_hit;
  logic           [      NUM_SUBS-1:0] head_hit;
  logic                                settle_current;
  early_state_e                        settle_sent;

  // ---------------------------------------------------------------------------
  // Charge buffer
  // ---------------------------------------------------------------------------
  // An entry is kept from its charge until the bucket answers it. Three
  // pointers walk the buffer in order: issue to the buckets, emit of the
  // answer to the class selector, and the bucket's own answer. At most
  // ISSUE_DEPTH entries wait for issue, which bounds the bank copy's drain.

  assign charge_ready = (issue_count_q != CHARGE_COUNT_W'(ISSUE_DEPTH)) &&
      (held_count_q != CHARGE_COUNT_W'(CHARGE_DEPTH));
  assign charge_take = charge_valid && charge_ready;

  assign charge_row = ROW_W'(charge.sub);
  assign charge_in.charge = charge;
  assign charge_in.early = early_q[charge_row];
  assign charge_in.generation = generation_q[charge_row];

  assign charge_pending = (issue_count_q != '0);
  assign charge_next = charge_q[issue_q].charge;
  assign charge_next_early = charge_q[issue_q].early;
  assign charge_next_generation = charge_q[issue_q].generation;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q       <= '0;
      issue_q       <= '0;
      emit_q        <= '0;
      answered_q    <= '0;
      settle_q      <= '0;
      held_count_q  <= '0;
      issue_count_q <= '0;
      emit_count_q  <= '0;
    end else begin
      held_count_q <= held_count_q + CHARGE_COUNT_W'(charge_take) - CHARGE_COUNT_W'(answer_valid);
      issue_count_q <= issue_count_q + CHARGE_COUNT_W'(charge_take) - CHARGE_COUNT_W'(charge_issue);
      emit_count_q <= emit_count_q + CHARGE_COUNT_W'(charge_take) - CHARGE_COUNT_W'(emit);
      if (charge_take) begin
        write_q <= write_q + 1'b1;
      end
      if (charge_issue) begin
        issue_q <= issue_q + 1'b1;
      end
      if (emit) begin
        emit_q <= emit_q + 1'b1;
      end
      if (answer_valid) begin
        answered_q <= answered_q + 1'b1;
      end
      if (settle_valid) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  // An answer sent late from the subscriber's row is written back into its
  // entry, because a new head of the subscriber can replace that row before
  // the charge settles, and the settle must use the tier already sent.
  always_ff @(posedge clk) begin
    if (charge_take) begin
      charge_q[write_q] <= charge_in;
    end
    if (emit && emit_late) begin
      charge_q[emit_q].early <= early_q[emit_row];
    end
  end

  // ---------------------------------------------------------------------------
  // Answers to the class selector
  // ---------------------------------------------------------------------------
  // A charge whose head had its early answer leaves in the next cycle. One
  // whose early answer was still on its way leaves when it comes back, and
  // one without leaves with the bucket's answer to the same charge, whichever
  // is first. Bucket answers are at least two cycles apart, so the emit
  // pointer is never behind them.

  assign emit_entry = charge_q[emit_q];
  assign emit_row = ROW_W'(emit_entry.charge.sub);
  assign emit_known = early_known(emit_entry.early);
  assign emit_late = (emit_entry.early == EARLY_WAIT) && !emit_settled && early_known(
      early_q[emit_row]
  ) && (generation_q[emit_row] == emit_entry.generation);
  assign emit_answered = answer_valid && (answered_q == emit_q);
  assign emit = (emit_count_q != '0) && (emit_known || emit_late || emit_answered);

  // Settled charges not yet answered lie from the answer pointer up to the
  // settle pointer. Such a charge leaves with the bucket's answer, since its
  // row may by then hold the early answer of a later head.
  assign emit_settled = CHARGE_INDEX_W'(emit_q - answered_q) <
      CHARGE_INDEX_W'(settle_q - answered_q);

  always_comb begin
    emit_tier = answer.tier;
    if (emit_known) begin
      emit_tier = shaper_tier_e'(emit_entry.early[1:0]);
    end else if (emit_late) begin
      emit_tier = shaper_tier_e'(early_q[emit_row][1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_answer_valid <= 1'b0;
    end else begin
      early_answer_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      early_answer       <= '0;
      early_answer.group <= emit_entry.charge.group;
      early_answer.port  <= emit_entry.charge.port;
      early_answer.sub   <= emit_entry.charge.sub;
      early_answer.tier  <= emit_tier;
    end
  end

  // ---------------------------------------------------------------------------
  // Head intake
  // ---------------------------------------------------------------------------
  // A head that finds the buffer full gets no early answer, and its decision
  // waits for the bucket's answer instead. Heads are registered on entry,
  // because their valid comes late from the class selector's output
  // handshake and would otherwise drive the write enables of every row.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= head_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid) begin
      head_in_q <= head;
    end
  end

  assign head_take = head_valid_q && (head_count_q != HEAD_COUNT_W'(HEAD_DEPTH));
  assign head_row = ROW_W'(head_in_q.sub);

  assign head_pending = (head_count_q != '0);
  assign head_next = head_q[head_read_q].head;
  assign head_next_generation = head_q[head_read_q].generation;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_write_q <= '0;
      head_read_q  <= '0;
      head_count_q <= '0;
    end else begin
      head_count_q <= head_count_q + HEAD_COUNT_W'(head_take) - HEAD_COUNT_W'(head_issue);
      if (head_take) begin
        head_write_q <= head_write_q + 1'b1;
      end
      if (head_issue) begin
        head_read_q <= head_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_take) begin
      head_q[head_write_q].head       <= head_in_q;
      head_q[head_write_q].generation <= !generation_q[head_row];
    end
  end

  // ---------------------------------------------------------------------------
  // Early answers per subscriber
  // ---------------------------------------------------------------------------
  // A new head replaces the subscriber's early answer and turns its
  // generation, so the answer of a replaced head is dropped when it comes
  // back. The tier of a charge is settled in the bucket's stage 7: the tier
  // already sent to the class selector, else the early answer when it is
  // known by then, else the charge's own. The answer is cleared in that
  // cycle, so one still on its way is dropped and the emit above can no
  // longer use it. The class selector and the filings therefore always agree
  // on the tier.

  assign done_row = ROW_W'(early_done.sub);
  assign settle_row = ROW_W'(settle_sub);
  assign settle_sent = charge_q[settle_q].early;
  assign settle_current = settle_valid && (generation_q[settle_row] == settle_generation);

  always_comb begin
    settle_early = EARLY_NONE;
    if (settle_valid && early_known(settle_sent)) begin
      settle_early = settle_sent;
    end else if (settle_current && early_known(early_q[settle_row])) begin
      settle_early = early_q[settle_row];
    end
  end

  // Row writes
  // Each row checks its own state, which keeps the read of a row by number
  // off the write enables of every other row.
  always_comb begin
    for (int row = 0; row < NUM_SUBS; row++) begin
      done_hit[row] = early_done_valid && (done_row == ROW_W'(row)) &&
          (early_q[row] == EARLY_WAIT) && (generation_q[row] == early_done.generation);
      settle_hit[row] = settle_valid && (settle_row == ROW_W'(row)) &&
          (generation_q[row] == settle_generation);
      head_hit[row] = head_valid_q && (head_row == ROW_W'(row));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q      <= {NUM_SUBS{EARLY_NONE}};
      generation_q <= '0;
    end else begin
      for (int row = 0; row < NUM_SUBS; row++) begin
        if (head_hit[row]) begin
          early_q[row]      <= head_take ? EARLY_WAIT : EARLY_NONE;
          generation_q[row] <= !generation_q[row];
        end else if (settle_hit[row]) begin
          early_q[row] <= EARLY_NONE;
        end else if (done_hit[row]) begin
          early_q[row] <= early_of(early_done.tier);
        end
      end
    end
  end

  // Only the tier of the bucket's answer is taken here
  logic unused_answer;

  assign unused_answer = ^{answer.group, answer.port, answer.sub, answer.group_shaped,
                           answer.peak_ready_ns, answer.committed_ready_ns, answer.group_ready_ns};

endmodule
