// =============================================================================
// vhq_heap_free.sv
// Free heap positions of one engine
// =============================================================================

module vhq_heap_free
  import vhq_pkg::*;
  import vhq_heap_pkg::*;
#(
    parameter  int unsigned LEVELS  = 5,
    localparam int unsigned ENTRIES = heap_entries(LEVELS),
    localparam int unsigned ADDR_W  = $clog2(ENTRIES)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    output logic                                    free_init_done,
    input  logic                                    free_clear,
    // allocation, at most one every two cycles
    output logic                                    free_alloc_valid,
    output heap_pos_t                               free_alloc_pos,
    input  logic                                    free_alloc,
    // release
    input  logic                                    free_release,
    input  heap_pos_t                               free_release_pos,
    // errors
    output logic                                    free_corrected,
    output logic                                    free_lost,
    output logic                       [ADDR_W-1:0] free_row,
    output vhq_ram_pkg::scrub_report_t              free_scrub
);

  localparam int unsigned POS_W = $bits(heap_pos_t);
  localparam int unsigned FILL_W = $clog2(ENTRIES + 1);
  localparam heap_pos_t LAST_POS = '{
      level: LEVEL_W'(LEVELS - 1),
      index: INDEX_W'((1 << (2 * (LEVELS - 1))) - 1)
  };

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // positions never handed out, in order
  logic                   fresh_left_q;
  heap_pos_t              fresh_pos_q;

  // released positions, a FIFO with its head held in a register
  logic      [ADDR_W-1:0] head_q;
  logic      [ADDR_W-1:0] tail_q;
  logic      [FILL_W-1:0] stored_q;
  logic                   out_valid_q;
  heap_pos_t              out_pos_q;
  logic                   fetch_q;
  logic                   use_fresh;
  logic                   take_out;
  logic                   fetch;
  logic                   bypass;
  logic                   store;
  logic      [ POS_W-1:0] ram_rd_data;
  logic      [ADDR_W-1:0] ram_rd_addr_q;

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------

  assign use_fresh        = fresh_left_q;
  assign free_alloc_valid = fresh_left_q || out_valid_q;
  assign free_alloc_pos   = use_fresh ? fresh_pos_q : out_pos_q;
  assign take_out         = free_alloc && !use_fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_left_q <= 1'b1;
      fresh_pos_q  <= '0;
    end else if (free_clear) begin
      fresh_left_q <= 1'b1;
      fresh_pos_q  <= '0;
    end else if (free_alloc && use_fresh) begin
      fresh_left_q <= (fresh_pos_q != LAST_POS);
      if (fresh_pos_q.index == INDEX_W'((1 << (2 * fresh_pos_q.level)) - 1)) begin
        fresh_pos_q.level <= fresh_pos_q.level + 1'b1;
        fresh_pos_q.index <= '0;
      end else begin
        fresh_pos_q.index <= fresh_pos_q.index + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Released positions
  // ---------------------------------------------------------------------------

  assign bypass = free_release && !out_valid_q && !fetch_q && (stored_q == '0);
  assign store  = free_release && !bypass;
  assign fetch  = (take_out || (!out_valid_q && !fetch_q)) && (stored_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q      <= '0;
      tail_q      <= '0;
      stored_q    <= '0;
      out_valid_q <= 1'b0;
      fetch_q     <= 1'b0;
    end else if (free_clear) begin
      head_q      <= '0;
      tail_q      <= '0;
      stored_q    <= '0;
      out_valid_q <= 1'b0;
      fetch_q     <= 1'b0;
    end else begin
      fetch_q <= fetch;
      if (fetch) begin
        head_q <= (32'(head_q) == ENTRIES - 1) ? '0 : head_q + 1'b1;
      end
      if (store) begin
        tail_q <= (32'(tail_q) == ENTRIES - 1) ? '0 : tail_q + 1'b1;
      end
      stored_q <= stored_q + FILL_W'(store) - FILL_W'(fetch);
      if (fetch_q || bypass) begin
        out_valid_q <= 1'b1;
      end else if (take_out) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      out_pos_q <= free_release_pos;
    end else if (fetch_q) begin
      out_pos_q <= heap_pos_t'(ram_rd_data);
    end
  end

  vhq_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(POS_W),
      .SCRUB(1)
  ) u_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (fetch),
      .rd_addr         (head_q),
      .rd_data         (ram_rd_data),
      .rd_corrected    (free_corrected),
      .rd_uncorrectable(free_lost),
      .wr_en           (store),
      .wr_addr         (tail_q),
      .wr_data         (free_release_pos),
      .init_done       (free_init_done),
      .scrub_report    (free_scrub)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_rd_addr_q <= '0;
    end else if (fetch) begin
      ram_rd_addr_q <= head_q;
    end
  end

  assign free_row = ram_rd_addr_q;

endmodule
