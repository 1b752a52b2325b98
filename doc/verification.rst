.. ============================================================================
.. verification.rst : testbenches, tests and test plan
.. ============================================================================

#################################
Murnavo-PCU Verification Datasheet
#################################

.. sectnum::

The block is verified at two levels. The hardest units have testbenches of
their own, each with an independent model written from the interface
datasheet. The whole block is run in a C++ Verilator harness with plant
models and a transaction-level reference model. Every run starts from random
initial state with assertions on and a fixed seed, and a failing check makes
its make target fail.

Unit Testbenches
================

The unit testbenches are listed below.

================== ================== ============================================
Target             Unit               What it checks
================== ================== ============================================
``test-regfile``   ``mvp_regfile``    Reset value and access type of every
                                      register, every PSLVERR case, lock, commit
                                      and adoption timing (a commit in the
                                      boundary cycle, a group written across a
                                      boundary without commit), V/F commit
                                      refusal, status set against clear, reset in
                                      mid-access, an access in the first cycle
                                      after reset. Four builds: 16 and 3 cores,
                                      both option settings.
``test-droop``     sensor front end,  Every single and double bubble around the
                   droop detector,    transition, all-ones and all-zeros codes,
                   throttle arbiter   levels and offsets at both ends, release
                                      timing, level writes in mid-droop, dwell,
                                      cause, counters and clear collisions, side
                                      path. Latency from sample to both outputs
                                      on random stimulus. Both builds.
``test-dvfs-seq``  ``mvp_dvfs_seq``   Random acknowledge latencies, acknowledges
                                      that never come or come late, fault clear,
                                      table update during a transition, the
                                      no-legal-ratio adoption, mode switch in
                                      mid-transition, new targets during a rise,
                                      reset in mid-transition with acknowledges in
                                      flight, the guard-band case and the late
                                      acknowledge after reset. 2, 4 and 16 cores.
``test-func-eval`` ``mvp_func_eval``  All 65,536 inputs of 2^x and 1/x against
                                      double precision, fixed latency, order and
                                      tags, with both clients colliding.
================== ================== ============================================

Top-Level Harness
=================

The harness in ``dv/top`` drives ``mvp_pcu`` through an APB4 master and
runs these plant models, which keep running through reset:

* a regulator that slews toward the requested code and acknowledges when it
  arrives, with delay, never and late modes,
* a clock generator per core with acknowledge latency, never and late modes,
* core power from activity, voltage and frequency, and a thermal RC per core,
* the rail's second-order droop response to current steps, which drives every
  core's 63-bit sensor code, with bubbles, all-ones and all-zeros injected,
* snapshot responders that are prompt, slow, silent, stalled or saturated.

Two checkers run in every test. The droop checker feeds every sample of
every core to the reference model and compares ``stretch_o`` and
``throttle_o`` three cycles later, and it records the latency of every trip.
The invariant checker compares each core's real ratio with the real rail
code of the plants every cycle, against the bare table code (the
requirement) and against the table code plus the guard band (the interface
datasheet, from BOOT_DONE). A cycle watchdog fails any run that does not
finish.

The top-level tests run in ``test-top-default`` (16 cores, both options) and
``test-top-minimal`` (4 cores, both options left out).

========================== ===================================================
Test                       Purpose
========================== ===================================================
droop_rail                 Trips from rail current steps with sensor noise
droop_dvfs                 Trips while the sequencer moves ratios and rail
droop_apb                  Trips during APB writes to the droop registers
droop_codes                Bubbled, all-ones and all-zeros codes, saturated
                           positions
droop_release              Release time and dwell, expected cycles by hand
droop_reset                Reset in mid-droop, access in the first cycle after
dvfs_trip_mid_transition   Trip in the middle of a frequency transition
dvfs_targets               Software requests with clamping
dvfs_random                Random targets with slew and acknowledge delays
dvfs_reg_fault             Regulator acknowledge that never comes, safe state,
                           fault clear and late acknowledge
dvfs_clk_fault             Clock acknowledge that never comes, rail held
dvfs_reset_mid_transition  Reset with plants running, resynchronization
dvfs_table_update          V/F table commit and adoption during transitions
dvfs_reset_below_boot      Reset after a table that left the rail below the
                           boot ratio's need
plants_models              Plant models on their own
regs_*                     Reset values, access types, PSLVERR cases, lock,
                           commit timing, pending refusal, V/F refusal, status
                           and interrupt, counter clear, droop status timing,
                           automatic mode, TIME, random traffic against the
                           model, reset in mid-access and mid-traffic, access
                           in the first cycle after reset
========================== ===================================================

Assertions
==========

Every module carries concurrent assertions through the macros in
``mvp_assert.svh``. The top level asserts per core that a stage-one trip
reaches ``stretch_o`` and ``throttle_o`` two cycles after stage one, which is
three cycles after the sample. The sequencer asserts the frequency and voltage
invariant with the guard band for every core, the four-phase rules on every
handshake, and no rise under a regulator fault or during adoption.

Mutants
=======

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to its own
copy of the source and runs the row's test there. The rows are deliberate
test bugs. They are drawn by ``dv/mutants/draw.py`` with ``shuf`` from a fixed
source, per unit, half in control logic. The table holds the share of the
built units, and rows for later units are added by later draws.

Test Plan for Later Units
=========================

The units not yet built will be tested against these cases.

* Telemetry input: every core answering at the last allowed cycle with stalls
  at the limit and one past it, a core that never answers, counts saturated at
  full activity, a reset in mid-snapshot with ``snap_last_i`` realigning the
  framing, and one slow core with the drain order rotating so that no healthy
  core is stale in every interval.
* Estimator: activity sums bit-exact against the model, through registers.
* Window monitor: energy read pairs in every cycle around a low-half carry,
  and the energy counter equal to the sum of interval estimates.
* Capping controller: the capping-loop target run, with its limit stated.
* Allocator: the three granted-sum cases of the design review in its own
  testbench, the two-pass case that walked ratios down with budget unused,
  a limit below the sum of core floors, and the sum checked every period.
* Cover points: every STATUS bit set, every throttle cause, every sequencer
  state, adoption with and without the cap, each timeout.
