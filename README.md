# Murnavo-PCU

Murnavo-PCU is the droop-response and power-capping controller of a compute
tile of up to 16 cores on one shared voltage rail, with an integrated
regulator per core as a build option. It is written in SystemVerilog for one
clock at 575 MHz, with a C++ Verilator testbench. This is release 1.0 with
per-core rails from integrated regulators behind `CORE_RAIL_EN` (on by
default), prepared as release 1.1. Its ID register reads VERSION 2, but
release 1.1 is not called until the synthesized netlist has run again under
the top-level harness (`make gls-top`), which it has not since the last RTL
changes. Synthesis and layout are met (see Measured Results). Every
feature of the requirements and the per-core rails are in the RTL, and the
top-level tests
run in four builds, two with each rail structure. Budget exchange between
compute tiles is specified in the interface and design datasheets and its
protocol is model-checked (`make model`), but its RTL is not part of this
release. What is not
met or not measured is listed under Known Issues. The droop path
takes each core from a sensor trip to a clock stretch in three cycles, the
interval path estimates every core's power each microsecond from 24
activity counts, and the control path holds package power over two windows
and temperature by allocating a budget to per-core frequency ratios and the
rail voltage.

```
        APB4            droop_code_i[N]      snapshots[N]     temp[N]
          |                   |                   |              |
   +------v------+    +-------v-------+   +-------v--------------v------+
   | mvp_regfile |    | mvp_sensor_fe |   |      mvp_telemetry_in       |
   | shadow V/F, |    +-------+-------+   | snapshot engine, thermal    |
   | weights,    |            |           +----+-------------------+----+
   | limits      |    +-------v-------+        | beats             | hot, critical
   +--^---+---^--+    | mvp_droop_det |   +----v--------+          |
      |   |   |       +-------+-------+   |mvp_power_est|          |
      |   |   |               | trips     +----+--------+          |
      |   |   |               |                | dynamic power     |
      |   |   |               |           +----v-------------+  +--v-----------+
      |   |   |               |           | mvp_leak_current |<-| mvp_func_eval|
      |   |   |               |           +----+-------------+  +--^-----------+
      |   |   |               |                | package P, I      |
      |   |   |               |           +----v-----------+       |
      |   |   |               |           | mvp_window_mon |       |
      |   |   |               |           | held set       |       |
      |   |   |               |           +----+-----------+       |
      |   |   |               |                |                   |
      |   |   |               |           +----v--------+   +------+---------+
      |   |   |               |           | mvp_cap_ctrl|<->|mvp_budget_alloc|
      |   |   |               |           +----+--------+   +------+---------+
      |   |   |               | current, thermal, cap             | targets
      |   |   |       +-------v-------------------------+   +------v---------+
      |   |   +------>|        mvp_throttle_arb         |   |  mvp_dvfs_seq  |--> ratio, rail and
      |   |           +---------------------------------+   +----------------+    core regulator
      |   |                                                                       handshakes
      |   |                 stretch_o[N], throttle_o[N]
      +---+-- status, results    mvp_timebase: 575-cycle interval, control period
```

## Features

- APB4 register file with one wait state on reads and none on writes, ready
  and error driven from registers, a lock bit, W1C status with interrupt
  enables, and three shadow groups (V/F table, event weights, limit group)
  committed by software and adopted at a control-period boundary.
- Droop path per core: three-input majority bubble correction, trip and
  release bit selects at positions computed off the path, two trip levels
  with hysteresis and a release timer, and a fixed three-cycle latency from
  sensor sample to `stretch_o` and `throttle_o`.
- Telemetry input: snapshot requests every interval, 24-beat framing with a
  last-beat marker, a programmed first-beat timeout, a total stall limit, a
  drain deadline, a rotating drain order and a discard path, so a slow,
  silent, late or reset wrapper makes only its own core stale. Per-core
  thermal filter with invalid-code rejection, hot trip with hysteresis,
  critical trip and shutdown request.
- Power estimator with one shared 16x12 multiplier for 384 weighted counts,
  the V squared and ratio factors and the scaling. Per-core leakage
  L0 x 2^(a(T - T0) + b(V - V0)) and package current P / V with the function
  evaluator (2^x and 1/x, faithfully rounded). Two window averages, a 64-bit
  energy counter with an atomic read, and a peak-current throttle.
- Capping controller with three PI loops (short and long window power with
  feed-forward, temperature), clamped trims with back-calculation, and a cap
  throttle. Budget allocator that searches the rail code, splits the budget
  by weight over floors and requests, and grants more than the budget only
  when the leakage at the chosen rail code alone is above it.
- DVFS sequencer with four-phase handshakes, voltage-first going up and
  frequency-first going down under a guard band, one shared table search,
  regulator and clock-generator timeouts with a safe state, V/F table
  adoption at a boundary, and a resynchronization after reset. Software
  mode takes CORE_REQ ratios, automatic mode the allocator's targets.
- Per-core rails (`CORE_RAIL_EN`): an integrated regulator per core behind
  the shared rail, with its own handshake (`core_vcode_o`, `core_vreq_o`,
  `core_vack_i`). The sequencer runs three levels per core in the order rail,
  core code, ratio going up and the reverse going down, keeps every core's
  code plus HEADROOM under the rail, freezes only the core whose regulator
  times out (VREG_FAULT), adopts a V/F group under both groups' limits and
  resynchronizes in five steps after reset. The estimator scales each core at
  its own voltage, the leakage unit forms per-core currents, package current
  and the package power at the rail, and the allocator costs every core in
  current with a leakage-current table and searches the rail code from the
  sequencer's rail floor.
- Clock gates on register groups that hold outside their work, and every
  register enable is the condition that loads it. The droop path's positions
  and the sequencer's targets load on configuration write strobes from the
  register file.
- Build options `CURRENT_LIMIT_EN`, `RESIDENCY_EN` and `CORE_RAIL_EN`, and
  `NUM_CORES` from 2 to 16. The top-level tests run in four builds: 16 cores
  with all three options (default), 4 cores with none (minimal), 2 cores with
  `CURRENT_LIMIT_EN` only and 7 cores with `RESIDENCY_EN` and
  `CORE_RAIL_EN`.

## Layout

| Folder     | Contents                                                  |
|------------|-----------------------------------------------------------|
| `rtl/`     | RTL and the file list `mvp_pcu.f`                         |
| `dv/`      | Unit testbenches, the top-level C++ harness, mutants, the enable-activity run |
| `doc/`     | Interface and design datasheets, review table, verification |
| `syn/`     | Elaboration check, lint waivers, synthesis and layout     |
| `sw/`      | C register header `mvp_pcu_regs.h`                        |

## Running

The test command, which CI runs through `.ci/run` in one make call so that
every run shares the job slots:

```
make -j"$(nproc)" --output-sync=target \
  MUTANTS_AFTER="test-top-default test-top-minimal test-top-two test-top-odd" \
  formal coverage test lint elab mutants
```

`make test` runs the unit tests and the top-level tests in four builds: 16
cores with all three options (`test-top-default`), 4 cores with none
(`test-top-minimal`), 2 cores with `CURRENT_LIMIT_EN` only (`test-top-two`)
and 7 cores with `RESIDENCY_EN` and `CORE_RAIL_EN` (`test-top-odd`). Lint
and elab run in the same four builds, and the sequencer's and allocator's
unit tests in both rail structures. Each build runs its
tests in eight shards side by side, and `TOP_TESTS=a,b` runs a named list in
one process. Verilator models are compiled through ccache when it is
installed, with the cache in the build folder. `make format` formats the RTL
with Verible and the aligned-column options of `syn/verible.flags`.
`make formal` runs the SymbiYosys proofs at two cores. `make coverage` builds
the default and minimal builds with line and user coverage, runs every
top-level test, reports the covered share of the RTL's lines and branches
against 90% and the hit count of every cover point, and fails on a cover
point that is neither hit nor excluded. `make mutants` runs every mutant row
on its own copy; under `make -j` each row is a make target of its own, and
without it the rows run in a pool of `JOBS` workers.

These targets run outside CI. `make formal-extra` adds the unbounded
top-level invariant proofs, with the shared rail and with per-core rails
(12 to 25 minutes each in their last runs), and two covers. `make model` runs the two
Murphi models of the budget exchange protocol, installing the Debian
package rumur when it is missing. `make synth` synthesizes and times
the full design at 16 cores with each unit kept as a module and flattened
inside, so that ABC maps each unit on its own, and `make synth-hier` counts
the cells of each unit in that netlist. `make gates` prints the generic gate
count of each unit. `make pnr` takes the stock OpenROAD flow through layout
unit by unit: every unit that `mvp_pcu` instantiates is the flow's top in
turn, at `NUM_CORES = 4` in the default build, from the one config
(`syn/config.mk`) and SDC (`syn/constraint.sdc`), in two lanes: the allocator
and the register file one after the other, because each takes 10 to 13 GB in
detailed routing, and every other unit in the second lane
(`make pnr UNIT=mvp_dvfs_seq` runs one). A unit passes with every net routed,
no router DRC violation, no negative setup or hold slack at either corner and
an input or output delay on every port but the clock. One rule sizes each unit's die
for its cells or, if they need more edge, for its ports
(`syn/die_rule.tcl`). The whole design at 4 cores is about 75,000 cells,
past the 40,000 up to which a block is laid out whole, and its last whole
layout needed 21.7 GB in detailed routing (both figures from a flow run
outside the make targets). A port between two units
takes a budget that splits the flat path as synthesis times it
(`make port-budgets`). `make gls` runs the synthesized 4-core netlist from
unknown state in Icarus over two control periods, and `make gls-top` runs
top-level tests on it in the C++ harness. `make activity` simulates the
generic netlist at 16 cores and prints the share of flop bits enabled per
cycle in steady state.

## Measured Results

Every target of the requirements stands below beside its measured figure and
the make target that printed it, on seed 1. The top-level tests run in four
builds: 16 cores with all three options (default, 118 tests), 4 cores with
none (minimal, 102 tests), 2 cores with `CURRENT_LIMIT_EN` only (102 tests)
and 7 cores with `RESIDENCY_EN` and `CORE_RAIL_EN` (118 tests).

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Droop latency, sample to `stretch_o` and `throttle_o` | within 3 cycles, every time | min 3, max 3 cycles in every build, over 25,705 trips (16 cores), 6,546 (4 cores), 3,749 (2 cores) and 11,498 (7 cores), checked in every test, and in each of the six phases of a three-level transition (rail_trip_each_phase) | `make test-top-default`, `-minimal`, `-two`, `-odd` |
| Frequency and voltage invariant in simulation | every cycle | held over 72,568,704 core-cycles at 16 cores, 12,728,228 at 4, 6,341,098 at 2 and 30,960,447 at 7, with the guard band from BOOT_DONE; with per-core rails the frequency part is checked at each core's own code | `make test-top-default`, `-minimal`, `-two`, `-odd` |
| Headroom part of the invariant, per-core rails | every cycle | each core's code plus HEADROOM under the rail in all 72,568,704 core-cycles at 16 cores and 30,960,447 at 7, on the plants' real operating point and on the acknowledged codes at the ports | `make test-top-default`, `-odd` |
| Function evaluator, 2^x, all 65,536 inputs | faithful | 0 not faithful, 16.73% rounded to next-nearest, max error 0.960 ulp | `make test-func-eval` |
| Function evaluator, 1/x, all 65,536 inputs | faithful | 0 not faithful, 15.80% rounded to next-nearest, max error 0.978 ulp | `make test-func-eval` |
| Estimator bit-exact against the model, with leakage, package power and current, averages and energy | bit-exact | 5,325 register values over 93 intervals (power_estimator_exact), and 4,912 over 59 intervals with 16 different core codes in one interval, each core's CURRENT included (power_core_codes_exact), default build with per-core rails | `make test-top-default` |
| Energy counter equals the sum of interval estimates | every interval | 412 intervals checked, with two carries into the high half reached from deposited values (power_energy_carry), and 59 intervals with per-core rails (power_core_codes_exact) | `make test-top-default` |
| Granted sum never above the package budget | every control period | every control period of every control test and every allocator run; 49 control periods bit-exact against the model with per-core rails (control_alloc_exact) | `make test-top-default`, `make test-alloc` |
| Allocator run with per-core rails, 16 cores, table build included | within a control period of three intervals (1,725 cycles) | worst run 1,451 cycles, with MF handed over in cycle start + 7N + 166 of every run | `make test-alloc` |
| Capping loop, 30% to 100% step, short window 256 us, control period 8 us, 16 cores, per-core rails, limit 198.8 W | peak at most +5%, within 2% in 12 periods, steady mean within 1% below | peak +0.30%, within 2% after 2.2 periods, steady mean -0.81% | `make test-top-default` (control_cap_target) |
| Capping loop, 7 cores, per-core rails, limit 87.9 W | as above | peak +0.30%, within 2% after 2.1 periods, steady mean -0.59% | `make test-top-odd` (control_cap_target) |
| Capping loop, shared rail, 4 cores (limit 39.8 W) and 2 cores (limit 20.0 W) | as above | 4 cores: peak +0.08%, 3.4 periods, mean -0.36%; 2 cores: peak +0.14%, 3.4 periods, mean -0.36% | `make test-top-minimal`, `make test-top-two` (control_cap_target) |
| Capping loop at the reset LEAK_L0, LEAK_COEF and LEAK_REF (COEF_V 0), plant leakage independent of voltage, limit 6.25 W per core (100 W at 16 cores), gains at reset | as above, steady mean over intervals 300 to 560 after the step | 16 cores: peak +0.35%, 4.6 periods, mean -0.82%; 7 cores: peak -0.03%, 4.6 periods, mean -0.81%; 4 cores: peak -0.48%, 5.6 periods, mean -0.80%; 2 cores: peak -0.47%, 5.6 periods, mean -0.81% | `make test-top-default`, `-odd`, `-minimal`, `-two` (control_cap_target_reset_leak) |
| Enable activity, 16 cores, default build with per-core rails, steady state with no trips | at most 15% of flop bits per cycle | 6.35% of 22,922 flop bits (1,455.4 bits per cycle) | `make activity` |
| Droop latency by SymbiYosys, 2 cores | proved | `stretch_o` and `throttle_o` proved unbounded (PDR) at the top level with both options and the shared rail, and on the droop path in both the default and the minimal build | `make formal` |
| Frequency and voltage invariant by SymbiYosys, 2 cores, shared rail | proved | proved unbounded (k-induction) on the sequencer with `CORE_RAIL_EN = 0`, any V/F group the commit check accepts, shadow writes, commits and adoption at any boundary | `make formal` |
| Both invariant parts by SymbiYosys, 2 cores, per-core rails | proved | proved unbounded (k-induction) on the sequencer with `CORE_RAIL_EN = 1`, any group the commit check accepts, free shadow writes, commits, boundaries, timeouts and VREG_FAULT bits, plants bound only by the handshake rules | `make formal` (dvfs_rails.prove) |
| Frequency and voltage invariant at the top level, 2 cores | proved | proved unbounded (k-induction) on `mvp_pcu` with an APB master bound only by the APB4 rules, for both parts of the invariant with per-core rails (dvfs_top_rails.prove, 705 s); with the shared rail (dvfs_top.prove) proved in 1,457 s with the earlier model of the commit check, and **not decided** with the present one in runs cut off at 1,800 s and 3,600 s under load (Known Issues) | `make formal-extra` |
| Coverage, top-level tests, default and minimal builds | 90% of lines and branches, and the test plan's cover points | lines 1,653 of 1,665 (99.3%), branches 1,337 of 1,349 (99.1%), 144 of 144 cover points hit (every sequencer rule, fault, adoption and resynchronization step, and the allocator's rail floor among them), none excluded; the default build has per-core rails and the minimal build the shared rail | `make coverage` |
| Mutants | 30 one-line faults, each killed or proved, at most two waived | 44 active rows (eight over the sequencer's and register file's per-core-rail lines, four placed on the allocator's rules for falling cost): 39 killed, 4 proved equivalent by eqy (M15, M25, M29, M42), 1 waived as equivalent without proof (M28); 6 rows dropped (3 lines gone, 3 do not build) | `make mutants` |
| Full design at 16 cores, ASAP7, slow corner, before placement | clean at 1,739 ps | met: 179,851 cells with each unit kept, worst setup slack +118.3 ps in the allocator's H table build; the sequencer's worst slack is +164.5 ps | `make synth` |
| Layout, unit by unit at 4 cores, WC and BC corners | every net routed, no router DRC violation, no negative setup or hold slack | met for all fourteen units, every port constrained: worst WC setup +34.2 ps (allocator), worst BC hold +6.9 ps (register file), DRC 0 and no unrouted net in every unit; the allocator from `make pnr UNIT=mvp_budget_alloc` after its last change, the other thirteen from one plain `make pnr` on RTL that differs only in the allocator (design datasheet, *Layout*) | `make pnr` |
| 4-core netlist from unknown state in Icarus | every control output known after reset | every control output known, the core regulator outputs included, in all 9,265 samples over two control periods, on the netlist with the sequencer's adoption switch formed from registers and before the allocator's last two changes (not rerun since) | `make gls` |
| 4-core netlist under the top-level harness | one top-level test passes | `dvfs_targets`, `droop_rail`, `rail_targets_order` and `control_cap_throttle_cycle` pass on the default build at 4 cores with per-core rails, droop latency 3 cycles over 323 trips, both invariant parts held, 14 cap level changes in their exact cycle, on an earlier netlist (not rerun since the last changes to the sequencer and the allocator) | `make gls-top` |
| CI: lint, test, elab, formal, coverage and mutants on 8 cores | 30 minutes | passed in 1,328 s (22.1 min) on a clean clone of the commit before this figure was written in, with an empty environment and no layout running (757 s on an earlier RTL with no other load); an earlier full run failed once on formal-alloc-prove_rail, cut off at 1,200 s beside two layout runs, because ABC's pdr gives each property a slice of wall-clock time and its path on `a_table_queue` varied with load | `.ci/run` |

Sizes per unit (`make gates`, `make synth-hier`) and the layout of each unit
are in the design datasheet.

## Known Issues

These are open. Each line gives the reason.

- `make synth` meets the clock by 118.3 ps in the allocator. Its figures
  move by up to 181 ps between RTL revisions that leave a path alone,
  because ABC maps each unit as a whole, so a later revision can miss
  again. See the design datasheet, *Size and Timing*.
- The sequencer's adoption rules take a handshake as quiet when its request
  is low and its acknowledge was low in the cycle before. That equals idle
  only while every acknowledge follows the four-phase rules of the interface
  datasheet (an acknowledge never rises with its request low), which
  assertions in `mvp_dvfs_seq` check after BOOT_DONE. An acknowledge that
  falls in a boundary cycle holds the adoption to the next boundary.
- Layout is unit by unit, so the top's own logic (24 cells) and the wiring
  between the units are not laid out. The register file's and the
  allocator's rows of the layout table come from two separate runs (plain
  `make pnr`, and `make pnr UNIT=mvp_budget_alloc` after the allocator's last
  two changes), as the design datasheet's *Layout* says.
- With per-core rails a core's cost can fall as its ratio rises (leakage
  current falls with the code at the reset LEAK_COEF). The fit and the final
  check's step-down are then a search over the bits of the ratio, which keeps
  every core at or above its base and within its target but can stop below
  the highest ratio the target would buy. The step-down happens only under a
  floor conflict with the budget below MF, or with MF saturated.
- With per-core rails a core at ratio 0 is costed at zero, leakage included,
  as in release 1.0, so the granted sum is never above the budget and the
  release 1.0 exception does not arise. The cores still run at RATIO_MIN and
  draw their leakage, which the minimum feasible budget covers.
- The held temperature factors and the rail floor have no register, so the
  top-level control tests rebuild them from the leakage registers, the
  temperatures and the active group, and no top-level control test compares
  an allocation with a faulted core regulator or clock (a raised rail floor)
  with the model. `make test-alloc` covers the rail floor at the unit.
- One per-core-rail timing point is not seen at the ports and is not told
  apart at the top level: a core-regulator timeout pulse in the same cycle as
  a software clear of its VREG_FAULT bit. rail_review_p2b judges "adopted" and "stays pending"
  from the datasheet's adoption rules for a group that the faulted core fits
  and one it does not, and both outcomes are seen in every run so far.
- `make gls-top` runs the netlist with the platform's combinational cell
  models but its own models of the three sequential cells
  (`syn/seq_cells_verilator.v`), because Verilator updates the platform's
  sequential primitives with blocking assignments and flop-to-flop paths race.
- Coverage: `make coverage` counts Verilator's line and branch points over the
  top-level tests of the default and minimal builds only, so continuous
  assignments, condition terms and toggles are not measured, and the 2-core
  and 7-core builds are not measured at all. A module that a build option
  leaves out is measured in the build that has it. Verilator counts a cover
  point once over every instance, so a per-core point shows the event on some
  core. DROOP_COUNT1, DROOP_COUNT2, the residency counters and the energy
  counter reach their ends in the tests only by a deposit from the testbench,
  because counting up to 2^32 takes 7.5 s of block time. The lines left uncovered are the
  allocator's waits (below), the default arm of its sequencer's phase case,
  two saturation arms of the allocator, and a boot-state ranking function of
  the sequencer that only its proof invariants call.
- Formal: `dvfs_top.prove` (the shared-rail top-level invariant, `make
  formal-extra`) is not decided on the present proof environment. The
  sequencer proofs' model of the commit check now follows the datasheet's
  commit rules exactly, in ten bits, and the proof's induction step was
  still running when its runs were cut off at 1,800 s and 3,600 s, beside
  two layout runs and a load of about 15. It passed in 1,457 s with the
  earlier model, whose one difference was an active-group check that could
  wrap. The per-core-rail top-level proof and every sequencer proof pass on
  the present environment.
- Formal: every proof runs at two cores. The two top-level invariant proofs
  (shared rail and per-core rails) run only in `make formal-extra`, 12 to
  25 minutes each, so in CI the sequencer-level proofs stand for them.
  Under a load of about 30 on eight cores the two sequencer proofs once took
  1,255 s and 1,180 s, against the 1,200 s limit of a run, which fails them;
  at a load of 8 to 15 they took 467 s and 389 s. The covers of `make
  formal-extra` reach their points on the present RTL: a full rise and fall
  of the rail at step 39 in 164 s (`make formal-dvfs_seq.cover_fixed`) and
  an adoption that changes the V/F group at step 35 in 161 s (`make
  formal-dvfs_seq.cover_free`). The invariant proofs
  assume the rising-table lemma at the ratios the sequencer holds, which
  `vf_rising.lemma` proves on its own. The proofs read a model of the
  clock-gate cell that must be kept in step with the RTL. The per-core-rail
  proof's lemmas on the core regulator unit's internals are bound in from
  `dv/formal/mvp_fv_vreg_lemmas.sv`, because Verilator resolves no
  hierarchical name below the sequencer's rail generate block.
- The allocator posts its weight reciprocal without a check of its request
  register, because the leakage unit never requests in two consecutive
  cycles. Three other waits of its sequencer can never be taken. Without
  per-core rails assertions in the sequencer state this and `make formal`
  proves it at two cores under the leakage unit's spacing as an assumption.
  With per-core rails `make formal` proves the first two unbounded at two
  cores (`formal-alloc-waits-prove`, with the datapath results that steer
  the sequencer cut to free values) and the third through
  `formal-alloc-prove_rail`, and two reach tasks show that both decision
  points are reached. The cover search for the two waits
  (`formal-alloc-waits-cover`, outside CI) ended without an answer when its
  solver stopped at cycle 189. They hold the two lines and one of the
  branches that `make coverage` leaves uncovered in it, and they stay in the
  RTL because the 16-core synthesis without them came out at -98.2 ps on the
  allocator's freed-budget update, against +83.1 ps with them (release 1.0).
  The per-core-rail allocator's latest cycle of publication in the design
  datasheet is measured, not proved. MF is handed over in one fixed cycle,
  start + 7N + 166, with an assertion that it is ready by then; in the
  bench's case with the leakage unit's requests packed back to back it is
  ready one cycle before.
- A collision of the evaluator's two clients in one cycle cannot be seen at
  the ports, so only `make test-func-eval` checks its arbitration.
- Mutants: one survivor is waived as equivalent without an eqy proof (M28),
  which depends on the leakage unit holding the package power from cycle 558.
  M24, waived in release 1.0, is killed in the default build with per-core
  rails; its waiver stays for the shared-rail estimator, where it depends on
  the datasheet's rule that a reset covers a clock edge. The eqy proofs of M15, M25,
  M29 and M42 rest on the induction step, because eqy's sat strategy checks
  no base case once a partition holds a flop.
- The capping-loop target is met with SHORT_MARGIN at 1/128 of the limit.
  With a margin of 1/256 of the limit the 4-core build's steady mean came out
  0.03% above the limit in a release 1.0 run. At the reset gains, KI 0, the
  loop settles below its setpoint by the proportional offset, so the steady
  mean of control_cap_target_reset_leak (-0.80% to -0.82%) is less than 0.2%
  inside the 1% band. Only seed 1 is measured.
- The throttle checker that runs in every top-level test compares
  `throttle_o` exactly in 72,200,464 of 72,555,200 core-cycles at 16 cores,
  and the cap level change in its exact cycle in every build (185 changes at
  16 cores, 175 at 7, 156 at 4 and 122 at 2).
  The rest lie in regs_random_traffic after a random V/F commit whose
  adoption cycle the test does not know, where `throttle_o` is only held at
  or above the droop level. No test writes DWELL in a cycle where the old and
  new value give different outputs, so the cycle from which a DWELL write
  applies is compared but not told apart.
- The clock and core-regulator timeouts with a tick of more than one cycle
  are checked against their earliest and latest cycle, because the phase of
  the shared tick is not seen at the ports. The tests of a regulator or clock
  generator reset on its own judge PENDING and TIMED_OUT only up to the
  acknowledge.
- Budget exchange between compute tiles is specified in the interface and
  design datasheets, and its protocol passes both Murphi models
  (`make model`), but it has no RTL, no `EXCHANGE_EN` parameter and no
  ports in this release. The three-bit epoch holds only under two rules the
  datasheet gives under *Exposures* (EXCH_TIME.TIMEOUT at least the RESYNC
  rotation bound, which the hardware is to enforce, and software waiting
  EXCH_TIME.TIMEOUT intervals before it enables exchange again).
- The allocator was reduced from 45,920 to 42,549 cells at 16 cores with its
  hierarchy kept, in syntheses of the allocator alone outside the make
  targets (design datasheet, *Control Path*). `make synth-hier` counts
  38,517 in the design with each unit kept. Reading the H table
  over two cycles would take the worst run to about 1,900 cycles, past the
  1,725 of a control period of three intervals, counted from the sequence and
  not simulated. The table build's and the current budget's multipliers
  (about 1,700 and 1,400 cells) could move onto other multipliers, which was
  not done.
- The four-core build with per-core rails does not ship and CI does not run
  it. rail_activity_spread, which takes its budget from the model so that
  the cores' codes differ, passed in it on seeds 1 to 5, with the build
  given on the make command line.
