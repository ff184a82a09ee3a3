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
cross_minus     sum over m = 0..LANES-2 of y[m+1]*y'[m]    2W + 24 + LB   signed
cross_plus      sum over m = 0..LANES-2 of y[m]*y'[m+1]    2W + 24 + LB   signed
==============  =========================================  =============  ======

The window's first word is even (index 0). cross_minus and cross_plus are
products at full-rate lags LANES-1 and LANES+1, summed over LANES-1 lane
positions. With two lanes they each have one term.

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
start. It stays unchanged until the next window ends. Let T be the cycle in
which the last window word is on the stream output. The word after it is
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
normalization to keep nX within the error range. When P <= 0 the block is frozen for low power, and nP, nL, nR, nX,
D, b_freeze, d_negative and the errors e_g, e_s and e_b of pass 2 are all
zero.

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

The verdict (qualified, reasons, b_freeze, d_negative) is issued once per
block, before the first error of pass 2.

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
tracking blocks of 2^16 words, started from the least-squares bank. V
predicted is the variance reached at the middle of the measurement window.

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

9.2 Algorithm gate
------------------

The C model, which the RTL matches bit for bit, was run in closed loop on the
converter model (``make gate``): mismatch drawn
within gain +-1%, offset +-0.5% of full scale, skew +-0.3% of the sample
period and bandwidth +-3%, 2^21 words, reset gears, noise at -16 dBFS rms.
The spur is measured on the corrected 12-bit output over its last 2^16
words, against the same datapath run with the least-squares bank. The
coefficient errors are rms over the lanes, in LSB, after removing each
field's lane mean, which the engine does not observe.

=================  =====  =====  =====  =====  ======  =========================  ========
Case               K      G      S      B      Lanes   Spur before/after/optimum  Settled
=================  =====  =====  =====  =====  ======  =========================  ========
noise 0.02-0.08    35     469    635    711    8       -25.2 / -56.4 / -57.5      1.02M
noise 0-0.05       77     105    463    479    8       -25.2 / -56.5 / -56.4      0.35M
tone 0.0503        23     5      15     0      8       -38.8 / -102.0 / -89.8     1.34M
noise 0.02-0.08    3      1      17     1737   2       -27.8 / -75.6 / -76.1      1.15M
tone               20     16     13     0      2       -42.3 / -103.5 / -103.9    1.40M
noise 0.02-0.08    2458   1793   1250   3947   16      -28.9 / -55.2 / -67.6      0.85M
tone               14     12     396    0      16      -40.5 / -78.5 / -109.3     0.46M
=================  =====  =====  =====  =====  ======  =========================  ========

B is frozen on tones and at two lanes on noise (D below its threshold), as
section 5.3 intends. The leading-one factor c = P/2^L(P) was swept from 1.04
to 1.93 on the default build: the loop converges at every level, and the
residual spur is 1.3 to 2.2 dB above the optimum, rising with the input level
(section 10 lists the miss). The 16-lane builds use the default gears
shifted by C - 18 and miss the optimum by 12 to 31 dB. The targets apply to
the default build only.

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

The RTL reproduces the C-model figures of section 9.2 to within 0.1 dB.

10. Known limitations
=====================

The limitations below were found by the gate and by review. They are also
listed in the README.

* B is frozen whenever D is small. For flat noise from 0 to 0.373 of the full
  rate at eight lanes D/((LANES-1)P^2) is 0.0049, B stays at its reset value
  and the residual spur is about 3 dB above the 3-tap optimum. A statistic
  at another lag would be needed to observe B there.
* On noise above about -14 dBFS rms the residual spur of the default build
  is 1.7 to 2.2 dB above the optimum, beyond the 1.5 dB target.
* B moves slowly on noise (its time constant is several thousand blocks in
  tracking), so convergence of B to its least-squares value has not been
  shown within 2^21 words.
* The default gears are tuned for the default build only. The 16-lane builds
  converge but stay well above the optimum.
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
