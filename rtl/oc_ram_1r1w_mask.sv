// =============================================================================
// oc_ram_1r1w_mask.sv : one-read one-write RAM wrapper with a bit write mask
// =============================================================================

module oc_ram_1r1w_mask #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [$clog2(Depth)-1:0] raddr,
    output logic [        Width-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] waddr,
    input  logic [        Width-1:0] wdata,
    input  logic [        Width-1:0] wmask
);

  // Read data is defined only in the cycle after a read. A read of the word
  // being written returns the old word in both builds.
`ifdef OC_MACROS
  localparam bit UseMacros = (Depth * Width >= 4096);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
    // -------------------------------------------------------------------------
    // Macro choice
    // -------------------------------------------------------------------------
    localparam oc_ram_pkg::ram_port_e Port = oc_ram_pkg::TwoPort;
    localparam int unsigned Macro = oc_ram_pkg::cheapest_macro(Port, Depth, Width);
    localparam int unsigned MacroDepth = oc_ram_pkg::macro_depth(Port, Macro);
    localparam int unsigned MacroWidth = oc_ram_pkg::macro_width(Port, Macro);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Banks = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Slices = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned AddrW = $clog2(Depth);
    localparam int unsigned RowW = Slices * MacroWidth;

    // -------------------------------------------------------------------------
    // Address split
    // -------------------------------------------------------------------------
    logic [MacroAddrW-1:0]           read_addr;
    logic [MacroAddrW-1:0]           write_addr;
    logic [     BankW-1:0]           read_bank;
    logic [     BankW-1:0]           write_bank;
    logic [      RowW-1:0]           row_wdata;
    logic [      RowW-1:0]           row_wmask;
    logic [     Banks-1:0][RowW-1:0] row_rdata;

    assign read_addr  = MacroAddrW'(raddr);
    assign write_addr = MacroAddrW'(waddr);
    assign row_wdata  = RowW'(wdata);
    assign row_wmask  = RowW'(wmask);

    if (Banks > 1) begin : g_bank
      assign read_bank  = raddr[AddrW-1:MacroAddrW];
      assign write_bank = waddr[AddrW-1:MacroAddrW];
    end else begin : g_one_bank
      assign read_bank  = '0;
      assign write_bank = '0;
    end

    // -------------------------------------------------------------------------
    // Macro array
    // -------------------------------------------------------------------------
    for (genvar b = 0; b < Banks; b++) begin : g_banks
      logic bank_re;
      logic bank_we;

      assign bank_re = re & (read_bank == BankW'(b));
      assign bank_we = we & (write_bank == BankW'(b));

      for (genvar s = 0; s < Slices; s++) begin : g_slices
        logic [MacroWidth-1:0] slice_wdata;
        logic [MacroWidth-1:0] slice_wmask;
        logic [MacroWidth-1:0] slice_rdata;

        assign slice_wdata = row_wdata[s*MacroWidth+:MacroWidth];
        assign slice_wmask = row_wmask[s*MacroWidth+:MacroWidth];
        assign row_rdata[b][s*MacroWidth+:MacroWidth] = slice_rdata;

        if (Macro == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (bank_re),
              .raddr_in (read_addr),
              .rdata_out(slice_rdata),
              .wclk     (clk),
              .wen_in   (bank_we),
              .waddr_in (write_addr),
              .wdata_in (slice_wdata),
              .wmask_in (slice_wmask)
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (bank_re),
              .raddr_in (read_addr),
              .rdata_out(slice_rdata),
              .wclk     (clk),
              .wen_in   (bank_we),
              .waddr_in (write_addr),
              .wdata_in (slice_wdata),
              .wmask_in (slice_wmask)
          );
        end
      end
    end

    // -------------------------------------------------------------------------
    // Read select
    // -------------------------------------------------------------------------
    if (Banks > 1) begin : g_select
      logic [BankW-1:0] read_bank_q;

      always_ff @(posedge clk) begin
        if (re) begin
          read_bank_q <= read_bank;
        end
      end

      assign rdata = row_rdata[read_bank_q][Width-1:0];
    end else begin : g_one_row
      assign rdata = row_rdata[0][Width-1:0];
    end
  end else begin : g_array
    logic [Width-1:0] storage[Depth];

    always_ff @(posedge clk) begin
      if (we) begin
        storage[waddr] <= (wdata & wmask) | (storage[waddr] & ~wmask);
      end
      if (re) begin
        rdata <= storage[raddr];
      end
    end
  end

endmodule
