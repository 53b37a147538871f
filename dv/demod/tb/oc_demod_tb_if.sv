// =============================================================================
// oc_demod_tb_if.sv : demodulator testbench signal bundles
// =============================================================================

// -----------------------------------------------------------------------------
// Clock, reset and cycle count
// -----------------------------------------------------------------------------
interface oc_demod_sys_tb_if (
    input logic clk
);
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface

// -----------------------------------------------------------------------------
// Register port
// -----------------------------------------------------------------------------
interface oc_demod_axil_tb_if (
    input logic clk,
    input logic rst_n
);
  logic [oc_demod_pkg::AxiAddrW-1:0] awaddr;
  logic                              awvalid;
  logic                              awready;
  logic [oc_demod_pkg::AxiDataW-1:0] wdata;
  logic [                       3:0] wstrb;
  logic                              wvalid;
  logic                              wready;
  logic [                       1:0] bresp;
  logic                              bvalid;
  logic                              bready;
  logic [oc_demod_pkg::AxiAddrW-1:0] araddr;
  logic                              arvalid;
  logic                              arready;
  logic [oc_demod_pkg::AxiDataW-1:0] rdata;
  logic [                       1:0] rresp;
  logic                              rvalid;
  logic                              rready;
endinterface

// -----------------------------------------------------------------------------
// Sample stream
// -----------------------------------------------------------------------------
interface oc_demod_sample_tb_if (
    input logic clk,
    input logic rst_n
);
  logic [ oc_demod_pkg::BeatW-1:0] tdata;
  logic [oc_demod_pkg::TuserW-1:0] tuser;
  logic                            tvalid;
  logic                            tready;
endinterface

// -----------------------------------------------------------------------------
// Burst-list stream
// -----------------------------------------------------------------------------
interface oc_demod_list_tb_if (
    input logic clk,
    input logic rst_n
);
  logic [                    63:0] tdata;
  logic [oc_demod_pkg::CarrierW-1:0] tdest;
  logic                            tlast;
  logic                            tvalid;
  logic                            tready;
endinterface

// -----------------------------------------------------------------------------
// Burst output stream
// -----------------------------------------------------------------------------
interface oc_demod_burst_tb_if (
    input logic clk,
    input logic rst_n
);
  logic [                    63:0] tdata;
  logic [oc_demod_pkg::CarrierW-1:0] tdest;
  logic                            tlast;
  logic                            tvalid;
  logic                            tready;
endinterface

// -----------------------------------------------------------------------------
// Report stream
// -----------------------------------------------------------------------------
interface oc_demod_report_tb_if (
    input logic clk,
    input logic rst_n
);
  logic [63:0] tdata;
  logic        tvalid;
  logic        tready;
endinterface
