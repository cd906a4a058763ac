// =============================================================================
// vhq_shaper_prof.sv
// Shadow and active shaper profile banks
// =============================================================================

module vhq_shaper_prof
  import vhq_pkg::*;
  import vhq_shaper_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        active_bank,
    input  logic                                                        copy_valid,
    input  logic                                                        write_valid,
    input  logic            [SHAPER_PROFILE_W-1:0]                      write_row,
    input  shaper_profile_t                                             write_profile,
    output logic                                                        write_done,
    output shaper_profile_t [                 1:0][SHAPER_PROFILES-1:0] profile_rows,
    output profile_rate_t   [                 1:0][SHAPER_PROFILES-1:0] profile_rates
);

  localparam int unsigned PRODUCT_W = BURST_W + BYTE_TIME_W;
  localparam int unsigned STEP_W = $clog2(BYTE_TIME_W);

  // ---------------------------------------------------------------------------
  // Burst time of a written row
  // ---------------------------------------------------------------------------

  logic                                                                          busy_q;
  logic                                                                          done_q;
  logic            [          STEP_W-1:0]                                        step_q;
  logic            [SHAPER_PROFILE_W-1:0]                                        row_q;
  shaper_profile_t                                                               profile_q;
  bucket_cfg_t     [                 1:0]                                        bucket_q;
  logic            [                 1:0][      PRODUCT_W-1:0]                   product_q;
  logic            [                 1:0][          BURST_W:0]                   partial_sum;
  logic            [                 1:0][  TAU_PRODUCT_W-1:0]                   whole_ns;
  logic            [                 1:0][          TAU_W-1:0]                   tau_new;
  logic            [                 1:0][SHAPER_PROFILES-1:0][1:0][BURST_W-1:0] bursts_q;

  // The burst time is multiplied out one byte-time bit per cycle, because a
  // full 24 x 28 multiplier in the write path missed the clock. Profile
  // writes are rare and answered through the indirect interface, so the 28
  // extra cycles cost nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      step_q <= '0;
    end else begin
      done_q <= busy_q && (step_q == STEP_W'(BYTE_TIME_W - 1));
      if (write_valid) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (busy_q) begin
        busy_q <= (step_q != STEP_W'(BYTE_TIME_W - 1));
        step_q <= step_q + 1'b1;
      end
    end
  end

  assign bucket_q[0] = profile_q.committed;
  assign bucket_q[1] = profile_q.peak;

  // Shift-and-add step
  always_comb begin
    for (int bucket = 0; bucket < 2; bucket++) begin
      partial_sum[bucket] = {1'b0, product_q[bucket][PRODUCT_W-1:BYTE_TIME_W]} +
          (product_q[bucket][0] ? {1'b0, bucket_q[bucket].burst} : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      row_q        <= write_row;
      profile_q    <= write_profile;
      product_q[0] <= {BURST_W'(0), write_profile.committed.byte_time};
      product_q[1] <= {BURST_W'(0), write_profile.peak.byte_time};
    end else if (busy_q) begin
      for (int bucket = 0; bucket < 2; bucket++) begin
        product_q[bucket] <= {partial_sum[bucket], product_q[bucket][BYTE_TIME_W-1:1]};
      end
    end
  end

  always_comb begin
    for (int bucket = 0; bucket < 2; bucket++) begin
      whole_ns[bucket] = product_q[bucket][PRODUCT_W-1:BYTE_FRAC_W];
      tau_new[bucket] = (whole_ns[bucket] >= TAU_PRODUCT_W'(TAU_MAX)) ? TAU_MAX :
          TAU_W'(whole_ns[bucket]);
    end
  end

  assign write_done = done_q;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  // The copy moves every active row into the shadow bank in one cycle. A
  // write never meets it, because writes are held while a commit runs. Only
  // the bursts are kept beside the rates, and a row read back is put together
  // from both.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar row = 0; row < SHAPER_PROFILES; row++) begin : g_row
      logic row_write;
      logic row_copy;

      assign row_write = done_q && (row_q == SHAPER_PROFILE_W'(row)) && (active_bank != 1'(bank));
      assign row_copy  = copy_valid && (active_bank != 1'(bank));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bursts_q[bank][row]      <= '0;
          profile_rates[bank][row] <= '0;
        end else if (row_copy) begin
          bursts_q[bank][row]      <= bursts_q[!bank][row];
          profile_rates[bank][row] <= profile_rates[!bank][row];
        end else if (row_write) begin
          bursts_q[bank][row] <= {profile_q.peak.burst, profile_q.committed.burst};
          profile_rates[bank][row].committed.byte_time <= profile_q.committed.byte_time;
          profile_rates[bank][row].committed.tau <= tau_new[0];
          profile_rates[bank][row].peak.byte_time <= profile_q.peak.byte_time;
          profile_rates[bank][row].peak.tau <= tau_new[1];
        end
      end

      assign profile_rows[bank][row].committed.byte_time =
          profile_rates[bank][row].committed.byte_time;
      assign profile_rows[bank][row].committed.burst = bursts_q[bank][row][0];
      assign profile_rows[bank][row].peak.byte_time = profile_rates[bank][row].peak.byte_time;
      assign profile_rows[bank][row].peak.burst = bursts_q[bank][row][1];
    end
  end

endmodule
