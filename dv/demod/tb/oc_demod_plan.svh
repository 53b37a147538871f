// =============================================================================
// oc_demod_plan.svh : carrier plan, slot fill and burst lists
// =============================================================================

// -----------------------------------------------------------------------------
// One list as it goes onto s_list
// -----------------------------------------------------------------------------
class oc_demod_list;

  int unsigned carrier;
  int unsigned sf;
  int unsigned epoch;
  int unsigned class_id;
  logic [63:0] beats  [$];

  // Beats from release_beat on are held back until the samples of the list's
  // superframe reach release_symbol of its carrier, when that is not negative
  int unsigned release_beat;
  int          release_symbol = -1;

  // Cycles the list waited on s_list_tready, and when it was taken and how
  // many superframes ahead of the samples
  longint      first_offer = -1;
  longint      taken_cycle = -1;
  int unsigned held_cycles;
  int          taken_ahead;

  static function logic [63:0] header(int unsigned sf, int unsigned epoch, int unsigned class_id,
                                      int unsigned records);
    logic [63:0] beat;
    beat        = '0;
    beat[63:60] = 4'd1;
    beat[55:32] = 24'(sf);
    beat[31:24] = 8'(epoch);
    beat[18:16] = 3'(class_id);
    beat[8:0]   = 9'(records);
    return beat;
  endfunction

  static function logic [63:0] record(int unsigned tid, int unsigned start, int unsigned modcod);
    logic [63:0] beat;
    beat        = '0;
    beat[63:60] = 4'd2;
    beat[44:32] = 13'(tid);
    beat[24:16] = 9'(start);
    beat[11:8]  = 4'(modcod);
    return beat;
  endfunction

  function string name();
    return $sformatf("list carrier %0d sf %06h", carrier, sf);
  endfunction

endclass

// -----------------------------------------------------------------------------
// Carrier plan and the bursts of each simulated superframe
// -----------------------------------------------------------------------------
class oc_demod_plan;

  // Class of each carrier, -1 when off. A carrier without list sends
  // samples all the same.
  int               class_of   [Carriers];
  bit               no_list    [Carriers];

  // Simulated part of each superframe, in class-0 slots
  int unsigned      span_slots = 2;

  // Percent of the simulated slots that carry a record, and of those the
  // percent that carry no signal
  int unsigned      fill       = 100;
  int unsigned      empty      = 0;

  // Es/N0 of the bursts, drawn from this list
  real              esn0_db    [$] = '{15.0};

  // MODCOD indices used by the bursts
  int unsigned      modcods    [$] = '{0};

  int unsigned      epoch;
  int unsigned      window     = WindowMax;
  int unsigned      next_tid;

  oc_demod_channel  channel;

  function new(oc_demod_channel channel);
    this.channel = channel;
    clear();
  endfunction

  function void clear();
    foreach (class_of[c]) class_of[c] = -1;
    foreach (no_list[c]) no_list[c] = 1'b0;
  endfunction

  function int unsigned slots_of(int unsigned carrier);
    if (class_of[carrier] < 0) return 0;
    return span_slots >> class_of[carrier];
  endfunction

  function int unsigned table_slots();
    int unsigned total;
    total = 0;
    foreach (class_of[c]) if (class_of[c] >= 0) total += SlotsPerSf >> class_of[c];
    return total;
  endfunction

  function int unsigned max_class();
    int unsigned top;
    top = 0;
    foreach (class_of[c]) if (class_of[c] > int'(top)) top = class_of[c];
    return top;
  endfunction

  // Symbols of one carrier in the simulated part of a superframe
  function int unsigned span_symbols(int unsigned carrier);
    return (span_slots * 1024) >> class_of[carrier];
  endfunction

  // Carrier numbers of n carriers of the given classes, spread over 0 to 63
  function void assign_classes(int unsigned counts[6]);
    int unsigned order[$];
    int unsigned index;
    for (int c = 0; c < Carriers; c++) order.push_back(c);
    order.shuffle();
    clear();
    index = 0;
    for (int k = 0; k < 6; k++)
      for (int n = 0; n < int'(counts[k]); n++) begin
        class_of[order[index]] = k;
        index++;
      end
  endfunction

  // Lists of one superframe in ascending carrier order, with a burst drawn
  // into the channel for every record
  function void build(int unsigned sf, ref oc_demod_list lists[$]);
    for (int c = 0; c < Carriers; c++) begin
      oc_demod_list list;
      int unsigned  count;
      if (class_of[c] < 0 || no_list[c]) continue;
      list          = new();
      list.carrier  = c;
      list.sf       = sf & 24'hFFFFFF;
      list.epoch    = epoch;
      list.class_id = class_of[c];
      count         = 0;
      for (int unsigned slot = 0; slot < slots_of(c); slot++) begin
        oc_demod_burst_truth burst;
        if (!chance(fill)) continue;
        burst = channel.draw_burst(c, list.sf, slot, class_of[c], window,
                                   esn0_db[$urandom % esn0_db.size()]);
        burst.tid     = next_tid;
        burst.modcod  = modcods[$urandom % modcods.size()];
        burst.present = !chance(empty);
        next_tid      = (next_tid + 1) % 8192;
        channel.add_burst(burst);
        list.beats.push_back(oc_demod_list::record(burst.tid, burst.start, burst.modcod));
        count++;
      end
      list.beats.push_front(oc_demod_list::header(list.sf, epoch, class_of[c], count));
      lists.push_back(list);
    end
  endfunction

endclass
