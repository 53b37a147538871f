// =============================================================================
// oc_alloc.sv : demand allocator
// =============================================================================

module oc_alloc
  import oc_pkg::*;
  import oc_alloc_pkg::*;
#(
    parameter int unsigned Terminals = NumTerminals
) (
    input logic clk,
    input logic rst_n,

    oc_scan_if.alloc      scan,
    oc_burst_if.alloc     burst,
    oc_plan_ctrl_if.alloc plan,
    oc_tables_if.user     tables,
    oc_event_if.alloc     events
);

  localparam int unsigned AddrW = $clog2(Terminals);

  typedef logic [AddrW-1:0] addr_t;

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseScan,
    PhaseCra,
    PhaseFinish
  } phase_e;

  phase_e phase;

  // ---------------------------------------------------------------------------
  // Plan sequence
  // ---------------------------------------------------------------------------
  sf_t target;
  logic abort_seen;
  logic prev_valid;
  sf_t prev_target;
  logic prev_cra_only;
  logic settle_enable;
  logic seed_enable;
  logic seed_from_cra;
  logic scan_start;
  logic scan_done;
  logic cra_start;
  logic cra_done;

  assign scan_start = (phase == PhaseIdle) && plan.compute;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase         <= PhaseIdle;
      target        <= '0;
      abort_seen    <= 1'b0;
      prev_valid    <= 1'b0;
      prev_target   <= '0;
      prev_cra_only <= 1'b0;
      settle_enable <= 1'b0;
      seed_enable   <= 1'b0;
      seed_from_cra <= 1'b0;
      cra_start     <= 1'b0;
    end else begin
      cra_start <= 1'b0;
      if (phase != PhaseIdle && plan.abort) begin
        abort_seen <= 1'b1;
      end

      case (phase)
        // Settlement needs a previous plan that completed, and seeding one
        // whose target came just before. Reset forgets the previous plan.
        PhaseIdle: begin
          if (plan.compute) begin
            phase         <= PhaseScan;
            target        <= plan.target;
            abort_seen    <= plan.abort;
            settle_enable <= prev_valid && !prev_cra_only;
            seed_enable   <= prev_valid && (plan.target == prev_target + 1'b1);
            seed_from_cra <= prev_cra_only;
          end
        end

        PhaseScan: begin
          if (scan_done) begin
            phase     <= PhaseCra;
            cra_start <= 1'b1;
          end
        end

        PhaseCra: begin
          if (cra_done) begin
            phase <= PhaseFinish;
          end
        end

        PhaseFinish: begin
          phase         <= PhaseIdle;
          prev_valid    <= 1'b1;
          prev_target   <= target;
          prev_cra_only <= abort_seen;
        end

        default: phase <= PhaseIdle;
      endcase
    end
  end

  assign plan.scan_done     = scan_done;
  assign plan.cra_done      = cra_done;
  assign plan.done          = (phase == PhaseFinish);
  assign plan.done_cra_only = (phase == PhaseFinish) && abort_seen;

  // ---------------------------------------------------------------------------
  // Demand table
  // ---------------------------------------------------------------------------
  logic          entry_en;
  logic          entry_we;
  addr_t         entry_addr;
  demand_entry_t entry_wdata;
  demand_entry_t entry_rdata;

  logic          scan_entry_en;
  logic          scan_entry_we;
  addr_t         scan_entry_addr;
  demand_entry_t scan_entry_wdata;

  logic          cra_entry_en;
  logic          cra_entry_we;
  addr_t         cra_entry_addr;
  demand_entry_t cra_entry_wdata;

  always_comb begin
    if (phase == PhaseScan) begin
      entry_en    = scan_entry_en;
      entry_we    = scan_entry_we;
      entry_addr  = scan_entry_addr;
      entry_wdata = scan_entry_wdata;
    end else begin
      entry_en    = cra_entry_en;
      entry_we    = cra_entry_we;
      entry_addr  = cra_entry_addr;
      entry_wdata = cra_entry_wdata;
    end
  end

  oc_ram_1rw #(
      .Depth(Terminals),
      .Width(EntryW)
  ) u_entries (
      .clk  (clk),
      .en   (entry_en),
      .we   (entry_we),
      .addr (entry_addr),
      .wdata(entry_wdata),
      .rdata(entry_rdata)
  );

  // ---------------------------------------------------------------------------
  // List pointers
  // ---------------------------------------------------------------------------
  logic  [NumLists-1:0] next_we;
  addr_t [NumLists-1:0] next_addr;
  addr_t [NumLists-1:0] next_wdata;

  // verilator lint_off UNUSEDSIGNAL
  // The pointers are written by the scan and are not read back yet.
  addr_t [NumLists-1:0] next_rdata;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar list = 0; list < NumLists; list++) begin : g_next
    oc_ram_1rw #(
        .Depth(Terminals),
        .Width(AddrW)
    ) u_next (
        .clk  (clk),
        .en   (next_we[list]),
        .we   (next_we[list]),
        .addr (next_addr[list]),
        .wdata(next_wdata[list]),
        .rdata(next_rdata[list])
    );
  end

  // ---------------------------------------------------------------------------
  // Scan
  // ---------------------------------------------------------------------------
  oc_alloc_scan #(
      .Terminals(Terminals)
  ) u_scan (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (scan_start),
      .settle_enable(settle_enable),
      .seed_enable  (seed_enable),
      .seed_from_cra(seed_from_cra),
      .done         (scan_done),
      .scan         (scan),
      .entry_en     (scan_entry_en),
      .entry_we     (scan_entry_we),
      .entry_addr   (scan_entry_addr),
      .entry_wdata  (scan_entry_wdata),
      .prev_granted (entry_rdata.vbdc_granted),
      .prev_edge_cra(entry_rdata.edge_cra),
      .prev_edge_all(entry_rdata.edge_all),
      .next_we      (next_we),
      .next_addr    (next_addr),
      .next_wdata   (next_wdata)
  );

  // ---------------------------------------------------------------------------
  // CRA pass
  // ---------------------------------------------------------------------------
  logic cra_unplaced;

  oc_alloc_cra #(
      .Terminals(Terminals)
  ) u_cra (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (cra_start),
      .done       (cra_done),
      .burst      (burst),
      .unplaced   (cra_unplaced),
      .entry_en   (cra_entry_en),
      .entry_we   (cra_entry_we),
      .entry_addr (cra_entry_addr),
      .entry_wdata(cra_entry_wdata),
      .entry_rdata(entry_rdata)
  );

  always_comb begin
    events.unplaced         = '0;
    events.unplaced[CatCra] = cra_unplaced;
  end

endmodule
