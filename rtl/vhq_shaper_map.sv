// =============================================================================
// vhq_shaper_map.sv
// Banked profile numbers of subscribers and groups
// =============================================================================

module vhq_shaper_map
  import vhq_pkg::*;
  import vhq_shaper_pkg::*;
#(
    parameter int unsigned NUM_SUBS   = 2048,
    parameter int unsigned NUM_GROUPS = 256
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    output logic                                              map_init_done,
    input  logic                                              active_bank,
    input  logic                                              copy_start,
    output logic                                              copy_busy,
    // profile numbers written to the shadow configuration
    input  logic                                              cfg_write_valid,
    input  logic                                              cfg_write_group,
    input  logic                       [           SUB_W-1:0] cfg_write_row,
    input  logic                       [SHAPER_PROFILE_W-1:0] cfg_write_profile,
    input  logic                                              cfg_write_hold,
    output logic                                              cfg_write_dropped,
    // lookup, answered in the next cycle
    input  logic                                              lookup_valid,
    input  logic                                              lookup_bank,
    input  logic                       [           SUB_W-1:0] lookup_sub,
    input  logic                       [         GROUP_W-1:0] lookup_group,
    output logic                       [SHAPER_PROFILE_W-1:0] lookup_sub_profile,
    output logic                       [SHAPER_PROFILE_W-1:0] lookup_group_profile,
    // RAM errors
    output logic                       [                 3:0] ram_corrected,
    output logic                       [                 3:0] ram_uncorrectable,
    output vhq_ram_pkg::scrub_report_t [                 3:0] map_scrub
);

  localparam int unsigned SUB_ADDR_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned GROUP_ADDR_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned ROWS = (NUM_SUBS > NUM_GROUPS) ? NUM_SUBS : NUM_GROUPS;
  localparam int unsigned ROW_W = $clog2(ROWS + 1);
  localparam int unsigned HELD_MAX = 4;
  localparam int unsigned HELD_W = $clog2(HELD_MAX + 1);

  typedef struct packed {
    logic                        group;
    logic [SUB_W-1:0]            row;
    logic [SHAPER_PROFILE_W-1:0] profile;
  } map_write_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic       [         1:0]                       sub_rd_en;
  logic       [         1:0][      SUB_ADDR_W-1:0] sub_rd_addr;
  logic       [         1:0][SHAPER_PROFILE_W-1:0] sub_rd_data;
  logic       [         1:0]                       sub_wr_en;
  logic       [         1:0][      SUB_ADDR_W-1:0] sub_wr_addr;
  logic       [         1:0][SHAPER_PROFILE_W-1:0] sub_wr_data;
  logic       [         1:0]                       group_rd_en;
  logic       [         1:0][    GROUP_ADDR_W-1:0] group_rd_addr;
  logic       [         1:0][SHAPER_PROFILE_W-1:0] group_rd_data;
  logic       [         1:0]                       group_wr_en;
  logic       [         1:0][    GROUP_ADDR_W-1:0] group_wr_addr;
  logic       [         1:0][SHAPER_PROFILE_W-1:0] group_wr_data;
  logic       [         1:0]                       sub_init_done;
  logic       [         1:0]                       group_init_done;
  logic       [         1:0]                       sub_corrected;
  logic       [         1:0]                       sub_uncorrectable;
  logic       [         1:0]                       group_corrected;
  logic       [         1:0]                       group_uncorrectable;

  logic                                            lookup_bank_q;
  logic                                            copy_busy_q;
  logic       [   ROW_W-1:0]                       copy_row_q;
  logic                                            copy_read;
  logic                                            copy_write_q;
  logic       [   ROW_W-1:0]                       copy_write_row_q;
  logic                                            shadow_bank;

  map_write_t [HELD_MAX-1:0]                       held_q;
  logic       [  HELD_W-1:0]                       held_count_q;
  logic                                            held_push;
  logic                                            held_pop;
  map_write_t                                      incoming;
  map_write_t                                      next_write;
  logic                                            next_write_valid;

  assign shadow_bank = !active_bank;

  // ---------------------------------------------------------------------------
  // Copy after a swap
  // ---------------------------------------------------------------------------

  // A copy read takes the active bank's read port only in a cycle without a
  // lookup, and its write lands one cycle later.
  assign copy_read   = copy_busy_q && !lookup_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy_q  <= 1'b0;
      copy_row_q   <= '0;
      copy_write_q <= 1'b0;
    end else begin
      copy_write_q <= copy_read;
      if (copy_start) begin
        copy_busy_q <= 1'b1;
        copy_row_q  <= '0;
      end else if (copy_read) begin
        copy_busy_q <= (copy_row_q != ROW_W'(ROWS - 1));
        copy_row_q  <= copy_row_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_read) begin
      copy_write_row_q <= copy_row_q;
    end
  end

  assign copy_busy = copy_busy_q || copy_write_q;

  // ---------------------------------------------------------------------------
  // Held writes
  // ---------------------------------------------------------------------------

  assign incoming.group = cfg_write_group;
  assign incoming.row = cfg_write_row;
  assign incoming.profile = cfg_write_profile;

  // Writes wait while a commit or a copy runs, so they reach the same shadow
  // bank as in the configuration tables.
  assign next_write_valid = (held_count_q != '0) || cfg_write_valid;
  assign next_write = (held_count_q != '0) ? held_q[0] : incoming;
  assign held_pop = next_write_valid && !cfg_write_hold && !copy_busy && !copy_start &&
      !copy_write_q;
  assign held_push = cfg_write_valid && !(held_pop && (held_count_q == '0)) &&
      (held_count_q != HELD_W'(HELD_MAX) || held_pop);
  assign cfg_write_dropped = cfg_write_valid && (held_count_q == HELD_W'(HELD_MAX)) && !held_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= '0;
    end else begin
      held_count_q <= held_count_q + HELD_W'(held_push) - HELD_W'(held_pop && (held_count_q != '0));
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < HELD_MAX; slot++) begin
      if (held_pop && (held_count_q != '0)) begin
        if (held_push && (HELD_W'(slot) == held_count_q - 1'b1)) begin
          held_q[slot] <= incoming;
        end else if (slot < HELD_MAX - 1) begin
          held_q[slot] <= held_q[slot+1];
        end
      end else if (held_push && (HELD_W'(slot) == held_count_q)) begin
        held_q[slot] <= incoming;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ports of the four RAMs
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      sub_rd_en[bank]     = (lookup_valid && (lookup_bank == 1'(bank))) ||
          (copy_read && (active_bank == 1'(bank)));
      sub_rd_addr[bank] = lookup_valid ? SUB_ADDR_W'(lookup_sub) : SUB_ADDR_W'(copy_row_q);
      group_rd_en[bank] = sub_rd_en[bank];
      group_rd_addr[bank] = lookup_valid ? GROUP_ADDR_W'(lookup_group) : GROUP_ADDR_W'(copy_row_q);

      sub_wr_en[bank] = 1'b0;
      sub_wr_addr[bank] = '0;
      sub_wr_data[bank] = '0;
      group_wr_en[bank] = 1'b0;
      group_wr_addr[bank] = '0;
      group_wr_data[bank] = '0;

      if (copy_write_q && (shadow_bank == 1'(bank))) begin
        sub_wr_en[bank]     = (copy_write_row_q < ROW_W'(NUM_SUBS));
        sub_wr_addr[bank]   = SUB_ADDR_W'(copy_write_row_q);
        sub_wr_data[bank]   = sub_uncorrectable[active_bank] ? '0 : sub_rd_data[active_bank];
        group_wr_en[bank]   = (copy_write_row_q < ROW_W'(NUM_GROUPS));
        group_wr_addr[bank] = GROUP_ADDR_W'(copy_write_row_q);
        group_wr_data[bank] = group_uncorrectable[active_bank] ? '0 : group_rd_data[active_bank];
      end else if (held_pop && (shadow_bank == 1'(bank))) begin
        sub_wr_en[bank] = !next_write.group && ({1'b0, next_write.row} < (SUB_W + 1)'(NUM_SUBS));
        sub_wr_addr[bank] = SUB_ADDR_W'(next_write.row);
        sub_wr_data[bank] = next_write.profile;
        group_wr_en[bank] = next_write.group && ({1'b0, next_write.row} < (SUB_W + 1)'(NUM_GROUPS));
        group_wr_addr[bank] = GROUP_ADDR_W'(next_write.row);
        group_wr_data[bank] = next_write.profile;
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    vhq_ram_1r1w #(
        .DEPTH (NUM_SUBS),
        .WIDTH (SHAPER_PROFILE_W),
        .MIRROR(0),
        .SCRUB (1)
    ) u_sub_ram (
        .clk             (clk),
        .rst_n           (rst_n),
        .rd_en           (sub_rd_en[bank]),
        .rd_addr         (sub_rd_addr[bank]),
        .rd_data         (sub_rd_data[bank]),
        .rd_corrected    (sub_corrected[bank]),
        .rd_uncorrectable(sub_uncorrectable[bank]),
        .wr_en           (sub_wr_en[bank]),
        .wr_addr         (sub_wr_addr[bank]),
        .wr_data         (sub_wr_data[bank]),
        .init_done       (sub_init_done[bank]),
        .scrub_report    (map_scrub[bank])
    );

    vhq_ram_1r1w #(
        .DEPTH (NUM_GROUPS),
        .WIDTH (SHAPER_PROFILE_W),
        .MIRROR(0),
        .SCRUB (1)
    ) u_group_ram (
        .clk             (clk),
        .rst_n           (rst_n),
        .rd_en           (group_rd_en[bank]),
        .rd_addr         (group_rd_addr[bank]),
        .rd_data         (group_rd_data[bank]),
        .rd_corrected    (group_corrected[bank]),
        .rd_uncorrectable(group_uncorrectable[bank]),
        .wr_en           (group_wr_en[bank]),
        .wr_addr         (group_wr_addr[bank]),
        .wr_data         (group_wr_data[bank]),
        .init_done       (group_init_done[bank]),
        .scrub_report    (map_scrub[2+bank])
    );
  end

  assign map_init_done = (&sub_init_done) && (&group_init_done);

  // ---------------------------------------------------------------------------
  // Lookup answer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      lookup_bank_q <= lookup_bank;
    end
  end

  // A row that cannot be read leaves its node unshaped.
  assign lookup_sub_profile = sub_uncorrectable[lookup_bank_q] ? '0 : sub_rd_data[lookup_bank_q];
  assign lookup_group_profile = group_uncorrectable[lookup_bank_q] ? '0 :
      group_rd_data[lookup_bank_q];

  assign ram_corrected = {group_corrected, sub_corrected};
  assign ram_uncorrectable = {group_uncorrectable, sub_uncorrectable};

endmodule
