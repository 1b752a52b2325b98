# ============================================================================
# pnr_signoff.tcl : routed unit checked at both corners
# ============================================================================
# Environment: MVP_UNIT, MVP_WC_LIBS, MVP_BC_LIBS, MVP_RESULTS, MVP_LOGS.
# Prints one pnr-result line and then pnr-pass or pnr-fail for the unit.

set unit $::env(MVP_UNIT)

proc fail {text} {
  puts "pnr-fail: $::unit $text"
  exit 1
}

proc need_file {path} {
  if {![file readable $path]} {
    fail "missing $path"
  }
  return $path
}

# One metric of a flow stage, read from its JSON log
proc metric {stage key} {
  set handle [open [need_file $::env(MVP_LOGS)/$stage.json]]
  set text [read $handle]
  close $handle
  if {![regexp "\"$key\":\\s*(\[-0-9.eE+\]+)" $text -> value]} {
    fail "no $key in $::env(MVP_LOGS)/$stage.json"
  }
  return $value
}

# ----------------------------------------------------------------------------
# Routed design at both corners
# ----------------------------------------------------------------------------
# Same suppression as the platform applies in the flow
suppress_message STA 1212

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(MVP_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_db  [need_file $::env(MVP_RESULTS)/6_final.odb]
read_sdc [need_file $::env(MVP_RESULTS)/6_final.sdc]

# Without -corner the parasitics annotate the first corner only
foreach corner {WC BC} {
  read_spef -corner $corner [need_file $::env(MVP_RESULTS)/6_final.spef]
}
set_propagated_clock [get_clocks clk]

# ----------------------------------------------------------------------------
# Port constraints
# ----------------------------------------------------------------------------
# Every port but the clock must carry an input or output delay
sta::redirect_string_begin
check_setup -verbose -no_input_delay -no_output_delay
set unconstrained [string trim [sta::redirect_string_end]]
if {$unconstrained ne ""} {
  puts "pnr-info: $unit $unconstrained"
  fail "ports without a delay"
}

# ----------------------------------------------------------------------------
# Unrouted nets
# ----------------------------------------------------------------------------
# A signal net with two or more terminals must carry routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "pnr-info: $unit unrouted net [$net getName]"
    }
  }
}

# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
# Cells without the well taps, which the floorplan adds by area
set cells [expr {[metric 6_report finish__design__instance__count__stdcell]
                 - [metric 6_report finish__design__instance__count__class:tap_cell]}]
set utilization [metric 6_report finish__design__instance__utilization]
set drc_errors  [metric 5_2_route detailedroute__route__drc_errors]

foreach corner {WC BC} {
  set setup($corner) [sta::worst_slack -max -corner $corner]
  set hold($corner)  [sta::worst_slack -min -corner $corner]
}
puts [format "pnr-result: %-17s %6d cells  util %4.1f%%  WC setup %7.1f hold %6.1f  BC setup %7.1f hold %6.1f  DRC %d  unrouted %d" \
  $unit $cells [expr {100.0 * $utilization}] \
  $setup(WC) $hold(WC) $setup(BC) $hold(BC) $drc_errors $unrouted]

set failed {}
foreach corner {WC BC} {
  if {$setup($corner) < 0} {
    lappend failed "$corner setup"
  }
  if {$hold($corner) < 0} {
    lappend failed "$corner hold"
  }
}
if {$drc_errors > 0} {
  lappend failed "DRC"
}
if {$unrouted > 0} {
  lappend failed "unrouted nets"
}
if {[llength $failed] > 0} {
  fail [join $failed {, }]
}
puts "pnr-pass: $unit"
