// =============================================================================
// vhq_ram_pkg.sv
// SECDED code and RAM geometry functions
// =============================================================================

package vhq_ram_pkg;

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------

  localparam int unsigned SEGMENT_DATA_MAX = 64;
  localparam int unsigned CHECK_MAX = 8;
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // ---------------------------------------------------------------------------
  // Storage kinds
  // ---------------------------------------------------------------------------

  typedef enum int unsigned {
    STORE_FLOPS    = 0,
    STORE_RF_32X46  = 1,
    STORE_RF_128X64 = 2
  } store_kind_e;

  localparam int unsigned RF_32X46_ROWS = 32;
  localparam int unsigned RF_32X46_COLS = 46;
  localparam int unsigned RF_32X46_AREA = 82413;
  localparam int unsigned RF_128X64_ROWS = 128;
  localparam int unsigned RF_128X64_COLS = 64;
  localparam int unsigned RF_128X64_AREA = 275188;

  // ---------------------------------------------------------------------------
  // Hsiao SECDED code
  // ---------------------------------------------------------------------------

  function automatic int unsigned ceil_div(input int unsigned a, input int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Smallest check width whose odd-weight columns of weight three or more
  // cover the data bits
  function automatic int unsigned secded_check_width(input int unsigned data_width);
    int unsigned width;
    width = 3;
    while (((1 << (width - 1)) - width) < data_width) begin
      width++;
    end
    return width;
  endfunction

  // Column of data bit `index`: odd weights from three up, ascending value
  // within a weight
  function automatic logic [CHECK_MAX-1:0] secded_column(input int unsigned check_width,
                                                         input int unsigned index);
    int unsigned seen;
    seen = 0;
    for (int unsigned weight = 3; weight <= check_width; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_width); value++) begin
        if ($countones(value) == weight) begin
          if (seen == index) begin
            return CHECK_MAX'(value);
          end
          seen++;
        end
      end
    end
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Segments of a word
  // ---------------------------------------------------------------------------

  function automatic int unsigned segment_count(input int unsigned width);
    return ceil_div(width, SEGMENT_DATA_MAX);
  endfunction

  function automatic int unsigned segment_pitch(input int unsigned width);
    return ceil_div(width, segment_count(width));
  endfunction

  function automatic int unsigned segment_data_lsb(input int unsigned width,
                                                   input int unsigned segment);
    return segment * segment_pitch(width);
  endfunction

  function automatic int unsigned segment_data_width(input int unsigned width,
                                                     input int unsigned segment);
    int unsigned remaining;
    remaining = width - segment_data_lsb(width, segment);
    return (remaining < segment_pitch(width)) ? remaining : segment_pitch(width);
  endfunction

  function automatic int unsigned segment_check_width(input int unsigned width,
                                                      input int unsigned segment);
    return secded_check_width(segment_data_width(width, segment));
  endfunction

  // Stored layout: every segment's data bits in place, all check bits above
  function automatic int unsigned segment_check_lsb(input int unsigned width,
                                                    input int unsigned segment);
    int unsigned lsb;
    lsb = width;
    for (int unsigned index = 0; index < segment; index++) begin
      lsb += segment_check_width(width, index);
    end
    return lsb;
  endfunction

  function automatic int unsigned stored_width(input int unsigned width);
    return segment_check_lsb(width, segment_count(width));
  endfunction

  // ---------------------------------------------------------------------------
  // Storage choice
  // ---------------------------------------------------------------------------

  function automatic store_kind_e store_kind(input int unsigned depth, input int unsigned width);
    longint unsigned area_small;
    longint unsigned area_large;
    if (depth * width <= FLOP_BITS_MAX) begin
      return STORE_FLOPS;
    end
    area_small = longint'(ceil_div(depth, RF_32X46_ROWS)) * ceil_div(width, RF_32X46_COLS) *
        RF_32X46_AREA;
    area_large = longint'(ceil_div(depth, RF_128X64_ROWS)) * ceil_div(width, RF_128X64_COLS) *
        RF_128X64_AREA;
    return (area_small < area_large) ? STORE_RF_32X46 : STORE_RF_128X64;
  endfunction

  function automatic int unsigned store_rows(input store_kind_e kind);
    return (kind == STORE_RF_32X46) ? RF_32X46_ROWS : RF_128X64_ROWS;
  endfunction

  function automatic int unsigned store_cols(input store_kind_e kind);
    return (kind == STORE_RF_32X46) ? RF_32X46_COLS : RF_128X64_COLS;
  endfunction

  // ---------------------------------------------------------------------------
  // Background scrub report, one pulse per row read by the scrubber
  // ---------------------------------------------------------------------------

  localparam int unsigned SCRUB_ROW_W = 16;

  typedef struct packed {
    logic                   corrected;
    logic                   uncorrectable;
    logic                   pass_done;
    logic [SCRUB_ROW_W-1:0] row;
  } scrub_report_t;

endpackage
