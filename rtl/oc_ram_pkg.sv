// =============================================================================
// oc_ram_pkg.sv : platform macro catalogue and tiling cost
// =============================================================================

package oc_ram_pkg;

  // ---------------------------------------------------------------------------
  // Catalogue
  // ---------------------------------------------------------------------------
  typedef enum logic {
    SinglePort,
    TwoPort
  } ram_port_e;

  localparam int unsigned NumSinglePortMacros = 4;
  localparam int unsigned NumTwoPortMacros = 2;

  // Each macro counts as its bits plus 8 kbit of periphery, so that a few
  // large macros win over many small ones of equal capacity.
  localparam int unsigned MacroOverhead = 8192;

  function automatic int unsigned macro_count(ram_port_e port);
    return (port == TwoPort) ? NumTwoPortMacros : NumSinglePortMacros;
  endfunction

  function automatic int unsigned macro_depth(ram_port_e port, int unsigned index);
    if (port == TwoPort) begin
      case (index)
        0:       return 128;
        default: return 64;
      endcase
    end
    case (index)
      0:       return 2048;
      1:       return 256;
      2:       return 256;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned macro_width(ram_port_e port, int unsigned index);
    if (port == TwoPort) begin
      return 64;
    end
    case (index)
      0:       return 39;
      1:       return 256;
      2:       return 32;
      default: return 64;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Cost and choice
  // ---------------------------------------------------------------------------
  function automatic int unsigned macro_cost(ram_port_e port, int unsigned index,
                                             int unsigned depth, int unsigned width);
    int unsigned banks;
    int unsigned slices;
    banks  = (depth + macro_depth(port, index) - 1) / macro_depth(port, index);
    slices = (width + macro_width(port, index) - 1) / macro_width(port, index);
    return banks * slices * (macro_depth(port, index) * macro_width(port, index) + MacroOverhead);
  endfunction

  function automatic int unsigned cheapest_macro(ram_port_e port, int unsigned depth,
                                                 int unsigned width);
    int unsigned best;
    best = 0;
    for (int unsigned index = 1; index < macro_count(port); index++) begin
      if (macro_cost(port, index, depth, width) < macro_cost(port, best, depth, width)) begin
        best = index;
      end
    end
    return best;
  endfunction

endpackage
