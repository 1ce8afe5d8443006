// =============================================================================
// droop_compare.sv : raw threshold compare lemma for one monitor
// =============================================================================

module droop_compare
  import pmc_pkg::*;
  import pmc_cpm_pkg::*;
(
    input mon_code_t   code_i,
    input mon_offset_t offset_i,
    input mon_code_t   emergency_i
);

  raw_threshold_t raw;
  logic           fast;
  logic           saturating;

  // every code, offset and threshold at once
  always_comb begin
    raw        = raw_threshold(emergency_i, offset_i);
    fast       = !raw.never && (code_i <= raw.value);
    saturating = calibrate(code_i, offset_i) <= emergency_i;
    compare_exact : assert (fast == saturating);
  end

endmodule
