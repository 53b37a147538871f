// =============================================================================
// oc_ram_1rw_tiled.sv : single-port RAM built from platform macros
// =============================================================================

module oc_ram_1rw_tiled #(
    parameter int unsigned Depth = 8192,
    parameter int unsigned Width = 80
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  localparam oc_ram_pkg::ram_port_e Port = oc_ram_pkg::SinglePort;
  localparam int unsigned Macro = oc_ram_pkg::cheapest_macro(Port, Depth, Width);
  localparam int unsigned MacroDepth = oc_ram_pkg::macro_depth(Port, Macro);
  localparam int unsigned MacroWidth = oc_ram_pkg::macro_width(Port, Macro);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Banks = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Slices = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned RowW = Slices * MacroWidth;

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------
  logic [MacroAddrW-1:0]           macro_addr;
  logic [     BankW-1:0]           bank;
  logic [     BankW-1:0]           bank_q;
  logic [      RowW-1:0]           row_wdata;
  logic [     Banks-1:0][RowW-1:0] row_rdata;
  logic                            read;
  logic                            read_q;
  logic [     Width-1:0]           hold_q;

  assign macro_addr = MacroAddrW'(addr);
  assign row_wdata  = RowW'(wdata);
  assign read       = en & ~we;

  if (Banks > 1) begin : g_bank
    assign bank = addr[AddrW-1:MacroAddrW];
  end else begin : g_one_bank
    assign bank = '0;
  end

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < Banks; b++) begin : g_banks
    logic bank_en;

    assign bank_en = en & (bank == BankW'(b));

    for (genvar s = 0; s < Slices; s++) begin : g_slices
      logic [MacroWidth-1:0] slice_wdata;
      logic [MacroWidth-1:0] slice_rdata;

      assign slice_wdata = row_wdata[s*MacroWidth+:MacroWidth];
      assign row_rdata[b][s*MacroWidth+:MacroWidth] = slice_rdata;

      if (Macro == 0) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (Macro == 1) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (Macro == 2) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read select and hold
  // ---------------------------------------------------------------------------
  // The macro output is only defined the cycle after a read, so the word is
  // kept in hold_q until the next read.
  always_ff @(posedge clk) begin
    read_q <= read;
    if (read) begin
      bank_q <= bank;
    end
    if (read_q) begin
      hold_q <= rdata;
    end
  end

  assign rdata = read_q ? row_rdata[bank_q][Width-1:0] : hold_q;

endmodule
