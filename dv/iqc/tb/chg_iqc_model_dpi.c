/* ============================================================================
 * chg_iqc_model_dpi.c : flat DPI-C calls onto the I/Q corrector model
 * ============================================================================ */

#include <stdint.h>
#include <stdlib.h>

#include "../model/chg_iqc_model.h"

/* ----------------------------------------------------------------------------
 * Life cycle
 * ---------------------------------------------------------------------------- */

void *chg_iqc_dpi_new(int samples, int width, int taps, int coef_w)
{
    chg_iqc_cfg_t cfg;
    cfg.samples = samples;
    cfg.width   = width;
    cfg.taps    = taps;
    cfg.coef_w  = coef_w;
    return chg_iqc_model_new(cfg);
}

void chg_iqc_dpi_free(void *model)
{
    if (model != NULL) chg_iqc_model_free((chg_iqc_model_t *)model);
}

void chg_iqc_dpi_reset(void *model)
{
    chg_iqc_model_reset((chg_iqc_model_t *)model);
}

/* ----------------------------------------------------------------------------
 * Register view and one cycle
 * ---------------------------------------------------------------------------- */

int chg_iqc_dpi_read(void *model, int addr, int *data)
{
    uint32_t value = 0;
    int      error;
    error = chg_iqc_model_read((const chg_iqc_model_t *)model, (uint32_t)addr, &value);
    *data = (int)value;
    return error;
}

int chg_iqc_dpi_cycle(void *model, int valid, const int *in_i, const int *in_q, int ovr,
                      int apb_active, int apb_write, int apb_addr, int apb_wdata, int apb_strb,
                      int *out_valid, int *out_i, int *out_q, int *out_user, int *irq)
{
    chg_iqc_beat_in_t  in;
    chg_iqc_beat_out_t out;
    chg_iqc_apb_t      apb;
    int                level = 0;
    int                error;

    in.valid = valid;
    in.ovr   = (uint32_t)ovr;
    for (int s = 0; s < CHG_IQC_MAX_SAMPLES; s++) {
        in.i[s] = in_i[s];
        in.q[s] = in_q[s];
    }

    apb.active = apb_active;
    apb.write  = apb_write;
    apb.addr   = (uint32_t)apb_addr;
    apb.wdata  = (uint32_t)apb_wdata;
    apb.strb   = (uint32_t)apb_strb;

    error = chg_iqc_model_cycle((chg_iqc_model_t *)model, &in, apb_active ? &apb : NULL, &out,
                                &level);

    *out_valid = out.valid;
    for (int s = 0; s < CHG_IQC_MAX_SAMPLES; s++) {
        out_i[s] = out.i[s];
        out_q[s] = out.q[s];
    }
    *out_user = (int)out.user;
    *irq      = level;
    return error;
}
