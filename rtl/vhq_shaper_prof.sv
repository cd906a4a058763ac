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

  localparam int unsigned TIME_LO_W = BYTE_TIME_W / 2;
  localparam int unsigned TIME_HI_W = BYTE_TIME_W - TIME_LO_W;
  localparam int unsigned PART_W = BURST_W + TIME_HI_W;
  localparam int unsigned PRODUCT_W = BURST_W + BYTE_TIME_W;

  // ---------------------------------------------------------------------------
  // Burst time of a written row
  // ---------------------------------------------------------------------------

  logic                                                                          valid_s1;
  logic                                                                          valid_s2;
  logic            [SHAPER_PROFILE_W-1:0]                                        row_s1;
  logic            [SHAPER_PROFILE_W-1:0]                                        row_s2;
  shaper_profile_t                                                               profile_s1;
  shaper_profile_t                                                               profile_s2;
  logic            [                 1:0][         PART_W-1:0]                   part_lo_s1;
  logic            [                 1:0][         PART_W-1:0]                   part_hi_s1;
  logic            [                 1:0][      PRODUCT_W-1:0]                   product_s2;
  logic            [                 1:0][  TAU_PRODUCT_W-1:0]                   whole_ns;
  logic            [                 1:0][          TAU_W-1:0]                   tau_new;
  bucket_cfg_t     [                 1:0]                                        bucket_s1;
  logic            [                 1:0][SHAPER_PROFILES-1:0][1:0][BURST_W-1:0] bursts_q;

  assign bucket_s1[0] = write_profile.committed;
  assign bucket_s1[1] = write_profile.peak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= write_valid;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      row_s1     <= write_row;
      profile_s1 <= write_profile;
      for (int bucket = 0; bucket < 2; bucket++) begin
        part_lo_s1[bucket] <= PART_W'(bucket_s1[bucket].burst) *
            PART_W'(bucket_s1[bucket].byte_time[TIME_LO_W-1:0]);
        part_hi_s1[bucket] <= PART_W'(bucket_s1[bucket].burst) *
            PART_W'(bucket_s1[bucket].byte_time[BYTE_TIME_W-1:TIME_LO_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      row_s2     <= row_s1;
      profile_s2 <= profile_s1;
      for (int bucket = 0; bucket < 2; bucket++) begin
        product_s2[bucket] <= PRODUCT_W'(part_lo_s1[bucket]) +
            (PRODUCT_W'(part_hi_s1[bucket]) << TIME_LO_W);
      end
    end
  end

  always_comb begin
    for (int bucket = 0; bucket < 2; bucket++) begin
      whole_ns[bucket] = product_s2[bucket][PRODUCT_W-1:BYTE_FRAC_W];
      tau_new[bucket] = (whole_ns[bucket] >= TAU_PRODUCT_W'(TAU_MAX)) ? TAU_MAX :
          TAU_W'(whole_ns[bucket]);
    end
  end

  assign write_done = valid_s2;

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

      assign row_write = valid_s2 && (row_s2 == SHAPER_PROFILE_W'(row)) &&
          (active_bank != 1'(bank));
      assign row_copy = copy_valid && (active_bank != 1'(bank));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bursts_q[bank][row]      <= '0;
          profile_rates[bank][row] <= '0;
        end else if (row_copy) begin
          bursts_q[bank][row]      <= bursts_q[!bank][row];
          profile_rates[bank][row] <= profile_rates[!bank][row];
        end else if (row_write) begin
          bursts_q[bank][row] <= {profile_s2.peak.burst, profile_s2.committed.burst};
          profile_rates[bank][row].committed.byte_time <= profile_s2.committed.byte_time;
          profile_rates[bank][row].committed.tau <= tau_new[0];
          profile_rates[bank][row].peak.byte_time <= profile_s2.peak.byte_time;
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
