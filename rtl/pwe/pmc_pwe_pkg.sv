// =============================================================================
// pmc_pwe_pkg.sv : power estimator constants and local types
// =============================================================================

package pmc_pwe_pkg;

  import pmc_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  // 400e6 x 2^11, so R = floor(RecipNumerator / N) is 2^11 x the interval rate
  localparam int unsigned RecipNumW = 40;
  localparam int unsigned RecipW = 32;
  localparam logic [RecipNumW-1:0] RecipNumerator = 40'd819_200_000_000;
  localparam logic [RecipW-1:0] RecipReset = 32'd2_048_000_000;

  // Q = floor(2^47 / N) turns an interval sum into its mean with a multiply
  localparam int unsigned FactorW = 40;
  localparam int unsigned FactorShift = 47;
  localparam logic [FactorW-1:0] FactorReset = 40'd351_843_720_888;

  // clock period in units of 2^-52 s
  localparam int unsigned PeriodConstW = 24;
  localparam logic [PeriodConstW-1:0] PeriodConst = 24'd11_258_999;

  // value of either range end while the point is not known
  localparam vsq_t VsqUnknown = 16'd47186;
  localparam vid_t VidUnknown = 8'd150;
  localparam vinv_t VinvUnknown = 16'd36409;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned CoreEnergyW = 32;
  localparam int unsigned ClusterEnergyW = 35;
  localparam int unsigned DynEnergyW = 40;
  localparam int unsigned ScaledEnergyW = 56;
  localparam int unsigned LeakPowerW = 51;
  // sums over regulating cores and the leakage of a cluster
  localparam int unsigned RegEnergyW = 51;
  localparam int unsigned CoreLeakW = 70;
  localparam int unsigned TotalLeakW = 53;
  localparam int unsigned PeriodW = 28;
  localparam int unsigned WeightFracW = 16;
  localparam int unsigned LeakIdxW = 3;

  // pass start after a boundary, when every record of the summed interval is written
  localparam int unsigned PassStartDelay = 9;
  // RAM row address
  localparam int unsigned RowW = 8;
  localparam int unsigned RowBits = 128;
  localparam int unsigned RamWords = 256;
  localparam int unsigned LanesW = 8;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [CoreEnergyW-1:0] core_energy_t;
  typedef logic [ClusterEnergyW-1:0] cluster_energy_t;
  typedef logic [RecipW-1:0] recip_t;
  typedef logic [FactorW-1:0] factor_t;

  // operating point stored per interval
  typedef struct packed {
    vsq_t  vsq;
    vid_t  vid;
    vinv_t vinv;
  } interval_point_t;

  // operating point sums over an interval, both range ends added each cycle
  localparam int unsigned VsqSumW = 33;
  localparam int unsigned VidSumW = 25;
  localparam int unsigned VinvSumW = 33;

  typedef struct packed {
    logic [VsqSumW-1:0]  vsq;
    logic [VidSumW-1:0]  vid;
    logic [VinvSumW-1:0] vinv;
  } point_sum_t;

  // interval length and reciprocal stored per interval
  typedef struct packed {
    interval_len_t len;
    recip_t        recip;
  } interval_rate_t;

  // charged supply of a core per interval, 255 x 65,536 cycles at most
  localparam int unsigned ChargeSumW = 24;

  typedef struct packed {
    logic regulating;
    vid_t vid;
  } core_charge_t;

  // energy slot write from the MAC lanes
  typedef struct packed {
    logic                valid;
    logic [CoreIdxW-1:0] core;
    logic                parity;
    core_energy_t        energy;
  } energy_write_t;

endpackage
