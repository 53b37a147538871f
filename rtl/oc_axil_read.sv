// =============================================================================
// oc_axil_read.sv : AXI4-Lite read address and response
// =============================================================================

module oc_axil_read #(
    parameter int unsigned AddrW = 12,
    parameter int unsigned DataW = 32
) (
    input logic clk,
    input logic rst_n,

    // Read channels of the register port
    input  logic [AddrW-1:0] s_axil_araddr,
    input  logic             s_axil_arvalid,
    output logic             s_axil_arready,
    output logic [DataW-1:0] s_axil_rdata,
    output logic [      1:0] s_axil_rresp,
    output logic             s_axil_rvalid,
    input  logic             s_axil_rready,

    // Held read, decoded by the register file
    output logic [AddrW-1:0] read_addr,
    output logic             read_fire,
    input  logic [DataW-1:0] read_data,
    input  logic             read_error
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  logic ar_full;

  assign s_axil_arready = rst_n & ~ar_full & ~s_axil_rvalid;
  assign read_fire      = ar_full & ~s_axil_rvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full       <= 1'b0;
      read_addr     <= '0;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= '0;
      s_axil_rresp  <= RespOkay;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_full   <= 1'b1;
        read_addr <= s_axil_araddr;
      end
      if (read_fire) begin
        ar_full       <= 1'b0;
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= read_data;
        s_axil_rresp  <= read_error ? RespSlverr : RespOkay;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

endmodule
