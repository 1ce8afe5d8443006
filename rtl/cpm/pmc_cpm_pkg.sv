// =============================================================================
// pmc_cpm_pkg.sv : monitor calibration types and helpers
// =============================================================================

package pmc_cpm_pkg;

  import pmc_pkg::*;

  localparam mon_code_t CodeMax = mon_code_t'(255);

  // Largest code that still crosses the emergency threshold, or never
  typedef struct packed {
    logic      never;
    mon_code_t value;
  } raw_threshold_t;

  // ===========================================================================
  // Saturating calibration
  // ===========================================================================

  function automatic mon_code_t calibrate(mon_code_t code, mon_offset_t offset);
    logic signed [MonCodeW+1:0] sum;
    sum = $signed({2'b00, code}) + (MonCodeW + 2)'(offset);
    if (sum < 0) begin
      return '0;
    end else if (sum > $signed({2'b00, CodeMax})) begin
      return CodeMax;
    end
    return sum[MonCodeW-1:0];
  endfunction

  // ===========================================================================
  // Raw emergency threshold
  // ===========================================================================

  // The clamped sum rises with the code, so code <= raw matches
  // calibrate(code, offset) <= emergency for every code.
  function automatic raw_threshold_t raw_threshold(mon_code_t emergency, mon_offset_t offset);
    logic signed    [MonCodeW+1:0] difference;
    raw_threshold_t                raw;
    difference = $signed({2'b00, emergency}) - (MonCodeW + 2)'(offset);
    raw.never  = 1'b0;
    raw.value  = CodeMax;
    if (emergency == CodeMax) begin
      raw.value = CodeMax;
    end else if (difference < 0) begin
      raw.never = 1'b1;
      raw.value = '0;
    end else if (difference <= $signed({2'b00, CodeMax})) begin
      raw.value = difference[MonCodeW-1:0];
    end
    return raw;
  endfunction

endpackage
