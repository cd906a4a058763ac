// =============================================================================
// vhq_gate_window.sv
// Per-class open windows, open masks and lead announcements
// =============================================================================

module vhq_gate_window
  import vhq_pkg::*;
  import vhq_gate_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 16,
    localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic         [   GTIME_W-1:0]                   tod_ns,
    input  logic         [ NUM_PORTS-1:0][LATENCY_NS_W-1:0] port_latency_ns,
    input  logic         [ HORIZON_W-1:0]                   lead_ns,
    input  logic         [ NUM_PORTS-1:0]                   port_free,
    // walker
    input  logic                                            win_valid,
    input  logic         [PORT_IDX_W-1:0]                   win_port,
    input  win_update_t                                     win_update,
    input  logic         [ NUM_PORTS-1:0]                   win_hold,
    input  logic         [ NUM_PORTS-1:0]                   win_shut,
    input  logic         [ NUM_PORTS-1:0]                   win_shift,
    input  logic         [ NUM_PORTS-1:0]                   win_clear,
    input  logic         [ NUM_PORTS-1:0][     GTIME_W-1:0] win_shift_ns,
    input  logic         [PORT_IDX_W-1:0]                   query_port,
    input  logic         [   CLASSES-1:0]                   query_gates,
    output logic                                            query_stall,
    output logic         [ NUM_PORTS-1:0][     GTIME_W-1:0] wire_time_q,
    // port stage
    output logic         [ NUM_PORTS-1:0]                   gate_port_gated,
    output logic         [ NUM_PORTS-1:0]                   gate_port_hold,
    output logic         [ NUM_PORTS-1:0]                   gate_port_shut,
    output logic         [ NUM_PORTS-1:0][     CLASSES-1:0] gate_port_preview,
    output logic         [ NUM_PORTS-1:0][     CLASSES-1:0] gate_port_open,
    output logic         [ NUM_PORTS-1:0][     CLASSES-1:0] gate_port_lead,
    output gate_window_t [ NUM_PORTS-1:0][     CLASSES-1:0] gate_port_window
);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  localparam int unsigned HALF_W = GTIME_W / 2;

  (* keep *)
  logic         [             GTIME_W-1:0]                   tod_q;
  (* keep *)
  logic         [GTIME_W-LATENCY_NS_W-1:0]                   tod_hi_carry;
  logic         [           NUM_PORTS-1:0][     GTIME_W-1:0] lead_time_q;
  logic         [           NUM_PORTS-1:0][LATENCY_NS_W-1:0] latency_q;
  logic         [           NUM_PORTS-1:0][     GTIME_W-1:0] lead_end_q;

  gate_window_t [           NUM_PORTS-1:0][     CLASSES-1:0] first_q;
  gate_window_t [           NUM_PORTS-1:0][     CLASSES-1:0] second_q;
  logic         [           NUM_PORTS-1:0][     CLASSES-1:0] tail_open_q;

  gate_window_t [           NUM_PORTS-1:0][     CLASSES-1:0] live;
  logic         [           NUM_PORTS-1:0][     CLASSES-1:0] live_open;
  logic         [           NUM_PORTS-1:0][     CLASSES-1:0] live_lead;
  logic         [           NUM_PORTS-1:0][     CLASSES-1:0] retire;

  gate_window_t [             CLASSES-1:0]                   cmd_first;
  gate_window_t [             CLASSES-1:0]                   cmd_second;
  logic         [             CLASSES-1:0]                   cmd_tail;
  logic         [             CLASSES-1:0]                   cmd_new;
  logic         [           NUM_PORTS-1:0]                   cmd_hit;
  logic                                                      win_stall;

  // ---------------------------------------------------------------------------
  // Wire time of each port
  // ---------------------------------------------------------------------------

  // The time of day is registered once, and each port adds its transmit
  // latency in the next stage, so window compares see tod_ns two cycles late.
  // The register is kept apart from the walker's copy of tod_ns, which would
  // otherwise drive the horizon sum beside every port of this module.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_q <= '0;
    end else begin
      tod_q <= tod_ns;
    end
  end

  // The latency is registered first, because the bank select reaches every
  // port. The sums behind tod_q are split, with kept high sums chosen by the
  // low carry, because tod_q also reaches every port and a single 32-bit
  // carry chain behind it misses the clock. The latency only meets the low
  // bits of the wire time, so one increment serves every port.
  assign tod_hi_carry = tod_q[GTIME_W-1:LATENCY_NS_W] + 1'b1;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_wire
    logic [LATENCY_NS_W:0] wire_time_lo;
    logic [HALF_W:0] lead_end_lo;
    (* keep *)
    logic [HALF_W-1:0] lead_end_hi;
    (* keep *)
    logic [HALF_W-1:0] lead_end_hi_carry;

    assign wire_time_lo = {1'b0, tod_q[LATENCY_NS_W-1:0]} + {1'b0, latency_q[port]};
    assign lead_end_lo = {1'b0, tod_q[HALF_W-1:0]} + {1'b0, lead_time_q[port][HALF_W-1:0]};
    assign lead_end_hi = tod_q[GTIME_W-1:HALF_W] + lead_time_q[port][GTIME_W-1:HALF_W];
    assign lead_end_hi_carry = tod_q[GTIME_W-1:HALF_W] + lead_time_q[port][GTIME_W-1:HALF_W] + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        latency_q[port]   <= '0;
        lead_time_q[port] <= '0;
        wire_time_q[port] <= '0;
        lead_end_q[port]  <= '0;
      end else begin
        latency_q[port] <= port_latency_ns[port];
        lead_time_q[port] <= GTIME_W'(latency_q[port]) + GTIME_W'(lead_ns);
        wire_time_q[port] <= {
          wire_time_lo[LATENCY_NS_W] ? tod_hi_carry : tod_q[GTIME_W-1:LATENCY_NS_W],
          wire_time_lo[LATENCY_NS_W-1:0]
        };
        lead_end_q[port] <= {
          lead_end_lo[HALF_W] ? lead_end_hi_carry : lead_end_hi, lead_end_lo[HALF_W-1:0]
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Live window, open and lead
  // ---------------------------------------------------------------------------

  // The first window stays in its slot until its close is known and passed,
  // so a window whose end the walker has not reached yet is never dropped.
  // Both slots are compared in parallel and the live one is chosen after.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        logic first_live;
        logic first_started;
        logic first_near;
        logic second_live;
        logic second_started;
        logic second_near;

        first_live = first_q[port][cls].valid &&
            stamp_before(wire_time_q[port], first_q[port][cls].close_time);
        first_started = stamp_not_after(first_q[port][cls].open_time, wire_time_q[port]);
        first_near = stamp_not_after(first_q[port][cls].open_time, lead_end_q[port]);
        second_live = second_q[port][cls].valid &&
            stamp_before(wire_time_q[port], second_q[port][cls].close_time);
        second_started = stamp_not_after(second_q[port][cls].open_time, wire_time_q[port]);
        second_near = stamp_not_after(second_q[port][cls].open_time, lead_end_q[port]);

        live[port][cls] = first_live ? first_q[port][cls] : second_q[port][cls];
        live_open[port][cls] = first_live ? first_started : (second_live && second_started);
        live_lead[port][cls] = first_live ? (!first_started && first_near) :
            (second_q[port][cls].valid && !second_started && second_near);
        retire[port][cls] = first_q[port][cls].valid && first_q[port][cls].close_known &&
            !first_live && !cmd_hit[port] && !win_hold[port];
      end
    end
  end

  // Windows held after a time step belong to the time before it, so the
  // port shows no window until they have been moved. Once moved, the
  // windows, the lead and the preview of the open mask follow the list
  // while the gates stay shut, so the port stage can choose and check its
  // heads before the gates open.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        gate_port_gated[port]   <= 1'b0;
        gate_port_hold[port]    <= 1'b0;
        gate_port_shut[port]    <= 1'b0;
        gate_port_preview[port] <= '0;
        gate_port_open[port]    <= '1;
        gate_port_lead[port]    <= '0;
        gate_port_window[port]  <= '0;
      end
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic shut;

        shut = !port_free[port] && !win_hold[port] && win_shut[port];
        gate_port_gated[port] <= !port_free[port];
        gate_port_hold[port] <= !port_free[port] && win_hold[port];
        gate_port_shut[port] <= shut;
        gate_port_preview[port] <= shut ? live_open[port] : '0;
        gate_port_open[port] <= port_free[port] ? '1 :
            ((win_hold[port] || shut) ? '0 : live_open[port]);
        gate_port_lead[port] <= (port_free[port] || win_hold[port]) ? '0 : live_lead[port];
        for (int cls = 0; cls < CLASSES; cls++) begin
          gate_port_window[port][cls] <= (port_free[port] || win_hold[port]) ? '0 : live[port][cls];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walker updates
  // ---------------------------------------------------------------------------

  // An entry that opens a class while both slots hold windows is refused, and
  // the walker tries it again on its next visit.
  always_comb begin
    cmd_first  = first_q[win_port];
    cmd_second = second_q[win_port];
    cmd_tail   = tail_open_q[win_port];
    cmd_new    = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cmd_hit[port] = win_valid && (win_update.cmd != WIN_NONE) && (win_port == PORT_IDX_W'(port));
    end

    for (int cls = 0; cls < CLASSES; cls++) begin
      cmd_new[cls] = win_update.gates[cls] && !tail_open_q[win_port][cls];
    end
    win_stall = win_valid && (win_update.cmd == WIN_ENTRY) &&
        |(cmd_new & cmd_valid_mask(first_q[win_port]) & cmd_valid_mask(second_q[win_port]));

    unique case (win_update.cmd)
      WIN_ENTRY: begin
        for (int cls = 0; cls < CLASSES; cls++) begin
          if (win_update.gates[cls]) begin
            if (tail_open_q[win_port][cls]) begin
              if (second_q[win_port][cls].valid) begin
                cmd_second[cls].close_time = win_update.end_time;
              end else begin
                cmd_first[cls].close_time = win_update.end_time;
              end
            end else if (!first_q[win_port][cls].valid) begin
              cmd_first[cls] = '{1'b1, 1'b0, win_update.start_time, win_update.end_time};
            end else begin
              cmd_second[cls] = '{1'b1, 1'b0, win_update.start_time, win_update.end_time};
            end
          end else if (tail_open_q[win_port][cls]) begin
            if (second_q[win_port][cls].valid) begin
              cmd_second[cls].close_known = 1'b1;
            end else begin
              cmd_first[cls].close_known = 1'b1;
            end
          end
        end
        cmd_tail = win_update.gates;
      end
      WIN_START: begin
        for (int cls = 0; cls < CLASSES; cls++) begin
          cmd_first[cls] = '{
              win_update.gates[cls],
              1'b0,
              win_update.start_time,
              win_update.end_time
          };
        end
        cmd_second = '0;
        cmd_tail   = win_update.gates;
      end
      WIN_CLEAR: begin
        cmd_first  = '0;
        cmd_second = '0;
        cmd_tail   = '0;
      end
      default: begin
      end
    endcase
  end

  assign query_stall = |(query_gates & ~tail_open_q[query_port] & cmd_valid_mask(
      first_q[query_port]
  ) & cmd_valid_mask(
      second_q[query_port]
  ));

  function automatic logic [CLASSES-1:0] cmd_valid_mask(input gate_window_t [CLASSES-1:0] slots);
    for (int cls = 0; cls < CLASSES; cls++) begin
      cmd_valid_mask[cls] = slots[cls].valid;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Window slots
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_slots
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_q[port]     <= '0;
        second_q[port]    <= '0;
        tail_open_q[port] <= '0;
      end else if (win_clear[port]) begin
        first_q[port]     <= '0;
        second_q[port]    <= '0;
        tail_open_q[port] <= '0;
      end else if (win_shift[port]) begin
        for (int cls = 0; cls < CLASSES; cls++) begin
          first_q[port][cls].open_time   <= first_q[port][cls].open_time + win_shift_ns[port];
          first_q[port][cls].close_time  <= first_q[port][cls].close_time + win_shift_ns[port];
          second_q[port][cls].open_time  <= second_q[port][cls].open_time + win_shift_ns[port];
          second_q[port][cls].close_time <= second_q[port][cls].close_time + win_shift_ns[port];
        end
      end else if (cmd_hit[port]) begin
        if (!win_stall) begin
          first_q[port]     <= cmd_first;
          second_q[port]    <= cmd_second;
          tail_open_q[port] <= cmd_tail;
        end
      end else begin
        for (int cls = 0; cls < CLASSES; cls++) begin
          if (retire[port][cls]) begin
            first_q[port][cls]  <= second_q[port][cls];
            second_q[port][cls] <= '0;
          end
        end
      end
    end
  end

endmodule
