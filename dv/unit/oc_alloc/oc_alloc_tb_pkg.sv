// =============================================================================
// oc_alloc_tb_pkg.sv : demand tables and CRA request model
// =============================================================================

package oc_alloc_tb_pkg;
  import oc_pkg::*;

  typedef enum int {
    LoadMixed,
    LoadDense,
    LoadStarved,
    LoadEmpty,
    LoadLong
  } load_e;

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Demand table
  // ---------------------------------------------------------------------------
  // Stands in for the terminal store and MODCOD unit. Absent terminals carry
  // random fields on purpose, since the allocator must ignore them.
  class demand_table;
    int unsigned terminals;
    demand_t     records   [];

    function new(int unsigned terminals);
      this.terminals = terminals;
      records = new[terminals];
    endfunction

    function automatic burst_count_t cra_count(load_e load);
      case (load)
        LoadDense: return burst_count_t'(pick(1, 4));
        LoadLong:  return burst_count_t'(pick(200, 255));
        default: begin
          if (chance(40)) return '0;
          if (chance(75)) return burst_count_t'(pick(1, 8));
          if (chance(70)) return burst_count_t'(pick(9, 40));
          return burst_count_t'(pick(41, 255));
        end
      endcase
    endfunction

    function void fill(load_e load);
      for (int unsigned tid = 0; tid < terminals; tid++) begin
        demand_t record;
        int unsigned present_percent;
        record     = '0;
        record.tid = tid_t'(tid);
        case (load)
          LoadDense: present_percent = 100;
          LoadEmpty: present_percent = 0;
          LoadLong:  present_percent = 10;
          default:   present_percent = 70;
        endcase
        record.present                   = chance(present_percent);
        record.group                     = group_t'($urandom);
        record.pref_class                = class_t'(pick(0, NumClasses - 1));
        record.usable                    = class_mask_t'($urandom);
        record.usable[record.pref_class] = 1'b1;
        // A few terminals get no class at or above the preferred one
        if (load == LoadMixed && chance(3)) begin
          for (int k = 0; k < NumClasses; k++) begin
            if (k >= int'(record.pref_class)) record.usable[k] = 1'b0;
          end
        end
        for (int k = 0; k < NumClasses; k++) begin
          record.modcod[k]  = modcod_t'($urandom);
          record.payload[k] = payload_t'($urandom);
        end
        record.n_cra      = cra_count(load);
        record.n_rbdc     = chance(50) ? '0 : burst_count_t'($urandom);
        record.vbdc_bytes = chance(50) ? '0 : vbdc_t'($urandom);
        record.no_usable  = 1'b0;
        if (!record.present && chance(50)) begin
          record.n_cra = '0;
        end
        records[tid] = record;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // CRA request model
  // ---------------------------------------------------------------------------
  // Predicts each burst request from the demand table and the responses seen
  // so far, and carries the edge bits from one plan to the next.
  class cra_model;
    int unsigned terminals;
    demand_table demand;

    // Previous plan
    bit          prev_valid;
    sf_t         prev_target;
    bit          prev_cra_only;
    bit          prev_edge_cra [];
    bit          prev_edge_all [];

    // This plan
    bit          seed          [];
    bit          edge_cra      [];
    bit          edge_all      [];
    int unsigned visits        [$ ];
    int unsigned index;
    int unsigned burst;
    class_mask_t blocked;
    bit          row_valid;
    row_t        row;
    int unsigned unplaced;
    int unsigned requests;

    function new(int unsigned terminals, demand_table demand);
      this.terminals = terminals;
      this.demand    = demand;
      prev_edge_cra  = new[terminals];
      prev_edge_all  = new[terminals];
      seed           = new[terminals];
      edge_cra       = new[terminals];
      edge_all       = new[terminals];
      reset();
    endfunction

    function void reset();
      prev_valid    = 0;
      prev_target   = '0;
      prev_cra_only = 0;
      visits.delete();
      index = 0;
    endfunction

    function automatic class_mask_t candidates(int unsigned tid);
      demand_t record = demand.records[tid];
      class_mask_t mask = record.usable & ~blocked;
      for (int k = 0; k < NumClasses; k++) begin
        if (k < int'(record.pref_class)) mask[k] = 1'b0;
      end
      return mask;
    endfunction

    function automatic class_t lowest(class_mask_t mask);
      for (int k = 0; k < NumClasses; k++) begin
        if (mask[k]) return class_t'(k);
      end
      return '0;
    endfunction

    function void begin_plan(sf_t target);
      bit follows = prev_valid && (target == prev_target + sf_t'(1));
      for (int unsigned tid = 0; tid < terminals; tid++) begin
        seed[tid]     = follows && (prev_cra_only ? prev_edge_cra[tid] : prev_edge_all[tid]);
        edge_cra[tid] = 0;
        edge_all[tid] = 0;
      end
      visits.delete();
      for (int unsigned tid = 0; tid < terminals; tid++) begin
        if (demand.records[tid].present && demand.records[tid].n_cra != 0) visits.push_back(tid);
      end
      index     = 0;
      burst     = 0;
      blocked   = '0;
      row_valid = 0;
      row       = '0;
      unplaced  = 0;
      requests  = 0;
    endfunction

    function void next_terminal();
      index++;
      burst     = 0;
      blocked   = '0;
      row_valid = 0;
      row       = '0;
    endfunction

    // Skips terminals left with no class, counting their bursts
    function void settle();
      while (index < visits.size() && candidates(
          visits[index]
      ) == '0) begin
        unplaced += int'(demand.records[visits[index]].n_cra) - burst;
        next_terminal();
      end
    endfunction

    function bit expect_request(output burst_req_t req);
      int unsigned tid;
      int unsigned count;
      settle();
      req = '0;
      if (index >= visits.size()) return 0;
      tid             = visits[index];
      count           = int'(demand.records[tid].n_cra);
      req.tid         = tid_t'(tid);
      req.row         = row_valid ? row : '0;
      req.row_new     = !row_valid;
      req.seed_unit0  = !row_valid && seed[tid];
      req.burst_class = lowest(candidates(tid));
      req.modcod      = demand.records[tid].modcod[req.burst_class];
      req.category    = CatCra;
      req.target      = unit_t'((burst * NumUnits) / count);
      req.vbdc_bytes  = '0;
      return 1;
    endfunction

    function void respond(class_t burst_class, burst_rsp_t rsp);
      int unsigned tid = visits[index];
      int unsigned count = int'(demand.records[tid].n_cra);
      requests++;
      if (rsp.fit) begin
        if (!row_valid) begin
          row_valid = 1;
          row       = rsp.row;
        end
        if (rsp.covers_last) begin
          edge_cra[tid] = 1;
          edge_all[tid] = 1;
        end
        burst++;
        if (burst == count) next_terminal();
      end else begin
        blocked[burst_class] = 1'b1;
      end
    endfunction

    function bit finished();
      settle();
      return index >= visits.size();
    endfunction

    function void end_plan(sf_t target, bit cra_only);
      prev_valid    = 1;
      prev_target   = target;
      prev_cra_only = cra_only;
      for (int unsigned tid = 0; tid < terminals; tid++) begin
        prev_edge_cra[tid] = edge_cra[tid];
        prev_edge_all[tid] = edge_all[tid];
      end
    endfunction
  endclass

endpackage
