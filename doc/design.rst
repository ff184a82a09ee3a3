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
the snapshot in pass 1 (sums over the lanes, correlations, normal-matrix
figures, verdict) and pass 2 (one lane's errors per step, streamed to the
adaptation engine and the guard). The adaptation engine writes each lane of
the shadow bank, if the block qualified, and signals done after the last
lane, once per block whether or not it qualified. The guard then decides. The
settings (QUAL, GUARD, FREEZE, the gears, MAGNITUDE and the clamps in force)
are read during the sequence, so a write that acts by the end of cycle T+5
applies to the block.
The sequence has a fixed length for each build. With ``snap_valid`` high in
cycle T+5, the guard's decision is issued in cycle T+5+SEQ_LEN, where
SEQ_LEN = 3*LANES + 55. Of this, LANES + 3 cycles are the common-mode hold
pass of section 6.5 and 20 cycles are the serial products of pass 1 (section
5.3). ``seq_busy`` is high from cycle T+6 to cycle T+5+SEQ_LEN inclusive. The
decision takes effect at the end of its cycle: the last-good copy, the
revert, the swap request, the gear change and the interrupt causes are all
visible in the next cycle. Units that finish early wait for the fixed
decision cycle. The next block start is issued at D0 no earlier than cycle
T+122, so at 16 lanes the sequence ends 14 cycles before it. An assertion
checks that ``seq_busy`` is low whenever a block start is issued.

The notation below uses integer arithmetic. ``a >>> s`` is an arithmetic
shift right (rounding toward minus infinity). ``trunc(a, s)`` is a divided by
2^s rounded toward zero (sign(a) * (abs(a) >> s)) for s >= 0 and a << -s for
s < 0. ``sat_X(a)`` saturates to the symmetric range +-(2^(X-1) - 1) of X
bits, and ``sat(a)`` is sat_EW(a). ``L(a)`` is the position of the leading
one of a positive a (L(1) = 0). Lane indices are taken modulo LANES. EF =
C + 4 is the number of fraction bits of every normalized value, and MF = 4.
The widths used below are listed in the following table.

=====  ==========  =========================================================
Name   Bits        Holds
=====  ==========  =========================================================
EW     C + 7       normalized correlations and errors (range +-4)
WW     C + 8       gradient weights (range +-8)
PW     C + 12      weight products, prod() (range +-128)
HW     C + 16      row sum h'(B) and row bound s_row, unsigned
DW     C + 26      products of the freeze test, prod_DW()
GW     C + 11      the B gradient e_b
=====  ==========  =========================================================

``prod(a, b)`` is sat_PW(trunc(a * b, EF)) and ``prod_DW(a, b)`` is
sat_DW(trunc(a * b, EF)). Every product of two normalized values is taken
through one of them or through trunc(a * b, EF) where the result is shown
to fit.

5.2 Mean removal
----------------

For each lane the error former forms the mean with MF fraction bits and the
mean-removed sums. d is the far lag of the snapshot (always 2 at two lanes).

.. code-block:: text

   mu[m]    = mean[m] >>> (n - MF)                      (W + MF + 1 bits)
   c(m, j)  = (mu[m] * mu[m+j]) << (n - 2*MF)
   pw[m]    = power[m] - c(m, 0)                       (signed)
   lg[m]    = lag[m]   - c(m, 0)
   pr[m]    = pair[m]  - c(m, 1)
   fr[m]    = far[m]   - c(m, d)

   A_near   = (near_sum - sum over m of c(m, d - 1)) >>> LB
   A_wide   = (wide_sum - sum over m of c(m, d + 1)) >>> LB

At two lanes m + 3 is lane m + 1, so the mean part of wide_sum is
2 * c(0, 1), as its products are counted twice.

5.3 Pass 1
----------

Pass 1 sums over the lanes and forms the block figures.

.. code-block:: text

   P      = (sum of pw[m])   >>> LB
   P_raw  = (sum of power[m]) >> LB
   A_pair = (sum of pr[m])   >>> LB
   A_far  = (sum of fr[m])   >>> LB
   A_mean = (sum of mean[m]) >>> LB

   norm(v) = sat(trunc(v, L(P) - EF))        (defined when P > 0)

   R0 = norm(P)        R1 = norm(A_pair)    Rd = norm(A_far)
   Rn = norm(A_near)   Rw = norm(A_wide)    R2 = Rd if d = 2, else Rn

R0 to Rw are the all-lane correlations at lags 0, 1, d, d - 1 and d + 1, and
R2 the one at lag 2. When P <= 0 the block is frozen for low power, and
every normalized value, weight, product, row sum, freeze flag and error of
G, S and B below is zero.

5.3.1 Gradient weights
^^^^^^^^^^^^^^^^^^^^^^

Each statistic of lane m moves with the coefficients of the lanes in its
product by a first-order sensitivity, its weight. The weights are held in WW
bits and saturated there.

=====  ==============  ===================  =======================
Field  power, w_P      pair, w_1            far, w_d
=====  ==============  ===================  =======================
G      2 * R0          R1                   Rd
S      0               R0 - R2              Rn - Rw
B      4 * R1          R0 + R2              Rn + Rw
=====  ==============  ===================  =======================

A pair or far product moves with the S of its second lane with the opposite
sign (s_S = -1, s_G = s_B = +1). At two lanes the pair errors of G and B and
the far difference of S cancel between the lanes, so w_1 of G and B and w_d
of S are set to zero there.

5.3.2 Normal matrix and row sums
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Eleven weight products are formed one per cycle on one multiplier, and
c(F', F) is c(F, F').

.. code-block:: text

   c_P(F, F') = prod(w_P(F), w_P(F'))     for (F, F') in GG, GB, BB
   c_1(F, F') = prod(w_1(F), w_1(F'))     for (F, F') in GG, GB, SB, BB
   c_d(F, F') = prod(w_d(F), w_d(F'))     for (F, F') in GG, GB, SB, BB

The entry of the block's normal matrix between field F of lane m and field F'
of lane m + k collects the products by lane distance k, taken modulo LANES
(c_P is zero for S):

.. code-block:: text

   E(F, F', 0)           += c_P + (1 + s_F * s_F') * (c_1 + c_d)
   E(F, F', 1)           += s_F' * c_1
   E(F, F', LANES - 1)   += s_F  * c_1
   E(F, F', d)           += s_F' * c_d
   E(F, F', LANES - d)   += s_F  * c_d

Distances that fall on one residue are added before the magnitude is taken
(at four lanes d = 2 gives one entry at 2, and d = 3 adds the far terms to
distances 3 and 1, at two lanes every far term falls on 0). The row sum of
B is a Gershgorin bound on the loop gain of any lane pattern of B:

.. code-block:: text

   h'(B) = sum over F' in G, S, B and k = 0 .. LANES-1 of abs(E(B, F', k))

h'(B) is unsigned in HW bits. For S the step shift needs only the loop gain
of the lane patterns of S with G and B held. The pair term of e_s (section
5.5) carries R0, which is below twice its normalized unit, so the row sum of
that part is below 8 c_1(S, S) + 4 c_d(S, S) and is bounded with one
product:

.. code-block:: text

   a_S    = abs(w_1(S)) + abs(w_d(S))                (WW bits, unsigned)
   s_row  = trunc(a_S * a_S, EF) << 3                (HW bits, unsigned)

The freeze test of section 5.3.3 needs E(G, G, 0), E(G, B, 0) and E(B, B, 0)
besides.

5.3.3 Freezes
^^^^^^^^^^^^^

A field is frozen in a block in which the input does not observe it apart
from the other fields.

.. code-block:: text

   P2      = c_P(G, G) >>> 2
   h_G     = E(G, G, 0)     h_B = E(B, B, 0)     h_GB = E(G, B, 0)
   det     = prod_DW(h_G, h_B) - prod_DW(h_GB, h_GB)
   s_gain  = prod(R0, w_1(S))

   b_freeze   = det < (prod_DW(h_G, P2) >>> B_DET_SHIFT)
                or c_P(B, B) + 2 * c_d(B, B) < (P2 >>> B_SENS_SHIFT)
   s_freeze   = s_gain < (P2 >>> S_SENS_SHIFT)
   b_alt_hold = d = 3

det is the part of B's sensitivity that G does not share, cross-multiplied
so that no divide is needed. It is exactly zero on any single tone, where
every weight of B is 2 cos(w) times that of G. The second B test covers bands
symmetric about fs/4 and white noise, where B is seen only through the pair
sums that it shares with S. B_SENS_SHIFT is 4 at reset because the
converter's front end tilts every band, so a band centred on fs/4 (noise
over 0.15 to 0.35 of the full rate) keeps R(1) near 0.03 R(0) and a
threshold of 2^-10 P^2 would never freeze B there. s_gain is the own-pair
sensitivity of S. In lag-3 blocks no statistic observes the alternating B
pattern (weights (-1)^m), which the hold pass then removes (section 6.5).
In lag-2 blocks the far sums observe it, and where they are too weak the
second B test has frozen B already. The shifts are the fields of FREEZE
(interface specification, section 5.8).

5.3.4 Step shifts
^^^^^^^^^^^^^^^^^

Each of G, S and B gets a signed step shift r that converts its error into
the correction the block measured, in coefficient LSB, with the largest loop
gain of section 5.3.2 counted once more:

.. code-block:: text

   r_G = 5
   r_S = L(s_row) - C                        (0 when s_row = 0)
   r_B = L(h'(B)) - C                        (0 when h'(B) = 0)

One LSB of G moves e_g by 16 c with c = P/2^L(P) below 2, and trunc(e_s,
r_S) and trunc(e_b, r_B) are at most half the Gauss-Newton step of S and B
for every lane pattern, with the other fields held. The shifts are 6 bits,
signed.

5.3.5 Schedule
^^^^^^^^^^^^^^

Pass 1 reads the lanes as before and adds three mean products per lane
(c(m, d - 1), c(m, d) and c(m, d + 1)) to the two it had. After the
normalization it takes 20 cycles: the eleven weight products and s_gain are
issued one per cycle, h'(B) and h_G, h_B and h_GB are added as the products
return, s_row is issued in the cycle that waits for the last of these sums,
and the three prod_DW products follow. The verdict is
issued once all of them have been compared, before the first error of pass
2. These are the 20 cycles counted in SEQ_LEN.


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

The verdict (qualified, reasons, b_freeze, s_freeze, b_alt_hold) is issued
once per block, before the first error of pass 2.

5.5 Pass 2
----------

Pass 2 forms the errors of lanes 0 to LANES-1 in order.

.. code-block:: text

   e_k = sat(trunc(mean[m] - A_mean, n - KF))
   e_g = norm(pw[m] - P)
   s   = norm(pr[m] - pr[m-1])
   h   = norm(pw[m+1] - pw[m-1])
   t   = sat(trunc(R0 * s - ((R1 * h) >>> 1), EF))
   f   = norm(fr[m] - fr[m-d])
   e_s = sat(trunc(w_1(S) * t, EF) + trunc(w_d(S) * f, EF))
   u   = norm(pr[m] + pr[m-1] - 2 * A_pair)
   v   = norm(fr[m] + fr[m-d] - 2 * A_far)
   e_b = sat_GW(trunc(w_P(B) * e_g, EF) + trunc(w_1(B) * u, EF)
                + trunc(w_d(B) * v, EF))

e_s and e_b are the gradients of the squared lane-to-lane error of the
block's power, pair and far sums with respect to S and B of lane m, which
the weights of section 5.3.1 make exact to first order. Each of their terms
fits in EF + 6 bits. The pair difference of lane m also holds the gain
errors of its neighbours, (g[m+1] - g[m-1]) times the lag-one product,
which on low-band inputs outweighs the skew term. t removes it by
cross-multiplication with the power difference of the neighbours before
the pair term of e_s is weighted, so the pair term is R0 times that of the
gradient. With two lanes both neighbours are one lane, h is zero and m - d
is m, so f is zero.

Each lane takes seven multiplies of WW by EW bits (R0 * s, R1 * h, the two
terms of e_s and the three of e_b). R0 * s and R1 * h must be formed before
w_1(S) * t, so t adds one multiply to the depth of the lane's error. The
errors are streamed whether or not the block qualified, with ``last`` set on
lane LANES-1. e_k, e_g, t and e_s are EW bits wide and e_b is GW bits wide.

5.6 Guard metric
----------------

The guard metric is the sum over the lanes of abs(e_k) + abs(e_g) +
abs(e_s) + abs(e_b), where e_s is left out in s_freeze blocks and e_b in
b_freeze blocks. It is held in GW + LB + 2 bits.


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
S      -sign(e_s)                             e_s = 0 or s_freeze
B      -sign(e_b)                             e_b = 0 or b_freeze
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

The step uses q'. For G, S and B it also uses the field's step shift r of
section 5.3.4, and Lz(a) is L(a) for a > 0 and 0 for a = 0:

=====  ==========================================  ==============================
Field  Sign mode                                   Magnitude mode
=====  ==========================================  ==============================
K      2^x, x = min(q', Lz(abs(e_k) >> 1))         2^x, x = L(abs(e_k)) - q'
G      2^x, x = min(q', Lz(trunc(abs(e), r)))      trunc(abs(e), q' + r)
S      2^x, x = min(q', max(Lz(trunc(abs(e), r)),  same as G
       QINIT))
B      same as G                                   same as G
=====  ==========================================  ==============================

x is limited to 0 to C - 2, and a magnitude-mode step of G, S or B to 1 to
2^(C-2) LSB. QINIT is that of the current gear. In sign mode the step is
thus capped at the power of two at or below the correction that the block
itself measured (half the error of K), so a step that doubled during a long
run of one sign cannot carry a lane past the others, and two lanes that
close on each other in one block cannot pass. The cap of S acts only on
steps that grew above 2^QINIT, because r_S is sized for the lane pattern
that e_s sees most strongly, the alternating one. A smooth skew pattern
reaches e_s with 2 - 2 cos(2 pi/LANES) of that weight (0.59 at eight lanes,
0.15 at sixteen), and a cap at every step would move it by a few percent of
its error per block.

In magnitude mode the loop gain of S and B is at most 2^-q' for every lane
pattern of the field with the other fields held (section 5.3.4), and that
of G is at most 2^-q' as well, because r_G = 5 covers the 16 c of e_g.
Because q is first brought within the bounds of the mode, a change of
MAGNITUDE or of the gear settings takes effect at the next update of each
field.

6.3 New value
-------------

.. code-block:: text

   v = c + dir * step                      (c from the active bank, C + 2 bits)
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
bounds (section 6.2). On the default build K starts at shift 4 and G, S and
B at 7, instead of 1 and 0, so the first few acquisition blocks take steps up
to 8 times (K) and 128 times (G, S and B) smaller than from SHIFT_MIN.
Software that wants the start at SHIFT_MIN commits a bank after setting
MAGNITUDE.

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

In a b_alt_hold block (every lag-3 block, section 5.3.3) the hold pass also removes the
alternating component of B's changes, which no statistic of the block
observes. With the alternating sum a = sum over m of (-1)^m times the change
of B in lane m, it forms

.. code-block:: text

   t_a     = a + alt_carry
   corr_a  = (t_a + LANES/2) >>> LB
   alt_carry' = t_a - corr_a * LANES

and writes B of lane m as c - corr - (-1)^m * corr_a, clamped. At two lanes
this keeps B unchanged in such a block.

A field is not corrected in a block in which a clamp limited one of its
lanes in pass 2 (the value before the clamp lay outside it). Its hold pass
writes c unchanged and the carry is kept. For B such a block also skips the
alternating correction and keeps alt_carry. The correction would otherwise
take back most of the other lanes' moves while the pinned lane cannot move,
and they would follow about LANES times slower than the step rule intends.

The carry belongs to a bank. At a good decision the engine keeps, beside the
last-good copy, the carry that the active bank was formed with (the carry
before the block's own hold), and a revert loads that carry together with
the last-good bank. alt_carry is kept and loaded in the same way. Both are
cleared at reset and when a commit lands.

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
the reason for the freezes of section 5.3.3.

In magnitude mode the step of G, S and B is the error shifted right by q +
r, where r is the block's step shift of section 5.3.4. With alpha the error
per LSB of the field, the loop gain of one update is alpha * 2^-(q+r), which
r keeps at or below 2^-q on every input: for G alpha is 16 c with c below 2
and r = 5, and for S and B the row bounds s_row and h'(B) bound the gain of
every lane pattern of the field. The
shift bounds therefore no longer depend on the input, and the acquisition
gear starts G, S and B at q = 0. K keeps its power-of-two step
2^(L(abs(e_k)) - q), whose mean gain over a mantissa spread evenly in log is
2^-q / (2 ln 2). The gain does not depend on the build, because e and the
coefficient LSB scale alike with C (and with W for K), so the shift bounds
are the same on every build.

For the tracking gear the gradient-noise part of the same analysis, applied
to a proportional update of gain g, gives

.. code-block:: text

   V = g * sigma_c^2 / (2 - g) + 1/12        tau = 1/g     (blocks)

as long as the shifted error is mostly above one LSB. Below that the
increment is one LSB and the update is the sign update with delta = 1. The prediction takes the
larger of the two. The tracking shift is the smallest that keeps V near the
sign-mode figure with tau within a few hundred blocks.

The predicted and measured figures below were taken on the C model
(``make misadjust``) with noise over 0.02 to 0.08 of the full rate, 127
tracking blocks of 2^16 words, started from the least-squares bank with every
step held at the floor of the tracking gear. V predicted is the variance
reached at the middle of the measurement window. In magnitude mode the
prediction takes the gain alpha * 2^-(q + r) with the median step shift r of
the blocks. B is frozen in every block of this input and is left out.

=====  ============  =========  =====  ===========  ===========  ===========
Field  sigma_c, LSB  Mode       Step   tau, blocks  V predicted  V measured
=====  ============  =========  =====  ===========  ===========  ===========
K      2.9           sign       q 0    4            1.9          3.8
K                    magnitude  q 2    4            1.9          2.7
G      1299          sign       q 2    407          1217         1126
G                    magnitude  q 8    371          914          1005
S      521           sign       q 3    82           2358         5187
S                    magnitude  q 7    652          83           97
=====  ============  =========  =====  ===========  ===========  ===========

The predicted excess spur is -81.7 dBc in sign mode and -85.3 dBc in
magnitude mode, and the measured one -83.9 dBc and -86.5 dBc. All are more
than 20 dB below the spur left by the least-squares bank at the output
(-57.5 dBc, set by the 12-bit quantization), so the misadjustment costs less
than 0.1 dB there. The magnitude-mode S of the tracking gear (tau of 652
blocks) is slower than the sign-mode one.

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
already meet the rule with their floors of 2 and 6. B takes the bounds of S
in acquisition (Q_INIT 7, Q_MAX 11) with a floor of 2, and 3 to 0 in
tracking, because the step cap of section 6.2 keeps its large steps from
passing the target.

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
Taking 4 in acquisition moved the high tone at sixteen lanes from 5.3 to 9.5
dB below the optimum and noise over 0.02 to 0.08 from 11.2 to 12.5 dB above
it (``make gate`` with a model variant), so it was not kept.

At sixteen lanes the block means carry the input near multiples of fs/16
into e_k, so K takes 3 more on its acquisition QMIN and 4, 3 and 3 more on
its tracking bounds (noise over 0.02 to 0.08 on b16w14c20 ended 9.1 dB
above the optimum against 11.9 dB with the default offsets, K 1226 against
1982 LSB rms from its optimum). On the 14-bit builds of two and four lanes
the tracking floors of G and S leave a limit cycle on a tone near -102 dBc,
above the 14-bit optimum, so both take 2 less (the low tone on b4w14c20
ended 16.9 dB below the optimum against 4.9 dB above). The resulting reset
values are listed in the interface specification, section 5.9.

9.2 Algorithm gate
------------------

The C model was run in closed loop on the converter model (``make gate``):
mismatch drawn within gain +-1%, offset +-0.5% of full scale, skew +-0.3% of
the sample period and bandwidth +-3% (seed kestrel), 2^21 words from reset
with the reset gears. The bandwidth cases (bw) keep the bandwidth mismatch
and set the others to zero, and the switched case runs the low tone for the
first half of the record and noise over 0 to 0.45 of the full rate for the
second. Noise is at -16 dBFS rms and tones at -1 dBFS. The spur is measured
on the corrected output over its last 2^16 words, against the same datapath
run with the least-squares bank. The interleaving error is the power of the
corrected lanes' deviation from their lane-average response, inside the
signal band as well, relative to the signal, for the engine's bank and for
the least-squares bank. White noise fills the band and leaves no spur bins,
so its excess is that of the interleaving error. B is the rms distance of B
from its least-squares value over the lanes, in LSB, after removing the lane
mean. Frozen counts the qualified blocks (of 79) with S frozen, with B
frozen and with the alternating B hold. Settled is the word after which the
spur stays within 1 dB of its steady level. A case is met when the excess
is at most 1.5 dB and it settled within 2^21 words.

The main list was run at eight lanes (default build) in both modes and at
two (b2w14c20) and sixteen lanes (b16w14c20) in sign mode, with the results
below. low14 is noise over 0 to 0.03 of the full rate on the 14-bit
two-lane build.

==============  =====  =========  =================  ======  ===============  =====  =========  =======  ======
Case            Lanes  Mode       Spur after / opt   Excess  Error after/opt  B      Frozen     Settled  Result
==============  =====  =========  =================  ======  ===============  =====  =========  =======  ======
flat 0-0.373    8      sign       -56.0 / -59.1      +3.14   -49.1 / -60.4    1035   0/0/40     0.85M    missed
flat 0-0.115    8      sign       -55.5 / -56.0      +0.52   -59.5 / -93.4    783    0/0/40     0.36M    met
flat 0-0.05     8      sign       -56.2 / -56.4      +0.27   -67.1 / -115.5   704    0/79/40    0.30M    met
flat 0.02-0.08  8      sign       -56.8 / -57.5      +0.68   -60.0 / -102.2   702    0/79/40    0.79M    met
flat 0.15-0.35  8      sign       -50.6 / -55.5      +4.86   -48.1 / -60.9    1103   0/0/40     0.88M    missed
flat 0.40-0.48  8      sign       -50.1 / -50.4      +0.27   -50.6 / -51.3    1540   0/39/40    0.54M    met
white           8      sign       -                  +5.81   -46.3 / -52.1    914    0/0/40     0.02M    missed
bw 0-0.28       8      sign       -55.2 / -58.5      +3.21   -51.6 / -70.5    700    0/0/40     0.69M    missed
bw 0-0.45       8      sign       -57.2 / -61.8      +4.57   -46.7 / -56.6    929    0/0/40     1.01M    missed
tone low        8      sign       -116.0 / -89.8     -26.16  -90.8 / -        0      0/79/40    0.65M    met
tone high       8      sign       -87.4 / -93.7      +6.33   -86.8 / -        0      0/79/40    1.27M    missed
tone, noise     8      sign       -58.3 / -61.4      +3.09   -48.4 / -55.0    730    0/62/40    0.39M    missed
flat 0-0.373    8      magnitude  -52.5 / -59.1      +6.58   -47.2 / -60.4    857    0/0/40     0.74M    missed
flat 0-0.115    8      magnitude  -53.9 / -56.0      +2.08   -56.4 / -93.4    692    0/0/40     0.61M    missed
flat 0-0.05     8      magnitude  -55.8 / -56.4      +0.68   -67.5 / -115.5   704    0/79/40    0.27M    met
flat 0.02-0.08  8      magnitude  -54.7 / -57.5      +2.79   -56.0 / -102.2   702    0/79/40    0.72M    missed
flat 0.15-0.35  8      magnitude  -49.0 / -55.5      +6.42   -47.3 / -60.9    968    0/0/40     0.57M    missed
flat 0.40-0.48  8      magnitude  -49.2 / -50.4      +1.18   -49.4 / -51.3    1681   0/39/40    0.50M    met
white           8      magnitude  -                  +8.24   -43.9 / -52.1    1473   0/0/40     0.02M    missed
bw 0-0.28       8      magnitude  -53.8 / -58.5      +4.63   -51.1 / -70.5    697    0/0/40     0.91M    missed
bw 0-0.45       8      magnitude  -57.3 / -61.8      +4.47   -48.6 / -56.6    820    0/0/40     0.74M    missed
tone low        8      magnitude  -118.2 / -89.8     -28.43  -90.8 / -        0      0/79/40    0.69M    met
tone high       8      magnitude  -90.0 / -93.7      +3.66   -88.4 / -        0      0/79/40    1.09M    missed
tone, noise     8      magnitude  -57.5 / -61.4      +3.85   -49.0 / -55.0    746    0/62/40    0.36M    missed
flat 0-0.373    2      sign       -71.0 / -71.7      +0.66   -70.2 / -72.2    67     0/0/0      1.01M    met
flat 0-0.115    2      sign       -73.2 / -73.4      +0.19   -87.3 / -107.6   549    0/0/0      0.33M    met
flat 0-0.05     2      sign       -76.8 / -76.9      +0.09   -92.3 / -130.2   1743   0/79/0     0.49M    met
flat 0.02-0.08  2      sign       -75.6 / -76.1      +0.55   -85.0 / -116.7   1737   0/79/0     0.87M    met
flat 0.15-0.35  2      sign       -104.9 / -106.4    +1.51   -62.8 / -72.6    1719   0/68/0     1.77M    missed
flat 0.40-0.48  2      sign       -62.1 / -62.2      +0.16   -62.5 / -62.7    3083   0/0/0      0.30M    met
white           2      sign       -                  +4.08   -59.4 / -63.5    994    0/0/0      0.02M    missed
bw 0-0.28       2      sign       -64.7 / -69.6      +4.91   -61.0 / -74.9    1992   0/0/0      1.15M    missed
bw 0-0.45       2      sign       -60.4 / -75.4      +15.06  -51.2 / -61.0    4111   0/0/0      0.87M    missed
tone low        2      sign       -132.4 / -103.9    -28.52  -109.1 / -       0      0/79/0     0.69M    met
tone high       2      sign       -135.7 / -106.1    -29.65  -107.1 / -       0      0/79/0     1.27M    met
tone, noise     2      sign       -69.7 / -75.8      +6.15   -54.8 / -66.5    2393   0/62/0     0.30M    missed
low14           2      sign       -78.7 / -78.4      -0.36   -100.5 / -143.7  1744   0/79/0     0.58M    met
flat 0-0.373    16     sign       -52.8 / -61.7      +8.90   -45.7 / -56.6    5745   0/0/40     0.79M    missed
flat 0-0.115    16     sign       -56.3 / -68.1      +11.73  -53.7 / -89.5    5176   0/0/40     1.01M    missed
flat 0-0.05     16     sign       -62.8 / -67.5      +4.64   -60.2 / -111.5   4051   0/79/40    1.21M    missed
flat 0.02-0.08  16     sign       -55.6 / -67.6      +11.95  -52.8 / -98.2    4041   0/79/40    0.61M    missed
flat 0.15-0.35  16     sign       -49.0 / -58.9      +9.83   -44.2 / -57.1    7967   0/0/40     0.63M    missed
flat 0.40-0.48  16     sign       -46.5 / -49.2      +2.70   -44.7 / -47.5    8398   0/39/40    0.47M    missed
white           16     sign       -                  +5.70   -42.7 / -48.4    5849   0/0/40     0.02M    missed
bw 0-0.28       16     sign       -54.1 / -67.8      +13.70  -48.4 / -67.3    4954   0/0/40     0.99M    missed
bw 0-0.45       16     sign       -54.2 / -60.7      +6.55   -44.1 / -53.4    5140   0/0/40     0.90M    missed
tone low        16     sign       -76.9 / -109.3     +32.38  -77.0 / -        0      0/79/40    1.15M    missed
tone high       16     sign       -54.2 / -109.0     +54.82  -54.2 / -        0      0/79/40    1.01M    missed
tone, noise     16     sign       -53.7 / -58.8      +5.13   -45.1 / -51.2    4431   0/62/40    0.58M    missed
==============  =====  =========  =================  ======  ===============  =====  =========  =======  ======

The cases on which B is frozen at eight lanes (noise over 0 to 0.05 and
0.02 to 0.08, the tones) meet the targets as they did on the former design,
and B now moves on every wideband case, where it was frozen before. Runs of
2^23 words at eight lanes ended 5.0 dB above the optimum on noise over 0 to
0.373 (B 1754 LSB from its least-squares value) and 1.70 dB above with
bandwidth mismatch alone over 0 to 0.28 (B 693 LSB). At sixteen lanes S ends
far from its optimum on every case. With the step cap of S taken off, the
low tone at sixteen lanes ended 13.4 dB above the optimum (S 56 LSB rms)
and the high tone 29.0 dB above (S 247 LSB), against 32.4 and 54.8 dB with
it, because the smooth skew patterns reach e_s with a small fraction of the
weight that sets r_S. The misses are listed in section 10. The other
builds, the input level sweep and the long cases of ``make gate`` were not
run on the revised forms.

9.3 Targets on the RTL
----------------------

The customer's targets are measured on the RTL by replaying cases of the
gate through the top-level testbench from reset (``make targets``), 3 x 2^20
words each (2^23 for the bandwidth case), with the C model checking every
output word. The spur after adaptation is measured on the last 2^16 words.
Settling is measured on consecutive windows of 2^16 words: a case has
settled at the end of the first window after which every window stays
within 1 dB of its steady level, the median of the windows past 2^21 words
(the last quarter for the bandwidth case). The spur of a tone keeps falling
below the optimum, so its steady level is not defined by the run, and a
tone has settled once every window stays within 1 dB of the higher of the
optimum and that median. The targets apply to the default build, and the
other builds are held to them as goals.

The cases are listed below. The magnitude-mode cases pass ``+magnitude=1``
to the testbench's measure test, and count only when the test reports the
mode in its log.

=====  =========  ============================  =========  ================
Case   Build      Input                         Mode       Figures
=====  =========  ============================  =========  ================
a      default    noise 0.02-0.08               sign       to be measured
b      default    noise 0-0.05                  sign       to be measured
c      default    tone at -1 dBFS               sign       to be measured
d      default    noise at -30 dBFS             sign       to be measured
e      default    noise at -12.2 dBFS           sign       to be measured
f      default    tone at -10 dBFS              sign       to be measured
g      b16w14c20  noise 0.02-0.08               sign       to be measured
h      b16w14c20  tone at -1 dBFS               sign       to be measured
i      b2w8c14    noise 0.02-0.08               sign       to be measured
j      b2w8c14    tone at -1 dBFS               sign       to be measured
k      default    bandwidth alone, noise 0-0.45 sign       to be measured
l      default    noise 0-0.373                 sign       to be measured
m      default    tone at -1 dBFS               magnitude  to be measured
n      default    noise 0.02-0.08               magnitude  to be measured
o      b2w14c20   tone at -1 dBFS               magnitude  to be measured
p      b2w14c20   noise 0.02-0.08               magnitude  to be measured
=====  =========  ============================  =========  ================

The figures of every case are the residual spur against the optimum (target
1.5 dB), the settling point (target 2^21 words) and, for the noise over 0.02
to 0.08, the reduction of the spur (target 20 dB). The RTL has not been
measured on the forms of sections 5 and 6 yet.

9.4 Error forms of G and S
--------------------------

G and S keep the error forms of the first design (e_g and e_s of section
5.5), and only B is driven by the gradient of section 5.3.1. The gradient
forms of G and S, with the same weights and with their own row sums as
step shifts, were run on the gate first (``make gate``, default build, sign
mode, reset gears). On the two cases below B is frozen in every block, so
the difference lies in G and S alone.

===============  ===========================  ===========================
Case             Gradient G and S             e_g and e_s
===============  ===========================  ===========================
noise 0.02-0.08  +2.02 dB, S 996 LSB rms      +0.68 dB, S 624 LSB rms
tone at -1 dBFS  +16.60 dB, S 169 LSB rms     -26.16 dB, S 16 LSB rms
===============  ===========================  ===========================

On a low-band input the pair difference of the S gradient is dominated by
the gain errors of the neighbouring lanes, which e_s removes by
cross-multiplication, so the sign of the S gradient follows the noise of G.
On the tone the row sum of S counts its coupling to G and B, many times its
own sensitivity there, so the step cap leaves S a few percent of its error
per block. The same runs without the step caps of G
and S ended +2.40 dB above the optimum on the noise and 16.1 dB below it on
the tone, so the cap alone does not explain the noise case.

10. Known limitations
=====================

The limitations below were found by the gate and by review. The first six
concern the revised B estimate and step rule of sections 5.3 and 6.2.

* At the least-squares 3-tap bank the lanes' own correlations at lags 2 and
  3 are not equal on wideband inputs with bandwidth mismatch, while those at
  lags 0 and 1 are. From the lane responses of the gate's draw, their rms
  spread over the lanes is 9.0e-4 and 1.9e-4 of the power on noise over 0
  to 0.373 at eight lanes, 1.8e-4 and 3.2e-4 with bandwidth mismatch alone
  over 0 to 0.28, and 6.9e-5 and 4.1e-4 at two lanes over 0 to 0.45,
  against 4e-6 or less at lags 0 and 1 and 1e-6 on noise over 0.02 to
  0.08. The B gradient drives the far errors to zero and so holds B away
  from its least-squares value: on noise over 0 to 0.373 at eight lanes B
  ends 1035 LSB from it after 2^21 words and 1754 LSB after 2^23 words, and
  the spur 3.1 and 5.0 dB above the optimum. The statistics of section 4
  therefore cannot meet the 1.5 dB figure on these inputs with this error.
* With one lane's B started 512 LSB from the others on a converter without
  mismatch (noise over 0 to 0.28 of the full rate, ``make gate`` cases
  plan-c-wideband), the lane ends 209 LSB above the others from +512 and
  553 LSB below them from -512 after 2^21 words, and the spur 4.1 and 4.6
  dB above the optimum. The B errors of that lane point toward the others
  in no more blocks than chance would give, so the far errors are too noisy
  there to pull a lone lane back within the run. On noise over 0 to 0.08
  (plan-c-lowband) B is frozen in every block, as section 5.3.3 intends.
* In sign mode at eight lanes the wideband cases miss 1.5 dB (section 9.2):
  noise over 0 to 0.373 (+3.14 dB), 0.15 to 0.35 (+4.86 dB), white noise
  (interleaving error +5.81 dB), bandwidth mismatch alone over 0 to 0.28
  (+3.21 dB) and 0 to 0.45 (+4.57 dB), the tone followed by noise (+3.09 dB)
  and the high tone (+6.33 dB, S 26 LSB from its optimum). On the bands that
  hold multiples of fs/8 K ends 270 to 450 LSB from its optimum as well,
  because each lane's block mean carries the input there. At two lanes
  bandwidth mismatch alone over 0 to 0.45 ends 15.1 dB above the optimum
  with B 4111 LSB from its least-squares value.
* At sixteen lanes (b16w14c20) every case of the main list misses, by 2.7
  to 13.7 dB on noise and by 32.4 and 54.8 dB on the low and high tones,
  with S 2200 to 9700 LSB rms from its optimum on noise and 478 and 4812 LSB
  on the tones. The sign-mode step cap of S follows e_s, which sees the
  smooth skew patterns with a weight of 0.15 against 4 for the alternating
  one, so those patterns move a few percent of their error per block
  (section 9.2). The former design ended 10.87 dB above the optimum on noise
  over 0.02 to 0.08 and 15.64 dB above on the low tone there.
* Magnitude mode at eight lanes meets the tone, noise over 0 to 0.05 and
  0.40 to 0.48, and misses the other cases by 2.1 to 8.2 dB. The reset
  shift bounds (G, S and B from 0 in acquisition, 8, 7 and 8 in tracking)
  were set from the loop-gain bound of section 9.1 and have not been tuned
  on the gate.
* The guard metric now holds e_b, which is larger than the former B error.
  With the reset GOOD_BOUND (LANES << (C - 1), 1.05M at eight lanes) most
  blocks on wideband noise are not good: the median metric at eight lanes
  is 0.9M to 4.0M in acquisition and 0.6M to 2.6M in tracking there, so the
  last-good bank is seldom written and the revert seldom armed. The guard
  bounds were not changed.
* The builds b2w8c14, b16w8c14 and b4w14c20, the input level sweep, the
  long runs and the RTL figures of section 9.3 were not run again on the
  revised forms. The limitations found there on the former design follow.
* On the tone at -10 dBFS the spur falls 27 dB below the optimum and keeps
  falling, so on the RTL it comes within 1 dB of its own steady state only
  after 2.25M samples per lane (``make targets``, case f), past 2^21.
* At -30 dBFS rms the default build freezes every block as coherent with the
  reset MEAN_SHIFT of 2, because the converter's own offsets spread the raw
  lane means (section 9.2 of the former design, ``make gate`` level-30: spur
  31.3 dB above the optimum). With MEAN_SHIFT at 0 it adapts there, but the
  rounded output is then a staircase in K and G, and a run of 2^23 words
  ended 2.1 dB above the optimum.
* The long ``r2_gain`` run (seed elder2, -1% on one lane) failed on the
  former design: B of one lane drifted by 0.087% along the direction that
  the low-band input hardly observes, and its G sat 0.17% from the other
  lanes against the 0.1% check.
* On the 8-bit builds the spur on noise over 0.02 to 0.08 fell by 2.4 to
  5.4 dB only, against the 20 dB goal, because the 8-bit quantization noise
  in the image bands sets the optimum at -30.5 to -31.5 dBc.
* The top-level ``outlier`` tests broke the rule that the other lanes' mean
  moves by at most delta/LANES + 1 LSB at every block on four builds and
  modes with the former step rule. The step caps of section 6.2 address the
  sign-mode passes (the K step that doubled during a long run and the S of
  two lanes that passed each other), and the tests have not been run on the
  revised model.
