// =============================================================================
// oc_demod_plan_tb.sv : burst plan unit testbench
// =============================================================================

// Directed cases of spec sections 5, 6.2 and 8.1. Every expected value below
// is worked out from the specification (slots, bases, bank choice, statuses,
// counts), not read back from the design.
module oc_demod_plan_tb;
  import oc_demod_pkg::*;

  localparam int unsigned WatchdogCycles = 200_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  logic                clk;
  logic                rst_n;
  logic [        63:0] tdata;
  logic [CarrierW-1:0] tdest;
  logic                tlast;
  logic                tvalid;
  logic                tready;

  oc_demod_cfg_if    settings ();
  oc_demod_lookup_if lookup ();
  oc_demod_side_if   side ();
  oc_demod_ref_if    refs ();
  oc_demod_event_if  events ();

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  oc_demod_plan dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_list_tdata (tdata),
      .s_list_tdest (tdest),
      .s_list_tlast (tlast),
      .s_list_tvalid(tvalid),
      .s_list_tready(tready),
      .settings     (settings.unit),
      .lookup       (lookup.plan),
      .side         (side.source),
      .refs         (refs.source),
      .events       (events.source)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int failures = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      failures++;
      $error("FAILED: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [CarrierW-1:0] carrier;
    burst_t              burst;
  } side_t;

  side_t side_q[$];
  int    takes[2];
  int    releases[2];
  int    lists;
  int    list_errors;
  bit    side_stalls;

  always @(posedge clk) begin
    if (rst_n) begin
      if (side.valid && side.ready) begin
        side_q.push_back('{carrier: side.carrier, burst: side.burst});
      end
      if (refs.take) takes[refs.take_bank]++;
      if (refs.release_ref) releases[refs.release_bank]++;
      lists       += int'(events.count[CountLists]);
      list_errors += int'(events.count[CountListErrors]);
    end
  end

  // The side output stalls one cycle in three when asked to.
  int stall_phase = 0;
  always @(negedge clk) begin
    stall_phase = (stall_phase + 1) % 3;
    side.ready  = !(side_stalls && stall_phase == 0);
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] header(input int sf, input int epoch, input int class_id,
                                         input int records);
    logic [63:0] beat;
    beat        = '0;
    beat[63:60] = 4'd1;
    beat[55:32] = 24'(sf);
    beat[31:24] = 8'(epoch);
    beat[18:16] = 3'(class_id);
    beat[8:0]   = 9'(records);
    return beat;
  endfunction

  function automatic logic [63:0] record(input int tid, input int start, input int modcod);
    logic [63:0] beat;
    beat        = '0;
    beat[63:60] = 4'd2;
    beat[44:32] = 13'(tid);
    beat[24:16] = 9'(start);
    beat[11:8]  = 4'(modcod);
    return beat;
  endfunction

  task automatic send(input logic [63:0] data, input int carrier, input bit last);
    @(negedge clk);
    tvalid = 1'b1;
    tdata  = data;
    tdest  = CarrierW'(carrier);
    tlast  = last;
    do @(posedge clk); while (!tready);
    // Valid drops right after the edge that took the beat, so a gap before
    // the next beat never offers this one again.
    #1;
    tvalid = 1'b0;
  endtask

  task automatic idle();
    @(negedge clk);
    tvalid = 1'b0;
  endtask

  // A list: header, then the records given by tid, start and modcod (one at
  // least)
  task automatic send_list(input int sf, input int epoch, input int class_id, input int carrier,
                           input int count, input int tids[$], input int starts[$],
                           input int modcods[$]);
    send(header(sf, epoch, class_id, count), carrier, 1'b0);
    foreach (tids[i]) begin
      send(record(tids[i], starts[i], modcods[i]), carrier, i == tids.size() - 1);
    end
    idle();
  endtask

  // A list without records: its header alone, with TLAST
  task automatic send_empty_list(input int sf, input int epoch, input int class_id,
                                 input int carrier);
    send(header(sf, epoch, class_id, 0), carrier, 1'b1);
    idle();
  endtask

  task automatic set_cur(input int sf);
    @(negedge clk);
    lookup.cur_valid = 1'b1;
    lookup.cur_sf    = SfTagW'(sf);
  endtask

  task automatic do_lookup(input int sf, input int carrier, input int slot, output bit hit,
                           output burst_t burst);
    @(negedge clk);
    lookup.req_valid   = 1'b1;
    lookup.req_sf      = SfTagW'(sf);
    lookup.req_carrier = CarrierW'(carrier);
    lookup.req_slot    = SlotW'(slot);
    do @(posedge clk); while (!lookup.req_ready);
    @(negedge clk);
    lookup.req_valid = 1'b0;
    do @(posedge clk); while (!lookup.rsp_valid);
    hit   = lookup.rsp_hit;
    burst = lookup.rsp_burst;
  endtask

  task automatic do_info(input int sf, input int carrier, output bit present,
                         output int class_id);
    @(negedge clk);
    lookup.info_valid   = 1'b1;
    lookup.info_sf      = SfTagW'(sf);
    lookup.info_carrier = CarrierW'(carrier);
    @(negedge clk);
    lookup.info_valid = 1'b0;
    present  = lookup.info_present;
    class_id = int'(lookup.info_class);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n                  = 1'b0;
    tvalid                 = 1'b0;
    lookup.cur_valid       = 1'b0;
    lookup.info_valid      = 1'b0;
    lookup.req_valid       = 1'b0;
    repeat (3) @(negedge clk);
    check(!tready && !lookup.req_ready, "ready low in reset");
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Expected bursts
  // ---------------------------------------------------------------------------
  function automatic burst_t burst_of(input int tid, input int sf, input int start,
                                      input int modcod, input int epoch, input int class_id,
                                      input int bank, input status_e status);
    burst_t burst;
    burst.tid      = TidW'(tid);
    burst.sf       = SfW'(sf);
    burst.start    = StartW'(start);
    burst.modcod   = ModcodW'(modcod);
    burst.epoch    = EpochW'(epoch);
    burst.class_id = ClassW'(class_id);
    burst.bank     = 1'(bank);
    burst.status   = status;
    return burst;
  endfunction

  // The MODCOD bank field is only meaningful when a bank serves the epoch,
  // so it is left out of NO_EPOCH comparisons.
  task automatic expect_side(input int carrier, input burst_t want, input string what);
    side_t got;
    burst_t got_burst;
    if (side_q.size() == 0) begin
      check(0, $sformatf("%s: no side burst", what));
      return;
    end
    got       = side_q.pop_front();
    got_burst = got.burst;
    if (want.status == StatusNoEpoch) begin
      got_burst.bank = want.bank;
    end
    check(got.carrier == CarrierW'(carrier) && got_burst == want,
          $sformatf("%s: side burst carrier %0d tid %0d start %0d status %0d, want carrier %0d tid %0d start %0d status %0d",
                    what, got.carrier, got.burst.tid, got.burst.start, got.burst.status,
                    carrier, want.tid, want.start, want.status));
  endtask

  task automatic wait_side(input int count, input int limit);
    int waited = 0;
    while (side_q.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    // Let a stray extra burst show up too.
    wait_cycles(20);
  endtask

  // ---------------------------------------------------------------------------
  // Concurrent list and lookups
  // ---------------------------------------------------------------------------
  localparam int ConcSlots = 40;

  longint cycle = 0;
  longint taken_at[ConcSlots];
  longint looked_at[ConcSlots] = '{default: 0};

  always @(posedge clk) begin
    cycle++;
    if (rst_n && tvalid && tready && tdata[63:60] == 4'd2 && tdest == 6'd5) begin
      taken_at[int'(tdata[24:16]) / 8] = cycle;
    end
    // The testbench stands for the ingest, which offers a lookup from the
    // cycle after the window's first beat. The window start counts from the
    // cycle after the first cycle of the offer: a record taken in that first
    // cycle is still found, one taken later is LATE.
    if (rst_n && lookup.req_valid && lookup.req_carrier == 6'd5
        && looked_at[int'(lookup.req_slot)] == 0) begin
      looked_at[int'(lookup.req_slot)] = cycle;
    end
  end

  task automatic concurrent_case();
    bit     hits[ConcSlots];
    burst_t bursts[ConcSlots];
    int     late;
    int     edge_cases;
    fork
      begin
        send(header(50, 3, 3, ConcSlots), 5, 1'b0);
        for (int k = 0; k < ConcSlots; k++) begin
          repeat ($urandom_range(0, 20)) @(negedge clk);
          send(record(500 + k, 8 * k, k % 16), 5, k == ConcSlots - 1);
        end
        idle();
      end
      begin
        // The lookups start late and run faster, so that they overtake the
        // records about half way.
        repeat (40) @(negedge clk);
        for (int k = 0; k < ConcSlots; k++) begin
          bit     hit_k;
          burst_t burst_k;
          repeat ($urandom_range(0, 4)) @(negedge clk);
          do_lookup(50, 5, k, hit_k, burst_k);
          hits[k]   = hit_k;
          bursts[k] = burst_k;
        end
      end
    join
    wait_cycles(50);
    late = 0;
    for (int k = 0; k < ConcSlots; k++) begin
      if (looked_at[k] < taken_at[k]) begin
        late++;
        check(!hits[k], $sformatf("slot %0d looked up before its record: no hit", k));
        expect_side(5, burst_of(500 + k, 50, 8 * k, k % 16, 3, 3, 0, StatusLate),
                    $sformatf("LATE record of slot %0d", k));
      end else begin
        check(hits[k] && bursts[k] == burst_of(500 + k, 50, 8 * k, k % 16, 3, 3, 0, StatusOk),
              $sformatf("slot %0d looked up after its record: hit", k));
      end
    end
    check(side_q.size() == 0, "no other side burst in the concurrent case");
    edge_cases = 0;
    for (int k = 0; k < ConcSlots; k++) begin
      if (taken_at[k] - looked_at[k] inside {0, 1}) edge_cases++;
    end
    $display("concurrent case: %0d of %0d records LATE, %0d taken within a cycle of the offer",
             late, ConcSlots, edge_cases);
  endtask

  // ---------------------------------------------------------------------------
  // Full bank
  // ---------------------------------------------------------------------------
  // Twelve class-0 carriers, one of class 1, one of class 2 and one of class
  // 5 hold 3,840 + 160 + 80 + 10 = 4,090 slots, a record in each. A further
  // class-5 list would need 4,100 slots and is dropped (6.2). tready stays
  // high for lists without empty slots. Empty slots are written a pair per
  // cycle, so a list with them holds tready low for at most 160 / 2^class
  // cycles, half the bound of 6.2. The close sends all 4,090 records as GAP
  // and frees the bank within 4,400 cycles (5.2, 6.2).
  int     stalls;
  bit     count_stalls;

  always @(posedge clk) begin
    if (count_stalls && tvalid && !tready) stalls++;
  end

  task automatic full_bank_list(input int carrier, input int class_id, inout int tid);
    int slots = 320 >> class_id;
    send(header(60, 3, class_id, slots), carrier, 1'b0);
    for (int k = 0; k < slots; k++) begin
      send(record(tid, k << class_id, tid % 16), carrier, k == slots - 1);
      tid++;
    end
    idle();
  endtask

  task automatic full_bank_case();
    int     tid = 0;
    int     errors_before;
    longint moved;
    longint freed;
    int     gaps;
    bit     in_order;
    settings.bank_first[0] = 8'd0;
    set_cur(60);
    stalls       = 0;
    count_stalls = 1'b1;
    for (int c = 0; c < 12; c++) full_bank_list(c, 0, tid);
    full_bank_list(12, 1, tid);
    full_bank_list(13, 2, tid);
    full_bank_list(14, 5, tid);
    count_stalls = 1'b0;
    check(tid == 4090, "4,090 records sent");
    check(stalls == 0, $sformatf("tready low %0d cycles for lists without empty slots", stalls));

    errors_before = list_errors;
    send_empty_list(60, 3, 5, 15);
    wait_cycles(10);
    check(list_errors == errors_before + 1, "list past 4,096 slots dropped");

    // Records at slots 0 and 319 of a class-0 list leave 318 empty slots
    // between them.
    stalls       = 0;
    count_stalls = 1'b1;
    send(header(61, 3, 0, 2), 0, 1'b0);
    send(record(5000, 0, 1), 0, 1'b0);
    send(record(5001, 319, 1), 0, 1'b1);
    idle();
    count_stalls = 1'b0;
    check(stalls <= 160, $sformatf("tready low %0d cycles for one class-0 list", stalls));

    wait_cycles(10);
    set_cur(61);
    moved = cycle;
    freed = 0;
    while (freed == 0 && cycle < moved + 6000) begin
      @(posedge clk);
      if (refs.release_ref) freed = cycle;
    end
    check(freed != 0 && freed - moved <= 4400,
          $sformatf("full bank freed %0d cycles after cur moved", freed - moved));
    $display("full bank: freed %0d cycles after cur moved; class-0 list with 318 empty slots held %0d cycles",
             freed - moved, stalls);
    wait_cycles(20);
    gaps     = side_q.size();
    in_order = 1'b1;
    for (int k = 0; k < gaps; k++) begin
      if (side_q[k].burst.tid != TidW'(k) || side_q[k].burst.status != StatusGap) in_order = 1'b0;
    end
    check(gaps == 4090 && in_order, $sformatf("%0d GAP bursts of the full bank, in order %0d",
                                               gaps, in_order));
    side_q.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Refused header with several beats
  // ---------------------------------------------------------------------------
  task automatic drop_case();
    int     lists_before;
    int     errors_before;
    bit     drop_hit;
    burst_t drop_burst;
    lists_before  = lists;
    errors_before = list_errors;
    send(header(70, 0, 6, 3), 0, 1'b0);
    send(record(700, 0, 1), 0, 1'b0);
    send(record(701, 1, 1), 0, 1'b0);
    send(record(702, 2, 1), 0, 1'b1);
    idle();
    wait_cycles(10);
    check(lists == lists_before && list_errors == errors_before + 1,
          $sformatf("class 6 header and its three records: %0d lists, %0d list errors, want 0 and 1",
                    lists - lists_before, list_errors - errors_before));

    send_list(70, 0, 5, 0, 1, '{710}, '{32}, '{2});
    wait_cycles(20);
    check(lists == lists_before + 1 && list_errors == errors_before + 1,
          "list after the dropped beats taken without error");
    do_lookup(70, 0, 1, drop_hit, drop_burst);
    check(drop_hit && drop_burst == burst_of(710, 70, 32, 2, 0, 5, 0, StatusOk),
          "lookup of slot 1 hits tid 710");
  endtask

  // ---------------------------------------------------------------------------
  // Lookup streams
  // ---------------------------------------------------------------------------
  // One request per cycle, each held while req_ready is low. The answers are
  // collected in request order, and the cycles of the takes are kept.
  typedef struct {
    int sf;
    int carrier;
    int slot;
  } request_t;

  bit      stream_hits[$];
  burst_t  stream_bursts[$];
  longint  stream_takes[$];
  int      stream_waits;

  task automatic lookup_stream(input request_t requests[$]);
    stream_hits.delete();
    stream_bursts.delete();
    stream_takes.delete();
    stream_waits = 0;
    fork
      begin
        foreach (requests[i]) begin
          @(negedge clk);
          lookup.req_valid   = 1'b1;
          lookup.req_sf      = SfTagW'(requests[i].sf);
          lookup.req_carrier = CarrierW'(requests[i].carrier);
          lookup.req_slot    = SlotW'(requests[i].slot);
          @(posedge clk);
          while (!lookup.req_ready) begin
            stream_waits++;
            @(posedge clk);
          end
          stream_takes.push_back(cycle);
        end
        @(negedge clk);
        lookup.req_valid = 1'b0;
      end
      begin
        while (stream_hits.size() < requests.size()) begin
          @(posedge clk);
          if (lookup.rsp_valid) begin
            stream_hits.push_back(lookup.rsp_hit);
            stream_bursts.push_back(lookup.rsp_burst);
          end
        end
      end
    join
  endtask

  function automatic request_t request(input int sf, input int carrier, input int slot);
    return '{sf: sf, carrier: carrier, slot: slot};
  endfunction

  // A class-0 list of epoch 3 (or as given) with a record at each given slot,
  // tid from first_tid up and modcod tid mod 16
  task automatic send_slots(input int sf, input int carrier, input int slots[$],
                            input int first_tid, input int epoch = 3);
    int tids[$];
    int modcods[$];
    foreach (slots[i]) begin
      tids.push_back(first_tid + i);
      modcods.push_back((first_tid + i) % 16);
    end
    send_list(sf, epoch, 0, carrier, slots.size(), tids, slots, modcods);
  endtask

  function automatic burst_t found(input int tid, input int sf, input int slot);
    return burst_of(tid, sf, slot, tid % 16, 3, 0, 0, StatusOk);
  endfunction

  function automatic burst_t gap(input int tid, input int sf, input int slot);
    return burst_of(tid, sf, slot, tid % 16, 3, 0, 0, StatusGap);
  endfunction

  task automatic check_stream(input bit want_hits[$], input burst_t want_bursts[$],
                              input string what);
    check(stream_hits.size() == want_hits.size(),
          $sformatf("%s: %0d answers, want %0d", what, stream_hits.size(), want_hits.size()));
    foreach (want_hits[i]) begin
      if (i < stream_hits.size()) begin
        check(stream_hits[i] == want_hits[i] && stream_bursts[i] == want_bursts[i],
              $sformatf("%s: answer %0d hit %0d tid %0d start %0d status %0d, want hit %0d tid %0d start %0d status %0d",
                        what, i, stream_hits[i], stream_bursts[i].tid, stream_bursts[i].start,
                        stream_bursts[i].status, want_hits[i], want_bursts[i].tid,
                        want_bursts[i].start, want_bursts[i].status));
      end
    end
  endtask

  // Moves cur on and waits for the closed bank's MODCOD reference to come
  // back, which marks the end of its sweep.
  task automatic close_sf(input int next_sf, input int gaps);
    int released;
    int waited;
    released = releases[0] + releases[1];
    waited   = 0;
    set_cur(next_sf);
    while (releases[0] + releases[1] == released && waited < 6000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 6000, $sformatf("superframe %0d closed", next_sf - 1));
    wait_side(gaps, 100);
  endtask

  // ---------------------------------------------------------------------------
  // Lookups in consecutive cycles
  // ---------------------------------------------------------------------------
  // Fifteen requests of three carriers, one a cycle, with a repeated start of
  // slot 5 and of slot 11 and a carrier without a list. Every request is
  // taken in the cycle it is offered. At the close nothing is sent, because
  // every record was looked up: those of carrier 2 are skipped by their
  // marks, since its first slot not looked up stays at 0.
  task automatic stream_case();
    request_t requests[$];
    bit       want_hits[$];
    burst_t   want_bursts[$];
    int       slots_c1[$];

    send_slots(80, 0, '{0, 1, 2, 3, 5, 8}, 1000);
    // Class 1: starts 0, 2 and 14 are slots 0, 1 and 7.
    send_list(80, 3, 1, 1, 3, '{1010, 1011, 1012}, '{0, 2, 14}, '{2, 3, 4});
    send_slots(80, 2, '{10, 11}, 1020);
    wait_cycles(400);

    requests = '{request(80, 0, 0), request(80, 0, 1), request(80, 1, 0), request(80, 0, 2),
                 request(80, 1, 1), request(80, 0, 3), request(80, 0, 4), request(80, 0, 5),
                 request(80, 2, 10), request(80, 2, 11), request(80, 0, 5), request(80, 0, 8),
                 request(80, 1, 7), request(80, 2, 11), request(80, 3, 0)};
    want_hits = '{1, 1, 1, 1, 1, 1, 0, 1, 1, 1, 0, 1, 1, 0, 0};
    want_bursts = '{found(1000, 80, 0), found(1001, 80, 1),
                    burst_of(1010, 80, 0, 2, 3, 1, 0, StatusOk), found(1002, 80, 2),
                    burst_of(1011, 80, 2, 3, 3, 1, 0, StatusOk), found(1003, 80, 3), '0,
                    found(1004, 80, 5), found(1020, 80, 10), found(1021, 80, 11), '0,
                    found(1005, 80, 8), burst_of(1012, 80, 14, 4, 3, 1, 0, StatusOk), '0, '0};
    lookup_stream(requests);
    check(stream_waits == 0, $sformatf("consecutive lookups waited %0d cycles", stream_waits));
    check(stream_takes[$] - stream_takes[0] == requests.size() - 1,
          $sformatf("%0d requests taken over %0d cycles", requests.size(),
                    stream_takes[$] - stream_takes[0] + 1));
    check_stream(want_hits, want_bursts, "consecutive lookups");

    close_sf(81, 0);
    check(side_q.size() == 0, "no GAP after every record was looked up");
    side_q.delete();

    // NO_EPOCH records looked up one a cycle while the side output takes a
    // burst a cycle: no request waits. Then with the side output stalling
    // one cycle in three, requests wait and every burst still leaves.
    slots_c1.delete();
    for (int k = 0; k < 30; k++) slots_c1.push_back(k);
    send_slots(82, 0, slots_c1[0:11], 1100, 200);
    send_slots(82, 1, slots_c1, 1150, 200);
    wait_cycles(400);
    requests.delete();
    for (int k = 0; k < 12; k++) requests.push_back(request(82, 0, k));
    lookup_stream(requests);
    check(stream_waits == 0, $sformatf("NO_EPOCH lookups waited %0d cycles with the side output ready",
                                       stream_waits));
    check(stream_hits.size() == 12 && !(1'b1 inside {stream_hits}), "NO_EPOCH lookups answer no hit");
    wait_side(12, 100);
    check(side_q.size() == 12, $sformatf("%0d NO_EPOCH side bursts, want 12", side_q.size()));
    for (int k = 0; k < 12; k++) begin
      expect_side(0, burst_of(1100 + k, 82, k, (1100 + k) % 16, 200, 0, 0, StatusNoEpoch),
                  $sformatf("NO_EPOCH burst of slot %0d", k));
    end

    side_stalls = 1'b1;
    requests.delete();
    for (int k = 0; k < 30; k++) requests.push_back(request(82, 1, k));
    lookup_stream(requests);
    wait_side(30, 200);
    side_stalls = 1'b0;
    check(stream_waits > 0, "NO_EPOCH lookups wait while the side output stalls");
    check(side_q.size() == 30, $sformatf("%0d NO_EPOCH side bursts with stalls, want 30",
                                         side_q.size()));
    for (int k = 0; k < 30; k++) begin
      expect_side(1, burst_of(1150 + k, 82, k, (1150 + k) % 16, 200, 0, 0, StatusNoEpoch),
                  $sformatf("NO_EPOCH burst of slot %0d with stalls", k));
    end
    $display("lookup streams: NO_EPOCH lookups waited %0d cycles while the side output stalled",
             stream_waits);
  endtask

  // ---------------------------------------------------------------------------
  // Pairs
  // ---------------------------------------------------------------------------
  // The record of an odd slot rewrites its pair with the record of the even
  // slot before it. Carrier 4 looks up only its odd slots, so its even
  // records leave with GAP; carrier 5 looks up both slots of a pair.
  task automatic pair_case();
    send_slots(95, 4, '{6, 7, 10, 13, 14}, 600);
    send_slots(95, 5, '{6, 7}, 650);
    wait_cycles(400);
    lookup_stream('{request(95, 4, 7), request(95, 4, 13), request(95, 5, 6), request(95, 5, 7)});
    check_stream('{1, 1, 1, 1}, '{found(601, 95, 7), found(603, 95, 13), found(650, 95, 6),
                                  found(651, 95, 7)}, "pairs");
    close_sf(96, 3);
    expect_side(4, gap(600, 95, 6), "GAP of the even slot 6 under a looked-up odd slot");
    expect_side(4, gap(602, 95, 10), "GAP of slot 10");
    expect_side(4, gap(604, 95, 14), "GAP of slot 14");
    check(side_q.size() == 0, "no other GAP of the pairs");
    side_q.delete();
  endtask

  // ---------------------------------------------------------------------------
  // LATE second slot of a pair
  // ---------------------------------------------------------------------------
  // Carrier 6 takes the record of slot 20, which writes the pair 20 and 21.
  // A window start at slot 21 then reads it written and empty, and the
  // record of slot 21 that follows is LATE. Carrier 7 is looked up at slot 21
  // before its list has written that far, and its record is LATE too. Slot
  // 20 of carrier 6 and slot 10 of carrier 7 were never looked up and leave
  // with GAP; slot 30 of carrier 6 was found.
  task automatic late_pair_case();
    bit     found_hit;
    burst_t found_burst;
    send(header(90, 3, 0, 3), 6, 1'b0);
    send(record(620, 20, 620 % 16), 6, 1'b0);
    idle();
    wait_cycles(10);
    do_lookup(90, 6, 21, found_hit, found_burst);
    check(!found_hit && found_burst == '0, "slot 21 after the record of slot 20: no record");
    send(record(621, 21, 621 % 16), 6, 1'b0);
    send(record(630, 30, 630 % 16), 6, 1'b1);
    idle();

    send(header(90, 3, 0, 2), 7, 1'b0);
    send(record(700, 10, 700 % 16), 7, 1'b0);
    idle();
    wait_cycles(10);
    do_lookup(90, 7, 21, found_hit, found_burst);
    check(!found_hit && found_burst == '0, "slot 21 beyond the written slots: no record");
    send(record(721, 21, 721 % 16), 7, 1'b1);
    idle();
    wait_cycles(400);

    do_lookup(90, 6, 30, found_hit, found_burst);
    check(found_hit && found_burst == found(630, 90, 30), "slot 30 after the LATE record: found");
    wait_side(2, 100);
    expect_side(6, burst_of(621, 90, 21, 621 % 16, 3, 0, 0, StatusLate), "LATE record of slot 21");
    expect_side(7, burst_of(721, 90, 21, 721 % 16, 3, 0, 0, StatusLate),
                "LATE record of an unwritten slot 21");
    close_sf(91, 2);
    expect_side(6, gap(620, 90, 20), "GAP of slot 20 beside the LATE slot");
    expect_side(7, gap(700, 90, 10), "GAP of slot 10 of carrier 7");
    check(side_q.size() == 0, "no other found_burst of the LATE pairs");
    side_q.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Repeated start, skipped and looked-up slots, marks across bank reuse
  // ---------------------------------------------------------------------------
  // Superframe 100: carriers 0 and 1 with records at slots 0 to 9, all found,
  // slot 4 of carrier 1 looked up twice, so nothing leaves at the close.
  // Superframe 102 takes the freed bank again with the same slots: carrier 0
  // is looked up at slots 0, 1, 2, 4 and 5 only, so its first slot not
  // looked up stops at 3 and the sweep skips 4 and 5 by their marks;
  // carrier 1 is not looked up at all, and the marks of superframe 100 must
  // not hold any of its records back.
  task automatic reuse_case();
    int       ten[$];
    request_t requests[$];
    bit       want_hits[$];
    burst_t   want_bursts[$];

    for (int k = 0; k < 10; k++) ten.push_back(k);
    send_slots(100, 0, ten, 1300);
    send_slots(100, 1, ten, 1350);
    wait_cycles(400);
    for (int k = 0; k < 10; k++) begin
      requests.push_back(request(100, 0, k));
      want_hits.push_back(1'b1);
      want_bursts.push_back(found(1300 + k, 100, k));
    end
    for (int k = 0; k < 10; k++) begin
      requests.push_back(request(100, 1, k));
      want_hits.push_back(1'b1);
      want_bursts.push_back(found(1350 + k, 100, k));
      if (k == 4) begin
        requests.push_back(request(100, 1, k));
        want_hits.push_back(1'b0);
        want_bursts.push_back('0);
      end
    end
    lookup_stream(requests);
    check_stream(want_hits, want_bursts, "superframe 100");
    close_sf(101, 0);
    check(side_q.size() == 0, "no GAP from superframe 100");
    check(dut.bank_used == '0, "superframe 100 freed");

    send_slots(102, 0, ten, 1400);
    send_slots(102, 1, ten, 1450);
    wait_cycles(400);
    check(dut.bank_used == 18'd1 && dut.bank_tag[0] == 8'd102,
          "superframe 102 takes the bank of superframe 100");
    requests.delete();
    want_hits.delete();
    want_bursts.delete();
    foreach (ten[k]) begin
      if (k inside {0, 1, 2, 4, 5}) begin
        requests.push_back(request(102, 0, k));
        want_hits.push_back(1'b1);
        want_bursts.push_back(found(1400 + k, 102, k));
      end
    end
    lookup_stream(requests);
    check_stream(want_hits, want_bursts, "superframe 102");
    close_sf(103, 15);
    foreach (ten[k]) begin
      if (!(k inside {0, 1, 2, 4, 5})) begin
        expect_side(0, gap(1400 + k, 102, k), $sformatf("GAP of skipped slot %0d", k));
      end
    end
    foreach (ten[k]) begin
      expect_side(1, gap(1450 + k, 102, k), $sformatf("GAP of slot %0d after bank reuse", k));
    end
    check(side_q.size() == 0, "no other GAP from superframe 102");
    side_q.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Lookup beside the rewrite of its pair
  // ---------------------------------------------------------------------------
  // A lookup of slot 40 is taken in cycle t and the record of slot 41 d
  // cycles later, for d from 0 to 4. At d = 2 the rewrite of the pair meets
  // the lookup's read of the same word. Both records are found.
  task automatic collide_case();
    for (int d = 0; d < 5; d++) begin
      bit     even_hit;
      burst_t even_burst;
      send(header(130, 3, 0, 2), 10 + d, 1'b0);
      send(record(1600 + 2 * d, 40, (1600 + 2 * d) % 16), 10 + d, 1'b0);
      idle();
      wait_cycles(5);
      fork
        do_lookup(130, 10 + d, 40, even_hit, even_burst);
        begin
          repeat (d) @(negedge clk);
          send(record(1601 + 2 * d, 41, (1601 + 2 * d) % 16), 10 + d, 1'b1);
          idle();
        end
      join
      check(even_hit && even_burst == found(1600 + 2 * d, 130, 40),
            $sformatf("slot 40 found with the record of slot 41 %0d cycles after it", d));
      wait_cycles(400);
      do_lookup(130, 10 + d, 41, even_hit, even_burst);
      check(even_hit && even_burst == found(1601 + 2 * d, 130, 41),
            $sformatf("slot 41 found, its record %0d cycles after the lookup of slot 40", d));
    end
    check(side_q.size() == 0, "no LATE record beside the pair rewrites");
  endtask

  // ---------------------------------------------------------------------------
  // Record taken beside the first cycle of its lookup's offer
  // ---------------------------------------------------------------------------
  // The record of slot 10 is taken d cycles after the lookup of slot 10 is
  // first offered, for d from -2 to 2. It is found up to d = 0 and LATE from
  // d = 1 on.
  task automatic offer_edge_case();
    for (int d = -2; d <= 2; d++) begin
      bit     edge_hit;
      burst_t edge_burst;
      int     carrier;
      carrier = 22 + d;
      send(header(140, 3, 0, 2), carrier, 1'b0);
      send(record(1700 + 2 * (d + 2), 8, (1700 + 2 * (d + 2)) % 16), carrier, 1'b0);
      idle();
      wait_cycles(5);
      fork
        begin
          repeat (2) @(negedge clk);
          do_lookup(140, carrier, 10, edge_hit, edge_burst);
        end
        begin
          repeat (2 + d) @(negedge clk);
          send(record(1701 + 2 * (d + 2), 10, (1701 + 2 * (d + 2)) % 16), carrier, 1'b1);
          idle();
        end
      join
      wait_cycles(400);
      if (d <= 0) begin
        check(edge_hit && edge_burst == found(1701 + 2 * (d + 2), 140, 10),
              $sformatf("record taken %0d cycles after the first offer: found", d));
      end else begin
        check(!edge_hit && edge_burst == '0,
              $sformatf("record taken %0d cycles after the first offer: not found", d));
        expect_side(carrier, burst_of(1701 + 2 * (d + 2), 140, 10, (1701 + 2 * (d + 2)) % 16, 3,
                                      0, 0, StatusLate),
                    $sformatf("record taken %0d cycles after the first offer: LATE", d));
      end
    end
    check(side_q.size() == 0, "no other side burst at the offer edge");
  endtask

  // ---------------------------------------------------------------------------
  // List TREADY against lookups of its bank
  // ---------------------------------------------------------------------------
  // While a lookup of the bank comes every cycle, a class-0 list with records
  // at slots 0 and 319 writes its 318 empty slots in 159 pairs.
  task automatic busy_bank_case();
    request_t requests[$];
    send_slots(120, 0, '{0}, 1500);
    wait_cycles(400);
    for (int k = 0; k < 300; k++) requests.push_back(request(120, 0, k));
    stalls = 0;
    fork
      lookup_stream(requests);
      begin
        wait_cycles(20);
        count_stalls = 1'b1;
        send_slots(120, 1, '{0, 319}, 1501);
        count_stalls = 1'b0;
      end
    join
    check(stream_waits == 0, "lookups of the bank never wait for the list");
    check(stalls <= 160, $sformatf("tready low %0d cycles with a lookup every cycle", stalls));
    $display("busy bank: class-0 list with 318 empty slots held %0d cycles beside 300 lookups",
             stalls);
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  localparam int Sf5 = 24'h00_0105;
  localparam int Sf6 = 24'h00_0106;
  localparam int Sf7 = 24'h00_0107;

  bit     hit;
  bit     present;
  int     class_id;
  burst_t burst;

  initial begin
    settings.cfg           = '0;
    settings.bank_valid    = 2'b11;
    settings.bank_first[0] = 8'd0;
    settings.bank_first[1] = 8'd5;
    side_stalls            = 1'b0;
    reset_dut();

    // -------------------------------------------------------------------------
    // Lists before the first beat: nothing is behind or held
    // -------------------------------------------------------------------------
    // Carrier 3, class 2: 80 slots at base 0. Epoch 7 is served by bank 0
    // at distance 7 and bank 1 at distance 2: bank 1 is chosen (8.1).
    send_list(Sf5, 7, 2, 3, 3, '{100, 101, 102}, '{0, 8, 12}, '{1, 2, 3});
    wait_cycles(100);
    check(lists == 1 && list_errors == 0, "first list taken without error");
    check(takes[1] == 1 && takes[0] == 0, "first list takes MODCOD bank 1");

    do_info(5, 3, present, class_id);
    check(present && class_id == 2, "info: carrier 3 of sf 5 has a class-2 list");
    do_info(5, 4, present, class_id);
    check(!present, "info: carrier 4 of sf 5 has no list");
    do_info(6, 3, present, class_id);
    check(!present, "info: sf 6 has no list");

    // Slot 2 is start 8: the record of tid 101.
    do_lookup(5, 3, 2, hit, burst);
    check(hit && burst == burst_of(101, Sf5, 8, 2, 7, 2, 1, StatusOk), "lookup of slot 2 hits tid 101");
    // Slot 4 (start 16) has no record.
    do_lookup(5, 3, 4, hit, burst);
    check(!hit, "lookup of slot 4 misses");

    // Carrier 2 is not above carrier 3; epoch 8 differs from 7.
    send_empty_list(Sf5, 7, 2, 2);
    send_empty_list(Sf5, 8, 2, 9);
    wait_cycles(20);
    check(lists == 1 && list_errors == 2, "lists out of carrier order or of another epoch dropped");

    // Carrier 10, class 0: 320 slots at base 80. Start 320 is out of range,
    // the second start 5 is not above the first, and the header announces 5
    // records for 4 beats: three errors, two records stored (slots 5, 319).
    send_list(Sf5, 7, 0, 10, 5, '{200, 201, 202, 203}, '{5, 320, 5, 319}, '{4, 4, 4, 5});
    wait_cycles(400);
    check(lists == 2 && list_errors == 5, "bad records and the count fault counted once each");
    do_info(5, 10, present, class_id);
    check(present && class_id == 0, "info: carrier 10 of sf 5 has a class-0 list");

    // A header of a class above 5 is dropped with its beats.
    send(header(Sf5, 7, 6, 1), 11, 1'b0);
    send(record(1, 0, 0), 11, 1'b1);
    idle();
    wait_cycles(10);
    check(lists == 2 && list_errors == 6, "class 6 header dropped with its beats");

    // -------------------------------------------------------------------------
    // LATE: carrier 12 has a window start at slot 10 before its list
    // -------------------------------------------------------------------------
    do_lookup(5, 12, 10, hit, burst);
    check(!hit, "lookup of a carrier without list misses");
    // Class 1: starts 2 and 20 are slots 1 and 10 (started), start 40 is
    // slot 20 (not started).
    send_list(Sf5, 7, 1, 12, 3, '{299, 300, 301}, '{2, 20, 40}, '{9, 10, 11});
    wait_side(2, 200);
    check(lists == 3 && list_errors == 6, "list with LATE records taken without error");
    expect_side(12, burst_of(299, Sf5, 2, 9, 7, 1, 1, StatusLate), "LATE record of slot 1");
    expect_side(12, burst_of(300, Sf5, 20, 10, 7, 1, 1, StatusLate), "LATE record of slot 10");
    do_lookup(5, 12, 20, hit, burst);
    check(hit && burst == burst_of(301, Sf5, 40, 11, 7, 1, 1, StatusOk), "lookup of slot 20 hits tid 301");

    // -------------------------------------------------------------------------
    // NO_EPOCH: epoch 200 is served by neither bank
    // -------------------------------------------------------------------------
    send_list(Sf6, 200, 5, 1, 2, '{400, 401}, '{0, 32}, '{7, 8});
    wait_cycles(40);
    check(lists == 4 && takes[0] == 0 && takes[1] == 1, "NO_EPOCH superframe takes no reference");
    do_lookup(6, 1, 0, hit, burst);
    check(!hit && burst.status == StatusNoEpoch, "lookup of a NO_EPOCH record answers no hit");
    wait_side(1, 50);
    expect_side(1, burst_of(400, Sf6, 0, 7, 200, 5, 0, StatusNoEpoch), "NO_EPOCH side burst");

    // Both banks at distance 5: the tie goes to bank 0.
    settings.bank_first[1] = 8'd5;
    settings.bank_first[0] = 8'd5;
    send_empty_list(Sf7, 10, 5, 0);
    wait_cycles(20);
    check(lists == 5 && takes[0] == 1, "tie between the banks chooses bank 0");
    check(side_q.size() == 0, "no side burst before a close");

    // -------------------------------------------------------------------------
    // Close of sf 5 when cur moves to sf 6, with side output stalls
    // -------------------------------------------------------------------------
    side_stalls = 1'b1;
    set_cur(5);
    wait_cycles(50);
    check(side_q.size() == 0, "cur at the bank's superframe closes nothing");
    set_cur(6);
    // Never looked up: carrier 3 slots 0 and 3, carrier 10 slots 5 and 319.
    // Slot 2 of carrier 3 and slot 20 of carrier 12 were looked up; slots
    // 1 and 10 of carrier 12 were LATE and never stored.
    wait_side(4, 6000);
    expect_side(3, burst_of(100, Sf5, 0, 1, 7, 2, 1, StatusGap), "GAP of carrier 3 slot 0");
    expect_side(3, burst_of(102, Sf5, 12, 3, 7, 2, 1, StatusGap), "GAP of carrier 3 slot 3");
    expect_side(10, burst_of(200, Sf5, 5, 4, 7, 0, 1, StatusGap), "GAP of carrier 10 slot 5");
    expect_side(10, burst_of(203, Sf5, 319, 5, 7, 0, 1, StatusGap), "GAP of carrier 10 slot 319");
    // The sweep goes on over carrier 12's 160 slots before the bank is freed.
    wait_cycles(400);
    check(side_q.size() == 0, "no other GAP burst from sf 5");
    check(releases[1] == 1 && releases[0] == 0, "close of sf 5 releases MODCOD bank 1");
    do_info(5, 3, present, class_id);
    check(!present, "info: sf 5 closed");
    do_lookup(5, 3, 10, hit, burst);
    check(!hit, "lookup in a closed superframe misses");

    // cur to sf 7 closes sf 6: slot 1 of carrier 1 (start 32) was never
    // looked up.
    set_cur(7);
    wait_side(1, 6000);
    expect_side(1, burst_of(401, Sf6, 32, 8, 200, 5, 0, StatusGap), "GAP of the NO_EPOCH superframe");
    wait_cycles(100);
    check(releases[1] == 1 && releases[0] == 0, "close of a NO_EPOCH superframe releases nothing");
    side_stalls = 1'b0;

    // -------------------------------------------------------------------------
    // Behind and far lists
    // -------------------------------------------------------------------------
    send_empty_list(Sf5, 7, 5, 4);
    wait_cycles(10);
    check(lists == 5 && list_errors == 7, "list behind cur dropped");

    // sf 25 is 18 ahead of cur 7: held until cur moves to 8.
    fork
      send_empty_list(24'h00_0119, 10, 5, 0);
      begin
        wait_cycles(100);
        check(lists == 5, "list 18 ahead of cur held");
        set_cur(8);
      end
    join
    wait_cycles(20);
    check(lists == 6 && takes[0] == 2, "held list taken once 17 ahead");

    // -------------------------------------------------------------------------
    // No free bank: 18 superframes taken before the first beat
    // -------------------------------------------------------------------------
    reset_dut();
    lists = 0;
    for (int sf = 100; sf < 118; sf++) begin
      send_empty_list(sf, 200, 5, 0);
    end
    fork
      send_empty_list(118, 200, 5, 0);
      begin
        wait_cycles(100);
        check(lists == 18, "19th superframe held while no bank is free");
        // cur 101 closes sf 100 only; sf 118 is then 17 ahead.
        set_cur(101);
      end
    join
    wait_cycles(50);
    check(lists == 19, "19th superframe taken once a bank is freed");

    // -------------------------------------------------------------------------
    // Window starts while the list of the same carrier is taken
    // -------------------------------------------------------------------------
    // Carrier 5, class 3: 40 slots, a record at every slot. A record taken
    // after the window start of its slot is LATE; one taken before it is
    // found by the lookup (5.3). The window start counts from the cycle after
    // its lookup is first offered. Both sides run with random gaps, and the
    // expectation follows from the cycles in which each was taken.
    reset_dut();
    side_q.delete();
    settings.bank_first[0] = 8'd0;
    set_cur(50);
    concurrent_case();

    // -------------------------------------------------------------------------
    // A full table bank closed with the side output always ready
    // -------------------------------------------------------------------------
    reset_dut();
    side_q.delete();
    full_bank_case();

    // -------------------------------------------------------------------------
    // Lookups one a cycle, pairs, LATE pairs, bank reuse and a busy bank
    // -------------------------------------------------------------------------
    settings.bank_first[0] = 8'd0;
    settings.bank_first[1] = 8'd5;
    reset_dut();
    side_q.delete();
    set_cur(80);
    stream_case();

    reset_dut();
    set_cur(95);
    pair_case();

    reset_dut();
    set_cur(90);
    late_pair_case();

    reset_dut();
    set_cur(100);
    reuse_case();

    reset_dut();
    set_cur(120);
    busy_bank_case();

    reset_dut();
    set_cur(130);
    collide_case();

    reset_dut();
    set_cur(140);
    offer_edge_case();

    // -------------------------------------------------------------------------
    // Every beat up to TLAST goes with a refused header
    // -------------------------------------------------------------------------
    // The class-6 header of carrier 0 is followed by three records, so the
    // drop spans several beats. It counts once, and the next list of the
    // same carrier is taken as a list (6.2).
    reset_dut();
    drop_case();

    wait_cycles(20);
    if (failures == 0) begin
      $display("PASS oc_demod_plan_tb");
    end else begin
      $display("FAIL oc_demod_plan_tb: %0d failed checks", failures);
      $fatal(1, "oc_demod_plan_tb failed");
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "FAIL oc_demod_plan_tb: watchdog");
  end

endmodule
