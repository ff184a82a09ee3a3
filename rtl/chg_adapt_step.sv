// ============================================================================
// chg_adapt_step.sv : step state and step size per lane and field
// ============================================================================

module chg_adapt_step #(
    parameter chg_pkg::chg_cfg_t CFG   = chg_pkg::CFG_DEFAULT,
    parameter type               err_t = logic
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  err_t                                                          err,
    input  logic                                                          qualified,
    input  logic [    chg_pkg::NUM_FIELDS-1:0]                            frozen,
    input  logic [    chg_pkg::NUM_FIELDS-1:0][chg_pkg::STEP_SHIFT_W-1:0] shift,
    input  logic                                                          magnitude,
    input  logic [    chg_pkg::NUM_FIELDS-1:0][         chg_pkg::Q_W-1:0] q_min,
    input  logic [    chg_pkg::NUM_FIELDS-1:0][         chg_pkg::Q_W-1:0] q_max,
    input  logic [    chg_pkg::NUM_FIELDS-1:0][         chg_pkg::Q_W-1:0] q_free,
    input  logic [         chg_pkg::RUN_W-1:0]                            up_run,
    input  logic                                                          load,
    input  logic [    chg_pkg::NUM_FIELDS-1:0][         chg_pkg::Q_W-1:0] q_load,
    output logic                                                          step_valid,
    output logic                                                          step_write,
    output logic                                                          step_last,
    output logic [chg_pkg::lane_bits(CFG)-1:0]                            step_lane,
    output logic [    chg_pkg::NUM_FIELDS-1:0]                            step_skip,
    output logic [    chg_pkg::NUM_FIELDS-1:0]                            step_down,
    output logic [    chg_pkg::NUM_FIELDS-1:0][           CFG.coef_w-2:0] step_size
);

  localparam int LANES = CFG.lanes;
  localparam int FIELDS = chg_pkg::NUM_FIELDS;
  localparam int COEF_W = CFG.coef_w;
  localparam int GRAD_W = chg_pkg::grad_w(CFG);
  localparam int LANE_W = chg_pkg::lane_bits(CFG);
  localparam int Q_W = chg_pkg::Q_W;
  localparam int RUN_W = chg_pkg::RUN_W;
  localparam int POS_W = $clog2(GRAD_W);
  localparam int SIZE_W = COEF_W - 1;
  localparam int EXP_MAX = COEF_W - 2;
  localparam int EXP_W = $clog2(EXP_MAX + 1);
  localparam int RAW_EXP_W = 8;
  localparam int AMOUNT_W = 6;

  // K is capped at the power of two at or below half its error
  localparam int K_CAP_SHIFT = 1;

  localparam chg_pkg::gear_cfg_t GEAR_RESET = chg_pkg::gear_reset(CFG, 1'b0);
  localparam logic [RUN_W:0] RUN_ONE = (RUN_W + 1)'(1);
  localparam logic [SIZE_W-1:0] SIZE_TOP = SIZE_W'(1) << EXP_MAX;

  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic signed [RAW_EXP_W-1:0] raw_exp_t;

  // ==========================================================================
  // Direction and step rule
  // ==========================================================================

  logic [RUN_W:0] run_limit;

  assign run_limit = (up_run == '0) ? RUN_ONE : {1'b0, up_run};

  logic  [ LANES-1:0][FIELDS-1:0][  Q_W-1:0] state_q;
  logic  [ LANES-1:0][FIELDS-1:0]            state_down;
  logic  [ LANES-1:0][FIELDS-1:0]            state_known;
  logic  [ LANES-1:0][FIELDS-1:0][RUN_W-1:0] state_run;

  grad_t                                     error_in    [FIELDS];
  logic                                      error_neg   [FIELDS];
  logic  [GRAD_W-1:0]                        error_size  [FIELDS];
  logic                                      lead_found  [FIELDS];
  logic  [ POS_W-1:0]                        lead        [FIELDS];
  logic                                      move_down   [FIELDS];
  logic                                      skip        [FIELDS];
  logic                                      update      [FIELDS];
  logic  [   Q_W-1:0]                        q_old       [FIELDS];
  logic  [   Q_W-1:0]                        q_base      [FIELDS];
  logic                                      q_up        [FIELDS];
  logic                                      q_down      [FIELDS];
  logic  [   Q_W-1:0]                        q_new       [FIELDS];
  logic                                      last_down   [FIELDS];
  logic                                      last_known  [FIELDS];
  logic  [   RUN_W:0]                        run_inc     [FIELDS];
  logic                                      lower       [FIELDS];
  logic                                      raise       [FIELDS];
  logic  [ RUN_W-1:0]                        run_new     [FIELDS];

  assign error_in[chg_pkg::FIELD_K] = grad_t'(err.e_k);
  assign error_in[chg_pkg::FIELD_G] = grad_t'(err.e_g);
  assign error_in[chg_pkg::FIELD_S] = grad_t'(err.e_s);
  assign error_in[chg_pkg::FIELD_B] = err.e_b;

  for (genvar field = 0; field < FIELDS; field++) begin : g_lead
    chg_lead_one #(
        .WIDTH(GRAD_W)
    ) u_lead_one (
        .value   (error_size[field]),
        .found   (lead_found[field]),
        .position(lead[field])
    );
  end

  always_comb begin
    for (int field = 0; field < FIELDS; field++) begin
      error_neg[field]  = error_in[field][GRAD_W-1];
      error_size[field] = error_neg[field] ? GRAD_W'(-error_in[field]) : GRAD_W'(error_in[field]);

      // K follows the error, the taps oppose it
      if (field == chg_pkg::FIELD_K) begin
        move_down[field] = error_neg[field];
      end else begin
        move_down[field] = !error_neg[field];
      end

      skip[field]   = (error_in[field] == '0) || frozen[field];
      update[field] = err.valid && qualified && !skip[field];

      q_old[field]  = state_q[err.lane][field];
      if (q_old[field] > q_max[field]) begin
        q_base[field] = q_max[field];
      end else if (q_old[field] < q_min[field]) begin
        q_base[field] = q_min[field];
      end else begin
        q_base[field] = q_old[field];
      end
      last_down[field] = state_down[err.lane][field];
      last_known[field] = state_known[err.lane][field];
      run_inc[field] = {1'b0, state_run[err.lane][field]} + RUN_ONE;

      lower[field] = last_known[field] && (move_down[field] != last_down[field]);
      raise[field] = last_known[field] && (move_down[field] == last_down[field])
          && (run_inc[field] >= run_limit);

      // a smaller step is a lower q in sign mode and a larger shift in magnitude mode
      q_up[field] = magnitude ? lower[field] : raise[field];
      q_down[field] = magnitude ? raise[field] : lower[field];

      if (q_down[field]) begin
        q_new[field] = (q_base[field] > q_min[field]) ? q_base[field] - Q_W'(1) : q_min[field];
      end else if (q_up[field]) begin
        q_new[field] = (q_base[field] < q_max[field]) ? q_base[field] + Q_W'(1) : q_max[field];
      end else begin
        q_new[field] = q_base[field];
      end

      if (last_known[field] && !lower[field] && !raise[field]) begin
        run_new[field] = run_inc[field][RUN_W-1:0];
      end else begin
        run_new[field] = '0;
      end
    end
  end

  // ==========================================================================
  // Step state
  // ==========================================================================

  // A load takes priority over a lane update. The two cannot meet, because
  // decisions and commits land outside the error stream.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int field = 0; field < FIELDS; field++) begin
          state_q[lane][field]     <= GEAR_RESET.step[field].q_init;
          state_down[lane][field]  <= 1'b0;
          state_known[lane][field] <= 1'b0;
          state_run[lane][field]   <= '0;
        end
      end
    end else if (load) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int field = 0; field < FIELDS; field++) begin
          state_q[lane][field]     <= q_load[field];
          state_known[lane][field] <= 1'b0;
          state_run[lane][field]   <= '0;
        end
      end
    end else begin
      for (int field = 0; field < FIELDS; field++) begin
        if (update[field]) begin
          state_q[err.lane][field]     <= q_new[field];
          state_down[err.lane][field]  <= move_down[field];
          state_known[err.lane][field] <= 1'b1;
          state_run[err.lane][field]   <= run_new[field];
        end
      end
    end
  end

  // ==========================================================================
  // Stage 1 registers
  // ==========================================================================

  logic              s1_valid;
  logic              s1_write;
  logic              s1_last;
  logic [LANE_W-1:0] s1_lane;
  logic              s1_skip  [FIELDS];
  logic              s1_down  [FIELDS];
  logic [   Q_W-1:0] s1_q     [FIELDS];
  logic [GRAD_W-1:0] s1_size  [FIELDS];
  logic [ POS_W-1:0] s1_lead  [FIELDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_write <= 1'b0;
      s1_last  <= 1'b0;
    end else begin
      s1_valid <= err.valid;
      s1_write <= err.valid && qualified;
      s1_last  <= err.valid && err.last;
    end
  end

  always_ff @(posedge clk) begin
    s1_lane <= err.lane;
    for (int field = 0; field < FIELDS; field++) begin
      s1_skip[field] <= skip[field];
      s1_down[field] <= move_down[field];
      s1_q[field]    <= q_new[field];
      s1_size[field] <= error_size[field];
      s1_lead[field] <= lead[field];
    end
  end

  // ==========================================================================
  // Step size (stage 2)
  // ==========================================================================

  // Exponents are signed: lead - q' - r spans -62 to 66.
  raw_exp_t                q           [FIELDS];
  raw_exp_t                cap_shift   [FIELDS];
  raw_exp_t                cap         [FIELDS];
  raw_exp_t                free        [FIELDS];
  raw_exp_t                power_raw   [FIELDS];
  logic     [   EXP_W-1:0] power_exp   [FIELDS];
  raw_exp_t                amount      [FIELDS];
  raw_exp_t                top         [FIELDS];
  logic     [AMOUNT_W-1:0] amount_size [FIELDS];
  logic     [  SIZE_W-1:0] scaled      [FIELDS];
  logic     [  SIZE_W-1:0] proportional[FIELDS];
  logic     [  SIZE_W-1:0] size_next   [FIELDS];

  always_comb begin
    for (int field = 0; field < FIELDS; field++) begin
      q[field] = raw_exp_t'(s1_q[field]);
      if (field == chg_pkg::FIELD_K) begin
        cap_shift[field] = raw_exp_t'(K_CAP_SHIFT);
      end else begin
        cap_shift[field] = raw_exp_t'($signed(shift[field]));
      end

      // sign mode: 2^min(q', Lz(trunc(abs(e), r))), and Lz of a value below
      // one is 0, so the cap is max(L(abs(e)) - r, 0)
      cap[field] = raw_exp_t'(s1_lead[field]) - cap_shift[field];
      if (cap[field] < 0) begin
        cap[field] = '0;
      end

      // e_s sees smooth skew patterns far weaker than the alternating one,
      // so the cap of S only acts on steps that grew above the gear's start
      free[field] = raw_exp_t'(q_free[field]);
      if (field == chg_pkg::FIELD_S && cap[field] < free[field]) begin
        cap[field] = free[field];
      end

      if (magnitude) begin
        power_raw[field] = raw_exp_t'(s1_lead[field]) - q[field];
      end else begin
        power_raw[field] = (q[field] < cap[field]) ? q[field] : cap[field];
      end

      if (power_raw[field] < 0) begin
        power_exp[field] = '0;
      end else if (power_raw[field] > raw_exp_t'(EXP_MAX)) begin
        power_exp[field] = EXP_W'(EXP_MAX);
      end else begin
        power_exp[field] = EXP_W'(power_raw[field]);
      end

      // magnitude mode of G, S and B: trunc(abs(e), q' + r) within 1 to
      // 2^(C-2), whose leading one lies at L(abs(e)) - q' - r
      amount[field] = q[field] + cap_shift[field];
      top[field]    = raw_exp_t'(s1_lead[field]) - amount[field];
      if (amount[field] < 0) begin
        amount_size[field] = AMOUNT_W'(-amount[field]);
        scaled[field]      = SIZE_W'(s1_size[field]) << amount_size[field];
      end else begin
        amount_size[field] = AMOUNT_W'(amount[field]);
        scaled[field]      = SIZE_W'(s1_size[field] >> amount_size[field]);
      end
      if (top[field] >= raw_exp_t'(EXP_MAX)) begin
        proportional[field] = SIZE_TOP;
      end else if (top[field] < 0) begin
        proportional[field] = SIZE_W'(1);
      end else begin
        proportional[field] = scaled[field];
      end

      if (magnitude && field != chg_pkg::FIELD_K) begin
        size_next[field] = proportional[field];
      end else begin
        size_next[field] = SIZE_W'(1) << power_exp[field];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
      step_write <= 1'b0;
      step_last  <= 1'b0;
    end else begin
      step_valid <= s1_valid;
      step_write <= s1_write;
      step_last  <= s1_last;
    end
  end

  always_ff @(posedge clk) begin
    step_lane <= s1_lane;
    for (int field = 0; field < FIELDS; field++) begin
      step_skip[field] <= s1_skip[field];
      step_down[field] <= s1_down[field];
      step_size[field] <= size_next[field];
    end
  end

  // fields that only other units use
  logic unused_fields;

  assign unused_fields = ^shift[chg_pkg::FIELD_K];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic check_off;

  assign check_off = !rst_n;

  a_load_quiet :
  assert property (@(posedge clk) disable iff (check_off) load |-> !err.valid)
  else $error("chg_adapt_step: step state loaded during the error stream");

  for (genvar field = 0; field < FIELDS; field++) begin : g_check
    a_q_floor :
    assert property (@(posedge clk) disable iff (check_off)
                     update[field] && lower[field] |-> q_new[field] >= q_min[field])
    else $error("chg_adapt_step: q below its floor after a lower step");

    a_q_ceiling :
    assert property (@(posedge clk) disable iff (check_off)
                     update[field] && raise[field] |-> q_new[field] <= q_max[field])
    else $error("chg_adapt_step: q above its ceiling after a raise");

    a_q_bounds :
    assert property (@(posedge clk) disable iff (check_off)
                     update[field]
                     && q_old[field] >= q_min[field]
                     && q_old[field] <= q_max[field]
                     |-> q_new[field] >= q_min[field]
                      && q_new[field] <= q_max[field])
    else $error("chg_adapt_step: q left the gear bounds");

    a_lead_found :
    assert property (@(posedge clk) disable iff (check_off)
                     err.valid && !skip[field] |-> lead_found[field])
    else $error("chg_adapt_step: zero error taken as a move");

    a_size_range :
    assert property (@(posedge clk) disable iff (check_off)
                     step_valid && !step_skip[field]
                     |-> step_size[field] != '0 && step_size[field] <= SIZE_TOP)
    else $error("chg_adapt_step: step outside 1 to 2^(C-2)");

    a_size_power :
    assert property (@(posedge clk) disable iff (check_off)
                     step_valid && !step_skip[field] && !(magnitude && field != chg_pkg::FIELD_K)
                     |-> $onehot(
        step_size[field]
    ))
    else $error("chg_adapt_step: sign-mode step not a power of two");

    // the truncated error below the top step is exact, never a bit short
    a_scaled_exact :
    assert property (@(posedge clk) disable iff (check_off)
                     s1_valid && amount[field] < 0 && top[field] >= 0
                     && top[field] < raw_exp_t'(EXP_MAX)
                     |-> (GRAD_W + 32)'(s1_size[field]) << amount_size[field]
                      == (GRAD_W + 32)'(scaled[field]))
    else $error("chg_adapt_step: left-shifted step lost its top bits");
  end
`endif

endmodule
