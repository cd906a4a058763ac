// =============================================================================
// vhq_port_recent.sv
// Recently updated groups offered beside the trees
// =============================================================================

module vhq_port_recent
  import vhq_pkg::*;
  import vhq_port_pkg::*;
#(
    parameter int unsigned NUM_PORTS       = 16,
    parameter int unsigned GROUPS_PER_PORT = 16
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic    [                NUM_PORTS-1:0][VTIME_W-1:0] port_vtime,
    input  logic    [NUM_PORTS*GROUPS_PER_PORT-1:0]              group_settled,
    input  logic    [NUM_PORTS*GROUPS_PER_PORT-1:0]              update_write,
    // record taken from the group structure
    input  logic                                                 update_early_s0,
    input  logic    [                  GROUP_W-1:0]              update_group_s0,
    input  head_t                                                update_head_s0,
    input  logic    [                  STAMP_W-1:0]              update_start_s0,
    input  logic                                                 update_eligible_s0,
    // record written to the table
    input  logic                                                 update_valid_s3,
    input  update_t                                              update_s3,
    input  logic    [                  STAMP_W-1:0]              update_start_s3,
    input  logic    [                  STAMP_W-1:0]              update_finish_s3,
    output recent_t [                NUM_PORTS-1:0]              recent_early_q,
    output recent_t [                NUM_PORTS-1:0]              recent_fresh_q
);

  localparam int unsigned LOCAL_W = $clog2(GROUPS_PER_PORT);
  localparam int unsigned NUM_GROUPS = NUM_PORTS * GROUPS_PER_PORT;
  localparam int unsigned ROW_W = $clog2(NUM_GROUPS);

  function automatic logic port_match(input logic [GROUP_W-1:0] group, input int unsigned port);
    return 32'(group >> LOCAL_W) == 32'(port);
  endfunction

  // ---------------------------------------------------------------------------
  // Early group
  // ---------------------------------------------------------------------------
  // A group taken from a SERVED or ACTIVATE record already has its head and
  // start, and only its finish waits for the stamp pipeline. When it is the
  // only servable group of its port it needs no finish to be chosen, so it is
  // offered three cycles before it is written.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_early_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (update_early_s0 && port_match(update_group_s0, p)) begin
          recent_early_q[p].valid    <= 1'b1;
          recent_early_q[p].group    <= update_group_s0;
          recent_early_q[p].head     <= update_head_s0;
          recent_early_q[p].start    <= update_start_s0;
          recent_early_q[p].finish   <= '0;
          recent_early_q[p].eligible <= update_eligible_s0;
        end else if (update_write[ROW_W'(recent_early_q[p].group)]) begin
          recent_early_q[p].valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Freshly written group
  // ---------------------------------------------------------------------------
  // A group written by an update is missing from the tree results for as
  // long as its settle counter runs. The last one written on each port is
  // kept with its key, so a group that has just been served can be chosen
  // again without waiting for the trees.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_fresh_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (update_valid_s3 && update_s3.head.valid && port_match(update_s3.group, p)) begin
          recent_fresh_q[p].valid <= 1'b1;
          recent_fresh_q[p].group <= update_s3.group;
          recent_fresh_q[p].head <= update_s3.head;
          recent_fresh_q[p].start <= update_start_s3;
          recent_fresh_q[p].finish <= update_finish_s3;
          recent_fresh_q[p].eligible <= stamp_not_after(
              update_start_s3, port_vtime[p][STAMP_W-1:0]
          );
        end else if (group_settled[ROW_W'(recent_fresh_q[p].group)]) begin
          recent_fresh_q[p].valid <= 1'b0;
        end
      end
    end
  end

  logic unused_update;

  assign unused_update = ^{update_s3.kind, update_s3.idle_finish};

endmodule
