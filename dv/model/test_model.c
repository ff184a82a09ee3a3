/* ============================================================================
 * test_model.c : smoke test of the chg_tiadc reference model
 * ============================================================================ */

#include <math.h>
#include <stdio.h>
#include <string.h>

#include "chg_model.h"
#include "chg_regs.h"

struct bench {
  void     *model;
  int       lanes;
  long      cycle;
  int       valid;
  int       data[CHG_MODEL_MAX_LANES];
  int       ovr;
  int       noise;
  unsigned  random_state;
  int       passed;
  int       failed;
};

struct outputs {
  int tvalid;
  int tdata[CHG_MODEL_MAX_LANES];
  int tuser;
  int prdata;
  int pready;
  int pslverr;
  int irq;
};

#define CHECK(b, cond, ...)                          \
  do {                                               \
    if (cond) {                                      \
      (b)->passed++;                                 \
    } else {                                         \
      (b)->failed++;                                 \
      printf("FAIL %s:%d: ", __FILE__, __LINE__);    \
      printf(__VA_ARGS__);                           \
      printf("\n");                                  \
    }                                                \
  } while (0)

/* ============================================================================
 * Bench
 * ============================================================================ */

static struct outputs sample(struct bench *b)
{
  struct outputs out;

  chg_model_outputs(b->model, &out.tvalid, out.tdata, &out.tuser,
                    &out.prdata, &out.pready, &out.pslverr, &out.irq);
  return out;
}

/* uniform samples from -512 to 511 on every lane */
static void next_noise(struct bench *b)
{
  int lane;

  b->valid = 1;
  b->ovr   = 0;
  for (lane = 0; lane < b->lanes; lane++) {
    b->random_state = b->random_state * 1664525u + 1013904223u;
    b->data[lane]   = (int)(b->random_state >> 22) - 512;
  }
}

static void edge(struct bench *b, int psel, int penable, int pwrite,
                 unsigned addr, unsigned data, unsigned strobe)
{
  if (b->noise)
    next_noise(b);
  chg_model_step(b->model, 1, b->valid, b->data, b->ovr,
                 psel, penable, pwrite, (int)addr, (int)data, (int)strobe);
  b->cycle++;
}

static void idle(struct bench *b, long cycles)
{
  while (cycles-- > 0)
    edge(b, 0, 0, 0, 0u, 0u, 0u);
}

static void constant_input(struct bench *b, int value)
{
  int lane;

  b->valid = 1;
  b->ovr   = 0;
  for (lane = 0; lane < CHG_MODEL_MAX_LANES; lane++)
    b->data[lane] = lane < b->lanes ? value : 0;
}

/* reset, then two edges through the synchronizer, cycle 0 is the first
 * cycle after reset */
static void bench_open(struct bench *b, int lanes, int width, int coef_w)
{
  b->model        = chg_model_new(lanes, width, coef_w);
  b->lanes        = lanes;
  b->valid        = 0;
  b->ovr          = 0;
  b->noise        = 0;
  b->random_state = 1u;
  memset(b->data, 0, sizeof b->data);
  chg_model_reset(b->model);
  chg_model_step(b->model, 1, 0, b->data, 0, 0, 0, 0, 0, 0, 0);
  chg_model_step(b->model, 1, 0, b->data, 0, 0, 0, 0, 0, 0, 0);
  b->cycle = 0;
}

/* one APB transfer from its setup cycle, returns the access cycles taken */
static int apb(struct bench *b, int write, unsigned addr, unsigned data,
               unsigned strobe, unsigned *rdata, int *error)
{
  struct outputs out;
  int cycles = 0;

  edge(b, 1, 0, write, addr, data, strobe);
  do {
    edge(b, 1, 1, write, addr, data, strobe);
    cycles++;
    out = sample(b);
  } while (!out.pready && cycles < 1000);

  if (rdata)
    *rdata = (unsigned)out.prdata;
  if (error)
    *error = out.pslverr;
  edge(b, 0, 0, 0, 0u, 0u, 0u);
  return cycles;
}

static unsigned reg_read(struct bench *b, unsigned addr)
{
  unsigned data = 0u;
  int error = 0;

  apb(b, 0, addr, 0u, 0u, &data, &error);
  CHECK(b, !error, "read of 0x%03X failed", addr);
  return data;
}

static void reg_write(struct bench *b, unsigned addr, unsigned data)
{
  int error = 0;

  apb(b, 1, addr, data, 0xFu, NULL, &error);
  CHECK(b, !error, "write of 0x%03X failed", addr);
}

/* steps until the edge that loads word 0 of a block into D0 */
static void run_to_block_start(struct bench *b)
{
  long limit = 1L << 26;

  do {
    idle(b, 1);
  } while (chg_model_state(b->model, 7) != 0 && --limit > 0);
}

/* ============================================================================
 * Lane filter
 * ============================================================================ */

static void check_fir(struct bench *b, int width, int coef_w, int xp, int x, int xn,
                      int k, int g, int s, int bw, int expect, int expect_sat)
{
  int sat = -1;
  int y = chg_ref_lane_fir(width, coef_w, xp, x, xn, k, g, s, bw, &sat);

  CHECK(b, y == expect && sat == expect_sat,
        "fir W%d C%d (%d %d %d K%d G%d S%d B%d) = %d sat %d, expected %d sat %d",
        width, coef_w, xp, x, xn, k, g, s, bw, y, sat, expect, expect_sat);
}

static void test_fir(struct bench *b)
{
  /* identity and outer taps, W 12 C 18 */
  check_fir(b, 12, 18, 0, 100, 0, 0, 0, 0, 0, 100, 0);
  check_fir(b, 12, 18, 100, 10, 300, 0, 0, 65536, 65536, 85, 0);

  /* ties to even: K = 512 is one half, G = 65536 one eighth */
  check_fir(b, 12, 18, 0, 5, 0, 512, 0, 0, 0, 4, 0);
  check_fir(b, 12, 18, 0, 6, 0, 512, 0, 0, 0, 6, 0);
  check_fir(b, 12, 18, 0, -5, 0, 512, 0, 0, 0, -6, 0);
  check_fir(b, 12, 18, 0, 4, 0, 0, 65536, 0, 0, 4, 0);
  check_fir(b, 12, 18, 0, -4, 0, 0, 65536, 0, 0, -4, 0);
  check_fir(b, 12, 18, 0, 6, 0, 0, 65536, 0, 0, 7, 0);

  /* saturation */
  check_fir(b, 12, 18, 0, 2047, 0, 0, 0, 0, 0, 2047, 0);
  check_fir(b, 12, 18, 0, 2047, 0, 0, 131071, 0, 0, 2047, 1);
  check_fir(b, 12, 18, 0, -2048, 0, 0, 131071, 0, 0, -2048, 1);
  check_fir(b, 12, 18, 0, 2000, 0, -131072, 0, 0, 0, 2047, 1);

  /* W 8 C 14: 127.5 rounds to 128 and saturates, 127.016 does not */
  check_fir(b, 8, 14, 0, 127, 0, -512, 0, 0, 0, 127, 1);
  check_fir(b, 8, 14, 0, 127, 0, -16, 0, 0, 0, 127, 0);
}

/* ============================================================================
 * Error former and adaptation formulas
 * ============================================================================ */

static void test_error_no_power(struct bench *b)
{
  long long mean[8] = { 0 }, power[8] = { 0 }, pair[8] = { 0 }, lag[8] = { 0 }, alt[8] = { 0 };
  long long far[8] = { 0 };
  int       k_active[8] = { 0 };
  int       e_k[8], e_g[8], e_s[8], e_b[8], shift[4];
  long long metric;
  int       verdict, lane, zero = 1;

  /* a mean without power gives P < 0, pair, far and the lane sums would give errors */
  mean[0]  = 25600;
  pair[3]  = 1000000;
  lag[2]   = 500000;
  far[1]   = 700000;
  verdict  = chg_ref_error(8, 12, 18, 8, 2, 1, 0, 0, mean, power, pair, lag, alt, far,
                           12345, -777, k_active, 4, 6, 4, 2, 16, 10, 4, 10,
                           e_k, e_g, e_s, e_b, shift, &metric);
  CHECK(b, verdict == (int)(CHG_FREEZE_LOW_POWER | CHG_FREEZE_DEGENERATE),
        "verdict without power 0x%X", verdict);
  for (lane = 0; lane < 8; lane++)
    zero = zero && e_g[lane] == 0 && e_s[lane] == 0 && e_b[lane] == 0;
  CHECK(b, zero, "G, S or B error without power");
  CHECK(b, shift[0] == 0 && shift[1] == 5 && shift[2] == 0 && shift[3] == 0,
        "shifts without power %d %d %d %d", shift[0], shift[1], shift[2], shift[3]);
  CHECK(b, e_k[0] == 89600 && e_k[1] == -12800 && metric == 89600 + 7 * 12800,
        "K errors without power %d %d metric %lld", e_k[0], e_k[1], metric);
}

/* One snapshot without means, alt sums or K, at n = 8 and the reset
 * qualifier and freeze shifts. With C = 18 a block power of 2^22 makes
 * norm() the identity (R(0) = 2^EF), so a correlation of 0.5 is 2^21. */
struct error_case {
  const char *name;
  int         lanes, far_lag;
  long long   power[4], pair[4], far[4];
  long long   near_sum, wide_sum;
  int         verdict;
  int         e_g[4], e_s[4], e_b[4];
  int         shift[3];
  long long   metric;
};

static void check_error_case(struct bench *b, const struct error_case *c)
{
  long long zero[4] = { 0 };
  int       k_active[4] = { 0 };
  int       e_k[4], e_g[4], e_s[4], e_b[4], shift[4];
  long long metric;
  int       verdict, lane, match;

  verdict = chg_ref_error(c->lanes, 12, 18, 8, c->far_lag, 1, 0, 0,
                          zero, c->power, c->pair, zero, zero, c->far,
                          c->near_sum, c->wide_sum, k_active, 4, 6, 4, 2, 16, 10, 4, 10,
                          e_k, e_g, e_s, e_b, shift, &metric);
  CHECK(b, verdict == c->verdict, "%s: verdict 0x%X, expected 0x%X", c->name, verdict, c->verdict);
  CHECK(b, metric == c->metric, "%s: metric %lld, expected %lld", c->name, metric, c->metric);
  CHECK(b, shift[0] == 0 && shift[1] == c->shift[0] && shift[2] == c->shift[1]
           && shift[3] == c->shift[2], "%s: shifts %d %d %d %d, expected 0 %d %d %d", c->name,
        shift[0], shift[1], shift[2], shift[3], c->shift[0], c->shift[1], c->shift[2]);
  for (lane = 0; lane < c->lanes; lane++) {
    match = e_k[lane] == 0 && e_g[lane] == c->e_g[lane]
         && e_s[lane] == c->e_s[lane] && e_b[lane] == c->e_b[lane];
    CHECK(b, match, "%s: lane %d errors %d %d %d %d, expected 0 %d %d %d", c->name, lane,
          e_k[lane], e_g[lane], e_s[lane], e_b[lane], c->e_g[lane], c->e_s[lane], c->e_b[lane]);
  }
}

static void test_error_formulas(struct bench *b)
{
  static const struct error_case cases[] = {
    /* Power alone: B's weights are 4 R(1) = 0 on power and R(0) + R(2) = 1 on
     * the pair sums, its row sum is 6 and its shift 6. It sees nothing
     * outside the pair sums, so it is frozen. The alternating hold acts at
     * lag 3 only. S has weights 1 and 0, its row bound 8 and shift 7, G
     * the fixed 5. */
    { "power only, lag 2", 4, 2,
      { 4195304, 4193304, 4194304, 4194304 },
      { 0, 0, 0, 0 }, { 0, 0, 0, 0 }, 0, 0, 0x0C0,
      { 1000, -1000, 0, 0 }, { 0, 0, 0, 0 }, { 0, 0, 0, 0 }, { 5, 7, 6 }, 2000 },
    /* R(1) 0.5, R(2) 0.25, R(3) 0, R(4) -0.25 at lag 3: B's weights are 2,
     * 1.25 and 0, S's 0.75 on the pair and 0.5 on the far difference. The
     * pair term of S is the pair difference less a quarter of the
     * neighbours' power difference (400, -300, 200, -300). At four lanes the
     * far sums at +-3 fall on the pair distances, and B's row sum is 18.625.
     * Below sixteen lanes e_s drops its far term, so S's row bound is
     * 8 * 0.75^2 = 4.5, shift 6, while B keeps it. The G and B fit keeps det
     * 4.5 against h_G P^2 = 4.5, so nothing is frozen, and every lag-3 block
     * holds the alternating B. Net of G, h_GB is 5.25 against c_P(G, B) = 4,
     * so e_b takes -1.25/4 on e_g and 2.5/4 on the pair sums (400 and 100
     * give -125 + 62.5, rounded to even). */
    { "every weight, lag 3", 4, 3,
      { 4194704, 4193904, 4194304, 4194304 },
      { 2097352, 2096952, 2097252, 2097052 },
      { 300, -300, 0, 0 }, 4194304, -4194304, 0x1040,
      { 400, -400, 0, 0 }, { 300, -225, 150, -225 }, { -63, 125, -62, 0 }, { 5, 6, 8 },
      1950 },
    /* A tone at a sixth of the full rate on two lanes: R(1) 0.5, R(2) -0.5,
     * R(3) -1. B's weights equal G's (2 cos w = 1), det is zero and B is
     * frozen. Both neighbours are one lane, so the pair term of S is the
     * pair difference, weighted 1.5. S's row bound is 18 and its shift 8.
     * The far sums at lag 2 fall on the own lane, so h_GB is 4 + 4 * 0.25
     * = 5, and e_b net of G is -0.25 * 100 - 0.25 * 120. */
    { "tone, two lanes", 2, 2,
      { 4194404, 4194204 },
      { 2097192, 2097112 },
      { -2097092, -2097212 }, 4194304, -8388608, 0x0C0,
      { 100, -100 }, { 120, -120 }, { -55, 55 }, { 5, 8, 7 }, 440 }
  };
  size_t index;

  for (index = 0; index < sizeof cases / sizeof cases[0]; index++)
    check_error_case(b, &cases[index]);
}

/* Far term of e_s at eight and sixteen lanes. Unit power on every lane,
 * R(d-1) 0.5 and the far sums +300 and -300 on lanes 0 and 1 at lag 2, so
 * w_d(S) is 0.5 and only the far difference moves e_s. Sixteen lanes take
 * it at that weight and S's row bound 8 * 1.5^2 = 18 (shift 8), eight lanes
 * weight it by zero and keep 8 (shift 7). */
static void test_far_term(struct bench *b)
{
  static const int builds[2][3] = { { 8, 0, 7 }, { 16, 150, 8 } };
  long long zero[16] = { 0 }, power[16], far[16] = { 0 };
  int       k_active[16] = { 0 };
  int       e_k[16], e_g[16], e_s[16], e_b[16], shift[4], expected[16];
  long long metric;
  int       lanes, lane, index, match;

  for (index = 0; index < 2; index++) {
    lanes = builds[index][0];
    for (lane = 0; lane < lanes; lane++) {
      power[lane]    = 4194304;
      expected[lane] = 0;
    }
    far[0] = 300;
    far[1] = -300;
    expected[0] = builds[index][1];
    expected[1] = -builds[index][1];
    expected[2] = -builds[index][1];
    expected[3] = builds[index][1];

    chg_ref_error(lanes, 12, 18, 8, 2, 1, 0, 0, zero, power, zero, zero, zero, far,
                  (long long)lanes * 2097152, 0, k_active, 4, 6, 4, 2, 16, 10, 4, 10,
                  e_k, e_g, e_s, e_b, shift, &metric);
    CHECK(b, shift[CHG_FIELD_S] == builds[index][2], "%d lanes: S shift %d, expected %d",
          lanes, shift[CHG_FIELD_S], builds[index][2]);
    match = 1;
    for (lane = 0; lane < lanes; lane++)
      match &= e_s[lane] == expected[lane];
    CHECK(b, match, "%d lanes: e_s %d %d %d %d, expected %d %d %d %d", lanes,
          e_s[0], e_s[1], e_s[2], e_s[3], expected[0], expected[1], expected[2], expected[3]);
  }
}

/* Magnitude-mode row bound of S. The far-term setup above with w_1(S) = 1
 * and w_d(S) = x: magnitude mode bounds S by 8 + 4 x^2 where sign mode takes
 * 8 (1 + x)^2, so at sixteen lanes its shift is one or two lower. Eight
 * lanes weight the far term by zero and keep 8 in both modes. The errors
 * are the same in both modes. */
static void test_mag_row_bound(struct bench *b)
{
  static const struct {
    int lanes, near_quarters, sign_shift, mag_shift;
  } cases[] = {
    { 16, 2, 8, 7 },            /* 18 against 9 */
    { 16, 4, 9, 7 },            /* 32 against 12 */
    { 16, 8, 10, 8 },           /* 72 against 24 */
    {  8, 2, 7, 7 },            /* 8 in both modes */
  };
  long long zero[16] = { 0 }, power[16], far[16] = { 0 };
  int       k_active[16] = { 0 };
  int       e_k[16], e_g[16], e_s[16], e_b[16], shift[4];
  int       sign_s[16];
  long long metric;
  size_t    index;
  int       lanes, lane, mode, same;

  for (index = 0; index < sizeof cases / sizeof cases[0]; index++) {
    lanes = cases[index].lanes;
    for (lane = 0; lane < lanes; lane++)
      power[lane] = 4194304;
    far[0] = 300;
    far[1] = -300;
    for (mode = 0; mode < 2; mode++) {
      chg_ref_error_mode(lanes, 12, 18, 8, 2, 1, 0, 0, zero, power, zero, zero, zero, far,
                         (long long)lanes * cases[index].near_quarters * 1048576, 0, k_active,
                         4, 6, 4, 2, 16, 10, 4, 10, mode,
                         e_k, e_g, e_s, e_b, shift, &metric);
      CHECK(b, shift[CHG_FIELD_S] == (mode ? cases[index].mag_shift : cases[index].sign_shift),
            "%d lanes, w_d(S) %d/4, mode %d: S shift %d", lanes, cases[index].near_quarters,
            mode, shift[CHG_FIELD_S]);
      if (mode == 0) {
        memcpy(sign_s, e_s, sizeof sign_s);
      } else {
        same = 1;
        for (lane = 0; lane < lanes; lane++)
          same &= e_s[lane] == sign_s[lane];
        CHECK(b, same, "%d lanes: e_s differs between the modes", lanes);
      }
    }
  }
}

/* DC of 100 LSB on eight lanes with white noise of power 50 or 400 per
 * sample, n = 8, DEGEN_SHIFT 12. Neither lag test trips, and the lane means
 * freeze the block only while the noise lies more than 18 dB below the DC. */
static void test_dc_freeze(struct bench *b)
{
  static const long long noise[2] = { 50, 400 };
  long long mean[8], power[8], pair[8], lag[8], alt[8] = { 0 }, far[8];
  int       k_active[8] = { 0 };
  int       e_k[8], e_g[8], e_s[8], e_b[8], shift[4];
  long long metric;
  int       verdict, lane, index;

  for (index = 0; index < 2; index++) {
    for (lane = 0; lane < 8; lane++) {
      mean[lane]  = 256 * 100;
      power[lane] = 256 * (10000 + noise[index]);
      pair[lane]  = 256 * 10000;
      lag[lane]   = 256 * 10000;
      far[lane]   = 256 * 10000;
    }
    verdict = chg_ref_error(8, 12, 18, 8, 2, 1, 0, 0, mean, power, pair, lag, alt, far,
                            8 * 256 * 10000, 8 * 256 * 10000, k_active, 4, 12, 4, 6, 16, 10, 4,
                            10, e_k, e_g, e_s, e_b, shift, &metric);
    CHECK(b, ((verdict & CHG_FREEZE_DEGENERATE) != 0) == (index == 0),
          "DC with noise of power %lld: verdict 0x%X", noise[index], verdict);
  }
}

/* Coherent test on the raw mean spread. Every lane carries white noise of
 * power p per sample, lane means given in sums, and lag sums equal to the
 * mean part so that neither degenerate test trips. */
struct spread_case {
  const char *name;
  int         lanes, width, coef_w, n, mean_shift;
  long long   power;
  long long   mean[2];
  int         k[2];
  int         coherent;
};

static void check_spread_case(struct bench *b, const struct spread_case *c)
{
  long long mean[16] = { 0 }, power[16], pair[16] = { 0 }, lag[16], alt[16] = { 0 };
  long long far[16] = { 0 };
  int       k_active[16] = { 0 };
  int       e_k[16], e_g[16], e_s[16], e_b[16], shift[4];
  long long metric, mu;
  int       verdict, lane;

  mean[1]     = c->mean[0];
  mean[2]     = c->mean[1];
  k_active[1] = c->k[0];
  k_active[2] = c->k[1];
  for (lane = 0; lane < c->lanes; lane++) {
    mu          = mean[lane] >> (c->n - 4);
    lag[lane]   = (mu * mu) << (c->n - 8);
    power[lane] = (c->power << c->n) + lag[lane];
  }
  verdict = chg_ref_error(c->lanes, c->width, c->coef_w, c->n, 2, 1, 0, 0,
                          mean, power, pair, lag, alt, far, 0, 0, k_active,
                          4, 6, 4, c->mean_shift, 16, 10, 10, 10,
                          e_k, e_g, e_s, e_b, shift, &metric);
  verdict &= (int)(CHG_VERDICT_REASONS_MASK | CHG_VERDICT_QUALIFIED);
  CHECK(b, verdict == (c->coherent ? (int)CHG_FREEZE_COHERENT : (int)CHG_VERDICT_QUALIFIED),
        "%s: verdict 0x%X", c->name, verdict);
}

static void test_coherent_spread(struct bench *b)
{
  /* limit 2^(W - MEAN_SHIFT) LSB per sample: 256 at W 14 and MEAN_SHIFT 6,
   * in sums of 2^10 words 262144; K has C - W + 4 = 10 fraction bits. The
   * squared spread must also reach about 2^7 P_raw, which the case at n = 8
   * does not. */
  static const struct spread_case cases[] = {
    { "one below the limit", 16, 14, 20, 10, 6, 65536, { 131072, -131071 }, { 0, 0 }, 0 },
    { "at the limit", 16, 14, 20, 10, 6, 65536, { 131072, -131072 }, { 0, 0 }, 1 },
    { "past the limit in the sums, below it with K added back", 16, 14, 20, 10, 6, 65536,
      { 131072, -132095 }, { 0, 1024 }, 0 },
    { "past the limit through K", 16, 14, 20, 10, 6, 65536,
      { 131072, -130048 }, { 0, -2048 }, 1 },
    { "at the limit, input 18 dB higher, n = 16", 16, 14, 20, 16, 6, 4194304,
      { 8388608, -8388608 }, { 0, 0 }, 1 },
    { "at the limit, within the noise of the mean sums", 16, 14, 20, 8, 6, 4194304,
      { 32768, -32768 }, { 0, 0 }, 0 },
    { "below the limit, input at 8 LSB rms", 16, 14, 20, 10, 6, 64,
      { 131072, -130944 }, { 0, 0 }, 0 },
    { "MEAN_SHIFT 8 at the limit", 16, 14, 20, 16, 8, 65536, { 2097152, -2097152 }, { 0, 0 }, 1 },
    { "MEAN_SHIFT 8 below the limit", 16, 14, 20, 16, 8, 65536, { 2097152, -2097151 }, { 0, 0 }, 0 },
    /* eight lanes at -30 dBFS rms (2097 LSB^2) with offsets of +-0.5% of
     * full scale (+-20.4375 LSB), n = 14: spread 40.9 LSB against 64 */
    { "offsets at -30 dBFS", 8, 12, 18, 14, 6, 2097, { 334848, -334848 }, { 0, 0 }, 0 },
    { "spread of 64 LSB at -30 dBFS", 8, 12, 18, 14, 6, 2097, { 524288, -524288 }, { 0, 0 }, 1 },
  };
  size_t index;

  for (index = 0; index < sizeof cases / sizeof cases[0]; index++)
    check_spread_case(b, &cases[index]);
}

/* Weakest coherent tones of the design specification (section 5.4), noise
 * level and tone power against the noise in dB, worst phase and offsets of
 * +-0.5% of full scale, n = 16. Each row must be caught 0.1 dB above its
 * figure, and qualify 0.1 dB below it. */
struct weakest_tone {
  int    lanes, width, coef_w, alternating;
  double level, tone;
};

static int tone_reasons(const struct weakest_tone *t, double tone)
{
  const double pi = 3.14159265358979;
  long long mean[16], power[16], pair[16] = { 0 }, lag[16], alt[16];
  long long far[16] = { 0 };
  int       k_active[16] = { 0 };
  int       e_k[16], e_g[16], e_s[16], e_b[16], shift[4];
  long long metric;
  double    full = ldexp(1.0, t->width), words = 65536.0;
  double    noise = full * full / 8.0 * pow(10.0, t->level / 10.0);
  double    amplitude = sqrt(2.0 * noise * pow(10.0, tone / 10.0));
  double    offset = 0.005 * full, level, swing;
  int       lane, verdict;

  for (lane = 0; lane < t->lanes; lane++) {
    if (t->alternating) {
      level = lane % 2 ? -offset : offset;
      swing = amplitude * cos(pi * lane / t->lanes + pi / (2 * t->lanes));
    } else {
      swing = amplitude * cos(2 * pi * lane / t->lanes + pi / t->lanes);
      level = swing + (swing >= 0 ? -offset : offset);
      swing = 0.0;
    }
    mean[lane]  = llround(words * level);
    alt[lane]   = llround(words * swing);
    power[lane] = llround(words * (noise + level * level + swing * swing));
    lag[lane]   = llround(words * (level * level - swing * swing));
  }
  verdict = chg_ref_error(t->lanes, t->width, t->coef_w, 16, 2, 1, 0, 0,
                          mean, power, pair, lag, alt, far, 0, 0, k_active,
                          4, 6, 4, 6, 16, 10, 10, 10,
                          e_k, e_g, e_s, e_b, shift, &metric);
  return verdict & (int)CHG_VERDICT_REASONS_MASK;
}

static void test_weakest_tones(struct bench *b)
{
  static const double levels[] = { -30, -28, -26, -24, -22, -20, -18, -16, -14, -12, -12.2 };
  static const double table[][4] = {
    /* DC 8, DC 16, alternating 8, alternating 16 */
    {  -1.1,  -1.7, -12.0, -12.1 },
    {  -3.1,  -3.7, -14.0, -14.1 },
    {  -5.1,  -5.7, -16.0, -16.1 },
    {  -7.1,  -7.7, -12.0, -12.1 },
    {  -9.1,  -9.7, -14.0, -14.1 },
    { -11.1, -11.7, -16.0, -16.1 },
    { -13.1, -13.7, -11.9, -12.1 },
    { -15.1, -15.7, -13.9, -14.1 },
    { -17.1, -17.7, -15.9, -16.1 },
    { -19.1, -19.7, -11.9, -12.0 },
    { -18.9, -19.5, -17.7, -17.9 },
  };
  size_t row;
  int    column;

  for (row = 0; row < sizeof levels / sizeof levels[0]; row++) {
    for (column = 0; column < 4; column++) {
      struct weakest_tone t;

      t.lanes       = column % 2 ? 16 : 8;
      t.width       = column % 2 ? 14 : 12;
      t.coef_w      = column % 2 ? 20 : 18;
      t.alternating = column >= 2;
      t.level       = levels[row];
      t.tone        = table[row][column];
      CHECK(b, tone_reasons(&t, t.tone + 0.1) == (int)CHG_FREEZE_COHERENT
               && tone_reasons(&t, t.tone - 0.1) == 0,
            "weakest tone at %.1f dBFS, column %d: %.1f dB", t.level, column, t.tone);
    }
  }
}

static void test_adapt_exponent(struct bench *b)
{
  int error[4]  = { 5, 1000, -1, 1000 };
  int frozen[4] = { 0, 0, 0, 1 };
  int shift[4]  = { 0, 3, 3, 3 };
  int active[4] = { 0, 0, 0, 0 };
  int low[4]    = { -8192, -8192, -8192, -8192 };
  int high[4]   = { 8191, 8191, 8191, 8191 };
  int q_min[4]  = { 0, 0, 0, 0 };
  int q_max[4]  = { 31, 31, 31, 31 };
  int q_free[4] = { 0, 0, 0, 0 };
  int q[4]      = { 20, 20, 20, 20 };
  int last[4]   = { 0, 0, 0, 0 };
  int run[4]    = { 0, 0, 0, 0 };
  int value[4], limited[4];

  /* sign mode: K capped at 5/2, G at 1000 >> 3, S below one LSB, B frozen */
  chg_ref_adapt_lane(14, 0, frozen, shift, error, active, low, high, q_min, q_max, q_free, 3, 0,
                     q, last, run, value, limited);
  CHECK(b, value[0] == 2 && value[1] == -64 && value[2] == 1 && value[3] == 0,
        "sign mode steps %d %d %d %d", value[0], value[1], value[2], value[3]);
  CHECK(b, q[0] == 20 && last[0] == 1 && last[1] == -1 && last[3] == 0 && q[3] == 20,
        "sign mode state q %d last %d %d %d", q[0], last[0], last[1], last[3]);

  /* the S cap does not act at or below the gear's start, G keeps its cap */
  q_free[1] = 9;
  q_free[2] = 4;
  chg_ref_adapt_lane(14, 0, frozen, shift, error, active, low, high, q_min, q_max, q_free, 3, 0,
                     q, last, run, value, limited);
  CHECK(b, value[1] == -64 && value[2] == 16, "S step above the cap %d, G %d", value[2], value[1]);
  q_free[1] = 0;
  q_free[2] = 0;

  /* magnitude mode: K above C - 2, G 1000 >> 5, S below one LSB, B shifted left */
  error[0]  = 1 << 20;
  error[1]  = 1000;
  error[2]  = 3;
  error[3]  = -(1 << 20);
  frozen[3] = 0;
  shift[3]  = -2;
  q[0] = 0;
  q[1] = 2;
  q[2] = 2;
  q[3] = 0;
  memset(last, 0, sizeof last);
  chg_ref_adapt_lane(14, 1, frozen, shift, error, active, low, high, q_min, q_max, q_free, 3, 0,
                     q, last, run, value, limited);
  CHECK(b, value[0] == 4096 && value[1] == -31 && value[2] == -1 && value[3] == 4096,
        "magnitude steps %d %d %d %d", value[0], value[1], value[2], value[3]);
}

static void test_adapt_shift_rule(struct bench *b)
{
  int error[4]  = { 300, 300, 300, 300 };
  int frozen[4] = { 0, 0, 0, 0 };
  int shift[4]  = { 0, 0, 0, 0 };
  int active[4] = { 0, 0, 0, 0 };
  int low[4]    = { -8192, -8192, -8192, -8192 };
  int high[4]   = { 8191, 8191, 8191, 8191 };
  int q_min[4]  = { 2, 2, 2, 2 };
  int q_max[4]  = { 6, 6, 6, 6 };
  int q_free[4] = { 0, 0, 0, 0 };
  int q[4]      = { 4, 4, 9, 0 };
  int last[4]   = { 1, 1, 0, 0 };
  int run[4]    = { 0, 0, 0, 0 };
  int value[4], limited[4];

  /* K keeps its direction (run of one ends), G reverses, S and B start out of bounds */
  chg_ref_adapt_lane(14, 1, frozen, shift, error, active, low, high, q_min, q_max, q_free, 1, 0,
                     q, last, run, value, limited);
  CHECK(b, q[0] == 3 && q[1] == 5 && q[2] == 6 && q[3] == 2,
        "magnitude shifts %d %d %d %d", q[0], q[1], q[2], q[3]);
  CHECK(b, value[0] == 32 && value[1] == -9 && value[2] == -4 && value[3] == -75,
        "magnitude steps %d %d %d %d", value[0], value[1], value[2], value[3]);

  /* the same errors in sign mode move q the other way */
  q[0] = 4;
  q[1] = 4;
  last[0] = 1;
  last[1] = 1;
  chg_ref_adapt_lane(14, 0, frozen, shift, error, active, low, high, q_min, q_max, q_free, 1, 0,
                     q, last, run, value, limited);
  CHECK(b, q[0] == 5 && q[1] == 3 && q[2] == 6 && q[3] == 3,
        "sign q %d %d %d %d", q[0], q[1], q[2], q[3]);
  CHECK(b, value[0] == 32 && value[1] == -8 && value[2] == -64 && value[3] == -8,
        "sign steps %d %d %d %d", value[0], value[1], value[2], value[3]);
  CHECK(b, !limited[0] && !limited[1] && !limited[2] && !limited[3], "limited without a clamp");

  /* a clamp reached by K only */
  high[0]   = 10;
  active[0] = 8;
  chg_ref_adapt_lane(14, 0, frozen, shift, error, active, low, high, q_min, q_max, q_free, 1, 0,
                     q, last, run, value, limited);
  CHECK(b, value[0] == 10 && limited[0] && !limited[1], "clamped K %d limited %d %d",
        value[0], limited[0], limited[1]);
}

static void test_hold(struct bench *b)
{
  int       carry = 0, lanes, step, ok = 1;
  long long drift = 0;
  unsigned  state = 12345u;

  CHECK(b, chg_ref_hold(8, 13, 0, &carry) == 2 && carry == -3, "hold +13 carry %d", carry);
  carry = 0;
  CHECK(b, chg_ref_hold(8, -13, 0, &carry) == -2 && carry == 3, "hold -13 carry %d", carry);
  carry = -1;
  CHECK(b, chg_ref_hold(2, 1, 0, &carry) == 0 && carry == 0, "hold two lanes carry %d", carry);
  carry = 3;
  CHECK(b, chg_ref_hold(8, 40, 1, &carry) == 0 && carry == 3, "limited hold carry %d", carry);

  /* the lane sum never drifts by LANES/2 or more */
  for (lanes = 2; lanes <= 16; lanes *= 2) {
    carry = 0;
    drift = 0;
    for (step = 0; step < 10000; step++) {
      long long change;

      state  = state * 1103515245u + 12345u;
      change = (long long)(state >> 8) % 200001 - 100000;
      drift += change - (long long)lanes * chg_ref_hold(lanes, change, 0, &carry);
      ok &= drift == carry && 2 * carry >= -lanes && 2 * carry < lanes;
    }
  }
  CHECK(b, ok, "lane sum drift %lld carry %d", drift, carry);
}

/* ============================================================================
 * Latency and reset
 * ============================================================================ */

static void test_latency(struct bench *b)
{
  struct outputs out;
  int step, lane, match;

  bench_open(b, 8, 12, 18);
  out = sample(b);
  CHECK(b, !out.tvalid && !out.pready && !out.irq, "outputs not low out of reset");

  b->valid = 1;
  for (lane = 0; lane < b->lanes; lane++)
    b->data[lane] = 100 * lane - 350;
  idle(b, 1);
  b->valid = 0;

  for (step = 1; step < 8; step++) {
    out = sample(b);
    CHECK(b, !out.tvalid && out.tdata[0] == 0, "word out early at %d", step);
    idle(b, 1);
  }
  out = sample(b);
  match = out.tvalid && out.tuser == 0;
  for (lane = 0; lane < b->lanes; lane++)
    match = match && out.tdata[lane] == 100 * lane - 350;
  CHECK(b, match, "word not on the stream 8 cycles after input");

  idle(b, 1);
  out = sample(b);
  CHECK(b, !out.tvalid && out.tdata[1] == 0, "invalid word not zeroed");
  chg_model_free(b->model);
}

/* STATUS read in the first cycle after reset, its setup phase in reset */
static void test_reset_status(struct bench *b)
{
  struct outputs out;

  b->model = chg_model_new(8, 12, 18);
  b->lanes = 8;
  memset(b->data, 0, sizeof b->data);
  chg_model_reset(b->model);
  chg_model_step(b->model, 1, 0, b->data, 0, 1, 0, 0, CHG_STATUS, 0, 0);
  chg_model_step(b->model, 1, 0, b->data, 0, 1, 1, 0, CHG_STATUS, 0, 0);
  out = sample(b);
  CHECK(b, !out.pready, "access served in reset");
  CHECK(b, chg_model_state(b->model, 6) == 14 && chg_model_state(b->model, 5) == 0,
        "block state in reset");

  chg_model_step(b->model, 1, 1, b->data, 0, 1, 1, 0, CHG_STATUS, 0, 0);
  out = sample(b);
  CHECK(b, out.pready && !out.pslverr && (unsigned)out.prdata == 0x000E0000u,
        "STATUS in the first cycle after reset 0x%X", (unsigned)out.prdata);
  chg_model_free(b->model);
}

/* ============================================================================
 * Registers
 * ============================================================================ */

static void test_reset_values(struct bench *b)
{
  bench_open(b, 8, 12, 18);
  idle(b, 3);

  CHECK(b, reg_read(b, CHG_ID) == 0x43484701u, "ID");
  CHECK(b, reg_read(b, CHG_CONFIG) == 0x08120C08u, "CONFIG");
  CHECK(b, reg_read(b, CHG_CTRL) == 0u, "CTRL");
  CHECK(b, reg_read(b, CHG_STATUS) == 0x000E0000u, "STATUS");
  CHECK(b, reg_read(b, CHG_IRQ_ENABLE) == 0u, "IRQ_ENABLE");
  CHECK(b, reg_read(b, CHG_VERDICT) == 0u, "VERDICT");
  CHECK(b, reg_read(b, CHG_QUAL) == 0x06040C04u, "QUAL");
  CHECK(b, reg_read(b, CHG_CLIP_LIMIT) == 16u, "CLIP_LIMIT");
  CHECK(b, reg_read(b, CHG_GUARD) == 0x00400004u, "GUARD");
  CHECK(b, reg_read(b, CHG_FREEZE) == 0x000A040Au, "FREEZE");
  CHECK(b, reg_read(b, CHG_GEAR_ACQ + CHG_GEAR_GOOD_BOUND) == 0x400000u, "GOOD_BOUND");
  CHECK(b, reg_read(b, CHG_GEAR_TRK + CHG_GEAR_REVERT_BOUND) == 0x800000u, "REVERT_BOUND");
  CHECK(b, reg_read(b, CHG_CLAMP_MIN(CHG_FIELD_G)) == 0xFFFE0000u, "G_MIN");
  CHECK(b, reg_read(b, CHG_CLAMP_FORCE_MAX(CHG_FIELD_S)) == 0x1FFFFu, "S_MAX in force");
  CHECK(b, reg_read(b, CHG_COUNTER(CHG_CNT_SAT_WORDS)) == 0u, "SAT_WORDS");
  CHECK(b, reg_read(b, CHG_STAT_SNAP_INFO) == 0u, "SNAP_INFO");
  CHECK(b, reg_read(b, CHG_BANK_ADDR(CHG_BANK_GOOD, 7, CHG_FIELD_B)) == 0u, "good bank");
  chg_model_free(b->model);
}

/* GEAR_ACQ and GEAR_TRK words 0 to 6 of one build */
struct gear_words {
  int      lanes, width, coef_w;
  unsigned acq[7];
  unsigned trk[7];
};

static void test_gear_reset(struct bench *b)
{
  static const struct gear_words builds[] = {
    { 8, 12, 18,
      { 0x20Eu, 0x080C02u, 0x080B06u, 0x070B06u, 0x070B02u, 0x400000u, 0x800000u },
      { 0x310u, 0x020200u, 0x060602u, 0x060603u, 0x030300u, 0x400000u, 0x800000u } },
    /* every field 4 lower, limited at 0 */
    { 2, 8, 14,
      { 0x20Eu, 0x040800u, 0x040702u, 0x030702u, 0x030700u, 0x010000u, 0x020000u },
      { 0x310u, 0x000000u, 0x020200u, 0x020200u, 0x000000u, 0x010000u, 0x020000u } },
    /* every field 2 higher, the tracking floors of G and S 2 lower again */
    { 4, 14, 20,
      { 0x20Eu, 0x0A0E04u, 0x0A0D08u, 0x090D08u, 0x090D04u, 0x800000u, 0x1000000u },
      { 0x310u, 0x040402u, 0x080802u, 0x080803u, 0x050502u, 0x800000u, 0x1000000u } },
    /* every field 2 higher, the skew floor 2 lower and K raised at 16 lanes */
    { 16, 14, 20,
      { 0x20Eu, 0x0A0E07u, 0x0A0D08u, 0x090D06u, 0x090D04u, 0x2000000u, 0x4000000u },
      { 0x310u, 0x070706u, 0x080804u, 0x080803u, 0x050502u, 0x2000000u, 0x4000000u } },
    /* every field 4 lower, K raised at 16 lanes */
    { 16, 8, 14,
      { 0x20Eu, 0x040801u, 0x040702u, 0x030700u, 0x030700u, 0x080000u, 0x100000u },
      { 0x310u, 0x010100u, 0x020200u, 0x020200u, 0x000000u, 0x080000u, 0x100000u } }
  };
  size_t   index;
  unsigned word, seen;

  for (index = 0; index < sizeof builds / sizeof builds[0]; index++) {
    const struct gear_words *build = &builds[index];

    bench_open(b, build->lanes, build->width, build->coef_w);
    for (word = 0u; word < CHG_GEAR_MAG / 4u; word++) {
      seen = reg_read(b, CHG_GEAR_ACQ + 4u * word);
      CHECK(b, seen == build->acq[word], "C%d GEAR_ACQ word %u 0x%X, expected 0x%X",
            build->coef_w, word, seen, build->acq[word]);
      seen = reg_read(b, CHG_GEAR_TRK + 4u * word);
      CHECK(b, seen == build->trk[word], "C%d GEAR_TRK word %u 0x%X, expected 0x%X",
            build->coef_w, word, seen, build->trk[word]);
    }
    chg_model_free(b->model);
  }
}

/* GEAR MAG is the same on every build */
static void test_gear_mag_reset(struct bench *b)
{
  static const int builds[][3] = { { 8, 12, 18 }, { 2, 8, 14 }, { 16, 14, 20 } };
  size_t   index;
  unsigned acq, trk;

  for (index = 0; index < sizeof builds / sizeof builds[0]; index++) {
    bench_open(b, builds[index][0], builds[index][1], builds[index][2]);
    acq = reg_read(b, CHG_GEAR_ACQ + CHG_GEAR_MAG);
    trk = reg_read(b, CHG_GEAR_TRK + CHG_GEAR_MAG);
    CHECK(b, acq == (builds[index][0] == 16 ? 0xE000E061u : 0xE0E0E061u)
             && trk == 0x08000302u, "C%d GEAR MAG 0x%X 0x%X", builds[index][2], acq, trk);
    reg_write(b, CHG_GEAR_TRK + CHG_GEAR_MAG, 0xFFFFFFFFu);
    trk = reg_read(b, CHG_GEAR_TRK + CHG_GEAR_MAG);
    CHECK(b, trk == 0xFFFFFFFFu, "GEAR MAG written 0x%X", trk);
    chg_model_free(b->model);
  }
}

/* DEGEN_SHIFT resets to 18 - 2*log2(LANES) */
static void test_qual_reset(struct bench *b)
{
  static const unsigned builds[][4] = {
    {  2,  8, 14, 0x06041004u },
    {  4, 14, 20, 0x06040E04u },
    {  8, 12, 18, 0x06040C04u },
    { 16, 14, 20, 0x06040A04u }
  };
  size_t   index;
  unsigned seen;

  for (index = 0; index < sizeof builds / sizeof builds[0]; index++) {
    bench_open(b, (int)builds[index][0], (int)builds[index][1], (int)builds[index][2]);
    seen = reg_read(b, CHG_QUAL);
    CHECK(b, seen == builds[index][3], "%u lanes QUAL 0x%X, expected 0x%X",
          builds[index][0], seen, builds[index][3]);
    chg_model_free(b->model);
  }
}

static void expect_error(struct bench *b, int write, unsigned addr, unsigned wdata,
                         unsigned strobe, const char *what)
{
  unsigned data = 0xDEADu;
  int error = 0;

  apb(b, write, addr, wdata, strobe, &data, &error);
  CHECK(b, error && data == 0u, "%s: PSLVERR %d data 0x%X", what, error, data);
}

static void test_errors(struct bench *b)
{
  unsigned data = 0u;
  int error = 1;
  int cycles;

  bench_open(b, 8, 12, 18);
  idle(b, 1);

  expect_error(b, 0, 0x03Cu, 0u, 0u, "unmapped read");
  expect_error(b, 0, 0x00Au, 0u, 0u, "unaligned read");
  expect_error(b, 0, CHG_COUNTER(CHG_NUM_COUNTERS), 0u, 0u, "counter hole");
  expect_error(b, 0, CHG_BANK_ADDR(CHG_BANK_ACTIVE, 8, 0), 0u, 0u, "bank lane 8");
  expect_error(b, 0, CHG_STAT_LANE + 0x30u, 0u, 0u, "lane statistics hole");
  expect_error(b, 1, CHG_ID, 1u, 0xFu, "write to ID");
  expect_error(b, 1, CHG_CTRL, 1u, 0x3u, "partial strobe");
  CHECK(b, reg_read(b, CHG_CTRL) == 0u, "refused CTRL write took effect");

  /* a transfer is served one cycle after its first access cycle */
  cycles = apb(b, 0, CHG_ID, 0u, 0u, &data, &error);
  CHECK(b, cycles == 1 && !error && data == CHG_ID_VALUE, "read took %d cycles", cycles);

  /* saturated shadow write, then ownership once ENABLE reaches a block */
  reg_write(b, CHG_CLAMP_MAX(CHG_FIELD_G), 1000u);
  reg_write(b, CHG_CTRL, CHG_CTRL_COMMIT);
  CHECK(b, reg_read(b, CHG_STATUS) & CHG_STATUS_COMMIT_PENDING, "commit not pending");
  expect_error(b, 1, CHG_BANK_ADDR(CHG_BANK_SHADOW, 0, CHG_FIELD_G), 1u, 0xFu, "shadow while pending");
  run_to_block_start(b);
  idle(b, 2);
  CHECK(b, reg_read(b, CHG_CLAMP_FORCE_MAX(CHG_FIELD_G)) == 1000u, "clamp not in force");
  reg_write(b, CHG_BANK_ADDR(CHG_BANK_SHADOW, 3, CHG_FIELD_G), 5000u);
  CHECK(b, chg_model_bank(b->model, 1, 3, CHG_FIELD_G) == 1000, "shadow write not saturated");

  reg_write(b, CHG_CTRL, CHG_CTRL_ENABLE);
  run_to_block_start(b);
  CHECK(b, chg_model_state(b->model, 2) == 1, "engine does not own the shadow bank");
  expect_error(b, 1, CHG_BANK_ADDR(CHG_BANK_SHADOW, 0, CHG_FIELD_K), 1u, 0xFu, "shadow while owned");
  expect_error(b, 1, CHG_CTRL, CHG_CTRL_COMMIT, 0xFu, "commit while owned");
  CHECK(b, reg_read(b, CHG_CTRL) == CHG_CTRL_ENABLE, "refused commit changed CTRL");
  chg_model_free(b->model);
}

/* ============================================================================
 * Input events from the input register
 * ============================================================================ */

static void test_input_events(struct bench *b)
{
  unsigned gaps;

  bench_open(b, 8, 12, 18);
  reg_write(b, CHG_IRQ_ENABLE, CHG_IRQ_OVERRANGE);
  constant_input(b, 5);
  idle(b, 2);

  b->ovr = 0x24;
  idle(b, 1);
  b->ovr = 0;
  CHECK(b, !sample(b).irq, "OVERRANGE at the edge that loads the word");
  idle(b, 1);
  CHECK(b, sample(b).irq, "OVERRANGE one edge after the input register");
  CHECK(b, reg_read(b, CHG_OVR_STICKY) == 0x24u, "OVR_STICKY");

  reg_write(b, CHG_IRQ_STATUS, CHG_IRQ_ALL);
  reg_write(b, CHG_IRQ_ENABLE, CHG_IRQ_STREAM_GAP);
  gaps = reg_read(b, CHG_COUNTER(CHG_CNT_STREAM_GAPS));
  b->valid = 0;
  idle(b, 1);
  b->valid = 1;
  CHECK(b, !sample(b).irq, "STREAM_GAP at the edge that loads the word");
  idle(b, 1);
  CHECK(b, sample(b).irq, "STREAM_GAP one edge after the input register");
  CHECK(b, reg_read(b, CHG_COUNTER(CHG_CNT_STREAM_GAPS)) == gaps + 1u, "STREAM_GAPS");
  chg_model_free(b->model);
}

/* ============================================================================
 * Guard state, commit and gear change on noise at n = 8
 * ============================================================================ */

static void run_blocks(struct bench *b, int blocks)
{
  while (blocks-- > 0)
    run_to_block_start(b);
}

static void test_guard_state(struct bench *b)
{
  unsigned status, updates;
  int      blocks;
  long     limit;

  bench_open(b, 8, 12, 18);
  b->noise = 1;
  reg_write(b, CHG_GEAR_ACQ + CHG_GEAR_BLOCK, 8u | 3u << CHG_GEAR_UP_RUN_SHIFT);
  reg_write(b, CHG_GEAR_TRK + CHG_GEAR_BLOCK, 8u | 3u << CHG_GEAR_UP_RUN_SHIFT);
  reg_write(b, CHG_GEAR_ACQ + CHG_GEAR_GOOD_BOUND, 0xFFFFFFFFu);
  reg_write(b, CHG_GUARD, 0xFFFFu << CHG_GUARD_ACQ_UPDATES_SHIFT | 15u);
  reg_write(b, CHG_CTRL, CHG_CTRL_ENABLE);

  /* good blocks arm the guard */
  run_blocks(b, 5);
  status = reg_read(b, CHG_STATUS);
  CHECK(b, status & CHG_STATUS_ARMED, "not armed, verdict 0x%X", reg_read(b, CHG_VERDICT));
  CHECK(b, reg_read(b, CHG_COUNTER(CHG_CNT_UPDATES)) >= 3u, "updates on noise");

  /* bad blocks build a run */
  reg_write(b, CHG_GEAR_ACQ + CHG_GEAR_GOOD_BOUND, 0u);
  reg_write(b, CHG_GEAR_ACQ + CHG_GEAR_REVERT_BOUND, 0u);
  run_blocks(b, 3);
  status = reg_read(b, CHG_STATUS);
  CHECK(b, (status & CHG_STATUS_ARMED) && (status & CHG_STATUS_BAD_RUN_MASK) != 0u,
        "no bad run, STATUS 0x%X", status);

  /* a commit clears both one edge after its swap edge */
  reg_write(b, CHG_CTRL, 0u);
  for (limit = 4000; chg_model_state(b->model, 2) && limit > 0; limit--)
    idle(b, 1);
  reg_write(b, CHG_IRQ_STATUS, CHG_IRQ_ALL);
  reg_write(b, CHG_IRQ_ENABLE, CHG_IRQ_COMMIT_DONE);
  reg_write(b, CHG_CTRL, CHG_CTRL_COMMIT);
  for (limit = 4000; !chg_model_swap_done(b->model) && limit > 0; limit--)
    idle(b, 1);
  CHECK(b, chg_model_swap_done(b->model) && chg_model_state(b->model, 4) == 1
        && !sample(b).irq, "commit effects at the swap edge");
  idle(b, 1);
  CHECK(b, chg_model_state(b->model, 4) == 0 && sample(b).irq, "commit effects after the swap edge");
  status = reg_read(b, CHG_STATUS);
  CHECK(b, (status & (CHG_STATUS_ARMED | CHG_STATUS_BAD_RUN_MASK)) == 0u,
        "guard state after a commit, STATUS 0x%X", status);

  /* lowering ACQ_UPDATES below the count changes the gear at the next update */
  reg_write(b, CHG_GEAR_ACQ + CHG_GEAR_GOOD_BOUND, 0xFFFFFFFFu);
  reg_write(b, CHG_GEAR_ACQ + CHG_GEAR_REVERT_BOUND, 0xFFFFFFFFu);
  reg_write(b, CHG_CTRL, CHG_CTRL_ENABLE);
  updates = reg_read(b, CHG_COUNTER(CHG_CNT_UPDATES));
  for (blocks = 0; blocks < 10 && reg_read(b, CHG_COUNTER(CHG_CNT_UPDATES)) < updates + 3u; blocks++)
    run_blocks(b, 1);
  CHECK(b, !(reg_read(b, CHG_STATUS) & CHG_STATUS_GEAR), "tracking before ACQ_UPDATES");
  reg_write(b, CHG_GUARD, 1u << CHG_GUARD_ACQ_UPDATES_SHIFT | 15u);
  updates = reg_read(b, CHG_COUNTER(CHG_CNT_UPDATES));
  for (blocks = 0; blocks < 10 && reg_read(b, CHG_COUNTER(CHG_CNT_UPDATES)) == updates; blocks++)
    run_blocks(b, 1);
  CHECK(b, reg_read(b, CHG_STATUS) & CHG_STATUS_GEAR, "no gear change above ACQ_UPDATES");
  chg_model_free(b->model);
}

/* ============================================================================
 * Repeated reverts on noise at n = 8
 * ============================================================================ */

/* Once armed, every block is made bad. The guard must revert after every
 * REVERT_COUNT qualified blocks and stay armed, and each revert must load
 * the shadow bank from the last-good bank. */
static void test_guard_reverts(struct bench *b)
{
  const unsigned revert_count = 2u;
  unsigned verdict, status, bad = 0u;
  int      block, reverts = 0, lane, field, same;

  bench_open(b, 8, 12, 18);
  b->noise = 1;
  reg_write(b, CHG_GEAR_ACQ + CHG_GEAR_BLOCK, 8u | 3u << CHG_GEAR_UP_RUN_SHIFT);
  reg_write(b, CHG_GEAR_ACQ + CHG_GEAR_GOOD_BOUND, 0xFFFFFFFFu);
  reg_write(b, CHG_GUARD, 0xFFFFu << CHG_GUARD_ACQ_UPDATES_SHIFT | revert_count);
  reg_write(b, CHG_CTRL, CHG_CTRL_ENABLE);
  run_blocks(b, 5);
  CHECK(b, reg_read(b, CHG_STATUS) & CHG_STATUS_ARMED, "not armed before the bad blocks");

  reg_write(b, CHG_GEAR_ACQ + CHG_GEAR_GOOD_BOUND, 0u);
  reg_write(b, CHG_GEAR_ACQ + CHG_GEAR_REVERT_BOUND, 0u);

  /* Each block is decided before the next one starts, so the first
   * decision read preceded the bound writes. */
  for (block = 0; block < 12; block++) {
    if (block > 0)
      run_to_block_start(b);
    verdict = reg_read(b, CHG_VERDICT);
    status  = reg_read(b, CHG_STATUS);
    if (!(verdict & CHG_VERDICT_QUALIFIED)) {
      CHECK(b, 0, "bad block %d not qualified, verdict 0x%X", block, verdict);
      continue;
    }
    if (verdict & CHG_VERDICT_GOOD) {
      CHECK(b, block == 0, "block %d good under a zero bound", block);
      continue;
    }
    bad++;
    CHECK(b, ((verdict & CHG_VERDICT_REVERT) != 0) == (bad >= revert_count),
          "block %d after %u bad blocks, verdict 0x%X", block, bad, verdict);
    CHECK(b, status & CHG_STATUS_ARMED, "block %d disarmed, verdict 0x%X", block, verdict);
    if (!(verdict & CHG_VERDICT_REVERT))
      continue;

    same = 1;
    for (lane = 0; lane < 8; lane++)
      for (field = 0; field < 4; field++)
        same &= chg_model_bank(b->model, 1, lane, field) == chg_model_bank(b->model, 2, lane, field);
    CHECK(b, same, "revert in block %d did not load the last-good bank", block);
    reverts++;
    bad = 0u;
  }
  CHECK(b, reverts >= 5, "%d reverts in 12 blocks", reverts);
  chg_model_free(b->model);
}

/* ============================================================================
 * First update from reset at n = 8
 * ============================================================================ */

/* The first update after reset has no last direction, so each field of the
 * zero bank moves by 2^Q_INIT of the acquisition reset gear (K 8, G 8, S 7,
 * B 7) or by the smaller power of two that the block measured. */
static void test_first_step(struct bench *b)
{
  static const int step[4] = { 256, 256, 128, 128 };
  unsigned verdict;
  int      lane, field, value, moved[4] = { 0 }, wrong = 0;

  bench_open(b, 8, 12, 18);
  b->noise = 1;
  reg_write(b, CHG_GEAR_ACQ + CHG_GEAR_BLOCK, 8u | 2u << CHG_GEAR_UP_RUN_SHIFT);
  reg_write(b, CHG_CTRL, CHG_CTRL_ENABLE);
  run_blocks(b, 2);

  verdict = reg_read(b, CHG_VERDICT);
  CHECK(b, verdict & CHG_VERDICT_QUALIFIED, "block 1 not qualified, verdict 0x%X", verdict);
  for (lane = 0; lane < 8; lane++) {
    for (field = 0; field < 4; field++) {
      value = chg_model_bank(b->model, 1, lane, field);
      if (value != 0)
        moved[field]++;
      if (value != 0 && (value > step[field] || value < -step[field]
                         || ((value < 0 ? -value : value) & ((value < 0 ? -value : value) - 1))))
        wrong++;
    }
  }
  CHECK(b, wrong == 0, "%d first steps not a power of two up to 2^Q_INIT", wrong);
  CHECK(b, moved[0] && moved[1] && moved[2] && (moved[3] || (verdict & CHG_VERDICT_B_FREEZE)),
        "fields without a first step: K %d G %d S %d B %d", moved[0], moved[1], moved[2], moved[3]);
  chg_model_free(b->model);
}

/* ============================================================================
 * Block timing at n = 8
 * ============================================================================ */

static void test_block_timing(struct bench *b)
{
  int  seq_len = 3 * 8 + 55;
  int  snap_delay = 5;
  long block_start, last_out, cycle;
  int  lane, ok;

  bench_open(b, 8, 12, 18);
  constant_input(b, 3);
  reg_write(b, CHG_GEAR_ACQ + CHG_GEAR_BLOCK, 8u | 3u << CHG_GEAR_UP_RUN_SHIFT);
  reg_write(b, CHG_IRQ_ENABLE, CHG_IRQ_BLOCK_DONE);

  /* block 0 keeps n = 14 and starts at cycle 0 */
  CHECK(b, chg_model_state(b->model, 6) == 14, "block 0 n");
  idle(b, (16384 + 128) - b->cycle);
  CHECK(b, chg_model_state(b->model, 7) == 16384 + 127, "block 0 last index");
  idle(b, 1);
  CHECK(b, chg_model_state(b->model, 7) == 0 && chg_model_state(b->model, 6) == 8,
        "block 1 start");
  block_start = b->cycle - 1;
  last_out = block_start + 255 + 8;
  reg_write(b, CHG_IRQ_STATUS, CHG_IRQ_ALL);

  /* snapshot and sequence, cycle is the one after the last step */
  ok = 1;
  for (cycle = b->cycle; cycle <= last_out + snap_delay + 1 + seq_len; cycle++) {
    struct outputs out = sample(b);
    int busy  = chg_model_state(b->model, 0);
    int snap  = chg_model_snap_valid(b->model);

    ok &= snap == (cycle == last_out + snap_delay);
    ok &= busy == (cycle > last_out + snap_delay && cycle <= last_out + snap_delay + seq_len);
    ok &= out.irq == (cycle > last_out + snap_delay + seq_len);
    if (!ok) {
      CHECK(b, 0, "cycle %ld: snap_valid %d busy %d irq %d", cycle - last_out, snap, busy, out.irq);
      break;
    }
    idle(b, 1);
  }
  CHECK(b, ok, "snapshot and sequence timing");

  ok = chg_model_snap(b->model, 11, 0) == 8 && chg_model_snap(b->model, 9, 0) == 0;
  for (lane = 0; lane < 8; lane++)
    ok &= chg_model_snap(b->model, 0, lane) == 768 && chg_model_snap(b->model, 1, lane) == 2304
       && chg_model_snap(b->model, 2, lane) == 2304 && chg_model_snap(b->model, 4, lane) == 0;
  ok &= chg_model_snap(b->model, 5, 0) == 8 * 2304 && chg_model_snap(b->model, 6, 0) == 8 * 2304;
  CHECK(b, ok, "snapshot of a constant block");

  /* second window, far lag 3 */
  ok = chg_model_snap(b->model, 13, 0) == 3;
  for (lane = 0; lane < 8; lane++)
    ok &= chg_model_snap(b->model, 12, lane) == 2304;
  CHECK(b, ok, "far sums and lag of the second window");

  /* disabled, low power and degenerate */
  CHECK(b, reg_read(b, CHG_VERDICT) == 0x815u, "verdict");
  CHECK(b, reg_read(b, CHG_COUNTER(CHG_CNT_BLOCKS)) == 2u, "blocks counted");
  chg_model_free(b->model);
}

/* ============================================================================
 * Commit landing at the swap point
 * ============================================================================ */

static void test_commit(struct bench *b)
{
  struct outputs out;
  int step;

  bench_open(b, 8, 12, 18);
  constant_input(b, 3);
  reg_write(b, CHG_BANK_ADDR(CHG_BANK_SHADOW, 0, CHG_FIELD_K), 1024u);
  reg_write(b, CHG_IRQ_ENABLE, CHG_IRQ_SWAP | CHG_IRQ_COMMIT_DONE);
  run_to_block_start(b);

  /* the commit acts at the swap-point edge of block 1, so it waits for block 2 */
  edge(b, 1, 0, 1, CHG_CTRL, CHG_CTRL_COMMIT, 0xFu);
  edge(b, 1, 1, 1, CHG_CTRL, CHG_CTRL_COMMIT, 0xFu);
  out = sample(b);
  CHECK(b, out.pready && !out.pslverr, "commit refused");
  CHECK(b, !chg_model_swap_done(b->model) && chg_model_state(b->model, 1),
        "commit landed at its own edge");
  idle(b, 1);

  run_to_block_start(b);
  CHECK(b, chg_model_bank(b->model, 0, 0, 0) == 0, "active bank changed early");
  idle(b, 1);
  CHECK(b, !chg_model_swap_done(b->model), "swap one edge early");
  idle(b, 1);
  CHECK(b, chg_model_swap_done(b->model) && chg_model_bank(b->model, 0, 0, 0) == 1024
        && chg_model_bank(b->model, 2, 0, 0) == 1024, "swap did not land at the swap point");
  CHECK(b, !sample(b).irq, "swap causes at the swap edge");
  idle(b, 1);
  CHECK(b, sample(b).irq, "swap causes one edge after the swap edge");

  /* last guard word with the old bank, first word with the new one */
  for (step = 0; step < 3; step++)
    idle(b, 1);
  out = sample(b);
  CHECK(b, out.tvalid && out.tdata[0] == 3 && out.tdata[1] == 3, "last guard word");
  idle(b, 1);
  out = sample(b);
  CHECK(b, out.tvalid && out.tdata[0] == 2 && out.tdata[1] == 3, "first word after swap");
  CHECK(b, (reg_read(b, CHG_IRQ_STATUS) & (CHG_IRQ_SWAP | CHG_IRQ_COMMIT_DONE))
        == (CHG_IRQ_SWAP | CHG_IRQ_COMMIT_DONE), "swap causes");
  chg_model_free(b->model);
}

/* ============================================================================
 * Main
 * ============================================================================ */

int main(void)
{
  struct bench bench;

  memset(&bench, 0, sizeof bench);
  test_fir(&bench);
  test_error_no_power(&bench);
  test_error_formulas(&bench);
  test_far_term(&bench);
  test_mag_row_bound(&bench);
  test_dc_freeze(&bench);
  test_coherent_spread(&bench);
  test_weakest_tones(&bench);
  test_adapt_exponent(&bench);
  test_adapt_shift_rule(&bench);
  test_hold(&bench);
  test_latency(&bench);
  test_reset_status(&bench);
  test_reset_values(&bench);
  test_gear_reset(&bench);
  test_gear_mag_reset(&bench);
  test_qual_reset(&bench);
  test_errors(&bench);
  test_input_events(&bench);
  test_first_step(&bench);
  test_block_timing(&bench);
  test_commit(&bench);
  test_guard_state(&bench);
  test_guard_reverts(&bench);

  printf("%d passed, %d failed\n", bench.passed, bench.failed);
  return bench.failed != 0;
}
