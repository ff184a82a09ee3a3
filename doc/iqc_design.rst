..
   ============================================================================
   iqc_design.rst : design specification of the I/Q corrector
   ============================================================================

==========================================
Chegutu I/Q corrector design specification
==========================================

1. Design
=========

The I/Q corrector ``chg_iqc`` removes the image of a zero-IF receiver blindly
while the receiver runs. The I and Q branches ahead of it differ in gain, LO
phase, analog filter and sampling instant, so the baseband y that reaches the
block is y = g1 * x + g2 * conj(x) for the wanted signal x and two short
filters g1 and g2. A signal away from DC is proper: its pseudo-correlation
E[x[n] x[n-k]] is zero at every lag, and the image term is what makes that of
y nonzero.

The block runs a widely linear FIR on the offset-corrected input,

.. code-block:: text

   z[n] = v[n] + sum over m = 0 .. TAPS-1 of w[m] * conj(v[n-m]),   v = y - d

measures the pseudo-correlation and the mean of its own output over a block,
and moves the complex taps w[m] and the branch offsets d = dI + j dQ so that
the output becomes proper and has zero mean. The common response g1 is left
to the rest of the receiver.

The taps act on the present and past samples only. At a frequency pair
(f, -f) a second-order statistic sees one complex number for the two unknowns
G1(f) G2(-f) and G2(f) G1(-f), so on an input spectrum that is not symmetric
about DC the causal taps are identified, while on a spectrum symmetric about
DC only the part of the image that is even in frequency is seen. The part that
is odd in frequency (sampling skew and branch phase differences) leaves the
output exactly proper on such an input. The block removes the image fully on
asymmetric inputs, removes the observable part on symmetric inputs, and keeps
a correction learned earlier or loaded over APB while symmetric traffic runs,
because leakage pulls each field toward the last-good bank (section 6.6).

The block diagram below shows the units and the file of each.

.. code-block:: text

   s_axis --> chg_iqc_input --> chg_iqc_correct --> m_axis
              R0, history,      products, sums,     |
              block tags        rounding  ^         v
                                          |      chg_iqc_stats --> snapshot
                                   active bank,       |
                                   constant e         v
   APB <--> chg_iqc_regs <----> chg_iqc_bank <--- chg_iqc_adapt <-- chg_iqc_error
   irq <--                      active, shadow,      ^                  |
                                last good            +-- chg_iqc_guard <+

2. Builds and number formats
============================

One configuration struct carries SAMPLES (S), WIDTH (W), TAPS (T) and COEF_W
(C). The builds in the following table are the only ones. ``CHG_BUILD``
selects the build of the top, for example ``CFG_S1W8T2C12``.

============  =======  =====  ====  ======  ======================================
Build         S        W      T     C       Use
============  =======  =====  ====  ======  ======================================
default       4        12     8     18      reference flow, every target
s1w16t4c20    1        16     4     20      one sample per beat
s2w14t12c20   2        14     12    20      longest filter
s8w10t4c16    8        10     4     16      widest beat
s1w8t2c12     1        8      2     12      smallest, proofs
============  =======  =====  ====  ======  ======================================

The coefficient fields are listed in the following table. A field index
counts them in bank order, which is also the order of the bank registers.

=============  ======================  =========================================  =====
Field index    Field                   Format                                     Reset
=============  ======================  =========================================  =====
0, 1           dI, dQ                  signed C bits, F_D = C - W + 4 fraction    0
                                       bits, in output LSB (range +-2^(W-5))
2 + 2k         real part of w[k]       signed C bits, C + 1 fraction bits         0
                                       (range +-1/4)
3 + 2k         imaginary part of w[k]  as the real part                           0
=============  ======================  =========================================  =====

Offsets form the offset class and taps the tap class. Settings that differ
between fields (step bounds, clamps) are given per class.

3. Datapath
===========

3.1 Filter arithmetic
---------------------

Each bank carries, beside its fields, the complex constant e = d + conj(d) *
sum of w[m], so that the offset is never subtracted from the history. With
WR and WI the exact sums of the real and imaginary tap parts,

.. code-block:: text

   pI = dI * WR + dQ * WI
   pQ = dI * WI - dQ * WR
   eI = dI * 2^(W-3) + floor(pI / 2^F_D)
   eQ = dQ * 2^(W-3) + floor(pQ / 2^F_D)

so e has C + 1 fraction bits. Sample n of the output is then

.. code-block:: text

   aI = yI[n] * 2^(C+1) + sum over m of (wr[m] yI[n-m] + wi[m] yQ[n-m]) - eI
   aQ = yQ[n] * 2^(C+1) + sum over m of (wi[m] yI[n-m] - wr[m] yQ[n-m]) - eQ
   zI = sat_W(round_even(aI / 2^(C+1))),   zQ = sat_W(round_even(aQ / 2^(C+1)))

where y are the raw input samples, round_even rounds half to even and sat_W
saturates to the W-bit two's complement range. This equals the filter on v = y
- d except for the floor in e, which is below 2^-(C+1) output LSB. A sample
whose I or Q saturates sets its saturation flag.

The sample n-m is the m-th valid sample before n. Samples of idle beats do not
exist, so the history reaches across idle beats unchanged. After reset every
sample before the first valid one is zero.

3.2 Pipeline
------------

The stages are given in the following table. The latency is LATENCY = 7
cycles for every build.

=====  ===========================================================================
Stage  Work
=====  ===========================================================================
R0     input register: unpacking, overrange bits, block tags (section 4)
R1     window: the S samples of the beat and the T - 1 valid samples before them
R2     partial products of the low and the high half of each tap w[m] with
       conj(y), and the direct terms (the active bank and e are read here and
       only here)
R3     sums of the partial products over groups of taps
R4     sums minus e, with the C + 1 fraction bits and the quotient bits summed
       apart
R5     exact sums, with the carries out of the fraction bits added to the
       quotient bits
R6     convergent rounding and saturation into the output register, to the
       stream and to the statistics
=====  ===========================================================================

The low half of a tap holds its C/2 least significant bits, taken as unsigned,
and the high half the signed rest. Each tap is split because a full product
and its carry chain do not fit in one cycle at 320 MHz, and for the same
reason R4 keeps the fraction bits apart from the quotient bits.

A beat presented on the input in cycle t is on the output in cycle t + 7. An
idle beat passes the pipeline as an idle output beat, with zero data and user
bits.

4. Blocks and the bank swap
===========================

Block timing is set at R0 and counted in valid beats. A block has
LEAD = ceil((T - 1) / S) lead-in beats, the first of which is the block start,
then a window of N = 2^n beats, then GUARD = 128 guard beats. The next valid
beat after the guard starts the next block. The first valid beat after reset
starts block 0. Every beat is corrected and output; only window beats are
measured. The block start samples every setting that the block's processing
uses (section 8), n among them.

The lead-in keeps every lag product of the window inside one bank: the swap
takes place at the block start and the first window sample has T - 1 samples
of the same block before it.

A swap is decided in the cycle t_b in which the block's first beat is
presented. It takes place when a swap is pending in cycle t_b, the shadow
bank was not written at the edge that ended cycle t_b - 1, because the shadow
bank's constant e is formed in the two cycles after each write, and no swap
was decided in cycle t_b - 1 (a restart can make two block starts in
consecutive cycles while one swap is pending). The active
bank and its e are then loaded from the shadow bank at the edge that ends
cycle t_b + 1, when the first beat enters R1, so it is the first beat filtered
with the new bank, and every sample is filtered by exactly one bank. A pending
swap that is not decided waits for the next block start.

A restart (CTRL.RESTART) makes the next valid beat a block start. If the cut
block's window had begun and not ended, the window is aborted: it is counted
at the block start that cuts it (COUNT_ABORTED), leaves the snapshot
unchanged and has no sequence.

5. Statistics
=============

Over the S samples of every window beat the statistics accumulate the
following sums, for k = 0 .. T-1. z[n-k] is the k-th valid output sample
before n, from the window, the lead-in or earlier (zero after reset).

==========  ===============================  =========================================
Sum         Per sample                       Width (signed)
==========  ===============================  =========================================
SI, SQ      zI[n], zQ[n]                     W + 24 + log2(S)
II(k)       zI[n] zI[n-k]                    2W + 24 + log2(S)
QQ(k)       zQ[n] zQ[n-k]                    2W + 24 + log2(S)
IQ(k)       zI[n] zQ[n-k]                    2W + 24 + log2(S)
QI(k)       zQ[n] zI[n-k]                    2W + 24 + log2(S)
clip count  input overrange bit of n         28 unsigned
sat count   saturation flag of n             28 unsigned
==========  ===============================  =========================================

The widths hold full scale at n = 24. At the end of the window every sum moves
to the snapshot, readable over APB until the next window ends, and the sums
restart with the next window.

6. Per-block sequence
=====================

After each snapshot a sequence forms the block's figures, judges the block,
and writes the updated fields to the shadow bank. M = n + log2(S) is the log2
of the number of window samples. tz(x, s) is x divided by 2^s and rounded
toward zero for s >= 0, and x times 2^-s for s < 0. L(x) is the position of
the most significant one of x > 0, and L(0) = 0.

6.1 Means and offset errors
---------------------------

.. code-block:: text

   muI = floor(SI / 2^(M-4))            mean with 4 fraction bits
   muQ = floor(SQ / 2^(M-4))
   eDI = tz(SI, M - F_D)                mean in offset LSB
   eDQ = tz(SQ, M - F_D)

6.2 Correlations
----------------

The products of the means are removed from each lag sum, and the four sums of
each lag give the pseudo-correlation c(k) and the ordinary correlation r(k).

.. code-block:: text

   II'(k) = II(k) - muI muI 2^(M-8)     QQ'(k) = QQ(k) - muQ muQ 2^(M-8)
   IQ'(k) = IQ(k) - muI muQ 2^(M-8)     QI'(k) = QI(k) - muI muQ 2^(M-8)
   cr(k) = II'(k) - QQ'(k)              ci(k) = IQ'(k) + QI'(k)
   rr(k) = II'(k) + QQ'(k)              ri(k) = QI'(k) - IQ'(k)

P = rr(0) is the mean-removed power sum. The row bound h and the metric sum
are

.. code-block:: text

   h   = 2 * sum over k of (|rr(k)| + |ri(k)|)
   sum = sum over k of (|cr(k)| + |ci(k)|)

h bounds every row sum of the update's Jacobian J[k][m] = r(k+m) + r(m-k)
that the block can see: it counts each of the lags 0 to T-1 twice and takes
the magnitude of each complex value by the sum of the magnitudes of its parts,
which is at most sqrt(2) high. Lags past T-1 are not measured. On a single
tone every lag has the magnitude P, so h is at least the tone's eigenvalue, and
on broadband inputs those lags are small.

6.3 Metric and qualifier
------------------------

When P > 0 the guard metric is tz(sum, L(P) - 16), saturated to 2^32 - 1,
which is the normalized pseudo-correlation summed over the lags with 16
fraction bits. It reads up to twice the ratio because 2^L(P) lies between P/2
and P. When P <= 0 the metric is zero.

The block is frozen for each reason of the following table that holds. Each
is counted, and a block frozen for any of them does not move its taps.

=========  ======================================================================
Reason     Test
=========  ======================================================================
disabled   adaptation was not enabled at the block start (section 7.3)
low power  P <= 0, or L(P) - M < LOW_POWER (signed)
clipping   clip count > CLIP_LIMIT
improper   P > 0 and |cr(0)| + |ci(0)| > floor(P / 2^IMPROPER_SHIFT)
=========  ======================================================================

The improper test catches a real-valued baseband and a tone at half the
sample rate, whose c(0) equals P, and it works on mean-removed figures so that
large offsets on a weak signal do not trip it. A DC tone is removed by the
mean, so it is an offset and not an improper input.

6.4 Guard
---------

The guard keeps a bad run count and an armed flag, and the engine keeps a gear
(acquisition or tracking) and an update count. With the gear in force when the
sequence runs:

.. code-block:: text

   qualified = no reason holds
   judged    = qualified, or improper is the only reason
   bad       = judged and metric > BAD_BOUND
   revert    = armed and bad and REVERT_COUNT != 0 and bad_run + 1 >= REVERT_COUNT
   good      = qualified and not revert and metric <= GOOD_BOUND
   taps move    = qualified and not revert
   offsets move = not disabled and not clipping

After the block: a revert clears the bad run, returns the gear to
acquisition and clears the update count. The metric does not observe the
offsets, so a revert reloads only the taps and the offsets keep tracking. Otherwise a judged block sets the
bad run to bad_run + 1 (saturating at 15) when bad and to zero when not, and
a good block sets the armed flag. A block frozen only as improper is judged
because a bank that has run away (a tap near 0.09 at the default
IMPROPER_SHIFT) makes its own output improper, and its taps would otherwise
stay frozen for good. A block whose taps move in acquisition adds one to the
update count, and when the new count is at least ACQ_UPDATES the gear moves
to tracking and the count clears (so 0 and 1 both leave acquisition at the
first update).

Reset and a commit clear the armed flag, so a slow acquisition from reset is
not reverted before a good block, and the acquisition bad bound lies above
the metric of every uncorrected input (section 8), so it is not reverted
after one either. A revert keeps the armed flag, because its last-good bank
is that of a good block. While the metric stays above the bad bound the
guard therefore reverts after every REVERT_COUNT judged blocks, which holds
the bank near the last-good bank. A real-valued input after a good period
reverts in this way until a proper input returns.

On a gear change and on every revert, each field's step exponent q is set to
the new gear's Q_INIT of its class in the block's mode (the mode of the block
whose sequence makes the change), and its last sign and run are cleared. A
mode change alone keeps q, and the next update moves it into the new mode's
bounds.

6.5 Field errors
----------------

Each field f gets an error and a shift. The error points in the direction in
which the field must move.

=============  ===========  =================
Field          Error        Shift
=============  ===========  =================
dI             eDI          0
dQ             eDQ          0
re w[k]        -cr(k)       L(h) - C
im w[k]        -ci(k)       L(h) - C
=============  ===========  =================

For one tap and a single complex tone the update's loop gain is J / 2^(L(h) +
1 + q) <= 1/2^q. On white noise h is close to 2P, the Jacobian of w[0] is 2P
and that of the other taps P, so at q = 0 the loop gain is 1/2 to 1 for w[0]
and 1/4 to 1/2 for the others. On band-limited inputs the Jacobian has
eigenvalues near zero, which adapt slowly (section 9).

6.6 Field update
----------------

A field that moves is updated from its active value a, its last-good value g,
its step exponent q, its last sign and its run (q, last sign and run reset to zero). Bounds
(Q_MIN, Q_MAX) are
those of the field's class in the block's mode (sign or magnitude) and gear,
and UP_RUN and LEAK_SHIFT those of the gear. A zero error leaves the field and
its step state unchanged. Otherwise, with s the sign of the error:

.. code-block:: text

   d = +1 in sign mode, -1 in magnitude mode
   if last sign != 0 and s != last sign:   q' = q - d, run' = 1
   else if run + 1 >= UP_RUN:              q' = q + d, run' = 0
   else:                                   q' = q,     run' = run + 1
   q' = min(max(q', Q_MIN), Q_MAX),  last sign' = s

   magnitude mode:  inc = tz(error, shift + q')
   sign mode:       inc = s * min(2^q', p2(|tz(error, shift)|))
   inc saturated to [-2^(C+1), 2^(C+1) - 1]

   b = a + inc
   if LEAK_SHIFT != 0:  b = b - sgn(b - g) * floor(|b - g| / 2^LEAK_SHIFT)
   new value = min(max(b, MIN), MAX)

In sign mode q is the log2 of the step and in magnitude mode an extra right
shift, so in both modes a sign change makes the step smaller and a run of
UP_RUN errors of one sign makes it larger, as in the multiple-step-size rule.
p2(x) is the largest power of two not above x, and zero for x = 0. MIN and MAX
are the clamps in force for the field's class. The sign-mode step is a power
of two, as in dichotomous coordinate descent, capped where the block's own
measure of the correction is smaller, so a step that grew during a long run
cannot carry the field past its target. Leakage moves the field toward its
last-good value, which is zero from reset, so directions that a narrowband or
symmetric input does not observe keep the correction learned before.

A field that does not move keeps its active value and its step state.

6.7 Bank actions
----------------

At the end of the sequence:

* a good block copies the active bank to the last-good bank,
* a revert copies the taps of the last-good bank to the shadow bank, gives
  the shadow offsets their new values when offsets move (their active values
  otherwise) and requests a swap,
* otherwise, when taps or offsets move, the shadow bank takes the new values
  of every field (fields that do not move keep their active values) and a swap
  is requested,
* otherwise the shadow bank is left unchanged.

7. Banks and ownership
======================

7.1 Banks
---------

The active bank feeds R2 and is read only. The shadow bank is written by the
sequence or by software and swapped in at a block start. The last-good bank
is the leakage target and the revert source. All three are flops and reset
to zero. The active and last-good banks lie within the clamps in force at
every clock, with one exception: from a commit to its swap the active bank
lies within the clamps that were in force before the commit. The shadow bank
lies within the clamps in force except for fields written by software since
the last commit, which the next commit saturates.

7.2 Commit and clamps
---------------------

Software writes the shadow bank field by field and commits it with
CTRL.COMMIT. At the edge that ends the commit's cycle, every shadow field is
saturated to the staged clamps, the staged clamps come into force, the
clamped shadow bank is also copied to the last-good bank, the armed flag and
the bad run clear, and a swap is requested. Clamps written by software are
staged until that commit. The gear and the step state do not change. A commit
while a staged minimum lies above its maximum ends with an error and has no
effect.

7.3 Ownership
-------------

The engine owns the shadow bank while the current block is enabled, and while
the sequence of an enabled block runs. Software writes to the shadow bank or
the staged clamps, and a commit, end with an error and have no effect while
the engine owns the shadow bank or while a swap is pending.

A block is enabled when CTRL.ENABLE is set in the cycle of its first beat,
no swap waits past that block start and no sequence is running. A block start
at which a swap is pending but not decided, in whose cycle a commit
completes, or at which the previous block's sequence is still busy, is not
enabled. A loaded bank therefore runs unchanged for one full block
before the first update, and a restart that cuts a guard never lets two
sequences write the shadow bank around one pending swap.

8. Settings and timing of block results
=======================================

Every setting that a block's processing uses (CTRL.ENABLE, CTRL.MAGNITUDE,
both gears and the qualifier settings) is sampled in the cycle of the block's
first beat. The block's gear for n is the gear in force in that cycle; the
gear of its steps and guard bounds is the gear in force when its sequence
runs. These differ only when a restart cuts a block's guard.

With E the cycle in which the window's last beat is presented, the snapshot
holds the block's sums from cycle E + 12 (SNAP_DELAY). The sequence is busy
from cycle E + 1 to E + 99, and every result of the block (verdict, metric,
counters, interrupt causes, gear, armed flag, bad run, swap request, shadow
and last-good banks) is visible from cycle E + 100 (DONE_DELAY). For the swap
decision of section 4, a sequence that writes the shadow bank counts as
writing it at the edge that ends cycle E + 99. Reads of the shadow bank while
the sequence runs may return old or new values. The guard
of 128 beats lets every sequence end before the next block start.

The reset values of the settings are given in the following table. Sign-mode
step bounds are for C = 18 and move by C - 18 in other builds; every bound is
limited to 0 .. C - 2.

======================  ===============  ===============
Setting                 Acquisition      Tracking
======================  ===============  ===============
BLOCK_LOG2              12               16
UP_RUN                  3                3
LEAK_SHIFT              8                8
offset sign steps       0, 10, 8         0, 3, 2
tap sign steps          2, 12, 10        2, 5, 4
offset magnitude steps  0, 3, 0          2, 4, 3
tap magnitude steps     0, 3, 0          2, 4, 3
GOOD_BOUND              0x4000 (0.25)    0x1000 (0.0625)
BAD_BOUND               0x10000 (1.0)    0x2000 (0.125)
======================  ===============  ===============

Step bounds are given as Q_MIN, Q_MAX and Q_INIT. The qualifier resets to
LOW_POWER = 2W - 17 (about -48 dBFS), IMPROPER_SHIFT = 2 (one quarter),
CLIP_LIMIT = 16, REVERT_COUNT = 4 and ACQ_UPDATES = 48. Adaptation resets
disabled and in magnitude mode.

The guard bounds follow the metric's spread. On symmetric noise the estimate
alone reads up to 0.15 at n = 12 and 0.03 at n = 16 as a ratio (twice that
as a metric), so the good bounds lie above those floors. The front end
uncorrected at its limits reads 0.16 to 0.37 on one-sided noise, so the
tracking bad bound lies below it and a lost correction is reverted, while the
acquisition bad bound lies above every uncorrected input and acquisition from
reset never reverts.

9. Targets and limits
=====================

9.1 Targets
-----------

The targets apply to the default build, with the front end drawn within gain
+-2%, LO phase +-3 degrees, branch bandwidth +-3%, sampling skew +-1% of the
sample period and offsets +-1% of full scale. They are listed in the
following table.

========================================================  ================================
Target                                                     Inputs
========================================================  ================================
image rejection of at least 60 dB after convergence        complex noise over 0.05 to 0.35
                                                           and -0.30 to 0.10 of the sample
                                                           rate, single tones between 0.02
                                                           and 0.45 either side of DC
image within 1.5 dB of the blind fixed point               complex noise over -0.4 to 0.4
image rejection kept at 60 dB or more for 2^22 samples     asymmetric noise, then symmetric
in tracking after a switch
residual mean below one output LSB per branch              every input above
within 1 dB of the steady image level in 2^20 samples      every input above
latency of at most 10 cycles, the same for every build     every build
========================================================  ================================

On symmetric noise the estimate's own noise sets a floor. A one-shot
estimate from N samples leaves a tap error power of about (T - 1/2)/N. A
direction of loop gain g keeps g / (2 - g) of its one-shot error in steady
state, and the gate predicts the floor of each tracking shift from the
Jacobian and the covariance of the lag sums on the same input and prints it
beside the measured spread. One-sided inputs and tones do not carry this
noise.

9.2 Limits of the plain update
------------------------------

The update moves each tap against its own pseudo-correlation. Its Jacobian
J[k][m] = r(m-k) + r(k+m) is well conditioned on a single tone and on white
noise, but on band-limited noise its eigenvalues spread over three to six
decades of the power, so the directions with small eigenvalues adapt over
thousands of blocks and the image falls slowly after the first 20 to 30 dB.
On one-sided and asymmetric noise J also has eigenvalues with a small
negative real part (about -0.01 and -0.0035 of the power), along which the
bank drifts away slowly. Leakage toward the last-good bank does not hold
that drift, because every good block copies the active bank into the
last-good bank, so the leakage target moves with the bank. The guard then
reverts once the metric passes the tracking bad bound.

On symmetric noise the blind fixed point itself lies along a direction of
small eigenvalue, so the loop stops short of it. The best correction of eight
causal taps over -0.4 to 0.4 leaves the image near -54 dB for the front end
at its limits, because the skew's odd image needs taps on both sides, so the
switch target cannot be met by any bank of this structure.

Two tones of unequal power, the improper test on the output, and the weak
signal on the narrow builds are listed with their figures in the README
(section 6.3) and in ``dv/tests/iqc_known_failures.list``.
