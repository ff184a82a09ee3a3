/* ============================================================================
 * test_model.c : self-test of the I/Q corrector model
 * ============================================================================ */

#include <stdio.h>
#include <string.h>

#include "chg_iqc_model.h"

#define MAX_FIELDS      (2 * CHG_IQC_MAX_TAPS + 2)
#define ENGINE_WORDS    (4 + 3 * MAX_FIELDS)
#define ENGINE_Q        4
#define ENGINE_LAST     (ENGINE_Q + MAX_FIELDS)
#define ENGINE_RUN      (ENGINE_LAST + MAX_FIELDS)
#define OUT_WORDS       13

enum {
    OUT_REASONS,
    OUT_QUALIFIED,
    OUT_BAD,
    OUT_TAPS,
    OUT_OFFSETS,
    OUT_REVERT,
    OUT_GOOD,
    OUT_GEAR,
    OUT_NEW_GEAR,
    OUT_SWAP,
    OUT_KEEP_GOOD,
    OUT_WRITE,
    OUT_JUDGED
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

#define CTRL_ENABLE       0x001u
#define CTRL_MAGNITUDE    0x002u
#define CTRL_COMMIT       0x100u
#define CTRL_RESTART      0x200u
#define CTRL_CLEAR        0x400u

#define STATUS_OWNS       0x01u
#define STATUS_PENDING    0x02u
#define STATUS_COMMIT     0x04u
#define STATUS_ARMED      0x10u
#define STATUS_ENABLED    0x20u
#define STATUS_BUSY       0x40u

#define COUNT_BLOCKS      0
#define COUNT_OFFSETS     2
#define COUNT_ABORTED     7
#define COUNT_REVERTS     9
#define COUNT_SWAPS       10
#define COUNT_OVERRANGE   11

#define CAUSE_BLOCK_DONE  0x01u
#define CAUSE_SWAP        0x02u
#define CAUSE_OVERRANGE   0x20u
#define CAUSE_SATURATION  0x40u

#define LOG_CYCLES        4096

static const chg_iqc_cfg_t builds[5] = {
    {4, 12, 8, 18},
    {1, 16, 4, 20},
    {2, 14, 12, 20},
    {8, 10, 4, 16},
    {1, 8, 2, 12}
};

static const chg_iqc_cfg_t CFG_DEFAULT  = {4, 12, 8, 18};
static const chg_iqc_cfg_t CFG_SMALLEST = {1, 8, 2, 12};

static int passed;
static int failed;

#define CHECK(cond, ...)                                 \
    do {                                                 \
        if (cond) {                                      \
            passed++;                                    \
        } else {                                         \
            failed++;                                    \
            printf("FAIL %s:%d: ", __FILE__, __LINE__);  \
            printf(__VA_ARGS__);                         \
            printf("\n");                                \
        }                                                \
    } while (0)

/* ============================================================================
 * Bench
 * ============================================================================ */

struct bench {
    chg_iqc_model_t    *model;
    chg_iqc_cfg_t       cfg;
    long                cycle;
    chg_iqc_beat_out_t  out;
    int                 irq;
    chg_iqc_beat_out_t  log[LOG_CYCLES];
};

static void bench_open(struct bench *b, chg_iqc_cfg_t cfg)
{
    memset(b, 0, sizeof *b);
    b->cfg   = cfg;
    b->model = chg_iqc_model_new(cfg);
    chg_iqc_model_reset(b->model);
}

static void bench_close(struct bench *b)
{
    chg_iqc_model_free(b->model);
    b->model = NULL;
}

static int tick(struct bench *b, const chg_iqc_beat_in_t *beat, const chg_iqc_apb_t *apb)
{
    int error = chg_iqc_model_cycle(b->model, beat, apb, &b->out, &b->irq);

    if (b->cycle < LOG_CYCLES)
        b->log[b->cycle] = b->out;
    b->cycle++;
    return error;
}

static void idle(struct bench *b, int cycles)
{
    while (cycles-- > 0)
        tick(b, NULL, NULL);
}

/* register value in the cycle about to run */
static uint32_t peek(struct bench *b, uint32_t addr)
{
    uint32_t data = 0xDEADBEEFu;
    int      error = chg_iqc_model_read(b->model, addr, &data);

    CHECK(!error, "read of 0x%03X refused", addr);
    return data;
}

static chg_iqc_apb_t access_of(int write, uint32_t addr, uint32_t data, uint32_t strobe)
{
    chg_iqc_apb_t apb;

    apb.active = 1;
    apb.write  = write;
    apb.addr   = addr;
    apb.wdata  = data;
    apb.strb   = strobe;
    return apb;
}

/* one transfer: setup, access with the wait state, completion */
static int apb_write(struct bench *b, uint32_t addr, uint32_t data, uint32_t strobe)
{
    chg_iqc_apb_t apb = access_of(1, addr, data, strobe);

    idle(b, 2);
    return tick(b, NULL, &apb);
}

static int apb_read(struct bench *b, uint32_t addr, uint32_t *data)
{
    chg_iqc_apb_t apb = access_of(0, addr, 0u, 0u);
    int           refused;

    idle(b, 1);
    refused = chg_iqc_model_read(b->model, addr, data);
    idle(b, 1);
    CHECK(tick(b, NULL, &apb) == refused, "pslverr of the read of 0x%03X", addr);
    return refused;
}

static void reg_write(struct bench *b, uint32_t addr, uint32_t data)
{
    CHECK(apb_write(b, addr, data, 0xFu) == 0, "write of 0x%03X refused", addr);
}

static chg_iqc_beat_in_t one_sample(int i, int q, unsigned ovr)
{
    chg_iqc_beat_in_t beat;

    memset(&beat, 0, sizeof beat);
    beat.valid = 1;
    beat.i[0]  = i;
    beat.q[0]  = q;
    beat.ovr   = ovr;
    return beat;
}

static unsigned lcg_state = 12345u;

static int random_below(int range)
{
    lcg_state = lcg_state * 1664525u + 1013904223u;
    return (int)((lcg_state >> 8) % (unsigned)range);
}

static int32_t sign_extend(uint32_t value, int bits)
{
    uint32_t top = 1u << (bits - 1);

    value &= (top << 1) - 1u;
    return (int32_t)(value ^ top) - (int32_t)top;
}

/* ============================================================================
 * Registers after reset
 * ============================================================================ */

static void test_reset_values(void)
{
    /* expected GEAR_ACQ and GEAR_TRK words by coefficient width */
    static const uint32_t gears_c18[14] = {
        0x08030Cu, 0x080A00u, 0x0A0C02u, 0x000300u, 0x000300u, 0x4000u, 0x10000u,
        0x080310u, 0x020300u, 0x040502u, 0x030402u, 0x030402u, 0x1000u, 0x2000u
    };
    static const uint32_t gears_c12[14] = {
        0x08030Cu, 0x020400u, 0x040600u, 0x000300u, 0x000300u, 0x4000u, 0x10000u,
        0x080310u, 0x000000u, 0x000000u, 0x030402u, 0x030402u, 0x1000u, 0x2000u
    };
    static const uint32_t gears_c20[14] = {
        0x08030Cu, 0x0A0C02u, 0x0C0E04u, 0x000300u, 0x000300u, 0x4000u, 0x10000u,
        0x080310u, 0x040502u, 0x060704u, 0x030402u, 0x030402u, 0x1000u, 0x2000u
    };
    static const uint32_t gears_c16[14] = {
        0x08030Cu, 0x060800u, 0x080A00u, 0x000300u, 0x000300u, 0x4000u, 0x10000u,
        0x080310u, 0x000100u, 0x020300u, 0x030402u, 0x030402u, 0x1000u, 0x2000u
    };
    static const uint32_t timing[5] = {0x64800207u, 0x64800307u, 0x64800607u, 0x64800107u, 0x64800107u};
    static const uint32_t config[5] = {0x12080C04u, 0x14041001u, 0x140C0E02u, 0x10040A08u, 0x0C020801u};
    static const uint32_t qual[5]   = {0x00304207u, 0x0030420Fu, 0x0030420Bu, 0x00304203u, 0x0030427Fu};
    struct bench b;
    int          build;
    int          word;

    for (build = 0; build < 5; build++) {
        chg_iqc_cfg_t   cfg = builds[build];
        const uint32_t *gears = cfg.coef_w == 18 ? gears_c18 : cfg.coef_w == 12 ? gears_c12 :
                                cfg.coef_w == 20 ? gears_c20 : gears_c16;
        uint32_t        top = (1u << (cfg.coef_w - 1)) - 1u;
        int             model_words[14];

        bench_open(&b, cfg);
        CHECK(peek(&b, ADDR_ID) == 0x43485101u, "ID");
        CHECK(peek(&b, ADDR_CONFIG) == config[build], "CONFIG of build %d is 0x%08X", build,
              peek(&b, ADDR_CONFIG));
        CHECK(peek(&b, ADDR_TIMING) == timing[build], "TIMING of build %d", build);
        CHECK(peek(&b, ADDR_CTRL) == CTRL_MAGNITUDE, "CTRL resets to magnitude mode");
        CHECK(peek(&b, ADDR_STATUS) == 0u, "STATUS");
        CHECK(peek(&b, ADDR_QUAL) == qual[build], "QUAL of build %d is 0x%08X", build,
              peek(&b, ADDR_QUAL));
        CHECK(peek(&b, ADDR_CLIP_LIMIT) == 16u, "CLIP_LIMIT");
        chg_iqc_ref_gear_reset(cfg.width, cfg.coef_w, model_words);
        for (word = 0; word < 7; word++) {
            CHECK(peek(&b, ADDR_GEAR_ACQ + 4u * (uint32_t)word) == gears[word],
                  "GEAR_ACQ word %d of build %d is 0x%06X", word, build,
                  peek(&b, ADDR_GEAR_ACQ + 4u * (uint32_t)word));
            CHECK(peek(&b, ADDR_GEAR_TRK + 4u * (uint32_t)word) == gears[7 + word],
                  "GEAR_TRK word %d of build %d is 0x%06X", word, build,
                  peek(&b, ADDR_GEAR_TRK + 4u * (uint32_t)word));
            CHECK((uint32_t)model_words[word] == gears[word] &&
                  (uint32_t)model_words[7 + word] == gears[7 + word], "gear reset words");
        }
        for (word = 0; word < 4; word++) {
            uint32_t expect = word % 2 == 0 ? ~top : top;

            CHECK(peek(&b, ADDR_CLAMP + 4u * (uint32_t)word) == expect, "CLAMP word %d", word);
            CHECK(peek(&b, ADDR_CLAMP_FORCE + 4u * (uint32_t)word) == expect, "CLAMP_FORCE word %d", word);
        }
        for (word = 0; word < 2 * cfg.taps + 2; word++)
            CHECK(peek(&b, ADDR_BANK_ACTIVE + 4u * (uint32_t)word) == 0u &&
                  peek(&b, ADDR_BANK_SHADOW + 4u * (uint32_t)word) == 0u &&
                  peek(&b, ADDR_BANK_GOOD + 4u * (uint32_t)word) == 0u, "banks reset to zero");
        bench_close(&b);
    }
}

/* ============================================================================
 * APB errors and write limits
 * ============================================================================ */

static void test_apb(void)
{
    struct bench b;
    uint32_t     data;
    uint32_t     unmapped[] = {0x002u, 0x030u, 0x05Cu, 0x07Cu, 0x0B0u, 0x0E0u, 0x11Cu,
                               0x200u + 0x20u * 8u, 0x800u + 4u * 18u, 0x880u + 4u * 18u,
                               0x990u, 0xFFCu};
    uint32_t     read_only[] = {ADDR_ID, ADDR_STATUS, ADDR_VERDICT, ADDR_COUNTERS,
                                ADDR_CLAMP_FORCE, ADDR_STAT_BLOCK, ADDR_BANK_ACTIVE,
                                ADDR_BANK_GOOD, ADDR_ECONST};
    unsigned     k;

    bench_open(&b, CFG_DEFAULT);

    for (k = 0; k < sizeof unmapped / sizeof unmapped[0]; k++) {
        CHECK(chg_iqc_model_read(b.model, unmapped[k], &data) == 1, "read of 0x%03X not refused",
              unmapped[k]);
        CHECK(apb_write(&b, unmapped[k], 1u, 0xFu) == 1, "write of 0x%03X not refused", unmapped[k]);
        CHECK(apb_read(&b, unmapped[k], &data) == 1, "read transfer of 0x%03X", unmapped[k]);
    }
    CHECK(chg_iqc_model_read(b.model, 0x200u + 0x20u * 7u + 0x1Cu, &data) == 0, "last lag word");
    CHECK(chg_iqc_model_read(b.model, 0x800u + 4u * 17u, &data) == 0, "last bank field");

    for (k = 0; k < sizeof read_only / sizeof read_only[0]; k++)
        CHECK(apb_write(&b, read_only[k], 0u, 0xFu) == 1, "write of read-only 0x%03X", read_only[k]);

    /* partial strobes have no effect */
    CHECK(apb_write(&b, ADDR_CTRL, CTRL_ENABLE | CTRL_MAGNITUDE, 0x7u) == 1, "partial strobe");
    CHECK(peek(&b, ADDR_CTRL) == CTRL_MAGNITUDE, "partial strobe changed CTRL");
    CHECK(apb_write(&b, ADDR_BANK_SHADOW, 5u, 0xEu) == 1, "partial strobe on the shadow");
    CHECK(peek(&b, ADDR_BANK_SHADOW) == 0u, "partial strobe changed the shadow");

    /* write limits of the gear words and signed fields */
    reg_write(&b, ADDR_GEAR_ACQ, 0x1Fu | (7u << 8) | (31u << 16));
    CHECK(peek(&b, ADDR_GEAR_ACQ) == (24u | (7u << 8) | (31u << 16)), "BLOCK_LOG2 upper limit");
    reg_write(&b, ADDR_GEAR_TRK, 3u);
    CHECK(peek(&b, ADDR_GEAR_TRK) == 8u, "BLOCK_LOG2 lower limit");
    reg_write(&b, ADDR_GEAR_ACQ + 8u, 0xFFFFFFFFu);
    CHECK(peek(&b, ADDR_GEAR_ACQ + 8u) == (16u | (16u << 8) | (16u << 16)), "Q fields limited to C - 2");
    reg_write(&b, ADDR_QUAL, 0xFFFFFFFFu);
    CHECK(peek(&b, ADDR_QUAL) == 0xFFFFFF7Fu, "QUAL is 0x%08X", peek(&b, ADDR_QUAL));
    reg_write(&b, ADDR_CLIP_LIMIT, 0xFFFFFFFFu);
    CHECK(peek(&b, ADDR_CLIP_LIMIT) == 0x0FFFFFFFu, "CLIP_LIMIT width");
    reg_write(&b, ADDR_BANK_SHADOW + 8u, 0x0007FFFFu);
    CHECK(peek(&b, ADDR_BANK_SHADOW + 8u) == 0xFFFFFFFFu, "shadow field takes the low C bits");
    reg_write(&b, ADDR_CLAMP + 4u, 0x00020005u);
    CHECK(peek(&b, ADDR_CLAMP + 4u) == 0xFFFE0005u, "clamp reads sign-extended");
    CHECK(peek(&b, ADDR_CLAMP_FORCE + 4u) == 0x1FFFFu, "staged clamp in force before a commit");
    reg_write(&b, ADDR_CTRL, 0xFFFFF8FFu & ~(CTRL_COMMIT | CTRL_RESTART | CTRL_CLEAR));
    CHECK(peek(&b, ADDR_CTRL) == 3u, "CTRL keeps only its fields");
    reg_write(&b, ADDR_IRQ_ENABLE, 0xFFFFFFFFu);
    CHECK(peek(&b, ADDR_IRQ_ENABLE) == 0x7Fu, "IRQ_ENABLE width");

    /* a commit over an inverted staged clamp is refused */
    reg_write(&b, ADDR_CLAMP, 10u);
    reg_write(&b, ADDR_CLAMP + 4u, 9u);
    CHECK(apb_write(&b, ADDR_CTRL, CTRL_COMMIT | CTRL_ENABLE | CTRL_MAGNITUDE, 0xFu) == 1,
          "commit over an inverted clamp");
    CHECK(peek(&b, ADDR_CTRL) == 3u && peek(&b, ADDR_STATUS) == 0u, "refused commit had an effect");
    reg_write(&b, ADDR_CLAMP, (uint32_t)-131072);

    /* commit saturates the shadow to the staged clamps */
    reg_write(&b, ADDR_CTRL, CTRL_MAGNITUDE);
    reg_write(&b, ADDR_CLAMP + 8u, (uint32_t)-100);
    reg_write(&b, ADDR_CLAMP + 12u, 100u);
    reg_write(&b, ADDR_CLAMP + 4u, 5u);
    reg_write(&b, ADDR_BANK_SHADOW + 8u, (uint32_t)-5000);
    reg_write(&b, ADDR_BANK_SHADOW + 12u, 5000u);
    reg_write(&b, ADDR_BANK_SHADOW, 70000u);
    reg_write(&b, ADDR_CTRL, CTRL_MAGNITUDE | CTRL_COMMIT);
    CHECK(peek(&b, ADDR_BANK_SHADOW + 8u) == (uint32_t)-100, "tap field saturated to the tap min");
    CHECK(peek(&b, ADDR_BANK_SHADOW + 12u) == 100u, "tap field saturated to the tap max");
    CHECK(peek(&b, ADDR_BANK_SHADOW) == 5u, "offset field saturated to the offset max");
    CHECK(peek(&b, ADDR_BANK_GOOD + 12u) == 100u, "commit copies the shadow to last good");
    CHECK(peek(&b, ADDR_CLAMP_FORCE + 12u) == 100u, "commit puts the clamps in force");
    CHECK(peek(&b, ADDR_STATUS) == (STATUS_PENDING | STATUS_COMMIT), "STATUS after a commit is 0x%X",
          peek(&b, ADDR_STATUS));
    CHECK(apb_write(&b, ADDR_BANK_SHADOW, 1u, 0xFu) == 1, "shadow write while a swap is pending");
    CHECK(apb_write(&b, ADDR_CLAMP, 1u, 0xFu) == 1, "clamp write while a swap is pending");
    CHECK(apb_write(&b, ADDR_CTRL, CTRL_COMMIT | CTRL_ENABLE, 0xFu) == 1, "commit while pending");
    CHECK(peek(&b, ADDR_CTRL) == CTRL_MAGNITUDE, "refused commit changed CTRL");
    CHECK(apb_write(&b, ADDR_CTRL, CTRL_ENABLE, 0xFu) == 0, "CTRL without commit while pending");
    CHECK(peek(&b, ADDR_CTRL) == CTRL_ENABLE, "CTRL write while pending");
    bench_close(&b);
}

/* ============================================================================
 * Datapath
 * ============================================================================ */

/* loads a bank through the shadow and a commit, then swaps it in with the
 * first beat of block 0, which is returned unfiltered */
static void load_bank(struct bench *b, const int *fields, int count)
{
    int f;

    for (f = 0; f < count; f++)
        reg_write(b, ADDR_BANK_SHADOW + 4u * (uint32_t)f, (uint32_t)fields[f]);
    reg_write(b, ADDR_CTRL, CTRL_MAGNITUDE | CTRL_COMMIT);
    idle(b, 1);
}

static void test_rounding(void)
{
    /* w[0] = 1/8 on C = 12 */
    static const int bank[6] = {0, 0, 1024, 0, 0, 0};
    static const int in_i[]  = {4, 5, 12, -4, -12, 3, 3, 127, -128, 0};
    static const int in_q[]  = {0, 0, 0, 0, 0, 4, 5, 0, 0, -128};
    static const int out_i[] = {4, 6, 14, -4, -14, 3, 3, 127, -128, 0};
    static const int out_q[] = {0, 0, 0, 0, 0, 4, 4, 0, 0, -112};
    static const int out_u[] = {0, 0, 0, 0, 0, 0, 0, 1, 1, 0};
    struct bench b;
    long         start;
    int          k;

    bench_open(&b, CFG_SMALLEST);
    load_bank(&b, bank, 6);
    start = b.cycle;
    for (k = 0; k < 10; k++) {
        chg_iqc_beat_in_t beat = one_sample(in_i[k], in_q[k], 0u);

        tick(&b, &beat, NULL);
    }
    idle(&b, 8);
    for (k = 0; k < 10; k++) {
        const chg_iqc_beat_out_t *o = &b.log[start + k + 7];

        CHECK(o->valid && o->i[0] == out_i[k] && o->q[0] == out_q[k] && o->user == (unsigned)out_u[k],
              "sample %d: (%d, %d) user %u, expected (%d, %d) user %d", k, o->i[0], o->q[0], o->user,
              out_i[k], out_q[k], out_u[k]);
    }
    CHECK(!b.log[start + 6].valid, "latency shorter than 7");
    CHECK(!b.log[start + 17].valid && b.log[start + 17].i[0] == 0, "idle output beat carries data");
    bench_close(&b);
}

static void test_history(void)
{
    /* w[1] = -1/4 on C = 12: zI = yI - yI[n-1]/4, zQ = yQ + yQ[n-1]/4 */
    static const int bank[6] = {0, 0, 0, 0, -2048, 0};
    chg_iqc_beat_in_t first  = one_sample(8, 8, 0u);
    chg_iqc_beat_in_t second = one_sample(0, 0, 0u);
    chg_iqc_beat_in_t third  = one_sample(-100, 40, 0u);
    chg_iqc_beat_in_t wide   = one_sample(0x1F00 | 0x80, 0xFF01, 0u);
    struct bench      b;
    long              start;

    bench_open(&b, CFG_SMALLEST);
    load_bank(&b, bank, 6);
    start = b.cycle;
    tick(&b, &first, NULL);
    idle(&b, 3);
    tick(&b, &second, NULL);
    tick(&b, &third, NULL);
    tick(&b, &wide, NULL);
    idle(&b, 10);
    CHECK(b.log[start + 7].i[0] == 8 && b.log[start + 7].q[0] == 8, "history is zero after reset");
    CHECK(b.log[start + 11].i[0] == -2 && b.log[start + 11].q[0] == 2,
          "history across idle beats: (%d, %d)", b.log[start + 11].i[0], b.log[start + 11].q[0]);
    CHECK(b.log[start + 12].i[0] == -100 && b.log[start + 12].q[0] == 40, "third sample");
    /* slots read their low W bits: -128 and 1 */
    CHECK(b.log[start + 13].i[0] == -103 && b.log[start + 13].q[0] == 11,
          "unpacking: (%d, %d)", b.log[start + 13].i[0], b.log[start + 13].q[0]);
    CHECK(b.log[start + 8].valid == 0 && b.log[start + 9].valid == 0, "idle beats pass as idle");
    bench_close(&b);
}

static void test_econst(void)
{
    /* dI = 1000/1024, dQ = -333/1024, two taps, default build */
    int               bank[18] = {1000, -333, 5000, -7000, -123, 4567};
    long long         e[2];
    chg_iqc_beat_in_t beat;
    struct bench      b;
    long              start;

    chg_iqc_ref_econst(12, 18, 8, bank, e);
    CHECK(e[0] == 517553 && e[1] == -171286, "e = (%lld, %lld)", e[0], e[1]);
    bank[0] = -1000;
    bank[1] = 333;
    chg_iqc_ref_econst(12, 18, 8, bank, e);
    CHECK(e[0] == -517554 && e[1] == 171285, "e with a negative pI = (%lld, %lld)", e[0], e[1]);
    bank[0] = 1000;
    bank[1] = -333;

    bench_open(&b, CFG_DEFAULT);
    load_bank(&b, bank, 18);
    memset(&beat, 0, sizeof beat);
    beat.valid = 1;
    beat.i[0] = 100;
    beat.q[0] = 50;
    beat.i[1] = -20;
    beat.q[1] = 7;
    start = b.cycle;
    tick(&b, &beat, NULL);
    idle(&b, 2);
    CHECK(peek(&b, ADDR_ECONST) == 517553u && peek(&b, ADDR_ECONST + 4u) == 0u, "ECONST eI");
    CHECK(peek(&b, ADDR_ECONST + 8u) == 0xFFFD62EAu && peek(&b, ADDR_ECONST + 12u) == 0xFFFFFFFFu,
          "ECONST eQ");
    idle(&b, 6);
    CHECK(b.log[start + 7].i[0] == 99 && b.log[start + 7].q[0] == 49, "sample 0: (%d, %d)",
          b.log[start + 7].i[0], b.log[start + 7].q[0]);
    CHECK(b.log[start + 7].i[1] == -21 && b.log[start + 7].q[1] == 8, "sample 1: (%d, %d)",
          b.log[start + 7].i[1], b.log[start + 7].q[1]);
    bench_close(&b);
}

/* ============================================================================
 * Swap timing and the enabled rule
 * ============================================================================ */

static void test_swap_timing(void)
{
    static const int  bank[6] = {0, 0, 1024, 0, 0, 0};
    chg_iqc_apb_t     commit  = access_of(1, ADDR_CTRL, CTRL_MAGNITUDE | CTRL_COMMIT, 0xFu);
    chg_iqc_apb_t     restart = access_of(1, ADDR_CTRL, CTRL_MAGNITUDE | CTRL_RESTART, 0xFu);
    chg_iqc_beat_in_t five    = one_sample(5, 0, 0u);
    chg_iqc_beat_in_t high    = one_sample(127, 0, 0u);
    struct bench      b;
    long              t_b;
    int               f;

    bench_open(&b, CFG_SMALLEST);
    for (f = 0; f < 6; f++)
        reg_write(&b, ADDR_BANK_SHADOW + 4u * (uint32_t)f, (uint32_t)bank[f]);
    idle(&b, 2);

    /* the shadow is written at the edge before block 0 starts: no swap */
    CHECK(tick(&b, NULL, &commit) == 0, "commit refused");
    t_b = b.cycle;
    tick(&b, &five, NULL);
    idle(&b, 2);
    CHECK(peek(&b, ADDR_STATUS) & STATUS_PENDING, "swap taken one cycle after the commit");
    CHECK(peek(&b, ADDR_BANK_ACTIVE + 8u) == 0u, "active bank loaded after a settling shadow");
    idle(&b, 6);
    CHECK(b.log[t_b + 7].i[0] == 5, "block 0 filtered with the new bank");

    /* restart with a valid beat: that beat stays in block 0, the next starts block 1 */
    tick(&b, &five, &restart);
    t_b = b.cycle;
    tick(&b, &five, NULL);
    CHECK(peek(&b, ADDR_STATUS) & STATUS_PENDING, "pending before the load edge");
    CHECK(peek(&b, ADDR_BANK_ACTIVE + 8u) == 0u, "loaded before t_b + 2");
    CHECK((peek(&b, ADDR_IRQ_STATUS) & CAUSE_SWAP) == 0u, "SWAP cause before t_b + 2");
    tick(&b, &high, NULL);
    CHECK(b.cycle == t_b + 2, "bench cycle");
    CHECK((peek(&b, ADDR_STATUS) & STATUS_PENDING) == 0u, "pending after the load");
    CHECK(peek(&b, ADDR_BANK_ACTIVE + 8u) == 1024u, "active bank at t_b + 2");
    CHECK(peek(&b, ADDR_IRQ_STATUS) & CAUSE_SWAP, "SWAP cause at t_b + 2");
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_SWAPS) == 1u, "SWAPS counter");
    idle(&b, 9);
    CHECK(b.log[t_b + 6].i[0] == 5, "the beat before the block start is not filtered with the old bank");
    CHECK(b.log[t_b + 7].i[0] == 6, "the block's first beat is not filtered with the new bank: %d",
          b.log[t_b + 7].i[0]);
    CHECK(b.log[t_b + 8].i[0] == 127 && b.log[t_b + 8].user == 1u, "saturated sample");
    CHECK((b.log[t_b + 8].user & 1u) && !b.irq, "irq without an enable");

    /* saturation cause the cycle after the output */
    bench_close(&b);
    bench_open(&b, CFG_SMALLEST);
    load_bank(&b, bank, 6);
    t_b = b.cycle;
    tick(&b, &high, NULL);
    idle(&b, 6);
    CHECK(b.cycle == t_b + 7, "bench position");
    CHECK((peek(&b, ADDR_IRQ_STATUS) & CAUSE_SATURATION) == 0u, "SATURATION cause at t + 7");
    idle(&b, 1);
    CHECK(b.log[t_b + 7].user == 1u, "saturation flag on the output");
    CHECK(peek(&b, ADDR_IRQ_STATUS) & CAUSE_SATURATION, "SATURATION cause at t + 8");
    bench_close(&b);
}

static void test_consecutive_starts(void)
{
    static const int  bank[6] = {0, 0, 1024, 0, 0, 0};
    chg_iqc_apb_t     restart = access_of(1, ADDR_CTRL, CTRL_MAGNITUDE | CTRL_RESTART, 0xFu);
    chg_iqc_beat_in_t beat    = one_sample(5, 0, 0u);
    struct bench      b;

    bench_open(&b, CFG_SMALLEST);
    tick(&b, &beat, NULL);
    load_bank(&b, bank, 6);
    CHECK(peek(&b, ADDR_STATUS) & STATUS_PENDING, "commit pending");
    tick(&b, NULL, &restart);
    idle(&b, 2);
    tick(&b, &beat, &restart);
    tick(&b, &beat, NULL);
    idle(&b, 3);
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_SWAPS) == 1u, "one pending swap taken %u times",
          peek(&b, ADDR_COUNTERS + 4u * COUNT_SWAPS));
    CHECK((peek(&b, ADDR_STATUS) & STATUS_PENDING) == 0u, "swap still pending");
    bench_close(&b);
}

static void test_enable_rule(void)
{
    chg_iqc_apb_t     commit  = access_of(1, ADDR_CTRL, CTRL_ENABLE | CTRL_MAGNITUDE | CTRL_COMMIT, 0xFu);
    chg_iqc_apb_t     restart = access_of(1, ADDR_CTRL, CTRL_ENABLE | CTRL_MAGNITUDE | CTRL_RESTART, 0xFu);
    chg_iqc_beat_in_t beat    = one_sample(1, 1, 0u);
    struct bench      b;

    /* a commit in the cycle of the first beat */
    bench_open(&b, CFG_SMALLEST);
    reg_write(&b, ADDR_CTRL, CTRL_ENABLE | CTRL_MAGNITUDE);
    CHECK(tick(&b, &beat, &commit) == 0, "commit refused");
    CHECK((peek(&b, ADDR_STATUS) & (STATUS_ENABLED | STATUS_OWNS)) == 0u,
          "block enabled although a commit completed at its start");
    CHECK((peek(&b, ADDR_STATUS) & (STATUS_PENDING | STATUS_COMMIT)) == (STATUS_PENDING | STATUS_COMMIT),
          "commit pending");
    idle(&b, 3);
    CHECK(peek(&b, ADDR_STATUS) & STATUS_PENDING, "swap taken without a block start");

    /* the next block start takes the swap and is enabled */
    tick(&b, NULL, &restart);
    tick(&b, &beat, NULL);
    CHECK((peek(&b, ADDR_STATUS) & (STATUS_ENABLED | STATUS_OWNS)) == (STATUS_ENABLED | STATUS_OWNS),
          "block after the swap not enabled: STATUS 0x%X", peek(&b, ADDR_STATUS));
    CHECK(apb_write(&b, ADDR_BANK_SHADOW, 1u, 0xFu) == 1, "shadow write while the engine owns");
    CHECK(apb_write(&b, ADDR_CLAMP, 1u, 0xFu) == 1, "clamp write while the engine owns");
    CHECK(apb_write(&b, ADDR_CTRL, CTRL_COMMIT, 0xFu) == 1, "commit while the engine owns");
    CHECK(peek(&b, ADDR_CTRL) == (CTRL_ENABLE | CTRL_MAGNITUDE), "refused commit changed CTRL");
    bench_close(&b);

    /* a commit pending at a block start whose swap is not decided */
    bench_open(&b, CFG_SMALLEST);
    reg_write(&b, ADDR_CTRL, CTRL_ENABLE | CTRL_MAGNITUDE);
    tick(&b, NULL, &commit);
    tick(&b, &beat, NULL);
    CHECK((peek(&b, ADDR_STATUS) & STATUS_ENABLED) == 0u, "block enabled with a waiting commit");
    bench_close(&b);

    /* a settled commit before the first beat: the block is enabled */
    bench_open(&b, CFG_SMALLEST);
    reg_write(&b, ADDR_CTRL, CTRL_ENABLE | CTRL_MAGNITUDE);
    tick(&b, NULL, &commit);
    idle(&b, 1);
    tick(&b, &beat, NULL);
    CHECK(peek(&b, ADDR_STATUS) & STATUS_ENABLED, "block not enabled after a settled commit");
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_SWAPS) == 0u, "swap counted at t_b + 1");
    idle(&b, 1);
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_SWAPS) == 1u, "swap not counted at t_b + 2");
    bench_close(&b);
}

/* ============================================================================
 * Overrange, W1C, counters and interrupt
 * ============================================================================ */

static void test_events(void)
{
    chg_iqc_apb_t     w1c   = access_of(1, ADDR_IRQ_STATUS, CAUSE_OVERRANGE, 0xFu);
    chg_iqc_apb_t     w1c_o = access_of(1, ADDR_OVR_STICKY, 0x3u, 0xFu);
    chg_iqc_apb_t     clear = access_of(1, ADDR_CTRL, CTRL_MAGNITUDE | CTRL_CLEAR, 0xFu);
    chg_iqc_beat_in_t beat;
    struct bench      b;

    bench_open(&b, CFG_DEFAULT);
    reg_write(&b, ADDR_IRQ_ENABLE, CAUSE_OVERRANGE);
    memset(&beat, 0, sizeof beat);
    beat.valid = 1;
    beat.ovr   = 0x5u;
    tick(&b, &beat, NULL);
    CHECK(peek(&b, ADDR_OVR_STICKY) == 0u, "OVR_STICKY at t + 1");
    tick(&b, NULL, NULL);
    CHECK(peek(&b, ADDR_OVR_STICKY) == 0x5u, "OVR_STICKY at t + 2 is 0x%X", peek(&b, ADDR_OVR_STICKY));
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_OVERRANGE) == 2u, "OVERRANGE counts samples");
    CHECK(peek(&b, ADDR_IRQ_STATUS) == CAUSE_OVERRANGE, "OVERRANGE cause");
    tick(&b, NULL, NULL);
    CHECK(b.irq == 1, "irq of an enabled cause");

    /* an idle beat's user bits are ignored */
    beat.valid = 0;
    tick(&b, &beat, NULL);
    idle(&b, 2);
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_OVERRANGE) == 2u, "idle beat counted");

    /* W1C meets a new cause: the bit stays set */
    beat.valid = 1;
    beat.ovr   = 0x2u;
    tick(&b, &beat, NULL);
    tick(&b, NULL, &w1c);
    CHECK(peek(&b, ADDR_IRQ_STATUS) == CAUSE_OVERRANGE, "W1C beat a new cause");
    CHECK(tick(&b, NULL, &w1c) == 0, "W1C refused");
    CHECK(peek(&b, ADDR_IRQ_STATUS) == 0u, "W1C did not clear");
    tick(&b, NULL, NULL);
    CHECK(b.irq == 0, "irq after W1C");

    /* OVR_STICKY W1C with a new overrange of one position */
    beat.ovr = 0x1u;
    tick(&b, &beat, NULL);
    tick(&b, NULL, &w1c_o);
    CHECK(peek(&b, ADDR_OVR_STICKY) == 0x5u, "OVR_STICKY after W1C with a new overrange: 0x%X",
          peek(&b, ADDR_OVR_STICKY));

    /* CLEAR_COUNTERS meets a counted event */
    tick(&b, &beat, NULL);
    tick(&b, NULL, &clear);
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_OVERRANGE) == 0u, "counter after a clear that met an event");
    CHECK(peek(&b, ADDR_CTRL) == CTRL_MAGNITUDE, "CLEAR_COUNTERS reads back");
    bench_close(&b);
}

/* ============================================================================
 * Block sequence on known statistics
 * ============================================================================ */

struct block_case {
    int       gear_words[14];
    int       qual;
    int       clip_limit;
    long long sums[2 + 4 * CHG_IQC_MAX_TAPS];
    int       engine[ENGINE_WORDS];
    int       active[MAX_FIELDS];
    int       good[MAX_FIELDS];
    int       clamp[4];
    long long errors[MAX_FIELDS];
    int       shifts[MAX_FIELDS];
    int       values[MAX_FIELDS];
    int       outcome[OUT_WORDS];
    long long metric;
};

static void case_open(struct block_case *c, chg_iqc_cfg_t cfg, int block_log2)
{
    memset(c, 0, sizeof *c);
    chg_iqc_ref_gear_reset(cfg.width, cfg.coef_w, c->gear_words);
    c->gear_words[0] = (c->gear_words[0] & ~0x1F) | block_log2;
    c->qual          = (int)(((unsigned)(2 * cfg.width - 17) & 0x7Fu) | (2u << 8) | (4u << 12) | (48u << 16));
    c->clip_limit    = 16;
    c->clamp[0]      = -(1 << (cfg.coef_w - 1));
    c->clamp[1]      = (1 << (cfg.coef_w - 1)) - 1;
    c->clamp[2]      = c->clamp[0];
    c->clamp[3]      = c->clamp[1];
}

static void case_run(struct block_case *c, chg_iqc_cfg_t cfg, int enabled, int magnitude, int clip_count)
{
    c->metric = chg_iqc_ref_block(cfg.samples, cfg.width, cfg.taps, cfg.coef_w, enabled, magnitude, 0,
                                  c->gear_words, c->qual, c->clip_limit, c->sums, clip_count, 0,
                                  c->engine, c->active, c->good, c->clamp,
                                  c->errors, c->shifts, c->values, c->outcome);
}

static void check_values(const struct block_case *c, const int *expect, int count, const char *what)
{
    int f;

    for (f = 0; f < count; f++)
        CHECK(c->values[f] == expect[f], "%s: field %d is %d, expected %d", what, f, c->values[f], expect[f]);
}

/* S1W8T2C12, n = 8: means 2 and -1, P = 18000, c(0) = 2000 + 600j,
 * c(1) = 1000 + 300j, r(1) = 7000 + 700j */
static void known_sums(struct block_case *c, int sign_i)
{
    long long mean_iq = sign_i > 0 ? -512 : 512;

    c->sums[0] = 512 * sign_i;
    c->sums[1] = -256;
    c->sums[2] = 1024 + 10000;
    c->sums[3] = 1024 + 4000;
    c->sums[4] = 256 + 8000;
    c->sums[5] = 256 + 3000;
    c->sums[6] = mean_iq + 300;
    c->sums[7] = mean_iq - 200;
    c->sums[8] = mean_iq + 300;
    c->sums[9] = mean_iq + 500;
}

static void test_known_block(void)
{
    static const long long errors[6]  = {512, -256, -2000, -600, -1000, -300};
    static const int       block1[6]  = {610, -305, -240, -95, -125, -32};
    static const int       block2[6]  = {101, -51, 9, -21, -1, 4};
    static const int       block3[6]  = {102, -52, 8, -22, -2, 3};
    static const int       block4[6]  = {99, -52, 8, -22, -2, 3};
    static const int       block6[6]  = {610, -305, -240, -95, -125, -32};
    static const int       active[6]  = {100, -50, 10, -20, 0, 5};
    static const int       improper[6] = {610, -305, 10, -20, 0, 5};
    static const int       reverted[6] = {-411, -178, 10, -20, 0, 5};
    chg_iqc_cfg_t          cfg = CFG_SMALLEST;
    struct block_case      c;
    int                    f;

    case_open(&c, cfg, 8);
    known_sums(&c, 1);
    memcpy(c.active, active, sizeof active);

    /* block 1, magnitude mode from reset state */
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.metric == 15600, "metric %lld", c.metric);
    CHECK(c.outcome[OUT_REASONS] == 0 && c.outcome[OUT_TAPS] && c.outcome[OUT_OFFSETS] &&
          c.outcome[OUT_GOOD] && !c.outcome[OUT_REVERT] && c.outcome[OUT_SWAP] &&
          c.outcome[OUT_KEEP_GOOD] && c.outcome[OUT_WRITE], "decision of block 1");
    for (f = 0; f < 6; f++) {
        CHECK(c.errors[f] == errors[f], "error of field %d is %lld", f, c.errors[f]);
        CHECK(c.shifts[f] == (f < 2 ? 0 : 3), "shift of field %d is %d", f, c.shifts[f]);
        CHECK(c.engine[ENGINE_Q + f] == 0 && c.engine[ENGINE_RUN + f] == 1 &&
              c.engine[ENGINE_LAST + f] == (f == 0 ? 1 : -1), "step state of field %d", f);
    }
    check_values(&c, block1, 6, "block 1");
    CHECK(c.engine[1] == 1 && c.engine[2] == 0 && c.engine[3] == 1 && c.engine[0] == 0, "guard after block 1");

    /* blocks 2 and 3, sign mode: unit steps, then the run doubles the step */
    case_run(&c, cfg, 1, 0, 0);
    check_values(&c, block2, 6, "block 2");
    CHECK(c.engine[ENGINE_RUN + 2] == 2 && c.engine[ENGINE_Q + 2] == 0, "run of block 2");
    case_run(&c, cfg, 1, 0, 0);
    check_values(&c, block3, 6, "block 3");
    CHECK(c.engine[ENGINE_RUN + 2] == 0 && c.engine[ENGINE_Q + 2] == 1, "q after the run");

    /* block 4, sign mode: dI changes sign and steps down */
    known_sums(&c, -1);
    case_run(&c, cfg, 1, 0, 0);
    CHECK(c.errors[0] == -512 && c.metric == 15600, "block 4 figures");
    check_values(&c, block4, 6, "block 4");
    CHECK(c.engine[ENGINE_Q] == 0 && c.engine[ENGINE_RUN] == 1 && c.engine[ENGINE_LAST] == -1, "dI step");
    CHECK(c.engine[3] == 4, "update count %d", c.engine[3]);

    /* block 5: armed, bad, REVERT_COUNT 1 */
    c.qual = (c.qual & ~0xF000) | (1 << 12);
    c.gear_words[6] = 1000;
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.outcome[OUT_REVERT] && c.outcome[OUT_BAD] && !c.outcome[OUT_TAPS] && c.outcome[OUT_OFFSETS] &&
          !c.outcome[OUT_GOOD] && c.outcome[OUT_SWAP] && !c.outcome[OUT_WRITE], "revert decision");
    CHECK(c.engine[1] == 1 && c.engine[2] == 0 && c.engine[3] == 0, "guard after a revert");
    check_values(&c, reverted, 6, "a revert moves the offsets only");
    CHECK(c.outcome[OUT_NEW_GEAR] == 0 && c.outcome[OUT_GEAR] == 0, "revert in acquisition");
    for (f = 0; f < 6; f++)
        CHECK(c.engine[ENGINE_Q + f] == 0 && c.engine[ENGINE_LAST + f] == 0 && c.engine[ENGINE_RUN + f] == 0,
              "a revert in acquisition re-initializes field %d", f);

    /* blocks 5a and 5b: still armed, REVERT_COUNT 2 reverts at the second bad block */
    known_sums(&c, 1);
    c.qual = (c.qual & ~0xF000) | (2 << 12);
    c.gear_words[5] = 500;
    case_run(&c, cfg, 1, 1, 0);
    CHECK(!c.outcome[OUT_REVERT] && c.outcome[OUT_BAD] && c.outcome[OUT_TAPS] && c.outcome[OUT_WRITE] &&
          !c.outcome[OUT_GOOD], "first bad block after a revert");
    CHECK(c.engine[1] == 1 && c.engine[2] == 1 && c.engine[3] == 1, "guard after one bad block");
    check_values(&c, block1, 6, "first bad block after a revert");
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.outcome[OUT_REVERT] && c.outcome[OUT_BAD] && !c.outcome[OUT_TAPS] && c.outcome[OUT_OFFSETS] &&
          c.outcome[OUT_SWAP] && !c.outcome[OUT_WRITE], "second revert");
    CHECK(c.engine[1] == 1 && c.engine[2] == 0 && c.engine[3] == 0, "guard after the second revert");
    check_values(&c, improper, 6, "second revert moves the offsets only");

    /* block 6: disarmed as by a commit, bad but no revert; ACQ_UPDATES 1 moves the gear */
    c.engine[1] = 0;
    c.qual = (c.qual & 0xFFFF) | (1 << 16);
    case_run(&c, cfg, 1, 1, 0);
    CHECK(!c.outcome[OUT_REVERT] && c.outcome[OUT_BAD] && c.outcome[OUT_TAPS] && !c.outcome[OUT_GOOD],
          "bad block without the armed flag");
    check_values(&c, block6, 6, "block 6");
    CHECK(c.engine[0] == 1 && c.outcome[OUT_NEW_GEAR] == 1 && c.outcome[OUT_GEAR] == 0, "gear change");
    CHECK(c.engine[2] == 1, "bad run after a bad block");
    for (f = 0; f < 6; f++)
        CHECK(c.engine[ENGINE_Q + f] == 3 && c.engine[ENGINE_LAST + f] == 0 &&
              c.engine[ENGINE_RUN + f] == 0, "step state after the gear change, field %d", f);

    /* freezes */
    memset(c.engine, 0, sizeof c.engine);
    case_open(&c, cfg, 8);
    known_sums(&c, 1);
    memcpy(c.active, active, sizeof active);
    case_run(&c, cfg, 1, 1, 17);
    CHECK(c.outcome[OUT_REASONS] == 4 && !c.outcome[OUT_SWAP], "clipping freezes everything");
    c.qual = (c.qual & ~0x7F) | 7;
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.outcome[OUT_REASONS] == 2 && !c.outcome[OUT_TAPS] && c.outcome[OUT_OFFSETS], "low power");
    c.qual = (c.qual & ~0x7F) | 6;
    case_run(&c, cfg, 0, 1, 0);
    CHECK(c.outcome[OUT_REASONS] == 1 && !c.outcome[OUT_SWAP], "disabled");
    memset(c.engine, 0, sizeof c.engine);
    c.qual = (c.qual & ~0xF00) | (3 << 8);
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.outcome[OUT_REASONS] == 8 && c.outcome[OUT_OFFSETS] && !c.outcome[OUT_TAPS], "improper");
    check_values(&c, improper, 6, "improper block moves the offsets only");

    /* |c(0)| exactly P / 4 is proper, one more is not */
    c.qual = (c.qual & ~0xF00) | (2 << 8);
    c.sums[2] = 1024 + 11250;
    c.sums[4] = 256 + 6750;
    c.sums[6] = -512;
    c.sums[8] = -512;
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.outcome[OUT_REASONS] == 0, "c(0) at the improper limit: reasons %d", c.outcome[OUT_REASONS]);
    c.sums[2] += 1;
    c.sums[4] -= 1;
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.outcome[OUT_REASONS] == 8, "c(0) past the improper limit: reasons %d", c.outcome[OUT_REASONS]);

    /* an improper-only block that is not bad clears the bad run */
    c.engine[2] = 2;
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.outcome[OUT_REASONS] == 8 && c.outcome[OUT_JUDGED] && c.engine[2] == 0,
          "improper-only block left the bad run at %d", c.engine[2]);

    /* an improper-only block is judged: armed, bad and REVERT_COUNT 1 revert */
    c.engine[1] = 1;
    c.qual = (c.qual & ~0xF000) | (1 << 12);
    c.gear_words[6] = 1000;
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.outcome[OUT_JUDGED] && c.outcome[OUT_BAD] && c.outcome[OUT_REVERT] && c.outcome[OUT_OFFSETS] &&
          !c.outcome[OUT_TAPS], "improper-only block judged for the revert");
    check_values(&c, improper, 6, "the offsets track through an improper-only revert");

    /* low power and improper together are not judged */
    c.engine[1] = 1;
    c.engine[2] = 3;
    c.qual = (c.qual & ~0x7F) | 7;
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.outcome[OUT_REASONS] == 10 && !c.outcome[OUT_JUDGED] && !c.outcome[OUT_BAD] &&
          !c.outcome[OUT_REVERT] && c.engine[2] == 3, "a block frozen for two reasons was judged");
}

/* magnitude mode: a sign change adds to the shift, a run takes one off */
static void test_magnitude_steps(void)
{
    static const int active[6] = {100, -50, 10, -20, 0, 5};
    chg_iqc_cfg_t     cfg = CFG_SMALLEST;
    struct block_case c;

    case_open(&c, cfg, 8);
    memcpy(c.active, active, sizeof active);
    known_sums(&c, 1);
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.values[0] == 610 && c.engine[ENGINE_Q] == 0, "first update");
    known_sums(&c, -1);
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.values[0] == -156 && c.engine[ENGINE_Q] == 1 && c.engine[ENGINE_RUN] == 1,
          "sign change in magnitude mode: value %d q %d", c.values[0], c.engine[ENGINE_Q]);
    CHECK(c.values[1] == -305 && c.engine[ENGINE_Q + 1] == 0 && c.engine[ENGINE_RUN + 1] == 2,
          "dQ without a sign change: value %d q %d", c.values[1], c.engine[ENGINE_Q + 1]);
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.values[0] == -156 && c.engine[ENGINE_RUN] == 2, "run in magnitude mode");
    case_run(&c, cfg, 1, 1, 0);
    CHECK(c.values[0] == -411 && c.engine[ENGINE_Q] == 0 && c.engine[ENGINE_RUN] == 0,
          "end of a run in magnitude mode: value %d q %d", c.values[0], c.engine[ENGINE_Q]);
}

static void test_shifts(void)
{
    struct block_case c;
    chg_iqc_cfg_t     longest = {2, 14, 12, 20};
    int               f;

    /* tz toward zero, M - F_D = 4 */
    case_open(&c, CFG_DEFAULT, 12);
    c.sums[0] = -37;
    c.sums[1] = 37;
    case_run(&c, CFG_DEFAULT, 1, 1, 0);
    CHECK(c.errors[0] == -2 && c.errors[1] == 2, "tz toward zero: %lld %lld", c.errors[0], c.errors[1]);
    CHECK(c.metric == 0 && (c.outcome[OUT_REASONS] & 2), "zero power");

    /* L(0) = 0 */
    case_open(&c, CFG_DEFAULT, 12);
    case_run(&c, CFG_DEFAULT, 1, 1, 0);
    CHECK(c.shifts[2] == -18 && c.shifts[17] == -18 && c.shifts[0] == 0, "tap shift with h = 0: %d",
          c.shifts[2]);

    /* tz with M - F_D = -1 */
    case_open(&c, longest, 8);
    c.sums[0] = -7;
    c.sums[1] = 5;
    case_run(&c, longest, 1, 1, 0);
    CHECK(c.errors[0] == -14 && c.errors[1] == 10, "tz left shift: %lld %lld", c.errors[0], c.errors[1]);

    /* default build, P = 20000, c(1) = 20: tap shift L(h) - C = -3 */
    case_open(&c, CFG_DEFAULT, 12);
    c.qual = (c.qual & ~0x7F) | (-20 & 0x7F);
    c.sums[2 + 0]  = 10000;
    c.sums[2 + 8]  = 10000;
    c.sums[2 + 1]  = 30;
    c.sums[2 + 9]  = 10;
    case_run(&c, CFG_DEFAULT, 1, 1, 0);
    CHECK(c.outcome[OUT_REASONS] == 0 && c.metric == 80, "figures: reasons %d metric %lld",
          c.outcome[OUT_REASONS], c.metric);
    CHECK(c.shifts[4] == -3 && c.errors[4] == -20, "tap shift %d error %lld", c.shifts[4], c.errors[4]);
    for (f = 0; f < 18; f++)
        CHECK(c.values[f] == (f == 4 ? -160 : 0), "magnitude step with a left shift, field %d: %d",
              f, c.values[f]);

    /* the same block in sign mode: q rises to Q_MIN = 2 */
    memset(c.engine, 0, sizeof c.engine);
    case_run(&c, CFG_DEFAULT, 1, 0, 0);
    CHECK(c.values[4] == -4 && c.engine[ENGINE_Q + 4] == 2, "sign step %d q %d", c.values[4],
          c.engine[ENGINE_Q + 4]);
    CHECK(c.engine[ENGINE_Q + 0] == 0 && c.engine[ENGINE_RUN + 0] == 0, "zero error left the step state");

    /* leakage toward last good and the tap clamp */
    memset(c.engine, 0, sizeof c.engine);
    c.good[4]  = -1000;
    c.active[4] = 2000;
    c.clamp[3] = 1500;
    case_run(&c, CFG_DEFAULT, 1, 1, 0);
    /* b = 2000 - 160 = 1840, b - g = 2840, leak 11 */
    CHECK(c.values[4] == 1500, "clamp after the leak: %d", c.values[4]);
    c.clamp[3] = 131071;
    memset(c.engine, 0, sizeof c.engine);
    case_run(&c, CFG_DEFAULT, 1, 1, 0);
    CHECK(c.values[4] == 1829, "leak toward last good: %d", c.values[4]);

    /* metric saturation: P = 1 */
    case_open(&c, CFG_SMALLEST, 8);
    c.sums[2] = 1;
    c.sums[3] = 100000;
    case_run(&c, CFG_SMALLEST, 1, 1, 0);
    CHECK(c.metric == 0xFFFFFFFFLL, "metric saturation: %lld", c.metric);
}

/* ============================================================================
 * A block through the cycle interface
 * ============================================================================ */

struct stats {
    long long sum_i;
    long long sum_q;
    long long ii[2];
    long long qq[2];
    long long iq[2];
    long long qi[2];
};

static void test_block_timing(void)
{
    const int           window = 256;
    const int           lead = 1;
    struct bench        b;
    struct stats        expect;
    struct block_case   c;
    long                beat_cycle[300];
    long                last_cycle;
    int                 beats = 0;
    int                 outputs = 0;
    int                 prev_i = 0;
    int                 prev_q = 0;
    int                 k;
    uint32_t            info;
    uint32_t            status;
    chg_iqc_apb_t       restart = access_of(1, ADDR_CTRL, CTRL_ENABLE | CTRL_MAGNITUDE | CTRL_RESTART, 0xFu);
    chg_iqc_beat_in_t   beat = one_sample(1, 2, 0u);

    memset(&expect, 0, sizeof expect);
    bench_open(&b, CFG_SMALLEST);
    reg_write(&b, ADDR_GEAR_ACQ, 8u | (3u << 8) | (8u << 16));
    reg_write(&b, ADDR_CTRL, CTRL_ENABLE | CTRL_MAGNITUDE);

    /* the lead-in and the window, with idle gaps */
    while (beats < lead + window) {
        chg_iqc_beat_in_t next;

        memset(&next, 0, sizeof next);
        if (random_below(5) != 0) {
            next.valid = 1;
            next.i[0]  = random_below(60) - 10;
            next.q[0]  = random_below(60) - 37 + (next.i[0] >> 3);
            next.ovr   = random_below(80) == 0;
            beat_cycle[beats++] = b.cycle;
        }
        tick(&b, &next, NULL);
    }

    /* E is the cycle of the window's last beat */
    last_cycle = beat_cycle[lead + window - 1];
    CHECK(b.cycle == last_cycle + 1, "bench position");
    CHECK((peek(&b, ADDR_STATUS) & STATUS_BUSY) != 0u, "SEQ_BUSY at E + 1");
    idle(&b, 10);
    CHECK(b.cycle == last_cycle + 11, "bench position");

    /* sums of the logged output over the window, lags from every earlier sample */
    for (k = 0; k <= (int)last_cycle + 7; k++) {
        const chg_iqc_beat_out_t *o = &b.log[k];

        if (!o->valid)
            continue;
        if (outputs >= lead && outputs < lead + window) {
            expect.sum_i += o->i[0];
            expect.sum_q += o->q[0];
            expect.ii[0] += o->i[0] * o->i[0];
            expect.qq[0] += o->q[0] * o->q[0];
            expect.iq[0] += o->i[0] * o->q[0];
            expect.qi[0] += o->q[0] * o->i[0];
            expect.ii[1] += o->i[0] * prev_i;
            expect.qq[1] += o->q[0] * prev_q;
            expect.iq[1] += o->i[0] * prev_q;
            expect.qi[1] += o->q[0] * prev_i;
        }
        prev_i = o->i[0];
        prev_q = o->q[0];
        outputs++;
    }
    CHECK(outputs == lead + window, "output beats %d", outputs);

    CHECK(peek(&b, ADDR_STAT_BLOCK + 24u) == 0u, "snapshot before E + 12");
    idle(&b, 1);
    info = peek(&b, ADDR_STAT_BLOCK + 24u);
    CHECK(info == (8u | (1u << 8) | (1u << 9)), "snapshot info 0x%X at E + 12", info);
    CHECK((long long)(int32_t)peek(&b, ADDR_STAT_BLOCK) == expect.sum_i &&
          peek(&b, ADDR_STAT_BLOCK + 4u) == (expect.sum_i < 0 ? 0xFFFFFFFFu : 0u), "SI");
    CHECK((long long)(int32_t)peek(&b, ADDR_STAT_BLOCK + 8u) == expect.sum_q, "SQ");
    for (k = 0; k < 2; k++) {
        uint32_t base = ADDR_STAT_LAG + 0x20u * (uint32_t)k;

        CHECK((long long)(int32_t)peek(&b, base) == expect.ii[k], "II(%d)", k);
        CHECK((long long)(int32_t)peek(&b, base + 8u) == expect.qq[k], "QQ(%d)", k);
        CHECK((long long)(int32_t)peek(&b, base + 16u) == expect.iq[k], "IQ(%d)", k);
        CHECK((long long)(int32_t)peek(&b, base + 24u) == expect.qi[k], "QI(%d)", k);
    }

    /* a restart cuts the guard: the new block is not enabled while the sequence runs */
    tick(&b, NULL, &restart);
    tick(&b, &beat, NULL);
    status = peek(&b, ADDR_STATUS);
    CHECK((status & (STATUS_ENABLED | STATUS_OWNS | STATUS_BUSY)) == (STATUS_OWNS | STATUS_BUSY),
          "block start over a running sequence: STATUS 0x%X", status);

    /* another restart, with the next beat at E + 100 */
    idle(&b, 30);
    tick(&b, NULL, &restart);
    idle(&b, (int)(last_cycle + 99 - b.cycle));
    CHECK(b.cycle == last_cycle + 99, "bench position");
    CHECK((peek(&b, ADDR_STATUS) & STATUS_BUSY) != 0u, "SEQ_BUSY at E + 99");
    CHECK(peek(&b, ADDR_VERDICT) == 0u, "verdict before E + 100");
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_BLOCKS) == 0u, "BLOCKS before E + 100");
    idle(&b, 1);
    CHECK((peek(&b, ADDR_STATUS) & STATUS_BUSY) == 0u, "SEQ_BUSY at E + 100");
    CHECK(peek(&b, ADDR_VERDICT) & (1u << 13), "VERDICT.DONE at E + 100");
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_BLOCKS) == 1u, "BLOCKS at E + 100");
    CHECK(peek(&b, ADDR_IRQ_STATUS) & CAUSE_BLOCK_DONE, "BLOCK_DONE cause");
    CHECK(peek(&b, ADDR_STATUS) & STATUS_PENDING, "swap requested");
    tick(&b, &beat, NULL);
    status = peek(&b, ADDR_STATUS);
    CHECK((status & (STATUS_ENABLED | STATUS_PENDING)) == STATUS_PENDING,
          "block start over a swap written at E + 99: STATUS 0x%X", status);

    /* the same block through the block-level interface */
    case_open(&c, CFG_SMALLEST, 8);
    c.sums[0] = expect.sum_i;
    c.sums[1] = expect.sum_q;
    for (k = 0; k < 2; k++) {
        c.sums[2 + k] = expect.ii[k];
        c.sums[4 + k] = expect.qq[k];
        c.sums[6 + k] = expect.iq[k];
        c.sums[8 + k] = expect.qi[k];
    }
    case_run(&c, CFG_SMALLEST, 1, 1, (int)peek(&b, ADDR_STAT_BLOCK + 16u));
    CHECK((peek(&b, ADDR_VERDICT) & 0xFu) == (uint32_t)c.outcome[OUT_REASONS], "verdict reasons");
    CHECK(peek(&b, ADDR_METRIC) == (uint32_t)c.metric, "metric");
    CHECK(c.outcome[OUT_WRITE], "this block updates the shadow");
    for (k = 0; k < 6; k++)
        CHECK(sign_extend(peek(&b, ADDR_BANK_SHADOW + 4u * (uint32_t)k), 12) == c.values[k],
              "shadow field %d", k);
    tick(&b, NULL, &restart);
    tick(&b, &beat, NULL);
    status = peek(&b, ADDR_STATUS);
    CHECK((status & (STATUS_ENABLED | STATUS_PENDING)) == (STATUS_ENABLED | STATUS_PENDING),
          "block start that takes the swap: STATUS 0x%X", status);
    idle(&b, 1);
    CHECK((peek(&b, ADDR_STATUS) & STATUS_PENDING) == 0u, "swap after the restart");
    bench_close(&b);
}

static void test_restart(void)
{
    chg_iqc_apb_t     restart = access_of(1, ADDR_CTRL, CTRL_MAGNITUDE | CTRL_RESTART, 0xFu);
    chg_iqc_beat_in_t beat = one_sample(3, -3, 0u);
    struct bench      b;
    int               k;

    bench_open(&b, CFG_SMALLEST);
    reg_write(&b, ADDR_GEAR_ACQ, 8u | (3u << 8) | (8u << 16));

    /* a restart in the lead-in aborts nothing */
    tick(&b, &beat, NULL);
    tick(&b, NULL, &restart);
    tick(&b, &beat, NULL);
    idle(&b, 1);
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_ABORTED) == 0u, "restart in the lead-in counted");

    /* a restart in the window aborts it */
    for (k = 0; k < 100; k++)
        tick(&b, &beat, NULL);
    tick(&b, NULL, &restart);
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_ABORTED) == 0u, "abort counted before the next beat");
    tick(&b, &beat, NULL);
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_ABORTED) == 1u, "aborted window not counted");
    for (k = 0; k < 200; k++)
        tick(&b, &beat, NULL);
    idle(&b, 120);
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_BLOCKS) == 0u && (peek(&b, ADDR_VERDICT) & (1u << 13)) == 0u,
          "an aborted window ran a sequence");
    CHECK(peek(&b, ADDR_STAT_BLOCK + 24u) == 0u, "an aborted window changed the snapshot");
    bench_close(&b);
}

/* ============================================================================
 * Offsets through a revert
 * ============================================================================ */

static long long stat_word_pair(struct bench *b, uint32_t addr)
{
    return (long long)(((uint64_t)peek(b, addr + 4u) << 32) | peek(b, addr));
}

static int sign_of(long long x)
{
    return (x > 0) - (x < 0);
}

/* offset step in magnitude mode, with M = F_D and acquisition bounds 0 .. 3 */
static int offset_after(int active, int good, long long error, int last_sign)
{
    int       s = sign_of(error);
    int       q = last_sign != 0 && s != last_sign ? 1 : 0;
    long long inc;
    long long value;
    long long gap;

    if (s == 0)
        return active;
    inc = error >= 0 ? error >> q : -((-error) >> q);
    if (inc > 8191)
        inc = 8191;
    if (inc < -8192)
        inc = -8192;
    value = active + inc;
    gap   = value - good;
    value -= sign_of(gap) * ((gap < 0 ? -gap : gap) >> 8);
    return (int)(value > 2047 ? 2047 : value < -2048 ? -2048 : value);
}

static void test_revert_offsets(void)
{
    static const int  bank[6] = {0, 0, 200, -120, -80, 40};
    static const int  wave[8] = {100, 71, 0, -71, -100, -71, 0, 71};
    const int         block   = 1 + 256 + 128;
    struct bench      b;
    long long         sum;
    int               last_sign[2];
    int               active[6];
    int               good[6];
    uint32_t          verdict;
    int               k;
    int               f;

    bench_open(&b, CFG_SMALLEST);
    reg_write(&b, ADDR_GEAR_ACQ, 8u | (3u << 8) | (8u << 16));
    reg_write(&b, ADDR_QUAL, (peek(&b, ADDR_QUAL) & ~0xF000u) | (1u << 12));
    reg_write(&b, ADDR_CTRL, CTRL_ENABLE | CTRL_MAGNITUDE);
    for (f = 0; f < 6; f++)
        reg_write(&b, ADDR_BANK_SHADOW + 4u * (uint32_t)f, (uint32_t)bank[f]);
    reg_write(&b, ADDR_CTRL, CTRL_ENABLE | CTRL_MAGNITUDE | CTRL_COMMIT);
    idle(&b, 1);

    /* block 0: proper tone at fs/8, good, arms the guard */
    for (k = 0; k < block; k++) {
        chg_iqc_beat_in_t beat = one_sample(wave[k % 8], wave[(k + 6) % 8], 0u);

        tick(&b, &beat, NULL);
    }
    verdict = peek(&b, ADDR_VERDICT);
    CHECK((verdict & 0x2F0Fu) == 0x2700u, "block 0 not good and qualified: VERDICT 0x%X", verdict);
    CHECK(peek(&b, ADDR_STATUS) & STATUS_ARMED, "guard not armed after a good block");
    for (k = 0; k < 2; k++)
        last_sign[k] = sign_of(stat_word_pair(&b, ADDR_STAT_BLOCK + 8u * (uint32_t)k));

    /* block 1: real tone with offsets of 3 and -2 LSB, improper only and bad */
    for (k = 0; k < 1 + 256 + 100; k++) {
        chg_iqc_beat_in_t beat = one_sample(wave[k % 8] + 3, -2, 0u);

        tick(&b, &beat, NULL);
    }
    verdict = peek(&b, ADDR_VERDICT);
    CHECK((verdict & 0x2F0Fu) == 0x2A08u, "block 1 not an improper-only revert with offsets: VERDICT 0x%X",
          verdict);
    CHECK(peek(&b, ADDR_COUNTERS + 4u * COUNT_OFFSETS) == 1u &&
          peek(&b, ADDR_COUNTERS + 4u * COUNT_REVERTS) == 1u, "OFFSET_UPDATES or REVERTS miscounted");
    CHECK(peek(&b, ADDR_STATUS) & STATUS_PENDING, "revert requested no swap");
    for (f = 0; f < 6; f++) {
        active[f] = (int)peek(&b, ADDR_BANK_ACTIVE + 4u * (uint32_t)f);
        good[f]   = (int)peek(&b, ADDR_BANK_GOOD + 4u * (uint32_t)f);
        CHECK(good[f] == bank[f], "last-good field %d is %d, expected the loaded %d", f, good[f], bank[f]);
    }
    CHECK(memcmp(active + 2, good + 2, 4 * sizeof(int)) != 0, "block 0 left the taps at the last-good bank");

    /* taps from the last-good bank, offsets stepped from the active bank */
    for (k = 0; k < 2; k++) {
        int expect;

        sum    = stat_word_pair(&b, ADDR_STAT_BLOCK + 8u * (uint32_t)k);
        expect = offset_after(active[k], good[k], sum, last_sign[k]);
        CHECK((int)peek(&b, ADDR_BANK_SHADOW + 4u * (uint32_t)k) == expect,
              "shadow offset %d is %d, expected %d", k, (int)peek(&b, ADDR_BANK_SHADOW + 4u * (uint32_t)k),
              expect);
        CHECK(expect != active[k], "offset %d did not move (mean sum %lld)", k, sum);
    }
    for (f = 2; f < 6; f++)
        CHECK((int)peek(&b, ADDR_BANK_SHADOW + 4u * (uint32_t)f) == good[f],
              "shadow tap field %d is %d, expected the last-good %d", f,
              (int)peek(&b, ADDR_BANK_SHADOW + 4u * (uint32_t)f), good[f]);
    bench_close(&b);
}

/* ============================================================================
 * Run
 * ============================================================================ */

int main(void)
{
    chg_iqc_cfg_t odd = {3, 12, 8, 18};

    CHECK(chg_iqc_model_new(odd) == NULL, "a build with three samples was accepted");
    test_reset_values();
    test_apb();
    test_rounding();
    test_history();
    test_econst();
    test_swap_timing();
    test_enable_rule();
    test_consecutive_starts();
    test_events();
    test_known_block();
    test_magnitude_steps();
    test_shifts();
    test_block_timing();
    test_restart();
    test_revert_offsets();

    if (failed == 0 && passed > 0) {
        printf("PASS test_model: %d checks\n", passed);
        return 0;
    }
    printf("FAIL test_model: %d of %d checks failed\n", failed, passed + failed);
    return 1;
}
