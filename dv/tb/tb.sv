// ============================================================================
// tb.sv : top-level testbench of chg_tiadc
// ============================================================================

module tb #(
  parameter chg_pkg::chg_cfg_t CFG = chg_pkg::CFG_SELECTED
);

  import chg_pkg::*;
  import chg_tb_pkg::*;

`include "chg_types.svh"
`include "chg_model_dpi.svh"

  // ==========================================================================
  // Build figures
  // ==========================================================================

  localparam int L       = CFG.lanes;
  localparam int W       = CFG.width;
  localparam int C       = CFG.coef_w;
  localparam int SLOT    = slot_w(CFG);
  localparam int TF      = tap_frac(CFG);
  localparam int SEQ_LEN = seq_len(CFG);

  localparam int HALF_PERIOD = 5;
  localparam int RING        = 32;
  localparam int SWAP_SETTLE = 2;
  localparam int SNAP_SETTLE = 1;

  // model state selectors
  localparam int STATE_SEQ_BUSY = 0;
  localparam int STATE_GEAR     = 3;

  // snapshot selectors
  localparam int STAT_MEAN        = 0;
  localparam int STAT_POWER       = 1;
  localparam int STAT_PAIR        = 2;
  localparam int STAT_LAG         = 3;
  localparam int STAT_ALT         = 4;
  localparam int STAT_NEAR_SUM    = 5;
  localparam int STAT_WIDE_SUM    = 6;
  localparam int STAT_CLIP_COUNT  = 7;
  localparam int STAT_SAT_COUNT   = 8;
  localparam int STAT_ABORTED     = 9;
  localparam int STAT_ENABLED     = 10;
  localparam int STAT_BLOCK_LOG2  = 11;
  localparam int STAT_FAR         = 12;
  localparam int STAT_FAR_LAG     = 13;

  // STATUS bits
  localparam int STATUS_ENGINE_OWNS    = 0;
  localparam int STATUS_SWAP_PENDING   = 1;
  localparam int STATUS_COMMIT_PENDING = 2;
  localparam int STATUS_GEAR           = 3;
  localparam int STATUS_BLOCK_ENABLED  = 5;

  // CTRL bits
  localparam logic [31:0] CTRL_ENABLE    = 32'h0000_0001;
  localparam logic [31:0] CTRL_MAGNITUDE = 32'h0000_0002;
  localparam logic [31:0] CTRL_COMMIT    = 32'h0000_0100;
  localparam logic [31:0] CTRL_CLEAR     = 32'h0000_0200;

  // ==========================================================================
  // Ports
  // ==========================================================================

  bit                     clk;
  logic                   rst_n = 1'b1;
  logic                   adc_valid;
  logic [L*W-1:0]         adc_data;
  logic [L-1:0]           adc_ovr;
  logic                   m_axis_tvalid;
  logic [L*SLOT-1:0]      m_axis_tdata;
  logic [L-1:0]           m_axis_tuser;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [APB_ADDR_W-1:0]  paddr;
  logic [31:0]            pwdata;
  logic [3:0]             pstrb;
  logic [2:0]             pprot;
  logic [31:0]            prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;

  chg_tiadc #(
    .CFG (CFG)
  ) dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .adc_valid     (adc_valid),
    .adc_data      (adc_data),
    .adc_ovr       (adc_ovr),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tuser  (m_axis_tuser),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pprot         (pprot),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq)
  );

  // ==========================================================================
  // Run state and results
  // ==========================================================================

  typedef enum int {
    CHECK_MODEL = 0,
    CHECK_BLOCK = 1,
    CHECK_REF   = 2,
    CHECK_SPEC  = 3
  } check_kind_e;

  string        test_name;
  string        seed_name;
  int unsigned  seed;
  chandle       model;
  longint       edge_count;
  bit           checking;
  bit           reset_seen;
  int           errors;
  int           max_errors;
  int           checks [4];
  longint       words;
  longint       watchdog_limit;
  bit           finishing;
  bit           trace;

  function automatic string build_name();
    if (CFG == CFG_DEFAULT) return "default";
    return $sformatf("b%0dw%0dc%0d", L, W, C);
  endfunction

  function automatic void report(string message);
    errors++;
    $error("cycle %0d: %s", edge_count, message);
  endfunction

  // one compared value, X and Z included
  function automatic void compare(check_kind_e kind, string what, logic [63:0] expected,
                                  logic [63:0] seen, bit show_hex = 1'b0);
    checks[kind]++;
    if (seen !== expected) begin
      if (show_hex) report($sformatf("%s expected 0x%0h seen 0x%0h", what, expected, seen));
      else report($sformatf("%s expected %0d seen %0d", what, $signed(expected), $signed(seen)));
    end
  endfunction

  function automatic void require(bit condition, string what);
    if (!condition) report($sformatf("test %s: %s", test_name, what));
  endfunction

  // ==========================================================================
  // Clock and model life
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(negedge rst_n) begin
    if (model != null) chg_model_reset(model);
    reset_seen = 1'b1;
    if (trace) $display("time %0t, after edge %0d: rst_n asserted", $time, edge_count);
  end

  always @(posedge rst_n) begin
    if (trace) $display("time %0t, after edge %0d: rst_n released", $time, edge_count);
  end

  // ==========================================================================
  // Coefficient helpers
  // ==========================================================================

  function automatic logic signed [C-1:0] coef_field(chg_coef_t coef, int field);
    case (field)
      FIELD_K: return coef.k;
      FIELD_G: return coef.g;
      FIELD_S: return coef.s;
      default: return coef.b;
    endcase
  endfunction

  function automatic chg_coef_t coef_with(chg_coef_t coef, int field, logic signed [C-1:0] value);
    case (field)
      FIELD_K: coef.k = value;
      FIELD_G: coef.g = value;
      FIELD_S: coef.s = value;
      default: coef.b = value;
    endcase
    return coef;
  endfunction

  function automatic logic signed [C-1:0] saturate(longint value, chg_clamp_field_t limit);
    if (value < longint'(limit.min)) return limit.min;
    if (value > longint'(limit.max)) return limit.max;
    return C'(value);
  endfunction

  function automatic chg_clamp_t clamp_reset();
    chg_clamp_t clamp;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      clamp[f].min = {1'b1, {(C-1){1'b0}}};
      clamp[f].max = {1'b0, {(C-1){1'b1}}};
    end
    return clamp;
  endfunction

  function automatic chg_bank_t bank_saturate(chg_bank_t bank, chg_clamp_t clamp);
    for (int m = 0; m < L; m++) begin
      for (int f = 0; f < NUM_FIELDS; f++) begin
        bank[m] = coef_with(bank[m], f, saturate(longint'(coef_field(bank[m], f)), clamp[f]));
      end
    end
    return bank;
  endfunction

  function automatic string field_name(int field);
    case (field)
      FIELD_K: return "K";
      FIELD_G: return "G";
      FIELD_S: return "S";
      default: return "B";
    endcase
  endfunction

  function automatic string bank_name(int bank);
    case (bank)
      0:       return "active";
      1:       return "shadow";
      default: return "last_good";
    endcase
  endfunction

  function automatic bit [11:0] bank_addr(bit [11:0] base, int lane, int field);
    return base + 12'(16 * lane + 4 * field);
  endfunction

  function automatic bit [11:0] clamp_addr(bit [11:0] base, int field, bit upper);
    return base + 12'(8 * field + 4 * int'(upper));
  endfunction

  function automatic bit [31:0] sext_coef(logic signed [C-1:0] value);
    return 32'(value);
  endfunction

  // ==========================================================================
  // Sampled ports
  // ==========================================================================

  // Every value is taken at the rising edge before the block's flops update,
  // so the inputs are those of the cycle that the edge ends and the outputs
  // are those the block drove during that cycle.
  logic                   s_rst_n;
  logic                   s_valid;
  logic [L*W-1:0]         s_data;
  logic [L-1:0]           s_ovr;
  logic                   s_psel;
  logic                   s_penable;
  logic                   s_pwrite;
  logic [APB_ADDR_W-1:0]  s_paddr;
  logic [31:0]            s_pwdata;
  logic [3:0]             s_pstrb;
  logic                   s_tvalid;
  logic [L*SLOT-1:0]      s_tdata;
  logic [L-1:0]           s_tuser;
  logic [31:0]            s_prdata;
  logic                   s_pready;
  logic                   s_pslverr;
  logic                   s_irq;
  chg_bank_t              s_active;
  chg_bank_t              s_shadow;
  chg_bank_t              s_good;
  chg_clamp_t             s_force;

  function automatic void sample_ports();
    s_rst_n   = rst_n;
    s_valid   = adc_valid;
    s_data    = adc_data;
    s_ovr     = adc_ovr;
    s_psel    = psel;
    s_penable = penable;
    s_pwrite  = pwrite;
    s_paddr   = paddr;
    s_pwdata  = pwdata;
    s_pstrb   = pstrb;
    s_tvalid  = m_axis_tvalid;
    s_tdata   = m_axis_tdata;
    s_tuser   = m_axis_tuser;
    s_prdata  = prdata;
    s_pready  = pready;
    s_pslverr = pslverr;
    s_irq     = irq;
`ifndef CHG_GATE_LEVEL
    s_active  = dut.u_bank.active;
    s_shadow  = dut.u_bank.shadow;
    s_good    = dut.u_bank.last_good;
    s_force   = dut.u_bank.clamp_force;
`endif
  endfunction

  function automatic logic signed [63:0] out_sample(int lane);
    logic signed [SLOT-1:0] slot;
    logic signed [63:0]     value;
    slot  = s_tdata[lane*SLOT +: SLOT];
    value = slot;
    return value;
  endfunction

  function automatic int in_sample(int lane);
    logic signed [W-1:0] value;
    value = s_data[lane*W +: W];
    return int'(value);
  endfunction

  // ==========================================================================
  // Model comparison
  // ==========================================================================

  function automatic void check_outputs();
    int                 tvalid;
    int                 tdata [16];
    int                 tuser;
    int                 model_prdata;
    int                 model_pready;
    int                 model_pslverr;
    int                 model_irq;
    logic signed [63:0] expected;
    chg_model_outputs(model, tvalid, tdata, tuser, model_prdata, model_pready, model_pslverr,
                      model_irq);

    compare(CHECK_MODEL, "m_axis_tvalid", 64'(tvalid), 64'(s_tvalid));
    for (int m = 0; m < L; m++) begin
      expected = tdata[m];
      compare(CHECK_MODEL, $sformatf("m_axis_tdata lane %0d", m), expected, out_sample(m));
    end
    compare(CHECK_MODEL, "m_axis_tuser", 64'(tuser[L-1:0]), 64'(s_tuser), 1'b1);
    compare(CHECK_MODEL, "pready", 64'(model_pready), 64'(s_pready));
    if (model_pready != 0) begin
      compare(CHECK_MODEL, $sformatf("prdata (paddr 0x%03h)", s_paddr), 64'(model_prdata[31:0]),
              64'(s_prdata), 1'b1);
      compare(CHECK_MODEL, $sformatf("pslverr (paddr 0x%03h)", s_paddr), 64'(model_pslverr),
              64'(s_pslverr));
    end
    compare(CHECK_MODEL, "irq", 64'(model_irq), 64'(s_irq));
    if (tvalid != 0) words++;
  endfunction

  function automatic void step_model();
    int data [16];
    for (int m = 0; m < 16; m++) begin
      data[m] = (m < L) ? in_sample(m) : 0;
    end
    chg_model_step(model, int'(s_rst_n), int'(s_valid), data, int'(s_ovr), int'(s_psel),
                   int'(s_penable), int'(s_pwrite), int'(s_paddr), int'(s_pwdata),
                   int'(s_pstrb));
  endfunction

  // --------------------------------------------------------------------------
  // Block checks
  // --------------------------------------------------------------------------

  // A check is made a cycle or two after the model reports its event, on the
  // state of that cycle, so the registered pulses of the block do not matter.
  // After a snapshot it runs in the first cycle of the sequence, before the
  // engine can write the shadow bank. The block's state is read where the
  // check runs: before the flops update on a rising edge, after them on a
  // falling edge, as the model's is.
  longint block_check_edge;

  // A synthesized netlist keeps no unit hierarchy, so at gate level
  // (CHG_GATE_LEVEL) the bank and snapshot checks are left out and only the
  // ports are compared with the model.
  function automatic void check_bank_state();
`ifndef CHG_GATE_LEVEL
    chg_bank_t          banks [3];
    chg_clamp_t         force_now;
    logic signed [63:0] expected;
    logic signed [63:0] seen;
    banks[0]  = dut.u_bank.active;
    banks[1]  = dut.u_bank.shadow;
    banks[2]  = dut.u_bank.last_good;
    force_now = dut.u_bank.clamp_force;
    for (int b = 0; b < 3; b++) begin
      for (int m = 0; m < L; m++) begin
        for (int f = 0; f < NUM_FIELDS; f++) begin
          expected = chg_model_bank(model, b, m, f);
          seen     = coef_field(banks[b][m], f);
          compare(CHECK_BLOCK, $sformatf("%s bank lane %0d %s", bank_name(b), m, field_name(f)),
                  expected, seen);
          checks[CHECK_BLOCK]++;
          if (seen < longint'(force_now[f].min) || seen > longint'(force_now[f].max)) begin
            report($sformatf("%s bank lane %0d %s = %0d lies outside the clamps in force %0d..%0d",
                             bank_name(b), m, field_name(f), seen, force_now[f].min,
                             force_now[f].max));
          end
        end
      end
    end
`endif
  endfunction

  function automatic void check_snap_stat(int stat, int lane, string what, logic signed [63:0] seen);
    logic signed [63:0] expected;
    expected = chg_model_snap(model, stat, lane);
    compare(CHECK_BLOCK, what, expected, seen);
  endfunction

  function automatic void check_snapshot();
`ifndef CHG_GATE_LEVEL
    chg_snap_t          snap;
    logic signed [63:0] value;
    snap = dut.u_stats.snap;
    for (int m = 0; m < L; m++) begin
      value = $signed(snap.mean[m]);
      check_snap_stat(STAT_MEAN, m, $sformatf("snapshot mean lane %0d", m), value);
      value = {1'b0, snap.power[m]};
      check_snap_stat(STAT_POWER, m, $sformatf("snapshot power lane %0d", m), value);
      value = $signed(snap.pair[m]);
      check_snap_stat(STAT_PAIR, m, $sformatf("snapshot pair lane %0d", m), value);
      value = $signed(snap.lag[m]);
      check_snap_stat(STAT_LAG, m, $sformatf("snapshot lag lane %0d", m), value);
      value = $signed(snap.alt[m]);
      check_snap_stat(STAT_ALT, m, $sformatf("snapshot alt lane %0d", m), value);
      value = $signed(snap.far_sum[m]);
      check_snap_stat(STAT_FAR, m, $sformatf("snapshot far lane %0d", m), value);
    end
    value = $signed(snap.near_sum);
    check_snap_stat(STAT_NEAR_SUM, 0, "snapshot near_sum", value);
    value = $signed(snap.wide_sum);
    check_snap_stat(STAT_WIDE_SUM, 0, "snapshot wide_sum", value);
    value = {1'b0, snap.clip_count};
    check_snap_stat(STAT_CLIP_COUNT, 0, "snapshot clip_count", value);
    value = {1'b0, snap.sat_count};
    check_snap_stat(STAT_SAT_COUNT, 0, "snapshot sat_count", value);
    value = {1'b0, snap.aborted};
    check_snap_stat(STAT_ABORTED, 0, "snapshot aborted", value);
    value = {1'b0, snap.info.enabled};
    check_snap_stat(STAT_ENABLED, 0, "snapshot enabled", value);
    value = {1'b0, snap.info.block_log2};
    check_snap_stat(STAT_BLOCK_LOG2, 0, "snapshot block_log2", value);
    value = {1'b0, snap.far_lag};
    check_snap_stat(STAT_FAR_LAG, 0, "snapshot far lag", value);
`endif
  endfunction

  function automatic void check_blocks();
    if (edge_count != block_check_edge) return;
    check_bank_state();
    check_snapshot();
  endfunction

  // ==========================================================================
  // Block timing from the specification
  // ==========================================================================

  int      sync_count;
  bit      out_of_reset;
  bit      blk_running;
  longint  blk_start;
  longint  blk_next;
  int      blk_n;
  bit      blk_enabled;
  int      blk_index;
  bit      adapt_seen;

  // settings as written, snooped from accepted transfers
  bit      mirror_enable;
  int      mirror_log2 [2];

  // input words and the active bank, by edge
  bit            ring_taken [RING];
  longint        ring_edge  [RING];
  logic [L-1:0]  ring_ovr   [RING];
  int            ring_x     [RING][L];
  chg_bank_t     hist_bank  [RING];
  bit            hist_known [RING];
  longint        hist_edge  [RING];

  // APB transfer in its access phase
  bit            apb_acted;
  longint        apb_act_edge;

  function automatic int limit_log2(int value);
    if (value < BLOCK_LOG2_MIN) return BLOCK_LOG2_MIN;
    if (value > BLOCK_LOG2_MAX) return BLOCK_LOG2_MAX;
    return value;
  endfunction

  // the per-block sequence holds APB transfers in these cycles
  function automatic bit seq_busy_at(longint cycle);
    longint window_end;
    if (!blk_running) return 1'b0;
    window_end = blk_start + (longint'(1) << blk_n) + LATENCY - 1;
    return cycle > window_end + SNAP_DELAY && cycle <= window_end + SNAP_DELAY + SEQ_LEN;
  endfunction

  function automatic void track_reset();
    sync_count       = 0;
    out_of_reset     = 1'b0;
    blk_running      = 1'b0;
    blk_index        = -1;
    adapt_seen       = 1'b0;
    mirror_enable    = 1'b0;
    mirror_log2[0]   = ACQ_BLOCK_LOG2_RESET;
    mirror_log2[1]   = TRK_BLOCK_LOG2_RESET;
    reference_reset();
    for (int i = 0; i < RING; i++) ring_taken[i] = 1'b0;
    apb_acted        = 1'b0;
  endfunction

  function automatic void track_blocks();
    int gear;
    if (reset_seen || s_rst_n !== 1'b1) begin
      reset_seen = 1'b0;
      track_reset();
    end
    if (s_rst_n !== 1'b1) return;

    if (sync_count < 3) sync_count++;
    if (sync_count == 2) out_of_reset = 1'b1;

    if ((sync_count == 3 && !blk_running) || (blk_running && edge_count == blk_next)) begin
      gear        = adapt_seen ? chg_model_state(model, STATE_GEAR) : 0;
      blk_n       = limit_log2(mirror_log2[gear]);
      blk_start   = edge_count;
      blk_next    = edge_count + (longint'(1) << blk_n) + GUARD_WORDS;
      blk_enabled = mirror_enable;
      blk_running = 1'b1;
      blk_index++;
      if (trace) $display("cycle %0d: block %0d starts, n %0d%s", edge_count, blk_index, blk_n,
                          blk_enabled ? ", enabled" : "");
      if (blk_enabled) begin
        adapt_seen = 1'b1;
        reference_lose(blk_next + 2);
      end
    end
  endfunction

  // ==========================================================================
  // Reference of the banks and the stream
  // ==========================================================================

  // The banks are followed from the accepted software writes and commits,
  // landing at the swap points of the block timing above. Once a block has
  // begun enabled the engine writes the shadow bank, so the reference gives
  // up on the shadow at once and on the active bank from the next swap point.
  chg_bank_t   ref_active;
  chg_bank_t   ref_shadow;
  chg_bank_t   ref_good;
  chg_clamp_t  ref_force;
  chg_clamp_t  ref_staged;
  bit          ref_pending;
  bit          ref_pending_commit;
  bit          ref_active_known;
  bit          ref_shadow_known;
  longint      ref_lost_edge;
  longint      ref_swap_edge;
  int          ref_swaps;
  longint      ref_data_checks;

  // stream events
  longint      last_taken_edge;
  longint      last_tvalid_edge;
  longint      first_tvalid_edge;
  longint      tvalid_count;
  bit          irq_seen;

  function automatic void reference_reset();
    ref_active         = '0;
    ref_shadow         = '0;
    ref_good           = '0;
    ref_force          = clamp_reset();
    ref_staged         = clamp_reset();
    ref_pending        = 1'b0;
    ref_pending_commit = 1'b0;
    ref_active_known   = 1'b1;
    ref_shadow_known   = 1'b1;
    ref_lost_edge      = -1;
    first_tvalid_edge  = -1;
  endfunction

  function automatic void reference_lose(longint from_edge);
    ref_shadow_known = 1'b0;
    if (ref_lost_edge < 0) ref_lost_edge = from_edge;
  endfunction

  function automatic void snoop_apb();
    int index;
    int lane;
    int field;
    if (!(s_pready === 1'b1 && s_psel === 1'b1 && s_penable === 1'b1)) return;
    if (s_pwrite !== 1'b1 || s_pslverr !== 1'b0) return;

    if (s_paddr == ADDR_CTRL) begin
      mirror_enable = s_pwdata[0];
      if (s_pwdata[8]) begin
        ref_pending        = 1'b1;
        ref_pending_commit = 1'b1;
      end
    end
    if (s_paddr == ADDR_GEAR_ACQ) mirror_log2[0] = int'(s_pwdata[4:0]);
    if (s_paddr == ADDR_GEAR_TRK) mirror_log2[1] = int'(s_pwdata[4:0]);

    if (s_paddr >= ADDR_CLAMP && s_paddr < ADDR_CLAMP + 32) begin
      index = int'(s_paddr - ADDR_CLAMP) / 4;
      if (index % 2 == 0) ref_staged[index / 2].min = s_pwdata[C-1:0];
      else ref_staged[index / 2].max = s_pwdata[C-1:0];
    end

    if (s_paddr >= ADDR_BANK_SHADOW && s_paddr < ADDR_BANK_SHADOW + 12'(16 * L)) begin
      lane       = int'(s_paddr - ADDR_BANK_SHADOW) / 16;
      field      = (int'(s_paddr - ADDR_BANK_SHADOW) % 16) / 4;
      ref_shadow[lane] = coef_with(ref_shadow[lane], field,
                                   saturate(longint'($signed(s_pwdata[C-1:0])), ref_force[field]));
    end
  endfunction

  function automatic void compare_bank(string what, chg_bank_t expected, chg_bank_t seen);
    checks[CHECK_REF]++;
    if (seen === expected) return;
    for (int m = 0; m < L; m++) begin
      for (int f = 0; f < NUM_FIELDS; f++) begin
        if (coef_field(seen[m], f) !== coef_field(expected[m], f)) begin
          report($sformatf("%s lane %0d %s expected %0d seen %0d", what, m, field_name(f),
                           coef_field(expected[m], f), coef_field(seen[m], f)));
        end
      end
    end
  endfunction

  // the banks seen now hold the state after the previous edge
  function automatic void check_reference_banks();
`ifndef CHG_GATE_LEVEL
    if (!checking) return;
    if (ref_active_known) compare_bank("reference active bank", ref_active, s_active);
    if (ref_shadow_known) begin
      compare_bank("reference shadow bank", ref_shadow, s_shadow);
      compare_bank("reference last-good bank", ref_good, s_good);
    end
    checks[CHECK_REF]++;
    if (s_force !== ref_force) begin
      for (int f = 0; f < NUM_FIELDS; f++) begin
        compare(CHECK_REF, $sformatf("clamp_force %s min", field_name(f)),
                64'(longint'(ref_force[f].min)), 64'($signed(s_force[f].min)));
        compare(CHECK_REF, $sformatf("clamp_force %s max", field_name(f)),
                64'(longint'(ref_force[f].max)), 64'($signed(s_force[f].max)));
      end
    end
`endif
  endfunction

  function automatic void land_swap();
    if (ref_pending_commit) begin
      ref_force  = ref_staged;
      ref_shadow = bank_saturate(ref_shadow, ref_force);
      ref_good   = ref_shadow;
    end
    ref_active         = ref_shadow;
    ref_pending        = 1'b0;
    ref_pending_commit = 1'b0;
    ref_swap_edge      = edge_count;
    ref_swaps++;
  endfunction

  // lane filter of the design specification, rounded half to even, on
  // fields in their LSB
  function automatic void filter_word(input longint previous, input longint own,
                                      input longint following, input longint g, input longint s,
                                      input longint b, input longint k, output longint result,
                                      output bit saturated);
    longint acc;
    longint quotient;
    longint remainder;
    longint half;
    longint low;
    longint high;
    acc = (own <<< TF) + g * own + s * (following - previous) + b * (following + previous) -
          (k <<< (W - 3));
    quotient  = acc >>> TF;
    remainder = acc - (quotient <<< TF);
    half      = longint'(1) <<< (TF - 1);
    if (remainder > half || (remainder == half && quotient[0])) quotient++;
    low       = -(longint'(1) <<< (W - 1));
    high      = (longint'(1) <<< (W - 1)) - 1;
    saturated = 1'b0;
    if (quotient > high) begin
      quotient  = high;
      saturated = 1'b1;
    end
    if (quotient < low) begin
      quotient  = low;
      saturated = 1'b1;
    end
    result = quotient;
  endfunction

  function automatic void lane_filter(input longint previous, input longint own,
                                      input longint following, input chg_coef_t coef,
                                      output longint result, output bit saturated);
    filter_word(previous, own, following, longint'(coef.g), longint'(coef.s), longint'(coef.b),
                longint'(coef.k), result, saturated);
  endfunction

  function automatic int ring_sample(longint edge_at, int lane);
    int index;
    index = int'(edge_at % RING);
    if (ring_edge[index] != edge_at || !ring_taken[index]) return 0;
    return ring_x[index][lane];
  endfunction

  // the word presented in cycle c leaves in cycle c + LATENCY
  function automatic void check_reference_stream();
    longint             word_edge;
    int                 index;
    int                 bank_index;
    longint             previous;
    longint             following;
    longint             result;
    bit                 saturated;
    logic [L-1:0]       user;
    logic signed [63:0] expected;
    chg_coef_t          coef;

    word_edge  = edge_count - LATENCY;
    index      = int'(word_edge % RING);
    bank_index = int'((word_edge + 2) % RING);
    if (word_edge < 1 || ring_edge[index] != word_edge) return;

    compare(CHECK_REF, "m_axis_tvalid against the word 8 cycles earlier",
            64'(ring_taken[index]), 64'(s_tvalid));
    if (hist_edge[bank_index] != word_edge + 2 || !hist_known[bank_index]) return;

    if (!ring_taken[index]) begin
      compare(CHECK_REF, "m_axis_tdata of an invalid word", 64'(0), 64'(s_tdata));
      compare(CHECK_REF, "m_axis_tuser of an invalid word", 64'(0), 64'(s_tuser));
      return;
    end

    user = ring_ovr[index];
    for (int m = 0; m < L; m++) begin
      coef      = hist_bank[bank_index][m];
      previous  = (m == 0) ? ring_sample(word_edge - 1, L - 1) : ring_x[index][m-1];
      following = (m == L - 1) ? ring_sample(word_edge + 1, 0) : ring_x[index][m+1];
      lane_filter(previous, longint'(ring_x[index][m]), following, coef, result, saturated);
      expected = result;
      compare(CHECK_REF, $sformatf("m_axis_tdata lane %0d (reference filter)", m), expected,
              out_sample(m));
      if (saturated) user[m] = 1'b1;
    end
    compare(CHECK_REF, "m_axis_tuser (reference filter)", 64'(user), 64'(s_tuser), 1'b1);
    ref_data_checks++;
  endfunction

  function automatic void track_reference();
    int index;
    check_reference_banks();

    if (blk_running && edge_count == blk_start + 2 && ref_pending) land_swap();
    if (ref_lost_edge >= 0 && edge_count >= ref_lost_edge) ref_active_known = 1'b0;

    index             = int'(edge_count % RING);
    hist_edge[index]  = edge_count;
    hist_bank[index]  = ref_active;
    hist_known[index] = ref_active_known;

    ring_edge[index]  = edge_count;
    ring_taken[index] = s_rst_n === 1'b1 && sync_count == 3 && s_valid === 1'b1;
    ring_ovr[index]   = ring_taken[index] ? s_ovr : '0;
    for (int m = 0; m < L; m++) begin
      ring_x[index][m] = ring_taken[index] ? in_sample(m) : 0;
    end
    if (ring_taken[index]) last_taken_edge = edge_count;

    if (s_irq === 1'b1) irq_seen = 1'b1;
    if (s_tvalid === 1'b1) begin
      last_tvalid_edge = edge_count;
      tvalid_count++;
      if (first_tvalid_edge < 0) first_tvalid_edge = edge_count;
    end
    if (checking) check_reference_stream();
  endfunction

  // ==========================================================================
  // APB timing from the specification
  // ==========================================================================

  // run before the block timing of this edge, on the state of the cycle
  function automatic void check_apb_timing();
    bit expected_ready;
    bit in_reset;
    in_reset       = s_rst_n !== 1'b1 || reset_seen;
    expected_ready = !in_reset && apb_acted && apb_act_edge == edge_count - 1;
    if (checking) compare(CHECK_SPEC, "pready (acting cycle plus one)", 64'(expected_ready),
                          64'(s_pready));
    if (in_reset) begin
      apb_acted = 1'b0;
      return;
    end
    if (expected_ready) apb_acted = 1'b0;
    else if (s_psel === 1'b1 && s_penable === 1'b1 && !apb_acted && out_of_reset &&
             !seq_busy_at(edge_count)) begin
      apb_acted    = 1'b1;
      apb_act_edge = edge_count;
    end
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  always @(posedge clk) begin : scoreboard
    edge_count++;
    sample_ports();
    if (checking && !finishing) begin
      check_outputs();
      check_blocks();
    end
    check_apb_timing();
    snoop_apb();
    track_blocks();
    track_reference();
    track_fit();
    record_output();

    step_model();
    if (chg_model_swap_done(model) != 0) block_check_edge = edge_count + 1 + SWAP_SETTLE;
    if (chg_model_snap_valid(model) != 0) block_check_edge = edge_count + 1 + SNAP_SETTLE;

    if (errors >= max_errors && !finishing) begin
      $display("FAIL: test %s stopped after %0d errors", test_name, errors);
      $finish;
    end
    if (edge_count > watchdog_limit && !finishing) begin
      report($sformatf("watchdog: test %s still running after %0d cycles", test_name,
                       watchdog_limit));
      $display("FAIL: test %s build %s seed %s hung", test_name, build_name(), seed_name);
      $finish;
    end
  end

  // ==========================================================================
  // Converter driver
  // ==========================================================================

  adc_source adc_src;
  adc_synth  synth;

  // overrange bits added to the word taken at a given edge
  logic [MAX_LANES-1:0] ovr_plan [longint];

  // ideal samples of the synthesized words, by the edge that takes them
  longint ideal_edge [RING];
  real    ideal_x    [RING][L];
  real    ideal_d    [RING][L];

  function automatic void note_word(ref adc_word_t word, input longint take_edge);
    int index;
    if (ovr_plan.exists(take_edge)) begin
      word.ovr |= ovr_plan[take_edge];
      ovr_plan.delete(take_edge);
    end
    if (synth == null || !synth.fresh) return;
    index             = int'(take_edge % RING);
    ideal_edge[index] = take_edge;
    for (int m = 0; m < L; m++) begin
      ideal_x[index][m] = synth.ideal[m];
      ideal_d[index][m] = synth.slope[m];
    end
    synth.fresh = 1'b0;
  endfunction

  // Drivers act one time unit after the falling edge, after any test process
  // woken by that edge has queued its work.
  initial begin : converter_driver
    adc_word_t word;
    adc_valid = 1'b0;
    adc_data  = '0;
    adc_ovr   = '0;
    for (int i = 0; i < RING; i++) ideal_edge[i] = -1;
    forever begin
      @(negedge clk);
      #1;
      if (adc_src != null) begin
        word      = adc_src.next();
        note_word(word, edge_count + 1);
        adc_valid = word.valid;
        adc_ovr   = word.ovr[L-1:0];
        for (int m = 0; m < L; m++) begin
          adc_data[m*W +: W] = word.sample[m][W-1:0];
        end
      end else begin
        adc_valid = 1'b0;
        adc_data  = (L*W)'({L{$urandom}});
        adc_ovr   = L'($urandom);
      end
    end
  end

  // ==========================================================================
  // Lane fit of the stream
  // ==========================================================================

  lane_fit fit;
  bit      fit_on;

  // output words against the ideal samples of their input words
  function automatic void track_fit();
    int index;
    if (fit == null || !fit_on || s_tvalid !== 1'b1) return;
    index = int'((edge_count - LATENCY) % RING);
    if (edge_count < LATENCY || ideal_edge[index] != edge_count - LATENCY) return;
    for (int m = 0; m < L; m++) begin
      fit.add(m, real'(out_sample(m)), ideal_x[index][m], ideal_d[index][m]);
    end
  endfunction

  // ==========================================================================
  // Output record
  // ==========================================================================

  int     record_fd;
  longint record_left;

  function automatic void record_output();
    if (record_fd == 0 || record_left == 0 || s_tvalid !== 1'b1) return;
    for (int m = 0; m < L; m++) begin
      if (m > 0) $fwrite(record_fd, " ");
      $fwrite(record_fd, "%0d", out_sample(m));
    end
    $fwrite(record_fd, "\n");
    record_left--;
  endfunction

  // ==========================================================================
  // APB master
  // ==========================================================================

  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_e;

  std::mailbox #(apb_txn) apb_requests  = new();
  std::mailbox #(apb_txn) apb_responses = new();
  apb_txn            apb_current;
  int unsigned       apb_idle_left;
  apb_phase_e        apb_phase;
  int unsigned       apb_idle_max;

  function automatic void apb_drive_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'($urandom);
    paddr   = APB_ADDR_W'($urandom);
    pwdata  = $urandom;
    pstrb   = 4'($urandom);
    pprot   = 3'($urandom);
  endfunction

  function automatic void apb_tick();
    if (apb_phase == APB_ACCESS) begin
      if (s_pready !== 1'b1) return;
      apb_current.rdata    = s_prdata;
      apb_current.slverr   = s_pslverr;
      apb_current.end_edge = edge_count;
      if (trace) $display("cycle %0d: %s -> 0x%08h%s, acted at %0d", edge_count,
                          apb_current.image(), apb_current.rdata,
                          apb_current.slverr ? " PSLVERR" : "", apb_current.act_edge());
      void'(apb_responses.try_put(apb_current));
      apb_current = null;
      apb_phase   = APB_IDLE;
    end
    if (apb_phase == APB_SETUP) begin
      penable   = 1'b1;
      apb_phase = APB_ACCESS;
      return;
    end
    if (apb_current == null) begin
      if (apb_requests.try_get(apb_current) == 0) begin
        apb_drive_idle();
        return;
      end
      apb_idle_left = apb_current.idle;
    end
    if (apb_idle_left > 0) begin
      apb_idle_left--;
      apb_drive_idle();
      return;
    end
    psel      = 1'b1;
    penable   = 1'b0;
    pwrite    = apb_current.write;
    paddr     = apb_current.addr;
    pwdata    = apb_current.write ? apb_current.wdata : $urandom;
    pstrb     = apb_current.strb;
    pprot     = apb_current.prot;
    apb_phase = APB_SETUP;
  endfunction

  initial begin : apb_master
    apb_phase = APB_IDLE;
    apb_drive_idle();
    forever begin
      @(negedge clk);
      #1;
      apb_tick();
    end
  end

  // --------------------------------------------------------------------------
  // Transfers for the tests
  // --------------------------------------------------------------------------

  function automatic int unsigned random_idle();
    return $urandom_range(apb_idle_max);
  endfunction

  task automatic apb_run(apb_txn txn);
    apb_txn done;
    apb_requests.put(txn);
    apb_responses.get(done);
    if (done != txn) report("APB responses came back out of order");
  endtask

  // queued together, so transfers with no idle cycles run back to back
  task automatic apb_burst(apb_txn txns[$]);
    apb_txn done;
    foreach (txns[i]) apb_requests.put(txns[i]);
    foreach (txns[i]) begin
      apb_responses.get(done);
      if (done != txns[i]) report("APB responses came back out of order");
    end
  endtask

  task automatic reg_read(input bit [11:0] addr, output bit [31:0] data, output bit err);
    apb_txn txn;
    txn = new(1'b0, addr, '0, 4'h0, random_idle());
    apb_run(txn);
    data = txn.rdata;
    err  = txn.slverr;
  endtask

  task automatic reg_write(input bit [11:0] addr, input bit [31:0] data, output bit err,
                           input bit [3:0] strb = 4'hf);
    apb_txn txn;
    txn = new(1'b1, addr, data, strb, random_idle());
    apb_run(txn);
    err = txn.slverr;
  endtask

  task automatic expect_read(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = '1,
                             bit expected_err = 1'b0);
    bit [31:0] data;
    bit        err;
    reg_read(addr, data, err);
    compare(CHECK_SPEC, $sformatf("pslverr of read 0x%03h", addr), 64'(expected_err), 64'(err));
    compare(CHECK_SPEC, $sformatf("read 0x%03h", addr), 64'(expected & mask), 64'(data & mask),
            1'b1);
  endtask

  task automatic expect_write(bit [11:0] addr, bit [31:0] data, bit expected_err,
                              bit [3:0] strb = 4'hf);
    bit err;
    reg_write(addr, data, err, strb);
    compare(CHECK_SPEC, $sformatf("pslverr of write 0x%03h <= 0x%08h strb %b", addr, data, strb),
            64'(expected_err), 64'(err));
  endtask

  // --------------------------------------------------------------------------
  // Cycle control for the tests
  // --------------------------------------------------------------------------

  // Waits always end on a falling edge, when the edge count names the last
  // rising edge and every reference has taken it.
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_edge(longint target);
    do @(negedge clk); while (edge_count < target);
    if (edge_count != target) report($sformatf("test %s: edge %0d was already past", test_name,
                                               target));
  endtask

  task automatic wait_block_start();
    int index;
    index = blk_index;
    do @(negedge clk); while (blk_index == index || !blk_running);
  endtask

  task automatic wait_swap_landed();
    longint give_up;
    give_up = edge_count + 4 * ((longint'(1) << BLOCK_LOG2_MAX) + GUARD_WORDS);
    while (ref_pending && edge_count < give_up) @(negedge clk);
    wait_cycles(2);
  endtask

  // a transfer whose acting edge is given, checked against the timing rules
  task automatic apb_at(apb_txn txn, longint act);
    if (edge_count >= act - 2) begin
      report($sformatf("test %s: transfer for edge %0d issued too late", test_name, act));
    end
    wait_edge(act - 2);
    txn.idle = 0;
    apb_run(txn);
    compare(CHECK_SPEC, $sformatf("acting edge of %s", txn.image()), 64'(act),
            64'(txn.act_edge()));
  endtask

  task automatic reset_pulse(int cycles);
    @(posedge clk);
    #(1 + $urandom_range(HALF_PERIOD - 2));
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  task automatic wait_out_of_reset();
    do @(negedge clk); while (!blk_running);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

`include "tb_tests.svh"
`include "tb_calibration_tests.svh"
`include "tb_bandwidth_tests.svh"
`include "tb_guard_tests.svh"
`include "tb_magnitude_tests.svh"

  // ==========================================================================
  // Run
  // ==========================================================================

  task automatic finish_test();
    longint total;
    bit     passed;
    wait_cycles(LATENCY + 4);
    finishing = 1'b1;
    if (chg_model_state(model, STATE_SEQ_BUSY) == 0) begin
      check_bank_state();
      check_snapshot();
    end
    if (source_errors != 0) report($sformatf("test %s: %0d stimulus faults", test_name,
                                             source_errors));
    total  = checks[CHECK_MODEL] + checks[CHECK_BLOCK] + checks[CHECK_REF] + checks[CHECK_SPEC];
    passed = errors == 0 && words > 0 && checks[CHECK_MODEL] > 0;
    if (words == 0 || checks[CHECK_MODEL] == 0) report($sformatf("test %s compared nothing",
                                                                 test_name));
    $display("%s: test %s build %s seed %s words %0d checks %0d (model %0d block %0d reference %0d spec %0d) errors %0d cycles %0d",
             passed ? "PASS" : "FAIL", test_name, build_name(), seed_name, words, total,
             checks[CHECK_MODEL], checks[CHECK_BLOCK], checks[CHECK_REF], checks[CHECK_SPEC],
             errors, edge_count);
    chg_model_free(model);
    $finish;
  endtask

  initial begin : run
    longint limit;
    edge_count      = 0;
    block_check_edge = -1;
    max_errors      = 30;
    apb_idle_max    = 3;
    watchdog_limit  = 400_000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "latency";
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "plain";
    void'($value$plusargs("max_errors=%d", max_errors));
    trace = $test$plusargs("trace");
    if ($value$plusargs("watchdog=%d", limit)) watchdog_limit = limit;
    seed = seed_of(seed_name);
    process::self().srandom(seed);

    model = chg_model_new(L, W, C);
    track_reset();
    $display("test %s build %s seed %s (%0d)", test_name, build_name(), seed_name, seed);

    // Asserted with the clock running, from whatever the block starts with.
    // Checks start after the first edge because, from a random start state,
    // the block's internal reset may take effect only at that edge.
    #1 rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    checking = 1'b1;
    wait_cycles(3 + $urandom_range(8));
    #2 rst_n = 1'b1;

    run_test(test_name);
    finish_test();
  end

endmodule
