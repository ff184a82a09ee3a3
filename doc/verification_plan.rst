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
word differs from the lane filter, when a B update goes against its rule
(-sign(e_b), checked between lanes), or when it misses the targets of the
design specification, section 9.2. The coherent case must stay frozen. Of
the cases with a preset B, the low-band ones must hold B frozen and the
wideband ones must move it toward the other lanes. ``rtl_targets.py``
applies the same targets to the RTL.

The bank swap and the clamps, one bank image per word and the widths of the
statistics accumulators are proved with SymbiYosys (section 5). Mutants are one-line operator faults listed in
``dv/mutants/table.csv``. Each is applied to a copy of the RTL and run against
a named test, and it counts as killed only when the simulator reports an
error (a check, an assertion or the watchdog). Later draws only add rows, and
a row leaves the table only when it does not build or its line is gone. A
survivor whose waiver reads "equivalent" is checked with eqy in the same run.
The module that holds the line is read at the default build, once from
``rtl/`` and once from the mutated copy, with every submodule that is the same
on both sides kept as a matched black box. The row counts as proved
equivalent only when eqy ends with PASS, and a failure, an undecided result, a
crash or a time-out of 300 s leaves it waived. At most two rows that are
neither killed nor proved may be waived, each with its reason. Line and branch
coverage of ``rtl/`` is collected with Verilator over the runs of ``verilator.list``, top
and unit benches on two builds. The target is 90% line and 90% branch
coverage and every cover point of section 4 hit. Points inside assertion code
and the other exclusions of ``dv/tests/coverage_exclusions.list`` are left
out, each with its reason, and a point counts once per source location, hit
when any instance in any run reached it.

2. Runs
=======

The runs and their state in continuous integration are listed below.
``make ci`` runs ``lint``, ``test``, ``elab``, ``coverage``, ``formal`` and
``mutants``, and ``make test`` runs ``model-test``, ``unit-test``,
``top-test`` and ``verilator-test``. The Verilator runs are built with
coverage, and ``make coverage`` merges their data. A run named in ``dv/tests/known_failures.list`` is run
and reported, but its failure does not fail continuous integration.

===============  =======================  ===  ============================================
Run              Command                  CI   Content
===============  =======================  ===  ============================================
lint             ``make lint``            yes  Verilator -Wall and slang, six builds
model self-test  ``make model-test``      yes  ``test_model.c``
unit tests       ``make unit-test``       yes  ``unit.list``, seven runs of two benches on
                                               four builds
top tests        ``make top-test``        yes  ``regress.list``, 218 runs on six builds,
                                               192 pass and 26 known failures
Verilator tests  ``make verilator-test``  yes  ``verilator.list``, 15 top and 4 unit runs
elaboration      ``make elab``            yes  synthesis elaboration check, six builds
mutants          ``make mutants``         yes  54 rows, 49 killed, four proved
                                               equivalent, one waived
formal           ``make formal``          yes  four proofs, nine tasks (section 5)
algorithm gate   ``make gate``            no   results in design specification section 9.2
near tones       ``make gate``            no   with GATE_OPTIONS=--near, tones near
                                               multiples of fs/LANES, design
                                               specification section 10
misadjustment    ``make misadjust``       no   results in design specification section 9.1
RTL targets      ``make targets``         no   design specification section 9.3, and the
                                               bandwidth case below
long tests       ``make long-test``       no   ``long.list``, 236 top runs
synthesis        ``make synth``           no   default build and b16w14c20
coverage         ``make coverage``        yes  97.44% of lines, 96.58% of branches, 50 of
                                               50 cover points hit
layout           ``make pnr``             no   default build laid out whole, routed-netlist
                                               equivalence, its netlist at gate level
===============  =======================  ===  ============================================

The known failures of ``regress.list`` are six runs of ``bandwidth`` and
four of ``g3_switch`` (B, and with it G or K, ends away from its
least-squares value), twelve runs of ``outlier`` (the other lanes' mean
passes delta/LANES + 1 LSB on the way in, or the outlier does not close a
quarter of its distance), three ``loop`` runs of the 8-bit builds (G or S
of some lanes against the sign of their mismatch) and one ``near_tone`` run
(near 2*fs/16 in blocks of 2^10 the tone's partial cycles in the lane means
keep K from converging). These are the results on
the final design, and the ``bandwidth``, ``g3_switch`` and ``outlier`` runs
are the checks of the revised bandwidth estimate. ``known_failures.list``
also names eight runs of ``long.list``, four of ``bandwidth`` and two each
of ``g3_switch`` and ``outlier``, for the same reasons. The
``tracking_long`` runs of ``regress.list`` pass on every build. On the final
design ``make long-test`` passed 228 of the 236 runs of ``long.list``, the
eight listed runs failing, and its two runs of 2^25 words in tracking held
the all-lane mean of every field within 0.5 LSB in sign and magnitude mode.

The table holds 54 rows, 25 of them in control logic. Nine rows left it
because their lines are gone: M09, M18, M19 and M32 (the step rule,
rewritten in ``chg_adapt_step.sv`` without D), M24, M25 and M27 (the pass 1
steps and the cross sums that the error former no longer has), M43 (the
skew floor of the first form of e_s) and M59 (the S row span, rewritten for
magnitude mode). Twelve rows were drawn in their place,
M33 to M40 over the engine and error former files (seed kestrel) and two each
over ``chg_error_figures.sv`` (seed merlin) and ``chg_error_pass2.sv`` (seed
hobby). Twelve more, M45 to M56, were drawn over the lines of the statistics,
the error former and the adaptation changed by the revised bandwidth
estimate (seeds osprey, harrier and peregrine), four in each and half of
them in control logic. M47 and M49 reach a line that only the two-lane and
four-lane builds build, so they run on b2w8c14 and b4w14c20. M55 applies the
same fault as M22 to the same line. Five more, M57 to M61, were drawn over
the lines of the degenerate and DC tests, the guard's revert and the S row
span (seed juniper-berry), and two, M62 and M63, over the lines of the
magnitude-mode S bound (seed juniper-leaf). They run on the error former's
unit bench at b16w14c20, the only build whose S row span has a far term,
and on ``revert_again``. The rows below survive their tests and are proved
equivalent to the RTL for the reasons given.

=====  ========================  ====================================================
Row    File                      Reason no test can kill it
=====  ========================  ====================================================
M10    chg_regs_decode.sv        the clamp window masks the word to 0 to 7, so < 8
                                 and <= 8 agree on every address
M37    chg_error_normalizers.sv  the sum is FRONT_W + LB bits and the cast keeps its
                                 bits from LB up, which both shifts leave in place
M38    chg_error_normalizers.sv  as M37, for the power sum
M54    chg_adapt_step.sv         the step changes only for a zero error, whose field
                                 is skipped, and chg_adapt never reads the step of a
                                 skipped field
=====  ========================  ====================================================

Before any row runs, ``make mutants`` runs each distinct test of the table
once on the unmodified RTL, and the target fails if one of them does not
pass, so a kill is never counted against a failing test. For a survivor
whose waiver begins with "equivalent", it then runs eqy with the SymbiYosys
strategy on the module that holds the line (M54 on ``chg_adapt``, which
encloses it), the original against the mutated copy at the default build,
with one partition per net, and only a PASS marks the row proved. The last
run of the final design (``make ci``) killed 49 of the 54 rows and proved
M10, M37, M38 and M54 equivalent. The same proof step fails on M03 and M44,
which are not equivalent.

M61 survives and is waived (limit 2). It turns the arithmetic shift of the
block's power sum in the DC test into a logical one, which differs only on a
negative sum. The sum adds the squared lane samples in SUM_W bits, with at
least two bits above its largest value, so it is never negative, but the
invariant lies in the accumulators of the error former's front end, and a
proof within ``chg_error_qual`` cannot see it. The product of the S bound
took the multiplier's last idle cycle, which left the assertion against an
issue in that cycle with an empty window, and M50, which it had killed,
survived. An assertion that every product issues exactly once in a sequence
takes its place and kills M50 again.

Case k of ``make targets`` has bandwidth mismatch alone, drawn within +-3% of
the 0.5 fs front-end corner, on noise from 0 to 0.45 of the full rate at
-16 dBFS rms. It runs 2^23 words on the default build, and its steady level
is the median spur of the last quarter. The figures are given below.

==============================  =============================  ==========  ======
Figure                          Result                         Target      Status
==============================  =============================  ==========  ======
spur before / after / optimum   -54.2 / -58.1 / -61.8 dBc
after against the optimum       3.65 dB above                  1.5 dB      missed
within 1 dB of the steady spur  2.19M samples per lane         2^21        missed
==============================  =============================  ==========  ======

These are the figures of the final design (design specification, section
9.3). The former design, with B driven from D, ended 2.82 dB above the
optimum after 2.56M samples per lane. An earlier run, before the per-build
gears and the last changes of the common-mode hold, ended 3.14 dB above the
optimum and settled after 0.375M samples per lane on a steady level that
fell only 0.4 dB over its last 6M words.

The measure test also reads VERDICT after every block decided in the last
quarter of its run, and ``rtl_targets.py`` reports the good blocks among the
qualified ones as the figure "last-good written". The reset GOOD_BOUND lies
above the metric of every steady tracking block (design specification,
section 7), so the figure fails for a case with a qualified block there that
is not good, or with no qualified block at all. Each good block loads the
last-good bank from the active bank, so a revert in steady state goes back no
further than the block before it. Every such block of every case was good,
12 of 12 in each case and 32 of 32 in case k.

3. Tests
========

The model self-test and the unit benches are listed below with their builds
from ``unit.list``. The finding column gives the findings of section 6 for
which the design review names the test.

============  =====  ==========  ==========================================================  =======
Test          Level  Builds      Checks                                                      Finding
============  =====  ==========  ==========================================================  =======
test_model    model  model only  lane filter rounding (ties to even) and saturation, error   none
                                 formulas, far term of e_s at eight and sixteen lanes, DC
                                 share of the degenerate test, coherent spread test and the
                                 weakest caught tones, step exponent and shift rule,
                                 common-mode hold, latency, reset values and gear words,
                                 DEGEN_SHIFT reset of each lane count, APB errors, input
                                 events, guard state, repeated reverts, first step, block
                                 timing, commit landing
chg_error_tb  unit   default,    500 snapshots (zero, DC, alternating, full scale, tiny,     R1, R2,
                     b2w8c14,    huge, sparse, tones, white, low-band and colored noise)     R11, G1
                     b4w14c20,   with random QUAL and FREEZE: verdict, reasons, b_freeze,
                     b16w14c20   s_freeze, b_alt_hold, step shifts, the errors of each
                                 lane, busy and decide timing, reset in mid-sequence
chg_adapt_tb  unit   default,    500 random blocks with random gears, clamps, REVERT_COUNT   R4,
                     b2w8c14,    and MAGNITUDE: shadow writes, decision, gear, armed, bad    R12, S2
                     b16w14c20   run, reset in mid-sequence, the sign pattern + + - - at
                                 UP_RUN 3 (settles) and 1 (cycles), negative targets with
                                 leakage, ACQ_UPDATES lowered
============  =====  ==========  ==========================================================  =======

The top tests are listed below with their builds from ``regress.list``, where
"all" stands for the six builds of the Makefile. Each also makes the model and
reference checks of section 1.

================  ===================  ==============================================================  =======
Test              Builds               Checks                                                          Finding
================  ===================  ==============================================================  =======
latency           all                  one output word per input word 8 cycles after it, reset bank    none
                                       passing words unchanged
two_lanes         all                  impulses on each lane under a random bank, extreme samples,     none
                                       outer taps across words
fg_bank           all                  shadow loads, commit landing at the first swap point, STATUS    none
                                       pending bits, banks after the commit, SWAP and COMMIT_DONE
commit_edges      all                  commits one edge before a block start, on it, one to three      none
                                       edges after it and mid-block
r5_enable         all                  load, commit and enable in one block in three orders, then the  R5
                                       loaded bank runs the next block
r5_disable        all                  ENABLE cleared with an update swap pending, shadow writes and   R5
                                       commits refused up to the landing edge, taken after it
r13_clamp         all                  staged and in-force clamps, commit refused for a minimum above  R13
                                       its maximum, clamp write refused behind it, banks saturated
reset_mid         all                  resets in mid-traffic, APB access and word in the first cycle   none
                                       after reset, transfer held through reset
regmap            all                  reset values, RW and read-only bits, unmapped and unaligned     none
                                       addresses, strobes, OVR_STICKY, STREAM_GAP, W1C, irq, counters
adapt             all                  updates from a skewed bank, gear change, revert once the        none
                                       bounds are zeroed, irq
random            all                  500000 and 250000 cycles of mixed APB traffic over streams      none
                                       with gaps, overrange and full scale, refused writes, resets
tones             default, b2w8c14,    tones at k*fs/(2*LANES) of both parities, fs/16 with fs/8, DC   R6
                  b16w14c20            with the lowest tone: frozen as degenerate, no update
dc_alias          default, b16w14c20   tone exactly at fs/LANES 22 dB above white noise (-40 and -62   none
                                       dBFS at 14 bits, 12 dB higher at 12 bits), reset settings,
                                       enabled from reset: every enabled block frozen as degenerate
                                       and not for low power, no update, reset bank held
s1_coherent       default              noise with a tone of power 0.1 at fs/16: each enabled block     S1
                                       frozen as coherent, bank held
clip_burst        default, b2w8c14,    overrange bursts inside the window, across its start or end,    none
                  b16w14c20            scattered or outside it: CLIP_COUNT, clipping above CLIP_LIMIT
r7_saturation     default, b2w8c14     G of one lane at its upper clamp saturates the output without   R7
                                       overrange: no clipping freeze, G and the saturation count fall
block_edges       default, b2w8c14,    BLOCK_LOG2 written around a block start, shadow writes at a     S4
                  b16w14c20            block start, at a swap point and at an enabled block start
gear_length       default, b4w14c20,   gear change after ACQ_UPDATES, tracking BLOCK_LOG2 after the    none
                  b16w8c14             decision or at a start edge, a commit returns to acquisition
reset_converge    default, b2w8c14     resets during convergence, in the per-block sequence and in a   none
                                       window, write in the first cycle after reset, restart
r9_revert         default, b16w14c20,  reset guard bounds read back, three reverts in each gear on a   R9
                  b16w8c14             step of the lane gains, ARMED kept: METRIC, BAD_RUN, GEAR,
                                       counters, every coefficient of the last-good bank in force
                                       after each revert. The active bank is read back in every
                                       block, GOOD is held to the reset GOOD_BOUND, and the lane
                                       sum of each field and B's alternating carry must stay
                                       within LANES/2 of reset
loop              all                  closed loop on gain, offset and skew mismatch into tracking:    none
                                       error down 20 dB (within 1.5 dB of the least-squares bank's
                                       error on the 8-bit builds), no revert, fields against the
                                       lane mismatch
r2_gain           default, b16w14c20,  gain of one lane off by +1% or -1%: error down 20 dB, no        R2
                  b2w14c20             revert, G within 0.1% of its target
r8_offset         default, b16w14c20,  largest offsets of opposite signs on two lanes with the reset   R8
                  b2w14c20             guard: error down 20 dB, no revert, K at each offset
bandwidth         all                  lanes that differ only in the symmetric outer tap of their      R1
                                       front end (up to 0.3%) on colored noise, enabled from reset,
                                       337920 words in blocks of 2^12: the bank less its lane mean
                                       matches the least-squares bank of the input (B within 10% of
                                       the largest B deviation, G and S within 25% of it, K within
                                       1/4 output LSB), no revert
tracking_long     default, b2w14c20,   mixed mismatch on colored noise from reset into tracking,       R12
                  b16w14c20            blocks of 2^10 words, 2^18 or 2^19 words in tracking, sign
                                       and magnitude mode: after every update the all-lane mean of
                                       each field within 1 LSB of its value at the last reset,
                                       commit or revert
outlier           all                  one lane committed far from the others (K 4 LSB, G 1%, S and    R12,
                                       B 0.2%), matched lanes, sign and magnitude mode: all-lane       G1, G2
                                       mean held, the others' mean within delta/LANES + 1 LSB, the
                                       outlier closes a quarter of its distance in K, G and S
g3_switch         default, b2w14c20,   tone at 3297/65536 of the full rate and -1 dBFS with gain,      G1, G3
                  b16w14c20            offset, skew and bandwidth mismatch for 172032 words, then
                                       noise from 0 to 0.45 at -16 dBFS for 337920 words, blocks of
                                       2^12, sign mode (and magnitude mode on the default build): B
                                       of every lane unchanged at every swap point of the tone, then
                                       G and B less their lane means at the least-squares values of
                                       the noise (B within 10% and G within 25% of the largest B
                                       deviation)
g6_gap            b2w8c14, b2w14c20    invalid word on the word after the window's last word in three  G6
                                       blocks and two words after it in three others, blocks of
                                       2^10: the first sets the reason aborted and SNAP_INFO aborted
                                       and leaves UPDATES and the active bank unchanged, the second
                                       qualifies and updates
near_tone         default, b2w8c14,    tone at -1 dBFS with gain, offset, skew and bandwidth           none
                  b16w14c20            mismatch, blocks of 2^10, ACQ_UPDATES 16: on the multiple of
                                       fs/(2*LANES) or inside its degenerate band every enabled block
                                       frozen as degenerate with no update, then 0.01408/LANES away
                                       from it three blocks in four qualify and the interleaving
                                       error falls by 12 dB in 48 blocks
revert_again      default, b2w14c20,   noise over 0.02 to 0.08 at -16 dBFS into tracking, tones at     none
                  b16w14c20            0.20 and 0.30 of the full rate (each on the other's image),
                                       then the noise again, guard bounds written: GOOD, REVERT,
                                       BAD_RUN and ARMED of every block against the guard rules, a
                                       revert after every REVERT_COUNT bad blocks with ARMED kept,
                                       the last-good bank in force after each, the error back within
                                       3 dB of its level before the tones
sixteen_mag_tone  b16w14c20            one tone at -1 dBFS (3297 or 28211 of 2^16 bins of the full     K10
                                       rate) with gain, offset, skew and bandwidth mismatch,
                                       magnitude mode and reset gears from reset, 2^21 words: the
                                       spur of the last 2^16 output words within 1.5 dB of the spur
                                       of the same input through its least-squares bank (G, S and K
                                       fitted)
measure           no list              replays a converter-model file and records the output for       none
                                       ``make targets``, counts the good blocks decided in the last
                                       quarter of the run
================  ===================  ==============================================================  =======

The colored noise of ``bandwidth``, ``tracking_long``, ``outlier`` and
``g6_gap`` is first-order autoregressive at the full rate (pole 0.9, -18 dBFS
rms, an rms of one eighth of full scale), and each lane sees it through a
three-tap front end of the lane filter's form, so the least-squares bank of
the input undoes the mismatch to first order. The testbench fits that bank to
the input words and their ideal samples, independently of the model.
``outlier`` prints the fitted difference of the outlier from the other lanes
beside the bank's. ``g3_switch`` passes a tone and then windowed-sinc
filtered white noise through the same front end, with levels in dB of a
full-scale sine as in the gate, and ``g4_drift`` passes such noise at
-18 dBFS rms. ``near_tone`` folds a first-order front end per lane (corner
at 0.5 of the full rate, within +-3%) into each lane's gain and delay at the
tone frequency. The noise of ``revert_again`` is made of eight tones on
whole cycles per window, as in ``loop``.

``r9_revert`` reads the active bank back at the start of every block. After
an update the lane sum of each field differs from its sum at reset by the
field's carry, and in a lag-3 block the alternating sum of B moves by the
change of the alternating carry. The testbench therefore follows that carry
from reset, keeps it at each good block and puts it back at each revert. A
revert that loads other carries is seen only where they differ from the kept
ones. In the bad blocks B takes large power-of-two steps, whose alternating
sum leaves no remainder, so the alternating carry mostly stays as kept, and
the revert in tracking is taken after a good lag-3 block, whose own hold can
move it. A revert that keeps the field carries and one that keeps the
alternating carry were each tried on a copy of the RTL, with the model
changed alike and ``chg_carry_check`` left out, and both failed every
``r9_revert`` run of ``regress.list``. Of the eight runs of both lists the
first failed all but the b2w8c14 run and the second the five runs of eight
and sixteen lanes, not the b4w14c20 run. Two lanes have no alternating hold.

On the 8-bit builds ``loop`` runs at -18 dBFS rms, where the output rounding
leaves most of a 1% correction undone. The testbench therefore fits the
least-squares bank to the input words of one block, runs them through the
lane filter with that bank, rounded as the datapath rounds, and takes the
interleaving error of the result as the optimum. The run must end within
1.5 dB of it. The 20 dB reduction is checked wherever that optimum lies at
least 20 dB below the uncorrected error, but no level reaches this on the
8-bit builds. ``dv/convmodel/tb_optimum.py level`` (with ``build/pylib`` on
the Python path) computes the same figures over 16 draws of the test's
mismatch and tones, as listed below in dBc.

=============  ==============================  ==============================
rms level      2 lanes: before / optimum       16 lanes: before / optimum
=============  ==============================  ==============================
-18 dBFS       -41.4 / -43.7                   -36.7 / -37.8
-12 dBFS       -45.4 / -51.8                   -40.7 / -46.9
-10 dBFS       -46.4 / -57.0                   -41.6 / -51.1
-8 dBFS        -46.9 / -62.6                   -42.1 / -55.1
=============  ==============================  ==============================

The mean margin stays below 16 dB and the worst draw's below 10 dB, and from
-11 dBFS up the eight tones reach full scale and clip, so no run at another
level was added.

The long runs of these tests are listed below. They use the reset gears
unless a block length is given.

================  ====================  ========================================================
Test              Builds                Long run
================  ====================  ========================================================
bandwidth         default, b2w14c20,    2^21 words from the enable, the convergence target
                  b4w14c20, b16w14c20
tracking_long     default               2^25 words in tracking, sign and magnitude mode, about
                                        6 minutes each
outlier           default               100 blocks, sign and magnitude mode
g3_switch         default               reset gears, 2^21 words of the tone and 2^22 of the noise,
                                        sign and magnitude mode
g4_drift          default, b16w14c20    noise from 0.15 to 0.35 of the full rate at -18 dBFS rms
                                        with gain, offset and skew mismatch and equal bandwidths,
                                        reset gears, sign mode, 2^24 words in tracking: the
                                        distance of B from the lane mean, its least-squares
                                        value, grows by at most 4 * 2^q * sqrt(T) + 1 LSB over
                                        its distance at the gear change after T tracking blocks,
                                        q the tracking gear's upper B step bound
near_tone         default, b4w14c20,    200 blocks on the default build, 48 blocks on the
                  b16w8c14, b2w14c20    others
revert_again      default, b4w14c20     72 blocks of noise, 120 of the tones and 120 of the
                                        noise again on the default build, the lengths of
                                        ``regress.list`` on b4w14c20
sixteen_mag_tone  b16w14c20             two more mismatch draws, the lengths of ``regress.list``
================  ====================  ========================================================

The ``g4_drift`` bound is that of the step size. With error signs no better
than random, a sign update of 2^q LSB walks about 2^q * sqrt(T) LSB in T
blocks, so the bound sits at four standard deviations. A steady pull of one
step per block, the fault of finding G4, passes it after 16 blocks.

The tests below are planned and do not exist yet.

=============  =====  ===============================================================  =======
Test           Level  Checks                                                           Finding
=============  =====  ===============================================================  =======
irq_causes     top    each interrupt cause alone, W1C at the edge that sets the        none
                      cause, CLEAR_COUNTERS at the edge of an increment
=============  =====  ===============================================================  =======

4. Cover points
===============

The figures below were measured with ``make coverage`` over the 19 runs of
``verilator.list`` on the final design.

========  ===  ======  ========  ======  ======
Measure   Hit  Points  Excluded  Figure  Target
========  ===  ======  ========  ======  ======
lines     485  493     126       98.4%   90%
branches  406  418     108       97.1%   90%
========  ===  ======  ========  ======  ======

The points still missed are listed below. ``make coverage`` writes them to
``build/coverage/missed.txt``.

* The saturation of the update counter, which takes 65,535 counted updates
  (``chg_adapt``).
* A value above its clamp maximum in the bank and below its clamp minimum in
  the engine (``chg_bank``, ``chg_adapt``).
* A weight saturated at its negative limit and the default arm of the
  product issue (``chg_error_figures``).
* The four-lane forms of the figures and of the all-lane sums, since no
  four-lane build is in the list (``chg_error_figures``,
  ``chg_stats_sums``).
* The holes of the gear and clamp windows in the address decode and the
  default arms of the two statistics read-back selectors (``chg_regs``).

The cover points are cover properties named ``cp_`` and the point's name in
``dv/tb/chg_cover.sv``, bound into ``chg_tiadc``, ``chg_error`` and
``chg_adapt`` in the Verilator coverage builds, so the unit benches count
toward the points of their units. ``make coverage`` reports each point as hit
or missed over all runs of ``verilator.list``, and a miss fails the target.
The points are listed below with the runs that reached them in the last
``make coverage``, unit benches first, and every point was hit.

======================  ==============================================  ==================================  ======
Cover point             Event                                           Reached by (measured)               Result
======================  ==============================================  ==================================  ======
commit_on_swap_point    commit accepted at the swap-point edge          commit_edges                        hit
commit_off_swap_point   commit accepted one to three edges after a      commit_edges, random                hit
                        swap point
shadow_refused_owned    shadow write refused in an enabled block        random, block_edges                 hit
shadow_refused_pending  shadow write or commit refused, swap pending    r5_enable, r5_disable, random and   hit
                                                                        1 more
clamp_refused_pending   clamp write refused, commit pending             r13_clamp, random                   hit
commit_refused_clamps   commit refused, a minimum above its maximum     r13_clamp, random                   hit
log2_at_start_edge      BLOCK_LOG2 written at a block-start edge        block_edges                         hit
freeze_disabled         frozen block, adaptation disabled               chg_error_tb, two_lanes, fg_bank    hit
                                                                        and 7 more
freeze_aborted          frozen block, stream gap in the window          chg_error_tb, two_lanes, fg_bank    hit
                                                                        and 7 more
freeze_low_power        frozen block, power below LOW_POWER             chg_error_tb, random                hit
freeze_clipping         frozen block, CLIP_COUNT above CLIP_LIMIT       chg_error_tb, two_lanes, fg_bank    hit
                                                                        and 4 more
freeze_degenerate       frozen block, degenerate statistics             chg_error_tb, random                hit
freeze_coherent         frozen block, coherent input                    chg_error_tb, random                hit
clip_at_limit           CLIP_COUNT equal to CLIP_LIMIT                  chg_error_tb, two_lanes, random     hit
clip_above_limit        CLIP_COUNT one above CLIP_LIMIT                 chg_error_tb, random                hit
b_frozen                qualified block with B frozen                   chg_error_tb, r5_enable, adapt and  hit
                                                                        1 more
s_frozen                qualified block with S frozen                   chg_error_tb                        hit
b_alt_hold              qualified block with the alternating B hold     chg_error_tb, random, adapt         hit
far_lag_2               snapshot of a window with far lag 2             chg_error_tb, two_lanes, fg_bank    hit
                                                                        and 7 more
far_lag_3               snapshot of a window with far lag 3             chg_error_tb, adapt, random         hit
revert_acquisition      revert in the acquisition gear                  chg_adapt_tb                        hit
revert_tracking         revert in the tracking gear                     chg_adapt_tb, adapt                 hit
gear_change             acquisition to tracking                         chg_adapt_tb, adapt, random         hit
irq_block_done          BLOCK_DONE cause                                two_lanes, fg_bank, commit_edges    hit
                                                                        and 6 more
irq_swap                SWAP cause                                      two_lanes, fg_bank, commit_edges    hit
                                                                        and 6 more
irq_commit_done         COMMIT_DONE cause                               two_lanes, fg_bank, commit_edges    hit
                                                                        and 6 more
irq_gear_change         GEAR_CHANGE cause                               adapt, random                       hit
irq_freeze              FREEZE cause                                    two_lanes, fg_bank, commit_edges    hit
                                                                        and 6 more
irq_revert              REVERT cause                                    adapt                               hit
irq_overrange           OVERRANGE cause                                 latency, two_lanes, fg_bank and 5   hit
                                                                        more
irq_stream_gap          STREAM_GAP cause                                latency, two_lanes, fg_bank and 8   hit
                                                                        more
irq_out_sat             OUT_SAT cause                                   two_lanes, fg_bank, commit_edges    hit
                                                                        and 5 more
w1c_with_set            W1C clear at the edge that sets its cause       random                              hit
overrange_every_lane    overrange seen on every lane of the build       latency, two_lanes, fg_bank and 5   hit
                                                                        more
gap_in_window           invalid word inside a window                    latency, two_lanes, fg_bank and 8   hit
                                                                        more
gap_after_window        invalid word right after a window               fg_bank, random                     hit
output_saturation       saturated output lane                           two_lanes, fg_bank, commit_edges    hit
                                                                        and 5 more
error_saturation        error at the limit of its range                 chg_error_tb                        hit
reset_mid_block         reset with words in the pipeline                commit_edges, r5_enable, reset_mid  hit
                                                                        and 1 more
apb_first_cycle         APB access in the first cycle after reset       reset_mid                           hit
apb_held_in_reset       transfer set up in reset, served after it       reset_mid                           hit
two_lane_neighbors      outer taps across words with two lanes          latency, two_lanes, fg_bank and 8   hit
                                                                        more
tone_odd                snapshot with an alternating sum of 1/16 full   chg_error_tb                        hit
                        scale on some lane and small means, as from a
                        tone at k*fs/(2*LANES) with k odd
tone_even               snapshot with lane means of 1/16 full scale of  chg_error_tb                        hit
                        both signs and small alternating sums, as from
                        a tone at k*fs/(2*LANES) with k even
leakage_update          engine update with leakage on                   chg_adapt_tb, random                hit
magnitude_update        engine update in magnitude mode                 chg_adapt_tb, random                hit
step_cap_binding        sign-mode update of G, S or B whose step is     chg_adapt_tb, random, adapt         hit
                        held below 2^q' by the block's own cap
shift_negative_update   update of G, S or B with a negative step shift  chg_adapt_tb, r5_enable, random     hit
shift_positive_update   update of G, S or B with a positive step shift  chg_adapt_tb, r5_enable,            hit
                                                                        r5_disable and 3 more
alt_hold_correction     hold write with a nonzero alternating B         chg_adapt_tb, adapt                 hit
                        correction
======================  ==============================================  ==================================  ======

5. Formal proofs
================

``make formal`` runs every ``.sby`` file of ``formal/`` through the slang
front end of Yosys, three files at a time and two tasks of each at a time.
The target fails unless every task ends in PASS, so an undecided proof, a
time-out or an error fails it. The proofs, their sizes and their results are
listed below. A k-induction proof holds at every depth. The bounded check of
``chg_bank`` holds only up to 12 steps, and ``make formal`` prints the mode
and depth of every task beside its result. The run times were taken one file
at a time (``make formal-chg_bank`` and so on), and the bounded check of
``chg_bank`` is the longest task. The whole ``make formal`` took 2.0 minutes
with three files at a time.

==============  =====================  ==============  ========  =============================  =======
File            Units                  Size            Engine    Result                         Minutes
==============  =====================  ==============  ========  =============================  =======
chg_bank        chg_bank               b2w8c14         yices     k-induction (depth 6) passes,  1.4
                                                                 bmc to depth 12 passes,
                                                                 13 covers reached
chg_bank_carry  chg_bank,              b2w8c14         yices     k-induction (depth 6) passes,  0.4
                chg_adapt_hold                                   2 covers reached
chg_mix         chg_correct, chg_bank  2 lanes, 4-bit  yices     k-induction (depth 6) passes,  0.4
                                       samples, 6-bit            3 covers reached
                                       coefficients
chg_stats       chg_stats              b2w8c14         bitwuzla  k-induction (depth 4) passes,  0.6
                                                                 1 cover reached
==============  =====================  ==============  ========  =============================  =======

Each property that is proved is also a concurrent assertion and runs in every
simulation, in its unit or, where it spans units, in a checker that the top
testbench binds. A stale offset read in one lane, a swap away from the swap
point and a lost carry in a power sum were each tried on a copy of the RTL
and each failed its proof. So did a revert that loads the active bank, a good
block that copies the shadow bank, a software write saturated to the staged
clamps, carries kept after the block's own hold, a commit that keeps the
alternating carry of the last-good bank and a revert that keeps the
alternating carry.

5.1 Bank swap and clamps
------------------------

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
f_good_copies_active       a good block loads the last-good bank from the active bank
                           (unit)
f_last_good_held           the last-good bank changes only at a good block or a
                           commit (unit)
f_revert_loads_last_good   a revert loads the shadow bank from the last-good bank,
                           over any engine or software write (unit)
f_shadow_written           without a commit or a revert, an engine write loads its
                           lane whole, a software write loads its field saturated to
                           the clamps in force, and every other field holds (unit)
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

Every property compares whole banks or takes K, G, S and B of every lane in
turn, so each field and each clamp is covered. The covers ask for a commit
swap, an engine swap that changes the active bank, a commit that saturates the
bank, a good block that changes the last-good bank and a revert that changes
the shadow bank. For each of K, G, S and B they also ask for a commit and a
software write that the clamps limit in that field. The same properties are
concurrent assertions in ``chg_bank`` and run in every simulation.

The FREEZE register does not reach ``chg_bank``. Its thresholds act through
the verdict of the error former, and a frozen field reaches the shadow bank as
an engine write of its active value. ``a_s_frozen`` and ``a_b_frozen`` in
``chg_adapt`` check this in simulation, and it is not proved.

5.2 One bank image per word
---------------------------

The harness ``formal/chg_mix_formal.sv`` joins ``chg_correct`` and
``chg_bank`` under the bank environment of section 5.1 (shared in
``formal/chg_bank_env.svh``, with the bank instance in
``formal/chg_bank_unit.svh``) and leaves the window free, so a block may start
on any word and a swap may land with words of the old image still in the
lane filters. It counts the landed swaps as bank generations and keeps the
active bank of each generation from the cycle after its swap. Each word
carries the generation of its block start, which is the generation after the
swap that lands with it. A commit and a revert land as swaps, so they are
covered by the same count.

The property ``f_lane_reads_word_image`` holds for every lane and every valid
word in D3: the lane's center, skew and band products and its offset equal
the word's samples times that lane of the image of the word's generation.
``f_block_generation`` and ``f_image_current`` are induction aids. At b2w8c14
the three 14 by 9 bit products of each lane left yices and bitwuzla undecided
after 10 minutes, so the harness uses lanes of 4 bits and coefficients of 6
bits. The pipeline and swap timing do not depend on the widths.

In simulation the property is split in two. ``a_products_one_image`` in
``chg_lane_fir`` checks that the D3 products and offset of each lane come from
the coefficients and samples of one edge, and ``a_block_one_image`` in
``chg_correct`` checks that the active bank at the D3 edge of every word
equals the bank at the D3 edge of its block's first word. The covers reach a
word of the old image in D3 after a swap and after a commit, and a swap that
lands a reverted bank.

5.3 Statistics accumulator widths
---------------------------------

The harness ``formal/chg_stats_formal.sv`` drives ``chg_stats``, with its
all-lane sums unit ``chg_stats_sums``, at b2w8c14 with free output words and
counts the words added since the last clear. It assumes that no word is added
beyond 2^24 per window, the longest block, which the framer guarantees and
``a_window_length`` checks in simulation.

The property ``f_accumulators_bounded`` is the inductive bound: every lane's
mean and alternating sums lie within the word count times 2^(W-1), its power,
pair, lag and far sums within the count times 2^(2W-2), near_sum and wide_sum
within LANES times that product bound, and the clip and saturation counts at
or below the count. ``f_bound_fits`` states that the bound at 2^24 words lies
inside every accumulator, so a sum that keeps to the bound never wraps. The
proof uses the split sums as built, each joined with its pending carry. It
runs on bitwuzla, because yices had not closed the induction step after 8
minutes.

The same bound is ``a_accumulators_bounded`` in ``chg_stats``, and
``a_bound_fits`` checks the widths of the simulated build when a simulation
starts. Only the b2w8c14 widths are proved. The other builds rely on the same
width formulas and on these two assertions, which run on all six builds in
``regress.list``.

5.4 Carries kept with the banks
-------------------------------

The harness ``formal/chg_bank_carry_formal.sv`` joins ``chg_bank`` and the
hold pass ``chg_adapt_hold`` at b2w8c14 under the bank environment of section
5.1. The good decision, the revert and COMMIT_DONE reach the hold pass as
``chg_adapt`` passes them, and the lane changes and the hold flags are free.
Three assumptions are added, each an assertion of the design in simulation.
No lane change arrives during the hold pass (``a_change_quiet`` in
``chg_adapt_hold``), no decision or landing commit arrives while the hold
pass is busy (``a_restart_quiet`` in the same unit), and no decision comes in
a COMMIT_DONE cycle (``a_commit_apart`` in ``chg_guard``). The properties are
listed below. The carries are those of K, G, S and B and the alternating
carry of B.

=========================  ==========================================================
Property                   Statement
=========================  ==========================================================
f_good_keeps_carry         outside a COMMIT_DONE cycle, the carries kept by the hold
                           pass are the active carries of the bank's last good copy,
                           or zero after its last commit
f_revert_loads_pair        a revert loads the shadow bank from the last-good bank
                           and the carries from those kept with it
f_commit_clears_carries    one edge after COMMIT_DONE every carry and kept carry is
                           zero
f_commit_within_swap       induction aid, as in section 5.1
=========================  ==========================================================

The covers reach a revert that loads nonzero carries and a commit that clears
a nonzero kept carry of B. The same properties are concurrent assertions in
``dv/tb/chg_carry_check.sv``, which the top testbench binds to ``chg_tiadc``.

Two further assertions of that file hold only on the block schedule, which
the harness leaves free, and they are checked in simulation only.
``a_active_carry_landed`` states that at a good decision the active carries
equal the carries of the hold pass at the swap that loaded the active bank
(zero for a commit), and ``a_revert_loads_landed`` that a revert loads the
carries so kept.

6. Review findings
==================

The findings R1 to R13, S1 to S4 and G1 to G7 of the design review are listed
below with the test or run that covers each. The design review gives the
covering test of every other finding. "In CI" means the test is in
``regress.list`` or ``unit.list``.

=====  ===============================================================  ===========================
Id     Covering test or run                                             State
=====  ===============================================================  ===========================
R1     ``bandwidth`` (B to its least-squares value, K, G and S held),   open, top in CI and failing
       ``chg_error_tb`` (e_b bit for bit), ``make gate`` cases bw28     on every build (known
       and bw45                                                         failures), unit in CI, gate
                                                                        not in CI and missed
R2     ``r2_gain`` and the error checks of ``chg_error_tb``             in CI
R3     ``make gate`` single tone, spur at or below the optimum          not in CI
R4     ``chg_adapt_tb``, the + + - - pattern settles with UP_RUN 3      in CI
R5     ``r5_enable`` and ``r5_disable`` on all six builds               in CI
R6     ``tones``, fs/16 with fs/8 at 8 lanes and DC with fs/16          in CI
R7     ``r7_saturation``, a saturating bank adapts away                 in CI
R8     ``r8_offset``, worst-case offsets converge with no revert        in CI
R9     ``r9_revert``, a revert in each gear with the default bounds     in CI
R10    ``make gate`` at 2, 8 and 16 lanes, every B update follows       not in CI
       -sign(e_b) between lanes
R11    ``make gate`` level sweep (coefficient spur flat over the        unit in CI, gate not in CI
       level) and ``chg_error_tb``
R12    ``chg_adapt_tb``, negative targets held with leakage,            unit and top in CI (outlier
       ``tracking_long`` (common mode held) and ``outlier``             runs known failures)
R13    ``r13_clamp`` and ``make formal`` (proved at b2w8c14)            in CI
S1     ``s1_coherent`` and the coherent case of ``make gate``           top in CI, gate not in CI
S2     ``chg_adapt_tb`` (B moves by -sign(e_b), against the model),     unit in CI, gate not in CI
       ``make gate`` (B rule between lanes)
S3     ``make gate`` case flat373-8 and ``make targets`` case l         open, known issue, not in
       measure the miss (2.44 and 2.25 dB above the optimum)            CI
S4     ``block_edges``, an update replaces a shadow write made on the   in CI
       start edge of the first enabled block
G1     ``make misadjust`` and ``make gate GATE_OPTIONS=--magnitude``,   unit in CI, top in CI
       ``chg_error_tb`` (step shifts), ``outlier`` and ``g3_switch``    (known failures), gate not
       in magnitude mode                                                in CI, misadjust not run
                                                                        on the final design
G2     ``outlier`` on every build in sign and magnitude mode            in CI (known failures)
G3     ``g3_switch`` (B held on the tone, G and B at the least-squares  in CI (known failures)
       values of the noise) and the B-frozen counts of ``make gate``
G4     ``make gate`` cases mid and white (B-frozen and alternating      not in CI, g4_drift not run
       hold counts reported, not checked), ``g4_drift``                 on the final design
G5     ``make gate`` at two lanes in both modes                         not in CI
G6     ``g6_gap`` at b2w8c14 and b2w14c20                               in CI
G7     ``make gate``, 14-bit low-band case low14-2                      not in CI
=====  ===============================================================  ===========================
