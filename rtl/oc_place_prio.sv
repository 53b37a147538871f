// =============================================================================
// oc_place_prio.sv : lowest set bit finder
// =============================================================================

module oc_place_prio #(
    parameter  int unsigned Width  = 32,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] bits,
    output logic              any,
    output logic [ Width-1:0] first,
    output logic [IndexW-1:0] index
);

  if (Width == 1) begin : g_single
    assign any   = bits[0];
    assign first = bits;
    assign index = '0;
  end else begin : g_tree
    localparam int unsigned Levels = $clog2(Width);

    // -------------------------------------------------------------------------
    // Prefix OR
    // -------------------------------------------------------------------------
    // Doubling steps keep the depth at log2(Width) instead of a ripple chain.
    logic [Width-1:0] prefix[Levels+1];
    logic [Width-1:0] below;

    assign prefix[0] = bits;

    for (genvar level = 0; level < Levels; level++) begin : g_level
      assign prefix[level+1] = prefix[level] | (prefix[level] << (1 << level));
    end

    assign below = {prefix[Levels][Width-2:0], 1'b0};
    assign any   = prefix[Levels][Width-1];
    assign first = bits & ~below;

    // -------------------------------------------------------------------------
    // Binary index
    // -------------------------------------------------------------------------
    always_comb begin
      index = '0;
      for (int unsigned i = 0; i < Width; i++) begin
        index |= first[i] ? IndexW'(i) : '0;
      end
    end
  end

endmodule
