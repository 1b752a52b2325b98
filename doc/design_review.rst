.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

###############################
Murnavo-PCU Design Review Table
###############################

.. sectnum::

The architecture was reviewed before design work by reviewers who had no
part in it and read only the requirements and the plan. Each finding below
is a case that failed on the plan as written, with its severity, the fix now
in the design or the specification, and the test or run that covers it. A
second and a third reading of the plan found more cases, and reviews of the
RTL of the first release, of the full design and two of the release
candidate found more. Per-core rails were reviewed the same way before
their RTL was written. Test names are make targets, and a
name after a colon is a test within that target (``dv/top`` tests, marked
top, run in every build of ``make test``, and the per-core-rail tests in the
builds with ``CORE_RAIL_EN``, ``test-top-default`` and ``test-top-odd``).

First Review
============

The findings of the first review are these.

==== ======================================== ======== ======================================== ============================================
No.  Failing case                             Severity Fix                                      Test or run
==== ======================================== ======== ======================================== ============================================
1    127-cycle first-beat timeout and a       Serious  First-beat timeout at most 63, total     top: telem_worst_delays, telem_stall_limit,
     100-cycle stall run the drain past cycle          stall limit, drain deadline at cycle     telem_deadline, power_worst_schedule
     575                                               520, discard path, one scaling slot per  (BUSY_END below 560)
                                                       core
2    Majority, 63-bit count and two adds do   Serious  Stage one is majority and four bit       ``make synth`` (droop path slack with the
     not fit stage one at 575 MHz                      selects at positions computed off the    SDC's input delays); ``test-droop``: latency
                                                       path                                     min and max 3
3    Energy low-half carry read with the old  Serious  Both halves written in one cycle, low    top: power_energy_carry (read pairs racing
     high half tears the 64-bit read                   read captures high                       two carries); ``test-regfile``: test_energy
4    V/F table written across a boundary is   Serious  Commit bit per shadow group, adoption at ``test-regfile``: test_commit_timing; top:
     adopted half new                                  the first boundary after commit          regs_commit_timing
5    Control path reads interval results      Serious  Held set copied in the boundary cycle,   top: control_alloc_exact and
     while they are rewritten                          control path reads only the held set     power_estimator_exact (held set bit-exact
                                                                                                across activity steps)
6    Late acknowledge taken for a later       Serious  Four-phase handshakes never withdrawn,   ``test-dvfs-seq``: test_rail_never_acks,
     request, and reset loses the real state           resynchronization after reset            test_reset_mid_transition; top:
                                                                                                dvfs_reg_fault, dvfs_reset_mid_transition
7    New V/F table allows no ratio at the     Serious  Rail raised under the old table first,   ``test-dvfs-seq``: test_adoption_caps,
     present rail                                      ratios lowered where the cap is passed   test_table_during_transition; top:
                                                                                                dvfs_table_update
8    Granted costs sum above the package      Serious  Trials costed at their own code,         ``test-alloc``: cases (a), (b) and (c) and
     budget (three cases)                              reciprocal less one ulp, exact final     random runs; top: control_clamp_same_period,
                                                       check, minimum feasible budget of the    and GRANTED_SUM at or below BUDGET in every
                                                       same held set                            control period of every control test
9    Six address bits cannot be faithful for  Serious  N = 7 for 2^x and N = 8 for 1/x          ``test-func-eval``: all 65,536 inputs of
     2^x and 1/x                                                                                each function
10   Plain PI loop overshoots the short limit Serious  Feed-forward, deadbeat gain, clamped     top: control_cap_target (peak, settling and
     by 6.4%                                           trim, margin below the limit             steady mean printed)
11   Target above the voltage cap raised at a Minor    Targets clamped to RMAX in both modes    ``test-dvfs-seq``: test_basic,
     rail below its code                                                                        test_random_soak; top: dvfs_targets
12   Clock-generator timeout had no safe      Minor    Clock fault blocks rail decreases until  ``test-dvfs-seq``: test_clock_never_acks,
     state                                             the acknowledge arrives                  test_clock_timeout_window; top:
                                                                                                dvfs_clk_fault
13   Level plus hysteresis above 63 wraps the Minor    Positions saturate at 62                 ``test-droop`` (positions at 62 and below
     release position                                                                           zero); top: droop_codes
14   A cut waits behind a rise                Minor    Rules act on the latest targets          ``test-dvfs-seq``: test_targets_during_rise;
                                                                                                top: dvfs_random
15   Narrow groups count as always enabled on Minor    Activity counted before mapping, where   ``make activity``: 6.35% of flop bits
     the mapped netlist                                enables are flop pins, and groups of     enabled per cycle at 16 cores with per-core
                                                       eight bits or more are clock-gated       rails (7.16% in release 1.0), target 15%
16   Energy wraps in 104 days, long average   Minor    Power and current with 8 fraction bits,  top: power_estimator_exact (averages with
     has a dead band                                   averages with 20 extra fraction bits     shifts up to 31)
==== ======================================== ======== ======================================== ============================================

Second Reading
==============

The cases of the second reading are these. Every one held for the plan.

==== ======================================== ======== ======================================== ============================================
No.  Failing case                             Severity Fix                                      Test or run
==== ======================================== ======== ======================================== ============================================
R1   Rule 3 compares the bare table code, so  Serious  Legality is table code plus guard band   ``test-dvfs-seq``: test_guard_band;
     ratio 31 runs at 184 with no guard band           in rules 2 and 3 and in the invariant    assertion a_freq_legal; top harness
     while the rail rises to 188                                                                invariant with the guard band
R2   Two-pass allocation walks the ratios     Serious  Binary search over rail codes, each      ``test-alloc``: case (d); top:
     down to 20 with budget unused                     trial costed at its own voltage          control_review_ratio30
R3   A late clock acknowledge after reset is  Serious  Two handshakes per interface after       ``test-dvfs-seq``:
     taken for the boot ratio, and the rail            reset, only the second trusted, and the  test_late_ack_after_reset; top:
     falls under a fast core                           rail raised to the reset VMAX before any dvfs_reset_mid_transition,
                                                       ratio moves                              dvfs_reset_below_boot
R4   Reset during a snapshot misaligns event  Serious  ``snap_last_i`` marks the 24th beat, a   top: telem_reset_mid_snapshot,
     counts and weights for good                       misframed snapshot is stale and the      telem_misframed
                                                       frame count restarts after the marker
R5   Shadow table changed after its check and Serious  Writes to a pending group's shadow       ``test-regfile``: test_commit_timing; top:
     before adoption                                   return PSLVERR                           regs_pending_refused
R6   One slow core makes three healthy cores  Serious  Wrappers hold all counts, total stall    top: telem_stall_limit (one core at the
     stale in every interval                           limit per snapshot, rotating drain order limit and one past it, no healthy core
                                                                                                stale)
==== ======================================== ======== ======================================== ============================================

While R3 was tested, the top-level testbench found that resynchronizing the
ratios before the rail could run a core at the boot ratio on a rail that an
earlier V/F table had left below that ratio's need. The rail is therefore
raised to the reset VMAX first.

Third Reading
=============

A third reading covered the snapshot framing, the allocator's search and the
shared sequencer logic. Its cases are these.

==== ======================================== ======== ======================================== ============================================
No.  Failing case                             Severity Fix                                      Test or run
==== ======================================== ======== ======================================== ============================================
T1   A scanned legality check finds core 0    Serious  Only the table search is shared. Every   ``test-dvfs-seq``: test_lower_race,
     legal, its target then rises and rule 3           core compares its ratios with the search test_target_race; top:
     raises it at the acknowledged code, and           results in the cycle of the decision,    dvfs_targets_during_decrease; assertion
     the rail is lowered on its old ratio              and a rise is blocked in the cycle of a  a_freq_legal
                                                       rail decrease
T2   A wrapper reset after 10 beats never     Serious  A snapshot past its stall limit or the   top: telem_wrapper_reset (fresh again within
     sends the rest or the marker, and the             deadline is abandoned, its beats are     two intervals)
     core stays stale until block reset                discarded up to a marker, and every core
                                                       is requested in every interval
T3   A first beat always 70 cycles late is    Serious  A snapshot whose first beat misses the   top: telem_late_every_interval
     drained in the next interval, so every            timeout is stale, and its late answer is
     snapshot covers two intervals and the             discarded
     power reads double
T4   16 equal cores, ratios 20 to 30 at 0.75  Serious  Search for the highest code whose        ``test-alloc``: case (e); top:
     V and budget for ratio 25: keeping the            uncapped split still needs it, allocate  control_review_top_code
     highest code whose capped ratios fit              there with the code cap and hand freed
     settles at the top code with ratio 14             budget back
T5   Trials reserve leakage at the held       Medium   Leakage and the minimum feasible budget  ``test-alloc``: case (f); top:
     voltage, so with leakage doubling per             scaled to each trial's code with one     control_review_steep_leakage
     100 mV the chosen point draws 146 W               evaluator call
     against 100 W and the rail swings
==== ======================================== ======== ======================================== ============================================

Review of the First-Release RTL
===============================

The RTL of the first release was read, and synthesized hierarchically with
``synth -noabc`` at 16 cores (118,107 generic gates). The findings are these.

==== ======================================== ======== ======================================== ============================================
No.  Failing case                             Severity Fix                                      Test or run
==== ======================================== ======== ======================================== ============================================
L1   The sequencer is 32,787 of 118,107       Serious  One shared search port per table, per-   ``make gates``: 11,159 generic gates in
     generic gates at 16 cores, mostly per-            core six-bit compares, valid chain in    release 1.0 (27,880 with per-core rails);
     core table lookups, legality compares             place of the fixed hold, one clock-      every ``test-dvfs-seq`` and top dvfs test
     and timers                                        timeout prescaler
L2   ``apb_pready_o`` and ``apb_pslverr_o``   Serious  Address decoded in the setup cycle, both ``test-regfile``: port-cone check and the
     are decoded from APB inputs in the same           outputs from flops, outcome from the     setup-access collision tests; top:
     cycle, a port-to-port path the SDC does           state of the access cycle                regs_apb_edges
     not budget
L3   With no ratio fitting both tables under  Serious  Such a V/F group is refused at commit    ``test-regfile``: test_vf_pair; top:
     the lower VMAX, adoption raises the rail          with VF_TABLE_ERR                        dvfs_vf_pair_refused; assertion that the
     to ratio 0's need above that VMAX                                                          rail never passes VMAX
L4   No clock gate is instantiated            Medium   Clock gates on register groups of eight  ``make activity``: 6.35% with per-core rails
                                                       bits or more that hold outside their     (7.16% in release 1.0), target 15%
                                                       work, test enable tied low
L5   Mutant M04 sits in the sensor front      Minor    Draws take only synthesized lines, M17   ``make mutants`` (M15 proved by eqy in the
     end's assertion reference function, and           added from the sensor front end, M15     run)
     M15 is waived without proof                       proved equivalent
L6   The top-level testbench takes register   Minor    Offsets, masks and shifts from           ``test-top-default``, ``test-top-minimal``
     offsets from the RTL package                      ``sw/mvp_pcu_regs.h``                    (build from the header)
==== ======================================== ======== ======================================== ============================================

Review of the Full Design
=========================

The design with all twelve units was synthesized at 16 cores and its units
were counted with ``make gates``, and the top-level tests were extended. The
findings are these.

==== ======================================== ======== ======================================== ============================================
No.  Failing case                             Severity Fix                                      Test or run
==== ======================================== ======== ======================================== ============================================
F1   The allocator is 31,502 of 168,692       Serious  Two-level table search, one read port    ``make gates``: 19,278 generic gates in
     generic gates at 16 cores although it             per per-core field, multipliers shared   release 1.0 (32,931 with per-core rails);
     works once per control period, mostly 64          between phases                           ``test-alloc`` and top control tests exact
     parallel table compares, per-core                                                          against the model
     16-to-1 reads and a multiplier per
     product
F2   Each core's four residency counters      Medium   One saturating incrementer per core for  ``make gates``: 1,206 per core against
     carry an incrementer each, although only          the four                                 1,747; top: regs_residency_sources
     the registered cause counts in a cycle
F3   A first beat presented and withdrawn     Serious  A presented first beat starts its frame  top: telem_first_beat_then_idle
     untaken in interval k and presented               whether or not it is taken
     again in interval k+1 starts the
     snapshot of k+1, whose activity then
     covers interval k
F4   Three equivalent mutants are waived      Minor    M25 proved by eqy with its state codes   ``make mutants``
     without proof, one over the limit of two          mapped and the sequence partition proved
                                                       by induction
==== ======================================== ======== ======================================== ============================================

Review of the Release Candidate
===============================

The RTL of the full design was read again before the release, and the
layout of the 4-core design was taken through global routing. The findings
are these.

==== ======================================== ======== ======================================== ============================================
No.  Failing case                             Severity Fix                                      Test or run
==== ======================================== ======== ======================================== ============================================
C1   A wrapper presents its first beat and    Serious  A stall counts from the first beat       top: telem_withdrawn_first (withdrawing
     drops ``snap_valid_i`` before the drain           presented, taken or not, so the total    core first in the order, every other core
     reaches it. Stalls count only after a             stall limit closes that core             fresh), telem_first_beat_then_idle
     beat is taken, so the drain waits there
     until the deadline and every later core
     goes stale
C2   TELEM_CFG written in an interval: the    Medium   FIRST_BEAT_TIMEOUT and STALL_LIMIT are   top: telem_cfg_timing (writes in cycle 0,
     datasheet does not say when its fields            sampled in cycle 0 and held for the      in the first-beat window, in the drain
     are sampled, so the model leaves the              interval, the filter shift is taken in   and in cycle 574)
     interval unchecked                                the cycle of the code
C3   The testbench's evaluator model accepts  Medium   The evaluator datasheet gives the table  top: power_estimator_exact and the other
     either faithful value, so leakage and             contents step by step, and the model     power tests, leakage and current checked
     current are not checked bit-exactly               builds its tables from it alone          against one value
C4   Verible's default formatting flattens    Minor    ``make format`` runs Verible with the    ``make format`` leaves the RTL unchanged
     aligned value columns                             alignment options of
                                                       ``syn/verible.flags``
C5   The top keeps its own cycle-0 copy of    Minor    The held set takes the code sampled by   top: power_estimator_exact (held set
     the rail code beside the estimator's and          the leakage unit                         bit-exact)
     the leakage unit's
C6   About twenty registers load only when    Medium   Compare enables removed. Groups that     ``make activity``: 6.35% of flop bits
     their next value differs from the                 hold load on the condition that loads    enabled per cycle with per-core rails (7.16%
     present one, which adds a comparator and          them, behind a clock gate from eight     in release 1.0), target 15%; top:
     a multiplexer per flop and lets ``make            bits. The droop path's positions and     droop_apb; ``test-regfile``
     activity`` count a register clocked               enables load on a configuration write    (configuration strobe every cycle)
     every cycle as idle                               strobe from the register file
C7   The package-current path of the leakage  Serious  Pipeline stage in the current multiply   ``make pnr`` (``mvp_leak_current``): WC
     unit misses setup by 241.8 ps after               and in the shared multiplier's add,      setup +521.8 ps after routing, on its RTL
     global routing                                    package results still final before       before per-core rails
                                                       cycle 558
C8   The allocator's phase decode reaches 432 Medium   Phase kept one-hot and slot compares     ``make synth`` in release 1.0: 57 endpoints
     of 528 endpoints within 10% of the                registered beside the slot counter, so   within 10% of the period, 12 in the
     period before placement                           every select reads flops                 allocator; ``make pnr``
                                                                                                (``mvp_budget_alloc``): WC setup +59.1 ps
                                                                                                after routing, on its RTL before per-core
                                                                                                rails
==== ======================================== ======== ======================================== ============================================

Second Review of the Release Candidate
======================================

The release candidate was read again, and its tests were checked against the
requirements' units and corner cases. The findings are these.

==== ======================================== ======== ======================================== ============================================
No.  Failing case                             Severity Fix                                      Test or run
==== ======================================== ======== ======================================== ============================================
D1   The interval checker accepts either of   Medium   The interface datasheet fixes the        top: power_rail_ack_cycle_zero,
     two operating points for an interval              acknowledged values by cycle, and both   power_ratio_ack_cycle_zero (acknowledge in
     whose cycle 0 falls next to a rail or             checkers expect exactly one operating    cycle 574, 0 and 1),
     ratio acknowledge, and the control                point                                    power_reset_first_intervals, the
     checker any of several rail codes within                                                   ``control_*`` tests
     three cycles
D2   The power tests assume                   Minor    The model follows the datasheet          top: power_current_level_reset (THROTTLE_CFG
     THROTTLE_CFG.CURRENT_LEVEL resets to 0,                                                    never written)
     while the datasheet gives 4
D3   The datasheet does not say what a write  Medium   Both timeouts read in every cycle, the   top: dvfs_reg_timeout_written,
     to DVFS_TIMEOUT does to a request that            clock timeout counts ticks up against    dvfs_clk_timeout_written, dvfs_reg_fault,
     is already waiting, and the clock                 the present value, fault read cycles     dvfs_clk_fault; ``test-dvfs-seq``:
     timeout ignores it                                stated                                   test_timeout_writes
D4   The allocator arm that waits for a busy  Minor    Shown unreachable, since the leakage     assertions a_weights_post_free and
     evaluator with the weight reciprocal is           unit never requests in two cycles        a_req_spaced in every test; ``test-alloc``:
     neither covered nor excluded                      running, and removed                     abandon case with 16 restarts behind a
                                                                                                refused request
D5   The saturation of DROOP_COUNT and the    Medium   Counters deposited near their ends from  top: counters_droop_saturate,
     residency counters and the energy wrap            the testbench, no RTL change             counters_residency_saturate,
     are never exercised, and four cover                                                        counters_energy_wrap; ``make coverage``
     points are excluded                                                                        (four points reinstated)
D6   The allocator, register file, leakage    Minor    Split into mvp_alloc_seq,                ``make lint``, ``make elab``, the unit and
     unit and sequencer are past about 600             mvp_alloc_table, mvp_regfile_config,     top-level tests; leakage split proved
     lines of logic                                    mvp_regfile_status, mvp_leak_eval,       equivalent with eqy
                                                       mvp_leak_package and mvp_dvfs_targets,
                                                       mutant rows following their lines
D7   The sequencer's targets, goals, highest  Medium   Configuration strobe from the register   ``make activity``: 6.35% of flop bits
     ratio and rail target (206 bits at 16             file, stages loaded on their events      enabled per cycle with per-core rails (7.16%
     cores) load in every cycle, and the               through clock gates, gates on the other  in release 1.0); ``test-dvfs-seq``; proof
     evaluator stages, the timebase's                  groups                                   invariant stages_current in ``make formal``
     interval counters and the snapshot
     engine's first-beat flags hold without a
     clock gate
D8   No top-level test compares               Medium   Merge and dwell model with a per-cycle   top: throttle_merge (both builds)
     ``throttle_o`` with the merge of two or           checker
     more active sources, and
     THROTTLE_STATUS.CAUSE is checked only
     through the residency counts
D9   The no-lost-trip check runs only in the  Medium   Droop checker in the harness, so every   ``test-top-default``, ``test-top-minimal``
     droop tests                                       top-level test checks ``stretch_o`` and
                                                       ``throttle_o``
D10  The latency of ``irq_o`` behind STATUS   Minor    Both stated in the interface datasheet,  top: regs_irq_sources, regs_winmin_edges
     and the cycle WINMIN changes are not              slack removed from the model
     given, so the model leaves them open by
     several cycles
D11  A regulator or clock generator reset on  Medium   Both stated in the interface datasheet   top: telem_wrapper_reset_request,
     its own, and a wrapper reset spanning                                                      telem_beat_after_wrapper_reset,
     the request cycle, are not specified or                                                    telem_thermal_cycle0, dvfs_reg_reset_alone,
     tested                                                                                     dvfs_clk_reset_alone (finding E2)
D12  Findings 1 and 4 are covered at the top  Minor    Worst first beats with stalls at the     top: telem_first_beat_and_stalls,
     level only in part                                limit and one core past it, and an       regs_vf_uncommitted
                                                       uncommitted V/F group across a boundary
D13  Detailed routing of the register file    Serious  None in the RTL or configuration. The    ``make pnr UNIT=mvp_regfile``: routed in
     keeps thousands of violations at 20% and          attempts were stopped within the first   seven detailed-routing passes (5,804, 762,
     at 12% utilization with no global-route           two passes, where thousands of           406, 14, 1, 1, 0 violations), no negative
     overflow                                          violations are normal for this router;   slack at WC or BC, on its RTL before
                                                       the run to the end routes clean          per-core rails; violation classes in the
                                                                                                design datasheet, *Layout*
==== ======================================== ======== ======================================== ============================================

Review of Release 1.0
=====================

Release 1.0 was audited against the requirements' features, corner cases,
resets and results table, by reading the datasheets, the test sources and the
logs of the last runs. The findings are these.

==== ======================================== ======== ======================================== ============================================
No.  Failing case                             Severity Fix                                      Test or run
==== ======================================== ======== ======================================== ============================================
E1   The top-level tests run only at 16 cores Medium   Two more top-level builds, at 2 cores    ``make test-top-two``, ``make test-top-odd``
     with both options and at 4 cores with             with CURRENT_LIMIT_EN and at 7 cores     (100 tests each in release 1.0, 101 and 116
     neither, although NUM_CORES runs from 2           with RESIDENCY_EN, and tests that        with per-core rails); tests take their core
     to 16 and the options are independent             assumed a core count fixed               roles from the build
E2   No top-level test resets the regulator   Medium   Plant reset modes that lose a request,   top: dvfs_reg_reset_alone,
     or a clock generator on its own                   and the acknowledge held low in a        dvfs_clk_reset_alone, plants_reset_alone
                                                       plant's reset stated
E3   No top-level test resets the block in    Medium   Resets at seven points of a capping and  top: control_reset_mid_run
     the middle of a control run                       allocator run, reset values of BUDGET,
                                                       GRANTED_SUM and MIN_FEASIBLE and the
                                                       held set after reset stated
E4   The throttle checker accepts a cap level Medium   Exact cycles of the capping run, the     every top-level test (throttle checker);
     change over 50 cycles, either value for           register writes and the current state    top: throttle_merge
     two cycles after a throttle field write,          stated, and the checker predicts the
     and no value at CAP_STATUS reads in               cap and current levels from its models
     cycles 560 and 561
E5   Two lines and two arms of the allocator  Minor    Shown unreachable, with an assertion     ``make formal`` (formal-alloc),
     sequencer are never covered                       for each; kept, because synthesis        ``make test-alloc``, ``make synth``
                                                       without them missed timing               (release 1.0: -98.2 ps without, +83.1 ps
                                                                                                with)
E6   The register file keeps its own decode   Minor    Types in mvp_regfile_pkg, gated          ``make test-regfile``, top: the regs_*
     types and repeats its gated-register              registers through mvp_gated_reg          tests, ``make lint``, ``make elab``; eqy run
     pattern                                                                                    outside the make targets
E7   ``.ci/run`` takes 2,816 s against its    Serious  Set-up code at -O0, shards, ccache, one  ``.ci/run``: 642 s in release 1.0, 1,440 s
     30-minute aim, and one test is 65% of             make call; power_energy_carry reaches    with per-core rails
     the 16-core run                                   its carries from deposited values
E8   PENDING and TIMED_OUT clearing are not   Minor    Stated in the interface datasheet        top: dvfs_reg_reset_alone,
     stated                                                                                     dvfs_clk_reset_alone (judged up to the
                                                                                                acknowledge only)
E9   README overstates the mutant counts and  Minor    Counts from the last run, the exception  ``make mutants``, ``make formal``
     the allocator's budget rule, and the              named, the formal row made exact
     formal row's builds
==== ======================================== ======== ======================================== ============================================

Review of Per-Core Rails
========================

The plan's section on per-core rails from integrated regulators was read
against the requirements before its RTL, across ordinary operation, limits
and mode changes, and the budgets. The findings are these.

==== ======================================== ======== ======================================== ============================================
No.  Failing case                             Severity Fix                                      Test or run
==== ======================================== ======== ======================================== ============================================
P1   Reset values VMAX 240, HEADROOM 8, GUARD Serious  Commit check refuses a group with VMAX   ``test-regfile`` (the P1 group refused);
     4; a group with HEADROOM 2 and CODE[63]           less HEADROOM above 232, the reset VMAX  top: rail_review_p1 (the refusal, then a
     = 234 and a core at ratio 63 and code             less the reset HEADROOM                  reset at the largest accepted group with
     238; after a reset the second                                                              the plants running, both invariant parts
     resynchronization step sets the core                                                       held every cycle)
     code to 232 with the clock still at 63
P2   (a) A cut to ratio 25 during an          Serious  Both groups for every legality test      top: rail_review_p2a, rail_review_p2b;
     adoption that raises CODE[25] from 172            from the adoption's start to the         ``test-dvfs-seq`` (rails bench adoption
     to 176 leaves the core code legal only            switch; an adoption takes a timed-out    tests); ``make formal``
     under the old table. (b) A dead core              core at its worst case and waits for     (formal-dvfs_rails.prove)
     regulator keeps a handshake outstanding,          the fault clear only if it is still
     so the group is never adopted; with a             illegal under the new group
     late acknowledge, a HEADROOM rise from 6
     to 12 switches with 226 + 12 above 232
P3   7 trials over 115 codes, two products    Serious  H rebuilt only on a change, search over  ``test-alloc`` (every run checked against
     per core and a 128-request table build            distinct codes, one per-core cost per    1,725 cycles; worst run 1,450 cycles at 16
     take about 1,840 cycles, past three               cycle                                    cores, design datasheet)
     intervals
P4   A missed clock acknowledge holds core    Medium   The search starts at the sequencer's     ``test-alloc`` (case_rail_floor, floor
     3's code at 226 and the rail at 232; the          rail floor, and the minimum feasible     232); ``test-dvfs-seq`` (rail floor in
     search picks 200 and charges 300 A as             budget is computed there                 both structures, and the rail lowered past
     300 W while the real draw is 348 W                                                         a timed-out clock to its code plus
                                                                                                HEADROOM); top: rail_timeouts
P5   ``CURRENT_LIMIT_EN = 0`` removes the     Medium   With per-core rails the option removes   top: power_core_codes_exact in
     package current, from which per-core              only the peak-current compare, the       ``test-top-odd`` (PKG_CURRENT and
     rails form package power, so nothing              current throttle and their registers     PKG_POWER bit-exact without the current
     caps power                                                                                 limit)
P6   Minimum feasible budget 94.50 W          Medium   MF rounded up, floor and minimum tests   ``test-alloc`` (case_round_up,
     truncated below what the cores at                 in watts, negative remainder clamped at  case_low_budget)
     RATIO_MIN draw; the floor test fails              zero
     and the split gets a negative remainder
P7   An adoption that raises HEADROOM from 4  Minor    None. The error lasts one control        None
     to 12 is costed under the old group for           period and the capping loop acts on
     one period                                        measured power
==== ======================================== ======== ======================================== ============================================

The unit testbench of the sequencer found one more case in the plan's commit
check, which is listed below.

==== ======================================== ======== ======================================== ============================================
No.  Failing case                             Severity Fix                                      Test or run
==== ======================================== ======== ======================================== ============================================
P8   Reset group active; a group with CODE[r] Serious  Ratio 0 is checked with the higher of    ``test-dvfs-seq`` (rails bench
     = 96 + r, GUARD 4, HEADROOM 20, VMAX 120          the two needs plus the larger of the     test_adoption_ratio_zero);
     passes a ratio-0 check made per group,            two HEADROOM values against the lower    ``test-regfile``
     but the adoption applies both groups at           VMAX
     once and needs 104 + 20 above 120, so it
     never completes
==== ======================================== ======== ======================================== ============================================

Review of Per-Core Rails as Built
=================================

The per-core-rail RTL and testbench were read again after they were built,
and the closure runs found two more cases. The findings are these.

==== ======================================== ======== ======================================== ============================================
No.  Failing case                             Severity Fix                                      Test or run
==== ======================================== ======== ======================================== ============================================
B1   mvp_dvfs_seq.sv holds about 840 lines of Minor    Split into mvp_dvfs_ratio, mvp_dvfs_rail ``make formal`` (formal-dvfs_seq.prove,
     logic with 140 lines of proof invariants          and mvp_dvfs_boot with the rules kept in formal-dvfs_rails.prove); ``make
     between them, and the clock and core              mvp_dvfs_seq, one mvp_timeout_tick for   formal-extra`` (dvfs_top.prove);
     regulator prescalers are the same logic           both prescalers, the invariants in the   ``test-dvfs-seq``; mutant rows M11, M19,
     twice                                             proof-only mvp_dvfs_lemmas               M35, M39 to M42 moved with their lines
B2   With per-core rails MF, and so the       Medium   MF is handed to the capping controller   top: control_cap_throttle_cycle (runs with
     capping run, came at a cycle that                 at start + 7N + 166 in every run, with   and without a table build), the throttle
     depends on an H table build, and the              an assertion that it is ready by then;   checker in every top-level test; ``test-
     throttle checker accepted either cap              the checker compares the cap level in    alloc`` (the MF cycle of every run)
     level over a window, so a cap throttle a          its one cycle
     period early or late passed
B3   The allocator grew from about 23,400 to  Minor    The watts test shares the current        ``test-alloc`` (worst run 1,450 cycles at 16
     41,459 cells at 16 cores with per-core            budget's multiplier and the H entries    cores); hierarchical synthesis of the
     rails, against added arithmetic that was          load behind their own gates (45,920 to   allocator alone, outside the make targets
     to reuse the existing multipliers                 42,549 cells with the hierarchy kept).   (design datasheet, *Control Path*)
                                                       Reading H over two cycles would take the
                                                       worst run to about 1,900 cycles, past
                                                       1,725, and is not done
B4   The capping controller took the whole    Medium   The controller takes the two averages    ``make pnr`` (mvp_cap_ctrl); top: the
     held set, 2,330 ports at four cores with          and the maximum temperature              control_* tests
     per-core rails, and its layout stopped
     at pin placement (PPL-0024)
B5   At 16 cores the rail target's maximum    Serious  Both maxima are balanced trees, each     ``make synth``; ``make formal``
     over the cores was a chain of sixteen             core's higher code is a register of its  (formal-dvfs_rails.prove, lemma on the kept
     compares behind each core's higher code,          own, and ``make synth`` keeps each unit  code); ``test-dvfs-seq``
     -2,457 ps in a synthesis with the                 and flattens it inside. The adoption     (test_adoption_ack_at_boundary)
     hierarchy kept; a flat synthesis mapped           rules then missed by -250.1 ps from the
     adders as ripple chains, -2,562 ps                ratio acknowledge port, and now take
                                                       each handshake's acknowledge from the
                                                       cycle before (sequencer +128.0 ps). The
                                                       allocator's -29.2 ps is open (Known
                                                       Issues)
B6   The register file and the held set had   Minor    One rule in ``syn/die_rule.tcl`` sizes   ``make pnr`` (mvp_cap_ctrl and
     die settings of their own in                      every die for its cells at 45% or for    mvp_leak_current routed under it; the
     ``syn/config.mk``, sized for their pins           its ports at 1.3 pin places per port     register file's run stopped for memory,
                                                       bit, and spreads a pin-sized die's       not routed)
                                                       cells
==== ======================================== ======== ======================================== ============================================
