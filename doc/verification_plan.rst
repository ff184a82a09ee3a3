..
   ============================================================================
   verification_plan.rst : verification plan of the calibration engine
   ============================================================================

=================================
Chegutu-TIADC verification plan
=================================

1. Strategy
===========

The block is checked against one transaction-level, bit-exact C model
(``dv/model``). The top testbench (``dv/tb``) steps the model over DPI-C once
per rising clock edge with the port values sampled at that edge, and compares
every output port in every cycle (``prdata`` and ``pslverr`` while ``pready``
is high). At every swap it compares the active, shadow and last-good banks and
checks each field against the clamps in force, and at every snapshot it
compares all statistics. Two checks written from the specifications run beside
the model: a reference lane filter (design specification, section 2.3) checks
each output word against the bank expected from the software writes (until
the first enabled block), and ``pready`` is checked against the transfer rules
(interface specification, section 4.1). Each run starts the block from a random register state.

The error former and the adaptation engine have their own benches
(``dv/unit``), which drive the unit inputs directly and compare against the
per-unit functions of the model (``chg_ref_error``, ``chg_ref_adapt_lane``).
The model has a self-test of hand-computed vectors (``test_model.c``).

Calibration quality is judged on the model, since the top tests hold the RTL
to it bit for bit. The converter model (``dv/convmodel``, NumPy and SciPy)
draws the lane mismatch, writes quantized lane samples, fits the
least-squares optimum bank and measures the interleaving spurs. ``gate.py``
runs the model in closed loop on these samples and reports the spur before
calibration, after it and at the optimum, the coefficient error and the
convergence time. Pass limits for these
figures are not set yet. Only the coherent case has an expected outcome (every
block frozen).

The bank swap and the clamps are proved on ``chg_bank`` at b2w8c14 with
SymbiYosys (section 5). Mutants are one-line operator faults drawn by
``scripts/mutants.py`` into ``dv/mutants/table.csv``. Each is applied to a copy
of the RTL and run against a named test, and it counts as killed only when the
simulator reports an error (a check, an assertion or the watchdog). Coverage
will be collected with Verilator. The target is 90% line and 90% branch
coverage of ``rtl/`` and every cover point of section 4.

2. Runs
=======

The runs and their state in continuous integration (``make ci``) are listed
below.

===============  ==========================  ==========================================
Run              Command                     State
===============  ==========================  ==========================================
lint             ``make lint``               in CI, Verilator and slang, six builds
elaboration      ``make elab``               in CI, synthesis elaboration, six builds
model self-test  ``make model-test``         in CI
unit tests       ``make unit-test``          in CI, ``unit.list`` on the simulator
top tests        ``make top-test``           called by CI, ``regress.list`` not yet in
                                             the repository
Verilator tests  ``make verilator-test``     called by CI, ``verilator.list`` not yet
                                             in the repository
mutants          ``make mutants``            called by CI, no mutant table yet
formal           ``formal/chg_bank.sby``     not in CI, no make target
coverage         none                        not in CI, ``run_tests.py --coverage``
                                             adds Verilator line coverage
converter gate   ``dv/convmodel/gate.py``    not in CI
layout           none                        not run
===============  ==========================  ==========================================

No top test and no mutant runs in CI until the two lists and the mutant table
exist.

3. Tests
========

The tests that exist are listed below. Every top test also makes the model
and reference checks of section 1. The top tests take any build through
``CHG_BUILD`` but are not yet in a list, so their builds are not fixed.

=============  =====  ===========  ============================================  ==========
Test           Level  Builds       Checks                                        Finding
=============  =====  ===========  ============================================  ==========
test_model     model  default,     lane filter rounding and saturation, step     R3, R5, R8
                      W8 C14       limits, latency, reset values, APB errors,
                                   ownership, event and block timing, commit
                                   landing, guard state, gear change
chg_error_tb   unit   default,     500 snapshots (zero, DC, alternating, full    R1, R2,
                      b2w8c14,     scale, tiny, huge, sparse, tones, noise)      R10, R11,
                      b16w14c20    with random QUAL: verdict, reasons, every     S1
                                   error, busy and decide timing, reset in
                                   mid-sequence
chg_adapt_tb   unit   default,     500 random blocks with random gears, clamps,  R4, R8, R9,
                      b2w8c14,     REVERT_COUNT and MAGNITUDE: every shadow      R12, S2, S4
                      b16w14c20    write, decision, gear, armed, bad run,
                                   commits, reset in mid-sequence, loops for
                                   the step rule and the leakage
latency        top    any          latency of isolated words, reset bank         none
two_lanes      top    any          impulses on each lane under a random bank,    none
                                   extreme samples, outer taps across words
fg_bank        top    any          shadow loads, commit landing at the first     none
                                   swap point, STATUS pending bits, banks after
                                   the commit, SWAP and COMMIT_DONE with W1C
commit_edges   top    any          commits 1 cycle before a block start, on it,  none
                                   1 to 3 cycles after it and mid-block
r5_enable      top    any          load, commit and enable in one block, in      R5
                                   three orders, then the loaded bank runs
r5_disable     top    any          ENABLE cleared with an update swap pending,   R5
                                   shadow writes and commits refused up to the
                                   landing edge and accepted after it
r13_clamp      top    any          staged and in-force clamps, commit refused    R13
                                   for a minimum above its maximum, banks
                                   saturated at the commit swap
reset_mid      top    any          resets in mid-traffic, APB access and word    none
                                   in the first cycle after reset, transfer
                                   held through reset
regmap         top    any          reset values, RW bits, read-only, unmapped    none
                                   and unaligned addresses, strobes,
                                   OVR_STICKY, STREAM_GAP, W1C, irq, counters
random         top    any          30000 cycles of mixed APB traffic over        none
                                   streams with gaps, overrange and full scale
=============  =====  ===========  ============================================  ==========

The tests below are planned and do not exist yet.

==============  =====  ========================================================  ==========
Test            Level  Checks                                                    Finding
==============  =====  ========================================================  ==========
top lists       top    ``regress.list`` and ``verilator.list`` with the ten top  none
                       tests on all six builds
freeze_reasons  top    each freeze reason alone, a gap inside a window and       none
                       right after it, clip count at CLIP_LIMIT and one above
r6_tones        unit   equal tones at fs/16 and fs/8 on 8 lanes                  R6
r7_saturation   top    a bank that saturates the output without input overrange  R7
s4_enable       top    uncommitted shadow writes, then ENABLE                    S4
gears           top    gear change, and a revert in each gear                    R8, R9
irq_causes      top    every cause, W1C at the edge of a set, CLEAR_COUNTERS at  none
                       the edge of an increment
request_edges   top    ENABLE and BLOCK_LOG2 written at a block-start edge, low  none
                       word read at a snapshot edge
tones           top    converter-model tones at k*fs/(2*LANES), odd and even k   S1
gate limits     gate   pass limits for spur and convergence, run in CI           R1, R2, R10,
                                                                                 R11, S2
==============  =====  ========================================================  ==========

4. Cover points
===============

The cover points are listed below. None is collected yet, so the last column
names the test that is written to reach the event, not a measured hit.

======================  ============================================  ===========================
Cover point             Event                                         Reached by
======================  ============================================  ===========================
commit_on_swap_point    commit acting at the swap-point edge          commit_edges, test_model
commit_off_swap_point   commit acting around a block start            commit_edges
shadow_refused_owned    shadow write refused in an enabled block      test_model, random
shadow_refused_pending  shadow write or commit refused, swap pending  r5_enable, r5_disable
clamp_refused_pending   clamp write refused, commit pending           r13_clamp
commit_refused_clamps   commit refused, a minimum above its maximum   r13_clamp
freeze_<reason>         each of the six freeze reasons                chg_error_tb, top planned
b_frozen                qualified block with B frozen                 chg_error_tb, chg_adapt_tb
d_negative_both         qualified blocks with D < 0 and with D >= 0   chg_error_tb, chg_adapt_tb
revert_<gear>           revert in acquisition and in tracking         chg_adapt_tb (any gear)
gear_change             acquisition to tracking                       chg_adapt_tb, test_model
irq_<cause>             each of the nine interrupt causes             regmap, fg_bank (four
                                                                      causes), rest planned
w1c_with_set            W1C clear at the edge that sets the cause     planned
overrange_lane_<m>      overrange on each lane                        regmap (random lanes)
gap_in_window           invalid word inside a statistics window       random, directed planned
gap_after_window        invalid word right after the window           planned
output_saturation       saturated output lane                         two_lanes, test_model
error_saturation        error at the limit of its range               chg_error_tb
reset_mid_block         reset in mid-block                            reset_mid, random, unit
                                                                      benches
apb_first_cycle         APB access in the first cycle after reset     reset_mid, test_model
apb_held_in_reset       transfer started in reset, served after it    reset_mid
two_lane_neighbors      outer taps across words with two lanes        two_lanes at b2 builds
tone_even_k             tone at k*fs/(2*LANES), even k, DC included   chg_error_tb
tone_odd_k              tone at k*fs/(2*LANES), odd k                 chg_error_tb, gate
leakage_and_magnitude   updates with leakage and in magnitude mode    chg_adapt_tb
======================  ============================================  ===========================

5. Formal proofs
================

``formal/chg_bank.sby`` reads ``chg_bank`` with the harness
``formal/chg_bank_formal.sv`` at b2w8c14 and holds three tasks: an induction
proof of depth 8, a bounded check of depth 24 and a cover run of depth 12. The
environment of the bank (ownership, the lock on staged clamps, engine writes
within the clamps, no engine request at a swap point) is assumed. The same
conditions are asserted in simulation, except the lock on the staged clamps.
The proof has not been run in CI. Its properties are listed below.

========================  ==========================================================
Property                  Statement
========================  ==========================================================
f_active_held             the active bank changes only at a swap
f_swap_loads_shadow       an update or revert swap copies the shadow bank to active
f_commit_loads_saturated  a commit loads the active bank from the shadow bank,
                          saturated to the staged clamps
f_commit_aligns_banks     the three banks are equal after a commit
f_clamp_force_at_commit   the clamps in force change only at a commit, to the
                          staged clamps
f_banks_in_range          every bank field lies within ordered clamps in force
f_commit_clamps_ordered   the staged clamps are ordered while a commit is pending
f_commit_within_swap      a pending commit implies a pending swap (induction aid)
========================  ==========================================================

The cover task asks for a commit swap, an engine swap and a commit that
changes the bank by saturation.

6. Review findings
==================

The findings of the design review and the test or run that covers each are
listed below. "In CI" means the test is in ``unit.list`` or in
``make model-test``. A top test waits for ``regress.list``, and the gate has no
pass limits yet.

=====  ============================================================  ===========================
Id     Covering test or run                                          State
=====  ============================================================  ===========================
R1     chg_error_tb compares e_b, b_freeze and d_negative. B on      unit in CI, gate not in CI
       converter samples is exercised by the gate cases plan-c.
R2     chg_error_tb compares every error bit for bit. The absence    unit in CI, gate not in CI
       of ratcheting on converter samples is left to the gate.
R3     test_model checks ties to even on G. The top tests compare    model in CI, top no list
       every output word under random banks.
R4     chg_adapt_tb loops the sign pattern + + - - at UP_RUN 3       unit in CI
       (step must settle at 2^QMIN) and UP_RUN 1 (must cycle).
R5     r5_enable and r5_disable. test_model checks the refusals.     top no list, model in CI
R6     not yet covered. chg_error_tb checks the degenerate reason    planned
       against the model but never draws the equal tones.
R7     not yet covered. No test saturates the output without input   planned
       overrange (clip_count is compared at every snapshot).
R8     chg_adapt_tb compares armed and the bad run every cycle       unit in CI
       from reset. test_model checks the clear at a commit.
R9     chg_adapt_tb draws separate guard bounds for each gear.       unit in CI
R10    chg_error_tb compares d_negative. The 16-lane band case       unit in CI, gate not in CI
       (band-16) reports D in the gate.
R11    chg_error_tb compares e_b, formed by cross-multiplication.    unit in CI
R12    chg_adapt_tb drives every field toward a negative target      unit in CI
       with leakage on and requires it within one LSB below it.
R13    r13_clamp, and f_commit_loads_saturated, f_banks_in_range     top no list, formal not run
       and f_clamp_force_at_commit.
S1     chg_error_tb compares the coherent reason. The gate case      unit in CI, gate not in CI
       plan-a-coherent expects every block frozen.
S2     chg_adapt_tb compares the B direction for both signs of D.    unit in CI, gate not in CI
       The gate cases plan-c preset B to +512 and -512.
S3     not yet covered. No fix exists, and the gate case             known issue
       plan-b-flat measures the residual spur.
S4     chg_adapt_tb checks that each update writes all four fields   unit in CI
       of every lane from the active bank. A top test is planned.
=====  ============================================================  ===========================
