// =============================================================================
// vhq_shaper_wheel.sv
// Timing wheel of 1,024 slot lists
// =============================================================================

module vhq_shaper_wheel
  import vhq_pkg::*;
  import vhq_shaper_pkg::*;
#(
    parameter  int unsigned NUM_SUBS   = 2048,
    parameter  int unsigned NUM_GROUPS = 256,
    parameter  int unsigned SLOTS      = WHEEL_SLOTS,
    localparam int unsigned ELEMS      = 2 * NUM_SUBS + NUM_GROUPS
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    output logic                                           wheel_init_done,
    input  logic                       [        DUE_W-1:0] now_slot,
    input  logic                                           tod_step,
    // filings of the charge pipeline, never held
    input  logic                                           sub_file_valid,
    input  wheel_filing_t                                  sub_file,
    input  logic                                           sub_file_now,
    input  logic                                           group_file_valid,
    input  wheel_filing_t                                  group_file,
    input  logic                                           file_stale,
    output logic                                           file_overrun,
    // returns
    output logic                                           return_valid,
    input  logic                                           return_ready,
    output shaper_return_t                                 return_node,
    // state
    output logic                       [        ELEMS-1:0] pending,
    output logic                       [             15:0] filed_count,
    output logic                       [             31:0] returned_count,
    output logic                       [             31:0] refiled_count,
    output logic                       [             31:0] merged_count,
    output logic                       [WHEEL_INDEX_W-1:0] cursor_index,
    output logic                       [        DUE_W-1:0] cursor_lag,
    // RAM errors
    output logic                       [              1:0] ram_corrected,
    output logic                       [              1:0] ram_uncorrectable,
    output logic                       [        SUB_W+1:0] ram_error_index,
    output vhq_ram_pkg::scrub_report_t [              1:0] wheel_scrub
);

  localparam int unsigned ELEM_W = $clog2(ELEMS);
  localparam int unsigned INDEX_W = $clog2(SLOTS);

  typedef struct packed {
    logic              valid;
    logic [ELEM_W-1:0] elem;
  } slot_head_t;

  typedef struct packed {
    slot_head_t    next;
    wheel_filing_t filing;
  } elem_row_t;

  typedef struct packed {
    logic               detach;
    logic [INDEX_W-1:0] index;
    logic [ELEM_W-1:0]  elem;
    wheel_filing_t      filing;
  } head_op_t;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_DETACH,
    WALK_READ,
    WALK_ROW,
    WALK_DECIDE
  } walk_state_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // charge filings
  logic           [          1:0] buffer_valid_q;
  wheel_filing_t  [          1:0] buffer_q;
  logic                           buffer_now_q;
  logic           [          1:0] buffer_stale_q;
  logic                           insert_stale;
  logic                           buffer_take;
  logic                           buffer_pick;

  // head pipeline
  logic           [    DUE_W-1:0] now_slot_q;
  logic                           started_q;
  logic           [    DUE_W-1:0] cursor_q;
  logic           [    DUE_W-1:0] walk_lag;
  logic                           cursor_far;
  logic           [    DUE_W-1:0] cursor_restart;
  logic                           walk_insert_valid;
  wheel_filing_t                  walk_insert;
  logic                           walk_insert_refile;
  logic                           walk_insert_take;
  logic                           detach_request;
  logic                           detach_take;
  logic                           insert_valid;
  wheel_filing_t                  insert_filing;
  logic                           insert_refile;
  logic           [   ELEM_W-1:0] insert_elem;
  logic                           insert_merged;
  logic                           insert_now;
  logic                           insert_filed;
  logic           [    DUE_W-1:0] insert_target;
  logic                           unused_target;
  head_op_t                       entry_op;
  logic                           entry_valid;
  logic                           h1_valid_q;
  logic                           h2_valid_q;
  logic                           h3_valid_q;
  head_op_t                       h1_q;
  head_op_t                       h2_q;
  slot_head_t                     h3_head_q;
  logic                           h1_from_h2_q;
  logic                           h1_from_h3_q;
  slot_head_t                     h2_old_head_q;
  slot_head_t                     h1_old_head;
  slot_head_t                     h2_new_head;
  slot_head_t                     head_rd_data;
  logic                           head_rd_corrected;
  logic                           head_rd_uncorrectable;
  logic                           head_init_done;

  // element rows and walk
  elem_row_t                      elem_rd_data;
  logic                           elem_rd_corrected;
  logic                           elem_rd_uncorrectable;
  logic                           elem_init_done;
  walk_state_e                    walk_state_q;
  logic           [    DUE_W-1:0] walk_slot_q;
  logic           [   ELEM_W-1:0] walk_elem_q;
  elem_row_t                      walk_row_q;
  logic                           walk_due;
  logic                           walk_need_insert;
  logic                           walk_later_due;
  logic                           walk_stale;
  logic                           walk_inserted_q;
  logic                           walk_returned_q;
  logic                           walk_advance;
  logic                           detach_done;

  // returns
  logic                           return_valid_q;
  shaper_return_t                 return_q;
  logic           [   ELEM_W-1:0] return_elem_q;
  logic                           return_take;
  logic                           return_load;
  logic                           prompt_valid_q;
  shaper_return_t                 prompt_q;
  logic           [   ELEM_W-1:0] prompt_elem_q;
  logic                           prompt_load;

  logic           [    ELEMS-1:0] pending_q;
  logic           [2**ELEM_W-1:0] pending_code;
  logic           [    ELEMS-1:0] stale_q;
  logic           [2**ELEM_W-1:0] stale_code;
  logic           [         15:0] filed_count_q;
  logic           [         31:0] returned_count_q;
  logic           [         31:0] refiled_count_q;
  logic           [         31:0] merged_count_q;

  function automatic logic [ELEM_W-1:0] elem_of(input elem_kind_e kind,
                                                input logic [SUB_W-1:0] node);
    unique case (kind)
      ELEM_SUB_COMMITTED: return ELEM_W'(node);
      ELEM_SUB_UNSHAPED:  return ELEM_W'(NUM_SUBS) + ELEM_W'(node);
      default:            return ELEM_W'(2 * NUM_SUBS) + ELEM_W'(node);
    endcase
  endfunction

  // Indexed over every code of an element number, so no read passes the end
  assign pending_code = (2 ** ELEM_W)'(pending_q);
  assign stale_code   = (2 ** ELEM_W)'(stale_q);

  // ---------------------------------------------------------------------------
  // Charge filings
  // ---------------------------------------------------------------------------

  // The charge pipeline files at most two nodes every two cycles, and these
  // take the head pipeline before the walk does, so the buffer is always
  // empty when the next pair comes.
  assign buffer_pick  = !buffer_valid_q[0];
  assign buffer_take  = |buffer_valid_q;
  assign file_overrun = (sub_file_valid || group_file_valid) && (&buffer_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid_q <= '0;
    end else if (sub_file_valid || group_file_valid) begin
      buffer_valid_q <= {group_file_valid, sub_file_valid};
    end else if (buffer_take) begin
      buffer_valid_q[buffer_pick] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sub_file_valid) begin
      buffer_q[0]  <= sub_file;
      buffer_now_q <= sub_file_now;
    end
    if (group_file_valid) begin
      buffer_q[1] <= group_file;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_stale_q <= '0;
    end else begin
      buffer_stale_q[0] <= (sub_file_valid ? file_stale : buffer_stale_q[0]) || tod_step;
      buffer_stale_q[1] <= (group_file_valid ? file_stale : buffer_stale_q[1]) || tod_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Head pipeline entry
  // ---------------------------------------------------------------------------

  assign walk_insert_take = walk_insert_valid && !buffer_take;
  assign detach_take      = detach_request && !buffer_take && !walk_insert_valid;

  always_comb begin
    if (buffer_take) begin
      insert_valid  = 1'b1;
      insert_filing = buffer_q[buffer_pick];
      insert_refile = 1'b0;
      insert_stale  = buffer_stale_q[buffer_pick];
    end else begin
      insert_valid  = walk_insert_take;
      insert_filing = walk_insert;
      insert_refile = walk_insert_refile;
      insert_stale  = 1'b0;
    end
    insert_elem     = elem_of(insert_filing.kind, insert_filing.node);
    insert_merged   = insert_valid && !insert_refile && pending_code[insert_elem];
    insert_now      = buffer_take && !buffer_pick && buffer_now_q && !prompt_valid_q;
    insert_filed    = insert_valid && !insert_refile && !insert_merged;
    insert_target   = due_before(insert_filing.due, cursor_q) ? cursor_q : insert_filing.due;

    entry_op.detach = detach_take;
    entry_op.index  = detach_take ? cursor_q[INDEX_W-1:0] : insert_target[INDEX_W-1:0];
    entry_op.elem   = insert_elem;
    entry_op.filing = insert_filing;
    entry_valid     = detach_take || (insert_valid && !insert_merged && !insert_now);
  end

  assign unused_target = ^insert_target[DUE_W-1:INDEX_W];

  // The slot time is registered here before the walk compares it, because
  // the time of day reaches every unit late in the cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_slot_q <= '0;
    end else begin
      now_slot_q <= now_slot;
    end
  end

  // A walk two turns behind restarts at the slot it was about to walk, taken
  // between one and two turns behind the time of day. It then visits every
  // slot once in its first turn, and the nodes due soonest first. A step
  // that the compare cannot show does the same.
  assign walk_lag = now_slot_q - cursor_q;
  assign cursor_far = tod_step || (!walk_lag[DUE_W-1] && (walk_lag >= DUE_W'(2 * SLOTS)));
  assign cursor_restart = now_slot_q - DUE_W'(walk_lag[INDEX_W-1:0]) - DUE_W'(SLOTS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      cursor_q  <= '0;
    end else if (!started_q) begin
      started_q <= head_init_done && elem_init_done;
      cursor_q  <= now_slot_q;
    end else if (cursor_far) begin
      cursor_q <= cursor_restart;
    end else if (detach_take) begin
      cursor_q <= cursor_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Head pipeline
  // ---------------------------------------------------------------------------

  vhq_ram_1r1w #(
      .DEPTH (SLOTS),
      .WIDTH ($bits(slot_head_t)),
      .MIRROR(0),
      .SCRUB (1)
  ) u_head_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (entry_valid),
      .rd_addr         (entry_op.index),
      .rd_data         (head_rd_data),
      .rd_corrected    (head_rd_corrected),
      .rd_uncorrectable(head_rd_uncorrectable),
      .wr_en           (h2_valid_q),
      .wr_addr         (h2_q.index),
      .wr_data         (h2_new_head),
      .init_done       (head_init_done),
      .scrub_report    (wheel_scrub[0])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_valid_q <= 1'b0;
      h2_valid_q <= 1'b0;
      h3_valid_q <= 1'b0;
    end else begin
      h1_valid_q <= entry_valid;
      h2_valid_q <= h1_valid_q;
      h3_valid_q <= h2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    h1_q          <= entry_op;
    h1_from_h2_q  <= h1_valid_q && (h1_q.index == entry_op.index);
    h1_from_h3_q  <= h2_valid_q && (h2_q.index == entry_op.index);
    h2_q          <= h1_q;
    h2_old_head_q <= h1_old_head;
    h3_head_q     <= h2_new_head;
  end

  // A list whose head cannot be read is dropped, and its nodes stay pending.
  always_comb begin
    if (h1_from_h2_q) begin
      h1_old_head = h2_new_head;
    end else if (h1_from_h3_q && h3_valid_q) begin
      h1_old_head = h3_head_q;
    end else if (head_rd_uncorrectable) begin
      h1_old_head = '0;
    end else begin
      h1_old_head = head_rd_data;
    end
  end

  assign h2_new_head.valid = !h2_q.detach;
  assign h2_new_head.elem  = h2_q.detach ? '0 : h2_q.elem;

  // ---------------------------------------------------------------------------
  // Element rows
  // ---------------------------------------------------------------------------

  vhq_ram_1r1w #(
      .DEPTH (ELEMS),
      .WIDTH ($bits(elem_row_t)),
      .MIRROR(0),
      .SCRUB (1)
  ) u_elem_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (walk_state_q == WALK_READ),
      .rd_addr         (walk_elem_q),
      .rd_data         (elem_rd_data),
      .rd_corrected    (elem_rd_corrected),
      .rd_uncorrectable(elem_rd_uncorrectable),
      .wr_en           (h2_valid_q && !h2_q.detach),
      .wr_addr         (h2_q.elem),
      .wr_data         ({h2_old_head_q, h2_q.filing}),
      .init_done       (elem_init_done),
      .scrub_report    (wheel_scrub[1])
  );

  assign wheel_init_done = head_init_done && elem_init_done;

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  assign detach_request = started_q && (walk_state_q == WALK_IDLE) && due_before(
      cursor_q, now_slot_q
  );
  assign detach_done = h2_valid_q && h2_q.detach;

  // A node is due when its slot is no later than the one walked. Any other
  // node was filed a whole turn or more ahead and goes back into this slot.
  // A peak return whose committed tokens are back comes back in the
  // committed tier and files nothing. The committed slot is compared with
  // the time of day rather than the walk, because a walk that runs behind
  // would otherwise return the node as excess and re-key it moments later.
  // A node filed before a step that the compares cannot show is due, with
  // its committed tokens back.
  assign walk_stale = tod_step || stale_code[walk_elem_q];
  assign walk_due = walk_stale || !due_before(walk_slot_q, walk_row_q.filing.due);
  assign walk_later_due = walk_row_q.filing.later_valid && (walk_stale || due_before(
      walk_row_q.filing.later_due, now_slot_q
  ));
  assign walk_need_insert = !walk_due || (walk_row_q.filing.later_valid && !walk_later_due);

  // The committed filing that follows a return waits until the return is
  // taken, so a charge never sees the node pending after its return.
  always_comb begin
    walk_insert_valid  = (walk_state_q == WALK_DECIDE) && walk_need_insert && !walk_inserted_q &&
        (!walk_due || (walk_returned_q && !return_valid_q));
    walk_insert_refile = !walk_due;
    walk_insert = walk_row_q.filing;
    if (walk_due) begin
      walk_insert.kind        = ELEM_SUB_COMMITTED;
      walk_insert.due         = walk_row_q.filing.later_due;
      walk_insert.tier        = TIER_COMMITTED;
      walk_insert.later_valid = 1'b0;
    end
  end

  assign return_take = return_valid_q && return_ready;
  assign return_load = (walk_state_q == WALK_DECIDE) && walk_due && !walk_returned_q &&
      (!return_valid_q || return_ready);
  assign walk_advance = (walk_state_q == WALK_DECIDE) &&
      (!walk_need_insert || walk_inserted_q || walk_insert_take) &&
      (!walk_due || walk_returned_q || return_load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q    <= WALK_IDLE;
      walk_inserted_q <= 1'b0;
      walk_returned_q <= 1'b0;
    end else begin
      unique case (walk_state_q)
        WALK_IDLE: begin
          if (detach_take) begin
            walk_state_q <= WALK_DETACH;
          end
        end
        WALK_DETACH: begin
          if (detach_done) begin
            walk_state_q <= h2_old_head_q.valid ? WALK_READ : WALK_IDLE;
          end
        end
        WALK_READ: begin
          walk_state_q <= WALK_ROW;
        end
        WALK_ROW: begin
          walk_state_q <= elem_rd_uncorrectable ? WALK_IDLE : WALK_DECIDE;
        end
        default: begin
          if (walk_advance) begin
            walk_state_q    <= walk_row_q.next.valid ? WALK_READ : WALK_IDLE;
            walk_inserted_q <= 1'b0;
            walk_returned_q <= 1'b0;
          end else begin
            walk_inserted_q <= walk_inserted_q || walk_insert_take;
            walk_returned_q <= walk_returned_q || return_load;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (detach_take) begin
      walk_slot_q <= cursor_q;
    end
    if (detach_done) begin
      walk_elem_q <= h2_old_head_q.elem;
    end else if (walk_advance) begin
      walk_elem_q <= walk_row_q.next.elem;
    end
    if (walk_state_q == WALK_ROW) begin
      walk_row_q <= elem_rd_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Returns
  // ---------------------------------------------------------------------------

  // Prompt returns
  // A committed filing whose tokens the charge found already back skips the
  // slot lists and is returned as soon as no walk return is being loaded. A
  // second one that finds this register full is filed in its slot as usual.
  assign prompt_load = prompt_valid_q && !return_load && (!return_valid_q || return_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_valid_q <= 1'b0;
    end else if (insert_now && !insert_merged) begin
      prompt_valid_q <= 1'b1;
    end else if (prompt_load) begin
      prompt_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (insert_now && !insert_merged) begin
      prompt_elem_q <= insert_elem;
      prompt_q.kind <= RETURN_SUB_COMMITTED;
      prompt_q.node <= insert_filing.node;
      prompt_q.tier <= TIER_COMMITTED;
    end
  end

  // Walk and prompt returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= 1'b0;
    end else if (return_load || prompt_load) begin
      return_valid_q <= 1'b1;
    end else if (return_take) begin
      return_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (return_load) begin
      return_elem_q <= walk_elem_q;
      return_q.node <= walk_row_q.filing.node;
      return_q.tier <= walk_later_due ? TIER_COMMITTED : walk_row_q.filing.tier;
      unique case (walk_row_q.filing.kind)
        ELEM_SUB_COMMITTED: return_q.kind <= RETURN_SUB_COMMITTED;
        ELEM_SUB_UNSHAPED:  return_q.kind <= RETURN_SUB_UNSHAPED;
        default:            return_q.kind <= RETURN_GROUP;
      endcase
    end else if (prompt_load) begin
      return_elem_q <= prompt_elem_q;
      return_q      <= prompt_q;
    end
  end

  assign return_valid = return_valid_q;
  assign return_node  = return_q;

  // ---------------------------------------------------------------------------
  // Pending nodes and counts
  // ---------------------------------------------------------------------------

  // A node is pending from its filing until its return is taken. A filing of
  // a pending node is merged into the one on the wheel.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int elem = 0; elem < ELEMS; elem++) begin
        if (insert_filed && (insert_elem == ELEM_W'(elem))) begin
          pending_q[elem] <= 1'b1;
        end else if (return_take && (return_elem_q == ELEM_W'(elem))) begin
          pending_q[elem] <= 1'b0;
        end
      end
    end
  end

  // Every node on the wheel at a step is stale until it is filed again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else if (tod_step) begin
      stale_q <= '1;
    end else begin
      for (int elem = 0; elem < ELEMS; elem++) begin
        if (entry_valid && !entry_op.detach && !insert_refile &&
            (insert_elem == ELEM_W'(elem))) begin
          stale_q[elem] <= insert_stale;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filed_count_q    <= '0;
      returned_count_q <= '0;
      refiled_count_q  <= '0;
      merged_count_q   <= '0;
    end else begin
      filed_count_q <= filed_count_q + 16'(insert_filed) - 16'(return_take);
      if (return_take) begin
        returned_count_q <= returned_count_q + 1'b1;
      end
      if (entry_valid && !entry_op.detach && insert_refile) begin
        refiled_count_q <= refiled_count_q + 1'b1;
      end
      if (insert_merged) begin
        merged_count_q <= merged_count_q + 1'b1;
      end
    end
  end

  assign pending = pending_q;
  assign filed_count = filed_count_q;
  assign returned_count = returned_count_q;
  assign refiled_count = refiled_count_q;
  assign merged_count = merged_count_q;
  assign cursor_index = WHEEL_INDEX_W'(cursor_q[INDEX_W-1:0]);
  assign cursor_lag = walk_lag;

  // ---------------------------------------------------------------------------
  // RAM errors
  // ---------------------------------------------------------------------------

  assign ram_corrected = {elem_rd_corrected, head_rd_corrected};
  assign ram_uncorrectable = {elem_rd_uncorrectable, head_rd_uncorrectable};
  assign ram_error_index   = head_rd_uncorrectable || head_rd_corrected ?
      (SUB_W + 2)'(h1_q.index) : (SUB_W + 2)'(walk_elem_q);

endmodule
