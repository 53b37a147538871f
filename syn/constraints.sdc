# =============================================================================
# constraints.sdc : 400 MHz clock and unit port budgets
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# Times are in picoseconds, the unit of the ASAP7 standard cell libraries.
set clock_period 2500

create_clock -name clk -period $clock_period [get_ports clk]

# -----------------------------------------------------------------------------
# Budgets
# -----------------------------------------------------------------------------
# Each unit is laid out alone, so its port delays stand in for its neighbours.
# Every net between two units has a deadline after the clock edge. The driving
# unit must have the net valid by then, and the receiving unit sees it one
# top-level wire later. The wire figure also covers the skew between the
# clock pins of two units.
set top_wire    100

# A net driven from a register of its unit
set plain_ready 1200

# A net that feeds a path straight through the next unit is driven early,
# so that the path through and the wire after it still fit in the period.
set chain_ready 800
set in_to_out   800
set through_ready [expr {$chain_ready + $top_wire + $in_to_out}]

# Nets that enter a path through a unit, and the outputs of those paths. Each
# name is an output of one unit and an input of another, or a port of the top.
set chain_nets   {burst.rsp burst.rsp_valid plan.abort plan.hold
                  termcmd.req_valid scan.req_valid rst_n}
set through_nets {burst.req burst.req_valid events.unplaced scan.req_ready
                  plan.term_drained termcmd.req_ready s_ingest_tready
                  s_axil_awready s_axil_wready s_axil_arready
                  m_plan_tvalid m_list_tvalid}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max [expr {$plain_ready + $top_wire}] -clock clk $data_inputs
set_output_delay -max [expr {$clock_period - $plain_ready}] -clock clk [all_outputs]

foreach {nets ready} [list $chain_nets $chain_ready $through_nets $through_ready] {
  foreach net $nets {
    set inputs  [get_ports -quiet $net -filter "direction == input"]
    set outputs [get_ports -quiet $net -filter "direction == output"]
    if {[llength $inputs] > 0} {
      set_input_delay -max [expr {$ready + $top_wire}] -clock clk $inputs
    }
    if {[llength $outputs] > 0} {
      set_output_delay -max [expr {$clock_period - $ready}] -clock clk $outputs
    }
  }
}

# Every output must hold until 200 ps after the clock edge at its unit's clock
# pin, and every input may change that early, so both sides of a net meet the
# same figure. A unit with a shallow clock tree pads its outputs to meet it. A
# smaller figure makes the units with the deepest trees (oc_place and
# oc_alloc, 500 to 600 ps at the slow corner) pad their inputs with hold
# buffers, which take the setup time of the input paths.
set port_min 200

set_input_delay  -min $port_min -clock clk $data_inputs
set_output_delay -min [expr {-$port_min}] -clock clk [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# Treat rst_n as an ideal network, because its buffer tree is only built after
# placement and its unbuffered fan-out would swamp the data paths until then.
# The reset gate in front of each data pin is still timed from the port.
set_ideal_network [get_ports rst_n]
