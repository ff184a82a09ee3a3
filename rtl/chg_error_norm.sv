// ============================================================================
// chg_error_norm.sv : normalizing shifter with symmetric saturation
// ============================================================================

module chg_error_norm #(
    parameter chg_pkg::chg_cfg_t CFG      = chg_pkg::CFG_DEFAULT,
    parameter type               value_t  = logic,
    parameter type               amount_t = logic
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  in_valid,
    input  value_t                                value,
    input  amount_t                               amount,
    input  logic                                  zero,
    output logic                                  out_valid,
    output logic signed [chg_pkg::err_w(CFG)-1:0] result
);

  localparam int VALUE_W = $bits(value_t);
  localparam int EF = chg_pkg::err_frac(CFG);
  localparam int EW = chg_pkg::err_w(CFG);
  localparam int SHIFT_W = VALUE_W + EF;
  localparam int AMOUNT_W = $bits(amount_t);
  localparam int LATENCY = 3;

  localparam logic [EW-2:0] LIMIT = '1;

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[LATENCY-1];

  // ==========================================================================
  // Datapath
  // ==========================================================================

  // sat(trunc(value, amount - EF)), or zero on request

  // magnitude
  logic [ VALUE_W-1:0] magnitude_q;
  logic                negative_q;
  logic [AMOUNT_W-1:0] amount_q;
  logic                zero_q;

  always_ff @(posedge clk) begin
    magnitude_q <= value[VALUE_W-1] ? VALUE_W'(-value) : VALUE_W'(value);
    negative_q  <= value[VALUE_W-1];
    amount_q    <= amount;
    zero_q      <= zero;
  end

  // The magnitude is placed EF bits up so that one right shift covers both
  // directions of trunc(), because amount - EF is never below -EF.
  logic [SHIFT_W-1:0] shifted;
  logic               over;

  assign shifted = {magnitude_q, {EF{1'b0}}} >> amount_q;
  assign over    = |shifted[SHIFT_W-1:EW-1];

  // shift and clip
  logic [EW-2:0] level_q;
  logic          sign_q;

  always_ff @(posedge clk) begin
    if (zero_q) begin
      level_q <= '0;
    end else if (over) begin
      level_q <= LIMIT;
    end else begin
      level_q <= shifted[EW-2:0];
    end
    sign_q <= negative_q;
  end

  // sign
  logic signed [EW-1:0] result_q;

  always_ff @(posedge clk) begin
    result_q <= sign_q ? -$signed({1'b0, level_q}) : $signed({1'b0, level_q});
  end

  assign result = result_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in disable iff as a synchronous use
  // of it, so the checks are disabled through a copy.
  logic check_off;

  assign check_off = !rst_n;

  a_latency :
  assert property (@(posedge clk) disable iff (check_off) in_valid |-> ##LATENCY out_valid)
  else $error("chg_error_norm: out_valid missing after in_valid");

  a_no_stray :
  assert property (@(posedge clk) disable iff (check_off) out_valid |-> $past(in_valid, LATENCY))
  else $error("chg_error_norm: out_valid without in_valid");

  localparam logic signed [EW-1:0] RESULT_MIN = {1'b1, {(EW - 1) {1'b0}}};

  a_symmetric :
  assert property (@(posedge clk) disable iff (check_off) out_valid |-> result != RESULT_MIN)
  else $error("chg_error_norm: result outside the symmetric range");

  a_zero :
  assert property (@(posedge clk) disable iff (check_off) out_valid && $past(
      zero, LATENCY
  ) |-> result == '0)
  else $error("chg_error_norm: zero request not applied");
`endif

endmodule
