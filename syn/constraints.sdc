# =============================================================================
# constraints.sdc : 400 MHz clock and port timing
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# Times are in picoseconds, the unit of the ASAP7 standard cell libraries.
set clock_period 2500
set port_share   0.2
set port_delay   [expr {$clock_period * $port_share}]

create_clock -name clk -period $clock_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set_input_delay  $port_delay -clock clk [all_inputs -no_clocks]
set_output_delay $port_delay -clock clk [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# Treat rst_n as an ideal network, because its buffer tree is only built after
# placement and its unbuffered fan-out would swamp the data paths until then.
# The reset gate in front of each data pin is still timed from the port.
set_ideal_network [get_ports rst_n]
