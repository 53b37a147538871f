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

  // Bases of the regions handed to the UW engine and not yet decided
  logic [CountW-1:0] bases[Carriers][$];
  longint            cycle;

  // Values at the last occupancy update, which is needed only on a change
  logic [CountW-1:0] last_stored[Carriers];
  logic [CountW-1:0] last_tail[Carriers];
  logic              pushed[Carriers];

  // Beats from an older mark to the newest stored. A mark ahead of the
  // newest beat holds nothing.
  function automatic int unsigned beats_after(logic [CountW-1:0] newest, logic [CountW-1:0] mark);
    logic [CountW-1:0] distance;
    distance = newest - mark;
    return distance[CountW-1] ? 0 : int'(distance);
  endfunction

  initial oc_demod_tb_pkg::tb_ring_monitor = 1'b1;

  always @(posedge clk) begin
    oc_demod_tb_pkg::tb_ring_event_t event_item;
    cycle++;
    if (!rst_n) begin
      foreach (bases[c]) bases[c].delete();
    end else begin

      // Regions and window ends
      if (region_valid && region_ready) begin
        bases[region_carrier].push_back(region_base);
        pushed[region_carrier] = 1'b1;
        event_item = '{cycle, region_carrier, region_base, 0, region_skip};
        oc_demod_tb_pkg::tb_ring_regions.push_back(event_item);
      end
      if (done) begin
        if (bases[done_carrier].size() == 0) begin
          oc_demod_tb_pkg::tb_ring_faults++;
          $display("ERROR [ring] carrier %0d: decision without a region", done_carrier);
        end else void'(bases[done_carrier].pop_front());
      end
      if (end_valid) begin
        event_item = '{cycle, end_carrier, end_count, end_status, 1'b0};
        oc_demod_tb_pkg::tb_ring_ends.push_back(event_item);
      end

      // Occupancy from the oldest unread beat
      for (int c = 0; c < Carriers; c++) begin
        int unsigned occupancy;
        oc_demod_tb_pkg::tb_ring_behind[c] = int'(CountW'(stored[c] - tail[c]));
        if (stored[c] === last_stored[c] && tail[c] === last_tail[c] && !pushed[c]) continue;
        last_stored[c] = stored[c];
        last_tail[c]   = tail[c];
        pushed[c]      = 1'b0;
        if ($isunknown({stored[c], tail[c]})) continue;
        occupancy = beats_after(stored[c], tail[c]);
        for (int i = 0; i < bases[c].size(); i++)
          if (beats_after(stored[c], bases[c][i]) > occupancy)
            occupancy = beats_after(stored[c], bases[c][i]);
        if (occupancy > oc_demod_tb_pkg::tb_ring_occupancy_max) begin
          oc_demod_tb_pkg::tb_ring_occupancy_max     = occupancy;
          oc_demod_tb_pkg::tb_ring_occupancy_carrier = c;
        end
      end
    end
  end

endmodule
