// ============================================================================
// chg_adapt.sv : step state, gears and shadow bank updates
// ============================================================================

module chg_adapt #(
    parameter chg_pkg::chg_cfg_t CFG        = chg_pkg::CFG_DEFAULT,
    parameter type               verdict_t  = logic,
    parameter type               err_t      = logic,
    parameter type               bank_t     = logic,
    parameter type               clamp_t    = logic,
    parameter type               lane_wr_t  = logic,
    parameter type               decision_t = logic
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  verdict_t                  verdict,
    input  err_t                      err,
    input  bank_t                     active,
    input  bank_t                     shadow,
    input  clamp_t                    clamp_force,
    input  chg_pkg::gear_cfg_t [ 1:0] gear_cfg,
    input  logic                      magnitude,
    input  logic               [15:0] acq_updates,
    input  decision_t                 decision,
    input  logic                      commit_done,
    output lane_wr_t                  eng_wr,
    output logic                      done,         // every lane of the block handled
    output logic                      gear,         // 0 acquisition, 1 tracking
    output logic                      gear_change
);

  localparam int LANES = CFG.lanes;
  localparam int FIELDS = chg_pkg::NUM_FIELDS;
  localparam int COEF_W = CFG.coef_w;
  localparam int LANE_W = chg_pkg::lane_bits(CFG);
  localparam int Q_W = chg_pkg::Q_W;
  localparam int SHIFT_W = chg_pkg::STEP_SHIFT_W;
  localparam int COUNT_W = 16;
  localparam int VALUE_W = COEF_W + 2;
  localparam int SIZE_W = COEF_W - 1;
  localparam int WR_DELAY = 5;  // err cycle to eng_wr cycle
  localparam int HOLD_DELAY = WR_DELAY + chg_pkg::hold_len(CFG);  // err cycle to last hold write

  localparam logic GEAR_ACQ = 1'b0;
  localparam logic GEAR_TRK = 1'b1;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [COEF_W:0] change_t;

  localparam logic [Q_W:0] Q_TOP = {1'b0, {Q_W{1'b1}}};

  function automatic logic [Q_W-1:0] shift_top(chg_pkg::mag_cfg_t mag);
    logic [Q_W:0] top;
    top = {1'b0, mag.shift_min} + (Q_W + 1)'(mag.shift_span);
    return (top > Q_TOP) ? Q_W'(Q_TOP) : top[Q_W-1:0];
  endfunction

  // fields that only other units use
  logic unused_fields;

  assign unused_fields = ^{verdict.reasons, decision.metric};

  // ==========================================================================
  // Verdict of the block in sequence
  // ==========================================================================

  logic                           block_qualified;
  logic                           block_b_freeze;
  logic                           block_s_freeze;
  logic                           block_alt_hold;
  logic [FIELDS-1:0][SHIFT_W-1:0] block_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_qualified <= 1'b0;
      block_b_freeze  <= 1'b0;
      block_s_freeze  <= 1'b0;
      block_alt_hold  <= 1'b0;
      block_shift     <= '0;
    end else if (verdict.valid) begin
      block_qualified               <= verdict.qualified;
      block_b_freeze                <= verdict.b_freeze;
      block_s_freeze                <= verdict.s_freeze;
      block_alt_hold                <= verdict.b_alt_hold;
      block_shift[chg_pkg::FIELD_K] <= '0;
      block_shift[chg_pkg::FIELD_G] <= verdict.shift_g;
      block_shift[chg_pkg::FIELD_S] <= verdict.shift_s;
      block_shift[chg_pkg::FIELD_B] <= verdict.shift_b;
    end
  end

  // ==========================================================================
  // Gear and update count
  // ==========================================================================

  logic               counted;
  logic               restart;
  logic               promote;
  logic               gear_next;
  logic [COUNT_W-1:0] update_count;
  logic [COUNT_W-1:0] count_next;

  assign counted    = decision.valid && decision.qualified && !decision.revert;
  assign count_next = (&update_count) ? update_count : update_count + COUNT_W'(1);
  assign restart    = (decision.valid && decision.revert) || commit_done;
  assign promote    = counted && (gear == GEAR_ACQ) && (count_next >= acq_updates);

  always_comb begin
    gear_next = gear;
    if (restart) begin
      gear_next = GEAR_ACQ;
    end else if (promote) begin
      gear_next = GEAR_TRK;
    end
  end

  assign gear_change = (gear_next != gear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear         <= GEAR_ACQ;
      update_count <= '0;
    end else begin
      gear <= gear_next;
      if (restart) begin
        update_count <= '0;
      end else if (counted) begin
        update_count <= count_next;
      end
    end
  end

  // ==========================================================================
  // Step rule and step size (stages 1 and 2)
  // ==========================================================================

  logic [FIELDS-1:0][Q_W-1:0] q_min;
  logic [FIELDS-1:0][Q_W-1:0] q_max;
  logic [FIELDS-1:0][Q_W-1:0] q_free;
  logic [FIELDS-1:0][Q_W-1:0] q_load;
  logic [FIELDS-1:0]          frozen;

  // In magnitude mode q holds the right shift of the error, within the
  // gear's own shift bounds, and a new run starts from the largest step.
  for (genvar field = 0; field < FIELDS; field++) begin : g_bounds
    assign q_min[field] = magnitude ? gear_cfg[gear].mag[field].shift_min :
        gear_cfg[gear].step[field].q_min;
    assign q_max[field] = magnitude ? shift_top(
        gear_cfg[gear].mag[field]
    ) : gear_cfg[gear].step[field].q_max;
    assign q_free[field] = gear_cfg[gear].step[field].q_init;
    assign q_load[field] = magnitude ? gear_cfg[gear_next].mag[field].shift_min :
        gear_cfg[gear_next].step[field].q_init;
  end

  assign frozen[chg_pkg::FIELD_K] = 1'b0;
  assign frozen[chg_pkg::FIELD_G] = 1'b0;
  assign frozen[chg_pkg::FIELD_S] = block_s_freeze;
  assign frozen[chg_pkg::FIELD_B] = block_b_freeze;

  logic                          s2_valid;
  logic                          s2_write;
  logic                          s2_last;
  logic [LANE_W-1:0]             s2_lane;
  logic [FIELDS-1:0]             s2_skip;
  logic [FIELDS-1:0]             s2_down;
  logic [FIELDS-1:0][SIZE_W-1:0] s2_size;

  chg_adapt_step #(
      .CFG  (CFG),
      .err_t(err_t)
  ) u_step (
      .clk       (clk),
      .rst_n     (rst_n),
      .err       (err),
      .qualified (block_qualified),
      .frozen    (frozen),
      .shift     (block_shift),
      .magnitude (magnitude),
      .q_min     (q_min),
      .q_max     (q_max),
      .q_free    (q_free),
      .up_run    (gear_cfg[gear].up_run),
      .load      (restart || promote),
      .q_load    (q_load),
      .step_valid(s2_valid),
      .step_write(s2_write),
      .step_last (s2_last),
      .step_lane (s2_lane),
      .step_skip (s2_skip),
      .step_down (s2_down),
      .step_size (s2_size)
  );

  // ==========================================================================
  // New value (stage 3)
  // ==========================================================================

  coef_t  s2_coef  [FIELDS];
  value_t step_size[FIELDS];
  value_t base     [FIELDS];

  assign s2_coef[chg_pkg::FIELD_K] = active[s2_lane].k;
  assign s2_coef[chg_pkg::FIELD_G] = active[s2_lane].g;
  assign s2_coef[chg_pkg::FIELD_S] = active[s2_lane].s;
  assign s2_coef[chg_pkg::FIELD_B] = active[s2_lane].b;

  always_comb begin
    for (int field = 0; field < FIELDS; field++) begin
      step_size[field] = value_t'(s2_size[field]);
      base[field]      = value_t'(s2_coef[field]);
    end
  end

  logic                s3_valid;
  logic                s3_write;
  logic                s3_last;
  logic   [LANE_W-1:0] s3_lane;
  logic                s3_skip  [FIELDS];
  value_t              s3_value [FIELDS];
  coef_t               s3_coef  [FIELDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_write <= 1'b0;
      s3_last  <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_write <= s2_write;
      s3_last  <= s2_last;
    end
  end

  always_ff @(posedge clk) begin
    s3_lane <= s2_lane;
    for (int field = 0; field < FIELDS; field++) begin
      s3_skip[field] <= s2_skip[field];
      s3_coef[field] <= s2_coef[field];
      if (s2_skip[field]) begin
        s3_value[field] <= base[field];
      end else if (s2_down[field]) begin
        s3_value[field] <= base[field] - step_size[field];
      end else begin
        s3_value[field] <= base[field] + step_size[field];
      end
    end
  end

  // ==========================================================================
  // Leakage (stage 4)
  // ==========================================================================

  logic   [chg_pkg::SHIFT_W-1:0] leak_shift;
  logic   [         VALUE_W-1:0] value_size [FIELDS];
  logic   [         VALUE_W-1:0] leak       [FIELDS];
  value_t                        leaked     [FIELDS];

  assign leak_shift = gear_cfg[gear].leak_shift;

  // Leakage is taken from the magnitude to round it toward zero. An arithmetic
  // shift would pull small negative values up by one every block.
  always_comb begin
    for (int field = 0; field < FIELDS; field++) begin
      value_size[field] = s3_value[field][VALUE_W-1] ? VALUE_W'(-s3_value[field]) :
          VALUE_W'(s3_value[field]);
      leak[field] = value_size[field] >> leak_shift;

      if (s3_skip[field] || (leak_shift == '0)) begin
        leaked[field] = s3_value[field];
      end else if (s3_value[field][VALUE_W-1]) begin
        leaked[field] = s3_value[field] + value_t'(leak[field]);
      end else begin
        leaked[field] = s3_value[field] - value_t'(leak[field]);
      end
    end
  end

  logic                s4_valid;
  logic                s4_write;
  logic                s4_last;
  logic   [LANE_W-1:0] s4_lane;
  logic                s4_skip  [FIELDS];
  value_t              s4_value [FIELDS];
  coef_t               s4_coef  [FIELDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_write <= 1'b0;
      s4_last  <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
      s4_write <= s3_write;
      s4_last  <= s3_last;
    end
  end

  always_ff @(posedge clk) begin
    s4_lane <= s3_lane;
    for (int field = 0; field < FIELDS; field++) begin
      s4_skip[field]  <= s3_skip[field];
      s4_value[field] <= leaked[field];
      s4_coef[field]  <= s3_coef[field];
    end
  end

  // ==========================================================================
  // Common-mode hold
  // ==========================================================================

  logic                           hold_valid;
  logic                           hold_write;
  logic                           hold_last;
  logic                           hold_busy;
  logic [LANE_W-1:0]              hold_lane;
  logic [FIELDS-1:0][VALUE_W-1:0] hold_value;
  logic [FIELDS-1:0][   COEF_W:0] change;
  logic [FIELDS-1:0]              limited;

  chg_adapt_hold #(
      .CFG   (CFG),
      .bank_t(bank_t)
  ) u_hold (
      .clk           (clk),
      .rst_n         (rst_n),
      .good          (decision.valid && decision.good),
      .revert        (decision.valid && decision.revert),
      .commit        (commit_done),
      .alt_hold      (block_alt_hold),
      .change_valid  (s4_valid),
      .change_last   (s4_last),
      .change_write  (s4_write),
      .change_odd    (s4_lane[0]),
      .change        (change),
      .change_limited(limited),
      .shadow        (shadow),
      .hold_valid    (hold_valid),
      .hold_write    (hold_write),
      .hold_last     (hold_last),
      .hold_lane     (hold_lane),
      .hold_value    (hold_value),
      .busy          (hold_busy)
  );

  // ==========================================================================
  // Clamps and shadow write (stage 5)
  // ==========================================================================

  function automatic coef_t clamp_of(value_t value, value_t low, value_t high);
    if (value > high || low > high) begin
      return coef_t'(high);
    end else if (value < low) begin
      return coef_t'(low);
    end
    return coef_t'(value);
  endfunction

  // The hold pass shares the clamps, because it never meets a lane update.
  // The change of a lane update is clamped on its own, to keep the hold
  // select out of the path into the hold sums.
  value_t clamp_in  [FIELDS];
  logic   clamp_skip[FIELDS];
  value_t clamp_min [FIELDS];
  value_t clamp_max [FIELDS];
  coef_t  result    [FIELDS];
  coef_t  moved     [FIELDS];

  always_comb begin
    for (int field = 0; field < FIELDS; field++) begin
      clamp_in[field]   = hold_valid ? value_t'(hold_value[field]) : s4_value[field];
      clamp_skip[field] = !hold_valid && s4_skip[field];
      clamp_min[field]  = value_t'(coef_t'(clamp_force[field].min));
      clamp_max[field]  = value_t'(coef_t'(clamp_force[field].max));

      // a skipped field passes the active value unchanged
      if (clamp_skip[field]) begin
        result[field] = coef_t'(clamp_in[field]);
      end else begin
        result[field] = clamp_of(clamp_in[field], clamp_min[field], clamp_max[field]);
      end

      if (s4_skip[field]) begin
        moved[field] = s4_coef[field];
      end else begin
        moved[field] = clamp_of(s4_value[field], clamp_min[field], clamp_max[field]);
      end
      change[field] = change_t'(moved[field]) - change_t'(s4_coef[field]);
      limited[field] = !s4_skip[field]
          && (s4_value[field] > clamp_max[field] || s4_value[field] < clamp_min[field]);
    end
  end

  logic wr_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_wr  <= '0;
      wr_last <= 1'b0;
      done    <= 1'b0;
    end else begin
      eng_wr.valid  <= hold_valid ? hold_write : s4_valid && s4_write;
      eng_wr.lane   <= hold_valid ? hold_lane : s4_lane;
      eng_wr.coef.k <= result[chg_pkg::FIELD_K];
      eng_wr.coef.g <= result[chg_pkg::FIELD_G];
      eng_wr.coef.s <= result[chg_pkg::FIELD_S];
      eng_wr.coef.b <= result[chg_pkg::FIELD_B];
      wr_last       <= hold_last;
      done          <= wr_last;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic check_off;

  assign check_off = !rst_n;

  logic s1_flight;
  logic busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_flight <= 1'b0;
    end else begin
      s1_flight <= err.valid;
    end
  end

  assign busy = s1_flight || s2_valid || s3_valid || s4_valid || hold_busy || wr_last;

  // expected lanes of the error stream and of the shadow writes
  logic [  LANE_W:0] err_expect;
  logic [LANE_W+1:0] wr_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_expect <= '0;
      wr_expect  <= '0;
    end else begin
      if (err.valid) begin
        err_expect <= err.last ? '0 : err_expect + 1'b1;
      end
      if (done) begin
        wr_expect <= '0;
      end else if (eng_wr.valid) begin
        wr_expect <= wr_expect + 1'b1;
      end
    end
  end

  a_err_order :
  assert property (@(posedge clk) disable iff (check_off)
                   err.valid |-> (LANE_W + 1)'(err.lane) == err_expect)
  else $error("chg_adapt: error lanes out of order");

  a_err_last :
  assert property (@(posedge clk) disable iff (check_off)
                   err.valid |-> err.last == (err.lane == LANE_W'(LANES - 1)))
  else $error("chg_adapt: last flag not on the last lane");

  a_verdict_alone :
  assert property (@(posedge clk) disable iff (check_off) verdict.valid |-> !err.valid && !busy)
  else $error("chg_adapt: verdict while a block is in flight");

  a_gear_quiet :
  assert property (@(posedge clk) disable iff (check_off)
                   (err.valid || busy) |-> !decision.valid && !commit_done)
  else $error("chg_adapt: decision or commit while lanes are in flight");

  a_done_timing :
  assert property (@(posedge clk) disable iff (check_off)
                   err.valid && err.last |-> ##(HOLD_DELAY + 1) done)
  else $error("chg_adapt: done late");

  // cycles left until the done of the block in flight
  logic [5:0] done_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wait <= '0;
    end else if (err.valid && err.last) begin
      done_wait <= 6'(HOLD_DELAY + 1);
    end else if (done_wait != '0) begin
      done_wait <= done_wait - 1'b1;
    end
  end

  a_done_single :
  assert property (@(posedge clk) disable iff (check_off) done |-> done_wait == 6'd1)
  else $error("chg_adapt: done without a last lane");

  a_write_qualified :
  assert property (@(posedge clk) disable iff (check_off) eng_wr.valid |-> block_qualified)
  else $error("chg_adapt: shadow write for a frozen block");

  a_write_order :
  assert property (@(posedge clk) disable iff (check_off)
                   eng_wr.valid |-> eng_wr.lane == wr_expect[LANE_W-1:0])
  else $error("chg_adapt: shadow lanes out of order");

  a_write_count :
  assert property (@(posedge clk) disable iff (check_off)
                   done |-> wr_expect == (block_qualified ? (LANE_W + 2)'(2 * LANES) : '0))
  else $error("chg_adapt: lanes of a block not written once by the update and once by the hold");

  a_clamp_k :
  assert property (@(posedge clk) disable iff (check_off)
                   eng_wr.valid |-> eng_wr.coef.k >= clamp_force[chg_pkg::FIELD_K].min
                                 && eng_wr.coef.k <= clamp_force[chg_pkg::FIELD_K].max)
  else $error("chg_adapt: K written outside its clamps");

  a_clamp_g :
  assert property (@(posedge clk) disable iff (check_off)
                   eng_wr.valid |-> eng_wr.coef.g >= clamp_force[chg_pkg::FIELD_G].min
                                 && eng_wr.coef.g <= clamp_force[chg_pkg::FIELD_G].max)
  else $error("chg_adapt: G written outside its clamps");

  a_clamp_s :
  assert property (@(posedge clk) disable iff (check_off)
                   eng_wr.valid |-> eng_wr.coef.s >= clamp_force[chg_pkg::FIELD_S].min
                                 && eng_wr.coef.s <= clamp_force[chg_pkg::FIELD_S].max)
  else $error("chg_adapt: S written outside its clamps");

  a_clamp_b :
  assert property (@(posedge clk) disable iff (check_off)
                   eng_wr.valid |-> eng_wr.coef.b >= clamp_force[chg_pkg::FIELD_B].min
                                 && eng_wr.coef.b <= clamp_force[chg_pkg::FIELD_B].max)
  else $error("chg_adapt: B written outside its clamps");

  // Active values lie within the clamps in force, so a field frozen for the
  // block is written back unchanged by the update and by the hold pass.
  a_s_frozen :
  assert property (@(posedge clk) disable iff (check_off)
                   eng_wr.valid && block_s_freeze |-> eng_wr.coef.s == active[eng_wr.lane].s)
  else $error("chg_adapt: S moved in an S-frozen block");

  a_b_frozen :
  assert property (@(posedge clk) disable iff (check_off)
                   eng_wr.valid && block_b_freeze |-> eng_wr.coef.b == active[eng_wr.lane].b)
  else $error("chg_adapt: B moved in a B-frozen block");

  a_gear_change :
  assert property (@(posedge clk) disable iff (check_off)
                   gear_change |-> decision.valid || commit_done)
  else $error("chg_adapt: gear change without a decision or commit");

`endif

endmodule
