// ============================================================================
// chg_regs.sv : APB4 slave and register map
// ============================================================================

module chg_regs #(
    parameter chg_pkg::chg_cfg_t CFG        = chg_pkg::CFG_DEFAULT,
    parameter type               ctrl_t     = logic,
    parameter type               status_t   = logic,
    parameter type               snap_t     = logic,
    parameter type               bank_t     = logic,
    parameter type               clamp_t    = logic,
    parameter type               field_wr_t = logic,
    parameter type               verdict_t  = logic,
    parameter type               decision_t = logic,
    parameter type               blk_info_t = logic
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // APB4
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    input  logic      [chg_pkg::APB_ADDR_W-1:0] paddr,
    input  logic      [                   31:0] pwdata,
    input  logic      [                    3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  logic      [                    2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic      [                   31:0] prdata,
    output logic                                pready,
    output logic                                pslverr,
    // settings and software actions
    output ctrl_t                               ctrl,
    output field_wr_t                           sw_wr,
    output logic                                commit,
    output logic      [          CFG.lanes-1:0] ovr_clear,
    // state shown to software
    input  status_t                             status,
    input  blk_info_t                           blk_info,
    input  snap_t                               snap,
    input  logic                                snap_valid,
    input  bank_t                               active,
    input  bank_t                               shadow,
    input  bank_t                               last_good,
    input  clamp_t                              clamp_force,
    input  logic      [          CFG.lanes-1:0] ovr_sticky,
    // events
    input  verdict_t                            verdict,
    input  decision_t                           decision,
    input  logic                                swap_done,
    input  logic                                commit_done,
    input  logic                                gear_change,
    input  logic                                ovr_event,
    input  logic                                gap_event,
    input  logic                                out_valid,
    input  logic      [          CFG.lanes-1:0] out_sat,
    output logic                                irq
);

  import chg_pkg::*;

  // ==========================================================================
  // Widths and layout
  // ==========================================================================

  localparam int LANES = CFG.lanes;
  localparam int COEF_W = CFG.coef_w;
  localparam int LANE_W = lane_bits(CFG);
  localparam int WIDE_W = 2 * REG_W;

  // address windows
  localparam int WORD_LSB = 2;
  localparam int WORD_W = 4;
  localparam int ADDR_LANE_W = 4;
  localparam int GEAR_SPAN_LOG2 = 5;
  localparam int COUNTER_SPAN_LOG2 = 6;
  localparam int CLAMP_SPAN_LOG2 = 5;
  localparam int STAT_GLOBAL_SPAN_LOG2 = 5;
  localparam int STAT_LANE_SPAN_LOG2 = 6;
  localparam int STAT_LANE_WINDOW_LOG2 = 10;
  localparam int BANK_LANE_SPAN_LOG2 = 4;
  localparam int BANK_WINDOW_LOG2 = 8;

  // mapped words of each window
  localparam int GEAR_WORDS = 8;
  localparam int CLAMP_WORDS = 2 * NUM_FIELDS;
  localparam int STAT_GLOBAL_WORDS = 7;
  localparam int STAT_LANE_WORDS = 12;

  // CONFIG
  localparam int CONFIG_LANES_LSB = 0;
  localparam int CONFIG_WIDTH_LSB = 8;
  localparam int CONFIG_COEF_W_LSB = 16;
  localparam int CONFIG_LATENCY_LSB = 24;
  localparam int CONFIG_FIELD_W = 5;
  localparam int CONFIG_LATENCY_W = 4;

  // CTRL
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_MAGNITUDE = 1;
  localparam int CTRL_COMMIT = 8;
  localparam int CTRL_CLEAR_COUNTERS = 9;

  // STATUS
  localparam int STATUS_ENGINE_OWNS = 0;
  localparam int STATUS_SWAP_PENDING = 1;
  localparam int STATUS_COMMIT_PENDING = 2;
  localparam int STATUS_GEAR = 3;
  localparam int STATUS_ARMED = 4;
  localparam int STATUS_BLOCK_ENABLED = 5;
  localparam int STATUS_BAD_RUN_LSB = 8;
  localparam int STATUS_BLOCK_LOG2_LSB = 16;

  // QUAL, GUARD and FREEZE
  localparam int QUAL_LOW_POWER_LSB = 0;
  localparam int QUAL_DEGEN_SHIFT_LSB = 8;
  localparam int QUAL_COH_SHIFT_LSB = 16;
  localparam int QUAL_MEAN_SHIFT_LSB = 24;
  localparam int GUARD_REVERT_COUNT_LSB = 0;
  localparam int GUARD_ACQ_UPDATES_LSB = 16;
  localparam int FREEZE_B_DET_SHIFT_LSB = 0;
  localparam int FREEZE_B_SENS_SHIFT_LSB = 8;
  localparam int FREEZE_S_SENS_SHIFT_LSB = 16;

  // gear words
  localparam int GEAR_WORD_BLOCK = 0;
  localparam int GEAR_WORD_STEP = 1;  // first of NUM_FIELDS
  localparam int GEAR_WORD_GOOD = 5;
  localparam int GEAR_WORD_REVERT = 6;
  localparam int GEAR_WORD_MAG = 7;
  localparam int GEAR_BLOCK_LOG2_LSB = 0;
  localparam int GEAR_UP_RUN_LSB = 8;
  localparam int GEAR_LEAK_SHIFT_LSB = 16;
  localparam int STEP_Q_MIN_LSB = 0;
  localparam int STEP_Q_MAX_LSB = 8;
  localparam int STEP_Q_INIT_LSB = 16;
  localparam int MAG_FIELD_W = 8;  // one byte per field, K in the lowest
  localparam int MAG_SHIFT_MIN_LSB = 0;
  localparam int MAG_SHIFT_SPAN_LSB = 5;

  // statistics words
  localparam int STAT_NEAR_SUM = 0;
  localparam int STAT_WIDE_SUM = 1;
  localparam int STAT_CLIP_COUNT = 4;
  localparam int STAT_SAT_COUNT = 5;
  localparam int STAT_SNAP_INFO = 6;
  localparam int STAT_MEAN = 0;
  localparam int STAT_POWER = 1;
  localparam int STAT_PAIR = 2;
  localparam int STAT_LAG = 3;
  localparam int STAT_ALT = 4;
  localparam int STAT_FAR = 5;
  localparam int INFO_ABORTED = 0;
  localparam int INFO_ENABLED = 1;
  localparam int INFO_BLOCK_LOG2_LSB = 8;
  localparam int INFO_TAKEN = 16;
  localparam int INFO_FAR_LAG_LSB = 24;

  localparam logic signed [COEF_W-1:0] COEF_MIN = {1'b1, {(COEF_W - 1) {1'b0}}};
  localparam logic signed [COEF_W-1:0] COEF_MAX = {1'b0, {(COEF_W - 1) {1'b1}}};

  function automatic clamp_t full_range();
    clamp_t clamp;
    for (int field = 0; field < NUM_FIELDS; field++) begin
      clamp[field].min = COEF_MIN;
      clamp[field].max = COEF_MAX;
    end
    return clamp;
  endfunction

  localparam clamp_t CLAMP_RESET = full_range();
  localparam gear_cfg_t GEAR_ACQ_RESET = gear_reset(CFG, 1'b0);
  localparam gear_cfg_t GEAR_TRK_RESET = gear_reset(CFG, 1'b1);

  // ==========================================================================
  // Address decode
  // ==========================================================================

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CONFIG,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_OVR_STICKY,
    SEL_VERDICT,
    SEL_METRIC,
    SEL_QUAL,
    SEL_CLIP_LIMIT,
    SEL_GUARD,
    SEL_FREEZE,
    SEL_GEAR,
    SEL_COUNTER,
    SEL_CLAMP,
    SEL_CLAMP_FORCE,
    SEL_STAT_GLOBAL,
    SEL_STAT_LANE,
    SEL_BANK_ACTIVE,
    SEL_BANK_SHADOW,
    SEL_BANK_GOOD
  } select_e;

  typedef struct packed {
    select_e           sel;
    logic              writable;
    logic              gear;
    logic [WORD_W-1:0] word;
    logic [LANE_W-1:0] lane;
  } decode_t;

  function automatic logic in_window(logic [APB_ADDR_W-1:0] addr, logic [APB_ADDR_W-1:0] base,
                                     int span_log2);
    return (addr >> span_log2) == (base >> span_log2);
  endfunction

  function automatic logic [WORD_W-1:0] window_word(logic [APB_ADDR_W-1:0] addr, int span_log2);
    logic [APB_ADDR_W-1:0] mask;
    mask = (APB_ADDR_W'(1) << span_log2) - APB_ADDR_W'(1);
    return WORD_W'((addr & mask) >> WORD_LSB);
  endfunction

  function automatic logic lane_mapped(logic [ADDR_LANE_W-1:0] lane);
    return {1'b0, lane} < (ADDR_LANE_W + 1)'(LANES);
  endfunction

  decode_t                   decode;
  decode_t                   decode_q;
  logic    [ADDR_LANE_W-1:0] stat_lane;
  logic    [ADDR_LANE_W-1:0] bank_lane;
  logic                      gear_acq_hit;
  logic                      gear_trk_hit;

  assign gear_acq_hit = in_window(paddr, ADDR_GEAR_ACQ, GEAR_SPAN_LOG2);
  assign gear_trk_hit = in_window(paddr, ADDR_GEAR_TRK, GEAR_SPAN_LOG2);
  assign stat_lane = paddr[STAT_LANE_SPAN_LOG2+:ADDR_LANE_W];
  assign bank_lane = paddr[BANK_LANE_SPAN_LOG2+:ADDR_LANE_W];

  always_comb begin
    decode = '0;
    if (paddr[WORD_LSB-1:0] == '0) begin
      unique case (paddr)
        ADDR_ID:         decode.sel = SEL_ID;
        ADDR_CONFIG:     decode.sel = SEL_CONFIG;
        ADDR_CTRL:       decode.sel = SEL_CTRL;
        ADDR_STATUS:     decode.sel = SEL_STATUS;
        ADDR_IRQ_STATUS: decode.sel = SEL_IRQ_STATUS;
        ADDR_IRQ_ENABLE: decode.sel = SEL_IRQ_ENABLE;
        ADDR_OVR_STICKY: decode.sel = SEL_OVR_STICKY;
        ADDR_VERDICT:    decode.sel = SEL_VERDICT;
        ADDR_METRIC:     decode.sel = SEL_METRIC;
        ADDR_QUAL:       decode.sel = SEL_QUAL;
        ADDR_CLIP_LIMIT: decode.sel = SEL_CLIP_LIMIT;
        ADDR_GUARD:      decode.sel = SEL_GUARD;
        ADDR_FREEZE:     decode.sel = SEL_FREEZE;
        default: begin
          if (gear_acq_hit || gear_trk_hit) begin
            decode.word = window_word(paddr, GEAR_SPAN_LOG2);
            decode.gear = gear_trk_hit;
            if (decode.word < WORD_W'(GEAR_WORDS)) decode.sel = SEL_GEAR;
          end else if (in_window(paddr, ADDR_COUNTERS, COUNTER_SPAN_LOG2)) begin
            decode.word = window_word(paddr, COUNTER_SPAN_LOG2);
            if (decode.word < WORD_W'(NUM_COUNTERS)) decode.sel = SEL_COUNTER;
          end else if (in_window(paddr, ADDR_CLAMP, CLAMP_SPAN_LOG2)) begin
            decode.word = window_word(paddr, CLAMP_SPAN_LOG2);
            if (decode.word < WORD_W'(CLAMP_WORDS)) decode.sel = SEL_CLAMP;
          end else if (in_window(paddr, ADDR_CLAMP_FORCE, CLAMP_SPAN_LOG2)) begin
            decode.word = window_word(paddr, CLAMP_SPAN_LOG2);
            if (decode.word < WORD_W'(CLAMP_WORDS)) decode.sel = SEL_CLAMP_FORCE;
          end else if (in_window(paddr, ADDR_STAT_GLOBAL, STAT_GLOBAL_SPAN_LOG2)) begin
            decode.word = window_word(paddr, STAT_GLOBAL_SPAN_LOG2);
            if (decode.word < WORD_W'(STAT_GLOBAL_WORDS)) decode.sel = SEL_STAT_GLOBAL;
          end else if (in_window(paddr, ADDR_STAT_LANE, STAT_LANE_WINDOW_LOG2)) begin
            decode.word = window_word(paddr, STAT_LANE_SPAN_LOG2);
            decode.lane = LANE_W'(stat_lane);
            if (decode.word < WORD_W'(STAT_LANE_WORDS) && lane_mapped(stat_lane)) begin
              decode.sel = SEL_STAT_LANE;
            end
          end else if (lane_mapped(bank_lane)) begin
            decode.word = window_word(paddr, BANK_LANE_SPAN_LOG2);
            decode.lane = LANE_W'(bank_lane);
            if (in_window(paddr, ADDR_BANK_ACTIVE, BANK_WINDOW_LOG2)) begin
              decode.sel = SEL_BANK_ACTIVE;
            end else if (in_window(paddr, ADDR_BANK_SHADOW, BANK_WINDOW_LOG2)) begin
              decode.sel = SEL_BANK_SHADOW;
            end else if (in_window(paddr, ADDR_BANK_GOOD, BANK_WINDOW_LOG2)) begin
              decode.sel = SEL_BANK_GOOD;
            end
          end
        end
      endcase
    end
    decode.writable = decode.sel inside {SEL_CTRL, SEL_IRQ_STATUS, SEL_IRQ_ENABLE, SEL_OVR_STICKY,
                                         SEL_QUAL, SEL_CLIP_LIMIT, SEL_GUARD, SEL_FREEZE, SEL_GEAR,
                                         SEL_CLAMP, SEL_BANK_SHADOW};
  end

  // The decode is registered without reset and loaded every cycle. APB holds
  // paddr from the setup cycle to the end of the transfer, so the access cycle
  // sees the decode of its own address, also when the setup fell in reset.
  always_ff @(posedge clk) begin
    decode_q <= decode;
  end

  // ==========================================================================
  // Access and errors
  // ==========================================================================

  logic pready_q;
  logic pslverr_q;
  logic [REG_W-1:0] prdata_q;
  logic access;
  logic commit_request;
  logic shadow_guarded;
  logic shadow_locked;
  logic clamp_inverted;
  logic fault;
  logic read_ok;
  logic write_ok;
  logic [REG_W-1:0] read_data;
  clamp_t clamp_q;

  // first access cycle out of the per-block sequence
  assign access = psel && penable && !pready_q && !status.seq_busy;

  always_comb begin
    clamp_inverted = 1'b0;
    for (int field = 0; field < NUM_FIELDS; field++) begin
      if ($signed(clamp_q[field].min) > $signed(clamp_q[field].max)) clamp_inverted = 1'b1;
    end
  end

  assign commit_request = decode_q.sel == SEL_CTRL && pwdata[CTRL_COMMIT];
  assign shadow_guarded = decode_q.sel inside {SEL_BANK_SHADOW, SEL_CLAMP} || commit_request;
  assign shadow_locked = status.engine_owns || status.swap_pending;

  assign fault = decode_q.sel == SEL_NONE ||
                 (pwrite && (!decode_q.writable || pstrb != '1 ||
                             (shadow_guarded && shadow_locked) ||
                             (commit_request && clamp_inverted)));

  assign read_ok = access && !pwrite && !fault;
  assign write_ok = access && pwrite && !fault;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access;
      pslverr_q <= access && fault;
      prdata_q  <= read_ok ? read_data : '0;
    end
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // ==========================================================================
  // Settings
  // ==========================================================================

  logic                       enable_q;
  logic                       magnitude_q;
  gear_cfg_t [           1:0] gear_q;
  qual_cfg_t                  qual_q;
  logic      [NUM_CAUSES-1:0] irq_enable_q;
  logic      [           1:0] step_index;
  logic      [           1:0] clamp_index;
  clamp_t                     clamp_next;

  assign step_index  = 2'(decode_q.word - WORD_W'(GEAR_WORD_STEP));
  assign clamp_index = 2'(decode_q.word >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      magnitude_q  <= 1'b0;
      gear_q[0]    <= GEAR_ACQ_RESET;
      gear_q[1]    <= GEAR_TRK_RESET;
      qual_q       <= QUAL_RESET;
      irq_enable_q <= '0;
    end else if (write_ok) begin
      unique case (decode_q.sel)
        SEL_CTRL: begin
          enable_q    <= pwdata[CTRL_ENABLE];
          magnitude_q <= pwdata[CTRL_MAGNITUDE];
        end
        SEL_IRQ_ENABLE: irq_enable_q <= pwdata[NUM_CAUSES-1:0];
        SEL_QUAL: begin
          qual_q.low_power   <= pwdata[QUAL_LOW_POWER_LSB+:$bits(qual_q.low_power)];
          qual_q.degen_shift <= pwdata[QUAL_DEGEN_SHIFT_LSB+:SHIFT_W];
          qual_q.coh_shift   <= pwdata[QUAL_COH_SHIFT_LSB+:SHIFT_W];
          qual_q.mean_shift  <= pwdata[QUAL_MEAN_SHIFT_LSB+:SHIFT_W];
        end
        SEL_CLIP_LIMIT: qual_q.clip_limit <= pwdata[COUNT_W-1:0];
        SEL_GUARD: begin
          qual_q.revert_count <= pwdata[GUARD_REVERT_COUNT_LSB+:$bits(qual_q.revert_count)];
          qual_q.acq_updates  <= pwdata[GUARD_ACQ_UPDATES_LSB+:$bits(qual_q.acq_updates)];
        end
        SEL_FREEZE: begin
          qual_q.b_det_shift  <= pwdata[FREEZE_B_DET_SHIFT_LSB+:SHIFT_W];
          qual_q.b_sens_shift <= pwdata[FREEZE_B_SENS_SHIFT_LSB+:SHIFT_W];
          qual_q.s_sens_shift <= pwdata[FREEZE_S_SENS_SHIFT_LSB+:SHIFT_W];
        end
        SEL_GEAR: begin
          unique case (decode_q.word)
            WORD_W'(GEAR_WORD_BLOCK): begin
              gear_q[decode_q.gear].block_log2 <= pwdata[GEAR_BLOCK_LOG2_LSB+:SHIFT_W];
              gear_q[decode_q.gear].up_run     <= pwdata[GEAR_UP_RUN_LSB+:RUN_W];
              gear_q[decode_q.gear].leak_shift <= pwdata[GEAR_LEAK_SHIFT_LSB+:SHIFT_W];
            end
            WORD_W'(GEAR_WORD_GOOD):   gear_q[decode_q.gear].good_bound <= pwdata[BOUND_W-1:0];
            WORD_W'(GEAR_WORD_REVERT): gear_q[decode_q.gear].revert_bound <= pwdata[BOUND_W-1:0];
            WORD_W'(GEAR_WORD_MAG): begin
              for (int field = 0; field < NUM_FIELDS; field++) begin
                gear_q[decode_q.gear].mag[field].shift_min <=
                    pwdata[MAG_FIELD_W*field+MAG_SHIFT_MIN_LSB+:Q_W];
                gear_q[decode_q.gear].mag[field].shift_span <=
                    pwdata[MAG_FIELD_W*field+MAG_SHIFT_SPAN_LSB+:SPAN_W];
              end
            end
            default: begin
              gear_q[decode_q.gear].step[step_index].q_min  <= pwdata[STEP_Q_MIN_LSB+:Q_W];
              gear_q[decode_q.gear].step[step_index].q_max  <= pwdata[STEP_Q_MAX_LSB+:Q_W];
              gear_q[decode_q.gear].step[step_index].q_init <= pwdata[STEP_Q_INIT_LSB+:Q_W];
            end
          endcase
        end
        default:        ;
      endcase
    end
  end

  // staged clamps
  always_comb begin
    clamp_next = clamp_q;
    if (write_ok && decode_q.sel == SEL_CLAMP) begin
      if (decode_q.word[0]) clamp_next[clamp_index].max = pwdata[COEF_W-1:0];
      else clamp_next[clamp_index].min = pwdata[COEF_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp_q <= CLAMP_RESET;
    end else begin
      clamp_q <= clamp_next;
    end
  end

  always_comb begin
    ctrl           = '0;
    ctrl.enable    = enable_q;
    ctrl.magnitude = magnitude_q;
    ctrl.gear      = gear_q;
    ctrl.qual      = qual_q;
    ctrl.clamp     = clamp_q;
  end

  // ==========================================================================
  // Software actions
  // ==========================================================================

  logic                  clear_counters;
  logic [NUM_CAUSES-1:0] irq_clear;

  always_comb begin
    sw_wr       = '0;
    sw_wr.valid = write_ok && decode_q.sel == SEL_BANK_SHADOW;
    sw_wr.lane  = decode_q.lane;
    sw_wr.field = decode_q.word[1:0];
    sw_wr.value = pwdata[COEF_W-1:0];
  end

  assign commit = write_ok && commit_request;
  assign clear_counters = write_ok && decode_q.sel == SEL_CTRL && pwdata[CTRL_CLEAR_COUNTERS];
  assign ovr_clear = (write_ok && decode_q.sel == SEL_OVR_STICKY) ? pwdata[LANES-1:0] : '0;
  assign irq_clear = (write_ok && decode_q.sel == SEL_IRQ_STATUS) ? pwdata[NUM_CAUSES-1:0] : '0;


  // ==========================================================================
  // Events, counters and interrupt
  // ==========================================================================

  logic [       REG_W-1:0]            verdict_word;
  logic [       REG_W-1:0]            metric_word;
  logic [NUM_COUNTERS-1:0][REG_W-1:0] counters;
  logic [  NUM_CAUSES-1:0]            irq_status;

  chg_regs_events #(
      .CFG       (CFG),
      .verdict_t (verdict_t),
      .decision_t(decision_t)
  ) u_events (
      .clk           (clk),
      .rst_n         (rst_n),
      .verdict       (verdict),
      .decision      (decision),
      .swap_done     (swap_done),
      .commit_done   (commit_done),
      .gear_change   (gear_change),
      .ovr_event     (ovr_event),
      .gap_event     (gap_event),
      .out_valid     (out_valid),
      .out_sat       (out_sat),
      .clear_counters(clear_counters),
      .irq_clear     (irq_clear),
      .verdict_word  (verdict_word),
      .metric_word   (metric_word),
      .counters      (counters),
      .irq_status    (irq_status)
  );

  assign irq = |(irq_status & irq_enable_q);

  // ==========================================================================
  // Statistics view
  // ==========================================================================

  logic [WIDE_W-1:0] stat_wide;
  logic              stat_low;
  logic              stat_high;
  logic [ REG_W-1:0] hold_q;
  logic              snap_taken_q;

  always_comb begin
    stat_wide = '0;
    stat_low  = 1'b0;
    stat_high = 1'b0;
    if (decode_q.sel == SEL_STAT_LANE) begin
      stat_low  = !decode_q.word[0];
      stat_high = decode_q.word[0];
      unique case (decode_q.word >> 1)
        WORD_W'(STAT_MEAN):  stat_wide = WIDE_W'($signed(snap.mean[decode_q.lane]));
        WORD_W'(STAT_POWER): stat_wide = WIDE_W'(snap.power[decode_q.lane]);
        WORD_W'(STAT_PAIR):  stat_wide = WIDE_W'($signed(snap.pair[decode_q.lane]));
        WORD_W'(STAT_LAG):   stat_wide = WIDE_W'($signed(snap.lag[decode_q.lane]));
        WORD_W'(STAT_ALT):   stat_wide = WIDE_W'($signed(snap.alt[decode_q.lane]));
        WORD_W'(STAT_FAR):   stat_wide = WIDE_W'($signed(snap.far_sum[decode_q.lane]));
        default:             stat_wide = '0;
      endcase
    end else if (decode_q.sel == SEL_STAT_GLOBAL && decode_q.word < WORD_W'(STAT_CLIP_COUNT)) begin
      stat_low  = !decode_q.word[0];
      stat_high = decode_q.word[0];
      unique case (decode_q.word >> 1)
        WORD_W'(STAT_NEAR_SUM): stat_wide = WIDE_W'($signed(snap.near_sum));
        WORD_W'(STAT_WIDE_SUM): stat_wide = WIDE_W'($signed(snap.wide_sum));
        default:                stat_wide = '0;
      endcase
    end
  end

  // holding register for the high words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (read_ok && stat_low) begin
      hold_q <= stat_wide[WIDE_W-1:REG_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_taken_q <= 1'b0;
    end else if (snap_valid) begin
      snap_taken_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic        [ REG_W-1:0] config_word;
  logic        [ REG_W-1:0] status_word;
  logic        [ REG_W-1:0] gear_word;
  logic        [ REG_W-1:0] stat_word;
  logic        [ REG_W-1:0] snap_info_word;
  logic        [ REG_W-1:0] counter_word;
  bank_t                    bank_view;
  clamp_t                   clamp_view;
  gear_cfg_t                gear_view;
  logic signed [COEF_W-1:0] coef_value;
  logic signed [COEF_W-1:0] clamp_value;

  always_comb begin
    config_word = '0;
    config_word[CONFIG_LANES_LSB+:CONFIG_FIELD_W] = CONFIG_FIELD_W'(LANES);
    config_word[CONFIG_WIDTH_LSB+:CONFIG_FIELD_W] = CONFIG_FIELD_W'(CFG.width);
    config_word[CONFIG_COEF_W_LSB+:CONFIG_FIELD_W] = CONFIG_FIELD_W'(COEF_W);
    config_word[CONFIG_LATENCY_LSB+:CONFIG_LATENCY_W] = CONFIG_LATENCY_W'(LATENCY);
  end

  always_comb begin
    status_word = '0;
    status_word[STATUS_ENGINE_OWNS] = status.engine_owns;
    status_word[STATUS_SWAP_PENDING] = status.swap_pending;
    status_word[STATUS_COMMIT_PENDING] = status.commit_pending;
    status_word[STATUS_GEAR] = status.gear;
    status_word[STATUS_ARMED] = status.armed;
    status_word[STATUS_BLOCK_ENABLED] = blk_info.enabled;
    status_word[STATUS_BAD_RUN_LSB+:$bits(status.bad_run)] = status.bad_run;
    status_word[STATUS_BLOCK_LOG2_LSB+:SHIFT_W] = blk_info.block_log2;
  end

  // gear words
  always_comb begin
    gear_view = gear_q[decode_q.gear];
    gear_word = '0;
    unique case (decode_q.word)
      WORD_W'(GEAR_WORD_BLOCK): begin
        gear_word[GEAR_BLOCK_LOG2_LSB+:SHIFT_W] = gear_view.block_log2;
        gear_word[GEAR_UP_RUN_LSB+:RUN_W] = gear_view.up_run;
        gear_word[GEAR_LEAK_SHIFT_LSB+:SHIFT_W] = gear_view.leak_shift;
      end
      WORD_W'(GEAR_WORD_GOOD):   gear_word = REG_W'(gear_view.good_bound);
      WORD_W'(GEAR_WORD_REVERT): gear_word = REG_W'(gear_view.revert_bound);
      WORD_W'(GEAR_WORD_MAG): begin
        for (int field = 0; field < NUM_FIELDS; field++) begin
          gear_word[MAG_FIELD_W*field+MAG_SHIFT_MIN_LSB+:Q_W] = gear_view.mag[field].shift_min;
          gear_word[MAG_FIELD_W*field+MAG_SHIFT_SPAN_LSB+:SPAN_W] = gear_view.mag[field].shift_span;
        end
      end
      default: begin
        gear_word[STEP_Q_MIN_LSB+:Q_W]  = gear_view.step[step_index].q_min;
        gear_word[STEP_Q_MAX_LSB+:Q_W]  = gear_view.step[step_index].q_max;
        gear_word[STEP_Q_INIT_LSB+:Q_W] = gear_view.step[step_index].q_init;
      end
    endcase
  end

  // statistics words
  always_comb begin
    snap_info_word = '0;
    snap_info_word[INFO_ABORTED] = snap.aborted;
    snap_info_word[INFO_ENABLED] = snap.info.enabled;
    snap_info_word[INFO_BLOCK_LOG2_LSB+:SHIFT_W] = snap.info.block_log2;
    snap_info_word[INFO_TAKEN] = snap_taken_q || snap_valid;
    snap_info_word[INFO_FAR_LAG_LSB+:FAR_LAG_W] = snap.far_lag;

    if (stat_high) begin
      stat_word = hold_q;
    end else if (stat_low) begin
      stat_word = stat_wide[REG_W-1:0];
    end else begin
      unique case (decode_q.word)
        WORD_W'(STAT_CLIP_COUNT): stat_word = REG_W'(snap.clip_count);
        WORD_W'(STAT_SAT_COUNT):  stat_word = REG_W'(snap.sat_count);
        WORD_W'(STAT_SNAP_INFO):  stat_word = snap_info_word;
        default:                  stat_word = '0;
      endcase
    end
  end

  // bank and clamp words, sign-extended
  always_comb begin
    unique case (decode_q.sel)
      SEL_BANK_SHADOW: bank_view = shadow;
      SEL_BANK_GOOD:   bank_view = last_good;
      default:         bank_view = active;
    endcase
    unique case (decode_q.word[1:0])
      2'(FIELD_K): coef_value = bank_view[decode_q.lane].k;
      2'(FIELD_G): coef_value = bank_view[decode_q.lane].g;
      2'(FIELD_S): coef_value = bank_view[decode_q.lane].s;
      default:     coef_value = bank_view[decode_q.lane].b;
    endcase

    clamp_view  = (decode_q.sel == SEL_CLAMP_FORCE) ? clamp_force : clamp_q;
    clamp_value = decode_q.word[0] ? clamp_view[clamp_index].max : clamp_view[clamp_index].min;
  end

  // compare select, NUM_COUNTERS is not a power of two
  always_comb begin
    counter_word = '0;
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      if (decode_q.word == WORD_W'(index)) counter_word = counters[index];
    end
  end

  always_comb begin
    read_data = '0;
    unique case (decode_q.sel)
      SEL_ID:                                          read_data = ID_VALUE;
      SEL_CONFIG:                                      read_data = config_word;
      SEL_CTRL: begin
        read_data[CTRL_ENABLE]    = enable_q;
        read_data[CTRL_MAGNITUDE] = magnitude_q;
      end
      SEL_STATUS:                                      read_data = status_word;
      SEL_IRQ_STATUS:                                  read_data = REG_W'(irq_status);
      SEL_IRQ_ENABLE:                                  read_data = REG_W'(irq_enable_q);
      SEL_OVR_STICKY:                                  read_data = REG_W'(ovr_sticky);
      SEL_VERDICT:                                     read_data = verdict_word;
      SEL_METRIC:                                      read_data = metric_word;
      SEL_QUAL: begin
        read_data[QUAL_LOW_POWER_LSB+:$bits(qual_q.low_power)] = qual_q.low_power;
        read_data[QUAL_DEGEN_SHIFT_LSB+:SHIFT_W] = qual_q.degen_shift;
        read_data[QUAL_COH_SHIFT_LSB+:SHIFT_W] = qual_q.coh_shift;
        read_data[QUAL_MEAN_SHIFT_LSB+:SHIFT_W] = qual_q.mean_shift;
      end
      SEL_CLIP_LIMIT:                                  read_data = REG_W'(qual_q.clip_limit);
      SEL_GUARD: begin
        read_data[GUARD_REVERT_COUNT_LSB+:$bits(qual_q.revert_count)] = qual_q.revert_count;
        read_data[GUARD_ACQ_UPDATES_LSB+:$bits(qual_q.acq_updates)]   = qual_q.acq_updates;
      end
      SEL_FREEZE: begin
        read_data[FREEZE_B_DET_SHIFT_LSB+:SHIFT_W]  = qual_q.b_det_shift;
        read_data[FREEZE_B_SENS_SHIFT_LSB+:SHIFT_W] = qual_q.b_sens_shift;
        read_data[FREEZE_S_SENS_SHIFT_LSB+:SHIFT_W] = qual_q.s_sens_shift;
      end
      SEL_GEAR:                                        read_data = gear_word;
      SEL_COUNTER:                                     read_data = counter_word;
      SEL_CLAMP, SEL_CLAMP_FORCE:                      read_data = REG_W'(clamp_value);
      SEL_STAT_GLOBAL, SEL_STAT_LANE:                  read_data = stat_word;
      SEL_BANK_ACTIVE, SEL_BANK_SHADOW, SEL_BANK_GOOD: read_data = REG_W'(coef_value);
      default:                                         read_data = '0;
    endcase
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in a property as a synchronous use
  // of it, so the checks read a copy.
  logic check_off;
  logic check_reset_low;

  assign check_off       = !rst_n;
  assign check_reset_low = !rst_n;

  // The reset check starts at the first edge that sees the reset low, because
  // a random start state holds no reset values before that edge.
  /* verilator lint_off PROCASSINIT */
  logic check_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (check_reset_low) begin
      check_reset_seen <= 1'b1;
    end
  end

  assert property (@(posedge clk) check_reset_seen && check_off |-> !pready && !pslverr && prdata == '0)
  else $error("chg_regs: response during reset");

  assert property (@(posedge clk) disable iff (check_off) pready |=> !pready)
  else $error("chg_regs: pready held for two cycles");

  assert property (@(posedge clk) disable iff (check_off) pready |-> $past(psel && penable))
  else $error("chg_regs: pready without an access");

  assert property (@(posedge clk) disable iff (check_off) pslverr |-> pready && prdata == '0)
  else $error("chg_regs: pslverr outside a response or with data");

  assert property (@(posedge clk) disable iff (check_off) !pready |-> prdata == '0)
  else $error("chg_regs: prdata outside a response");

  assert property (@(posedge clk) disable iff (check_off)
    psel && penable && status.seq_busy && !pready |=> !pready)
  else $error("chg_regs: access served during the per-block sequence");

  assert property (@(posedge clk) disable iff (check_off) !(sw_wr.valid && commit))
  else $error("chg_regs: shadow write and commit in one cycle");

  assert property (@(posedge clk) disable iff (check_off)
    sw_wr.valid || commit || clear_counters || |ovr_clear || |irq_clear |-> write_ok)
  else $error("chg_regs: action outside an accepted write");

  assert property (@(posedge clk) disable iff (check_off)
    sw_wr.valid || commit |-> !status.engine_owns && !status.swap_pending)
  else $error("chg_regs: shadow bank changed while the engine owns it");

  assert property (@(posedge clk) disable iff (check_off) commit |-> !clamp_inverted)
  else $error("chg_regs: commit with a staged minimum above its maximum");

  // The sampled reset keeps an access that waited through reset out of the
  // check on the edge that releases it.
  assert property (@(posedge clk) disable iff (check_off) !check_off && access |=> pready)
  else $error("chg_regs: acting cycle without a response");

  assert property (@(posedge clk) disable iff (check_off) psel && penable |-> $past(psel))
  else $error("chg_regs: access cycle without a setup cycle");

  assert property (@(posedge clk) disable iff (check_off) psel && penable |-> $stable(paddr))
  else $error("chg_regs: address changed within a transfer");

  assert property (@(posedge clk) disable iff (check_off) psel && penable |-> $stable(pwrite))
  else $error("chg_regs: direction changed within a transfer");

  assert property (@(posedge clk) disable iff (check_off) irq == |(irq_status & irq_enable_q))
  else $error("chg_regs: irq does not follow the enabled causes");
`endif

endmodule
