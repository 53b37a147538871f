# =============================================================================
# layout_align.tcl : port clock follows the clock tree
# =============================================================================

# The virtual clock of the port delays takes the arrival of the clock at the
# registers as its latency, at every later step as well.
align_virtual_clocks -follow
