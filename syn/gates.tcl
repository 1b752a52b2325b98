# ============================================================================
# gates.tcl : generic gate count per unit
# ============================================================================
# Environment: MVP_ROOT. Counts cells of the Yosys generic library after
# synth -noabc with the hierarchy kept, at NUM_CORES = 16 and both options on.
# Prints one "gates:" line per unit and the total, and stops with an error
# when the hierarchy summary is missing.

yosys -import

proc note {msg} {
  puts $msg
  log "$msg\n"
}

read_slang -D SYNTHESIS --keep-hierarchy --top mvp_pcu -G NUM_CORES=16 \
  -G CURRENT_LIMIT_EN=1 -G RESIDENCY_EN=1 -f $::env(MVP_ROOT)/rtl/mvp_pcu.f
hierarchy -check -top mvp_pcu
synth -top mvp_pcu -noabc

# ----------------------------------------------------------------------------
# Hierarchical counts
# ----------------------------------------------------------------------------
# With the hierarchy kept every instance is its own module, named
# type$path, and the design hierarchy section lists each with its own cells.
# An instance belongs to the unit named by the first u_ scope of its path
# below the top (u_sensor_fe is mvp_sensor_fe), so a unit whose wrapper has
# no cells of its own, and is then left out of the list, still collects its
# submodules.
set report [tee -q -s result.string stat]
set section [string first "=== design hierarchy ===" $report]
if {$section < 0} {
  error "gates: no design hierarchy in the stat report"
}

set total  -1
set blocks 0
set counts [dict create]
set paths  [dict create]
foreach line [split [string range $report $section end] "\n"] {
  if {[string match "*Count including submodules*" $line] && [incr blocks] > 1} {
    break
  }
  if {![regexp {^\s+(\d+)\s+(mvp_\S+)$} $line -> count name]} {
    continue
  }
  if {$name eq "mvp_pcu"} {
    set total $count
    continue
  }
  set path [lindex [split $name "\$"] 1]
  set scopes [lrange [split $path "."] 1 end]
  set unit ""
  set prefix "mvp_pcu"
  foreach scope $scopes {
    append prefix "." $scope
    if {[string match "u_*" $scope]} {
      set unit "mvp_[string range $scope 2 end]"
      break
    }
  }
  if {$unit eq ""} {
    error "gates: no unit scope in $name"
  }
  dict incr counts $unit $count
  dict set paths $unit $prefix 1
}
if {$total < 0 || [dict size $counts] == 0} {
  error "gates: no unit counts found"
}

set glue $total
note [format "gates: %-20s %9s %9s %9s" unit instances each total]
foreach unit [lsort [dict keys $counts]] {
  set instances [dict size [dict get $paths $unit]]
  set sum [dict get $counts $unit]
  set glue [expr {$glue - $sum}]
  note [format "gates: %-20s %9d %9d %9d" $unit $instances [expr {$sum / $instances}] $sum]
}
note [format "gates: %-20s %9s %9s %9d" "mvp_pcu (own)" 1 - $glue]
note [format "gates: %-20s %9s %9s %9d" "mvp_pcu (total)" - - $total]
