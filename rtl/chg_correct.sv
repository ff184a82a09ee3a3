// ============================================================================
// chg_correct.sv : per-lane correction pipeline and swap point
// ============================================================================

module chg_correct #(
    parameter chg_pkg::chg_cfg_t CFG    = chg_pkg::CFG_DEFAULT,
    parameter type               win_t  = logic,
    parameter type               out_t  = logic,
    parameter type               bank_t = logic
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  win_t                  win,
    input  bank_t                 active,
    output logic                  swap_point,  // block's first word enters D2 next
    output out_t                  out,         // D7, stream and statistics
    output logic  [CFG.lanes-1:0] user         // D7, stream tuser
);

  `include "chg_types.svh"

  localparam int LANES = CFG.lanes;
  localparam int W = CFG.width;
  localparam int TAG_STAGES = 6;  // D2 to D7

  typedef struct packed {
    logic             valid;
    logic             blk_start;
    logic             acc;
    logic [LANES-1:0] ovr;
  } tag_t;

  // ==========================================================================
  // Swap point
  // ==========================================================================

  assign swap_point = win.blk_start;

  // ==========================================================================
  // Tags alongside the filters
  // ==========================================================================

  tag_t                  tag_in;
  tag_t [TAG_STAGES-1:0] tag_pipe;
  tag_t                  tag_d7;

  assign tag_in.valid     = win.valid;
  assign tag_in.blk_start = win.blk_start;
  assign tag_in.acc       = win.acc;
  assign tag_in.ovr       = win.ovr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_pipe <= '0;
    end else begin
      tag_pipe <= {tag_pipe[TAG_STAGES-2:0], tag_in};
    end
  end

  assign tag_d7 = tag_pipe[TAG_STAGES-1];

  // ==========================================================================
  // Lane filters
  // ==========================================================================

  // full-rate order: previous word's last lane, the word, next word's lane 0
  logic [LANES+1:0][W-1:0] samples;
  logic [LANES-1:0][W-1:0] lane_y;
  logic [LANES-1:0]        lane_sat;

  assign samples = {win.next, win.cur, win.prev};

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    chg_lane_fir #(
        .CFG   (CFG),
        .coef_t(chg_coef_t)
    ) u_fir (
        .clk   (clk),
        .rst_n (rst_n),
        .x_prev(samples[lane]),
        .x_cur (samples[lane+1]),
        .x_next(samples[lane+2]),
        .coef  (active[lane]),
        .valid (tag_pipe[TAG_STAGES-2].valid),
        .ovr   (tag_pipe[TAG_STAGES-2].ovr[lane]),
        .y     (lane_y[lane]),
        .sat   (lane_sat[lane]),
        .user  (user[lane])
    );
  end

  // ==========================================================================
  // D7 output
  // ==========================================================================

  // The lane filters clear an invalid word at their D7 flops, and its
  // overrange bits were already cleared at D0.
  assign out.valid     = tag_d7.valid;
  assign out.blk_start = tag_d7.blk_start;
  assign out.acc       = tag_d7.acc;
  assign out.ovr       = tag_d7.ovr;
  assign out.sat       = lane_sat;
  assign out.y         = lane_y;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in disable iff as a synchronous use
  // of it, so the checks are disabled through a copy.
  logic check_off;

  assign check_off = !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (check_off);

  // $past would reach back before reset for the first words
  logic [2:0] check_edges;
  logic       check_settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_edges <= '0;
    end else if (!check_settled) begin
      check_edges <= check_edges + 3'd1;
    end
  end

  assign check_settled = (check_edges == 3'(TAG_STAGES));

  a_invalid_quiet :
  assert property (!out.valid |-> out.sat == '0 && out.ovr == '0 && out.y == '0)
  else $error("chg_correct: invalid word with a flag or sample");

  a_valid_aligned :
  assert property (check_settled |-> out.valid == $past(win.valid, TAG_STAGES))
  else $error("chg_correct: valid tag not aligned with the samples");

  a_start_aligned :
  assert property (check_settled |-> out.blk_start == $past(win.blk_start, TAG_STAGES))
  else $error("chg_correct: block start tag misaligned");

  a_acc_aligned :
  assert property (check_settled |-> out.acc == $past(win.acc, TAG_STAGES))
  else $error("chg_correct: window tag misaligned");

  a_user_flags :
  assert property (user == (out.ovr | out.sat))
  else $error("chg_correct: tuser differs from overrange or saturation");

  a_ovr_aligned :
  assert property (check_settled && out.valid |-> out.ovr == $past(win.ovr, TAG_STAGES))
  else $error("chg_correct: overrange tag misaligned");

  // The lanes take their D3 products from the active bank on the edge that
  // moves the word out of D2, so the bank seen with the first word in D2 is
  // the image of the whole block.
  bank_t check_image;
  logic  check_image_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_image       <= '0;
      check_image_known <= 1'b0;
    end else if (tag_pipe[0].blk_start) begin
      check_image       <= active;
      check_image_known <= 1'b1;
    end
  end

  a_block_one_image :
  assert property (check_image_known && tag_pipe[0].valid && !tag_pipe[0].blk_start
                   |-> active == check_image)
  else $error("chg_correct: bank image changed inside a block");
`endif

endmodule
