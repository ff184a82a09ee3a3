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
  import chg_regs_pkg::*;

  // ==========================================================================
  // Widths and resets
  // ==========================================================================

  localparam int LANES = CFG.lanes;
  localparam int COEF_W = CFG.coef_w;
  localparam int LANE_W = lane_bits(CFG);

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
  localparam qual_cfg_t QUAL_RESET = qual_reset(CFG);

  // ==========================================================================
  // Address decode
  // ==========================================================================

  typedef struct packed {
    select_e           sel;
    logic              writable;
    logic              gear;
    logic [WORD_W-1:0] word;
    logic [LANE_W-1:0] lane;
  } decode_t;

  decode_t decode_q;

  chg_regs_decode #(
      .CFG     (CFG),
      .decode_t(decode_t)
  ) u_decode (
      .clk     (clk),
      .paddr   (paddr),
      .decode_q(decode_q)
  );

  // ==========================================================================
  // Access and errors
  // ==========================================================================

  logic               pready_q;
  logic               pslverr_q;
  logic   [REG_W-1:0] prdata_q;
  logic               access;
  logic               commit_request;
  logic               shadow_guarded;
  logic               shadow_locked;
  logic               clamp_inverted;
  logic               fault;
  logic               read_ok;
  logic               write_ok;
  logic   [REG_W-1:0] read_data;
  clamp_t             clamp_q;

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
  // Read data
  // ==========================================================================

  chg_regs_read #(
      .CFG       (CFG),
      .status_t  (status_t),
      .snap_t    (snap_t),
      .bank_t    (bank_t),
      .clamp_t   (clamp_t),
      .blk_info_t(blk_info_t),
      .decode_t  (decode_t)
  ) u_read (
      .clk         (clk),
      .rst_n       (rst_n),
      .decode_q    (decode_q),
      .read_ok     (read_ok),
      .step_index  (step_index),
      .clamp_index (clamp_index),
      .enable      (enable_q),
      .magnitude   (magnitude_q),
      .gear        (gear_q),
      .qual        (qual_q),
      .clamp       (clamp_q),
      .irq_enable  (irq_enable_q),
      .status      (status),
      .blk_info    (blk_info),
      .snap        (snap),
      .snap_valid  (snap_valid),
      .active      (active),
      .shadow      (shadow),
      .last_good   (last_good),
      .clamp_force (clamp_force),
      .ovr_sticky  (ovr_sticky),
      .verdict_word(verdict_word),
      .metric_word (metric_word),
      .counters    (counters),
      .irq_status  (irq_status),
      .read_data   (read_data)
  );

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
