// =============================================================================
// oc_demod_track_loop.sv : NCO state, pilot phase loop and Es/N0
// =============================================================================

module oc_demod_track_loop
  import oc_demod_pkg::*;
  import oc_demod_track_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [     ShiftW-1:0] kp,
    input  logic        [     ShiftW-1:0] ki,
    // NCO of the symbol pipeline
    input  logic                          nco_step,
    input  logic                          nco_load,
    input  logic        [   CarrierW-1:0] nco_carrier,
    input  logic        [     PhaseW-1:0] nco_load_phase,
    input  logic signed [     AngleW-1:0] nco_load_freq,
    input  logic        [   CarrierW-1:0] nco_read_carrier,
    output logic        [     PhaseW-1:0] nco_phase,
    // Pilot block sums
    input  logic                          block_valid,
    input  logic        [   CarrierW-1:0] block_carrier,
    input  logic signed [     AngleW-1:0] block_i,
    input  logic signed [     AngleW-1:0] block_q,
    input  logic                          block_last,
    input  logic        [ SquareLowW-1:0] block_squares_low,
    input  logic        [SquareHighW-1:0] block_squares_high,
    input  logic        [  PowerSumW-1:0] block_power,
    // Results
    output logic                          release_valid,
    output logic        [   CarrierW-1:0] release_carrier,
    output logic                          esn0_valid,
    output logic        [   CarrierW-1:0] esn0_carrier,
    input  logic        [   CarrierW-1:0] esn0_read_carrier,
    output logic signed [      Db16W-1:0] esn0_value
);

  localparam int unsigned CorrectionW = AngleW + 4;
  localparam int unsigned DifferenceW = SquareSumW + 1;
  localparam int unsigned LogTagW = CarrierW;

  typedef logic [CarrierW-1:0] carrier_t;

  // ===========================================================================
  // Block input
  // ===========================================================================
  logic                          block_valid_q;
  logic                          power_valid_q;
  carrier_t                      block_carrier_q;
  logic signed [     AngleW-1:0] block_i_q;
  logic signed [     AngleW-1:0] block_q_q;
  logic        [ SquareLowW-1:0] block_squares_low_q;
  logic        [SquareHighW-1:0] block_squares_high_q;
  logic        [  PowerSumW-1:0] block_power_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_valid_q <= 1'b0;
      power_valid_q <= 1'b0;
    end else begin
      block_valid_q <= block_valid;
      power_valid_q <= block_valid && block_last;
    end
  end

  always_ff @(posedge clk) begin
    block_carrier_q      <= block_carrier;
    block_i_q            <= block_i;
    block_q_q            <= block_q;
    block_squares_low_q  <= block_squares_low;
    block_squares_high_q <= block_squares_high;
    block_power_q        <= block_power;
  end

  // ===========================================================================
  // Error angle
  // ===========================================================================
  logic                     angle_valid;
  logic signed [AngleW-1:0] angle;
  carrier_t                 angle_carrier;
  logic        [      18:0] angle_magnitude;
  logic        [       5:0] angle_shift;

  oc_demod_cordic #(
      .InW      (AngleW),
      .Normalize(1'b0),
      .TagW     (CarrierW)
  ) u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (block_valid_q),
      .in_x         (block_i_q),
      .in_y         (block_q_q),
      .in_tag       (block_carrier_q),
      .out_valid    (angle_valid),
      .out_angle    (angle),
      .out_magnitude(angle_magnitude),
      .out_shift    (angle_shift),
      .out_tag      (angle_carrier)
  );

  // ===========================================================================
  // NCO phase and frequency
  // ===========================================================================
  // The pipeline steps and loads carriers that are not held, and the loop
  // updates only held ones, so both never write one carrier in a cycle. The
  // error angle and the carrier's frequency are registered before the update,
  // and the carrier is released in the cycle of the update. A held carrier's
  // frequency does not change in between. The updated carrier is decoded
  // before the update.
  logic        [     PhaseW-1:0] phase_q        [Carriers];
  logic signed [      FreqW-1:0] freq_q         [Carriers];
  logic signed [CorrectionW-1:0] error;
  logic                          update_valid;
  carrier_t                      update_carrier;
  logic        [   Carriers-1:0] update_here;
  logic signed [CorrectionW-1:0] phase_step;
  logic signed [CorrectionW-1:0] freq_step;
  logic signed [      FreqW-1:0] freq_held;
  logic signed [  CorrectionW:0] freq_sum;
  logic signed [      FreqW-1:0] freq_next;

  assign nco_phase = phase_q[nco_read_carrier];
  assign error     = {angle, 4'd0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
      update_here  <= '0;
    end else begin
      update_valid <= angle_valid;
      update_here  <= angle_valid ? Carriers'(1) << angle_carrier : '0;
    end
  end

  always_ff @(posedge clk) begin
    update_carrier <= angle_carrier;
    phase_step     <= error >>> kp;
    freq_step      <= error >>> ki;
    freq_held      <= freq_q[angle_carrier];
  end

  assign freq_sum = (CorrectionW + 1)'(freq_held) + (CorrectionW + 1)'(freq_step);

  always_comb begin
    freq_next = FreqW'(freq_sum);
    if (freq_sum > (CorrectionW + 1)'(2 ** (FreqW - 1) - 1)) begin
      freq_next = {1'b0, {(FreqW - 1) {1'b1}}};
    end else if (freq_sum < -(CorrectionW + 1)'(2 ** (FreqW - 1))) begin
      freq_next = {1'b1, {(FreqW - 1) {1'b0}}};
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Carriers; c++) begin
      if (nco_load && nco_carrier == carrier_t'(c)) begin
        phase_q[c] <= nco_load_phase;
        freq_q[c]  <= FreqW'(nco_load_freq);
      end else if (nco_step && nco_carrier == carrier_t'(c)) begin
        phase_q[c] <= phase_q[c] + PhaseW'(freq_q[c]);
      end else if (update_here[c]) begin
        phase_q[c] <= phase_q[c] + PhaseW'(phase_step);
        freq_q[c]  <= freq_next;
      end
    end
  end

  assign release_valid   = update_valid;
  assign release_carrier = update_carrier;

  // ===========================================================================
  // Es/N0
  // ===========================================================================
  // The last block's A^2 is built from halves and joined over three more
  // stages with the earlier blocks' sums, because a full multiply and the sum
  // behind it do not fit a cycle.
  localparam int unsigned LowerW = SquareLowW + 1;

  logic                              product_valid_q;
  logic                              part_valid_q;
  logic                              weight_valid_q;
  logic                              total_valid_q;
  logic                              difference_valid_q;
  logic                              noise_valid_q;
  carrier_t                          product_carrier_q;
  carrier_t                          part_carrier_q;
  carrier_t                          weight_carrier_q;
  carrier_t                          total_carrier_q;
  carrier_t                          noise_carrier_q;
  square_parts_t                     product_i_q;
  square_parts_t                     product_q_q;
  square_weights_t                   part_i_q;
  square_weights_t                   part_q_q;
  logic            [SquareHighW-1:0] weight_high_q;
  logic            [     LowerW-1:0] weight_low_q;
  logic            [ SquareLowW-1:0] product_squares_low_q;
  logic            [SquareHighW-1:0] product_squares_high_q;
  logic            [ SquareLowW-1:0] part_squares_low_q;
  logic            [SquareHighW-1:0] part_squares_high_q;
  logic            [  PowerSumW-1:0] product_power_q;
  logic            [  PowerSumW-1:0] part_power_q;
  logic            [  PowerSumW-1:0] weight_power_q;
  logic            [ SquareSumW-1:0] total_squares_q;
  logic            [  PowerSumW-1:0] total_power_q;
  carrier_t                          difference_carrier_q;
  logic signed     [DifferenceW-1:0] signal_q;
  logic signed     [DifferenceW-1:0] noise_q;
  logic            [ SquareSumW-1:0] noise_signal_q;
  logic            [ SquareSumW-1:0] noise_power_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid_q    <= 1'b0;
      part_valid_q       <= 1'b0;
      weight_valid_q     <= 1'b0;
      total_valid_q      <= 1'b0;
      difference_valid_q <= 1'b0;
      noise_valid_q      <= 1'b0;
    end else begin
      product_valid_q    <= power_valid_q;
      part_valid_q       <= product_valid_q;
      weight_valid_q     <= part_valid_q;
      total_valid_q      <= weight_valid_q;
      difference_valid_q <= total_valid_q;
      noise_valid_q      <= difference_valid_q;
    end
  end

  // The last block's square is not in the symbol pipeline's sums yet
  always_ff @(posedge clk) begin
    product_carrier_q      <= block_carrier_q;
    product_i_q            <= square_parts(block_i_q);
    product_q_q            <= square_parts(block_q_q);
    product_squares_low_q  <= block_squares_low_q;
    product_squares_high_q <= block_squares_high_q;
    product_power_q        <= block_power_q;
  end

  always_ff @(posedge clk) begin
    part_carrier_q      <= product_carrier_q;
    part_i_q            <= square_weights(product_i_q);
    part_q_q            <= square_weights(product_q_q);
    part_squares_low_q  <= product_squares_low_q;
    part_squares_high_q <= product_squares_high_q;
    part_power_q        <= product_power_q;
  end

  // Both weights take their share of the earlier blocks' sums
  always_ff @(posedge clk) begin
    weight_carrier_q <= part_carrier_q;
    weight_high_q <= part_i_q.high + part_q_q.high + part_squares_high_q;
    weight_low_q <= LowerW'(part_i_q.low) + LowerW'(part_q_q.low) + LowerW'(part_squares_low_q);
    weight_power_q <= part_power_q;
  end

  always_ff @(posedge clk) begin
    total_carrier_q <= weight_carrier_q;
    total_squares_q <= {
      weight_high_q + SquareHighW'(weight_low_q[LowerW-1:SquareSplitW]),
      weight_low_q[SquareSplitW-1:0]
    };
    total_power_q <= weight_power_q;
  end

  // S - 2 Q2 and 16 Q2 - S, each reaching the log as zero when not positive.
  // The zero is chosen a stage after the differences, because the sign comes
  // last out of their carry chains.
  always_ff @(posedge clk) begin
    difference_carrier_q <= total_carrier_q;
    signal_q             <= DifferenceW'(total_squares_q) - DifferenceW'({total_power_q, 1'b0});
    noise_q              <= DifferenceW'({total_power_q, 4'b0}) - DifferenceW'(total_squares_q);
  end

  always_ff @(posedge clk) begin
    noise_carrier_q <= difference_carrier_q;
    noise_signal_q  <= signal_q[DifferenceW-1] ? '0 : SquareSumW'(signal_q);
    noise_power_q   <= noise_q[DifferenceW-1] ? '0 : SquareSumW'(noise_q);
  end

  logic                      log_valid;
  logic        [  Db16W-1:0] signal_db;
  logic        [  Db16W-1:0] noise_db;
  logic                      signal_db_zero;
  logic                      noise_db_zero;
  logic        [LogTagW-1:0] log_tag;
  logic        [LogTagW-1:0] noise_tag;
  logic                      noise_log_valid;
  logic signed [    Db16W:0] db_difference;
  logic signed [  Db16W-1:0] esn0_next;
  logic signed [  Db16W-1:0] esn0_q          [Carriers];

  oc_demod_log2db #(
      .InW (SquareSumW),
      .TagW(LogTagW)
  ) u_signal_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (noise_valid_q),
      .in_value (noise_signal_q),
      .in_tag   (noise_carrier_q),
      .out_valid(log_valid),
      .out_db   (signal_db),
      .out_zero (signal_db_zero),
      .out_tag  (log_tag)
  );

  oc_demod_log2db #(
      .InW (SquareSumW),
      .TagW(LogTagW)
  ) u_noise_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (noise_valid_q),
      .in_value (noise_power_q),
      .in_tag   (noise_carrier_q),
      .out_valid(noise_log_valid),
      .out_db   (noise_db),
      .out_zero (noise_db_zero),
      .out_tag  (noise_tag)
  );

  assign db_difference = $signed({1'b0, signal_db}) - $signed({1'b0, noise_db});

  // No signal reads -2048 and no noise 2047, no signal taking precedence
  always_comb begin
    if (signal_db_zero) begin
      esn0_next = -12'sd2048;
    end else if (noise_db_zero) begin
      esn0_next = 12'sd2047;
    end else if (db_difference > 13'sd2047) begin
      esn0_next = 12'sd2047;
    end else if (db_difference < -13'sd2048) begin
      esn0_next = -12'sd2048;
    end else begin
      esn0_next = Db16W'(db_difference);
    end
  end

  always_ff @(posedge clk) begin
    if (log_valid) begin
      esn0_q[log_tag] <= esn0_next;
    end
  end

  assign esn0_valid   = log_valid;
  assign esn0_carrier = log_tag;
  assign esn0_value   = esn0_q[esn0_read_carrier];

endmodule
