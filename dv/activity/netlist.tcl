# ============================================================================
# netlist.tcl : generic netlist with counting flop models
# ============================================================================
# Environment: MVP_ROOT, ACTIVITY_NETLIST (output Verilog).

yosys -import

proc note {msg} {
  puts $msg
  log "$msg\n"
}

proc fail {msg} {
  note "activity-fail: $msg"
  error $msg
}

proc selected {pattern} {
  return [tee -q -s result.string select -list {*}$pattern]
}

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------
read_slang -D SYNTHESIS --top mvp_pcu -G NUM_CORES=16 \
  -G CURRENT_LIMIT_EN=1 -G RESIDENCY_EN=1 -f $::env(MVP_ROOT)/rtl/mvp_pcu.f
hierarchy -check -top mvp_pcu
yosys proc
flatten

# ----------------------------------------------------------------------------
# Generic flow up to technology mapping
# ----------------------------------------------------------------------------
opt_expr
opt_clean
opt -nodffe -nosdff
memory -nomap
memory_map
opt
opt_dff
opt_clean

# ----------------------------------------------------------------------------
# Flop cells
# ----------------------------------------------------------------------------
# Each flop cell is named after the register it drives, so the simulation
# can report by register. Every flop type must have a counting model, and the
# only latches allowed are the clock-gate latches.
set flop_types {$dff $dffe $adff $adffe $sdff $sdffe $sdffce}
set other_state [selected {t:$ff t:$aldff t:$aldffe t:$dffsr t:$dffsre t:$sr t:$adlatch
                           t:$dlatchsr t:$_* t:$mem* %u %u %u %u %u %u %u %u %u}]
if {[llength $other_state] > 0} {
  fail "state cells without a counting model: [lrange $other_state 0 9]"
}
yosys rename -wire {t:$*dff*} {t:$dlatch}
foreach latch [selected {t:$dlatch}] {
  if {![string match {*.en_latched*} $latch]} {
    fail "latch outside a clock gate: $latch"
  }
}

# The simulation checks its own totals against this line.
set flops 0
set bits  0
foreach line [split [tee -q -s result.string stat -width {t:$*dff*}] "\n"] {
  if {[regexp {^\s+(\d+)\s+\$[a-z]+_(\d+)$} $line -> count width]} {
    incr flops $count
    incr bits [expr {$count * $width}]
  }
}
if {$flops == 0 || $flops != [llength [selected {t:$*dff*}]]} {
  fail "flop count from stat ($flops) does not match the flop cells"
}
note "activity-netlist: $flops flop cells, $bits flop bits, [llength [selected {t:$dlatch}]] clock-gate latches"

foreach type $flop_types {
  chtype -map $type mvp_activity_[string range $type 1 end] t:$type
}
if {[llength [selected {t:$*dff*}]] > 0} {
  fail "flop cells left unmapped"
}

write_verilog -noattr $::env(ACTIVITY_NETLIST)
