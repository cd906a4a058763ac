// =============================================================================
// vhq_integ_watch.sv
// Starvation watchdog over backlogged, allowed groups
// =============================================================================

module vhq_integ_watch
  import vhq_pkg::*;
  import vhq_ram_pkg::*;
  import vhq_integ_pkg::*;
#(
    parameter  int unsigned NUM_PORTS       = 16,
    parameter  int unsigned GROUPS_PER_PORT = 16,
    localparam int unsigned NUM_GROUPS      = NUM_PORTS * GROUPS_PER_PORT
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    output logic                                              watch_init_done,
    input  logic          [         LIMIT_W-1:0]              watchdog_limit,
    // decisions and backlog changes
    input  logic                                              decide_valid,
    input  logic          [         GROUP_W-1:0]              decide_group,
    input  logic                                              csel_port_backlog_valid,
    input  logic          [         GROUP_W-1:0]              csel_port_backlog_group,
    input  logic          [         CLASS_W-1:0]              csel_port_backlog_cls,
    input  logic                                              csel_port_backlog_up,
    input  logic          [       NUM_PORTS-1:0]              port_xoff,
    input  logic          [       NUM_PORTS-1:0][CLASSES-1:0] pfc_pause,
    input  logic          [       NUM_PORTS-1:0]              gate_integ_gated,
    input  logic          [       NUM_PORTS-1:0][CLASSES-1:0] gate_integ_open,
    input  logic                                              shaper_integ_mark_valid,
    input  logic          [         GROUP_W-1:0]              shaper_integ_mark_group,
    input  logic                                              shaper_integ_return_valid,
    input  logic          [         GROUP_W-1:0]              shaper_integ_return_group,
    // records
    output logic                                              watch_report_valid,
    output err_rec_t                                          watch_report_rec,
    output logic                                              backlog_ram_valid,
    output err_rec_t                                          backlog_ram_rec,
    output logic                                              age_ram_valid,
    output err_rec_t                                          age_ram_rec,
    // scrub reports, backlog then age
    output scrub_report_t [SCRUB_INTEG_RAMS-1:0]              watch_scrub
);

  localparam int unsigned ROW_ADDR_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned BACKLOG_W = SUB_W + 1;
  localparam int unsigned BACKLOG_ROW_W = CLASSES * BACKLOG_W;
  localparam int unsigned SWEEP_W = ROW_ADDR_W;
  localparam int unsigned SWEEP = 1 << SWEEP_W;
  localparam int unsigned AGE_W = LIMIT_W - SWEEP_W + 1;
  localparam int unsigned AGE_ROW_W = AGE_W + 1;

  typedef logic [CLASSES-1:0][BACKLOG_W-1:0] backlog_row_t;

  typedef struct packed {
    logic             reported;
    logic [AGE_W-1:0] age;
  } age_row_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // backlog counts
  logic                                       backlog_init_done;
  logic                                       backlog_take;
  logic                                       backlog_rd_corrected;
  logic                                       backlog_rd_uncorrectable;
  backlog_row_t                               backlog_rd_data;
  logic                                       event_valid_q;
  logic         [   GROUP_W-1:0]              event_group_q;
  logic         [   CLASS_W-1:0]              event_cls_q;
  logic                                       event_up_q;
  logic                                       event_from_write_q;
  logic                                       event_from_written_q;
  backlog_row_t                               event_base;
  backlog_row_t                               event_row;
  logic                                       write_valid_q;
  logic         [   GROUP_W-1:0]              write_group_q;
  backlog_row_t                               write_row_q;
  backlog_row_t                               written_row_q;
  logic         [NUM_GROUPS-1:0][CLASSES-1:0] mask_q;

  // waiting windows
  logic         [NUM_GROUPS-1:0]              group_waiting;
  logic         [NUM_GROUPS-1:0]              group_shaped_q;
  logic         [NUM_GROUPS-1:0]              served_seen_q;
  logic         [NUM_GROUPS-1:0]              blocked_seen_q;
  logic         [NUM_GROUPS-1:0]              visit_clear;

  // age sweep
  logic                                       age_init_done;
  logic         [   SWEEP_W-1:0]              sweep_q;
  logic                                       sweep_rd_en;
  logic                                       age_rd_corrected;
  logic                                       age_rd_uncorrectable;
  age_row_t                                   age_rd_data;
  logic                                       visit_valid_q;
  logic         [ROW_ADDR_W-1:0]              visit_group_q;
  logic                                       judge_valid_q;
  logic         [ROW_ADDR_W-1:0]              judge_group_q;
  age_row_t                                   judge_row_q;
  logic                                       judge_restart_q;
  age_row_t                                   judge_next;
  logic                                       judge_fire;
  logic                                       update_valid_q;
  logic         [ROW_ADDR_W-1:0]              update_group_q;
  age_row_t                                   update_row_q;
  logic                                       update_fire_q;

  // limit in sweeps
  logic         [     LIMIT_W:0]              limit_round_q;
  logic                                       limit_off_q;
  logic         [     AGE_W-1:0]              threshold_q;

  assign watch_init_done = backlog_init_done && age_init_done;

  // ---------------------------------------------------------------------------
  // Backlog counts per (group, class)
  // ---------------------------------------------------------------------------
  // A change reads its row on entry, steps one count in the next cycle and
  // writes the row in the cycle after. The two rows still on their way to the
  // RAM are forwarded to a change of the same group.

  assign backlog_take = csel_port_backlog_valid && backlog_init_done &&
      (32'(csel_port_backlog_group) < NUM_GROUPS);

  vhq_ram_1r1w #(
      .DEPTH (NUM_GROUPS),
      .WIDTH (BACKLOG_ROW_W),
      .MIRROR(0),
      .SCRUB (1)
  ) u_backlog (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (backlog_take),
      .rd_addr         (ROW_ADDR_W'(csel_port_backlog_group)),
      .rd_data         (backlog_rd_data),
      .rd_corrected    (backlog_rd_corrected),
      .rd_uncorrectable(backlog_rd_uncorrectable),
      .wr_en           (write_valid_q),
      .wr_addr         (ROW_ADDR_W'(write_group_q)),
      .wr_data         (write_row_q),
      .init_done       (backlog_init_done),
      .scrub_report    (watch_scrub[0])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q        <= 1'b0;
      event_group_q        <= '0;
      event_cls_q          <= '0;
      event_up_q           <= 1'b0;
      event_from_write_q   <= 1'b0;
      event_from_written_q <= 1'b0;
    end else begin
      event_valid_q <= backlog_take;
      if (backlog_take) begin
        event_group_q        <= csel_port_backlog_group;
        event_cls_q          <= csel_port_backlog_cls;
        event_up_q           <= csel_port_backlog_up;
        event_from_write_q   <= event_valid_q && (event_group_q == csel_port_backlog_group);
        event_from_written_q <= write_valid_q && (write_group_q == csel_port_backlog_group);
      end
    end
  end

  always_comb begin
    if (event_from_write_q) begin
      event_base = write_row_q;
    end else if (event_from_written_q) begin
      event_base = written_row_q;
    end else begin
      event_base = backlog_rd_data;
    end
  end

  // A count that would wrap is left as it is
  always_comb begin
    event_row = event_base;
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (CLASS_W'(cls) == event_cls_q) begin
        if (event_up_q && (event_base[cls] != '1)) begin
          event_row[cls] = event_base[cls] + 1'b1;
        end else if (!event_up_q && (event_base[cls] != '0)) begin
          event_row[cls] = event_base[cls] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_group_q <= '0;
      write_row_q   <= '0;
      written_row_q <= '0;
    end else begin
      write_valid_q <= event_valid_q;
      if (event_valid_q) begin
        write_group_q <= event_group_q;
        write_row_q   <= event_row;
      end
      if (write_valid_q) begin
        written_row_q <= write_row_q;
      end
    end
  end

  // Classes with backlog, one bit per (group, class)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (write_valid_q) begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (write_group_q == GROUP_W'(group)) begin
          for (int cls = 0; cls < CLASSES; cls++) begin
            mask_q[group][cls] <= (write_row_q[cls] != '0);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_ram_valid <= 1'b0;
      backlog_ram_rec   <= '0;
    end else begin
      backlog_ram_valid <= event_valid_q && (backlog_rd_corrected || backlog_rd_uncorrectable);
      backlog_ram_rec.cause <= backlog_rd_uncorrectable ? ERR_RAM_UNCORRECTED : ERR_RAM_CORRECTED;
      backlog_ram_rec.source <= SRC_INTEG;
      backlog_ram_rec.ram <= IRAM_BACKLOG;
      backlog_ram_rec.index <= QUEUE_W'(event_group_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Waiting windows
  // ---------------------------------------------------------------------------
  // Between two visits a group collects whether it was served and whether it
  // was ever not waiting. It is not waiting while its port is in XOFF or it
  // has no backlog in a class free of pause.

  // A shaped group is marked by the shaper's answer and cleared by its
  // return, as the port stage does, and a gated port allows only its open
  // classes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_shaped_q <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (shaper_integ_mark_valid && (shaper_integ_mark_group == GROUP_W'(group))) begin
          group_shaped_q[group] <= 1'b1;
        end else if (shaper_integ_return_valid &&
                     (shaper_integ_return_group == GROUP_W'(group))) begin
          group_shaped_q[group] <= 1'b0;
        end
      end
    end
  end

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    localparam int unsigned PORT = group / GROUPS_PER_PORT;

    logic [CLASSES-1:0] class_allowed;

    assign class_allowed = ~pfc_pause[PORT] & (gate_integ_gated[PORT] ? gate_integ_open[PORT] : '1);
    assign group_waiting[group] = !port_xoff[PORT] && !group_shaped_q[group] &&
        |(mask_q[group] & class_allowed);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        served_seen_q[group]  <= 1'b0;
        blocked_seen_q[group] <= 1'b0;
      end else begin
        served_seen_q[group] <= (served_seen_q[group] && !visit_clear[group]) ||
            (decide_valid && (decide_group == GROUP_W'(group)));
        blocked_seen_q[group] <= (blocked_seen_q[group] && !visit_clear[group]) ||
            !group_waiting[group];
      end
    end

    assign visit_clear[group] = visit_valid_q && (visit_group_q == ROW_ADDR_W'(group));
  end

  // ---------------------------------------------------------------------------
  // Limit in sweeps
  // ---------------------------------------------------------------------------
  // A group is judged once per sweep of SWEEP cycles. It is reported when it
  // has waited through ceil(limit / SWEEP) whole sweeps, which is at least the
  // limit and at most two sweeps more.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_round_q <= '0;
      limit_off_q   <= 1'b1;
      threshold_q   <= '0;
    end else begin
      limit_round_q <= (LIMIT_W + 1)'(watchdog_limit) + (LIMIT_W + 1)'(SWEEP - 1);
      limit_off_q   <= (watchdog_limit == '0);
      threshold_q   <= AGE_W'(limit_round_q >> SWEEP_W) - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Age sweep
  // ---------------------------------------------------------------------------

  vhq_ram_1r1w #(
      .DEPTH (NUM_GROUPS),
      .WIDTH (AGE_ROW_W),
      .MIRROR(0),
      .SCRUB (1)
  ) u_age (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (sweep_rd_en),
      .rd_addr         (ROW_ADDR_W'(sweep_q)),
      .rd_data         (age_rd_data),
      .rd_corrected    (age_rd_corrected),
      .rd_uncorrectable(age_rd_uncorrectable),
      .wr_en           (update_valid_q),
      .wr_addr         (update_group_q),
      .wr_data         (update_row_q),
      .init_done       (age_init_done),
      .scrub_report    (watch_scrub[1])
  );

  assign sweep_rd_en = age_init_done && (32'(sweep_q) < NUM_GROUPS);

  // Visit: read the age, take the window flags of the group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q       <= '0;
      visit_valid_q <= 1'b0;
      visit_group_q <= '0;
    end else begin
      if (age_init_done) begin
        sweep_q <= sweep_q + 1'b1;
      end
      visit_valid_q <= sweep_rd_en;
      if (sweep_rd_en) begin
        visit_group_q <= ROW_ADDR_W'(sweep_q);
      end
    end
  end

  // Judge: a served, blocked or damaged window, or a limit of zero, restarts
  // the age
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_valid_q   <= 1'b0;
      judge_group_q   <= '0;
      judge_row_q     <= '0;
      judge_restart_q <= 1'b0;
      age_ram_valid   <= 1'b0;
      age_ram_rec     <= '0;
    end else begin
      judge_valid_q <= visit_valid_q;
      age_ram_valid <= visit_valid_q && (age_rd_corrected || age_rd_uncorrectable);
      if (visit_valid_q) begin
        judge_group_q <= visit_group_q;
        judge_row_q <= age_rd_data;
        judge_restart_q <= served_seen_q[visit_group_q] || blocked_seen_q[visit_group_q] ||
            age_rd_uncorrectable || limit_off_q;
        age_ram_rec.cause <= age_rd_uncorrectable ? ERR_RAM_UNCORRECTED : ERR_RAM_CORRECTED;
        age_ram_rec.source <= SRC_INTEG;
        age_ram_rec.ram <= IRAM_AGE;
        age_ram_rec.index <= QUEUE_W'(visit_group_q);
      end
    end
  end

  assign judge_fire = !judge_restart_q && !judge_row_q.reported && (judge_row_q.age >= threshold_q);

  always_comb begin
    if (judge_restart_q) begin
      judge_next = '0;
    end else begin
      judge_next.reported = judge_row_q.reported || judge_fire;
      judge_next.age      = (judge_row_q.age == '1) ? judge_row_q.age : judge_row_q.age + 1'b1;
    end
  end

  // Update: write the age back and report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
      update_group_q <= '0;
      update_row_q   <= '0;
      update_fire_q  <= 1'b0;
    end else begin
      update_valid_q <= judge_valid_q;
      update_fire_q  <= judge_valid_q && judge_fire;
      if (judge_valid_q) begin
        update_group_q <= judge_group_q;
        update_row_q   <= judge_next;
      end
    end
  end

  assign watch_report_valid      = update_fire_q;
  assign watch_report_rec.cause  = ERR_WATCHDOG;
  assign watch_report_rec.source = SRC_INTEG;
  assign watch_report_rec.ram    = IRAM_NONE;
  assign watch_report_rec.index  = QUEUE_W'(update_group_q);

endmodule
