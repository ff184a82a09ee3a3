..
   ============================================================================
   design_review.rst : review findings and the tests that cover them
   ============================================================================

==========================
Design review findings
==========================

1. Findings
===========

The architecture plan was reviewed for faults in ordinary operation, at
limits, at errors and mode changes, and against its budgets (R1 to R13). A
second review of the plan worked four further cases (S1 to S4). Later changes
of the architecture were each read by a reviewer who had not written them:
the magnitude-mode shift and the common-mode hold (S5 to S11) and
the far statistic with its second bandwidth estimate (B1 to B6 found while it
was designed, B7 to B9 by its review). The review of the revised bandwidth
estimate, which drives every field by the gradient of the lane-to-lane error,
found G1 to G7, the review of the forms that took it found H1 to H7, and
the review of the B weights net of G found J1 to J4, each worked on the C
model and the gate. Defects found at the ports of the released design and
their causes (K1, K2, K6 to K9) changed the degenerate band, the guard's
armed rule, the far term of e_s and the reset guard bounds, and the review
of those changes found K3 to K5 (K4 in the corrector, listed as V15). The
magnitude-mode S bound at sixteen lanes fixed K10, its review found K11 to
K13, and its mutant run K14.
Every finding, its fix and the test or run that covers it are listed below.
Where a later change replaced a fix, the row says so, and the last column
names the tests and runs of the final design with their state. The severity is high where the fault corrupts data or stops
calibration, medium where it degrades a figure or needs an unusual sequence,
and low where only the text or a branch that never acts is wrong.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - B is not observable through the pair sums: S alone can equalize every
       pair sum, after which a symmetric pair error is zero for any B.
     - high
     - B is driven by the lane's own lag product net of its gain part, with
       the sign of the sensitivity D, and freezes when D is small. Replaced
       by the revised bandwidth estimate (G1 to G7), which drives B by its
       gradient over the power, pair and far sums, net of G (design
       specification, section 5.3.6).
     - ``bandwidth`` (top level, lanes differing only in the symmetric outer tap, enabled from reset): B of every lane must reach its least-squares value against the lane mean while K, G and S stay there. It fails on every build and is listed in the known failures. ``chg_error_tb`` checks e_b bit for bit against the model. ``make gate`` cases bw28 and bw45 miss at every lane count (design specification, section 10). The finding is not closed.
   * - R2
     - Normalized errors without fraction bits give 0 or -1 for a 1% gain
       error, so zero-sum errors ratchet every field one way.
     - high
     - Errors carry EF = C + 4 fraction bits, rounded toward zero and
       saturated.
     - ``r2_gain`` (+1% and -1% on one lane, top level) and the error checks of ``chg_error_tb``.
   * - R3
     - G with C - 2 fraction bits is eight times coarser than S and B and
       leaves a single-tone spur 2.8 to 6.3 dB above the optimum.
     - high
     - G holds the deviation from unity with C + 1 fraction bits.
     - ``make gate`` single-tone case: residual spur at or below the least-squares optimum.
   * - R4
     - A step rule of +1 on the same sign and -1 on a change cycles
       (q 2, 3, 2, 3) and random-walks under noise.
     - high
     - q falls on every sign change and rises only after UP_RUN same signs;
       the tracking gear has narrow step bounds.
     - ``chg_adapt_tb``: the sign pattern that cycles a +1/-1 rule settles with UP_RUN 3.
   * - R5
     - Commit then enable in one block overwrites the committed bank before
       it runs, and disabling with an engine swap pending lets a half-written
       software bank go live.
     - high
     - Enable is sampled at the block start and travels with the block;
       shadow writes, commits and clamp writes are refused while the engine
       owns the shadow or a swap is pending.
     - ``r5_enable`` and ``r5_disable`` (top level, every build).
   * - R6
     - Tones at fs/16 and fs/8 of equal amplitude at 8 lanes cancel in the
       raw lag sum, so the block qualifies and K and G run to their clamps.
     - high
     - The degenerate test also runs on the mean-removed sums.
     - ``tones``: fs/16 with fs/8 at 8 lanes and DC with fs/16, no update lands.
   * - R7
     - Output saturation counted as clipping freezes adaptation for good when
       the bank itself saturates the output.
     - medium
     - The clip count uses input overrange only.
     - ``r7_saturation``: a saturating bank on a full-scale input adapts away.
   * - R8
     - From reset no block reaches the good bound for many blocks, so any
       revert count below that reverts to the reset bank forever.
     - high
     - A revert is armed only by a good block since the last reset or
       commit (K2 replaced the disarm at a revert, K5).
     - ``r8_offset``: worst-case offsets converge with the default guard settings and no revert.
   * - R9
     - One pair of guard bounds for both gears is either too tight for
       acquisition or blind in tracking.
     - medium
     - Guard bounds are per gear.
     - ``r9_revert``: a revert in each gear with the default bounds, and a revert and an update on one block.
   * - R10
     - The first bandwidth sign rule, R(L-1) - R(L+1), has the wrong sign at
       16 lanes on noise over 0.02 to 0.08 fs, and never freezes on a tone.
     - high
     - Sign and freeze come from D, formed by cross-multiplication.
       Replaced by the revised bandwidth estimate: B moves by -sign(e_b)
       and freezes on the tests of G3 and G4.
     - ``make gate`` at 2, 8 and 16 lanes: every B update must follow -sign(e_b) between lanes, and a case with one against it fails. B is held on every single tone (design specification, section 9.2).
   * - R11
     - A ratio formed by the leading-one shift is off by a factor in [1, 2)
       and leaves a G term in the bandwidth error.
     - high
     - The bandwidth error is formed by cross-multiplication of normalized
       factors, so its sign is exact.
     - ``make gate`` level sweep (c from 1.04 to 1.93): the coefficient spur stays within -61.9 to -62.9 dBc from -20 dBFS up, while the excess passes 1.5 dB from c = 1.53 in sign mode (design specification, sections 9.2 and 10). ``chg_error_tb`` checks the errors bit for bit.
   * - R12
     - Leakage by (c - nominal) >> LEAK_SHIFT floors, so negative
       coefficients creep up and the common mode drifts.
     - medium
     - Leakage by magnitude, c - sign(c) * (abs(c) >> LEAK_SHIFT).
     - ``chg_adapt_tb``: negative targets held at the smallest step with leakage. ``tracking_long`` (2^25 words in tracking on the long list, a shorter run in CI) checks after every update that the all-lane mean of each field stays within 1 LSB, and ``outlier`` that the other lanes do not follow one lane committed far from them. ``outlier`` fails on every build and is listed in the known failures.
   * - R13
     - Narrowing a clamp while software owns the shadow leaves the banks
       outside the new clamps.
     - medium
     - New clamps take force at the next commit, which saturates the banks.
     - ``r13_clamp`` (clamp narrowed, commit, all banks within the new clamps) and ``make formal`` (clamps over the three banks at every clock, proved at b2w8c14).
   * - S1
     - Noise plus a tone at fs/16 on 8 lanes gives lane powers from 1.0 to
       1.2 with no mismatch, and the degenerate test does not trip, so G
       moves by several percent.
     - high
     - A per-lane alternating-sign sum and the spread of the lane means with
       K added back form a coherent test that freezes the block.
     - ``s1_coherent`` (top level) and the coherent case of ``make gate``: every block frozen.
   * - S2
     - The bandwidth increment sign(eB) * sign(D) raises a B that is too
       high, so the bandwidth loop is positive feedback.
     - high
     - The increment of B is -sign(eB) * sign(D). With D removed (R1), B
       moves by -sign(e_b).
     - ``chg_adapt_tb`` (every shadow write, B included, against the model) and ``make gate`` (every B update follows -sign(e_b) between lanes).
   * - S3
     - For flat noise from 0 to 0.373 fs at 8 lanes D is zero, B freezes and
       the residual spur misses the 3-tap optimum by about 5 dB.
     - medium
     - Not fixed. A second B estimate from far[m] was designed (B1 to B9)
       and then replaced by the revised bandwidth estimate (G1 to G7), which
       still misses on these inputs, because the zero point of the errors
       is not the least-squares bank there. Listed in the design
       specification, section 10.
     - ``make gate`` case flat373-8 (2.79 dB above the optimum in sign mode) and ``make targets`` case l (2.54 dB) measure the miss. Not closed.
   * - S4
     - Uncommitted software values in the shadow bank go live when
       adaptation is enabled, if updates start from the shadow.
     - medium
     - Updates start from the active bank and write all four fields of every
       lane; enabling discards uncommitted writes.
     - ``block_edges``: a shadow write on the start edge of the first enabled block is replaced by the update computed from the active bank.
   * - S5
     - In magnitude mode the increment 2^(q + L(abs(e)) - E_REF) with the
       reset Q_MIN of G and S is several times the needed correction, so
       the loop gain exceeds one and the loop ends in a limit cycle.
     - high
     - In magnitude mode q is a right shift of the error with its own bounds
       per gear (GEAR word 0x1C), whose minimum keeps the gain below one on
       every input (design specification, section 9.1).
     - ``loop`` with ``+magnitude=1`` in ``regress.list``, and ``loop``, ``r2_gain`` and ``r8_offset`` with ``+magnitude=1`` in ``long.list``. ``chg_adapt_tb`` (shift rule against the model). ``make misadjust`` (both modes): -83.7 dBc in sign mode and -65.2 dBc in magnitude mode on the final design.
   * - S6
     - With leakage off the all-lane mean of each field is not observed, so
       it random-walks in sign mode and one outlying lane drags the mean of
       the others toward it.
     - high
     - The engine sums each field's changes over the lanes and removes the
       rounded mean in a hold pass over the shadow bank, carrying the
       remainder to the next block (design specification, section 6.5).
     - ``chg_adapt_tb``: lane sums within LANES/2 of their value at the commit after every block in both modes, and the other lanes' mean within DELTA/LANES + 1 LSB of its start with one lane DELTA away. The long tracking run and the outlier test on the top level belong to the verification plan.
   * - S7
     - In magnitude mode the acquisition SHIFT_MIN of S, set for the worst
       input, leaves S far from its optimum on tones: the tone at eight
       lanes ends 26.4 dB above the optimum with S 566 LSB rms off, and
       noise over 0.02 to 0.08 ends 1.8 dB above.
     - medium
     - None in the design. A SHIFT_MIN of 4 for S acquires the tone
       (-118.5 dBc) but lets an outlying lane's S overshoot (other lanes'
       mean 364.6 LSB against 132.1 in ``outlier`` thistle), so the bound is
       kept and the miss is stated as a limitation (design specification,
       section 10).
     - ``make gate GATE_OPTIONS=--magnitude``. On the final design tone-8, tone-2 and band-8 meet the targets, and the tones at sixteen lanes miss (tone-16 and tonehigh-16, S 486 and 1530 LSB rms from the optimum, design specification, section 10).
   * - S8
     - The gate's B-rule check compared the bank after the hold pass with
       the sign of e_b, so the hold's shift of every lane was counted
       against the rule and the low-band case at eight lanes failed.
     - medium
     - The check is made between lanes, which the hold moves alike: every
       lane that should rise must change by more than every lane that
       should fall.
     - ``make gate``, every case: a B update against the rule between lanes fails the case.
   * - S9
     - A lane held at its clamp makes the hold cancel most of the other
       lanes' moves, so they follow about LANES times slower (470 blocks
       instead of 56 at eight lanes in magnitude mode) or end in a limit
       cycle (sixteen lanes, sign mode).
     - medium
     - A field of which a clamp limited any lane in pass 2 is not corrected
       in that block and keeps its carry (section 6.5).
     - ``chg_adapt_tb`` clamped lane: the other lanes settle within 16 x LANES + 32 blocks in both modes (44 blocks at eight lanes and 95 at sixteen in magnitude mode in the last ``make unit-test``).
   * - S10
     - A revert loaded the last-good bank and cleared the carry, so each
       revert moved the held lane sum by up to LANES/2 and repeated reverts
       let the all-lane mean walk.
     - medium
     - The carry of the active bank is kept at every good decision and
       restored with the last-good bank at a revert (section 6.5).
     - ``chg_adapt_tb`` revert walk: 64 cycles of two good blocks and a revert keep every lane sum within LANES/2 of its value at the commit.
   * - S11
     - Magnitude mode set after reset without a commit starts each field
       from the reset QINIT brought within the shift bounds, not from
       SHIFT_MIN, so on the default build the first steps are up to 8 times
       (K) and 128 times (G, S and B) smaller.
     - medium
     - The reset start is specified (section 6.4). A reload at SHIFT_MIN on
       a change of MAGNITUDE let G of an outlying lane overshoot (other
       lanes' mean 1179 LSB against 656 in ``outlier`` thistle).
     - ``chg_adapt_tb`` magnitude start: the first K step after reset is the one of the reset QINIT within the shift bounds.
   * - B1
     - Cross-lane lag two alone has no sensitivity to B on bands symmetric
       about fs/4 (noise from 0.15 to 0.35 fs), where every odd-lag
       correlation is zero, so B would stay frozen there.
     - medium
     - The far lag steps through 2, 3 and 4, and lag 3 observes B on such
       bands. The engine now alternates lags 2 and 3 (B2) and takes lag 4
       only in wide_sum.
     - ``make gate`` cases mid-8 and mid-16, where B moves in the lag-3 blocks (H2). Both miss (design specification, section 10).
   * - B2
     - The forward and backward products of lane m at lag d weight lanes
       m - d and m + d with half the weight of lane m, so B patterns with
       cos(d * theta) = -1 are not observed: +1, +1, -1, -1 at 8 lanes for
       d = 2, and the alternating pattern for d = 3.
     - medium
     - Lags 2 and 3 alternate, so no pattern is missed by both.
     - Every top-level test compares the far lag and the far sums with the model at each snapshot, and the cover points far_lag_2 and far_lag_3 are hit. ``make gate`` runs flat373 at 8 and 16 lanes.
   * - B3
     - D_far needs the correlation at lag d - 1 or d + 1, which the window
       of lag d does not measure.
     - high
     - The error former holds the lane-averaged far sum of the last
       qualified block of each lag with its block length, rescales it by
       the change of n and forms D_far only when the held values are valid.
       Replaced: each window measures the all-lane sums at lags d - 1 and
       d + 1 itself (near_sum and wide_sum), and nothing is held.
     - Every top-level test compares near_sum and wide_sum with the model at each snapshot, and ``chg_error_tb`` checks the errors formed from them.
   * - B4
     - The far error is noisy: on flat noise from 0 to 0.373 fs at 8 lanes
       its per-block signal-to-noise ratio at 2^14 words is estimated at
       about 0.3, so within 2^21 words B comes only to about 600 LSB of its
       least-squares value, and the skew error is as noisy.
     - medium
     - None yet. Listed as a known issue.
     - ``make gate`` case flat373-8 measures the miss (2.79 dB above the
       optimum in sign mode on the final design) and the spur left by each
       field.
   * - B5
     - With the reset B step bounds (at most 8 LSB per block) B cannot cross
       its range within 2^21 words, so a second estimate alone does not make
       B converge.
     - medium
     - Wider B step bounds. The reset bounds of B are now 2, 11 and 7 in
       acquisition and 0, 3 and 3 in tracking on the default build
       (interface specification, section 5.9), and ``make gate`` runs with
       the reset gears.
     - ``make gate`` bandwidth cases bw28 and bw45: within 1 dB of the steady state in 0.13M to 1.34M words at 2 and 8 lanes in sign mode on the final design, with the excess above the target (design specification, section 9.2).
   * - B6
     - Where the input's own B sensitivity D1 is small but D_far is not
       (noise from 0.40 to 0.48 fs) B is driven in a direction the spur
       hardly sees and wanders.
     - medium
     - None yet. Listed as a known issue.
     - ``make gate`` case high-16 (on the final design B 10,156 LSB rms from
       its least-squares value and 2.50 dB above the optimum in sign mode).
   * - B7
     - The far error of lane m keeps a term in the skew of lanes m - d and
       m + d, so once S settles B steps away from its optimum on some lane
       patterns (8 lanes, noise 0.15 to 0.35 fs, lag 3, B = 500 cos(pi m/4)
       LSB: B moves away in 6 of 6 lanes).
     - high
     - The engine does not use this far error. The revised bandwidth
       estimate drives S and B by the gradient of the power, pair and far
       sums instead (G1 to G7).
     - Not covered by a test of its own. ``make gate`` cases mid-8 and mid-16 run the band and miss (design specification, section 10).
   * - B8
     - On bands symmetric about fs/4 (noise 0.15 to 0.35 fs at 8 lanes) the
       alternating B pattern gives zero error at every lag, although the
       least-squares fit places B well, and lag-3 blocks let it drift.
     - medium
     - The hold pass removes the alternating component of B's changes in
       every lag-3 block (G4, H5, design specification, section 6.5).
     - ``chg_adapt_tb`` (alternating hold against the model) and ``make gate`` case mid-8, which misses (design specification, section 10).
   * - B9
     - Held far sums from an earlier input, or from before adaptation was
       disabled, unfreeze B on the first blocks of a single tone.
     - medium
     - The engine holds no far sum (B3), so the case cannot arise.
     - Not covered, because no held sum exists.
   * - G1
     - The magnitude-mode increment scaled by the field's own normalizer h
       ignores the coupling to neighbouring lanes and other fields. An
       alternating skew pattern at lag 3 gives g_S = 2 h_S s, so every block
       overshoots at q = 1, and on the tone at 0.0503 fs, where G and B are
       collinear, the largest gain factor is 2.68 (2.83 at 16 lanes, 2.90 on
       noise 0 to 0.05 fs at 16 lanes).
     - high
     - The normalizer h' is the Gershgorin row sum of the block's normal
       matrix (own weights and the absolute coupling to the neighbouring
       lanes and the other fields), and the shift is q + L(h') + 1. The
       misadjustment is predicted from the gain of each pattern. In the
       final design the magnitude-mode step of G, S and B is trunc(abs(e),
       q' + r), with r_B = L(h'(B)) - C and r_S from the row bound s_row
       (design specification, section 5.3.4).
     - ``make gate GATE_OPTIONS=--magnitude`` on the tone and on noise 0 to
       0.05 fs at 8 and 16 lanes. ``chg_error_tb`` checks the step shifts
       against the model. ``outlier`` and ``g3_switch`` in magnitude mode at
       top level, which fail and are listed in the known failures. ``make
       misadjust`` (both modes).
   * - G2
     - The sign-mode cap at abs(g) >> L(h) lets two lanes pass each other,
       because each lane's gradient also counts its neighbour's distance and
       both move in the same block. At b2w14c20 with a skew difference of
       4194 LSB both lanes move 4096 LSB, the difference goes to -3998 LSB
       and the other lane moves twice its bound of 2098 LSB.
     - high
     - The cap is abs(g) >> (L(h') + 1). In the final design the sign-mode
       step is 2^min(q', Lz(trunc(abs(e), r))), and the cap of S never goes
       below 2^QINIT (H1, design specification, section 6.2).
     - ``chg_adapt_tb`` (closing lanes, no pair passes in one block).
       ``outlier`` on every build in sign and magnitude mode (top level,
       ``regress.list``), which fails and is listed in the known failures.
   * - G3
     - A per-field normalizer cannot see that B acts like G. On a single
       tone every statistic sees B as 2 cos(w) times G, the fit is singular,
       and yet B is not frozen. B then holds part of a lane's gain
       correction, which returns as an error at high frequency once the
       input turns broadband. At two lanes in lag-3 blocks G and B see only
       the power.
     - high
     - B freezes when h_B h_G - h_GB^2 is below a programmed fraction of
       h_G P^2. It is zero on any tone, about 5e-6 on noise 0.02 to 0.08 fs
       and 0.03 to 0.42 on the wideband cases.
     - ``g3_switch`` (top level): tone at 3297/65536 fs and -1 dBFS, then
       noise 0 to 0.45 fs at -16 dBFS. B must hold on the tone, and G and B
       must reach the least-squares values of the noise. It fails on every
       build where it runs and is listed in the known failures. The B-frozen
       counts of ``make gate`` on tones.
   * - G4
     - On noise 0.15 to 0.35 fs at lag 2, R(1) = R(3) = 0, so B is seen only
       through the pair sums that it shares with S and is not frozen. A skew
       error on lane 0 moves B of lanes 1 and 7 and raises the interleaving
       error from 3.51 s^2 to 4.04 s^2. On this band the alternating B
       pattern is invisible at every lag.
     - high
     - B also freezes when 16 R(1)^2 + 2 (R(d-1) + R(d+1))^2 is small. The
       common-mode hold removes the alternating component of B's increments
       in lag-3 blocks and in lag-2 blocks where 16 R(1)^2 + 4 (R(1) +
       R(3))^2 is small. The lag-2 branch was removed later (H5).
     - ``make gate`` cases mid and white, which report the B-frozen and
       alternating-hold counts without a check of their own. ``g4_drift``
       (``long.list``): tracking on noise 0.15 to 0.35 fs with the drift of
       B bounded, which passes on the final design.
   * - G5
     - At two lanes h counts weights whose errors are always zero, so the
       real loop gain is 0.21 to 0.49 of the design value, and on noise 0 to
       0.05 fs at lag 2 S is not frozen although it is not observed.
     - medium
     - At two lanes h' counts only the live terms.
     - ``make gate`` at two lanes in sign and magnitude mode.
   * - G6
     - At two lanes, lag 3 for lane 1 and R(4) reach word k + 2, which
       neither the guard word nor the aborted flag covers, so an invalid word
       there zeroes products silently.
     - medium
     - At two lanes d stays at 2, and the weight correlations use lane
       positions that reach one word ahead at most.
     - ``g6_gap`` (top level, b2w8c14 and b2w14c20): an invalid word on the
       word after the window aborts the block, one two words after the
       window's last word does not, and the model checks pass in every block.
   * - G7
     - h grows roughly as the square of the least-squares sensitivity, so a
       threshold like the former 1/64 freezes S on noise 0 to 0.03 fs where
       the fit still resolves it, at a cost of about 2 dB on the 14-bit
       builds.
     - medium
     - Per-field thresholds set from the model, starting near 2^-10 of
       P^2, and a 14-bit low-band gate case.
     - ``make gate``, 14-bit low-band case low14-2.
   * - H1
     - The sign-mode step cap of S is sized for the alternating skew
       pattern, so a smooth pattern is capped far below its correction (2 to
       4% of its offset per block for the smoothest pattern at sixteen
       lanes, 8 to 14% at eight). The low and high tones at sixteen lanes
       ended 32.4 and 54.8 dB above the optimum, the high tone at eight lanes
       6.3 dB.
     - high
     - The cap of S never goes below the gear's Q_INIT of S, so only steps
       above the initial step are capped. The two-lane case of G2 still
       cannot pass.
     - ``make gate`` cases tone-16, tonehigh-16 and tonehigh-8 in sign mode
       (now 9.4, 5.3 and 13.0 dB below the optimum). ``chg_adapt_tb`` (S
       floor and closing lanes). ``outlier`` on b2w14c20 (top level), which
       fails and is listed in the known failures.
   * - H2
     - On noise 0.15 to 0.35 fs the converter front end tilts the band
       (R(1) = 0.0315 R(0)), so the B sensitivity test at 2^-10 of P^2 never
       fires and B random-walks. With gain, offset and skew mismatch only, B
       ended 648 LSB rms from its least-squares value (within 5 LSB of
       zero).
     - high
     - B_SENS_SHIFT resets to 4, which freezes B in the lag-2 blocks of that
       band. B still moves in the lag-3 blocks, where the far sums see it
       through the tilt alone, and on the final design ends 216 LSB rms
       (sign) and 37 LSB (magnitude) from its least-squares value at eight
       lanes. Listed in the design specification, section 10.
     - ``make gate`` cases midfit-8 and midfit-16, B within 64 and 256 LSB
       rms of its least-squares value. Both fail in sign mode, and midfit-8
       meets in magnitude mode (design specification, section 9.2).
   * - H3
     - Cases of the gate list missed 1.5 dB with the first revised forms:
       noise 0.15 to 0.35 fs (+4.86 dB at eight lanes, +9.83 dB at sixteen),
       0 to 0.373 fs (+3.14 dB), bandwidth mismatch alone (+3.21 dB), the
       high tone (+6.33 dB) and both tones at sixteen lanes.
     - high
     - H1, H2 and H4 were fixed and the list was run again in both modes.
       The tones now meet the targets. The wideband and sixteen-lane noise
       misses remain, because the statistics' zero point is not the
       least-squares bank on wideband inputs. Listed in the design
       specification, section 10.
     - ``make gate`` and ``make gate GATE_OPTIONS=--magnitude``, full list.
   * - H4
     - e_s was not the S gradient. It left out the far term and picked up
       (R0 (R0 + R2) - 2 R1^2)(B[m+1] - B[m-1]), and on noise 0.15 to 0.35 fs
       at lag 3 an S and B pattern with a period of eight lanes grew by
       1 + 0.0118 x 2^-q' every block at any step.
     - medium
     - e_s adds the far term weighted by Rn - Rw to the former error
       weighted by R0 - R2, and r_S comes from the row sum of those weights,
       so the loop gain of every S pattern with the other fields held is at
       most 2^-q'.
     - ``chg_error_tb`` (unit, e_s and r_S against the model). ``make gate``
       cases mid-8 and mid-16 in magnitude mode.
   * - H5
     - The lag-2 branch of the alternating B hold never acted at reset,
       because its test implied the B freeze.
     - low
     - The branch and ALT_SHIFT are removed. The alternating hold acts in
       every lag-3 block with power.
     - ``chg_error_tb`` (b_alt_hold set in lag-3 blocks and clear in lag-2
       blocks, against the model).
   * - H6
     - The specification did not say that a block in which a clamp limited
       B also skips the alternating correction and keeps alt_carry, which
       the C model does.
     - low
     - Stated in the design specification, section 6.5.
     - ``chg_adapt_tb`` (unit, random clamps in blocks with the alternating
       hold, against the model's hold).
   * - H7
     - The design specification still described the former B rule and its
       figures in sections 9 and 10.
     - medium
     - Sections 9 and 10 were rewritten with the figures of the revised
       forms.
     - ``make gate``, ``make targets``.
   * - J1
     - With B driven net of G's error (section 5.3.6), at two lanes b_P is
       -c_d(G, B), so G's start-up error reaches e_b at full weight. On
       noise over 0 to 0.373 fs at two lanes, lane 0's e_b had a mean of
       3409 against a spread of 72587 over the acquisition blocks and
       followed e_g with a correlation of -0.81, B stepped the wrong way in
       block 2 and ended at +208 LSB against its optimum of -1753, and G
       took its share. The spur ended 6.67 dB above the optimum (0.74 dB
       with the plain gradient).
     - high
     - None yet. A partial removal of G's share, the net error in tracking
       only, or the plain b_P at two lanes were proposed and not tried.
       Listed in the design specification, section 10.
     - ``make gate`` case flat373-2 in sign and magnitude mode (fails,
       listed), with the gainstep cases, which the plain gradient fails.
   * - J2
     - With G held, the net B error pushes B away from its optimum on some
       inputs. B's own loop gain is -0.025 to -0.017 on noise 0 to 0.115 fs
       and -0.035 to -0.015 on 0.02 to 0.08 fs at four lanes in lag-2
       blocks, and down to -0.203 on 0 to 0.05 fs in lag-3 blocks at c near
       2. The joint loop of G and B keeps the stability of the plain
       gradient, so B converges only while G keeps up. Noise 0 to 0.115 fs
       at eight lanes ended 1.07 dB above the optimum (0.82 dB with the
       plain gradient).
     - medium
     - The specification states that the net error descends only with G
       following it (section 5.3.6). A cap of B's step by G's, or r_B from
       the joint gain, was not tried.
     - ``make gate`` cases flat115-8 and flat115-16.
   * - J3
     - The joint loop of G and B exceeds the bound of 2^-q' in magnitude
       mode: its largest gain at q' = 0 is 1.146 on noise 0 to 0.05 fs at
       sixteen lanes with c near 2 (1.587 with the plain gradient). It
       overshoots and stays stable.
     - low
     - The claim of section 6.2 is corrected to name the joint loop and
       its figure.
     - ``make gate GATE_OPTIONS=--magnitude``, level-c1.95 and low-16.
   * - J4
     - Section 5.3.6 said the other lanes' gains reach the net B error
       through the lane averages. They reach it through the pair and far
       terms, at c/2 times c_1(G, B) and c_d(G, B) per neighbour.
     - low
     - Text corrected.
     - None (text).
   * - K1
     - A single tone at -1 dBFS at fs/16 + 0.00176 on eight lanes was frozen
       as degenerate in every block and never calibrated. DEGEN_SHIFT 6 froze
       every tone within acos(63/64)/(2 pi LANES) of a multiple of
       fs/(2*LANES), about 11% of all frequencies on every build.
     - high
     - DEGEN_SHIFT resets to 18 - 2*log2(LANES), which freezes +-0.00044 of
       the full rate around each multiple on every build (design
       specification, section 5.4).
     - ``near_tone`` on default, b2w8c14 and b16w14c20: outside the band
       at least three blocks in four qualify and the error falls, inside it
       every block is frozen. ``near_tone`` sparrow (near 2*fs/16 at 2^10-word blocks)
       fails and is listed in the known failures.
   * - K2
     - After its first revert the guard never reverted again: a revert
       cleared armed, so with the metric past REVERT_BOUND the bank ran from
       -48.5 dBc to -19.6 dBc on two tones on each other's images and stayed
       there when the noise returned.
     - high
     - A revert keeps armed, only reset and a commit clear it, so the guard
       reverts after every REVERT_COUNT bad blocks (section 7).
     - ``revert_again`` on default, b16w14c20 and b2w14c20, the long runs of
       the same case, ``r9_revert``, the revert checks of ``chg_adapt_tb``
       and ``test_model``.
   * - K3
     - With the narrowed band a tone exactly at fs/16 (a DC alias) at -40
       dBFS with white noise 22 dB below qualified on b16w14c20, and K took
       the tone for an offset in every lane.
     - high
     - A block whose lane means carry all but 2^-DC_SHIFT of its power is
       frozen as degenerate (DC_SHIFT 6), which freezes DC and its aliases
       18 dB above the rest of the input on every build (section 5.4).
     - ``dc_alias``, ``tones``, ``test_model``.
   * - K4
     - With the guard armed across reverts, a real-valued input after a good
       period makes the corrector revert every REVERT_COUNT blocks, and each
       revert reloaded stale offsets.
     - medium
     - In the corrector a revert reloads only the taps (see V15).
     - See V15.
   * - K5
     - R8 still stated that a revert disarms the guard.
     - low
     - Text corrected.
     - None (text).
   * - K6
     - Noise at -12.2 dBFS ended 2.16 dB above the optimum against 1.33 dB
       on the former design. The far term of e_s carries 15 to 19 times the
       block noise of the pair term on noise and observes the skew no
       better below sixteen lanes, so S was still converging at 2^21 words.
     - medium
     - The far term of e_s and its share of a_S take a zero weight below
       sixteen lanes (section 5.5).
     - ``make gate`` level sweep, ``make targets`` case e.
   * - K7
     - Two lanes on noise over 0 to 0.373 end 6.67 dB above the optimum
       since the net-B weights.
     - medium
     - None. It is a blind limit of the noise record: on the gate's record
       the bank that zeroes the errors ends 2.7 dB above the optimum, and
       one LSB of B moves its error by 5.3e-7 of the power against a block
       noise of 4.3e-3 (section 10).
     - ``make gate`` case flat373-2 (missed, listed).
   * - K8
     - The outlying lane of the ``outlier`` tests does not close a quarter
       of its distance in S or G.
     - medium
     - None. S of one lane is below the blind limit of the test's run on
       its input, and on the 8-bit builds below the output's resolution.
       Two rule changes tried on the model closed no more runs (section 10).
     - ``outlier`` (failing runs listed in the known failures).
   * - K9
     - The reset GOOD_BOUND lay below the steady metric of the present
       errors, so on wideband noise the last-good bank was seldom written
       and a revert would load a stale bank.
     - medium
     - GOOD_BOUND resets to LANES << (EF - 3), set from the metric's
       distribution in steady state and in a real divergence (section 7).
     - ``make targets`` (good blocks in the last quarter of every case),
       ``r9_revert``.
   * - K10
     - In magnitude mode at sixteen lanes the tones ended 32.61 and 44.99 dB
       above the optimum. r_S was set by the sign-mode bound, whose cross
       term made it three times the strongest pattern's gain there, the
       smooth patterns moved 0.03 to 0.05 of their error per block at
       q = 0, and in acquisition the shift of S rose from the reset QINIT
       at every sign change.
     - high
     - In magnitude mode s_row drops the cross term and adds 4 c_f(S, S),
       one more product in the idle cycle 17, and the 16-lane builds reset
       the acquisition SHIFT_SPAN of S to 0 (sections 5.3.2, 5.3.5, 9.1).
     - ``make gate GATE_OPTIONS=--magnitude`` (tone-16 and tonehigh-16),
       ``make targets`` cases q and r, ``chg_error_tb`` on b16w14c20,
       ``test_model``.
   * - K11
     - The same change raises the S step on block noise at sixteen lanes
       four times. From a bank without mismatch on noise over 0 to 0.05
       (b16w14c20, q' = 0) one block moves S by 24744 LSB rms against 6186,
       and on the gate noise over 0 to 0.05 ends 6.44 dB above the optimum
       against 2.90 dB, low-b16w8c14 1.42 dB against 1.15 dB.
     - medium
     - None. Three gear settings tried on the model (a tracking SHIFT_MIN
       of S one or two higher, an acquisition span of 2) either lost a
       tone or moved the noise case further. Both 16-lane noise cases
       missed before the change, and the loss is listed (section 10).
     - ``make gate GATE_OPTIONS=--magnitude`` (low-16 missed, listed).
   * - K12
     - The truncation of the two products in the magnitude-mode s_row can
       raise the loop gain of S to 1.0074 of 2^-q' (C = 20, lag 3, c near
       2), against the bound of at most 2^-q' that section 6.2 stated.
     - low
     - Text corrected (sections 5.3.4 and 6.2). The loop stays stable.
     - None (text).
   * - K13
     - Section 5.3.4 stated that trunc(e_s, r_S) is at most half the
       Gauss-Newton step of S. With the bound's own constants it reaches
       nearly the full step where c times the mantissa of s_row is near 4.
     - low
     - Text corrected: below the full step, and below half of it where c
       times the mantissa is at most 2.
     - None (text).
   * - K14
     - The product of c_f(S, S) took cycle 17, the multiplier's last idle
       cycle, which left the assertion against an issue in the idle cycle
       with an empty window, so it could no longer fail. Mutant M50, which
       it had killed, survived.
     - low
     - The assertion counts the issues of each sequence against the number
       of products instead, and kills M50 again.
     - ``chg_error_tb`` on four builds and every top-level run, mutant M50.

2. I/Q corrector
================

The plan of the I/Q corrector was reviewed by reading only the requirements
and the plan, working cases with analytic pseudo-spectra, simulations of
2^20 samples and a scan of the update's Jacobian (Q1 to Q7). The
specification written from the revised plan added rules of its own (the swap
hold-off, the enabled rule, restarts, the improper test on mean-removed
figures, the step rule of magnitude mode, the guard bounds), and it was read
by a reviewer who had not written it, working cycle-by-cycle sequences and
numeric checks (V1 to V9). The designers and verifiers of the units reported
further faults while they built and checked them (V10 to V14), and a review
of the C model in closed loop found V15. Every finding, its fix and the test
or run that covers it are listed below, with the severity scale of section 1.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Q1
     - The image filter is not causal: a skew of 0.01 samples gives image
       taps of +0.005 and -0.005 either side of the present sample, whose
       odd part leaves the output exactly proper on a spectrum symmetric
       about DC. On noise over -0.4 to 0.4 the blind fixed point leaves the
       image at -46.7 dB against -57.6 dB for the least-squares optimum.
     - high
     - The 60 dB target applies to inputs not symmetric about DC. On
       symmetric noise the block must reach the blind fixed point within
       1.5 dB, and leakage pulls toward the last-good bank so that a
       correction learned on asymmetric traffic survives symmetric traffic
       (design specification, sections 1 and 6.6).
     - ``make iqc-gate`` and ``make iqc-targets`` on one-sided, asymmetric
       and symmetric noise and on tones; ``sym_switch`` on every build (a
       correction learned on one-sided noise kept on symmetric noise in
       tracking).
   * - Q2
     - On symmetric noise a one-shot estimate from 2^20 samples leaves about
       -51.5 dB, so 60 dB and 1 dB of steady state in 2^20 samples cannot
       both hold there.
     - high
     - Targets restated as in Q1, and the predicted floor of the tracking
       gear is given beside the measured one.
     - ``make iqc-gate`` (predicted and measured floor on symmetric noise).
   * - Q3
     - An offset subtracted in the history mixes banks after a swap that
       changes d, and widens every multiplier.
     - high
     - The history holds raw samples, and each bank carries e = d + conj(d)
       times the sum of its taps, formed with the bank and subtracted at the
       sum where the taps are read (section 3.1).
     - ``fg_bank`` (a commit that changes the offsets, every output checked
       against the model and against the testbench's own filter of section
       3.1), ``idle_swap``; the proof of one bank per sample follows with the
       corrector's proofs.
   * - Q4
     - An improper test on raw c(0) freezes a weak signal with large
       offsets for good (ratio 0.33 against 1/4 at -36 dBFS with 1%
       offsets), and on mean-removed figures a DC tone passes.
     - high
     - The test runs on mean-removed c(0) and P, a block frozen only as
       improper or for low power still moves the offsets, and a DC tone is
       an offset (section 6.3).
     - ``weak_offsets``, ``dc_tone``, ``improper_real``, ``improper_half``
       on every build. ``weak_offsets`` fails on s8w10t4c16 and s1w8t2c12
       and is listed in the known failures (section 9 of the design
       specification).
   * - Q5
     - The single-tone loop gain was misstated: it is TAPS at DC and half
       the rate and complex elsewhere.
     - low
     - Text corrected, and the magnitude-mode shift uses a bound of the
       eigenvalue's magnitude (section 6.5).
     - ``chg_iqc_seq_tb`` (errors, shifts and increments bit for bit on
       every build), ``conv_tone``.
   * - Q6
     - Two tones of unequal power at 0.03 and -0.035 give an eigenvalue
       with a negative real part (growth 0.28% per block at a power ratio
       of 20).
     - medium
     - Plain update with a leak shift of 8, no gradient fallback.
     - ``two_tones`` on every build. It fails on s2w14t12c20, where the
       tracking metric stays above the tracking bad bound and the guard
       reverts, and is listed in the known failures. See also V4.
   * - Q7
     - Revert not armed: from reset the metric is near 0.06, so a bad bound
       set for 60 dB would revert every few blocks in acquisition.
     - medium
     - The guard arms only after a good block since the last reset or
       commit (section 6.4).
     - ``reset_conv`` and ``conv_noise`` (convergence from reset with the
       default guard settings and no revert), ``revert``,
       ``revert_repeat`` (the guard stays armed across reverts).
   * - V1
     - A restart lets a block start while the previous block's sequence
       still runs. That block is enabled, loses the previous block's revert
       by rewriting the shadow bank, and a second restart can let a swap
       land in the middle of a sequence.
     - high
     - A block that starts with a swap waiting or a sequence running is not
       enabled, and one pending swap is decided once (sections 4 and 7.3).
     - ``restart``, ``restart_results``, ``random`` (restarts at random
       points against the model) on every build.
   * - V2
     - The improper test runs on the output, so a bank that has run away
       (a tap near 0.09) freezes its own taps for good, and on broadband
       input the guard never sees it as bad.
     - high
     - A block frozen only as improper is judged by the guard, so a run-away
       bank is reverted once the guard is armed. The reviewer's proposal, an
       improper test on the input estimate c(0) - 2 sum w[m] r(m), was not
       built: it needs T complex products of taps and correlations per block.
     - ``chg_iqc_seq_tb`` (improper-only blocks that revert), ``revert``.
   * - V3
     - The metric reads up to twice the ratio, so the first tracking bounds
       (0.125 good, 0.5 bad) never reverted a lost correction on one-sided
       noise (0.16 to 0.37 uncorrected) and took a -35 dB bank as good.
     - medium
     - Tracking bounds 0.0625 and 0.125, below the uncorrected metric and
       above the estimate's floor at n = 16 (section 8). The comparison by
       a multiply against P, which removes the factor of two, was not built.
     - ``revert``, ``reset_conv``, ``conv_noise``; ``make iqc-gate``.
   * - V4
     - Leakage toward a last-good bank that every good block refreshes has
       no restoring force, so the two-tone mode of Q6 grows by 0.01% to
       0.11% per block while blocks read good.
     - medium
     - None. The plan's leakage toward the last-good bank is kept because it
       keeps a learned correction on symmetric traffic (Q1). The growth is
       stated in the design specification (section 9).
     - ``two_tones`` (bounded image over its run).
   * - V5
     - Clamps take force at the commit while the active bank changes at the
       next block start, so the active bank can lie outside the clamps in
       force for up to a block.
     - medium
     - The specification states the exception: from a commit to its swap the
       active bank lies within the clamps in force before the commit
       (section 7.1).
     - ``clamp``; the bank's clamp assertion outside that interval.
   * - V6
     - The re-initialization of q was not stated for a revert in
       acquisition, for a mode change, or as to which mode's Q_INIT applies.
     - low
     - q is set at every gear change and every revert, from the mode of the
       block that makes the change; a mode change alone keeps q
       (section 6.4).
     - ``chg_iqc_seq_tb``, the model's self-test.
   * - V7
     - The white-noise loop gain of section 6.5 was wrong for the taps
       other than w[0].
     - low
     - Text corrected.
     - None (text).
   * - V8
     - The table of requests that meet left out a shadow write in the first
       cycle of a block, and a restart in the deciding cycle could decide one
       swap twice.
     - low
     - Both outcomes stated (interface, section 4.3; design, section 4).
     - ``random``, ``restart``.
   * - V9
     - The register map placed ECONST at 0x980 with no constant for it.
     - low
     - Constant added to the register package and the register header.
     - ``regmap``.
   * - V10
     - The multiple-step-size rule raised q on a run of one sign in both
       modes, which in magnitude mode made the step smaller during
       acquisition.
     - high
     - In magnitude mode the rule runs on the shift (section 6.6).
     - ``chg_iqc_seq_tb``, ``conv_noise``, ``reset_conv``.
   * - V11
     - A commit while a staged minimum lies above its maximum had no
       defined outcome.
     - medium
     - The commit ends with an error and has no effect (interface, section
       4.2).
     - ``clamp`` (a commit over inverted staged clamps ends with an error
       and leaves no swap pending).
   * - V12
     - Ownership read the ended block's enable only from the snapshot, 12
       cycles after the sequence began.
     - medium
     - The ended block's enable is held from the cycle after its window
       ends.
     - ``random``, ``fg_bank``.
   * - V13
     - ACQ_UPDATES of zero, and L(0) for an all-zero window, had no value.
     - low
     - Both stated (sections 6.4 and 6).
     - ``chg_iqc_seq_tb``.
   * - V14
     - The edge of the sequence's shadow writes was not fixed, so a block
       start at E + 100 after a restart could swap in the updated bank or
       leave it pending.
     - medium
     - The block's results take effect at the edge that ends E + 99, which
       holds off a swap decided in E + 100 (section 8).
     - ``restart_results`` on every build.
   * - V15
     - On the default build in magnitude mode with the reset settings,
       one-sided noise (0.05 to 0.35 of the rate, -10 dBFS, 2^23 samples)
       arms the guard, and real-valued noise (0.02 to 0.40 either side of
       DC, -16 dBFS, 2^22 samples) follows with the front-end offsets moved
       by +6 and -6 LSB. Every block is improper only and bad, so the guard
       reverts every 4 blocks, and each revert reloaded the last-good
       offsets, leaving an output mean of 1.4 to 1.6 LSB over the stretch
       (5.96 and -5.94 LSB at REVERT_COUNT 1).
     - medium
     - The metric does not observe the offsets, so a revert reloads only the
       taps and the offsets move in every block that is not disabled or
       clipping (sections 6.4 and 6.7).
     - ``revert_offsets`` at REVERT_COUNT 4 and 1 on the default,
       s8w10t4c16 and s1w8t2c12 builds, the model's self-test,
       ``chg_iqc_seq_tb``.
