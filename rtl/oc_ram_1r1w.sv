// =============================================================================
// oc_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module oc_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [$clog2(Depth)-1:0] raddr,
    output logic [        Width-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] waddr,
    input  logic [        Width-1:0] wdata
);

`ifdef OC_MACROS
  localparam bit UseMacros = (Depth * Width > 4096);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
    oc_ram_1r1w_tiled #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiled (
        .clk  (clk),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata)
    );
  end else begin : g_array
    logic [Width-1:0] storage[Depth];

    // A read of the word being written returns the old word
    always_ff @(posedge clk) begin
      if (we) begin
        storage[waddr] <= wdata;
      end
      if (re) begin
        rdata <= storage[raddr];
      end
    end
  end

endmodule
