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
    PhasePasses,
    PhaseFinish,
    PhaseWait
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
  logic finish_parity;
  logic decision_known;
  logic prev_emitted;
  logic settle_enable;
  logic seed_enable;
  logic seed_from_cra;
  logic scan_start;
  logic scan_done;
  logic cra_start;
  logic cra_done;
  logic passes_start;
  logic passes_done;
  logic commit;
  burst_count_t fca_max;

  assign scan_start = decision_known &&
      (((phase == PhaseIdle) && plan.compute) || (phase == PhaseWait));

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
      passes_start  <= 1'b0;
      fca_max       <= '0;
    end else begin
      cra_start    <= 1'b0;
      passes_start <= 1'b0;
      if (phase != PhaseIdle && plan.abort) begin
        abort_seen <= 1'b1;
      end

      // Settlement needs a previous plan that completed and that oc_out
      // emitted, and seeding one whose target came just before. Reset
      // forgets the previous plan.
      if (scan_start) begin
        settle_enable <= prev_valid && !prev_cra_only && prev_emitted;
      end

      case (phase)
        PhaseIdle: begin
          if (plan.compute) begin
            phase         <= decision_known ? PhaseScan : PhaseWait;
            target        <= plan.target;
            abort_seen    <= plan.abort;
            seed_enable   <= prev_valid && (plan.target == prev_target + 1'b1);
            seed_from_cra <= prev_cra_only;
            fca_max       <= tables.cfg.fca_max;
          end
        end

        // The scan waits until oc_out has decided the previous plan
        PhaseWait: begin
          if (decision_known) begin
            phase <= PhaseScan;
          end
        end

        PhaseScan: begin
          if (scan_done) begin
            phase     <= PhaseCra;
            cra_start <= 1'b1;
          end
        end

        // An abort that came before the end of the CRA pass skips the rest
        PhaseCra: begin
          if (cra_done) begin
            if (abort_seen || plan.abort) begin
              phase <= PhaseFinish;
            end else begin
              phase        <= PhasePasses;
              passes_start <= 1'b1;
            end
          end
        end

        PhasePasses: begin
          if (passes_done) begin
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

  // ---------------------------------------------------------------------------
  // Decision on the previous plan
  // ---------------------------------------------------------------------------
  // oc_out toggles decision_parity at every plan it decides, and
  // finish_parity toggles at every plan finished here, so the two agree once
  // the previous plan is decided. The flag is cleared at the finish, so that
  // the agreement left from the plan before is not taken while the hand-off
  // is still on its way to oc_out.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_parity  <= 1'b0;
      decision_known <= 1'b1;
      prev_emitted   <= 1'b0;
    end else begin
      prev_emitted <= plan.decision_emitted;
      if (phase == PhaseFinish) begin
        finish_parity  <= !finish_parity;
        decision_known <= 1'b0;
      end else begin
        decision_known <= !prev_valid || (plan.decision_parity == finish_parity);
      end
    end
  end

  assign plan.scan_done     = scan_done;
  assign plan.cra_done      = cra_done;
  assign plan.done          = (phase == PhaseFinish);
  assign plan.done_cra_only = (phase == PhaseFinish) && abort_seen;
  assign commit             = (phase == PhaseFinish) && !abort_seen;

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

  logic          pass_entry_en;
  logic          pass_entry_we;
  addr_t         pass_entry_addr;
  demand_entry_t pass_entry_wdata;

  always_comb begin
    case (phase)
      PhaseScan: begin
        entry_en    = scan_entry_en;
        entry_we    = scan_entry_we;
        entry_addr  = scan_entry_addr;
        entry_wdata = scan_entry_wdata;
      end
      PhasePasses: begin
        entry_en    = pass_entry_en;
        entry_we    = pass_entry_we;
        entry_addr  = pass_entry_addr;
        entry_wdata = pass_entry_wdata;
      end
      default: begin
        entry_en    = cra_entry_en;
        entry_we    = cra_entry_we;
        entry_addr  = cra_entry_addr;
        entry_wdata = cra_entry_wdata;
      end
    endcase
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
  logic  [NumLists-1:0] next_en;
  logic  [NumLists-1:0] next_we;
  addr_t [NumLists-1:0] next_addr;
  addr_t [NumLists-1:0] next_wdata;
  addr_t [NumLists-1:0] next_rdata;

  logic  [NumLists-1:0] scan_next_we;
  addr_t [NumLists-1:0] scan_next_addr;
  addr_t [NumLists-1:0] scan_next_wdata;

  pass_e                pass;
  list_e                pass_list_sel;
  logic                 pass_next_en;
  logic                 pass_next_we;
  addr_t                pass_next_addr;
  addr_t                pass_next_wdata;
  addr_t                pass_next_rdata;

  assign pass_list_sel = pass_list(pass);

  always_comb begin
    pass_next_rdata = next_rdata[ListAll];
    for (int list = 0; list < NumLists; list++) begin
      if (pass_list_sel == list_e'(list)) begin
        pass_next_rdata = next_rdata[list];
      end
    end
  end

  always_comb begin
    for (int list = 0; list < NumLists; list++) begin
      if (phase == PhasePasses) begin
        next_en[list]    = pass_next_en && (pass_list_sel == list_e'(list));
        next_we[list]    = pass_next_we;
        next_addr[list]  = pass_next_addr;
        next_wdata[list] = pass_next_wdata;
      end else begin
        next_en[list]    = scan_next_we[list];
        next_we[list]    = scan_next_we[list];
        next_addr[list]  = scan_next_addr[list];
        next_wdata[list] = scan_next_wdata[list];
      end
    end
  end

  for (genvar list = 0; list < NumLists; list++) begin : g_next
    oc_ram_1rw #(
        .Depth(Terminals),
        .Width(AddrW)
    ) u_next (
        .clk  (clk),
        .en   (next_en[list]),
        .we   (next_we[list]),
        .addr (next_addr[list]),
        .wdata(next_wdata[list]),
        .rdata(next_rdata[list])
    );
  end

  // ---------------------------------------------------------------------------
  // Group state
  // ---------------------------------------------------------------------------
  logic                   insert;
  addr_t                  insert_tid;
  group_t                 insert_group;
  logic   [ NumLists-1:0] insert_member;

  logic                   cra_placed;
  group_t                 cra_placed_group;
  logic                   pass_placed;

  group_t                 group;
  addr_t                  cursor;
  addr_t                  pred;
  logic                   nonempty;
  logic                   under_limit;
  logic                   servable;
  logic                   under_cap;
  logic   [NumGroups-1:0] eligible;
  logic                   credit;
  logic                   credit_spare;
  group_t                 start_group;
  logic                   step;
  addr_t                  step_cursor;
  addr_t                  step_pred;
  logic                   step_empty;
  logic                   step_granted;
  logic                   raise;
  logic                   consume;
  logic                   clear;
  logic                   start_set;
  group_t                 start_value;

  oc_alloc_drr #(
      .Terminals(Terminals)
  ) u_drr (
      .clk          (clk),
      .rst_n        (rst_n),
      .begin_plan   (scan_start),
      .commit       (commit),
      .tables       (tables),
      .insert       (insert),
      .insert_tid   (insert_tid),
      .insert_group (insert_group),
      .insert_member(insert_member),
      .placed       (cra_placed || pass_placed),
      .placed_group (cra_placed ? cra_placed_group : group),
      .list         (pass_list_sel),
      .group        (group),
      .weighted     (pass_weighted(pass)),
      .cursor       (cursor),
      .pred         (pred),
      .nonempty     (nonempty),
      .under_limit  (under_limit),
      .servable     (servable),
      .under_cap    (under_cap),
      .eligible     (eligible),
      .credit       (credit),
      .credit_spare (credit_spare),
      .start_group  (start_group),
      .step         (step),
      .step_cursor  (step_cursor),
      .step_pred    (step_pred),
      .step_empty   (step_empty),
      .step_granted (step_granted),
      .raise        (raise),
      .consume      (consume),
      .clear        (clear),
      .start_set    (start_set),
      .start_value  (start_value)
  );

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
      .next_we      (scan_next_we),
      .next_addr    (scan_next_addr),
      .next_wdata   (scan_next_wdata),
      .insert       (insert),
      .insert_tid   (insert_tid),
      .insert_group (insert_group),
      .insert_member(insert_member)
  );

  // ---------------------------------------------------------------------------
  // Full classes
  // ---------------------------------------------------------------------------
  // The placer's flags already count the placement it answers, so a class
  // filled by a response reads full from the next cycle on. A request issued
  // in the response cycle can still go to that class and miss, which gives
  // the result of a search that was not skipped.
  class_mask_t full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full <= '1;
    end else begin
      full <= ~burst.free;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst requests
  // ---------------------------------------------------------------------------
  oc_burst_if cra_burst ();
  oc_burst_if pass_burst ();

  assign burst.req_valid = cra_burst.req_valid || pass_burst.req_valid;
  assign burst.req = (phase == PhasePasses) ? pass_burst.req : cra_burst.req;

  assign cra_burst.req_ready = burst.req_ready && (phase == PhaseCra);
  assign cra_burst.rsp_valid = burst.rsp_valid && (phase == PhaseCra);
  assign cra_burst.rsp = burst.rsp;
  assign cra_burst.free = burst.free;

  assign pass_burst.req_ready = burst.req_ready && (phase == PhasePasses);
  assign pass_burst.rsp_valid = burst.rsp_valid && (phase == PhasePasses);
  assign pass_burst.rsp = burst.rsp;
  assign pass_burst.free = burst.free;

  // ---------------------------------------------------------------------------
  // CRA pass
  // ---------------------------------------------------------------------------
  logic         cra_unplaced;
  burst_count_t cra_unplaced_bursts;

  oc_alloc_cra #(
      .Terminals(Terminals)
  ) u_cra (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (cra_start),
      .done           (cra_done),
      .burst          (cra_burst.alloc),
      .full           (full),
      .placed         (cra_placed),
      .placed_group   (cra_placed_group),
      .unplaced       (cra_unplaced),
      .unplaced_bursts(cra_unplaced_bursts),
      .entry_en       (cra_entry_en),
      .entry_we       (cra_entry_we),
      .entry_addr     (cra_entry_addr),
      .entry_wdata    (cra_entry_wdata),
      .entry_rdata    (entry_rdata)
  );

  // ---------------------------------------------------------------------------
  // RBDC, VBDC and FCA passes
  // ---------------------------------------------------------------------------
  logic pass_unplaced;

  oc_alloc_pass #(
      .Terminals(Terminals)
  ) u_pass (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (passes_start),
      .abort_plan  (abort_seen || plan.abort),
      .fca_max     (fca_max),
      .done        (passes_done),
      .pass        (pass),
      .burst       (pass_burst.alloc),
      .payloads    (tables.modcod_payload),
      .placed      (pass_placed),
      .unplaced    (pass_unplaced),
      .entry_en    (pass_entry_en),
      .entry_we    (pass_entry_we),
      .entry_addr  (pass_entry_addr),
      .entry_wdata (pass_entry_wdata),
      .entry_rdata (entry_rdata),
      .next_en     (pass_next_en),
      .next_we     (pass_next_we),
      .next_addr   (pass_next_addr),
      .next_wdata  (pass_next_wdata),
      .next_rdata  (pass_next_rdata),
      .group       (group),
      .cursor      (cursor),
      .pred        (pred),
      .nonempty    (nonempty),
      .under_limit (under_limit),
      .servable    (servable),
      .under_cap   (under_cap),
      .eligible    (eligible),
      .credit      (credit),
      .credit_spare(credit_spare),
      .start_group (start_group),
      .full        (full),
      .step        (step),
      .step_cursor (step_cursor),
      .step_pred   (step_pred),
      .step_empty  (step_empty),
      .step_granted(step_granted),
      .raise       (raise),
      .consume     (consume),
      .clear       (clear),
      .start_set   (start_set),
      .start_value (start_value)
  );

  // A pass counts one burst per event
  always_comb begin
    events.unplaced         = '0;
    events.unplaced[CatCra] = cra_unplaced;
    events.unplaced_bursts  = cra_unplaced ? cra_unplaced_bursts : burst_count_t'(1);
    if (pass_unplaced) begin
      events.unplaced[pass_category(pass)] = 1'b1;
    end
  end

endmodule
