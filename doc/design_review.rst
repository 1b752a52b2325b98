.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

################################
Murnavo-PCU Design Review Table
################################

.. sectnum::

The architecture was reviewed before design work by reviewers who had no
part in it and read only the requirements and the plan. Each finding below
is a case that failed on the plan as written, with its severity, the fix now
in the design or the specification, and the test or run that covers it. A
second reading of the plan against the requirements found six more cases,
listed in the second table. Test names are make targets, and a name after a
colon is a test within that target (``dv/top`` tests run in
``test-top-default`` and ``test-top-minimal``).

First Review
============

The findings of the first review are these.

=== ========================================= ======== ======================================== ==========================================
No. Failing case                              Severity Fix                                      Test or run
=== ========================================= ======== ======================================== ==========================================
1   127-cycle first-beat timeout and a        Serious  First-beat timeout at most 63, stall     Not built yet. Test plan: every core
    100-cycle stall run the drain past                 limit, drain deadline, discard path,     answering at the last allowed cycle with
    cycle 575                                          one scaling slot per core                stalls at the limit and one past it
2   Majority, 63-bit count and two adds do    Serious  Stage one is majority and four bit       ``make synth`` (droop path slack with
    not fit stage one at 575 MHz                       selects at positions computed off the    the SDC's input delays);
                                                       path                                     ``test-droop``: latency min and max 3
3   Energy low-half carry read with the old   Serious  Both halves written in one cycle, low    Not built yet (window monitor). The
    high half tears the 64-bit read                    read captures high                       capture is in the register file:
                                                                                                ``test-regfile``: test_energy
4   V/F table written across a boundary is    Serious  Commit bit per shadow group, adoption at ``test-regfile``: test_commit_timing;
    adopted half new                                   the first boundary after commit          top: regs_commit_timing
5   Control path reads interval results       Serious  Held set copied at the end of the        Not built yet. Test plan: bit-exact
    while they are rewritten                           period's last interval                   allocation across an activity step
6   Late acknowledge taken for a later        Serious  Four-phase handshakes never withdrawn,   ``test-dvfs-seq``: test_rail_never_acks,
    request, and reset loses the real state            resynchronization after reset            test_reset_mid_transition;
                                                                                                top: dvfs_reg_fault,
                                                                                                dvfs_reset_mid_transition
7   New V/F table allows no ratio at the      Serious  Rail raised under the old table first,   ``test-dvfs-seq``: test_no_legal_ratio,
    present rail                                       ratios lowered where the cap is passed   test_table_during_transition;
                                                                                                top: dvfs_table_update
8   Granted costs sum above the package       Serious  Second pass capped at first, reciprocal  Not built yet (allocator). Test plan:
    budget (three cases)                               less one ulp, exact final check          the three cases in the allocator's own
                                                                                                testbench, sum checked every period
9   Six address bits cannot be faithful for   Serious  N = 7 for 2^x and N = 8 for 1/x          ``test-func-eval``: all 65,536 inputs of
    2^x and 1/x                                                                                 each function
10  Plain PI loop overshoots the short limit  Serious  Feed-forward, deadbeat gain, clamped     Not built yet. Test plan: capping-loop
    by 6.4%                                            trim, margin below the limit             target run with its limit stated
11  Target above the voltage cap raised at a  Minor    Targets clamped to RMAX in both modes    ``test-dvfs-seq``: test_basic,
    rail below its code                                                                         test_random_soak; top: dvfs_targets
12  Clock-generator timeout had no safe       Minor    Clock fault blocks rail decreases        ``test-dvfs-seq``:
    state                                              until the acknowledge arrives            test_clock_never_acks;
                                                                                                top: dvfs_clk_fault
13  Level plus hysteresis above 63 wraps the  Minor    Positions saturate at 62                 ``test-droop`` (positions at 62 and
    release position                                                                            below zero); top: droop_codes
14  A cut waits behind a rise                 Minor    Rules act on the latest targets          ``test-dvfs-seq``:
                                                                                                test_targets_during_rise;
                                                                                                top: dvfs_random
15  Narrow groups count as always enabled on  Minor    Activity counted before mapping, where   Not run yet (enable-activity target
    the mapped netlist                                 enables are flop pins                    belongs to the third release)
16  Energy wraps in 104 days, long average    Minor    Power and current with 8 fraction bits,  Not built yet (formats fixed in
    has a dead band                                    extra fraction bits in averages          ``mvp_pkg``)
=== ========================================= ======== ======================================== ==========================================

Second Reading
==============

The cases of the second reading are these. Every one held for the plan.

=== ========================================= ======== ======================================== ==========================================
No. Failing case                              Severity Fix                                      Test or run
=== ========================================= ======== ======================================== ==========================================
R1  Rule 3 compares the bare table code, so   Serious  Legality is table code plus guard band   ``test-dvfs-seq``: test_guard_band;
    ratio 31 runs at 184 with no guard band            in rules 2 and 3 and in the invariant    assertion a_freq_legal; top harness
    while the rail rises to 188                                                                 invariant with the guard band
R2  Two-pass allocation walks the ratios      Serious  Binary search over rail codes, each      Not built yet. Rule in the interface
    down to 20 with budget unused                      trial costed at its own voltage          datasheet, case in the test plan
R3  A late clock acknowledge after reset is   Serious  Two handshakes per interface after       ``test-dvfs-seq``:
    taken for the boot ratio, and the rail             reset, only the second trusted, and the  test_late_ack_after_reset;
    falls under a fast core                            rail raised to the reset VMAX before     top: dvfs_reset_mid_transition,
                                                       any ratio moves                          dvfs_reset_below_boot
R4  Reset during a snapshot misaligns event   Serious  ``snap_last_i`` marks the 24th beat, a   Not built yet. Port and rule in the
    counts and weights for good                        misframed snapshot is stale              interface datasheet, case in the test
                                                                                                plan
R5  Shadow table changed after its check and  Serious  Writes to a pending group's shadow      ``test-regfile``: test_commit_timing;
    before adoption                                    return PSLVERR                           top: regs_pending_refused
R6  One slow core makes three healthy cores   Serious  Wrappers hold all counts, total stall    Not built yet. Rule in the interface
    stale in every interval                            limit per snapshot, rotating drain       datasheet, case in the test plan
                                                       order
=== ========================================= ======== ======================================== ==========================================

While R3 was tested, the top-level testbench found that resynchronizing the
ratios before the rail could run a core at the boot ratio on a rail that an
earlier V/F table had left below that ratio's need. The rail is therefore
raised to the reset VMAX first.
