/* ============================================================================
 * chg_model.c : bit-exact reference model of chg_tiadc
 * ============================================================================ */

#include <stdlib.h>
#include <string.h>

#include "chg_model.h"
#include "chg_regs.h"

__extension__ typedef __int128 wide_t;

#define LANES_MAX             CHG_MODEL_MAX_LANES
#define FIELDS                4
#define GUARD_WORDS           128u
#define SEQ_EXTRA             52
#define SNAP_DELAY            5
#define HOLD_EXTRA            3
#define MEAN_FRAC             4
#define DC_SHIFT              6
#define G_SHIFT               5
#define Q_TOP                 31
#define BAD_RUN_MAX           15u
#define UPDATES_MAX           0xFFFFu

/* reset gears */
#define ACQ_BLOCK_LOG2_RESET  14u
#define TRK_BLOCK_LOG2_RESET  16u
#define ACQ_UP_RUN_RESET      2u
#define TRK_UP_RUN_RESET      3u
#define STEP_BASE_COEF_W      18

/* ============================================================================
 * Arithmetic
 * ============================================================================ */

static long long sign_extend(long long value, int bits)
{
  unsigned long long top  = 1ull << (bits - 1);
  unsigned long long bits_only = (unsigned long long)value & ((top << 1) - 1u);

  return (long long)(bits_only ^ top) - (long long)top;
}

static wide_t pow2(int shift)
{
  return (wide_t)1 << shift;
}

/* floor division by 2^shift */
static wide_t shift_down(wide_t value, int shift)
{
  if (shift <= 0)
    return value * pow2(-shift);
  if (value >= 0)
    return value >> shift;
  return -((-value + pow2(shift) - 1) >> shift);
}

static wide_t shift_up(wide_t value, int shift)
{
  return value * pow2(shift);
}

static wide_t magnitude_of(wide_t value)
{
  return value < 0 ? -value : value;
}

static int sign_of(wide_t value)
{
  return (value > 0) - (value < 0);
}

/* division by 2^shift toward zero, a left shift for a negative shift */
static wide_t trunc_shift(wide_t value, int shift)
{
  if (shift < 0)
    return shift_up(value, -shift);
  return sign_of(value) * (magnitude_of(value) >> shift);
}

static wide_t sat_symmetric(wide_t value, int bits)
{
  wide_t limit = pow2(bits - 1) - 1;

  if (value > limit)
    return limit;
  if (value < -limit)
    return -limit;
  return value;
}

static int leading_one(wide_t value)
{
  int position = -1;

  while (value > 0) {
    value >>= 1;
    position++;
  }
  return position;
}

static long long limit(long long value, long long low, long long high)
{
  if (value < low)
    return low;
  if (value > high)
    return high;
  return value;
}

static int log2_of(int value)
{
  int result = 0;

  while ((1 << result) < value)
    result++;
  return result;
}

/* ============================================================================
 * Lane filter
 * ============================================================================ */

int chg_ref_lane_fir(int width, int coef_w, int x_prev, int x, int x_next,
                     int k, int g, int s, int b, int *sat)
{
  int       tap_frac = coef_w + 1;
  long long xp = sign_extend(x_prev, width);
  long long xc = sign_extend(x, width);
  long long xn = sign_extend(x_next, width);
  long long acc;
  long long quotient;
  long long remainder;
  long long half = 1LL << (tap_frac - 1);
  long long high = (1LL << (width - 1)) - 1;
  long long low  = -(1LL << (width - 1));
  int       saturated = 0;

  acc = xc * (1LL << tap_frac)
      + sign_extend(g, coef_w) * xc
      + sign_extend(s, coef_w) * (xn - xp)
      + sign_extend(b, coef_w) * (xn + xp)
      - sign_extend(k, coef_w) * (1LL << (width - 3));

  /* round half to even */
  quotient  = (long long)shift_down(acc, tap_frac);
  remainder = acc - quotient * (1LL << tap_frac);
  if (remainder > half || (remainder == half && (quotient & 1)))
    quotient++;

  if (quotient > high) {
    quotient  = high;
    saturated = 1;
  } else if (quotient < low) {
    quotient  = low;
    saturated = 1;
  }

  if (sat)
    *sat = saturated;
  return (int)quotient;
}

/* ============================================================================
 * Error former
 * ============================================================================ */

struct normalizer {
  int valid;
  int shift;
  int err_w;
};

/* Without block power every normalized value is zero, which also clears the
 * weights, the normalizers, the freezes and the errors built from them. */
static wide_t normalize(const struct normalizer *norm, wide_t value)
{
  if (!norm->valid)
    return 0;
  return sat_symmetric(trunc_shift(value, norm->shift), norm->err_w);
}

static int degenerate(wide_t total, wide_t lagged, int shift)
{
  return total - magnitude_of(lagged) < shift_down(total, shift);
}

/* The raw mean spread is held to an absolute limit of 2^-mean_shift of full
 * scale, because the converter's own offsets spread the means by a fixed
 * amount at every input level. The spread must also stand out of the noise of
 * the mean sums, about sqrt(p_raw) each, which on short blocks of a large
 * input passes the limit alone. */
static int spread_coherent(wide_t spread, int n, int width, int mean_shift, int raw_log2)
{
  const int noise_shift = 7;
  int       spread_log2;

  if (spread == 0)
    return 0;
  spread_log2 = leading_one(spread);
  return spread_log2 >= n + width - mean_shift && 2 * spread_log2 >= raw_log2 + noise_shift;
}

/* product of two normalized values, back to EF fraction bits */
static wide_t product(wide_t a, wide_t b, int frac, int bits)
{
  return sat_symmetric(trunc_shift(a * b, frac), bits);
}

/* mean-removed all-lane sum at lane distance span */
static wide_t lane_average(wide_t sum, const wide_t *mu, int lanes, int span, int n, int lane_bits)
{
  wide_t means = 0;
  int    m;

  for (m = 0; m < lanes; m++)
    means += shift_up(mu[m] * mu[(m + span) % lanes], n - 2 * MEAN_FRAC);
  return shift_down(sum - means, lane_bits);
}

/* Entries of the normal matrix between field of lane m and other of lane
 * m + k, by k. Pair products reach one lane, far products d lanes, and the
 * skew of the second lane enters with the opposite sign. */
static void normal_entries(wide_t cross[3][FIELDS][FIELDS], const int *sense, int field,
                           int other, int lanes, int d, wide_t *entry)
{
  int same = sense[field] * sense[other];

  memset(entry, 0, LANES_MAX * sizeof *entry);
  entry[0] += cross[0][field][other] + (1 + same) * (cross[1][field][other]
                                                     + cross[2][field][other]);
  entry[1 % lanes]           += sense[other] * cross[1][field][other];
  entry[lanes - 1]           += sense[field] * cross[1][field][other];
  entry[d % lanes]           += sense[other] * cross[2][field][other];
  entry[(lanes - d) % lanes] += sense[field] * cross[2][field][other];
}

int chg_ref_error_mode(int lanes, int width, int coef_w,
                       int block_log2, int far_lag, int enabled, int aborted, int clip_count,
                       const long long *mean, const long long *power,
                       const long long *pair, const long long *lag,
                       const long long *alt, const long long *far,
                       long long near_sum, long long wide_sum,
                       const int *k_active,
                       int low_power, int degen_shift, int coh_shift,
                       int mean_shift, int clip_limit,
                       int b_det_shift, int b_sens_shift, int s_sens_shift, int magnitude,
                       int *e_k, int *e_g, int *e_s, int *e_b, int *shift,
                       long long *metric)
{
  int    lane_bits = log2_of(lanes);
  int    err_frac  = coef_w + 4;
  int    err_w     = coef_w + 7;
  int    weight_w  = err_w + 1;
  int    prod_w    = err_frac + 8;
  int    row_w     = err_frac + 12;
  int    det_w     = err_frac + 22;
  int    grad_w    = err_w + 4;
  int    k_frac    = coef_w - width + 4;
  int    n         = block_log2;
  int    d         = lanes > 2 ? far_lag : 2;
  int    two       = lanes == 2;
  wide_t mu[LANES_MAX];
  wide_t pw[LANES_MAX];
  wide_t lg[LANES_MAX];
  wide_t pr[LANES_MAX];
  wide_t fr[LANES_MAX];
  wide_t sum_pw = 0, sum_power = 0, sum_lg = 0, sum_lag = 0;
  wide_t sum_pr = 0, sum_fr = 0, sum_mean = 0;
  wide_t p, p_raw, a_pair, a_far, a_mean;
  wide_t r0, r1, r2, rd, rn, rw;
  wide_t w_gp, w_g1, w_gd, w_s1, w_sd, w_sf, w_bp, w_b1, w_bd;
  wide_t weight[3][FIELDS];
  wide_t cross[3][FIELDS][FIELDS];
  wide_t entry[LANES_MAX];
  wide_t row_b = 0;
  wide_t h_g, h_b, h_gb, p2, det, s_gain, s_span, s_row;
  wide_t b_power, b_pair, b_far;
  wide_t total_metric = 0;
  struct normalizer norm;
  int    reasons = 0;
  int    qualified, b_freeze, s_freeze, alt_hold;
  int    sense[FIELDS] = { 0, 1, -1, 1 };
  int    m, field, other, group, index;
  static const int pairs[][2] = { { 1, 1 }, { 1, 3 }, { 2, 3 }, { 3, 3 } };

  /* mean removal */
  for (m = 0; m < lanes; m++)
    mu[m] = shift_down(mean[m], n - MEAN_FRAC);

  for (m = 0; m < lanes; m++) {
    wide_t c2 = shift_up(mu[m] * mu[m], n - 2 * MEAN_FRAC);

    pw[m] = (wide_t)power[m] - c2;
    lg[m] = (wide_t)lag[m] - c2;
    pr[m] = (wide_t)pair[m] - shift_up(mu[m] * mu[(m + 1) % lanes], n - 2 * MEAN_FRAC);
    fr[m] = (wide_t)far[m] - shift_up(mu[m] * mu[(m + d) % lanes], n - 2 * MEAN_FRAC);

    sum_pw    += pw[m];
    sum_power += power[m];
    sum_lg    += lg[m];
    sum_lag   += lag[m];
    sum_pr    += pr[m];
    sum_fr    += fr[m];
    sum_mean  += mean[m];
  }

  /* pass 1: lane averages */
  p      = shift_down(sum_pw, lane_bits);
  p_raw  = shift_down(sum_power, lane_bits);
  a_pair = shift_down(sum_pr, lane_bits);
  a_far  = shift_down(sum_fr, lane_bits);
  a_mean = shift_down(sum_mean, lane_bits);

  norm.valid = p > 0;
  norm.shift = norm.valid ? leading_one(p) - err_frac : 0;
  norm.err_w = err_w;

  /* correlations R(0), R(1), R(d), R(d-1), R(d+1) and R(2) */
  r0 = normalize(&norm, p);
  r1 = normalize(&norm, a_pair);
  rd = normalize(&norm, a_far);
  rn = normalize(&norm, lane_average(near_sum, mu, lanes, d - 1, n, lane_bits));
  rw = normalize(&norm, lane_average(wide_sum, mu, lanes, d + 1, n, lane_bits));
  r2 = d == 2 ? rd : rn;

  /* gradient weights; at two lanes the pair sums of G and B and the far
   * difference of S cancel between the lanes */
  w_gp = sat_symmetric(2 * r0, weight_w);
  w_g1 = two ? 0 : r1;
  w_gd = rd;
  w_s1 = sat_symmetric(r0 - r2, weight_w);
  w_sd = two ? 0 : sat_symmetric(rn - rw, weight_w);
  /* Below sixteen lanes the far term of e_s adds noise and no view of the
   * skew that the pair term lacks, so it is weighted by zero there. */
  w_sf = lanes == 16 ? w_sd : 0;
  w_bp = sat_symmetric(4 * r1, weight_w);
  w_b1 = two ? 0 : sat_symmetric(r0 + r2, weight_w);
  w_bd = sat_symmetric(rn + rw, weight_w);

  /* weight products, one multiplier in turn */
  weight[0][CHG_FIELD_G] = w_gp;
  weight[0][CHG_FIELD_S] = 0;
  weight[0][CHG_FIELD_B] = w_bp;
  weight[1][CHG_FIELD_G] = w_g1;
  weight[1][CHG_FIELD_S] = w_s1;
  weight[1][CHG_FIELD_B] = w_b1;
  weight[2][CHG_FIELD_G] = w_gd;
  weight[2][CHG_FIELD_S] = w_sd;
  weight[2][CHG_FIELD_B] = w_bd;
  memset(cross, 0, sizeof cross);
  cross[0][CHG_FIELD_G][CHG_FIELD_G] = product(w_gp, w_gp, err_frac, prod_w);
  cross[0][CHG_FIELD_G][CHG_FIELD_B] = product(w_gp, w_bp, err_frac, prod_w);
  cross[0][CHG_FIELD_B][CHG_FIELD_B] = product(w_bp, w_bp, err_frac, prod_w);
  for (group = 1; group < 3; group++)
    for (index = 0; index < 4; index++) {
      field = pairs[index][0];
      other = pairs[index][1];
      cross[group][field][other] = product(weight[group][field], weight[group][other],
                                           err_frac, prod_w);
    }
  for (group = 0; group < 3; group++)
    for (field = CHG_FIELD_G; field < FIELDS; field++)
      for (other = CHG_FIELD_G; other < field; other++)
        cross[group][field][other] = cross[group][other][field];

  /* Row sum of B in the block's normal matrix, a Gershgorin bound on its
   * loop gain */
  for (other = CHG_FIELD_G; other < FIELDS; other++) {
    normal_entries(cross, sense, CHG_FIELD_B, other, lanes, d, entry);
    for (m = 0; m < lanes; m++)
      row_b += magnitude_of(entry[m]);
  }

  /* own-lane entries of the G and B freeze */
  normal_entries(cross, sense, CHG_FIELD_B, CHG_FIELD_B, lanes, d, entry);
  h_b = entry[0];
  normal_entries(cross, sense, CHG_FIELD_G, CHG_FIELD_G, lanes, d, entry);
  h_g = entry[0];
  normal_entries(cross, sense, CHG_FIELD_G, CHG_FIELD_B, lanes, d, entry);
  h_gb = entry[0];

  /* B weights net of G. A gain error reaches e_g times w_P(G) and the B
   * gradient times h_GB, so the weights are scaled by w_P(G) and the power
   * term loses h_GB, which leaves the own-lane gain error to G alone. */
  b_power = sat_symmetric(shift_down(cross[0][CHG_FIELD_G][CHG_FIELD_B] - h_gb, 2), weight_w);
  b_pair  = sat_symmetric(shift_down(product(w_gp, w_b1, err_frac, prod_w), 2), weight_w);
  b_far   = sat_symmetric(shift_down(product(w_gp, w_bd, err_frac, prod_w), 2), weight_w);

  /* freezes */
  p2   = shift_down(cross[0][CHG_FIELD_G][CHG_FIELD_G], 2);
  det  = product(h_g, h_b, err_frac, det_w) - product(h_gb, h_gb, err_frac, det_w);
  s_gain = product(r0, w_s1, err_frac, prod_w);

  /* Bound on the row sum of S with G and B held. The pair term of e_s
   * carries R0, up to twice its normalized unit, so the bound takes 8 where
   * the plain gradient would take 4. Sign mode bounds both terms with one
   * product. Magnitude mode drops their cross term, which at sixteen lanes
   * slowed the smooth skew patterns two to four times on tones. */
  s_span = magnitude_of(w_s1) + (magnitude ? 0 : magnitude_of(w_sf));
  s_row  = 8 * product(s_span, s_span, err_frac, row_w);
  if (magnitude)
    s_row += 4 * product(w_sf, w_sf, err_frac, prod_w);

  b_freeze = norm.valid &&
             (det < shift_down(product(h_g, p2, err_frac, det_w), b_det_shift) ||
              cross[0][CHG_FIELD_B][CHG_FIELD_B] + 2 * cross[2][CHG_FIELD_B][CHG_FIELD_B]
              < shift_down(p2, b_sens_shift));
  s_freeze = norm.valid && s_gain < shift_down(p2, s_sens_shift);
  alt_hold = norm.valid && d == 3;

  /* step shifts: G fixed, S and B from their row bounds */
  shift[CHG_FIELD_K] = 0;
  shift[CHG_FIELD_G] = G_SHIFT;
  shift[CHG_FIELD_S] = s_row > 0 ? leading_one(s_row) - coef_w : 0;
  shift[CHG_FIELD_B] = row_b > 0 ? leading_one(row_b) - coef_w : 0;

  /* qualifier */
  if (!enabled)
    reasons |= CHG_FREEZE_DISABLED;
  if (aborted)
    reasons |= CHG_FREEZE_ABORTED;
  if (p <= 0 || p_raw == 0 || leading_one(p) - n < low_power)
    reasons |= CHG_FREEZE_LOW_POWER;
  if (clip_count > clip_limit)
    reasons |= CHG_FREEZE_CLIPPING;
  if (degenerate(sum_power, sum_lag, degen_shift) ||
      degenerate(sum_pw, sum_lg, degen_shift) ||
      sum_pw < shift_down(sum_power, DC_SHIFT))
    reasons |= CHG_FREEZE_DEGENERATE;

  if (p_raw > 0) {
    int    raw_log2 = leading_one(p_raw);
    wide_t raw_min = 0, raw_max = 0;
    int    coherent = 0;

    for (m = 0; m < lanes; m++) {
      wide_t raw = (wide_t)mean[m]
                 + shift_down(shift_up(sign_extend(k_active[m], coef_w), n), k_frac);

      if (alt[m] != 0 &&
          2 * leading_one(magnitude_of(alt[m])) >= n + raw_log2 - coh_shift)
        coherent = 1;
      if (m == 0 || raw < raw_min)
        raw_min = raw;
      if (m == 0 || raw > raw_max)
        raw_max = raw;
    }
    if (spread_coherent(raw_max - raw_min, n, width, mean_shift, raw_log2))
      coherent = 1;
    if (coherent)
      reasons |= CHG_FREEZE_COHERENT;
  }

  qualified = reasons == 0;

  /* pass 2 */
  for (m = 0; m < lanes; m++) {
    int    before = (m + lanes - 1) % lanes;
    int    behind = (m + lanes - d) % lanes;
    int    after  = (m + 1) % lanes;
    wide_t ek  = sat_symmetric(trunc_shift((wide_t)mean[m] - a_mean, n - k_frac), err_w);
    wide_t ep  = normalize(&norm, pw[m] - p);
    wide_t e1p = normalize(&norm, pr[m] + pr[before] - 2 * a_pair);
    wide_t e1m = normalize(&norm, pr[m] - pr[before]);
    wide_t eh  = normalize(&norm, pw[after] - pw[before]);
    wide_t edm = normalize(&norm, fr[m] - fr[behind]);
    wide_t edp = normalize(&norm, fr[m] + fr[behind] - 2 * a_far);
    wide_t e1s = sat_symmetric(trunc_shift(r0 * e1m - shift_down(r1 * eh, 1), err_frac), err_w);
    wide_t es;

    /* S gradient, its pair difference taken without the neighbours' gain */
    es = sat_symmetric(trunc_shift(w_s1 * e1s, err_frac) + trunc_shift(w_sf * edm, err_frac),
                       err_w);
    wide_t gb;

    gb = sat_symmetric(trunc_shift(b_power * ep, err_frac) + trunc_shift(b_pair * e1p, err_frac)
                       + trunc_shift(b_far * edp, err_frac), grad_w);

    e_k[m] = (int)ek;
    e_g[m] = (int)ep;
    e_s[m] = (int)es;
    e_b[m] = (int)gb;
    total_metric += magnitude_of(ek) + magnitude_of(ep)
                  + (s_freeze ? 0 : magnitude_of(es)) + (b_freeze ? 0 : magnitude_of(gb));
  }
  *metric = (long long)total_metric;

  return reasons
       | (qualified ? (int)CHG_VERDICT_QUALIFIED  : 0)
       | (b_freeze  ? (int)CHG_VERDICT_B_FREEZE   : 0)
       | (s_freeze  ? (int)CHG_VERDICT_S_FREEZE   : 0)
       | (alt_hold  ? (int)CHG_VERDICT_B_ALT_HOLD : 0);
}

int chg_ref_error(int lanes, int width, int coef_w,
                  int block_log2, int far_lag, int enabled, int aborted, int clip_count,
                  const long long *mean, const long long *power,
                  const long long *pair, const long long *lag,
                  const long long *alt, const long long *far,
                  long long near_sum, long long wide_sum,
                  const int *k_active,
                  int low_power, int degen_shift, int coh_shift,
                  int mean_shift, int clip_limit,
                  int b_det_shift, int b_sens_shift, int s_sens_shift,
                  int *e_k, int *e_g, int *e_s, int *e_b, int *shift,
                  long long *metric)
{
  return chg_ref_error_mode(lanes, width, coef_w, block_log2, far_lag, enabled, aborted,
                            clip_count, mean, power, pair, lag, alt, far, near_sum, wide_sum,
                            k_active, low_power, degen_shift, coh_shift, mean_shift, clip_limit,
                            b_det_shift, b_sens_shift, s_sens_shift, 0,
                            e_k, e_g, e_s, e_b, shift, metric);
}

/* ============================================================================
 * Adaptation
 * ============================================================================ */

/* largest exponent whose power of two is at or below value, 0 below one */
static int floor_exponent(wide_t value)
{
  return value > 0 ? leading_one(value) : 0;
}

void chg_ref_adapt_lane(int coef_w, int magnitude, const int *frozen, const int *shift,
                        const int *error, const int *active,
                        const int *clamp_min, const int *clamp_max,
                        const int *q_min, const int *q_max, const int *q_free,
                        int up_run, int leak_shift,
                        int *q, int *last, int *run, int *value, int *limited)
{
  int       run_limit = up_run == 0 ? 1 : up_run;
  long long top_step  = 1LL << (coef_w - 2);
  int       field;

  for (field = 0; field < FIELDS; field++) {
    int       e = error[field];
    wide_t    size = magnitude_of(e);
    int       dir, q_base, q_next, run_next, smaller, larger;
    long long step;
    long long v;

    limited[field] = 0;
    if (e == 0 || frozen[field]) {
      value[field] = active[field];
      continue;
    }

    /* direction */
    dir = field == (int)CHG_FIELD_K ? sign_of(e) : -sign_of(e);

    /* step state, q brought into the bounds of the mode first */
    q_base = q[field];
    if (q_base > q_max[field])
      q_base = q_max[field];
    else if (q_base < q_min[field])
      q_base = q_min[field];

    smaller = last[field] != 0 && dir != last[field];
    larger  = last[field] != 0 && dir == last[field] && run[field] + 1 >= run_limit;
    run_next = last[field] != 0 && !smaller && !larger ? run[field] + 1 : 0;

    /* in magnitude mode q is a right shift, so a smaller step raises it */
    if (magnitude ? larger : smaller)
      q_next = q_base > q_min[field] ? q_base - 1 : q_min[field];
    else if (magnitude ? smaller : larger)
      q_next = q_base < q_max[field] ? q_base + 1 : q_max[field];
    else
      q_next = q_base;
    q[field]    = q_next;
    run[field]  = run_next;
    last[field] = dir;

    /* step size */
    if (field == (int)CHG_FIELD_K) {
      int exponent = magnitude ? leading_one(size) - q_next
                               : (int)limit(q_next, 0, floor_exponent(size >> 1));

      step = 1LL << limit(exponent, 0, coef_w - 2);
    } else if (magnitude) {
      step = (long long)limit((long long)sat_symmetric(trunc_shift(size, q_next + shift[field]),
                                                       62),
                              1, top_step);
    } else {
      int cap = floor_exponent(sat_symmetric(trunc_shift(size, shift[field]), 62));

      /* e_s sees smooth skew patterns far weaker than the alternating one,
       * so its cap only acts on steps that grew above the gear's start */
      if (field == (int)CHG_FIELD_S && cap < q_free[field])
        cap = q_free[field];

      step = 1LL << limit(q_next < cap ? q_next : cap, 0, coef_w - 2);
    }

    /* new value */
    v = (long long)active[field] + dir * step;
    if (leak_shift != 0)
      v -= sign_of(v) * ((v < 0 ? -v : v) >> leak_shift);
    value[field]   = (int)limit(v, clamp_min[field], clamp_max[field]);
    limited[field] = v < clamp_min[field] || v > clamp_max[field];
  }
}

int chg_ref_hold(int lanes, long long change_sum, int limited, int *carry)
{
  int       lane_bits = 0;
  long long rounded, correction;

  if (limited)
    return 0;
  while ((1 << lane_bits) < lanes)
    lane_bits++;
  rounded    = change_sum + *carry + lanes / 2;
  correction = (long long)shift_down(rounded, lane_bits);
  *carry     = (int)(rounded - correction * lanes) - lanes / 2;
  return (int)correction;
}

/* ============================================================================
 * Cycle model state
 * ============================================================================ */

/* D0 and D1 */
struct word {
  int      valid;
  int      start;
  int      window;
  unsigned index;
  unsigned ovr;
  int      sample[LANES_MAX];
};

/* D3 to D7 */
struct result {
  int      valid;
  int      start;
  int      window;
  unsigned index;
  unsigned ovr;
  unsigned sat;
  int      y[LANES_MAX];
};

struct sums {
  long long mean[LANES_MAX];
  long long power[LANES_MAX];
  long long pair[LANES_MAX];
  long long lag[LANES_MAX];
  long long alt[LANES_MAX];
  long long far[LANES_MAX];
  long long near_sum;
  long long wide_sum;
  unsigned  clip_count;
  unsigned  sat_count;
  int       aborted;
};

struct gear {
  unsigned block_log2;
  unsigned up_run;
  unsigned leak_shift;
  unsigned q_min[FIELDS];
  unsigned q_max[FIELDS];
  unsigned q_init[FIELDS];
  unsigned shift_min[FIELDS];
  unsigned shift_span[FIELDS];
  unsigned good_bound;
  unsigned revert_bound;
};

struct chg_model {
  int lanes;
  int width;
  int coef_w;
  int seq_len;

  /* reset synchronizer */
  int sync_first;
  int sync_out;

  /* framer */
  int           started;
  unsigned      index;
  unsigned      block_log2;
  int           block_enabled;
  struct word   d0;
  struct word   d1;
  int           d1_prev;
  struct word   d2;
  int           d2_prev;
  int           d2_next;
  struct result stage[5];

  /* statistics */
  struct result held;
  int           product_valid;
  int           product_last;
  struct sums   product;
  struct sums   accum;
  int           snap_wait;
  struct sums   snap;
  int           snap_enabled;
  unsigned      snap_log2;
  int           snap_taken;
  int           snap_valid;
  int           far_lag;
  int           snap_far_lag;
  int           last_error[FIELDS][LANES_MAX];
  int           last_shift[FIELDS];

  /* sequence */
  int seq_count;

  /* banks */
  int active[LANES_MAX][FIELDS];
  int shadow[LANES_MAX][FIELDS];
  int good[LANES_MAX][FIELDS];
  int force_min[FIELDS];
  int force_max[FIELDS];
  int staged_min[FIELDS];
  int staged_max[FIELDS];
  int swap_pending;
  int commit_pending;
  int swap_done;
  int commit_done;

  /* adaptation and guard */
  int      q[LANES_MAX][FIELDS];
  int      last[LANES_MAX][FIELDS];
  int      run[LANES_MAX][FIELDS];
  int      carry[FIELDS];
  int      good_carry[FIELDS];
  int      alt_carry;
  int      good_alt_carry;
  int      gear;
  unsigned update_count;
  int      armed;
  unsigned bad_run;

  /* settings */
  int         enable;
  int         magnitude;
  struct gear gears[2];
  int         low_power;
  unsigned    degen_shift;
  unsigned    coh_shift;
  unsigned    mean_shift;
  unsigned    b_det_shift;
  unsigned    b_sens_shift;
  unsigned    s_sens_shift;
  unsigned    clip_limit;
  unsigned    revert_count;
  unsigned    acq_updates;

  /* status registers */
  unsigned irq_status;
  unsigned irq_enable;
  unsigned ovr_sticky;
  unsigned verdict;
  unsigned metric;
  unsigned counters[CHG_NUM_COUNTERS];
  unsigned hold;

  /* APB response */
  int      pready;
  int      pslverr;
  unsigned prdata;
};

static int coef_max(const struct chg_model *m)
{
  return (1 << (m->coef_w - 1)) - 1;
}

static int coef_min(const struct chg_model *m)
{
  return -(1 << (m->coef_w - 1));
}

static unsigned limit_log2(unsigned value)
{
  return (unsigned)limit(value, CHG_BLOCK_LOG2_MIN, CHG_BLOCK_LOG2_MAX);
}

static void count(struct chg_model *m, unsigned counter)
{
  if (m->counters[counter] != 0xFFFFFFFFu)
    m->counters[counter]++;
}

static int seq_busy(const struct chg_model *m)
{
  return m->seq_count > 0;
}

static int engine_owns(const struct chg_model *m)
{
  return m->block_enabled || (seq_busy(m) && m->snap_enabled) || m->swap_pending;
}

/* ============================================================================
 * Reset
 * ============================================================================ */

/* Q_MIN, Q_MAX and Q_INIT of K, G, S and B at C = 18 and eight lanes */
static const int step_acq_base[FIELDS][3] = {
  { 2, 12, 8 },
  { 6, 11, 8 },
  { 6, 11, 7 },
  { 2, 11, 7 }
};

static const int step_trk_base[FIELDS][3] = {
  { 0,  2, 2 },
  { 2,  6, 6 },
  { 3,  6, 6 },
  { 0,  3, 3 }
};

/* magnitude-mode SHIFT_MIN and SHIFT_SPAN of K, G, S and B, every build */
static const int mag_acq_reset[FIELDS][2] = {
  { 1, 3 },
  { 0, 7 },
  { 0, 7 },
  { 0, 7 }
};

static const int mag_trk_reset[FIELDS][2] = {
  { 2, 0 },
  { 3, 0 },
  { 0, 0 },
  { 8, 0 }
};

/* Per-build offsets of Q_MIN, Q_MAX and Q_INIT at 16 lanes, where the
 * block means carry input near fs/16 into K */
static const int k_wide_acq[3] = { 3, 0, 0 };
static const int k_wide_trk[3] = { 4, 3, 3 };

/* Every field moves with the coefficient width. The skew floor drops at 16
 * lanes, where the smoothest skew pattern reaches e_s 4x weaker than at 8.
 * The 14-bit builds of two and four lanes track G and S with floors 2 lower,
 * below the tone limit cycle that the default floors leave. */
static unsigned step_reset(const struct chg_model *m, int tracking, int field, int which)
{
  int base  = tracking ? step_trk_base[field][which] : step_acq_base[field][which];
  int shift = m->coef_w - STEP_BASE_COEF_W;

  if (field == (int)CHG_FIELD_S && which == 0 && m->lanes > 8)
    shift -= 2 * (log2_of(m->lanes) - 3);
  if (field == (int)CHG_FIELD_K && m->lanes > 8)
    shift += tracking ? k_wide_trk[which] : k_wide_acq[which];
  if ((field == (int)CHG_FIELD_G || field == (int)CHG_FIELD_S) && tracking && which == 0
      && m->width >= 14 && m->lanes <= 4)
    shift -= 2;
  return (unsigned)limit(base + shift, 0, m->coef_w - 2);
}

static void gear_reset(struct chg_model *m, struct gear *gear, int tracking)
{
  int field;

  gear->block_log2 = tracking ? TRK_BLOCK_LOG2_RESET : ACQ_BLOCK_LOG2_RESET;
  gear->up_run     = tracking ? TRK_UP_RUN_RESET : ACQ_UP_RUN_RESET;
  gear->leak_shift = 0u;
  for (field = 0; field < FIELDS; field++) {
    gear->q_min[field]  = step_reset(m, tracking, field, 0);
    gear->q_max[field]  = step_reset(m, tracking, field, 1);
    gear->q_init[field] = step_reset(m, tracking, field, 2);
    gear->shift_min[field]  = (unsigned)(tracking ? mag_trk_reset : mag_acq_reset)[field][0];
    gear->shift_span[field] = (unsigned)(tracking ? mag_trk_reset : mag_acq_reset)[field][1];
  }

  /* At 16 lanes S acquires at SHIFT_MIN. A raised shift after a sign change
   * there held the smooth skew patterns back on tones. */
  if (!tracking && m->lanes == 16)
    gear->shift_span[CHG_FIELD_S] = 0u;

  gear->good_bound   = (unsigned)m->lanes << (m->coef_w + 1);
  gear->revert_bound = (unsigned)m->lanes << (m->coef_w + 2);
}

static int shift_max(const struct gear *gear, int field)
{
  int top = (int)(gear->shift_min[field] + gear->shift_span[field]);

  return top > Q_TOP ? Q_TOP : top;
}

/* A new run starts from the largest step of the mode in use. */
static void enter_gear(struct chg_model *m, int gear)
{
  const struct gear *next = &m->gears[gear];
  int lane, field;

  m->gear = gear;
  for (lane = 0; lane < LANES_MAX; lane++) {
    for (field = 0; field < FIELDS; field++) {
      m->q[lane][field]    = (int)(m->magnitude ? next->shift_min[field] : next->q_init[field]);
      m->last[lane][field] = 0;
      m->run[lane][field]  = 0;
    }
  }
}

void chg_model_reset(void *handle)
{
  struct chg_model *m = (struct chg_model *)handle;
  int lanes  = m->lanes;
  int width  = m->width;
  int coef_w = m->coef_w;
  int field;

  memset(m, 0, sizeof *m);
  m->lanes   = lanes;
  m->width   = width;
  m->coef_w  = coef_w;
  m->far_lag = CHG_FAR_LAG_MIN;
  m->seq_len = 2 * lanes + SEQ_EXTRA + lanes + HOLD_EXTRA;

  gear_reset(m, &m->gears[0], 0);
  gear_reset(m, &m->gears[1], 1);
  enter_gear(m, 0);
  m->block_log2 = m->gears[0].block_log2;

  m->low_power     = 4;
  m->degen_shift   = CHG_QUAL_DEGEN_SHIFT_RESET(log2_of(lanes));
  m->coh_shift     = 4u;
  m->mean_shift    = 6u;
  m->b_det_shift   = 10u;
  m->b_sens_shift  = 4u;
  m->s_sens_shift  = 10u;
  m->clip_limit    = 16u;
  m->revert_count  = 4u;
  m->acq_updates   = 64u;

  for (field = 0; field < FIELDS; field++) {
    m->force_min[field]  = coef_min(m);
    m->force_max[field]  = coef_max(m);
    m->staged_min[field] = coef_min(m);
    m->staged_max[field] = coef_max(m);
  }
}

void *chg_model_new(int lanes, int width, int coef_w)
{
  struct chg_model *m;

  if (lanes < 2 || lanes > LANES_MAX || (lanes & (lanes - 1)) != 0)
    return NULL;
  if (width < 8 || width > 14 || coef_w < width || coef_w > 24)
    return NULL;

  m = (struct chg_model *)calloc(1, sizeof *m);
  if (!m)
    return NULL;
  m->lanes  = lanes;
  m->width  = width;
  m->coef_w = coef_w;
  chg_model_reset(m);
  return m;
}

void chg_model_free(void *handle)
{
  free(handle);
}

/* ============================================================================
 * Register file
 * ============================================================================ */

enum reg_kind {
  REG_NONE,
  REG_ID,
  REG_CONFIG,
  REG_CTRL,
  REG_STATUS,
  REG_IRQ_STATUS,
  REG_IRQ_ENABLE,
  REG_OVR_STICKY,
  REG_VERDICT,
  REG_METRIC,
  REG_QUAL,
  REG_CLIP_LIMIT,
  REG_GUARD,
  REG_FREEZE,
  REG_GEAR,
  REG_COUNTER,
  REG_CLAMP,
  REG_CLAMP_FORCE,
  REG_STAT_GLOBAL,
  REG_STAT_LANE,
  REG_BANK_ACTIVE,
  REG_BANK_SHADOW,
  REG_BANK_GOOD
};

struct reg_ref {
  enum reg_kind kind;
  unsigned      unit;
  unsigned      word;
};

static struct reg_ref decode(const struct chg_model *m, unsigned addr)
{
  struct reg_ref ref = { REG_NONE, 0u, 0u };
  unsigned lanes = (unsigned)m->lanes;

  if (addr & 3u)
    return ref;

  switch (addr) {
  case CHG_ID:         ref.kind = REG_ID;         return ref;
  case CHG_CONFIG:     ref.kind = REG_CONFIG;     return ref;
  case CHG_CTRL:       ref.kind = REG_CTRL;       return ref;
  case CHG_STATUS:     ref.kind = REG_STATUS;     return ref;
  case CHG_IRQ_STATUS: ref.kind = REG_IRQ_STATUS; return ref;
  case CHG_IRQ_ENABLE: ref.kind = REG_IRQ_ENABLE; return ref;
  case CHG_OVR_STICKY: ref.kind = REG_OVR_STICKY; return ref;
  case CHG_VERDICT:    ref.kind = REG_VERDICT;    return ref;
  case CHG_METRIC:     ref.kind = REG_METRIC;     return ref;
  case CHG_QUAL:       ref.kind = REG_QUAL;       return ref;
  case CHG_CLIP_LIMIT: ref.kind = REG_CLIP_LIMIT; return ref;
  case CHG_GUARD:      ref.kind = REG_GUARD;      return ref;
  case CHG_FREEZE:     ref.kind = REG_FREEZE;     return ref;
  default:             break;
  }

  if (addr >= CHG_GEAR_ACQ && addr < CHG_GEAR_ACQ + 4u * CHG_GEAR_WORDS) {
    ref.kind = REG_GEAR;
    ref.word = (addr - CHG_GEAR_ACQ) / 4u;
  } else if (addr >= CHG_GEAR_TRK && addr < CHG_GEAR_TRK + 4u * CHG_GEAR_WORDS) {
    ref.kind = REG_GEAR;
    ref.unit = 1u;
    ref.word = (addr - CHG_GEAR_TRK) / 4u;
  } else if (addr >= CHG_COUNTERS && addr < CHG_COUNTERS + 4u * CHG_NUM_COUNTERS) {
    ref.kind = REG_COUNTER;
    ref.word = (addr - CHG_COUNTERS) / 4u;
  } else if (addr >= CHG_CLAMP && addr < CHG_CLAMP + 4u * CHG_CLAMP_WORDS) {
    ref.kind = REG_CLAMP;
    ref.word = (addr - CHG_CLAMP) / 4u;
  } else if (addr >= CHG_CLAMP_FORCE && addr < CHG_CLAMP_FORCE + 4u * CHG_CLAMP_WORDS) {
    ref.kind = REG_CLAMP_FORCE;
    ref.word = (addr - CHG_CLAMP_FORCE) / 4u;
  } else if (addr >= CHG_STAT_GLOBAL && addr <= CHG_STAT_SNAP_INFO) {
    ref.kind = REG_STAT_GLOBAL;
    ref.word = (addr - CHG_STAT_GLOBAL) / 4u;
  } else if (addr >= CHG_STAT_LANE && addr < CHG_STAT_LANE + CHG_STAT_LANE_STRIDE * lanes) {
    ref.unit = (addr - CHG_STAT_LANE) / CHG_STAT_LANE_STRIDE;
    ref.word = (addr % CHG_STAT_LANE_STRIDE) / 4u;
    if (ref.word < 2u * CHG_NUM_LANE_STATS)
      ref.kind = REG_STAT_LANE;
  } else if (addr >= CHG_BANK_ACTIVE && addr < CHG_BANK_GOOD + 0x100u) {
    unsigned offset = addr & 0xFFu;

    ref.unit = offset / CHG_BANK_LANE_STRIDE;
    ref.word = (offset % CHG_BANK_LANE_STRIDE) / 4u;
    if (ref.unit < lanes) {
      if (addr < CHG_BANK_SHADOW)
        ref.kind = REG_BANK_ACTIVE;
      else if (addr < CHG_BANK_GOOD)
        ref.kind = REG_BANK_SHADOW;
      else
        ref.kind = REG_BANK_GOOD;
    }
  }
  return ref;
}

static int writable(enum reg_kind kind)
{
  switch (kind) {
  case REG_CTRL:
  case REG_IRQ_STATUS:
  case REG_IRQ_ENABLE:
  case REG_OVR_STICKY:
  case REG_QUAL:
  case REG_CLIP_LIMIT:
  case REG_GUARD:
  case REG_FREEZE:
  case REG_GEAR:
  case REG_CLAMP:
  case REG_BANK_SHADOW:
    return 1;
  default:
    return 0;
  }
}

static unsigned coef_word(const struct chg_model *m, int value)
{
  return (unsigned)sign_extend(value, m->coef_w);
}

static unsigned read_gear(const struct gear *gear, unsigned word)
{
  switch (word) {
  case 0:
    return gear->block_log2 << CHG_GEAR_BLOCK_LOG2_SHIFT
         | gear->up_run     << CHG_GEAR_UP_RUN_SHIFT
         | gear->leak_shift << CHG_GEAR_LEAK_SHIFT_SHIFT;
  case 5:
    return gear->good_bound;
  case 6:
    return gear->revert_bound;
  case 7: {
    unsigned word_value = 0u;
    int      field;

    for (field = 0; field < FIELDS; field++)
      word_value |= (gear->shift_min[field] | gear->shift_span[field] << CHG_GEAR_MAG_SPAN_SHIFT)
                    << CHG_GEAR_MAG_SHIFT(field);
    return word_value;
  }
  default:
    return gear->q_min[word - 1]  << CHG_GEAR_Q_MIN_SHIFT
         | gear->q_max[word - 1]  << CHG_GEAR_Q_MAX_SHIFT
         | gear->q_init[word - 1] << CHG_GEAR_Q_INIT_SHIFT;
  }
}

static long long lane_stat(const struct chg_model *m, unsigned stat, unsigned lane)
{
  switch (stat) {
  case CHG_STAT_MEAN:  return m->snap.mean[lane];
  case CHG_STAT_POWER: return m->snap.power[lane];
  case CHG_STAT_PAIR:  return m->snap.pair[lane];
  case CHG_STAT_LAG:   return m->snap.lag[lane];
  case CHG_STAT_FAR:   return m->snap.far[lane];
  default:             return m->snap.alt[lane];
  }
}

/* a split statistic, reading its low word fills the holding register */
static unsigned read_split(struct chg_model *m, long long value, unsigned word)
{
  unsigned long long bits = (unsigned long long)value;

  if (word & 1u)
    return m->hold;
  m->hold = (unsigned)(bits >> 32);
  return (unsigned)bits;
}

static unsigned status_word(const struct chg_model *m)
{
  return (engine_owns(m)     ? CHG_STATUS_ENGINE_OWNS    : 0u)
       | (m->swap_pending    ? CHG_STATUS_SWAP_PENDING   : 0u)
       | (m->commit_pending  ? CHG_STATUS_COMMIT_PENDING : 0u)
       | (m->gear            ? CHG_STATUS_GEAR           : 0u)
       | (m->armed           ? CHG_STATUS_ARMED          : 0u)
       | (m->block_enabled   ? CHG_STATUS_BLOCK_ENABLED  : 0u)
       | m->bad_run    << CHG_STATUS_BAD_RUN_SHIFT
       | m->block_log2 << CHG_STATUS_BLOCK_LOG2_SHIFT;
}

static unsigned read_register(struct chg_model *m, struct reg_ref ref)
{
  switch (ref.kind) {
  case REG_ID:
    return CHG_ID_VALUE;
  case REG_CONFIG:
    return (unsigned)m->lanes  << CHG_CONFIG_LANES_SHIFT
         | (unsigned)m->width  << CHG_CONFIG_WIDTH_SHIFT
         | (unsigned)m->coef_w << CHG_CONFIG_COEF_W_SHIFT
         | CHG_LATENCY         << CHG_CONFIG_LATENCY_SHIFT;
  case REG_CTRL:
    return (m->enable ? CHG_CTRL_ENABLE : 0u) | (m->magnitude ? CHG_CTRL_MAGNITUDE : 0u);
  case REG_STATUS:
    return status_word(m);
  case REG_IRQ_STATUS:
    return m->irq_status;
  case REG_IRQ_ENABLE:
    return m->irq_enable;
  case REG_OVR_STICKY:
    return m->ovr_sticky;
  case REG_VERDICT:
    return m->verdict;
  case REG_METRIC:
    return m->metric;
  case REG_QUAL:
    return ((unsigned)m->low_power & 0x3Fu) << CHG_QUAL_LOW_POWER_SHIFT
         | m->degen_shift << CHG_QUAL_DEGEN_SHIFT_SHIFT
         | m->coh_shift   << CHG_QUAL_COH_SHIFT_SHIFT
         | m->mean_shift  << CHG_QUAL_MEAN_SHIFT_SHIFT;
  case REG_CLIP_LIMIT:
    return m->clip_limit;
  case REG_GUARD:
    return m->revert_count << CHG_GUARD_REVERT_COUNT_SHIFT
         | m->acq_updates  << CHG_GUARD_ACQ_UPDATES_SHIFT;
  case REG_FREEZE:
    return m->b_det_shift  << CHG_FREEZE_B_DET_SHIFT
         | m->b_sens_shift << CHG_FREEZE_B_SENS_SHIFT
         | m->s_sens_shift << CHG_FREEZE_S_SENS_SHIFT;
  case REG_GEAR:
    return read_gear(&m->gears[ref.unit], ref.word);
  case REG_COUNTER:
    return m->counters[ref.word];
  case REG_CLAMP:
    return coef_word(m, (ref.word & 1u) ? m->staged_max[ref.word / 2u]
                                        : m->staged_min[ref.word / 2u]);
  case REG_CLAMP_FORCE:
    return coef_word(m, (ref.word & 1u) ? m->force_max[ref.word / 2u]
                                        : m->force_min[ref.word / 2u]);
  case REG_STAT_GLOBAL:
    switch (ref.word) {
    case 0: case 1:
      return read_split(m, m->snap.near_sum, ref.word);
    case 2: case 3:
      return read_split(m, m->snap.wide_sum, ref.word);
    case 4:
      return m->snap.clip_count;
    case 5:
      return m->snap.sat_count;
    default:
      return (m->snap.aborted ? CHG_SNAP_INFO_ABORTED : 0u)
           | (m->snap_enabled ? CHG_SNAP_INFO_ENABLED : 0u)
           | m->snap_log2 << CHG_SNAP_INFO_LOG2_SHIFT
           | (m->snap_taken   ? CHG_SNAP_INFO_TAKEN   : 0u)
           | (unsigned)m->snap_far_lag << CHG_SNAP_INFO_FAR_LAG_SHIFT;
    }
  case REG_STAT_LANE:
    return read_split(m, lane_stat(m, ref.word / 2u, ref.unit), ref.word);
  case REG_BANK_ACTIVE:
    return coef_word(m, m->active[ref.unit][ref.word]);
  case REG_BANK_SHADOW:
    return coef_word(m, m->shadow[ref.unit][ref.word]);
  case REG_BANK_GOOD:
    return coef_word(m, m->good[ref.unit][ref.word]);
  default:
    return 0u;
  }
}

static int staged_clamps_ordered(const struct chg_model *m)
{
  int field;

  for (field = 0; field < FIELDS; field++)
    if (m->staged_min[field] > m->staged_max[field])
      return 0;
  return 1;
}

/* returns nonzero when the write ends with PSLVERR */
static int write_refused(const struct chg_model *m, struct reg_ref ref,
                         unsigned data, unsigned strobe)
{
  int owned = engine_owns(m) || m->swap_pending;

  if (ref.kind == REG_NONE || !writable(ref.kind) || strobe != 0xFu)
    return 1;
  if ((ref.kind == REG_BANK_SHADOW || ref.kind == REG_CLAMP) && owned)
    return 1;
  if (ref.kind == REG_CTRL && (data & CHG_CTRL_COMMIT))
    return owned || !staged_clamps_ordered(m);
  return 0;
}

static void write_gear(struct gear *gear, unsigned word, unsigned data)
{
  switch (word) {
  case 0:
    gear->block_log2 = (data & CHG_GEAR_BLOCK_LOG2_MASK) >> CHG_GEAR_BLOCK_LOG2_SHIFT;
    gear->up_run     = (data & CHG_GEAR_UP_RUN_MASK)     >> CHG_GEAR_UP_RUN_SHIFT;
    gear->leak_shift = (data & CHG_GEAR_LEAK_SHIFT_MASK) >> CHG_GEAR_LEAK_SHIFT_SHIFT;
    break;
  case 5:
    gear->good_bound = data;
    break;
  case 6:
    gear->revert_bound = data;
    break;
  case 7: {
    int field;

    for (field = 0; field < FIELDS; field++) {
      unsigned byte = data >> CHG_GEAR_MAG_SHIFT(field);

      gear->shift_min[field]  = byte & CHG_GEAR_MAG_MIN_MASK;
      gear->shift_span[field] = (byte & CHG_GEAR_MAG_SPAN_MASK) >> CHG_GEAR_MAG_SPAN_SHIFT;
    }
    break;
  }
  default:
    gear->q_min[word - 1]  = (data & CHG_GEAR_Q_MIN_MASK)  >> CHG_GEAR_Q_MIN_SHIFT;
    gear->q_max[word - 1]  = (data & CHG_GEAR_Q_MAX_MASK)  >> CHG_GEAR_Q_MAX_SHIFT;
    gear->q_init[word - 1] = (data & CHG_GEAR_Q_INIT_MASK) >> CHG_GEAR_Q_INIT_SHIFT;
    break;
  }
}

static void write_register(struct chg_model *m, struct reg_ref ref, unsigned data)
{
  int value = (int)sign_extend((long long)data, m->coef_w);

  switch (ref.kind) {
  case REG_CTRL:
    m->enable    = (data & CHG_CTRL_ENABLE) != 0;
    m->magnitude = (data & CHG_CTRL_MAGNITUDE) != 0;
    if (data & CHG_CTRL_CLEAR_COUNTERS)
      memset(m->counters, 0, sizeof m->counters);
    if (data & CHG_CTRL_COMMIT) {
      m->swap_pending   = 1;
      m->commit_pending = 1;
    }
    break;
  case REG_IRQ_STATUS:
    m->irq_status &= ~data;
    break;
  case REG_IRQ_ENABLE:
    m->irq_enable = data & CHG_IRQ_ALL;
    break;
  case REG_OVR_STICKY:
    m->ovr_sticky &= ~data;
    break;
  case REG_QUAL:
    m->low_power   = (int)sign_extend((data & CHG_QUAL_LOW_POWER_MASK) >> CHG_QUAL_LOW_POWER_SHIFT, 6);
    m->degen_shift = (data & CHG_QUAL_DEGEN_SHIFT_MASK) >> CHG_QUAL_DEGEN_SHIFT_SHIFT;
    m->coh_shift   = (data & CHG_QUAL_COH_SHIFT_MASK)   >> CHG_QUAL_COH_SHIFT_SHIFT;
    m->mean_shift  = (data & CHG_QUAL_MEAN_SHIFT_MASK)  >> CHG_QUAL_MEAN_SHIFT_SHIFT;
    break;
  case REG_CLIP_LIMIT:
    m->clip_limit = data & CHG_CLIP_LIMIT_MASK;
    break;
  case REG_GUARD:
    m->revert_count = (data & CHG_GUARD_REVERT_COUNT_MASK) >> CHG_GUARD_REVERT_COUNT_SHIFT;
    m->acq_updates  = (data & CHG_GUARD_ACQ_UPDATES_MASK)  >> CHG_GUARD_ACQ_UPDATES_SHIFT;
    break;
  case REG_FREEZE:
    m->b_det_shift  = (data & CHG_FREEZE_B_DET_MASK)  >> CHG_FREEZE_B_DET_SHIFT;
    m->b_sens_shift = (data & CHG_FREEZE_B_SENS_MASK) >> CHG_FREEZE_B_SENS_SHIFT;
    m->s_sens_shift = (data & CHG_FREEZE_S_SENS_MASK) >> CHG_FREEZE_S_SENS_SHIFT;
    break;
  case REG_GEAR:
    write_gear(&m->gears[ref.unit], ref.word, data);
    break;
  case REG_CLAMP:
    if (ref.word & 1u)
      m->staged_max[ref.word / 2u] = value;
    else
      m->staged_min[ref.word / 2u] = value;
    break;
  case REG_BANK_SHADOW:
    m->shadow[ref.unit][ref.word] =
      (int)limit(value, m->force_min[ref.word], m->force_max[ref.word]);
    break;
  default:
    break;
  }
}

/* ============================================================================
 * Per-block sequence
 * ============================================================================ */

static void decide(struct chg_model *m, unsigned *causes)
{
  const struct gear *gear = &m->gears[m->gear];
  int       k_active[LANES_MAX];
  int       e_k[LANES_MAX], e_g[LANES_MAX], e_s[LANES_MAX], e_b[LANES_MAX];
  int       shift[FIELDS];
  long long metric;
  int       verdict, qualified, b_freeze;
  int       good = 0, revert = 0;
  int       lane, reason;

  for (lane = 0; lane < m->lanes; lane++)
    k_active[lane] = m->active[lane][CHG_FIELD_K];

  verdict = chg_ref_error_mode(m->lanes, m->width, m->coef_w,
                               (int)m->snap_log2, m->snap_far_lag, m->snap_enabled,
                               m->snap.aborted, (int)m->snap.clip_count,
                               m->snap.mean, m->snap.power, m->snap.pair,
                               m->snap.lag, m->snap.alt, m->snap.far,
                               m->snap.near_sum, m->snap.wide_sum, k_active,
                               m->low_power, (int)m->degen_shift, (int)m->coh_shift,
                               (int)m->mean_shift, (int)m->clip_limit,
                               (int)m->b_det_shift, (int)m->b_sens_shift,
                               (int)m->s_sens_shift, m->magnitude,
                               e_k, e_g, e_s, e_b, shift, &metric);
  qualified = (verdict & CHG_VERDICT_QUALIFIED) != 0;
  b_freeze  = (verdict & CHG_VERDICT_B_FREEZE) != 0;
  memcpy(m->last_error[CHG_FIELD_K], e_k, sizeof e_k);
  memcpy(m->last_error[CHG_FIELD_G], e_g, sizeof e_g);
  memcpy(m->last_error[CHG_FIELD_S], e_s, sizeof e_s);
  memcpy(m->last_error[CHG_FIELD_B], e_b, sizeof e_b);
  memcpy(m->last_shift, shift, sizeof shift);

  if (qualified) {
    int q_min[FIELDS], q_max[FIELDS], q_free[FIELDS];
    int frozen[FIELDS] = { 0, 0, 0, 0 };
    int limited[FIELDS] = { 0, 0, 0, 0 };
    int active_carry[FIELDS];
    int active_alt_carry = m->alt_carry;
    int alt_correction = 0;
    int field;

    frozen[CHG_FIELD_S] = (verdict & CHG_VERDICT_S_FREEZE) != 0;
    frozen[CHG_FIELD_B] = b_freeze;
    for (field = 0; field < FIELDS; field++) {
      q_min[field] = (int)(m->magnitude ? gear->shift_min[field] : gear->q_min[field]);
      q_max[field] = m->magnitude ? shift_max(gear, field) : (int)gear->q_max[field];
      q_free[field] = (int)gear->q_init[field];
    }

    /* adaptation */
    for (lane = 0; lane < m->lanes; lane++) {
      int error[FIELDS], lane_limited[FIELDS];

      error[CHG_FIELD_K] = e_k[lane];
      error[CHG_FIELD_G] = e_g[lane];
      error[CHG_FIELD_S] = e_s[lane];
      error[CHG_FIELD_B] = e_b[lane];
      chg_ref_adapt_lane(m->coef_w, m->magnitude, frozen, shift,
                         error, m->active[lane], m->force_min, m->force_max,
                         q_min, q_max, q_free, (int)gear->up_run, (int)gear->leak_shift,
                         m->q[lane], m->last[lane], m->run[lane], m->shadow[lane],
                         lane_limited);
      for (field = 0; field < FIELDS; field++)
        limited[field] |= lane_limited[field];
    }

    /* alternating component of B, which the block does not observe */
    if (verdict & CHG_VERDICT_B_ALT_HOLD) {
      long long alt_sum = 0;

      for (lane = 0; lane < m->lanes; lane++) {
        int change = m->shadow[lane][CHG_FIELD_B] - m->active[lane][CHG_FIELD_B];

        alt_sum += (lane & 1) ? -change : change;
      }
      alt_correction = chg_ref_hold(m->lanes, alt_sum, limited[CHG_FIELD_B], &m->alt_carry);
    }

    /* common-mode hold, skipped for a field that a clamp limited */
    memcpy(active_carry, m->carry, sizeof active_carry);
    for (field = 0; field < FIELDS; field++) {
      long long change_sum = 0;
      int       correction;

      for (lane = 0; lane < m->lanes; lane++)
        change_sum += m->shadow[lane][field] - m->active[lane][field];
      correction = chg_ref_hold(m->lanes, change_sum, limited[field], &m->carry[field]);
      for (lane = 0; lane < m->lanes; lane++) {
        long long held = (long long)m->shadow[lane][field] - correction;

        if (field == (int)CHG_FIELD_B)
          held -= (lane & 1) ? -alt_correction : alt_correction;
        m->shadow[lane][field] = (int)limit(held, m->force_min[field], m->force_max[field]);
      }
    }

    /* guard */
    if ((unsigned long long)metric <= gear->good_bound) {
      good = 1;
      memcpy(m->good, m->active, sizeof m->good);
      memcpy(m->good_carry, active_carry, sizeof m->good_carry);
      m->good_alt_carry = active_alt_carry;
      m->armed   = 1;
      m->bad_run = 0u;
    } else if ((unsigned long long)metric > gear->revert_bound) {
      if (m->bad_run < BAD_RUN_MAX)
        m->bad_run++;
    } else {
      m->bad_run = 0u;
    }
    revert = m->armed && m->bad_run >= (m->revert_count ? m->revert_count : 1u);

    if (revert) {
      memcpy(m->shadow, m->good, sizeof m->shadow);
      m->bad_run      = 0u;
      m->update_count = 0u;
      memcpy(m->carry, m->good_carry, sizeof m->carry);
      m->alt_carry = m->good_alt_carry;
      if (m->gear)
        *causes |= CHG_IRQ_GEAR_CHANGE;
      enter_gear(m, 0);
      count(m, CHG_CNT_REVERTS);
      *causes |= CHG_IRQ_REVERT;
    } else {
      count(m, CHG_CNT_UPDATES);
      if (m->update_count < UPDATES_MAX)
        m->update_count++;
      if (m->gear == 0 && m->update_count >= m->acq_updates) {
        enter_gear(m, 1);
        *causes |= CHG_IRQ_GEAR_CHANGE;
      }
    }
    m->swap_pending = 1;
  }

  /* verdict and counters */
  count(m, CHG_CNT_BLOCKS);
  for (reason = 0; reason < 6; reason++)
    if (verdict & (1 << reason))
      count(m, CHG_CNT_FRZ_DISABLED + (unsigned)reason);
  if (qualified && b_freeze)
    count(m, CHG_CNT_B_FROZEN);

  *causes |= CHG_IRQ_BLOCK_DONE;
  if (!qualified)
    *causes |= CHG_IRQ_FREEZE;

  m->verdict = (unsigned)verdict
             | (good   ? CHG_VERDICT_GOOD   : 0u)
             | (revert ? CHG_VERDICT_REVERT : 0u)
             | CHG_VERDICT_VALID;
  m->metric = (unsigned long long)metric > 0xFFFFFFFFull ? 0xFFFFFFFFu : (unsigned)metric;
}

/* ============================================================================
 * Statistics
 * ============================================================================ */

static void add_sums(struct sums *total, const struct sums *part, int lanes)
{
  int lane;

  for (lane = 0; lane < lanes; lane++) {
    total->mean[lane]  += part->mean[lane];
    total->power[lane] += part->power[lane];
    total->pair[lane]  += part->pair[lane];
    total->lag[lane]   += part->lag[lane];
    total->alt[lane]   += part->alt[lane];
    total->far[lane]   += part->far[lane];
  }
  total->near_sum   += part->near_sum;
  total->wide_sum   += part->wide_sum;
  total->clip_count  += part->clip_count;
  total->sat_count   += part->sat_count;
  total->aborted     |= part->aborted;
}

/* lane position of word k, positions past the last lane taken from word k+1 */
static long long ahead(const struct result *word, const struct result *next, int lanes,
                       int position)
{
  return position < lanes ? word->y[position] : next->y[position - lanes];
}

/* products of window word k (held) with word k+1 (on the stream output) */
static void form_products(struct chg_model *m, const struct result *word,
                          const struct result *next)
{
  struct sums *p = &m->product;
  int lanes = m->lanes;
  int d     = m->far_lag;
  int lane;

  memset(p, 0, sizeof *p);
  m->product_valid = word->window;
  m->product_last  = word->window && !next->window;
  if (!word->window)
    return;

  for (lane = 0; lane < lanes; lane++) {
    long long y = word->y[lane];

    p->mean[lane]  = y;
    p->power[lane] = y * y;
    p->pair[lane]  = y * ahead(word, next, lanes, lane + 1);
    p->lag[lane]   = y * next->y[lane];
    p->alt[lane]   = (word->index & 1u) ? -y : y;
    p->far[lane]   = y * ahead(word, next, lanes, lane + d);
    p->near_sum   += y * ahead(word, next, lanes, lane + d - 1);
  }

  /* Lane 1's partner at lag 3 lies two words ahead at two lanes, so lane 0's
   * product stands for both. */
  if (lanes == 2) {
    p->wide_sum = 2 * (long long)word->y[0] * next->y[1];
  } else {
    for (lane = 0; lane < lanes; lane++)
      p->wide_sum += (long long)word->y[lane] * ahead(word, next, lanes, lane + d + 1);
  }
  p->clip_count = word->ovr != 0u;
  p->sat_count  = word->sat != 0u;
  p->aborted    = !word->valid || !next->valid;
}

static void step_statistics(struct chg_model *m)
{
  const struct result *out = &m->stage[4];

  /* snapshot, SNAP_DELAY cycles after the last window word left the stream */
  m->snap_valid = 0;
  if (m->snap_wait > 0 && --m->snap_wait == 0) {
    m->snap         = m->accum;
    m->snap_enabled = m->block_enabled;
    m->snap_log2    = m->block_log2;
    m->snap_taken   = 1;
    m->snap_valid   = 1;
    m->snap_far_lag = m->far_lag;
    if (m->lanes > 2)
      m->far_lag = m->far_lag == CHG_FAR_LAG_MAX ? CHG_FAR_LAG_MIN : m->far_lag + 1;
    memset(&m->accum, 0, sizeof m->accum);
  }

  /* accumulate */
  if (m->product_valid) {
    add_sums(&m->accum, &m->product, m->lanes);
    if (m->product_last)
      m->snap_wait = SNAP_DELAY - 3;
  }

  /* multiply */
  form_products(m, &m->held, out);
  m->held = *out;
}

/* ============================================================================
 * Datapath
 * ============================================================================ */

static void filter_word(struct chg_model *m, struct result *dst)
{
  int lanes = m->lanes;
  int lane;

  memset(dst, 0, sizeof *dst);
  dst->valid  = m->d2.valid;
  dst->start  = m->d2.start;
  dst->window = m->d2.window;
  dst->index  = m->d2.index;
  if (!dst->valid)
    return;

  dst->ovr = m->d2.ovr;
  for (lane = 0; lane < lanes; lane++) {
    int x_prev = lane == 0 ? m->d2_prev : m->d2.sample[lane - 1];
    int x_next = lane == lanes - 1 ? m->d2_next : m->d2.sample[lane + 1];
    int sat;

    dst->y[lane] = chg_ref_lane_fir(m->width, m->coef_w, x_prev, m->d2.sample[lane], x_next,
                                    m->active[lane][CHG_FIELD_K], m->active[lane][CHG_FIELD_G],
                                    m->active[lane][CHG_FIELD_S], m->active[lane][CHG_FIELD_B],
                                    &sat);
    if (sat)
      dst->sat |= 1u << lane;
  }
}

static void step_datapath(struct chg_model *m, const struct word *input)
{
  int stage;

  for (stage = 4; stage > 0; stage--)
    m->stage[stage] = m->stage[stage - 1];
  filter_word(m, &m->stage[0]);

  m->d2      = m->d1;
  m->d2_prev = m->d1_prev;
  m->d2_next = m->d0.sample[0];
  m->d1_prev = m->d1.sample[m->lanes - 1];
  m->d1      = m->d0;
  m->d0      = *input;
}

static void frame_input(struct chg_model *m, struct word *word, int valid,
                        const int *data, unsigned ovr, int enable, unsigned log2)
{
  int lane;

  if (!m->started || m->index + 1u >= (1u << m->block_log2) + GUARD_WORDS) {
    m->started       = 1;
    m->index         = 0u;
    m->block_log2    = limit_log2(log2);
    m->block_enabled = enable;
  } else {
    m->index++;
  }

  memset(word, 0, sizeof *word);
  word->valid  = valid;
  word->start  = m->index == 0u;
  word->window = m->index < (1u << m->block_log2);
  word->index  = m->index;
  if (!valid)
    return;

  word->ovr = ovr & ((1u << m->lanes) - 1u);
  for (lane = 0; lane < m->lanes; lane++)
    word->sample[lane] = (int)sign_extend(data[lane], m->width);
}

/* ============================================================================
 * Swap point
 * ============================================================================ */

static void land_swap(struct chg_model *m)
{
  int lane, field;

  if (m->commit_pending) {
    for (field = 0; field < FIELDS; field++) {
      m->force_min[field] = m->staged_min[field];
      m->force_max[field] = m->staged_max[field];
    }
    for (lane = 0; lane < m->lanes; lane++) {
      for (field = 0; field < FIELDS; field++) {
        int value = (int)limit(m->shadow[lane][field], m->force_min[field], m->force_max[field]);

        m->active[lane][field] = value;
        m->shadow[lane][field] = value;
        m->good[lane][field]   = value;
      }
    }
  } else {
    memcpy(m->active, m->shadow, sizeof m->active);
  }
  m->swap_done      = 1;
  m->commit_done    = m->commit_pending;
  m->swap_pending   = 0;
  m->commit_pending = 0;
}

/* The bank reports a landed swap in the cycle after the swap edge, so its
 * causes and the return of a commit to acquisition follow one edge later. */
static void after_swap(struct chg_model *m, int commit, unsigned *causes)
{
  *causes |= CHG_IRQ_SWAP;
  if (!commit)
    return;

  *causes |= CHG_IRQ_COMMIT_DONE;
  if (m->gear)
    *causes |= CHG_IRQ_GEAR_CHANGE;
  m->armed        = 0;
  m->bad_run      = 0u;
  m->update_count = 0u;
  memset(m->carry, 0, sizeof m->carry);
  memset(m->good_carry, 0, sizeof m->good_carry);
  m->alt_carry      = 0;
  m->good_alt_carry = 0;
  enter_gear(m, 0);
}

/* ============================================================================
 * Clock edge
 * ============================================================================ */

void chg_model_step(void *handle, int rst_n,
                    int adc_valid, const int *adc_data, int adc_ovr,
                    int psel, int penable, int pwrite,
                    int paddr, int pwdata, int pstrb)
{
  struct chg_model *m = (struct chg_model *)handle;
  const struct gear *gear = &m->gears[m->gear];
  int            enable_before = m->enable;
  unsigned       log2_before   = gear->block_log2;
  int            swap_now      = m->d1.start && m->swap_pending;
  int            act;
  int            write_pending = 0;
  struct reg_ref ref           = { REG_NONE, 0u, 0u };
  unsigned       wdata         = (unsigned)pwdata;
  unsigned       causes        = 0u;
  unsigned       ovr_seen      = 0u;
  int            swap_landed   = m->swap_done;
  int            commit_landed = m->commit_done;
  struct word    input;

  m->swap_done   = 0;
  m->commit_done = 0;

  /* reset and synchronizer */
  if (!rst_n) {
    chg_model_reset(m);
    return;
  }
  if (!m->sync_out) {
    m->sync_out   = m->sync_first;
    m->sync_first = 1;
    return;
  }

  /* APB access phase, evaluated on the state before the edge */
  act = psel && penable && !m->pready && !seq_busy(m);
  if (act) {
    ref = decode(m, (unsigned)paddr & CHG_ADDR_MASK);
    if (pwrite) {
      m->pslverr    = write_refused(m, ref, wdata, (unsigned)pstrb & 0xFu);
      m->prdata     = 0u;
      write_pending = !m->pslverr;
    } else {
      m->pslverr = ref.kind == REG_NONE;
      m->prdata  = m->pslverr ? 0u : read_register(m, ref);
    }
    m->pready = 1;
  } else {
    m->pready  = 0;
    m->pslverr = 0;
    m->prdata  = 0u;
  }

  if (swap_landed)
    after_swap(m, commit_landed, &causes);

  /* sequence */
  if (m->seq_count == 1)
    decide(m, &causes);
  if (m->snap_valid)
    m->seq_count = m->seq_len;
  else if (m->seq_count > 0)
    m->seq_count--;

  /* output word events */
  if (m->stage[4].valid && m->stage[4].sat) {
    causes |= CHG_IRQ_OUT_SAT;
    count(m, CHG_CNT_SAT_WORDS);
  }

  step_statistics(m);

  /* input word events, from the input register */
  if (m->d0.valid && m->d0.ovr) {
    causes   |= CHG_IRQ_OVERRANGE;
    ovr_seen  = m->d0.ovr;
  }
  if (!m->d0.valid && m->d1.valid) {
    causes |= CHG_IRQ_STREAM_GAP;
    count(m, CHG_CNT_STREAM_GAPS);
  }

  frame_input(m, &input, adc_valid != 0, adc_data, (unsigned)adc_ovr,
              enable_before, log2_before);
  step_datapath(m, &input);

  if (swap_now)
    land_swap(m);

  /* APB write, then the causes of this edge over any W1C clear */
  if (write_pending)
    write_register(m, ref, wdata);
  m->irq_status |= causes;
  m->ovr_sticky |= ovr_seen;
}

/* ============================================================================
 * Observation
 * ============================================================================ */

void chg_model_outputs(void *handle, int *tvalid, int *tdata, int *tuser,
                       int *prdata, int *pready, int *pslverr, int *irq)
{
  const struct chg_model *m = (const struct chg_model *)handle;
  const struct result *out = &m->stage[4];
  unsigned user = 0u;
  int lane;

  for (lane = 0; lane < LANES_MAX; lane++) {
    int active_lane = lane < m->lanes && out->valid;

    tdata[lane] = active_lane ? out->y[lane] : 0;
    if (active_lane && (((out->ovr | out->sat) >> lane) & 1u))
      user |= 1u << lane;
  }
  *tvalid  = out->valid;
  *tuser   = (int)user;
  *prdata  = (int)m->prdata;
  *pready  = m->pready;
  *pslverr = m->pslverr;
  *irq     = (m->irq_status & m->irq_enable) != 0u;
}

int chg_model_bank(void *handle, int bank, int lane, int field)
{
  const struct chg_model *m = (const struct chg_model *)handle;

  if (lane < 0 || lane >= m->lanes || field < 0 || field >= FIELDS)
    return 0;
  switch (bank) {
  case 0:  return m->active[lane][field];
  case 1:  return m->shadow[lane][field];
  case 2:  return m->good[lane][field];
  default: return 0;
  }
}

long long chg_model_snap(void *handle, int stat, int lane)
{
  const struct chg_model *m = (const struct chg_model *)handle;

  if (stat <= 4 && (lane < 0 || lane >= m->lanes))
    return 0;
  switch (stat) {
  case 0:  return m->snap.mean[lane];
  case 1:  return m->snap.power[lane];
  case 2:  return m->snap.pair[lane];
  case 3:  return m->snap.lag[lane];
  case 4:  return m->snap.alt[lane];
  case 5:  return m->snap.near_sum;
  case 6:  return m->snap.wide_sum;
  case 7:  return m->snap.clip_count;
  case 8:  return m->snap.sat_count;
  case 9:  return m->snap.aborted;
  case 10: return m->snap_enabled;
  case 11: return m->snap_log2;
  case 12: return (lane < 0 || lane >= m->lanes) ? 0 : m->snap.far[lane];
  case 13: return m->snap_far_lag;
  default: return 0;
  }
}

int chg_model_snap_valid(void *handle)
{
  const struct chg_model *m = (const struct chg_model *)handle;

  return m->snap_valid;
}

int chg_model_swap_done(void *handle)
{
  const struct chg_model *m = (const struct chg_model *)handle;

  return m->swap_done;
}

int chg_model_state(void *handle, int what)
{
  const struct chg_model *m = (const struct chg_model *)handle;

  switch (what) {
  case 0:  return seq_busy(m);
  case 1:  return m->swap_pending;
  case 2:  return engine_owns(m);
  case 3:  return m->gear;
  case 4:  return m->armed;
  case 5:  return m->block_enabled;
  case 6:  return (int)m->block_log2;
  case 7:  return (int)m->index;
  case 8: case 9: case 10: case 11:
    return m->last_shift[what - 8];
  default: return 0;
  }
}

int chg_model_error(void *handle, int field, int lane)
{
  const struct chg_model *m = (const struct chg_model *)handle;

  if (lane < 0 || lane >= m->lanes || field < 0 || field >= FIELDS)
    return 0;
  return m->last_error[field][lane];
}
