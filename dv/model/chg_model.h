/* ============================================================================
 * chg_model.h : bit-exact reference model of chg_tiadc
 * ============================================================================ */

#ifndef CHG_MODEL_H
#define CHG_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define CHG_MODEL_MAX_LANES 16
#define CHG_FAR_LAG_MIN     2
#define CHG_FAR_LAG_MAX     3

/* ============================================================================
 * Cycle model
 * ============================================================================ */

void     *chg_model_new(int lanes, int width, int coef_w);
void      chg_model_free(void *model);
void      chg_model_reset(void *model);
void      chg_model_step(void *model, int rst_n,
                         int adc_valid, const int *adc_data, int adc_ovr,
                         int psel, int penable, int pwrite,
                         int paddr, int pwdata, int pstrb);
void      chg_model_outputs(void *model,
                            int *tvalid, int *tdata, int *tuser,
                            int *prdata, int *pready, int *pslverr,
                            int *irq);
int       chg_model_bank(void *model, int bank, int lane, int field);
long long chg_model_snap(void *model, int stat, int lane);
int       chg_model_snap_valid(void *model);
int       chg_model_swap_done(void *model);
int       chg_model_state(void *model, int what);
int       chg_model_error(void *model, int field, int lane);

/* ============================================================================
 * Unit formulas
 * ============================================================================ */

/* One lane of the correction filter. Returns the output sample and sets
 * *sat when it was saturated (sat may be null). */
int chg_ref_lane_fir(int width, int coef_w, int x_prev, int x, int x_next,
                     int k, int g, int s, int b, int *sat);

/* Error former on one snapshot. Returns the verdict in the layout of the
 * VERDICT register bits 12:0 (reasons, qualified, freezes, alternating B
 * hold; good, revert and valid left clear) and fills the per-lane errors
 * (e_k, e_g and the gradients of S and B), the step shift of each field (0
 * for K, fixed for G, from the row bounds for S and B) and the guard
 * metric. far_lag is d of the snapshot, k_active holds K of the active bank
 * per lane and magnitude is the MAGNITUDE setting, which selects the row
 * bound of S. */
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
                       long long *metric);

/* The same in sign mode. */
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
                  long long *metric);

/* Adaptation of one lane, arrays indexed by field (K, G, S, B). error holds
 * e_k, e_g and the gradients, frozen and shift come from the error former.
 * q_min and q_max are the bounds of the mode in use (the shift bounds in
 * magnitude mode), and q_free the sign-mode exponent up to which the S step
 * is not capped (Q_INIT of the gear). The step state q, last and run is
 * updated in place, last being 0 when unknown, else +1 or -1. value
 * receives the new shadow value of every field, and limited is set where a
 * clamp changed it. */
void chg_ref_adapt_lane(int coef_w, int magnitude, const int *frozen, const int *shift,
                        const int *error, const int *active,
                        const int *clamp_min, const int *clamp_max,
                        const int *q_min, const int *q_max, const int *q_free,
                        int up_run, int leak_shift,
                        int *q, int *last, int *run, int *value, int *limited);

/* Common-mode hold of one field. change_sum is the sum over the lanes of the
 * block's changes (new shadow minus active). Returns the correction that is
 * subtracted from every lane and updates the carried remainder. A block in
 * which a clamp limited a lane of the field (limited) returns 0 and keeps the
 * remainder. */
int chg_ref_hold(int lanes, long long change_sum, int limited, int *carry);

#ifdef __cplusplus
}
#endif

#endif
