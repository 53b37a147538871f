// =============================================================================
// oc_alloc_pass.sv : guarantee, weighted and FCA passes
// =============================================================================

module oc_alloc_pass
  import oc_pkg::*;
  import oc_alloc_pkg::*;
#(
    parameter  int unsigned Terminals = NumTerminals,
    localparam int unsigned AddrW     = $clog2(Terminals)
) (
    input logic clk,
    input logic rst_n,

    // Pass control
    input  logic         start,
    input  logic         abort_plan,
    input  burst_count_t fca_max,
    output logic         done,
    output pass_e        pass,

    oc_burst_if.alloc burst,
    input payload_t [NumModcods-1:0] payloads,

    // Placements and unplaced bursts
    output logic placed,
    output logic unplaced,

    // Demand table port
    output logic                      entry_en,
    output logic                      entry_we,
    output logic          [AddrW-1:0] entry_addr,
    output demand_entry_t             entry_wdata,
    input  demand_entry_t             entry_rdata,

    // Pointer port of the walked list
    output logic             next_en,
    output logic             next_we,
    output logic [AddrW-1:0] next_addr,
    output logic [AddrW-1:0] next_wdata,
    input  logic [AddrW-1:0] next_rdata,

    // Round-robin state of the selected group
    output group_t                      group,
    input  logic        [    AddrW-1:0] cursor,
    input  logic        [    AddrW-1:0] pred,
    input  logic                        nonempty,
    input  logic                        under_limit,
    input  logic                        servable,
    input  logic                        under_cap,
    input  logic        [NumGroups-1:0] eligible,
    input  logic                        credit,
    input  logic                        credit_spare,
    input  group_t                      start_group,
    input  class_mask_t                 full,
    output logic                        step,
    output logic        [    AddrW-1:0] step_cursor,
    output logic        [    AddrW-1:0] step_pred,
    output logic                        step_empty,
    output logic                        step_granted,
    output logic                        raise,
    output logic                        consume,
    output logic                        clear,
    output logic                        start_set,
    output group_t                      start_value
);

  localparam group_t LastGroup = group_t'(NumGroups - 1);

  typedef logic [AddrW-1:0] addr_t;

  typedef enum logic [2:0] {
    CtlIdle,
    CtlEnter,
    CtlSettle,
    CtlPick,
    CtlRaise,
    CtlServe
  } ctl_e;

  typedef struct packed {
    addr_t         tid;
    demand_entry_t entry;
    addr_t         next;
  } member_t;

  // What a visit to a member will do, given the classes full so far
  typedef struct packed {
    logic        met;
    class_mask_t candidates;
    class_mask_t open_classes;
    class_t      first;
    burst_req_t  req;
  } outlook_t;

  ctl_e      ctl;
  logic      weighted;
  list_e     list;
  category_e category;

  assign weighted = pass_is_weighted(pass);
  assign list     = pass_list(pass);
  assign category = pass_category(pass);

  // ---------------------------------------------------------------------------
  // Visit decisions
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // Both take whole entries and read a few fields of them.
  function automatic burst_req_t make_request(addr_t tid, demand_entry_t entry, class_t burst_class,
                                              category_e burst_category,
                                              payload_t [NumModcods-1:0] table_payloads);
    burst_req_t req;
    payload_t   payload;
    req.tid         = tid_t'(tid);
    req.row         = entry.row;
    req.row_new     = !entry.row_valid;
    req.seed_unit0  = !entry.row_valid && entry.seed;
    req.burst_class = burst_class;
    req.modcod      = class_modcod(entry.modcod, burst_class);
    req.category    = burst_category;
    req.target      = '0;
    req.vbdc_bytes  = '0;
    payload         = table_payloads[req.modcod];
    if (burst_category == CatVbdc) begin
      req.vbdc_bytes = (entry.vbdc_left < vbdc_t'(payload)) ? payload_t'(entry.vbdc_left) : payload;
    end
    return req;
  endfunction

  // One request per class, each from the entry alone, so that the choice of
  // class, which depends on the classes that are full, selects at the end.
  typedef burst_req_t [NumClasses-1:0] class_requests_t;

  function automatic class_requests_t requests_by_class(addr_t tid, demand_entry_t entry,
                                                        category_e burst_category,
                                                        payload_t [NumModcods-1:0] table_payloads);
    class_requests_t requests;
    for (int k = 0; k < NumClasses; k++) begin
      requests[k] = make_request(tid, entry, class_t'(k), burst_category, table_payloads);
    end
    return requests;
  endfunction

  function automatic outlook_t look(addr_t tid, demand_entry_t entry, class_mask_t full_classes,
                                    list_e walked, category_e burst_category,
                                    burst_count_t fca_limit,
                                    payload_t [NumModcods-1:0] table_payloads);
    outlook_t        outlook;
    class_requests_t requests;
    case (walked)
      ListRbdc: outlook.met = (entry.rbdc_left == '0);
      ListVbdc: outlook.met = (entry.vbdc_left == '0);
      default:  outlook.met = (entry.fca_taken >= fca_limit);
    endcase
    outlook.candidates   = entry.usable & ~entry.blocked & classes_from(entry.pref_class);
    outlook.open_classes = outlook.candidates & ~full_classes;
    outlook.first        = lowest_class(outlook.open_classes);
    requests             = requests_by_class(tid, entry, burst_category, table_payloads);
    outlook.req          = requests[outlook.first];
    return outlook;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Writeback
  // ---------------------------------------------------------------------------
  // A visit that places no request ends in the cycle it is loaded, and one
  // that does ends one cycle after its last response. Either way the entry,
  // the predecessor pointer and the list state are written in that cycle.
  logic          wb_valid;
  addr_t         wb_tid;
  demand_entry_t wb_entry;
  addr_t         wb_next;
  logic          wb_placed;
  logic          wb_unlink;
  logic          wb_empty;
  logic          wb_count;

  member_t       ahead;
  outlook_t      ahead_outlook;
  logic          ahead_valid;
  logic          load_try;
  logic          load_idle;
  logic          idle_count;

  logic          visit;
  addr_t         visit_tid;
  demand_entry_t visit_entry;
  addr_t         visit_next;
  logic          visit_write;
  logic          visit_placed;
  logic          visit_unlink;
  logic          visit_count;
  logic          visit_empty;
  logic          pred_write;

  assign idle_count = !ahead_outlook.met && (ahead_outlook.candidates != '0);

  always_comb begin
    visit        = wb_valid || load_idle;
    visit_tid    = wb_tid;
    visit_entry  = wb_entry;
    visit_next   = wb_next;
    visit_write  = wb_valid;
    visit_placed = wb_placed;
    visit_unlink = wb_unlink;
    visit_count  = wb_count;
    if (load_idle) begin
      visit_tid           = ahead.tid;
      visit_entry         = ahead.entry;
      visit_entry.blocked = ahead.entry.blocked | ahead_outlook.candidates;
      visit_next          = ahead.next;
      visit_write         = idle_count;
      visit_placed        = 1'b0;
      visit_unlink        = 1'b1;
      visit_count         = idle_count;
    end
  end

  assign visit_empty  = visit_unlink && (visit_next == visit_tid);
  assign pred_write   = visit && visit_unlink && !visit_empty;

  assign step         = visit;
  assign step_cursor  = visit_next;
  assign step_pred    = visit_unlink ? pred : visit_tid;
  assign step_empty   = visit_empty;
  assign step_granted = visit_placed;
  // A list that empties in its guarantee pass clears its weighted deficit too
  assign consume      = visit && weighted && visit_placed;
  assign clear        = visit && visit_empty;
  assign unplaced     = visit && visit_count;

  // ---------------------------------------------------------------------------
  // Group service
  // ---------------------------------------------------------------------------
  logic open;
  logic emptied;
  logic credit_left;
  logic cur_valid;
  logic stop;
  logic serving;

  // Totals and free slots already count the last placement, while the
  // deficit and list state see the pending writeback only next cycle.
  assign emptied = wb_valid && wb_empty;
  assign credit_left = ((wb_valid && wb_placed) ? credit_spare : credit) && !emptied;

  always_comb begin
    if (weighted) begin
      open = nonempty && !emptied && credit_left && under_cap && (full != '1);
    end else begin
      open = nonempty && !emptied && under_limit;
    end
  end

  assign serving = (ctl == CtlServe);
  assign stop = serving && !cur_valid && !load_idle && (abort_plan || !open);

  // ---------------------------------------------------------------------------
  // Member fetch
  // ---------------------------------------------------------------------------
  member_t cur;
  logic    fetch;
  addr_t   fetch_tid;
  logic    fetch_pending;
  addr_t   pending_tid;
  member_t fetched;
  member_t ahead_source;
  logic    fix_ahead;
  addr_t   ahead_next;

  // One member is fetched ahead of the visit in flight, never the member
  // itself, whose entry is not written back yet. The fetch does not wait for
  // the deep service decision, and a group that stops drops what it fetched.
  assign fetch_tid = cur_valid ? cur.next : cursor;
  assign fetch = serving && !abort_plan && !ahead_valid && !fetch_pending && !wb_valid
      && !(cur_valid && cur.next == cur.tid);

  // An unlink rewrites the pointer of its predecessor, which may be the
  // member fetched ahead when the list is down to two.
  assign fix_ahead = wb_valid && wb_unlink && (ahead.tid == pred);
  assign ahead_next = fix_ahead ? wb_next : ahead.next;

  always_comb begin
    fetched.tid   = pending_tid;
    fetched.entry = entry_rdata;
    fetched.next  = (wb_valid && wb_unlink && pending_tid == pred) ? wb_next : next_rdata;
    ahead_source  = fetch_pending ? fetched : ahead;
    if (!fetch_pending) begin
      ahead_source.next = ahead_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_pending <= 1'b0;
      ahead_valid   <= 1'b0;
    end else begin
      fetch_pending <= fetch;
      if (stop || !serving) begin
        ahead_valid <= 1'b0;
      end else if (fetch_pending) begin
        ahead_valid <= 1'b1;
      end else if (load_try || load_idle) begin
        ahead_valid <= 1'b0;
      end
    end
  end

  // The outlook is refreshed every cycle, so a class that fills up while the
  // member waits is seen one cycle late at most.
  always_ff @(posedge clk) begin
    if (fetch) begin
      pending_tid <= fetch_tid;
    end
    ahead <= ahead_source;
    ahead_outlook <= look(
        ahead_source.tid, ahead_source.entry, full, list, category, fca_max, payloads
    );
  end

  // ---------------------------------------------------------------------------
  // Visit load
  // ---------------------------------------------------------------------------
  logic ahead_try;

  assign ahead_try = !ahead_outlook.met && (ahead_outlook.open_classes != '0);
  assign load_try = serving && !abort_plan && !cur_valid && open && ahead_valid && ahead_try
      && ((full & (class_mask_t'(1) << ahead_outlook.first)) == '0);
  assign load_idle = serving && !abort_plan && !cur_valid && !wb_valid && open && ahead_valid
      && !ahead_try;

  // ---------------------------------------------------------------------------
  // Burst requests
  // ---------------------------------------------------------------------------
  class_mask_t cur_candidates;
  logic        held_valid;
  burst_req_t  held_req;
  logic        waiting;
  logic        fallback_valid;
  class_mask_t fallback_classes;
  burst_req_t  fallback_req;

  logic        response;
  logic        fit;
  logic        miss;
  logic        retry;
  logic        finish;
  logic        issue;
  burst_req_t  issue_req;
  class_mask_t issue_rest;

  assign response        = burst.rsp_valid && waiting;
  assign fit             = response && burst.rsp.fit;
  assign miss            = response && !burst.rsp.fit;
  assign retry           = miss && fallback_valid && !abort_plan;
  assign finish          = fit || (miss && !retry);
  assign issue           = load_try || retry;

  assign burst.req_valid = held_valid || issue;
  assign burst.req       = held_valid ? held_req : issue_req;

  // The fallback class is chosen when a class is tried, because the placer
  // may answer one cycle after it takes the request. Both sources are worked
  // out in full before the choice between them.
  class_mask_t ahead_rest;
  class_mask_t retry_rest;
  burst_req_t ahead_second;
  burst_req_t retry_second;
  class_requests_t ahead_requests;
  class_requests_t retry_requests;

  assign ahead_rest = ahead_outlook.open_classes & ~full
      & ~(class_mask_t'(1) << ahead_outlook.first);
  assign retry_rest = fallback_classes & ~full & ~(class_mask_t'(1) << fallback_req.burst_class);
  assign ahead_requests = requests_by_class(ahead.tid, ahead.entry, category, payloads);
  assign retry_requests = requests_by_class(cur.tid, cur.entry, category, payloads);
  assign ahead_second = ahead_requests[lowest_class(ahead_rest)];
  assign retry_second = retry_requests[lowest_class(retry_rest)];
  assign issue_req = load_try ? ahead_outlook.req : fallback_req;
  assign issue_rest = load_try ? ahead_rest : retry_rest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      waiting    <= 1'b0;
      cur_valid  <= 1'b0;
    end else begin
      held_valid <= burst.req_valid && !burst.req_ready;
      if (burst.req_valid && burst.req_ready) begin
        waiting <= 1'b1;
      end else if (burst.rsp_valid) begin
        waiting <= 1'b0;
      end
      if (load_try) begin
        cur_valid <= 1'b1;
      end else if (finish) begin
        cur_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      held_req         <= issue_req;
      fallback_valid   <= (issue_rest != '0);
      fallback_classes <= issue_rest;
      fallback_req     <= load_try ? ahead_second : retry_second;
    end
    if (load_try) begin
      cur.tid        <= ahead.tid;
      cur.entry      <= ahead.entry;
      cur.next       <= ahead_next;
      cur_candidates <= ahead_outlook.candidates;
    end
  end

  // ---------------------------------------------------------------------------
  // Visit result
  // ---------------------------------------------------------------------------
  demand_entry_t result;
  logic          met_now;
  payload_t      granted_bytes;

  assign granted_bytes = held_req.vbdc_bytes;

  // Every candidate below the class that fits was full or missed
  always_comb begin
    result  = cur.entry;
    met_now = 1'b1;
    if (fit) begin
      result.blocked = cur.entry.blocked | (cur_candidates & classes_below(held_req.burst_class));
      if (!cur.entry.row_valid) begin
        result.row       = burst.rsp.row;
        result.row_valid = 1'b1;
      end
      if (burst.rsp.covers_last) begin
        result.edge_all = 1'b1;
      end
      case (list)
        ListRbdc: begin
          result.rbdc_left = cur.entry.rbdc_left - 1'b1;
          met_now = (cur.entry.rbdc_left == burst_count_t'(1));
        end
        ListVbdc: begin
          result.vbdc_left    = cur.entry.vbdc_left - vbdc_t'(granted_bytes);
          result.vbdc_granted = cur.entry.vbdc_granted + vbdc_t'(granted_bytes);
          met_now = (cur.entry.vbdc_left == vbdc_t'(granted_bytes));
        end
        default: begin
          result.fca_taken = cur.entry.fca_taken + 1'b1;
          met_now = ({1'b0, cur.entry.fca_taken} + 1'b1 >= {1'b0, fca_max});
        end
      endcase
    end else begin
      result.blocked = cur.entry.blocked | cur_candidates;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
    end else begin
      wb_valid <= finish;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      wb_tid    <= cur.tid;
      wb_entry  <= result;
      wb_next   <= cur.next;
      wb_placed <= fit;
      wb_unlink <= met_now;
      wb_empty  <= met_now && (cur.next == cur.tid);
      wb_count  <= miss && !fallback_valid;
    end
  end

  assign placed      = fit;

  // ---------------------------------------------------------------------------
  // RAM ports
  // ---------------------------------------------------------------------------
  // A fetch never meets a writeback or a member fetched ahead, which are the
  // only sources of a visit, so registers alone pick the address.
  assign entry_en    = fetch || (visit && visit_write);
  assign entry_we    = visit && visit_write;
  assign entry_addr  = wb_valid ? wb_tid : (ahead_valid ? ahead.tid : fetch_tid);
  assign entry_wdata = visit_entry;

  assign next_en     = fetch || pred_write;
  assign next_we     = pred_write;
  assign next_addr   = (wb_valid || ahead_valid) ? pred : fetch_tid;
  assign next_wdata  = visit_next;

  // ---------------------------------------------------------------------------
  // Pass sequence
  // ---------------------------------------------------------------------------
  logic   [2*NumGroups-1:0] rotated;
  group_t                   offset;
  group_t                   chosen;

  // First eligible group at or after the one in the group register
  always_comb begin
    rotated = {eligible, eligible} >> group;
    offset  = '0;
    for (int index = NumGroups - 1; index >= 0; index--) begin
      if (rotated[index]) begin
        offset = group_t'(index);
      end
    end
    chosen = group + offset;
  end

  // A served group always places or unlinks, so a weighted round that does
  // neither cannot occur and needs no check of its own.
  assign raise       = (ctl == CtlRaise);
  assign start_value = group;

  always_comb begin
    start_set = 1'b0;
    if (ctl == CtlPick && weighted && !abort_plan) begin
      start_set = (eligible == '0) || (full == '1);
    end
  end

  function automatic pass_e pass_after(pass_e current);
    case (current)
      PassRbdcGuarantee: return PassVbdcGuarantee;
      PassVbdcGuarantee: return PassRbdcWeighted;
      PassRbdcWeighted:  return PassVbdcWeighted;
      PassVbdcWeighted:  return PassFca;
      default:           return PassIdle;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl   <= CtlIdle;
      pass  <= PassIdle;
      group <= '0;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (ctl)
        CtlIdle: begin
          if (start) begin
            ctl  <= CtlEnter;
            pass <= PassRbdcGuarantee;
          end
        end

        CtlEnter: begin
          ctl   <= CtlPick;
          group <= weighted ? start_group : '0;
        end

        // The deficit of the selected group is registered, so a weighted
        // pass waits one cycle after it picks a group before the raise.
        CtlSettle: ctl <= CtlRaise;

        CtlPick: begin
          if (abort_plan) begin
            ctl  <= CtlIdle;
            pass <= PassIdle;
            done <= 1'b1;
          end else if (weighted) begin
            if (start_set) begin
              ctl  <= (pass == PassFca) ? CtlIdle : CtlEnter;
              pass <= pass_after(pass);
              done <= (pass == PassFca);
            end else begin
              ctl   <= CtlSettle;
              group <= chosen;
            end
          end else if (servable) begin
            ctl <= CtlServe;
          end else if (group == LastGroup) begin
            ctl  <= CtlEnter;
            pass <= pass_after(pass);
          end else begin
            group <= group + 1'b1;
          end
        end

        CtlRaise: ctl <= CtlServe;

        CtlServe: begin
          if (stop) begin
            if (abort_plan) begin
              ctl  <= CtlIdle;
              pass <= PassIdle;
              done <= 1'b1;
            end else if (weighted || group != LastGroup) begin
              ctl   <= CtlPick;
              group <= group + 1'b1;
            end else begin
              ctl  <= CtlEnter;
              pass <= pass_after(pass);
            end
          end
        end

        default: begin
          ctl  <= CtlIdle;
          pass <= PassIdle;
        end
      endcase
    end
  end

endmodule
