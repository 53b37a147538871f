// =============================================================================
// oc_tb_if.sv : testbench signal bundles
// =============================================================================

// -----------------------------------------------------------------------------
// Clock, reset and cycle count
// -----------------------------------------------------------------------------
interface oc_sys_tb_if (
    input logic clk
);
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface

// -----------------------------------------------------------------------------
// Register port
// -----------------------------------------------------------------------------
interface oc_axil_tb_if (
    input logic clk,
    input logic rst_n
);
  logic [oc_pkg::AxiAddrW-1:0] awaddr;
  logic                        awvalid;
  logic                        awready;
  logic [oc_pkg::AxiDataW-1:0] wdata;
  logic [                 3:0] wstrb;
  logic                        wvalid;
  logic                        wready;
  logic [                 1:0] bresp;
  logic                        bvalid;
  logic                        bready;
  logic [oc_pkg::AxiAddrW-1:0] araddr;
  logic                        arvalid;
  logic                        arready;
  logic [oc_pkg::AxiDataW-1:0] rdata;
  logic [                 1:0] rresp;
  logic                        rvalid;
  logic                        rready;
endinterface

// -----------------------------------------------------------------------------
// Ingest stream
// -----------------------------------------------------------------------------
interface oc_ingest_tb_if (
    input logic clk,
    input logic rst_n
);
  logic [oc_pkg::IngestW-1:0] tdata;
  logic                       tvalid;
  logic                       tready;
endinterface

// -----------------------------------------------------------------------------
// Plan stream
// -----------------------------------------------------------------------------
interface oc_plan_tb_if (
    input logic clk,
    input logic rst_n
);
  logic [oc_pkg::PlanW-1:0] tdata;
  logic                     tvalid;
  logic                     tready;
  logic                     tlast;
endinterface

// -----------------------------------------------------------------------------
// Burst-list stream
// -----------------------------------------------------------------------------
interface oc_list_tb_if (
    input logic clk,
    input logic rst_n
);
  logic [   oc_pkg::ListW-1:0] tdata;
  logic [oc_pkg::CarrierW-1:0] tdest;
  logic                        tvalid;
  logic                        tready;
  logic                        tlast;
endinterface

// -----------------------------------------------------------------------------
// Hub time
// -----------------------------------------------------------------------------
interface oc_hub_tb_if (
    input logic clk,
    input logic rst_n
);
  logic                   tick;
  logic                   sync;
  logic [oc_pkg::SfW-1:0] number;
endinterface
