/* ============================================================================
 * gate_loop.c : stream runner of the I/Q corrector model
 * ============================================================================ */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "chg_iqc_model.h"

/* ============================================================================
 * Register map and event rows
 * ============================================================================ */

#define ADDR_STATUS      0x010u
#define ADDR_VERDICT     0x020u
#define ADDR_METRIC      0x024u
#define ADDR_COUNTERS    0x080u
#define ADDR_BANK_ACTIVE 0x800u
#define ADDR_ECONST      0x980u

#define COUNT_BLOCKS 0
#define COUNT_SWAPS  10

#define EVENT_BLOCK 1
#define EVENT_SWAP  2

/* kind, cycle, valid beats presented before the cycle, verdict, metric,
 * status, blocks, swaps, active fields (2T + 2), e (4 words) */
#define EVENT_HEAD 8
#define EVENT_ROW  (EVENT_HEAD + 2 * CHG_IQC_MAX_TAPS + 2 + 4)

typedef struct {
    chg_iqc_model_t *model;
    chg_iqc_cfg_t    cfg;
    int64_t          cycle;
    int64_t          beats_in;
    uint32_t         blocks;
    uint32_t         swaps;
} gate_t;

static uint32_t read_word(const gate_t *g, uint32_t addr)
{
    uint32_t data = 0;
    chg_iqc_model_read(g->model, addr, &data);
    return data;
}

/* ============================================================================
 * Set-up
 * ============================================================================ */

gate_t *gate_new(int samples, int width, int taps, int coef_w)
{
    gate_t *g = calloc(1, sizeof(*g));
    if (g == NULL)
        return NULL;
    g->cfg.samples = samples;
    g->cfg.width = width;
    g->cfg.taps = taps;
    g->cfg.coef_w = coef_w;
    g->model = chg_iqc_model_new(g->cfg);
    if (g->model == NULL) {
        free(g);
        return NULL;
    }
    chg_iqc_model_reset(g->model);
    return g;
}

void gate_free(gate_t *g)
{
    if (g == NULL)
        return;
    chg_iqc_model_free(g->model);
    free(g);
}

int gate_read(const gate_t *g, uint32_t addr, uint32_t *data)
{
    return chg_iqc_model_read(g->model, addr, data);
}

/* One idle cycle in which an APB write completes; returns its pslverr. */
int gate_write(gate_t *g, uint32_t addr, uint32_t data)
{
    chg_iqc_beat_in_t in;
    chg_iqc_beat_out_t out;
    chg_iqc_apb_t apb;
    int irq = 0;
    int error;

    memset(&in, 0, sizeof(in));
    memset(&apb, 0, sizeof(apb));
    apb.active = 1;
    apb.write = 1;
    apb.addr = addr;
    apb.wdata = data;
    apb.strb = 0xFu;
    error = chg_iqc_model_cycle(g->model, &in, &apb, &out, &irq);
    g->cycle++;
    g->blocks = read_word(g, ADDR_COUNTERS + 4u * COUNT_BLOCKS);
    g->swaps = read_word(g, ADDR_COUNTERS + 4u * COUNT_SWAPS);
    return error;
}

/* ============================================================================
 * Stream
 * ============================================================================ */

static void record_event(const gate_t *g, int kind, int64_t *row)
{
    int fields = 2 * g->cfg.taps + 2;
    int index;

    memset(row, 0, EVENT_ROW * sizeof(*row));
    row[0] = kind;
    row[1] = g->cycle;
    row[2] = g->beats_in;
    row[3] = read_word(g, ADDR_VERDICT);
    row[4] = read_word(g, ADDR_METRIC);
    row[5] = read_word(g, ADDR_STATUS);
    row[6] = g->blocks;
    row[7] = g->swaps;
    for (index = 0; index < fields; index++)
        row[EVENT_HEAD + index] = (int32_t)read_word(g, ADDR_BANK_ACTIVE + 4u * (uint32_t)index);
    for (index = 0; index < 4; index++)
        row[EVENT_HEAD + 2 * CHG_IQC_MAX_TAPS + 2 + index] = read_word(g, ADDR_ECONST + 4u * (uint32_t)index);
}

/* Presents one beat a cycle. Samples are I0 Q0 I1 Q1 ... per beat, output
 * beats are packed in the same layout as they leave the block. Counter
 * changes seen at the start of a cycle are recorded as events. Returns the
 * number of events, or -1 when the event buffer ran out. */
long gate_run(gate_t *g, long beats, const int32_t *samples, const uint32_t *ovr,
              const uint8_t *valid, int32_t *out_samples, uint32_t *out_user, long *out_count,
              int64_t *events, long max_events)
{
    int s_count = g->cfg.samples;
    long events_used = 0;
    long produced = 0;
    long beat;

    for (beat = 0; beat < beats; beat++) {
        chg_iqc_beat_in_t in;
        chg_iqc_beat_out_t out;
        int irq = 0;
        int kind = 0;
        uint32_t blocks = read_word(g, ADDR_COUNTERS + 4u * COUNT_BLOCKS);
        uint32_t swaps = read_word(g, ADDR_COUNTERS + 4u * COUNT_SWAPS);
        int s;

        if (blocks != g->blocks)
            kind |= EVENT_BLOCK;
        if (swaps != g->swaps)
            kind |= EVENT_SWAP;
        g->blocks = blocks;
        g->swaps = swaps;
        if (kind) {
            if (events_used >= max_events)
                return -1;
            record_event(g, kind, events + events_used * EVENT_ROW);
            events_used++;
        }

        memset(&in, 0, sizeof(in));
        in.valid = valid[beat];
        in.ovr = ovr[beat];
        for (s = 0; s < s_count; s++) {
            in.i[s] = samples[(beat * s_count + s) * 2];
            in.q[s] = samples[(beat * s_count + s) * 2 + 1];
        }
        chg_iqc_model_cycle(g->model, &in, NULL, &out, &irq);
        g->cycle++;
        if (in.valid)
            g->beats_in++;
        if (out.valid) {
            for (s = 0; s < s_count; s++) {
                out_samples[(produced * s_count + s) * 2] = out.i[s];
                out_samples[(produced * s_count + s) * 2 + 1] = out.q[s];
            }
            out_user[produced] = out.user;
            produced++;
        }
    }
    *out_count = produced;
    return events_used;
}

int gate_event_row(void)
{
    return EVENT_ROW;
}

int gate_event_head(void)
{
    return EVENT_HEAD;
}
