# ============================================================================
# pnr_signoff.tcl : routed design slack at both corners
# ============================================================================
# Environment: MVP_WC_LIBS, MVP_BC_LIBS, MVP_RESULTS, MVP_LOGS.

# Same suppression as the platform applies in the flow
suppress_message STA 1212

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(MVP_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_db  $::env(MVP_RESULTS)/6_final.odb
read_sdc $::env(MVP_RESULTS)/6_final.sdc

# Without -corner the parasitics annotate the first corner only
foreach corner {WC BC} {
  read_spef -corner $corner $::env(MVP_RESULTS)/6_final.spef
}
set_propagated_clock [all_clocks]

set failed 0
foreach corner {WC BC} {
  set setup [sta::worst_slack -max -corner $corner]
  set hold  [sta::worst_slack -min -corner $corner]
  puts [format "pnr-result: %s setup slack %.1f ps, hold slack %.1f ps" $corner $setup $hold]
  if {$setup < 0 || $hold < 0} {
    set failed 1
  }
}

# Router violations, from the detailed-route metrics
set metrics [open $::env(MVP_LOGS)/5_2_route.json]
set text    [read $metrics]
close $metrics
if {![regexp {"detailedroute__route__drc_errors":\s*([0-9]+)} $text -> drc_errors]} {
  puts "pnr-fail: no DRC count in $::env(MVP_LOGS)/5_2_route.json"
  exit 1
}
puts "pnr-result: $drc_errors router DRC violations"
if {$drc_errors > 0} {
  set failed 1
}

if {$failed} {
  puts "pnr-fail"
  exit 1
}
puts "pnr-pass"
