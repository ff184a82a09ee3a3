// ============================================================================
// chg_iqc_types.svh : I/Q corrector unit interface structs
// ============================================================================

// Included inside a module body that has the parameter CFG.

// ----------------------------------------------------------------------------
// Samples and beats
// ----------------------------------------------------------------------------

typedef struct packed {
  logic signed [CFG.width-1:0] i;
  logic signed [CFG.width-1:0] q;
} chg_iqc_iq_t;

// block tags of a beat, set at the input register
typedef struct packed {
  logic blk_start;  // first beat of a block
  logic acc;        // beat of the statistics window
  logic win_first;  // first beat of the window
  logic win_last;   // last beat of the window
} chg_iqc_tags_t;

// input register
typedef struct packed {
  logic                          valid;
  chg_iqc_tags_t                 tags;
  logic [CFG.samples-1:0]        ovr;
  chg_iqc_iq_t [CFG.samples-1:0] x;
} chg_iqc_beat_t;

// window register: x[TAPS-1+s] is sample s of the beat, x[TAPS-1+s-m] the
// sample m before it
typedef struct packed {
  logic                                     valid;
  chg_iqc_tags_t                            tags;
  logic                                     swap;   // the active bank is loaded at this beat
  logic [CFG.samples-1:0]                   ovr;
  chg_iqc_iq_t [chg_iqc_pkg::span(CFG)-1:0] x;
} chg_iqc_win_t;

// output register, to the stream and the statistics
typedef struct packed {
  logic                          valid;
  chg_iqc_tags_t                 tags;
  logic [CFG.samples-1:0]        ovr;
  logic [CFG.samples-1:0]        sat;
  chg_iqc_iq_t [CFG.samples-1:0] z;
} chg_iqc_out_t;

// ----------------------------------------------------------------------------
// Coefficients
// ----------------------------------------------------------------------------

typedef struct packed {
  logic signed [CFG.coef_w-1:0] re;
  logic signed [CFG.coef_w-1:0] im;
} chg_iqc_tap_t;

typedef struct packed {
  logic signed [CFG.coef_w-1:0] d_i;
  logic signed [CFG.coef_w-1:0] d_q;
  chg_iqc_tap_t [CFG.taps-1:0]  w;
} chg_iqc_bank_t;

// bank constant e = d + conj(d) * sum of w, at tap_frac fraction bits
typedef struct packed {
  logic signed [chg_iqc_pkg::econst_w(CFG)-1:0] i;
  logic signed [chg_iqc_pkg::econst_w(CFG)-1:0] q;
} chg_iqc_econst_t;

typedef struct packed {
  logic signed [CFG.coef_w-1:0] min;
  logic signed [CFG.coef_w-1:0] max;
} chg_iqc_clamp_field_t;

// offset and tap clamps
typedef chg_iqc_clamp_field_t [chg_iqc_pkg::NUM_CLASSES-1:0] chg_iqc_clamp_t;

// one field of the shadow bank, from the adaptation or software
typedef struct packed {
  logic                                    valid;
  logic [chg_iqc_pkg::field_bits(CFG)-1:0] field;
  logic signed [CFG.coef_w-1:0]            value;
} chg_iqc_field_wr_t;

// bank actions at the end of a block's sequence
typedef struct packed {
  logic valid;
  logic swap;       // request a swap
  logic keep_good;  // last good <= active
  logic revert;     // shadow taps <= last good
} chg_iqc_bank_cmd_t;

// ----------------------------------------------------------------------------
// Statistics snapshot
// ----------------------------------------------------------------------------

typedef struct packed {
  logic signed [chg_iqc_pkg::lag_w(CFG)-1:0] ii;
  logic signed [chg_iqc_pkg::lag_w(CFG)-1:0] qq;
  logic signed [chg_iqc_pkg::lag_w(CFG)-1:0] iq;
  logic signed [chg_iqc_pkg::lag_w(CFG)-1:0] qi;
} chg_iqc_lag_t;

typedef struct packed {
  logic signed [chg_iqc_pkg::mean_w(CFG)-1:0] sum_i;
  logic signed [chg_iqc_pkg::mean_w(CFG)-1:0] sum_q;
  chg_iqc_lag_t [CFG.taps-1:0]                lag;
  logic [chg_iqc_pkg::COUNT_W-1:0]            clip_count;
  logic [chg_iqc_pkg::COUNT_W-1:0]            sat_count;
} chg_iqc_snap_t;

// ----------------------------------------------------------------------------
// Per-block sequence
// ----------------------------------------------------------------------------

// block figures after the first pass
typedef struct packed {
  logic                                valid;
  logic [chg_iqc_pkg::NUM_REASONS-1:0] reasons;
  logic [chg_iqc_pkg::BOUND_W-1:0]     metric;
} chg_iqc_figures_t;

// guard decision, held from the figures until the sequence ends
typedef struct packed {
  logic valid;
  logic taps;      // taps move
  logic offsets;   // offsets move
  logic revert;    // the shadow taps return to last good
  logic good;      // the active bank becomes last good
  logic gear;      // gear of this block's steps
  logic new_gear;  // gear after the block
} chg_iqc_decision_t;

// one field's error in the second pass: the increment of the field is the
// error shifted right by shift + q
typedef struct packed {
  logic                                        valid;
  logic                                        last;
  logic [chg_iqc_pkg::field_bits(CFG)-1:0]     field;
  logic signed [chg_iqc_pkg::err_w(CFG)-1:0]   error;
  logic signed [chg_iqc_pkg::STEP_SHIFT_W-1:0] shift;
} chg_iqc_err_t;

// ----------------------------------------------------------------------------
// Register file settings and events
// ----------------------------------------------------------------------------

typedef struct packed {
  logic                         enable;
  logic                         magnitude;
  chg_iqc_pkg::gear_cfg_t [1:0] gear;
  chg_iqc_pkg::qual_cfg_t       qual;
  chg_iqc_clamp_t               clamp;      // staged, in force at the next commit
} chg_iqc_ctrl_t;
