..
   ============================================================================
   design.rst : design specification of the calibration engine
   ============================================================================

=====================================
Chegutu-TIADC design specification
=====================================

1. Design
=========

Chegutu-TIADC corrects the mismatch of a time-interleaved converter of LANES
sub-ADCs. Every clock one word of LANES samples enters, passes a correction
pipeline of fixed latency and leaves on an AXI4-Stream master. The corrected
words also feed a statistics engine. At the end of each block of words the
statistics are turned into per-lane errors against the all-lane average, the
errors into coefficient updates, and the updates into a new coefficient bank
that is swapped in for every lane at the next block start. The block runs in
one clock domain. Ports and registers are specified in the interface
specification (``interface.rst``).

The units and the signals between them are listed below.

============  =================================================================
Unit          Contents
============  =================================================================
chg_framer    input register, neighbor window, overrange capture, block tags
chg_correct   one chg_lane_fir per lane (D2 to D7), swap point
chg_bank      active, shadow and last-good banks, clamps in force, swaps
chg_stats     per-lane accumulators, counts, snapshot
chg_error     two passes over the snapshot, qualifier verdict, errors
chg_adapt     step state, gears, increments, leakage, clamps, shadow writes
chg_guard     guard metric, good and revert decisions
chg_regs      APB4 slave, register map, counters, interrupt
============  =================================================================

2. Builds and number formats
============================

2.1 Builds
----------

The configuration struct has three fields: LANES, WIDTH (W) and COEF_W (C).
The following builds are the only ones.

===========  =====  =====  ======  =========================
Build        LANES  WIDTH  COEF_W  Use
===========  =====  =====  ======  =========================
default      8      12     18      reference flow, targets
b2w8c14      2      8      14      smallest, formal proofs
b4w14c20     4      14     20
b16w14c20    16     14     20      largest
b16w8c14     16     8      14
b2w14c20     2      14     20
===========  =====  =====  ======  =========================

LB is log2(LANES). Samples are W-bit two's complement integers.

2.2 Coefficients
----------------

Each lane has four signed C-bit coefficients. Their formats are given below.
KF = C - W + 4 is the number of fraction bits of K, and TF = C + 1 the number
of fraction bits of the taps.

=====  ===================================  ==================  =====
Field  Meaning                              Fraction bits       Reset
=====  ===================================  ==================  =====
K      output offset, subtracted            KF                  0
G      center tap minus one                 TF                  0
S      antisymmetric outer tap (skew)       TF                  0
B      symmetric outer tap (bandwidth)      TF                  0
=====  ===================================  ==================  =====

The taps of lane m are B - S on the previous full-rate sample, 1 + G on its
own sample and B + S on the next one.

2.3 Lane filter
---------------

For lane m of word k, with x_p the previous full-rate sample, x its own and
x_n the next one, the exact sum in units of 2^-TF is

.. code-block:: text

   acc = (x << TF) + G*x + S*(x_n - x_p) + B*(x_n + x_p) - (K << (W - 3))

It is computed in C + W + 4 bits, which cannot overflow. The output is acc
divided by 2^TF, rounded half to even, and saturated to the W-bit range. A
lane whose result was saturated sets its saturation flag.

The previous sample of lane 0 is lane LANES-1 of word k-1, and the next
sample of lane LANES-1 is lane 0 of word k+1. With two lanes both outer
samples of a lane come from the other lane: lane 0 takes lane 1 of words k-1
and k, and lane 1 takes lane 0 of words k and k+1.
An invalid word is zeroed at the input register, so it supplies zeros to its
neighbors.

3. Datapath and block timing
============================

3.1 Pipeline
------------

The correction pipeline has eight register stages and a latency of exactly
8 cycles for every build. A word presented at the converter port in cycle t
leaves the stream port in cycle t + 8.

=====  ======================================================================
Stage  Register contents
=====  ======================================================================
D0     input word, zeroed when invalid, tags attached
D1     word k (word k+1 is in D0 at the same time), forming the window
D2     outer difference and sum per lane, own sample
D3     three products per lane and K, multiplied with the active bank
D4     two partial sums
D5     exact sum acc
D6     rounded and saturated sample, saturation flag
D7     stream output register (sample, overrange and saturation flags,
       tuser bit), all zero when the word is invalid
=====  ======================================================================

D3 is the only stage that reads the active bank. The word held in D2 is
multiplied by the bank in force during that clock.

3.2 Block sequencer
-------------------

The framer counts every clock, valid or not. A block consists of N = 2^n
statistics words followed by 128 guard words, so one block period is N + 128
clocks. Each word is tagged at D0 with ``blk_start`` (first word of a block)
and ``acc`` (one of the N window words). The tags travel with the word.

A block start is issued at the clock edge that loads the block's first word
into D0. At that edge the framer samples the adaptation enable and the current
gear's BLOCK_LOG2 (n, 8 to 24, values outside this range are limited to it).
Both hold for the whole block, so a length or enable change written
mid-block applies from the next block. The first clock after reset is the
start of block 0, which uses the reset gear (acquisition).

3.3 Swap point
--------------

The swap point is the clock at the end of which the block's first word moves
from D1 to D2. When a swap is pending, the active bank is loaded from the
shadow bank at that edge for every lane and field at once. The block's first
word is therefore the first word multiplied by the new bank, and every word
of a statistics window and the word that follows it are filtered by exactly
one bank.

3.4 Stream output
-----------------

``m_axis_tvalid`` is the word's valid bit. ``m_axis_tdata`` holds LANES slots
of 8 bits (W = 8) or 16 bits (W = 12 or 14), each sample sign-extended to its
slot, lane 0 in the least significant slot. ``m_axis_tuser`` has one bit per
lane, set for input overrange of that sample or output saturation. When
``m_axis_tvalid`` is low, ``m_axis_tdata`` and ``m_axis_tuser`` are zero.
Every stream output is driven directly by a D7 flop. The tuser bit is
formed from the D6 overrange tag and saturation flag and registered at D7
beside them.

4. Statistics
=============

4.1 Accumulators
----------------

The statistics engine takes the corrected word at D7 (the stream output)
together with its tags. For every window word k it forms products of word k
with word k+1, never with word k-1. The word after the last window word is a
guard word filtered by the same bank. An invalid word enters the sums as
zeros, because its D7 register is zero. Let y[m] be lane m of word k and y'[m]
lane m of word k+1.

==============  =========================================  =============  ======
Accumulator     Sum over the window words                  Width          Sign
==============  =========================================  =============  ======
mean[m]         y[m]                                       W + 25         signed
power[m]        y[m]^2                                     2W + 23        unsigned
pair[m]         y[m]*y[m+1], for m = LANES-1 y[m]*y'[0]    2W + 24        signed
lag[m]          y[m]*y'[m]                                 2W + 24        signed
alt[m]          y[m] on even window words, -y[m] on odd    W + 25         signed
far[m]          y[m]*y[m+d], lane m+d-LANES of word k+1    2W + 24        signed
                when m+d >= LANES
cross_minus     sum over m = 0..LANES-2 of y[m+1]*y'[m]    2W + 24 + LB   signed
cross_plus      sum over m = 0..LANES-2 of y[m]*y'[m+1]    2W + 24 + LB   signed
==============  =========================================  =============  ======

The window's first word is even (index 0). cross_minus and cross_plus are
products at full-rate lags LANES-1 and LANES+1, summed over LANES-1 lane
positions. With two lanes they each have one term.

far[m] is the product at the full-rate lag d, which is fixed for a window and
steps through 2, 3 and 4 on successive windows (after 4 comes 2). The lag
moves on when the snapshot is taken, and the first window after reset uses
d = 2. With two lanes d stays at 2, where far[m] equals lag[m].

The engine also keeps three block values:

* clip_count, the number of window words with any input overrange bit set
  (25 bits),
* sat_count, the number of window words with any output saturation flag set
  (25 bits),
* aborted, set when a window word or the word after the window is invalid.

The widths hold full scale at N = 2^24, so the sums cannot overflow.

4.2 Snapshot
------------

The multiply and the accumulate are separate pipeline stages. The cross
products of a word are first added in groups of up to four in a stage of
their own, so each cross accumulator takes at most four group sums per word
and runs one clock behind the lane accumulators. Once the last group sums of
a window have been accumulated, on the next clock every accumulator is
copied to the snapshot and cleared, and ``snap_valid`` pulses.
The snapshot also records the block's enable and n as sampled at its block
start, and the lag d of far[m]. It stays unchanged until the next window
ends. Let T be the cycle in which the last window word is on the stream output. The word after it is
there in T+1, the products of the last word are registered at the end of
T+1, the lane sums and the cross group sums are formed at the end of T+2,
the cross sums are accumulated at the end of T+3, and the snapshot is loaded
at the end of T+4. ``snap_valid`` is high in cycle T+5, the first cycle in
which the new snapshot is visible. The delay is the same for every build
(``SNAP_DELAY`` = 5 in ``chg_pkg``).

5. Per-block processing
=======================

5.1 Sequence
------------

The sequence starts on the clock after ``snap_valid``. The error former reads
the snapshot in pass 1 (sums over the lanes, verdict) and pass 2 (one lane's
errors per step, streamed to the adaptation engine and the guard). The
adaptation engine writes each lane of the shadow bank, if the block
qualified, and signals done after the last lane, once per block whether or
not it qualified. The guard then decides. The settings (QUAL, GUARD, the
gears, MAGNITUDE and the clamps in force) are read during the sequence, so a
write that acts by the end of cycle T+5 applies to the block.
The sequence has a fixed length for each build. With ``snap_valid`` high in
cycle T+5, the guard's decision is issued in cycle T+5+SEQ_LEN, where
SEQ_LEN = 3*LANES + 35. Of this, LANES + 3 cycles are the common-mode hold
pass of section 6.5. ``seq_busy`` is high from cycle T+6 to cycle
T+5+SEQ_LEN inclusive. The decision takes effect at the end of its cycle: the
last-good copy, the revert, the swap request, the gear change and the
interrupt causes are all visible in the next cycle. Units that finish early
wait for the fixed decision cycle. The next block start is issued at D0 no
earlier than cycle T+122, so the sequence ends at least 34 cycles before it
at 16 lanes. An assertion checks that ``seq_busy`` is low whenever a block
start is issued.

The notation below uses integer arithmetic. ``a >>> s`` is an arithmetic
shift right (rounding toward minus infinity). ``trunc(a, s)`` is a divided by
2^s rounded toward zero (sign(a) * (abs(a) >> s)) for s >= 0 and a << -s for
s < 0. ``sat(a)`` saturates to the symmetric range of EW = C + 7 bits,
+-(2^(EW-1) - 1). ``L(a)`` is the position of the leading one of a positive
a (L(1) = 0). Lane indices are taken modulo LANES. EF = C + 4 is the number
of fraction bits of the normalized errors, and MF = 4.

5.2 Mean removal
----------------

For each lane the error former forms the mean with MF fraction bits and the
mean-removed sums.

.. code-block:: text

   mu[m]    = mean[m] >>> (n - MF)                      (W + MF + 1 bits)
   c2[m]    = (mu[m] * mu[m])   << (n - 2*MF)
   cp[m]    = (mu[m] * mu[m+1]) << (n - 2*MF)
   pw[m]    = power[m] - c2[m]                         (signed)
   lg[m]    = lag[m]   - c2[m]
   pr[m]    = pair[m]  - cp[m]

5.3 Pass 1
----------

Pass 1 sums over the lanes and forms the block figures.

.. code-block:: text

   P      = (sum of pw[m])   >>> LB
   P_raw  = (sum of power[m]) >> LB
   A_lag  = (sum of lg[m])   >>> LB
   A_pair = (sum of pr[m])   >>> LB
   A_mean = (sum of mean[m]) >>> LB
   X      = cross_minus + cross_plus - 2 * (sum over m = 0..LANES-2 of cp[m])

   norm(v) = sat(trunc(v, L(P) - EF))        (defined when P > 0)

   nP = norm(P)    nL = norm(A_lag)    nR = norm(A_pair)    nX = norm(X >>> LB)

   D  = ((nP * nX) << LB) - 2 * (LANES - 1) * nL * nR
   b_freeze   = abs(D) < (((LANES - 1) * nP * nP) >> BFREEZE_SHIFT)
   d_negative = D < 0

D is the sensitivity of the bandwidth error to B, scaled by (LANES - 1) and
2^(2*EF). X sums LANES - 1 lane positions, so it is scaled down by LB before
normalization to keep nX within the error range. When P <= 0 the block is
frozen for low power, and nP, nL, nR, nX, D, b_freeze, d_negative and the errors e_g, e_s and e_b of pass 2 are all
zero.

5.3.1 Second B estimate
^^^^^^^^^^^^^^^^^^^^^^^

D is a difference of correlations near lag LANES and vanishes on ordinary
noise bands (flat noise from 0 to 0.373 or 0 to 0.115 of the full rate at
eight lanes). B is then observed through far[m] at lag d, with the
sensitivity

.. code-block:: text

   D_far = P * (R(d-1) + R(d+1)) - 2 * R(1) * R(d)

where R(j) is the all-lane correlation at lag j. R(1) is A_pair and R(d) the
lane average of far[m]. The other lag of the pair, R(d-1) or R(d+1), was
measured by an earlier window, because d steps through 2, 3 and 4. The error
former holds the lane-averaged far sum of the last qualified block of each
lag, H[j] for j = 2, 3 and 4, with its block length n_j and a valid flag. The
held values are cleared at reset.

.. code-block:: text

   zr[m]  = far[m] - ((mu[m] * mu[m+d]) << (n - 2*MF))
   A_far  = (sum of zr[m]) >>> LB
   nZ     = norm(A_far)
   f(0) = nP    f(1) = nR    f(d) = nZ
   f(j) = norm(H[j] >>> (n_j - n))           for j = d - 1 or d + 1, j >= 2

   D_far  = nP * (f(d-1) + f(d+1)) - 2 * nR * nZ

A held sum of a longer block is shifted right, and one of a shorter block is
shifted left. D_far is formed when LANES > 2, d is 2 or 3 and the held
figures it needs are valid. The far estimate is selected when (LANES - 1) * abs(D_far) > abs(D).
When it is selected, b_freeze = (LANES - 1) * abs(D_far) < (((LANES - 1) *
nP * nP) >> BFREEZE_SHIFT) and d_negative = D_far < 0. Otherwise both follow
D as above. At the end of a qualified block A_far is written to H[d] with
n_d = n.

The selection leaves B frozen only where both sensitivities are small. The
least-squares fit of the lane filter is then poorly conditioned as well,
because its B column differs from the G column only through the second
derivative of the input. This holds for single tones, DC and inputs whose
spectrum is concentrated near DC, fs/4 or fs/2. The threshold is
2^-BFREEZE_SHIFT of (LANES - 1) * nP^2, 1/64 at reset.

The C model forms the second estimate under a model option (``gate.py
--far``), which is off in every RTL comparison. The engine accumulates
far[m] and shows it in the statistics window, and its error former drives B
from D alone. Section 9.4 gives the evaluation and the reason.

The lag steps through three values because every fixed lag misses some
inputs. Lag 2 has no sensitivity on bands symmetric about fs/4 (0.15 to 0.35
of the full rate), where all odd-lag correlations are zero. The sum
zr[m] + zr[m-d] in pass 2 weights the neighbors m - d and m + d with half the
weight of lane m, so a lane pattern with cos(d * theta) = -1 is not observed
(theta = pi/2 for d = 2, the pattern +1, +1, -1, -1 at eight lanes, and
theta = pi for d = 3). Lag 4 blocks supply H[4] for the lag 3 estimate and
use D alone.

5.4 Qualifier
-------------

A block is frozen when any reason below holds. Each reason is reported in the
verdict and counted. A frozen block changes no coefficient, step state or
gear counter.

==========  ====================================================================
Reason      Test
==========  ====================================================================
disabled    the block's enable, sampled at its start, is clear
aborted     the snapshot's aborted flag is set
low power   P <= 0, or L(P) - n < LOW_POWER (signed)
clipping    clip_count > CLIP_LIMIT
degenerate  T - abs(Q) < (T >>> DEGEN_SHIFT) for (T, Q) = (sum of power[m],
            sum of lag[m]) or (T, Q) = (sum of pw[m], sum of lg[m])
coherent    for some lane, a = alt[m] is nonzero and
            2*L(abs(a)) >= n + L(P_raw) - COH_SHIFT, or the spread
            r = max(raw[m]) - min(raw[m]) is nonzero,
            L(r) >= n + W - MEAN_SHIFT and 2*L(r) >= L(P_raw) + 7
==========  ====================================================================

In the coherent test raw[m] = mean[m] + ((K[m] << n) >>> KF) is the lane's
mean sum with its offset correction added back, K taken from the active bank.
When P_raw is zero the block is frozen for low power and the coherent test
is false. The degenerate test catches DC and single tones at multiples of
fs/(2*LANES). The coherent test catches such tones mixed with other signals:
each lane then sees a DC (even multiples) or an alternating sequence (odd
multiples) on top of its noise, which the lag test cannot separate.

The alternating sums carry no lane offset, so their test is relative to the
block power, and the leading-one comparison places its threshold within a
factor of four. The spread of the lane means is held to an absolute limit
instead: r must stay below 2^-MEAN_SHIFT of full scale per word, 1/64
(1.56%) at reset. The converter's own offsets (+-0.5% of full scale per lane)
spread the raw means by up to 1% of full scale at every input level, which
is 0.89 of the rms input at -30 dBFS. The tone of review finding S1 (a tenth
of the noise power at fs/16 on sixteen lanes) spreads them by at least 0.84
of the rms input at any level, so no threshold relative to the block power
can pass the one and catch the other. The limit is a power of two, which the leading one
of r compares exactly. The margin above the offset bound covers the lane
gains and the input's own content at the alias frequencies in the block
means. No block of the noise and tone cases of ``make gate`` (two to sixteen
lanes, and the level sweep from -30 to -11 dBFS at eight lanes) was frozen as
coherent. A finer limit, even one at the offset bound itself, would lower the
weakest caught DC alias by no more than 2.2 dB.

The second condition on r holds the test off while the spread lies within
the noise of the mean sums. A lane's mean sum of white noise varies by about
sqrt(P_raw), so on short blocks of a large input the lanes spread past the
absolute limit by chance (full-scale noise at n = 8 does). The spread must
reach 8 to 16 times that noise, depending on the leading ones. At n = 16 this
does not raise the weakest caught tone anywhere up to -1 dBFS, at n = 14 it
does above about -6 dBFS, and at n = 8 above about -20 dBFS.

Within one block a DC alias cannot be told from a converter offset, because
both are a fixed value per lane. The test therefore catches a DC alias only
where it spreads the lane means past what the offsets can. A weaker DC alias
is taken for an offset, and K removes it from the output together with the
offsets. The weakest tone caught in every block follows from the rules
above, the offset bound and the worst tone phase. A DC alias (a tone at
fs/LANES) must reach -31.1 dBFS at eight lanes and -31.7 dBFS at sixteen
lanes, whatever the input level (-35.4 and -36.0 dBFS with no offset). An
alternating tone (at fs/(2*LANES)) is caught 12 to 18 dB below the noise,
depending on where the block power lies between two powers of two.

The table below gives the weakest caught tone in dB against the noise power,
for noise at the level given, reset settings and n = 16. Noise in the block
sums and the lane gains are left out. ``make model-test`` checks every entry
0.1 dB on either side with the model's qualifier.

=====  ========  ========  ===========  ===========
Noise  DC alias  DC alias  alternating  alternating
dBFS   8 lanes   16 lanes  8 lanes      16 lanes
=====  ========  ========  ===========  ===========
-30.0  -1.1      -1.7      -12.0        -12.1
-28.0  -3.1      -3.7      -14.0        -14.1
-26.0  -5.1      -5.7      -16.0        -16.1
-24.0  -7.1      -7.7      -12.0        -12.1
-22.0  -9.1      -9.7      -14.0        -14.1
-20.0  -11.1     -11.7     -16.0        -16.1
-18.0  -13.1     -13.7     -11.9        -12.1
-16.0  -15.1     -15.7     -13.9        -14.1
-14.0  -17.1     -17.7     -15.9        -16.1
-12.0  -19.1     -19.7     -11.9        -12.0
-12.2  -18.9     -19.5     -17.7        -17.9
=====  ========  ========  ===========  ===========

The S1 tone (-10 dB) is caught at every level at eight lanes, where it
alternates, and at sixteen lanes, where it is a DC alias, from -21.7 dBFS up
(-26.0 dBFS with no offset). Below that level the offsets can hide it. The
top-level ``s1_coherent`` test runs at -15 dBFS with n = 10 and no offset,
where a DC alias is caught from -14.9 dB.

The verdict (qualified, reasons, b_freeze, d_negative, b_far) is issued
once per block, before the first error of pass 2. b_far is set when the far
estimate is selected, which only the C-model option does, so the engine
reports it as zero.

5.5 Pass 2
----------

Pass 2 forms the errors of lanes 0 to LANES-1 in order.

.. code-block:: text

   e_k = sat(trunc(mean[m] - A_mean, n - KF))
   e_g = norm(pw[m] - P)
   s   = norm(pr[m] - pr[m-1])
   h   = norm(pw[m+1] - pw[m-1])
   e_s = sat(trunc(nP * s - ((nR * h) >>> 1), EF))
   a   = norm(lg[m] - A_lag)
   e_b = sat(trunc(nP * a - nL * e_g, EF))

The pair difference of lane m also holds the gain errors of its neighbors,
(g[m+1] - g[m-1]) times the lag-one product, which on low-band inputs
outweighs the skew term. e_s removes it by cross-multiplication with the
power difference of the neighbors, in the same way as e_b removes the gain
part of the lag product. With two lanes both neighbors are one lane and h is
zero.

When the far estimate is selected, e_b is formed from far[m] instead.

.. code-block:: text

   v   = norm(zr[m] + zr[m-d] - 2 * A_far)
   u   = norm(2 * pw[m] + pw[m+d] + pw[m-d] - 4 * P)
   e_b = sat(trunc(nP * v - ((nZ * u) >>> 1), EF))

zr[m] + zr[m-d] holds the products of lane m with both lanes at distance d,
so the skew of lane m cancels. Its gain part, R(d) times the gains of lane m
(twice) and of lanes m - d and m + d, is removed with the same combination of
lane powers. The remaining sensitivity to B is D_far times 2*B[m] + B[m-d] +
B[m+d]. With four lanes m - 2 and m + 2 are one lane.

The errors are streamed whether or not the block qualified, with ``last``
set on lane LANES-1.

5.6 Guard metric
----------------

The guard metric is the sum over the lanes of abs(e_k) + abs(e_g) + abs(e_s)
+ abs(e_b), held in EW + LB + 2 bits.

6. Adaptation
=============

Each coefficient carries its own step, following the multiple step-size
variable-step LMS of "Novel receiver architectures for mobile
communications" (W. P. Ang), sections 2.5.4 and 3.2.2, with the step moved
by sign changes and runs of the error rather than by products of errors.
Every increment is a single power of two, as in the dichotomous coordinate
descent iterations of the reference on low-complexity equalizer tap
computation (section 5.3.3 "Computation of DFE taps" and its Table 5.3), so
an update is a shift and an add.

6.1 Direction of each update
----------------------------

Every update is computed from the active bank, which filtered the block's
window. The direction of each field is given below.

=====  =====================================  ================================
Field  Direction dir                          Skipped when
=====  =====================================  ================================
K      +sign(e_k)                             e_k = 0
G      -sign(e_g)                             e_g = 0
S      -sign(e_s)                             e_s = 0
B      -sign(e_b), negated when d_negative    e_b = 0 or b_freeze
=====  =====================================  ================================

A skipped field keeps its active value, and its step state is unchanged.

6.2 Step state
--------------

Each coefficient has a step state q (5 bits), its last direction, a flag
that the last direction is known, and a run count (3 bits). The bounds LO
and HI of q depend on the mode. In sign mode they are QMIN and QMAX of the
current gear and q is the exponent of the step. In magnitude mode they are
SHIFT_MIN and SHIFT_MIN + SHIFT_SPAN (limited to 31) of the current gear and
q is a right shift of the error, so a smaller step is a larger q. For a field
that is not skipped, with UP_RUN from the current gear (an UP_RUN of 0 acts
as 1):

.. code-block:: text

   q0      = HI if q > HI, else LO if q < LO, else q
   smaller = last known and dir != last
   larger  = last known and dir == last and run + 1 >= UP_RUN
   sign:       q' = max(q0 - 1, LO) if smaller, min(q0 + 1, HI) if larger, else q0
   magnitude:  q' = min(q0 + 1, HI) if smaller, max(q0 - 1, LO) if larger, else q0
   run'    = run + 1 if last known and neither smaller nor larger, else 0
   last'   = dir, known

The increment uses q'. It is 2^x LSB, with x = q' in sign mode and
x = L(abs(e)) - q' in magnitude mode, limited to 0 to C - 2 in both. Because
q is first brought within the bounds of the mode, a change of MAGNITUDE or of
the gear settings takes effect at the next update of each field. Section 9.1
gives the shift bounds that keep the magnitude-mode loop gain below one.

6.3 New value
-------------

.. code-block:: text

   v = c + dir * 2^x                       (c from the active bank, C + 2 bits)
   if LEAK_SHIFT != 0:  v = v - sign(v) * (abs(v) >> LEAK_SHIFT)
   c' = min(max(v, MIN), MAX)              (clamps in force)

The adaptation engine writes all four fields of each lane into the shadow
bank, skipped fields with their active value. A block that is frozen writes
nothing. Enabling adaptation therefore discards shadow values that software
wrote and did not commit.

6.4 Gears
---------

The engine starts in acquisition. Each qualified block that is not reverted
counts one update. When the count is at least ACQ_UPDATES in acquisition, the
gear changes to tracking at the guard's decision, every q is set to the
tracking gear's QINIT (SHIFT_MIN in magnitude mode) and every last direction
becomes unknown. The next block start takes the tracking gear's BLOCK_LOG2.

At reset, at a revert and when a commit lands, the engine returns to
acquisition, clears the update count, sets every q to the acquisition QINIT
(SHIFT_MIN in magnitude mode) and marks every last direction unknown. Reset
uses the reset value of QINIT in either mode, and a write of MAGNITUDE does
not reload q. When magnitude mode is set after reset without a commit, the
first update of each field therefore brings the reset QINIT within the shift
bounds (section 6.2). On the default build K starts at shift 4, G at 8 and S
and B at 8, instead of 1, 5, 8 and 8, so the first few acquisition blocks of
K and G take steps up to 8 times smaller than from SHIFT_MIN. Software that
wants the start at SHIFT_MIN commits a bank after setting MAGNITUDE.

The reset start is kept on purpose. A reload of q at SHIFT_MIN on a change of
MAGNITUDE was tried, and in the top-level ``outlier`` test in magnitude mode
(default build, seed thistle) the outlying lane's G then passed the others
in the third block, so that the other lanes' mean of G moved 1179 LSB
against the bound of 656 LSB.

6.5 Common-mode hold
--------------------

The errors are formed against the all-lane average, so the all-lane mean of
each field is not observed. Left alone it random-walks in sign mode, and one
outlying lane moves it. The engine therefore holds it. While pass 2 writes
the shadow bank, the engine sums over the lanes the change of each field
(the written value minus the active value, after leakage and clamps). After
the last lane it forms, per field,

.. code-block:: text

   t      = sum + carry
   corr   = (t + LANES/2) >>> LB
   carry' = t - corr * LANES            (-LANES/2 <= carry' < LANES/2)

and a hold pass writes every lane of the shadow bank again, one lane per
cycle, with c - corr clamped to the clamps in force. A frozen block changes
neither the sum nor the carry.

A field is not corrected in a block in which a clamp limited one of its
lanes in pass 2 (the value before the clamp lay outside it). Its hold pass
writes c unchanged and the carry is kept. The correction would otherwise
take back most of the other lanes' moves while the pinned lane cannot move,
and they would follow about LANES times slower than the step rule intends.

The carry belongs to a bank. At a good decision the engine keeps, beside the
last-good copy, the carry that the active bank was formed with (the carry
before the block's own hold), and a revert loads that carry together with
the last-good bank. The carry is cleared at reset and when a commit lands.

After every update the lane sum of each field thus differs from its value at
the last reset or commit by the carry alone, so the all-lane mean stays
within 1/2 LSB of that value in both modes and across any number of reverts.
Only a block in which a clamp limits a lane moves it further, by the
uncorrected changes of the other lanes, which draw the others toward the
pinned lane's target. When one lane starts delta away
from the others and the converter has no mismatch, every lane settles on
the mean of the start, so the other lanes end delta/LANES away from where
they started. On the way a sign-mode loop can overshoot that by a few of its
steps (592 against 512 LSB in ``chg_adapt_tb`` at eight lanes).
Leakage changes are part of the sum, so leakage draws the lanes toward their
mean and leaves the mean itself in place.

The hold pass needs LANES + 3 cycles after the last shadow write of pass 2
(a register on the changes, the correction, one lane per cycle and the write
register), which moves ``done`` from 6 to LANES + 9 cycles after the last
error and adds LANES + 3 to SEQ_LEN. chg_adapt asserts the cycle of
``done``, and the guard asserts that ``done`` comes before its decision.

7. Guard
========

The guard acts once per block, at the end of the sequence, and only on a
qualified block. The bounds are those of the gear in use during the block.

=================================  ==========================================
Condition                          Action
=================================  ==========================================
metric <= GOOD_BOUND               good: last-good bank loaded from the active
                                   bank, armed set, bad run cleared
metric > REVERT_BOUND              bad run incremented (saturating at 15)
otherwise                          bad run cleared
armed and bad run >= REVERT_COUNT  revert (a REVERT_COUNT of 0 acts as 1)
=================================  ==========================================

A revert loads the shadow bank from the last-good bank, overriding the
block's update, clears armed and the bad run, and returns the engine to
acquisition (section 6.4). A qualified block that is not reverted requests a
swap of its update. A revert also requests a swap.

Armed and the bad run are cleared at reset, at a revert and when a commit
lands, so a revert needs a good block since the last of these. The last-good bank resets to the
reset coefficients.

8. Banks and ownership
======================

8.1 Banks
---------

The three banks are flops. The active bank feeds D3 and changes only at a
swap point. The shadow bank is written by software (while software owns it)
or by the adaptation engine and the guard. The last-good bank is written by
the guard and by a commit. Every field of the three banks lies within the
clamps in force at every clock.

8.2 Swaps
---------

A swap is pending from an update, a revert or an accepted commit until the
next swap point. At a swap point with a pending swap the active bank is
loaded from the shadow bank. When the pending swap is a commit, at the same
edge the clamps in force are loaded from the staged clamp registers, and the
active, shadow and last-good banks are all loaded from the shadow bank
saturated to those clamps. One edge later, with COMMIT_DONE, the engine
returns to acquisition (section 6.4) and armed and the bad run are cleared.

8.3 Ownership
-------------

The engine owns the shadow bank while the current block began enabled, while
a sequence of an enabled block runs, and while any swap is pending. Software
writes to the shadow bank, commits and clamp writes made while the engine
owns the shadow bank end with PSLVERR and have no effect. A software write to
the shadow bank is saturated to the clamps in force. Staged clamps take force
only at a commit.

9. Calibration performance
==========================

9.1 Gears and misadjustment
---------------------------

The gears follow the steady-state LMS analysis of "Reconfigurable Structures
for Direct Equalisation in Mobile Receivers" (F. Riera Palou, 2002),
section 4.4 "Steady state LMS-MSE analysis for the LE". There the excess mean
square error is Tr[R K], where K is the covariance of the coefficient error,
made of a gradient-noise part that grows with the step and a lag part that
grows as the step shrinks against a drifting optimum. For this engine R is
diagonal to first order: the interleaving spur is the sum over the fields of
w_f V_f, where V_f is the variance of field f about its least-squares value
in LSB^2 and w_f the spur power that one LSB^2 of that field adds.

Each field sees, per block, an error whose sign is wrong with a probability
set by the error noise. With the error noise expressed in coefficient LSB as
sigma_c and a sign step of delta = 2^q LSB, the stationary variance is

.. code-block:: text

   V = sqrt(pi/8) * delta * sigma_c + 1/12
   tau = sigma_c / (sqrt(2/pi) * delta)      (time constant in blocks)

The 1/12 is the bank's own quantization. The lag part is below the gradient
part for any drift slower than one LSB per tau blocks, so the tracking gear
uses the smallest step that keeps tau within a few hundred blocks. The
acquisition gear starts from large steps and lets the step rule of
section 6.2 bring q down, and the spectral-null warning of the same thesis
(section 2.3, where a null in the input spectrum stretches convergence) is
the reason for the B freeze on a small D.

In magnitude mode the increment is 2^(L(abs(e)) - r) for a shift r. With
alpha the error per LSB of the field, the correction a block needs is
e/alpha, so the loop gain of one update lies between alpha * 2^(-r-1) and
alpha * 2^-r, and its mean over a mantissa spread evenly in log is
g = alpha * 2^-r / (2 ln 2). The bounds on alpha follow from the error
formulas of section 5.5, with c = P/2^L(P) below 2 and rho2 the input's
correlation at two full-rate samples:

=====  =================================  ===========  =========
Field  alpha                              Bound        SHIFT_MIN
=====  =================================  ===========  =========
K      1 (e_k is in K LSB)                1            1
G      16 c                               below 32     5
S      16 c^2 (1 - rho2), twice that for  below 256    8
       lanes of alternating sign
B      taken equal to the S bound         below 256    8
=====  =================================  ===========  =========

With r at least SHIFT_MIN the gain of every update is below one on every
input, and the acquisition gear starts there and lets the step rule raise r
by up to SHIFT_SPAN. The B bound is an estimate from the size of the
normalized terms and has not been derived exactly. The gain does not depend
on the build, because e and the coefficient LSB scale alike with C (and
with W for K), so the shift bounds are the same on every build.

For the tracking gear the gradient-noise part of the same analysis, applied
to a proportional update of gain g, gives

.. code-block:: text

   V = g * sigma_c^2 / (2 - g) + 1/12        tau = 1/g     (blocks)

as long as abs(e) is mostly above 2^r. Below that the increment is one LSB
and the update is the sign update with delta = 1. The prediction takes the
larger of the two. The tracking shift is the smallest that keeps V near the
sign-mode figure with tau within a few hundred blocks.

The predicted and measured figures below were taken on the C model
(``make misadjust``) with noise over 0.02 to 0.08 of the full rate, 127
tracking blocks of 2^16 words, started from the least-squares bank with every
step held at the floor of the tracking gear. V predicted is the variance
reached at the middle of the measurement window.

=====  ============  =========  =====  ===========  ===========  ===========
Field  sigma_c, LSB  Mode       Step   tau, blocks  V predicted  V measured
=====  ============  =========  =====  ===========  ===========  ===========
K      2.9           sign       q 0    4            1.9          4.1
K                    magnitude  r 2    4            1.9          2.8
G      1298          sign       q 2    407          1217         1486
G                    magnitude  r 13   514          507          715
S      521           sign       q 3    82           2358         5232
S                    magnitude  r 9    85           1425         2542
B      35397         sign       q 0    44362        95           153
B                    magnitude  r 16   44362        95           153
=====  ============  =========  =====  ===========  ===========  ===========

The predicted excess spur is -81.2 dBc in sign mode and -83.8 dBc in
magnitude mode, and the measured one -83.6 dBc and -86.1 dBc. All are more
than 20 dB below the spur left by the least-squares bank at the output
(-57.5 dBc, set by the 12-bit quantization), so the misadjustment costs less
than 0.1 dB there. The common-mode hold of section 6.5 was in place for
both runs and changes none of the sign-mode figures.

The same analysis sets the reset gears of every build. The block length does
not change the trade-off between V and tau. The error noise per block falls
as 2^(-n/2), so for a given V the step grows as 2^(n/2) and the time
constant in words stays the same: V times tau times 2^n is 0.78 sigma_1^2,
where sigma_1 is the error noise of a single word. Both gears therefore keep
their block lengths (2^14 and 2^16 words) in every build.

The mismatch and the error noise of every field, counted in field LSB, scale
with 2^C, because one LSB of K is 2^-(C+3) of full scale and one LSB of a tap
is 2^-(C+1). Every step bound is therefore that of the default build plus
C - 18. K used to keep the default bounds in every build, so its steps were
four times too small for the offsets of the 14-bit builds and 16 times too
large at 8 bits.

The floor of the acquisition gear is the smallest q whose tau fits in the
ACQ_UPDATES blocks of acquisition. With the error noise doubled at
n = 14, G needs QMIN = 6 (tau is 101 blocks at 5 and 51 at 6). K and S
already meet the rule with their floors of 2 and 6. B, whose error noise is
far larger, meets it at no step and keeps its floor of 0.

The step rule of section 6.2 holds q up only while the error keeps its sign,
so q reaches the floor of its gear once the error left is comparable with
sigma_c. The tracking gear used to hold q at the floor of the table above,
where tau is several hundred blocks, so the error that acquisition left was
not removed in time (G stayed about 460 LSB from the optimum in the default
build after 2^21 and 2^23 words alike, -62 dBc). The tracking gear now
starts at the acquisition floor (QINIT = QMAX = acquisition QMIN) and the
step rule brings q down to the floor.

e_s sees the skew of lane m through pr[m] - pr[m-1], which is the second
difference of S across the lanes. A skew pattern of spatial frequency
k/LANES reaches e_s with the weight 2 - 2cos(2*pi*k/LANES): 4 for the
alternating pattern, 0.59 for the smoothest one at eight lanes and 0.15 at
16. The one-step limit cycle of the alternating pattern then hides a smooth
error of about 26 steps at 16 lanes, so the 16-lane builds take 2 from QMIN
of S (the weight ratio of 3.85 to eight lanes, rounded to a power of two).
The resulting reset values are listed in the interface specification,
section 5.9.

9.2 Algorithm gate
------------------

The C model, which the RTL matches bit for bit, was run in closed loop on the
converter model (``make gate``): mismatch drawn within gain +-1%, offset
+-0.5% of full scale, skew +-0.3% of the sample period and bandwidth +-3%,
2^21 words from reset with the reset gears. The spur is measured on the
corrected output over its last 2^16 words, against the same datapath run
with the least-squares bank, and the excess is their difference in dB. The
coefficient errors are rms over the lanes, in LSB, after removing each
field's lane mean, which the engine does not observe. Settled is the word
after which the spur stays within 1 dB of its steady level. Every build was
run on noise over 0.02 to 0.08 and over 0 to 0.05 of the full rate at
-16 dBFS rms and on a tone at 3297/65536 of the full rate at -1 dBFS, with
the results below.

=========  ===============  ====  ====  ====  ====  ==========================  ======  =======
Build      Case             K     G     S     B     Spur before/after/optimum   Excess  Settled
=========  ===============  ====  ====  ====  ====  ==========================  ======  =======
default    noise 0.02-0.08  18    384   686   710   -25.2 / -56.6 / -57.5       +0.82   0.79M
           noise 0-0.05     10    114   556   490   -25.2 / -56.0 / -56.4       +0.40   0.30M
           tone             8     10    14    0     -38.8 / -103.0 / -89.8      -13.21  1.34M
b2w8c14    noise 0.02-0.08  85    73    33    26    -27.7 / -33.0 / -30.5       -2.48   0.16M
           noise 0-0.05     85    75    32    28    -27.7 / -31.1 / -30.5       -0.52   0.16M
           tone             84    74    32    0     -42.4 / -52.5 / -49.9       -2.56   0.19M
b4w14c20   noise 0.02-0.08  8     9     30    1424  -26.7 / -71.3 / -71.4       +0.16   0.87M
           noise 0-0.05     2     17    25    2910  -26.8 / -72.3 / -72.3       +0.09   1.09M
           tone             4     12    18    0     -40.1 / -106.9 / -110.2     +3.34   1.34M
b16w14c20  noise 0.02-0.08  1825  1524  1444  3947  -28.9 / -56.7 / -67.6       +10.87  0.63M
           noise 0-0.05     49    1864  1322  4051  -28.0 / -61.6 / -67.5       +5.90   1.21M
           tone             9     9     70    0     -40.5 / -93.6 / -109.3      +15.64  1.34M
b16w8c14   noise 0.02-0.08  136   183   295   61    -27.8 / -30.3 / -31.5       +1.17   0.16M
           noise 0-0.05     175   153   578   63    -27.1 / -30.3 / -31.3       +0.90   0.16M
           tone             99    64    69    0     -40.4 / -58.2 / -57.0       -1.26   0.17M
b2w14c20   noise 0.02-0.08  3     16    17    1737  -27.8 / -75.6 / -76.1       +0.55   1.09M
           noise 0-0.05     2     4     10    1743  -27.8 / -76.8 / -76.9       +0.12   1.15M
           tone             13    16    13    0     -42.3 / -114.8 / -103.9     -10.88  1.34M
=========  ===============  ====  ====  ====  ====  ==========================  ======  =======

B is frozen on tones, at two lanes on noise and at four and 16 lanes on
noise from 0 to 0.05 (D below its threshold), as section 5.3 intends. The default build
meets the targets in all three cases. The other builds are held to the same
figures as goals, and their misses are listed in section 10. On the 8-bit
builds the least-squares bank itself reaches only -30.5 to -31.5 dBc on
noise, because the quantization noise of the 8-bit output fills the image
bands, so no bank can lower the spur by 20 dB there.

The input level of the default build was swept on noise over 0.02 to 0.08
from -30 dBFS rms to -12.2 dBFS rms, the highest level at which no sample of
the record reaches full scale (overrange starts at -12.1 dBFS), and on the
tone from -30 to -1 dBFS. The points from -14.8 to -12.2 dBFS step the
leading-one factor c = P/2^L(P) from 1.04 to 1.93. The point at -11 dBFS has
overrange and is reported without a target. The last two rows are runs of
2^23 words, which show the steady state.

=================  =====  ====  =========  ==========================  ======  =======
Input              dBFS   c     Overrange  Spur before/after/optimum   Excess  Settled
=================  =====  ====  =========  ==========================  ======  =======
noise              -30.0  1.17  0          -11.2 / -42.3 / -42.5       +0.22   0.31M
noise              -24.0  1.26  0          -17.2 / -48.7 / -49.1       +0.46   0.30M
noise              -20.0  1.26  0          -21.2 / -53.1 / -53.4       +0.24   0.79M
noise              -16.0  1.59  0          -25.2 / -56.6 / -57.5       +0.82   0.79M
noise              -14.8  1.04  0          -26.3 / -57.7 / -58.6       +0.95   1.02M
noise              -13.9  1.28  0          -27.2 / -58.5 / -59.6       +1.06   1.02M
noise              -13.1  1.53  0          -28.0 / -59.2 / -60.3       +1.10   1.09M
noise              -12.5  1.78  0          -28.6 / -59.7 / -61.0       +1.29   1.09M
noise              -12.2  1.93  0          -29.0 / -59.9 / -61.3       +1.38   1.15M
noise              -11.0  1.25  10         -30.1 / -60.6 / -62.5       +1.87   1.15M
tone               -30.0  1.01  0          -11.2 / -46.8 / -48.0       +1.18   0.30M
tone               -20.0  1.26  0          -21.2 / -66.2 / -62.4       -3.77   0.31M
tone               -10.0  1.58  0          -31.0 / -103.0 / -80.4      -22.64  0.60M
tone               -1.0   1.57  0          -38.8 / -103.0 / -89.8      -13.21  1.34M
noise, 2^23 words  -30.0  1.13  0          -11.2 / -42.2 / -42.5       +0.28   0.30M
noise, 2^23 words  -12.2  1.93  0          -28.9 / -60.9 / -61.3       +0.38   1.46M
=================  =====  ====  =========  ==========================  ======  =======

The coefficient spur of the engine does not depend on the input level,
because the normalized errors are relative to P and only their signs are
used, while the optimum at the output is set by the 12-bit quantization and
falls by 1 dB per dB of level. With the former tracking gear the engine left
-63 dBc of coefficient spur at every level, mostly in G, which lay 1.3 dB
above the optimum at -14.8 dBFS and 2.2 dB above at -12.5 dBFS. Bias from
the unconverged B was ruled out by starting B at its least-squares value,
which still left G 400 LSB off (470 LSB without). Rounding of the normalized errors, coefficient resolution
and saturation were ruled out because the coefficient spur was the same at
every level and no sample reaches full scale below -12.1 dBFS. The gears of
section 9.1 bring the coefficient spur to -66 to -67 dBc at 2^21 words and
-72 dBc at 2^23 words. At the top of the range the excess after 2^21 words
stays close to the target, because the lane-power comparison behind G has an
error noise of about 1300 LSB per block of 2^16 words, which averages down to
no less than about 230 LSB rms (-68 dBc) over 2^21 words.

No block of the sweep was frozen as coherent. The raw lane means carry the
converter's own offsets, which in the drawn mismatch (seed kestrel) lie 0.92%
of full scale apart, below the spread limit of 1.56% (section 5.4) at every
level.

At -30 dBFS the coefficients are also coarser: K is 111 LSB (0.11 output
LSB) from the optimum and G 1240 LSB after 2^21 words, against 18 and 384
LSB at -16 dBFS. The statistics are taken from the rounded output, and the
input is an integer, so the output of a lane is a staircase in K with steps
of one LSB, smoothed only by the spread of G*x, S*(x_n - x_p) and
B*(x_n + x_p), which is a fraction of an LSB at a signal of 46 LSB rms. On
the record of the long run, raising K of lane 0 by 64 LSB (1/16 output LSB)
moved that lane's output mean by 0.98 LSB, and raising G by 512 LSB moved its
power by 1.3% instead of 0.2%. The engine balances the lane means on that
staircase, which can leave K up to half an output LSB from the least-squares
value. The long run at -30 dBFS ends 0.28 dB above the optimum.
Taking the statistics from the exact sum with a few fraction bits kept, in
place of the rounded output, would remove the staircase.

9.3 Targets on the RTL
----------------------

Eleven cases were replayed through the RTL from reset (``make targets``),
3 x 2^20 words each (2^23 for the bandwidth case), with the C model checking
every word. The spur after adaptation is measured on the last 2^16 words,
and settling on consecutive windows of 2^16 words against the median of
those past 2^21 words (the last quarter for the bandwidth case). The figures
are given below with the customer's targets, which apply to the default
build. The two other builds are held to them as goals.

=========  ====================  ==========================  ============================  ===========
Build      Case                  Spur before/after/optimum   Figures                       Targets
=========  ====================  ==========================  ============================  ===========
default    noise 0.02-0.08       -25.1 / -56.9 / -57.4       +0.48 dB, 31.8 dB reduction,  met
                                                             settled in 0.88M
default    noise 0-0.05          -25.2 / -56.3 / -56.4       +0.12 dB, settled in 0.38M    met
default    tone at -1 dBFS       -38.8 / -103.1 / -89.8      -13.33 dB, settled in 1.94M   met
default    noise at -30 dBFS     -11.2 / -11.2 / -42.5       +31.30 dB, every block        missed
                                                             frozen as coherent
default    noise at -12.2 dBFS   -28.9 / -60.0 / -61.3       +1.33 dB, 31.0 dB reduction,  met
                                                             settled in 1.25M
default    tone at -10 dBFS      -31.0 / -107.8 / -80.4      -27.45 dB, settled in 2.25M   settling
                                                                                           missed
default    bandwidth alone,      -54.2 / -59.0 / -61.8       +2.82 dB, settled in 2.56M    both missed
           noise 0-0.45
b16w14c20  noise 0.02-0.08       -28.9 / -56.8 / -67.6       +10.75 dB, 27.9 dB            residual
                                                             reduction, settled in 1.19M   missed
b16w14c20  tone at -1 dBFS       -40.5 / -102.6 / -109.3     +6.64 dB, settled in 2.44M    both missed
b2w8c14    noise 0.02-0.08       -27.6 / -32.9 / -30.5       -2.35 dB, 5.2 dB reduction,   reduction
                                                             settled in 1.38M              missed
b2w8c14    tone at -1 dBFS       -42.4 / -53.0 / -49.9       -3.07 dB, settled in 2.31M    settling
                                                                                           missed
=========  ====================  ==========================  ============================  ===========

The first figure is the residual spur against the optimum (target 1.5 dB).
The RTL and the C model agree word for word, but the replay enables the
engine at another cycle, so its blocks fall on other stretches of the record
than in the gate. On the tone at -10 dBFS the spur keeps falling far below
the optimum, so it comes within 1 dB of its own steady state only after
2.25M samples per lane. At -30 dBFS every block is frozen as coherent with
the reset MEAN_SHIFT (section 9.2). Section 10 lists the misses.

9.4 Second B estimate (C-model option)
--------------------------------------

The second B estimate of section 5.3.1 is evaluated on the C model only. The
engine does not use it, because its review found a skew term of the
neighbouring lanes left in the far error, a lane pattern invisible to every
lag on bands symmetric about fs/4, and held sums that outlive a change of
input (rows B7 to B9 of the review table). The figures below were taken
before that review and are kept as the record of the evaluation.

The C model, with the second B estimate of section 5.3.1 switched on
(``gate.py --far``), was run in closed loop on the converter model. The
mismatch is drawn
within gain +-1%, offset +-0.5% of full scale, skew +-0.3% of the sample
period and bandwidth +-3% (seed kestrel), the input is noise at -16 dBFS rms
or a tone at -1 dBFS, and each run is 2^21 words from reset. The gears are
the reset gears except the B step bounds, which are Q_MIN 4, Q_MAX 10 and
Q_INIT 8 in acquisition and 3 in tracking (plus C - 18 in the other builds).
With the reset bounds B moves by at most 8 LSB per block and cannot cross its
range. The spur is measured on the corrected output over its last 2^16 words
against the same datapath run with the least-squares bank. The bandwidth
cases (bw) draw the same bandwidth mismatch with every other mismatch zero,
run 3 x 2^20 words, and take the steady state as the median of the last
quarter.

The columns are defined as follows. B err is the rms distance of B from its
least-squares value over the lanes, in LSB, after removing the lane mean,
which the engine does not observe. B cost is the rise of the output spur,
in dB, when K, G and S are fitted around the engine's final B instead of the
least-squares B. B far/frozen counts the qualified blocks in which the far
estimate was selected and in which B was frozen. Settled is the number of
words after which the spur stays within 1 dB of its steady state.

================  =====  ======  ======  ============  ========================  =======  ======
Case              Lanes  B err   B cost  B far/frozen  Spur after / optimum      Settled  Result
================  =====  ======  ======  ============  ========================  =======  ======
flat 0-0.373      2      1973    8.20    0/0           -70.6 / -71.7             1.01M    met
flat 0-0.115      2      44      0.00    0/0           -73.2 / -73.4             1.01M    met
flat 0-0.05       2      1743    0.12    0/79          -76.8 / -76.9             0.94M    met
flat 0.02-0.08    2      1737    0.53    0/79          -75.6 / -76.1             1.09M    met
flat 0.15-0.35    2      1527    0.00    0/45          -105.8 / -106.4           1.77M    met
flat 0.40-0.48    2      64      0.00    0/0           -62.2 / -62.2             0.49M    met
tone 0.0503       2      0       0.00    0/79          -114.8 / -103.9           1.40M    met
tone 0.4305       2      0       0.00    0/79          -106.3 / -106.1           1.40M    met
bw 0-0.28         2      1076    2.09    0/0           -64.8 / -69.7             1.09M    missed
flat 0-0.373      8      618     0.98    52/27         -55.9 / -59.1             0.99M    missed
flat 0-0.115      8      883     0.08    52/27         -55.4 / -56.0             0.35M    met
flat 0-0.05       8      219     0.00    22/0          -56.5 / -56.4             0.30M    met
flat 0.02-0.08    8      827     0.02    12/0          -56.1 / -57.5             0.79M    met
flat 0.15-0.35    8      722     0.45    37/17         -49.7 / -55.5             0.66M    missed
flat 0.40-0.48    8      1452    0.07    52/33         -50.0 / -50.4             0.31M    met
tone 0.0503       8      0       0.00    25/79         -102.0 / -89.8            1.27M    met
tone 0.4305       8      0       0.00    8/79          -99.9 / -93.7             1.34M    met
bw 0-0.28         8      817     1.22    62/0          -55.3 / -58.5             0.98M    missed
bw 0-0.373        8      483     1.20    62/33         -57.0 / -59.7             0.60M    missed
================  =====  ======  ======  ============  ========================  =======  ======

The result is met when the spur is within 1.5 dB of the optimum and, on
noise, B is not frozen in more than two thirds of the blocks where the
input's own B sensitivity D1 = R(0)*(R(0) + R(2)) - 2*R(1)^2 reaches the
freeze threshold. B is no longer frozen on flat noise from 0 to 0.373 or 0 to
0.115 of the full rate, and it is frozen on every tone. Every bandwidth case
settles within 2^21 words. The spur target is missed on the cases marked
missed (section 10). The engine's B differs from the least-squares B even
where the spur is met (2 lanes, flat 0 to 0.373): the blind statistics and
the least-squares fit weight the images inside the signal band differently,
and the spur counts only those outside it.

The gate also checks the freeze rule analytically. Over every flat band of
width up to 0.45 of the full rate on which D and D_far of lags 2 and 3 are
all below the threshold, the largest D1 is 0.0059 at 4 lanes, 0.0091 at 8
lanes and 0.0069 at 16 lanes, below the threshold of 1/64. B therefore
freezes in every block only where the least-squares fit cannot place it
either.


10. Known limitations
=====================

The limitations below were found by the gate and by review. They are also
listed in the README.

* The engine drives B from D alone, so B is frozen whenever D is small. For
  flat noise from 0 to 0.373 of the full rate at eight lanes
  D/((LANES-1)P^2) is 0.0049, B stays at its reset value and the residual
  spur is about 3 dB above the 3-tap optimum. The far statistic of section
  4.1 is accumulated and readable, but the second B estimate built on it
  (section 9.4) is a C-model option only, because its review found the
  faults B7 to B9 of the review table and it did not meet the target on
  these inputs either.
* On the tone at -10 dBFS the spur falls 27 dB below the optimum and keeps
  falling, so on the RTL it comes within 1 dB of its own steady state only
  after 2.25M samples per lane (``make targets``, case f), past 2^21.
* Within one block the coherent test cannot tell a DC alias from a
  converter offset. With offsets at the +-0.5% bound a tone at fs/LANES is
  caught only from -31.1 dBFS at eight lanes and -31.7 dBFS at sixteen lanes
  (section 5.4), and a weaker one is taken for an offset and removed from the
  output by K. The tone of review finding S1 (a tenth of the noise power) is
  therefore caught at sixteen lanes only from -21.7 dBFS up. A converter with
  larger offsets than specified needs a lower MEAN_SHIFT, or every block is
  frozen as coherent.
* At -30 dBFS rms the rounded output is a staircase in K and G (section 9.2).
  The RTL run of ``make targets`` (case d) ends 1.38 dB above the optimum
  after 3 x 2^20 words, close to the 1.5 dB target, while the C model ends
  0.22 dB above it after 2^21 words and 0.28 dB after 2^23 words
  (``make gate``, level-30 and long-level-30).
* The long ``r2_gain`` run (seed elder2, -1% on one lane) passed before the
  per-build gears and the common-mode hold were combined and fails now. B of
  one lane drifts by 0.087% along the direction that the low-band input
  hardly observes, and its G sits 0.17% from the other lanes against the
  0.1% check, while the interleaving error falls to -82 dBc. The cause has
  not been found.
* With the reset B step bounds (at most 8 LSB per block) B does not reach
  its least-squares value on bandwidth mismatch alone: the top-level
  ``bandwidth`` tests fail, and G takes up part of the bandwidth error. On
  the RTL the bandwidth-dominated case of ``make targets`` (case k, noise
  from 0 to 0.45 of the full rate) ends 2.82 dB above the optimum and comes
  within 1 dB of its steady spur only after 2.56M samples per lane.
* The 16-lane 14-bit build misses the 1.5 dB goal: +10.87 dB on noise over
  0.02 to 0.08, +5.90 dB on noise over 0 to 0.05 and +15.64 dB on the tone
  (``make gate``, band-16, low-16 and tone-16; +10.75 and +6.64 dB on the
  RTL, ``make targets``, cases g and h). Its coefficients reach about the
  same relative accuracy as the default build's, but the 14-bit optimum lies
  10 dB lower. On 0.02 to 0.08 the band holds fs/16, so each lane's block
  mean carries the input near fs/16 (several output LSB per block of 2^14
  words), and the sign updates spread that noise into K of every lane
  (1825 LSB rms left). On 0 to 0.05 B is frozen and 4051 LSB from its
  optimum. On the tone the smoothest skew pattern stays 70 LSB off, because
  it reaches e_s with a weight of 0.15 only (section 9.1). The tone also
  settles after 2.44M samples on the RTL.
* b4w14c20 misses the 1.5 dB goal on the tone by 3.34 dB (``make gate``,
  tone-b4w14c20), which it met before the last changes of the common-mode
  hold and of MEAN_SHIFT. The cause has not been looked into.
* On the 8-bit builds the spur on noise over 0.02 to 0.08 falls by 2.4 to
  5.4 dB only, against the 20 dB goal (``make gate``, band-b2w8c14 and
  band-b16w8c14, and ``make targets``, case i), because the 8-bit
  quantization noise in the image bands sets the optimum at -30.5 to
  -31.5 dBc. The residual is within 1.4 dB of the optimum. The b2w8c14 tone
  settles after 2.31M samples on the RTL (``make targets``, case j), because
  single windows alternate between -52.5 and -54.3 dBc with the 8-bit
  quantization spurs of the tone close to the optimum.
* Magnitude mode misses the targets with the reset gears, and the figures of
  sections 9.2 and 9.3 are measured in sign mode. The shift bound of S keeps
  the loop gain below one for the worst input (noise near a quarter of the
  full rate), so on tones and low-band noise S acquires with a gain of a few
  thousandths to a few hundredths per block. With
  ``make gate GATE_OPTIONS=--magnitude`` the tone at eight lanes ends at -63.4
  dBc, 26.4 dB above the optimum with S 566 LSB rms off, the tone at two
  lanes 14.9 dB above and noise over 0.02 to 0.08 at eight lanes 1.8 dB
  above. In the design review's gate run a SHIFT_MIN of 4 for S brought the
  tone to -118.5 dBc. With that bound S of an outlying lane overshoots,
  however, and in the top-level ``outlier`` test in magnitude mode (default
  build, seed thistle) the other lanes' mean of S moved 364.6 LSB against
  the bound of 132.1 LSB. The bound of B is an estimate.
* With one lane started delta away from the others, the other lanes' mean
  must move by at most delta/LANES + 1 LSB at every block. The top-level
  ``outlier`` tests, run with 2^11-word blocks, break this rule on four
  builds and modes, with the all-lane means held within 1/2 LSB:

  * Default build, sign mode (seed teasel). The other lanes' mean of K moved
    772.6 LSB against 513 in block 9. From QINIT 8 the K step doubles every
    UP_RUN = 2 blocks while the error keeps its sign, and the steps of the
    first eight blocks add up to 7680 LSB against the 3584 LSB that the
    outlying lane has to move, so it passes the others.
  * Default build, magnitude mode (seed thistle). The mean of K moved 537.4
    LSB against 513 in block 11, and the outlying lane ends 54 LSB
    past the others. The magnitude-mode K step is at most half the error,
    and the cause of the excess has not been found.
  * b16w14c20, sign mode (seed tarragon). The mean of S moved 320 LSB
    against 263.1 in block 55, and K of the outlying lane closed only 7.5%
    of its distance in 60 blocks.
  * b2w14c20, sign mode (seed tansy). The other lane's S moved 2560 LSB
    against 2098 in block 9, and the difference of S went from -4194 to
    +9118 LSB and stayed there. At two lanes e_s of one lane is exactly the
    negative of the other, so the hold never acts on S.

  The same two tests run with the outlying lane's B offset removed gave the
  same S figures (316.8 LSB and a difference of +9118 LSB), so B is not
  their cause. The causes of the S figures and of the slow K at sixteen
  lanes have not been found.
