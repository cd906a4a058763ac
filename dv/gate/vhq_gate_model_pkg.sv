// =============================================================================
// vhq_gate_model_pkg.sv
// Gate schedule reference model
// =============================================================================

package vhq_gate_model_pkg;

  localparam int unsigned CLASSES = 8;

  // ---------------------------------------------------------------------------
  // One list as it runs on a port
  // ---------------------------------------------------------------------------

  class gate_run;
    longint take_time;
    longint cycle_time;
    int     length;
    byte    gates      [$];
    longint interval   [$];

    // Entry spans after cutting at the cycle end and stretching the last
    longint seg_start  [$];
    longint seg_end    [$];
    byte    seg_gates  [$];

    function void build();
      longint offset;
      seg_start.delete();
      seg_end.delete();
      seg_gates.delete();
      offset = 0;
      for (int entry = 0; entry < length && offset < cycle_time; entry++) begin
        longint stop;
        stop = offset + interval[entry];
        if (entry == length - 1 || stop > cycle_time) stop = cycle_time;
        if (stop > offset) begin
          seg_start.push_back(offset);
          seg_end.push_back(stop);
          seg_gates.push_back(gates[entry]);
        end
        offset = stop;
      end
    endfunction

    // Gate states at time t and the end of the span holding t
    function void span_at(input longint t, output byte states, output longint span_end);
      longint cycle_index;
      longint offset;
      cycle_index = (t - take_time) / cycle_time;
      offset      = (t - take_time) - cycle_index * cycle_time;
      states      = 0;
      span_end    = take_time + (cycle_index + 1) * cycle_time;
      foreach (seg_start[i]) begin
        if (offset >= seg_start[i] && offset < seg_end[i]) begin
          states   = seg_gates[i];
          span_end = take_time + cycle_index * cycle_time + seg_end[i];
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  class gate_model;
    int      num_ports;
    gate_run runs        [][$];
    longint  search_limit       = 64'd2_000_000;

    function new(input int ports);
      num_ports = ports;
      runs      = new[ports];
    endfunction

    function bit gated(input int port, input longint t);
      return runs[port].size() != 0 && runs[port][0].take_time <= t;
    endfunction

    // A list for a running port takes over at the first cycle boundary of the
    // list before it at or after its base time.
    function longint request(input int port, input longint base, input longint cycle_time,
                             input int length, input byte gates[$], input longint interval[$]);
      gate_run run;
      longint  take;
      take = base;
      if (runs[port].size() != 0) begin
        gate_run last;
        longint  count;
        last  = runs[port][$];
        count = (base - last.take_time + last.cycle_time - 1) / last.cycle_time;
        if (count < 1) count = 1;
        take = last.take_time + count * last.cycle_time;
      end
      run            = new();
      run.take_time  = take;
      run.cycle_time = cycle_time;
      run.length     = length;
      run.gates      = gates;
      run.interval   = interval;
      run.build();
      runs[port].push_back(run);
      return take;
    endfunction

    // A port that stopped on a bad row takes its next list at the base time
    function void restart(input int port, input longint base, input longint cycle_time,
                          input int length, input byte gates[$], input longint interval[$]);
      gate_run run;
      run            = new();
      run.take_time  = base;
      run.cycle_time = cycle_time;
      run.length     = length;
      run.gates      = gates;
      run.interval   = interval;
      run.build();
      runs[port].push_back(run);
    endfunction

    // Gate states at t and the time they next may change
    function void states_at(input int port, input longint t, output byte states,
                            output longint span_end);
      int run_index;
      run_index = -1;
      for (int i = 0; i < runs[port].size(); i++) if (runs[port][i].take_time <= t) run_index = i;
      if (run_index < 0) begin
        states   = 8'hFF;
        span_end = (runs[port].size() != 0) ? runs[port][0].take_time : t + search_limit;
        return;
      end
      runs[port][run_index].span_at(t, states, span_end);
      if (run_index + 1 < runs[port].size() && runs[port][run_index+1].take_time < span_end)
        span_end = runs[port][run_index+1].take_time;
    endfunction

    function bit is_open(input int port, input int cls, input longint t);
      byte    states;
      longint span_end;
      states_at(port, t, states, span_end);
      return states[cls];
    endfunction

    // First time at or after t at which the class has the given state
    function longint next_change(input int port, input int cls, input longint t, input bit want);
      longint now_time;
      now_time = t;
      while (now_time < t + search_limit) begin
        byte    states;
        longint span_end;
        states_at(port, now_time, states, span_end);
        if (states[cls] == want) return now_time;
        now_time = span_end;
      end
      return -1;
    endfunction

    // Window that a frame at wire time t would use: the open one, or the
    // next one, as (start, close)
    function bit window_for(input int port, input int cls, input longint t, output longint start,
                            output longint close);
      start = is_open(port, cls, t) ? t : next_change(port, cls, t, 1'b1);
      close = -1;
      if (start < 0) return 1'b0;
      close = next_change(port, cls, start, 1'b0);
      if (close < 0) close = start + search_limit;
      return 1'b1;
    endfunction

    // The rule of the fit check, in picoseconds
    function bit fits(input int port, input int cls, input longint wire_now, input int length,
                      input int rate);
      longint start;
      longint close;
      longint byte_ps;
      if (runs[port].size() == 0) return 1'b1;
      if (!window_for(port, cls, wire_now, start, close)) return 1'b0;
      case (rate)
        0: byte_ps = 80000;
        1: byte_ps = 8000;
        2: byte_ps = 800;
        default: byte_ps = 320;
      endcase
      return start * 1000 + longint'(length + 20) * byte_ps <= close * 1000;
    endfunction
  endclass

endpackage
