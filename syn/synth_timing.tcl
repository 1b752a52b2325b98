# ============================================================================
# synth_timing.tcl : slow-corner timing of the synthesized netlist
# ============================================================================
# Environment: MVP_LIBS, MVP_NETLIST, MVP_SDC, MVP_REPORT.

foreach lib $::env(MVP_LIBS) {
  read_liberty $lib
}
read_verilog $::env(MVP_NETLIST)
link_design mvp_pcu
read_sdc $::env(MVP_SDC)

# The reset net is unbuffered until placement, so its recovery and removal
# paths are timed in the layout run only.
set_false_path -from [get_ports rst_ni]

check_setup -verbose
report_checks -path_delay max -group_path_count 10 -digits 1 \
  -fields {slew cap fanout} > $::env(MVP_REPORT)
report_tns -digits 1

# Every endpoint within 10% of the period, one line each
set period [get_property [get_clocks clk] period]
set near_report [file rootname $::env(MVP_REPORT)]_near.rpt
report_checks -path_delay max -slack_max [expr {0.1 * $period}] \
  -group_path_count 100000 -format summary > $near_report

# Standard cells only, below every kept module
set cells 0
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} {
    incr cells
  }
}
set slack [sta::worst_slack -max]
puts [format "synth-result: %d cells, worst setup slack %.1f ps at %.0f ps" \
  $cells $slack $period]
puts "synth-info: endpoints within 10% of the period in $near_report"
if {$slack < 0} {
  puts "synth-fail: negative setup slack, paths in $::env(MVP_REPORT)"
  exit 1
}
puts "synth-pass"
