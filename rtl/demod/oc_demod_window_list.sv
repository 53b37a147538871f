// =============================================================================
// oc_demod_window_list.sv : per-carrier window lists, heads and UW regions
// =============================================================================

module oc_demod_window_list
  import oc_demod_pkg::*;
#(
    parameter  int unsigned Windows = 256,
    localparam int unsigned EntryW  = $clog2(Windows)
) (
    input logic clk,
    input logic rst_n,

    // Open windows
    input logic [Carriers-1:0] storing,
    input logic [Carriers-1:0] reached,
    input logic [Carriers-1:0] holds,
    input logic [ StatusW-1:0] status      [Carriers],
    input logic [ WindowW-1:0] latched     [Carriers],
    input logic [  ClassW-1:0] class_of    [Carriers],
    input logic [  CountW-1:0] base        [Carriers],
    input logic [  CountW-1:0] stored      [Carriers],
    input logic [  EntryW-1:0] window_entry[Carriers],

    // Beat, window start and sweep of this cycle
    input logic                beat_valid,
    input logic [Carriers-1:0] beat_here,
    input logic                start,
    input logic [Carriers-1:0] sweep_here,

    // Free entries
    output logic              free_valid,
    output logic [EntryW-1:0] free_entry,

    // Lookup answers
    input logic                answer_valid,
    input logic [Carriers-1:0] answer_here,
    input logic [  EntryW-1:0] answer_entry,
    input logic                answer_keep,
    input logic [  CountW-1:0] answer_base,
    input burst_t              answer_burst,

    // Regions queued by heads that are the open window
    output logic [Carriers-1:0] search_open,

    // UW regions, and the oldest beat that they or the list still need
           oc_demod_region_if.queue region,
    output logic               [Carriers-1:0] needed,
    output logic               [  CountW-1:0] needed_base[Carriers],
    output logic                              pop_free,
    output logic               [CarrierW-1:0] pop_carrier,
    output logic               [  EntryW-1:0] pop_entry,

    // Window ends and the counts shown to the pipeline
    output logic                end_valid,
    output logic [CarrierW-1:0] end_carrier,
    output logic [  CountW-1:0] end_count,
    output logic [ StatusW-1:0] end_status,
    output logic [  CountW-1:0] shown      [Carriers]
);

  // Fields of an ended window in the pool
  typedef struct packed {
    logic [CountW-1:0]  base;
    logic [WindowW-1:0] window;
    logic [ClassW-1:0]  class_id;
    logic               reached;
    logic [StatusW-1:0] status;
    logic [CountW-1:0]  end_count;
  } fields_t;

  // Fields of the region in the queue or the UW engine, from its push
  typedef struct packed {
    logic [CountW-1:0]  base;
    logic [WindowW-1:0] window;
    logic               skip;
    logic [StatusW-1:0] status;
    logic [EntryW-1:0]  entry;
  } region_entry_t;

  // ---------------------------------------------------------------------------
  // List and head state
  // ---------------------------------------------------------------------------
  // listed:      the carrier's list holds a window
  // first, last: entries of its first and last window
  // loaded:      the head flops hold the first window
  // head_open:   the head is the open window and reads its fields from there
  // single:      the first window is the only one
  // region_sent: the head has queued its region
  // busy:        its region is in the queue or the UW engine
  //
  // Until the first window is loaded, head_base holds a count at or below
  // its base: the window's own base when it joined an empty list, or the end
  // of the head before it. A head with a window behind it is never the open
  // window, so its end is in head_end.
  logic   [Carriers-1:0] listed;
  logic   [Carriers-1:0] single;
  logic   [Carriers-1:0] loaded;
  logic   [Carriers-1:0] head_open;
  logic   [Carriers-1:0] region_sent;
  logic   [Carriers-1:0] head_reached;
  logic   [Carriers-1:0] busy;
  logic   [  EntryW-1:0] first       [Carriers];
  logic   [  EntryW-1:0] last        [Carriers];
  logic   [  EntryW-1:0] head_next   [Carriers];
  logic   [  CountW-1:0] head_base   [Carriers];
  logic   [ WindowW-1:0] head_window [Carriers];
  logic   [  ClassW-1:0] head_class  [Carriers];
  logic   [ StatusW-1:0] head_status [Carriers];
  logic   [  CountW-1:0] head_end    [Carriers];

  // The head as it stands, from the open window while it is the head
  logic   [Carriers-1:0] now_reached;
  logic   [Carriers-1:0] now_ended;
  logic   [ StatusW-1:0] now_status  [Carriers];
  logic   [  CountW-1:0] now_end     [Carriers];

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      now_reached[c] = head_open[c] ? reached[c] : head_reached[c];
      now_ended[c]   = !head_open[c] || !storing[c];
      now_status[c]  = head_open[c] ? status[c] : head_status[c];
      now_end[c]     = head_open[c] ? stored[c] : head_end[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Window pool
  // ---------------------------------------------------------------------------
  logic                  field_write;
  logic   [EntryW-1:0]   field_waddr;
  fields_t               field_wdata;
  logic                  field_read;
  logic   [EntryW-1:0]   field_raddr;
  fields_t               field_rdata;
  logic   [EntryW-1:0]   link_rdata;
  logic                  link_write;
  logic   [EntryW-1:0]   link_waddr;
  logic                  pop;
  burst_t                pop_burst;

  oc_demod_window_pool #(
      .Windows(Windows),
      .FieldsW($bits(fields_t))
  ) u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .take        (beat_valid && start),
      .free_valid  (free_valid),
      .free_entry  (free_entry),
      .answer_free (answer_valid && !answer_keep),
      .answer_entry(answer_entry),
      .pop_free    (pop_free),
      .pop_entry   (pop_entry),
      .field_write (field_write),
      .field_waddr (field_waddr),
      .field_wdata (field_wdata),
      .field_read  (field_read),
      .field_raddr (field_raddr),
      .field_rdata (field_rdata),
      .link_rdata  (link_rdata),
      .link_write  (link_write),
      .link_waddr  (link_waddr),
      .link_wdata  (answer_entry),
      .burst_write (answer_keep),
      .burst_waddr (answer_entry),
      .burst_wdata (answer_burst),
      .burst_read  (pop),
      .burst_raddr (pop_entry),
      .burst_rdata (pop_burst)
  );

  // ---------------------------------------------------------------------------
  // Window ended by a start
  // ---------------------------------------------------------------------------
  // A start ends the open window of its carrier. Its fields go to the head
  // flops while it is the head, or to its pool entry while it still holds
  // one. They are gathered at every beat and written a cycle later, so that
  // the start decision only enables the write.
  fields_t             beat_fields;
  logic                beat_holds;
  logic                beat_head;
  logic [  EntryW-1:0] beat_entry;

  always_comb begin
    beat_fields = '0;
    beat_holds  = 1'b0;
    beat_head   = 1'b0;
    beat_entry  = '0;
    for (int c = 0; c < Carriers; c++) begin
      if (beat_here[c]) begin
        beat_fields.base      = beat_fields.base | base[c];
        beat_fields.window    = beat_fields.window | latched[c];
        beat_fields.class_id  = beat_fields.class_id | class_of[c];
        beat_fields.reached   = beat_fields.reached | reached[c];
        beat_fields.status    = beat_fields.status | (storing[c] ? StatusGap : status[c]);
        beat_fields.end_count = beat_fields.end_count | stored[c];
        beat_holds            = beat_holds | holds[c];
        beat_head             = beat_head | head_open[c];
        beat_entry            = beat_entry | window_entry[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      field_write <= 1'b0;
    end else begin
      field_write <= beat_valid && start && beat_holds && !beat_head;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      field_waddr <= beat_entry;
      field_wdata <= beat_fields;
    end
  end

  // ---------------------------------------------------------------------------
  // Refill server
  // ---------------------------------------------------------------------------
  // A first window that is not loaded becomes head, one carrier per cycle
  // and lowest first. The pick is registered. In the next cycle the open
  // window is taken from its own flops, or any other window is read from
  // the pool and taken a cycle later, after the pool write of any start
  // before the pick. A carrier is not picked while it has a beat, the sweep
  // or an answer, and a pool read is put off by an answer that could write
  // the link being read.
  logic [Carriers-1:0] own;
  logic [Carriers-1:0] refill_due;
  logic [Carriers-1:0] refill_first;
  logic                refill_first_own;
  logic [  EntryW-1:0] refill_first_entry;
  logic [Carriers-1:0] refill_pick;
  logic                refill_own;
  logic [  EntryW-1:0] refill_entry;
  logic [Carriers-1:0] refill_read;
  logic [Carriers-1:0] refill_load;

  always_comb begin
    refill_first_own   = 1'b0;
    refill_first_entry = '0;
    for (int c = 0; c < Carriers; c++) begin
      own[c] = holds[c] && (window_entry[c] == first[c]);
      refill_due[c] = listed[c] && !loaded[c] && !refill_pick[c] && !refill_load[c] &&
          !(beat_valid && beat_here[c]) && !sweep_here[c] &&
          !(answer_valid && answer_here[c]);
    end
    refill_first = lowest_carrier(refill_due);
    for (int c = 0; c < Carriers; c++) begin
      if (refill_first[c]) begin
        refill_first_own   = refill_first_own | own[c];
        refill_first_entry = refill_first_entry | first[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_pick <= '0;
      refill_load <= '0;
    end else begin
      refill_pick <= refill_first;
      refill_load <= refill_read;
    end
  end

  always_ff @(posedge clk) begin
    refill_own   <= refill_first_own;
    refill_entry <= refill_first_entry;
  end

  assign refill_read = refill_own ? '0 : refill_pick & ~(answer_valid ? answer_here : '0);
  assign field_read  = refill_read != '0;
  assign field_raddr = refill_entry;

  // ---------------------------------------------------------------------------
  // Appends
  // ---------------------------------------------------------------------------
  // A kept window is linked behind the last one of its list. The link of a
  // loaded head lives in its flops, because its entry is freed when its
  // region leaves the queue and can belong to another window by then.
  // Every answer writes the link, kept or not, so that the write does not
  // wait for the output's reservation. A link is read only once a window
  // has been kept behind it, and that append writes it last.
  logic [Carriers-1:0] append_here;

  always_comb begin
    link_write = 1'b0;
    link_waddr = '0;
    for (int c = 0; c < Carriers; c++) begin
      append_here[c] = answer_keep && answer_here[c];
      if (answer_here[c]) begin
        link_write = answer_valid && listed[c] && !(single[c] && loaded[c]);
        link_waddr = last[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Region server
  // ---------------------------------------------------------------------------
  // The head queues its region, or a skipped one when its window ended
  // before the region's last beat, while its carrier has no region in the
  // queue or the UW engine and no estimate left for the pipeline to take.
  // The head's state and region entry are updated at the pick, and the
  // queue takes the region a cycle later, so that the pick ends in a
  // register.
  logic [Carriers-1:0] push_due;
  logic [Carriers-1:0] push_first;
  logic                serve;
  logic [CarrierW-1:0] serve_carrier;
  logic [  ClassW-1:0] serve_class;
  logic                push;
  logic [CarrierW-1:0] push_carrier;
  logic [  ClassW-1:0] push_class;

  assign push_due      = loaded & ~region_sent & (now_reached | now_ended) & ~busy & ~region.waiting;
  assign push_first    = lowest_carrier(push_due);
  assign serve         = push_due != '0;
  assign serve_carrier = carrier_index(push_first);
  assign search_open   = push_first & head_open;

  always_comb begin
    serve_class = '0;
    for (int c = 0; c < Carriers; c++) begin
      if (push_first[c]) begin
        serve_class = serve_class | head_class[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push <= 1'b0;
    end else begin
      push <= serve;
    end
  end

  always_ff @(posedge clk) begin
    if (serve) begin
      push_carrier <= serve_carrier;
      push_class   <= serve_class;
    end
  end

  // ---------------------------------------------------------------------------
  // End server
  // ---------------------------------------------------------------------------
  // Once its region is queued and its window has ended, the head sends its
  // end and leaves. The count stays shown as the end until the cycle after
  // the end is sent, when the pipeline has it.
  logic [Carriers-1:0] end_due;
  logic [Carriers-1:0] close_first;
  logic [Carriers-1:0] end_shown;

  assign end_due     = loaded & region_sent & now_ended;
  assign close_first = lowest_carrier(end_due);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_valid <= 1'b0;
      end_shown <= '0;
    end else begin
      end_valid <= end_due != '0;
      end_shown <= close_first;
    end
  end

  logic [CountW-1:0]  close_count;
  logic [StatusW-1:0] close_status;

  always_comb begin
    close_count  = '0;
    close_status = '0;
    for (int c = 0; c < Carriers; c++) begin
      if (close_first[c]) begin
        close_count  = close_count | now_end[c];
        close_status = close_status | now_status[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (end_due != '0) begin
      end_carrier <= carrier_index(close_first);
      end_count   <= close_count;
      end_status  <= close_status;
    end
  end

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      if (end_shown[c]) begin
        shown[c] = end_count;
      end else if (loaded[c] && !head_open[c]) begin
        shown[c] = head_end[c];
      end else begin
        shown[c] = stored[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-carrier list and head update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed      <= '0;
      loaded      <= '0;
      head_open   <= '0;
      region_sent <= '0;
      busy        <= '0;
    end else begin
      for (int c = 0; c < Carriers; c++) begin
        logic done_here;
        done_here = region.done && (region.done_carrier == CarrierW'(c));

        // Head loaded from the open window or from the pool
        if (refill_pick[c] && refill_own) begin
          loaded[c]      <= 1'b1;
          head_open[c]   <= 1'b1;
          region_sent[c] <= 1'b0;
          head_base[c]   <= base[c];
          head_window[c] <= latched[c];
          head_class[c]  <= class_of[c];
        end
        if (refill_load[c]) begin
          loaded[c]       <= 1'b1;
          head_open[c]    <= 1'b0;
          region_sent[c]  <= 1'b0;
          head_base[c]    <= field_rdata.base;
          head_window[c]  <= field_rdata.window;
          head_class[c]   <= field_rdata.class_id;
          head_reached[c] <= field_rdata.reached;
          head_status[c]  <= field_rdata.status;
          head_end[c]     <= field_rdata.end_count;
          head_next[c]    <= link_rdata;
        end

        // A start ends the head that is the open window, with the cut's
        // count and status, so that the count shown stops at its end from
        // the next cycle on. The same holds for an open window that becomes
        // head in the cycle of the start.
        if (beat_valid && beat_here[c] && start && (head_open[c] || (refill_pick[c] && refill_own)))
        begin
          head_open[c]    <= 1'b0;
          head_reached[c] <= reached[c];
          head_status[c]  <= storing[c] ? StatusGap : status[c];
          head_end[c]     <= stored[c];
        end

        // Region queued and searched
        if (push_first[c]) begin
          region_sent[c] <= 1'b1;
          busy[c]        <= 1'b1;
        end else if (done_here) begin
          busy[c] <= 1'b0;
        end

        // End sent: the next window of the list becomes the first
        if (close_first[c]) begin
          loaded[c]      <= 1'b0;
          head_open[c]   <= 1'b0;
          region_sent[c] <= 1'b0;
          if (single[c]) begin
            listed[c] <= 1'b0;
          end else begin
            first[c]     <= head_next[c];
            single[c]    <= head_next[c] == last[c];
            head_base[c] <= head_end[c];
          end
        end

        // Base of a window that an empty list takes. Any answer writes it, so
        // that the output's reservation stays off the write, and one that is
        // not kept leaves the list empty.
        if (answer_valid && answer_here[c] && (!listed[c] || (close_first[c] && single[c]))) begin
          head_base[c] <= answer_base;
        end

        // Kept window appended
        if (append_here[c]) begin
          last[c] <= answer_entry;
          if (!listed[c] || (close_first[c] && single[c])) begin
            listed[c] <= 1'b1;
            single[c] <= 1'b1;
            first[c]  <= answer_entry;
          end else begin
            single[c] <= 1'b0;
            if (single[c]) begin
              head_next[c] <= answer_entry;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Region queue
  // ---------------------------------------------------------------------------
  // The served class is read by the ingest checker only
  // verilator lint_off UNUSEDSIGNAL
  logic [ClassW-1:0] pop_class;
  // verilator lint_on UNUSEDSIGNAL

  oc_demod_region_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push),
      .push_carrier(push_carrier),
      .push_class  (push_class),
      .pop         (pop),
      .pop_carrier (pop_carrier),
      .pop_class   (pop_class),
      .out_valid   (region.valid),
      .out_ready   (region.ready)
  );

  // ---------------------------------------------------------------------------
  // Region entries
  // ---------------------------------------------------------------------------
  // Each carrier writes its own entry from its own head, so that the push
  // needs no address decode. The entry's pool entry is freed at the pop,
  // when the burst store is read.
  region_entry_t entry[Carriers];
  logic [ CountW-1:0] region_base_q;
  logic [WindowW-1:0] region_window;
  logic               region_skip;
  logic [StatusW-1:0] region_status;

  always_ff @(posedge clk) begin
    for (int c = 0; c < Carriers; c++) begin
      if (push_first[c]) begin
        entry[c].base   <= head_base[c];
        entry[c].window <= head_window[c];
        entry[c].skip   <= !now_reached[c];
        entry[c].status <= now_status[c];
        entry[c].entry  <= first[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest beat still needed
  // ---------------------------------------------------------------------------
  // A region entry keeps its base until the carrier's next push, which waits
  // until the pipeline has taken the estimate. The engine's result clears
  // busy and sets the estimate's valid bit on the same edge, so the region
  // is covered without a gap. The queued region is older than any window in
  // the list. region_base is read by the checkers only.
  // verilator lint_off UNUSEDSIGNAL
  logic [CountW-1:0] region_base[Carriers];
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      region_base[c] = entry[c].base;
      needed[c]      = busy[c] || region.waiting[c] || listed[c];
      needed_base[c] = (busy[c] || region.waiting[c]) ? entry[c].base : head_base[c];
    end
  end

  assign pop_free  = pop;
  assign pop_entry = entry[pop_carrier].entry;

  always_ff @(posedge clk) begin
    if (pop) begin
      region.carrier <= pop_carrier;
      region_base_q  <= entry[pop_carrier].base;
      region_window  <= entry[pop_carrier].window;
      region_skip    <= entry[pop_carrier].skip;
      region_status  <= entry[pop_carrier].status;
    end
  end

  // ---------------------------------------------------------------------------
  // Region output
  // ---------------------------------------------------------------------------
  burst_t region_burst;

  assign region.base   = region_base_q;
  assign region.window = region_window;
  assign region.skip   = region_skip;

  // A skipped burst is settled by its window's end (GAP or OVERRUN), and the
  // pipeline writes its header and trailer with the status of its entry
  always_comb begin
    region_burst = pop_burst;
    if (region_skip) begin
      region_burst.status = region_status;
    end
  end

  assign region.burst = region_burst;

endmodule
