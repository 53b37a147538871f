// =============================================================================
// tb_oc_demod_ref_model.sv : model and scoreboard self-test by loopback
// =============================================================================

module tb_oc_demod_ref_model;
  import tb_oc_demod_ref_model_pkg::*;

  localparam bit [1:0]  Okay   = 2'b00;
  localparam bit [1:0]  Slverr = 2'b10;
  localparam bit [23:0] Sf     = 24'h000120;
  localparam int        Amp    = 300;

  oc_demod_ref_model  model;
  oc_demod_scoreboard scoreboard;
  longint             cycle;
  int                 failures;
  int unsigned        noise_state = 32'h1234_5678;

  function automatic void check(string what, longint got, longint expected);
    if (got != expected) begin
      failures++;
      $display("ERROR %s: got %0d, expected %0d", what, got, expected);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic void write(bit [11:0] addr, bit [31:0] data, bit [1:0] resp);
    cycle++;
    scoreboard.observe_write(cycle, addr, data, resp);
  endfunction

  function automatic void list_header(bit [5:0] carrier, bit [23:0] sf, int class_id, int records);
    cycle++;
    model.list_beat(cycle, {4'd1, 4'd0, sf, 8'd5, 5'd0, 3'(class_id), 7'd0, 9'(records)}, carrier,
                    records == 0);
  endfunction

  function automatic void list_records(bit [5:0] carrier, int starts[], bit [12:0] first_tid);
    foreach (starts[i]) begin
      cycle++;
      model.list_beat(cycle, {4'd2, 15'd0, 13'(first_tid + i), 7'd0, 9'(starts[i]), 4'd0, 4'd0,
                              8'd0}, carrier, i == starts.size() - 1);
    end
  endfunction

  function automatic void list(bit [5:0] carrier, bit [23:0] sf, int class_id, int starts[],
                               bit [12:0] first_tid);
    cycle++;
    model.list_beat(cycle, {4'd1, 4'd0, sf, 8'd5, 5'd0, 3'(class_id), 7'd0, 9'(starts.size())},
                    carrier, starts.size() == 0);
    foreach (starts[i]) begin
      cycle++;
      model.list_beat(cycle, {4'd2, 15'd0, 13'(first_tid + i), 7'd0, 9'(starts[i]), 4'd0, 4'd0,
                              8'd0}, carrier, i == starts.size() - 1);
    end
  endfunction

  function automatic int noise();
    noise_state = noise_state * 1103515245 + 12345;
    return int'(noise_state[27:20]) - 128;
  endfunction

  function automatic void beat(bit [5:0] carrier, bit [7:0] sf8, int index, int i0, int q0,
                               int i1, int q1);
    cycle++;
    model.sample_beat(cycle, {12'(q1), 12'(i1), 12'(q0), 12'(i0)}, {19'(index), sf8, carrier});
  endfunction

  // Symbol k of a clean burst, data symbol d carrying d[1:0]
  function automatic void burst_symbol(int k, output int s_i, output int s_q);
    bit [127:0] uw = 128'h8E71B24D_C3A5960F_5E4D3A27_1ACFFC1D;
    bit [15:0] pilot = 16'h4B1E;
    int d;
    if (k < 0 || k >= 960) begin
      s_i = 0;
      s_q = 0;
    end else if (k < 64) begin
      s_i = uw[2*k] ? -Amp : Amp;
      s_q = uw[2*k+1] ? -Amp : Amp;
    end else if ((k - 64) % 64 < 8) begin
      s_i = pilot[2*((k-64)%64)] ? -Amp : Amp;
      s_q = pilot[2*((k-64)%64)+1] ? -Amp : Amp;
    end else begin
      d   = 56 * ((k - 64) / 64) + (k - 64) % 64 - 8;
      s_i = d[1] ? -Amp : Amp;
      s_q = d[0] ? -Amp : Amp;
    end
  endfunction

  // Slot of beats, clean or noise, with one index skipped when skip > 0
  function automatic void slot_beats(bit [5:0] carrier, bit [7:0] sf8, int slot, bit clean,
                                     int skip);
    int a_i, a_q, b_i, b_q;
    for (int offset = 0; offset < 1024; offset++) begin
      if (offset == skip) continue;
      if (clean) begin
        burst_symbol(offset - 16, a_i, a_q);
        burst_symbol(offset - 15, b_i, b_q);
        beat(carrier, sf8, 1024 * slot + offset, a_i, a_q, (a_i + b_i) / 2, (a_q + b_q) / 2);
      end else beat(carrier, sf8, 1024 * slot + offset, noise(), noise(), noise(), noise());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Loopback of the expected groups into the scoreboard
  // ---------------------------------------------------------------------------
  function automatic void emit(oc_demod_ref_group group, int corrupt);
    bit [63:0] beats[$];
    beats.push_back(group.header);
    beats.push_back(group.estimate);
    for (int d = 0; d < group.llr_count; d++) beats.push_back(group.llr_beat(d));
    beats.push_back(group.trailer(0, group.llr_count));
    if (corrupt >= 0) beats[2+corrupt][0] = ~beats[2+corrupt][0];
    foreach (beats[i]) begin
      cycle++;
      scoreboard.observe_burst(cycle, beats[i], 6'(group.carrier), i == beats.size() - 1);
    end
    if (group.status == 0) begin
      cycle++;
      scoreboard.observe_report(cycle, group.report());
    end
  endfunction

  function automatic void loopback();
    oc_demod_ref_group groups[$];
    for (int c = 0; c < 64; c++) begin
      for (int i = 0; i < model.side[c].size(); i++) groups.push_back(model.side[c][i]);
      for (int i = 0; i < model.in_order[c].size(); i++) groups.push_back(model.in_order[c][i]);
    end
    foreach (groups[i]) emit(groups[i], -1);
  endfunction

  function automatic oc_demod_ref_group find(int carrier, int start);
    for (int i = 0; i < model.side[carrier].size(); i++) if (model.side[carrier][i].start == start) return model.side[carrier][i];
    for (int i = 0; i < model.in_order[carrier].size(); i++)
      if (model.in_order[carrier][i].start == start) return model.in_order[carrier][i];
    return null;
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    oc_demod_ref_group group;
    bit [31:0]         counters[14];
    int                errors_before;
    model      = new();
    scoreboard = new(model);
    cycle      = 0;

    // Registers
    write(12'h100, {5'd0, 10'd579, 10'd203, 5'd6, 2'd0}, Okay);
    write(12'h040, 32'h8000_0005, Okay);
    write(12'h010, 32'd9, Slverr);
    write(12'h010, 32'd8, Okay);
    check("WINDOW read", model.axil_read(cycle + 1, 12'h010), 8);
    check("BANK0 read", model.axil_read(cycle + 1, 12'h040), 32'h8000_0005);

    // Lists: carrier 2 comes after 7 and is refused
    list(3, Sf, 5, '{0, 32, 64, 160}, 100);
    list(7, Sf, 5, '{0}, 200);
    list(2, Sf, 5, '{0}, 300);
    write(12'h040, 32'h8000_0006, Slverr);

    // Carrier 3: clean, noise, clean with a skip at offset 600
    slot_beats(3, Sf[7:0], 0, 1, -1);
    slot_beats(3, Sf[7:0], 1, 0, -1);
    slot_beats(3, Sf[7:0], 2, 1, 600);
    beat(3, Sf[7:0], 10240, 0, 0, 0, 0);

    // Carrier 9 runs two slots between its list header and its records, and
    // carrier 12 runs one slot before its list comes, so its slot 0 is swept
    list_header(9, Sf, 5, 3);
    slot_beats(9, Sf[7:0], 0, 1, -1);
    slot_beats(9, Sf[7:0], 1, 1, -1);
    list_records(9, '{0, 32, 64}, 400);
    slot_beats(12, Sf[7:0], 0, 1, -1);
    list(12, Sf, 5, '{0}, 500);

    // Next superframe closes the bank
    beat(3, Sf[7:0] + 8'd1, 0, 0, 0, 0, 0);
    model.flush();

    group = find(3, 0);
    check("slot 0 status", group.status, 0);
    check("slot 0 LLRs", group.llr_count, 784);
    check("slot 0 esn0 above 25 dB", group.esn0 > 400, 1);
    group = find(3, 32);
    check("slot 1 status", group.status, 1);
    group = find(3, 64);
    check("slot 2 status", group.status, 3);
    check("slot 2 header status", group.header_status, 0);
    check("slot 2 LLRs below 784", group.llr_count > 200 && group.llr_count < 784, 1);
    check("slot 5 swept", find(3, 160).status, 3);
    check("carrier 7 swept", find(7, 0).status, 3);
    check("carrier 9 slot 0 late", find(9, 0).status, 2);
    check("carrier 9 slot 1 late", find(9, 32).status, 2);
    check("carrier 9 slot 2 swept", find(9, 64).status, 3);
    check("carrier 12 slot 0 swept", find(12, 0).status, 3);
    check("groups made", model.groups_made, 9);

    // Loopback, then one corrupted LLR
    loopback();
    check("loopback errors", scoreboard.errors, 0);
    scoreboard.final_check();
    check("final errors", scoreboard.errors, 0);
    check("reports", scoreboard.reports_matched, 1);
    counters = '{0: 9, 1: 2, 2: 1, 3: 2, 4: 5, 10: 1, 11: 1, 12: 1, 13: 4, default: 0};
    scoreboard.check_counters(counters);
    check("counter errors", scoreboard.errors, 0);

    errors_before = scoreboard.errors;
    model.reset(cycle);
    scoreboard.reset(cycle);
    write(12'h100, {5'd0, 10'd579, 10'd203, 5'd6, 2'd0}, Okay);
    write(12'h040, 32'h8000_0005, Okay);
    list(3, Sf, 5, '{0}, 100);
    slot_beats(3, Sf[7:0], 0, 1, -1);
    model.flush();
    group = find(3, 0);
    emit(group, 17);
    check("corrupted LLR caught once", scoreboard.errors, errors_before + 1);

    $display("%s", scoreboard.summary());
    if (failures == 0) $display("PASS tb_oc_demod_ref_model");
    else $error("FAIL tb_oc_demod_ref_model %0d checks", failures);
    $finish;
  end

endmodule
