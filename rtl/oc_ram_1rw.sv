// =============================================================================
// oc_ram_1rw.sv : single-port RAM wrapper
// =============================================================================

module oc_ram_1rw #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

`ifdef OC_MACROS
  localparam bit UseMacros = (Depth * Width > 4096);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
    oc_ram_1rw_tiled #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiled (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_array
    logic [Width-1:0] storage[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          storage[addr] <= wdata;
        end else begin
          rdata <= storage[addr];
        end
      end
    end
  end

endmodule
