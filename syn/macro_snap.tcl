# =============================================================================
# macro_snap.tcl : register-file offsets against the routing tracks
# =============================================================================

# Every fakeregfile pin is a 0.024 um square on M4, 0.024 um from the macro's
# own M4 supply rails. Where an M5 track crosses a pin or runs just outside it,
# the router drops vias there whose M4 enclosure or line end comes within the
# spacing and end-of-line keep-out of the rails. The placed register files are
# therefore moved by less than 0.15 um, towards their pins, so that the nearest
# M5 track outside each pin runs 0.016 um past its outer edge, and in y so that
# the pins are on M4 tracks. The offsets hold for the platform's tracks.

# -----------------------------------------------------------------------------
# Offsets
# -----------------------------------------------------------------------------
# Left edge of the pins modulo the common repeat of the M3 and M5 tracks, in
# database units of 1 nm
set snap_period 144
array set snap_offset {R0 28 MX 28 MY 116 R180 116}

# Pin centres in y go on the M4 tracks
set snap_layer_y M4

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
# Shift in [0, period) that brings value to target
proc snap_shift {value target period} {
  return [expr {($target - $value) % $period}]
}

proc snap_signal_pin {inst} {
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] eq "SIGNAL"} {
      return [$iterm getBBox]
    }
  }
  return ""
}

# -----------------------------------------------------------------------------
# Move
# -----------------------------------------------------------------------------
set block   [ord::get_db_block]
set dbu     [$block getDbUnitsPerMicron]
set tech    [[ord::get_db] getTech]
set grid_y  [$block findTrackGrid [$tech findLayer $snap_layer_y]]
set track_y [lindex [$grid_y getGridY] 0]
set pitch_y [expr {[lindex [$grid_y getGridY] 1] - $track_y}]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || ![string match fakeregfile* [$master getName]]} {
    continue
  }
  set orient [$inst getOrient]
  set box [snap_signal_pin $inst]
  if {![info exists snap_offset($orient)] || $box eq ""} {
    puts "macro_snap: [$inst getName] is left in place, orientation $orient"
    continue
  }

  set pin_y [expr {([$box yMin] + [$box yMax]) / 2}]
  set shift_x [snap_shift [$box xMin] $snap_offset($orient) $snap_period]
  set shift_y [snap_shift $pin_y [expr {$track_y % $pitch_y}] $pitch_y]

  # Pins on the left edge move left, into their channel, and the others right
  if {($orient eq "R0" || $orient eq "MX") && $shift_x > 0} {
    set shift_x [expr {$shift_x - $snap_period}]
  }
  if {$shift_y > $pitch_y / 2} {
    set shift_y [expr {$shift_y - $pitch_y}]
  }

  set bbox [$inst getBBox]
  set x [expr {double([$bbox xMin] + $shift_x) / $dbu}]
  set y [expr {double([$bbox yMin] + $shift_y) / $dbu}]
  puts "macro_snap: [$inst getName] $orient moved by $shift_x $shift_y nm"

  # The macro placer leaves its macros locked
  $inst setPlacementStatus PLACED
  place_macro -macro_name [$inst getName] -location [list $x $y] \
    -orientation $orient -exact
}
