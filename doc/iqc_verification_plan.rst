..
   ============================================================================
   iqc_verification_plan.rst : verification plan of the I/Q corrector
   ============================================================================

=======================================
Chegutu I/Q corrector verification plan
=======================================

1. Strategy
===========

The corrector is checked against one bit-exact, cycle-level C model
(``dv/iqc/model``), written from the design and interface specifications
without the RTL. The top testbench (``dv/iqc/tb``) calls the model over DPI-C
once per cycle with the beat and the APB access of that cycle, and compares
in every cycle the output stream, ``pready`` timing, ``prdata``, ``pslverr``
and ``irq``. At each snapshot and at each block end it compares the
statistics, the active, shadow and last-good banks, the constant e, the
decision and the gear with the model's register view. Checks written from
the specifications run beside the model: the testbench's own filter of the
design specification (section 3.1) on every output sample, a snapshot rebuilt
from the output stream, e recomputed from the active bank, ``pslverr``
decoded from the register map and the ownership rules, a mirror of the
written settings, ``irq`` from the causes and enables, and an independent
reference of the per-block sequence (section 6). Every run starts the block
from a random register state, with the checks and assertions on, and a cycle
watchdog ends a hung run with an error.

The error former, the guard, the adaptation and the banks have a bench of
their own (``dv/iqc/unit``), which drives snapshots, settings, bank states,
commits and swaps directly and compares the figures, the decision, every
field's error, shift and new value, the bank actions and ``swap_ready`` with
the model's block function. Every run of the bench must reach each freeze
reason, both update forms, a good block, an improper-only block judged bad,
a revert, a second revert with no good block, commit or reset since the
first, both gear changes, a clamp hit and a commit during a sequence. The
model has a self-test of hand-worked cases (``test_model.c``), and seventeen
deliberate faults in a copy of the model each made it fail.

The front-end model (``dv/iqc/frontend``, NumPy and SciPy) draws complex
noise and tones through separate causal I and Q low-pass filters of differing
bandwidth, LO gain and phase error, sampling skew, branch offsets and
quantization on fixed seeds. It computes the least-squares optimum widely
linear correction of the same taps against the ideal signal and the blind
fixed point (the bank at which c(0) to c(T-1) vanish), and measures the image
rejection by FFT. ``gate.py`` runs the C model in closed loop on these
inputs, and ``rtl_targets.py`` runs the same cases on the RTL through the
testbench's ``measure`` test, which checks every beat against the model.

2. Runs
=======

The make targets of the corrector are listed in the following table. The
first four run in continuous integration, as part of ``make lint``, ``make
test``, ``make elab`` and ``make mutants``.

==================  ============================================================
Target              Run
==================  ============================================================
``iqc-lint``        Verilator -Wall and slang on the five builds
``iqc-test``        model self-test, unit bench on five builds, top-level list
                    ``dv/tests/cases/iqc_regress.list`` (151 runs)
``iqc-elab``        synthesis read of the whole block on the five builds, no
                    latch, loop, undriven or multiply driven net
``iqc-mutants``     the corrector's mutant table (section 4)
``iqc-synth``       synthesis and timing of one build at the ASAP7 slow corner
``iqc-gate``        C model in closed loop on the front-end model (targets)
``iqc-targets``     the same cases on the RTL
==================  ============================================================

Line and branch coverage, the proofs and the layout of the corrector are not
run yet. They follow once every unit runs at the top level, as for the
calibration engine.

3. Tests
========

The top-level tests are listed in the following table. Each runs on all five
builds with its own seed name, except revert_offsets, which runs on the
default, s8w10t4c16 and s1w8t2c12 builds at both REVERT_COUNT values. On 14
and 16 bits the noise of its short stretch alone moves the output mean by
more than one LSB. Each ends with one line starting with PASS or FAIL, and
every mismatch is an error.

==================  ==============================================================
Test                Checks
==================  ==============================================================
latency             the latency of 7 cycles, printed, and idle beats
regmap              reset values, RW fields, the limits of BLOCK_LOG2 and the Q
                    fields, every error of the interface (section 4.2)
random              random beats and idle beats, APB traffic with wait states,
                    errors, refused writes while owned, restarts, length changes
reset_mid           resets in mid-traffic, an access and a beat in the first
                    cycle after reset
fg_bank             load, commit and enable in one block (the loaded bank runs one
                    block unchanged), a commit that changes the offsets
clamp               a commit over inverted clamps is refused; narrow clamps,
                    commit, banks within the clamps, clamps widened
conv_noise          convergence on band-limited complex noise with image
conv_tone           convergence on a single tone
two_tones           tones at 0.03 and -0.035 of the rate, power ratio 20, held
improper_real       real-valued input frozen as improper, taps kept, offsets
                    tracked
improper_half       tone at half the rate, as above
dc_tone             a DC tone removed as an offset
weak_offsets        -36 dBFS with the offsets at their bound: offsets, then taps
clipping            clipping bursts freeze the block
idle_swap           idle beats inside a window and at the swap
length_commit       a block-length change and a commit landing mid-block
restart             restarts in mid-window: aborted count, no sequence
restart_results     a restart that starts a block right at a block's results
reset_conv          reset during convergence, convergence again, no revert
revert              forced error growth with the guard armed: revert, reload of
                    the last-good taps, the guard still armed
revert_repeat       a weak tone near the mirror of the wanted tone keeps every
                    block bad: a revert after every REVERT_COUNT bad blocks with
                    the guard still armed, each reloading the last-good taps,
                    which are in force when the weak tone ends
revert_offsets      real-valued noise after the guard has armed, with the
                    front-end offsets moved by 6 LSB, at REVERT_COUNT 4 and 1:
                    every block improper only and bad, a revert after every
                    REVERT_COUNT blocks reloading the last-good taps,
                    OFFSETS_MOVED in every block, output mean below 1 LSB over
                    the second half
sym_switch          a correction learned on one-sided noise kept in tracking on
                    symmetric noise
==================  ==============================================================

The review findings of the corrector and the tests that cover them are
listed in ``doc/design_review.rst`` (section 2). Failing runs stay in the list
and are named in ``dv/tests/iqc_known_failures.list`` with their reasons.

4. Mutants
==========

Mutants of the corrector are one-line operator faults drawn by
``scripts/mutants.py`` over its units, half in control logic, and kept in
``dv/mutants/iqc_table.csv`` with the test that must catch each. They are
deliberate test bugs, applied to a copy of the RTL in the build folder and
never to ``rtl/``. A row counts as killed only when the simulator reports an
error (a check, an assertion or the cycle watchdog).
