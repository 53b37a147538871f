// =============================================================================
// oc_out_walk.sv : valid slot walker for one output stream
// =============================================================================

module oc_out_walk
  import oc_pkg::*;
#(
    localparam int unsigned WordW      = 64,
    localparam int unsigned Words      = NumSlots / WordW,
    localparam int unsigned WordIndexW = $clog2(Words)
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

  logic                  busy;
  logic                  bank;
  logic                  cra_only;
  logic                  loaded;
  logic [WordIndexW-1:0] word_index;
  logic [     WordW-1:0] word;

  // ---------------------------------------------------------------------------
  // Current word
  // ---------------------------------------------------------------------------
  logic                  bit_found;
  logic [           5:0] bit_index;
  logic [     WordW-1:0] word_rest;
  logic                  take;

  oc_out_first u_bit (
      .bits (word),
      .found(bit_found),
      .index(bit_index)
  );

  assign slot_valid = busy && loaded && bit_found;
  assign slot       = {word_index, bit_index};
  assign slot_bank  = bank;
  assign take       = slot_valid && slot_taken;
  assign word_rest  = word & ~(WordW'(1) << bit_index);

  // ---------------------------------------------------------------------------
  // Next non-empty word
  // ---------------------------------------------------------------------------
  // The next word is fetched in the cycle that takes the last bit of the
  // current one, so a stream sees no bubble between words.
  logic [     Words-1:0] summary;
  logic [     Words-1:0] beyond;
  logic                  next_found;
  logic [WordIndexW-1:0] next_index;
  logic                  need_word;

  assign summary = cra_only ? cra_summary[bank] : valid_summary[bank];

  always_comb begin
    for (int index = 0; index < Words; index++) begin
      beyond[index] = !loaded || (WordIndexW'(index) > word_index);
    end
  end

  oc_out_first u_word (
      .bits (summary & beyond),
      .found(next_found),
      .index(next_index)
  );

  assign need_word = busy && (!loaded || (take && (word_rest == '0)));

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      bank       <= 1'b0;
      cra_only   <= 1'b0;
      loaded     <= 1'b0;
      word_index <= '0;
      word       <= '0;
    end else if (start) begin
      busy     <= 1'b1;
      bank     <= start_bank;
      cra_only <= start_cra_only;
      loaded   <= 1'b0;
    end else if (need_word) begin
      if (next_found) begin
        loaded     <= 1'b1;
        word_index <= next_index;
        word       <= cra_only ? cra_words[bank][next_index] : valid_words[bank][next_index];
      end else begin
        busy   <= 1'b0;
        loaded <= 1'b0;
      end
    end else if (take) begin
      word <= word_rest;
    end
  end

endmodule
