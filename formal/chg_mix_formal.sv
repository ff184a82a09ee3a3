// ============================================================================
// chg_mix_formal.sv : proof harness of one bank image per word
// ============================================================================

// Ports are declared in the body because their types come from
// chg_types.svh, which must be included after the build is chosen.
module chg_mix_formal (
    clk,
    rst_n,
    win,
    sw_wr,
    commit,
    clamp_staged,
    eng_wr,
    eng_swap_req,
    copy_good,
    revert
);

  import chg_pkg::*;

  // Lanes of 4 bits and coefficients of 6 keep the multipliers small enough
  // for the solver, and every field and lane still has its own bits.
  localparam chg_cfg_t CFG = '{lanes: 2, width: 4, coef_w: 6};

  `include "chg_types.svh"

  localparam int LANES = CFG.lanes;
  localparam int W = CFG.width;
  localparam int C = CFG.coef_w;
  localparam int OUTER_W = W + 1;
  localparam int CENTER_W = C + W;
  localparam int PRODUCT_W = C + OUTER_W;

  input logic          clk;
  input logic          rst_n;
  input chg_win_t      win;
  input chg_field_wr_t sw_wr;
  input logic          commit;
  input chg_clamp_t    clamp_staged;
  input chg_lane_wr_t  eng_wr;
  input logic          eng_swap_req;
  input logic          copy_good;
  input logic          revert;

  // ==========================================================================
  // Units under proof
  // ==========================================================================

  logic     swap_point;
  chg_out_t out;

  `include "chg_bank_unit.svh"

  chg_correct #(
      .CFG   (CFG),
      .win_t (chg_win_t),
      .out_t (chg_out_t),
      .bank_t(chg_bank_t)
  ) u_correct (
      .clk       (clk),
      .rst_n     (rst_n),
      .win       (win),
      .active    (active),
      .swap_point(swap_point),
      .out       (out)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The window is left free, block starts included, so a swap can land on
  // any word and with any words of the old image still in the filters.
  `include "chg_bank_env.svh"

  // ==========================================================================
  // Bank generations
  // ==========================================================================

  // The generation counts landed swaps. Each image is kept from the cycle
  // after its swap. Two generations can be in the filters at once, and four
  // slots leave the older one in place.
  logic       swap_now;
  logic [1:0] generation;
  logic [1:0] generation_next;
  logic [1:0] block_generation;
  chg_bank_t  image[4];

  assign swap_now        = win.blk_start && swap_pending;
  assign generation_next = generation + 2'(swap_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation       <= '0;
      block_generation <= '0;
      image            <= '{default: '0};
    end else begin
      generation <= generation_next;
      if (win.blk_start) begin
        block_generation <= generation_next;
      end
      if (swap_done) begin
        image[generation] <= active;
      end
    end
  end

  // ==========================================================================
  // Words and their generation, D1 to D3
  // ==========================================================================

  typedef struct packed {
    logic                         valid;
    logic [1:0]                   generation;
    logic signed [W-1:0]          prev;
    logic signed [W-1:0]          cur;
    logic signed [W-1:0]          next;
    logic [LANES-1:0][W-1:0]      samples;
  } word_t;

  logic [LANES+1:0][W-1:0] samples;
  word_t                   word_d1;
  word_t                   word_d2;
  word_t                   word_d3;

  assign samples = {win.next, win.cur, win.prev};

  always_comb begin
    word_d1.valid      = win.valid;
    word_d1.generation = win.blk_start ? generation_next : block_generation;
    word_d1.prev       = win.prev;
    word_d1.cur        = win.cur[0];
    word_d1.next       = win.next;
    word_d1.samples    = win.cur;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_d2 <= '0;
      word_d3 <= '0;
    end else begin
      word_d2 <= word_d1;
      word_d3 <= word_d2;
    end
  end

  // ==========================================================================
  // Lane products of each word
  // ==========================================================================

  logic [LANES+1:0][W-1:0] samples_d3;
  chg_bank_t               word_image;

  assign samples_d3 = {word_d3.next, word_d3.samples, word_d3.prev};
  assign word_image = image[word_d3.generation];

  // Products are formed at the widths of chg_lane_fir.
  function automatic logic lane_matches(chg_coef_t coef, logic signed [W-1:0] x_prev,
                                        logic signed [W-1:0] x_cur, logic signed [W-1:0] x_next,
                                        logic signed [CENTER_W-1:0] center,
                                        logic signed [PRODUCT_W-1:0] skew,
                                        logic signed [PRODUCT_W-1:0] band,
                                        logic signed [C-1:0] offset);
    logic signed [OUTER_W-1:0] diff;
    logic signed [OUTER_W-1:0] sum;
    diff = OUTER_W'(x_next) - OUTER_W'(x_prev);
    sum  = OUTER_W'(x_next) + OUTER_W'(x_prev);
    return center == CENTER_W'(coef.g) * CENTER_W'(x_cur)
        && skew == PRODUCT_W'(coef.s) * PRODUCT_W'(diff)
        && band == PRODUCT_W'(coef.b) * PRODUCT_W'(sum)
        && offset == coef.k;
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    logic lane_ok;

    assign lane_ok = lane_matches(word_image[lane], samples_d3[lane], samples_d3[lane+1],
                                  samples_d3[lane+2], u_correct.g_lane[lane].u_fir.center_d3,
                                  u_correct.g_lane[lane].u_fir.skew_d3,
                                  u_correct.g_lane[lane].u_fir.band_d3,
                                  u_correct.g_lane[lane].u_fir.offset_d3);

    always_comb begin
      f_lane_reads_word_image : assert (!word_d3.valid || lane_ok);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  logic revert_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      revert_seen <= 1'b0;
    end else if (swap_done) begin
      revert_seen <= 1'b0;
    end else if (revert) begin
      revert_seen <= 1'b1;
    end
  end

  // Without these the induction step starts from slots that no swap wrote.
  always_comb begin
    f_block_generation : assert (block_generation == generation);

    f_image_current : assert (swap_done || image[generation] == active);

    f_commit_within_swap : assert (!commit_pending || swap_pending);
  end

  always_comb begin
    c_old_word_after_swap : cover (word_d3.valid && word_d3.generation != generation && active != word_image);

    c_old_word_after_commit : cover (word_d3.valid && word_d3.generation != generation && commit_done);

    c_reverted_image : cover (swap_done && revert_seen && active != image[generation - 2'd1]);
  end

endmodule
