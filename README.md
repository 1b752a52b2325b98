# Murnavo-PCU

Murnavo-PCU is the droop-response and power-capping controller of a compute
tile of up to 16 cores on one shared voltage rail. It is written in
SystemVerilog for one clock at 575 MHz, with a C++ Verilator testbench. This
is release 1.0, whose ID register reads VERSION 1. Every feature of the
requirements is in the RTL, and the top-level tests run in the default and
minimal builds and at 2 and 7 cores. What is not met or not measured is
listed under Known Issues. The droop path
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
      |   |   +------>|        mvp_throttle_arb         |   |  mvp_dvfs_seq  |--> ratio, rail
      |   |           +---------------------------------+   +----------------+    handshakes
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
- Clock gates on register groups that hold outside their work, and every
  register enable is the condition that loads it. The droop path's positions
  and the sequencer's targets load on configuration write strobes from the
  register file.
- Build options `CURRENT_LIMIT_EN` and `RESIDENCY_EN`, and `NUM_CORES` from
  2 to 16. The top-level tests run at 16, 4, 2 and 7 cores with both options,
  neither, and each one alone.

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
cores with both options (`test-top-default`), 4 cores with neither
(`test-top-minimal`), 2 cores with `CURRENT_LIMIT_EN` only (`test-top-two`)
and 7 cores with `RESIDENCY_EN` only (`test-top-odd`). Each build runs its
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
top-level invariant proof (about fifteen minutes) and two covers. `make synth` synthesizes and times
the full design at 16 cores, and `make synth-hier` does the same with every
unit kept for a cell count per unit. `make gates` prints the generic gate
count of each unit. `make pnr` takes the stock OpenROAD flow through layout
unit by unit: every unit that `mvp_pcu` instantiates is the flow's top in
turn, at `NUM_CORES = 4` in the default build, from the one config
(`syn/config.mk`) and SDC (`syn/constraint.sdc`), at most two at once
(`make pnr UNIT=mvp_dvfs_seq` runs one). The whole design at 4 cores is about
75,000 cells, past the 40,000 up to which a block is laid out whole, and its
last whole layout needed 21.7 GB in detailed routing. A port between two units
takes a budget that splits the flat path as synthesis times it
(`make port-budgets`). `make gls` runs the synthesized 4-core netlist from
unknown state in Icarus over two control periods, and `make gls-top` runs
top-level tests on it in the C++ harness. `make activity` simulates the
generic netlist at 16 cores and prints the share of flop bits enabled per
cycle in steady state.

## Measured Results

Every target of the requirements stands below beside its measured figure and
the make target that printed it, on seed 1. The top-level tests run 100 tests
in each of four builds: 16 cores with both options (default), 4 cores with
neither (minimal), 2 cores with `CURRENT_LIMIT_EN` only and 7 cores with
`RESIDENCY_EN` only.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Droop latency, sample to `stretch_o` and `throttle_o` | within 3 cycles, every time | min 3, max 3 cycles in every build, over 25,325 trips (16 cores), 6,524 (4 cores), 3,737 (2 cores) and 11,106 (7 cores), checked in every test | `make test-top-default`, `-minimal`, `-two`, `-odd` |
| Frequency and voltage invariant in simulation | every cycle | held over 45,679,280 core-cycles at 16 cores, 11,124,312 at 4, 5,561,224 at 2 and 19,531,127 at 7, with the guard band from BOOT_DONE | `make test-top-default`, `-minimal`, `-two`, `-odd` |
| Function evaluator, 2^x, all 65,536 inputs | faithful | 0 not faithful, 16.73% rounded to next-nearest, max error 0.960 ulp | `make test-func-eval` |
| Function evaluator, 1/x, all 65,536 inputs | faithful | 0 not faithful, 15.80% rounded to next-nearest, max error 0.978 ulp | `make test-func-eval` |
| Estimator bit-exact against the model, with leakage, package power and current, averages and energy | bit-exact | 4,365 register values over 93 intervals, each against one value | `make test-top-default` (power_estimator_exact) |
| Energy counter equals the sum of interval estimates | every interval | 410 intervals checked, with two carries into the high half reached from values deposited 200 intervals short of each | `make test-top-default` (power_energy_carry) |
| Granted sum never above the package budget | every control period | every control period of every control test and every allocator run | `make test-top-default`, `make test-alloc` |
| Capping loop, 30% to 100% step, short window 256 us, control period 8 us, 16 cores, limit 165.3 W | peak at most +5%, within 2% in 12 periods, steady mean within 1% below | peak +0.14%, within 2% after 3.5 periods, steady mean -0.78% | `make test-top-default` (control_cap_target) |
| Capping loop, 4 cores, limit 39.8 W | as above | peak +0.08%, within 2% after 3.4 periods, steady mean -0.36% | `make test-top-minimal` (control_cap_target) |
| Capping loop, 2 and 7 cores | as above | 2 cores: peak +0.14%, 3.4 periods, mean -0.36%; 7 cores: peak +0.19%, 3.5 periods, mean -0.75% | `make test-top-two`, `make test-top-odd` (control_cap_target) |
| Enable activity, 16 cores, steady state with no trips | at most 15% of flop bits per cycle | 7.16% of 18,188 flop bits (1,302.9 bits per cycle) | `make activity` |
| Droop latency by SymbiYosys, 2 cores | proved | `stretch_o` and `throttle_o` proved unbounded (PDR) at the top level with both options, and on the droop path in both the default and the minimal build | `make formal` |
| Frequency and voltage invariant by SymbiYosys, 2 cores | proved | proved unbounded (k-induction) on the sequencer with any V/F group the commit check accepts, shadow writes, commits and adoption at any boundary | `make formal` |
| Frequency and voltage invariant at the top level, 2 cores | proved | proved unbounded (k-induction) on `mvp_pcu` with an APB master bound only by the APB4 rules | `make formal-extra` |
| Coverage, top-level tests, default and minimal builds | 90% of lines and branches, and the test plan's cover points | lines 1,291 of 1,293 (99.8%), branches 996 of 1,006 (99.0%), 113 of 113 cover points hit, none excluded | `make coverage` |
| Mutants | 30 one-line faults, each killed or proved, at most two waived | 32 active rows: 27 killed, 3 proved equivalent by eqy (M15, M25, M29), 2 waived as equivalent without proof (M24, M28); 6 rows dropped (3 lines gone, 3 do not build) | `make mutants` |
| Full design at 16 cores, ASAP7, slow corner, before placement | clean at 1,739 ps | 122,876 cells, worst setup slack +83.1 ps, no timing exception, 57 endpoints within 10% of the period | `make synth` |
| Layout, unit by unit at 4 cores, WC and BC corners | every net routed, no router DRC violation, no negative setup or hold slack | 14 of 14 units routed clean at both corners, worst setup +59.1 ps (allocator, WC), worst hold +9.4 ps (register file, BC); twelve on the present RTL and port budgets, the allocator without three sequencer waits that no input reaches, and two on the same RTL with an earlier budget file (design datasheet, *Layout*) | `make pnr` |
| 4-core netlist from unknown state in Icarus | every control output known after reset | every control output known in all 9,265 samples over two control periods | `make gls` |
| 4-core netlist under the top-level harness | one top-level test passes | `dvfs_targets` and `droop_rail` pass, droop latency 3 cycles over 315 trips | `make gls-top` |
| CI: lint, test, elab, formal, coverage and mutants on 8 cores | 30 minutes | passed in 642 s (10 min 42 s) on a clean clone with an empty HOME, with no other work on the machine (953 s in an earlier run beside two layout flows) | `.ci/run` |

Sizes per unit (`make gates`, `make synth-hier`) and the layout of each unit
are in the design datasheet.

## Known Issues

These are open. Each line gives the reason.

- Layout: twelve of the fourteen units were routed clean on the present RTL
  and port budgets, the allocator without three sequencer waits that no
  input reaches (a SymbiYosys miter outside the make targets showed the
  outputs equal). The estimator and held set were routed clean on the same
  RTL with an earlier budget file, because their new runs did not finish in
  time. Layout is unit by unit, so the top's own logic (7 cells) and the
  wiring between units are not laid out, and the port budgets come from the
  synthesis timing of the 4-core netlist.
- `make gls-top` runs the netlist with the platform's combinational cell
  models but its own models of the three sequential cells
  (`syn/seq_cells_verilator.v`), because Verilator updates the platform's
  sequential primitives with blocking assignments and flop-to-flop paths race.
- Coverage: `make coverage` counts Verilator's line and branch points over the
  top-level tests of the default and minimal builds only, so continuous
  assignments, condition terms and toggles are not measured, and the 2-core
  and 7-core builds are not measured at all. Verilator counts a cover point
  once over every instance, so a per-core point shows the event on some core.
  DROOP_COUNT1, DROOP_COUNT2, the residency counters and the energy counter
  reach their ends in the tests only by a deposit from the testbench, because
  counting up to 2^32 takes 7.5 s of block time.
- Formal: every proof runs at two cores. The top-level invariant proof runs
  only in `make formal-extra` (about fifteen minutes), so in CI the
  sequencer-level proof stands for it. The invariant proofs assume the
  rising-table lemma at the ratios the sequencer holds, which `vf_rising.lemma`
  proves on its own. The proofs read a model of the clock-gate cell that must
  be kept in step with the RTL.
- The allocator posts its weight reciprocal without a check of its request
  register, because the leakage unit never requests in two consecutive
  cycles. Three other waits of its sequencer can never be taken, which
  assertions state and `make formal` proves at two cores under the leakage
  unit's spacing as an assumption. They hold the two lines and one of the
  branches that `make coverage` leaves uncovered, and they stay in the RTL
  because the 16-core synthesis without them came out at -98.2 ps on the
  allocator's freed-budget update, against +83.1 ps with them. The allocator
  was laid out without them (design datasheet, *Layout*).
- A collision of the evaluator's two clients in one cycle cannot be seen at
  the ports, so only `make test-func-eval` checks its arbitration.
- Mutants: two survivors are waived as equivalent without an eqy proof (M24
  and M28), the two waivers the requirements allow. M24 depends on the
  datasheet's rule that a reset covers a clock edge, and M28 on the leakage
  unit holding the package power from cycle 558. The eqy proofs of M15, M25
  and M29 rest on the induction step, because eqy's sat strategy checks no
  base case once a partition holds a flop.
- The capping-loop target is met with SHORT_MARGIN at 1/128 of the limit.
  With a margin of 1/256 of the limit the 4-core build's steady mean came out
  0.03% above the limit in that run.
- The granted sum is above the package budget when the leakage at the chosen
  rail code alone is above it. Every ratio is then 0, and the sequencer still
  runs RATIO_MIN. The interface datasheet states this exception to the rule
  that the quantized budgets never sum above the budget, and the tests check
  the rule everywhere else.
- The throttle checker that runs in every top-level test predicts the cap and
  current throttle levels from its own models and compares `throttle_o`
  exactly in 45,235,472 of 45,667,552 core-cycles at 16 cores. The rest lie
  in regs_random_traffic after a random V/F commit whose adoption cycle the
  test does not know, where `throttle_o` is only held at or above the droop
  level. No test writes DWELL in a cycle where the old and new value give
  different outputs, so the cycle from which a DWELL write applies is
  compared but not told apart.
- The clock timeout with a tick of more than one cycle is checked against its
  earliest and latest cycle, because the phase of the shared tick is not seen
  at the ports. The tests of a regulator or clock generator reset on its own
  judge PENDING and TIMED_OUT only up to the acknowledge.
- The mapped cells per unit of `make synth-hier` in the design datasheet
  predate this release's register-file wrapper and were not measured again.
  The allocator's layout is from its RTL without the three sequencer waits
  (see the first item).
