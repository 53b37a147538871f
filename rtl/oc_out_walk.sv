// =============================================================================
// oc_out_walk.sv : valid slot walker for one output stream
// =============================================================================

module oc_out_walk
  import oc_pkg::*;
#(
    localparam int unsigned WordW      = 64,
    localparam int unsigned Words      = NumSlots / WordW,
    localparam int unsigned WordIndexW = $clog2(Words),
    localparam int unsigned BitIndexW  = $clog2(WordW)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       start,
    input  logic                                       start_bank,
    input  logic                                       start_cra_only,
    input  logic  [NumBanks-1:0][Words-1:0][WordW-1:0] valid_words,
    input  logic  [NumBanks-1:0][Words-1:0][WordW-1:0] cra_words,
    input  logic  [NumBanks-1:0][Words-1:0]            valid_summary,
    input  logic  [NumBanks-1:0][Words-1:0]            cra_summary,
    output logic                                       slot_valid,
    output slot_t                                      slot,
    output logic                                       slot_bank,
    input  logic                                       slot_taken
);

  // The walk runs in four registered stages (pick a word, fetch it, hold it
  // ahead, present its slots). A stage moves whenever the next one is free or
  // is being freed, so words with one slot each still give a slot every cycle.
  logic                  bank;
  logic                  cra_only;

  logic [     Words-1:0] pending;
  logic                  fetch_valid;
  logic [WordIndexW-1:0] fetch_index;
  logic                  ahead_valid;
  logic [WordIndexW-1:0] ahead_index;
  logic [     WordW-1:0] ahead_word;
  logic [     WordW-1:0] word;
  logic [WordIndexW-1:0] word_index;
  logic [ BitIndexW-1:0] bit_index;

  // ---------------------------------------------------------------------------
  // Lowest slot of each held word
  // ---------------------------------------------------------------------------
  logic                  word_found;
  logic [ BitIndexW-1:0] word_bit;
  logic [     WordW-1:0] word_rest;
  logic                  ahead_found;
  logic [ BitIndexW-1:0] ahead_bit;
  logic [     WordW-1:0] ahead_rest;

  oc_out_first u_word_bit (
      .bits (word),
      .found(word_found),
      .index(word_bit)
  );

  oc_out_first u_ahead_bit (
      .bits (ahead_word),
      .found(ahead_found),
      .index(ahead_bit)
  );

  assign word_rest  = word & ~(WordW'(1) << word_bit);
  assign ahead_rest = ahead_word & ~(WordW'(1) << ahead_bit);

  // ---------------------------------------------------------------------------
  // Stage moves
  // ---------------------------------------------------------------------------
  logic take;
  logic present_free;
  logic from_word;
  logic from_ahead;
  logic ahead_ready;
  logic fetch_ready;

  assign slot         = {word_index, bit_index};
  assign slot_bank    = bank;
  assign take         = slot_valid && slot_taken;
  assign present_free = !slot_valid || take;
  assign from_word    = present_free && word_found;
  assign from_ahead   = present_free && !word_found && ahead_valid;
  assign ahead_ready  = !ahead_valid || from_ahead;
  assign fetch_ready  = !fetch_valid || ahead_ready;

  // ---------------------------------------------------------------------------
  // Next non-empty word
  // ---------------------------------------------------------------------------
  logic                  pick_found;
  logic [WordIndexW-1:0] pick_index;

  oc_out_first u_pick (
      .bits (pending),
      .found(pick_found),
      .index(pick_index)
  );

  // ---------------------------------------------------------------------------
  // Word fetch
  // ---------------------------------------------------------------------------
  logic [WordW-1:0] fetched_word;

  always_comb begin
    if (cra_only) begin
      fetched_word = cra_words[bank][fetch_index];
    end else begin
      fetched_word = valid_words[bank][fetch_index];
    end
  end

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank        <= 1'b0;
      cra_only    <= 1'b0;
      pending     <= '0;
      fetch_valid <= 1'b0;
      ahead_valid <= 1'b0;
      slot_valid  <= 1'b0;
      word        <= '0;
    end else if (start) begin
      bank        <= start_bank;
      cra_only    <= start_cra_only;
      pending     <= start_cra_only ? cra_summary[start_bank] : valid_summary[start_bank];
      fetch_valid <= 1'b0;
      ahead_valid <= 1'b0;
      slot_valid  <= 1'b0;
      word        <= '0;
    end else begin
      // Pick
      if (fetch_ready) begin
        fetch_valid <= pick_found;
        if (pick_found) begin
          pending[pick_index] <= 1'b0;
        end
      end

      // Fetch
      if (ahead_ready) begin
        ahead_valid <= fetch_valid;
      end

      // Present
      if (from_word) begin
        slot_valid <= 1'b1;
        word       <= word_rest;
      end else if (from_ahead) begin
        slot_valid <= ahead_found;
        word       <= ahead_rest;
      end else if (present_free) begin
        slot_valid <= 1'b0;
      end
    end
  end

  // An index or word is used only behind its valid bit, so these registers
  // go without reset.
  always_ff @(posedge clk) begin
    if (fetch_ready) begin
      fetch_index <= pick_index;
    end
    if (ahead_ready) begin
      ahead_index <= fetch_index;
      ahead_word  <= fetched_word;
    end
    if (from_word) begin
      bit_index <= word_bit;
    end else if (from_ahead) begin
      word_index <= ahead_index;
      bit_index  <= ahead_bit;
    end
  end

endmodule
