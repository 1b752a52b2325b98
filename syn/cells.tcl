# ============================================================================
# cells.tcl : hierarchical netlist to JSON for cells per unit
# ============================================================================
# Environment: MVP_LIBS, MVP_NETLIST.

yosys -import

foreach lib $::env(MVP_LIBS) {
  read_liberty -lib $lib
}
read_verilog $::env(MVP_NETLIST)
hierarchy -check -top mvp_pcu
write_json cells.json
