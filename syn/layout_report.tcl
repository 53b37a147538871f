# =============================================================================
# layout_report.tcl : routed figures of one layout run
# =============================================================================

# Runs after the final report, with the extracted parasitics loaded. Every
# figure is written as one line of key and values to 6_signoff.rpt, which the
# pass check reads.
set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]

proc pin_name {pin} {
  if {$pin eq "" || $pin eq "NULL"} {
    return none
  }
  return [get_full_name $pin]
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "signal_nets $signal_nets"
puts $signoff "unrouted_nets $unrouted"

# -----------------------------------------------------------------------------
# Timing by corner
# -----------------------------------------------------------------------------
# Worst path of each check at each corner, the number of failing endpoints
# (counted up to 10,000) and the ten worst of them: slack in ps, start point
# and end point
proc path_line {prefix path} {
  return [format "%s %.1f %s %s" $prefix [get_property $path slack] \
      [pin_name [get_property $path startpoint]] \
      [pin_name [get_property $path endpoint]]]
}

set_propagated_clock [all_clocks]
foreach corner [sta::corners] {
  set corner_name [$corner name]
  foreach {check delay} {setup max hold min} {
    set worst [find_timing_paths -path_delay $delay -corner $corner_name \
        -group_path_count 1 -sort_by_slack]
    if {[llength $worst] == 0} {
      puts $signoff "$check $corner_name none none none"
      continue
    }
    puts $signoff [path_line "$check $corner_name" [lindex $worst 0]]
    set failing [find_timing_paths -path_delay $delay -corner $corner_name \
        -group_path_count 10000 -endpoint_path_count 1 -slack_max 0 \
        -sort_by_slack]
    puts $signoff "violations $check $corner_name [llength $failing]"
    foreach path [lrange $failing 0 9] {
      puts $signoff [path_line "path $check $corner_name" $path]
    }
  }
}

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
# Fill, taps and end caps are left out of the count. The area is in um2 and
# includes the macros.
set micron [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master getType] eq "BLOCK"} {
    incr macros
  } elseif {[$master isCore] && ![$master isFiller] \
      && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] \
      / ($micron * $micron)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($micron * $micron)}]
puts $signoff "cells $cells"
puts $signoff "macros $macros"
puts $signoff [format "area %.1f" $area]
puts $signoff [format "core_area %.1f" $core_area]

close $signoff
