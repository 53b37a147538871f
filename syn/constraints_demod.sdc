# =============================================================================
# constraints_demod.sdc : demodulator clock and port timing
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# Times are in picoseconds, the unit of the ASAP7 standard cell libraries.
set clock_period 2500
set port_share   0.2
set port_min     50

create_clock -name clk -period $clock_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The demodulator is synthesized whole, so its ports face logic outside the
# block, which may take up to a fifth of the cycle on each side.
set input_max  [expr {$clock_period * $port_share}]
set output_max [expr {$clock_period * $port_share}]

# The earliest input changes one clock-to-output delay and a short wire after
# the edge, about 50 ps at the fast corner. Outputs must hold for as long, so
# that both sides of a port between two units meet the same figure.
set input_min  $port_min
set output_min [expr {-$port_min}]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# Treat rst_n as an ideal network, because its buffer tree is only built after
# placement and its unbuffered fan-out would swamp the data paths until then.
# The reset gate in front of each data pin is still timed from the port.
set_ideal_network [get_ports rst_n]
