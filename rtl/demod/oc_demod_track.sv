// =============================================================================
// oc_demod_track.sv : symbol pipeline of the burst demodulator
// =============================================================================

module oc_demod_track
  import oc_demod_pkg::*;
  import oc_demod_track_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
          oc_demod_cfg_if.unit                       cfg,
          oc_demod_estimate_if.pipeline              estimate,
          oc_demod_window_if.pipeline                window,
          oc_demod_ring_read_if.reader               ring,
    input logic                                      cur_valid,
    input logic                         [SfTagW-1:0] cur_sf,
          oc_demod_stream_if.source                  stream
);

  // ===========================================================================
  // Links between the parts
  // ===========================================================================
  logic                          read_valid;
  logic        [   CarrierW-1:0] read_carrier;
  logic                          slot_valid;
  slot_e                         slot_kind;
  logic        [   CarrierW-1:0] slot_carrier;
  logic        [      StepW-1:0] slot_step;
  logic        [    StatusW-1:0] slot_status;
  logic                          slot_take;
  burst_t                        slot_burst;
  estimate_t                     slot_estimate;
  logic                          slot_searched;

  logic                          nco_step;
  logic                          nco_load;
  logic        [   CarrierW-1:0] nco_carrier;
  logic        [     PhaseW-1:0] nco_load_phase;
  logic signed [     AngleW-1:0] nco_load_freq;
  logic        [   CarrierW-1:0] nco_read_carrier;
  logic        [     PhaseW-1:0] nco_phase;

  logic        [   CarrierW-1:0] esn0_read_carrier;
  logic signed [      Db16W-1:0] esn0_value;

  logic                          block_valid;
  logic        [   CarrierW-1:0] block_carrier;
  logic signed [     AngleW-1:0] block_i;
  logic signed [     AngleW-1:0] block_q;
  logic                          block_last;
  logic        [ SquareLowW-1:0] block_squares_low;
  logic        [SquareHighW-1:0] block_squares_high;
  logic        [  PowerSumW-1:0] block_power;

  logic                          release_valid;
  logic        [   CarrierW-1:0] release_carrier;
  logic                          esn0_valid;
  logic        [   CarrierW-1:0] esn0_carrier;

  // ===========================================================================
  // Carrier choice and ring reads
  // ===========================================================================
  oc_demod_track_select u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .estimate       (estimate),
      .window         (window),
      .ring           (ring),
      .cur_valid      (cur_valid),
      .cur_sf         (cur_sf),
      .read_valid     (read_valid),
      .read_carrier   (read_carrier),
      .slot_valid     (slot_valid),
      .slot_kind      (slot_kind),
      .slot_carrier   (slot_carrier),
      .slot_step      (slot_step),
      .slot_status    (slot_status),
      .slot_take      (slot_take),
      .slot_burst     (slot_burst),
      .slot_estimate  (slot_estimate),
      .slot_searched  (slot_searched),
      .release_valid  (release_valid),
      .release_carrier(release_carrier),
      .esn0_valid     (esn0_valid),
      .esn0_carrier   (esn0_carrier)
  );

  // ===========================================================================
  // Symbol datapath
  // ===========================================================================
  oc_demod_track_symbol u_symbol (
      .clk               (clk),
      .rst_n             (rst_n),
      .pilot             (cfg.cfg.pilot),
      .read_valid        (read_valid),
      .read_carrier      (read_carrier),
      .slot_valid        (slot_valid),
      .slot_kind         (slot_kind),
      .slot_carrier      (slot_carrier),
      .slot_step         (slot_step),
      .slot_status       (slot_status),
      .slot_take         (slot_take),
      .slot_burst        (slot_burst),
      .slot_estimate     (slot_estimate),
      .slot_searched     (slot_searched),
      .ring_data         (ring.data),
      .nco_step          (nco_step),
      .nco_load          (nco_load),
      .nco_carrier       (nco_carrier),
      .nco_load_phase    (nco_load_phase),
      .nco_load_freq     (nco_load_freq),
      .nco_read_carrier  (nco_read_carrier),
      .nco_phase         (nco_phase),
      .esn0_carrier      (esn0_read_carrier),
      .esn0_value        (esn0_value),
      .block_valid       (block_valid),
      .block_carrier     (block_carrier),
      .block_i           (block_i),
      .block_q           (block_q),
      .block_last        (block_last),
      .block_squares_low (block_squares_low),
      .block_squares_high(block_squares_high),
      .block_power       (block_power),
      .stream            (stream)
  );

  // ===========================================================================
  // Pilot loop and Es/N0
  // ===========================================================================
  oc_demod_track_loop u_loop (
      .clk               (clk),
      .rst_n             (rst_n),
      .kp                (cfg.cfg.kp),
      .ki                (cfg.cfg.ki),
      .nco_step          (nco_step),
      .nco_load          (nco_load),
      .nco_carrier       (nco_carrier),
      .nco_load_phase    (nco_load_phase),
      .nco_load_freq     (nco_load_freq),
      .nco_read_carrier  (nco_read_carrier),
      .nco_phase         (nco_phase),
      .block_valid       (block_valid),
      .block_carrier     (block_carrier),
      .block_i           (block_i),
      .block_q           (block_q),
      .block_last        (block_last),
      .block_squares_low (block_squares_low),
      .block_squares_high(block_squares_high),
      .block_power       (block_power),
      .release_valid     (release_valid),
      .release_carrier   (release_carrier),
      .esn0_valid        (esn0_valid),
      .esn0_carrier      (esn0_carrier),
      .esn0_read_carrier (esn0_read_carrier),
      .esn0_value        (esn0_value)
  );

endmodule
