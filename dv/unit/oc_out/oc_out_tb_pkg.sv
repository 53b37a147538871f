// =============================================================================
// oc_out_tb_pkg.sv : plan images and expected beats
// =============================================================================

package oc_out_tb_pkg;
  import oc_pkg::*;

  typedef struct {
    logic [PlanW-1:0] data;
    logic             last;
  } plan_beat_t;

  typedef struct {
    logic [ListW-1:0]    data;
    logic [CarrierW-1:0] dest;
    logic                last;
  } list_beat_t;

  // ===========================================================================
  // One plan as the placer leaves it in a bank
  // ===========================================================================
  class plan_image;
    logic        [NumCarriers-1:0] enabled;
    class_t                        classes   [NumCarriers];
    int unsigned                   base      [NumCarriers];
    bit                            used      [   NumSlots];
    entry_t                        entry     [   NumSlots];
    sf_t                           sf;
    epoch_t                        epoch;
    bit                            cra_only;
    int unsigned                   write_gap;
    int unsigned                   serial;

    // -------------------------------------------------------------------------
    // Carrier plans
    // -------------------------------------------------------------------------
    function void update_bases();
      int unsigned total;
      total = 0;
      for (int carrier = 0; carrier < NumCarriers; carrier++) begin
        base[carrier] = total;
        if (enabled[carrier]) begin
          total += NumUnits >> classes[carrier];
        end
      end
    endfunction

    function void random_carriers(int unsigned enable_percent, int unsigned max_class);
      int unsigned total;
      total = 0;
      for (int carrier = 0; carrier < NumCarriers; carrier++) begin
        int unsigned slots;
        classes[carrier] = class_t'($urandom_range(max_class));
        slots = NumUnits >> classes[carrier];
        enabled[carrier] = ($urandom_range(99) < enable_percent) && (total + slots <= NumSlots);
        if (enabled[carrier]) begin
          total += slots;
        end
      end
      update_bases();
    endfunction

    // Twelve class-0 carriers and one each of classes 1, 2 and 5 hold 4,090
    // slots, the most that multiples of ten can reach.
    function void largest_carriers();
      for (int carrier = 0; carrier < NumCarriers; carrier++) begin
        enabled[carrier] = (carrier < 12) || (carrier == 20) || (carrier == 40) || (carrier == 63);
        classes[carrier] = (carrier == 20) ? 3'd1 : (carrier == 40) ? 3'd2 :
            (carrier == 63) ? 3'd5 : 3'd0;
      end
      update_bases();
    endfunction

    // Eleven class-0, four class-4 and 49 class-5 carriers enable all 64
    // carriers with 4,090 slots, in a shuffled order.
    function void full_size_carriers();
      class_t order[$];
      for (int carrier = 0; carrier < NumCarriers; carrier++) begin
        order.push_back((carrier < 11) ? 3'd0 : (carrier < 15) ? 3'd4 : 3'd5);
      end
      order.shuffle();
      for (int carrier = 0; carrier < NumCarriers; carrier++) begin
        enabled[carrier] = 1'b1;
        classes[carrier] = order[carrier];
      end
      update_bases();
    endfunction

    function void class0_carriers(int unsigned count);
      for (int carrier = 0; carrier < NumCarriers; carrier++) begin
        enabled[carrier] = (carrier < count);
        classes[carrier] = '0;
      end
      update_bases();
    endfunction

    // -------------------------------------------------------------------------
    // Entries
    // -------------------------------------------------------------------------
    function void fill(int unsigned density_per_mille, int unsigned cra_percent);
      for (int slot = 0; slot < NumSlots; slot++) begin
        used[slot] = 1'b0;
      end
      for (int carrier = 0; carrier < NumCarriers; carrier++) begin
        if (enabled[carrier]) begin
          for (int index = 0; index < (NumUnits >> classes[carrier]); index++) begin
            if ($urandom_range(999) < density_per_mille) begin
              entry_t burst;
              burst.tid         = tid_t'($urandom);
              burst.carrier     = carrier_t'(carrier);
              burst.start       = unit_t'(index << classes[carrier]);
              burst.burst_class = classes[carrier];
              burst.modcod      = modcod_t'($urandom);
              if ($urandom_range(99) < cra_percent) begin
                burst.category = CatCra;
              end else begin
                burst.category = category_e'($urandom_range(3, 1));
              end
              burst.vbdc_bytes = (burst.category == CatVbdc) ? payload_t'($urandom_range(4095, 1)) :
                  '0;
              used[base[carrier]+index] = 1'b1;
              entry[base[carrier]+index] = burst;
            end
          end
        end
      end
    endfunction

    function void empty_from(int unsigned first_carrier);
      for (int carrier = first_carrier; carrier < NumCarriers; carrier++) begin
        if (enabled[carrier]) begin
          for (int index = 0; index < (NumUnits >> classes[carrier]); index++) begin
            used[base[carrier]+index] = 1'b0;
          end
        end
      end
    endfunction

    function bit emitted(int unsigned slot);
      return used[slot] && (!cra_only || (entry[slot].category == CatCra));
    endfunction

    function int unsigned records();
      records = 0;
      for (int slot = 0; slot < NumSlots; slot++) begin
        records += emitted(slot);
      end
    endfunction

    function int unsigned vbdc_bytes();
      vbdc_bytes = 0;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (emitted(slot)) begin
          vbdc_bytes += entry[slot].vbdc_bytes;
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Expected streams
    // -------------------------------------------------------------------------
    function void plan_beats(ref plan_beat_t beats[$]);
      plan_header_t header;
      int unsigned  total;
      int unsigned  seen;
      total           = records();
      header          = '0;
      header.kind     = KindHeader;
      header.sf       = sf;
      header.epoch    = epoch;
      header.cra_only = cra_only;
      header.records  = slot_count_t'(total);
      header.enabled  = enabled;
      beats.push_back('{header, total == 0});
      seen = 0;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (emitted(slot)) begin
          plan_record_t record;
          record             = '0;
          record.kind        = KindRecord;
          record.sf          = sf;
          record.epoch       = epoch;
          record.tid         = entry[slot].tid;
          record.carrier     = entry[slot].carrier;
          record.start       = entry[slot].start;
          record.burst_class = entry[slot].burst_class;
          record.modcod      = entry[slot].modcod;
          record.category    = entry[slot].category;
          record.vbdc_bytes  = entry[slot].vbdc_bytes;
          seen++;
          beats.push_back('{record, seen == total});
        end
      end
    endfunction

    function void list_beats(ref list_beat_t beats[$]);
      for (int carrier = 0; carrier < NumCarriers; carrier++) begin
        list_header_t header;
        int unsigned  slots;
        int unsigned  count;
        int unsigned  seen;
        if (!enabled[carrier]) begin
          continue;
        end
        slots = NumUnits >> classes[carrier];
        count = 0;
        for (int index = 0; index < slots; index++) begin
          count += emitted(base[carrier] + index);
        end
        header               = '0;
        header.kind          = KindHeader;
        header.sf            = sf;
        header.epoch         = epoch;
        header.carrier_class = classes[carrier];
        header.records       = unit_t'(count);
        beats.push_back('{header, carrier_t'(carrier), count == 0});
        seen = 0;
        for (int index = 0; index < slots; index++) begin
          int unsigned slot;
          slot = base[carrier] + index;
          if (emitted(slot)) begin
            list_record_t record;
            record          = '0;
            record.kind     = KindRecord;
            record.tid      = entry[slot].tid;
            record.start    = entry[slot].start;
            record.modcod   = entry[slot].modcod;
            record.category = entry[slot].category;
            seen++;
            beats.push_back('{record, carrier_t'(carrier), seen == count});
          end
        end
      end
    endfunction
  endclass

endpackage
