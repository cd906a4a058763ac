// =============================================================================
// vhq_dwrr_free.sv
// Free ring-block list with prefetch queue
// =============================================================================

module vhq_dwrr_free
  import vhq_pkg::*;
  import vhq_dwrr_pkg::*;
#(
    parameter int unsigned BLOCKS     = 1540,
    parameter int unsigned FIRST_FREE = 512
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    output logic                                     free_init_done,
    // allocation
    output logic                                     free_pop_valid,
    output logic                       [BLOCK_W-1:0] free_pop_block,
    input  logic                                     free_pop,
    // release
    input  logic                                     free_push,
    input  logic                       [BLOCK_W-1:0] free_push_block,
    // errors
    output logic                                     free_rd_corrected,
    output logic                                     free_rd_uncorrectable,
    output logic                       [BLOCK_W-1:0] free_rd_row,
    output vhq_ram_pkg::scrub_report_t               free_scrub
);

  localparam int unsigned ADDR_W = $clog2(BLOCKS);
  localparam int unsigned FILL_W = $clog2(BLOCKS + 1);
  localparam int unsigned PREFETCH = 4;
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH + 1);
  localparam logic [ADDR_W-1:0] LAST_ROW = ADDR_W'(BLOCKS - 1);
  localparam logic [BLOCK_W:0] FRESH_END = (BLOCK_W + 1)'(BLOCKS);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic [    ADDR_W-1:0]              ram_wr_ptr_q;
  logic [    ADDR_W-1:0]              ram_rd_ptr_q;
  logic [    FILL_W-1:0]              ram_fill_q;
  logic                               ram_written_q;
  logic                               ram_rd_inflight_q;
  logic                               ram_rd_issue;
  logic [   BLOCK_W-1:0]              ram_rd_data;
  logic                               ram_init_done;

  logic [     BLOCK_W:0]              fresh_q;
  logic                               fresh_issue;

  logic [  PREFETCH-1:0][BLOCK_W-1:0] prefetch_q;
  logic [PREFETCH_W-1:0]              prefetch_count_q;
  logic                               prefetch_room;
  logic                               prefetch_enq;
  logic [   BLOCK_W-1:0]              prefetch_enq_block;
  logic [PREFETCH_W-1:0]              prefetch_slot;

  // ---------------------------------------------------------------------------
  // Freed-block FIFO RAM
  // ---------------------------------------------------------------------------

  vhq_ram_1r1w #(
      .DEPTH (BLOCKS),
      .WIDTH (BLOCK_W),
      .MIRROR(0),
      .SCRUB (1)
  ) u_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (ram_rd_issue),
      .rd_addr         (ram_rd_ptr_q),
      .rd_data         (ram_rd_data),
      .rd_corrected    (free_rd_corrected),
      .rd_uncorrectable(free_rd_uncorrectable),
      .wr_en           (free_push),
      .wr_addr         (ram_wr_ptr_q),
      .wr_data         (free_push_block),
      .init_done       (ram_init_done),
      .scrub_report    (free_scrub)
  );

  assign free_init_done = ram_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_ptr_q <= '0;
    end else if (free_push) begin
      ram_wr_ptr_q <= (ram_wr_ptr_q == LAST_ROW) ? '0 : ram_wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_rd_ptr_q <= '0;
    end else if (ram_rd_issue) begin
      ram_rd_ptr_q <= (ram_rd_ptr_q == LAST_ROW) ? '0 : ram_rd_ptr_q + 1'b1;
    end
  end

  // A row counts as readable from the cycle after its write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_written_q <= 1'b0;
    end else begin
      ram_written_q <= free_push;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_fill_q <= '0;
    end else if (ram_written_q || ram_rd_issue) begin
      ram_fill_q <= ram_fill_q + FILL_W'(ram_written_q) - FILL_W'(ram_rd_issue);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_rd_inflight_q <= 1'b0;
    end else begin
      ram_rd_inflight_q <= ram_rd_issue;
    end
  end

  always_ff @(posedge clk) begin
    free_rd_row <= BLOCK_W'(ram_rd_ptr_q);
  end

  // ---------------------------------------------------------------------------
  // Refill
  // ---------------------------------------------------------------------------
  // Blocks never used come from a counter, so the list needs no fill after
  // reset. One block enters the prefetch queue per cycle at most.

  assign prefetch_room = (PREFETCH_W'(prefetch_count_q) + PREFETCH_W'(ram_rd_inflight_q))
      < PREFETCH_W'(PREFETCH);
  assign ram_rd_issue = ram_init_done && prefetch_room && (ram_fill_q != '0);
  assign fresh_issue = ram_init_done && prefetch_room && (ram_fill_q == '0) && !ram_rd_inflight_q
      && (fresh_q != FRESH_END);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= (BLOCK_W + 1)'(FIRST_FREE);
    end else if (fresh_issue) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  assign prefetch_enq = ram_rd_inflight_q || fresh_issue;
  assign prefetch_enq_block = ram_rd_inflight_q ? ram_rd_data : fresh_q[BLOCK_W-1:0];

  // ---------------------------------------------------------------------------
  // Prefetch queue
  // ---------------------------------------------------------------------------

  assign free_pop_valid = (prefetch_count_q != '0);
  assign free_pop_block = prefetch_q[0];
  assign prefetch_slot = prefetch_count_q - PREFETCH_W'(free_pop && free_pop_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_count_q <= '0;
    end else if (prefetch_enq || free_pop) begin
      prefetch_count_q <= prefetch_slot + PREFETCH_W'(prefetch_enq);
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < PREFETCH; slot++) begin
      if (free_pop && (slot < PREFETCH - 1)) begin
        prefetch_q[slot] <= prefetch_q[slot+1];
      end
      if (prefetch_enq && (PREFETCH_W'(slot) == prefetch_slot)) begin
        prefetch_q[slot] <= prefetch_enq_block;
      end
    end
  end

endmodule
