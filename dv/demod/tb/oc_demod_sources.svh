// =============================================================================
// oc_demod_sources.svh : sample and burst-list sources
// =============================================================================

typedef enum int {
  FaultSkip,
  FaultSilence,
  FaultIndex,
  FaultRepeat,
  FaultLeap
} oc_demod_fault_e;

// -----------------------------------------------------------------------------
// Sample source: every enabled carrier at its class rate
// -----------------------------------------------------------------------------
class oc_demod_sample_source;

  localparam int unsigned WheelSize = 8192;
  localparam int unsigned RateSpan  = 4096;
  localparam int unsigned RateLimit = 2200;

  virtual oc_demod_sample_tb_if vif;
  oc_demod_channel              channel;
  oc_demod_plan                 plan;

  // Superframe numbers still to run and the one being sent
  int unsigned                  sf_numbers   [$];
  bit                           running;
  bit                           started;
  int unsigned                  current_sf;

  // Set by the environment for the edge that releases reset
  bit                           release_next;

  // Cycles by which each class starts late in every superframe, below 7,000
  int unsigned                  class_delay  [6];

  // Cycles by which each carrier starts late, added to its class's delay
  // and below 7,000 with it
  int unsigned                  carrier_delay[Carriers];

  // Every carrier of a class due in the same cycle, without a random phase
  bit                           aligned;

  // Each superframe ends with its last beat instead of lasting its span
  bit                           short_superframes;

  // Per carrier
  int unsigned                  next_symbol  [Carriers];
  int unsigned                  end_symbol   [Carriers];
  longint                       due          [Carriers];
  int unsigned                  carriers_left;
  longint                       sf_end;
  longint                       now;

  // Due carriers: calendar of future cycles and the queue of those due now
  int unsigned                  wheel        [WheelSize][$];
  int unsigned                  due_now      [$];

  // Beat on the port
  bit                           pending;
  logic [BeatW-1:0]             beat_data;
  logic [TuserW-1:0]            beat_user;

  // Raw beats sent back to back, one a cycle
  logic [BeatW-1:0]             train_data   [$];
  logic [TuserW-1:0]            train_user   [$];

  // Faults by carrier, superframe and symbol: kind and value
  oc_demod_fault_e              fault_kind   [longint];
  int unsigned                  fault_value  [longint];
  bit                           silent       [Carriers];

  // Cycles from a carrier's previous beat to the beat of a symbol, keyed as
  // the faults are, in place of the class period. A gap must be 1 or more.
  int unsigned                  beat_gap     [longint];

  // One carrier's symbols first to last of one superframe, sent a cycle
  // apart instead of at the class rate
  int                           rush_carrier = -1;
  int unsigned                  rush_sf;
  int unsigned                  rush_first;
  int unsigned                  rush_last;

  // Rate of the last RateSpan cycles
  bit                           recent       [RateSpan];
  int unsigned                  recent_count;
  int unsigned                  peak_count;
  longint unsigned              beats;

  function new(virtual oc_demod_sample_tb_if vif, oc_demod_channel channel, oc_demod_plan plan);
    this.vif     = vif;
    this.channel = channel;
    this.plan    = plan;
  endfunction

  function void idle();
    vif.tdata  = '0;
    vif.tuser  = '0;
    vif.tvalid = 1'b0;
  endfunction

  static function longint fault_key(int unsigned carrier, int unsigned sf, int unsigned symbol);
    return (longint'(sf & 24'hFFFFFF) << 32) | (longint'(carrier) << 20) | longint'(symbol);
  endfunction

  function void add_fault(int unsigned carrier, int unsigned sf, int unsigned symbol,
                          oc_demod_fault_e kind, int unsigned value = 0);
    fault_kind[fault_key(carrier, sf, symbol)]  = kind;
    fault_value[fault_key(carrier, sf, symbol)] = value;
  endfunction

  // Queues superframes; the first starts on the next cycle
  function void start(int unsigned numbers[$]);
    foreach (numbers[i]) sf_numbers.push_back(numbers[i] & 24'hFFFFFF);
    if (!running) begin
      running = 1'b1;
      sf_end  = now;
    end
  endfunction

  function bit busy();
    return running || pending || train_data.size() > 0;
  endfunction

  function void stop();
    running = 1'b0;
    pending = 1'b0;
    sf_numbers.delete();
    due_now.delete();
    foreach (wheel[i]) wheel[i].delete();
    carriers_left = 0;
    train_data.delete();
    train_user.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  function void begin_superframe();
    current_sf = sf_numbers.pop_front();
    started    = 1'b1;
    sf_end     = short_superframes ? now : now + longint'(plan.span_slots) * 1024 * 25;
    carriers_left = 0;
    for (int c = 0; c < Carriers; c++) begin
      int unsigned period;
      silent[c] = 1'b0;
      if (plan.class_of[c] < 0) continue;
      period         = 25 << plan.class_of[c];
      next_symbol[c] = 0;
      end_symbol[c]  = plan.span_symbols(c);
      leap(c);
      if (next_symbol[c] >= end_symbol[c]) continue;
      due[c]         = now + 1 + class_delay[plan.class_of[c]] + carrier_delay[c];
      if (!aligned) due[c] += urand_range(0, period - 1);
      wheel[due[c] % WheelSize].push_back(c);
      carriers_left++;
    end
    tb_note(1, "samples", $sformatf("superframe %06h begins", current_sf));
  endfunction

  function void rush(int unsigned carrier, int unsigned sf, int unsigned first,
                     int unsigned last);
    rush_carrier = carrier;
    rush_sf      = sf & 24'hFFFFFF;
    rush_first   = first;
    rush_last    = last;
  endfunction

  function int unsigned period_of(int unsigned carrier, int unsigned symbol);
    if (int'(carrier) == rush_carrier && current_sf == rush_sf && symbol >= rush_first &&
        symbol <= rush_last)
      return 1;
    return 25 << plan.class_of[carrier];
  endfunction

  // A leap takes the carrier on to the fault's value without spending time,
  // so the next beat due carries that index
  function void leap(int unsigned carrier);
    longint index;
    index = fault_key(carrier, current_sf, next_symbol[carrier]);
    while (fault_kind.exists(index) && fault_kind[index] == FaultLeap &&
           fault_value[index] > next_symbol[carrier]) begin
      next_symbol[carrier] = fault_value[index];
      index                = fault_key(carrier, current_sf, next_symbol[carrier]);
    end
  endfunction

  function void next_of(int unsigned carrier);
    longint index;
    next_symbol[carrier]++;
    leap(carrier);
    if (next_symbol[carrier] >= end_symbol[carrier] || silent[carrier]) begin
      carriers_left--;
      return;
    end
    index = fault_key(carrier, current_sf, next_symbol[carrier]);

    // A set gap can be shorter than the wait on a busy port. The beat then
    // goes in the next cycle, because the wheel has passed its due cycle.
    if (beat_gap.exists(index)) begin
      due[carrier] += beat_gap[index];
      if (due[carrier] <= now) due[carrier] = now + 1;
    end else due[carrier] += period_of(carrier, next_symbol[carrier]);
    wheel[due[carrier] % WheelSize].push_back(carrier);
  endfunction

  // Beat of the carrier at the head of the due queue, after its faults
  function bit make_beat();
    int unsigned     carrier;
    int unsigned     symbol;
    int unsigned     sent_symbol;
    longint          index;

    carrier     = due_now.pop_front();
    symbol      = next_symbol[carrier];
    sent_symbol = symbol;
    index       = fault_key(carrier, current_sf, symbol);
    if (fault_kind.exists(index)) begin
      case (fault_kind[index])
        FaultSkip: begin
          next_of(carrier);
          return 1'b0;
        end
        FaultSilence: begin
          silent[carrier] = 1'b1;
          next_of(carrier);
          return 1'b0;
        end
        FaultIndex: sent_symbol = fault_value[index];
        FaultRepeat: begin
          // Sends the symbol now and again on the carrier's next turn
          sent_symbol = symbol;
          fault_kind.delete(index);
          beat_data = channel.beat(carrier, current_sf, symbol);
          beat_user = {SymbolW'(sent_symbol), SfTagW'(current_sf), CarrierW'(carrier)};
          due[carrier] += 25 << plan.class_of[carrier];
          wheel[due[carrier] % WheelSize].push_back(carrier);
          return 1'b1;
        end
        default: ;
      endcase
    end
    beat_data = channel.beat(carrier, current_sf, symbol);
    beat_user = {SymbolW'(sent_symbol), SfTagW'(current_sf), CarrierW'(carrier)};
    next_of(carrier);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive
  // ---------------------------------------------------------------------------
  task run();
    int unsigned slot;
    forever begin
      @(posedge vif.clk);
      now++;
      if (!vif.rst_n && !release_next) begin
        stop();
        vif.tvalid <= 1'b0;
        continue;
      end
      if (vif.rst_n) release_next = 1'b0;

      if (recent[now%RateSpan]) recent_count--;
      recent[now%RateSpan] = 1'b0;
      if (pending && vif.tvalid && vif.tready) begin
        pending = 1'b0;
        beats++;
        recent[now%RateSpan] = 1'b1;
        recent_count++;
        if (recent_count > peak_count) peak_count = recent_count;
        if (recent_count > RateLimit)
          tb_error("samples", $sformatf("%0d beats in %0d cycles", recent_count, RateSpan));
      end

      if (running) begin
        slot = now % WheelSize;
        for (int i = 0; i < wheel[slot].size(); i++) due_now.push_back(wheel[slot][i]);
        wheel[slot].delete();
        if (carriers_left == 0 && due_now.size() == 0 && now >= sf_end) begin
          if (sf_numbers.size() == 0) running = 1'b0;
          else begin_superframe();
        end
      end

      while (!pending && due_now.size() > 0) pending = make_beat();
      if (!pending && train_data.size() > 0) begin
        beat_data = train_data.pop_front();
        beat_user = train_user.pop_front();
        pending   = 1'b1;
      end
      if (pending) begin
        vif.tdata  <= beat_data;
        vif.tuser  <= beat_user;
        vif.tvalid <= 1'b1;
      end else begin
        vif.tvalid <= 1'b0;
      end
    end
  endtask

  // Beat driven as is at the next free cycle, such as a bad beat
  task send_raw(logic [BeatW-1:0] data, logic [TuserW-1:0] user);
    while (pending) @(posedge vif.clk);
    beat_data = data;
    beat_user = user;
    pending   = 1'b1;
    while (pending) @(posedge vif.clk);
  endtask

  // Beats of one carrier, first to last symbol, queued to go one a cycle
  // after those already queued
  function void queue_train(int unsigned carrier, int unsigned sf, int unsigned first,
                            int unsigned last);
    for (int unsigned symbol = first; symbol <= last; symbol++) begin
      train_data.push_back(channel.beat(carrier, sf, symbol));
      train_user.push_back({SymbolW'(symbol), SfTagW'(sf), CarrierW'(carrier)});
    end
  endfunction

  task send_train();
    while ((train_data.size() > 0 || pending) && vif.rst_n) @(posedge vif.clk);
  endtask

endclass

// -----------------------------------------------------------------------------
// List source: lists of each superframe up to a lead ahead of the samples
// -----------------------------------------------------------------------------
class oc_demod_list_source;

  virtual oc_demod_list_tb_if vif;
  oc_demod_sample_source      samples;

  oc_demod_list               queue       [$];
  oc_demod_list               current;
  int unsigned                index;
  int unsigned                lead        = 4;
  int unsigned                gap_percent = 10;
  bit                         release_next;
  bit                         ignore_lead;

  oc_demod_list               sent        [$];
  int unsigned                lists;
  int unsigned                cut_by_reset;

  function new(virtual oc_demod_list_tb_if vif, oc_demod_sample_source samples);
    this.vif     = vif;
    this.samples = samples;
  endfunction

  function void idle();
    vif.tdata  = '0;
    vif.tdest  = '0;
    vif.tlast  = 1'b0;
    vif.tvalid = 1'b0;
  endfunction

  function void add(oc_demod_list list);
    queue.push_back(list);
  endfunction

  function bit busy();
    return current != null || queue.size() > 0;
  endfunction

  function bit released(oc_demod_list list);
    return samples.started && samples.current_sf == list.sf &&
           int'(samples.next_symbol[list.carrier]) >= list.release_symbol;
  endfunction

  // Superframes ahead of the sample input that a list may be sent at
  function bit allowed(oc_demod_list list);
    logic [23:0] ahead;
    if (list.release_symbol >= 0 && list.release_beat == 0) return released(list);
    if (ignore_lead) return 1'b1;
    ahead = 24'(list.sf - samples.current_sf);
    return ahead <= lead || ahead[23];
  endfunction

  function void stop();
    if (current != null) cut_by_reset++;
    current = null;
    queue.delete();
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n && !release_next) begin
        stop();
        vif.tvalid <= 1'b0;
        continue;
      end
      if (vif.rst_n) release_next = 1'b0;

      if (current != null && vif.tvalid) begin
        if (vif.tready && vif.rst_n) begin
          index++;
          if (index == current.beats.size()) begin
            current.taken_cycle = longint'(samples.now);
            current.taken_ahead = sf_ahead(current.sf[7:0], samples.current_sf[7:0]);
            sent.push_back(current);
            lists++;
            current = null;
          end
        end else begin
          current.held_cycles++;
          continue;
        end
      end

      if (current == null && queue.size() > 0 && allowed(queue[0])) begin
        current = queue.pop_front();
        index   = 0;
      end
      if (current != null && !chance(gap_percent) &&
          !(current.release_symbol >= 0 && index >= current.release_beat && !released(current)))
      begin
        vif.tdata  <= current.beats[index];
        vif.tdest  <= CarrierW'(current.carrier);
        vif.tlast  <= index == current.beats.size() - 1;
        vif.tvalid <= 1'b1;
      end else begin
        vif.tvalid <= 1'b0;
      end
    end
  endtask

endclass
