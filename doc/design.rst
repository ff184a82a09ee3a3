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
lane m of word k+1. A lane position p at or past LANES stands for lane
p - LANES of word k+1, so y[m+j] with m + j >= LANES is y'[m+j-LANES].

The accumulators are listed below.

==============  ==========================================  =============  ======
Accumulator     Sum over the window words                   Width          Sign
==============  ==========================================  =============  ======
mean[m]         y[m]                                        W + 25         signed
power[m]        y[m]^2                                      2W + 23        unsigned
pair[m]         y[m]*y[m+1]                                 2W + 24        signed
lag[m]          y[m]*y'[m]                                  2W + 24        signed
alt[m]          y[m] on even window words, -y[m] on odd     W + 25         signed
far[m]          y[m]*y[m+d]                                 2W + 24        signed
near_sum        sum over m = 0..LANES-1 of y[m]*y[m+d-1]    2W + 24 + LB   signed
wide_sum        sum over m = 0..LANES-1 of y[m]*y[m+d+1]    2W + 24 + LB   signed
==============  ==========================================  =============  ======

The window's first word is even (index 0).

far[m] is the product at the full-rate lag d, which is fixed for a window.
The first window after reset uses d = 2, and d alternates between 2 and 3 on
successive windows. The lag moves on when the snapshot is taken. near_sum
and wide_sum are the all-lane sums at the lags either side of d, so a lag-2
window gives the lag-1 and lag-3 sums and a lag-3 window the lag-2 and lag-4
sums. Every product pairs word k with word k+1 at most.

With two lanes d stays at 2, where far[m] equals lag[m] and near_sum is the
lag-1 sum over both lanes. Lane 1's lag-3 partner lies two words ahead,
beyond the guard word that the aborted flag covers, so wide_sum takes only
lane 0 and counts it twice (2*y[0]*y'[1] per word).

The engine also keeps three block values:

* clip_count, the number of window words with any input overrange bit set
  (25 bits),
* sat_count, the number of window words with any output saturation flag set
  (25 bits),
* aborted, set when a window word or the word after the window is invalid.

The widths hold full scale at N = 2^24, so the sums cannot overflow. The
overflow proof (``make formal-chg_stats``) shows this for every accumulator
on the b2w8c14 build.

4.2 Snapshot
------------

The multiply and the accumulate are separate pipeline stages. The products
of near_sum and wide_sum are first added in groups of up to four in a stage
of their own, so each all-lane accumulator takes at most four group sums per
word and runs one clock behind the lane accumulators. Once the last group
sums of a window have been accumulated, on the next clock every accumulator
is copied to the snapshot and cleared, and ``snap_valid`` pulses. The
snapshot also records the block's enable and n as sampled at its block
start, and the lag d of the window. It stays unchanged until the next window
ends.

Let T be the cycle in which the last window word is on the stream output.
The word after it is there in T+1, the products of the last word are
registered at the end of T+1, the lane sums and the group sums are formed at
the end of T+2, the all-lane sums are accumulated at the end of T+3, and the
snapshot is loaded at the end of T+4. ``snap_valid`` is high in cycle T+5,
the first cycle in which the new snapshot is visible. The delay is the same
for every build (``SNAP_DELAY`` = 5 in ``chg_pkg``).

4.3 Multipliers
---------------

Each word takes one W by W product per lane for power, pair, lag and far.
The all-lane sums need LANES products each, but a lag-2 window's near_sum is
the sum of the pair products and a four-lane lag-3 window's wide_sum is the
sum of the lag products. Those sums select the existing products. One set of
flank multipliers forms lag 3 in lag-2 windows and lag 2 in lag-3 windows. A
second set forms lag 4 beyond four lanes. With two lanes the flank set has a
single multiplier (y[0]*y'[1]). The multiplier count of each lane count is
given below.

=====  ========  =====  =====  =====
LANES  Per lane  Flank  Lag 4  Total
=====  ========  =====  =====  =====
2      8         1      0      9
4      16        4      0      20
8      32        8      8      48
16     64        16     16     96
=====  ========  =====  =====  =====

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
settings (QUAL, CLIP_LIMIT, GUARD, FREEZE, the gears, MAGNITUDE and the
clamps in force) are read during the sequence, so a write that acts by the
end of cycle T+5 applies to the block.
The sequence has a fixed length for each build. With ``snap_valid`` high in
cycle T+5, the guard's decision is issued in cycle T+5+SEQ_LEN, where
SEQ_LEN = 3*LANES + 55. The error former issues the verdict in cycle
T+46+LANES and the errors of lanes 0 to LANES-1 in the cycles T+47+LANES to
T+46+2*LANES, one lane per cycle. Pass 2 reads its first lane 21 cycles
before that lane's error leaves, while the pass 1 figures of section 5.3.5
still run. The last error therefore comes LANES + 14 cycles before the
decision, where the adaptation engine needs at least LANES + 10 for the
update of the last lane and the common-mode hold pass of section 6.5.
``seq_busy`` is high from cycle T+6 to cycle T+5+SEQ_LEN inclusive. The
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
The same multiplier forms the two net-B products prod(w_P(G), w_1(B)) and
prod(w_P(G), w_d(B)) of section 5.3.6, so thirteen weight products are issued
in all (section 5.3.5).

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
that part is below 8 c_1(S, S) + 4 c_f(S, S), with c_f(S, S) =
prod(w_f(S), w_f(S)). Sign mode bounds it with one product. Magnitude mode
takes that bound itself, which needs c_f(S, S) as a second product:

.. code-block:: text

   sign mode:       a_S   = abs(w_1(S)) + abs(w_f(S))        (WW bits, unsigned)
                    s_row = trunc(a_S * a_S, EF) << 3
   magnitude mode:  a_S   = abs(w_1(S))
                    s_row = (trunc(a_S * a_S, EF) << 3) + (c_f(S, S) << 2)

s_row is unsigned in HW bits. Below sixteen lanes w_f(S) is zero (section
5.5) and both modes give 8 c_1(S, S). At sixteen lanes the sign-mode bound
also carries the cross term 16 abs(w_1(S) w_f(S)) and is three times the
magnitude-mode bound on the low and high tones of the gate. In magnitude
mode it would slow the smooth skew patterns two to four times (section 6.2).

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

One LSB of G moves e_g by 16 c with c = P/2^L(P) below 2. With the other
fields held, trunc(e_b, r_B) is at most half the Gauss-Newton step of B for
every lane pattern, and trunc(e_s, r_S) stays below the full Gauss-Newton
step of S, and below half of it where c times the mantissa of s_row is at
most 2. The truncation of the products in s_row can raise the S figure to
1.0074 of the step (lag-3 blocks with c near 2), where the loop still
converges. The shifts are 6 bits, signed.

5.3.5 Schedule
^^^^^^^^^^^^^^

Pass 1 reads lane m in cycle T+6+m and adds three mean products per lane
(c(m, d - 1), c(m, d) and c(m, d + 1)) to the two it had. The lane sums are
complete in cycle T+11+LANES, and the five correlations leave the
normalizers in cycle T+16+LANES (cycle 0 below). The figures are then formed
on one multiplier whose products are stored seven cycles after issue. The
following table gives the cycles of the figures.

=========  ===============================================================
Cycle      Step
=========  ===============================================================
1          gradient weights
2          a_S
2 to 10    the c_P, c_1 and c_d products of G and B issued, one a cycle
11 to 12   prod(w_P(G), w_1(B)) and prod(w_P(G), w_d(B)) issued
13 to 16   c_1(S, B), c_d(S, B), s_gain and a_S * a_S issued
17         own-lane entries h_G, h_B and h_GB
17         c_f(S, S) issued
18         B sensitivity test, c_P(G, B) - h_GB
18 to 20   the three prod_DW products of the det test issued
19         b_P, b_1 and b_d
21 to 25   row sum h'(B) and r_B
22         s_gain test
24         r_S
27 to 28   det test in two halves, freeze flags
29         verdict formed from the flags and the qualifier
=========  ===============================================================

The verdict is registered in the next cycle, T+46+LANES. Pass 2 first
multiplies by b_P, b_1 and b_d in cycle 21, which leaves one cycle of
margin, and they are held until the next block. c_f(S, S) is issued in both
modes and at every build, where it is zero below sixteen lanes, and takes
cycle 17, the last idle cycle of the multiplier. s_row, b_1 and b_d
therefore added no cycle to the sequence.

5.3.6 B weights net of G
^^^^^^^^^^^^^^^^^^^^^^^^

A gain error d of lane m reaches e_g as w_P(G) * d and the gradient of B as
h_GB * d, so B driven by its plain gradient would take its own full
correction of a gain error that G also takes. B is therefore driven by its
gradient less h_GB / w_P(G) times e_g, the Schur complement of G with G's
own error standing for its gradient. The divide is avoided by scaling the
weights of B by w_P(G), where prod(w_P(G), w) = 2 c w with c = P/2^L(P)
below 2, and shifting out 2 bits:

.. code-block:: text

   b_P = sat_WW((c_P(G, B) - h_GB) >>> 2)
   b_1 = sat_WW(prod(w_P(G), w_1(B)) >>> 2)
   b_d = sat_WW(prod(w_P(G), w_d(B)) >>> 2)

c_P(G, B) and h_GB are those of sections 5.3.2 and 5.3.3, and b_P, b_1 and
b_d are WW bits. To first order the net error reads no gain error of lane
m, which is left to G alone. The gains of the neighbouring lanes still
reach it through the pair and far terms, at c/2 times c_1(G, B) and
c_d(G, B) per neighbour. Where e_g is zero the net error is c/2 times the
plain gradient, so the point that G and B settle at is unchanged, and r_B
of section 5.3.4 is kept from h'(B). Away from that point the net error
descends only with G following it. With G held, the loop gain of B alone is
negative for some inputs (-0.035 to -0.015 on noise over 0.02 to 0.08 at
four lanes in lag-2 blocks), while the joint loop of G and B keeps the
stability of the plain gradient. At two lanes b_1 is zero and b_P is
-c_d(G, B), so G's error reaches e_b at full weight, and on wideband noise
the sign of e_b follows G's start-up error more than B's own (section 10).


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
            sum of lag[m]) or (T, Q) = (sum of pw[m], sum of lg[m]), or
            sum of pw[m] < (sum of power[m] >>> DC_SHIFT)
coherent    for some lane, a = alt[m] is nonzero and
            2*L(abs(a)) >= n + L(P_raw) - COH_SHIFT, or the spread
            r = max(raw[m]) - min(raw[m]) is nonzero,
            L(r) >= n + W - MEAN_SHIFT and 2*L(r) >= L(P_raw) + 7
==========  ====================================================================

In the coherent test raw[m] = mean[m] + ((K[m] << n) >>> KF) is the lane's
mean sum with its offset correction added back, K taken from the active bank.
When P_raw is zero the block is frozen for low power and the coherent test
is false. The degenerate test catches DC and single tones at multiples of
fs/(2*LANES). For a tone at a distance d from such a multiple, in units of
the full rate, the lag sums are cos(2*pi*LANES*d) times the power sums, so
the lag conditions freeze tones with abs(d) < acos(1 - 2^-DEGEN_SHIFT) /
(2*pi*LANES). DEGEN_SHIFT resets to 18 - 2*log2(LANES) (16, 14, 12 and 10 at
2, 4, 8 and 16 lanes), which sets that band to +-0.00044 of the full rate on
every build. Noise on the input narrows the band. Near DC and fs/2 the terms
that a block's first and last words leave in T - abs(Q) add over the lanes
instead of cancelling. They can reach the power of one word, which is 4
times the threshold of an acquisition block at two lanes and as much as it
at four. A tone inside the band there passes the test in part of its blocks
at two lanes, and near the edge of the band at four (section 10). The last
condition holds when the lane means carry all but 2^-DC_SHIFT of the block
power. DC_SHIFT is fixed at 6, so DC and the DC aliases (tones at fs/LANES
and its multiples) are frozen on every build while they lie more than 18 dB
above the rest of the input.

Lane m sees a tone at d from k * fs/(2*LANES) as a beat of LANES * d cycles
per word at phase pi * k * m / LANES. Near an odd multiple (odd k) the beat
alternates in sign from word to word and the lane means stay small. Near DC
the lane means are nearly equal. Near fs/LANES and its non-zero multiples
each lane mean keeps the partial cycle of the beat, up to
A / (pi * LANES * d * 2^n) for a tone of amplitude A, at a phase that
differs from lane to lane (near fs/2 only its sign alternates). These lane
means stay small only where LANES * d * 2^n is large (section 10). The
coherent test catches tones at the multiples mixed with other signals:
each lane then sees a DC (even multiples) or an alternating sequence (odd
multiples) on top of its noise, which the lag test cannot separate. No test
catches input whose components lie on each other's interleaving images
(frequencies adding up to, or differing by, a multiple of fs/LANES). Blocks
of such input qualify, and the bank moves to cancel that content as
mismatch, limited by the clamps in force and, once a good block has armed
it, by the guard (section 7).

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
   e_s = sat(trunc(w_1(S) * t, EF) + trunc(w_f(S) * f, EF))
   u   = norm(pr[m] + pr[m-1] - 2 * A_pair)
   v   = norm(fr[m] + fr[m-d] - 2 * A_far)
   e_b = sat_GW(trunc(b_P * e_g, EF) + trunc(b_1 * u, EF) + trunc(b_d * v, EF))

e_s is the gradient of the squared lane-to-lane error of the block's power,
pair and far sums with respect to S of lane m, which the weights of section
5.3.1 make exact to first order. e_b is the same gradient with respect to B,
net of the part that G's error explains, with the weights of section 5.3.6. Each of their terms
fits in EF + 6 bits. The pair difference of lane m also holds the gain
errors of its neighbours, (g[m+1] - g[m-1]) times the lag-one product,
which on low-band inputs outweighs the skew term. t removes it by
cross-multiplication with the power difference of the neighbours before
the pair term of e_s is weighted, so the pair term is R0 times that of the
gradient. With two lanes both neighbours are one lane, h is zero and m - d
is m, so f is zero.

The far term of e_s is weighted by w_f(S), which is w_d(S) at sixteen lanes
and zero on the other builds. On noise the far differences carry 15 to 19
times the block noise of t (noise over 0.02 to 0.08 at eight lanes, blocks of
2^14 words) and observe the skew no better, so with the far term S was still
converging after 2^21 words at the top of the level range. The pair term
sees the smoothest skew pattern with 0.59 of the weight of the alternating
one at eight lanes and 2 at four lanes, but with 0.15 at sixteen lanes, which
need the far term. The B weights of section 5.3.6 keep w_d(S) on every
build.

Each lane takes seven multiplies of WW by EW bits (R0 * s, R1 * h, the two
terms of e_s and the three of e_b), the far term of e_s by a zero weight
below sixteen lanes. R0 * s and R1 * h must be formed before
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
that the last direction is known, and a run count (3 bits). Every gear
setting of this section is taken from the gear in force when the block's
sequence runs. The bounds LO and HI of q depend on the mode. In sign mode
they are QMIN and QMAX and q is the exponent of the step. In magnitude mode
they are SHIFT_MIN and SHIFT_MIN + SHIFT_SPAN (limited to 31) and q is a
right shift of the error, so a smaller step is a larger q. For a field that
is not skipped (an UP_RUN of 0 acts as 1):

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
2^(C-2) LSB. In sign mode the step is thus capped at the power of two at or
below the correction that the block itself measured (half the error of K),
so a step that doubled during a long run of one sign cannot carry a lane
past the others, and two lanes that close on each other in one block cannot
pass (for S, not with a step above 2^QINIT). The cap of S acts only on such
steps, because r_S is sized for the lane pattern that e_s sees most
strongly, the alternating one. A smooth skew pattern reaches e_s with
2 - 2 cos(2 pi/LANES) of that weight (0.59 at eight lanes, 0.15 at
sixteen), and a cap at every step would move it by a few percent of its
error per block.

In magnitude mode the loop gain of S and B is at most 2^-q' for every lane
pattern of the field with the other fields held, up to the truncation of
section 5.3.4, and that of G is at most 2^-q' as well, because r_G = 5
covers the 16 c of e_g. The joint loop of G and B can exceed that bound.
Its largest gain at q' = 0 is 1.146 on noise over 0 to 0.05 at sixteen lanes
with c near 2 (1.587 with the plain B gradient), so that loop overshoots
there but stays stable.
Because q is first brought within the bounds of the mode, a change of
MAGNITUDE or of the gear settings takes effect at the next update of each
field.

The smooth skew patterns of S reach e_s far weaker than the strongest one
(section 9.1), so in magnitude mode they move at a small part of 2^-q' per
block. At sixteen lanes the magnitude-mode s_row of section 5.3.2 raises
that part two to four times. Measured on the C model at q' = 0 with a pure
pattern committed on a converter without mismatch (b16w14c20), the
smoothest pattern moved by 0.054 to 0.058 of its error per block in lag-2
blocks and by 0.18 to 0.20 in lag-3 blocks on the low and high tones of the
gate, against 0.027 to 0.029 and 0.045 to 0.050 with the sign-mode s_row.
The largest gain of any pattern was 0.78, on those tones and on noise over
0 to 0.05, 0.15 to 0.35, 0.40 to 0.48 and 0 to 0.5 of the full rate.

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
counts one update. The gear changes to tracking at the decision of a block
that counts an update and brings the count to at least ACQ_UPDATES, so an
ACQ_UPDATES of 0 acts as 1. Every q is then set to the tracking gear's QINIT
(SHIFT_MIN in magnitude mode) and every last direction becomes unknown. The
next block start takes the tracking gear's BLOCK_LOG2.

At reset, at a revert and when a commit lands, the engine returns to
acquisition, clears the update count, sets every q to the acquisition QINIT
(SHIFT_MIN in magnitude mode) and marks every last direction unknown. Reset
uses the reset value of QINIT in either mode, and a write of MAGNITUDE does
not reload q. When magnitude mode is set after reset without a commit, the
first update of each field therefore brings the reset QINIT within the shift
bounds (section 6.2). On the default build K starts at shift 4 and G, S and
B at 7, instead of 1 and 0, so the first few acquisition blocks take steps up
to 8 times (K) and 128 times (G, S and B) smaller than from SHIFT_MIN.
The 16-lane builds reset the acquisition SHIFT_SPAN of S to 0 (section 9.1),
so there S starts at SHIFT_MIN in either case. Software that wants the start
at SHIFT_MIN commits a bank after setting MAGNITUDE.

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
cycle, with the value written in pass 2 minus corr (p - corr), clamped to
the clamps in force. A frozen block changes neither the sum nor the carry.

In a b_alt_hold block (every lag-3 block, section 5.3.3) the hold pass also removes the
alternating component of B's changes, which no statistic of the block
observes. With the alternating sum a = sum over m of (-1)^m times the change
of B in lane m, it forms

.. code-block:: text

   t_a     = a + alt_carry
   corr_a  = (t_a + LANES/2) >>> LB
   alt_carry' = t_a - corr_a * LANES

and writes B of lane m as p - corr - (-1)^m * corr_a, clamped. At two lanes
this keeps B unchanged in such a block.

A field is not corrected in a block in which a clamp limited one of its
lanes in pass 2 (the value before the clamp lay outside it). Its hold pass
writes p unchanged and the carry is kept. For B such a block also skips the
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
qualified block. The bounds are those of the gear in force when the block's
sequence runs.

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
block's update, clears the bad run, and returns the engine to acquisition
(section 6.4). A qualified block that is not reverted requests a swap of its
update. A revert also requests a swap.

Armed is cleared at reset and when a commit lands, so a revert needs a good
block since the last of these, and acquisition from reset or from a
committed bank is never reverted to the reset or software bank. A revert
keeps armed, because its last-good bank is that of a good block. While the
metric stays above REVERT_BOUND the guard therefore reverts after every
REVERT_COUNT bad blocks, which holds the bank near the last-good bank. The
bad run is cleared at reset, at a revert and when a commit lands. The
last-good bank resets to the reset coefficients.

The reset bounds are LANES << (EF - 3) for GOOD_BOUND and LANES << (EF - 2)
for REVERT_BOUND in both gears, 0.125 and 0.25 in units of LANES << EF, the
mean over the lanes of the summed errors. They were set from the metric of
the C model in closed loop on the cases of ``make targets`` with the reset
settings. In steady state the metric is the block noise of the errors. The
tracking blocks from 2^21 words on reach at most 0.096 (b2w8c14 on noise over
0.02 to 0.08, where quantization noise dominates) and below 0.05 on every
other case. The largest acquisition block from reset is 0.107, and no four
consecutive acquisition blocks of the targets and of 32 cases of the gate
list exceed 0.087. GOOD_BOUND therefore lies above every steady tracking
block, so the last-good bank follows the active bank in steady state, and
REVERT_BOUND lies above four consecutive acquisition blocks, so acquisition
from reset is not reverted. A real divergence lies well above REVERT_BOUND.
Every block of two tones on each other's interleaving images (0.20 and 0.30
of the full rate at 0.3 of full scale rms each) after convergence on noise
lies between 1.56 and 5.9 on every build in either mode, and above 0.6 with
the tones 12 dB below the noise. A step of the lane gains to 1.25 and 0.75
in blocks of 2^10 words gives 0.44 to 0.81. The bounds assume the reset
block lengths. Block noise grows as the square root of the ratio of the
lengths, so shorter blocks need a higher GOOD_BOUND.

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
larger of the two.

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
K      2.9           sign       q 0    4            1.9          3.2
K      9.2           magnitude  q 2    6            7.3          99.3
G      1299          sign       q 2    407          1217         1126
G      1363          magnitude  q 3    12           83741        66908
S      4149          sign       q 3    650          5284         5161
S      4438          magnitude  q 0    15           693792       415682
=====  ============  =========  =====  ===========  ===========  ===========

In sign mode the predicted excess spur is -79.8 dBc and the measured one
-83.7 dBc, more than 20 dB below the spur left by the least-squares bank at
the output (-57.5 dBc, set by the 12-bit quantization), so the
misadjustment costs less than 0.1 dB there. The magnitude-mode tracking
shifts of G and S (3 and 0) were set on the gate instead, where tracking
starts from the bank that acquisition left and has about 16 blocks of 2^16
words to remove its error within 2^21 words: noise over 0.02 to 0.08 ended
2.5 dB above the optimum with the shifts 4 and 5, 1.9 dB with 4 and 3 and
0.7 dB with 3 and 0 (``make gate GATE_OPTIONS=--magnitude`` on model variants). Their
time constants are 12 and 15 blocks, and their misadjustment is -65.2 dBc
measured (-59.4 dBc predicted), which costs about 0.6 dB at the output on
this input in a long run.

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
starts K, G and S at their acquisition floors (QINIT = QMAX = acquisition
QMIN) and B one above its floor, and the step rule brings q down to the
tracking floor.

e_s sees the skew of lane m through pr[m] - pr[m-1], which is the second
difference of S across the lanes. A skew pattern of spatial frequency
k/LANES reaches e_s with the weight 2 - 2cos(2*pi*k/LANES): 4 for the
alternating pattern, 0.59 for the smoothest one at eight lanes and 0.15 at
16. The one-step limit cycle of the alternating pattern then hides a smooth
error of about 26 steps at 16 lanes, so the 16-lane builds take 2 from QMIN
of S (the weight ratio of 3.85 to eight lanes, rounded to a power of two).
Taking 4 in acquisition moved the high tone at sixteen lanes from 5.3 to 9.5
dB below the optimum and noise over 0.02 to 0.08 from 11.2 to 12.5 dB above
it (``make gate`` on a model variant), so it was not kept.

In magnitude mode the step is proportional to e_s, so a smooth pattern is
not hidden by a limit cycle but moves at its own gain, a small part of the
bound that r_S sets for the strongest pattern. At sixteen lanes with the
sign-mode s_row that gain was 0.03 to 0.05 per block at q = 0. In acquisition
the shift of S also started from the reset QINIT (section 6.4) and rose at
every sign change of a lane's error, so the low and high tones ended 32.61
and 44.99 dB above the optimum, with S 486 and 1530 LSB rms from it. The
magnitude-mode s_row of section 5.3.2 raises that gain two to four times,
and the 16-lane builds reset the acquisition SHIFT_SPAN of S to 0, so S runs
at SHIFT_MIN in both gears there. The tones then end 19.71 and 19.50 dB
below the optimum, with S 5 and 7 LSB rms from it (``make gate
GATE_OPTIONS=--magnitude``), and 21.3 to 22.7 dB below it on two other
mismatch draws. Either change alone leaves them above the optimum, by 2.16
and 4.34 dB with the s_row alone and by 29.24 and 39.56 dB with the span
alone (model variants). The 16-lane noise cases move both ways. Noise over
0.15 to 0.35 goes from 6.51 to 3.24 dB above the optimum and noise over 0 to
0.05 from 2.90 to 6.44 dB, with S 7856 LSB rms from its optimum against
3346. The other builds are unchanged in both modes.

At sixteen lanes the block means carry the input near multiples of fs/16
into e_k, so K takes 3 more on its acquisition QMIN and 4, 3 and 3 more on
its tracking bounds. Noise over 0.02 to 0.08 on b16w14c20 then ends 11.2 dB
above the optimum with K 1226 LSB rms from its optimum, against 14.0 dB and
1884 LSB with the default offsets (``make gate``, the latter on a model
variant). On the 14-bit builds of two and four lanes the tracking floors of
G and S leave a limit cycle on a tone above the 14-bit optimum, so both take
2 less. The low tone on b4w14c20 then ends 14.7 dB below the optimum,
against 2.8 dB below with the default floors. The resulting reset
values are listed in the interface specification, section 5.9.

9.2 Algorithm gate
------------------

The C model was run in closed loop on the converter model (``make gate``,
and ``make gate GATE_OPTIONS=--magnitude`` for magnitude mode): mismatch
drawn within gain +-1%, offset +-0.5% of full scale, skew +-0.3% of the
sample period and bandwidth +-3% (seed kestrel), 2^21 words from reset with
the reset gears. The bandwidth cases (bw) keep the bandwidth mismatch and set
the others to zero, the cases marked "no bw" set the bandwidth mismatch to
zero and keep the others, and the switched case runs the low tone for the
first half of the record and noise over 0 to 0.45 of the full rate for the
second. Noise is at -16 dBFS rms and tones at -1 dBFS.

The spur is measured on the corrected output over its last 2^16 words,
against the same datapath run with the least-squares bank, and the excess is
their difference. White noise fills the band and leaves no spur bins, so its
excess (marked e) is that of the interleaving error, the power of the
corrected lanes' deviation from their lane-average response relative to the
signal. B is the rms distance of B from its least-squares value over the
lanes, in LSB, after removing the lane mean.

Settling is taken on the spur of each block's active bank. For noise it is
the bank's computed spur plus the output's quantization floor, and a case
has settled at the first block after which that figure stays within 1 dB of
its median over the last quarter of the record. A tone's quantization error
is periodic and correlated with its image, so the bank partly cancels it,
and the computed figure, which adds the two as powers, was 15 dB above the
measured one at the end of the low tone at eight lanes (-86.4 against
-101.3 dBc). A tone is
therefore measured on the input corrected with each block's bank over
2^16 words, and has settled once every later block stays within 1 dB of the
higher of the optimum and its own median. A case is met when the excess is
at most 1.5 dB and it settled within 2^21 words, noise over 0.02 to 0.08
must also reduce the spur by 20 dB, and the cases without bandwidth
mismatch must leave B within 64 * 2^(C-18) LSB rms of its least-squares
value.

The main list was run at two (b2w14c20), eight (default) and sixteen lanes
(b16w14c20) in both modes on the final design, with the results below. low14
is noise over 0 to 0.03 of the full rate on the 14-bit two-lane build.

================  =====  =======  =====  =======  ======  =========  ====  =======  ======
Case              Lanes  Sign     B      Settled  Result  Magnitude  B     Settled  Result
================  =====  =======  =====  =======  ======  =========  ====  =======  ======
flat 0-0.373      8      +2.44    675    0.85M    missed  +2.80      643   1.21M    missed
flat 0-0.115      8      +0.65    572    0.31M    met     +0.47      633   1.15M    met
flat 0-0.05       8      +0.46    704    0.30M    met     +0.01      704   0.27M    met
flat 0.02-0.08    8      +0.63    702    0.79M    met     +0.47      702   1.15M    met
flat 0.15-0.35    8      +4.15    1007   0.98M    missed  +2.29      740   1.27M    missed
flat 0.40-0.48    8      +0.30    1743   0.39M    met     +0.08      1755  0.80M    met
white             8      +6.01 e  797    0.02M    missed  +4.55 e    699   0.02M    missed
bw 0-0.28         8      +3.04    687    0.82M    missed  +1.71      658   1.27M    missed
bw 0-0.45         8      +4.27    799    1.01M    missed  +2.40      694   0.68M    missed
tone low          8      -16.46   0      1.40M    met     -19.75     0     0.85M    met
tone high         8      -6.68    0      1.34M    met     -22.70     0     0.96M    met
tone, noise       8      +2.99    647    1.09M    missed  +1.09      739   1.15M    met
0.15-0.35, no bw  8      +2.67    226    0.91M    missed  +0.55      35    1.27M    met
flat 0-0.373      2      +6.67    1961   1.21M    missed  +6.13      1753  -        missed
flat 0-0.115      2      +0.93    1441   0.83M    met     +1.03      1491  0.31M    met
flat 0-0.05       2      +0.09    1743   1.09M    met     +0.10      1743  0.36M    met
flat 0.02-0.08    2      +0.54    1737   0.90M    met     +0.57      1737  0.33M    met
flat 0.15-0.35    2      +1.76    1767   1.77M    missed  +2.41      1767  1.15M    missed
flat 0.40-0.48    2      +0.21    3452   0.30M    met     +0.22      3539  0.28M    met
white             2      +8.31 e  2278   0.02M    missed  +9.76 e    1815  0.02M    missed
bw 0-0.28         2      +3.88    1431   1.34M    missed  +6.90      1706  1.59M    missed
bw 0-0.45         2      +2.44    1295   0.99M    missed  +7.50      1724  -        missed
tone low          2      -16.99   0      1.40M    met     -32.39     0     0.63M    met
tone high         2      -13.08   0      1.40M    met     -19.88     0     1.34M    met
tone, noise       2      +3.46    2113   0.31M    missed  +7.83      1825  -        missed
low14             2      -0.35    1744   1.01M    met     -0.38      1744  1.90M    met
flat 0-0.373      16     +7.91    3760   0.79M    missed  +5.08      4074  1.21M    missed
flat 0-0.115      16     +10.63   4398   1.02M    missed  +6.83      4039  1.40M    missed
flat 0-0.05       16     +8.25    4051   1.09M    missed  +6.44      4051  1.90M    missed
flat 0.02-0.08    16     +11.17   4041   1.15M    missed  +5.78      4041  1.96M    missed
flat 0.15-0.35    16     +6.81    5903   0.82M    missed  +3.24      4061  1.21M    missed
flat 0.40-0.48    16     +2.50    10156  0.54M    missed  +0.40      9426  1.02M    met
white             16     +5.10 e  4274   0.02M    missed  +6.37 e    4277  0.02M    missed
bw 0-0.28         16     +12.23   4094   0.99M    missed  +8.30      3971  1.21M    missed
bw 0-0.45         16     +5.71    3737   0.82M    missed  +3.41      4176  1.02M    missed
tone low          16     -9.35    0      1.40M    met     -19.71     0     0.96M    met
tone high         16     -5.32    0      1.46M    met     -19.50     0     1.21M    met
tone, noise       16     +5.06    4100   0.43M    missed  +3.02      4282  1.15M    missed
0.15-0.35, no bw  16     +5.61    1859   0.88M    missed  +4.61      210   1.34M    missed
================  =====  =======  =====  =======  ======  =========  ====  =======  ======

In sign mode the cases on which B is frozen at eight lanes (noise over 0 to
0.05 and 0.02 to 0.08, the tones) and noise over 0 to 0.115 and 0.40 to 0.48
meet the targets at eight and two lanes, low14 meets them, and the tones
meet them at sixteen lanes. Noise over 0 to 0.373 at two lanes ends 6.67 dB
above the optimum, against 0.74 dB before the net-B weights (section 9.4).
In magnitude mode the same cases meet the targets at eight and two lanes, as
do the tone followed by noise and noise over 0.15 to 0.35 without bandwidth
mismatch at eight lanes and noise over 0.40 to 0.48 and the tones at sixteen
lanes (19.71 and 19.50 dB below the optimum, section 9.1). The misses are
listed with their reasons in section 10.

The other builds, the input level sweep and the long runs (2^23 words) were
run in both modes as goals, with the results below. Their settling is not
held, and noise over 0.02 to 0.08 must reduce the spur by 20 dB on every
build. The level-c cases set the input so that the leading-one factor c of
the block power is 1.05 to 1.95, and level-over is -11 dBFS.

===============  =====  ======  ====  =======  ======  =========  ====  =======  ======
Case             Lanes  Sign    B     Settled  Result  Magnitude  B     Settled  Result
===============  =====  ======  ====  =======  ======  =========  ====  =======  ======
band-b2w8c14     2      +0.16   28    0.16M    missed  +0.07      22    0.13M    missed
low-b2w8c14      2      -1.50   27    0.16M    met     +0.18      27    0.13M    met
tone-b2w8c14     2      -0.11   0     1.96M    met     -11.42     0     1.52M    met
band-b16w8c14    16     +0.75   63    0.16M    missed  +1.16      63    0.13M    missed
low-b16w8c14     16     +0.81   63    0.14M    met     +1.42      63    0.13M    met
tone-b16w8c14    16     -2.50   0     -        met     +0.14      0     1.96M    met
band-b4w14c20    4      +0.52   2904  0.87M    met     +0.52      2904  0.31M    met
low-b4w14c20     4      +0.08   2910  0.61M    met     +0.10      2910  0.30M    met
tone-b4w14c20    4      -16.92  0     1.40M    met     -27.47     0     0.47M    met
level-30         8      +1.02   702   0.28M    met     +0.21      702   0.27M    met
level-24         8      +0.32   702   0.31M    met     +0.99      702   0.38M    met
level-20         8      +0.67   702   0.77M    met     +0.33      702   0.71M    met
level-c1.05      8      +0.79   702   1.09M    met     +0.83      702   1.15M    met
level-c1.30      8      +0.99   702   1.09M    met     +0.90      702   1.15M    met
level-c1.55      8      +1.14   702   1.09M    met     +0.70      702   1.21M    met
level-c1.80      8      +1.22   702   1.09M    met     +0.90      702   1.21M    met
level-c1.95      8      +1.26   702   1.15M    met     +0.84      702   1.21M    met
level-over       8      +1.44   702   1.21M    met     +1.53      702   1.21M    met
tone-30          8      -0.46   0     1.96M    met     -5.29      0     -        met
tone-20          8      -6.38   0     1.96M    met     -2.02      0     1.96M    met
tone-10          8      -23.38  0     0.36M    met     -26.28     0     0.63M    met
long-band-8      8      +0.19   702   0.94M    met     +0.54      702   1.46M    met
long-low-8       8      +0.32   704   0.30M    met     +0.02      704   0.27M    met
long-tone-8      8      -16.83  0     1.46M    met     -32.84     0     0.85M    met
long-level-30.0  8      +1.19   702   0.28M    met     +0.25      702   0.27M    met
long-level-12.2  8      +0.35   702   1.27M    met     +1.45      702   7.16M    met
===============  =====  ======  ====  =======  ======  =========  ====  =======  ======

The 8-bit builds meet the residual figure on noise over 0.02 to 0.08 but
reduce the spur by 2.72 dB (b2w8c14) and 2.95 dB (b16w8c14) in sign mode and
by 2.81 and 2.54 dB in magnitude mode, which is why those rows miss (section
10). At -30 dBFS the engine adapts (1.02 dB above the optimum in sign mode
and 0.21 dB in magnitude mode), while the former design froze every block
there as coherent.

The coherent case (noise with a tone at fs/16 on a converter without
mismatch) froze every block in both modes. With one lane's B started 512 LSB
from the others on a converter without mismatch, B stayed frozen in every
block over 0 to 0.08 of the full rate, while over 0 to 0.28 the lane's B
errors did not point toward the others in enough blocks (z of 0.6 and -0.3
in sign mode, 2.5 and -0.8 in magnitude mode, against 3 required), so the
wideband cases miss.

The gain-step cases (gainstep) reproduce the closed-loop gain test of the
top-level testbench on the C model: a converter without mismatch but one
lane's gain, off by +1% or -1%, eight block-periodic tones over 0.01 to 0.15
of the full rate at full scale / 8 rms, blocks of 2^10 words in both gears,
the gear change after 40 updates and 2^16 words in all. The gate runs four
cases, each on one draw of the tones: lanes 5 (+1%) and 2 (-1%) stepped at
eight lanes, lane 11 (-1%) on b16w14c20 and lane 1 (+1%) on b2w14c20. A case
is met when G of the stepped lane, less the mean of the others, ends within
0.1% of its least-squares value, G of every other lane within 0.1% of their
mean, and the coefficient spur falls by 20 dB. The net-B weights of section
5.3.6 were made for these cases. With them all four meet in sign mode: G of
the stepped lane ends 0.006% to 0.080% from its least-squares value, the
other lanes within 0.077% of their mean, and the coefficient spur falls by
26.1 to 37.7 dB. In magnitude mode all four meet as well, with G of the
stepped lane 0.006% to 0.034% from its value, the other lanes within 0.024%
of their mean and the coefficient spur 27.4 to 51.1 dB lower. Before the
net-B weights every case missed, with G of the stepped lane 0.31 to 0.36%
short of its value in sign mode.

The input level of the default build was swept on noise over 0.02 to 0.08
from -30 dBFS rms to -12.2 dBFS rms, the highest level at which no sample of
the record reaches full scale (overrange starts at -12.1 dBFS), and on the
tone from -30 to -1 dBFS. The points from -14.8 to -12.2 dBFS step the
leading-one factor c = P/2^L(P) from 1.04 to 1.93. The point at -11 dBFS has
overrange and is reported without a target. The last two rows are runs of
2^23 words, which show the steady state. The figures below are those of the
sign-mode run of ``make gate`` on the final design, including the -16 dBFS
and -1 dBFS rows of the main list.

=================  =====  ====  =========  =========================  ======  =======
Input              dBFS   c     Overrange  Spur before/after/optimum  Excess  Settled
=================  =====  ====  =========  =========================  ======  =======
noise              -30.0  1.14  0          -11.2 / -41.5 / -42.5      +1.02   0.28M
noise              -24.0  1.23  0          -17.2 / -48.8 / -49.1      +0.32   0.31M
noise              -20.0  1.26  0          -21.2 / -52.7 / -53.4      +0.67   0.77M
noise              -16.0  1.59  0          -25.2 / -56.8 / -57.5      +0.63   0.79M
noise              -14.8  1.04  0          -26.3 / -57.8 / -58.6      +0.79   1.09M
noise              -13.9  1.28  0          -27.2 / -58.6 / -59.6      +0.99   1.09M
noise              -13.1  1.53  0          -28.0 / -59.2 / -60.3      +1.14   1.09M
noise              -12.5  1.78  0          -28.6 / -59.8 / -61.0      +1.22   1.09M
noise              -12.2  1.93  0          -29.0 / -60.1 / -61.3      +1.26   1.15M
noise              -11.0  1.25  10         -30.1 / -61.1 / -62.5      +1.44   1.21M
tone               -30.0  1.01  0          -11.2 / -48.5 / -48.0      -0.46   1.96M
tone               -20.0  1.26  0          -21.2 / -68.8 / -62.4      -6.38   1.96M
tone               -10.0  1.58  0          -31.0 / -103.7 / -80.4     -23.38  0.36M
tone               -1.0   1.57  0          -38.8 / -106.3 / -89.8     -16.46  1.40M
noise, 2^23 words  -30.0  1.11  0          -11.2 / -41.3 / -42.5      +1.19   0.28M
noise, 2^23 words  -12.2  1.93  0          -28.9 / -61.0 / -61.3      +0.35   1.27M
=================  =====  ====  =========  =========================  ======  =======

The coefficient spur of the engine changes little with the input level,
because the normalized errors are relative to P and only their signs are
used, while the optimum at the output is set by the 12-bit quantization and
falls by 1 dB per dB of level. From -20 dBFS up the engine leaves -63.3 to
-66.0 dBc of coefficient spur after 2^21 words, with G 290 to 342 LSB rms
and S 440 to 669 LSB rms from the optimum, so the excess rises with the
level, to 1.26 dB at -12.2 dBFS. After 2^23 words at -12.2 dBFS the
coefficient spur is -72.3 dBc (G 141 and S 183 LSB rms from the optimum)
and the excess 0.35 dB.

No block of the sweep was frozen as coherent. The raw lane means carry the
converter's own offsets, which in the drawn mismatch (seed kestrel) lie
0.92% of full scale apart, below the spread limit of 1.56% (section 5.4) at
every level.

At -30 dBFS the coefficients are also coarser: K is 95 LSB (0.09 output
LSB) from the optimum and G 1151 LSB after 2^21 words, against 17 and 316
LSB at -16 dBFS. The statistics are taken from the rounded output, and the
input is an integer, so the output of a lane is a staircase in K with steps
of one LSB, smoothed only by the spread of G*x, S*(x_n - x_p) and B*(x_n +
x_p), which is a fraction of an LSB at a signal of 46 LSB rms. On the record
of the long run, raising K of lane 0 by 64 LSB (1/16 output LSB) moved that
lane's output mean by 0.98 LSB, and raising G by 512 LSB moved its power by
1.3% instead of 0.2%. The engine balances the lane means on that staircase,
which can leave K up to half an output LSB from the least-squares value. The
long run at -30 dBFS ends 1.19 dB above the optimum after 2^23 words (G 1331
LSB rms from it), against 1.02 dB after 2^21 words. Taking the statistics
from the exact sum with a few fraction bits kept, in place of the rounded
output, would remove the staircase.

9.3 Targets on the RTL
----------------------

The customer's targets are measured on the RTL by replaying cases of the
gate through the top-level testbench from reset (``make targets``), 3 x 2^20
words each (2^23 for the bandwidth case), with the C model checking every
output word. The sixteen-lane tones in magnitude mode (cases q and r) run
2^21 words, as on the gate. The spur after adaptation is measured on the
last 2^16 words. Settling is measured on consecutive windows of 2^16 words:
a case has settled at the end of the first window after which every window
stays within 1 dB of its steady level, the median of the windows past 2^21
words (the last quarter for the bandwidth case and for cases q and r). The spur of a tone keeps falling
below the optimum, so its steady level is not defined by the run, and a
tone has settled once every window stays within 1 dB of the higher of the
optimum and that median. The targets apply to the default build, and the
other builds are held to them as goals.

The cases and their figures on the final design are listed below. The
magnitude-mode cases pass ``+magnitude=1`` to the testbench's measure test,
and count only when the test reports the mode in its log. The spur figures
are in dBc and the excess is the residual spur against the optimum (target
1.5 dB). The reduction applies to the noise over 0.02 to 0.08 at every
level (cases a, d, e, g, i, n and p, target 20 dB). Settling is given in
units of 2^20 words (M), so its target of 2^21 words is 2M.

=====  =========  =============================  =====  ============================  =======  =========  =======  ========  ================
Case   Build      Input                          Mode   Spur before/after/optimum     Excess   Reduction  Settled  Good      Targets
=====  =========  =============================  =====  ============================  =======  =========  =======  ========  ================
a      default    noise 0.02-0.08                sign   -25.14 / -56.86 / -57.42      +0.56    31.72      1.125    12 of 12  met
b      default    noise 0-0.05                   sign   -25.17 / -56.23 / -56.41      +0.18    -          0.375    12 of 12  met
c      default    tone at -1 dBFS                sign   -38.84 / -106.41 / -89.80     -16.61   -          1.438    12 of 12  met
d      default    noise at -30 dBFS              sign   -11.18 / -42.47 / -42.48      +0.01    31.29      1.938    12 of 12  met
e      default    noise at -12.2 dBFS            sign   -28.93 / -60.05 / -61.28      +1.23    31.12      1.250    12 of 12  met
f      default    tone at -10 dBFS               sign   -31.00 / -104.07 / -80.35     -23.72   -          0.375    12 of 12  met
g      b16w14c20  noise 0.02-0.08                sign   -28.86 / -57.49 / -67.55      +10.06   28.62      1.438    12 of 12  residual missed
h      b16w14c20  tone at -1 dBFS                sign   -40.46 / -119.18 / -109.25    -9.93    -          1.688    12 of 12  met
i      b2w8c14    noise 0.02-0.08                sign   -27.64 / -30.99 / -30.51      -0.48    3.35       0.188    12 of 12  reduction missed
j      b2w8c14    tone at -1 dBFS                sign   -42.35 / -50.47 / -49.93      -0.53    -          1.125    12 of 12  met
k      default    bandwidth alone, noise 0-0.45  sign   -54.22 / -58.13 / -61.78      +3.65    -          2.188    32 of 32  both missed
l      default    noise 0-0.373                  sign   -30.59 / -56.85 / -59.10      +2.25    -          0.938    12 of 12  residual missed
m      default    tone at -1 dBFS                mag.   -38.84 / -121.86 / -89.80     -32.06   -          0.875    12 of 12  met
n      default    noise 0.02-0.08                mag.   -25.14 / -56.78 / -57.42      +0.64    31.64      1.250    12 of 12  met
o      b2w14c20   tone at -1 dBFS                mag.   -42.29 / -135.92 / -103.90    -32.02   -          0.438    12 of 12  met
p      b2w14c20   noise 0.02-0.08                mag.   -27.76 / -75.59 / -76.19      +0.60    47.82      0.375    12 of 12  met
q      b16w14c20  tone at -1 dBFS                mag.   -40.46 / -128.95 / -109.25    -19.70   -          1.000    8 of 8    met
r      b16w14c20  high tone at -1 dBFS           mag.   -34.72 / -128.49 / -109.00    -19.50   -          1.188    8 of 8    met
=====  =========  =============================  =====  ============================  =======  =========  =======  ========  ================

Of the 61 figures, 5 miss their targets: the residual of cases g, k and l,
the reduction of case i and the settling of case k. Every magnitude-mode
case meets the targets. The good column counts the good blocks among the
qualified blocks of the last quarter, and a case meets it only when every
one is good (the reset GOOD_BOUND of section 7).

On the former design (B driven from D) the same target measured cases a to
k only. There the noise at -30 dBFS froze every block (+31.30 dB), the tone
at -10 dBFS settled after 2.25M words, b16w14c20 ended +10.75 dB above the
optimum on noise and +6.64 dB on the tone, b2w8c14 reduced the spur by
5.2 dB and its tone settled after 2.31M words, and case k ended +2.82 dB
above the optimum after 2.56M words. The final design meets cases d, f, h
and j, which the former missed, and case e at +1.23 dB against +1.33 dB
then. Cases a and b end further above the optimum than before (+0.48 and
+0.12 dB then), still within the target, and case k ends 0.83 dB further
above it while settling sooner.

9.4 Evaluation of the three revisions
-------------------------------------

The B estimate of section 5.3 was revised three times on the gate. The first
revision drove B from the gradient of the power, pair and far sums and kept
the former e_s with the step shift L(s_gain) - EF + 6, the S cap at every
step, the alternating B hold at lag 2 under its own threshold and
B_SENS_SHIFT at 10. The second drives S from the gradient on the gain-free
pair difference with the row bound s_row, caps the S step only above
2^QINIT, holds the alternating B at lag 3 only, sets B_SENS_SHIFT to 4, and
changes the reset gears of section 9.1. The third drives B by its weights
net of G (section 5.3.6), as the final design does. The figures below were
taken when each revision was made. Those of the final design, after the
later changes to the degenerate test, the far term of e_s, the guard and the
magnitude-mode S bound, are given in section 9.2. The excess of the first
two on the main list is given below (``make gate`` and
``make gate GATE_OPTIONS=--magnitude``, same draw and records).

==============  =======  =======  =======  =======  =======  =======  ========  ========
Lanes, mode     8, sign  8, sign  8, mag.  8, mag.  2, sign  2, sign  16, sign  16, sign
Case            first    second   first    second   first    second   first     second
==============  =======  =======  =======  =======  =======  =======  ========  ========
flat 0-0.373    +3.14    +3.49    +6.58    +3.65    +0.66    +0.74    +8.90     +8.38
flat 0-0.115    +0.52    +0.82    +2.08    +0.63    +0.19    +0.18    +11.73    +10.54
flat 0-0.05     +0.27    +0.38    +0.68    +0.29    +0.09    +0.09    +4.64     +8.25
flat 0.02-0.08  +0.68    +1.06    +2.79    +0.69    +0.55    +0.54    +11.95    +11.17
flat 0.15-0.35  +4.86    +3.55    +6.42    +2.12    +1.51    +1.76    +9.83     +6.95
flat 0.40-0.48  +0.27    +0.45    +1.18    +0.09    +0.16    +0.17    +2.70     +2.04
white           +5.81 e  +5.79 e  +8.24 e  +9.05 e  +4.08 e  +4.43 e  +5.70 e   +5.81 e
bw 0-0.28       +3.21    +3.19    +4.63    +2.01    +4.91    +4.87    +13.70    +12.90
bw 0-0.45       +4.57    +4.78    +4.47    +2.42    +15.06   +15.02   +6.55     +6.50
tone low        -26.16   -15.70   -28.43   -28.84   -28.52   -16.99   +32.38    -9.35
tone high       +6.33    -13.01   +3.66    -26.46   -29.65   -13.08   +54.82    -5.32
tone, noise     +3.09    +2.91    +3.85    +1.09    +6.15    +6.00    +5.13     +5.29
==============  =======  =======  =======  =======  =======  =======  ========  ========

The excess of the third revision on the same cases follows, with the second
repeated for comparison.

==============  =======  =======  =======  =======  =======  =======  ========  ========
Lanes, mode     8, sign  8, sign  8, mag.  8, mag.  2, sign  2, sign  16, sign  16, sign
Case            second   third    second   third    second   third    second    third
==============  =======  =======  =======  =======  =======  =======  ========  ========
flat 0-0.373    +3.49    +2.79    +3.65    +3.19    +0.74    +6.67    +8.38     +7.91
flat 0-0.115    +0.82    +1.07    +0.63    +0.77    +0.18    +0.93    +10.54    +10.63
flat 0-0.05     +0.38    +0.38    +0.29    +0.29    +0.09    +0.09    +8.25     +8.25
flat 0.02-0.08  +1.06    +1.06    +0.69    +0.69    +0.54    +0.54    +11.17    +11.17
flat 0.15-0.35  +3.55    +4.11    +2.12    +2.09    +1.76    +1.76    +6.95     +6.81
flat 0.40-0.48  +0.45    +0.58    +0.09    +0.10    +0.17    +0.21    +2.04     +2.50
white           +5.79 e  +5.72 e  +9.05 e  +4.88 e  +4.43 e  +8.31 e  +5.81 e   +5.10 e
bw 0-0.28       +3.19    +2.84    +2.01    +2.01    +4.87    +3.88    +12.90    +12.23
bw 0-0.45       +4.78    +4.71    +2.42    +1.99    +15.02   +2.44    +6.50     +5.71
tone low        -15.70   -15.70   -28.84   -28.84   -16.99   -16.99   -9.35     -9.35
tone high       -13.01   -13.01   -26.46   -26.46   -13.08   -13.08   -5.32     -5.32
tone, noise     +2.91    +2.55    +1.09    +1.10    +6.00    +3.46    +5.29     +5.06
==============  =======  =======  =======  =======  =======  =======  ========  ========

The second revision met the targets on the high tone at eight lanes in both
modes and on both tones at sixteen lanes in sign mode, where the cap at
every step had moved the smooth skew patterns by a few percent of their
error per block. Magnitude mode at eight lanes gained 0.4 to 4.3 dB on every
noise case but white noise and met noise over 0 to 0.115 and 0.02 to 0.08
and the tone followed by noise, because its tracking gear removes in about
16 blocks the error that acquisition left.

The third revision leaves every case on which B is frozen unchanged, the
tones included, since the net weights only change how B moves. It meets
every gain-step case (section 9.2), which the second revision missed. In
sign mode at eight lanes it gains 0.35 to 0.70 dB on noise over 0 to 0.373,
bandwidth mismatch alone over 0 to 0.28 and the tone followed by noise,
loses 0.25 and 0.56 dB on noise over 0 to 0.115 and 0.15 to 0.35, and moves
the other cases by 0.13 dB at most. At two lanes it gains 0.99 and 12.58 dB
on bandwidth mismatch alone and 2.54 dB on the tone followed by noise, and
loses 0.75 dB on noise over 0 to 0.115 (still met) and 3.88 dB on white
noise. At sixteen lanes it gains 0.14 to 0.79 dB on six noise cases, loses
0.46 dB on noise over 0.40 to 0.48 and moves the others by 0.09 dB at most.
In magnitude mode at eight lanes it gains 4.17 dB on white noise and 0.43
and 0.46 dB on bandwidth mismatch alone over 0 to 0.45 and noise over 0 to
0.373, moves the other cases by 0.14 dB at most, and now meets noise over
0.15 to 0.35 without bandwidth mismatch (0.49 dB above the optimum, B 37 LSB
rms from its least-squares value against 64).

Noise over 0 to 0.373 at two lanes broke with the net-B weights. In sign
mode it ends 6.67 dB above the optimum with B 1961 LSB rms from its
least-squares value, against 0.74 dB and 67 LSB on the second revision. B is
frozen in no block of that case, and the cause has not been found.

The reasons of the misses that remain are these.

* Wideband noise at every lane count (noise over 0 to 0.373, 0.15 to 0.35,
  white noise, bandwidth mismatch alone and the tone followed by noise): at
  the least-squares bank the lanes' own correlations at lags 2 and 3 are not
  equal (section 10), so the point where every lane error is zero is not the
  least-squares bank. B settles 647 to 1007 LSB rms from its least-squares
  value at eight lanes in sign mode, and G and S settle where the lanes'
  powers and pair sums are equal for that B. The net weights do not move
  that point (section 5.3.6). On an intermediate model with the former e_s,
  a far weight scaled down by 2^2, 2^4 and 2^9 left B 1095 to 1115 LSB from
  its least-squares value on noise over 0 to 0.373 at eight lanes (1036
  without) and moved it further on 0.15 to 0.35 (1586 to 2761 against 1126
  LSB), so no weighting of the far errors was kept. B_DET_SHIFT at 4 and 6
  changed nothing there.
* Sixteen lanes on noise: S ends 3738 to 9271 LSB rms and G 1378 to 4109 LSB
  rms from the optimum in sign mode. e_s sees a smooth skew pattern with
  0.15 of the weight of the alternating one, the tracking gear has about 16
  blocks within 2^21 words, and the block means carry the input near
  multiples of fs/16 into K. Lower tracking floors of S made no difference
  on an intermediate model.
* Magnitude mode at sixteen lanes on the tones: they end 32.61 and 44.99 dB above the optimum, as on the second revision, with S 486 and 1530 LSB rms from it. The magnitude step is proportional to e_s with the gain of the alternating pattern, so a smooth pattern moves 26 times slower than the alternating one, and the shift cannot go below 0. The sign-mode step does not have this limit because its cap does not act below 2^QINIT.
* Noise over 0.15 to 0.35 at two lanes (1.76 dB in sign mode): B is frozen
  in every block with B_SENS_SHIFT at 4, where the first revision froze 68 of
  79 blocks and ended 1.51 dB above the optimum.
* Noise over 0 to 0.373 at two lanes: the net-B weights, as above.

10. Known limitations
=====================

The limitations of the final design are listed below, each with its best
figure, the make target that measured it and its reason. The RTL figures are
those of ``make targets`` (section 9.3), the C-model figures those of
``make gate`` and ``make gate GATE_OPTIONS=--magnitude`` (section 9.2), and
the test results those of ``make test`` and ``make long-test``.

* Wideband noise and bandwidth mismatch alone. With bandwidth mismatch alone
  over 0 to 0.45 of the full rate the RTL ends 3.65 dB above the optimum and
  comes within 1 dB of its steady level only after 2.188M words (case k),
  and noise over 0 to 0.373 ends 2.25 dB above it (case l). At the
  least-squares 3-tap bank the lanes' own correlations at lags 2 and 3 are
  not equal on such inputs, while those at lags 0 and 1 are. From the lane
  responses of the gate's draw, their rms spread over the lanes is 9.0e-4
  and 1.9e-4 of the power on noise over 0 to 0.373 at eight lanes, 1.8e-4
  and 3.2e-4 with bandwidth mismatch alone over 0 to 0.28, and 6.9e-5 and
  4.1e-4 at two lanes over 0 to 0.45, against 4e-6 or less at lags 0 and 1.
  The errors of section 5.5 are therefore zero away from the least-squares
  bank, and G and S settle where the lanes' powers and pair sums are equal
  for the B that is reached. The statistics of section 4 cannot meet the 1.5
  dB figure on these inputs with these errors. On the gate the same inputs
  end 2.44 to 4.27 dB above the optimum at eight lanes in sign mode (white
  noise 6.01 dB in its interleaving error), with B 647 to 1007 LSB rms from
  its least-squares value (``make gate``), and 1.71 to 2.80 dB in magnitude
  mode (white noise 4.55 dB). Without bandwidth mismatch noise over 0.15 to
  0.35 still ends 2.67 dB above the optimum in sign mode, with B 226 LSB rms
  from its least-squares value against 64 (met in magnitude mode with B at
  35 LSB, and B at 1859 and 701 LSB against 256 at sixteen lanes), because B
  moves only in the lag-3 blocks, where the far sums observe it through the
  front end's tilt alone. With one lane's B started 512 LSB from the others
  on a converter without mismatch (noise over 0 to 0.28), the lane's B
  errors do not point toward the others in enough blocks (z of 0.6 and -0.3
  in sign mode and 2.5 and -0.8 in magnitude mode, against 3).
* Two lanes on noise over 0 to 0.373. The gate ends 6.67 dB above the
  optimum in sign mode and 6.13 dB in magnitude mode, with B 1961 LSB rms
  from its least-squares value (``make gate``, section 9.4). This is a
  blind limit of the noise record, not of the mismatch. At two lanes B is
  seen apart from G only in the lag-2 sums (section 5.3.6). From the lane
  responses of the draw the lanes' correlations at the least-squares bank
  agree within 7e-8, 5e-7 and 1.5e-5 of the power at lags 0, 1 and 2, so the
  errors are zero there, but on the gate's 2^21-word record they differ by
  1.3e-3, 6.2e-4 and 1.0e-3, the noise's own lane content. The bank that
  zeroes the errors on that record lies 1600 LSB of B from the least-squares
  bank and ends 2.7 dB above the optimum, and one LSB of B moves the net B
  error by 5.3e-7 of the power against a block noise of 4.3e-3 at 2^14
  words, so the record locates B to about 700 LSB rms at best. These figures
  come from traces of the gate's case on the C model, outside the make
  targets. The 0.74 dB before the net-B weights came from the draw: with the
  plain gradient B closed on two of six mismatch draws and ended 1900 to
  3417 LSB away on the others.
* Sixteen lanes (b16w14c20) on noise. Noise over 0.02 to 0.08 ends 10.06 dB
  above the optimum on the RTL (case g). At sixteen lanes the block means
  carry the input near multiples of fs/16 into e_k (1825 LSB rms of K on the
  former design), and e_s sees a smooth skew pattern with 0.15 of the weight
  of the alternating one. Raising the K floors at sixteen lanes, which the
  reset gears now do, took the gate case from 10.87 to 7.89 dB above the
  optimum on the former design, and G and B add about 6 dB more. K averaging
  and longer blocks were worse. The input's own lane-mean content over 2^21
  words is 382 LSB rms, which puts the 1.5 dB goal out of reach of a blind K
  within 2^21 words. The tones meet the targets in sign mode (case h, 9.93
  dB below the optimum). On the gate every noise case at sixteen lanes
  misses in sign mode (2.50 to 12.23 dB above the optimum), with S 3738 to
  9271 LSB rms from it (``make gate``), and in magnitude mode every one but
  noise over 0.40 to 0.48 (3.02 to 8.30 dB above). The magnitude-mode S
  bound and acquisition span of section 9.1 took noise over 0 to 0.05 from
  2.90 to 6.44 dB above the optimum in magnitude mode, with S 7856 LSB rms
  from it.
* One lane's gain step at sixteen lanes. The gain-step goal of section 9.2
  for the other lanes (G within 0.1% of their mean) is shown there only on
  the one draw that the gate runs, with the other lanes within 0.075% of
  their mean (``make gate``). Other draws at sixteen lanes can miss it, with
  the lanes next to the stepped one outside 0.1% of the others' mean, and
  none of them is run.
* The 8-bit builds reduce the spur on noise over 0.02 to 0.08 by 3.35 dB on
  b2w8c14 (case i) against the 20 dB goal, while the residual lies 0.48 dB
  below the optimum. The least-squares bank of an 8-bit build is never 20 dB
  below the uncorrected error before the input clips (2.4 dB at -18 dBFS
  rms, 6.4 dB at -12, 10.6 dB at -10 and 15.7 dB at -8, and the eight tones
  of the ``loop`` test clip from about -11 dBFS). The ``loop`` runs of these
  builds are therefore held to a residual within 1.5 dB of the least-squares
  bank's (verification plan). Three of them still fail (``make test``), with
  G or S of some lanes on the wrong side of a mismatch below the output's
  resolution. On the gate the reduction is 2.72 dB on b2w8c14 and 2.95 dB on
  b16w8c14 in sign mode and 2.81 and 2.54 dB in magnitude mode
  (``make gate``).
* Within one block the coherent test cannot tell a DC alias from a converter
  offset. With offsets at the +-0.5% bound a tone at fs/LANES is caught only
  from -31.1 dBFS at eight lanes and -31.7 dBFS at sixteen lanes (section
  5.4), and a weaker one is taken for an offset and removed from the output
  by K. The tone of review finding S1 (a tenth of the noise power) is
  therefore caught at sixteen lanes only from -21.7 dBFS up. A converter
  with larger offsets than specified needs a lower MEAN_SHIFT, or every
  block is frozen as coherent.
* Tones near fs/LANES and its non-zero multiples. Each lane mean of such a
  tone keeps the partial cycle of its beat (section 5.4), and K takes it for
  an offset. ``make gate GATE_OPTIONS=--near`` runs one tone at -1 dBFS near
  fs/LANES and near fs/2, at the reset settings in sign mode. Four to
  sixteen lanes get two of the gate's mismatch draws. Two lanes get 16
  draws, each with its own tone phase, and the first four again with every
  lane offset equal to lane 0's. The runs count K as lost where the offset
  part of the output spur falls by less than 20 dB, leaving out the runs
  with equal offsets. K is lost most where the beat advances by a whole
  number of cycles per block period (N + 128 words) and leaves about half a
  cycle in each acquisition block. At n = 14 these are the lobe peaks
  d = (129 j + 64) / (16512 * LANES) for j = 0, 1 and so on. The table below
  gives the least drop of the offset spur in dB over the runs at each peak.

  =========  ======  =====  =====  =====  =====
  Build      j = 0   j = 1  j = 2  j = 3  j = 4
  =========  ======  =====  =====  =====  =====
  b2w14c20   -9.5    0.2    4.7    7.7    10.0
  b4w14c20   5.4     15.1   19.9   23.0   25.4
  default    3.6     13.4   18.0   21.1   23.4
  b16w14c20  frozen  14.3   20.1   24.6   28.7
  =========  ======  =====  =====  =====  =====

  On four and eight lanes K is lost at the first three peaks, out to 0.0049
  and 0.0024 of the full rate, and the fourth removes 23.0 and 21.1 dB. At
  sixteen lanes the first peak (0.00024) lies inside the degenerate band, K is
  lost at the second (0.0007), and the third (0.0012) removes 20.1 dB. On
  b2w14c20 K is lost out to j = 8 (15.9 dB at 0.033 of the full rate), the
  furthest peak run. Where the beat advances by half a cycle more than at the
  first three peaks, K removed at least 46.6 dB in every run. Distances
  between the two were not run. On b2w14c20 K is also lost at every whole
  advance from the edge of the band to the first peak (least drops of -13.0 to
  -8.4 dB). On b2w8c14 K removed only 4.6 to 26.1 dB of the offset spur even
  on a control tone far from any multiple, so that build is left out of these
  figures.

  Outside the band and away from fs/2 the image is still corrected, to -89.4
  dBc or below at the near distances on four to sixteen lanes. Near fs/2, S
  is frozen (section 5.3.3) out to 0.002 of the full rate on two lanes,
  0.0029 on four and 0.0034 on eight, and at every distance run on sixteen
  (up to 0.0022). The image there is corrected by G alone and ended at -38
  to -45 dBc on four to sixteen lanes and at -34 to -91 dBc on two. The reset
  tracking gear moves K of the default build by at most 2^2 LSB of K (2^-8
  of an output LSB) per block, and the 15 tracking blocks of a 2^21-word run
  cannot take back an error of several output LSB.

  On two lanes fs/2 is the only such multiple. Each lane there keeps a block
  mean of up to p = A * abs(sin(pi * 2 * d * N)) / (N * sin(pi * 2 * d)) over
  the tone's phase, with A the tone's amplitude at the lanes and N = 2^n. K
  ends near the lane offset plus this mean, whatever the offsets are. The
  offset part of the output then ends near 20 * log10(p / A) + 3 dB, which is
  -39.4 dBc at 0.00048 of the full rate, -43.0 dBc at the first peak (0.00194)
  and -57.0 dBc at the third (0.0098). No b2w14c20 run at a whole advance
  ended above that level by more than 0.1 dB, except one run at 0.00048, 2.8
  dB above it, in which the degenerate test froze every block and the offset
  spur kept its uncorrected level. Where the lane offsets lie within 2p of
  each other, the uncorrected offset spur is below that level, and the output
  can end worse than uncorrected, inside the band and outside it. The table
  below gives, for each distance and advance of the beat in cycles per block
  period, the runs out of 20 that ended above their uncorrected spur and the
  largest rise.

  ==================  ===========  =====================  =====================
  Distance from fs/2  Advance      b2w8c14                b2w14c20
  ==================  ===========  =====================  =====================
  0.0002 (inside)     6.6          3, up to 2.5 dB        10, up to 5.3 dB
  0.0004 (inside)     13.2         none                   none
  0.00048 to 0.00194  16 to 64     3 to 8, up to 8.9 dB   5 to 9, up to 11.5 dB
  0.00195             64.5         1, 1.5 dB              none
  0.0039              128.5        2, up to 0.9 dB        none
  0.0058 to 0.033     193 to 1096  0 to 1, 0.2 dB         none
  ==================  ===========  =====================  =====================

  The distances from 0.00048 to 0.00194 are the whole advances 16, 24 and so
  on up to 64. Every run that ended worse had its lane offsets within 2p of
  each other, except the two b2w8c14 runs at 0.00195 and 0.00586, where p is
  zero and the output rose by 1.5 and 0.2 dB. On b2w14c20 at 0.00048 the runs
  with equal offsets rose by up to 11.5 dB and the others by up to 11.3 dB.

  In blocks of 2^10 words K is lost further from the multiples. In the
  ``near_tone`` run 0.00176 of the full rate from 2*fs/16 on the default
  build each lane mean keeps up to 40 LSB, as much as the lane offsets. K of
  no lane converges and the interleaving error does not fall by 12 dB within
  48 blocks (``make test``). Gain and delay are corrected. The runs of the
  same test near fs/(2*LANES) pass.
* The degenerate band on two and four lanes. The lag conditions freeze a
  tone inside the band in only part of its blocks near DC and fs/2 on two
  lanes, and near the edge of the band at fs/2 on four (section 5.4). With
  one tone at -1 dBFS at 0.0002 and 0.0004 of the full rate from fs/2
  (``make gate GATE_OPTIONS=--near``), 6% to 9% and 46% to 49% of the blocks
  of the run qualified on b2w14c20, 19% to 24% and 71% to 75% on b2w8c14,
  and none and 43% on b4w14c20. The bank adapts in those blocks, and the
  outcome on two lanes is given in the table of the previous item. Tones
  near DC were not run.
* Input on its own interleaving images. No test of section 5.4 catches input
  whose components lie on each other's interleaving images (frequencies
  adding up to, or differing by, a multiple of fs/LANES, such as two equal
  tones at 0.20 and 0.30 of the full rate at eight lanes). Such input makes
  the lane powers and pair sums differ without any mismatch, and the bank
  moves to cancel that content as mismatch, limited by the clamps in force
  and, once a good block has armed it, by the guard. The top-level
  ``revert_again`` test runs these two tones at 0.3 of full scale rms each
  after noise over 0.02 to 0.08 has brought the engine into tracking and a
  good block has armed the guard, with REVERT_COUNT 4, REVERT_BOUND at its
  reset value and GOOD_BOUND at a quarter of its reset value. Every tone
  block lies above REVERT_BOUND, the guard reverts after every fourth bad
  block with armed kept, each revert puts the last-good bank of the noise in
  force, and once the noise returns the interleaving error over the last
  eight blocks ends within 3 dB of its level before the tones. Between two
  reverts the bank takes three updates on the tones, and the test does not
  check the error then. No test runs such input before the guard is armed,
  where only the clamps hold the bank.
* The top-level ``outlier`` tests fail the rule that the other lanes' mean
  moves by at most delta/LANES + 1 LSB at every block, in 12 runs of
  ``make test`` and 2 of ``make long-test`` on every build, although the all-lane means are held. On
  b4w14c20 (seed parsley) the other lanes' mean of B moved 1119.0 LSB
  against 1049.5 in block 21 and that of K 1075.3 LSB against 1025.0 in
  block 31. Model replays on the former design give the reason. Each lane's
  block mean carries the test's input, colored noise with content at
  multiples of fs/LANES, so e_k is mostly noise in blocks of 2^11 words. On
  the default build in magnitude mode (seed thistle) it is 2301 LSB rms per
  block against an outlier error of 3584, and because the others' mean
  settles at exactly delta/LANES, any noise crosses the +1 LSB bound. The
  bound broke in 10 of 10 noise draws on the model alone (worst 711 against
  513), and in 1 of 10 with noise over 0.02 to 0.08 (516.6 against 513). No
  gear setting fixed it (a K SHIFT_MIN of 2 broke it in 8 of 10, blocks of
  2^14 words in 10 of 10), and the K cap at half e_k cannot, since the noise
  is in e_k itself. The test's K offset is 4 output LSB on every build,
  while the input's lane-mean noise in K LSB is about four times larger at
  14 bits (five times with sixteen lanes). On b16w14c20 (seed tarragon) e_k
  then carries 11,979 LSB rms of noise against an outlier error of 3840, K
  moves the right way in 63.9% of blocks and its step stays at the floor. On
  b2w14c20 (seed tansy) the least-squares S difference of the two lanes is
  +0.3 LSB (+0.6 LSB by an independent fit), and the pair error it leaves is
  0.0012 of the power against a block-to-block noise of 0.0049 at 2^11
  words, so the sign updates mostly follow noise. There is no false
  equilibrium, and the two-lane rule stands.
* The outlying lane of the ``outlier`` tests does not close a quarter of
  its distance in S (9 of the 14 failing runs), G (3) or K within the run
  lengths of the verification plan. On this input S is below the blind
  limit of a run of 60 blocks of 2^11 words. With the bank held, the
  outlier's S offset moves its e_s by 0.06 to 0.23 of the block-to-block
  noise of e_s, 0.5 to 2.3 over the whole run, so even a loop that averaged
  e_s over the run and applied the exact correction would end outside 0.75
  of the distance on five of the ten 14-bit runs. Closing a quarter in 95%
  of runs needs about 2^20 to 2^22 words per lane. On the 8-bit builds at
  the test's 16 LSB rms the skew correction of the outlier stays below half
  an output LSB, so the output does not change with S and G is seen only on
  the largest samples. G in magnitude mode (seeds thistle and cumin) follows
  the unclosed B, which looks like G = 1.77 B in the power sums. These
  figures come from replays of the runs' inputs through the C model,
  outside the make targets. Two rule changes were tried on the model, e_s
  without its far term and a fixed magnitude-mode step of G in acquisition,
  and neither closes more runs. The second closes both magnitude-mode G runs
  but loses 9 of 15 magnitude-mode gate cases. Of 48 further draws of the
  test's input the final design closes 20. The former design left 9 of the
  14 runs unclosed as well, behind the first error of the test.
* The top-level ``bandwidth`` tests (6 runs of ``make test`` and 4 of
  ``make long-test``) and ``g3_switch`` tests (4 and 2 runs) fail on every
  build where they run, because G, K or B of a
  lane end away from their least-squares values, for the reason of the first
  item.
* The routed netlist of the default build is proved equal to the RTL with
  the equivalence checker's control rule off (``make pnr``), because with
  the rule on the checker finds no partner in the RTL for the output flop of
  the reset synchronizer and ends without an answer. Glitches and pulses on
  the clock and reset trees are therefore not checked by the proof.
