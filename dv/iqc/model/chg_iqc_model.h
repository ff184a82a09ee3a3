/* ============================================================================
 * chg_iqc_model.h : bit-exact model of the I/Q corrector, cycle interface
 * ============================================================================ */

#ifndef CHG_IQC_MODEL_H
#define CHG_IQC_MODEL_H

#include <stdint.h>

#define CHG_IQC_MAX_SAMPLES 8
#define CHG_IQC_MAX_TAPS    12

typedef struct {
    int samples;
    int width;
    int taps;
    int coef_w;
} chg_iqc_cfg_t;

typedef struct chg_iqc_model chg_iqc_model_t;

/* input beat presented in one cycle */
typedef struct {
    int      valid;
    int32_t  i[CHG_IQC_MAX_SAMPLES];
    int32_t  q[CHG_IQC_MAX_SAMPLES];
    uint32_t ovr;                      /* bit s: overrange of sample s */
} chg_iqc_beat_in_t;

/* output beat on the stream in one cycle */
typedef struct {
    int      valid;
    int32_t  i[CHG_IQC_MAX_SAMPLES];
    int32_t  q[CHG_IQC_MAX_SAMPLES];
    uint32_t user;
} chg_iqc_beat_out_t;

/* APB access that completes in this cycle */
typedef struct {
    int      active;
    int      write;
    uint32_t addr;
    uint32_t wdata;
    uint32_t strb;
} chg_iqc_apb_t;

chg_iqc_model_t *chg_iqc_model_new(chg_iqc_cfg_t cfg);
void chg_iqc_model_free(chg_iqc_model_t *model);

/* Every register to its reset value; the next cycle is the first cycle after reset. */
void chg_iqc_model_reset(chg_iqc_model_t *model);

/* Read of a register as the block would answer it in the current cycle,
 * which is the first cycle of the access phase. Returns 1 when the access
 * ends with an error (unmapped word), 0 otherwise. No side effect. */
int chg_iqc_model_read(const chg_iqc_model_t *model, uint32_t addr, uint32_t *data);

/* One cycle. Fills the output beat and interrupt level seen in this cycle,
 * then applies the edge at the end of the cycle: the input beat of this
 * cycle, the APB access completing in this cycle (apb may be NULL) and every
 * internal event. Returns the pslverr of the completing access. */
int chg_iqc_model_cycle(chg_iqc_model_t *model, const chg_iqc_beat_in_t *in, const chg_iqc_apb_t *apb,
                        chg_iqc_beat_out_t *out, int *irq);

/* Block-level interface: one block's sequence (design specification, sections
 * 6.1 to 6.7) on given statistics, settings, step state and banks, the
 * constant e of a bank, and the reset words of a gear. */
long long chg_iqc_ref_block(int samples, int width, int taps, int coef_w,
                            int enabled, int magnitude, int start_gear,
                            const int *gear_words, int qual, int clip_limit,
                            const long long *sums, int clip_count, int sat_count,
                            int *engine, const int *active, const int *good, const int *clamp,
                            long long *errors, int *shifts, int *values, int *outcome);
void chg_iqc_ref_econst(int width, int coef_w, int taps, const int *bank, long long *e);
void chg_iqc_ref_gear_reset(int width, int coef_w, int *gear_words);

#endif
