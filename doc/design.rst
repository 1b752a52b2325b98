.. ============================================================================
.. design.rst : block design and unit partition
.. ============================================================================

############################
Murnavo-PCU Design Datasheet
############################

.. sectnum::

Murnavo-PCU is the power control unit of a compute tile of up to 16 cores on
one shared rail. It runs from one clock at 575 MHz on the always-on island
and has one asynchronous active-low reset. Every port is synchronous to the
clock, because the core wrappers do all clock-domain crossing. The ports and
registers are specified in the interface datasheet.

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
below lists them with their submodules.

==================== ====================== ============== =====================
Unit                 Module                 Rate           Submodules
==================== ====================== ============== =====================
Register file        ``mvp_regfile``        APB access     ``mvp_regfile_core``,
                                                           ``mvp_regfile_groups``,
                                                           ``mvp_regfile_config``,
                                                           ``mvp_regfile_status``,
                                                           ``mvp_gated_reg``
Sensor front end     ``mvp_sensor_fe``      every cycle
Droop detector       ``mvp_droop_det``      every cycle
Throttle arbiter     ``mvp_throttle_arb``   every cycle
Telemetry input      ``mvp_telemetry_in``   interval       ``mvp_snap_engine``,
                                                           ``mvp_thermal``
Power estimator      ``mvp_power_est``      interval
Function evaluator   ``mvp_func_eval``      on request     table package
Leakage and current  ``mvp_leak_current``   interval       ``mvp_leak_eval``,
                                                           ``mvp_leak_package``
Window monitor       ``mvp_window_mon``     interval       ``mvp_held_set``
Capping controller   ``mvp_cap_ctrl``       control period
Budget allocator     ``mvp_budget_alloc``   control period ``mvp_alloc_seq``,
                                                           ``mvp_alloc_table``,
                                                           ``mvp_alloc_cores``,
                                                           ``mvp_alloc_cost``,
                                                           ``mvp_alloc_share``,
                                                           ``mvp_alloc_leak``,
                                                           ``mvp_alloc_current``,
                                                           ``mvp_alloc_volt``,
                                                           ``mvp_alloc_htable``
DVFS sequencer       ``mvp_dvfs_seq``       event          ``mvp_dvfs_table``,
                                                           ``mvp_dvfs_targets``,
                                                           ``mvp_dvfs_ratio``,
                                                           ``mvp_dvfs_rail``,
                                                           ``mvp_dvfs_boot``,
                                                           ``mvp_dvfs_vreg``,
                                                           ``mvp_dvfs_codes``,
                                                           ``mvp_timeout_tick``,
                                                           ``mvp_dvfs_lemmas``
==================== ====================== ============== =====================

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

Interval Path
=============

The telemetry input keeps, per core, only what must be seen every cycle: a
two-bit snapshot state, a five-bit frame count, the ready flop and one bit
that marks a first beat presented but not yet taken. The state and ready
flops load every cycle, and the frame count loads only with a taken beat.
The drain pointer, the one stall counter (only the core under the pointer
can stall), the deadline and the beat multiplexer are shared. The stall
counter runs whenever the pointer rests on a queued snapshot that shows no
beat, including one whose first beat was withdrawn before the drain came. The
first-beat timeout and the stall limit are copied from TELEM_CFG in cycle 0
into one clock-gated register and held there for the interval. Drained beats
go to the estimator at one per cycle with no backpressure. The thermal file
filters each core's code when its strobe comes, and a two-level tree of
four-way compares forms the maximum.

The power estimator has one 16x12 multiplier built as two 16x6 halves in the
first stage and their sum in the second, followed by an exact 33-bit
accumulate. Without per-core rails the rail factor and the per-core factors
take the multiplier in cycles 0 to 20, the 384 weighted counts follow as they
are drained, and after the drain each core's activity sum is normalized to
its top 16 bits and scaled in one slot per core. The last dynamic power is
out 22 cycles after the drain ends, by cycle 542 at the latest.

With per-core rails each core's factor needs three dependent slots (V
squared, QS and F), which run as three passes over the cores. A pass reads
and rewrites the core's factor register, widened to 16 bits, which holds the
core code from cycle 0, then V squared over 16, then QS and finally F, so no
other storage is needed. The passes take every cycle from cycle 1 in which no
beat enters the multiplier. Below three cores a slot also waits while its
core's previous pass is still in the multiplier. Beats take at most 24N
slots, so the factors are final by cycle 27N + 3 (435 at 16 cores) in any
interval, and by cycle 3N + 3 (51) when the first beats come at cycle 64, as
in the worst-case schedule. The power slots wait for the last factor, which
can delay them only when the drain ends early, so the last dynamic power is
still out by cycle 542.

Leakage and current share one 21x17 signed multiplier in three stages: the
two half products, a carry-save reduction of the halves and the addend, and
the carry add. Without per-core rails it forms one rail term and then one
temperature term per core, which adds the rail term's sum in the carry-save
stage, so the first temperature term issues two cycles after the rail term.
2 to the fraction of each exponent comes from the evaluator, and the L0
product of every core follows, so all leakages are written by cycle 49. When
the estimator is done the unit adds the package power and multiplies it by
1/V, requested from the evaluator in cycle 1. The product is scaled by 200 in
two stages. The first reduces the three shifted copies to a carry-save pair
and adds only its low 16 bits, which the shift by 16 drops except for their
carry, and the second adds the upper bits. The shift by e and saturation take
a third stage, so the package results are final nine cycles after the
estimator's last result, or two cycles after it without the current. With
``CURRENT_LIMIT_EN = 0`` the current's evaluator request, the 1/V register,
its scaling stages and the package current are left out by generate.

With per-core rails every core has three terms, issued two cycles apart: the
rail term at its own code, the temperature term that adds it, and the
temperature-factor term without it. Each term makes one evaluator request
from its carry-add stage. The rail term asks for 1/x of the core code and
the other two for 2 to the fraction of their exponents. The 2^f results
return in order and take the next multiplier slot at top priority, to be
scaled by L0 into the core's leakage or temperature-factor register, and each
1/x result is kept in a 17-bit register per core. A result slot can push a
term back by one cycle, so the last temperature factor is written by cycle
8N + 14 (142 at 16 cores). The rail voltage W takes one
slot in cycle 1 as ``(v x 671,089) >> 12``, which equals 4096 v / 25 rounded
down for every code.

A core's current slot issues when its dynamic power has arrived and its
early work is done. The estimator delivers the dynamic powers in core order,
so one counter names the next core, and the core next in line takes its
power straight from the estimator's output register. A core whose power
arrives before its slot, which happens only when the drain ends before the
leakage work, parks the power in its own current register until then. The
slot adds the core's leakage, saturates, and multiplies by its 1/x, with
P x 2^16 as the addend when 1/x is exactly one. The product passes through the
same scaling stages by 200 as the package current of the shared rail, with
the core's own shift. The currents are summed exactly in a 24-bit register
as they come out, and one last slot multiplies the saturated sum by W. When
the last dynamic power comes in cycle 542, the last core current is written
by cycle 550 and the package current and power are final by cycle 555, three
cycles before the window monitor reads them. The longest new path is the
current slot's operand, a 16-way select, a 21-bit add and the saturation
ahead of the operand register. These registers add about 1,200 flop bits at
16 cores, every group of eight bits or more behind a clock gate, and the
option leaves the shared-rail package sums and the single 1/V register out.

The evaluator accepts one request per cycle, and the leakage unit's requests
win. With per-core rails the leakage unit makes three per core and interval
(48 at 16 cores, 8.3% of the interval's cycles), never two in a row, in
cycles 6 to 8N + 8. Without them it makes N + 1 (17 at 16 cores, 3.0%). The
allocator is served in every cycle the leakage unit leaves free.

The unit is written as three modules. ``mvp_leak_current`` holds the cycle-0
samples, the shared multiplier with its issue order, the leakage scaling and
the per-core leakage and temperature-factor registers. ``mvp_leak_eval``
holds the evaluator request register, the queue of up to four requests that
await a response and the register that keeps each result of 2 to the
fraction for its slot. ``mvp_leak_package`` holds the scaling stages by 200,
the shared-rail package sums, power and current, and, with per-core rails,
the 1/x and current registers per core, the package current sum and the
package power.

The window monitor updates both averages in cycles 558 to 560 and the energy
counter in cycles 559 and 560, as a low add with its carry followed by the
high add, and writes both halves of the energy in cycle 560. The held set is
one clock-gated copy of the per-core and package results, loaded in each
control-period boundary cycle, with each core's current and temperature
factor and the sequencer's rail floor beside them. Its rail code comes from
the leakage unit, which samples the acknowledged code in cycle 0.

Control Path
============

The allocator runs in the cycle after the held set is copied. It issues costs
through ``mvp_alloc_cost``, a pipeline with one multiply per stage that forms
the estimator's dynamic power for a given code and ratio, and shares through
``mvp_alloc_share``, which multiplies by the reciprocal of the weight sum.
``mvp_alloc_leak`` scales the held leakage to a trial code. Per-core state and
the fits sit in ``mvp_alloc_cores``, and the cores are taken in turn.
``mvp_alloc_seq`` is the phase sequencer, and holds the phase, the slot with
its registered compares and the bounds of the rail-code search.
``mvp_alloc_table`` holds the two-level table count and the code lookups,
together with the counts and codes of the run that they load.
``mvp_budget_alloc`` keeps the budget arithmetic, the evaluator request
register and the published results. A trial of the rail-code search takes
two costs per core, at the core's cap and at the lowest ratio that needs the
trial code, rather than a full ratio search. It answers yes when the
allocation fits and some core's clamped request reaches that lowest ratio
while the core is capped, the ratio is at or below the core's base, or the
cost there is within the core's target. These are the trial rules of the
interface datasheet. The first two are flags carried in the share tag, so no
cost is compared for them. With the shared rail cost rises with ratio, and
the rules then ask whether any core's uncapped ratio needs the code. A run at
16 cores publishes within 1,268 cycles of the budget, which fits a control
period of three intervals or more.

The allocator works only in the first part of each control period, so its
operators are shared over time rather than copied. The count of ratios legal
at a trial code is found by a two-level search, which relies on the table
being non-decreasing. The last entry of each group of eight ratios is
compared first, then the seven other entries of the group that holds the
first miss, and the guard band is taken off the code once at the load. The
same group port reads the codes of the minimum ratio and of the highest
floor. One normalizer serves both weight sums, and one subtractor forms the
budget less the base cost, the floor cost or the granted sum, whichever the
phase needs. Each per-core field has one read port at issue and one a cycle
ahead of a result, and what a result needs of its core (the fit ratio with
its tests against the cap and the base, the freed weight, the rho test)
travels in the pipeline tag. The fit takes a candidate at or below the core's
base ratio whatever its cost, so it never ends below the base, even with
per-core rails, where a lower ratio can cost more. The fit of the final check
leaves the base test out. With per-core rails a capped core can cost less at
its cap than at its base, so the freed budget is clamped at the top of the
power range as it accumulates, which keeps it and every target within their
21 bits. The check reads the cost of the next core it steps
down, and forms the excess left, a cycle ahead of each step. The phase is also
held one-hot, and the slot compares that the phases act on (slot 0, the last
core, the end of a round) are registered beside the slot. Both are decoded
from the next phase and slot, so the enables and selects of the per-core
registers start at a flop. The per-core targets and costs, the cost issue
registers and the configuration copy each sit behind their own clock gate.
The voltage factor of a code is formed on the cost multiplier in the setup
cycles before the first cost, the pool times the reciprocal is formed once per
split pass, and the leakage product is formed a byte of the exponent at a time
on one multiplier.
Every result stays exact against the model, and ``make test-alloc`` checks
every run against the cycles of the interface datasheet's Allocation timing,
at 2, 4 and 16 cores.

The allocator holds one evaluator request at a time in one register. The
leakage unit never requests the evaluator in two consecutive cycles, so a
request waits there for at most two cycles and a request left by an abandoned
run is accepted by cycle start + 2. A run posts nothing before the weight
reciprocal in cycle start + NUM_CORES + 5, so that request is posted without
a check of the register. The cap pass before the reciprocal of the freed
weight posts nothing for at least NUM_CORES + 1 cycles, the weight reciprocal
returns by cycle start + NUM_CORES + 10, which is still in the minimum
context, and a turn of the final check's fit lasts five cycles while a cost
takes four. The sequencer still holds for a busy evaluator before the freed
reciprocal, for the weight reciprocal before the first split and for the cost
pipeline at the end of the last fit turn, although none of these waits can be
taken. Without them the 16-core netlist of ``make synth`` in release 1.0
came out with a worst setup slack of -98.2 ps on the allocator's freed-budget update, against
+83.1 ps with them, because synthesis restructured the logic around them.
``mvp_alloc_seq`` asserts each of the four facts, and ``make formal-alloc``
proves them at two cores with the leakage unit's spacing as the assumption.

With ``CORE_RAIL_EN`` the allocator keeps its sequence, per-core state, share
pipeline and final check, and works in current. Three submodules take the
place of the cost and leakage pipelines. ``mvp_alloc_current`` costs one core
at one ratio per cycle in six stages with one multiply per stage: the operands
(the core code of the ratio from the table, H of the ratio and the normalized
activity sum and temperature factor), then the code times the ratio beside the
leakage product, then the scaled factor, then the activity product, then the
dynamic current, then the saturated sum. The cost leaves from a register, so
the freed-budget update of ``mvp_alloc_cores`` sees no new logic in front of
its compare, and a fit turn lasts nine cycles instead of five.
``mvp_alloc_volt`` turns the budget into the current budget of the code under
test on two 28x8 multipliers, forms the code times the charge against 200
times the budget in two registered steps, which the sequencer waits for before
each test in watts, and divides by 200 two bits a cycle to round MF and the
granted sum up to the power format. ``mvp_alloc_htable`` builds the 64-entry H
table on the evaluator. It posts one request a cycle, the exponent fraction
and then the reciprocal of each entry, forms the next entry's operands while
the present one posts, keeps the scale of each posted entry in a four-deep
queue until its results return, and then writes the entry. The table sits
behind its own clock gate and loads only during a build, which the prep phase
waits for. The search runs over ratios, so the sequencer holds ratio bounds
and looks up the rail code of the ratio under test through the table's group
port, and it takes at most six trials. With per-core rails every post waits
for a free request register instead of resting on the spacing of the leakage
unit's requests, and ``make formal-alloc`` proves the rail structure's own
invariants at two cores (no cost issued during a table build, no request
overwritten before the evaluator takes it, at most four entries in the table's
queue). The generation bit of the request tag still tells a run's responses
from those of the run before, which holds while the leakage unit leaves the
evaluator free once within every control period.

With per-core rails the time to MF depends on whether the run builds the
table and on the leakage unit's requests, so ``mvp_alloc_seq`` counts the
cycles of the run and hands MF over in cycle start + 7N + 166 in every run.
The count is set by the slowest case. A run that builds the table computes
MF in cycle start + N + 165 when the evaluator is free, and each leakage
request costs it one cycle at most. The run up to MF overlaps two intervals
at most, each with 3N leakage requests, so the count holds for a run that
starts in any cycle of an interval, and at the top level, where runs start
in cycle 1 of an interval, it leaves at least 3N cycles to spare. Once MF is
computed the sequence goes on to the floor context, and the divider holds MF
until the count expires, because it is not started again before the budget
arrives. ``a_mf_ready_in_time`` asserts that MF is computed by then, and
``a_mf_divider_held`` that the divider is not restarted in between. The
rail-code search and everything after it are unchanged.

The rail testbench of ``make test-alloc`` checks the exact cycle of MF in
every run and drives the leakage load of the datasheet, three requests per
core and interval. Its case ``mf_leak_edges`` places the requests of two
intervals back to back within the run up to MF. There MF was computed in
cycle start + 7N + 165 at 2, 4 and 16 cores, the cycle before the handover,
so the count has no cycle to spare in the unit. The results of
``make test-alloc`` at seeds 1 and 2 are below, with the figures of
16 cores.

============================================ ============================
Measure, 16 cores with per-core rails        Result
============================================ ============================
MF handed over                               start + 278 in every run
MF computed, at the latest, table build      start + 277
MF computed, at the latest, no table build   start + 73
Longest run, start to target set             1,450 cycles (budget 200
                                             cycles after MF)
Longest run with the 8-cycle capping answer, 1,303 cycles
a table build and 48 leakage requests back
to back in the interval
Latest target set after the budget           budget + 1,034
============================================ ============================

Every run is checked against 1,725 cycles and against the datasheet's
latest cycles, which add up to 1,482 cycles at 16 cores for the 8-cycle
answer. At 2 and 4 cores the longest runs took 806 and 899 cycles, with MF
at start + 180 and start + 194. The evaluator serves at most 145 allocator
requests in a run, 128 of them for a table build.

The allocator with per-core rails was first synthesized on its own at 16
cores by the flow's synthesis step with ``MVP_TOP=mvp_budget_alloc``
(outside the make targets) and timed
at the slow corner like ``make synth``. That flat netlist had 41,459 cells
against about 23,400 for the shared-rail allocator, and a worst setup slack of
+79.1 ps on the step core to the granted sum, a path of the shared-rail
design. The table build's 17x17 product (+84.1 ps) and the current pipeline's
leakage product (+91.2 ps) followed.

For the breakdown the unit was synthesized again with the hierarchy kept, by
the flow's synthesis step with ``MVP_TOP=mvp_budget_alloc MVP_NUM_CORES=16
SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0``, and the mapped cells below
each instance were counted from the netlist as ``syn/cells.py`` counts them.
No logic is optimized across a submodule boundary there, so the total is
above the flat netlist's. The table below gives the cells of each submodule,
clock gates included, with ``mvp_alloc_cores`` counted without the two
pipelines it holds.

========================== ====================================== ======= =======
Submodule                  Contents                               Before  After
========================== ====================================== ======= =======
``mvp_alloc_current``      Current pipeline, 64-entry H and code  11,203  11,159
                           read multiplexers
``mvp_alloc_cores``        Per-core state, read ports, sums and   10,229  10,229
                           final check
``mvp_alloc_htable``       H table (1,024 flops) and its build    9,976   7,578
``mvp_alloc_volt``         Current budget, watts compare and the  5,023   4,137
                           divide by 200
``mvp_alloc_table``        Table counts and code lookups          3,415   3,430
``mvp_alloc_share``        Share pipeline                         2,892   2,892
``mvp_budget_alloc`` own   Request register, sampled inputs and   2,374   2,310
                           results
``mvp_alloc_seq``          Phase sequencer and MF timer           808     814
Total                                                             45,920  42,549
========================== ====================================== ======= =======

The multipliers are listed in the next table. Booth mapping leaves the
partial products of a multiplier in its module, so the netlist does not
separate them. Each was therefore synthesized on its own, with the same
operand widths after Yosys narrows them, by Yosys ``synth -booth`` and ABC
with the slow-corner ASAP7 libraries. The figures are estimates of the same
structure, not counts from the unit's netlist.

================================================ ============= ===================== ======
Multiplier                                       Submodule     Operands              Cells
================================================ ============= ===================== ======
Current budget, two bytes of the reciprocal      volt          28 x 8, two           2,102
Watts compare, code times charge                 volt          8 x 25                1,096
Leakage product and activity product             current       16 x 16, two          2,036
Scaled factor                                    current       16 x 15               940
Code times ratio                                 current       9 x 6                 244
Entry product, 2^x times 1/x                     htable        17 x 17               1,096
Exponent, b times (V(r) - V0)                    htable        16 x 10, signed       650
Pool and weight products                         share         21 x 8, two           1,474
Total, before                                                                        9,638
================================================ ============= ===================== ======

The After column of the first table was measured with the watts compare on
the low byte multiplier of the current budget and each H table entry behind
its own clock gate, which removes the hold multiplexer in front of each of
its 1,024 flops. The watts compare now has its own multiplier again. The
shared multiplier put the charge from the sequencer's context in front of
the current budget's low byte register, a path that no cycle takes but that
static timing times, and in the 4-core layout it missed the clock by
10.4 ps after global routing. Its own multiplier adds 1,132 cells to
``mvp_alloc_volt`` at 4 cores, in the flow's synthesis with the hierarchy
kept. ``a_watts_exact`` checks the watts product against code times charge
of the cycle before in every cycle in which it loads.
``make JOBS=2 test-alloc`` at seeds 1 and 2 printed the same results, run
counts and simulated cycles after each of these changes as before, so the
run lengths above hold. The codes of RATIO_MIN and of the floor, which the
run loads before its search, read the table through a port of their own, so
the search bounds of the sequencer no longer reach them through the group
port. That path was the worst of the unit in every synthesis, and it missed
the clock by 20.2 ps in the 4-core layout after global routing.

The per-core and per-ratio structures left do no parallel work that a run
could take in turn. The current pipeline already costs one core at one
ratio per cycle, and the H and code multiplexers in front of it serve that
one cost. Reading them over two cycles would halve the cost rate. A run at
16 cores issues about 450 costs (16 for MF, 16 for the floors, 48 in each of
up to six trials, about 130 for the final allocation and check), so the
worst run would grow from 1,450 to about 1,900 cycles, beyond the 1,725-cycle
period. This figure is counted from the sequence, not measured. The state of
``mvp_alloc_cores`` (1,405 flops) and the H table hold values that every run
reads. The build's two multipliers (1,746 cells) are used only while the
table is built, when no cost is issued (``a_table_before_costs``), so they
could run on the current pipeline's leakage and factor multipliers, one of
which would have to grow to 17 x 17. That sharing crosses from
``mvp_alloc_htable`` into ``mvp_alloc_cores`` and has not been done. The
current budget's two 28 x 8 multipliers and the share's two 21 x 8 are also
never busy together, and sharing them would save about 1,400 cells, which
has not been done either.

The capping controller evaluates its three loops on one shared multiplier in
turn, takes the minimum, clamps it, and updates the trims four cycles later.
Its results are out eight cycles after the minimum feasible budget arrives.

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

All cores share one copy of the table logic. Because a table is
non-decreasing, a ratio is legal at a code exactly when it is at most the
highest ratio legal there. ``mvp_dvfs_table`` finds that ratio by a six-step
binary search through one lookup port per table: for VMAX, for the
acknowledged rail code, for the rail target below it, and during an adoption
for the lower VMAX under both tables. Every core compares its acknowledged,
requested and target ratios with these results in the cycle of the
decision, and a ratio increase is blocked in the cycle in which the rail is
lowered. The rail target is the code of the highest target, looked up once.
Pipeline valid bits replace the fixed hold of the first release, so a
decision can never rest on a result found for another table or code.

The clock timeouts share one prescaler, ``mvp_timeout_tick``. It turns the
timeout value into a tick of 2^s cycles with 64 to 128 ticks in the timeout,
and runs behind its own clock gate only while a handshake counts. Each core
counts the ticks since its request rose and compares the count at every tick
with the tick limit of the present CLK_TIMEOUT, so a write to DVFS_TIMEOUT
also applies to a request that is already waiting. The count stops at its
limit, which is at most 128 ticks, so eight bits hold it without saturation.
The core regulator timeouts count on a second instance of the same module
with VREG_TIMEOUT. The rail timeout counts cycles and compares them with the
present REG_TIMEOUT in the same way.

The sequencer is split into the modules listed below. ``mvp_dvfs_seq`` holds
the rules of both rail structures and the adoption conditions in one place,
and its submodules hold the state that the rules act on.

===================== ===========================================================
Module                Contents
===================== ===========================================================
``mvp_dvfs_seq``      Stage valid bits, the ratio and rail rules, the adoption
                      conditions, the status outputs
``mvp_dvfs_table``    The shared table search
``mvp_dvfs_targets``  The target stages up to the rail target
``mvp_dvfs_ratio``    Each core's clock handshake with its timeout and boot count
``mvp_dvfs_rail``     The rail handshake with its timeout and boot count, and the
                      rail floor
``mvp_dvfs_boot``     The resynchronization steps, ADOPTING and the adoption pulse
``mvp_dvfs_vreg``     The core regulator handshakes and core code rules, with
                      ``CORE_RAIL_EN = 1`` only
``mvp_dvfs_codes``    The core code lookups, with ``CORE_RAIL_EN = 1`` only
``mvp_timeout_tick``  The tick prescaler, one instance in ``mvp_dvfs_ratio`` and
                      one in ``mvp_dvfs_vreg``
``mvp_dvfs_lemmas``   The proof invariants, with no outputs
``mvp_dvfs_pkg``      The boot state encoding and the widths of the counts
===================== ===========================================================

``mvp_dvfs_lemmas`` is read by the proofs and checked in simulation. Its
logic drives nothing, so synthesis leaves an empty module where the hierarchy
is kept and nothing of it in a flat netlist. It stays outside the
``SYNTHESIS`` guard because Yosys reads the RTL with ``SYNTHESIS`` defined.

The target stages in ``mvp_dvfs_targets`` are the clamped target, the goal
one cycle later, the highest goal over a tree of four-input maxima and the
rail target, which is its code from the table. Each stage is clocked
through ``mvp_clock_gate`` and loads only in the first cycle that shows a
change of something it reads, so it holds exactly what a register loaded in
every cycle would hold and the timing at the ports is that of such a
register. The table below gives the conditions. A one-bit flag marks the
first cycle that shows each change, and the load of one stage, delayed by a
flag, is a load condition of the next.

=============== ================================================================
Stage           Loads in the cycle that shows
=============== ================================================================
Target          The register file strobe, a new allocator target set, RMAX or
                the cap found, ADOPTING changed
Goal            The target loaded
Highest ratio   The goal loaded, ADOPTING changed, an acknowledged ratio
                changed while adopting
Rail target     The highest ratio loaded, RMAX or the cap found, ADOPTING
                changed, and every cycle of the cap search
=============== ================================================================

The register file strobe is high in the first cycle that shows an accepted
write to CTRL or to any core's CORE_REQ, and in the first cycle after reset.
The end of an adoption also changes the active group, which the clamp and the
rail code read. The rail code reads the probe of the cap search, which borrows
the shadow lookup port. The stage valid bits, the boot state and the searches
at the rail codes are not load conditions, because no stage reads them. At 16
cores the four stages hold 206 bits, and the conditions take seven flags. A
proof invariant (``stages_current``) requires every stage that does not load
to hold its next value already.

Every handshake is four-phase and never withdrawn except by reset. After
reset the sequencer completes two handshakes on every interface and trusts
only the second acknowledge of each, because the first may belong to a
request made before the reset. A new V/F table is adopted only at a
control-period boundary with no handshake outstanding, after the rail is
raised under the old table to cover both tables at every core's ratio.

With ``CORE_RAIL_EN = 1`` a third level sits between the rail and the
ratios. ``mvp_dvfs_vreg`` holds each core regulator's handshake, its timeout
and its boot count, the per-core code rules, the rail target and the floor of
the held cores, and ``mvp_dvfs_codes`` finds the core code targets. Per core
there is no table lookup. The code targets are looked up by a two-stage scan
over the cores, through one read port on each table: a priority pick of the
lowest core whose code is not valid, then the lookup and the write. A code is
valid while it was found under the present group for the ratio the core asks
for now, which is a six-bit compare per core, so every core's rules read a
valid code or wait, and a change of the group clears every code. Every rule
is then a compare of eight-bit codes per core in parallel, and a decision in
progress on one core is blocked in the same cycle on the others it could
break (a core code decrease blocks that core's ratio increase, a rail
decrease blocks every core code increase).

The rail target is the largest core code target, and for a core held by a
fault its higher code, plus HEADROOM. A 16-input maximum and the add do not
fit one cycle with the compares behind them, so the maximum and the target are
registered one after the other, each loaded only when it changes. The rail
rules skip the two cycles after either load. A rail decrease acting on a
target two cycles old stays safe, because it is checked again against every
core's present codes, and a late increase is only late. The floor reported to
the allocator is registered the same way, with the code of RATIO_MIN in a
register of its own.

During an adoption the table search finds the cap under the lower VMAX less
the larger HEADROOM, the code lookups take the higher need of the two groups,
and the headroom tests take the larger HEADROOM. A headroom test is formed as
a fit under each group's HEADROOM, and while adopting a code must fit both,
which equals a fit under the larger, so no compare of the two HEADROOMs comes
before it. The switch waits for every core at its worst case, so a handshake
past its timeout no longer holds the adoption off unless its core would be
illegal under the new group. The switch gates every rule of its cycle, so
each of its terms is taken from registers through one compare. A ready core
is within its goal, where its code target is looked up for f, so the switch
reads the lookup's ratio against f rather than the valid bit behind the goal
and key selects, compares both of the core's ratios with the limit and the
goal apart, and takes the rail target's steadiness without the valid bits
that every ready core implies. A frozen
core's goal is limited by a linear scan down from its present ratio through
the same code lookups, one ratio per lookup, because its code cannot follow
the need. This replaces a search per core and takes at most 64 lookups for a
core that is rare and already faulted.

The state added per core is about 50 bits: acknowledged and requested code
(16), pending and timed-out flags, an eight-bit tick count, a two-bit boot
count, the timeout pulse, the looked-up code with its ratio and a valid bit
(15), and the six-bit goal limit of the adoption. The handshake bits load only on an issue, an acknowledge, a tick
while waiting or a boot step, and the looked-up code only on its write, each
group behind its own clock gate. In a flat generic Yosys synthesis of
``mvp_dvfs_seq`` alone (``read_slang``, then ``synth -flatten``, outside the
make targets) the
sequencer comes to 7,174 cells at 4 cores without the option and 13,348 with
it, and to 11,541 and 28,454 cells at 16 cores. The option therefore adds
about 900 cells per core and 2,600 shared, mostly the eight-bit compares of
the rules and of the adoption switch, the two maxima over the cores and the
timeout tick counters. The switch's own compares are about 190 of the cells
per core.

The internal signals that hold the per-core state are listed below for
the proofs and the testbench, and keep their names.

===================================================== =========================================
Signal (in ``mvp_dvfs_seq.g_vreg.u_vreg``)            Meaning
===================================================== =========================================
``ack_code``, ``req_code``                            Acknowledged and requested core code
``pending``, ``timed_out``                            Request up, request past its timeout
``timeout_q``                                         Timeout pulse, ``core_timeout_o``
``frozen``, ``held``                                  Frozen by a fault, held at its higher code
``code_low``, ``code_high``                           v and u of the invariant
``target_code``, ``target_valid``                     Core code target and its valid bit
``adopt_free_o``, ``adopt_ready_o``                   Adoption may start, core ready to switch
                                                      (read only while adopting)
``limit_q``, ``goal``                                  Adoption limit, goal under the limit
``rail_target_q``, ``top_code_q``, ``held_top_q``     Rail target and its first stage
===================================================== =========================================

The lookup state of each code (``code_q``, ``ratio_q`` and ``fresh_q``) is
in ``u_vreg.u_codes``. The signals of ``mvp_dvfs_seq`` that the proofs read
are listed below. Each is a register output of the submodule named, wired
under the same name in ``mvp_dvfs_seq``.

======================================== ===================== ==================================
Signal (in ``mvp_dvfs_seq``)             Driven by             Meaning
======================================== ===================== ==================================
``adopting_q``, ``vf_adopt_q``           ``u_boot``            ADOPTING, adoption pulse
``boot_state_q``                         ``u_boot``            Resynchronization step
``core_ack_q``, ``ratio_q``              ``u_ratio``           Acknowledged and requested ratio
``core_boot_q``                          ``u_ratio``           Boot handshake count per core
``rail_ack_q``, ``rail_code_q``          ``u_rail``            Acknowledged and requested rail
                                                               code
``rail_boot_q``                          ``u_rail``            Rail boot handshake count
``goal_q``, ``top_q``, ``rail_target_q`` ``u_targets``         Target stages
======================================== ===================== ==================================

The proof invariants are in ``u_lemmas``, under the names that the
verification datasheet lists, and those of per-core rails are in
``u_lemmas.g_rail_proof``.

Register File
=============

The register file is an APB4 slave with a registered read multiplexer, so
reads take one wait state and writes none. The request is decoded in the
setup cycle, and ``apb_pready_o`` and ``apb_pslverr_o`` come from registers.
The outcome of an access is decided by the state of its access cycle, so a
commit, lock or adoption between setup and access is seen. Three groups are
shadowed: the V/F table with its guard band, voltage cap and minimum ratio,
the event weights, and the limit group. A group is committed by software and
adopted at the next control-period boundary, and its shadow is frozen while
the commit is pending. The V/F group is adopted through the sequencer.

``mvp_regfile`` holds the APB handshake and decode, the commit and adoption
logic and the V/F table check. The other registers sit in its submodules:
``mvp_regfile_config`` holds the global configuration and the counter clears,
``mvp_regfile_status`` holds STATUS, IRQ_EN, the interrupt, the captured high
half of the energy and the read multiplexer, ``mvp_regfile_groups`` holds the
shadow and active copies of the three groups, and one ``mvp_regfile_core`` per
core holds the registers of that core. The decode, group-set and word-index
types that these modules share are in the package ``mvp_regfile_pkg``.

The clock-gated registers of the register file are instances of
``mvp_gated_reg``, which places one register of a given width and reset value
behind its own ``mvp_clock_gate``. Two registers use ``mvp_clock_gate``
directly. The request register of the setup cycle loads four fields of
different types from the APB inputs, and the gate of THROTTLE_CFG clocks DWELL
and also CURRENT_LEVEL, which is built only with the current limit.

Budget Exchange
===============

This section is the design of the exchange unit ahead of its RTL, which
release 1.1 does not contain. ``mvp_budget_exch`` is present with
``EXCHANGE_EN``. It holds the tile's share of the package total, passes the
token and takes part in resynchronizations, as the interface datasheet
specifies. Toward the control path it presents two values, the exchange cap
and the held budget, and it reads what the capping controller and the
allocator report about the budget in force. The unit works only when a
message arrives, when it drains, when a capping run samples, and, on the
master, at interval starts. The capping controller, the allocator and the
register file each gain a small part, given after the unit.

Structure
---------

A member holds at most one message at a time, from the cycle it is taken
to the cycle it is taken downstream or dropped. The input and output buffers
are therefore one message register, ``msg_q``, which moves through the
stages below with a state register. On a member ``exch_in_ready_o`` is high
in the Idle state only, and ``exch_out_valid_o`` is high in the Out state
only. Both come from their own flops, ``in_ready_q`` and ``out_valid_q``,
which load the decode of the next state in every cycle. The member's one
message register is the one-message rule of the link and not a limit of
the design, because the interface datasheet allows a member no second
message.

The master and a tile with EN clear keep ``exch_in_ready_o`` high in every
cycle out of reset, except that a member holding a message when EN is
cleared raises it in the cycle after the clear. A disabled tile drops each
message in the cycle it is taken. The master decides on a message in the
cycle it is taken, and only a returning token of its epoch or the return of
its own RESYNC is loaded, which can arrive only while ``msg_q`` is free,
because the master's own pass and drain take place while it holds the token
or before its RESYNC is out. The master therefore takes one message in every
cycle.

The states are listed in the table below. The encoding has three bits, and
Hold is used on the master only.

========= =================================================================
State     Work
========= =================================================================
Idle      Nothing held. A message taken here is registered with what the
          pass reads (see *Read registers*), and its action is decoded.
Decode    RAISE, step 1 and the ask. A dropped message returns to Idle.
          On the master, the level update of a returned token and the
          floor sum of a returned RESYNC.
Target    Step 2, the target d and CAPPED, or the shifted floor of a floor
          TOKEN. On the master, the check of the floor sum against T.
Write     Step 4 with the in-force count, the new h, cap and pool, and the
          outgoing message
Drain     A new RESYNC, or the master's own start, held until the tile may
          act
Out       The message on ``exch_out_o`` until it is taken
Hold      The master's token, held until its release
========= =================================================================

The action of a message is decoded from ``exch_in_i`` in the cycle it is
taken and registered in ``action_q``. The decode reads KIND, the DUPLICATE
bit and the MASTER and EPOCH fields against ``pair_q`` (against TILE_ID and
``epoch_q`` on the master), and the tile's role, and it follows the message
handling table of the interface datasheet. The actions are Pass, Floor,
Forward, Mark and Drop, and on the master also Return and Form. A new RESYNC
goes to Drain instead of Decode, which lets a tile act in cycle a+1. Every
other message goes to Decode, a dropped one included, and a member therefore
raises its ready in cycle a+2 after a drop, as the interface datasheet
gives.

A message that is only forwarded (another pair, a marked or duplicate
RESYNC, a token at a joining tile) goes through the same states with no
write, including the wait of the Write state on a capping sample, so every
hop follows the one latency rule of the interface datasheet. Its Write
cycle sets RESYNC_REQ or DUPLICATE where the table asks for it.

The registers are listed in the table below with their reset values, the
events that load them and the ``mvp_gated_reg`` instance that holds each of
eight bits or more. Registers below eight bits are plain flops with an
enable. No gated register loads in a cycle without one of its events, and
the registers marked every cycle are the only ones that do. A take is the
cycle in which an enabled member or joining tile takes a message, or the
master loads one. A pass or floor write is the Write cycle of a Pass or
Floor action that completes, and the formation is that of a Form action. The
clear is the first cycle in which EN reads zero after a cycle in which it
read one, and the enable is the first cycle in which it reads one after a
cycle in which it read zero.

====================== ==== ===== ============================================= ===============
Register               Bits Reset Loads on                                      Gate
====================== ==== ===== ============================================= ===============
``state_q``            3    Idle  Every cycle                                   none
``action_q``           3    0     Take, release                                 none
``in_ready_q``,        2    0     Every cycle                                   none
``out_valid_q``
``enabled_q``          1    0     Every cycle, EN as last seen                  none
``msg_q``              32   0     Take, any Write, act, release, clear outside  ``u_msg``
                                  Out
``force_q``            10   0     Take, release, Decode and Target of a pass,   ``u_force``
                                  floor TOKEN or formation, waiting Write,
                                  Drain
``minimum_q``          10   0     Take, release, Drain                          ``u_minimum``
``granted_q``,         11   0     Take, release                                 ``u_granted``
``bind_q``
``run_cap_q``          10   3FF   Capping sample, clear                         ``u_run_cap``
``fill_q``,            30   0     Decode of a pass                              ``u_pass``
``rest_q``, ``ask_q``
``target_q``           10   0     Target of a pass or floor TOKEN, Target of a  ``u_target``
                                  formation whose S is above T
``flag_q``             2    0     Decode and Target of a pass, Target of a      none
                                  formation
``held_q``, ``cap_q``  20   0     Pass or floor write, act, formation, enable,  ``u_hold``
                                  clear
``count_q``            10   0     Act, Decode of a formation, clear             ``u_count``
``raise_q``            1    0     Act, pass or floor write, clear               none
``shift_q``            4    0     Floor write, act, Target of a formation,      none
                                  clear
``member_q``,          8    0     Act, clear                                    ``u_pair``
``pair_q``
``force_shown_q``,     20   0     Pass or floor write, act, formation, clear    ``u_shown``
``minimum_shown_q``
``level_q``            10   0     Pass write on a member, return, formation,    ``u_level``
                                  clear
``pool_q``             10   0     Pass write on a member, return, formation,    ``u_pool``
                                  clear
``floor_sum_q``        14   0     Act, Decode of a formation, clear             ``u_floor_sum``
``epoch_q``            3    0     Act on the master, clear                      none
``token_out_q``,       2    0     Hand-off, act, return, timeout, clear         none
``resync_out_q``
``period_q``           8    0     Release, formation, interval start while      ``u_period``
                                  counting, clear
``timer_q``            14   0     Hand-off, interval start while armed,         ``u_timer``
                                  return, timeout, clear
``stopped_q``,         2    0     Second master, fault bit seen, restart,       none
``stop_seen_q``                   clear
``fault_q``            5    0     Every cycle                                   none
``rotation_q``,        2    0     Every cycle                                   none
``resync_q``
====================== ==== ===== ============================================= ===============

The unit has 257 flop bits, 227 of them behind 16 clock gates. In steady
state with the token circulating, only ``state_q``, ``in_ready_q``,
``out_valid_q``, ``enabled_q`` and the seven pulse bits load in every cycle.

``force_q`` is the in-force count I of the interface datasheet, formed from
the capping controller's outputs (see *In-force count*). ``minimum_q`` is m,
the minimum feasible budget rounded up to units. ``force_shown_q`` and
``minimum_shown_q`` are the copies that EXCH_FORCE shows, loaded at every
pass or floor write, act and formation. ``fill_q`` is h after step 1,
``rest_q`` the pool after step 1, ``ask_q`` the ask of step 2 and
``target_q`` the target d, or ``F >> s`` for a floor TOKEN. ``flag_q`` holds
SHORT of step 1 and CAPPED until the write, and on the master whether the
floor sum fits T. ``count_q`` is R, the count the tile added to the last
floor sum, and ``pair_q`` the master id and epoch of the last RESYNC it
acted on. ``run_cap_q`` is the cap in units that the capping run in progress
sampled. ``level_q`` and ``pool_q`` are EXCH_TOKEN, and on the master
``level_q`` is the level L itself. ``floor_sum_q`` is EXCH_FLOOR_SUM. The
counters EXCH_ROTATIONS and EXCH_RESYNCS sit in the register file, which the
unit pulses once per event through ``rotation_q`` and ``resync_q``.
``fault_q`` holds the set pulses of the five EXCH_FAULT bits, each loaded
in the cycle of its event. UNKNOWN comes from the decode of the take cycle
of a message of KIND 0 on an enabled tile, and MASTER from that of a
message that names another master on the master. MF_FLOOR is loaded in a
sample cycle with EN set whose MF, rounded up, is above the active floor.
On the master TIMEOUT is loaded at the interval start of the timeout and
FLOOR_SUM in the Write cycle of a formation whose S does not fit. The
register file sets the bit at the end of the next cycle, so it reads set
two cycles after the event, as the interface datasheet gives.

At the enable, ``held_q`` and ``cap_q`` load the active floor F on both
roles. HELD and ``exch_held_o`` show that floor until the first act, which
sets h to zero on a joining tile and on a master whose ``member_q`` is
still clear, because neither held anything in the accounting. At the
clear, every register loads its reset value except ``run_cap_q``, which
loads 3FF, and ``msg_q``, ``state_q`` and ``out_valid_q`` while a message is
on ``exch_out_o``, which stay until it is taken. The master's epoch counter
therefore restarts at zero, as the interface datasheet gives.

Read registers
~~~~~~~~~~~~~~

In cycle a, in which a message is taken, the unit registers the in-force
count, m, the granted sum rounded up to units plus MARGIN, and the binding
flag, all as they are in cycle a. The master registers the same values in
the cycle of a release. The capping controller shows a run that samples in
cycle a as in progress in that cycle, and the pass counts it. The rounding
up is done in cycle a on the capping controller's registered outputs, as
given under *Arithmetic*.

Arithmetic
----------

Units, floors, ceilings, h, p, L, I, m and caps are 10 bits. Every step is
an add, a compare and select, or a shift by UNIT_SHIFT or by the floor
shift, on at most 20 bits. The unit has no multiplier and no divider, and
no step searches. The table below gives each operation with its widths.

========================================= =====================================================
Operation                                 Circuit and widths
========================================= =====================================================
``ceil(x / U)``, saturated at 1023, of    20-bit right shift by UNIT_SHIFT, OR of the bits
the published budget, the run's MF and    shifted out, 10-bit increment by that OR. The
the granted sum                           result is 1023 when a bit above bit 9 of the
                                          shifted value is set or the increment carries.
``c x U`` and ``h x U``                   10-bit left shift to 20 bits. No saturation is
                                          built, because 1023 x 1024 is 1,047,552, below
                                          2^20 - 1.
``F + L``, granted plus MARGIN,           11-bit add, 1023 when bit 10 is set
``max(h, m) + STEP``
``h + p + STEP``                          Carry-save of three 10-bit values and a 12-bit
                                          add, 1023 when a bit above bit 9 is set
Step 1, fill and rest                     ``fill = min(h + p, max(h, m))`` with ``h + p`` on
                                          11 bits, ``rest = h + p - fill``, SHORT when
                                          ``h + p`` is below m
Step 2, target                            ``d = max(F, min(ask, F + L, C))``, three 10-bit
                                          compare and selects
Step 4, held budget and pool              ``h' = min(fill + rest, d)`` when fill is below d,
                                          otherwise ``min(fill, max(d, I))``. The pool is
                                          ``fill + rest - h'`` on 12 bits by carry-save,
                                          saturated at 1023.
Cap after a pass                          ``h'`` when fill is below d, otherwise d, so no
                                          compare follows ``h'``
Level update                              ``L - LSTEP`` on 11 bits, zero on a borrow.
                                          ``L + LSTEP`` on 11 bits, limited to T.
Floor sum                                 14-bit add of a 10-bit count, saturated at 16,383
Pool of a new token                       ``T - S`` on 10 bits. S fits when its bits 13 to
                                          10 are zero and bits 9 to 0 are at most T.
Floor shift s                             Leading-one positions of S (14 bits) and T (10
                                          bits), see below
``F >> s``                                10-bit right shift by the 4-bit s, zero for s of
                                          10 or more
Timeout TO                                ``PERIOD_M1 + 4`` on 9 bits, shifted left by 4 with
                                          bit 0 set (13 bits), 14-bit compare with TIMEOUT,
                                          zero when TIMEOUT is zero
Release count                             ``max(PERIOD, 1) - 1``, 8-bit decrement
========================================= =====================================================

The pool that a well-formed token carries satisfies ``h + p <= T <= 1023``,
so the pool saturates only for a malformed token. The floor sum saturates
only on a ring of more than 16 tiles, which the interface datasheet does
not allow, and a saturated sum still gives a shift whose shifted floors fit.

The floor shift is the smallest s for which ``S >> s`` is at most T, and it
is found without a search over s. Let k be the bit length of S and j that of
T, and let ``s0 = max(0, k - j)``. ``S >> s0`` then has at most j bits, so s
is s0 when ``S >> s0`` is at most T and ``s0 + 1`` otherwise, because
``S >> (s0 + 1)`` has fewer bits than T. With T at zero, j is zero and s is
k. S has at most 14 bits, which bounds s at 14, within the four bits of the
floor TOKEN.

Token pass schedule
-------------------

A member's pass of a TOKEN of its pair runs as the table below gives, with
a the cycle in which the token is taken.

======= =============== =====================================================
Cycle   State           Work
======= =============== =====================================================
a       Idle            Message, action, I, m, ask inputs registered
a+1     Decode          h raised to R if RAISE is set, step 1 (fill, rest
                        and SHORT), the ask ``h + STEP`` or granted plus
                        MARGIN
a+2     Target          ``d = max(F, min(ask, F + L, C))``, CAPPED
a+3     Write           ``h'``, the pool, the cap, SHORT, RESYNC_REQ, the
                        EXCH_FORCE and EXCH_TOKEN copies, the rotation pulse
a+4     Out             Token presented downstream
======= =============== =====================================================

Each stage is at most a few 10-bit adds, compares and selects. Step 1 uses
``min(h + p, max(h, m))`` and the ask uses the same form plus STEP, so that
no add waits on another in Decode. Target forms ``min(ask, C)`` beside
``F + L``, and its path is an add, two compare and selects and the maximum
with F. The Write stage forms ``fill + rest`` beside the two forms of
``h'``, and the pool is then one carry-save add after the select.

The Write stage keeps I at the largest in-force count seen from cycle a to
the cycle before the write: ``force_q`` loads ``max(force_q, I)`` in Decode
and Target. A capping run that starts in cycle a+1 or a+2 is therefore
counted with its sampled cap and its minimum feasible budget, so no unit
within either is given back. The Write stage does not write in a cycle in
which the capping controller samples (``sample_i`` high), because the
registered I cannot yet show that run. It waits one cycle, loading
``force_q`` once more, and the token is then presented in cycle a+5. Samples
come once per control period, and at most one pass in a period waits.

From cycle a+1 until the write the cap output is ``min(cap, force_q)``, so a
run that samples during the pass samples no more than the pass will keep.
From the cycle after the write it is the new cap. The pass form of the cap
is used for the actions Pass and Floor only, because a forwarded message
leaves the cap as it is.

The table below gives what the unit does when a capping run samples or the
allocator publishes in each cycle of a pass, as the pipeline model steps
them.

====================== ===========================================================
Event                  Unit
====================== ===========================================================
Sample in cycle a      The run samples the old cap c. ``force_q`` loads I with
                       the run counted at c and at its MF, and ``run_cap_q``
                       loads c.
Sample in cycle a+1    The run samples ``min(c, force_q)``. ``force_q`` loads the
or a+2                 maximum with the run counted at that cap and its MF.
Sample in cycle a+3    The write waits. ``force_q`` loads the maximum once more,
                       the write follows in cycle a+4 and the token is
                       presented in cycle a+5.
Sample in cycle a+4    The run samples the new cap of the write.
Publication in any     ``force_q`` keeps the count read before it, which is at
cycle of the pass      or above the published budget, and nothing waits.
Boundary that abandons ``run_i`` falls and the count can only fall, so
a run                  ``force_q`` keeps the larger value read before.
====================== ===========================================================

A floor TOKEN of the tile's pair takes the same states. Target loads
``F >> s`` into ``target_q``, with s from bits 6 to 3 of LEVEL. The Write
stage sets ``h' = min(h, max(F >> s, I))`` and the cap to
``min(h, F >> s)``, which equals ``min(h', F >> s)``, and loads s into
``shift_q``. Units within the in-force count stay held until a capping run
at the shifted cap has brought the count down. Here h is ``held_q`` and
never ``count_q``, so a floor TOKEN that finds RAISE set drops R and clears
RAISE without raising h.

RESYNC schedule
---------------

A member's handling of a new RESYNC runs as the table below gives, with a
the cycle in which the RESYNC is taken and c the cycle of the act.

=========== =============== ==================================================
Cycle       State           Work
=========== =============== ==================================================
a           Idle            Message, action, I and m registered
a+1 to c-1  Drain           Cap ``min(cap, F')``, I and m reloaded in every
                            cycle
c           Drain           The act, at the earliest in cycle a+1
c+1         Out             RESYNC presented downstream
=========== =============== ==================================================

A new RESYNC enters Drain in cycle a+1. While the tile drains, its cap output
is ``min(cap, F')``, with F' the drain floor of the interface datasheet, so
draining never raises a cap. ``force_q`` and ``minimum_q`` reload in every
Drain cycle. The tile acts in the first Drain cycle c in which ``force_q`` is
at or below ``max(F', minimum_q)`` and no capping run samples. The act reads I
and m of cycle c - 1, which show every run in progress, and writes in cycle c:
the tile group's adoption pulse, ``h' = min(h, max(F', I))`` (zero while
``member_q`` is clear), ``R = max(F, I)`` into ``count_q`` and the floor sum,
RAISE, ``member_q``, the pair, ``cap = h'``, a zero ``shift_q`` and the RESYNC
pulse. F in R is the floor that the act makes active, which is the shadow
floor of ``cfg_i`` while COMMIT.EXCH_TILE is pending, because the register
file copies the group only at the end of cycle c. The RESYNC is presented in
cycle c + 1.

A sample in a Drain cycle keeps the act from that cycle, and ``force_q`` and
``minimum_q`` load the count with the run counted at ``min(cap, F')`` and at
its MF. The act can follow in the next cycle only if that count allows it. A
publication in a Drain cycle lowers the count that is reloaded, and the act
can follow in the next cycle.

On the master, the RESYNC start drains the master in the same way before
the RESYNC is sent, and the return of an unmarked RESYNC is a write with
``R = max(F, I)`` read in the cycle the return is taken (see *Master*).

Master
------

The master uses the same states and registers as a member, and adds its
epoch counter, the level, the two flags of what it has out, the release
count and the timeout count. Its work is given below in the order of a
rotation.

A token formed or returned waits in Hold. The master releases it at an
interval start at which ``period_q`` is zero, no commit is pending and it is
not stopped. The release registers I, m, the granted sum and the binding
flag as a take does, clears the three flags of ``msg_q`` and, for a TOKEN,
writes ``level_q`` into LEVEL. The master's own pass or floor TOKEN then
runs in Decode, Target and Write like a member's. With r the cycle of the
release, the token is presented in cycle r + 4, or r + 5 with a sample in
cycle r + 3. ``period_q`` loads ``max(PERIOD, 1) - 1`` at the release and
counts down at each interval start to zero, where it stays.

When the token has been taken downstream, ``token_out_q`` is set and
``timer_q`` loads TO. The timer counts down at each interval start, and the
timeout is the interval start at which it reaches zero. A TO of zero leaves it
at zero, which disarms it. A return taken in the cycle of the timeout disarms
the timer first, so it is in time and no timeout fires. A TOKEN or floor TOKEN
of the master's epoch that is taken while ``token_out_q`` is set is loaded
with the action Return, and the rotation pulse follows in Decode. There
``pool_q`` loads the returned pool and, for a TOKEN, ``level_q`` takes the
level update of the interface datasheet, SHORT ahead of CAPPED. The master
then goes to Drain when the token carries RESYNC_REQ or a commit is pending,
and to Hold otherwise.

The master starts a resynchronization by going to Drain from Idle or Hold, or
from the Decode of a return. It does so at the timeout of its token or RESYNC,
when a commit of either group is pending and ``resync_out_q`` is clear, in the
cycle after a marked return of its own RESYNC, in an Idle cycle after the
enable while ``member_q`` and ``stopped_q`` are clear, and at the restart
after a stop. A start therefore never falls in the master's own pass or in
Out. The commit, the enable and the restart are conditions that hold until
they are taken, so one that comes during the pass or in Out is taken in the
Idle cycle after the message has been taken downstream, and the drain begins
in the second cycle after that take, as the interface datasheet gives. No flop
is added for the wait. The start clears ``token_out_q``, ``resync_out_q`` and
the timer, and a token that the master holds is dropped, as is one that
returns while it drains. It acts under the drain rule above, and the act
pulses both adoptions, sets ``h`` and the cap to ``min(h, max(F', I))``, or to
zero while ``member_q`` is clear, sets ``member_q``, increments ``epoch_q``,
sets ``resync_out_q``, pulses the RESYNC count and loads ``msg_q`` with a
RESYNC of the new epoch, its TILE_ID and a floor sum of zero. The timer starts
at the hand-off, as for a token.

An unmarked return of its RESYNC is loaded with the action Form. In Decode
``count_q`` loads ``R = max(F, force_q)`` and ``floor_sum_q`` loads
``S = FLOOR_SUM + R``. In Target S is compared with T and the outcome is
kept in ``flag_q``. When S does not fit, s is found as given under
*Arithmetic*, and ``shift_q`` loads s and ``target_q`` loads ``F >> s``.
When S fits, Write sets h and the cap to R and loads a TOKEN with ``p = L = T - S``
into ``msg_q`` and ``level_q``, with ``T - S`` formed in that cycle from
``floor_sum_q``. When S does not fit, Write pulses FLOOR_SUM, takes the
floor TOKEN write above on itself and loads a floor TOKEN with s. In both
cases ``level_q`` and ``pool_q`` load the LEVEL and POOL fields of the
token formed (s and zero for a floor TOKEN), ``resync_out_q`` clears,
``period_q`` loads zero so that the release comes at the next interval
start, and the state is Hold. The formation's Write waits on a sample like
every write.

A message that names another master pulses MASTER and sets ``stopped_q``.
While it is set the master drops every message, starts nothing and keeps its
timer disarmed. The stop moves Drain and Hold to Idle, so a drain ends
without an act and a held token is dropped. It leaves h, the cap, a pass in
progress and a message in Out as they are. The fault bit of the register
file comes back through ``cfg_i`` two cycles after the pulse, so
``stop_seen_q`` is set once the unit has seen the bit, and the restart is
the first cycle after that in which the bit reads clear and the state is
Idle. The restart clears both flags and starts a resynchronization.

In-force count
--------------

The in-force count is formed in every cycle in which it is read, from the
capping controller's outputs and the unit's own cap:

   I = max(ceil(B_pub / U), run ? max(c_run, ceil(MF_run / U)) : 0)

B_pub is the package budget of the last published allocation, run is high
from the cycle in which a capping run samples to the cycle of its
allocation's publication or abandonment, and MF_run is that run's minimum
feasible budget. c_run is the cap in units that the run sampled. In the
sample cycle it is the cap that the unit presents in that cycle, and
afterwards it is ``run_cap_q``, which loads that cap at every sample.
Because ``c x U`` is never saturated, ``ceil(c x U / U)`` equals c, and the
copy in units is exactly what the controller's 20-bit sample rounds to. A
sample taken while EN is zero loads 3FF, as does the clear. A run sampled
before a disable therefore counts at its largest if the tile is enabled
again before the run ends.

A publication never raises I, because the published budget is at most
``max(MF_run, c_run x U)``, so a count read before a publication is at or
above the true one. Only a sample can raise I, and the two waits above cover
it. The maximum is formed as ``max(force_q, ceil(B_pub / U))`` beside
``max(c_run, ceil(MF_run / U))``, and the run's terms pass only one compare
and select before the register.

Cap to the capping controller
-----------------------------

``exch_cap_o`` is ``c x U`` for the cap c in units that the interface
datasheet gives for the tile's state, with the pass and drain forms above. The
cap in units is ``cap_q``, or ``min(cap_q, force_q)`` in Decode, Target and
Write of the actions Pass and Floor, or ``min(cap_q, F')`` in Drain. One
compare and select forms both minima, after a select of the second operand.
The shift by UNIT_SHIFT follows, and the saturation of the interface datasheet
is not built because it never acts. ``exch_held_o`` is ``count_q x U`` while
RAISE is set and ``held_q x U`` otherwise, and on a joining tile and a master
before its first act ``held_q`` holds F, which is their cap and the value that
the controller's throttle rule samples. With EN at zero both outputs are all
ones.

The capping controller samples both in cycle t, the cycle in which MF is
handed over, and uses the samples for the whole run. A pass that writes in
cycle t + 1 or later changes the cap of the next run only. The controller
never applies a cap of all ones, which the unit presents only with EN at
zero, so the minimum is then of the three loops and the cap throttle rule
of the exchange never acts.

Path lengths
------------

The paths below are the longest expected in the exchange logic at 575 MHz
(1,739 ps). The figures are estimates, not synthesis results. They add
about 220 ps for a 10-bit compare and select, 170 ps for a 10-bit add,
35 ps for each level of a shifter or multiplexer and 100 ps for the
clock-to-output and setup of the flops, and the exchange inputs arrive
522 ps into the cycle under the block's input delay of 30%.
``make synth`` will measure them once the RTL exists.

=============================================== ================================================ ========
Path                                            Stages                                           Estimate
=============================================== ================================================ ========
Cap in units to ``force_q`` in a sample cycle   F' (compare and select, pending select),         1,160 ps
                                                operand select, ``min`` with ``cap_q``, state
                                                select, ``max`` with the run's MF, run gate,
                                                ``max`` with the published count, load select
MF through the controller to ``force_q``        Run select, rounding (shift, increment,          990 ps
                                                saturation), the same last four steps
Floor shift and ``F >> s`` in Target            Leading-one detect, subtract, 14-bit shift,      920 ps
                                                compare, increment, 10-bit shift, load select
Pass write to the pool of ``msg_q``             ``max(d, I)``, ``min`` with fill, select,         890 ps
                                                carry-save, 12-bit add, saturation, load select
Drain act decision to the clock-gate enables    F', ``max`` with m, compare with ``force_q``,     870 ps
                                                sample gate, enable decode
Cap to the controller's sample                  Cap in units, shift by UNIT_SHIFT, EN select,    860 ps
                                                the controller's load select
Take cycle from ``exch_in_i``                   Port arrival, 7-bit pair compare, kind and role  790 ps
                                                decode, state select, setup
Target                                          ``F + L`` with saturation, ``min``, ``max``       780 ps
                                                with F, load select
=============================================== ================================================ ========

The longest is the cap in a sample cycle, about 1.16 ns, which leaves about
580 ps for wiring and buffering. If it has to be shortened, F' can be held
in a register of its own, loaded when the floor, the shadow floor or the
pending bit changes, which removes a compare and select and a select from
it.

In the capping controller the cap is compared with each loop output in the
cycle in which that output is formed, beside the running minimum, and the
budget's compare with the held sample is assembled from compares of each
candidate made ahead (see *Capping controller*). The only additions to the
controller's existing paths are then one select in front of the clamp to MF
and one in the throttle decision. In the register file the compare of
``apb_pwdata_i`` with EXCH_CFG is formed in the setup cycle and registered
with the request, and the exchange words join the read multiplexer as one
input, which adds one select level to the read path. The allocator's flag
is about 300 ps from its registers.

Ports of the exchange unit
--------------------------

The ports of ``mvp_budget_exch`` are listed below. Every port is synchronous
to ``clk_i``. The configuration, status, adoption and fault structs are
added to ``mvp_pkg`` with the unit, and their fields are the registers of the
interface datasheet.

======================== === ================== ===== ==============================================
Port                     Dir Type               Width Meaning and timing
======================== === ================== ===== ==============================================
``clk_i``                in  logic              1     Clock
``rst_ni``               in  logic              1     Asynchronous reset, active low
``exch_in_i``            in  ``exch_msg_t``     32    Message from upstream
``exch_in_valid_i``      in  logic              1     Message valid
``exch_in_ready_o``      out logic              1     From ``in_ready_q``
``exch_out_o``           out ``exch_msg_t``     32    Message to downstream, from ``msg_q``
``exch_out_valid_o``     out logic              1     From ``out_valid_q``, high in Out
``exch_out_ready_i``     in  logic              1     Downstream takes the message
``cfg_i``                in  ``exch_cfg_t``     113   EXCH_CFG, the active tile and master groups,
                                                      the shadow floor, both pending bits,
                                                      PERIOD_M1 and EXCH_FAULT.MASTER
``adopt_o``              out ``exch_adopt_t``   2     One-cycle pulses that adopt the tile and the
                                                      master group, in the act cycle
``status_o``             out ``exch_status_t``  95    EXCH_STATUS, EXCH_TOKEN, EXCH_DEMAND,
                                                      EXCH_FORCE and EXCH_FLOOR_SUM fields
``fault_o``              out ``exch_fault_t``   5     One-cycle set pulses of the EXCH_FAULT bits,
                                                      from ``fault_q``
``rotation_o``           out logic              1     One-cycle pulse per counted rotation
``resync_o``             out logic              1     One-cycle pulse per counted RESYNC
``exch_cap_o``           out ``power_t``        20    Exchange cap, all ones with EN = 0
``exch_held_o``          out ``power_t``        20    ``h x U`` with R for h while RAISE is set,
                                                      all ones with EN = 0
``sample_i``             in  logic              1     Capping run samples in this cycle (cycle t)
``bind_i``               in  logic              1     The cap binds
``budget_pub_i``         in  ``power_t``        20    Package budget of the last published allocation
``run_i``                in  logic              1     Capping run in progress, high from cycle t
``run_minimum_i``        in  ``power_t``        20    MF of the run in progress or of the last run
``granted_i``            in  ``power_t``        20    GRANTED_SUM of the last publication
``interval_start_i``     in  logic              1     Interval start from ``mvp_timebase``
======================== === ================== ===== ==============================================

``exch_cfg_t`` holds EN, MASTER, TILE_ID (4 bits) and UNIT_SHIFT (4 bits),
the active FLOOR, CEILING, MARGIN and STEP (10 bits each), the shadow FLOOR
and COMMIT.EXCH_TILE pending, the active TOTAL and LSTEP (10 bits each),
PERIOD (8 bits) and TIMEOUT (14 bits), COMMIT.EXCH_MASTER pending,
PERIOD.PERIOD_M1 (8 bits) for the minimum of TO, and EXCH_FAULT.MASTER for
the restart after a stop. ``exch_status_t`` holds STATE (2 bits),
RESYNC_OUT, EPOCH (3 bits), RAISE, SHIFT (4 bits), HELD, LEVEL, POOL,
TARGET, CAP, IN_FORCE and MF (10 bits each) and FLOOR_SUM (14 bits).
EXCH_STATUS.FAULT is formed in the register file. ``exch_fault_t`` holds
the five bits in the order of EXCH_FAULT, and ``exch_adopt_t`` the tile and
master pulses.

Every status field comes from a register of the unit through at most a
select, except CAP, which is the cap in units at the capping controller's
input. STATE is 0 with EN at zero, 3 in Drain, 1 on a joining tile and 2
otherwise, and EPOCH is ``epoch_q`` on the master and the epoch of
``pair_q`` on a member. TARGET is ``target_q``, which after a floor TOKEN
holds ``F >> s``, the target of that write. With EN at zero every status
field reads zero, because the clear has reset the registers behind them.
HELD reads F on a joining tile and on a master before its first act, which
is the value ``exch_held_o`` presents. RAISE is set by a member's act only,
so it reads zero on the master.

Without ``EXCHANGE_EN`` the unit is not built, the link outputs are held at
zero and the capping controller's exchange inputs are tied to all ones. The
control-period strobe is not a port, because the sample strobe marks the
only control-path cycle that the unit needs. The allocator's flag reaches
the unit through ``bind_i``.

Capping controller
------------------

``mvp_cap_ctrl`` gains the parameter ``EXCHANGE_EN`` and the ports below.
The existing ports keep their meaning. With the parameter at zero none of
the logic of this subsection is built and the exchange outputs are zero.
The parameter is needed because ``make synth`` keeps every module, so a
tie-off at the top would leave the logic in the controller.

======================== === =========== ===== ===========================================
Port                     Dir Type        Width Meaning and timing
======================== === =========== ===== ===========================================
``exch_cap_i``           in  ``power_t`` 20    Exchange cap, sampled in cycle t
``exch_held_i``          in  ``power_t`` 20    ``h x U``, sampled in cycle t
``publish_i``            in  logic       1     Allocator publishes a target set
``limited_i``            in  logic       1     Allocator's flag, read with ``publish_i``
``boundary_i``           in  logic       1     Control-period boundary, abandons a run
``exch_sample_o``        out logic       1     ``start_i``, the cycle t of a run
``exch_run_o``           out logic       1     ``start_i`` or a run sampled and not yet
                                               published or abandoned
``exch_run_minimum_o``   out ``power_t`` 20    MF in cycle t, then its sample
``exch_budget_o``        out ``power_t`` 20    Budget of the last published allocation,
                                               loaded in the publication cycle, zero after
                                               reset
``exch_bind_o``          out logic       1     The cap binds, loaded in the publication cycle
======================== === =========== ===== ===========================================

The controller adds the registers below. ``exch_minimum_q`` is the run's
MF, and where the controller already keeps MF for its clamp until the next
run, that register serves instead.

==================== ==== ===== =============================================== ===================
Register             Bits Reset Loads on                                        Gate
==================== ==== ===== =============================================== ===================
``exch_cap_q``       20   0     Cycle t                                         ``u_exch_cap``
``exch_held_q``      20   0     Cycle t                                         ``u_exch_held``
``exch_minimum_q``   20   0     Cycle t                                         ``u_exch_minimum``
``exch_budget_q``    20   0     Publication                                     ``u_exch_budget``
``exch_run_q``       1    0     Cycle t, publication, boundary                  none
``cap_below_q``      1    0     Each loop output                                none
``cap_applied_q``    1    0     Cycle t + 7                                     none
``exch_bind_q``      1    0     Publication                                     none
==================== ==== ===== =============================================== ===================

The cap is compared with each loop output in the cycle in which that output
is formed, as a signed compare of the output with the zero-extended cap,
and ``cap_below_q`` keeps whether the cap is below every output so far.
A loop output equal to the cap wins the tie. In cycle t + 6 the cap is
taken in place of the loops' minimum when ``cap_below_q`` is set, the cap is
at or below BUDGET_MAX and the cap is not all ones, and that flag loads
``cap_applied_q`` in cycle t + 7. The budget is then
``max(MF, applied ? cap : min(BUDGET_MAX, Umin))``, and LIMITING_LOOP keeps
its meaning among the loops and BUDGET_MAX. A cap of all ones comes only
from a tile with EN at zero, so refusing it keeps that tile's controller
exactly that of the three loops, also with BUDGET_MAX at 2^20 - 1.

``exch_run_q`` is set in cycle t and clears at the end of a publication
cycle, or of a boundary cycle without a publication. A publication in a
boundary cycle therefore counts, and the run is not abandoned.
``exch_run_o`` is ``start_i`` or ``exch_run_q``, and ``exch_run_minimum_o``
selects ``min_feasible_i`` with ``start_i`` and ``exch_minimum_q``
otherwise. These two selects are the only paths from an input to an output
of the controller. At a publication ``exch_budget_q`` loads the budget
register, which still holds the published run's budget, and ``exch_bind_q``
loads ``cap_applied_q`` AND ``limited_i``. Both hold until the next
publication.

In a run whose cap is applied while ``exch_bind_o`` is set, the trim
registers do not load and the three trims hold exactly. The cap throttle
rises by one, up to 7, in a run whose budget is at its minimum with the held
SHORT_AVG above SHORT_LIMIT, or whose budget is above ``exch_held_q``. It
falls by one, down to 0, only in a run that meets neither condition and
whose budget is not at its minimum. Every rise sets STATUS.CAP. The compare
of the budget with ``exch_held_q`` is assembled from compares of each
candidate (MF, the cap, BUDGET_MAX and the loops' minimum) with the sample,
made as each is known, and the budget's own select picks among them.

Allocator flag
--------------

``mvp_budget_alloc`` gains the parameter ``EXCHANGE_EN`` and ``limited_o``,
registered and high or low in the cycle in which ``target_valid_o`` is high
and GRANTED_SUM changes, and held until the next publication. It is the OR
over the cores of ``r_i < q_i``, with r_i the published ratio after the
final check and q_i the clamped request of *Costs and limits* (with per-core
rails, of *Codes and limits*), which is already capped at RMAX. A core below
q_i was held there by its share, by the rail code of the run or by the final
check, each for lack of budget. The flag is zero after reset and is not
built without ``EXCHANGE_EN``.

The flag is N six-bit compares and an OR tree, about 300 ps. It reads the
final ratios from which the target set loads and the clamped requests,
which the allocator holds per core for the run. If a final ratio settles
only in the cycle of the publication, that core's compare is made on the
value being loaded, which adds the 300 ps behind the final check's select,
and the timing of ``make synth`` must then be checked on that path.

Exchange registers
------------------

``mvp_regfile`` gains the parameter ``EXCHANGE_EN`` and the ports below.
``status_t`` in ``mvp_pkg`` grows to 13 bits, with STATUS.EXCH at bit 12,
which the register file sets itself.

=================== === =================== ===== ============================================
Port                Dir Type                Width Meaning and timing
=================== === =================== ===== ============================================
``exch_cfg_o``      out ``exch_cfg_t``      113   To the unit's ``cfg_i``, from registers
``exch_adopt_i``    in  ``exch_adopt_t``    2     Adoption pulses of the two groups
``exch_status_i``   in  ``exch_status_t``   95    Read-only exchange fields
``exch_fault_i``    in  ``exch_fault_t``    5     Set pulses of the EXCH_FAULT bits
``exch_rotation_i`` in  logic               1     Increment of EXCH_ROTATIONS
``exch_resync_i``   in  logic               1     Increment of EXCH_RESYNCS
=================== === =================== ===== ============================================

The exchange registers sit in a new submodule, ``mvp_regfile_exch``, which
holds EXCH_CFG, the four shadow and four active words, EXCH_FAULT, the two
counters and the multiplexer of the exchange words. COMMIT.EXCH_TILE and
COMMIT.EXCH_MASTER sit with the other commit bits in ``mvp_regfile``, and
STATUS.EXCH and IRQ_EN.EXCH in ``mvp_regfile_status``. The registers are
listed below. Every group of eight bits or more is an ``mvp_gated_reg``.

=========================== ==== =================== ==================================================
Register                    Bits Reset               Loads on
=========================== ==== =================== ==================================================
EXCH_CFG                    10   EN 0, MASTER 0,     Accepted write
                                 TILE_ID 0,
                                 UNIT_SHIFT 8
EXCH_TILE_SHADOW,           40   FLOOR 000, CEILING  Accepted write of the word
EXCH_ASK_SHADOW                  3FF, MARGIN 004,
                                 STEP 008
EXCH_TILE_ACTIVE,           40   As the shadow       Adoption of the tile group
EXCH_ASK_ACTIVE
EXCH_TOTAL_SHADOW,          42   TOTAL 000, LSTEP    Accepted write of the word
EXCH_TIME_SHADOW                 008, PERIOD 08,
                                 TIMEOUT 0200
EXCH_TOTAL_ACTIVE,          42   As the shadow       Adoption of the master group
EXCH_TIME_ACTIVE
COMMIT.EXCH_TILE,           2    0                   Commit write, adoption
COMMIT.EXCH_MASTER
EXCH_FAULT                  5    0                   Set pulse, W1C write
EXCH_ROTATIONS,             64   0                   Pulse, COUNTER_CLEAR.EXCHANGE, each counter
EXCH_RESYNCS                                         behind its own gate
Fault pulse copy            1    0                   Every cycle
STATUS.EXCH, IRQ_EN.EXCH    2    0                   As the other STATUS and IRQ_EN bits
=========================== ==== =================== ==================================================

A group is adopted in a cycle in which its commit bit is pending and either
its pulse from the unit is high or EN reads zero. The active words load the
shadow at the end of that cycle and the bit clears. A tile with EN at zero
therefore adopts in the cycle after the commit write, as the interface
datasheet gives. A commit write in the adoption cycle sets the bit again for
the next cycle, and a shadow write in that cycle is refused, because the bit
still reads pending in its access cycle. The unit pulses the master group
only on the master. A commit of the master group on a member is therefore
adopted only when EN is cleared, and it sets no RESYNC_REQ.

The register file refuses with PSLVERR, and changes nothing, a write to
EXCH_CFG that sets EN while CTRL.AUTO_MODE is zero, a write to CTRL that
clears AUTO_MODE while EXCH_CFG.EN is set, a write to EXCH_CFG that changes
MASTER, TILE_ID or UNIT_SHIFT while EN reads one, a write to EXCH_CFG that
sets UNIT_SHIFT above 10, and a write to a shadow word of a group whose
commit is pending. Each rule reads the state of the access cycle, as the
other errors do, and the lock, partial strobe and read-only rules apply to
the exchange registers as to any other. The compares of ``apb_pwdata_i``
with EXCH_CFG (a 9-bit equality and the bound on UNIT_SHIFT) are formed in
the setup cycle and registered with the request, which is exact because
only an APB write changes EXCH_CFG.

Each EXCH_FAULT bit is set by its pulse, and a set wins over a W1C write in
the same cycle. A flop holds the OR of the previous cycle's pulses and sets
STATUS.EXCH, which then reads set in the cycle after the EXCH_FAULT bit, and
``irq_o`` follows through IRQ_EN.EXCH as for every STATUS bit.
EXCH_STATUS.FAULT is the OR of the five bits in the read multiplexer.
EXCH_FAULT.MASTER goes to the unit in ``exch_cfg_o``. The counters saturate
at 2^32 - 1, and an increment in the cycle of COUNTER_CLEAR.EXCHANGE leaves
one. ID.EXCHANGE_EN reads the parameter.

Without ``EXCHANGE_EN`` none of these registers is built. An access to the
mapped exchange offsets then completes without error and reads zero, as for
any register of a removed feature, and the exchange bits of COMMIT, STATUS,
IRQ_EN and COUNTER_CLEAR read zero and ignore writes.

Top level
---------

``mvp_pcu`` gains the parameter ``EXCHANGE_EN`` and the six link ports of
the interface datasheet, and passes the parameter to the unit's three
neighbours. It connects the allocator's ``granted_sum_o`` to ``granted_i``,
its ``target_valid_o`` and ``limited_o`` to the controller's ``publish_i``
and ``limited_i``, the timebase's boundary to ``boundary_i`` and its
interval start to ``interval_start_i``, and the controller's exchange
outputs to the unit's inputs of the same meaning. Without the option the
unit is not instantiated, the link outputs are zero, the controller's
exchange inputs are all ones and the register file's exchange inputs are
zero.

Assertions
----------

The unit and its neighbours carry the concurrent assertions below, written
with the macros of ``mvp_assert.svh``. The local rule (no deposit of a unit
in force, the cap under ``h x U``) is a property of the unit's own
registers and ports. Where the pipeline model excuses a case with ghost
state (see *Pipeline model*), the property sits in a bound checker of the
testbench, ``mvp_budget_exch_check``, which keeps the two ghost flags, so
the unit's RTL holds no logic for its assertions.

============================== =========================== ================================================
Name                           Module                      Property
============================== =========================== ================================================
``a_out_held``                 ``mvp_budget_exch``         While valid is high and ready low, valid and
                                                           ``exch_out_o`` hold in the next cycle
``a_out_known``                ``mvp_budget_exch``         A message presented never has KIND 0
``a_one_message``              ``mvp_budget_exch``         A member with EN set takes a message only in
                                                           Idle
``a_master_ready``             ``mvp_budget_exch``         A master is always ready
``a_hop``                      ``mvp_budget_exch``         A message that is neither dropped nor drained is
                                                           presented four cycles after its take, or five
                                                           with a sample three cycles after it
``a_drop_ready``               ``mvp_budget_exch``         A member ready again two cycles after a drop
``a_act_then_out``             ``mvp_budget_exch``         A RESYNC is presented in the cycle after the act
``a_no_write_on_sample``       ``mvp_budget_exch``         No write, act or formation in a sample cycle
``a_no_deposit_in_force``      ``mvp_budget_exch``         A write or act that lowers h (R while RAISE is
                                                           set) leaves it at or above ``force_q``
``a_force_current``            ``mvp_budget_exch``         At a write or act, ``force_q`` is at or above
                                                           the in-force count of that cycle
``a_cap_within_held``          ``mvp_budget_exch``         With ``member_q`` set, the cap in units is at
                                                           most h (R while RAISE is set)
``a_pass_cap``                 ``mvp_budget_exch``         In a pass, the cap in units is at most
                                                           ``force_q``
``a_drain_cap``                ``mvp_budget_exch``         In Drain, the cap in units is at most F'
``a_pass_conserves``           ``mvp_budget_exch``         The pool and h after a pass add up to the pool
                                                           taken at the port and h before it
``a_floor_lowers``             ``mvp_budget_exch``         A floor TOKEN and an act never raise h
``a_one_token``                ``mvp_budget_exch``         The master never holds a token while one is out,
                                                           nor has a token and a RESYNC out together
``a_pool_within_total``        ``mvp_budget_exch``         A pool that the master sends is at most T
``a_level_within_total``       ``mvp_budget_exch``         The master's level is at most T while it holds
                                                           or has out a token
``a_shift_smallest``           ``mvp_budget_exch``         At a floor formation ``S >> s`` is at most T,
                                                           and ``S >> (s - 1)`` is above T when s is above 0
``a_timeout_armed``            ``mvp_budget_exch``         A timeout only with a token or RESYNC out
``a_sampled_cap``              ``mvp_budget_exch_check``   The cap a run in progress sampled is within h,
                                                           unless a dropped count excuses the run
``a_budget_within_held``       ``mvp_budget_exch_check``   The published budget is within ``h x U`` unless
                                                           the run's MF set it and the throttle rose, or a
                                                           dropped count excuses it
``a_cap_all_ones``             ``mvp_cap_ctrl``            A cap of all ones is never applied
``a_cap_applied``              ``mvp_cap_ctrl``            An applied cap is below every loop output and
                                                           the budget is ``max(MF, cap)``
``a_trims_held``               ``mvp_cap_ctrl``            A run that applies the cap while it binds leaves
                                                           every trim unchanged
``a_held_excess``              ``mvp_cap_ctrl``            A budget above the held sample raises the level
                                                           or finds it at 7
``a_bind_on_publish``          ``mvp_cap_ctrl``            ``exch_bind_o`` and ``exch_budget_o`` change only
                                                           in the cycle after a publication
``a_limited_on_publish``       ``mvp_budget_alloc``        ``limited_o`` changes only in the cycle after a
                                                           publication
``a_exch_cfg_fixed``           ``mvp_regfile_exch``        MASTER, TILE_ID and UNIT_SHIFT hold while EN
                                                           reads one, and UNIT_SHIFT is at most 10
``a_exch_auto``                ``mvp_regfile``             EN set implies CTRL.AUTO_MODE set
``a_exch_adopt``               ``mvp_regfile``             An active exchange group changes only after a
                                                           cycle in which its commit was pending and its
                                                           pulse high or EN zero
``a_exch_status``              ``mvp_regfile_status``      A rise of an EXCH_FAULT bit is followed by
                                                           STATUS.EXCH set in the next cycle
============================== =========================== ================================================

``a_pass_conserves`` compares values taken at the port and in the state
before the pass with the message presented. It checks the Decode and Write
arithmetic end to end rather than restating it. ``a_force_current`` is the
hazard argument of the schedule: a publication never raises I and a sample
makes the write wait. ``a_shift_smallest`` checks the leading-one circuit
against the definition of s by plain shifts.

The local rule is to be proved on the unit with SymbiYosys, with the
capping controller's outputs free under the assumptions of the pipeline
model's environment: a sample at most once in twelve cycles, a run between
a sample and its publication or boundary, and a published budget at or
above the run's MF and at most ``max(MF_run, c_run x U)``. The proof's
target and depth are set when the RTL exists.

Cover points
------------

The cover points below show that the tests reach each case of the schedule,
of the master and of the neighbours.

============================== =========================== ================================================
Name                           Module                      Event
============================== =========================== ================================================
``c_deposit``                  ``mvp_budget_exch``         A pass gives units back
``c_deposit_in_force``         ``mvp_budget_exch``         A pass keeps h at I above d
``c_take``                     ``mvp_budget_exch``         A pass takes units from the pool
``c_take_minimum``             ``mvp_budget_exch``         Step 1 takes units for m above h
``c_short_step1``              ``mvp_budget_exch``         SHORT set by step 1
``c_short_step4``              ``mvp_budget_exch``         SHORT set by step 4
``c_capped``                   ``mvp_budget_exch``         CAPPED set
``c_raise_taken``              ``mvp_budget_exch``         A TOKEN raises h to R
``c_raise_dropped``            ``mvp_budget_exch``         A floor TOKEN drops R
``c_sample_a``,                 ``mvp_budget_exch``        A sample in cycle a, a+1 and a+2 of a pass
``c_sample_a1``,
``c_sample_a2``
``c_write_waits``              ``mvp_budget_exch``         A write waits on a sample
``c_act_waits``                ``mvp_budget_exch``         An act waits on a sample
``c_publish_in_pass``          ``mvp_budget_exch``         A publication in a cycle of a pass
``c_drain_long``               ``mvp_budget_exch``         A drain of more than one cycle
``c_out_stall``                ``mvp_budget_exch``         A message held on the output for two cycles or
                                                           more
``c_forward``, ``c_mark``      ``mvp_budget_exch``         A message forwarded, a RESYNC marked
``c_unknown``                  ``mvp_budget_exch``         An unknown message dropped
``c_join_request``             ``mvp_budget_exch``         A joining tile sets RESYNC_REQ
``c_clear_in_pass``            ``mvp_budget_exch``         EN cleared during a pass
``c_clear_on_out``             ``mvp_budget_exch``         EN cleared with a message on the output
``c_release``,                 ``mvp_budget_exch``         The master releases a TOKEN, a floor TOKEN
``c_release_floor``
``c_level_up``,                ``mvp_budget_exch``         The level rises, falls
``c_level_down``
``c_return_request``           ``mvp_budget_exch``         A returned token starts a resynchronization
``c_commit_start``             ``mvp_budget_exch``         A commit starts a resynchronization
``c_timeout_token``,           ``mvp_budget_exch``         A timeout of the token, of the RESYNC
``c_timeout_resync``
``c_marked_return``            ``mvp_budget_exch``         A marked return starts the next epoch
``c_floor_shift``              ``mvp_budget_exch``         A floor formation with s of 1 and of 2 or more
``c_floor_total_zero``         ``mvp_budget_exch``         A floor formation with T at zero
``c_stop``, ``c_restart``      ``mvp_budget_exch``         A stop by a second master, the restart
``c_cap_applied``              ``mvp_cap_ctrl``            The cap applied
``c_cap_tie``                  ``mvp_cap_ctrl``            The cap equal to a loop output, not applied
``c_cap_above_max``            ``mvp_cap_ctrl``            The cap below the loops and above BUDGET_MAX
``c_bind``, ``c_trims_held``   ``mvp_cap_ctrl``            The cap binds, the trims hold
``c_held_rise``                ``mvp_cap_ctrl``            The throttle rises on a budget above ``h x U``
``c_publish_boundary``         ``mvp_cap_ctrl``            A publication in a boundary cycle
``c_limited_set``,             ``mvp_budget_alloc``        The flag set, cleared
``c_limited_clear``
``c_exch_refused``             ``mvp_regfile``             Each PSLVERR rule of the exchange, one cover
                                                           point per rule
``c_exch_commit_in_act``       ``mvp_regfile``             A commit write in an adoption cycle
``c_exch_fault_collision``     ``mvp_regfile_exch``        A set and a W1C of one EXCH_FAULT bit together
``c_exch_count_clear``         ``mvp_regfile_exch``        An increment and a clear of a counter together
``c_exch_adopt_disabled``      ``mvp_regfile``             An adoption with EN at zero
============================== =========================== ================================================

Hardware choices
----------------

The interface datasheet leaves the choices below to the design, and the
sections above follow them.

* The unit keeps the cap that a run sampled in units, in ``run_cap_q``, and
  the capping controller has no output for it. This takes a rounding
  circuit, two 20-bit ports and the round trip through the controller
  (about 550 ps by the estimates of *Path lengths*) off the longest path.
  It is exact because ``c x U`` never saturates, and ``run_cap_q`` loads
  3FF with EN at zero and at the clear.
* No saturation is built on ``c x U`` and ``h x U``. The all-ones value
  appears only with EN at zero, and the controller never applies it.
* The floor shift comes from the leading-one positions of S and T, with one
  compare between s0 and s0 + 1, and not from a search over s.
* The pass form of the cap applies to the actions Pass and Floor only, and
  a forwarded message leaves the cap unchanged. The action is decoded in
  the take cycle, and a dropped message still leaves through Decode, so
  that ready rises in cycle a+2.
* ``held_q`` and ``cap_q`` load F at the enable on both roles, so a master
  before its first act presents F like a joining tile and needs no
  all-ones cap of its own. Its first act sets h and the cap to zero, as a
  joining tile's act does, because the interface datasheet counts both as
  holding nothing.
* A member that holds a message when EN is cleared raises its ready one
  cycle after the clear, because the unit sees EN one cycle after the
  access cycle. No message is taken in between.
* STATE reads 3 in Drain only, and a RESYNC on the output after the act
  reads 2. CAP in EXCH_DEMAND is the cap at the controller's input, pass
  and drain forms included. Every status field reads zero with EN at zero.
* MF_FLOOR is checked in the sample cycle of every run.
* A commit of the master group on a member stays pending while EN is set
  and sets no RESYNC_REQ.
* A commit pending while the master's token is out starts a
  resynchronization at once, and the returning token is dropped, as the
  list of starts in the interface datasheet gives.
* EXCH_ROTATIONS counts floor TOKENs with TOKENs on both roles, and the
  master counts a RESYNC at its act.
* The floor sum saturates at 16,383 and the pool at 1023.
* The trims hold by not loading, not by a zero step, and they hold also
  when BUDGET_MAX is lowered.
* ``exch_cfg_t`` is 113 bits and ``exch_status_t`` 95 bits, counted from
  their fields, and the master's registers are those of the register table.
* The capping controller, the allocator and the register file take the
  ``EXCHANGE_EN`` parameter, because a tie-off at the top does not remove
  logic from a kept module.

Pipeline model
--------------

``dv/model/exch_pipe.m`` steps one tile's exchange unit together with the
capping controller's sample, run and publication, cycle by cycle, and is
run by ``make model-exch_pipe`` outside CI. Every cycle may carry a capping
sample, a publication, a boundary, a floor commit and a message taken, so a
token or RESYNC meets a sample or a publication at every offset of the
schedule. The model keeps the registers of the tables above that the pass
reads or writes: the state, ``force_q``, ``minimum_q``, ``fill_q``,
``rest_q``, ``target_q``, ``held_q``, ``cap_q``, ``count_q``, ``raise_q``,
``member_q``, the floor with its shadow and pending bit, and the capping
controller's run, sampled cap, sampled held budget, run MF, published
budget and throttle rise. It checks the properties below. A state that the
design does not expect is an error, and so is a value out of range.

* The cap at the capping controller's input, in every state including a
  pass and a drain, is within the held budget (R while RAISE is set).
* The cap that a run in progress sampled is within the held budget.
* The published budget is within ``h x U`` unless the run's MF set it and
  that run raised the cap throttle.
* Every write that lowers h leaves the published budget, the sampled cap and
  the MF of the run in progress within the new h.
* The pool that a pass sends is at most T.
* From every state the tile can return to Idle (a Rumur liveness property,
  which asks for a path, not for fairness).

The sizes are two units of held budget, T = 2, C = 2, floors of 0 and 1,
U = 1 power step and a floor shift of 1. A token's pool is any value with
``h + p`` at most T and its target any value from F to C, which covers every
ask, level, binding flag and granted sum. The model leaves out the rounding
to units (U is one step), the master's release, level, timeout and epoch
counter, the epoch and pair checks (a RESYNC in the model is always new, and
messages that are only forwarded change no register), message flags, a
disabled tile and reset, unknown messages, and the cycle t + 7 at which a
run decides, which the model merges with the publication.

One exception to the budget checks is the exposure of a dropped count. A
floor TOKEN that finds RAISE set drops R and keeps h, so a run that sampled
R, or the joining cap, before that TOKEN can publish a budget above the new
``h x U`` without a throttle rise. The model marks such a run with ghost
state and excuses its budget and its samples until the next publication,
and only after a floor TOKEN has dropped R since the last act. The next run
samples the new h and raises the throttle if its budget is still above it.
The interface datasheet lists this under *Exposures*, and PC5 is its test.

``make model-exch_pipe`` passes. It explores 528,992 states with 3,243,664
rules fired in 79 s by the checker's count, on eight threads of a machine
shared with other jobs. ``make model``, which builds and runs both models,
took 2 min 54 s.

Copies of the model with one rule changed were run to confirm that the
checks can fail. Each stops at the check given in the table below.

=============================================== ==============================
Change in the copy                              Failing check
=============================================== ==============================
No wait of the write on a sample                Budget within the held budget
No running maximum of I in Decode and Target    MF of a run in progress
No wait of the act on a sample                  MF of a run in progress
Drain cap F' in place of ``min(cap, F')``       Cap within the held budget
Floor TOKEN sets h to ``F >> s``                MF of a run in progress
=============================================== ==============================

A copy of the protocol model in which a floor TOKEN raises h to R while
RAISE is set, as an earlier version of this model did, breaks conservation
with floors of 1, 2 and 1 against T = 2. That is why the floor TOKEN uses h
and never R in both models.

The rules below were decided for the unit and are followed by the model.

* The pass reads I, m, the granted sum and the binding flag in the cycle it
  takes the token, and the write keeps the largest I seen up to the cycle
  before it.
* The write and the act do not take place in a cycle in which a capping run
  samples, and wait one cycle.
* During a pass the cap output is ``min(cap, I)``, and during a drain
  ``min(cap, F')``.
* A floor TOKEN sets ``h' = min(h, max(F >> s, I))`` with h the held budget
  and never R, so it never raises h and drops R.
* Every message that is neither dropped nor drained takes the Write state's
  wait, so the hop latency is the same for every kind.
* The capping controller samples the cap and ``h x U`` in cycle t. The cap
  throttle compares the run's budget with that sample.
* The cap binds as of the last publication, and the trims hold in a run in
  which the cap is applied while it binds.
* A publication in a boundary cycle is a publication.

Budget Exchange Tests
---------------------

The protocol model (*Protocol model* in the interface datasheet) and the
pipeline model above found the cases below on the way to the present rules.
Each of MC1 to MC4 and PC1 to PC4 broke a check under an earlier rule, and
PC5 is the exposure of a dropped count that the pipeline model excuses.
MC1 to MC4 are cases of the protocol model and run on the ring
harness, which checks the sum of the held budgets and the pools against the
total in force in every cycle. PC1 to PC5 are cases of the pipeline model
and run on the unit with the capping controller and the allocator, with a
capping sample or a publication placed in the cycle given. Every case is to
become a directed test of the exchange RTL, which release 1.1 does not
contain. The table below gives each case's sequence of events and what it
checks.

==== ======================================== ====================================
Case Sequence                                 Check
==== ======================================== ====================================
MC1  T is lowered from 2 to 1 by a commit     The held sum and pool stay within
     at the master while a member holds 2     T = 2 until a return whose floor sum
     units after its minimum feasible budget  fits T = 1. FLOOR_SUM is set and the
     rose. The commit starts a RESYNC at      floor TOKEN carries s = 1.
     once, which adopts T = 1. The member
     acts with h = 2 and counts 2, and the
     master forms a floor TOKEN.
MC2  The master starts a RESYNC with its      No act raises h. The joining tile
     floor of 1, a joining tile with a floor  holds 0 and the third tile keeps
     of 0 acts, and a third tile with a       ``min(h, max(F', I))``. The floor
     floor of 1 whose minimum feasible        sum of at least 3 is above T = 2, so
     budget has risen to 2 acts.              the floor TOKEN that follows raises
                                              no tile and drops each R. The held
                                              sum stays within T = 2.
MC3  A RESYNC of epoch 2 is held on tile 2's  No timeout fires before the
     output by a stall of the link into the   effective timeout, also with
     master, which is always ready, and tile  TIMEOUT written below it. With the
     2 is then disabled, so it drops every    enable wait kept, the stale RESYNC
     later RESYNC. The master times out       is never taken as a return and the
     repeatedly, the stall ends, and tile 2   first TOKEN after the enable comes
     is enabled again after its wait.         back.
MC4  Floors of 2, 2 and 1 against T = 2 give  No tile's h rises at the floor
     a floor sum of 5 and s = 1, with tile 1  TOKEN. Tile 1 stays at 0, tile 2
     idle at h = 0 and tile 2 holding 1 unit  falls to its shifted floor only as
     in force.                                its in-force count falls, and the
                                              held sum stays within T.
PC1  A joining tile with F = 1 commits F = 0  The act does not take place in the
     and takes a RESYNC. A capping run        sample cycle. R counts the run's MF,
     samples MF = 1 in the cycle in which it  and the published budget is within
     could act, and publishes MF.             ``R x U``.
PC2  A member with R = 1 from a budget of 1   h stays at 1 after the floor TOKEN,
     published before its act takes a floor   at or above the in-force count.
     TOKEN with ``F >> s = 0``.
PC3  A floor TOKEN is taken with I = 1 by a   h stays at 2, the MF of the run
     tile holding 2. A run samples MF = 2 in  that started during the pass. With
     cycle a + 2 and publishes MF in cycle    the sample in cycle a + 3 instead,
     a + 3, the cycle of the write.           the write waits one cycle and the
                                              token is presented in cycle a + 5.
PC4  A joining tile with F = 0 commits F = 1  The cap at the capping controller's
     and acts on a RESYNC, a floor TOKEN      input never rises above h during
     sets h = 0, and a new RESYNC arrives.    the drain.
PC5  A joining tile with F = 0 commits F = 1  h stays at 0 and RAISE clears. The
     and acts (R = 1, h = 0). A run samples   run's budget of 1 stands above
     ``h x U`` = R and MF = 1 while the       ``h x U`` until the next run, which
     floor TOKEN of the epoch passes.         samples h = 0 and raises the cap
                                              throttle.
==== ======================================== ====================================

MC3 is also the counterexample to the 3-bit epoch without the timeout and
enable rules. Eight early timeouts bring the epoch of a waiting RESYNC round
again on a ring of three tiles.

Function Evaluator
==================

The evaluator computes 2^x and 1/x with 16 fraction bits by table lookup and
linear interpolation with secant slopes. The intercept, the partial products
of the slope and the rounding constant are merged in one carry-save tree
before one carry-propagate add. Its widths and measured accuracy are given in
the function evaluator datasheet. The leakage unit is its first client and the allocator its
second.

Low Power
=========

Every register group has an explicit enable, which is the condition that
loads it (a valid, a state or a write strobe). No enable compares a
register's next value with its present one, because that costs a comparator
and a multiplexer per flop and saves no clock power. Groups of eight bits or
more that hold outside their work are clocked through ``mvp_clock_gate``,
whose test enable is tied low because the block has no scan chain. The
register file gates each configuration register, shadow word and active
copy, the per-core droop counters share one gate per core, and each residency
counter has its own. The interval and control units gate their per-core
results, factors, trims and state between runs. The function evaluator
gates the data registers of each stage by the accept or valid that loads
them. The timebase gates its interval count and control-period index by the
last cycle of the interval. The snapshot engine gates its first-beat flags
by any core presenting a beat, because no flag changes in a cycle without
one. The droop path's stage and output registers are not gated.

The droop path's bit positions, level enables, release time and throttle delay
line follow DROOP_CFG and DROOP_CAL. They load on a per-core strobe from the
register file, which is high in the first cycle that shows an accepted write
to either register and in the first cycle after reset, so no register relies
on a reset value that matches the reset configuration. The front end loads its
positions on the strobe alone. The detector and the arbiter also delay the
strobe by one and two registers of their own and keep loading until the new
value has reached the end of their delay lines. The strobe is a plain
register loaded in every cycle. Each group is gated, and the delayed copies
of the strobe load only while a pulse passes, so the write timing at the
ports is that of registers loaded in every cycle.

The sequencer's target, goal, highest ratio and rail target load on the
conditions listed under *DVFS Sequencer*, one of which is a strobe from the
register file for CTRL and CORE_REQ. One-cycle flags, such as the timeouts,
the counter clears and the budget valid, are plain registers.

In steady state with no trips, the droop path's stage and output registers,
its software side path, the snapshot engine's per-core state and ready flags
and the timebase cycle counter load every cycle, and the estimator's snapshot
datapath loads on about two cycles in three. Enable activity is counted on the
Yosys netlist before technology mapping at 16 cores in the default build, with per-core rails. A flop
counts as enabled in a cycle when its clock edge passes its clock gate and its
own enable, if it has one, is asserted, so a flop without an enable pin counts
in every cycle that reaches it. Clock-gate latches are not counted. The run is
in automatic mode with limits above the demand, no APB traffic and every
snapshot answered, over eight control periods after six periods of warm-up.
The result below is printed by ``make activity``, which also lists each unit's
flop bits, the bits loaded in every cycle and the enabled bits per cycle.

======================================= =====================
Quantity                                Value
======================================= =====================
Flop bits                               22,922
Enabled flop bits per cycle, average    1,455.4
Share                                   6.35% (target 15%)
======================================= =====================

The same run gives each unit's flop bits, the bits it loads in every cycle
and its average enabled bits per cycle. A row includes the unit's submodules,
and the droop path's rows are summed over the cores.

========================= ========= ============ ==============
Unit                      Flop bits  Every cycle  Enabled/cycle
========================= ========= ============ ==============
``mvp_sensor_fe``             1,328          720          720.3
``mvp_throttle_arb``          3,520          144          144.0
``mvp_budget_alloc``          4,709           46          141.4
``mvp_power_est``             1,518            6          135.3
``mvp_telemetry_in``            733           69           86.7
``mvp_leak_current``          2,354           11           78.2
``mvp_dvfs_seq``              1,824           64           64.1
``mvp_droop_det``               528           32           32.0
``mvp_regfile``               3,511           25           25.0
``mvp_func_eval``               131            3           14.0
``mvp_timebase``                 34           10           10.0
``mvp_cap_ctrl``                429            2            2.2
``mvp_pcu`` (top level)           1            1            1.0
``mvp_window_mon``              322            0            0.7
``mvp_held_set``              1,980            0            0.4
========================= ========= ============ ==============

Size and Timing
===============

The reference flow is ASAP7 at 575 MHz (1,739 ps). The full design at 16
cores is synthesized by ``make synth`` with each unit that ``mvp_pcu``
instantiates kept as a module and flattened inside, so that ABC maps each
unit on its own as its layout does, and timed at the slow corner before
placement with the port delays of ``syn/constraint.sdc``. The default build
has 179,851 cells and meets the clock with a worst setup slack of +118.3 ps,
with no timing exception. Every endpoint within 10% of the period is listed,
one per line with its start point, in ``synth_timing_near.rpt`` beside the
timing report (43 endpoints). The worst are in the allocator, from the
voltage register V0 to the H table's exponent (+118.3 ps), then the freed
budget update (+129.8 ps) and the search's next code (+137.1 ps). The
sequencer's worst endpoint has +164.5 ps, from a core's VREG_FAULT bit to
the register of the rail target's maximum.

Two changes in the sequencer's RTL took it from -250.1 ps on 699 endpoints to
that figure. A core's ratio acknowledge, ``ratio_ack_i``, arrives at 30% of
the period. The adoption start and end rules reduced the idle, capped and
free flags of all sixteen cores, whose result blocked every per-core rule of
the cycle up to an issue register of a clock or core regulator handshake or
its clock gate, and ABC, given no arrival time for the port, mapped the
reduction as a chain of fifteen four- and five-input ORs. The adoption rules
now take each handshake as quiet, with its request low and its acknowledge
low in the cycle before. ``mvp_dvfs_ratio``, ``mvp_dvfs_vreg`` and
``mvp_dvfs_rail`` register their acknowledges for this, so no rule waits on
a reduction of the acknowledges of its own cycle. An acknowledge that falls
in a boundary cycle holds the adoption to the next boundary, as the
interface datasheet states under *Table adoption*. The build then missed by
48.4 ps on two endpoints, from a core's VREG_FAULT bit through the maximum of
the core code targets to the clock gate of the maximum's registers and to
their change flag. The maxima now load every cycle, and the change flag is a
compare of the maxima with their copies of the cycle before, which holds the
rail rules in the same cycles as before.

Before that, two changes were made in the RTL for per-core rails. The rail
target's maximum over the cores was a chain of sixteen compares behind each
core's higher code (-2,457 ps). It is now two balanced trees of two-input maxima,
and each core's higher code is a register of its own, loaded with the
handshake it follows. Two synthesis settings were then tried. A flat
synthesis of the whole design, as ``make synth`` ran for release 1.0, maps
most adders and compares as ripple chains at this size (157,370 cells,
-2,562 ps, with 952 negative endpoints in the allocator, the capping
controller and the estimator as well as the sequencer). With every module
kept (190,485 cells) the miss was -373.2 ps on 674 endpoints, all in the
sequencer, from a core's acknowledged ratio in ``mvp_dvfs_ratio`` through
the per-core rules of ``mvp_dvfs_vreg``, because ABC stopped at the
sequencer's inner boundaries. The sequencer alone, synthesized flat at 16
cores by the flow's synthesis step (``MVP_TOP=mvp_dvfs_seq``, outside the
make targets), met the clock with +52.9 ps.

Release 1.0 came to 122,876 cells in the flat synthesis with a worst setup
slack of +83.1 ps. Figures from ``make synth`` move between RTL revisions
that do not touch the paths concerned, because synthesis and buffering
change around them, by as much as 181 ps on the allocator's freed-budget
update (see *Control Path*) and 140 ps on the table search's code registers.
The margin of +118.3 ps is therefore no promise for the next revision. The
sequencer's mapped count moved by 914 cells between two runs of ``make
synth`` on the same sequencer RTL, before and after the allocator's last two
changes.

The first full synthesis failed by 247 ps on three groups of paths, each
fixed in the RTL. The thermal trips were evaluated in the same cycle as the
filter update, behind the port, and are now evaluated from the filter
register one cycle later. The filter update adds a shifted copy of the
filter register, formed from that register alone, to the shifted code, so
the subtract is off the port path. The estimator's accumulate add fed every
core's activity sum, which is now loaded from a copy of the sum one cycle
later. The allocator's phase register selected the share pool in front of
the pool multiply, and the pool is now registered with the reciprocal.

The table below gives the size of each unit at 16 cores. The generic gates
are counted by ``make gates`` after ``synth -noabc`` with the hierarchy kept.
The mapped cells come from ``make synth-hier``, which counts them in the
netlist of ``make synth``, where every unit is kept. The generic count of
a unit whose RTL has not changed can move by a few tens of gates when the
file list changes, and its mapped count by a few percent.

===================== ========= ============= ============
Unit                  Instances Generic gates Mapped cells
===================== ========= ============= ============
``mvp_regfile``       1         31,030        19,232
``mvp_budget_alloc``  1         34,496        40,378
``mvp_dvfs_seq``      1         32,370        25,126
``mvp_sensor_fe``     16        23,424        23,008
``mvp_throttle_arb``  16        19,296        18,817
``mvp_telemetry_in``  1         14,978        12,039
``mvp_leak_current``  1         9,494         11,643
``mvp_power_est``     1         5,719         7,973
``mvp_cap_ctrl``      1         7,311         6,113
``mvp_held_set``      1         2,031         5,979
``mvp_droop_det``     16        4,016         4,016
``mvp_window_mon``    1         2,641         3,005
``mvp_func_eval``     1         2,189         2,314
``mvp_timebase``      1         215           184
``mvp_pcu`` own logic 1         63            24
Total                           189,273       179,851
===================== ========= ============= ============

Units that decide once per control period or once per handshake share their
logic over time (see *Control Path* and *DVFS Sequencer*). The sequencer was
reduced from 32,787 to 11,070 generic gates by sharing its table search over
the cores. The allocator and the throttle arbiters were reduced as the table
below shows, in generic gates from ``make gates`` at the time of each change.

============================ ======= ======= ==============================================
Unit                         Before  After   Change
============================ ======= ======= ==============================================
``mvp_budget_alloc``         31,502  18,489  Table count by a two-level search, one read
                                             port per per-core field, multipliers shared
                                             between phases
``mvp_throttle_arb``, 16     27,952  19,472  One incrementer for the four residency
                                             counters of a core
============================ ======= ======= ==============================================

With per-core rails the allocator synthesized on its own with the hierarchy
kept (outside the make targets) had 45,920 mapped cells, and 42,549 after the watts compare moved onto
the current budget's multiplier and the H table entries were gated (see
*Control Path*).

Most of the size is state that is read or counted on every cycle or on any
APB access, which sharing over time does not reduce. The per-core units of
the droop path (sensor front end, droop detector, throttle arbiter with its
six 32-bit event and residency counters) are 46,736 generic gates together,
and the register file with its per-core blocks and shadow groups is 31,030.
The registers loaded in every cycle in steady state are the droop path's
stage registers and its software side path, the throttle arbiter's cause
and output registers, the snapshot engine's per-core state and ready flags,
the timebase cycle counter, and one-bit strobes and flags of the register
file (25 bits at 16 cores), and the sequencer's flags, the acknowledges
that its adoption rules read a cycle later and the maxima of its core code
targets (64 bits), as the activity table
under *Low Power* gives per unit.

Layout
======

The block is laid out unit by unit at ``NUM_CORES = 4`` with the stock
OpenROAD flow for ASAP7, by ``make pnr``. At four cores it has about 75,000
cells, well above the 40,000 cells from which the requirements allow layout
unit by unit, and its one whole layout (a flow run outside the make targets)
needed 21.7 GB of the machine's 23 GB in detailed routing. Each unit that
``mvp_pcu`` instantiates is the flow's top in turn, with the parameters of
the default build and with one flow configuration (``syn/config.mk``) and one
SDC (``syn/constraint.sdc``). The sensor front end, droop detector and
throttle arbiter, which the top holds once per core, are laid out once. The
logic of ``mvp_pcu`` itself (the status OR and the control start register,
24 cells in the netlist of ``make synth``) belongs to no unit and is not laid
out, and neither is the wiring between the units.

``make pnr`` runs each unit in ``build/pnr/<unit>`` at four threads, in two
lanes. The allocator and the register file take 10 to 13 GB each in detailed
routing, so they run one after the other in one lane, and the other twelve
units run in the second lane (``PNR_JOBS - 1`` lanes in general). ``make pnr
UNIT=<module>`` runs one unit.

A unit port wired straight to a port of the block keeps that port's budget.
Every other port gets its share of the flat path through it. The 4-core
netlist is synthesized with every module kept and timed in OpenSTA with the
block's constraints (``make port-budgets``). An input delay is the latest
arrival at the driving pin in the other unit, and an output delay is the rest
of the path from the port to the capturing flop, so the budgets on the two
sides of a path add up to the path as synthesis times it. Setup figures are
taken at the slow corner and hold figures at the fast corner, each as the
worst over the bits of the port and over the copies of the unit. The figures
are committed in ``syn/unit_budgets.tcl``, which the SDC reads by the name of
the flow's top, and they are measured on the RTL that is laid out.

A path between two units leaves each side only what the flat path has to
spare, so a path with little slack in that netlist cannot be met by the
layout on either side. This is why the sequencer's adoption switch is formed
from registers (see *DVFS Sequencer*). Before that change the worst path of
the netlist, from a goal register through the adoption switch to a core
regulator's clock gate, missed by 134.7 ps, and the register file's V/F
group outputs had a budget of 1,639.1 ps and 1,669.3 ps, which left less
than the register's clock-to-output and the output buffer. They now have
1,287.3 ps and 1,300.2 ps, and the worst path of the netlist has +134.0 ps,
in the allocator, as measured before the watts compare got a multiplier of
its own.

The ports of a unit are timed against the clock at one of its own flops, one
clocked straight from ``clk_i`` rather than through a clock gate. A unit's
tree is much shorter than the block's and its insertion delay differs widely
between the corners, so a virtual clock with one fixed latency would move
every port budget by that difference at one corner or the other. Every run is
timed at the full clock of 1,739 ps. Hold is repaired to a margin of 25 ps
and setup to 10 ps, because the routed parasitics differ from the
global-route estimate that the last repair uses. One rule sizes the die of
every unit (``syn/die_rule.tcl``, run by the flow before floorplan and before
global placement). The core holds the unit's cells at 45% utilization,
unless the unit's ports need a longer edge. The pin placer puts a pin in
every second track of M4 and M5, and the rule gives each port bit 1.3 such
places, so the core side is at least 0.65 pitch per port bit. The cells of a
die sized for its pins are placed at their share of the core plus 0.17,
never above 0.60, so that they spread toward the pins. The register file
(4,151 port bits) and the held set get dies sized for their pins, and every
other unit gets 45% and 0.60.

After layout, ``make pnr`` reads each routed unit in OpenROAD with its
parasitics at both corners (``syn/pnr_signoff.tcl``). A unit passes with
every signal net routed, no router DRC violation, no negative setup or hold
slack at either corner, and an input or output delay on every port but the
clock. A missing result or report fails it, and so does a flow that stops.
The table below gives the result of each unit, in ps at 1,739 ps, with WC
the slow corner and BC the fast corner.

======================= ====== ===== ======== ======= ======== ======= === ======
Unit                    Cells  Util  WC setup WC hold BC setup BC hold DRC Result
======================= ====== ===== ======== ======= ======== ======= === ======
``mvp_budget_alloc``    35,864 48.5% +34.2    +49.0   +836.8   +29.8   0   pass
``mvp_regfile``         21,154 16.2% +178.1   +22.2   +332.9   +6.9    0   pass
``mvp_dvfs_seq``        13,461 49.8% +56.7    +32.1   +779.6   +23.7   0   pass
``mvp_cap_ctrl``        6,168  47.9% +145.2   +45.0   +928.4   +38.3   0   pass
``mvp_leak_current``    7,986  50.7% +531.3   +36.0   +924.6   +24.3   0   pass
``mvp_power_est``       5,382  51.1% +246.3   +43.1   +700.6   +30.7   0   pass
``mvp_telemetry_in``    3,467  50.4% +348.7   +44.2   +712.2   +32.9   0   pass
``mvp_window_mon``      3,471  50.5% +798.6   +25.7   +1,069.5 +30.1   0   pass
``mvp_func_eval``       2,271  45.7% +410.3   +54.3   +498.4   +33.1   0   pass
``mvp_held_set``        5,178  5.8%  +442.3   +20.8   +552.8   +23.1   0   pass
``mvp_sensor_fe``       1,585  49.4% +527.1   +33.3   +802.1   +25.5   0   pass
``mvp_throttle_arb``    1,598  55.1% +866.3   +30.1   +1,115.8 +27.8   0   pass
``mvp_droop_det``       305    52.9% +944.9   +24.7   +1,081.6 +24.2   0   pass
``mvp_timebase``        277    59.0% +657.0   +50.0   +844.5   +33.6   0   pass
======================= ====== ===== ======== ======= ======== ======= === ======

Cells are the standard cells of the routed unit without the well taps, and
utilization is the cell area over the core area. Every row comes from
``make pnr`` on the present RTL, budgets and flow settings. The allocator's
row comes from ``make pnr UNIT=mvp_budget_alloc``, run after its last two
RTL changes, which leave its ports and its paths to other units as they
were (``make port-budgets`` gave the same file after the first of them and
was not run after the second). Every other row comes from one run of plain
``make pnr`` on the RTL before those two changes, which touch no other
unit, and in that run the allocator's flow was stopped after global routing
for the first of them.

The register file has the largest die, sized for its 4,151 port bits, and
its detailed routing took the longest: five passes (6,158, 774, 448, 4 and
0 violations) in 92 minutes at four threads, at a peak of 13.1 GB. The
allocator's took five passes (7,798, 852, 437, 16 and 0) in 74 minutes,
at a peak of 11.1 GB. The other units took 5 to 47 minutes each, at a
peak of at most 6.2 GB. That run of ``make pnr`` took 3 hours 50 minutes on eight cores beside
other jobs.
