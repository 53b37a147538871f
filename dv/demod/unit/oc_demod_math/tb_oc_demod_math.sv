// =============================================================================
// tb_oc_demod_math.sv : CORDIC and log testbench
// =============================================================================

module tb_oc_demod_math;

  localparam int unsigned WideW = 36;
  localparam int unsigned LogW = 40;
  localparam int unsigned Samples = 20000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  `include "oc_demod_ref_dsp.svh"

  typedef struct {
    longint angle;
    longint magnitude;
    longint shift;
  } polar_t;

  function automatic polar_t reference_cordic(longint x, longint y, bit normalize);
    int          angle;
    int unsigned magnitude;
    int unsigned shift;
    polar_t      result;
    oc_demod_ref_dsp::cordic(x, y, normalize, angle, magnitude, shift);
    result.angle     = angle;
    result.magnitude = magnitude;
    result.shift     = shift;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  logic                    in_valid;
  logic signed [     15:0] narrow_x;
  logic signed [     15:0] narrow_y;
  logic signed [WideW-1:0] wide_x;
  logic signed [WideW-1:0] wide_y;
  logic        [ LogW-1:0] log_value;
  logic        [     15:0] in_tag;

  logic                    narrow_valid;
  logic signed [     15:0] narrow_angle;
  logic        [     18:0] narrow_magnitude;
  logic        [      5:0] narrow_shift;
  logic        [     15:0] narrow_tag;
  logic                    wide_valid;
  logic signed [     15:0] wide_angle;
  logic        [     18:0] wide_magnitude;
  logic        [      5:0] wide_shift;
  logic        [     15:0] wide_tag;
  logic                    log_valid;
  logic        [     11:0] log_db;
  logic                    log_zero;
  logic        [     15:0] log_tag;

  oc_demod_cordic #(
      .InW (16),
      .TagW(16)
  ) u_narrow (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_x         (narrow_x),
      .in_y         (narrow_y),
      .in_tag       (in_tag),
      .out_valid    (narrow_valid),
      .out_angle    (narrow_angle),
      .out_magnitude(narrow_magnitude),
      .out_shift    (narrow_shift),
      .out_tag      (narrow_tag)
  );

  oc_demod_cordic #(
      .InW      (WideW),
      .Normalize(1'b1),
      .TagW     (16)
  ) u_wide (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_x         (wide_x),
      .in_y         (wide_y),
      .in_tag       (in_tag),
      .out_valid    (wide_valid),
      .out_angle    (wide_angle),
      .out_magnitude(wide_magnitude),
      .out_shift    (wide_shift),
      .out_tag      (wide_tag)
  );

  oc_demod_log2db #(
      .InW (LogW),
      .TagW(16)
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_value (log_value),
      .in_tag   (in_tag),
      .out_valid(log_valid),
      .out_db   (log_db),
      .out_zero (log_zero),
      .out_tag  (log_tag)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  polar_t      narrow_expected[$];
  polar_t      wide_expected  [$];
  int          db_expected    [$];
  int unsigned tag_expected   [$];
  int unsigned errors = 0;
  int unsigned checked = 0;

  function automatic longint random_signed(int unsigned width);
    longint value;
    int unsigned length;
    length = $urandom_range(width, 1);
    value  = longint'({$urandom, $urandom}) & ((64'd1 << length) - 1);
    value  = value - (64'd1 << (length - 1));
    return value;
  endfunction

  task automatic drive(longint x, longint y, longint unsigned value);
    narrow_x  <= 16'(x);
    narrow_y  <= 16'(y);
    wide_x    <= WideW'(x);
    wide_y    <= WideW'(y);
    log_value <= LogW'(value);
    in_tag    <= 16'(tag_expected.size());
    in_valid  <= 1'b1;
    narrow_expected.push_back(reference_cordic(
                              longint'($signed(16'(x))), longint'($signed(16'(y))), 1'b0));
    wide_expected.push_back(reference_cordic(x, y, 1'b1));
    db_expected.push_back(value == 0 ? -1 : oc_demod_ref_dsp::log2db(value));
    tag_expected.push_back(tag_expected.size());
    @(posedge clk);
    in_valid <= 1'b0;
  endtask

  initial begin
    longint unsigned value;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Corners
    drive(0, 0, 0);
    drive(-32768, -32768, 1);
    drive(-32768, 0, 2);
    drive(32767, -32768, 63);
    drive(-(64'sd1 << 35), (64'sd1 << 35) - 1, (64'd1 << 40) - 1);
    drive(-1, 0, 64'd1 << 39);
    drive(0, -1, 127);

    for (int unsigned sample = 0; sample < Samples; sample ++) begin
      value = {$urandom, $urandom} >> $urandom_range(63, 24);
      drive(random_signed(WideW), random_signed(WideW), value);
      if ($urandom_range(3, 0) == 0) begin
        repeat ($urandom_range(3, 1)) @(posedge clk);
      end
    end
    repeat (40) @(posedge clk);

    if (narrow_expected.size() != 0 || wide_expected.size() != 0 || db_expected.size() != 0) begin
      $error("outputs missing: %0d %0d %0d", narrow_expected.size(), wide_expected.size(),
             db_expected.size());
      errors++;
    end
    if (errors == 0) begin
      $display("%0d results checked", checked);
      $display("tb_oc_demod_math: PASS");
    end else begin
      $display("tb_oc_demod_math: FAIL, %0d errors", errors);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int unsigned narrow_count = 0;
  int unsigned wide_count = 0;
  int unsigned log_count = 0;

  always @(posedge clk) begin
    polar_t expected;
    int     expected_db;
    if (narrow_valid) begin
      expected = narrow_expected.pop_front();
      if (narrow_angle != expected.angle || narrow_magnitude != expected.magnitude ||
          narrow_shift != 0 || narrow_tag != 16'(narrow_count)) begin
        $error("narrow %0d: got %0d %0d %0d, expected %0d %0d", narrow_count, narrow_angle,
               narrow_magnitude, narrow_shift, expected.angle, expected.magnitude);
        errors++;
      end
      narrow_count++;
      checked++;
    end
    if (wide_valid) begin
      expected = wide_expected.pop_front();
      if (wide_angle != expected.angle || wide_magnitude != expected.magnitude ||
          wide_shift != expected.shift || wide_tag != 16'(wide_count)) begin
        $error("wide %0d: got %0d %0d %0d, expected %0d %0d %0d", wide_count, wide_angle,
               wide_magnitude, wide_shift, expected.angle, expected.magnitude, expected.shift);
        errors++;
      end
      wide_count++;
      checked++;
    end
    if (log_valid) begin
      expected_db = db_expected.pop_front();
      if ((expected_db < 0) != log_zero || (expected_db >= 0 && log_db != expected_db) ||
          log_tag != 16'(log_count)) begin
        $error("log %0d: got %0d zero %0b, expected %0d", log_count, log_db, log_zero, expected_db);
        errors++;
      end
      log_count++;
      checked++;
    end
  end

endmodule
