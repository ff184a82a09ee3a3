// ============================================================================
// chg_regs_decode.sv : APB address decode of the register map
// ============================================================================

module chg_regs_decode #(
    parameter chg_pkg::chg_cfg_t CFG      = chg_pkg::CFG_DEFAULT,
    parameter type               decode_t = logic
) (
    input  logic                              clk,
    input  logic    [chg_pkg::APB_ADDR_W-1:0] paddr,
    output decode_t                           decode_q
);

  import chg_pkg::*;
  import chg_regs_pkg::*;

  localparam int LANES = CFG.lanes;
  localparam int LANE_W = lane_bits(CFG);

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

  // ==========================================================================
  // Windows and words
  // ==========================================================================

  decode_t                   decode;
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

endmodule
