// =============================================================================
// oc_axil_write.sv : AXI4-Lite write address, data and response
// =============================================================================

module oc_axil_write #(
    parameter int unsigned AddrW = 12,
    parameter int unsigned DataW = 32
) (
    input logic clk,
    input logic rst_n,

    // Write channels of the register port
    input  logic [AddrW-1:0] s_axil_awaddr,
    input  logic             s_axil_awvalid,
    output logic             s_axil_awready,
    input  logic [DataW-1:0] s_axil_wdata,
    input  logic             s_axil_wvalid,
    output logic             s_axil_wready,
    output logic [      1:0] s_axil_bresp,
    output logic             s_axil_bvalid,
    input  logic             s_axil_bready,

    // Held write, decoded by the register file
    output logic [AddrW-1:0] write_addr,
    output logic [DataW-1:0] write_data,
    output logic             write_fire,
    input  logic             write_error
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  logic aw_full;
  logic w_full;

  // Ready is gated by rst_n to avoid taking a transfer during reset.
  assign s_axil_awready = rst_n & ~aw_full & ~s_axil_bvalid;
  assign s_axil_wready  = rst_n & ~w_full & ~s_axil_bvalid;
  assign write_fire     = aw_full & w_full & ~s_axil_bvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full       <= 1'b0;
      write_addr    <= '0;
      w_full        <= 1'b0;
      write_data    <= '0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RespOkay;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full    <= 1'b1;
        write_addr <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full     <= 1'b1;
        write_data <= s_axil_wdata;
      end
      if (write_fire) begin
        aw_full       <= 1'b0;
        w_full        <= 1'b0;
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= write_error ? RespSlverr : RespOkay;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

endmodule
