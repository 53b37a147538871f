// =============================================================================
// fakeregfile_128x64.sv : simulation model of the 128 x 64 register file macro
// =============================================================================

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] storage[128];

  // Write where the mask bit is set
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (wdata_in & wmask_in) | (storage[waddr_in] & ~wmask_in);
    end
  end

  // A read of the word being written returns the old word. Read data is only
  // defined the cycle after a read, so any other cycle drives X.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
