/* ============================================================================
 * chg_iqc_model.c : bit-exact model of the I/Q corrector
 * ============================================================================ */

#include <stdlib.h>
#include <string.h>

#include "chg_iqc_model.h"

__extension__ typedef __int128 wide_t;

/* ============================================================================
 * Fixed figures
 * ============================================================================ */

#define MAX_S           CHG_IQC_MAX_SAMPLES
#define MAX_T           CHG_IQC_MAX_TAPS
#define MAX_FIELDS      (2 * MAX_T + 2)
#define LATENCY         7
#define SNAP_DELAY      12
#define DONE_DELAY      100
#define GUARD_BEATS     128
#define BLOCK_LOG2_MIN  8
#define BLOCK_LOG2_MAX  24
#define MEAN_FRAC       4
#define METRIC_FRAC     16
#define BAD_RUN_MAX     15
#define COUNT_W         28
#define NUM_COUNTERS    12
#define NUM_CAUSES      7
#define PIPE_STAGES     5
#define ID_VALUE        0x43485101u

/* engine state words of the block-level interface */
#define ENGINE_GEAR     0
#define ENGINE_ARMED    1
#define ENGINE_BAD_RUN  2
#define ENGINE_UPDATES  3
#define ENGINE_Q        4
#define ENGINE_LAST     (ENGINE_Q + MAX_FIELDS)
#define ENGINE_RUN      (ENGINE_LAST + MAX_FIELDS)
#define ENGINE_WORDS    (ENGINE_RUN + MAX_FIELDS)

/* outcome words of the block-level interface */
#define OUT_REASONS     0
#define OUT_QUALIFIED   1
#define OUT_BAD         2
#define OUT_TAPS        3
#define OUT_OFFSETS     4
#define OUT_REVERT      5
#define OUT_GOOD        6
#define OUT_GEAR        7
#define OUT_NEW_GEAR    8
#define OUT_SWAP        9
#define OUT_KEEP_GOOD   10
#define OUT_WRITE       11
#define OUT_JUDGED      12
#define OUT_WORDS       13

enum { CLASS_OFFSET, CLASS_TAP, NUM_CLASSES };
enum { GEAR_ACQ, GEAR_TRK };
enum { REASON_DISABLED, REASON_LOW_POWER, REASON_CLIPPING, REASON_IMPROPER };

enum {
    CAUSE_BLOCK_DONE,
    CAUSE_SWAP,
    CAUSE_GEAR,
    CAUSE_FREEZE,
    CAUSE_REVERT,
    CAUSE_OVERRANGE,
    CAUSE_SATURATION
};

enum {
    COUNT_BLOCKS,
    COUNT_TAP_UPDATES,
    COUNT_OFFSET_UPDATES,
    COUNT_DISABLED,
    COUNT_LOW_POWER,
    COUNT_CLIPPING,
    COUNT_IMPROPER,
    COUNT_ABORTED,
    COUNT_GOOD,
    COUNT_REVERTS,
    COUNT_SWAPS,
    COUNT_OVERRANGE
};

/* register map */
#define ADDR_ID           0x000u
#define ADDR_CONFIG       0x004u
#define ADDR_TIMING       0x008u
#define ADDR_CTRL         0x00Cu
#define ADDR_STATUS       0x010u
#define ADDR_IRQ_STATUS   0x014u
#define ADDR_IRQ_ENABLE   0x018u
#define ADDR_OVR_STICKY   0x01Cu
#define ADDR_VERDICT      0x020u
#define ADDR_METRIC       0x024u
#define ADDR_QUAL         0x028u
#define ADDR_CLIP_LIMIT   0x02Cu
#define ADDR_GEAR_ACQ     0x040u
#define ADDR_GEAR_TRK     0x060u
#define ADDR_COUNTERS     0x080u
#define ADDR_CLAMP        0x0C0u
#define ADDR_CLAMP_FORCE  0x0D0u
#define ADDR_STAT_BLOCK   0x100u
#define ADDR_STAT_LAG     0x200u
#define ADDR_BANK_ACTIVE  0x800u
#define ADDR_BANK_SHADOW  0x880u
#define ADDR_BANK_GOOD    0x900u
#define ADDR_ECONST       0x980u
#define ADDR_MASK         0xFFFu

#define GEAR_WORDS        7
#define CLAMP_WORDS       4
#define STAT_BLOCK_WORDS  7
#define STAT_LAG_WORDS    8
#define STAT_LAG_STRIDE   0x20u
#define ECONST_WORDS      4

/* CTRL bits */
#define CTRL_ENABLE       (1u << 0)
#define CTRL_MAGNITUDE    (1u << 1)
#define CTRL_COMMIT       (1u << 8)
#define CTRL_RESTART      (1u << 9)
#define CTRL_CLEAR        (1u << 10)

/* reset settings; sign-mode bounds are for C = 18 */
#define STEP_BASE_COEF_W  18

static const int sign_acq_base[NUM_CLASSES][3] = {{0, 10, 8}, {2, 12, 10}};
static const int sign_trk_base[NUM_CLASSES][3] = {{0, 3, 2}, {2, 5, 4}};
static const int mag_acq_reset[NUM_CLASSES][3] = {{0, 3, 0}, {0, 3, 0}};
static const int mag_trk_reset[NUM_CLASSES][3] = {{2, 4, 3}, {2, 4, 3}};

/* ============================================================================
 * Types
 * ============================================================================ */

struct dims {
    int samples;
    int width;
    int taps;
    int coef_w;
    int sample_bits;
    int fields;
    int lead;
    int offset_frac;
};

struct step_bounds {
    int q_min;
    int q_max;
    int q_init;
};

struct gear_cfg {
    int                block_log2;
    int                up_run;
    int                leak_shift;
    struct step_bounds sign_step[NUM_CLASSES];
    struct step_bounds mag_step[NUM_CLASSES];
    uint32_t           good_bound;
    uint32_t           bad_bound;
};

struct qual_cfg {
    int      low_power;
    int      improper_shift;
    int      revert_count;
    int      acq_updates;
    uint32_t clip_limit;
};

/* every setting of one block, sampled at its first beat */
struct block_cfg {
    int             enabled;
    int             magnitude;
    int             gear;
    struct gear_cfg gears[2];
    struct qual_cfg qual;
};

struct sums {
    int64_t  sum_i;
    int64_t  sum_q;
    int64_t  ii[MAX_T];
    int64_t  qq[MAX_T];
    int64_t  iq[MAX_T];
    int64_t  qi[MAX_T];
    uint32_t clip_count;
    uint32_t sat_count;
};

/* guard and step state */
struct engine {
    int gear;
    int armed;
    int bad_run;
    int updates;
    int q[MAX_FIELDS];
    int last[MAX_FIELDS];
    int run[MAX_FIELDS];
};

struct clamps {
    int min[NUM_CLASSES];
    int max[NUM_CLASSES];
};

struct outcome {
    unsigned reasons;
    uint32_t metric;
    int      qualified;
    int      judged;
    int      bad;
    int      taps;
    int      offsets;
    int      revert;
    int      good;
    int      gear;
    int      new_gear;
    int      swap;
    int      keep_good;
    int      write;
    int64_t  error[MAX_FIELDS];
    int      shift[MAX_FIELDS];
    int      value[MAX_FIELDS];
};

struct beat {
    int      valid;
    int      start;
    int      acc;
    int      first;
    int      last;
    int32_t  i[MAX_S];
    int32_t  q[MAX_S];
    uint32_t ovr;
    uint32_t sat;
};

struct block_state {
    int              started;
    int              pos;
    int              n;
    int              enabled;
    struct block_cfg cfg;
};

struct sequence {
    int              busy;
    int              enabled;
    long long        done_cycle;
    long long        snap_cycle;
    int              snap_due;
    struct block_cfg cfg;
    int              n;
    struct sums      sums;
};

struct snapshot {
    struct sums sums;
    int         block_log2;
    int         enabled;
    int         magnitude;
    int         gear;
};

struct chg_iqc_model {
    struct dims        dims;
    long long          cycle;

    /* control and settings */
    int                enable;
    int                magnitude;
    struct gear_cfg    gears[2];
    struct qual_cfg    qual;
    uint32_t           irq_status;
    uint32_t           irq_enable;
    uint32_t           ovr_sticky;
    uint32_t           counters[NUM_COUNTERS];

    /* verdict of the last block */
    unsigned           verdict_reasons;
    int                verdict_taps;
    int                verdict_offsets;
    int                verdict_good;
    int                verdict_revert;
    int                verdict_gear;
    int                verdict_done;
    uint32_t           metric;

    /* banks */
    int                active[MAX_FIELDS];
    int                shadow[MAX_FIELDS];
    int                good[MAX_FIELDS];
    struct clamps      clamp_staged;
    struct clamps      clamp_force;
    int                swap_pending;
    int                commit_pending;
    int                shadow_written;
    int                decided_last;
    long long          swap_load_cycle;

    /* guard and steps */
    struct engine      engine;

    /* blocks */
    struct block_state block;
    int                restart_pending;
    struct sequence    seq;
    struct snapshot    snap;

    /* pipeline: R0, R1, then R2 .. R6 */
    struct beat        r0;
    struct beat        r1;
    struct beat        pipe[PIPE_STAGES];
    int32_t            hist_i[MAX_T];
    int32_t            hist_q[MAX_T];

    /* statistics */
    struct sums        acc;
    int32_t            zhist_i[MAX_T];
    int32_t            zhist_q[MAX_T];
};

/* ============================================================================
 * Arithmetic
 * ============================================================================ */

static long long sign_extend(long long value, int bits)
{
    unsigned long long top  = 1ull << (bits - 1);
    unsigned long long low  = (unsigned long long)value & ((top << 1) - 1u);

    return (long long)(low ^ top) - (long long)top;
}

static wide_t pow2(int shift)
{
    return (wide_t)1 << shift;
}

static wide_t magnitude_of(wide_t value)
{
    return value < 0 ? -value : value;
}

static int sign_of(wide_t value)
{
    return (value > 0) - (value < 0);
}

/* floor(value / 2^shift), value * 2^-shift for a negative shift */
static wide_t floor_shift(wide_t value, int shift)
{
    wide_t quotient;

    if (shift <= 0)
        return value * pow2(-shift);
    quotient = magnitude_of(value) / pow2(shift);
    if (value < 0) {
        quotient = -quotient;
        if (quotient * pow2(shift) != value)
            quotient -= 1;
    }
    return quotient;
}

/* tz of the design specification: toward zero, a left shift when negative */
static wide_t toward_zero(wide_t value, int shift)
{
    if (shift < 0)
        return value * pow2(-shift);
    return sign_of(value) * (magnitude_of(value) / pow2(shift));
}

/* L(x), -1 for x <= 0 */
static int lead_one(wide_t value)
{
    int position = -1;

    while (value > 0) {
        value >>= 1;
        position++;
    }
    return position;
}

/* largest power of two not above value, zero for zero */
static wide_t power_below(wide_t value)
{
    int position = lead_one(value);

    return position < 0 ? 0 : pow2(position);
}

static wide_t limit(wide_t value, wide_t low, wide_t high)
{
    if (value < low)
        value = low;
    if (value > high)
        value = high;
    return value;
}

static int limit_int(int value, int low, int high)
{
    if (value < low)
        value = low;
    if (value > high)
        value = high;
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
 * Settings
 * ============================================================================ */

static int class_of(int field)
{
    return field < 2 ? CLASS_OFFSET : CLASS_TAP;
}

static int q_limit(const struct dims *d, int value)
{
    return limit_int(value, 0, d->coef_w - 2);
}

static void gear_reset(const struct dims *d, int tracking, struct gear_cfg *gear)
{
    int cls;

    gear->block_log2 = tracking ? 16 : 12;
    gear->up_run     = 3;
    gear->leak_shift = 8;
    for (cls = 0; cls < NUM_CLASSES; cls++) {
        const int *sign = tracking ? sign_trk_base[cls] : sign_acq_base[cls];
        const int *mag  = tracking ? mag_trk_reset[cls] : mag_acq_reset[cls];
        int shift = d->coef_w - STEP_BASE_COEF_W;

        gear->sign_step[cls].q_min  = q_limit(d, sign[0] + shift);
        gear->sign_step[cls].q_max  = q_limit(d, sign[1] + shift);
        gear->sign_step[cls].q_init = q_limit(d, sign[2] + shift);
        gear->mag_step[cls].q_min   = q_limit(d, mag[0]);
        gear->mag_step[cls].q_max   = q_limit(d, mag[1]);
        gear->mag_step[cls].q_init  = q_limit(d, mag[2]);
    }
    gear->good_bound = tracking ? 0x1000u : 0x4000u;
    gear->bad_bound  = tracking ? 0x2000u : 0x10000u;
}

static void qual_reset(const struct dims *d, struct qual_cfg *qual)
{
    qual->low_power      = 2 * d->width - 17;
    qual->improper_shift = 2;
    qual->revert_count   = 4;
    qual->acq_updates    = 48;
    qual->clip_limit     = 16u;
}

static void clamps_reset(const struct dims *d, struct clamps *clamp)
{
    int cls;

    for (cls = 0; cls < NUM_CLASSES; cls++) {
        clamp->min[cls] = -(1 << (d->coef_w - 1));
        clamp->max[cls] = (1 << (d->coef_w - 1)) - 1;
    }
}

static uint32_t step_word(const struct step_bounds *step)
{
    return (uint32_t)step->q_min | ((uint32_t)step->q_max << 8) | ((uint32_t)step->q_init << 16);
}

static const struct step_bounds *gear_step(const struct gear_cfg *gear, int word)
{
    switch (word) {
    case 1:  return &gear->sign_step[CLASS_OFFSET];
    case 2:  return &gear->sign_step[CLASS_TAP];
    case 3:  return &gear->mag_step[CLASS_OFFSET];
    default: return &gear->mag_step[CLASS_TAP];
    }
}

static uint32_t gear_word(const struct gear_cfg *gear, int word)
{
    switch (word) {
    case 0:
        return (uint32_t)gear->block_log2 | ((uint32_t)gear->up_run << 8) |
               ((uint32_t)gear->leak_shift << 16);
    case 5:  return gear->good_bound;
    case 6:  return gear->bad_bound;
    default: return step_word(gear_step(gear, word));
    }
}

static void step_write(const struct dims *d, struct step_bounds *step, uint32_t data)
{
    step->q_min  = q_limit(d, (int)(data & 0x1Fu));
    step->q_max  = q_limit(d, (int)((data >> 8) & 0x1Fu));
    step->q_init = q_limit(d, (int)((data >> 16) & 0x1Fu));
}

static void gear_write(const struct dims *d, struct gear_cfg *gear, int word, uint32_t data)
{
    switch (word) {
    case 0:
        gear->block_log2 = limit_int((int)(data & 0x1Fu), BLOCK_LOG2_MIN, BLOCK_LOG2_MAX);
        gear->up_run     = (int)((data >> 8) & 0x7u);
        gear->leak_shift = (int)((data >> 16) & 0x1Fu);
        break;
    case 1:
        step_write(d, &gear->sign_step[CLASS_OFFSET], data);
        break;
    case 2:
        step_write(d, &gear->sign_step[CLASS_TAP], data);
        break;
    case 3:
        step_write(d, &gear->mag_step[CLASS_OFFSET], data);
        break;
    case 4:
        step_write(d, &gear->mag_step[CLASS_TAP], data);
        break;
    case 5:
        gear->good_bound = data;
        break;
    default:
        gear->bad_bound = data;
        break;
    }
}

static uint32_t qual_word(const struct qual_cfg *qual)
{
    return ((uint32_t)qual->low_power & 0x7Fu) | ((uint32_t)qual->improper_shift << 8) |
           ((uint32_t)qual->revert_count << 12) | ((uint32_t)qual->acq_updates << 16);
}

static void qual_write(struct qual_cfg *qual, uint32_t data)
{
    qual->low_power      = (int)sign_extend((long long)(data & 0x7Fu), 7);
    qual->improper_shift = (int)((data >> 8) & 0xFu);
    qual->revert_count   = (int)((data >> 12) & 0xFu);
    qual->acq_updates    = (int)((data >> 16) & 0xFFFFu);
}

static int dims_of(chg_iqc_cfg_t cfg, struct dims *d)
{
    if (cfg.samples != 1 && cfg.samples != 2 && cfg.samples != 4 && cfg.samples != 8)
        return 0;
    if (cfg.width < 8 || cfg.width > 16 || cfg.taps < 2 || cfg.taps > MAX_T)
        return 0;
    if (cfg.coef_w < cfg.width - 4 || cfg.coef_w < 4 || cfg.coef_w > 24)
        return 0;
    d->samples     = cfg.samples;
    d->width       = cfg.width;
    d->taps        = cfg.taps;
    d->coef_w      = cfg.coef_w;
    d->sample_bits = log2_of(cfg.samples);
    d->fields      = 2 * cfg.taps + 2;
    d->lead        = (cfg.taps - 1 + cfg.samples - 1) / cfg.samples;
    d->offset_frac = cfg.coef_w - cfg.width + 4;
    return 1;
}

/* ============================================================================
 * Bank constant and filter
 * ============================================================================ */

/* e = d + conj(d) * sum of w, at C + 1 fraction bits */
static void bank_econst(const struct dims *d, const int *bank, int64_t *e_i, int64_t *e_q)
{
    wide_t sum_re = 0;
    wide_t sum_im = 0;
    wide_t p_i;
    wide_t p_q;
    int    k;

    for (k = 0; k < d->taps; k++) {
        sum_re += bank[2 + 2 * k];
        sum_im += bank[3 + 2 * k];
    }
    p_i  = (wide_t)bank[0] * sum_re + (wide_t)bank[1] * sum_im;
    p_q  = (wide_t)bank[0] * sum_im - (wide_t)bank[1] * sum_re;
    *e_i = (int64_t)((wide_t)bank[0] * pow2(d->width - 3) + floor_shift(p_i, d->offset_frac));
    *e_q = (int64_t)((wide_t)bank[1] * pow2(d->width - 3) + floor_shift(p_q, d->offset_frac));
}

/* convergent rounding of value / 2^shift */
static wide_t round_even(wide_t value, int shift)
{
    wide_t quotient  = floor_shift(value, shift);
    wide_t remainder = value - quotient * pow2(shift);
    wide_t half      = pow2(shift - 1);

    if (remainder > half || (remainder == half && (quotient & 1) != 0))
        quotient += 1;
    return quotient;
}

static int32_t saturate(const struct dims *d, wide_t value, int *sat)
{
    wide_t high = pow2(d->width - 1) - 1;
    wide_t low  = -pow2(d->width - 1);

    if (value > high || value < low)
        *sat = 1;
    return (int32_t)limit(value, low, high);
}

/* Filters every sample of a beat in R1 with the bank in force and moves the
 * samples into the history. */
static void filter_beat(struct chg_iqc_model *m, struct beat *b)
{
    const struct dims *d = &m->dims;
    int64_t e_i;
    int64_t e_q;
    int     s;
    int     k;

    bank_econst(d, m->active, &e_i, &e_q);
    b->sat = 0;
    for (s = 0; s < d->samples; s++) {
        int32_t y_i = b->i[s];
        int32_t y_q = b->q[s];
        wide_t  a_i = (wide_t)y_i * pow2(d->coef_w + 1) - e_i;
        wide_t  a_q = (wide_t)y_q * pow2(d->coef_w + 1) - e_q;
        int     sat = 0;

        for (k = 0; k < d->taps; k++) {
            wide_t x_i = k == 0 ? y_i : m->hist_i[k - 1];
            wide_t x_q = k == 0 ? y_q : m->hist_q[k - 1];
            wide_t w_r = m->active[2 + 2 * k];
            wide_t w_i = m->active[3 + 2 * k];

            a_i += w_r * x_i + w_i * x_q;
            a_q += w_i * x_i - w_r * x_q;
        }
        b->i[s] = saturate(d, round_even(a_i, d->coef_w + 1), &sat);
        b->q[s] = saturate(d, round_even(a_q, d->coef_w + 1), &sat);
        if (sat)
            b->sat |= 1u << s;

        for (k = MAX_T - 1; k > 0; k--) {
            m->hist_i[k] = m->hist_i[k - 1];
            m->hist_q[k] = m->hist_q[k - 1];
        }
        m->hist_i[0] = y_i;
        m->hist_q[0] = y_q;
    }
}

/* ============================================================================
 * Statistics
 * ============================================================================ */

/* Accumulates a beat in R6. Returns 1 when it closed a window, whose sums
 * are then in *closed. */
static int accumulate(struct chg_iqc_model *m, const struct beat *b, struct sums *closed)
{
    const struct dims *d = &m->dims;
    int s;
    int k;

    if (b->acc && b->first)
        memset(&m->acc, 0, sizeof m->acc);

    for (s = 0; s < d->samples; s++) {
        int64_t z_i = b->i[s];
        int64_t z_q = b->q[s];

        if (b->acc) {
            m->acc.sum_i += z_i;
            m->acc.sum_q += z_q;
            for (k = 0; k < d->taps; k++) {
                int64_t lag_i = k == 0 ? z_i : m->zhist_i[k - 1];
                int64_t lag_q = k == 0 ? z_q : m->zhist_q[k - 1];

                m->acc.ii[k] += z_i * lag_i;
                m->acc.qq[k] += z_q * lag_q;
                m->acc.iq[k] += z_i * lag_q;
                m->acc.qi[k] += z_q * lag_i;
            }
            m->acc.clip_count += (b->ovr >> s) & 1u;
            m->acc.sat_count  += (b->sat >> s) & 1u;
        }

        for (k = MAX_T - 1; k > 0; k--) {
            m->zhist_i[k] = m->zhist_i[k - 1];
            m->zhist_q[k] = m->zhist_q[k - 1];
        }
        m->zhist_i[0] = (int32_t)z_i;
        m->zhist_q[0] = (int32_t)z_q;
    }

    if (b->acc && b->last) {
        *closed = m->acc;
        return 1;
    }
    return 0;
}

/* ============================================================================
 * Per-block sequence
 * ============================================================================ */

static const struct step_bounds *bounds_of(const struct block_cfg *cfg, int gear, int cls)
{
    const struct gear_cfg *g = &cfg->gears[gear];

    return cfg->magnitude ? &g->mag_step[cls] : &g->sign_step[cls];
}

/* one field that moves: new value, step state updated in place */
static int update_field(const struct dims *d, const struct block_cfg *cfg, int gear, int field,
                        wide_t error, int shift, int active, int good, const struct clamps *clamp,
                        struct engine *eng)
{
    const struct gear_cfg    *g      = &cfg->gears[gear];
    const struct step_bounds *bounds = bounds_of(cfg, gear, class_of(field));
    int    cls  = class_of(field);
    int    s    = sign_of(error);
    int    dir  = cfg->magnitude ? -1 : 1;
    int    q    = eng->q[field];
    int    run  = eng->run[field];
    wide_t increment;
    wide_t value;

    if (s == 0)
        return active;

    /* step exponent */
    if (eng->last[field] != 0 && s != eng->last[field]) {
        q   = q - dir;
        run = 1;
    } else if (run + 1 >= g->up_run) {
        q   = q + dir;
        run = 0;
    } else {
        run = run + 1;
    }
    if (q < bounds->q_min)
        q = bounds->q_min;
    if (q > bounds->q_max)
        q = bounds->q_max;
    eng->q[field]    = q;
    eng->run[field]  = run;
    eng->last[field] = s;

    /* increment */
    if (cfg->magnitude) {
        increment = toward_zero(error, shift + q);
    } else {
        wide_t cap = power_below(magnitude_of(toward_zero(error, shift)));

        increment = pow2(q) < cap ? pow2(q) : cap;
        increment *= s;
    }
    increment = limit(increment, -pow2(d->coef_w + 1), pow2(d->coef_w + 1) - 1);

    /* leakage toward last good, then the clamps */
    value = (wide_t)active + increment;
    if (g->leak_shift != 0) {
        wide_t distance = value - good;

        value -= sign_of(distance) * floor_shift(magnitude_of(distance), g->leak_shift);
    }
    return (int)limit(value, clamp->min[cls], clamp->max[cls]);
}

/* Sequence of one block, sections 6.1 to 6.7 of the design specification.
 * The engine state is updated in place. */
static void run_sequence(const struct dims *d, const struct sums *sums, const struct block_cfg *cfg,
                         struct engine *eng, const int *active, const int *good,
                         const struct clamps *clamp, struct outcome *out)
{
    const struct gear_cfg *g;
    int    n      = cfg->gears[cfg->gear].block_log2;
    int    total  = n + d->sample_bits;
    wide_t mu_i;
    wide_t mu_q;
    wide_t cr[MAX_T];
    wide_t ci[MAX_T];
    wide_t rr[MAX_T];
    wide_t ri[MAX_T];
    wide_t power;
    wide_t row_bound = 0;
    wide_t metric_sum = 0;
    wide_t metric;
    int    power_log2;
    int    tap_shift;
    int    disabled;
    int    clipping;
    int    k;
    int    f;

    memset(out, 0, sizeof *out);

    /* means and offset errors */
    mu_i = floor_shift(sums->sum_i, total - MEAN_FRAC);
    mu_q = floor_shift(sums->sum_q, total - MEAN_FRAC);
    out->error[0] = (int64_t)toward_zero(sums->sum_i, total - d->offset_frac);
    out->error[1] = (int64_t)toward_zero(sums->sum_q, total - d->offset_frac);

    /* correlations */
    for (k = 0; k < d->taps; k++) {
        wide_t ii = sums->ii[k] - mu_i * mu_i * pow2(total - 2 * MEAN_FRAC);
        wide_t qq = sums->qq[k] - mu_q * mu_q * pow2(total - 2 * MEAN_FRAC);
        wide_t iq = sums->iq[k] - mu_i * mu_q * pow2(total - 2 * MEAN_FRAC);
        wide_t qi = sums->qi[k] - mu_i * mu_q * pow2(total - 2 * MEAN_FRAC);

        cr[k] = ii - qq;
        ci[k] = iq + qi;
        rr[k] = ii + qq;
        ri[k] = qi - iq;
        row_bound  += magnitude_of(rr[k]) + magnitude_of(ri[k]);
        metric_sum += magnitude_of(cr[k]) + magnitude_of(ci[k]);
    }
    row_bound *= 2;
    power      = rr[0];
    power_log2 = lead_one(power);

    /* metric */
    if (power > 0) {
        metric = toward_zero(metric_sum, power_log2 - METRIC_FRAC);
        if (metric > (wide_t)0xFFFFFFFFu)
            metric = 0xFFFFFFFFu;
    } else {
        metric = 0;
    }
    out->metric = (uint32_t)metric;

    /* qualifier */
    disabled = !cfg->enabled;
    clipping = sums->clip_count > cfg->qual.clip_limit;
    if (disabled)
        out->reasons |= 1u << REASON_DISABLED;
    if (power <= 0 || power_log2 - total < cfg->qual.low_power)
        out->reasons |= 1u << REASON_LOW_POWER;
    if (clipping)
        out->reasons |= 1u << REASON_CLIPPING;
    if (power > 0 &&
        magnitude_of(cr[0]) + magnitude_of(ci[0]) > floor_shift(power, cfg->qual.improper_shift))
        out->reasons |= 1u << REASON_IMPROPER;

    /* guard, with the gear in force */
    g = &cfg->gears[eng->gear];
    out->gear      = eng->gear;
    out->qualified = out->reasons == 0;
    out->judged    = out->qualified || out->reasons == 1u << REASON_IMPROPER;
    out->bad       = out->judged && out->metric > g->bad_bound;
    out->revert    = eng->armed && out->bad && cfg->qual.revert_count != 0 &&
                     eng->bad_run + 1 >= cfg->qual.revert_count;
    out->good      = out->qualified && !out->revert && out->metric <= g->good_bound;
    out->taps      = out->qualified && !out->revert;
    out->offsets   = !disabled && !clipping;

    /* field errors */
    tap_shift   = (row_bound > 0 ? lead_one(row_bound) : 0) - d->coef_w;
    out->shift[0] = 0;
    out->shift[1] = 0;
    for (k = 0; k < d->taps; k++) {
        out->error[2 + 2 * k] = (int64_t)-cr[k];
        out->error[3 + 2 * k] = (int64_t)-ci[k];
        out->shift[2 + 2 * k] = tap_shift;
        out->shift[3 + 2 * k] = tap_shift;
    }

    /* field updates */
    for (f = 0; f < d->fields; f++) {
        int moves = class_of(f) == CLASS_OFFSET ? out->offsets : out->taps;

        out->value[f] = active[f];
        if (moves)
            out->value[f] = update_field(d, cfg, eng->gear, f, out->error[f], out->shift[f],
                                         active[f], good[f], clamp, eng);
    }

    /* guard state */
    out->new_gear = eng->gear;

    /* A revert keeps the armed flag, because the last-good taps it reloads
     * come from a good block. Only reset and a commit disarm. */
    if (out->revert) {
        eng->bad_run  = 0;
        eng->updates  = 0;
        out->new_gear = GEAR_ACQ;
    } else {
        if (out->judged)
            eng->bad_run = out->bad ? (eng->bad_run < BAD_RUN_MAX ? eng->bad_run + 1 : BAD_RUN_MAX) : 0;
        if (out->good)
            eng->armed = 1;
        if (out->taps && eng->gear == GEAR_ACQ) {
            eng->updates++;
            if (eng->updates >= cfg->qual.acq_updates) {
                out->new_gear = GEAR_TRK;
                eng->updates  = 0;
            }
        }
    }
    if (out->new_gear != eng->gear || out->revert) {
        for (f = 0; f < d->fields; f++) {
            eng->q[f]    = bounds_of(cfg, out->new_gear, class_of(f))->q_init;
            eng->last[f] = 0;
            eng->run[f]  = 0;
        }
    }
    eng->gear = out->new_gear;

    /* bank actions */
    out->keep_good = out->good;
    out->swap      = out->revert || out->taps || out->offsets;
    out->write     = !out->revert && (out->taps || out->offsets);
}

/* ============================================================================
 * Block-level interface
 * ============================================================================ */

static void decode_block_cfg(const struct dims *d, int enabled, int magnitude, int start_gear,
                             const int *gear_words, int qual, int clip_limit, struct block_cfg *cfg)
{
    int gear;
    int word;

    cfg->enabled   = enabled != 0;
    cfg->magnitude = magnitude != 0;
    cfg->gear      = start_gear != 0;
    for (gear = 0; gear < 2; gear++) {
        for (word = 0; word < GEAR_WORDS; word++) {
            uint32_t data = (uint32_t)gear_words[gear * GEAR_WORDS + word];

            /* word 0 holds n as given, so a test can pass any stored value */
            if (word == 0) {
                cfg->gears[gear].block_log2 = (int)(data & 0x1Fu);
                cfg->gears[gear].up_run     = (int)((data >> 8) & 0x7u);
                cfg->gears[gear].leak_shift = (int)((data >> 16) & 0x1Fu);
            } else {
                gear_write(d, &cfg->gears[gear], word, data);
            }
        }
    }
    qual_write(&cfg->qual, (uint32_t)qual);
    cfg->qual.clip_limit = (uint32_t)clip_limit & ((1u << COUNT_W) - 1u);
}

static int dims_from(int samples, int width, int taps, int coef_w, struct dims *d)
{
    chg_iqc_cfg_t cfg;

    cfg.samples = samples;
    cfg.width   = width;
    cfg.taps    = taps;
    cfg.coef_w  = coef_w;
    return dims_of(cfg, d);
}

/* The sequence of one block on given sums, settings and state.
 *   gear_words  the 14 register words of GEAR_ACQ and GEAR_TRK
 *   sums        SI, SQ, then II, QQ, IQ and QI for lags 0 .. T-1
 *   engine      gear, armed, bad run, update count, then q, last sign and run
 *               of every field (ENGINE_WORDS words), updated in place
 *   clamp       offset min, offset max, tap min, tap max in force
 *   errors      error of every field, shifts its shift
 *   values      new value of every field, the active value where it stays
 *   outcome     reasons, qualified, bad, taps, offsets, revert, good, gear,
 *               new gear, swap, keep good, shadow write, judged
 * Returns the metric, or -1 for a configuration that is not supported. */
long long chg_iqc_ref_block(int samples, int width, int taps, int coef_w,
                            int enabled, int magnitude, int start_gear,
                            const int *gear_words, int qual, int clip_limit,
                            const long long *sums, int clip_count, int sat_count,
                            int *engine, const int *active, const int *good, const int *clamp,
                            long long *errors, int *shifts, int *values, int *outcome)
{
    struct dims      d;
    struct block_cfg cfg;
    struct sums      s;
    struct engine    eng;
    struct clamps    limits;
    struct outcome   out;
    int              k;
    int              f;

    if (!dims_from(samples, width, taps, coef_w, &d))
        return -1;
    decode_block_cfg(&d, enabled, magnitude, start_gear, gear_words, qual, clip_limit, &cfg);

    memset(&s, 0, sizeof s);
    s.sum_i = sums[0];
    s.sum_q = sums[1];
    for (k = 0; k < taps; k++) {
        s.ii[k] = sums[2 + k];
        s.qq[k] = sums[2 + taps + k];
        s.iq[k] = sums[2 + 2 * taps + k];
        s.qi[k] = sums[2 + 3 * taps + k];
    }
    s.clip_count = (uint32_t)clip_count;
    s.sat_count  = (uint32_t)sat_count;

    eng.gear    = engine[ENGINE_GEAR];
    eng.armed   = engine[ENGINE_ARMED];
    eng.bad_run = engine[ENGINE_BAD_RUN];
    eng.updates = engine[ENGINE_UPDATES];
    for (f = 0; f < MAX_FIELDS; f++) {
        eng.q[f]    = engine[ENGINE_Q + f];
        eng.last[f] = engine[ENGINE_LAST + f];
        eng.run[f]  = engine[ENGINE_RUN + f];
    }
    limits.min[CLASS_OFFSET] = clamp[0];
    limits.max[CLASS_OFFSET] = clamp[1];
    limits.min[CLASS_TAP]    = clamp[2];
    limits.max[CLASS_TAP]    = clamp[3];

    run_sequence(&d, &s, &cfg, &eng, active, good, &limits, &out);

    engine[ENGINE_GEAR]    = eng.gear;
    engine[ENGINE_ARMED]   = eng.armed;
    engine[ENGINE_BAD_RUN] = eng.bad_run;
    engine[ENGINE_UPDATES] = eng.updates;
    for (f = 0; f < MAX_FIELDS; f++) {
        engine[ENGINE_Q + f]    = eng.q[f];
        engine[ENGINE_LAST + f] = eng.last[f];
        engine[ENGINE_RUN + f]  = eng.run[f];
    }
    for (f = 0; f < MAX_FIELDS; f++) {
        errors[f] = f < d.fields ? out.error[f] : 0;
        shifts[f] = f < d.fields ? out.shift[f] : 0;
        values[f] = f < d.fields ? out.value[f] : 0;
    }
    outcome[OUT_REASONS]   = (int)out.reasons;
    outcome[OUT_QUALIFIED] = out.qualified;
    outcome[OUT_BAD]       = out.bad;
    outcome[OUT_TAPS]      = out.taps;
    outcome[OUT_OFFSETS]   = out.offsets;
    outcome[OUT_REVERT]    = out.revert;
    outcome[OUT_GOOD]      = out.good;
    outcome[OUT_GEAR]      = out.gear;
    outcome[OUT_NEW_GEAR]  = out.new_gear;
    outcome[OUT_SWAP]      = out.swap;
    outcome[OUT_KEEP_GOOD] = out.keep_good;
    outcome[OUT_WRITE]     = out.write;
    outcome[OUT_JUDGED]    = out.judged;
    return (long long)out.metric;
}

/* constant e of a bank given in field order: e[0] = eI, e[1] = eQ */
void chg_iqc_ref_econst(int width, int coef_w, int taps, const int *bank, long long *e)
{
    struct dims d;
    int64_t     e_i = 0;
    int64_t     e_q = 0;

    if (dims_from(1, width, taps, coef_w, &d))
        bank_econst(&d, bank, &e_i, &e_q);
    e[0] = e_i;
    e[1] = e_q;
}

/* reset values of the 14 gear words, as GEAR_ACQ and GEAR_TRK read */
void chg_iqc_ref_gear_reset(int width, int coef_w, int *gear_words)
{
    struct dims     d;
    struct gear_cfg gear;
    int             tracking;
    int             word;

    if (!dims_from(1, width, 2, coef_w, &d))
        return;
    for (tracking = 0; tracking < 2; tracking++) {
        gear_reset(&d, tracking, &gear);
        for (word = 0; word < GEAR_WORDS; word++)
            gear_words[tracking * GEAR_WORDS + word] = (int)gear_word(&gear, word);
    }
}

/* ============================================================================
 * Life cycle
 * ============================================================================ */

chg_iqc_model_t *chg_iqc_model_new(chg_iqc_cfg_t cfg)
{
    struct chg_iqc_model *model;
    struct dims           d;

    if (!dims_of(cfg, &d))
        return NULL;
    model = calloc(1, sizeof *model);
    if (!model)
        return NULL;
    model->dims = d;
    chg_iqc_model_reset(model);
    return model;
}

void chg_iqc_model_free(chg_iqc_model_t *model)
{
    free(model);
}

void chg_iqc_model_reset(chg_iqc_model_t *model)
{
    struct dims d = model->dims;

    memset(model, 0, sizeof *model);
    model->dims      = d;
    model->magnitude = 1;
    gear_reset(&d, 0, &model->gears[GEAR_ACQ]);
    gear_reset(&d, 1, &model->gears[GEAR_TRK]);
    qual_reset(&d, &model->qual);
    clamps_reset(&d, &model->clamp_staged);
    clamps_reset(&d, &model->clamp_force);
    model->swap_load_cycle = -1;
}

/* ============================================================================
 * Registers
 * ============================================================================ */

enum reg_kind {
    REG_NONE,
    REG_ID,
    REG_CONFIG,
    REG_TIMING,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_OVR_STICKY,
    REG_VERDICT,
    REG_METRIC,
    REG_QUAL,
    REG_CLIP_LIMIT,
    REG_GEAR,
    REG_COUNTER,
    REG_CLAMP,
    REG_CLAMP_FORCE,
    REG_STAT_BLOCK,
    REG_STAT_LAG,
    REG_BANK_ACTIVE,
    REG_BANK_SHADOW,
    REG_BANK_GOOD,
    REG_ECONST
};

struct reg {
    enum reg_kind kind;
    int           index;
    int           word;
    int           writable;
};

static struct reg decode(const struct dims *d, uint32_t addr)
{
    struct reg r = {REG_NONE, 0, 0, 0};
    uint32_t   offset;

    addr &= ADDR_MASK;
    if (addr & 3u)
        return r;

    switch (addr) {
    case ADDR_ID:         r.kind = REG_ID;         return r;
    case ADDR_CONFIG:     r.kind = REG_CONFIG;     return r;
    case ADDR_TIMING:     r.kind = REG_TIMING;     return r;
    case ADDR_CTRL:       r.kind = REG_CTRL;       r.writable = 1; return r;
    case ADDR_STATUS:     r.kind = REG_STATUS;     return r;
    case ADDR_IRQ_STATUS: r.kind = REG_IRQ_STATUS; r.writable = 1; return r;
    case ADDR_IRQ_ENABLE: r.kind = REG_IRQ_ENABLE; r.writable = 1; return r;
    case ADDR_OVR_STICKY: r.kind = REG_OVR_STICKY; r.writable = 1; return r;
    case ADDR_VERDICT:    r.kind = REG_VERDICT;    return r;
    case ADDR_METRIC:     r.kind = REG_METRIC;     return r;
    case ADDR_QUAL:       r.kind = REG_QUAL;       r.writable = 1; return r;
    case ADDR_CLIP_LIMIT: r.kind = REG_CLIP_LIMIT; r.writable = 1; return r;
    default:              break;
    }

    if (addr >= ADDR_GEAR_ACQ && addr < ADDR_GEAR_ACQ + 4u * GEAR_WORDS) {
        r.kind = REG_GEAR;
        r.index = GEAR_ACQ;
        r.word = (int)((addr - ADDR_GEAR_ACQ) / 4u);
        r.writable = 1;
    } else if (addr >= ADDR_GEAR_TRK && addr < ADDR_GEAR_TRK + 4u * GEAR_WORDS) {
        r.kind = REG_GEAR;
        r.index = GEAR_TRK;
        r.word = (int)((addr - ADDR_GEAR_TRK) / 4u);
        r.writable = 1;
    } else if (addr >= ADDR_COUNTERS && addr < ADDR_COUNTERS + 4u * NUM_COUNTERS) {
        r.kind = REG_COUNTER;
        r.word = (int)((addr - ADDR_COUNTERS) / 4u);
    } else if (addr >= ADDR_CLAMP && addr < ADDR_CLAMP + 4u * CLAMP_WORDS) {
        r.kind = REG_CLAMP;
        r.word = (int)((addr - ADDR_CLAMP) / 4u);
        r.writable = 1;
    } else if (addr >= ADDR_CLAMP_FORCE && addr < ADDR_CLAMP_FORCE + 4u * CLAMP_WORDS) {
        r.kind = REG_CLAMP_FORCE;
        r.word = (int)((addr - ADDR_CLAMP_FORCE) / 4u);
    } else if (addr >= ADDR_STAT_BLOCK && addr < ADDR_STAT_BLOCK + 4u * STAT_BLOCK_WORDS) {
        r.kind = REG_STAT_BLOCK;
        r.word = (int)((addr - ADDR_STAT_BLOCK) / 4u);
    } else if (addr >= ADDR_STAT_LAG && addr < ADDR_STAT_LAG + STAT_LAG_STRIDE * (uint32_t)d->taps) {
        offset = addr - ADDR_STAT_LAG;
        if ((offset % STAT_LAG_STRIDE) / 4u < STAT_LAG_WORDS) {
            r.kind  = REG_STAT_LAG;
            r.index = (int)(offset / STAT_LAG_STRIDE);
            r.word  = (int)((offset % STAT_LAG_STRIDE) / 4u);
        }
    } else if (addr >= ADDR_BANK_ACTIVE && addr < ADDR_BANK_ACTIVE + 4u * (uint32_t)d->fields) {
        r.kind = REG_BANK_ACTIVE;
        r.word = (int)((addr - ADDR_BANK_ACTIVE) / 4u);
    } else if (addr >= ADDR_BANK_SHADOW && addr < ADDR_BANK_SHADOW + 4u * (uint32_t)d->fields) {
        r.kind = REG_BANK_SHADOW;
        r.word = (int)((addr - ADDR_BANK_SHADOW) / 4u);
        r.writable = 1;
    } else if (addr >= ADDR_BANK_GOOD && addr < ADDR_BANK_GOOD + 4u * (uint32_t)d->fields) {
        r.kind = REG_BANK_GOOD;
        r.word = (int)((addr - ADDR_BANK_GOOD) / 4u);
    } else if (addr >= ADDR_ECONST && addr < ADDR_ECONST + 4u * ECONST_WORDS) {
        r.kind = REG_ECONST;
        r.word = (int)((addr - ADDR_ECONST) / 4u);
    }
    return r;
}

static uint32_t low_word(int64_t value)
{
    return (uint32_t)((uint64_t)value & 0xFFFFFFFFu);
}

static uint32_t high_word(int64_t value)
{
    return (uint32_t)((uint64_t)value >> 32);
}

static uint32_t wide_word(int64_t value, int high)
{
    return high ? high_word(value) : low_word(value);
}

static int engine_owns(const struct chg_iqc_model *m)
{
    return m->block.enabled || (m->seq.busy && m->seq.enabled);
}

static uint32_t status_word(const struct chg_iqc_model *m)
{
    return (uint32_t)engine_owns(m) | ((uint32_t)m->swap_pending << 1) |
           ((uint32_t)m->commit_pending << 2) | ((uint32_t)m->engine.gear << 3) |
           ((uint32_t)m->engine.armed << 4) | ((uint32_t)m->block.enabled << 5) |
           ((uint32_t)m->seq.busy << 6) | ((uint32_t)m->engine.bad_run << 8) |
           ((uint32_t)m->block.n << 16);
}

static uint32_t verdict_word(const struct chg_iqc_model *m)
{
    return m->verdict_reasons | ((uint32_t)m->verdict_taps << 8) |
           ((uint32_t)m->verdict_offsets << 9) | ((uint32_t)m->verdict_good << 10) |
           ((uint32_t)m->verdict_revert << 11) | ((uint32_t)m->verdict_gear << 12) |
           ((uint32_t)m->verdict_done << 13);
}

static uint32_t clamp_word(const struct clamps *clamp, int word)
{
    int cls = word / 2;

    return (uint32_t)(word % 2 == 0 ? clamp->min[cls] : clamp->max[cls]);
}

int chg_iqc_model_read(const chg_iqc_model_t *model, uint32_t addr, uint32_t *data)
{
    const struct chg_iqc_model *m = model;
    const struct dims          *d = &m->dims;
    struct reg                  r = decode(d, addr);
    uint32_t                    value = 0;
    int64_t                     e[2];

    switch (r.kind) {
    case REG_NONE:
        *data = 0;
        return 1;
    case REG_ID:
        value = ID_VALUE;
        break;
    case REG_CONFIG:
        value = (uint32_t)d->samples | ((uint32_t)d->width << 8) | ((uint32_t)d->taps << 16) |
                ((uint32_t)d->coef_w << 24);
        break;
    case REG_TIMING:
        value = (uint32_t)LATENCY | ((uint32_t)d->lead << 8) | ((uint32_t)GUARD_BEATS << 16) |
                ((uint32_t)DONE_DELAY << 24);
        break;
    case REG_CTRL:
        value = (uint32_t)m->enable | ((uint32_t)m->magnitude << 1);
        break;
    case REG_STATUS:
        value = status_word(m);
        break;
    case REG_IRQ_STATUS:
        value = m->irq_status;
        break;
    case REG_IRQ_ENABLE:
        value = m->irq_enable;
        break;
    case REG_OVR_STICKY:
        value = m->ovr_sticky;
        break;
    case REG_VERDICT:
        value = verdict_word(m);
        break;
    case REG_METRIC:
        value = m->metric;
        break;
    case REG_QUAL:
        value = qual_word(&m->qual);
        break;
    case REG_CLIP_LIMIT:
        value = m->qual.clip_limit;
        break;
    case REG_GEAR:
        value = gear_word(&m->gears[r.index], r.word);
        break;
    case REG_COUNTER:
        value = m->counters[r.word];
        break;
    case REG_CLAMP:
        value = clamp_word(&m->clamp_staged, r.word);
        break;
    case REG_CLAMP_FORCE:
        value = clamp_word(&m->clamp_force, r.word);
        break;
    case REG_STAT_BLOCK:
        switch (r.word) {
        case 0:
        case 1:
            value = wide_word(m->snap.sums.sum_i, r.word == 1);
            break;
        case 2:
        case 3:
            value = wide_word(m->snap.sums.sum_q, r.word == 3);
            break;
        case 4:
            value = m->snap.sums.clip_count;
            break;
        case 5:
            value = m->snap.sums.sat_count;
            break;
        default:
            value = (uint32_t)m->snap.block_log2 | ((uint32_t)m->snap.enabled << 8) |
                    ((uint32_t)m->snap.magnitude << 9) | ((uint32_t)m->snap.gear << 10);
            break;
        }
        break;
    case REG_STAT_LAG:
        switch (r.word / 2) {
        case 0:  value = wide_word(m->snap.sums.ii[r.index], r.word & 1); break;
        case 1:  value = wide_word(m->snap.sums.qq[r.index], r.word & 1); break;
        case 2:  value = wide_word(m->snap.sums.iq[r.index], r.word & 1); break;
        default: value = wide_word(m->snap.sums.qi[r.index], r.word & 1); break;
        }
        break;
    case REG_BANK_ACTIVE:
        value = (uint32_t)m->active[r.word];
        break;
    case REG_BANK_SHADOW:
        value = (uint32_t)m->shadow[r.word];
        break;
    case REG_BANK_GOOD:
        value = (uint32_t)m->good[r.word];
        break;
    case REG_ECONST:
        bank_econst(d, m->active, &e[0], &e[1]);
        value = wide_word(e[r.word / 2], r.word & 1);
        break;
    }
    *data = value;
    return 0;
}

/* ============================================================================
 * Cycle
 * ============================================================================ */

static int clamps_inverted(const struct clamps *clamp)
{
    int cls;

    for (cls = 0; cls < NUM_CLASSES; cls++)
        if (clamp->min[cls] > clamp->max[cls])
            return 1;
    return 0;
}

/* APB write decided in its completing cycle */
struct apb_effect {
    int      error;
    int      commit;
    int      restart;
    int      clear;
    int      ctrl;
    uint32_t ctrl_bits;
    int      irq_clear;
    uint32_t irq_mask;
    int      ovr_clear;
    uint32_t ovr_mask;
    int      shadow_write;
    int      shadow_field;
    int      shadow_value;
    struct reg target;
    uint32_t data;
};

static void decide_apb(const struct chg_iqc_model *m, const chg_iqc_apb_t *apb, struct apb_effect *fx)
{
    const struct dims *d = &m->dims;
    int locked;

    memset(fx, 0, sizeof *fx);
    if (!apb || !apb->active)
        return;
    fx->target = decode(d, apb->addr);
    fx->data   = apb->wdata;
    if (fx->target.kind == REG_NONE) {
        fx->error = 1;
        return;
    }
    if (!apb->write) {
        fx->target.kind = REG_NONE;  /* a read changes nothing */
        return;
    }
    if (!fx->target.writable || (apb->strb & 0xFu) != 0xFu) {
        fx->error = 1;
        return;
    }

    locked = engine_owns(m) || m->swap_pending;
    switch (fx->target.kind) {
    case REG_CTRL:
        if ((apb->wdata & CTRL_COMMIT) && (locked || clamps_inverted(&m->clamp_staged))) {
            fx->error = 1;
            return;
        }
        fx->ctrl      = 1;
        fx->ctrl_bits = apb->wdata;
        fx->commit    = (apb->wdata & CTRL_COMMIT) != 0;
        fx->restart   = (apb->wdata & CTRL_RESTART) != 0;
        fx->clear     = (apb->wdata & CTRL_CLEAR) != 0;
        break;
    case REG_CLAMP:
        if (locked)
            fx->error = 1;
        break;
    case REG_BANK_SHADOW:
        if (locked) {
            fx->error = 1;
            return;
        }
        fx->shadow_write = 1;
        fx->shadow_field = fx->target.word;
        fx->shadow_value = (int)sign_extend((long long)apb->wdata, d->coef_w);
        break;
    case REG_IRQ_STATUS:
        fx->irq_clear = 1;
        fx->irq_mask  = apb->wdata & ((1u << NUM_CAUSES) - 1u);
        break;
    case REG_OVR_STICKY:
        fx->ovr_clear = 1;
        fx->ovr_mask  = apb->wdata & ((1u << d->samples) - 1u);
        break;
    default:
        break;
    }
}

/* settings and register writes that meet no other request */
static void apply_settings(struct chg_iqc_model *m, const struct apb_effect *fx)
{
    const struct dims *d = &m->dims;
    int cls;

    if (fx->error)
        return;
    switch (fx->target.kind) {
    case REG_CTRL:
        if (fx->ctrl) {
            m->enable    = (fx->ctrl_bits & CTRL_ENABLE) != 0;
            m->magnitude = (fx->ctrl_bits & CTRL_MAGNITUDE) != 0;
        }
        break;
    case REG_IRQ_ENABLE:
        m->irq_enable = fx->data & ((1u << NUM_CAUSES) - 1u);
        break;
    case REG_QUAL:
        qual_write(&m->qual, fx->data);
        break;
    case REG_CLIP_LIMIT:
        m->qual.clip_limit = fx->data & ((1u << COUNT_W) - 1u);
        break;
    case REG_GEAR:
        gear_write(d, &m->gears[fx->target.index], fx->target.word, fx->data);
        break;
    case REG_CLAMP:
        cls = fx->target.word / 2;
        if (fx->target.word % 2 == 0)
            m->clamp_staged.min[cls] = (int)sign_extend((long long)fx->data, d->coef_w);
        else
            m->clamp_staged.max[cls] = (int)sign_extend((long long)fx->data, d->coef_w);
        break;
    default:
        break;
    }
}

static void sample_block_cfg(const struct chg_iqc_model *m, struct block_cfg *cfg)
{
    cfg->enabled   = m->enable;
    cfg->magnitude = m->magnitude;
    cfg->gear      = m->engine.gear;
    cfg->gears[0]  = m->gears[0];
    cfg->gears[1]  = m->gears[1];
    cfg->qual      = m->qual;
}

static int popcount(uint32_t value)
{
    int count = 0;

    while (value) {
        count += (int)(value & 1u);
        value >>= 1;
    }
    return count;
}

int chg_iqc_model_cycle(chg_iqc_model_t *model, const chg_iqc_beat_in_t *in, const chg_iqc_apb_t *apb,
                        chg_iqc_beat_out_t *out, int *irq)
{
    struct chg_iqc_model *m = model;
    const struct dims    *d = &m->dims;
    const struct beat    *r6 = &m->pipe[PIPE_STAGES - 1];
    struct apb_effect     fx;
    struct beat           r2;
    struct beat           next_r0;
    struct sums           closed;
    struct outcome        result;
    struct engine         next_engine;
    int                   active_before[MAX_FIELDS];
    int                   good_before[MAX_FIELDS];
    uint32_t              causes = 0;
    uint32_t              counts[NUM_COUNTERS];
    uint32_t              ovr_set = 0;
    int                   shadow_written = 0;
    int                   decided_now = 0;
    int                   swap_now;
    int                   seq_done;
    int                   s;
    int                   i;

    memset(counts, 0, sizeof counts);

    /* outputs of this cycle */
    if (out) {
        memset(out, 0, sizeof *out);
        out->valid = r6->valid;
        if (r6->valid) {
            for (s = 0; s < d->samples; s++) {
                out->i[s] = r6->i[s];
                out->q[s] = r6->q[s];
            }
            out->user = r6->ovr | r6->sat;
        }
    }
    if (irq)
        *irq = (m->irq_status & m->irq_enable) != 0;

    /* requests of this cycle, on the state in force */
    decide_apb(m, apb, &fx);

    /* R1 to R2: the bank in force filters the beat */
    r2 = m->r1;
    if (r2.valid)
        filter_beat(m, &r2);
    else
        memset(&r2, 0, sizeof r2);

    /* R6: statistics and saturation */
    if (r6->valid) {
        if (r6->sat)
            causes |= 1u << CAUSE_SATURATION;
        if (accumulate(m, r6, &closed)) {
            m->seq.sums     = closed;
            m->seq.snap_due = 1;
        }
    }

    /* R0: overrange */
    if (m->r0.valid && m->r0.ovr) {
        ovr_set = m->r0.ovr;
        causes |= 1u << CAUSE_OVERRANGE;
        counts[COUNT_OVERRANGE] += (uint32_t)popcount(m->r0.ovr);
    }

    /* snapshot */
    if (m->seq.snap_due && m->cycle == m->seq.snap_cycle) {
        m->snap.sums       = m->seq.sums;
        m->snap.block_log2 = m->seq.n;
        m->snap.enabled    = m->seq.enabled;
        m->snap.magnitude  = m->seq.cfg.magnitude;
        m->snap.gear       = m->seq.cfg.gear;
        m->seq.snap_due    = 0;
    }

    /* sequence result, on the banks and state in force */
    seq_done    = m->seq.busy && m->cycle == m->seq.done_cycle;
    next_engine = m->engine;
    if (seq_done)
        run_sequence(d, &m->seq.sums, &m->seq.cfg, &next_engine, m->active, m->good,
                     &m->clamp_force, &result);
    memcpy(active_before, m->active, sizeof active_before);
    memcpy(good_before, m->good, sizeof good_before);
    swap_now = m->swap_load_cycle == m->cycle;

    /* input beat: framing at R0 */
    memset(&next_r0, 0, sizeof next_r0);
    if (in && in->valid) {
        struct block_state *blk = &m->block;
        int window_end = d->lead + (1 << blk->n);

        next_r0.valid = 1;
        for (s = 0; s < d->samples; s++) {
            next_r0.i[s] = (int32_t)sign_extend(in->i[s], d->width);
            next_r0.q[s] = (int32_t)sign_extend(in->q[s], d->width);
        }
        next_r0.ovr = in->ovr & ((1u << d->samples) - 1u);

        if (!blk->started || m->restart_pending || blk->pos == window_end + GUARD_BEATS - 1) {
            int decided;

            if (blk->started && blk->pos >= d->lead && blk->pos < window_end - 1)
                counts[COUNT_ABORTED]++;
            decided = m->swap_pending && !m->shadow_written && !m->decided_last;
            if (decided) {
                m->swap_load_cycle = m->cycle + 1;
                decided_now = 1;
            }
            blk->started = 1;
            blk->pos     = 0;
            sample_block_cfg(m, &blk->cfg);
            blk->n       = blk->cfg.gears[m->engine.gear].block_log2;
            blk->enabled = m->enable && !(m->swap_pending && !decided) && !fx.commit && !m->seq.busy;
            blk->cfg.enabled = blk->enabled;
            m->restart_pending = 0;
            next_r0.start = 1;
        } else {
            blk->pos++;
        }

        window_end = d->lead + (1 << blk->n);
        next_r0.acc   = blk->pos >= d->lead && blk->pos < window_end;
        next_r0.first = blk->pos == d->lead;
        next_r0.last  = blk->pos == window_end - 1;
        if (next_r0.last) {
            m->seq.busy       = 1;
            m->seq.enabled    = blk->enabled;
            m->seq.cfg        = blk->cfg;
            m->seq.n          = blk->n;
            m->seq.done_cycle = m->cycle + DONE_DELAY - 1;
            m->seq.snap_cycle = m->cycle + SNAP_DELAY - 1;
        }
    }

    /* swap load */
    if (swap_now) {
        memcpy(m->active, m->shadow, sizeof m->active);
        m->swap_pending    = 0;
        m->commit_pending  = 0;
        if (m->swap_load_cycle == m->cycle)
            m->swap_load_cycle = -1;
        causes |= 1u << CAUSE_SWAP;
        counts[COUNT_SWAPS]++;
    }

    /* results of the block */
    if (seq_done) {
        m->engine = next_engine;
        if (result.keep_good)
            memcpy(m->good, active_before, sizeof m->good);
        if (result.revert) {
            int f;

            /* The metric does not see the offsets, so a revert reloads only
             * the taps and the offsets go on tracking. */
            for (f = 0; f < MAX_FIELDS; f++)
                m->shadow[f] = class_of(f) == CLASS_OFFSET ? result.value[f] : good_before[f];
            shadow_written = 1;
        } else if (result.write) {
            memcpy(m->shadow, result.value, sizeof m->shadow);
            shadow_written = 1;
        }
        if (result.swap)
            m->swap_pending = 1;

        m->verdict_reasons = result.reasons;
        m->verdict_taps    = result.taps;
        m->verdict_offsets = result.offsets;
        m->verdict_good    = result.good;
        m->verdict_revert  = result.revert;
        m->verdict_gear    = result.gear;
        m->verdict_done    = 1;
        m->metric          = result.metric;

        causes |= 1u << CAUSE_BLOCK_DONE;
        if (result.new_gear != result.gear)
            causes |= 1u << CAUSE_GEAR;
        if (result.reasons & ((1u << REASON_LOW_POWER) | (1u << REASON_CLIPPING) | (1u << REASON_IMPROPER)))
            causes |= 1u << CAUSE_FREEZE;
        if (result.revert)
            causes |= 1u << CAUSE_REVERT;

        counts[COUNT_BLOCKS]++;
        if (result.taps)
            counts[COUNT_TAP_UPDATES]++;
        if (result.offsets && !result.taps)
            counts[COUNT_OFFSET_UPDATES]++;
        for (i = 0; i < 4; i++)
            if (result.reasons & (1u << i))
                counts[COUNT_DISABLED + i]++;
        if (result.good)
            counts[COUNT_GOOD]++;
        if (result.revert)
            counts[COUNT_REVERTS]++;
        m->seq.busy = 0;
    }

    /* software requests */
    if (fx.commit && !fx.error) {
        int f;

        for (f = 0; f < d->fields; f++) {
            int cls = class_of(f);

            m->shadow[f] = (int)limit(m->shadow[f], m->clamp_staged.min[cls], m->clamp_staged.max[cls]);
        }
        memcpy(m->good, m->shadow, sizeof m->good);
        m->clamp_force    = m->clamp_staged;
        m->engine.armed   = 0;
        m->engine.bad_run = 0;
        m->swap_pending   = 1;
        m->commit_pending = 1;
        shadow_written    = 1;
    }
    if (fx.shadow_write && !fx.error) {
        m->shadow[fx.shadow_field] = fx.shadow_value;
        shadow_written = 1;
    }
    if (fx.restart && !fx.error)
        m->restart_pending = 1;
    apply_settings(m, &fx);

    /* counters, causes and sticky bits */
    for (i = 0; i < NUM_COUNTERS; i++)
        m->counters[i] = (fx.clear && !fx.error) ? 0u : m->counters[i] + counts[i];
    if (fx.irq_clear && !fx.error)
        m->irq_status &= ~fx.irq_mask;
    m->irq_status |= causes;
    if (fx.ovr_clear && !fx.error)
        m->ovr_sticky &= ~fx.ovr_mask;
    m->ovr_sticky |= ovr_set;

    /* pipeline */
    for (i = PIPE_STAGES - 1; i > 0; i--)
        m->pipe[i] = m->pipe[i - 1];
    m->pipe[0] = r2;
    m->r1      = m->r0;
    m->r0      = next_r0;

    m->shadow_written = shadow_written;
    m->decided_last   = decided_now;
    m->cycle++;
    return fx.error;
}
