// =============================================================================
// oc_alloc_cra.sv : CRA pass over the demand table
// =============================================================================

module oc_alloc_cra
  import oc_pkg::*;
  import oc_alloc_pkg::*;
#(
    parameter  int unsigned Terminals = NumTerminals,
    localparam int unsigned AddrW     = $clog2(Terminals)
) (
    input logic clk,
    input logic rst_n,

    // Pass control
    input  logic start,
    output logic done,

    oc_burst_if.alloc burst,
    input class_mask_t full,

    // Placements, and the unplaced rest of a terminal in one event
    output logic         placed,
    output group_t       placed_group,
    output logic         unplaced,
    output burst_count_t unplaced_bursts,

    // Demand table port
    output logic                      entry_en,
    output logic                      entry_we,
    output logic          [AddrW-1:0] entry_addr,
    output demand_entry_t             entry_wdata,
    input  demand_entry_t             entry_rdata
);

  localparam int unsigned VisitDepth = 2;
  localparam int unsigned VisitCountW = $clog2(VisitDepth + 1);

  typedef logic [AddrW-1:0] addr_t;

  localparam addr_t LastTid = addr_t'(Terminals - 1);

  typedef struct packed {
    addr_t         tid;
    demand_entry_t entry;
    logic          has_class;
    class_t        first_class;
    modcod_t       first_modcod;
    cra_step_t     step;
  } visit_t;

  logic running;
  logic writeback_valid;
  addr_t writeback_tid;
  demand_entry_t writeback_entry;

  // ---------------------------------------------------------------------------
  // Table walk
  // ---------------------------------------------------------------------------
  logic walking;
  addr_t walk_tid;
  logic read_grant;
  logic read_pending;
  addr_t pending_tid;

  // verilator lint_off UNUSEDSIGNAL
  // The FIFO reserves room when the read is issued, so it never refuses.
  logic visit_room;
  // verilator lint_on UNUSEDSIGNAL

  logic visit_push;
  visit_t visit_in;
  logic visit_valid;
  logic visit_pop;
  visit_t visit_head;
  logic [VisitCountW-1:0] visit_count;
  class_mask_t first_candidates;
  class_mask_t first_open;
  class_mask_t first_skipped;

  // Writebacks own the port in the cycle after a terminal finishes
  assign read_grant = walking && !writeback_valid
      && (visit_count + VisitCountW'(read_pending) < VisitCountW'(VisitDepth));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking      <= 1'b0;
      walk_tid     <= '0;
      read_pending <= 1'b0;
      pending_tid  <= '0;
    end else begin
      read_pending <= read_grant;
      if (read_grant) begin
        pending_tid <= walk_tid;
        walk_tid    <= walk_tid + 1'b1;
        if (walk_tid == LastTid) begin
          walking <= 1'b0;
        end
      end
      if (start) begin
        walking  <= 1'b1;
        walk_tid <= '0;
      end
    end
  end

  // Terminals without CRA are dropped here, at the cost of their read only
  assign first_candidates = entry_rdata.usable & ~entry_rdata.blocked & classes_from(
      entry_rdata.pref_class
  );

  // A full class below the first open one is blocked here without a search,
  // as its miss would block it. Flags that are a few cycles old at the load
  // only skip fewer classes.
  assign first_open = first_candidates & ~full;
  assign first_skipped = first_candidates & classes_before(first_open);

  assign visit_push = read_pending && entry_rdata.present && (entry_rdata.cra_left != '0);
  assign visit_in.tid = pending_tid;
  always_comb begin
    visit_in.entry         = entry_rdata;
    visit_in.entry.blocked = entry_rdata.blocked | first_skipped;
  end
  assign visit_in.has_class = (first_open != '0);
  assign visit_in.first_class = lowest_class(first_open);
  assign visit_in.first_modcod = class_modcod(entry_rdata.modcod, visit_in.first_class);
  assign visit_in.step = CraSteps[entry_rdata.cra_left];

  oc_fifo #(
      .Width($bits(visit_t)),
      .Depth(VisitDepth)
  ) u_visit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (visit_push),
      .in_ready (visit_room),
      .in_data  (visit_in),
      .out_valid(visit_valid),
      .out_ready(visit_pop),
      .out_data (visit_head),
      .count    (visit_count)
  );

  // ---------------------------------------------------------------------------
  // Burst engine
  // ---------------------------------------------------------------------------
  logic active;
  addr_t tid;
  demand_entry_t entry;
  demand_entry_t entry_next;
  burst_count_t bursts_left;
  cra_step_t step;
  unit_t next_target;
  logic [UnitW-1:0] next_remainder;
  logic waiting;
  logic held_valid;
  burst_req_t held_req;
  burst_req_t req_next;

  class_mask_t candidates;
  class_mask_t fallback;
  class_t fallback_class;
  logic issue;
  logic accept;
  logic fit;
  logic miss;
  logic finish_fit;
  logic finish_miss;
  logic finish_idle;
  logic finish;
  logic load;
  logic [UnitW-1:0] remainder_sum;
  logic carry;

  // The fallback skips full classes, which are blocked with the class that
  // missed. The candidates below the class that missed are blocked already.
  assign candidates = entry.usable & ~entry.blocked & classes_from(entry.pref_class);
  assign fallback = candidates & ~full & ~(class_mask_t'(1) << held_req.burst_class);
  assign fallback_class = lowest_class(fallback);

  assign fit = burst.rsp_valid && waiting && burst.rsp.fit;
  assign miss = burst.rsp_valid && waiting && !burst.rsp.fit;

  // A miss with no class left also leaves every later burst without a class,
  // so the rest of the terminal is unplaced at once.
  assign finish_fit = fit && (bursts_left == burst_count_t'(1));
  assign finish_miss = miss && (fallback == '0);
  assign finish_idle = active && !held_valid && !waiting;
  assign finish = finish_fit || finish_miss || finish_idle;
  assign load = visit_valid && (!active || finish);
  assign visit_pop = load;

  // The next request goes out in the cycle of the response it depends on,
  // because the placer takes a request in the cycle it responds. It is held
  // in the request register only if it is not taken at once.
  assign issue = load ? visit_head.has_class : (fit && !finish_fit) || (miss && !finish_miss);

  // While a request is held nothing else can load or answer, so req_next
  // stays equal to it.
  assign burst.req_valid = held_valid || issue;
  assign burst.req = req_next;
  assign accept = burst.req_valid && burst.req_ready;

  // Next burst target
  assign remainder_sum = next_remainder + UnitW'(step.remainder);
  assign carry = (remainder_sum >= UnitW'(entry.cra_left));

  // Terminal state after this cycle's response
  always_comb begin
    entry_next = entry;
    if (fit) begin
      if (!entry.row_valid) begin
        entry_next.row       = burst.rsp.row;
        entry_next.row_valid = 1'b1;
      end
      if (burst.rsp.covers_last) begin
        entry_next.edge_cra = 1'b1;
        entry_next.edge_all = 1'b1;
      end
    end
    if (miss) begin
      entry_next.blocked = entry.blocked | (candidates & classes_before(fallback));
    end
  end

  // Next request
  always_comb begin
    req_next = held_req;
    if (load) begin
      req_next.tid         = tid_t'(visit_head.tid);
      req_next.row         = '0;
      req_next.row_new     = 1'b1;
      req_next.seed_unit0  = visit_head.entry.seed;
      req_next.burst_class = visit_head.first_class;
      req_next.modcod      = visit_head.first_modcod;
      req_next.category    = CatCra;
      req_next.target      = '0;
      req_next.vbdc_bytes  = '0;
    end else if (fit) begin
      req_next.row        = entry_next.row;
      req_next.row_new    = 1'b0;
      req_next.seed_unit0 = 1'b0;
      req_next.target     = next_target;
    end else if (miss) begin
      req_next.burst_class = fallback_class;
      req_next.modcod      = class_modcod(entry.modcod, fallback_class);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      waiting    <= 1'b0;
      held_valid <= 1'b0;
    end else begin
      held_valid <= burst.req_valid && !burst.req_ready;
      if (accept) begin
        waiting <= 1'b1;
      end else if (burst.rsp_valid) begin
        waiting <= 1'b0;
      end
      if (load) begin
        active <= 1'b1;
      end else if (finish) begin
        active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      held_req <= req_next;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      tid            <= visit_head.tid;
      entry          <= visit_head.entry;
      bursts_left    <= visit_head.entry.cra_left;
      step           <= visit_head.step;
      next_target    <= visit_head.step.quotient;
      next_remainder <= UnitW'(visit_head.step.remainder);
    end else if (fit) begin
      entry          <= entry_next;
      bursts_left    <= bursts_left - 1'b1;
      next_target    <= next_target + step.quotient + UnitW'(carry);
      next_remainder <= carry ? remainder_sum - UnitW'(entry.cra_left) : remainder_sum;
    end else if (miss) begin
      entry <= entry_next;
    end
  end

  assign placed       = fit;
  assign placed_group = entry.group;

  // ---------------------------------------------------------------------------
  // Writeback and unplaced count
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writeback_valid <= 1'b0;
    end else begin
      writeback_valid <= finish;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      writeback_tid            <= tid;
      writeback_entry          <= entry_next;
      writeback_entry.cra_left <= finish_fit ? '0 : bursts_left;
    end
  end

  assign entry_en        = writeback_valid || read_grant;
  assign entry_we        = writeback_valid;
  assign entry_addr      = writeback_valid ? writeback_tid : walk_tid;
  assign entry_wdata     = writeback_entry;

  // A terminal writes back a non-zero count only when it ran out of classes,
  // and that count is its unplaced rest.
  assign unplaced        = writeback_valid && (writeback_entry.cra_left != '0);
  assign unplaced_bursts = writeback_entry.cra_left;

  // ---------------------------------------------------------------------------
  // Pass end
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      done    <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        running <= 1'b1;
      end else if (running && !walking && !read_pending && !visit_valid && !active
                   && !writeback_valid) begin
        running <= 1'b0;
        done    <= 1'b1;
      end
    end
  end

endmodule
