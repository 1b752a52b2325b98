# ============================================================================
# port_cone.tcl : register file outputs driven from registers only
# ============================================================================
# Environment: MVP_ROOT, CONE_PARAMS (-GNAME=VALUE list), CONE_RTL (optional
# folder of the sources, rtl/ by default).

yosys -import

set rtl [expr {[info exists ::env(CONE_RTL)] ? $::env(CONE_RTL) : "$::env(MVP_ROOT)/rtl"}]

read_slang -D SYNTHESIS --top mvp_regfile {*}$::env(CONE_PARAMS) -I $rtl \
  $rtl/mvp_pkg.sv $rtl/mvp_regfile_pkg.sv $rtl/mvp_clock_gate.sv $rtl/mvp_gated_reg.sv \
  $rtl/mvp_regfile_core.sv $rtl/mvp_regfile_groups.sv $rtl/mvp_regfile_config.sv \
  $rtl/mvp_regfile_status.sv $rtl/mvp_regfile.sv
hierarchy -check -top mvp_regfile
yosys proc
flatten
opt_clean

proc note {msg} {
  puts $msg
  log "$msg\n"
}

proc selected {pattern} {
  return [tee -q -s result.string select -list {*}$pattern]
}

# ----------------------------------------------------------------------------
# Input ports in the combinational cone of each output
# ----------------------------------------------------------------------------
set registers {t:$*dff*}
set failed 0
foreach port [selected {o:*}] {
  set name    [lindex [split $port /] end]
  set inputs  [selected [list o:$name %cie* i:* %i]]
  set drivers [selected [list o:$name %cie* %ci1 {*}$registers %i]]
  if {[llength $inputs] > 0} {
    note "port-cone: $name reached from [join $inputs { }]"
    set failed 1
  } elseif {[llength $drivers] == 0} {
    # Outputs of a feature left out of the build are tied to constants
    if {[llength [selected [list o:$name %ci*]]] == 1} {
      note "port-cone: $name ok, tied off"
    } else {
      note "port-cone: $name has no register in its cone"
      set failed 1
    }
  } else {
    note "port-cone: $name ok, [llength $drivers] registers"
  }
}

if {$failed} {
  error "port-cone: input to output paths found"
}
note "port-cone: pass"
