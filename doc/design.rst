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
D7     stream output register (sample, overrange and saturation flags
       are zero when the word is invalid)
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

The multiply and the accumulate are separate pipeline stages. Once the last
product of a window has been accumulated, on the next clock every
accumulator is copied to the snapshot and cleared, and ``snap_valid`` pulses.
The snapshot also records the block's enable and n as sampled at its block
start, and the lag d of far[m]. It stays unchanged until the next window ends. Let T be the cycle in
which the last window word is on the stream output. The word after it is
there in T+1, the products of the last word are registered at the end of
T+1 and accumulated at the end of T+2, and the snapshot is loaded at the end
of T+3. ``snap_valid`` is high in cycle T+4, the first cycle in which the new
snapshot is visible.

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
write that acts by the end of cycle T+4 applies to the block.
The sequence has a fixed length for each build. With ``snap_valid`` high in
cycle T+4, the guard's decision is issued in cycle T+4+SEQ_LEN, where
SEQ_LEN = 2*LANES + 32. ``seq_busy`` is high from cycle T+5 to cycle
T+4+SEQ_LEN inclusive. The decision takes effect at the end of its cycle: the
last-good copy, the revert, the swap request, the gear change and the
interrupt causes are all visible in the next cycle. Units that finish early
wait for the fixed decision cycle. The next block start is issued at D0 no
earlier than cycle T+122, so the sequence ends at least 50 cycles before it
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
normalization to keep nX within the error range. When P <= 0 the block is frozen for low power, and nP, nL, nR, nX,
D, b_freeze, d_negative and the errors e_g, e_s and e_b of pass 2 are all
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

The C model forms the second estimate under a model option, which ``make
gate`` sets. The RTL accumulates far[m] and shows it in the statistics
window, but its error former still drives B from D alone (section 10).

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
            r = max(raw[m]) - min(raw[m]) is nonzero and
            2*L(r) >= n + L(P_raw) - MEAN_SHIFT
==========  ====================================================================

In the coherent test raw[m] = mean[m] + ((K[m] << n) >>> KF) is the lane's
mean sum with its offset correction added back, K taken from the active bank.
When P_raw is zero the block is frozen for low power and the coherent test
is false. The degenerate test catches DC and single tones at multiples of
fs/(2*LANES). The coherent test catches such tones mixed with other signals:
each lane then sees a DC (even multiples) or an alternating sequence (odd
multiples) on top of its noise, which the lag test cannot separate. The
leading-one comparison places the coherent threshold within a factor of four.

The verdict (qualified, reasons, b_freeze, d_negative, b_far) is issued
once per block, before the first error of pass 2. b_far is set when the far
estimate is selected.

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

Each coefficient has a step exponent q (5 bits), its last direction, a flag
that the last direction is known, and a run count (3 bits). For a field that
is not skipped, with QMIN, QMAX and UP_RUN from the current gear (an UP_RUN
of 0 acts as 1):

.. code-block:: text

   if last unknown:            q' = q;                  run' = 0
   else if dir != last:        q' = max(q - 1, QMIN);   run' = 0
   else if run + 1 >= UP_RUN:  q' = min(q + 1, QMAX);   run' = 0
   else:                       q' = q;                  run' = run + 1
   last' = dir, known

The increment uses q'. It is 2^x LSB. In sign mode x = q', and in magnitude
mode x = q' + L(abs(e)) - E_REF, where E_REF is 1 for K and 5 for G, S and B.
In both modes x is limited to 0 to C - 2.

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
tracking gear's QINIT and every last direction becomes unknown. The next
block start takes the tracking gear's BLOCK_LOG2.

At reset, at a revert and when a commit lands, the engine returns to
acquisition, clears the update count, sets every q to the acquisition QINIT
and marks every last direction unknown. Reset uses the reset value of QINIT.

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
the reason for the B freeze on a small D. The predicted and measured figures
below were taken on the C model (``make misadjust``) with
noise over 0.02 to 0.08 of the full rate, 127 tracking blocks of 2^16 words,
started from the least-squares bank.

=====  ============  =====  ===========  ===========  ===========
Field  sigma_c, LSB  q      tau, blocks  V predicted  V measured
=====  ============  =====  ===========  ===========  ===========
K      2.9           0      4            1.9          4.1
G      1298          2      407          1217         1486
S      521           3      82           2358         5232
B      35397         0      44363        95           153
=====  ============  =====  ===========  ===========  ===========

The predicted excess spur is -81.2 dBc and the measured one -83.6 dBc. Both
are more than 20 dB below the spur left by the least-squares bank at the
output (-57.5 dBc, set by the 12-bit quantization), so the misadjustment
costs less than 0.1 dB there.

9.2 Algorithm gate
------------------

The C model, with the second B estimate of section 5.3.1 switched on, was run
in closed loop on the converter model (``make gate``). The mismatch is drawn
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

The leading-one factor c = P/2^L(P) was swept from 1.04 to 1.93 on the
default build (noise 0.02 to 0.08): the loop converges at every level, and
the residual spur is 0.8 to 1.3 dB above the optimum. The 16-lane builds use
the default gears shifted by C - 18 and miss the optimum by 3 to 37 dB on
every case, as before the second B estimate. The targets apply to the
default build only.

9.3 Targets on the RTL
----------------------

The same three default-build cases were replayed through the RTL from reset
(``make targets``), 3 x 2^20 words each, with the C model checking every
word. The figures are given below with the customer's targets.

=================  ========================  ==========================  =======
Case               Residual vs optimum       Other figure                Targets
=================  ========================  ==========================  =======
noise 0.02-0.08    1.05 dB above             31.2 dB reduction,          met
                                             settled in 0.44M samples
noise 0-0.05       0.07 dB below             settled in 0.38M samples    met
tone               12.3 dB below             settled in 1.44M samples    met
=================  ========================  ==========================  =======

These runs use D alone and the reset gears, as the RTL implements them. The
C model run the same way gave the same figures to within 0.1 dB.

A fourth case is specified for ``make targets``: the bandwidth case of
section 9.2 (bandwidth mismatch alone, noise from 0 to 0.28 of the full rate
at -16 dBFS rms, 3 x 2^20 words from reset). Its output spur must stay within
1 dB of its steady state, the median over the last quarter of the blocks,
from 2^21 words on, and it is compared with the 1.5 dB target.

10. Known limitations
=====================

The limitations below were found by the gate and by review. They are also
listed in the README.

* The second B estimate (section 5.3.1) is in the C model only. The RTL
  accumulates far[m] and shows it in the statistics window, but its error
  former drives B from D alone, so on the RTL B is still frozen where D is
  small (flat noise from 0 to 0.373 or 0 to 0.115 of the full rate at eight
  lanes), and the sequence length is unchanged.
* The reset B step bounds (Q_MIN 0, Q_MAX 3, Q_INIT 0 in acquisition, 0 in
  tracking) move B by at most 8 LSB per block. ``make gate`` uses 4, 10 and
  8 in acquisition and 3 in tracking (section 9.2), which the reset values
  do not follow yet. With these bounds the flat 0.02 to 0.08 case at eight
  lanes rises from 1.1 to 1.4 dB above the optimum.
* On flat noise from 0 to 0.373 and from 0.15 to 0.35 of the full rate at
  eight lanes the residual spur is 3.2 and 5.7 dB above the optimum, and on
  bandwidth mismatch alone 2.7 to 4.8 dB (``make gate``, target 1.5 dB). The
  errors of S, G and K are as noisy as that of B on these inputs. On flat
  noise from 0 to 0.373, with the least-squares bank and one field taken from
  the engine, the spur is -58.0 dBc for S, -60.8 dBc for G, -60.9 dBc for B
  and -62.5 dBc for K, against -65.5 dBc for the least-squares bank. On
  bandwidth mismatch alone at eight lanes it is -56.2 dBc for G, -58.6 dBc
  for B and -59.0 dBc for S, against -74.6 dBc. The signal-to-noise ratio of
  the far error per block of 2^14 words is estimated at about 0.3 on flat
  noise from 0 to 0.373, so B comes only to about 600 LSB of its
  least-squares value within 2^21 words.
* Where D1 is small but D_far is not (flat noise from 0.40 to 0.48 of the
  full rate) B is driven in a direction that hardly changes the spur and can
  wander far from the least-squares value (30,554 LSB rms at 16 lanes).
* On noise above about -14 dBFS rms the residual spur of the default build
  is 1.7 to 2.2 dB above the optimum, beyond the 1.5 dB target.
* The default gears are tuned for the default build only. The 16-lane builds
  converge but stay well above the optimum.
