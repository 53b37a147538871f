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

    // Window events: start, lookup miss, region queued, region decided, held
    // start, held start dropped, held start promoted
    input logic                event_valid,
    input logic [         2:0] event_kind,
    input logic [CarrierW-1:0] event_carrier,

    // Pipeline tail steps
    input logic                tail_step,
    input logic [CarrierW-1:0] tail_carrier,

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

  typedef logic [PositionW-1:0] position_t;

  typedef enum logic [2:0] {
    EventStart,
    EventDrop,
    EventPush,
    EventDone,
    EventHold,
    EventDropHeld,
    EventPromote
  } event_e;

  // Reset is held in the first cycle only, so every trace starts from reset.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Writer
  // ---------------------------------------------------------------------------
  // The full rule and the registered write are those of the ingest: a beat is
  // written one cycle after its decision, at its carrier's count modulo the
  // ring depth, and a beat that would reach the pipeline's tail, or the base
  // of a queued region, is an overrun and is not written. A carrier can have
  // an open window, a held start and a queued region at once, each with its
  // own base.
  position_t                stored        [NumCarriers];
  position_t                tail          [NumCarriers];
  position_t                window_base   [NumCarriers];
  position_t                held_base     [NumCarriers];
  position_t                base          [NumCarriers];
  logic     [NumCarriers-1:0] window_open;
  logic     [NumCarriers-1:0] held_open;
  logic     [NumCarriers-1:0] queued;
  position_t                tail_fill     [NumCarriers];
  position_t                region_fill   [NumCarriers];
  logic                     full;
  logic                     store;
  logic                     overrun;
  logic                     ring_write;
  logic      [CarrierW-1:0] ring_carrier;
  position_t                ring_position;
  logic      [   BeatW-1:0] ring_data;
  logic      [  IndexW-1:0] beat_index;
  logic      [  IndexW-1:0] event_index;
  logic      [  IndexW-1:0] tail_index;
  logic      [  IndexW-1:0] ring_index;

  assign beat_index  = IndexW'(beat_carrier);
  assign event_index = IndexW'(event_carrier);
  assign tail_index  = IndexW'(tail_carrier);
  assign ring_index  = IndexW'(ring_carrier);

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      tail_fill[c]   = stored[c] - tail[c];
      region_fill[c] = stored[c] - base[c];
    end
  end

  assign full = (tail_fill[beat_index] >= position_t'(Depth)) ||
      (queued[beat_index] && (region_fill[beat_index] >= position_t'(Depth)));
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

  logic event_start;
  logic event_drop;
  logic event_push;
  logic event_done;
  logic event_hold;
  logic event_drop_held;
  logic event_promote;

  assign event_start     = event_valid && (event_kind == EventStart);
  assign event_drop      = event_valid && (event_kind == EventDrop);
  assign event_push      = event_valid && (event_kind == EventPush);
  assign event_done      = event_valid && (event_kind == EventDone);
  assign event_hold      = event_valid && (event_kind == EventHold);
  assign event_drop_held = event_valid && (event_kind == EventDropHeld);
  assign event_promote   = event_valid && (event_kind == EventPromote);

  // A dropped window gives its beats back unless a held start has stored
  // beats after them. A dropped held start always gives its beats back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= '0;
      held_open   <= '0;
      queued      <= '0;
      for (int c = 0; c < NumCarriers; c++) begin
        stored[c]      <= '0;
        tail[c]        <= '0;
        window_base[c] <= '0;
        held_base[c]   <= '0;
        base[c]        <= '0;
      end
    end else begin
      if (store) begin
        stored[beat_index] <= stored[beat_index] + 1'b1;
      end
      if (tail_step) begin
        tail[tail_index] <= tail[tail_index] + 1'b1;
      end
      if (event_start) begin
        window_base[event_index] <= stored[event_index];
        window_open[event_index] <= 1'b1;
      end
      if (event_drop) begin
        window_open[event_index] <= 1'b0;
        if (!held_open[event_index]) begin
          stored[event_index] <= window_base[event_index];
        end
      end
      if (event_push) begin
        base[event_index]        <= window_base[event_index];
        window_open[event_index] <= 1'b0;
        queued[event_index]      <= 1'b1;
      end
      if (event_done) begin
        queued[event_index] <= 1'b0;
      end
      if (event_hold) begin
        held_base[event_index] <= stored[event_index];
        held_open[event_index] <= 1'b1;
      end
      if (event_drop_held) begin
        stored[event_index]    <= held_base[event_index];
        held_open[event_index] <= 1'b0;
      end
      if (event_promote) begin
        window_base[event_index] <= held_base[event_index];
        window_open[event_index] <= 1'b1;
        held_open[event_index]   <= 1'b0;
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
  // The pipeline reads from its tail up to the last beat decided, and the UW
  // engine from its region's base while the region is queued. Neither the
  // ingest nor the pipeline passes the start of a window that is not yet
  // queued, or of a held start, because their bursts are not known to the
  // pipeline before their regions are decided.
  position_t              uw_position;
  position_t              track_position;
  position_t              uw_offset;
  position_t              track_offset;
  logic      [IndexW-1:0] uw_index;
  logic      [IndexW-1:0] track_index;
  logic                   tail_legal;
  logic                   uw_legal;
  logic                   track_legal;
  logic                   event_legal;

  assign uw_position = uw_count[PositionW-1:0];
  assign track_position = track_count[PositionW-1:0];
  assign uw_index = IndexW'(uw_carrier);
  assign track_index = IndexW'(track_carrier);

  assign uw_offset = uw_position - base[uw_index];
  assign track_offset = track_position - tail[track_index];

  assign tail_legal = !tail_step || ((tail_fill[tail_index] != '0) &&
      (!window_open[tail_index] || tail[tail_index] != window_base[tail_index]) &&
      (!held_open[tail_index] || tail[tail_index] != held_base[tail_index]));
  assign uw_legal = !uw_valid || (queued[uw_index] && (uw_offset < region_fill[uw_index]));
  assign track_legal = !track_valid || (track_offset < tail_fill[track_index]);

  always_comb begin
    case (event_kind)
      EventStart:    event_legal = !window_open[event_index] && !held_open[event_index];
      EventPush:     event_legal = window_open[event_index] && !queued[event_index];
      EventDrop:     event_legal = window_open[event_index];
      EventDone:     event_legal = queued[event_index];
      EventHold:     event_legal = !held_open[event_index];
      EventDropHeld: event_legal = held_open[event_index];
      EventPromote:  event_legal = held_open[event_index] && !window_open[event_index];
      default:       event_legal = 1'b0;
    endcase
  end

  always_comb begin
    if (rst_n) begin
      m_beat_carrier : assume (!beat_valid || 32'(beat_carrier) < NumCarriers);
      m_event_carrier : assume (!event_valid || 32'(event_carrier) < NumCarriers);
      m_tail_carrier : assume (!tail_step || 32'(tail_carrier) < NumCarriers);
      m_uw_carrier : assume (!uw_valid || 32'(uw_carrier) < NumCarriers);
      m_track_carrier : assume (!track_valid || 32'(track_carrier) < NumCarriers);
      m_event_legal : assume (!event_valid || event_legal);
      m_tail_legal : assume (tail_legal);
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
  logic                   tracked_in_tail;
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
  assign tracked_in_tail =
      position_t'(tracked_position - tail[tracked_carrier]) < tail_fill[tracked_carrier];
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
  always_comb begin
    if (rst_n) begin
      m_cover_beats : assume (!beat_valid || IndexW'(beat_carrier) == tracked_carrier);
      m_cover_data : assume (beat_data[BeatW-1:2] == '0);
      m_cover_pair :
      assume ((!event_valid || event_index[IndexW-1:1] == tracked_carrier[IndexW-1:1]) &&
              (!tail_step || tail_index[IndexW-1:1] == tracked_carrier[IndexW-1:1]) &&
              (!uw_valid || uw_index[IndexW-1:1] == tracked_carrier[IndexW-1:1]) &&
              (!track_valid || track_index[IndexW-1:1] == tracked_carrier[IndexW-1:1]));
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
  // A beat between the pipeline's tail and the last beat decided, or between
  // a queued region's base and the last beat decided, is still in its slot.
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
  assign tracked_needed = tracked_in_tail || tracked_in_region;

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
      assert (!ring_write || position_t'(ring_position - tail[ring_index]) < position_t'(Depth));
      l_write_region_room :
      assert (!ring_write || !queued[ring_index] ||
              position_t'(ring_position - base[ring_index]) < position_t'(Depth));
      l_write_carrier : assert (!ring_write || 32'(ring_carrier) < NumCarriers);

      // The tracked beat in its slot
      l_slot : assert (!(tracked_needed && tracked_landed) || slot_data == tracked_data);
    end
  end

  // Ring occupancy per carrier
  for (genvar c = 0; c < NumCarriers; c++) begin : g_carrier
    always_comb begin
      if (rst_n) begin
        l_occupancy : assert (tail_fill[c] <= position_t'(Depth));
        l_region_occupancy : assert (!queued[c] || region_fill[c] <= position_t'(Depth));
        l_window_order :
        assert (!window_open[c] || position_t'(window_base[c] - tail[c]) <= tail_fill[c]);
        l_held_order :
        assert (!held_open[c] || position_t'(held_base[c] - tail[c]) <= tail_fill[c]);
        l_held_after_window :
        assert (!(window_open[c] && held_open[c]) ||
                position_t'(window_base[c] - tail[c]) <= position_t'(held_base[c] - tail[c]));
        l_window_after_region :
        assert (!(queued[c] && window_open[c]) ||
                position_t'(window_base[c] - base[c]) <= region_fill[c]);
        l_held_after_region :
        assert (!(queued[c] && held_open[c]) ||
                position_t'(held_base[c] - base[c]) <= region_fill[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic overrun_seen;
  logic wrap_seen;
  logic conflict_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrun_seen  <= 1'b0;
      wrap_seen     <= 1'b0;
      conflict_seen <= 1'b0;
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
    end
  end

  always_comb begin
    if (rst_n) begin
      c_track_read : cover (track_check[1] && wrap_seen && overrun_seen);
      c_uw_read : cover (uw_check[1] && uw_read.rsp_valid && wrap_seen);
      c_uw_next_row : cover (uw_next_check[1] && tracked_position[AddrW-1:0] == '0);
      c_conflict : cover (track_check[1] && conflict_seen);
      c_drop : cover (event_drop && wrap_seen);
      c_region_full :
      cover (overrun && queued[beat_index] && tail_fill[beat_index] < position_t'(Depth));
      c_start_queued : cover (event_start && queued[event_index] && wrap_seen);
      c_held_read : cover (track_check[1] && held_open[tracked_carrier] && queued[tracked_carrier]);
      c_drop_held : cover (event_drop_held && wrap_seen);
    end
  end

endmodule
