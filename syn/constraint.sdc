# ============================================================================
# constraint.sdc : clock and port timing at 575 MHz
# ============================================================================

current_design mvp_pcu

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# ASAP7 times are in picoseconds
set clk_period 1739
set clk_port   [get_ports clk_i]
create_clock -name clk -period $clk_period $clk_port

# Ports are timed against a virtual clock that carries the insertion delay of
# the tile's clock tree, because the sending and receiving flops outside hang
# off that tree just as this block's own flops do. Without it every input
# misses hold by the block's own insertion delay once the tree is built. The
# 200 ps is the low end of this block's own insertion delay, which is about
# 190 to 230 ps at the fast corner and 280 to 330 ps at the slow corner in the
# four-core layout. Only source latency survives on a virtual clock after
# clock tree synthesis.
set tree_latency 200
create_clock -name clk_io -period $clk_period
set_clock_latency -source $tree_latency [get_clocks clk_io]

# Until the tree is built the block's own flops get the same estimate, which
# the propagated latency replaces afterwards.
set_clock_latency $tree_latency [get_clocks clk]

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------
set droop_inputs [get_ports droop_code_i*]
set data_inputs  [all_inputs -no_clocks]
set data_inputs  [delete_from_list $data_inputs $droop_inputs]
set reset_input  [get_ports rst_ni]
set data_inputs  [delete_from_list $data_inputs $reset_input]

# ----------------------------------------------------------------------------
# Input delays
# ----------------------------------------------------------------------------
# The delay-line sensor and its wiring use 40% of the period, which leaves the
# majority gate and the 63-to-1 select of the first stage the rest.
set_input_delay -max [expr {0.40 * $clk_period}] -clock clk_io $droop_inputs

# APB, temperature, snapshot and acknowledge inputs come from flops in the
# interconnect and the core wrappers, with routing to this block.
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk_io $data_inputs

# The reset is deasserted by a synchronizer outside the block.
set_input_delay -max [expr {0.20 * $clk_period}] -clock clk_io $reset_input

# The earliest arrival on any input is a sending flop's clock-to-output at the
# fast corner, with no credit for wiring.
set_input_delay -min 20 -clock clk_io [all_inputs -no_clocks]

# ----------------------------------------------------------------------------
# Output delays
# ----------------------------------------------------------------------------
# Every output is captured by a flop in the interconnect, the clock
# generator, the regulator interface or a core wrapper after its routing.
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk_io [all_outputs]

# The receiving flops need 20 ps of hold at the fast corner.
set_output_delay -min -20 -clock clk_io [all_outputs]

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
# The reset is left undriven, because its tree is buffered during placement.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [delete_from_list [all_inputs -no_clocks] $reset_input]
set_load 4.0 [all_outputs]
