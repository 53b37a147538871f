// =============================================================================
// oc_demod_env.svh : sources, sinks, port monitor, model and scoreboard
// =============================================================================

// -----------------------------------------------------------------------------
// Register addresses
// -----------------------------------------------------------------------------
localparam logic [11:0] RegId         = 12'h000;
localparam logic [11:0] RegStatus     = 12'h004;
localparam logic [11:0] RegIrqStatus  = 12'h008;
localparam logic [11:0] RegIrqEnable  = 12'h00C;
localparam logic [11:0] RegWindow     = 12'h010;
localparam logic [11:0] RegThreshold  = 12'h014;
localparam logic [11:0] RegLoopGain   = 12'h018;
localparam logic [11:0] RegPilot      = 12'h01C;
localparam logic [11:0] RegUw0        = 12'h020;
localparam logic [11:0] RegBank0Epoch = 12'h040;
localparam logic [11:0] RegBank1Epoch = 12'h044;
localparam logic [11:0] RegCounters   = 12'h080;
localparam logic [11:0] RegBank0Mc    = 12'h100;
localparam logic [11:0] RegBank1Mc    = 12'h140;

localparam logic [1:0]  RespOkay      = 2'b00;
localparam logic [1:0]  RespSlverr    = 2'b10;

typedef struct {
  longint      cycle;
  logic [11:0] addr;
  logic [31:0] data;
  logic [1:0]  resp;
  bit          uncertain;
} write_item_t;

// MODCOD entry word
function automatic logic [31:0] modcod_word(int unsigned modulation, int unsigned shift,
                                            int unsigned r1 = 0, int unsigned r2 = 0);
  return {5'd0, 10'(r2), 10'(r1), 5'(shift), 2'(modulation)};
endfunction

class oc_demod_env;

  // Output silence that ends the drain
  localparam int unsigned DrainQuiet = 6000;

  virtual oc_demod_sys_tb_if    sys;
  virtual oc_demod_axil_tb_if   axil_vif;
  virtual oc_demod_list_tb_if   list_vif;
  virtual oc_demod_sample_tb_if sample_vif;
  virtual oc_demod_burst_tb_if  burst_vif;
  virtual oc_demod_report_tb_if report_vif;

  oc_demod_axil_master          axil;
  oc_demod_channel              channel;
  oc_demod_plan                 plan;
  oc_demod_sample_source        samples;
  oc_demod_list_source          lists;
  oc_demod_burst_sink           burst_sink;
  oc_demod_report_sink          report_sink;
  oc_demod_measure              measure;
  oc_demod_ref_model            model;
  oc_demod_scoreboard           scoreboard;

  int unsigned                  resets;

  // Port monitor state
  logic [11:0]                  write_addr      [$];
  logic [31:0]                  write_data      [$];
  write_item_t                  writes          [$];
  longint                       read_cycle      [$];
  logic [11:0]                  read_addr       [$];
  bit                           in_reset        = 1'b1;
  longint                       last_output     = 0;
  bit                           draining        = 1'b0;
  longint                       last_write      = -1;
  logic [TuserW-1:0]            marked_user     = '1;
  longint                       marked_sample   = -1;
  longint unsigned              burst_beats;
  longint unsigned              reports;
  longint unsigned              sample_beats;
  longint unsigned              list_beats;

  function new(virtual oc_demod_sys_tb_if sys, virtual oc_demod_axil_tb_if axil_vif,
               virtual oc_demod_list_tb_if list_vif, virtual oc_demod_sample_tb_if sample_vif,
               virtual oc_demod_burst_tb_if burst_vif, virtual oc_demod_report_tb_if report_vif);
    this.sys        = sys;
    this.axil_vif   = axil_vif;
    this.list_vif   = list_vif;
    this.sample_vif = sample_vif;
    this.burst_vif  = burst_vif;
    this.report_vif = report_vif;
    axil            = new(axil_vif);
    channel         = new();
    plan            = new(channel);
    samples         = new(sample_vif, channel, plan);
    lists           = new(list_vif, samples);
    burst_sink      = new(burst_vif);
    report_sink     = new(report_vif);
    measure         = new(channel);
    model           = new();
    scoreboard      = new(model);
  endfunction

  function int unsigned errors();
    return scoreboard.errors + tb_errors;
  endfunction

  // ---------------------------------------------------------------------------
  // Start and reset
  // ---------------------------------------------------------------------------
  task start(int unsigned reset_cycles = 20);
    axil.idle();
    samples.idle();
    lists.idle();
    burst_sink.idle();
    report_sink.idle();
    fork
      monitor();
      samples.run();
      lists.run();
      burst_sink.run();
      report_sink.run();
    join_none
    reset(reset_cycles);
  endtask

  // Reset is released on the falling edge after the last reset edge. Released
  // with that edge itself, a reset of one cycle left the bound checkers
  // enabled in its only reset cycle, because their disable condition reads the
  // new value. The block sees the same edges either way.
  task reset(int unsigned cycles);
    sys.rst_n <= 1'b0;
    repeat (cycles) @(posedge sys.clk);
    @(negedge sys.clk);
    sys.rst_n <= 1'b1;
    resets++;
    @(posedge sys.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Port monitor
  // ---------------------------------------------------------------------------
  // Every transfer reaches the model in one fixed order per cycle: register
  // writes and reads, list beat, sample beat, then the outputs.
  task monitor();
    forever begin
      longint cycle;
      @(posedge sys.clk);
      cycle    = longint'(sys.cycle);
      tb_cycle = sys.cycle;
      if (!sys.rst_n) begin
        if (!in_reset) begin
          scoreboard.reset(cycle);
          measure.clear_open();
          write_addr.delete();
          write_data.delete();
          writes.delete();
          read_cycle.delete();
          read_addr.delete();
        end
        in_reset = 1'b1;
        continue;
      end
      in_reset = 1'b0;
      watch_axil(cycle);
      if (list_vif.tvalid && list_vif.tready) begin
        list_beats++;
        model.list_beat(cycle, list_vif.tdata, list_vif.tdest, list_vif.tlast);
      end
      if (sample_vif.tvalid && sample_vif.tready) begin
        sample_beats++;
        if (sample_vif.tuser == marked_user) marked_sample = cycle;
        model.sample_beat(cycle, sample_vif.tdata, sample_vif.tuser);
        note_window_end(cycle, sample_vif.tuser);
        measure.sample(sample_vif.tuser[5:0], sample_vif.tuser[13:6], sample_vif.tuser[32:14]);
      end
      if (burst_vif.tvalid && burst_vif.tready) begin
        burst_beats++;
        last_output = cycle;
        scoreboard.observe_burst(cycle, burst_vif.tdata, burst_vif.tdest, burst_vif.tlast);
        measure.beat(cycle, burst_vif.tdata, burst_vif.tdest);
      end
      if (report_vif.tvalid && report_vif.tready) begin
        reports++;
        last_output = cycle;
        scoreboard.observe_report(cycle, report_vif.tdata);
      end
    end
  endtask

  // A write reaches the model in the cycle it is taken, with the response the
  // model expects, and that response is checked when it comes. Only a bank
  // write whose outcome the model leaves open waits for the response.
  function void watch_axil(longint cycle);
    if (axil_vif.awvalid && axil_vif.awready) write_addr.push_back(axil_vif.awaddr);
    if (axil_vif.wvalid && axil_vif.wready) write_data.push_back(axil_vif.wdata);
    if (write_addr.size() > 0 && write_data.size() > 0) begin
      write_item_t item;
      last_write = cycle;
      item.cycle = cycle;
      item.addr  = write_addr.pop_front();
      item.data  = write_data.pop_front();
      item.resp  = model.axil_write_response(cycle, item.addr, item.data, item.uncertain);
      if (!item.uncertain) scoreboard.observe_write(cycle, item.addr, item.data, item.resp);
      writes.push_back(item);
    end
    if (axil_vif.bvalid && axil_vif.bready) begin
      if (writes.size() == 0) tb_error("axil", "write response without a write");
      else begin
        write_item_t item;
        item = writes.pop_front();
        if (item.uncertain)
          scoreboard.observe_write(item.cycle, item.addr, item.data, axil_vif.bresp);
        else if (axil_vif.bresp !== item.resp)
          tb_error("axil", $sformatf("write %03h <= %08h: bresp %0d, want %0d", item.addr,
                                     item.data, axil_vif.bresp, item.resp));
      end
    end

    if (axil_vif.arvalid && axil_vif.arready) begin
      read_cycle.push_back(cycle);
      read_addr.push_back(axil_vif.araddr);
    end
    if (axil_vif.rvalid && axil_vif.rready) begin
      if (read_addr.size() == 0) tb_error("axil", "read data without a read");
      else
        scoreboard.observe_read(read_cycle.pop_front(), read_addr.pop_front(), axil_vif.rdata,
                                axil_vif.rresp);
    end
  endfunction

  // Cycle of the last beat of each window, for the trailer latency
  function void note_window_end(longint cycle, logic [TuserW-1:0] user);
    oc_demod_burst_truth burst;
    int unsigned         carrier;
    int unsigned         symbol;
    int unsigned         sf;
    carrier = user[5:0];
    symbol  = user[32:14];
    if ((symbol & 1023) != 976 + plan.window) return;
    sf    = (samples.current_sf + sf_ahead(user[13:6], samples.current_sf[7:0])) & 24'hFFFFFF;
    burst = channel.find(carrier, sf, symbol >> 10);
    if (burst != null) burst.last_beat_cycle = cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task write_reg(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp);
    bit aborted;
    axil.write(addr, data, resp, aborted);
    if (aborted) tb_note(1, "axil", $sformatf("write %03h cut by reset", addr));
    else tb_note(2, "axil", $sformatf("write %03h <= %08h: %0d", addr, data, resp));
  endtask

  task write(logic [11:0] addr, logic [31:0] data);
    logic [1:0] resp;
    write_reg(addr, data, resp);
  endtask

  task read(logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    bit         aborted;
    axil.read(addr, data, resp, aborted);
    if (aborted) tb_note(1, "axil", $sformatf("read %03h cut by reset", addr));
    else tb_note(2, "axil", $sformatf("read %03h: %08h", addr, data));
  endtask

  task read_counter(int unsigned index, output logic [31:0] data);
    read(RegCounters + 12'(4 * index), data);
  endtask

  // MODCOD entry of a bank, also given to the channel for bank 0
  task set_modcod(int unsigned bank, int unsigned index, logic [31:0] entry);
    write((bank == 0 ? RegBank0Mc : RegBank1Mc) + 12'(4 * index), entry);
    if (bank == 0) channel.modcods[index] = entry[26:0];
  endtask

  // Usual MODCOD table: QPSK, 8PSK and 16APSK at ring ratio 2.85
  task set_modcods(int unsigned qpsk_shift = 12, int unsigned psk8_shift = 11,
                   int unsigned apsk_shift = 10);
    set_modcod(0, 0, modcod_word(0, qpsk_shift));
    set_modcod(0, 1, modcod_word(1, psk8_shift));
    set_modcod(0, 2, modcod_word(2, apsk_shift, 203, 579));
    write(RegBank0Epoch, 32'h8000_0000 | plan.epoch);
  endtask

  task set_window(int unsigned window);
    write(RegWindow, window);
    plan.window = window;
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  // Lists of the superframes are queued at once and go out up to the lead
  // ahead of the samples. The samples wait until the first superframe's lists
  // are in.
  function void build_superframes(int unsigned first_sf, int unsigned count,
                                  ref int unsigned numbers[$], ref oc_demod_list built[$]);
    for (int unsigned n = 0; n < count; n++) begin
      numbers.push_back((first_sf + n) & 24'hFFFFFF);
      plan.build(numbers[n], built);
    end
  endfunction

  task run_built(int unsigned numbers[$], oc_demod_list built[$]);
    int unsigned first_lists;
    int unsigned sent_before;
    first_lists = 0;
    foreach (built[i]) if (built[i].sf == numbers[0]) first_lists++;
    if (!samples.busy()) samples.current_sf = numbers[0];
    sent_before = lists.lists;
    foreach (built[i]) lists.add(built[i]);
    while (lists.lists - sent_before < first_lists && sys.rst_n) @(posedge sys.clk);
    samples.start(numbers);
    while (samples.busy() && sys.rst_n) @(posedge sys.clk);
  endtask

  task run_superframes(int unsigned first_sf, int unsigned count);
    int unsigned  numbers[$];
    oc_demod_list built[$];
    build_superframes(first_sf, count, numbers, built);
    run_built(numbers, built);
  endtask

  // Waits until the sources are done and the outputs have been quiet a while.
  // Long stalls end here, because one longer than the quiet time would leave
  // groups and reports in their queues. The quiet time counts from the later
  // of the last output beat and the end of the stalls and the sources: a
  // stall that was on when the drain began leaves no output beat behind it
  // for longer than the quiet time, yet its queues still hold groups. A stall
  // that a test starts once the drain is under way holds the drain too.
  task drain(int unsigned quiet = DrainQuiet, longint unsigned limit = 400_000);
    longint unsigned begin_cycle;
    longint          quiet_from;
    draining                     = 1'b1;
    burst_sink.ready.held        = 1'b0;
    report_sink.ready.held       = 1'b0;
    burst_sink.ready.stall_ppm   = 0;
    report_sink.ready.stall_ppm  = 0;
    burst_sink.ready.stall_left  = 0;
    report_sink.ready.stall_left = 0;
    begin_cycle = sys.cycle;
    quiet_from  = longint'(sys.cycle);
    forever begin
      if (samples.busy() || lists.busy() || burst_sink.ready.stalling() ||
          report_sink.ready.stalling())
        quiet_from = longint'(sys.cycle);
      if (last_output > quiet_from) quiet_from = last_output;
      if (longint'(sys.cycle) - quiet_from >= longint'(quiet)) break;
      @(posedge sys.clk);
      if (sys.cycle - begin_cycle > limit) begin
        tb_error("env", $sformatf("outputs still busy %0d cycles after the input ended", limit));
        return;
      end
    end
  endtask

  // Counters are read once the block is quiet and the groups are all in. A
  // beat that leaves after the scoreboard has closed was counted as missing or
  // dropped, so it shows that the drain ended too early.
  task final_check();
    bit [31:0] values[Counters];
    longint    closed_cycle;
    closed_cycle = longint'(sys.cycle);
    scoreboard.final_check();
    for (int n = 0; n < Counters; n++) begin
      logic [31:0] data;
      read_counter(n, data);
      values[n] = data;
    end
    scoreboard.check_counters(values);
    if (last_output >= closed_cycle || burst_vif.tvalid || report_vif.tvalid)
      tb_error("env", $sformatf("output still active after the drain ended at cycle %0d",
                                closed_cycle));
    $display("%s", scoreboard.summary());
  endtask

endclass
