# ============================================================================
# die_rule.tcl : die size and placement density of a unit, one rule for all
# ============================================================================
# Sourced by the flow before floorplan and before each global placement
# (PRE_FLOORPLAN_TCL, PRE_GLOBAL_PLACE_SKIP_IO_TCL and PRE_GLOBAL_PLACE_TCL in
# config.mk). A unit's die is sized for its cells at MVP_UTILIZATION, unless
# its ports need a longer edge. The pin placer puts one pin in every second
# track of M4 and M5 along the edge, and the rule gives each port bit
# MVP_PIN_SLOTS such places, so the core side is at least
# MVP_PIN_SLOTS * 2 * pitch / 4 per port bit. A die sized for its pins has
# room to spare, and its cells are spread toward the pins at a density of
# their share of the core plus MVP_DENSITY_ADD, never above MVP_PLACE_DENSITY.

proc mvp_cell_area { block } {
  set area 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr { $area + double([$master getWidth]) * [$master getHeight] }]
  }
  return $area
}

set mvp_block [ord::get_db_block]
set mvp_dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set mvp_area [expr { [mvp_cell_area $mvp_block] / ($mvp_dbu * $mvp_dbu) }]

if { [llength [$mvp_block getRows]] == 0 } {
  # Before floorplan, with no rows yet: the utilization that gives the ports
  # their edge
  set pitch 0.0
  foreach name {M4 M5} {
    set layer [[ord::get_db_tech] findLayer $name]
    set pitch [expr { max($pitch, double([$layer getPitch]) / $mvp_dbu) }]
  }
  set pins [llength [$mvp_block getBTerms]]
  set side [expr { $::env(MVP_PIN_SLOTS) * 2.0 * $pitch * $pins / 4.0 }]
  set util [expr { min(double($::env(MVP_UTILIZATION)),
                       100.0 * $mvp_area / ($side * $side)) }]
  set ::env(CORE_UTILIZATION) [format %.2f $util]
  puts "mvp-die: $pins ports, cells $mvp_area um^2, pin side $side um,\
        utilization $::env(CORE_UTILIZATION)%"
} else {
  # Before global placement: the density of a die sized for its pins
  set core [$mvp_block getCoreArea]
  set core_area [expr { double([$core dx]) * [$core dy] / ($mvp_dbu * $mvp_dbu) }]
  set share [expr { $mvp_area / $core_area }]
  set ::env(PLACE_DENSITY) [format %.2f [expr { min($::env(MVP_PLACE_DENSITY),
                                              $share + $::env(MVP_DENSITY_ADD)) }]]
  puts "mvp-die: cells fill [format %.3f $share] of the core,\
        placement density $::env(PLACE_DENSITY)"
}
