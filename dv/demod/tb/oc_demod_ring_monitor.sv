// =============================================================================
// oc_demod_ring_monitor.sv : ring occupancy from the window and region buses
// =============================================================================

module oc_demod_ring_monitor
  import oc_demod_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [  CountW-1:0] stored        [Carriers],
    input logic [  CountW-1:0] tail          [Carriers],
    input logic [Carriers-1:0] holding,
    input logic [  CountW-1:0] oldest        [Carriers],
    input logic                start,
    input logic [CarrierW-1:0] start_carrier,
    input logic                answer_valid,
    input logic                answer_keep,
    input logic [CarrierW-1:0] answer_carrier,
    input logic                end_valid,
    input logic [CarrierW-1:0] end_carrier,
    input logic [  CountW-1:0] end_count,
    input logic [ StatusW-1:0] end_status,
    input logic                region_valid,
    input logic                region_ready,
    input logic [CarrierW-1:0] region_carrier,
    input logic [  CountW-1:0] region_base,
    input logic                region_skip,
    input logic                done,
    input logic [CarrierW-1:0] done_carrier
);

  // A window still needs its beats from its start until its lookup answer
  // drops it, or until the pipeline has taken its burst's end
  typedef struct {
    logic [CountW-1:0] base;
    bit                answered;
  } window_t;

  window_t     windows[Carriers][$];
  int unsigned regions[Carriers];
  logic        holding_before[Carriers];
  longint      cycle;

  // Beats from an older mark to the newest stored. A mark ahead of the
  // newest beat holds nothing.
  function automatic int unsigned beats_after(logic [CountW-1:0] newest, logic [CountW-1:0] mark);
    logic [CountW-1:0] distance;
    distance = newest - mark;
    return distance[CountW-1] ? 0 : int'(distance);
  endfunction

  function automatic void fault(string text);
    oc_demod_tb_pkg::tb_ring_faults++;
    $display("ERROR [ring] %s", text);
  endfunction

  initial oc_demod_tb_pkg::tb_ring_monitor = 1'b1;

  always @(posedge clk) begin
    oc_demod_tb_pkg::tb_ring_event_t event_item;
    cycle++;
    if (!rst_n) begin
      foreach (windows[c]) begin
        windows[c].delete();
        regions[c]        = 0;
        holding_before[c] = 1'b0;
      end
    end else begin

      // Regions and window ends
      if (region_valid && region_ready) begin
        regions[region_carrier]++;
        event_item = '{cycle, region_carrier, region_base, 0, region_skip};
        oc_demod_tb_pkg::tb_ring_regions.push_back(event_item);
      end
      if (done) begin
        if (regions[done_carrier] == 0)
          fault($sformatf("carrier %0d: decision without a region", done_carrier));
        else regions[done_carrier]--;
      end
      if (end_valid) begin
        event_item = '{cycle, end_carrier, end_count, end_status, 1'b0};
        oc_demod_tb_pkg::tb_ring_ends.push_back(event_item);
      end

      // The pipeline was done with its burst in the cycle before
      for (int c = 0; c < Carriers; c++) begin
        if (holding_before[c] && !holding[c]) begin
          if (windows[c].size() == 0 || !windows[c][0].answered)
            fault($sformatf("carrier %0d: burst ended without a kept window", c));
          else void'(windows[c].pop_front());
        end
        holding_before[c] = holding[c];
      end

      // Occupancy from the oldest beat still needed: the pipeline's tail while
      // it holds a burst, else the base of the oldest window still needed
      for (int c = 0; c < Carriers; c++) begin
        logic [CountW-1:0] mark;
        int unsigned       occupancy;
        oc_demod_tb_pkg::tb_ring_behind[c] = int'(CountW'(stored[c] - oldest[c]));
        if (oc_demod_tb_pkg::tb_ring_behind[c] > oc_demod_tb_pkg::tb_ring_count_max)
          oc_demod_tb_pkg::tb_ring_count_max = oc_demod_tb_pkg::tb_ring_behind[c];
        if (holding[c]) mark = tail[c];
        else if (windows[c].size() != 0) mark = windows[c][0].base;
        else mark = stored[c];
        if ($isunknown({stored[c], mark})) continue;
        occupancy = beats_after(stored[c], mark);
        if (occupancy > oc_demod_tb_pkg::tb_ring_occupancy_max) begin
          oc_demod_tb_pkg::tb_ring_occupancy_max     = occupancy;
          oc_demod_tb_pkg::tb_ring_occupancy_carrier = c;
        end
      end

      // Answers in start order, then the starts of this cycle
      if (answer_valid) begin
        int found;
        found = -1;
        foreach (windows[answer_carrier][i]) begin
          if (!windows[answer_carrier][i].answered) begin
            found = i;
            break;
          end
        end
        if (found < 0) fault($sformatf("carrier %0d: answer without a window", answer_carrier));
        else if (answer_keep) windows[answer_carrier][found].answered = 1'b1;
        else windows[answer_carrier].delete(found);
      end
      if (start) windows[start_carrier].push_back('{stored[start_carrier], 1'b0});
    end
  end

endmodule
