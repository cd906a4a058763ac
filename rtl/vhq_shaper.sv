// =============================================================================
// vhq_shaper.sv
// Shaper unit: buckets, profiles and timing wheel
// =============================================================================

module vhq_shaper
  import vhq_pkg::*;
  import vhq_shaper_pkg::*;
#(
    parameter int unsigned NUM_SUBS   = 2048,
    parameter int unsigned NUM_GROUPS = 256
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    output logic                                              shaper_init_done,
    input  logic                       [           TOD_W-1:0] tod_ns,
    // configuration banks
    input  logic                                              active_bank,
    input  logic                                              commit_busy,
    input  logic                       [                 1:0] bank_busy,
    input  logic                                              cfg_write_valid,
    input  logic                                              cfg_write_group,
    input  logic                       [           SUB_W-1:0] cfg_write_row,
    input  logic                       [SHAPER_PROFILE_W-1:0] cfg_write_profile,
    // charges in, answers and returns out
    input  logic                                              charge_valid,
    output logic                                              charge_ready,
    input  shaper_charge_t                                    charge,
    output logic                                              answer_valid,
    output shaper_answer_t                                    answer,
    // heads sent to the group engines, and answers worked out from them
    input  logic                                              head_valid,
    input  shaper_charge_t                                    head,
    output logic                                              early_answer_valid,
    output shaper_answer_t                                    early_answer,
    output logic                                              return_valid,
    input  logic                                              return_ready,
    output shaper_return_t                                    return_node,
    // registers
    input  unit_reg_req_t                                     csr_shaper_reg,
    output unit_reg_rsp_t                                     shaper_csr_reg,
    output logic                       [      IRQ_CAUSES-1:0] shaper_csr_irq,
    input  logic                                              csr_shaper_ind_valid,
    input  ind_req_t                                          csr_shaper_ind,
    output logic                                              shaper_csr_ind_valid,
    output ind_rsp_t                                          shaper_csr_ind,
    // errors
    output logic                                              shaper_errlog_valid,
    output err_rec_t                                          shaper_errlog_rec,
    output vhq_ram_pkg::scrub_report_t [                 7:0] shaper_integ_scrub
);

  localparam int unsigned ELEMS = 2 * NUM_SUBS + NUM_GROUPS;
  localparam int unsigned ROWS = (NUM_SUBS > NUM_GROUPS) ? NUM_SUBS : NUM_GROUPS;
  localparam int unsigned ROW_W = $clog2(ROWS + 1);
  localparam int unsigned SWEEP_INTERVAL = 64;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_INTERVAL);
  localparam int unsigned REG_WORDS = 10;
  localparam int unsigned ISSUE_DEPTH = 16;
  localparam int unsigned CHARGE_DEPTH = 32;
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned DRAIN_CYCLES = 2 * (ISSUE_DEPTH + HEAD_DEPTH) + 8;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  // register words, counted from UREG_SHAPER_BASE
  localparam logic [3:0] REG_CTRL = 4'd0;
  localparam logic [3:0] REG_STATUS = 4'd1;
  localparam logic [3:0] REG_FILED = 4'd2;
  localparam logic [3:0] REG_LAG = 4'd3;
  localparam logic [3:0] REG_RETURNS = 4'd4;
  localparam logic [3:0] REG_REFILES = 4'd5;
  localparam logic [3:0] REG_MERGED = 4'd6;
  localparam logic [3:0] REG_CHARGES = 4'd7;
  localparam logic [3:0] REG_DROPPED = 4'd8;
  localparam logic [3:0] REG_REKEYS = 4'd9;

  // RAM codes of error records
  localparam logic [3:0] RAM_SUB_BUCKETS = 4'd0;
  localparam logic [3:0] RAM_GROUP_BUCKETS = 4'd1;
  localparam logic [3:0] RAM_SLOT_HEADS = 4'd2;
  localparam logic [3:0] RAM_ELEMENTS = 4'd3;
  localparam logic [3:0] RAM_MAP = 4'd4;

  typedef enum logic [1:0] {
    IND_IDLE,
    IND_PROFILE_WRITE,
    IND_STATE_READ
  } ind_state_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic                                                        bucket_init_done;
  logic                                                        wheel_init_done;
  logic                                                        map_init_done;
  logic                                                        init_done_q;

  // charge buffer, heads and issue
  logic                                                        charge_pending;
  shaper_charge_t                                              charge_next;
  early_state_e                                                charge_next_early;
  logic                                                        charge_next_generation;
  logic                                                        settle_valid;
  logic            [           SUB_W-1:0]                      settle_sub;
  logic                                                        settle_generation;
  early_state_e                                                settle_early;
  logic                                                        head_pending;
  shaper_charge_t                                              head_next;
  logic                                                        head_next_generation;
  shaper_charge_t                                              op_source;
  logic                                                        early_done_valid;
  early_done_t                                                 early_done;
  logic                                                        issued_q;
  logic                                                        issue_slot;
  logic                                                        issue_charge;
  logic                                                        issue_early;
  logic                                                        issue_read;
  logic                                                        issue_check;
  logic                                                        issue_valid;
  bucket_op_e                                                  issue_kind;
  logic                                                        issue_has_sub;
  logic                                                        issue_has_group;
  logic            [           SUB_W-1:0]                      issue_sub;
  logic            [         GROUP_W-1:0]                      issue_group;
  logic            [           LEN_W-1:0]                      issue_length;
  logic            [SHAPER_PROFILE_W-1:0]                      sub_profile;
  logic            [SHAPER_PROFILE_W-1:0]                      group_profile;

  // sweep
  logic            [         SWEEP_W-1:0]                      sweep_timer_q;
  logic                                                        sweep_due_q;
  logic            [           ROW_W-1:0]                      sweep_row_q;

  // banks
  logic                                                        bank_seen_q;
  logic                                                        copy_wanted_q;
  logic            [         DRAIN_W-1:0]                      drain_q;
  logic                                                        copy_start;
  logic                                                        map_copy_busy;
  logic                                                        profile_hold;
  shaper_profile_t [                 1:0][SHAPER_PROFILES-1:0] profile_rows;
  profile_rate_t   [                 1:0][SHAPER_PROFILES-1:0] profile_rates;
  logic                                                        profile_write_valid;
  logic                                                        profile_write_done;
  logic                                                        map_write_dropped;

  // indirect access
  ind_state_e                                                  ind_state_q;
  ind_req_t                                                    ind_req_q;
  logic                                                        ind_started_q;
  logic                                                        ind_row_sub;
  logic                                                        ind_row_group;
  logic                                                        ind_answer_valid;
  ind_rsp_t                                                    ind_answer;
  logic                                                        read_valid;
  sub_bucket_t                                                 read_sub_state;
  logic            [           TAT_W-1:0]                      read_group_state;
  logic            [           ELEMS-1:0]                      pending;
  logic            [2**$clog2(ELEMS)-1:0]                      pending_code;
  logic            [   $clog2(ELEMS)-1:0]                      pending_committed;
  logic            [   $clog2(ELEMS)-1:0]                      pending_unshaped;
  logic            [   $clog2(ELEMS)-1:0]                      pending_group;
  logic                                                        unused_inputs;

  // wheel and bucket outputs
  logic                                                        sub_file_valid;
  wheel_filing_t                                               sub_file;
  logic                                                        sub_file_now;
  logic                                                        group_file_valid;
  wheel_filing_t                                               group_file;
  logic                                                        file_stale;
  logic                                                        file_overrun;
  logic            [                15:0]                      filed_count;
  logic            [                31:0]                      returned_count;
  logic            [                31:0]                      refiled_count;
  logic            [                31:0]                      merged_count;
  logic            [   WHEEL_INDEX_W-1:0]                      cursor_index;
  logic            [           DUE_W-1:0]                      cursor_lag;
  logic            [                 1:0]                      bucket_corrected;
  logic            [                 1:0]                      bucket_uncorrectable;
  logic            [           SUB_W-1:0]                      bucket_error_sub;
  logic            [         GROUP_W-1:0]                      bucket_error_group;
  logic            [                 1:0]                      wheel_corrected;
  logic            [                 1:0]                      wheel_uncorrectable;
  logic            [           SUB_W+1:0]                      wheel_error_index;
  logic            [                 3:0]                      map_corrected;
  logic            [                 3:0]                      map_uncorrectable;

  // registers
  logic                                                        overhead_q;
  logic            [                31:0]                      charges_q;
  logic            [                31:0]                      rekeys_q;
  logic            [                15:0]                      map_dropped_q;
  logic            [                15:0]                      file_dropped_q;
  logic            [                 3:0]                      write_word;
  logic            [                 3:0]                      read_word;
  logic                                                        write_in_range;
  logic                                                        read_in_range;

  assign unused_inputs = ^{ind_req_q.table_id, ind_req_q.write,
                           ind_req_q.data[IND_DATA_W-1:PROFILE_ROW_W]};

  // ---------------------------------------------------------------------------
  // Initialization
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= bucket_init_done && wheel_init_done && map_init_done;
    end
  end

  assign shaper_init_done = init_done_q;

  // ---------------------------------------------------------------------------
  // Charge buffer and early answers
  // ---------------------------------------------------------------------------

  // The armed commands of sixteen ports opening together come one per cycle
  // while charges issue every second cycle. The buffer takes that burst
  // whole, and its ready holds back the queue table's decision input beyond.
  vhq_shaper_early #(
      .NUM_SUBS    (NUM_SUBS),
      .ISSUE_DEPTH (ISSUE_DEPTH),
      .CHARGE_DEPTH(CHARGE_DEPTH),
      .HEAD_DEPTH  (HEAD_DEPTH)
  ) u_early (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .charge_valid          (charge_valid),
      .charge_ready          (charge_ready),
      .charge                (charge),
      .head_valid            (head_valid),
      .head                  (head),
      .charge_pending        (charge_pending),
      .charge_next           (charge_next),
      .charge_next_early     (charge_next_early),
      .charge_next_generation(charge_next_generation),
      .charge_issue          (issue_charge),
      .head_pending          (head_pending),
      .head_next             (head_next),
      .head_next_generation  (head_next_generation),
      .head_issue            (issue_early),
      .answer_valid          (answer_valid),
      .answer                (answer),
      .early_done_valid      (early_done_valid),
      .early_done            (early_done),
      .settle_valid          (settle_valid),
      .settle_sub            (settle_sub),
      .settle_generation     (settle_generation),
      .settle_early          (settle_early),
      .early_answer_valid    (early_answer_valid),
      .early_answer          (early_answer)
  );

  // ---------------------------------------------------------------------------
  // Issue, one operation every two cycles
  // ---------------------------------------------------------------------------

  // Charges go ahead of heads, so the early answer of a head always counts
  // the charge of the frame before it. Heads come last, so under a full
  // load of decisions neither the sweep nor a table read is starved.
  assign issue_slot = init_done_q && !issued_q;
  assign issue_charge = issue_slot && charge_pending;
  assign issue_read = issue_slot && !issue_charge && (ind_state_q == IND_STATE_READ) &&
      !ind_started_q;
  assign issue_check = issue_slot && !issue_charge && !issue_read && sweep_due_q;
  assign issue_early = issue_slot && !issue_charge && !issue_read && !issue_check && head_pending;
  assign issue_valid = issue_charge || issue_early || issue_read || issue_check;
  assign op_source = issue_charge ? charge_next : head_next;

  always_comb begin
    issue_kind      = OP_CHECK;
    issue_has_sub   = (sweep_row_q < ROW_W'(NUM_SUBS));
    issue_has_group = (sweep_row_q < ROW_W'(NUM_GROUPS));
    issue_sub       = SUB_W'(sweep_row_q);
    issue_group     = GROUP_W'(sweep_row_q);
    issue_length    = op_source.length + (overhead_q ? LEN_W'(WIRE_OVERHEAD_BYTES) : '0);
    if (issue_charge) begin
      issue_kind      = OP_CHARGE;
      issue_has_sub   = 1'b1;
      issue_has_group = 1'b1;
      issue_sub       = charge_next.sub;
      issue_group     = charge_next.group;
    end else if (issue_read) begin
      issue_kind      = OP_READ;
      issue_has_sub   = ind_row_sub;
      issue_has_group = ind_row_group;
      issue_sub       = SUB_W'(ind_req_q.row);
      issue_group     = GROUP_W'(ind_req_q.row - IND_ROW_W'(NUM_SUBS));
    end else if (issue_early) begin
      issue_kind      = OP_EARLY;
      issue_has_sub   = 1'b1;
      issue_has_group = 1'b0;
      issue_sub       = head_next.sub;
      issue_group     = head_next.group;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q      <= 1'b0;
      sweep_timer_q <= '0;
      sweep_due_q   <= 1'b0;
      sweep_row_q   <= '0;
    end else begin
      issued_q      <= issue_valid;
      sweep_timer_q <= sweep_timer_q + 1'b1;
      if (issue_check) begin
        sweep_due_q <= 1'b0;
        sweep_row_q <= (sweep_row_q == ROW_W'(ROWS - 1)) ? '0 : sweep_row_q + 1'b1;
      end else if (sweep_timer_q == '1) begin
        sweep_due_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank copy after a commit
  // ---------------------------------------------------------------------------

  // The copy waits until no decision on the old bank is left upstream, and
  // long enough for a full charge buffer and head queue to issue and read
  // their profiles (two cycles an operation, eight for the profile read).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_seen_q   <= 1'b0;
      copy_wanted_q <= 1'b0;
      drain_q       <= '0;
    end else begin
      bank_seen_q <= active_bank;
      if (bank_seen_q != active_bank) begin
        copy_wanted_q <= 1'b1;
        drain_q       <= DRAIN_W'(DRAIN_CYCLES);
      end else if (copy_start) begin
        copy_wanted_q <= 1'b0;
      end else if (copy_wanted_q && !bank_busy[!active_bank] && (drain_q != '0)) begin
        drain_q <= drain_q - 1'b1;
      end
    end
  end

  assign copy_start   = copy_wanted_q && (drain_q == '0) && (bank_seen_q == active_bank);
  assign profile_hold = commit_busy || copy_wanted_q || map_copy_busy;

  vhq_shaper_prof u_prof (
      .clk          (clk),
      .rst_n        (rst_n),
      .active_bank  (active_bank),
      .copy_valid   (copy_start),
      .write_valid  (profile_write_valid),
      .write_row    (ind_req_q.row[SHAPER_PROFILE_W-1:0]),
      .write_profile(ind_req_q.data[PROFILE_ROW_W-1:0]),
      .write_done   (profile_write_done),
      .profile_rows (profile_rows),
      .profile_rates(profile_rates)
  );

  vhq_shaper_map #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_map (
      .clk                 (clk),
      .rst_n               (rst_n),
      .map_init_done       (map_init_done),
      .active_bank         (active_bank),
      .copy_start          (copy_start),
      .copy_busy           (map_copy_busy),
      .cfg_write_valid     (cfg_write_valid),
      .cfg_write_group     (cfg_write_group),
      .cfg_write_row       (cfg_write_row),
      .cfg_write_profile   (cfg_write_profile),
      .cfg_write_hold      (commit_busy || copy_wanted_q),
      .cfg_write_dropped   (map_write_dropped),
      .lookup_valid        (issue_charge || issue_early),
      .lookup_bank         (op_source.cfg_bank),
      .lookup_sub          (op_source.sub),
      .lookup_group        (op_source.group),
      .lookup_sub_profile  (sub_profile),
      .lookup_group_profile(group_profile),
      .ram_corrected       (map_corrected),
      .ram_uncorrectable   (map_uncorrectable),
      .map_scrub           (shaper_integ_scrub[7:4])
  );

  // ---------------------------------------------------------------------------
  // Forward steps of the time of day
  // ---------------------------------------------------------------------------
  // Found on all 64 bits, two cycles after the step reaches tod_ns. The
  // first time of day after reset is no step.

  logic [TOD_W-1:0] tod_q;
  logic [TOD_W-1:0] tod_prev_q;
  logic [      1:0] tod_seen_q;
  logic             tod_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_q      <= '0;
      tod_prev_q <= '0;
      tod_seen_q <= '0;
      tod_step_q <= 1'b0;
    end else begin
      tod_q      <= tod_ns;
      tod_prev_q <= tod_q;
      tod_seen_q <= {tod_seen_q[0], 1'b1};
      tod_step_q <= tod_seen_q[1] && ((tod_q - tod_prev_q) >= TOD_W'(STEP_NS));
    end
  end

  // ---------------------------------------------------------------------------
  // Buckets and wheel
  // ---------------------------------------------------------------------------

  vhq_shaper_bucket #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_bucket (
      .clk              (clk),
      .rst_n            (rst_n),
      .bucket_init_done (bucket_init_done),
      .op_valid         (issue_valid),
      .op_kind          (issue_kind),
      .op_has_sub       (issue_has_sub),
      .op_has_group     (issue_has_group),
      .op_sub           (issue_sub),
      .op_group         (issue_group),
      .op_port          (op_source.port),
      .op_length        (issue_length),
      .op_bank          (op_source.cfg_bank),
      .op_now           (tod_ns[NOW_W-1:0]),
      .tod_step         (tod_step_q),
      .op_early         (issue_charge ? charge_next_early : EARLY_NONE),
      .op_generation    (issue_charge ? charge_next_generation : head_next_generation),
      .sub_profile      (sub_profile),
      .group_profile    (group_profile),
      .profile_rates    (profile_rates),
      .answer_valid     (answer_valid),
      .answer           (answer),
      .early_done_valid (early_done_valid),
      .early_done       (early_done),
      .settle_valid     (settle_valid),
      .settle_sub       (settle_sub),
      .settle_generation(settle_generation),
      .settle_early     (settle_early),
      .sub_file_valid   (sub_file_valid),
      .sub_file         (sub_file),
      .sub_file_now     (sub_file_now),
      .group_file_valid (group_file_valid),
      .group_file       (group_file),
      .file_stale       (file_stale),
      .read_valid       (read_valid),
      .read_sub_state   (read_sub_state),
      .read_group_state (read_group_state),
      .ram_corrected    (bucket_corrected),
      .ram_uncorrectable(bucket_uncorrectable),
      .ram_error_sub    (bucket_error_sub),
      .ram_error_group  (bucket_error_group),
      .bucket_scrub     (shaper_integ_scrub[1:0])
  );

  vhq_shaper_wheel #(
      .NUM_SUBS  (NUM_SUBS),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_wheel (
      .clk              (clk),
      .rst_n            (rst_n),
      .wheel_init_done  (wheel_init_done),
      .now_slot         (tod_ns[NOW_W-1:SLOT_SHIFT]),
      .tod_step         (tod_step_q),
      .sub_file_valid   (sub_file_valid),
      .sub_file         (sub_file),
      .sub_file_now     (sub_file_now),
      .group_file_valid (group_file_valid),
      .group_file       (group_file),
      .file_stale       (file_stale),
      .file_overrun     (file_overrun),
      .return_valid     (return_valid),
      .return_ready     (return_ready),
      .return_node      (return_node),
      .pending          (pending),
      .filed_count      (filed_count),
      .returned_count   (returned_count),
      .refiled_count    (refiled_count),
      .merged_count     (merged_count),
      .cursor_index     (cursor_index),
      .cursor_lag       (cursor_lag),
      .ram_corrected    (wheel_corrected),
      .ram_uncorrectable(wheel_uncorrectable),
      .ram_error_index  (wheel_error_index),
      .wheel_scrub      (shaper_integ_scrub[3:2])
  );

  // ---------------------------------------------------------------------------
  // Indirect tables
  // ---------------------------------------------------------------------------

  assign ind_row_sub = (ind_req_q.row < IND_ROW_W'(NUM_SUBS));
  assign ind_row_group = !ind_row_sub && (ind_req_q.row < IND_ROW_W'(NUM_SUBS + NUM_GROUPS));

  // Indexed over every code of an element number, so no read passes the end
  assign pending_code = (2 ** $clog2(ELEMS))'(pending);
  assign pending_committed = $clog2(ELEMS)'(ind_req_q.row);
  assign pending_unshaped = $clog2(ELEMS)'(ind_req_q.row) + $clog2(ELEMS)'(NUM_SUBS);
  assign pending_group = $clog2(ELEMS)'(ind_req_q.row) + $clog2(ELEMS)'(NUM_SUBS);

  assign profile_write_valid = (ind_state_q == IND_PROFILE_WRITE) && !ind_started_q &&
      !profile_hold;

  always_comb begin
    ind_answer_valid = 1'b0;
    ind_answer       = '0;
    if (csr_shaper_ind_valid && (ind_state_q == IND_IDLE)) begin
      unique case (csr_shaper_ind.table_id)
        TBL_SHAPER_PROF, TBL_SHAPER_PROF_ACT: begin
          if (csr_shaper_ind.row >= IND_ROW_W'(SHAPER_PROFILES) ||
              (csr_shaper_ind.write && (csr_shaper_ind.table_id == TBL_SHAPER_PROF_ACT))) begin
            ind_answer_valid = 1'b1;
            ind_answer.error = 1'b1;
          end else if (!csr_shaper_ind.write) begin
            ind_answer_valid = 1'b1;
            ind_answer.data  = IND_DATA_W'(profile_rows[(csr_shaper_ind.table_id ==
                TBL_SHAPER_PROF_ACT) ? active_bank : !active_bank]
                [csr_shaper_ind.row[SHAPER_PROFILE_W-1:0]]);
          end
        end
        TBL_SHAPER_STATE: begin
          if (csr_shaper_ind.write ||
              (csr_shaper_ind.row >= IND_ROW_W'(NUM_SUBS + NUM_GROUPS))) begin
            ind_answer_valid = 1'b1;
            ind_answer.error = 1'b1;
          end
        end
        default: begin
          ind_answer_valid = 1'b1;
          ind_answer.error = 1'b1;
        end
      endcase
    end else if (profile_write_done) begin
      ind_answer_valid = 1'b1;
    end else if (read_valid && (ind_state_q == IND_STATE_READ)) begin
      ind_answer_valid = 1'b1;
      if (ind_row_sub) begin
        ind_answer.data = IND_DATA_W'({
          pending_code[pending_unshaped], pending_code[pending_committed], read_sub_state
        });
      end else begin
        ind_answer.data = IND_DATA_W'({pending_code[pending_group], read_group_state});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_state_q   <= IND_IDLE;
      ind_started_q <= 1'b0;
    end else begin
      unique case (ind_state_q)
        IND_IDLE: begin
          ind_started_q <= 1'b0;
          if (csr_shaper_ind_valid && !ind_answer_valid) begin
            ind_state_q <= csr_shaper_ind.write ? IND_PROFILE_WRITE : IND_STATE_READ;
          end
        end
        IND_PROFILE_WRITE: begin
          if (profile_write_valid) begin
            ind_started_q <= 1'b1;
          end
          if (profile_write_done) begin
            ind_state_q <= IND_IDLE;
          end
        end
        default: begin
          if (issue_read) begin
            ind_started_q <= 1'b1;
          end
          if (read_valid) begin
            ind_state_q <= IND_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (csr_shaper_ind_valid && (ind_state_q == IND_IDLE)) begin
      ind_req_q <= csr_shaper_ind;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shaper_csr_ind_valid <= 1'b0;
      shaper_csr_ind       <= '0;
    end else begin
      shaper_csr_ind_valid <= ind_answer_valid;
      if (ind_answer_valid) begin
        shaper_csr_ind <= ind_answer;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit registers
  // ---------------------------------------------------------------------------

  assign write_word = 4'(csr_shaper_reg.write_addr - UREG_SHAPER_BASE);
  assign read_word = 4'(csr_shaper_reg.read_addr - UREG_SHAPER_BASE);
  assign write_in_range = (csr_shaper_reg.write_addr >= UREG_SHAPER_BASE) &&
      (csr_shaper_reg.write_addr < UREG_SHAPER_BASE + UNIT_REG_W'(REG_WORDS));
  assign read_in_range  = (csr_shaper_reg.read_addr >= UREG_SHAPER_BASE) &&
      (csr_shaper_reg.read_addr < UREG_SHAPER_BASE + UNIT_REG_W'(REG_WORDS));

  always_comb begin
    shaper_csr_reg           = '0;
    shaper_csr_reg.write_hit = csr_shaper_reg.write_valid && write_in_range;
    shaper_csr_reg.read_hit  = read_in_range;
    if (read_in_range) begin
      unique case (read_word)
        REG_CTRL: shaper_csr_reg.read_data = 32'(overhead_q);
        REG_STATUS:
        shaper_csr_reg.read_data = {6'd0, cursor_index, 15'd0, copy_wanted_q || map_copy_busy};
        REG_FILED: shaper_csr_reg.read_data = 32'(filed_count);
        REG_LAG: shaper_csr_reg.read_data = 32'(cursor_lag);
        REG_RETURNS: shaper_csr_reg.read_data = returned_count;
        REG_REFILES: shaper_csr_reg.read_data = refiled_count;
        REG_MERGED: shaper_csr_reg.read_data = merged_count;
        REG_CHARGES: shaper_csr_reg.read_data = charges_q;
        REG_DROPPED: shaper_csr_reg.read_data = {file_dropped_q, map_dropped_q};
        REG_REKEYS: shaper_csr_reg.read_data = rekeys_q;
        default: shaper_csr_reg.read_data = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overhead_q     <= 1'b1;
      charges_q      <= '0;
      rekeys_q       <= '0;
      map_dropped_q  <= '0;
      file_dropped_q <= '0;
    end else begin
      if (csr_shaper_reg.write_valid && write_in_range && (write_word == REG_CTRL) &&
          csr_shaper_reg.write_strb[0]) begin
        overhead_q <= csr_shaper_reg.write_data[0];
      end
      if (issue_charge) begin
        charges_q <= charges_q + 1'b1;
      end
      if (return_valid && return_ready && (return_node.kind == RETURN_SUB_COMMITTED) &&
          (rekeys_q != '1)) begin
        rekeys_q <= rekeys_q + 1'b1;
      end
      if (map_write_dropped && (map_dropped_q != '1)) begin
        map_dropped_q <= map_dropped_q + 1'b1;
      end
      if (file_overrun && (file_dropped_q != '1)) begin
        file_dropped_q <= file_dropped_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Errors and interrupt
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shaper_errlog_valid <= 1'b0;
      shaper_errlog_rec   <= '0;
      shaper_csr_irq      <= '0;
    end else begin
      shaper_errlog_valid      <= 1'b1;
      shaper_errlog_rec.source <= SRC_SHAPER;
      shaper_csr_irq           <= '0;
      if (|wheel_uncorrectable || file_overrun) begin
        shaper_errlog_rec.cause <= ERR_SHAPER_WHEEL;
        shaper_errlog_rec.ram <= wheel_uncorrectable[1] ? RAM_ELEMENTS : RAM_SLOT_HEADS;
        shaper_errlog_rec.index <= QUEUE_W'(wheel_error_index);
        shaper_csr_irq[IRQ_CAUSE_SHAPER] <= 1'b1;
      end else if (|bucket_uncorrectable) begin
        shaper_errlog_rec.cause <= ERR_RAM_UNCORRECTED;
        shaper_errlog_rec.ram <= bucket_uncorrectable[0] ? RAM_SUB_BUCKETS : RAM_GROUP_BUCKETS;
        shaper_errlog_rec.index <= bucket_uncorrectable[0] ? QUEUE_W'(bucket_error_sub) :
            QUEUE_W'(bucket_error_group);
      end else if (|map_uncorrectable) begin
        shaper_errlog_rec.cause <= ERR_RAM_UNCORRECTED;
        shaper_errlog_rec.ram   <= RAM_MAP;
        shaper_errlog_rec.index <= '0;
      end else if (|bucket_corrected || |wheel_corrected || |map_corrected) begin
        shaper_errlog_rec.cause <= ERR_RAM_CORRECTED;
        shaper_errlog_rec.ram   <= (|bucket_corrected) ? RAM_SUB_BUCKETS :
            (|wheel_corrected) ? RAM_SLOT_HEADS : RAM_MAP;
        shaper_errlog_rec.index <= '0;
      end else begin
        shaper_errlog_valid <= 1'b0;
      end
      if (map_write_dropped) begin
        shaper_csr_irq[IRQ_CAUSE_SHAPER] <= 1'b1;
      end
    end
  end

endmodule
