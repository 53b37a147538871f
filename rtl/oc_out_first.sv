// =============================================================================
// oc_out_first.sv : lowest set bit of a 64-bit vector
// =============================================================================

module oc_out_first (
    input  logic [63:0] bits,
    output logic        found,
    output logic [ 5:0] index
);

  localparam int unsigned GroupW = 8;
  localparam int unsigned Groups = 8;

  function automatic logic [2:0] first_of_eight(logic [GroupW-1:0] value);
    logic [2:0] position;
    position = '0;
    for (int bit_index = GroupW - 1; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) begin
        position = 3'(bit_index);
      end
    end
    return position;
  endfunction

  // ---------------------------------------------------------------------------
  // Group then bit
  // ---------------------------------------------------------------------------
  logic [Groups-1:0] group_any;
  logic [       2:0] group;
  logic [GroupW-1:0] group_bits;

  always_comb begin
    for (int group_index = 0; group_index < Groups; group_index++) begin
      group_any[group_index] = |bits[group_index*GroupW+:GroupW];
    end
  end

  assign group      = first_of_eight(group_any);
  assign group_bits = bits[group*GroupW+:GroupW];
  assign found      = |group_any;
  assign index      = {group, first_of_eight(group_bits)};

endmodule
