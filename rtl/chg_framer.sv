// ============================================================================
// chg_framer.sv : input register, neighbor window and block sequencer
// ============================================================================

module chg_framer #(
    parameter chg_pkg::chg_cfg_t CFG        = chg_pkg::CFG_DEFAULT,
    parameter type               win_t      = logic,
    parameter type               blk_info_t = logic
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                adc_valid,
    input  logic      [CFG.lanes*CFG.width-1:0] adc_data,
    input  logic      [          CFG.lanes-1:0] adc_ovr,
    input  logic                                enable,      // adaptation enable, per block
    input  logic      [   chg_pkg::SHIFT_W-1:0] block_log2,  // gear's n, per block
    input  logic      [          CFG.lanes-1:0] ovr_clear,   // W1C of ovr_sticky
    output win_t                                win,         // D1 window
    output logic                                blk_issue,   // block start at D0 this clock
    output blk_info_t                           blk_info,    // attributes of the current block
    output logic      [          CFG.lanes-1:0] ovr_sticky,
    output logic                                ovr_event,   // valid D0 word with overrange
    output logic                                gap_event    // invalid word after a valid one
);

  import chg_pkg::*;

  localparam int LANES = CFG.lanes;
  localparam int W = CFG.width;
  localparam int POSITION_W = BLOCK_LOG2_MAX;
  localparam int GUARD_W = $clog2(GUARD_WORDS);

  localparam logic [SHIFT_W-1:0] LOG2_MIN = SHIFT_W'(BLOCK_LOG2_MIN);
  localparam logic [SHIFT_W-1:0] LOG2_MAX = SHIFT_W'(BLOCK_LOG2_MAX);
  localparam logic [SHIFT_W-1:0] LOG2_RESET = SHIFT_W'(ACQ_BLOCK_LOG2_RESET);
  localparam logic [GUARD_W-1:0] GUARD_LAST = GUARD_W'(GUARD_WORDS - 1);

  // ==========================================================================
  // Block sequencer
  // ==========================================================================

  // The sequencer state describes the word on the converter port, which the
  // next edge loads into D0.
  logic                  at_start;
  logic                  in_guard;
  logic [POSITION_W-1:0] position;
  logic [POSITION_W-1:0] window_last;
  logic [   SHIFT_W-1:0] log2_limited;

  always_comb begin
    if (block_log2 < LOG2_MIN) begin
      log2_limited = LOG2_MIN;
    end else if (block_log2 > LOG2_MAX) begin
      log2_limited = LOG2_MAX;
    end else begin
      log2_limited = block_log2;
    end
  end

  // The window of a block holds at least 2^8 words, so the first word is
  // never the last one and window_last is only compared from word 1 on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_start            <= 1'b1;
      in_guard            <= 1'b0;
      position            <= '0;
      window_last         <= ~({POSITION_W{1'b1}} << LOG2_RESET);
      blk_info.enabled    <= 1'b0;
      blk_info.block_log2 <= LOG2_RESET;
    end else if (at_start) begin
      at_start            <= 1'b0;
      position            <= POSITION_W'(1);
      window_last         <= ~({POSITION_W{1'b1}} << log2_limited);
      blk_info.enabled    <= enable;
      blk_info.block_log2 <= log2_limited;
    end else if (!in_guard) begin
      if (position == window_last) begin
        in_guard <= 1'b1;
        position <= '0;
      end else begin
        position <= position + POSITION_W'(1);
      end
    end else begin
      if (position[GUARD_W-1:0] == GUARD_LAST) begin
        at_start <= 1'b1;
        in_guard <= 1'b0;
        position <= '0;
      end else begin
        position <= position + POSITION_W'(1);
      end
    end
  end

  // ==========================================================================
  // D0 input register
  // ==========================================================================

  logic                    d0_valid;
  logic                    d0_blk_start;
  logic                    d0_acc;
  logic [LANES-1:0]        d0_ovr;
  logic [LANES-1:0][W-1:0] d0_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d0_valid     <= 1'b0;
      d0_blk_start <= 1'b0;
      d0_acc       <= 1'b0;
      d0_ovr       <= '0;
      d0_data      <= '0;
    end else begin
      d0_valid     <= adc_valid;
      d0_blk_start <= at_start;
      d0_acc       <= !in_guard;
      d0_ovr       <= adc_valid ? adc_ovr : '0;
      d0_data      <= adc_valid ? adc_data : '0;
    end
  end

  // ==========================================================================
  // D1 window register
  // ==========================================================================

  logic                    d1_valid;
  logic                    d1_blk_start;
  logic                    d1_acc;
  logic [LANES-1:0]        d1_ovr;
  logic [LANES-1:0][W-1:0] d1_data;
  logic [    W-1:0]        d1_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid     <= 1'b0;
      d1_blk_start <= 1'b0;
      d1_acc       <= 1'b0;
      d1_ovr       <= '0;
      d1_data      <= '0;
      d1_prev      <= '0;
    end else begin
      d1_valid     <= d0_valid;
      d1_blk_start <= d0_blk_start;
      d1_acc       <= d0_acc;
      d1_ovr       <= d0_ovr;
      d1_data      <= d0_data;
      d1_prev      <= d1_data[LANES-1];
    end
  end

  assign win.valid     = d1_valid;
  assign win.blk_start = d1_blk_start;
  assign win.acc       = d1_acc;
  assign win.ovr       = d1_ovr;
  assign win.prev      = d1_prev;
  assign win.cur       = d1_data;
  assign win.next      = d0_data[0];

  // ==========================================================================
  // Overrange and stream events
  // ==========================================================================

  // An overrange at the edge of its clear wins, so the set term is ORed last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovr_sticky <= '0;
    end else begin
      ovr_sticky <= (ovr_sticky & ~ovr_clear) | d0_ovr;
    end
  end

  assign ovr_event = d0_valid && (|d0_ovr);
  assign gap_event = !d0_valid && d1_valid;
  assign blk_issue = d0_blk_start;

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

  // reference index of the D0 word within its block
  logic               check_loaded;
  logic [COUNT_W-1:0] check_index;
  logic [COUNT_W-1:0] check_window;

  assign check_window = COUNT_W'(1) << blk_info.block_log2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_loaded <= 1'b0;
      check_index  <= '0;
    end else begin
      check_loaded <= 1'b1;
      if (!check_loaded) begin
        check_index <= '0;
      end else if (check_index == check_window + COUNT_W'(GUARD_WORDS - 1)) begin
        check_index <= '0;
      end else begin
        check_index <= check_index + COUNT_W'(1);
      end
    end
  end

  a_start_at_index_zero :
  assert property (d0_blk_start == (check_loaded && check_index == '0))
  else $error("chg_framer: blk_start on a word whose index is not 0");

  a_acc_in_window :
  assert property (d0_acc == (check_loaded && check_index < check_window))
  else $error("chg_framer: acc tag outside the first 2^n words");

  a_acc_contiguous :
  assert property ($rose(d0_acc) |-> d0_blk_start)
  else $error("chg_framer: acc words not contiguous");

  a_start_is_acc :
  assert property (d0_blk_start |-> d0_acc)
  else $error("chg_framer: block start outside the window");

  a_info_held :
  assert property (!$stable(blk_info) |-> blk_issue)
  else $error("chg_framer: block attributes changed mid-block");

  a_log2_limited :
  assert property (blk_info.block_log2 >= LOG2_MIN && blk_info.block_log2 <= LOG2_MAX)
  else $error("chg_framer: block length out of range");

  a_invalid_zeroed :
  assert property (!d0_valid |-> d0_data == '0 && d0_ovr == '0)
  else $error("chg_framer: invalid word not zeroed");

  a_window_prev :
  assert property (check_loaded |-> win.prev == $past(d1_data[LANES-1]))
  else $error("chg_framer: window prev is not the last lane of the previous word");
`endif

endmodule
