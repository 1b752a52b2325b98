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
# The design hierarchy section gives the top's count including submodules,
# then every instance below it with its own cells only. An instance of the
# top carries a one-space gap between count and name, deeper ones a wider
# gap, and they follow the unit that holds them, so each is added to the
# unit above it.
set report [tee -q -s result.string stat]
set section [string first "=== design hierarchy ===" $report]
if {$section < 0} {
  error "gates: no design hierarchy in the stat report"
}

set total  -1
set units  [dict create]
set counts [dict create]
set blocks 0
foreach line [split [string range $report $section end] "\n"] {
  if {[string match "*Count including submodules*" $line] && [incr blocks] > 1} {
    break
  }
  if {[regexp {^\s+(\d+)( +)(mvp_\S+)$} $line -> count gap name]} {
    if {$name eq "mvp_pcu"} {
      set total $count
    } elseif {[string length $gap] == 1} {
      set unit [lindex [split $name "\$"] 0]
      dict incr units $unit
      dict incr counts $unit $count
    } elseif {[info exists unit]} {
      dict incr counts $unit $count
    } else {
      error "gates: $name comes before any unit"
    }
  }
}
if {$total < 0 || [dict size $units] == 0} {
  error "gates: no unit counts found"
}

set glue $total
note [format "gates: %-20s %9s %9s %9s" unit instances each total]
foreach unit [lsort [dict keys $units]] {
  set instances [dict get $units $unit]
  set sum [dict get $counts $unit]
  set glue [expr {$glue - $sum}]
  note [format "gates: %-20s %9d %9d %9d" $unit $instances [expr {$sum / $instances}] $sum]
}
note [format "gates: %-20s %9s %9s %9d" "mvp_pcu (own)" 1 - $glue]
note [format "gates: %-20s %9s %9s %9d" "mvp_pcu (total)" - - $total]
