// =============================================================================
// vhq_head_mirror.sv
// Mirrored head-length table, eight subscribers per row
// =============================================================================

module vhq_head_mirror
  import vhq_pkg::*;
  import vhq_integ_rebuild_pkg::*;
#(
    parameter  int unsigned NUM_SUBS = 2048,
    localparam int unsigned ROWS     = mirror_rows(NUM_SUBS),
    localparam int unsigned ROW_W    = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    output logic                                          mirror_init_done,
    // records taken by the group structures
    input  logic                                          route_mirror_valid,
    input  sub_head_t                                     route_mirror_head,
    // scan reads, data in the next cycle
    input  logic                                          rebuild_mirror_rd_en,
    input  logic                       [       ROW_W-1:0] rebuild_mirror_row,
    output mirror_slot_t               [MIRROR_SLOTS-1:0] mirror_rebuild_slots,
    output logic                       [MIRROR_SLOTS-1:0] mirror_rebuild_lost,
    output logic                       [MIRROR_SLOTS-1:0] mirror_rebuild_corrected,
    // background scrub of every slot RAM
    output vhq_ram_pkg::scrub_report_t [MIRROR_SLOTS-1:0] mirror_loc_scrub
);

  localparam int unsigned DATA_W = $bits(mirror_slot_t);

  // ---------------------------------------------------------------------------
  // Slot written by a record
  // ---------------------------------------------------------------------------
  // A subscriber is held by its group's structure from an activation until
  // a served record or reselect without a head. A record marked shaped takes
  // it out, and a re-key leaves the slot as it is.

  logic                     write_valid;
  logic         [ROW_W-1:0] write_row;
  logic         [      2:0] write_slot;
  mirror_slot_t             write_data;
  logic                     unused_fields;

  assign unused_fields = ^{route_mirror_head.decide.port, route_mirror_head.decide.cls,
                           route_mirror_head.decide.length, route_mirror_head.decide.tier,
                           route_mirror_head.decide.cfg_bank, route_mirror_head.head.sub,
                           route_mirror_head.stamps, route_mirror_head.recip_weight,
                           route_mirror_head.quantum, route_mirror_head.quantum_recip};

  always_comb begin
    write_data        = '0;
    write_data.group  = route_mirror_head.decide.group;
    write_data.cls    = route_mirror_head.head.cls;
    write_data.length = route_mirror_head.head.length;
    write_data.tier   = route_mirror_head.head.tier;
    write_valid       = route_mirror_valid;
    unique case (route_mirror_head.kind)
      SUB_EV_ACTIVATE: write_data.member = !route_mirror_head.shaped;
      SUB_EV_SERVED: write_data.member = route_mirror_head.head.valid && !route_mirror_head.shaped;
      SUB_EV_RESELECT: write_data.member = route_mirror_head.head.valid;
      default: write_valid = 1'b0;
    endcase
  end

  assign write_row  = ROW_W'(route_mirror_head.decide.sub >> 3);
  assign write_slot = route_mirror_head.decide.sub[2:0];

  // ---------------------------------------------------------------------------
  // Slot RAMs
  // ---------------------------------------------------------------------------
  // One RAM per slot position keeps a SECDED code per subscriber, and lets a
  // record write its slot without reading the row.

  logic [MIRROR_SLOTS-1:0] slot_init_done;

  for (genvar slot = 0; slot < MIRROR_SLOTS; slot++) begin : g_slot
    logic [DATA_W-1:0] slot_rd_data;

    vhq_ram_1r1w #(
        .DEPTH (ROWS),
        .WIDTH (DATA_W),
        .MIRROR(1),
        .SCRUB (1)
    ) u_ram (
        .clk             (clk),
        .rst_n           (rst_n),
        .rd_en           (rebuild_mirror_rd_en),
        .rd_addr         (rebuild_mirror_row),
        .rd_data         (slot_rd_data),
        .rd_corrected    (mirror_rebuild_corrected[slot]),
        .rd_uncorrectable(mirror_rebuild_lost[slot]),
        .wr_en           (write_valid && (write_slot == 3'(slot))),
        .wr_addr         (write_row),
        .wr_data         (write_data),
        .init_done       (slot_init_done[slot]),
        .scrub_report    (mirror_loc_scrub[slot])
    );

    assign mirror_rebuild_slots[slot] = mirror_slot_t'(slot_rd_data);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_init_done <= 1'b0;
    end else begin
      mirror_init_done <= &slot_init_done;
    end
  end

endmodule
