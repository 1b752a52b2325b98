.. ============================================================================
.. design.rst : block design and unit partition
.. ============================================================================

###########################
Murnavo-PCU Design Datasheet
###########################

.. sectnum::

Murnavo-PCU is the power control unit of a compute tile of up to 16 cores on
one shared rail. It runs from one clock at 575 MHz on the always-on island
and has one asynchronous active-low reset. Every port is synchronous to the
clock, because the core wrappers do all clock-domain crossing. The ports and
registers are specified in the interface datasheet (``interface.rst``).

Paths
=====

The block has three paths that run at very different rates.

* The droop path runs every cycle and turns each core's 63-bit sensor code
  into a stretch request and a throttle level in exactly three cycles.
* The interval path runs once per interval of 575 cycles (one microsecond).
  It collects activity snapshots, estimates dynamic power, adds leakage,
  derives package current, updates the window averages and the energy
  counter, and applies the peak-current throttle.
* The control path runs once per control period of a programmable number of
  intervals. It runs the three PI loops, allocates the package budget and
  hands per-core ratio targets to the DVFS sequencer.

Everything outside the droop path holds its registers between bursts of
work, which keeps the block cheap to run.

Units
=====

The block is split into twelve units and four shared modules. The table
below lists them with their state in this release.

==================== ====================== ============== ==================
Unit                 Module                 Rate           State
==================== ====================== ============== ==================
Register file        ``mvp_regfile``        APB access     Built
Sensor front end     ``mvp_sensor_fe``      every cycle    Built
Droop detector       ``mvp_droop_det``      every cycle    Built
Throttle arbiter     ``mvp_throttle_arb``   every cycle    Built
DVFS sequencer       ``mvp_dvfs_seq``       event          Built
Function evaluator   ``mvp_func_eval``      on request     Built, not yet
                                                           connected
Telemetry input      ``mvp_telemetry_in``   interval       Not yet built
Power estimator      ``mvp_power_est``      interval       Not yet built
Leakage and current  ``mvp_leak_current``   interval       Not yet built
Window monitor       ``mvp_window_mon``     interval       Not yet built
Capping controller   ``mvp_cap_ctrl``       control period Not yet built
Budget allocator     ``mvp_budget_alloc``   control period Not yet built
==================== ====================== ============== ==================

The shared modules are the package ``mvp_pkg`` with every type and constant
that crosses a unit boundary, ``mvp_timebase`` with the interval and
control-period strobes, ``mvp_clock_gate`` around the integrated clock-gate
cell, and the assertion macros in ``mvp_assert.svh``. Configuration reaches
each unit as a packed struct from the register file, and status returns the
same way. No unit reaches into another.

Droop Path
==========

The droop path has three register stages per core.

#. Stage one takes the sensor code straight from the port, because the
   sensor's capture flops drive it. It corrects bubbles with a three-input
   majority and selects four bits of the corrected code, the trip and release
   positions of both levels, and registers them.
#. Stage two updates each level's trip state and release timer.
#. Stage three, in the throttle arbiter, merges the droop request with the
   current, thermal and cap sources and registers ``stretch_o`` and
   ``throttle_o``.

The bit positions are computed from the level, calibration offset and
hysteresis registers off the path and held in their own registers, so stage
one is only a majority gate and a 63-to-1 select. For a clean thermometer
code, selecting bit k is the same as comparing the calibrated code with the
level. The ones count, the calibration add and the windowed minimum form a
pipelined side path for software that never holds the raw 63 bits.

DVFS Sequencer
==============

The sequencer keeps each core's acknowledged and requested ratio and the
rail's acknowledged and requested code. It applies three rules whenever a
handshake is idle: a decrease is requested at once, the rail is raised to
cover the targets and lowered only when every ratio is legal at the lower
code, and an increase is requested only once the acknowledged rail makes it
legal. A ratio is legal at a code when its table code plus the guard band is
at or below that code. Going up, voltage therefore rises and is acknowledged
before frequency. Going down, frequency falls first.

Every handshake is four-phase and never withdrawn except by reset. After
reset the sequencer completes two handshakes on every clock generator and
then two on the regulator, and trusts only the second acknowledge of each,
because the first may belong to a request made before the reset.

A new V/F table is adopted only at a control-period boundary with no
handshake outstanding. The rail is first raised under the old table to
cover both tables at every core's ratio, and a core whose ratio cannot be
covered under the voltage cap is lowered first.

Register File
=============

The register file is an APB4 slave with a registered read multiplexer,
so reads take one wait state and writes none. Three groups are shadowed:
the V/F table with its guard band, voltage cap and minimum ratio, the event
weights, and the limit group. A group is committed by software and adopted
at the next control-period boundary, and its shadow is frozen while the
commit is pending. The V/F group is adopted through the sequencer.

Function Evaluator
==================

The evaluator computes 2^x and 1/x with 16 fraction bits by table lookup and
linear interpolation with secant slopes. The intercept, the partial products
of the slope and the rounding constant are merged in one carry-save tree
before one carry-propagate add. Its widths and measured accuracy are given in
``func_eval.rst``.

Low Power
=========

Every register group has an explicit enable, and counters count only when
they count. In steady state with no trips, only the droop path's stage
registers, the output registers and the timebase counters load every cycle.
The clock-gate wrapper ``mvp_clock_gate`` exists for groups of eight bits or
more. This release uses register enables throughout and instantiates no
clock gate yet.

Timing
======

The reference flow is ASAP7 at 575 MHz (1,739 ps). The droop path's first
stage leaves about 40% of the period for the sensor's input delay. The
evaluator has three stages for lookup, carry-save tree and carry-propagate
add with rounding. The sequencer's rail target, a maximum over 16 table
lookups, is pipelined over registered stages.
