// =============================================================================
// oc_out_store.sv : plan buffers, valid vectors and counts
// =============================================================================

module oc_out_store
  import oc_pkg::*;
#(
    localparam int unsigned NumStreams = 2,
    localparam int unsigned WordW      = 64,
    localparam int unsigned Words      = NumSlots / WordW,
    localparam int unsigned EntryW     = $bits(entry_t)
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // Bank handed to a computation
    input  logic                                                      clear,
    input  logic                                                      clear_bank,
    // Plan metadata
    input  logic                                                      meta_load,
    input  logic                                                      meta_bank,
    input  sf_t                                                       meta_sf,
    input  epoch_t                                                    meta_epoch,
    input  logic        [NumCarriers-1:0]                             meta_enable,
    input  class_t      [NumCarriers-1:0]                             meta_class,
    // Entry writes
    input  logic                                                      write,
    input  logic                                                      write_bank,
    input  slot_t                                                     write_slot,
    input  entry_t                                                    write_entry,
    // Reads, one port per stream
    input  logic        [ NumStreams-1:0]                             read_request,
    input  logic        [ NumStreams-1:0]                             read_bank,
    input  slot_t       [ NumStreams-1:0]                             read_slot,
    output logic        [ NumStreams-1:0]                             read_grant,
    output logic        [ NumStreams-1:0]                             read_valid,
    output entry_t      [ NumStreams-1:0]                             read_entry,
    // Bank contents
    output logic        [   NumBanks-1:0][      Words-1:0][WordW-1:0] valid_words,
    output logic        [   NumBanks-1:0][      Words-1:0][WordW-1:0] cra_words,
    output logic        [   NumBanks-1:0][      Words-1:0]            valid_summary,
    output logic        [   NumBanks-1:0][      Words-1:0]            cra_summary,
    output slot_count_t [   NumBanks-1:0]                             records_all,
    output slot_count_t [   NumBanks-1:0]                             records_cra,
    output vbdc_t       [   NumBanks-1:0]                             vbdc_all,
    output unit_t       [   NumBanks-1:0][NumCarriers-1:0]            carrier_all,
    output unit_t       [   NumBanks-1:0][NumCarriers-1:0]            carrier_cra,
    output sf_t         [   NumBanks-1:0]                             bank_sf,
    output epoch_t      [   NumBanks-1:0]                             bank_epoch,
    output logic        [   NumBanks-1:0][NumCarriers-1:0]            bank_enable,
    output class_t      [   NumBanks-1:0][NumCarriers-1:0]            bank_class
);

  logic  [$clog2(Words)-1:0] write_word;
  logic  [$clog2(WordW)-1:0] write_bit;
  logic                      write_cra;
  unit_t                     carrier_all_now;
  unit_t                     carrier_cra_now;

  assign write_word      = write_slot[SlotW-1-:$clog2(Words)];
  assign write_bit       = write_slot[$clog2(WordW)-1:0];
  assign write_cra       = (write_entry.category == CatCra);
  assign carrier_all_now = carrier_all[write_bank][write_entry.carrier];
  assign carrier_cra_now = carrier_cra[write_bank][write_entry.carrier];

  // ---------------------------------------------------------------------------
  // Valid vectors
  // ---------------------------------------------------------------------------
  // The vectors are cleared when their bank is handed out instead of at
  // reset, because no bank is walked before its first start.
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (clear && (clear_bank == 1'(bank))) begin
        valid_words[bank] <= '0;
        cra_words[bank]   <= '0;
      end else if (write && (write_bank == 1'(bank))) begin
        valid_words[bank][write_word][write_bit] <= 1'b1;
        cra_words[bank][write_word][write_bit]   <= write_cra;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Summaries and counts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_summary <= '0;
      cra_summary   <= '0;
      records_all   <= '0;
      records_cra   <= '0;
      vbdc_all      <= '0;
      carrier_all   <= '0;
      carrier_cra   <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (clear && (clear_bank == 1'(bank))) begin
          valid_summary[bank] <= '0;
          cra_summary[bank]   <= '0;
          records_all[bank]   <= '0;
          records_cra[bank]   <= '0;
          vbdc_all[bank]      <= '0;
          carrier_all[bank]   <= '0;
          carrier_cra[bank]   <= '0;
        end else if (write && (write_bank == 1'(bank))) begin
          valid_summary[bank][write_word]        <= 1'b1;
          records_all[bank]                      <= records_all[bank] + 1'b1;
          vbdc_all[bank]                         <= vbdc_all[bank] + VbdcW'(write_entry.vbdc_bytes);
          carrier_all[bank][write_entry.carrier] <= carrier_all_now + 1'b1;
          if (write_cra) begin
            cra_summary[bank][write_word]          <= 1'b1;
            records_cra[bank]                      <= records_cra[bank] + 1'b1;
            carrier_cra[bank][write_entry.carrier] <= carrier_cra_now + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Metadata
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (meta_load && (meta_bank == 1'(bank))) begin
        bank_sf[bank]     <= meta_sf;
        bank_epoch[bank]  <= meta_epoch;
        bank_enable[bank] <= meta_enable;
        bank_class[bank]  <= meta_class;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read arbitration
  // ---------------------------------------------------------------------------
  // Both streams may read one bank. They alternate when they collide, and a
  // write to the bank wins, although writes only reach a filling bank.
  logic                  collide;
  logic                  turn;
  logic [NumStreams-1:0] blocked;

  always_comb begin
    for (int stream = 0; stream < NumStreams; stream++) begin
      blocked[stream] = write && (write_bank == read_bank[stream]);
    end
  end

  assign collide = read_request[0] && read_request[1] && (read_bank[0] == read_bank[1]);
  assign read_grant[0] = read_request[0] && !blocked[0] && (!collide || !turn);
  assign read_grant[1] = read_request[1] && !blocked[1] && (!collide || turn);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn <= 1'b0;
    end else if (collide && !blocked[0]) begin
      turn <= !turn;
    end
  end

  // ---------------------------------------------------------------------------
  // Plan buffers
  // ---------------------------------------------------------------------------
  entry_t [NumBanks-1:0] bank_rdata;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic  bank_write;
    logic  read_0;
    logic  read_1;
    slot_t address;

    assign bank_write = write && (write_bank == 1'(bank));
    assign read_0     = read_grant[0] && (read_bank[0] == 1'(bank));
    assign read_1     = read_grant[1] && (read_bank[1] == 1'(bank));
    assign address    = bank_write ? write_slot : (read_0 ? read_slot[0] : read_slot[1]);

    oc_ram_1rw #(
        .Depth(NumSlots),
        .Width(EntryW)
    ) u_ram (
        .clk  (clk),
        .en   (bank_write || read_0 || read_1),
        .we   (bank_write),
        .addr (address),
        .wdata(write_entry),
        .rdata(bank_rdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Read return
  // ---------------------------------------------------------------------------
  logic [NumStreams-1:0] issued_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid  <= '0;
      issued_bank <= '0;
    end else begin
      read_valid  <= read_grant;
      issued_bank <= read_bank;
    end
  end

  always_comb begin
    for (int stream = 0; stream < NumStreams; stream++) begin
      read_entry[stream] = bank_rdata[issued_bank[stream]];
    end
  end

endmodule
