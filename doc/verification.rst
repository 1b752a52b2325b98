.. ============================================================================
.. verification.rst : testbenches, tests and test plan
.. ============================================================================

##################################
Murnavo-PCU Verification Datasheet
##################################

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

================== ====================== ==============================================================
Target             Unit                   What it checks
================== ====================== ==============================================================
``test-regfile``   ``mvp_regfile``        Reset value and access type of every register, every PSLVERR
                                          case, lock, commit and adoption timing, collisions of setup
                                          and access with an adoption, a lock or a commit, the V/F
                                          commit check including ratio 0 across both groups, status set
                                          against clear, clock-gated sampling, reset in mid-access and
                                          an access in the first cycle after reset. A Yosys check that
                                          no input port reaches ``apb_pready_o`` or ``apb_pslverr_o``.
                                          Six builds, named by ``NUM_CORES`` and the three options in
                                          order: 16_1_1_1, 16_0_0_0, 3_1_0_0, 3_0_1_1, 7_0_1_1 and
                                          2_1_0_1, each with its own port check.
``test-droop``     sensor front end,      Every single and double bubble around the transition, all-ones
                   droop detector,        and all-zeros codes, levels and offsets at both ends, release
                   throttle arbiter       timing, level writes in mid-droop, dwell, cause, counters and
                                          clear collisions, side path. Latency from sample to both
                                          outputs on random stimulus. Both builds.
``test-dvfs-seq``  ``mvp_dvfs_seq``       Random acknowledge latencies, acknowledges that never come or
                                          come late, fault clear, table update during a transition,
                                          adoption caps, mode switch in mid-transition, new targets
                                          during a rise, targets moving in every cycle of a rail
                                          decrease, the clock-timeout window for CLK_TIMEOUT from 1 to
                                          4,000, reset in mid-transition with acknowledges in flight,
                                          the guard-band case and the late acknowledge after reset,
                                          DVFS_TIMEOUT written while a request waits
                                          (test_timeout_writes), and the configuration strobe cycle by
                                          cycle, with ``CORE_RAIL_EN = 0`` and the rail floor compared
                                          with the need of RATIO_MIN. The cycle of ADOPTING against the
                                          adoption rule, with a ratio acknowledge falling in the
                                          boundary cycle of a pending adoption at least once
                                          (test_adoption_ack_at_boundary). 2, 4 and 16 cores.
``test-dvfs-seq``  ``mvp_dvfs_seq`` with  Core regulator responders with their own latencies, silent
(rails bench)      ``CORE_RAIL_EN = 1``   or late. Both invariant parts per core in every cycle on the
                                          ports and on the plants, with the regulators at their worst
                                          point of a slew, and under both groups once a core meets them
                                          during an adoption. The six rules at every new request against
                                          the cycle that decided it, so the order rail, core regulator,
                                          ratio going up and the reverse going down. Rail, core
                                          regulator and clock timeouts with their windows, VREG_STATUS,
                                          a frozen core beside cores that carry on, adoption with a
                                          HEADROOM change and with a timed-out core regulator, the five
                                          resynchronization steps with two handshakes each, the plants
                                          legal under the group of before a reset up to the ratio step,
                                          targets rising again while a core code or rail decrease is
                                          outstanding, a ratio rise that the acknowledged core code
                                          covers issued while a core code rise of the same core is
                                          outstanding (test_ratio_rise_beside_code_rise), targets and
                                          the rail floor, and no rail rise
                                          above the lower VMAX while adopting. Random groups are drawn
                                          from those the commit check accepts. At the limit of the
                                          ratio 0 check, with 104 of the reset group and a VMAX of 120,
                                          HEADROOM 17 and 20 are refused and a group with HEADROOM 16
                                          is adopted and left again for the reset group
                                          (test_adoption_ratio_zero). 2, 4 and 16 cores.
``test-func-eval`` ``mvp_func_eval``      All 65,536 inputs of 2^x and 1/x against double precision,
                                          fixed latency, order and tags, with both clients colliding.
``test-alloc``     ``mvp_budget_alloc``   Every output against the control model with the real
                   with the evaluator     evaluator: floors of 5 with weights 99 to 1, weight sum 3,
                                          ratio 30 held over periods, the top-code case, steep leakage,
                                          a floor conflict, a run cut off by the next start, 16 restarts
                                          behind an evaluator request still waiting, and random runs,
                                          with the granted sum at or below the budget in every run. The
                                          leakage client never requests in two cycles running, as the
                                          leakage unit does. 2, 4 and 16 cores, two seeds.
``test-alloc``     ``mvp_budget_alloc``   Every output against the bench's own model of the interface
(rails bench)      with per-core rails    datasheet's allocation in current, with the real evaluator:
                                          the H table at COEF_V zero, negative and steep, HEADROOM zero
                                          and large, budgets below MF and floors above the budget, MF
                                          rounded up, a faulted core's rail floor at 232, the worst run
                                          with a table build and the heaviest leakage load, the leakage
                                          requests of two intervals back to back before MF, runs cut
                                          off by the next start, and random runs. The random runs draw
                                          COEF_V so that the leakage current falls as the code rises in
                                          part of them. Two directed cases pick, with the model, inputs
                                          whose cost falls with the ratio: runs where the fit's base
                                          rule, the trial rule and the final check's bit search decide
                                          (falling_cost), and runs where the limit of the freed budget
                                          changes the result, with sums past 2^21 at 4 and 16 cores
                                          (freed_limit). The bench counts each of these and fails a seed
                                          with none. In every run MF is handed over in cycle
                                          start + 7N + 166, the target set is published within the
                                          datasheet's latest cycle and within 1,725 cycles, the granted
                                          sum is at or below the budget, every ratio is legal at the
                                          chosen rail, and no ratio is below its base when the floors
                                          hold or the budget covers an unsaturated MF. 2, 4 and 16
                                          cores, two seeds.
================== ====================== ==============================================================

Top-Level Harness
=================

The harness in ``dv/top`` drives ``mvp_pcu`` through an APB4 master and
runs these plant models, which keep running through reset:

* a regulator that slews toward the requested code and acknowledges when it
  arrives, with delay, never and late modes, and a reset of its own for a set
  number of cycles that loses a request,
* a clock generator per core with acknowledge latency, never and late modes,
  and the same reset of its own,
* with per-core rails, a core regulator per core fed from the rail, with its
  own slew, acknowledge latency and dropout, the same never, late and reset
  modes, and an output at the lower of its code and the real rail less the
  dropout (2 to 5 codes at random),
* core power from activity, voltage and frequency, and a thermal RC per core,
  at the core regulator's output with per-core rails and at the rail without,
* the rail's second-order droop response to current steps, which drives every
  core's 63-bit sensor code, with bubbles, all-ones and all-zeros injected.
  With per-core rails each sensor sees its core's own voltage and tracks it,
* a snapshot wrapper per core that latches its counts at the request, keeps
  one waiting snapshot, and can be prompt, slow by a set delay, silent,
  stalled, saturated, reset on its own after a set beat, late in every
  interval or misframed, and can be held in a reset of its own for a set
  number of cycles,
* a thermal sensor per core with a valid strobe at a set period, forced
  temperatures and injected invalid codes.

Register offsets, masks and reset values come from the C header
``sw/mvp_pcu_regs.h``. The checkers below run in every test, the port view
in the builds with per-core rails.

* The droop checker feeds every sample of every core to the reference model
  and compares ``stretch_o`` three cycles later in every cycle. It merges the
  droop request with the other three throttle sources by the priority and
  dwell rules of the interface datasheet and compares ``throttle_o`` in
  every cycle, and LEVEL, CAUSE and STRETCH at every THROTTLE_STATUS read.
  It records the latency of every trip.
* The invariant checker compares each core's real ratio with its real
  voltage code every cycle, against the bare table code and against the
  table code plus the guard band (from BOOT_DONE). The real ratio is the
  higher of the clock generator's present, latched and requested ratio, and
  the real voltage the lower of the regulator's present, latched and
  requested code, of the core regulator with per-core rails and of the rail
  without. With per-core rails it also checks the headroom part in every
  cycle: each core's highest core code (present, latched or requested) plus
  HEADROOM at or below the lowest real rail code. Until the switch of an
  adoption is seen either V/F group may hold, and in the resynchronization
  the lower of the tables and of the HEADROOM values before and after the
  reset apply. Each test prints the core-cycles checked for each part, and
  ``test-top-*`` sums them over the shards.
* With per-core rails a port view runs from BOOT_DONE. It takes the
  acknowledged rail code, core codes and ratios from the handshake ports and
  checks both parts on them with the codes requested in each cycle. It
  fails a core code rise issued while a lower rail request is outstanding or
  above the acknowledged rail less HEADROOM, and a ratio rise issued while a
  lower core code request is outstanding or above the acknowledged core
  code.
* The handshake checker holds every request's code until its acknowledge,
  fails a withdrawn request and a request raised while its acknowledge is
  high, on the rail, every clock and, with per-core rails, every core
  regulator. It follows the resynchronization at the ports, two handshakes
  per step: the rail at 240, with per-core rails every core code at 232,
  every ratio at 8, with per-core rails every core code at 120, then the
  rail at the boot code (128 with per-core rails, 120 without). Without
  per-core rails it fails any cycle with ``core_vreq_o`` or ``core_vcode_o``
  not zero.
* The telemetry model predicts ``snap_req_o`` and ``snap_ready_o`` of every core
  every cycle, the drained and discarded beats, the stall counts and each
  core's stale flag, and the thermal filter, trips, shutdown and thermal
  throttle. It takes FIRST_BEAT_TIMEOUT and STALL_LIMIT as they are in
  cycle 0 of each interval and TEMP_FILTER_SHIFT as it is in the cycle of
  each code, and it counts a stall from the first beat presented, whether or
  not that beat was taken.

Two more checkers run in the tests of their own paths.

* The interval model computes the activity sums, dynamic power, leakage,
  package power and current, averages, energy and held set from the drained
  counts and the cycle-0 operating point, and checks the result registers
  it is asked to. The operating point is the one RAIL_STATUS.ACK_CODE and
  DVFS_STATUS.ACK_RATIO show in cycle 0, taken from the handshake ports:
  each acknowledged code is the code on the port in the first cycle with
  the acknowledge and its request high, and reads from the next cycle, also
  during the resynchronization. Each interval is checked against that one
  point. An interval whose snapshots, stale sums or temperatures are not
  known is left unchecked, and the current throttle then follows the port.
* The control model computes the minimum feasible budget, the three loops,
  the budget and the allocation from the held set, and checks GRANTED_SUM
  at or below BUDGET in every control period of every control test.

The droop checker takes the thermal request from the telemetry model, and
DWELL, CURRENT_LEVEL and HOT_THROTTLE as written up to the cycle before,
because a write reaches the arbiters in the cycle after its access cycle. It
predicts the two package-wide requests in every test with its own instances
of the interval and control models, which it feeds from the ports and the
register writes without reading a register. The interval model takes the
operating point as above and gives the current throttle from cycle 561 of
each interval. The capping run of a boundary b starts in cycle t = b + D,
with D from the interface datasheet's table for the build's core count. On
the shared rail D also depends on the CORE_REQ weights of cycle b + 1, and
with per-core rails it is 7N + 167 whether or not the run builds the H
table. The cap request changes in cycle t + 8 and in no other, and the
checker compares it in that one cycle in every build. The control model
gives the new level from the held set, MAX_TEMP of the boundary cycle, the
active limit group and MF. MF is taken under the V/F group the harness model
holds as active and, while a V/F commit is pending there, under the committed
group as well, and it is unknown when the two differ.

An interval whose snapshots, stale sums or temperatures are not known leaves
its current throttle unknown. It also leaves the averages unknown until the
next reset of the block, and with them every later cap level. A run whose MF
is unknown leaves its level and the loop trims unknown. A later run is then
still predicted to keep a level of zero when its held SHORT_AVG is at or
below SHORT_LIMIT.

Reads add to the prediction and are compared with it. A CAP_STATUS read
gives the current throttle of its first access cycle, which is the new state
from cycle 561 and the old one in cycle 560, and the cap level of that
cycle. A STATUS read with CURRENT clear shows that the current throttle has
not turned on up to the span of the read cycle, and one with CAP clear that
no run changing the cap request before the read cycle has raised it. Either
holds provided no write has cleared the bit since reset or the source was
known to be zero at that write. A cycle waits for a package source for up to
150,000 cycles. Where one is still not known, the checker holds
``throttle_o`` three cycles after every sample at or above the droop level,
and allows a fall only after DWELL + 1 cycles on the level, which is the
no-lost-trip rule. Each test prints the core-cycles compared exactly and
those held to this bound, the intervals and capping runs whose source it
predicted, and the cap level changes it compared in their exact cycle.

The control model samples the held set as the interface datasheet gives
it, with one operating point per period. The held rail code is ACK_CODE in
cycle 0 of the last interval of the period, rebuilt from the first cycle of
each rail handshake with both the request and the acknowledge high. MAX_TEMP
is that of the boundary cycle in the telemetry model. The V/F group is the
old one unless a read of COMMIT in the run's first cycle shows COMMIT.VF
clear after a commit. After a reset of the block the model starts again with
zero trims, cap level 0, the reset limit group and V/F group and a zero held
set at the boundary in cycle 0.

With per-core rails the interval model also takes each core's ACK_CODE of
VREG_STATUS in cycle 0, rebuilt from the core regulator ports in the same
way, and predicts each core's current, temperature factor and the package
power at the rail. The control model then allocates in current. Two of its
held inputs are not readable, so the bench rebuilds them. Each core's
temperature factor comes from TEMP_STATUS.TEMP in cycle 0 of the held
interval with LEAK_L0, LEAK_COEF and LEAK_REF as they were then. The held
rail floor is the lowest rail code of the active group, raised to the
acknowledged rail code when a STATUS read eight cycles after the boundary
shows REG_FAULT. No control test faults a core regulator or a clock, so the
floor these raise is not rebuilt.

The interface datasheet gives only the latest cycle of the publication, so
control_reset_mid_run places its resets from the run before. The cap level
change on ``throttle_o`` of that run follows its budget, and the rise of
``irq_o`` with IRQ_EN.FLOOR_CONFLICT follows its publication. The test
fails when the ports show a reset on the wrong side of either mark. The stages
between the budget and the publication are not seen at the ports, so a reset
in the rail code search is placed midway between the two marks and a reset in
the final check three cycles before the publication.

The evaluator model rebuilds both tables from the steps of the evaluator
datasheet (Table Contents) in double precision and evaluates the datasheet's
integer sum, so every leakage and current result is checked against one
value. When the interval checker starts in a ``test-top-*`` run, it checks
every stored field against its width and every result for faithfulness, and
it prints the offsets (65,535 and 32,768), the next-nearest counts (10,966
and 10,357) and the maximum errors (0.9598 and 0.9777 ulp), which equal the
figures the evaluator datasheet publishes. No table entry changes when the
same steps run in long double. A cycle watchdog fails any run that does not
finish.

Builds
------

Every top-level test runs in each of the four builds below. The mixed builds
take each option without the other, each at a core count of its own.

==================== ============= ==================== ================ ================
Target               ``NUM_CORES`` ``CURRENT_LIMIT_EN`` ``RESIDENCY_EN`` ``CORE_RAIL_EN``
==================== ============= ==================== ================ ================
``test-top-default`` 16            1                    1                1
``test-top-minimal`` 4             0                    0                0
``test-top-two``     2             1                    0                0
``test-top-odd``     7             0                    1                1
==================== ============= ==================== ================ ================

The tests named rail_* run in the builds with per-core rails, except
rail_option_off, which runs in the builds without them. The existing tests
take the rail structure from the build: with per-core rails the rail target
is the largest core code target plus HEADROOM, the boot rail code 128 and
RAIL_STATUS resets to 0x00808080.

A test whose roles need more cores than a build has moves them onto the
cores the build has and prints the form it runs. With two cores
counters_droop_saturate and counters_residency_saturate deposit on both
cores and check counting from zero after each clear, dvfs_reg_fault lowers
core 1 before it asks for the rise that the fault holds, and telem_stall_limit
runs the stalls of core 2 on core 1 in a second pass. Two cores cannot fill
the drain even at the largest STALL_LIMIT, so power_worst_schedule holds
their last beat to the end of the longest drain they allow. Below four cores
the drained-frame cuts of telem_wrapper_reset_request are placed at the last
core of the drain order. In the clock rounds of dvfs_clk_reset_alone core 0
holds the rail above what core 1 needs, at every core count.

Tests
-----

The top-level tests are listed below.

============================== ======================================================================
Test                           Purpose
============================== ======================================================================
droop_rail                     Trips from rail current steps with sensor noise
droop_dvfs                     Trips while the sequencer moves ratios and rail
droop_apb                      Trips during APB writes to the droop registers
droop_codes                    Bubbled, all-ones and all-zeros codes, saturated positions
droop_release                  Release time and dwell, expected cycles by hand
droop_reset                    Reset in mid-droop, access in the first cycle after
dvfs_trip_mid_transition       Trip in the middle of a frequency transition
rail_trip_each_phase           A trip forced in each phase of a three-level transition of the
                               tripping core (rail, core code and ratio going up, ratio, core code
                               and rail going down), latency 3 cycles on every trip
throttle_merge                 Droop trips, hot trips, the cap throttle rising and falling, and the
                               peak-current throttle in the default build, overlapping on every
                               core, ``throttle_o`` in every cycle and CAUSE at every read against
                               the merge, every cap level against the cap throttle rule
dvfs_targets                   Software requests with clamping
rail_targets_order             Targets up, down and mixed on every core at once in software mode,
                               with the order rail, core code, ratio going up and ratio, core code,
                               rail going down checked from the first request and acknowledge of
                               each; then floors moved in automatic mode, every core at its
                               DVFS_STATUS target with its core code and the rail by rule
rail_core_reg_dead             One core regulator that never acknowledges: VREG_STATUS.TIMED_OUT
                               within 4 cycles of VREG_TIMEOUT, VREG_FAULT of that core only,
                               STATUS.CORE_FAULT and ``irq_o``, no new core code request and no
                               ratio rise on it, a ratio decrease taken, the other cores at their
                               targets and the rail above its requested code plus HEADROOM; then a
                               W1C clear with TIMED_OUT kept and the late acknowledge taken
rail_clear_with_late_ack       A late core regulator acknowledge first high in the access cycle of
                               the W1C clear of the core's VREG_FAULT bit: ACK_CODE takes the late
                               code, TIMED_OUT and the bit stay clear, and the next core code
                               request is for the target written after it
rail_adopt_past_timeout        A core regulator request timed out with VREG_TIMEOUT 100: the W1C
                               clear of its VREG_FAULT bit in the cycle of the hardware set leaves
                               the bit set, then a group needing 10 codes more at the frozen
                               core's ratio is adopted with the request outstanding, that ratio
                               lowered step by step to the one its held code covers, and the late
                               acknowledge a control period later, then every level at its target
rail_timeouts                  A rail timeout with ratio and core code decreases taken and every
                               rise held, then a clock timeout on one core: no core code request
                               below its code and no rail request below that code plus HEADROOM,
                               while the other cores fall in two steps and the rail is lowered
                               after each to their largest code or the timed-out core's code,
                               whichever is higher, plus HEADROOM
rail_review_p1                 Reset values VMAX 240, HEADROOM 8, GUARD 4, the group with HEADROOM 2
                               and CODE[63] 234 refused, and the largest accepted groups (VMAX 240
                               with HEADROOM 8, VMAX 232 with HEADROOM 0) with core 0 at ratio 63
                               through two resets with the plants running
rail_review_p2a                The adoption that raises CODE[25] from 172 to 176 with a cut to ratio
                               25 in its rail rise: core 0's real code at or above both groups' need
                               from the cut to the switch, 180 after it
rail_review_p2b                A dead core regulator with its request at 226 during a commit that
                               raises HEADROOM from 6 to 12, with a late acknowledge while the fault
                               is set: adopted within three control periods with VMAX 240, pending
                               with VMAX 236 until the fault is cleared, the rail above every core
                               code plus 12 when adopted
rail_reset_mid_handshake       Block reset in mid core-regulator handshake with the first access
                               in the first cycle after it, then a core regulator's own reset in
                               mid-handshake with its request taken again, acknowledged at once or
                               lost (a fault, then a block reset)
rail_random                    Random targets, plant latencies, V/F commits (HEADROOM 0 to 16 and
                               40, and groups with VMAX less HEADROOM above 232 that are refused)
                               and mode changes over 60 control periods
rail_option_off                Without per-core rails: new ports at zero while ``core_vack_i``
                               toggles, VREG_TIMEOUT, VREG_FAULT, VREG_STATUS and CURRENT read zero
                               and take writes without PSLVERR, HEADROOM, ID.CORE_RAIL_EN and
                               CORE_FAULT zero
dvfs_random                    Random targets with slew and acknowledge delays
dvfs_reg_fault                 Regulator acknowledge that never comes, STATUS.REG_FAULT read clear
                               in the cycle after the timeout and ``irq_o`` rising three cycles
                               after it, safe state, fault clear and late acknowledge
dvfs_clk_fault                 Clock acknowledge that never comes and one that comes late. On one
                               shared rail every rail decrease is held. With per-core rails core 0
                               takes no core code decrease and the rail comes down to core 0's
                               code plus HEADROOM when core 1 falls, and no lower.
                               CLK_TIMEOUT has P = 2, so TIMED_OUT and CLK_FAULT are read in the
                               cycle that tells the two phases apart and must agree with ``irq_o``
                               on one of them
dvfs_reset_mid_transition      Reset with plants running, resynchronization
dvfs_table_update              V/F table commit and adoption during transitions
dvfs_reset_below_boot          Reset after a table that left the rail below the boot ratio's need
dvfs_targets_during_decrease   Targets rewritten back to back through every rail decrease, invariant
                               every cycle
dvfs_vf_pair_refused           Groups with no ratio fitting both tables refused, rail never above the
                               lower VMAX while adopting
dvfs_reg_timer_saturates       REG_TIMEOUT at 0 with a rail request left unacknowledged for 70,000
                               cycles, no fault and no interrupt, a rise legal at the acknowledged
                               code taken, then the late acknowledge and the held rise
dvfs_reg_timeout_written       REG_TIMEOUT written while a rail request waits: lowered below, to and
                               just above the time waited, raised before and in the old timeout
                               cycle, and 0 for a while before a value above or below the wait. The
                               timeout falls in the cycle that *Timeouts and faults* gives, shown
                               by an acknowledge in that cycle (in time) and in the next (fault).
                               STATUS.REG_FAULT reads clear in the timeout cycle and the cycle
                               after, and set from the second cycle after, and ``irq_o`` rises one
                               cycle after it
dvfs_clk_timeout_written       The same writes to CLK_TIMEOUT with P = 1, where the time at 0 is not
                               counted, writes that keep P = 2, writes that change P both ways,
                               and 0 written while P is 2. DVFS_STATUS.TIMED_OUT reads set from
                               the cycle after the timeout, STATUS.CLK_FAULT from the cycle after
                               that, and ``irq_o`` rises one cycle later
dvfs_reg_reset_alone           The regulator reset on its own (*Reset*). Twice while idle, with
                               nothing at the ports and the next request answered. In mid-slew
                               with the rail back at the acknowledged code, and with the request
                               raised during the reset, the request lost: REG_FAULT read in its
                               last clear and first set cycle and ``irq_o`` one cycle after, then
                               the request served again with ACK_CODE read in the acknowledge
                               cycle and the cycle after, or ended by a reset of the block. An
                               acknowledge in the first cycle after the reset, before, in and one
                               past the timeout cycle, with ACK_CODE, REG_FAULT and ``irq_o``
                               against *Handshakes* and *Timeouts and faults*
dvfs_clk_reset_alone           The same for the clock generator of one core at CLK_TIMEOUT 100
                               (P = 1), with TIMED_OUT and CLK_FAULT each read in its last clear
                               and first set cycle and ACK_RATIO in place of ACK_CODE
telem_silent_core              A core that never answers is stale every interval, and no other core
                               is
telem_first_beat_edge          A first beat at cycle 1 + FIRST_BEAT_TIMEOUT is taken, one cycle later
                               is stale
telem_stall_limit              Stalls up to STALL_LIMIT, in one or several stalls, are taken, one
                               more is stale, other cores stay fresh
telem_worst_delays             Every core at the last first-beat cycle with stalls at the limit,
                               cycle of the last beat printed
telem_deadline                 63 stalls per core, cores reached by cycle 519 complete, the rest
                               abandoned at 520
telem_reset_mid_snapshot       Reset in mid-drain with wrappers still presenting, framing restored by
                               the next snapshot
telem_wrapper_reset            A wrapper reset on its own after 10 beats, core fresh again within two
                               intervals
telem_late_every_interval      A first beat late in every interval is never used
telem_saturated                Counts of 0xFFFF at full activity drained unchanged
telem_misframed                Last marker early, missing or late, framing recovered
telem_thermal_invalid          Zero, out-of-range and bit-flipped codes, filter, INVALID_COUNT,
                               MAX_TEMP
telem_thermal_trips            Hot trip and release through HOT_HYST, critical trip, shutdown, level
                               7 on every core
telem_thermal_config_edge      A code every cycle while THERMAL_CFG.HOT moves across it, trips under
                               the HOT of the evaluation cycle, STATUS.HOT read at its rise
telem_reset_cases              Reset alone and in mid-traffic, an APB access and a beat in the first
                               cycle after reset
telem_random_mix               Random responder modes and settings
telem_model_closed_loop        The snapshot model driven by the plants alone, checked against the
                               datasheet's consequences
telem_first_beat_then_idle     Wrappers that go quiet after a taken first beat, within and past
                               STALL_LIMIT and past the next request, a first beat withdrawn untaken
                               and presented again before the drain, and one withdrawn for 300
                               cycles, stale alone
telem_withdrawn_first          First core of the drain order withdraws its first beat for
                               STALL_LIMIT, STALL_LIMIT + 1 and 300 stall cycles, every other core
                               fresh, STALE read per core
telem_cfg_timing               TELEM_CFG written in cycle 0, the first-beat window, the drain and
                               the last cycle before, snapshot fields of cycle 0 for the interval,
                               filter shift from the next code with a code every cycle
telem_counters_saturate        STALE_COUNT and INVALID_COUNT held at 255
telem_wrapper_reset_request    A wrapper reset on its own for 1 to 480 cycles over the snap_req_o
                               cycle, idle or in a frame still being taken, and one in a drained
                               frame that ends before it, stale intervals of its core against the
                               snapshot rules, every other core fresh
telem_beat_after_wrapper_reset A first beat in the first cycle after a wrapper's reset, from an idle
                               wrapper and from one cut in a late frame
telem_thermal_cycle0           Valid, hot, critical and invalid thermal codes in cycle 0 after
                               reset, TEMP_STATUS, STATUS and MAX_TEMP read from cycle 1
telem_first_beat_and_stalls    Every first beat in cycle 1 + FIRST_BEAT_TIMEOUT, stalls at
                               STALL_LIMIT on half the cores and one core past it, only that core
                               stale through the drain order's rotation
power_estimator_exact          Every interval result register bit-exact at PERIOD_M1 0, 7 and 2, with
                               activity steps, stale and saturated cores, 33-bit sums and window
                               shifts past 20
power_energy_carry             ENERGY equal to the sum of PKG_POWER every interval through two low-
                               half carries, each reached from a value deposited 200 saturated
                               intervals short of it, with read pairs racing the update
power_current_throttle         ``throttle_o`` every cycle against the current source at, above,
                               inside and below the hysteresis band, removed fields reading zero
                               without CURRENT_LIMIT_EN
power_worst_schedule           First beats at cycle 64 with stalls filling the drain, results final
                               from cycle 561, BUSY_END below 560
power_eval_collision           Allocator and leakage sharing the evaluator in automatic mode, leakage
                               and current exact
power_leak_extremes            Coefficients, references and L0 at their ends, saturation, zero,
                               negative exponents and the floor of the exponent
power_thermal_dvfs_steps       Ratio requests in mid-interval with temperature and activity steps,
                               every result exact
power_config_in_interval       WINDOW_CFG and LEAK_* written at random cycles, in cycle 0 and in the
                               last cycle of an interval
power_reset_first_intervals    Reset values in interval 0 and the results of intervals 0 and 1
                               after the power-on reset and resets in every stage of an interval
power_current_rail_zero        Rail acknowledged at code 0 under a group with GUARD 0 and CODE 0 up
                               to RATIO_MIN, PKG_CURRENT at 2^20 - 1 and the current throttle on,
                               zero current and no throttle without CURRENT_LIMIT_EN. With
                               CORE_RAIL_EN every core code rests at 0, the rail at HEADROOM and
                               each core's CURRENT at 2^20 - 1
power_rail_ack_cycle_zero      Rail acknowledge first high in cycle 574, 0 or 1 next to an interval
                               start, the rail rising and falling. Only the one in cycle 574
                               counts for the interval (*Interval Path*), ACK_CODE changes in the
                               cycle after the acknowledge (*Handshakes*), and the package, average
                               and held-set results match that one operating point
power_ratio_ack_cycle_zero     The same for a ratio acknowledge and ACK_RATIO, with the rail held
power_core_ack_cycle_zero      Builds with CORE_RAIL_EN only. The same for core 0's core regulator
                               acknowledge and VREG_STATUS.ACK_CODE, and the rail test there checks
                               that the rail code reaches only the package power
power_current_level_reset      THROTTLE_CFG never written, so the current throttle requests the reset
                               CURRENT_LEVEL of 4 on ``throttle_o`` in every cycle, with
                               THROTTLE_STATUS and CAP_STATUS in step. Without CURRENT_LIMIT_EN
                               THROTTLE_CFG reads 0x10 and the source never throttles
power_core_codes_exact         Builds with CORE_RAIL_EN only. Software targets spread the cores over
                               the ratio range, so they run at different core codes. Every interval
                               result, each core's held CURRENT and ENERGY are exact, and ENERGY
                               equals the sum of the model's PKG_POWER estimates every interval
control_cap_target             The capping-loop target: 30% to 100% step under the short limit, peak,
                               settling and steady mean printed. SHORT_MARGIN is 1/128 of the limit,
                               KP 31 and KI 0x1000 in every build. With CORE_RAIL_EN the limit is
                               placed from the package power at the rail, 8 codes above the core
                               code of ratio 63, and LEAK_COEF.COEF_V is 0x058A, the plant's
                               leakage slope, whose leakage at code 230 enters the limit. The peak
                               must stay within 5% above the limit, the average within 2% of it
                               from 12 periods after the step, and the mean of periods 24 to 40
                               after the step within 1% below it
control_cap_target_reset_leak  The capping-loop target in every build with LEAK_L0, LEAK_COEF and
                               LEAK_REF at reset (COEF_V 0) and a plant that leaks L0 at every
                               voltage and temperature. SHORT_LIMIT is 0x00640 per core (0x06400
                               at 16 cores), SHORT_MARGIN 1/128 of it and the gains at reset, and
                               every core requests ratio 63 with floor 8 and weight 1. After 60
                               intervals at 30% activity with SHORT_SHIFT 3 and 40 with 8, the
                               activity steps to 100%. The peak must stay within 5% above the
                               limit, the average within 2% of it from 12 periods after the step,
                               and its mean over intervals 300 to 560 after the step within 1%
                               below it
control_falling_cost           With CORE_RAIL_EN. Staircase V/F tables, COEF_V 0, -700 and -3000,
                               floors at or near the request, activity 0 to 0.3 and the budget at
                               MF and just above it, so that cost falls with the ratio. Every
                               period against the model, and no published ratio below its base
                               when the floors hold or BUDGET covers an unsaturated MF, judged
                               from the registers. It fails when no run is decided by the fit's
                               base rule, the trial's rule for capped cores and bases, or a fit
                               below the highest affordable ratio
control_alloc_exact            Random requests, floors, weights, limits, gains and leakage, every
                               control result against the model, in current and in watts with
                               CORE_RAIL_EN
control_floor_conflict         Short limit below the cost of the core floors
control_clamp_same_period      Budget clamped at the minimum feasible budget of its own period
control_long_loop              Long window of four intervals with its limit binding, LIMITING_LOOP
                               reads 2
control_review_ratio30         Equal cores stay at ratio 30 over periods
control_review_top_code        Ratios 20 to 30 at the top code, budget for ratio 25 everywhere
control_review_steep_leakage   Leakage doubling per 100 mV, no rail swing
rail_activity_spread           Builds with CORE_RAIL_EN only. Cores from 5% to 100% activity in
                               automatic mode under a BUDGET_MAX of half the full power, which the
                               allocation model gives from the held set, and at which the model must
                               give two or more distinct core codes. Once every handshake is idle the
                               core codes are the model's and differ, and the rail sits at the
                               highest core code plus HEADROOM. BUDGET, ALLOC_STATUS and GRANTED_SUM
                               of the last run match the model
control_mode_changes           Mode switches in mid-transition, table adoption and a regulator fault
                               under the allocator
control_table_shapes           V/F tables with flat runs, one step at the top, one code for every
                               ratio, VMAX on and one below a need, RATIO_MIN at the top of a run
                               and the largest GUARD, at budgets on the edge of a ratio
control_zero_leak_search       LEAK_L0 at 0 and LEAK_COEF.V at 0x7FFF, searches from a held code of
                               120 that reach 75 codes or more above it, every control result and
                               the sequencer targets against the model
control_cap_throttle_cycle     Builds with CORE_RAIL_EN only. The cap level raised by one in seven
                               runs and lowered by one in seven, in runs that build the H table
                               after a LEAK_COEF write and in runs that keep it, with some and with
                               every CORE_REQ.WEIGHT zero. Every core's ``throttle_o`` changes to
                               the capping model's level exactly in cycle b + 7N + 176 of boundary
                               b and in no other cycle of the period
control_reset_mid_run          Reset during the minimum feasible budget, the capping run, the
                               cycles between the budget and the trims, the rail code search, the
                               final check and the publication cycle, and in a boundary cycle with
                               a limit commit pending, with the budget at MF, a floor conflict and
                               the cap level rising. Ports at their reset values in cycle 0,
                               BUDGET, CAP_STATUS and ALLOC_STATUS from a read set up in cycle 0,
                               the limit group, CORE_REQ and the other control registers after it,
                               and the first run and every later run against the control model
                               reset with the block, under a short loop whose budget shows its trim
regs_residency_sources         Every residency counter of every core against a cycle model of the
                               cause, each source alone and overlapping, the cap source from the
                               cycle after t + 8 of each run that changes it, clear while counting,
                               counters absent without RESIDENCY_EN
regs_irq_sources               Every STATUS source raised with its enable clear and then alone,
                               ``irq_o`` against the model in every cycle, one cycle behind STATUS
                               and IRQ_EN, falling one cycle after the W1C, CURRENT removed
                               without CURRENT_LIMIT_EN, REG_FAULT and TIMED_OUT read in the cycle before and
                               the first cycle they read set
regs_winmin_edges              WINMIN read from the last cycle of a window to cycle 5 of the next,
                               windows of one and four intervals, WINDOW lowered in mid-window and
                               the first window after reset
regs_vf_uncommitted            V/F shadow written across a boundary without a commit, nothing
                               adopted over three boundaries, the whole group adopted on a commit
counters_droop_saturate        DROOP_COUNT1 and DROOP_COUNT2 of two cores deposited 13 to 29 below
                               2^32 - 1, random trips on both levels, every read exact through the
                               end and held there, a clear in mid-burst, a third core counted from
                               zero (at two cores both cores deposited and counted from zero after
                               each clear), ``stretch_o`` every cycle against the same trips
counters_residency_saturate    Each RES_* counter of two cores deposited 300 and 417 below 2^32 - 1,
                               its source alone and steady, every read exact through the end and
                               held after the source stops, a clear at 2^32 - 1 while the cap source
                               counts, counters absent and reading zero without RESIDENCY_EN
counters_energy_wrap           ENERGY deposited and read back at once, ENERGY_HI captured across a
                               deposit, carries into the high half and into its top value, the wrap
                               to zero and past zero with PKG_POWER at 2^20 - 1 (with per-core
                               rails the rail above 1 V), pairs whose ENERGY_LO is read in cycle
                               559, 560 or 561
plants_models                  Plant models on their own
rail_plants                    The core regulator model on its own: slew and acknowledge, output
                               held at the rail less the dropout, the low and high codes the
                               checker uses, never and late modes, power and sensor count on the
                               core's own voltage
plants_reset_alone             Regulator and clock generator reset on their own, without the block:
                               acknowledge low and requests unseen in the reset, the acknowledged
                               point held, and a request still up at the end taken again, ignored
                               or acknowledged in the first cycle after
regs_*                         Reset values, access types, PSLVERR cases, lock, commit timing,
                               pending refusal, V/F refusal, setup and access on an adopting
                               boundary, status and interrupt, counter clear, droop status timing,
                               automatic mode, settled status after targets and a V/F commit, TIME,
                               random traffic against the model, reset in mid-access and
                               mid-traffic, access in the first cycle after reset
============================== ======================================================================

Counter deposits
----------------

The ends of the 32-bit counters and of the 64-bit energy counter would take
2^32 cycles or more to reach, so counters_droop_saturate,
counters_residency_saturate and counters_energy_wrap place each counter near
its end by deposit, and power_energy_carry places the energy counter 200
intervals of saturated package power below each of its two carries. Every
top-level build reads the testbench's own Verilator
configuration file ``dv/top/deposit.vlt``, which marks ``droop_count_q`` and
``residency_q`` of ``mvp_throttle_arb`` and ``energy_q`` of ``mvp_window_mon``
``public_flat_rw``. A test finds each register in Verilator's scope table and
overwrites it between two clock edges, so the register holds the new value
from the next cycle and the RTL has no port, mode or parameter for it. Every
deposit is read back through APB before the counter moves on. Expected values
follow the counting, saturation, clear and capture rules of the interface
datasheet (*Counters and flags*, *Collisions* and *Window monitor*), with the
trips taken from the driven sensor codes and the cause cycles from the first
cycle the source shows at ``stretch_o`` or ``throttle_o``.

The window monitor asserts that the energy counter holds between updates,
which a deposit breaks, so assertions are switched off for the one edge after
each energy deposit. Energy deposits are made in cycle 100 of an interval,
after the previous update's results have been read and away from the update
in cycle 560. The build without the residency counters has no
``residency_q`` to deposit, and there counters_residency_saturate checks that
every RES_* register reads zero while each source is active.

Builds and shards
-----------------

Verilator compiles the evaluation code of every model and its runtime
library at -O1 and the set-up code, which runs once, at -O0. The harness is
compiled at -O1. Compiles go through ccache when it is installed, with the
cache in the build folder. The top-level builds read their sources by paths
relative to the repository root, so a mutant copy (see *Mutants*) compiles
only the model files that its mutated line changes.

Each top-level build runs its test list in eight shards, each a process and
a make target of its own, so ``make -j`` runs them side by side after one
build. Shard K of N runs the tests whose index in name order is K modulo N.
A test's seed is drawn from its name, so it gives the same result in any
shard. The target fails when a shard fails or runs no test, or when the
shards together run fewer tests than the build lists with ``+list``. It
prints the harness totals summed over the shards. A named list
(``TOP_TESTS=a,b``) runs as one process.

Assertions
==========

Every module carries concurrent assertions through the macros in
``mvp_assert.svh``. The top level asserts per core that a stage-one trip
reaches ``stretch_o`` and ``throttle_o`` two cycles after stage one, which is
three cycles after the sample, and that the package results are final before
cycle 560. The sequencer asserts the frequency and voltage invariant with the
guard band for every core, the four-phase rules on every handshake, no rise
under a regulator fault or during adoption, a rail never above VMAX, and
every table search result against a full-table reference. The telemetry input
asserts one core in the drain at a time and no beat at or after the deadline.
The estimator, leakage unit, allocator and capping controller assert their
internal handshakes, one slot per cycle on each shared multiplier, and one
result per core and interval. The allocator asserts the granted sum at or
below the budget.

Formal Proofs
=============

``make formal`` runs SymbiYosys at two cores and passes only when every run
reports PASS, so a failure, an undecided result, a time-out or a missing tool
fails the target. Each run has a limit of 1,200 seconds. ``make formal-extra``
holds the two top-level invariant runs and two covers, which take too long for
CI and have a limit of 1,800 seconds each. The wrappers in ``dv/formal`` hold an
environment and a reference written from the interface datasheet, and
``test-formal-sva`` runs the same assertions and assumptions in Verilator for
200,000 random cycles with a reset every 25,000, failing if a property is
never exercised, and ``test-formal-sva-rails`` does the same for the per-core
rail wrapper over 300,000 cycles with a reset every 30,000, failing if no core
code moved or no adoption changed HEADROOM. The top-level per-core rail
wrapper has no such run. The runs are listed below.

==================== ============================================ =================== ===========
Run                  Property                                     Result              Engine
==================== ============================================ =================== ===========
droop_top.stretch    stretch_o three cycles after a sample that   Proved, unbounded   abc pdr
                     trips an enabled level, on mvp_pcu with
                     ``CORE_RAIL_EN = 0``
droop_top.throttle   throttle_o at least THROTTLE three cycles    Proved, unbounded   abc pdr
                     after a level-two trip, on mvp_pcu with
                     ``CORE_RAIL_EN = 0``
droop_path.default   Both outputs on the front end, detector and  Proved, unbounded   abc pdr
                     arbiter, configuration free with its write
                     strobe
droop_path.minimal   The same in the build with both options left Proved, unbounded   abc pdr
                     out
vf_rising.lemma      A table that passes ``vf_rising`` is         Proved, every table smtbmc
                     non-decreasing between any two ratios        and pair            bitwuzla
dvfs_seq.prove       Frequency and voltage invariant on           Proved, unbounded,  smtbmc
                     mvp_dvfs_seq, any V/F group software can     k-induction depth 2 bitwuzla
                     commit
dvfs_rails.prove     Both per-core rail invariant parts on        Proved, unbounded,  smtbmc
                     mvp_dvfs_seq with ``CORE_RAIL_EN = 1``, any  k-induction depth 2 bitwuzla
                     V/F group and HEADROOM software can commit
dvfs_rails.cover     A core code rise after resynchronization in  Cover, reached at   smtbmc
                     the per-core rail run                        cycle 32            bitwuzla
alloc_seq.prove      The allocator sequencer's post and pipeline  Proved, unbounded   abc pdr
                     timing without per-core rails
                     (``a_weights_post_free``,
                     ``a_freed_post_free``, ``a_weights_back``,
                     ``a_step_fit_drained``), in ``formal-alloc``
alloc_seq.prove_rail The allocator with ``CORE_RAIL_EN = 1``: no  Proved, unbounded   abc pdr
                     cost during a table build
                     (``a_table_before_costs``), no request
                     overwritten before the evaluator takes it
                     (``a_request_kept``), at most four entries
                     in the table's queue (``a_table_queue``),
                     the table build's entry count
                     (``a_table_build_count``) and
                     ``a_step_fit_drained``, with the MF timer
                     cut to a free value, in ``formal-alloc``
alloc_seq.cover      Weight reciprocal posted and a base pass in  Cover, reached at   smtbmc
                     the floor context (``formal-alloc``)         cycles 9 and 25     bitwuzla
dvfs_seq.cover_fixed Shortest full rise and fall of the rail      Cover, reached at   smtbmc
                     with the reset group (formal-extra)          cycle 39            bitwuzla
dvfs_seq.cover_free  Shortest adoption of a group other than the  Cover, reached at   smtbmc
                     active one (formal-extra)                    cycle 35            bitwuzla
dvfs_top.prove       Frequency and voltage invariant on mvp_pcu,  Proved, unbounded,  smtbmc
                     any APB traffic (formal-extra)               k-induction depth 4 bitwuzla
                                                                  on the earlier
                                                                  environment, not
                                                                  decided on the
                                                                  present one
dvfs_top_rails.prove Both per-core rail invariant parts on        Proved, unbounded,  smtbmc
                     mvp_pcu with ``CORE_RAIL_EN = 1``, any APB   k-induction depth 4 bitwuzla
                     traffic (formal-extra)
==================== ============================================ =================== ===========

The pdr engine gives each property a slice of wall-clock time, and when every
open property has used its slice it starts a new pass with twice the slice,
keeping the clauses it has learned. Time spent waiting for a processor counts
against the slice, so the path pdr takes, and its run time, change with the
load of the machine. On ``a_table_queue`` alone it walks most of the 64-entry
table build before the bound closes, and beside layout runs its run time
varied widely from one run to the next. The rail run therefore also proves
``a_table_build_count``. It states that every posted entry is queued, in the
two result stages or written, that each queued entry waits for its reciprocal
post or its response, that no two reciprocals sit in neighbouring request
stages, and that a request of one run leaves the evaluator before the next
start. pdr closes ``a_table_queue`` in the pass in which the helper holds. The
times below are for six runs of ``make formal-alloc-prove_rail`` beside two
layout runs and up to five other proofs, at ``nice -n 10``. Processor time is
the sum of user and system time.

===== ============= ================== ==========
Run   Wall time (s) Processor time (s) pdr passes
===== ============= ================== ==========
1     71            38                 6
2     68            39                 6
3     66            38                 6
4     54            41                 6
5     55            41                 6
6     59            45                 6
===== ============= ================== ==========

A trip is judged with the DROOP_CFG and DROOP_CAL values written by the second
cycle before the sample. The invariant is ``CODE[f] + GUARD <= v`` for each
core under the active V/F group, with f the higher of the acknowledged and
requested ratio and v the lower of the acknowledged and requested rail code,
checked from BOOT_DONE or from the fourth rail acknowledge after reset,
whichever comes first. In the sequencer run the V/F group comes from a model
of the register file in which software writes the shadow with any value in
any cycle while no commit is pending, and a commit is taken only when the
commit check of *Shadow Groups* passes, using the package's ``vf_rising``.
The model forms the check's sums in ten bits, which hold three codes, so no
sum wraps. HEADROOM reads zero in this run, as in every build without per-core
rails. The boundary input is free, so an adoption can start in any cycle the
sequencer allows. The top-level run reads the register file itself, and its
APB master, free within the APB4 rules, can write the V/F shadow and commit
in any order, as software can. The two covers show that the sequencer run's
assumptions leave a full rail rise and fall and a change of the V/F group
reachable.

The per-core rail run instantiates the sequencer with ``CORE_RAIL_EN = 1`` and
asserts, for each core, ``CODE[f] + GUARD <= v`` and ``u + HEADROOM <= R`` under
the active group, with f the higher of the acknowledged and requested ratio, v
and u the lower and the higher of the acknowledged and requested core code,
and R the lower of the acknowledged and requested rail code, from the same
point as the shared-rail run. Its register model takes a commit only when the
commit check with HEADROOM passes. The rail, clock and core regulator plants
start in any state and are bound only by the handshake rules, the timeouts and
VREG_FAULT bits are free inputs, and the boundary, targets and shadow writes
are free as in the shared-rail run. The shared-rail runs instantiate the
sequencer and ``mvp_pcu`` with ``CORE_RAIL_EN = 0``. The per-core rail cover
shows that the run's assumptions leave the five resynchronization steps, a
rail rise and a core code rise reachable.

The top-level per-core rail run instantiates ``mvp_pcu`` at two cores with
``CORE_RAIL_EN = 1`` and the other options at their defaults. It asserts both
parts for each core with f, v, u and R as in the sequencer run, but taken at
the top level's ports and from the plant models, from the same point and
under the active group of the register file. As in the shared-rail top-level
run, the APB master is free within the APB4 rules, so software can write the
V/F shadow, HEADROOM included, and commit in any order, and the register
file's own commit check decides which groups are held. The rail, clock and
core regulator plants start in any state and are bound only by the handshake
rules. The sensor, temperature and snapshot inputs are free, and the
timeouts, the VREG_FAULT bits and REG_FAULT come from the register file as
software and the sequencer set them. No cover runs on this wrapper, so that
the states it checks are reachable at the top level is shown only by the
top-level simulations, and at the sequencer by dvfs_rails.cover.

Induction strengthening
-----------------------

The unbounded runs rest on invariants that the design keeps. Those of the
sequencer and its table search are named signals in the units' assertion
sections, asserted there with ``MVP_ASSERT`` and so checked in every
simulation with assertions on. Yosys reads the RTL with ``SYNTHESIS``
defined, which empties the assertion macros, so the wrappers assert the same
signals by hierarchical name through ``mvp_fv_dvfs_links.sv``. The two
per-core rail wrappers assert, in the wrapper itself, only those that hold
with ``CORE_RAIL_EN = 1`` (``core_consistent``, ``core_boot_state``,
``rail_consistent``, ``boot_consistent``, ``adopt_consistent`` and the
per-core rail set). They are listed below.

=========================== ==================== ======================================================
Invariant                   Held in              Meaning
=========================== ==================== ======================================================
``search_sound``            ``mvp_dvfs_table``   A partial search result fits its key, under both groups
                                                 for the cap
``results_sound``           ``mvp_dvfs_table``   RMAX, the cap and the ratios found for the acknowledged
                                                 code and the rail target each fit their key
``key_held``                ``mvp_dvfs_table``   One step bit per search, RMAX and cap searches on the
                                                 VMAX they started with, the cap only while adopting
``core_consistent``         ``mvp_dvfs_lemmas``  An idle clock handshake holds its acknowledged ratio
``core_boot_state``         ``mvp_dvfs_lemmas``  Boot handshake counts and the boot ratio per boot step
``ack_legal``               ``mvp_dvfs_lemmas``  Every acknowledged ratio is legal at the acknowledged
                                                 rail code
``rise_covered``            ``mvp_dvfs_lemmas``  A ratio rise is requested only while the acknowledged
                                                 rail covers it
``lower_covered``           ``mvp_dvfs_lemmas``  A rail decrease covers every core's acknowledged and
                                                 requested ratio
``adopt_lowers_only``       ``mvp_dvfs_lemmas``  No ratio rise is outstanding while adopting
``adopt_top_covers``        ``mvp_dvfs_lemmas``  Once the cap is found the highest ratio covers every
                                                 acknowledged ratio
``adopt_target_covers``     ``mvp_dvfs_lemmas``  From the cycle after, the rail target covers the capped
                                                 highest ratio under both groups
``adopt_new_legal``         ``mvp_dvfs_lemmas``  At adoption every acknowledged ratio is legal under the
                                                 new group and no handshake is outstanding
``rail_consistent``         ``mvp_dvfs_lemmas``  An idle rail handshake holds its acknowledged code, and
                                                 the stage-valid bits fill from bit 0
``boot_consistent``         ``mvp_dvfs_lemmas``  Boot state encoding and the rail codes of each step
``adopt_consistent``        ``mvp_dvfs_lemmas``  Adoption starts only after BOOT_DONE and raises the rail
                                                 only
``target_floor``            ``mvp_dvfs_lemmas``  The rail target is never below the need of ratio 0
``stages_current``          ``mvp_dvfs_targets`` A target stage that does not load already holds its
                                                 next value
``a_active_legal`` and      wrappers             The active group passes the commit check, a pending
``a_pending_legal``                              shadow passed it against the active group
``a_boot_table``            wrappers             The reset group stays active until BOOT_DONE
``a_rail_acks_count``,      wrappers             The acknowledges counted after reset match the boot
``a_rail_plant`` and                             step, an acknowledge is low when a request rises, and
``a_ratio_plant``                                the plants hold the acknowledged codes after boot
``vreg_consistent``         ``mvp_dvfs_lemmas``  An idle core regulator handshake holds its acknowledged
                                                 code
``vreg_boot_state``         ``mvp_dvfs_lemmas``  Core codes and handshake state in each of the five
                                                 boot steps
``frequency_safe``,         ``mvp_dvfs_lemmas``  Both invariant parts on the sequencer's own
``headroom_safe``                                acknowledged and requested codes, from BOOT_DONE
``switch_legal``            ``mvp_dvfs_lemmas``  In the ``vf_adopt_o`` cycle both parts also hold under
                                                 the new group
``rail_bounded``            ``mvp_dvfs_lemmas``  The rail code, its request and the rail target stay at
                                                 or below the reset VMAX, so a code target saturated at
                                                 255 never passes a compare
``a_boot_count`` and        ``mvp_dvfs_vreg``,   Boot handshake counts against the acknowledged code,
``a_code_exact``            bound                and a fresh code target is the need of its lookup ratio
``a_vreg_plant``            per-core rail        The core regulator plants finish their work from before
                            wrappers             reset with their first acknowledge and hold the
                                                 acknowledged code after the safe step
``a_check_current``         top-level wrappers   The registered table check matches the shadow whenever
                                                 a commit can read it
``a_model_cfg``,            ``droop_top``        The wrapper's DROOP_CFG, DROOP_CAL and lock model
``a_model_cal`` and         wrapper              equals the register file
``a_model_lock``
=========================== ==================== ======================================================

Assumptions
-----------

Every assumption of every run is listed below with its reason. Every input
not named here is free in every cycle.

==================================== ================== =====================================================
Assumption                           Runs               Reason
==================================== ================== =====================================================
Reset is asserted in the first cycle All                *Reset*: rst_ni is held low across at least one
                                                        rising edge
Reset is not asserted again          dvfs_seq, dvfs_top A later reset is a first reset from another plant
                                     dvfs_rails,        state, and the plants start in any state
                                     dvfs_top_rails
APB4 master rules: PENABLE only with dvfs_top,          *APB Access* and the APB4 protocol
PSEL, PENABLE only after a setup     dvfs_top_rails,
cycle, an open transfer held until   droop_top
PREADY
Acknowledge rises only while the     dvfs_seq, dvfs_top *Handshakes*: four-phase handshakes, the core
request is high and falls only while dvfs_rails,        regulators' included
it is low                            dvfs_top_rails
The plants start in any state, with  dvfs_seq, dvfs_top *Reset*: reset does not reach the regulator or
any work in hand at reset finished   dvfs_rails,        the clock generators, nor the core regulators
by their first acknowledge           dvfs_top_rails
V/F register model: shadow frozen    dvfs_seq           *Shadow Groups*. The top-level runs read the
while a commit is pending, commit    dvfs_rails         register file itself in place of this model.
                                                        The per-core rail sequencer run uses the check
                                                        with HEADROOM, the larger of the two added to
                                                        the higher ratio 0 need.
taken only when the check passes,
shadow copied at the end of the
``vf_adopt_o`` cycle
The rising-table lemma at the        dvfs_seq, dvfs_top Proved for every table and every pair of ratios by
ratios the sequencer holds           dvfs_rails,        vf_rising.lemma
                                     dvfs_top_rails
The droop path units are wired as    droop_path         The wiring of ``mvp_pcu``, which droop_top proves
in ``mvp_pcu``                                          with the register file
Droop configuration changes only in  droop_path         The register file raises the strobe in the cycle
a cycle of its write strobe, which                      after every accepted DROOP_CFG or DROOP_CAL write
is also high in the first cycle                         and in the first cycle after reset
after reset
Every clock gate behaves as the cell All                The cell latches its enable while the clock is low.
model in ``dv/formal``                                  Yosys does not recognize ``rtl/mvp_clock_gate.sv``
(``mvp_fv_clock_gate.sv``)                              as a clock gate, so the model stands in for it and
                                                        must be kept in step with the RTL
==================================== ================== =====================================================

Each script folds the multiplexers with undefined inputs that Yosys builds
for the early returns of functions such as ``vf_rising``. The RTL assigns no
X, so these inputs are unreachable, and without the folding the clean-up
takes longer than CI allows. The RTL's own implication assertions are not
read by the proofs, because the Yosys frontend does not take implication
operators.

In the last ``make formal`` with two jobs on the shared eight-core machine the
sequencer proof took 8 min 54 s (7 min 57 s of process time) and every other
run at most 3 min 38 s, so with one job per run the target takes as long as
the sequencer proof. In ``make formal-extra`` the shared-rail top-level proof took
18 min 22 s (14 min 53 s of process time) with the earlier model of the
commit check. With the present model, which forms the commit rules' sums in
ten bits, its induction step was still running when two runs were cut off
at 1,800 s and 3,600 s beside two layout runs at a load of about 15, so it
is not decided on the present environment. The two covers reached their
points on the present RTL in 164 s and 161 s.

The per-core rail proof, last run alone beside simulation builds on the
shared machine, took 7 min 4 s (5 min 22 s of process time). The shared-rail
sequencer proof, last run together with it in a two-job run under load, took
8 min 12 s (6 min 20 s).

The top-level per-core rail proof, ``make formal-dvfs_top_rails.prove``, last
took 705 s on the present environment at a load of 8 to 15, and 10 min 43 s
(10 min 26 s of process time) before it at a load of about 20. Under heavier load one run took 26 min 53 s and another was cut
off at the limit of 1,800 seconds, which the target reports as a failure.

All runs are at two cores. The sequencer's invariants are written for any
core count, and the unit and top-level simulations check them at 2 to 16
cores, but no proof runs above two.

Coverage
========

``make coverage`` builds the default and minimal top-level builds with
Verilator line and user coverage and runs every top-level test in each, in the shards of the
top-level tests. Every test that ran in any shard must have left its data
file. For each build,
``verilator_coverage`` merges the data of its tests, writes one info file of
the line points and one of the branch points, and annotates the sources with
the cover points. ``dv/coverage/report.py`` merges the two builds, applies
the exclusions and prints the hit count of every cover point. The target
fails when an input file is missing, a line of an info file or of an
annotated source cannot be parsed, lines or branches are below 90%, or a
cover point that is not excluded was never hit. The unit testbenches are not
part of the figures.

Lines are the source lines that hold a line point (the DA records of the info
file), and branches are the arms of every if and conditional operator (its
BRDA records). An arm is one branch even when it was reached in both builds,
and a point that only the default build has is counted there alone. Continuous
assignments and the terms of a condition are not measured. Simulation-only
code in ``ifndef SYNTHESIS`` blocks, two default arms that no input can reach,
a function evaluated only at elaboration, and the held state of the leakage
unit's evaluator request, which the evaluator's tied ready never allows, are
excluded. Every exclusion is given with its reason in
``dv/coverage/exclusions.tsv``.

Results
-------

The results of ``make coverage`` on seed 1 are below.

======================= ======================= =====================
Measure                 Covered                 Share
======================= ======================= =====================
Lines                   1,653 of 1,665          99.3%
Branches                1,337 of 1,349          99.1%
Total                   2,990 of 3,014          99.2% (target 90%)
Cover points            144 of 144              100%, none excluded
======================= ======================= =====================

Of the twelve branches not covered, nine are if arms that end in ``return``
inside a function (``mvp_cap_ctrl.sv`` lines 107, 110 and 117,
``mvp_leak_current.sv`` 131 and 134, ``mvp_sensor_fe.sv`` 75 and 78,
``mvp_throttle_arb.sv`` 62 and 65), which Verilator 5.052 never counts
although the tests reach them. Two are saturation arms of the per-core-rail
allocator, an H table entry (``mvp_alloc_htable.sv`` line 229) and the
current budget (``mvp_alloc_volt.sv`` line 170), which no top-level test
reaches. Verilator counts the points of a parameterized module once for each
parameter set, so every width and reset value of ``mvp_gated_reg`` adds its
own two branches.

The twelfth branch and two of the twelve lines not covered are waits of the
allocator's sequencer, listed below with the third wait of its final check.
Two more lines are the default arm of the sequencer's phase case
(``mvp_alloc_seq.sv`` lines 506 and 507), and eight are the ranking function
``rank_of`` of ``mvp_dvfs_lemmas.sv`` (lines 77 to 84), which only the proof
invariants read. None of them is excluded.

Without per-core rails each of the three waits has an assertion that it is
never taken, whose condition the allocator testbench counts and fails on when
it never occurs, and which ``make formal-alloc`` proves at two cores as part
of ``make formal``. The assertions of the first two waits in the sequencer are
built only without per-core rails, where the leakage unit's requests are
spaced. With per-core rails both waits are stated as never taken in
``dv/alloc/mvp_fv_alloc_waits.sv``, which is bound into the sequencer, and
``formal-alloc-waits-prove`` proves both at two cores, unbounded, with abc
pdr, as part of ``make formal``. The assertion of the third wait is built in
both rail structures, and ``formal-alloc-prove_rail`` proves it with per-core
rails. The waits stay in the RTL because the 16-core synthesis without them
missed timing in release 1.0 (design datasheet, *Control Path*). A
SymbiYosys miter of the sequencer with and without them, inside the allocator
with the evaluator at two cores and with the datapath results that steer the
sequencer left free, proved every output of the two equal. The miter is not
part of the flow.

The per-core-rail proof keeps the environment of ``formal-alloc-prove_rail``,
in which the leakage unit may request in up to 16 cycles running, more than
its schedule in the interface datasheet allows. The MF timer and the datapath
results that steer the sequencer (the watts compare, the trial and step
answers, the zero weight sums, the table's codes and ratios, and the idle
flags of the cost and share pipelines) are cut to free values, which can only
add behaviour, so the proof holds for the design. Bounded searches on the same
model show that the proof is not vacuous. ``formal-alloc-waits-reach_weights``
and ``formal-alloc-waits-reach_freed`` find the earliest cycle in which each
wait is decided, and ``formal-alloc-waits-cover`` looks for either wait taken
in the cycles that follow. The two reach tasks run in ``make formal`` beside
the proof, and the cover search runs only on its own target. The first run
after reset builds the H table with 128 evaluator requests before its prep
phase ends, which puts both decision points late in the run.

The table below gives each wait and the reason it cannot be taken in each
rail structure.

===================== ==================== ========================= ============================
Point                 Logic                Without per-core rails    With per-core rails
===================== ==================== ========================= ============================
``mvp_alloc_seq.sv``, The end of the setup The weight reciprocal     The minimum context posts
lines 334 and 335     contexts holding for returns within the        its own request only into an
                      the weight           minimum context           empty register, so the
                      reciprocal's result  (``a_weights_back``)      weight reciprocal was taken
                                                                     first and returns first, and
                                                                     that context's base pass
                                                                     waits for the later result
                                                                     (``a_weights_wait_never``)
``mvp_alloc_seq.sv``, The pool reciprocal  A request waits at most   The table build ends in the
if arm at line 399    holding for a busy   two cycles, and the cap   prep phase, and each base
                      evaluator            pass before the post      pass waits for the result of
                                           posts nothing for at      its context's only request,
                                           least NUM_CORES + 1       so the register is empty
                                           cycles                    when the pool reciprocal is
                                           (``a_freed_post_free``)   posted
                                                                     (``a_freed_wait_never``)
``mvp_alloc_seq.sv``, The final check's    A turn lasts five cycles  ``a_step_fit_drained``,
the wait at line 473  last fit turn ending and a cost takes four     proved in
                      while the cost       (``a_step_fit_drained``)  ``formal-alloc-prove_rail``
                      pipeline is busy
===================== ==================== ========================= ============================

The results of the per-core-rail runs are below. The first three ran together
under a load average of about 16 on eight cores, and cycles are counted from
the reset cycle of the trace. The cover search ran alone afterwards, with
little free memory on the machine, and its solver stopped, most likely for
lack of memory, so the search is a known gap and the proof stands on its
own.

================================= ================================ =========
Target                            Result                           Wall time
================================= ================================ =========
formal-alloc-waits-prove          Neither wait taken, proved       416 s
                                  unbounded
formal-alloc-waits-reach_weights  Weight wait decided at cycle 189 297 s
formal-alloc-waits-reach_freed    Pool reciprocal posted at cycle  323 s
                                  196
formal-alloc-waits-cover          Not completed. Neither wait      708 s
                                  taken at cycles 185 to 188, then
                                  the SMT solver ended without an
                                  answer at cycle 189 (status
                                  ERROR, target fails)
================================= ================================ =========

Three points are reached by one test alone. They are listed below.

=============================== ================================ ===============================
Point                           Test                             Stimulus
=============================== ================================ ===============================
``mvp_alloc_leak.sv``,          control_zero_leak_search         A zero leakage sum scaled past
conditional at the reserve                                       saturation, from a held code
saturation                                                       of 120 to the search's trials
                                                                 75 or more codes above it
``mvp_dvfs_rail.sv``, else arm  dvfs_reg_timer_saturates         REG_TIMEOUT at 0 and a rail
of the regulator timer                                           request unacknowledged for
                                                                 more than 65,536 cycles
``mvp_leak_package.sv``,        power_current_rail_zero          An interval with the rail
package current at rail code 0  (default build)                  acknowledged at code 0
=============================== ================================ ===============================

Cover points
------------

Cover points are concurrent cover properties written with ``MVP_COVER``. Each
unit has them under its own ruled title at the end of its assertion section,
in an ``ifndef SYNTHESIS`` block, and they read ports, state registers, status
flags and a few named decodes of the unit. Events that are seen only at the ports of ``mvp_pcu``, such as a
trip in the cycle of an APB write or a core that never answers, are covered by
``dv/top/mvp_pcu_cover.sv``, which is bound to ``mvp_pcu`` in both top-level
builds. The cover code uses no conditional operator and calls no RTL function,
so it adds no line or branch point of its own.

Verilator counts a cover property once over every instance of its module and
every pass of a generate loop, so a point in a per-core unit counts the event
on any core. A point that must hold for every core is written so that one hit
shows it: the drain start moves by one core per interval from core 0 after
reset, so ``c_drain_starts_last`` at the last core shows that every core has
started a drain. Points that differ by level, source, loop or group are
written out one by one.

The number of points per unit is below.

=================================== ====== ========
Unit                                Points Excluded
=================================== ====== ========
``mvp_sensor_fe``                        5        0
``mvp_droop_det``                        6        0
``mvp_throttle_arb``                    10        0
``mvp_dvfs_seq`` and its submodules     45        0
``mvp_regfile`` and its submodules      12        0
``mvp_snap_engine``                     11        0
``mvp_thermal``                          7        0
``mvp_power_est``                        2        0
``mvp_leak_current``                     4        0
``mvp_window_mon``                       3        0
``mvp_func_eval``                        2        0
``mvp_cap_ctrl``                        13        0
``mvp_budget_alloc`` and submodules      8        0
``mvp_pcu_cover`` (bound)               16        0
Total                                  144        0
=================================== ====== ========

The points that watch the current limit, the residency counters or per-core
rails exist only in the default build, and they are counted in that build
alone. The four residency saturation points are reached by deposit (see *Counter
deposits*). No cover point watches DROOP_COUNT1 or DROOP_COUNT2 at 2^32 - 1 or
the wrap of ENERGY, and those ends are checked by the reads of
counters_droop_saturate and counters_energy_wrap.

The corner cases of the requirements are covered by the points below.

======================================== =================================================
Corner case                              Cover points
======================================== =================================================
Trip in the middle of a frequency        ``c_trip_in_ratio_rise``, ``c_trip_in_ratio_fall``
transition
Regulator acknowledge that never comes   ``c_reg_timeout``, ``c_reg_fault_lowers``,
                                         ``c_reg_fault_holds_rise``
Limit below the sum of core floors       ``c_floor_conflict``, ``c_budget_at_minimum``
Bubbled, all-ones and all-zeros codes    ``c_bubble_corrected``, ``c_code_all_ones``,
                                         ``c_code_all_zeros``
Core that never answers a snapshot       ``c_silent_core``, ``c_first_beat_timeout``
Event counts saturating at full activity ``c_count_saturated``, ``c_act_sum_wide``
======================================== =================================================

The rows of the test plan are covered by the points below. Every test runs
under ``make coverage``, and the table names the points that each listed test
was written to reach, read from that test's own data file. Tests not in the
table reach points too, which are not listed here. ``plants_models`` and
``telem_model_closed_loop`` exercise the testbench models alone and have no
points of their own.

============================== ======================================================================
Test                           Cover points
============================== ======================================================================
droop_rail                     ``c_level1_trip``, ``c_level2_trip``, ``c_droop_wins``
droop_dvfs                     ``c_trip_in_ratio_rise``, ``c_trip_in_ratio_fall``,
                               ``c_trip_in_rail_change``
droop_apb                      ``c_trip_in_droop_write``
droop_codes                    ``c_bubble_corrected``, ``c_code_all_ones``, ``c_code_all_zeros``,
                               ``c_position_below_zero``, ``c_position_at_top``
droop_release                  ``c_level1_release``, ``c_level2_release``, ``c_level1_restart``,
                               ``c_level2_restart``, ``c_dwell_holds``
droop_reset                    ``c_reset_in_droop``, ``c_access_after_reset``
dvfs_trip_mid_transition       ``c_trip_in_ratio_rise``, ``c_trip_in_ratio_fall``
dvfs_targets                   ``c_target_clamp_high``, ``c_target_clamp_low``
dvfs_random                    ``c_ratio_raise``, ``c_ratio_lower``, ``c_rail_raise``,
                               ``c_rail_lower``
dvfs_reg_fault                 ``c_reg_timeout``, ``c_reg_fault_lowers``, ``c_reg_fault_holds_rise``,
                               ``c_rail_late_ack``, ``c_reg_fault_cleared``
dvfs_clk_fault                 ``c_clk_timeout``, ``c_clk_fault_holds_rail``
dvfs_reset_mid_transition      ``c_reset_in_transition``, ``c_resync_ack_in_flight``
dvfs_table_update              ``c_adopt_waits_idle``, ``c_adopt_rail_first``,
                               ``c_adopt_ratio_capped``, ``c_adopt_done``
dvfs_reset_below_boot          ``c_reset_in_transition``, ``c_resync_done``
dvfs_targets_during_decrease   ``c_target_moves_in_decrease``
dvfs_vf_pair_refused           ``c_vf_commit_refused``
telem_silent_core              ``c_silent_core``, ``c_first_beat_timeout``
telem_first_beat_edge          ``c_first_beat_last_cycle``, ``c_first_beat_timeout``
telem_stall_limit              ``c_stall_limit_reached``
telem_worst_delays             ``c_first_beat_last_cycle``, ``c_stall_limit_reached``
telem_deadline                 ``c_drain_deadline``
telem_reset_mid_snapshot       ``c_reset_in_drain``
telem_wrapper_reset            ``c_misframe_early``, ``c_misframe_late``
telem_late_every_interval      ``c_late_beat_discarded``
telem_saturated                ``c_count_saturated``, ``c_act_sum_wide``
telem_misframed                ``c_misframe_early``, ``c_misframe_late``
telem_thermal_invalid          ``c_invalid_zero``, ``c_invalid_range``
telem_thermal_trips            ``c_hot_trip``, ``c_hot_release``, ``c_critical_trip``, ``c_shutdown``
telem_thermal_config_edge      ``c_hot_trip_at_threshold``
telem_reset_cases              ``c_access_after_reset``, ``c_beat_after_reset``
telem_random_mix               ``c_drain_starts_last``, ``c_drain_finished_early``
telem_first_beat_then_idle     ``c_first_beat_withdrawn``
power_estimator_exact          ``c_act_sum_wide``, ``c_stale_core_estimate``
power_energy_carry             ``c_energy_carry``, ``c_energy_read_race``
power_current_throttle         ``c_current_throttle_on``, ``c_current_throttle_off``,
                               ``c_current_wins``
power_worst_schedule           ``c_pkg_after_deadline``
power_eval_collision           ``c_clients_collide``, ``c_alloc_waits``
power_leak_extremes            ``c_leak_zero``, ``c_leak_saturated``
power_thermal_dvfs_steps       ``c_ratio_raise``, ``c_ratio_lower``, ``c_hot_trip``
control_cap_target             ``c_limiting_short``, ``c_cap_rise``, ``c_short_trim_at_top``,
                               ``c_short_trim_at_bottom``, ``c_long_trim_at_top``,
                               ``c_long_trim_at_bottom``
control_alloc_exact            ``c_redistribution``, ``c_search_steps_up``, ``c_search_steps_down``,
                               ``c_limiting_long``, ``c_limiting_thermal``,
                               ``c_thermal_trim_at_top``, ``c_thermal_trim_at_bottom``
control_floor_conflict         ``c_floor_conflict``, ``c_budget_at_minimum``, ``c_cap_at_top``
control_clamp_same_period      ``c_budget_at_minimum``, ``c_limiting_budget_max``
control_review_ratio30         ``c_search_steps_up``, ``c_redistribution``
control_review_top_code        ``c_search_ends_at_vmax``
control_review_steep_leakage   ``c_search_steps_down``
control_mode_changes           ``c_mode_switch_in_transition``, ``c_fault_in_auto_mode``,
                               ``c_run_restarted``
control_table_shapes           ``c_search_ends_at_vmax``, ``c_sum_check_lowers``
regs_residency_sources         ``c_droop_wins``, ``c_current_wins``, ``c_thermal_wins``,
                               ``c_cap_wins``, ``c_residency_clear_counting``
counters_droop_saturate        ``c_level1_trip``, ``c_level1_release``, ``c_level2_trip``,
                               ``c_level2_release``
counters_residency_saturate    ``c_droop_residency_saturated``, ``c_current_residency_saturated``,
                               ``c_thermal_residency_saturated``, ``c_cap_residency_saturated``,
                               ``c_residency_clear_counting``
counters_energy_wrap           ``c_energy_carry``, ``c_energy_read_race``
regs_*                         ``c_lock_refuses``, ``c_vf_pending_refuses``,
                               ``c_weights_pending_refuses``, ``c_limits_pending_refuses``,
                               ``c_commit_at_boundary``, ``c_access_at_adoption``,
                               ``c_status_set_and_clear``, ``c_irq_raised``, ``c_access_from_reset``,
                               ``c_reset_in_access``, ``c_energy_read_race``
============================== ======================================================================

Mutants
=======

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to its own
copy of the source and runs the row's test there. The default top-level build
is made first, and the top-level rows build from its object cache. Under
``make -j`` every row is a make target of its own, so the rows share make's
job slots with the other targets, and the top-level rows start first. CI
starts the rows after the top-level tests (``MUTANTS_AFTER``). The rows are deliberate
test bugs. They are drawn by ``dv/mutants/draw.py`` with ``shuf`` from a fixed
source, per unit, half in control logic, from synthesized lines only (no
assertion code, no ``ifndef SYNTHESIS`` block and no enumeration member). A
survivor named in ``waivers.tsv`` with a module is proved equivalent by eqy in
the same run. Rows that do not build or whose line is gone are listed in
``dropped.tsv`` and are not run.

The proof column can also name an ``.eqy`` file in ``dv/mutants``, whose
sections are added to that row's configuration. M25 re-encodes a state of the
estimator's sequence, so ``M25.eqy`` maps the original state codes to the
mutated ones and proves the partition that holds both state registers and
their decodes by k-induction with sby (depth 4). The other partitions, and the
proofs of M15, M29 and M42, use eqy's sat strategy (depth 2). M42 is proved
with ``CORE_RAIL_EN = 0``, where its line is elaborated. The sat strategy's
base case finds no initial state once a partition holds a flop, so those
proofs rest on the induction step alone, which holds because every flop is
matched between the two designs. M28 is waived without a proof (see
``waivers.tsv``), because it is equivalent only given the behaviour of another
unit. M24 keeps its waiver without a proof for the shared-rail estimator,
where it is equivalent only under the reset rule, but its row runs in the
default build, where per-core rails kill it.

Row M04 was drawn before the rule on synthesized lines. Its line is in the
sensor front end's assertion reference function, which is not built into the
design, so it is a fault of a checker rather than of the RTL. It stays in
the table and is still killed. M17 was drawn from the sensor front end's
logic in its place.

Rows M47 to M50 are not drawn. They are placed on the allocator's rules for
costs that fall with the ratio, to show that the tests guard them: the fit's
base test (M47), the H table entry (M48), the limit of the freed budget (M49)
and the trial's rule for capped cores and bases (M50). M49 is caught only by
the unit bench's freed_limit case. M50's row runs control_falling_cost, and
the rails bench of ``test-alloc-rail-4`` and ``-16`` also fails on it.

Measurements
============

``make activity`` builds the generic Yosys netlist at 16 cores with counting
flop models in the top-level harness and prints the share of flop bits
enabled per cycle in steady state. ``make gates`` prints the generic gate count
of each unit.

Not Run
=======

The top-level test of the evaluator's two clients shows both sharing it with
exact results, but cannot show from the ports that two requests met in one
cycle, and ``test-func-eval`` covers that collision at the unit.
With P above 1 the phase of the shared clock tick is not seen at the ports.
The clock timeout is then checked against its earliest and latest cycle over
every phase, with the first tick after a write that changes P, or after a
time at 0, taken in any of the first P cycles of the new value. A fault bit
read in a cycle whose value depends on the phase is not judged in
dvfs_clk_timeout_written, and in dvfs_clk_fault the reads and ``irq_o`` must
agree with one phase.
DROOP_COUNT1, DROOP_COUNT2, the RES_* counters and ENERGY reach their ends by
deposit only and are never counted up from zero to them.
