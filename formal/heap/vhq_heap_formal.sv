// =============================================================================
// vhq_heap_formal.sv
// Formal harness of the tiny heap engine for membership
// =============================================================================

module vhq_heap_formal
  import vhq_pkg::*;
  import vhq_heap_pkg::*;
#(
    parameter int unsigned NUM_SUBS    = 4,
    parameter int unsigned HEAP_LEVELS = 3
) (
    input logic                  clk,
    input logic                  csel_heap_head_valid,
    input sub_head_t             csel_heap_head,
    input logic                  heap_port_head_ready,
    input logic                  integ_heap_delete_valid,
    input logic      [SUB_W-1:0] integ_heap_delete_sub
);

  localparam int unsigned ENTRIES = heap_entries(HEAP_LEVELS);
  localparam int unsigned SUB_INDEX_W = $clog2(NUM_SUBS);

  // ---------------------------------------------------------------------------
  // Reset and environment
  // ---------------------------------------------------------------------------

  logic       rst_n;
  logic [1:0] reset_count_q = '0;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) begin
      reset_count_q <= reset_count_q + 1'b1;
    end
  end

  assign rst_n = reset_count_q == 2'd3;

  logic                      csel_heap_head_ready;
  logic                      heap_port_head_valid;
  group_head_t               heap_port_head;
  logic                      integ_heap_delete_ready;
  logic                      heap_init_done;
  logic                      heap_reconf_clearing;
  logic        [COUNT_W-1:0] heap_reconf_children;
  logic                      heap_integ_delete_done;
  logic                      heap_integ_delete_found;
  heap_node_t                heap_integ_delete_node;
  logic                      heap_integ_quarantine;
  logic                      heap_errlog_valid;
  err_rec_t                  heap_errlog_rec;

  vhq_heap #(
      .NUM_SUBS   (NUM_SUBS),
      .HEAP_LEVELS(HEAP_LEVELS),
      .ENGINE     (0)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .heap_init_done         (heap_init_done),
      .reconf_heap_bind_valid (1'b1),
      .reconf_heap_bind_group ('0),
      .heap_reconf_clearing   (heap_reconf_clearing),
      .heap_reconf_children   (heap_reconf_children),
      .csel_heap_head_valid   (csel_heap_head_valid),
      .csel_heap_head_ready   (csel_heap_head_ready),
      .csel_heap_head         (csel_heap_head),
      .heap_port_head_valid   (heap_port_head_valid),
      .heap_port_head_ready   (heap_port_head_ready),
      .heap_port_head         (heap_port_head),
      .integ_heap_delete_valid(integ_heap_delete_valid),
      .integ_heap_delete_ready(integ_heap_delete_ready),
      .integ_heap_delete_sub  (integ_heap_delete_sub),
      .heap_integ_delete_done (heap_integ_delete_done),
      .heap_integ_delete_found(heap_integ_delete_found),
      .heap_integ_delete_node (heap_integ_delete_node),
      .heap_integ_quarantine  (heap_integ_quarantine),
      .heap_errlog_valid      (heap_errlog_valid),
      .heap_errlog_rec        (heap_errlog_rec)
  );

  // Records name the bound group and the build's subscribers, and a service
  // below 2^20 keeps every stamp of the run within 2^30 of V.
  always_comb begin
    if (rst_n) begin
      assume (csel_heap_head.decide.group == '0);
      assume (32'(csel_heap_head.decide.sub) < NUM_SUBS);
      assume (32'(csel_heap_head.head.sub) < NUM_SUBS);
      assume (32'(integ_heap_delete_sub) < NUM_SUBS);
      assume ((csel_heap_head.stamps.finish - csel_heap_head.stamps.start) < 32'h0010_0000);
    end else begin
      assume (!csel_heap_head_valid);
      assume (!integ_heap_delete_valid);
    end
  end

  // Producers hold a record until it is taken.
  logic                  head_hold_q = 1'b0;
  sub_head_t             head_held_q;
  logic                  delete_hold_q = 1'b0;
  logic      [SUB_W-1:0] delete_held_q;

  always_ff @(posedge clk) begin
    head_hold_q   <= csel_heap_head_valid && !csel_heap_head_ready;
    head_held_q   <= csel_heap_head;
    delete_hold_q <= integ_heap_delete_valid && !integ_heap_delete_ready;
    delete_held_q <= integ_heap_delete_sub;
  end

  always_comb begin
    if (head_hold_q) begin
      assume (csel_heap_head_valid && (csel_heap_head == head_held_q));
    end
    if (delete_hold_q) begin
      assume (integ_heap_delete_valid && (integ_heap_delete_sub == delete_held_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Membership from the passes issued
  // ---------------------------------------------------------------------------

  slot_state_e [ ENTRIES-1:0]            slot_state;
  logic        [ ENTRIES-1:0][SUB_W-1:0] slot_child;
  heap_map_t   [NUM_SUBS-1:0]            map_shadow;

  function automatic int unsigned linear(input heap_pos_t pos);
    return heap_entries(pos.level) + 32'(pos.index);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || u_dut.sweep_start) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        slot_state[entry] <= SLOT_EMPTY;
        slot_child[entry] <= '0;
      end
    end else if (u_dut.opq_issue && !u_dut.opq_q[0].ahead) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (linear(u_dut.opq_q[0].pos) == entry) begin
          slot_state[entry] <= u_dut.opq_q[0].state;
          if (u_dut.opq_q[0].write_node) begin
            slot_child[entry] <= u_dut.opq_q[0].node.child;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int sub = 0; sub < NUM_SUBS; sub++) begin
        map_shadow[sub] <= '0;
      end
    end else if (u_dut.map_ram_wr_en) begin
      map_shadow[u_dut.map_ram_wr_sub] <= u_dut.map_ram_wr_data;
    end
  end

  // Each child is held by at most one entry, and by exactly the entry its map
  // row names while it is active.
  logic once_ok;
  logic map_ok;
  logic settled_view;

  always_comb begin
    once_ok = 1'b1;
    for (int first = 0; first < ENTRIES; first++) begin
      for (int second = first + 1; second < ENTRIES; second++) begin
        if ((slot_state[first] != SLOT_EMPTY) && (slot_state[second] != SLOT_EMPTY) &&
            (slot_child[first] == slot_child[second])) begin
          once_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    map_ok = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (slot_state[entry] != SLOT_EMPTY) begin
        if (!map_shadow[SUB_INDEX_W'(slot_child[entry])].present || (linear(
                map_shadow[SUB_INDEX_W'(slot_child[entry])].pos
            ) != entry)) begin
          map_ok = 1'b0;
        end
      end
    end
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      if (map_shadow[sub].present) begin
        if ((linear(
                map_shadow[sub].pos
            ) >= ENTRIES) || (slot_state[linear(
                map_shadow[sub].pos
            )] == SLOT_EMPTY) || (32'(slot_child[linear(
                map_shadow[sub].pos
            )]) != sub)) begin
          map_ok = 1'b0;
        end
      end
    end
  end

  // A deletion writes its map row, and a re-key refills the entry it
  // emptied, only after its pass has issued (step 3 waits for the entry
  // removed).
  assign settled_view = (u_dut.opq_count_q == '0) && !u_dut.sweep_busy_q &&
      !(u_dut.exec_valid_q && u_dut.exec_unlink && (u_dut.exec_step_q == 2'd3));

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (once_ok);
      if (settled_view) begin
        assert (map_ok);
      end
    end
  end

endmodule
