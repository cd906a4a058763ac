// =============================================================================
// vhq_reconf_charge.sv
// Group charged with each subscriber's class backlog
// =============================================================================

module vhq_reconf_charge
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_SUBS = 2048
) (
    input  logic               clk,
    input  logic               rst_n,
    // class backlog changes of the class selector
    input  logic               csel_port_backlog_valid,
    input  logic [GROUP_W-1:0] csel_port_backlog_group,
    input  logic [CLASS_W-1:0] csel_port_backlog_cls,
    input  logic               csel_port_backlog_up,
    input  logic [  SUB_W-1:0] csel_port_backlog_sub,
    // subscriber handed to another group by a refile
    input  logic               rebuild_charge_valid,
    output logic               charge_rebuild_ready,
    input  logic [  SUB_W-1:0] rebuild_charge_sub,
    input  logic [GROUP_W-1:0] rebuild_charge_group,
    output logic               charge_rebuild_busy,
    // changes of the per-group counts
    output logic               charge_valid,
    output logic [GROUP_W-1:0] charge_group,
    output logic [CLASS_W-1:0] charge_cls,
    output logic               charge_up
);

  localparam int unsigned SUB_INDEX_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned FORWARD_DEPTH = 2;

  // Every announced class of a subscriber is counted in one group, the
  // group of its first announced class
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [CLASSES-1:0] announced;
  } charge_entry_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic                                               take_move;
  logic                                               rd_en;
  logic          [SUB_INDEX_W-1:0]                    rd_sub;
  charge_entry_t                                      rd_entry;
  logic                                               rd_corrected;
  logic                                               rd_lost;
  logic                                               init_done;
  vhq_ram_pkg::scrub_report_t                         scrub_report;

  logic                                               look_valid_q;
  logic                                               look_move_q;
  logic          [    GROUP_W-1:0]                    look_group_q;
  logic          [    CLASS_W-1:0]                    look_cls_q;
  logic                                               look_up_q;
  logic          [SUB_INDEX_W-1:0]                    look_sub_q;
  charge_entry_t                                      look_entry;
  charge_entry_t                                      look_next;
  logic                                               look_event;
  logic          [    GROUP_W-1:0]                    look_charged;

  logic          [FORWARD_DEPTH-1:0]                  forward_valid_q;
  logic          [FORWARD_DEPTH-1:0][SUB_INDEX_W-1:0] forward_sub_q;
  charge_entry_t [FORWARD_DEPTH-1:0]                  forward_entry_q;

  logic          [    CLASSES-1:0]                    move_mask_q;
  logic          [    GROUP_W-1:0]                    move_from_q;
  logic          [    GROUP_W-1:0]                    move_to_q;
  logic                                               move_down_q;
  logic          [    CLASSES-1:0]                    move_pick;
  logic          [    CLASS_W-1:0]                    move_cls;
  logic                                               move_emit;

  logic                                               unused_ram;
  assign unused_ram = ^{rd_corrected, rd_lost, init_done, scrub_report};

  // ---------------------------------------------------------------------------
  // Entry read
  // ---------------------------------------------------------------------------
  // A hand-off is read in a cycle without a class selector change, and one
  // at a time.

  assign charge_rebuild_ready = !csel_port_backlog_valid && !look_valid_q &&
      (move_mask_q == '0);
  assign take_move = rebuild_charge_valid && charge_rebuild_ready;
  assign charge_rebuild_busy = (look_valid_q && look_move_q) || (move_mask_q != '0);

  assign rd_en = csel_port_backlog_valid || take_move;
  assign rd_sub = csel_port_backlog_valid ? SUB_INDEX_W'(csel_port_backlog_sub) :
      SUB_INDEX_W'(rebuild_charge_sub);

  vhq_ram_1r1w #(
      .DEPTH(NUM_SUBS),
      .WIDTH($bits(charge_entry_t))
  ) u_entry (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (rd_en),
      .rd_addr         (rd_sub),
      .rd_data         (rd_entry),
      .rd_corrected    (rd_corrected),
      .rd_uncorrectable(rd_lost),
      .wr_en           (look_valid_q),
      .wr_addr         (look_sub_q),
      .wr_data         (look_next),
      .init_done       (init_done),
      .scrub_report    (scrub_report)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
      look_move_q  <= 1'b0;
    end else begin
      look_valid_q <= rd_en;
      look_move_q  <= !csel_port_backlog_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      look_sub_q   <= rd_sub;
      look_group_q <= csel_port_backlog_valid ? csel_port_backlog_group : rebuild_charge_group;
      look_cls_q   <= csel_port_backlog_cls;
      look_up_q    <= csel_port_backlog_up;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------
  // The entries written in the last two cycles stand for the RAM's answer.
  // A change of a class that the subscriber has not announced is counted
  // in the record's group, as the counts alone would.

  always_comb begin
    look_entry = rd_entry;
    for (int slot = FORWARD_DEPTH - 1; slot >= 0; slot--) begin
      if (forward_valid_q[slot] && (forward_sub_q[slot] == look_sub_q)) begin
        look_entry = forward_entry_q[slot];
      end
    end
  end

  assign look_event = look_valid_q && !look_move_q;

  always_comb begin
    look_next    = look_entry;
    look_charged = look_group_q;
    if (look_move_q) begin
      look_next.group = look_group_q;
    end else if (look_up_q) begin
      if (look_entry.announced != '0) begin
        look_charged = look_entry.group;
      end else begin
        look_next.group = look_group_q;
      end
      look_next.announced[look_cls_q] = 1'b1;
    end else begin
      if (look_entry.announced[look_cls_q]) begin
        look_charged = look_entry.group;
      end
      look_next.announced[look_cls_q] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid_q <= '0;
    end else begin
      forward_valid_q <= {forward_valid_q[FORWARD_DEPTH-2:0], look_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    forward_sub_q   <= {forward_sub_q[FORWARD_DEPTH-2:0], look_sub_q};
    forward_entry_q <= {forward_entry_q[FORWARD_DEPTH-2:0], look_next};
  end

  // ---------------------------------------------------------------------------
  // Hand-off
  // ---------------------------------------------------------------------------
  // Each announced class is counted up in the new group and then down in the
  // old one, in cycles that the class selector leaves free.

  assign move_pick = move_mask_q & (~move_mask_q + 1'b1);
  assign move_emit = !look_event && (move_mask_q != '0);

  always_comb begin
    move_cls = '0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (move_pick[cls]) begin
        move_cls = CLASS_W'(cls);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_mask_q <= '0;
      move_from_q <= '0;
      move_to_q   <= '0;
      move_down_q <= 1'b0;
    end else if (look_valid_q && look_move_q) begin
      move_mask_q <= (look_entry.group == look_group_q) ? '0 : look_entry.announced;
      move_from_q <= look_entry.group;
      move_to_q   <= look_group_q;
      move_down_q <= 1'b0;
    end else if (move_emit) begin
      move_down_q <= !move_down_q;
      if (move_down_q) begin
        move_mask_q <= move_mask_q & ~move_pick;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Count changes
  // ---------------------------------------------------------------------------

  assign charge_valid = look_event || move_emit;
  assign charge_group = look_event ? look_charged : (move_down_q ? move_from_q : move_to_q);
  assign charge_cls   = look_event ? look_cls_q : move_cls;
  assign charge_up    = look_event ? look_up_q : !move_down_q;

endmodule
