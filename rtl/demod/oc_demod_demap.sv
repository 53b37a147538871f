// =============================================================================
// oc_demod_demap.sv : max-log LLRs of the data symbols
// =============================================================================

module oc_demod_demap
  import oc_demod_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          oc_demod_stream_if.sink   sink,
          oc_demod_modcod_if.user   modcod,
          oc_demod_stream_if.source source
);

  localparam int unsigned Points = 16;
  localparam int unsigned Labels = 4;
  localparam int unsigned Stages = 9;
  localparam int unsigned RadiusProductW = RadiusW + 14;
  localparam int unsigned CoordW = RadiusW;
  localparam int unsigned ProductW = SymbolValueW + CoordW + 1;
  localparam int unsigned NormW = 2 * CoordW + 1;
  localparam int unsigned MetricW = 27;
  localparam int unsigned LlrRawW = MetricW + 1;
  localparam int unsigned Magnitudes = 8;
  localparam int unsigned Norms = 8;

  typedef logic signed [MetricW-1:0] metric_t;

  // Coordinate magnitudes: 0, 362, 512 and the four 16APSK values, the
  // tables filled to eight entries so that no index passes their end
  typedef enum logic [2:0] {
    MagZero  = 3'd0,
    Mag362   = 3'd1,
    Mag512   = 3'd2,
    MagDiag  = 3'd3,
    MagNear  = 3'd4,
    MagFar   = 3'd5,
    MagInner = 3'd6,
    MagSpare = 3'd7
  } magnitude_e;

  // Point energies: 2 * 362^2, 512^2 and the three 16APSK rings
  typedef enum logic [2:0] {
    NormDiagonal = 3'd0,
    NormAxis     = 3'd1,
    NormOuter45  = 3'd2,
    NormOuter15  = 3'd3,
    NormInner    = 3'd4,
    NormSpare    = 3'd5
  } norm_e;

  typedef struct packed {
    magnitude_e magnitude_i;
    logic       negative_i;
    magnitude_e magnitude_q;
    logic       negative_q;
    norm_e      norm;
  } point_t;

  typedef struct packed {
    beat_kind_e                     kind;
    logic [CarrierW-1:0]            carrier;
    logic [63:0]                    beat;
    logic signed [SymbolValueW-1:0] symbol_i;
    logic signed [SymbolValueW-1:0] symbol_q;
    logic [DataW-1:0]               symbol;
    logic                           bank;
    logic [ModcodW-1:0]             modcod;
    logic [TidW-1:0]                tid;
    logic [ClassW-1:0]              class_id;
    logic [StatusW-1:0]             status;
    logic signed [Db16W-1:0]        esn0;
    logic [ModulationW-1:0]         modulation;
    logic [LlrShiftW-1:0]           shift;
  } item_t;

  // ---------------------------------------------------------------------------
  // Constellations
  // ---------------------------------------------------------------------------
  // Point at index i, whose top bits are the label with b0 first. QPSK
  // repeats each point four times and 8PSK twice, so that the missing label
  // bits find equal minima on both sides and get an LLR of 0.
  function automatic point_t point_of(input logic [ModulationW-1:0] modulation,
                                      input logic [3:0] index);
    point_t point;
    point = '{MagZero, 1'b0, MagZero, 1'b0, NormDiagonal};
    case (modulation)
      ModQpsk, ModSpare: begin
        point = '{Mag362, index[3], Mag362, index[2], NormDiagonal};
      end
      Mod8psk: begin
        case (index[3:1])
          3'd0:    point = '{Mag362, 1'b0, Mag362, 1'b0, NormDiagonal};
          3'd1:    point = '{Mag512, 1'b0, MagZero, 1'b0, NormAxis};
          3'd2:    point = '{Mag512, 1'b1, MagZero, 1'b0, NormAxis};
          3'd3:    point = '{Mag362, 1'b1, Mag362, 1'b1, NormDiagonal};
          3'd4:    point = '{MagZero, 1'b0, Mag512, 1'b0, NormAxis};
          3'd5:    point = '{Mag362, 1'b0, Mag362, 1'b1, NormDiagonal};
          3'd6:    point = '{Mag362, 1'b1, Mag362, 1'b0, NormDiagonal};
          default: point = '{MagZero, 1'b0, Mag512, 1'b1, NormAxis};
        endcase
      end
      default: begin
        case (index[3:2])
          2'd0:    point = '{MagDiag, index[1], MagDiag, index[0], NormOuter45};
          2'd1:    point = '{MagNear, index[1], MagFar, index[0], NormOuter15};
          2'd2:    point = '{MagFar, index[1], MagNear, index[0], NormOuter15};
          default: point = '{MagInner, index[1], MagInner, index[0], NormInner};
        endcase
      end
    endcase
    return point;
  endfunction

  // ===========================================================================
  // Items through the stages
  // ===========================================================================
  logic  valid_q [1:Stages];
  item_t item_q  [1:Stages];
  item_t item_in;

  assign modcod.bank  = sink.bank;
  assign modcod.index = sink.modcod;

  always_comb begin
    item_in.kind       = sink.kind;
    item_in.carrier    = sink.carrier;
    item_in.beat       = sink.beat;
    item_in.symbol_i   = sink.symbol_i;
    item_in.symbol_q   = sink.symbol_q;
    item_in.symbol     = sink.symbol;
    item_in.bank       = sink.bank;
    item_in.modcod     = sink.modcod;
    item_in.tid        = sink.tid;
    item_in.class_id   = sink.class_id;
    item_in.status     = sink.status;
    item_in.esn0       = sink.esn0;
    item_in.modulation = modcod.entry.modulation;
    item_in.shift      = modcod.entry.shift;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '{default: '0};
    end else begin
      valid_q[1] <= sink.valid;
      for (int stage = 2; stage <= Stages; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    item_q[1] <= item_in;
    for (int stage = 2; stage <= Stages; stage++) begin
      item_q[stage] <= item_q[stage-1];
    end
  end

  // ===========================================================================
  // Ring radii
  // ===========================================================================
  logic [RadiusW-1:0] r1_q;
  logic [RadiusW-1:0] r2_q;
  logic [ CoordW-1:0] coord_q[Magnitudes];

  always_ff @(posedge clk) begin
    r1_q <= modcod.entry.r1;
    r2_q <= modcod.entry.r2;
  end

  // rnd(v) = (v + 8192) >> 14
  function automatic logic [CoordW-1:0] scaled(input logic [13:0] factor,
                                               input logic [RadiusW-1:0] radius);
    logic [RadiusProductW-1:0] product;
    product = RadiusProductW'(factor) * RadiusProductW'(radius) + RadiusProductW'(8192);
    return CoordW'(product >> 14);
  endfunction

  always_ff @(posedge clk) begin
    coord_q[MagZero]  <= '0;
    coord_q[Mag362]   <= CoordW'(362);
    coord_q[Mag512]   <= CoordW'(512);
    coord_q[MagDiag]  <= scaled(14'd11585, r2_q);
    coord_q[MagNear]  <= scaled(14'd15826, r2_q);
    coord_q[MagFar]   <= scaled(14'd4240, r2_q);
    coord_q[MagInner] <= scaled(14'd11585, r1_q);
    coord_q[MagSpare] <= '0;
  end

  // ===========================================================================
  // Products and point energies
  // ===========================================================================
  logic signed [ProductW-1:0] product_i_q[Magnitudes];
  logic signed [ProductW-1:0] product_q_q[Magnitudes];
  logic        [   NormW-1:0] norm_q     [     Norms];

  always_ff @(posedge clk) begin
    for (int m = 0; m < Magnitudes; m++) begin
      product_i_q[m] <= item_q[2].symbol_i * $signed({1'b0, coord_q[m]});
      product_q_q[m] <= item_q[2].symbol_q * $signed({1'b0, coord_q[m]});
    end
    norm_q[NormDiagonal] <= NormW'(2 * 362 * 362);
    norm_q[NormAxis] <= NormW'(512 * 512);
    norm_q[NormOuter45] <= (NormW'(coord_q[MagDiag]) * NormW'(coord_q[MagDiag])) << 1;
    norm_q[NormOuter15]  <= NormW'(coord_q[MagNear]) * NormW'(coord_q[MagNear]) +
                            NormW'(coord_q[MagFar]) * NormW'(coord_q[MagFar]);
    norm_q[NormInner] <= (NormW'(coord_q[MagInner]) * NormW'(coord_q[MagInner])) << 1;
    for (int n = int'(NormSpare); n < Norms; n++) begin
      norm_q[n] <= '0;
    end
  end

  // ===========================================================================
  // Point metrics
  // ===========================================================================
  // Points are decoded a stage ahead, beside the products
  point_t point_q[Points];

  always_ff @(posedge clk) begin
    for (int index = 0; index < Points; index++) begin
      point_q[index] <= point_of(item_q[2].modulation, 4'(index));
    end
  end

  // |z - s|^2 less |z|^2, which every point shares: |s|^2 - 2 (zI sI + zQ sQ).
  // Each point's terms are picked a stage ahead of the sum, and a subtracted
  // term is added inverted with a carry in, so that the sum is one add.
  typedef logic signed [ProductW:0] term_t;

  term_t             term_i_q    [Points];
  term_t             term_q_q    [Points];
  logic  [NormW-1:0] point_norm_q[Points];
  logic  [      1:0] carry_q     [Points];

  always_ff @(posedge clk) begin
    for (int index = 0; index < Points; index++) begin
      term_t term_i;
      term_t term_q;
      term_i = term_t'(product_i_q[point_q[index].magnitude_i]) <<< 1;
      term_q = term_t'(product_q_q[point_q[index].magnitude_q]) <<< 1;
      term_i_q[index]     <= term_i ^ {(ProductW + 1) {!point_q[index].negative_i}};
      term_q_q[index]     <= term_q ^ {(ProductW + 1) {!point_q[index].negative_q}};
      point_norm_q[index] <= norm_q[point_q[index].norm];
      carry_q[index]      <= 2'(!point_q[index].negative_i) + 2'(!point_q[index].negative_q);
    end
  end

  metric_t metric_q[Points];

  always_ff @(posedge clk) begin
    for (int index = 0; index < Points; index++) begin
      metric_q[index] <= MetricW'(point_norm_q[index]) + MetricW'(term_i_q[index])
                       + MetricW'(term_q_q[index]) + MetricW'(carry_q[index]);
    end
  end

  // ===========================================================================
  // Minima per label bit
  // ===========================================================================
  // One level of the minimum tree per stage, eight points per side, then the
  // difference
  function automatic metric_t lower(input metric_t a, input metric_t b);
    return (b < a) ? b : a;
  endfunction

  // Index of the point n (0 to 7) among those with label bit b, index bit
  // 3 - b, set to side
  function automatic logic [3:0] side_point(input int b, input int side, input int n);
    int low;
    low = (1 << (3 - b)) - 1;
    return 4'(((n & ~low) << 1) | (side << (3 - b)) | (n & low));
  endfunction

  metric_t pair_q[Labels][2] [4];
  metric_t quad_q[Labels][2] [2];
  metric_t best_q[Labels][2];

  always_ff @(posedge clk) begin
    for (int b = 0; b < Labels; b++) begin
      for (int side = 0; side < 2; side++) begin
        for (int n = 0; n < 4; n++) begin
          pair_q[b][side][n] <=
              lower(metric_q[side_point(b, side, 2*n)], metric_q[side_point(b, side, 2*n+1)]);
        end
        for (int n = 0; n < 2; n++) begin
          quad_q[b][side][n] <= lower(pair_q[b][side][2*n], pair_q[b][side][2*n+1]);
        end
        best_q[b][side] <= lower(quad_q[b][side][0], quad_q[b][side][1]);
      end
    end
  end

  logic signed [LlrRawW-1:0] llr_raw_q[Labels];

  always_ff @(posedge clk) begin
    for (int b = 0; b < Labels; b++) begin
      llr_raw_q[b] <= LlrRawW'(best_q[b][1]) - LlrRawW'(best_q[b][0]);
    end
  end

  // ===========================================================================
  // Shift, saturation and output
  // ===========================================================================
  logic [31:0] llrs;

  always_comb begin
    for (int b = 0; b < Labels; b++) begin
      logic signed [LlrRawW-1:0] shifted;
      shifted = llr_raw_q[b] >>> item_q[Stages].shift;
      if (shifted > LlrRawW'(127)) begin
        llrs[8*b+:8] = 8'sd127;
      end else if (shifted < -LlrRawW'(127)) begin
        llrs[8*b+:8] = -8'sd127;
      end else begin
        llrs[8*b+:8] = 8'(shifted);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source.valid <= 1'b0;
    end else begin
      source.valid <= valid_q[Stages];
    end
  end

  always_ff @(posedge clk) begin
    source.kind <= item_q[Stages].kind;
    source.carrier <= item_q[Stages].carrier;
    source.beat <= (item_q[Stages].kind == KindLlr) ? pack_llr(
        item_q[Stages].symbol, llrs
    ) : item_q[Stages].beat;
    source.symbol_i <= item_q[Stages].symbol_i;
    source.symbol_q <= item_q[Stages].symbol_q;
    source.symbol <= item_q[Stages].symbol;
    source.bank <= item_q[Stages].bank;
    source.modcod <= item_q[Stages].modcod;
    source.tid <= item_q[Stages].tid;
    source.class_id <= item_q[Stages].class_id;
    source.status <= item_q[Stages].status;
    source.esn0 <= item_q[Stages].esn0;
  end

endmodule
