// =============================================================================
// oc_demod_ring_fv.sv : sample ring order and integrity proof harness
// =============================================================================

module oc_demod_ring_fv
  import oc_demod_pkg::*;
#(
    parameter int unsigned NumCarriers = 4,
    parameter int unsigned Depth       = 8
) (
    input logic clk,

    // Beats at the ingest's decide stage
    input logic                beat_valid,
    input logic [CarrierW-1:0] beat_carrier,
    input logic [   BeatW-1:0] beat_data,

    // Window starts
    input logic                start_valid,
    input logic [CarrierW-1:0] start_carrier,

    // Lookup answers, in request order
    input logic                answer_valid,
    input logic [CarrierW-1:0] answer_carrier,
    input logic                answer_hit,

    // Count kept for the list and the unanswered windows
    input logic [NumCarriers-1:0]             kept_move,
    input logic [NumCarriers-1:0][CountW-1:0] kept_count,

    // Regions queued, with their base
    input logic                push_valid,
    input logic [CarrierW-1:0] push_carrier,
    input logic [  CountW-1:0] push_count,

    // Bursts taken by the pipeline, with their first beat, and window ends
    input logic                take_valid,
    input logic [CarrierW-1:0] take_carrier,
    input logic [  CountW-1:0] take_count,
    input logic                trailer_valid,
    input logic [CarrierW-1:0] trailer_carrier,
    input logic [  CountW-1:0] trailer_count,

    // Pipeline tails
    input logic [NumCarriers-1:0]             tail_move,
    input logic [NumCarriers-1:0][CountW-1:0] tail_count,

    // Readers
    input logic                uw_valid,
    input logic [CarrierW-1:0] uw_carrier,
    input logic [  CountW-1:0] uw_count,
    input logic                track_valid,
    input logic [CarrierW-1:0] track_carrier,
    input logic [  CountW-1:0] track_count,

    // Tracked beat, held from the first cycle on
    input logic [CarrierW-1:0] tracked_carrier_in,
    input logic [  CountW-1:0] tracked_count_in
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned IndexW = $clog2(NumCarriers);
  localparam int unsigned PositionW = AddrW + 2;
  localparam int unsigned Pairs = NumCarriers / 2;

  // Lookups unanswered: 64 in the lookup queue and one answer being taken
  localparam int unsigned Lookups = 65;
  localparam int unsigned PendingW = $clog2(Lookups + 1);

  typedef logic [PositionW-1:0] position_t;
  typedef logic [PendingW-1:0] pending_t;

  // Reset is held in the first cycle only, so every trace starts from reset.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Writer
  // ---------------------------------------------------------------------------
  // The full rule and the registered write are those of the ingest. A beat is
  // written one cycle after its decision, at its carrier's count modulo the
  // ring depth, and is an overrun when the count is a whole ring past the
  // carrier's oldest needed count. That count is the pipeline's tail while
  // the pipeline holds a burst, else the queued region's base, else the count
  // that the list and the unanswered windows keep.
  position_t                   stored           [NumCarriers];
  position_t                   tail             [NumCarriers];
  position_t                   base             [NumCarriers];
  position_t                   kept             [NumCarriers];
  position_t                   newest_base      [NumCarriers];
  pending_t                    pending          [NumCarriers];
  pending_t                    pending_next     [NumCarriers];
  logic      [NumCarriers-1:0] holding;
  logic      [NumCarriers-1:0] queued;
  position_t                   oldest           [NumCarriers];
  position_t                   oldest_fill      [NumCarriers];
  position_t                   tail_fill        [NumCarriers];
  position_t                   region_fill      [NumCarriers];
  position_t                   kept_fill        [NumCarriers];
  position_t                   newest_fill      [NumCarriers];
  logic                        full;
  logic                        store;
  logic                        overrun;
  logic                        give_back;
  logic                        ring_write;
  logic      [   CarrierW-1:0] ring_carrier;
  position_t                   ring_position;
  logic      [      BeatW-1:0] ring_data;
  logic      [     IndexW-1:0] beat_index;
  logic      [     IndexW-1:0] start_index;
  logic      [     IndexW-1:0] answer_index;
  logic      [     IndexW-1:0] push_index;
  logic      [     IndexW-1:0] take_index;
  logic      [     IndexW-1:0] trailer_index;
  logic      [     IndexW-1:0] ring_index;
  position_t                   push_position;
  position_t                   take_position;
  position_t                   trailer_position;

  assign beat_index       = IndexW'(beat_carrier);
  assign start_index      = IndexW'(start_carrier);
  assign answer_index     = IndexW'(answer_carrier);
  assign push_index       = IndexW'(push_carrier);
  assign take_index       = IndexW'(take_carrier);
  assign trailer_index    = IndexW'(trailer_carrier);
  assign ring_index       = IndexW'(ring_carrier);
  assign push_position    = push_count[PositionW-1:0];
  assign take_position    = take_count[PositionW-1:0];
  assign trailer_position = trailer_count[PositionW-1:0];

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      oldest[c]      = holding[c] ? tail[c] : (queued[c] ? base[c] : kept[c]);
      oldest_fill[c] = stored[c] - oldest[c];
      tail_fill[c]   = stored[c] - tail[c];
      region_fill[c] = stored[c] - base[c];
      kept_fill[c]   = stored[c] - kept[c];
      newest_fill[c] = stored[c] - newest_base[c];
    end
  end

  assign full = oldest_fill[beat_index] >= position_t'(Depth);
  assign store = beat_valid && !full;
  assign overrun = beat_valid && full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_write <= 1'b0;
    end else begin
      ring_write <= store;
    end
    if (store) begin
      ring_carrier  <= beat_carrier;
      ring_position <= stored[beat_index];
      ring_data     <= beat_data;
    end
  end

  // Answers come in request order, so a carrier's answer is for its newest
  // window exactly when that is its only lookup unanswered. A miss gives the
  // window's beats back only then, and only when no start of the carrier
  // comes in the same cycle. A beat decided in that cycle goes back with them.
  assign give_back = answer_valid && !answer_hit && (pending[answer_index] == pending_t'(1)) &&
      !(start_valid && start_index == answer_index);

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      pending_next[c] = pending[c];
      if (start_valid && start_index == IndexW'(c)) begin
        pending_next[c] = pending_next[c] + 1'b1;
      end
      if (answer_valid && answer_index == IndexW'(c)) begin
        pending_next[c] = pending_next[c] - 1'b1;
      end
    end
  end

  // The trailer leaves the tail at its window's end, where the next window
  // starts, so the list and the unanswered windows keep nothing older.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding <= '0;
      queued  <= '0;
      for (int c = 0; c < NumCarriers; c++) begin
        stored[c]      <= '0;
        tail[c]        <= '0;
        base[c]        <= '0;
        kept[c]        <= '0;
        newest_base[c] <= '0;
        pending[c]     <= '0;
      end
    end else begin
      if (store) begin
        stored[beat_index] <= stored[beat_index] + 1'b1;
      end
      if (give_back) begin
        stored[answer_index] <= newest_base[answer_index];
      end
      for (int c = 0; c < NumCarriers; c++) begin
        pending[c] <= pending_next[c];
        if (tail_move[c]) begin
          tail[c] <= tail_count[c][PositionW-1:0];
        end
        if (kept_move[c]) begin
          kept[c] <= kept_count[c][PositionW-1:0];
        end
      end
      if (start_valid) begin
        newest_base[start_index] <= stored[start_index];
      end
      if (push_valid) begin
        base[push_index]   <= push_position;
        queued[push_index] <= 1'b1;
      end
      if (take_valid) begin
        queued[take_index]  <= 1'b0;
        holding[take_index] <= 1'b1;
        tail[take_index]    <= take_position;
      end
      if (trailer_valid) begin
        holding[trailer_index] <= 1'b0;
        tail[trailer_index]    <= trailer_position;
        kept[trailer_index]    <= trailer_position;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  oc_demod_ring_read_if uw_read ();
  oc_demod_ring_read_if track_read ();

  assign uw_read.valid      = uw_valid;
  assign uw_read.carrier    = uw_carrier;
  assign uw_read.addr       = RingAddrW'(uw_count[AddrW-1:0]);
  assign track_read.valid   = track_valid;
  assign track_read.carrier = track_carrier;
  assign track_read.addr    = RingAddrW'(track_count[AddrW-1:0]);

  oc_demod_ring #(
      .NumCarriers(NumCarriers),
      .Depth      (Depth)
  ) u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .write        (ring_write),
      .write_carrier(ring_carrier),
      .write_addr   (RingAddrW'(ring_position[AddrW-1:0])),
      .write_data   (ring_data),
      .uw_read      (uw_read),
      .track_read   (track_read)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The windows of a list and the unanswered windows are not kept one by one.
  // The count that they keep is free instead. It moves forward only while
  // the carrier has no burst in the pipeline and no region queued, and never
  // past the last beat decided or the newest window's base while that
  // window's lookup is unanswered. A region is queued with any base from that
  // count, or from the tail while the pipeline holds a burst, to the last beat
  // decided. The pipeline takes a queued region's burst from any beat of the
  // region. Its tail stays behind the queued region, and neither the tail nor
  // the window end passes the newest window's base while that window's
  // lookup is unanswered.
  position_t                   uw_position;
  position_t                   track_position;
  position_t                   uw_offset;
  position_t                   track_offset;
  position_t                   take_offset;
  position_t                   trailer_offset;
  position_t                   push_from;
  position_t                   push_offset;
  position_t                   tail_next      [NumCarriers];
  logic      [     IndexW-1:0] uw_index;
  logic      [     IndexW-1:0] track_index;
  logic      [NumCarriers-1:0] tail_legal;
  logic      [NumCarriers-1:0] kept_legal;
  logic                        uw_legal;
  logic                        track_legal;
  logic                        start_legal;
  logic                        answer_legal;
  logic                        push_legal;
  logic                        take_legal;
  logic                        trailer_legal;

  assign uw_position = uw_count[PositionW-1:0];
  assign track_position = track_count[PositionW-1:0];
  assign uw_index = IndexW'(uw_carrier);
  assign track_index = IndexW'(track_carrier);

  assign uw_offset = uw_position - base[uw_index];
  assign track_offset = track_position - tail[track_index];
  assign take_offset = take_position - base[take_index];
  assign trailer_offset = trailer_position - tail[trailer_index];

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      position_t tail_offset;
      position_t kept_offset;

      tail_offset = tail_count[c][PositionW-1:0] - tail[c];
      tail_legal[c] = !tail_move[c] || (holding[c] && (tail_offset <= tail_fill[c]) &&
          (!queued[c] || tail_offset <= position_t'(base[c] - tail[c])) &&
          (pending[c] == '0 || tail_offset <= position_t'(newest_base[c] - tail[c])));

      kept_offset = kept_count[c][PositionW-1:0] - kept[c];
      kept_legal[c] = !kept_move[c] || (!holding[c] && !queued[c] &&
          (kept_offset <= kept_fill[c]) &&
          (pending[c] == '0 || kept_offset <= position_t'(newest_base[c] - kept[c])));

      tail_next[c] = tail_move[c] ? tail_count[c][PositionW-1:0] : tail[c];
      if (trailer_valid && trailer_index == IndexW'(c)) begin
        tail_next[c] = trailer_position;
      end
    end
  end

  assign push_from = holding[push_index] ? tail_next[push_index] : kept[push_index];
  assign push_offset = push_position - push_from;

  assign uw_legal = !uw_valid || (queued[uw_index] && (uw_offset < region_fill[uw_index]));
  assign track_legal = !track_valid ||
      (holding[track_index] && (track_offset < tail_fill[track_index]));
  assign start_legal = !start_valid || (pending[start_index] < pending_t'(Lookups));
  assign answer_legal = !answer_valid || (pending[answer_index] != '0);
  assign push_legal = !push_valid || (!queued[push_index] &&
      (push_offset <= position_t'(stored[push_index] - push_from)) &&
      (pending[push_index] == '0 ||
       push_offset <= position_t'(newest_base[push_index] - push_from)));
  assign take_legal = !take_valid || (queued[take_index] && !holding[take_index] &&
      (take_offset <= region_fill[take_index]) &&
      (pending[take_index] == '0 ||
       take_offset <= position_t'(newest_base[take_index] - base[take_index])));
  assign trailer_legal = !trailer_valid || (holding[trailer_index] &&
      (trailer_offset <= tail_fill[trailer_index]) &&
      (pending[trailer_index] == '0 ||
       trailer_offset <= position_t'(newest_base[trailer_index] - tail[trailer_index])));

  always_comb begin
    if (rst_n) begin
      m_beat_carrier : assume (!beat_valid || 32'(beat_carrier) < NumCarriers);
      m_start_carrier : assume (!start_valid || 32'(start_carrier) < NumCarriers);
      m_answer_carrier : assume (!answer_valid || 32'(answer_carrier) < NumCarriers);
      m_push_carrier : assume (!push_valid || 32'(push_carrier) < NumCarriers);
      m_take_carrier : assume (!take_valid || 32'(take_carrier) < NumCarriers);
      m_trailer_carrier : assume (!trailer_valid || 32'(trailer_carrier) < NumCarriers);
      m_uw_carrier : assume (!uw_valid || 32'(uw_carrier) < NumCarriers);
      m_track_carrier : assume (!track_valid || 32'(track_carrier) < NumCarriers);
      m_start_legal : assume (start_legal);
      m_answer_legal : assume (answer_legal);
      m_kept_legal : assume (&kept_legal);
      m_push_legal : assume (push_legal);
      m_take_legal : assume (take_legal);
      m_trailer_legal : assume (trailer_legal);
      m_tail_legal : assume (&tail_legal);
      m_uw_legal : assume (uw_legal);
      m_track_legal : assume (track_legal);
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked beat
  // ---------------------------------------------------------------------------
  // One carrier and one position are chosen freely. The harness keeps the
  // data last written there, and every read of that beat must return it.
  logic      [IndexW-1:0] tracked_carrier;
  position_t              tracked_position;
  logic      [IndexW-1:0] tracked_carrier_q;
  position_t              tracked_position_q;
  logic      [ BeatW-1:0] tracked_data;
  logic      [ BeatW-1:0] tracked_now;
  logic                   tracked_write;
  logic                   tracked_in_region;

  assign tracked_carrier  = IndexW'(tracked_carrier_in);
  assign tracked_position = tracked_count_in[PositionW-1:0];

  always_ff @(posedge clk) begin
    tracked_carrier_q  <= tracked_carrier;
    tracked_position_q <= tracked_position;
  end

  always_comb begin
    if (rst_n) begin
      m_tracked_held :
      assume (tracked_carrier == tracked_carrier_q && tracked_position == tracked_position_q);
    end
  end

  assign tracked_write = ring_write && (IndexW'(ring_carrier) == tracked_carrier) &&
      (ring_position == tracked_position);
  assign tracked_now = tracked_write ? ring_data : tracked_data;
  assign tracked_in_region = queued[tracked_carrier] &&
      (position_t'(tracked_position - base[tracked_carrier]) < region_fill[tracked_carrier]);

  always_ff @(posedge clk) begin
    if (tracked_write) begin
      tracked_data <= ring_data;
    end
  end


`ifdef OC_FV_COVER
  // The cover task stores beats of the tracked carrier only, with two data
  // bits, and keeps every other event on its carrier pair, which only narrows
  // the traces it searches.
  logic [IndexW-2:0] tracked_pair;

  assign tracked_pair = tracked_carrier[IndexW-1:1];

  always_comb begin
    if (rst_n) begin
      m_cover_beats : assume (!beat_valid || IndexW'(beat_carrier) == tracked_carrier);
      m_cover_data : assume (beat_data[BeatW-1:2] == '0);
      m_cover_pair :
      assume ((!start_valid || start_index[IndexW-1:1] == tracked_pair) &&
              (!answer_valid || answer_index[IndexW-1:1] == tracked_pair) &&
              (!push_valid || push_index[IndexW-1:1] == tracked_pair) &&
              (!take_valid || take_index[IndexW-1:1] == tracked_pair) &&
              (!trailer_valid || trailer_index[IndexW-1:1] == tracked_pair) &&
              (!uw_valid || uw_index[IndexW-1:1] == tracked_pair) &&
              (!track_valid || track_index[IndexW-1:1] == tracked_pair));
    end
  end
`endif


  // ---------------------------------------------------------------------------
  // Reads in flight
  // ---------------------------------------------------------------------------
  logic             uw_take;
  logic             track_take;
  logic             uw_check         [2];
  logic             uw_next_check    [2];
  logic             track_check      [2];
  logic [BeatW-1:0] uw_expect        [2];
  logic [BeatW-1:0] uw_next_expect   [2];
  logic [BeatW-1:0] track_expect     [2];
  logic             uw_is_tracked;
  logic             uw_next_tracked;
  logic             track_is_tracked;

  assign uw_take = uw_valid && uw_read.ready;
  assign track_take = track_valid && track_read.ready;
  assign uw_is_tracked = uw_take && (uw_index == tracked_carrier) &&
      (uw_position == tracked_position);
  assign uw_next_tracked = uw_take && (uw_index == tracked_carrier) &&
      (uw_position + 1'b1 == tracked_position) &&
      tracked_in_region;
  assign track_is_tracked = track_take && (track_index == tracked_carrier) &&
      (track_position == tracked_position);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uw_check      <= '{default: 1'b0};
      uw_next_check <= '{default: 1'b0};
      track_check   <= '{default: 1'b0};
    end else begin
      uw_check[0]      <= uw_is_tracked;
      uw_check[1]      <= uw_check[0];
      uw_next_check[0] <= uw_next_tracked;
      uw_next_check[1] <= uw_next_check[0];
      track_check[0]   <= track_is_tracked;
      track_check[1]   <= track_check[0];
    end
    uw_expect[0]      <= tracked_now;
    uw_expect[1]      <= uw_expect[0];
    uw_next_expect[0] <= tracked_now;
    uw_next_expect[1] <= uw_next_expect[0];
    track_expect[0]   <= tracked_now;
    track_expect[1]   <= track_expect[0];
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A beat from its carrier's oldest needed count to the last beat decided is
  // still in its slot. A queued region's beats lie in that range.
  logic [BeatW-1:0] slot_data;
  logic             tracked_landed;
  logic             tracked_needed;
  logic [BeatW-1:0] bank_words     [Pairs][2];
  logic [AddrW-1:0] slot_row;

  assign slot_row = {tracked_carrier[0], tracked_position[AddrW-1:1]};

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      assign bank_words[pair][parity] =
          u_ring.g_pair[pair].g_parity[parity].u_bank.g_array.storage[slot_row];
    end
  end

  assign slot_data = bank_words[tracked_carrier[IndexW-1:1]][tracked_position[0]];
  assign tracked_landed = !(ring_write && (IndexW'(ring_carrier) == tracked_carrier) &&
      (ring_position == tracked_position));
  assign tracked_needed =
      position_t'(tracked_position - oldest[tracked_carrier]) < oldest_fill[tracked_carrier];


  always_comb begin
    if (rst_n) begin
      // Reads of the tracked beat
      a_uw_data : assert (!(uw_check[1] && uw_read.rsp_valid) || uw_read.data == uw_expect[1]);
      a_uw_next_data :
      assert (!(uw_next_check[1] && uw_read.rsp_valid) || uw_read.data_next == uw_next_expect[1]);
      a_track_data :
      assert (!(track_check[1] && track_read.rsp_valid) || track_read.data == track_expect[1]);

      // The beat in flight
      l_write_room :
      assert (!ring_write || position_t'(ring_position - oldest[ring_index]) < position_t'(Depth));
      l_write_carrier : assert (!ring_write || 32'(ring_carrier) < NumCarriers);

      // The tracked beat in its slot
      l_slot : assert (!(tracked_needed && tracked_landed) || slot_data == tracked_data);
    end
  end

  // Ring occupancy and the order of the counts per carrier
  for (genvar c = 0; c < NumCarriers; c++) begin : g_carrier
    always_comb begin
      if (rst_n) begin
        l_occupancy : assert (oldest_fill[c] <= position_t'(Depth));
        l_region_order : assert (!(holding[c] && queued[c]) || region_fill[c] <= tail_fill[c]);
        l_newest_order : assert (pending[c] == '0 || newest_fill[c] <= oldest_fill[c]);
        l_newest_after_region :
        assert (!(queued[c] && pending[c] != '0) || newest_fill[c] <= region_fill[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // A stale pass is a beat of the tracked carrier stored one to two rings past
  // the tail that the pipeline left at its last window end. Counts wrap at
  // four rings, so a wider gap would not show as one.
  logic overrun_seen;
  logic wrap_seen;
  logic conflict_seen;
  logic stale_pass;
  logic stale_seen;

  assign stale_pass = store && (beat_index == tracked_carrier) && !holding[beat_index] &&
      (tail_fill[beat_index] >= position_t'(Depth)) &&
      (tail_fill[beat_index] < position_t'(2 * Depth));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrun_seen  <= 1'b0;
      wrap_seen     <= 1'b0;
      conflict_seen <= 1'b0;
      stale_seen    <= 1'b0;
    end else begin
      if (overrun) begin
        overrun_seen <= 1'b1;
      end
      if (tracked_write && tracked_position >= position_t'(Depth)) begin
        wrap_seen <= 1'b1;
      end
      if (uw_valid && track_valid && !track_read.ready) begin
        conflict_seen <= 1'b1;
      end
      if (stale_pass) begin
        stale_seen <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_track_read : cover (track_check[1] && wrap_seen && overrun_seen);
      c_uw_read : cover (uw_check[1] && uw_read.rsp_valid && wrap_seen);
      c_uw_next_row : cover (uw_next_check[1] && tracked_position[AddrW-1:0] == '0);
      c_conflict : cover (track_check[1] && conflict_seen);
      c_give_back : cover (give_back && queued[answer_index] && wrap_seen);
      c_miss_at_start :
      cover (answer_valid && !answer_hit && pending[answer_index] == pending_t'(1) &&
             start_valid && start_index == answer_index);
      c_miss_older : cover (answer_valid && !answer_hit && pending[answer_index] > pending_t'(1));
      c_tail_full : cover (overrun && holding[beat_index] && !queued[beat_index]);
      c_region_full : cover (overrun && queued[beat_index] && !holding[beat_index]);
      c_kept_full :
      cover (overrun && !holding[beat_index] && !queued[beat_index] && pending[beat_index] != '0);
      c_stale_pass : cover (stale_pass && !queued[beat_index]);
      c_stale_read : cover (track_check[1] && stale_seen && wrap_seen);
      c_start_queued : cover (start_valid && queued[start_index] && wrap_seen);
      c_list_read :
      cover (track_check[1] && wrap_seen && queued[tracked_carrier] &&
             pending[tracked_carrier] > pending_t'(1));
    end
  end

endmodule
