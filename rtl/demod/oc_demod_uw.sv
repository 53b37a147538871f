// =============================================================================
// oc_demod_uw.sv : UW search and burst estimate engine
// =============================================================================

module oc_demod_uw
  import oc_demod_pkg::*;
  import oc_demod_uw_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
          oc_demod_cfg_if.unit         cfg,
          oc_demod_region_if.engine    region,
          oc_demod_ring_read_if.reader ring,
          oc_demod_estimate_if.engine  estimate
);

  localparam int unsigned SideDepth = 8;
  localparam int unsigned SideCountW = $clog2(SideDepth + 1);

  typedef logic [RingAddrW-1:0] ring_addr_t;

  // ---------------------------------------------------------------------------
  // Region intake
  // ---------------------------------------------------------------------------
  // A region is taken only when its carrier has no region in flight and no
  // estimate waiting, so an entry is never written over before it is taken.
  logic                  alive;
  logic   [Carriers-1:0] pending;
  logic   [Carriers-1:0] entry_ready;
  logic                  accept;
  logic                  hold_valid;
  logic   [CarrierW-1:0] hold_carrier;
  logic   [  CountW-1:0] hold_base;
  logic   [ WindowW-1:0] hold_window;
  logic                  hold_skip;
  burst_t                hold_burst;
  logic                  start;
  logic                  skip_write;
  logic                  back_valid;

  assign region.ready = alive && !hold_valid && !pending[region.carrier] &&
      !entry_ready[region.carrier];
  assign accept = region.valid && region.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive      <= 1'b0;
      hold_valid <= 1'b0;
    end else begin
      alive <= 1'b1;
      if (accept) begin
        hold_valid <= 1'b1;
      end else if (start || skip_write) begin
        hold_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      hold_carrier <= region.carrier;
      hold_base    <= region.base;
      hold_window  <= region.window;
      hold_skip    <= region.skip;
      hold_burst   <= region.burst;
    end
  end

  // ---------------------------------------------------------------------------
  // Ring reads
  // ---------------------------------------------------------------------------
  logic                        front_active;
  logic       [  CarrierW-1:0] front_carrier;
  ring_addr_t                  front_addr;
  logic       [    IndexW-1:0] front_index;
  logic       [    IndexW-1:0] front_last;
  logic       [   WindowW-1:0] front_window;
  logic       [ThresholdW-1:0] front_threshold;
  logic                        final_request;
  logic                        request_taken;
  logic                        final_taken;
  logic       [ ScanLeftW-1:0] scan_left;

  // The last request waits until the snapshot chain will be free when it lands
  assign final_request = (front_index == front_last);
  assign ring.valid    = front_active && (!final_request || scan_left <= ScanLeftW'(ReadToScan));
  assign ring.carrier  = front_carrier;
  assign ring.addr     = front_addr;
  assign request_taken = ring.valid && ring.ready;
  assign final_taken   = request_taken && final_request;
  assign start         = hold_valid && !hold_skip && (!front_active || final_taken);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_active <= 1'b0;
    end else begin
      if (start) begin
        front_active <= 1'b1;
      end else if (final_taken) begin
        front_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      front_carrier   <= hold_carrier;
      front_addr      <= hold_base[RingAddrW-1:0];
      front_index     <= '0;
      front_last      <= IndexW'(BaseRequests - 1) + IndexW'(hold_window);
      front_window    <= hold_window;
      front_threshold <= cfg.cfg.threshold;
    end else if (request_taken) begin
      front_addr  <= front_addr + ring_addr_t'(2);
      front_index <= front_index + 1'b1;
    end
  end

  // Request tags, aligned with the response two cycles later. The valid bits
  // are read only by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  logic [           1:0] tag_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic [    IndexW-1:0] tag_index    [2];
  logic                  tag_final    [2];
  logic [   WindowW-1:0] tag_window   [2];
  logic [ThresholdW-1:0] tag_threshold[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[0], request_taken};
    end
  end

  always_ff @(posedge clk) begin
    tag_index[0]     <= front_index;
    tag_final[0]     <= final_request;
    tag_window[0]    <= front_window;
    tag_threshold[0] <= front_threshold;
    tag_index[1]     <= tag_index[0];
    tag_final[1]     <= tag_final[0];
    tag_window[1]    <= tag_window[0];
    tag_threshold[1] <= tag_threshold[0];
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  logic                        load;
  logic       [   WindowW-1:0] load_window;
  logic       [ThresholdW-1:0] load_threshold;
  candidate_t [Candidates-1:0] sums;

  oc_demod_uw_corr u_corr (
      .clk           (clk),
      .rst_n         (rst_n),
      .uw            (cfg.cfg.uw),
      .in_valid      (ring.rsp_valid),
      .in_data       (ring.data),
      .in_data_next  (ring.data_next),
      .in_index      (tag_index[1]),
      .in_final      (tag_final[1]),
      .in_window     (tag_window[1]),
      .in_threshold  (tag_threshold[1]),
      .load          (load),
      .load_window   (load_window),
      .load_threshold(load_threshold),
      .sums          (sums)
  );

  // ---------------------------------------------------------------------------
  // Candidate scan
  // ---------------------------------------------------------------------------
  logic    result_valid;
  search_t result;

  oc_demod_uw_scan u_scan (
      .clk           (clk),
      .rst_n         (rst_n),
      .load          (load),
      .load_window   (load_window),
      .load_threshold(load_threshold),
      .sums          (sums),
      .scan_left     (scan_left),
      .result_valid  (result_valid),
      .result        (result)
  );

  // ---------------------------------------------------------------------------
  // Estimates
  // ---------------------------------------------------------------------------
  estimate_t back_estimate;

  oc_demod_uw_back u_back (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (result_valid),
      .in          (result),
      .out_valid   (back_valid),
      .out_estimate(back_estimate)
  );

  // Region data from the read start to the estimate write
  region_t                  side_in;
  region_t                  side_out;
  // Read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic                     side_ready;
  logic                     side_valid;
  logic    [SideCountW-1:0] side_count;
  // verilator lint_on UNUSEDSIGNAL

  assign side_in = '{burst: hold_burst, carrier: hold_carrier, base: hold_base};

  oc_fifo #(
      .Width($bits(region_t)),
      .Depth(SideDepth)
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start),
      .in_ready (side_ready),
      .in_data  (side_in),
      .out_valid(side_valid),
      .out_ready(back_valid),
      .out_data (side_out),
      .count    (side_count)
  );

  // ---------------------------------------------------------------------------
  // Estimate array
  // ---------------------------------------------------------------------------
  // A skipped region writes its entry in a cycle that the back end leaves free
  logic                  write;
  logic   [CarrierW-1:0] write_carrier;
  entry_t                write_entry;
  entry_t                read_entry;

  assign skip_write = hold_valid && hold_skip && !back_valid;
  assign write      = back_valid || skip_write;

  always_comb begin
    if (back_valid) begin
      write_carrier        = side_out.carrier;
      write_entry.burst    = side_out.burst;
      write_entry.estimate = back_estimate;
      write_entry.searched = 1'b1;
      write_entry.base     = side_out.base;
    end else begin
      write_carrier        = hold_carrier;
      write_entry.burst    = hold_burst;
      write_entry.estimate = '0;
      write_entry.estimate.window = hold_window;
      write_entry.searched = 1'b0;
      write_entry.base     = hold_base;
    end
  end

  oc_ram_1r1w #(
      .Depth(Carriers),
      .Width($bits(entry_t))
  ) u_entries (
      .clk  (clk),
      .re   (1'b1),
      .raddr(estimate.rd_carrier),
      .rdata(read_entry),
      .we   (write),
      .waddr(write_carrier),
      .wdata(write_entry)
  );

  assign estimate.rd_burst    = read_entry.burst;
  assign estimate.rd_estimate = read_entry.estimate;
  assign estimate.rd_searched = read_entry.searched;
  assign estimate.rd_base     = read_entry.base;
  assign estimate.ready       = entry_ready;
  assign region.waiting       = entry_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending     <= '0;
      entry_ready <= '0;
    end else begin
      for (int carrier = 0; carrier < Carriers; carrier++) begin
        if (accept && region.carrier == CarrierW'(carrier)) begin
          pending[carrier] <= 1'b1;
        end else if (write && write_carrier == CarrierW'(carrier)) begin
          pending[carrier] <= 1'b0;
        end
        if (write && write_carrier == CarrierW'(carrier)) begin
          entry_ready[carrier] <= 1'b1;
        end else if (estimate.take && estimate.take_carrier == CarrierW'(carrier)) begin
          entry_ready[carrier] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Region done
  // ---------------------------------------------------------------------------
  assign region.done          = write;
  assign region.done_carrier  = write_carrier;
  assign region.done_detected = back_valid && back_estimate.detected;

endmodule
