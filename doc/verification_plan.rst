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
is high). At each swap it compares the active, shadow and last-good banks and
checks each field against the clamps in force, and at each snapshot it
compares all statistics. Two checks written from the specifications run beside
the model: a reference lane filter (design specification, section 2.3) checks
each output word against the bank expected from the software writes (until
the first enabled block), and ``pready`` is checked against the transfer rules
(interface specification, section 4.1). Each run starts the block from a
random register state.

The error former and the adaptation engine have their own benches
(``dv/unit``), which drive the unit inputs directly and compare against the
per-unit functions of the model (``chg_ref_error``, ``chg_ref_adapt_lane``).
The model has a self-test of hand-computed vectors (``test_model.c``).

Calibration quality is judged on the model, since the top tests hold the RTL
to it bit for bit. The converter model (``dv/convmodel``, NumPy and SciPy)
draws the lane mismatch, writes quantized lane samples, fits the
least-squares optimum bank and measures the interleaving spurs. ``gate.py``
runs the model in closed loop on these samples. A case fails when an output
word differs from the lane filter, when a B update goes against its rule, or
when the residual spur lies more than 1.5 dB above the optimum (and, on noise
from 0.02 to 0.08 of the full rate, falls by less than 20 dB). The coherent
case must stay frozen and the cases with a preset B must move B toward the
other lanes. ``rtl_targets.py`` applies the same targets to the RTL.

The bank swap and the clamps are proved on ``chg_bank`` at b2w8c14 with
SymbiYosys (section 5). Mutants are one-line operator faults listed in
``dv/mutants/table.csv``. Each is applied to a copy of the RTL and run against
a named test, and it counts as killed only when the simulator reports an
error (a check, an assertion or the watchdog). Coverage will be collected
with Verilator. The target is 90% line and 90% branch coverage of ``rtl/``
and every cover point of section 4.

2. Runs
=======

The runs and their state in continuous integration are listed below.
``make ci`` runs ``lint``, ``test``, ``elab`` and ``mutants``, and ``make
test`` runs ``model-test``, ``unit-test``, ``top-test`` and
``verilator-test``. A run named in ``dv/tests/known_failures.list`` is run
and reported, but its failure does not fail continuous integration.

===============  =======================  ===  ============================================
Run              Command                  CI   Content
===============  =======================  ===  ============================================
lint             ``make lint``            yes  Verilator -Wall and slang, six builds
model self-test  ``make model-test``      yes  ``test_model.c``
unit tests       ``make unit-test``       yes  ``unit.list``, two benches on three builds
top tests        ``make top-test``        yes  ``regress.list``, 179 runs on six builds,
                                               168 pass and 11 known failures
Verilator tests  ``make verilator-test``  yes  ``verilator.list``, 14 top runs
elaboration      ``make elab``            yes  synthesis elaboration check, six builds
mutants          ``make mutants``         yes  30 rows, 29 killed, M10 waived as equivalent
formal           ``make formal``          no   ``chg_bank`` proof, about 1.5 minutes
algorithm gate   ``make gate``            no   results in design specification section 9.2
misadjustment    ``make misadjust``       no   results in design specification section 9.1
RTL targets      ``make targets``         no   design specification section 9.3, and the
                                               bandwidth case below
long tests       none                     no   ``long.list``, 224 top runs
synthesis        ``make synth``           no   default build
coverage         none                     no   not run (``run_tests.py --coverage``)
layout           none                     no   not run, nor routed-netlist equivalence
                                               and gate-level simulation
===============  =======================  ===  ============================================

The known failures of ``regress.list`` are ``default loop poplar``, the
closed loop in magnitude mode, which ends in a limit cycle with the reset
gears, and ten runs of ``bandwidth``, ``tracking_long`` and ``outlier``,
which fail because B does not reach its least-squares value and the common
mode of the coefficients is not held (section 3). ``b2w14c20 tracking_long
woad`` passes, as the all-lane mean never moved at two lanes in that run.
``known_failures.list`` names six runs of ``long.list`` for the
magnitude-mode limit cycle and the eight long runs of the new tests.

Case d of ``make targets`` has bandwidth mismatch alone, drawn within +-3% of
the 0.5 fs front-end corner, on noise from 0 to 0.45 of the full rate at
-16 dBFS rms. It runs 2^23 words on the default build, and its steady level
is the median spur of the last quarter. The figures are given below.

==============================  =============================  ==========  ======
Figure                          Result                         Target      Status
==============================  =============================  ==========  ======
spur before / after / optimum   -54.2 / -58.6 / -61.8 dBc
after against the optimum       3.14 dB above                  1.5 dB      missed
within 1 dB of the steady spur  0.375M samples per lane        2^21        met
==============================  =============================  ==========  ======

The spur reaches -60.3 dBc near the end of acquisition, rises to -58.2 dBc
after the change to tracking and then falls by only 0.4 dB over the last
6M words. The early settling therefore reflects a steady level 3.1 dB above
the optimum, not convergence to it.

3. Tests
========

The model self-test and the unit benches are listed below with their builds
from ``unit.list``. The finding column gives the findings of section 6 for
which the design review names the test.

============  =====  ==========  ==========================================================  =======
Test          Level  Builds      Checks                                                      Finding
============  =====  ==========  ==========================================================  =======
test_model    model  model only  lane filter rounding (ties to even) and saturation, error   none
                                 formulas, step exponent, latency, reset values and gear
                                 words, APB errors, input events, guard state, first step,
                                 block timing, commit landing
chg_error_tb  unit   default,    500 snapshots (zero, DC, alternating, full scale, tiny,     R1, R2,
                     b2w8c14,    huge, sparse, tones, noise) with random QUAL: verdict,      R11
                     b16w14c20   reasons, b_freeze, d_negative, the errors of each lane,
                                 busy and decide timing, reset in mid-sequence
chg_adapt_tb  unit   default,    500 random blocks with random gears, clamps, REVERT_COUNT   R4,
                     b2w8c14,    and MAGNITUDE: shadow writes, decision, gear, armed, bad    R12, S2
                     b16w14c20   run, reset in mid-sequence, the sign pattern + + - - at
                                 UP_RUN 3 (settles) and 1 (cycles), negative targets with
                                 leakage, ACQ_UPDATES lowered
============  =====  ==========  ==========================================================  =======

The top tests are listed below with their builds from ``regress.list``, where
"all" stands for the six builds of the Makefile. Each also makes the model and
reference checks of section 1.

==============  ===================  ==============================================================  =======
Test            Builds               Checks                                                          Finding
==============  ===================  ==============================================================  =======
latency         all                  one output word per input word 8 cycles after it, reset bank    none
                                     passing words unchanged
two_lanes       all                  impulses on each lane under a random bank, extreme samples,     none
                                     outer taps across words
fg_bank         all                  shadow loads, commit landing at the first swap point, STATUS    none
                                     pending bits, banks after the commit, SWAP and COMMIT_DONE
commit_edges    all                  commits one edge before a block start, on it, one to three      none
                                     edges after it and mid-block
r5_enable       all                  load, commit and enable in one block in three orders, then the  R5
                                     loaded bank runs the next block
r5_disable      all                  ENABLE cleared with an update swap pending, shadow writes and   R5
                                     commits refused up to the landing edge, taken after it
r13_clamp       all                  staged and in-force clamps, commit refused for a minimum above  R13
                                     its maximum, clamp write refused behind it, banks saturated
reset_mid       all                  resets in mid-traffic, APB access and word in the first cycle   none
                                     after reset, transfer held through reset
regmap          all                  reset values, RW and read-only bits, unmapped and unaligned     none
                                     addresses, strobes, OVR_STICKY, STREAM_GAP, W1C, irq, counters
adapt           all                  updates from a skewed bank, gear change, revert once the        none
                                     bounds are zeroed, irq
random          all                  500000 and 250000 cycles of mixed APB traffic over streams      none
                                     with gaps, overrange and full scale, refused writes, resets
tones           default, b2w8c14,    tones at k*fs/(2*LANES) of both parities, fs/16 with fs/8, DC   R6
                b16w14c20            with the lowest tone: frozen as degenerate, no update
s1_coherent     default              noise with a tone of power 0.1 at fs/16: each enabled block     S1
                                     frozen as coherent, bank held
clip_burst      default, b2w8c14,    overrange bursts inside the window, across its start or end,    none
                b16w14c20            scattered or outside it: CLIP_COUNT, clipping above CLIP_LIMIT
r7_saturation   default, b2w8c14     G of one lane at its upper clamp saturates the output without   R7
                                     overrange: no clipping freeze, G and the saturation count fall
block_edges     default, b2w8c14,    BLOCK_LOG2 written around a block start, shadow writes at a     S4
                b16w14c20            block start, at a swap point and at an enabled block start
gear_length     default, b4w14c20,   gear change after ACQ_UPDATES, tracking BLOCK_LOG2 after the    none
                b16w8c14             decision or at a start edge, a commit returns to acquisition
reset_converge  default, b2w8c14     resets during convergence, in the per-block sequence and in a   none
                                     window, write in the first cycle after reset, restart
r9_revert       default, b16w14c20,  revert with the reset guard bounds in each gear: METRIC,        R9
                b16w8c14             BAD_RUN, ARMED, counters, last-good bank in force
loop            default, b4w14c20,   closed loop on gain, offset and skew mismatch into tracking:    none
                b16w14c20, b2w14c20  error down 20 dB, no revert, fields against the lane mismatch
r2_gain         default, b16w14c20,  gain of one lane off by +1% or -1%: error down 20 dB, no        R2
                b2w14c20             revert, G within 0.1% of its target
r8_offset       default, b16w14c20,  largest offsets of opposite signs on two lanes with the reset   R8
                b2w14c20             guard: error down 20 dB, no revert, K at each offset
bandwidth       default, b2w14c20,   lanes that differ only in the symmetric outer tap of their      R1
                b16w14c20            front end (up to 0.3%) on colored noise, enabled from reset,
                                     337920 words in blocks of 2^12: the bank less its lane mean
                                     matches the least-squares bank of the input (B within 10% of
                                     the largest B deviation, G and S within 25% of it, K within
                                     1/4 output LSB), no revert
tracking_long   default, b2w14c20,   mixed mismatch on colored noise from reset into tracking,       R12
                b16w14c20            blocks of 2^10 words, 2^18 or 2^19 words in tracking, sign
                                     and magnitude mode: after every update the all-lane mean of
                                     each field within 1 LSB of its value at the last reset,
                                     commit or revert
outlier         default, b2w14c20,   one lane committed far from the others (K 4 LSB, G 1%, S and    R12
                b16w14c20            B 0.2%), matched lanes, sign and magnitude mode: all-lane
                                     mean held, the others' mean within delta/LANES + 1 LSB, the
                                     outlier closes a quarter of its distance in K, G and S
measure         no list              replays a converter-model file and records the output for       none
                                     ``make targets``
==============  ===================  ==============================================================  =======

The colored noise of ``bandwidth``, ``tracking_long`` and ``outlier`` is
first-order autoregressive at the full rate (pole 0.9, -18 dBFS rms), and
each lane sees it through a three-tap front end of the lane filter's form,
so the least-squares bank of the input undoes the mismatch to first order.
The testbench fits that bank to the input words and their ideal samples,
independently of the model. Each test also runs on ``long.list`` with the
reset gears, as listed below.

==============  ====================  ========================================================
Test            Builds                Long run
==============  ====================  ========================================================
bandwidth       default, b2w14c20,    2^21 words from the enable, the convergence target
                b4w14c20, b16w14c20
tracking_long   default               2^25 words in tracking, sign and magnitude mode, about
                                      6 minutes each
outlier         default               100 blocks, sign and magnitude mode
==============  ====================  ========================================================

The tests below are planned and do not exist yet.

=============  =====  ===============================================================  =======
Test           Level  Checks                                                           Finding
=============  =====  ===============================================================  =======
irq_causes     top    each interrupt cause alone, W1C at the edge that sets the        none
                      cause, CLEAR_COUNTERS at the edge of an increment
coverage       all    cover points of section 4, line and branch coverage (Verilator)  none
=============  =====  ===============================================================  =======

4. Cover points
===============

The cover points are listed below. No covergroup or cover property collects
them yet and coverage has not been run, so the last column names the test
written to reach each event, and no hit has been measured.

======================  ============================================  ===========================
Cover point             Event                                         Reached by (not measured)
======================  ============================================  ===========================
commit_on_swap_point    commit acting at the swap-point edge          commit_edges, test_model
commit_off_swap_point   commit acting around a block start            commit_edges
shadow_refused_owned    shadow write refused in an enabled block      block_edges, random
shadow_refused_pending  shadow write or commit refused, swap pending  r5_enable, r5_disable,
                                                                      block_edges
clamp_refused_pending   clamp write refused, commit pending           r13_clamp
commit_refused_clamps   commit refused, a minimum above its maximum   r13_clamp
log2_at_start_edge      BLOCK_LOG2 written at a block-start edge      block_edges, gear_length
freeze_<reason>         each of the six freeze reasons                chg_error_tb, clip_burst,
                                                                      tones, s1_coherent
clip_at_limit           CLIP_COUNT at CLIP_LIMIT and one above        clip_burst
b_frozen                qualified block with B frozen                 chg_error_tb, chg_adapt_tb
d_negative_both         qualified blocks with D < 0 and with D >= 0   chg_error_tb, chg_adapt_tb
revert_<gear>           revert in acquisition and in tracking         r9_revert, chg_adapt_tb
gear_change             acquisition to tracking                       gear_length, adapt, loop
irq_<cause>             each of the nine interrupt causes             six in regmap, fg_bank,
                                                                      r9_revert, gear_length
w1c_with_set            W1C clear at the edge that sets the cause     planned (irq_causes)
overrange_lane_<m>      overrange on each lane                        regmap, clip_burst
gap_<place>             invalid word inside a window and right after  random
output_saturation       saturated output lane                         r7_saturation, two_lanes
error_saturation        error at the limit of its range               chg_error_tb
reset_mid_block         reset in mid-block                            reset_mid, reset_converge
apb_first_cycle         APB access in the first cycle after reset     reset_mid, reset_converge
apb_held_in_reset       transfer started in reset, served after it    reset_mid
two_lane_neighbors      outer taps across words with two lanes        two_lanes at b2 builds
tone_<parity>           tone at k*fs/(2*LANES), odd k and even k      tones, chg_error_tb
leakage_and_magnitude   updates with leakage and in magnitude mode    chg_adapt_tb
======================  ============================================  ===========================

5. Formal proofs
================

``make formal`` runs ``formal/chg_bank.sby``, which reads ``chg_bank`` and the
harness ``formal/chg_bank_formal.sv`` at b2w8c14 through the slang front end
of Yosys. The proof by k-induction (depth 6) closes at k = 2, the bounded
check runs to depth 16, and the cover task (depth 8) reaches its three
covers. The run takes about 1.5 minutes and is not part of continuous
integration.

The harness models the pending swaps from the requests, apart from the unit.
It assumes that reset comes first, that a commit arrives only with ordered
staged clamps, that the staged clamps hold while a swap is pending or a
commit acts, and that engine writes lie within the clamps in force. Requests
that the rest of the design keeps apart are left free. The proof covers the
unit's own formal assertions, which ``chg_bank`` holds under ``FORMAL``, and
the harness's assertions. They are listed below.

=========================  ==========================================================
Property                   Statement
=========================  ==========================================================
f_active_held              the active bank changes only at a swap point with a swap
                           pending (unit)
f_swap_loads_shadow        a swap that is not a commit loads the shadow bank (unit)
f_commit_loads_saturated   a commit loads the shadow saturated to the staged clamps
                           (unit)
f_commit_aligns_banks      after a commit the three banks are equal (unit)
f_clamp_force_at_commit    the clamps in force change only at a commit, to the
                           staged clamps (unit)
f_banks_in_range           every field of the active, shadow and last-good banks
                           lies within the clamps in force at every clock (unit)
f_commit_clamps_ordered    a pending commit has ordered staged clamps (unit)
f_pending_as_requested     the swap and commit pending flags follow the requests
                           (harness)
f_done_at_swap             the done pulses come only at the swap point after a
                           pending request (harness)
f_active_at_swap_only      the active bank changes only at a pending swap (harness)
f_swap_takes_shadow        an engine swap loads the shadow bank (harness)
f_clamps_at_commit_only    the clamps in force change only at a commit (harness)
f_commit_within_swap       a pending commit implies a pending swap, an induction aid
                           (harness)
=========================  ==========================================================

The covers ask for a commit swap, an engine swap that changes the active bank
and a commit that saturates the bank. The same properties are concurrent
assertions in ``chg_bank`` and run in every simulation.

6. Review findings
==================

The findings of the design review and the test or run that covers each are
listed below. "In CI" means the test is in ``regress.list`` or ``unit.list``.

=====  ===============================================================  ===========================
Id     Covering test or run                                             State
=====  ===============================================================  ===========================
R1     ``make gate`` (K, G and S reach their least-squares values, B    unit and top in CI (top
       where D is above its threshold, B sign cases unresolved within   test a known failure),
       2^21 words), ``chg_error_tb`` (eB bit for bit), ``bandwidth``    gate not in CI
       (B to its least-squares value, K, G and S held)
R2     ``r2_gain`` and the error checks of ``chg_error_tb``             in CI
R3     ``make gate`` single tone, spur at or below the optimum          not in CI
R4     ``chg_adapt_tb``, the + + - - pattern settles with UP_RUN 3      in CI
R5     ``r5_enable`` and ``r5_disable`` on all six builds               in CI
R6     ``tones``, fs/16 with fs/8 at 8 lanes and DC with fs/16          in CI
R7     ``r7_saturation``, a saturating bank adapts away                 in CI
R8     ``r8_offset``, worst-case offsets converge with no revert        in CI
R9     ``r9_revert``, a revert in each gear with the default bounds     in CI
R10    ``make gate`` at 2, 8 and 16 lanes, B follows the sign of D      not in CI
R11    ``make gate`` level sweep and ``chg_error_tb``                   unit in CI, gate not in CI
R12    ``chg_adapt_tb``, negative targets held with leakage,            unit and top in CI (top
       ``tracking_long`` and ``outlier`` (common mode held)             tests known failures)
R13    ``r13_clamp`` and ``make formal`` (proved at b2w8c14)            top in CI, formal not in CI
S1     ``s1_coherent`` and the coherent case of ``make gate``           top in CI, gate not in CI
S2     ``chg_adapt_tb`` (B negated by the sign of D), ``make gate``     unit in CI, gate not in CI
S3     ``make gate`` flat-noise case measures the miss (about 3 dB)     open, known issue
S4     ``block_edges``, an update replaces a shadow write made on the   in CI
       start edge of the first enabled block
=====  ===============================================================  ===========================
