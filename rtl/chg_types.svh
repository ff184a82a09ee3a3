// ============================================================================
// chg_types.svh : unit interface structs for one build
// ============================================================================

// Included inside a module body that has the parameter CFG.

// ----------------------------------------------------------------------------
// Coefficients
// ----------------------------------------------------------------------------

typedef struct packed {
  logic signed [CFG.coef_w-1:0] k;
  logic signed [CFG.coef_w-1:0] g;
  logic signed [CFG.coef_w-1:0] s;
  logic signed [CFG.coef_w-1:0] b;
} chg_coef_t;

typedef chg_coef_t [CFG.lanes-1:0] chg_bank_t;

// per-field minimum and maximum
typedef struct packed {
  logic signed [CFG.coef_w-1:0] min;
  logic signed [CFG.coef_w-1:0] max;
} chg_clamp_field_t;

typedef chg_clamp_field_t [chg_pkg::NUM_FIELDS-1:0] chg_clamp_t;

// ----------------------------------------------------------------------------
// Datapath words
// ----------------------------------------------------------------------------

// framer to correction, D1 window
typedef struct packed {
  logic                                valid;
  logic                                blk_start;
  logic                                acc;
  logic [CFG.lanes-1:0]                ovr;
  logic [CFG.width-1:0]                prev;
  logic [CFG.lanes-1:0][CFG.width-1:0] cur;
  logic [CFG.width-1:0]                next;
} chg_win_t;

// correction to output and statistics, D7
typedef struct packed {
  logic                                valid;
  logic                                blk_start;
  logic                                acc;
  logic [CFG.lanes-1:0]                ovr;
  logic [CFG.lanes-1:0]                sat;
  logic [CFG.lanes-1:0][CFG.width-1:0] y;
} chg_out_t;

// block attributes latched at each block start
typedef struct packed {
  logic                        enabled;
  logic [chg_pkg::SHIFT_W-1:0] block_log2;
} chg_blk_info_t;

// ----------------------------------------------------------------------------
// Statistics snapshot
// ----------------------------------------------------------------------------

typedef struct packed {
  logic [CFG.lanes-1:0][chg_pkg::mean_w(CFG)-1:0]  mean;
  logic [CFG.lanes-1:0][chg_pkg::power_w(CFG)-1:0] power;
  logic [CFG.lanes-1:0][chg_pkg::pair_w(CFG)-1:0]  pair;
  logic [CFG.lanes-1:0][chg_pkg::pair_w(CFG)-1:0]  lag;
  logic [CFG.lanes-1:0][chg_pkg::mean_w(CFG)-1:0]  alt;
  logic [CFG.lanes-1:0][chg_pkg::pair_w(CFG)-1:0]  far_sum;
  logic [chg_pkg::cross_w(CFG)-1:0]                near_sum;
  logic [chg_pkg::cross_w(CFG)-1:0]                wide_sum;
  logic [chg_pkg::COUNT_W-1:0]                     clip_count;
  logic [chg_pkg::COUNT_W-1:0]                     sat_count;
  logic                                            aborted;
  logic [chg_pkg::FAR_LAG_W-1:0]                   far_lag;
  chg_blk_info_t                                   info;
} chg_snap_t;

// ----------------------------------------------------------------------------
// Per-block processing
// ----------------------------------------------------------------------------

// qualifier verdict, issued once after pass 1
typedef struct packed {
  logic                                    valid;
  logic                                    qualified;
  logic [chg_pkg::NUM_REASONS-1:0]         reasons;
  logic                                    b_freeze;
  logic                                    s_freeze;
  logic                                    b_alt_hold;
  logic signed [chg_pkg::STEP_SHIFT_W-1:0] shift_g;
  logic signed [chg_pkg::STEP_SHIFT_W-1:0] shift_s;
  logic signed [chg_pkg::STEP_SHIFT_W-1:0] shift_b;
} chg_verdict_t;

// one lane's errors, streamed in pass 2
typedef struct packed {
  logic                                   valid;
  logic                                   last;
  logic [chg_pkg::lane_bits(CFG)-1:0]     lane;
  logic signed [chg_pkg::err_w(CFG)-1:0]  e_k;
  logic signed [chg_pkg::err_w(CFG)-1:0]  e_g;
  logic signed [chg_pkg::err_w(CFG)-1:0]  e_s;
  logic signed [chg_pkg::grad_w(CFG)-1:0] e_b;
} chg_err_t;

// shadow write of one lane
typedef struct packed {
  logic                               valid;
  logic [chg_pkg::lane_bits(CFG)-1:0] lane;
  chg_coef_t                          coef;
} chg_lane_wr_t;

// software write of one field
typedef struct packed {
  logic                               valid;
  logic [chg_pkg::lane_bits(CFG)-1:0] lane;
  logic [1:0]                         field;
  logic signed [CFG.coef_w-1:0]       value;
} chg_field_wr_t;

// guard decision at the end of a sequence
typedef struct packed {
  logic                              valid;
  logic                              qualified;
  logic                              good;
  logic                              revert;
  logic [chg_pkg::metric_w(CFG)-1:0] metric;
} chg_decision_t;

// ----------------------------------------------------------------------------
// Register file settings and events
// ----------------------------------------------------------------------------

typedef struct packed {
  logic                     enable;
  logic                     magnitude;
  chg_pkg::gear_cfg_t [1:0] gear;
  chg_pkg::qual_cfg_t       qual;
  chg_clamp_t               clamp;
} chg_ctrl_t;

typedef struct packed {
  logic       gear;
  logic       armed;
  logic       swap_pending;
  logic       commit_pending;
  logic       engine_owns;
  logic       seq_busy;
  logic [3:0] bad_run;
} chg_status_t;
