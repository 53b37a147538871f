# =============================================================================
# synth.tcl : gatesyn script for the top and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------
# Pairs of key and value. The keys lib, lef, keep, define, param and reset may
# repeat, and Liberty files are read in the order given. The key stages names a
# folder for the inner stages that guide the equivalence checker.
set options [dict create lib {} lef {} keep {} define {} param {} reset {} \
    threads 1 stages {}]
foreach {key value} $argv {
  switch -- $key {
    top - list - sdc - out - threads - stages {
      dict set options $key $value
    }
    lib - lef - keep - define - param - reset {
      dict lappend options $key {*}$value
    }
    default {
      error "unknown key $key"
    }
  }
}
foreach key {top list sdc out} {
  if {![dict exists $options $key]} {
    error "missing key $key"
  }
}

set top     [dict get $options top]
set out     [dict get $options out]
set reports [file join $out reports]
file mkdir $reports

proc read_file_list {path} {
  set files {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {(#|//).*$} $line {} line
    foreach word $line {
      lappend files $word
    }
  }
  close $channel
  return $files
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# Bar the cells that the platform bars in layout. The weakest inverters were
# otherwise left driving large fan-outs, which only layout would repair.
set_thread_count [dict get $options threads]
foreach library [dict get $options lib] {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
if {[llength [dict get $options lef]] > 0} {
  read_lef [dict get $options lef]
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set_design_rules -same_polarity
if {[llength [dict get $options reset]] > 0} {
  set_reset_inputs [dict get $options reset]
}
if {[llength [dict get $options keep]] > 0} {
  set_keep_hierarchy [dict get $options keep]
}

set read_options [list -top $top]
foreach define [dict get $options define] {
  lappend read_options -define $define
}
foreach param [dict get $options param] {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options [read_file_list [dict get $options list]]
read_sdc [dict get $options sdc]

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
if {[dict get $options stages] ne ""} {
  synthesize -stages [dict get $options stages]
} else {
  synthesize
}
write_netlist [file join $out $top.v]

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_results                  > [file join $reports results.rpt]
report_cell_usage               > [file join $reports cells.rpt]
report_estimate -path_count 4   > [file join $reports estimate.rpt]
report_checks -path_count 5     > [file join $reports paths.rpt]
report_checks -path_count 100 -format end > [file join $reports endpoints.rpt]
# Endpoints within 150 ps of the clock, before buffering
report_checks -path_count 100000 -slack_max 150 -format end \
                                > [file join $reports near.rpt]
report_check_types              > [file join $reports design_rules.rpt]
report_memories                 > [file join $reports memories.rpt]

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

proc field_of {fields key} {
  if {[dict exists $fields $key]} {
    return [dict get $fields $key]
  }
  return 0
}

proc unit_of {pin} {
  if {[regexp {^(u_[A-Za-z0-9_]+)/} $pin -> instance]} {
    return $instance
  }
  if {[string first / $pin] < 0} {
    return port
  }
  return top
}

# Totals
set results [read_text [file join $reports results.rpt]]
foreach name {cells registers area} {
  set total($name) 0
  regexp -line "^$name (\\S+)" $results -> total($name)
}
set ideal_slack none
regexp -line {^worst slack (\S+)} $results -> ideal_slack

# Per module: cells, registers, macros by type and area
set module ""
set usage [dict create]
foreach line [split [read_text [file join $reports cells.rpt]] "\n"] {
  if {[regexp {^=== (.+) ===$} $line -> module]} {
    if {$module ne "design hierarchy" && ![dict exists $usage $module]} {
      dict set usage $module {}
    }
    continue
  }
  if {$module eq "" || $module eq "design hierarchy"} {
    continue
  }
  if {[regexp {^\s*(\d+)\s+([0-9.]+)\s+cells$} $line -> count area]} {
    dict set usage $module cells $count
    dict set usage $module area $area
  } elseif {[regexp {^\s*(\d+)\s+([0-9.]+)\s+(\S+)$} $line -> count area cell]} {
    if {[regexp {^(fakeram|fakeregfile)} $cell]} {
      dict set usage $module macro $cell $count
      dict set usage $module macro_area \
          [expr {[field_of [dict get $usage $module] macro_area] + $area}]
    } elseif {[regexp {^(DFF|DHL|DLL)} $cell]} {
      dict set usage $module registers \
          [expr {[field_of [dict get $usage $module] registers] + $count}]
    }
  }
}

# Latest paths by the estimate of the layout
set paths {}
foreach line [split [read_text [file join $reports estimate.rpt]] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+): .* slack (\S+)$} $line -> from to slack]} {
    lappend paths [list $slack $from $to]
  }
}
set paths [lsort -real -index 0 $paths]
set worst_slack none
if {[llength $paths] > 0} {
  set worst_slack [lindex $paths 0 0]
}

set macros [dict create]
dict for {module fields} $usage {
  if {[dict exists $fields macro]} {
    dict for {cell count} [dict get $fields macro] {
      dict incr macros $cell $count
    }
  }
}

set lines {}
lappend lines [format "%-34s %s" "Top" $top]
lappend lines [format "%-34s %s" "Cells (macros included)" $total(cells)]
lappend lines [format "%-34s %s" "Registers" $total(registers)]
dict for {cell count} $macros {
  lappend lines [format "%-34s %s" "Macros $cell" $count]
}
lappend lines [format "%-34s %.1f um2" "Area (macros included)" $total(area)]
lappend lines [format "%-34s %s ps" "Worst slack, layout estimate" $worst_slack]
lappend lines [format "%-34s %s ps" "Worst slack, before buffering" $ideal_slack]
lappend lines ""
lappend lines [format "%-10s %9s %9s %7s %12s %12s" \
    Unit "Std cells" Registers Macros "Cell um2" "Macro um2"]
set modules [concat [dict get $options keep] [list $top]]
foreach module [dict keys $usage] {
  if {$module ni $modules} {
    lappend modules $module
  }
}
foreach module $modules {
  if {![dict exists $usage $module]} {
    continue
  }
  set fields [dict get $usage $module]
  set macro_count 0
  if {[dict exists $fields macro]} {
    foreach count [dict values [dict get $fields macro]] {
      incr macro_count $count
    }
  }
  set macro_area [field_of $fields macro_area]
  lappend lines [format "%-10s %9d %9d %7d %12.1f %12.1f" $module \
      [expr {[field_of $fields cells] - $macro_count}] \
      [field_of $fields registers] $macro_count \
      [expr {[field_of $fields area] - $macro_area}] $macro_area]
}
lappend lines ""
lappend lines [format "%9s  %-10s %-10s %s" "Slack ps" "From unit" "To unit" "Path"]
foreach path [lrange $paths 0 15] {
  lassign $path slack from to
  lappend lines [format "%9.1f  %-10s %-10s %s -> %s" $slack \
      [unit_of $from] [unit_of $to] $from $to]
}

set channel [open [file join $out summary.txt] w]
puts $channel [join $lines "\n"]
close $channel
