# Murnavo-PCU

Murnavo-PCU is the droop-response and power-capping controller of a compute
tile of up to 16 cores on one shared voltage rail. It is written in
SystemVerilog for one clock at 575 MHz, with a C++ Verilator testbench. This
release is a droop-response and software DVFS controller: register file,
sensor front end, droop detector, throttle arbiter and DVFS sequencer run at
the top level, and the function evaluator is built and tested as a unit.

```
             APB4                     droop_code_i[N]        temp / snapshots
               |                            |                      |
        +------v------+   config    +-------v-------+     +--------v--------+
        | mvp_regfile |------------>| mvp_sensor_fe |     | telemetry, est, |
        |  shadow V/F |             +-------+-------+     | leakage, window,|
        |  weights,   |                     | 4 bits      | capping, alloc  |
        |  limits     |             +-------v-------+     |  (not built)    |
        +--^---+---^--+             | mvp_droop_det |     +--------+--------+
           |   |   |                +-------+-------+              | idle
   status  |   |   | table, targets         | trips                |
           |   |   |                +-------v-----------------------v------+
           |   |   +--------------->|          mvp_throttle_arb            |--> stretch_o[N]
           |   |                    +--------------------------------------+--> throttle_o[N]
           |   |                    +--------------------------------------+--> ratio_o/req[N]
           |   +------------------->|            mvp_dvfs_seq              |--> rail_vcode_o/req
           +------------------------+--------------------------------------+<-- acknowledges
                                    mvp_timebase: 575-cycle interval, control period
```

## Features

- APB4 register file with one wait state on reads and none on writes, a lock
  bit, W1C status with interrupt enables, and three shadow groups (V/F table,
  event weights, limit group) committed by software and adopted at a
  control-period boundary. A pending group's shadow is frozen, and a V/F
  table that is not non-decreasing is refused at commit.
- Droop path per core: three-input majority bubble correction, trip and
  release bit selects at positions computed off the path, two trip levels
  with hysteresis and a release timer, and a fixed three-cycle latency from
  sensor sample to `stretch_o` and `throttle_o`.
- Throttle arbiter per core with four sources by fixed priority, a minimum
  dwell on falls, droop-event counters and limit-residency counters.
- DVFS sequencer with four-phase handshakes on the rail and every core's
  ratio, voltage-first going up and frequency-first going down under a guard
  band, regulator and clock-generator timeouts with a safe state, V/F table
  adoption at a boundary, and a resynchronization after reset that trusts
  only the second acknowledge of each interface.
- Function evaluator for 2^x and 1/x with 16 fraction bits, faithfully
  rounded, three pipeline stages, two clients.
- Build options `CURRENT_LIMIT_EN` and `RESIDENCY_EN`, and `NUM_CORES` from
  2 to 16.

## Layout

| Folder     | Contents                                                  |
|------------|-----------------------------------------------------------|
| `rtl/`     | RTL and the file list `mvp_pcu.f`                         |
| `dv/`      | Unit testbenches, the top-level C++ harness, mutants      |
| `doc/`     | Interface and design datasheets, review table, test plan  |
| `syn/`     | Elaboration check, lint waivers, synthesis and layout     |
| `sw/`      | C register header `mvp_pcu_regs.h`                        |

## Running

The test command, which CI runs through `.ci/run`:

```
make -j"$(nproc)" --output-sync=target lint test elab && make mutants
```

`make synth`, `make pnr` and `make gls` run the reference flow outside CI.
`make synth` synthesizes and times the full design at 16 cores. `make pnr`
takes the stock OpenROAD flow through layout at `NUM_CORES = 4`, from the one
config (`syn/config.mk`) and SDC (`syn/constraint.sdc`), because the full
design is past 40,000 cells. `make gls` starts the synthesized 4-core netlist
from unknown state in Icarus and checks that every control output is known
after reset.

## Measured Results

The figures below were printed by the make targets named, on seed 1.

| Result | Figure | Target |
|---|---|---|
| Droop latency, sample to `stretch_o` and `throttle_o`, 16 cores | min 3, max 3 cycles over 10,321 trips | `make test-top-default` |
| Droop latency, 4 cores, options left out | min 3, max 3 cycles over 3,681 trips | `make test-top-minimal` |
| Frequency and voltage invariant, 16 cores | held over 8,957,808 core-cycles, 8,387,744 of them with the guard band | `make test-top-default` |
| Frequency and voltage invariant, 4 cores | held over 2,141,908 core-cycles, 1,997,632 with the guard band | `make test-top-minimal` |
| 2^x, all 65,536 inputs | 0 not faithful, 16.73% rounded to next-nearest, max error 0.960 ulp | `make test-func-eval` |
| 1/x, all 65,536 inputs | 0 not faithful, 15.80% rounded to next-nearest, max error 0.978 ulp | `make test-func-eval` |
| Function evaluator latency | 3 cycles, one result per cycle | `make test-func-eval` |
| Mutants of the built units | 14 killed, 1 waived as equivalent, 1 dropped (does not build) | `make mutants` |
| Full design at 16 cores, ASAP7, slow corner, before placement | 85,934 cells, worst setup slack +124.4 ps at 1,739 ps | `make synth` |

## Known Issues

These are open. Each line gives the reason.

- Not built yet: telemetry input, power estimator, leakage and current,
  window monitor, capping controller and budget allocator. Their output
  ports are held at their idle values (`snap_req_o`, `snap_ready_o` and
  `shutdown_req_o` low), their RW registers are storage, their RO registers
  read zero and their STATUS bits are never set. The thermal, current and
  cap throttle sources are tied to zero, and automatic mode holds the boot
  ratio on every core.
- The function evaluator is tested as a unit but not instantiated at the top,
  because its clients are not built.
- No clock gate is instantiated. Every register group uses a register enable,
  and the enable-activity target has not been measured.
- The coverage and formal targets and the capping-loop target belong to
  units and releases not built yet and have not been run.
- Size: the full design synthesizes to more cells than the 50,000 to 60,000
  expected for all twelve units, with only the first-release units present
  (85,934 cells, see Measured Results). The sequencer alone came to about
  33,600 generic two-input gates at 16 cores in a unit-level Yosys run, most
  of it per-core table lookups and legality compares. No per-unit breakdown
  of the full netlist has been made.
- When no ratio fits both the old and the new V/F table under the lower
  VMAX, adoption lowers the cores to ratio 0 and raises the rail to ratio 0's
  need, which can exceed that VMAX.
- `apb_paddr_i` to `apb_pslverr_o` is a combinational port-to-port path,
  because write errors are decoded in the access cycle with no wait state.
- Mutant M15 is waived as equivalent (a widened slice truncated to the same
  bits), without an eqy proof. M09 does not build and is dropped.
- CI runs every unit testbench in all its builds and every mutant. On an
  8-core machine `.ci/run` took 5 minutes 3 seconds; a two-core machine may
  take longer than the ten minutes aimed at.
- `make pnr` (stock flow at 4 cores) has been started on a copy of the tree
  and had not finished routing at the time of writing, so the layout targets
  (every net routed, no DRC violation, no negative slack at both corners) are
  not yet shown. `make gls` has been run once, on an earlier 4-core netlist.