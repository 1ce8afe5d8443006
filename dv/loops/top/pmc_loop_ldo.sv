// =============================================================================
// pmc_loop_ldo.sv : per-core LDO plant and comparators
// =============================================================================

module pmc_loop_ldo
  import pmc_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // cores on their LDOs, else straight on the rail
  input  logic                                  enable_i,

  // rail, controller outputs and core clocks now
  input  logic [NumRails-1:0][VidW-1:0]         vid_i,
  input  logic [NumCores-1:0][LegW-1:0]         legs_i,
  input  logic [NumCores-1:0][VidW-1:0]         vref_i,
  input  logic [NumDomains-1:0][DivW-1:0]       divider_i,
  input  logic [NumClusters-1:0][SkipW-1:0]     skip_i,
  input  logic [NumCores-1:0][ThrottleW-1:0]    throttle_i,

  // load, activity U16.16 and the energy per core cycle at one volt, 2^-40 J U32.16
  input  logic [NumCores-1:0][31:0]             activity_i,
  input  logic [47:0]                           energy_i,
  // leg conductance, 2^-16 S
  input  logic [31:0]                           leg_i,

  // comparator code for the edge that ends the cycle, core supply in 1/16 VID
  output logic [NumCores-1:0][LdoCmpW-1:0]      cmp_o,
  output logic [NumCores-1:0][15:0]             supply_o
);

  `include "pmc_assert.svh"

  localparam real PeriodS       = 2.5e-9;
  localparam real CapacitanceF  = 20e-9;
  localparam real VoltStep      = 0.005;
  localparam real VoltBase      = 0.45;
  localparam real NearV         = 0.005;
  localparam real FarV          = 0.020;
  localparam int  CycleScale    = 16 * 16 * 8;

  real supply_q [NumCores];
  real supply_d [NumCores];

  function automatic real vid_volts(real vid);
    return VoltBase + VoltStep * vid;
  endfunction

  // ---- Supply ------------------------------------------------------------------
  // Legs and load are both conductances, so one cycle at the held rail and
  // count is an exact exponential step. The load draws C V f: the activity
  // times the energy per core cycle at one volt squared, per second of core
  // clock let through.

  always_comb begin
    int unsigned c, increment;
    real rail, drive, load, total, target, decay;
    for (int k = 0; k < NumCores; k++) begin
      c         = k / CoresPerCluster;
      rail      = vid_volts(real'(vid_i[c]));
      increment = int'(divider_i[c]) * (16 - int'(skip_i[c])) * (8 - int'(throttle_i[k]));
      load      = real'(activity_i[k]) / 65536.0 * real'(energy_i) / 65536.0 / 1099511627776.0
                  * real'(increment) / real'(CycleScale) / PeriodS;
      drive     = real'(legs_i[k]) * real'(leg_i) / 65536.0;
      total     = drive + load;
      target    = total > 0.0 ? rail * drive / total : supply_q[k];
      decay     = total > 0.0 ? $exp(-total * PeriodS / CapacitanceF) : 1.0;
      supply_d[k] = target + (supply_q[k] - target) * decay;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumCores; k++) supply_q[k] <= vid_volts(real'(vid_i[k / CoresPerCluster]));
    end else begin
      for (int k = 0; k < NumCores; k++) begin
        supply_q[k] <= enable_i ? supply_d[k] : vid_volts(real'(vid_i[k / CoresPerCluster]));
      end
    end
  end

  // ---- Comparators -------------------------------------------------------------
  // Bit i is 1 when the supply at the end of the cycle is above comparator i,
  // at the reference less 20 mV and 5 mV and plus 5 mV and 20 mV

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      real reference;
      reference = vid_volts(real'(vref_i[k]));
      cmp_o[k][0] = supply_d[k] > reference - FarV;
      cmp_o[k][1] = supply_d[k] > reference - NearV;
      cmp_o[k][2] = supply_d[k] > reference + NearV;
      cmp_o[k][3] = supply_d[k] > reference + FarV;
      if (!enable_i) cmp_o[k] = 4'b0011;
    end
  end

  // ---- Supply in 1/16 VID --------------------------------------------------------

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      real sixteenths;
      sixteenths = (supply_q[k] - VoltBase) / VoltStep * 16.0;
      if (!enable_i) begin
        supply_o[k] = 16'(vid_i[k / CoresPerCluster]) << 4;
      end else if (sixteenths <= 0.0) begin
        supply_o[k] = '0;
      end else begin
        supply_o[k] = 16'($rtoi(sixteenths + 0.5));
      end
    end
  end

endmodule
