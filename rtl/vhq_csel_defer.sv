// =============================================================================
// vhq_csel_defer.sv
// Per-port deferred subscriber lists and restore walks
// =============================================================================

module vhq_csel_defer
  import vhq_pkg::*;
#(
    parameter int unsigned NUM_SUBS  = 2048,
    parameter int unsigned NUM_PORTS = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              lane_event,
    output logic                              defer_init_done,
    // allowed classes per port
    input  logic [NUM_PORTS-1:0][CLASSES-1:0] port_csel_allowed,
    // append from stage 5
    input  logic                              defer_append,
    input  logic [   PORT_W-1:0]              defer_append_port,
    input  logic [    SUB_W-1:0]              defer_append_sub,
    // restore candidate for the next event slot
    output logic                              defer_restore_valid,
    output logic [   PORT_W-1:0]              defer_restore_port,
    output logic [    SUB_W-1:0]              defer_restore_sub,
    input  logic                              defer_restore_take,
    output logic                              defer_walking,
    // next-pointer RAM errors
    output logic                              defer_rd_corrected,
    output logic                              defer_rd_uncorrectable,
    output logic [    SUB_W-1:0]              defer_rd_sub
);

  localparam int unsigned ROW_ADDR_W = (NUM_SUBS > 1) ? $clog2(NUM_SUBS) : 1;
  localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned COUNT_W = $clog2(NUM_SUBS + 1);

  typedef struct packed {
    logic [SUB_W-1:0]   head;
    logic [SUB_W-1:0]   tail;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] walk_left;
  } list_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // next-pointer RAM
  logic                                  next_rd_en;
  logic  [  ROW_ADDR_W-1:0]              next_rd_addr;
  logic  [       SUB_W-1:0]              next_rd_data;
  logic                                  next_rd_corrected;
  logic                                  next_rd_uncorrectable;
  logic                                  next_wr_en;
  logic  [  ROW_ADDR_W-1:0]              next_wr_addr;
  logic  [       SUB_W-1:0]              next_wr_data;

  // lists and walks
  list_t [   NUM_PORTS-1:0]              list_q;
  logic  [   NUM_PORTS-1:0][CLASSES-1:0] allowed_q;
  logic  [   NUM_PORTS-1:0][CLASSES-1:0] allowed_prev_q;
  logic  [   NUM_PORTS-1:0]              port_rise;
  logic  [   NUM_PORTS-1:0]              port_pop;
  logic  [   NUM_PORTS-1:0]              port_append;
  logic  [   NUM_PORTS-1:0][COUNT_W-1:0] count_next;
  logic  [   NUM_PORTS-1:0]              port_walking;
  logic                                  load_pending_q;
  logic  [PORT_INDEX_W-1:0]              load_port_q;
  logic  [       SUB_W-1:0]              load_sub_q;
  logic  [PORT_INDEX_W-1:0]              append_index;
  logic                                  append_in_range;

  // candidate
  logic  [PORT_INDEX_W-1:0]              last_port_q;
  logic                                  pick_found;
  logic  [PORT_INDEX_W-1:0]              pick_port;
  logic  [       SUB_W-1:0]              pick_sub;
  logic                                  candidate_valid_q;
  logic  [PORT_INDEX_W-1:0]              candidate_port_q;
  logic  [       SUB_W-1:0]              candidate_sub_q;

  // ---------------------------------------------------------------------------
  // Next-pointer RAM
  // ---------------------------------------------------------------------------

  vhq_ram_1r1w #(
      .DEPTH (NUM_SUBS),
      .WIDTH (SUB_W),
      .MIRROR(0)
  ) u_next (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (next_rd_en),
      .rd_addr         (next_rd_addr),
      .rd_data         (next_rd_data),
      .rd_corrected    (next_rd_corrected),
      .rd_uncorrectable(next_rd_uncorrectable),
      .wr_en           (next_wr_en),
      .wr_addr         (next_wr_addr),
      .wr_data         (next_wr_data),
      .init_done       (defer_init_done)
  );

  assign append_index    = PORT_INDEX_W'(defer_append_port);
  assign append_in_range = 32'(defer_append_port) < 32'(NUM_PORTS);

  assign next_rd_en      = defer_restore_take;
  assign next_rd_addr    = ROW_ADDR_W'(candidate_sub_q);

  // A pop of the only entry in the cycle of the append leaves the new entry
  // alone in the list, and its stale link is never read.
  assign next_wr_en      = defer_append && append_in_range && (list_q[append_index].count != '0);
  assign next_wr_addr    = ROW_ADDR_W'(list_q[append_index].tail);
  assign next_wr_data    = defer_append_sub;

  // ---------------------------------------------------------------------------
  // Rising allowed bits
  // ---------------------------------------------------------------------------

  // The rise is taken one cycle late, because an append lands one cycle after
  // the decision that saw the mask. A walk then always counts an entry whose
  // decision missed the new class.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed_q      <= '0;
      allowed_prev_q <= '0;
    end else begin
      allowed_q      <= port_csel_allowed;
      allowed_prev_q <= allowed_q;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_rise[port] = |(allowed_q[port] & ~allowed_prev_q[port]);
    end
  end

  // ---------------------------------------------------------------------------
  // List updates
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_pop[port] = defer_restore_take && (candidate_port_q == PORT_INDEX_W'(port));
      port_append[port] = defer_append && append_in_range && (append_index == PORT_INDEX_W'(port));
      count_next[port]   = list_q[port].count - COUNT_W'(port_pop[port]) +
          COUNT_W'(port_append[port]);
      port_walking[port] = (list_q[port].walk_left != '0);
    end
  end

  // A walk covers the entries present when its rise is seen. Entries that go
  // back on the list during the walk are behind them and wait for the next
  // rise.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        list_q[port].count <= count_next[port];
        if (port_rise[port]) begin
          list_q[port].walk_left <= count_next[port];
        end else if (port_pop[port]) begin
          list_q[port].walk_left <= list_q[port].walk_left - 1'b1;
        end

        if (port_append[port]) begin
          list_q[port].tail <= defer_append_sub;
        end
        if (port_append[port] && (count_next[port] == COUNT_W'(1))) begin
          list_q[port].head <= defer_append_sub;
        end else if (load_pending_q && (load_port_q == PORT_INDEX_W'(port))) begin
          list_q[port].head <= next_rd_data;
        end
      end
    end
  end

  // The link of a popped entry arrives in the decision-lane cycle, before the
  // next pop can be taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= 1'b0;
    end else begin
      load_pending_q <= defer_restore_take && (list_q[candidate_port_q].count > COUNT_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (defer_restore_take) begin
      load_port_q <= candidate_port_q;
      load_sub_q  <= candidate_sub_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Restore candidate
  // ---------------------------------------------------------------------------

  // Ports take turns. The candidate is chosen in decision-lane cycles and
  // offered in the event-lane cycle that follows.
  always_comb begin
    pick_found = 1'b0;
    pick_port  = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!pick_found && port_walking[port] && (PORT_INDEX_W'(port) > last_port_q)) begin
        pick_found = 1'b1;
        pick_port  = PORT_INDEX_W'(port);
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!pick_found && port_walking[port]) begin
        pick_found = 1'b1;
        pick_port  = PORT_INDEX_W'(port);
      end
    end
  end

  assign pick_sub = (load_pending_q && (load_port_q == pick_port)) ? next_rd_data :
      list_q[pick_port].head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid_q <= 1'b0;
      last_port_q       <= '0;
    end else begin
      if (!lane_event) begin
        candidate_valid_q <= pick_found;
      end else if (defer_restore_take) begin
        candidate_valid_q <= 1'b0;
      end
      if (defer_restore_take) begin
        last_port_q <= candidate_port_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!lane_event) begin
      candidate_port_q <= pick_port;
      candidate_sub_q  <= pick_sub;
    end
  end

  assign defer_restore_valid    = candidate_valid_q;
  assign defer_restore_port     = PORT_W'(candidate_port_q);
  assign defer_restore_sub      = candidate_sub_q;
  assign defer_walking          = (|port_walking) || candidate_valid_q;

  assign defer_rd_corrected     = load_pending_q && next_rd_corrected;
  assign defer_rd_uncorrectable = load_pending_q && next_rd_uncorrectable;
  assign defer_rd_sub           = load_sub_q;

endmodule
