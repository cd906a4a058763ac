// =============================================================================
// vhq_csel_choose.sv
// Strict-priority and WF2Q+ head choice over eight classes
// =============================================================================

module vhq_csel_choose
  import vhq_pkg::*;
(
    input  logic [     CLASSES-1:0]              announced,
    input  logic [     CLASSES-1:0]              allowed,
    input  logic                                 fall_back,
    input  logic [FAIR_CLASSES-1:0]              eligible,
    input  logic [FAIR_CLASSES-1:0][STAMP_W-1:0] finish,
    output logic [     CLASSES-1:0]              candidates,
    output logic                                 head_valid,
    output logic [     CLASS_W-1:0]              head_cls
);

  logic [     CLASSES-1:0]                   allowed_ready;
  logic [FAIR_CLASSES-1:0]                   fair_candidates;
  logic [FAIR_CLASSES-1:0]                   fair_eligible;
  logic [FAIR_CLASSES-1:0]                   pool;
  logic [FAIR_CLASSES-1:0][FAIR_CLASSES-1:0] finish_before;
  logic [FAIR_CLASSES-1:0]                   winner;
  logic [     CLASS_W-1:0]                   winner_cls;

  // ---------------------------------------------------------------------------
  // Candidate set
  // ---------------------------------------------------------------------------

  assign allowed_ready   = announced & allowed;
  assign candidates      = (|allowed_ready || !fall_back) ? allowed_ready : announced;
  assign fair_candidates = candidates[CLASSES-1:STRICT_CLASSES];
  assign fair_eligible   = fair_candidates & eligible;

  // A candidate set whose starts are all ahead of V (possible only when
  // blocking has removed the eligible classes) is ordered by finish as well.
  assign pool            = (|fair_eligible) ? fair_eligible : fair_candidates;

  // ---------------------------------------------------------------------------
  // Smallest finish
  // ---------------------------------------------------------------------------

  always_comb begin
    finish_before = '0;
    for (int later = 1; later < FAIR_CLASSES; later++) begin
      for (int earlier = 0; earlier < later; earlier++) begin
        finish_before[later][earlier] = stamp_before(finish[later], finish[earlier]);
      end
    end
  end

  always_comb begin
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      winner[index] = pool[index];
      for (int other = 0; other < FAIR_CLASSES; other++) begin
        if (other < index) begin
          winner[index] &= !pool[other] || finish_before[index][other];
        end else if (other > index) begin
          winner[index] &= !pool[other] || !finish_before[other][index];
        end
      end
    end
  end

  always_comb begin
    winner_cls = '0;
    for (int index = 0; index < FAIR_CLASSES; index++) begin
      if (winner[index]) begin
        winner_cls = CLASS_W'(index + STRICT_CLASSES);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Strict priority
  // ---------------------------------------------------------------------------

  always_comb begin
    head_valid = 1'b1;
    if (candidates[0]) begin
      head_cls = CLASS_W'(0);
    end else if (candidates[1]) begin
      head_cls = CLASS_W'(1);
    end else begin
      head_cls   = winner_cls;
      head_valid = |pool;
    end
  end

endmodule
