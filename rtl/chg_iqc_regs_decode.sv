// ============================================================================
// chg_iqc_regs_decode.sv : APB address decode of the I/Q corrector
// ============================================================================

module chg_iqc_regs_decode #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG = chg_iqc_pkg::CFG_SELECTED
) (
    input  logic                                                    clk,
    input  logic                      [chg_iqc_pkg::APB_ADDR_W-1:0] paddr,
    output chg_iqc_regs_pkg::decode_t                               decode_q
);

  import chg_iqc_pkg::*;
  import chg_iqc_regs_pkg::*;

  localparam int TAPS = CFG.taps;
  localparam int FIELDS = num_fields(CFG);

  function automatic logic in_window(logic [APB_ADDR_W-1:0] addr, logic [APB_ADDR_W-1:0] base,
                                     int span_log2);
    return (addr >> span_log2) == (base >> span_log2);
  endfunction

  function automatic logic [WORD_W-1:0] window_word(logic [APB_ADDR_W-1:0] addr, int span_log2);
    logic [APB_ADDR_W-1:0] mask;
    mask = (APB_ADDR_W'(1) << span_log2) - APB_ADDR_W'(1);
    return WORD_W'((addr & mask) >> WORD_LSB);
  endfunction

  // ==========================================================================
  // Windows and words
  // ==========================================================================

  decode_t decode;
  logic    gear_acq_hit;
  logic    gear_trk_hit;

  assign gear_acq_hit = in_window(paddr, ADDR_GEAR_ACQ, GEAR_SPAN_LOG2);
  assign gear_trk_hit = in_window(paddr, ADDR_GEAR_TRK, GEAR_SPAN_LOG2);

  always_comb begin
    decode = '0;
    if (paddr[WORD_LSB-1:0] == '0) begin
      unique case (paddr)
        ADDR_ID:         decode.sel = SEL_ID;
        ADDR_CONFIG:     decode.sel = SEL_CONFIG;
        ADDR_TIMING:     decode.sel = SEL_TIMING;
        ADDR_CTRL:       decode.sel = SEL_CTRL;
        ADDR_STATUS:     decode.sel = SEL_STATUS;
        ADDR_IRQ_STATUS: decode.sel = SEL_IRQ_STATUS;
        ADDR_IRQ_ENABLE: decode.sel = SEL_IRQ_ENABLE;
        ADDR_OVR_STICKY: decode.sel = SEL_OVR_STICKY;
        ADDR_VERDICT:    decode.sel = SEL_VERDICT;
        ADDR_METRIC:     decode.sel = SEL_METRIC;
        ADDR_QUAL:       decode.sel = SEL_QUAL;
        ADDR_CLIP_LIMIT: decode.sel = SEL_CLIP_LIMIT;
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
            decode.sel  = SEL_CLAMP;
          end else if (in_window(paddr, ADDR_CLAMP_FORCE, CLAMP_SPAN_LOG2)) begin
            decode.word = window_word(paddr, CLAMP_SPAN_LOG2);
            decode.sel  = SEL_CLAMP_FORCE;
          end else if (in_window(paddr, ADDR_STAT_BLOCK, STAT_BLOCK_SPAN_LOG2)) begin
            decode.word = window_word(paddr, STAT_BLOCK_SPAN_LOG2);
            if (decode.word < WORD_W'(STAT_BLOCK_WORDS)) decode.sel = SEL_STAT_BLOCK;
          end else if (in_window(paddr, ADDR_STAT_LAG, STAT_LAG_WINDOW_LOG2)) begin
            decode.word = window_word(paddr, STAT_LAG_SPAN_LOG2);
            decode.lag  = paddr[STAT_LAG_SPAN_LOG2+:LAG_W];
            if ({1'b0, decode.lag} < (LAG_W + 1)'(TAPS)) decode.sel = SEL_STAT_LAG;
          end else if (in_window(paddr, ADDR_ECONST, ECONST_SPAN_LOG2)) begin
            decode.word = window_word(paddr, ECONST_SPAN_LOG2);
            decode.sel  = SEL_ECONST;
          end else begin
            decode.word = window_word(paddr, BANK_SPAN_LOG2);
            if ({1'b0, decode.word} < (WORD_W + 1)'(FIELDS)) begin
              if (in_window(paddr, ADDR_BANK_ACTIVE, BANK_SPAN_LOG2)) begin
                decode.sel = SEL_BANK_ACTIVE;
              end else if (in_window(paddr, ADDR_BANK_SHADOW, BANK_SPAN_LOG2)) begin
                decode.sel = SEL_BANK_SHADOW;
              end else if (in_window(paddr, ADDR_BANK_GOOD, BANK_SPAN_LOG2)) begin
                decode.sel = SEL_BANK_GOOD;
              end
            end
          end
        end
      endcase
    end
    decode.writable = decode.sel inside {SEL_CTRL, SEL_IRQ_STATUS, SEL_IRQ_ENABLE, SEL_OVR_STICKY,
                                         SEL_QUAL, SEL_CLIP_LIMIT, SEL_GEAR, SEL_CLAMP,
                                         SEL_BANK_SHADOW};
  end

  // The decode is loaded every cycle and has no reset. APB holds paddr from
  // the setup cycle to the end of the transfer, so the access phase sees the
  // decode of its own address, also when the setup cycle fell in reset.
  always_ff @(posedge clk) begin
    decode_q <= decode;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  always_comb begin
    if (decode.sel != SEL_NONE) begin
      assert (paddr[WORD_LSB-1:0] == '0)
      else $error("chg_iqc_regs_decode: unaligned address mapped");
    end
    if (decode.sel == SEL_STAT_LAG) begin
      assert ({1'b0, decode.lag} < (LAG_W + 1)'(TAPS))
      else $error("chg_iqc_regs_decode: lag past the build's taps mapped");
    end
    if (decode.sel inside {SEL_BANK_ACTIVE, SEL_BANK_SHADOW, SEL_BANK_GOOD}) begin
      assert ({1'b0, decode.word} < (WORD_W + 1)'(FIELDS))
      else $error("chg_iqc_regs_decode: bank word past the build's fields mapped");
    end
    if (decode.sel == SEL_GEAR) begin
      assert (decode.word < WORD_W'(GEAR_WORDS))
      else $error("chg_iqc_regs_decode: unused gear word mapped");
    end
  end
`endif

endmodule
