// =============================================================================
// oc_demod_uw_fv.sv : UW engine search result spacing proof harness
// =============================================================================

module oc_demod_uw_fv
  import oc_demod_pkg::*;
  import oc_demod_uw_pkg::*;
(
    input logic clk,

    // Settings
    input config_t settings,

    // Region queue
    input logic                  region_valid,
    input logic   [CarrierW-1:0] region_carrier,
    input logic   [  CountW-1:0] region_base,
    input logic   [ WindowW-1:0] region_window,
    input logic                  region_skip,
    input burst_t                region_burst,

    // Ring
    input logic             ring_ready,
    input logic [BeatW-1:0] ring_data,
    input logic [BeatW-1:0] ring_data_next,

    // Estimate takes
    input logic                take,
    input logic [CarrierW-1:0] take_carrier
);

  localparam int unsigned SinceW = 4;

  // Reset is held in the first cycle only, so every trace starts from reset.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  oc_demod_cfg_if cfg ();
  oc_demod_region_if region ();
  oc_demod_ring_read_if ring ();
  oc_demod_estimate_if estimate ();

  assign cfg.cfg               = settings;
  assign cfg.bank_valid        = '0;
  assign cfg.bank_first        = '{default: '0};
  assign region.valid          = region_valid;
  assign region.carrier        = region_carrier;
  assign region.base           = region_base;
  assign region.window         = region_window;
  assign region.skip           = region_skip;
  assign region.burst          = region_burst;
  assign ring.ready            = ring_ready;
  assign ring.data             = ring_data;
  assign ring.data_next        = ring_data_next;
  assign estimate.rd_carrier   = '0;
  assign estimate.take         = take;
  assign estimate.take_carrier = take_carrier;

  oc_demod_uw dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .region  (region),
      .ring    (ring),
      .estimate(estimate)
  );

  // The ring answers every request two cycles after it is taken
  logic [1:0] request_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_delay <= '0;
    end else begin
      request_delay <= {request_delay[0], ring.valid && ring.ready};
    end
  end

  assign ring.rsp_valid = request_delay[1];

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
  logic                  region_waiting;
  logic   [CarrierW-1:0] waiting_carrier;
  logic   [  CountW-1:0] waiting_base;
  logic   [ WindowW-1:0] waiting_window;
  logic                  waiting_skip;
  burst_t                waiting_burst;

  always_ff @(posedge clk) begin
    region_waiting  <= rst_n && region_valid && !region.ready;
    waiting_carrier <= region_carrier;
    waiting_base    <= region_base;
    waiting_window  <= region_window;
    waiting_skip    <= region_skip;
    waiting_burst   <= region_burst;
  end

  always_comb begin
    if (rst_n) begin
      if (region_waiting) begin
        m_region_held :
        assume (region_valid && region_carrier == waiting_carrier &&
                                region_base == waiting_base && region_window == waiting_window &&
                                region_skip == waiting_skip && region_burst == waiting_burst);
      end
      if (region_valid) begin
        m_window_range : assume (region_window <= WindowW'(WindowMax));
      end
      if (take) begin
        m_take_ready : assume (estimate.ready[take_carrier]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result spacing
  // ---------------------------------------------------------------------------
  // Counted as the UW checker counts it, saturating at ResultHold
  logic [SinceW-1:0] since_result;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_result <= SinceW'(ResultHold);
    end else if (dut.result_valid) begin
      since_result <= SinceW'(1);
    end else if (since_result < SinceW'(ResultHold)) begin
      since_result <= since_result + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && dut.result_valid) begin
      a_result_spacing : assert (since_result >= SinceW'(ResultHold));
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // Cycles since the last request of a region was taken, saturating
  localparam int unsigned FinalW = 6;

  logic [FinalW-1:0] since_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_final <= '1;
    end else if (dut.final_taken) begin
      since_final <= FinalW'(1);
    end else if (since_final != '1) begin
      since_final <= since_final + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (dut.hold_valid) begin
        l_hold_range : assert (dut.hold_window <= WindowW'(WindowMax));
      end
      if (dut.front_active) begin
        l_front_range :
        assert (dut.front_index <= dut.front_last &&
                                dut.front_window <= WindowW'(WindowMax) &&
                                dut.front_last == IndexW'(BaseRequests - 1) +
                                IndexW'(dut.front_window));
        if (since_final != '1) begin
          l_front_after_final : assert (FinalW'(dut.front_index) < since_final);
        end
      end
      l_final_tag_0 :
      assert ((dut.tag_valid[0] && dut.tag_final[0]) == (since_final == FinalW'(1)));
      l_final_tag_1 :
      assert ((dut.tag_valid[1] && dut.tag_final[1]) == (since_final == FinalW'(2)));
      l_final_response :
      assert ((dut.u_corr.response_valid && dut.u_corr.response_tag.final_beat) ==
                                 (since_final == FinalW'(3)));
      l_final_square :
      assert ((dut.u_corr.square_valid && dut.u_corr.square_tag.final_beat) ==
                               (since_final == FinalW'(4)));
      l_final_power :
      assert ((dut.u_corr.power_valid && dut.u_corr.power_tag.final_beat) ==
                              (since_final == FinalW'(5)));
      l_final_term :
      assert ((dut.u_corr.term_valid && dut.u_corr.term_tag.final_beat) ==
                             (since_final == FinalW'(6)));
      l_final_load : assert (dut.load == (since_final == FinalW'(ReadToScan - 1)));
      if (dut.u_scan.emitting) begin
        l_scan_left :
        assert (dut.u_scan.emit_position <= dut.u_scan.emit_last &&
                              dut.u_scan.emit_last <= CandidateW'(4 * WindowMax) &&
                              ScanLeftW'(dut.u_scan.emit_last - dut.u_scan.emit_position) +
                              ScanLeftW'(ReadToScan) == dut.scan_left);
      end else begin
        l_scan_idle : assert (dut.scan_left < ScanLeftW'(ReadToScan));
      end
      if (since_final != '0 && since_final <= FinalW'(ReadToScan - 1)) begin
        l_final_flight :
        assert (!dut.u_scan.emitting &&
                                 dut.scan_left <= ScanLeftW'(ReadToScan) - ScanLeftW'(since_final));
      end
    end
  end

`ifdef OC_FV_COVER
  // Two results exactly ResultHold cycles apart
  logic              result_seen;
  logic [SinceW-1:0] gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_seen <= 1'b0;
      gap         <= '0;
    end else if (dut.result_valid) begin
      result_seen <= 1'b1;
      gap         <= SinceW'(1);
    end else if (gap != '1) begin
      gap <= gap + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_result_close : cover (dut.result_valid && result_seen && gap == SinceW'(ResultHold));
    end
  end
`endif

endmodule
