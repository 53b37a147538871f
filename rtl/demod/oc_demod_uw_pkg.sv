// =============================================================================
// oc_demod_uw_pkg.sv : UW engine widths and records
// =============================================================================

package oc_demod_uw_pkg;
  import oc_demod_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // A rotated sample reaches +4096, and 16 of them +65536
  localparam int unsigned TermW       = SampleW + 2;
  localparam int unsigned CorrW       = TermW + 4;
  localparam int unsigned SquareW     = 2 * SampleW - 1;
  localparam int unsigned PowerW      = SquareW + 1;
  localparam int unsigned EnergyW     = PowerW + 6;
  localparam int unsigned CorrSquareW = 2 * CorrW - 3;
  localparam int unsigned MetricW     = CorrSquareW + 3;
  localparam int unsigned ProductW    = 2 * CorrW - 1;
  localparam int unsigned CrossW      = ProductW + 1;
  localparam int unsigned CandidateW  = 6;
  localparam int unsigned IndexW      = 6;
  localparam int unsigned MuW         = 5;

  // Requests per region at W = 0, two beats each
  localparam int unsigned BaseRequests = UwSymbols / 2;

  // Scan timing. A region's last request lands in the snapshot chain
  // ReadToScan cycles after it is taken. Regions leave the chain at least
  // ScanGap cycles apart, which holds each search result for eight cycles.
  localparam int unsigned ReadToScan   = 8;
  localparam int unsigned ScanGap      = 7;
  localparam int unsigned ScanLeftW    = 6;
  localparam int unsigned ResultHold   = ScanGap + 1;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [CorrW-1:0] re;
    logic signed [CorrW-1:0] im;
  } corr_t;

  typedef struct packed {
    corr_t [Segments-1:0] corr;
    logic [EnergyW-1:0]   energy;
  } candidate_t;

  // Best candidate of a region, held for the back end
  typedef struct packed {
    logic [MetricW-1:0]    metric;
    logic [MetricW-1:0]    metric_before;
    logic [MetricW-1:0]    metric_after;
    candidate_t            best;
    logic [CandidateW-1:0] position;
    logic [WindowW-1:0]    window;
    logic [ThresholdW-1:0] threshold;
  } search_t;

  // Region data kept from the read start to the estimate write
  typedef struct packed {
    burst_t              burst;
    logic [CarrierW-1:0] carrier;
    logic [CountW-1:0]   base;
  } region_t;

  // Estimate array word
  typedef struct packed {
    burst_t            burst;
    estimate_t         estimate;
    logic              searched;
    logic [CountW-1:0] base;
  } entry_t;

endpackage
