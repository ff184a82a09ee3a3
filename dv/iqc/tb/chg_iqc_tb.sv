// ============================================================================
// chg_iqc_tb.sv : top-level testbench of chg_iqc
// ============================================================================

module chg_iqc_tb #(
  parameter chg_iqc_pkg::chg_iqc_cfg_t CFG = chg_iqc_pkg::CFG_SELECTED
);

  import chg_iqc_pkg::*;
  import chg_iqc_tb_pkg::*;

`include "chg_iqc_types.svh"
`include "chg_iqc_model_dpi.svh"

  // ==========================================================================
  // Build figures
  // ==========================================================================

  localparam int S      = CFG.samples;
  localparam int W      = CFG.width;
  localparam int T      = CFG.taps;
  localparam int C      = CFG.coef_w;
  localparam int SLOT   = slot_w(CFG);
  localparam int DATA_W = data_w(CFG);
  localparam int LEAD   = lead_beats(CFG);
  localparam int NF     = num_fields(CFG);
  localparam int F_D    = offset_frac(CFG);
  localparam int TF     = tap_frac(CFG);
  localparam int SPAN   = span(CFG);

  localparam int HALF_PERIOD = 5;
  localparam int RING        = 16;

  localparam logic [APB_ADDR_W-1:0] ADDR_ECONST = 12'h980;

  // CTRL bits
  localparam logic [31:0] CTRL_ENABLE    = 32'h0000_0001;
  localparam logic [31:0] CTRL_MAGNITUDE = 32'h0000_0002;
  localparam logic [31:0] CTRL_COMMIT    = 32'h0000_0100;
  localparam logic [31:0] CTRL_RESTART   = 32'h0000_0200;
  localparam logic [31:0] CTRL_CLEAR     = 32'h0000_0400;

  // STATUS bits
  localparam int STATUS_ENGINE_OWNS    = 0;
  localparam int STATUS_SWAP_PENDING   = 1;
  localparam int STATUS_COMMIT_PENDING = 2;
  localparam int STATUS_GEAR           = 3;
  localparam int STATUS_ARMED          = 4;
  localparam int STATUS_BLOCK_ENABLED  = 5;
  localparam int STATUS_SEQ_BUSY       = 6;

  // VERDICT bits
  localparam int VERDICT_TAPS    = 8;
  localparam int VERDICT_OFFSETS = 9;
  localparam int VERDICT_GOOD    = 10;
  localparam int VERDICT_REVERT  = 11;
  localparam int VERDICT_GEAR    = 12;
  localparam int VERDICT_DONE    = 13;

  // ==========================================================================
  // Ports
  // ==========================================================================

  bit                     clk;
  logic                   rst_n = 1'b1;
  logic                   s_axis_tvalid;
  logic [DATA_W-1:0]      s_axis_tdata;
  logic [S-1:0]           s_axis_tuser;
  logic                   m_axis_tvalid;
  logic [DATA_W-1:0]      m_axis_tdata;
  logic [S-1:0]           m_axis_tuser;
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

  chg_iqc #(
    .CFG (CFG)
  ) u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tuser  (s_axis_tuser),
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
    CHECK_SPEC  = 2
  } check_kind_e;

  string        test_name;
  string        seed_name;
  int unsigned  seed;
  chandle       model;
  longint       cycle;
  bit           checking;
  int           errors;
  int           max_errors;
  longint       checks [3];
  longint       beats_out;
  longint       watchdog_limit;
  bit           finishing;
  bit           trace;
  bit           trace_blocks;

  function automatic string build_name();
    if (CFG == CFG_DEFAULT) return "default";
    return $sformatf("s%0dw%0dt%0dc%0d", S, W, T, C);
  endfunction

  function automatic void report(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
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
    checks[CHECK_SPEC]++;
    if (!condition) report($sformatf("test %s: %s", test_name, what));
  endfunction

  function automatic void note(string message);
    $display("cycle %0d: %s", cycle, message);
  endfunction

  // ==========================================================================
  // Clock
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // ==========================================================================
  // Register map
  // ==========================================================================

  typedef enum int {
    REG_NONE,
    REG_RO,
    REG_RW,
    REG_W1C,
    REG_CTRL,
    REG_OWNED
  } reg_kind_e;

  function automatic reg_kind_e reg_kind(bit [11:0] addr);
    if (addr[1:0] != 2'b00) return REG_NONE;
    case (addr)
      ADDR_ID, ADDR_CONFIG, ADDR_TIMING, ADDR_STATUS, ADDR_VERDICT, ADDR_METRIC: return REG_RO;
      ADDR_CTRL:                                                                return REG_CTRL;
      ADDR_IRQ_STATUS, ADDR_OVR_STICKY:                                         return REG_W1C;
      ADDR_IRQ_ENABLE, ADDR_QUAL, ADDR_CLIP_LIMIT:                              return REG_RW;
      default: ;
    endcase
    if (addr >= ADDR_GEAR_ACQ && addr < ADDR_GEAR_ACQ + 12'd28) return REG_RW;
    if (addr >= ADDR_GEAR_TRK && addr < ADDR_GEAR_TRK + 12'd28) return REG_RW;
    if (addr >= ADDR_COUNTERS && addr < ADDR_COUNTERS + 12'(4 * NUM_COUNTERS)) return REG_RO;
    if (addr >= ADDR_CLAMP && addr < ADDR_CLAMP + 12'd16) return REG_OWNED;
    if (addr >= ADDR_CLAMP_FORCE && addr < ADDR_CLAMP_FORCE + 12'd16) return REG_RO;
    if (addr >= ADDR_STAT_BLOCK && addr < ADDR_STAT_BLOCK + 12'd28) return REG_RO;
    if (addr >= ADDR_STAT_LAG && addr < ADDR_STAT_LAG + 12'(32 * T)) return REG_RO;
    if (addr >= ADDR_BANK_ACTIVE && addr < ADDR_BANK_ACTIVE + 12'(4 * NF)) return REG_RO;
    if (addr >= ADDR_BANK_SHADOW && addr < ADDR_BANK_SHADOW + 12'(4 * NF)) return REG_OWNED;
    if (addr >= ADDR_BANK_GOOD && addr < ADDR_BANK_GOOD + 12'(4 * NF)) return REG_RO;
    if (addr >= ADDR_ECONST && addr < ADDR_ECONST + 12'd16) return REG_RO;
    return REG_NONE;
  endfunction

  // pslverr of a completing write
  function automatic bit write_refused(bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                                       bit [31:0] status, bit staged_crossed);
    reg_kind_e kind;
    bit        owned;
    kind  = reg_kind(addr);
    owned = status[STATUS_ENGINE_OWNS] || status[STATUS_SWAP_PENDING];
    if (kind == REG_NONE || kind == REG_RO) return 1'b1;
    if (strb != 4'hf) return 1'b1;
    if (kind == REG_OWNED && owned) return 1'b1;
    if (kind == REG_CTRL && wdata[8] && (owned || staged_crossed)) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Model access
  // ==========================================================================

  function automatic bit [31:0] model_read(bit [11:0] addr);
    int data;
    void'(chg_iqc_dpi_read(model, int'(addr), data));
    return 32'(data);
  endfunction

  function automatic longint model_read64(bit [11:0] addr);
    return longint'({model_read(addr + 12'd4), model_read(addr)});
  endfunction

  function automatic longint model_field(bit [11:0] base, int field);
    return longint'($signed(model_read(base + 12'(4 * field))));
  endfunction

  // ==========================================================================
  // Bank helpers
  // ==========================================================================

  function automatic logic signed [C-1:0] bank_field(chg_iqc_bank_t bank, int field);
    if (field == 0) return bank.d_i;
    if (field == 1) return bank.d_q;
    if (field % 2 == 0) return bank.w[(field - 2) / 2].re;
    return bank.w[(field - 2) / 2].im;
  endfunction

  function automatic chg_iqc_bank_t bank_with(chg_iqc_bank_t bank, int field,
                                              logic signed [C-1:0] value);
    if (field == 0) bank.d_i = value;
    else if (field == 1) bank.d_q = value;
    else if (field % 2 == 0) bank.w[(field - 2) / 2].re = value;
    else bank.w[(field - 2) / 2].im = value;
    return bank;
  endfunction

  function automatic int field_class(int field);
    return (field < 2) ? CLASS_OFFSET : CLASS_TAP;
  endfunction

  function automatic string field_name(int field);
    if (field == 0) return "dI";
    if (field == 1) return "dQ";
    if (field % 2 == 0) return $sformatf("re w[%0d]", (field - 2) / 2);
    return $sformatf("im w[%0d]", (field - 2) / 2);
  endfunction

  function automatic longint field_min();
    return -(longint'(1) <<< (C - 1));
  endfunction

  function automatic longint field_max();
    return (longint'(1) <<< (C - 1)) - 1;
  endfunction

  // bank constant e
  function automatic void econst_of(chg_iqc_bank_t bank, output longint e_i, output longint e_q);
    longint wr;
    longint wi;
    longint d_i;
    longint d_q;
    longint p_i;
    longint p_q;
    wr = 0;
    wi = 0;
    for (int k = 0; k < T; k++) begin
      wr += longint'(bank.w[k].re);
      wi += longint'(bank.w[k].im);
    end
    d_i = longint'(bank.d_i);
    d_q = longint'(bank.d_q);
    p_i = d_i * wr + d_q * wi;
    p_q = d_i * wi - d_q * wr;
    e_i = (d_i <<< (W - 3)) + (p_i >>> F_D);
    e_q = (d_q <<< (W - 3)) + (p_q >>> F_D);
  endfunction

  function automatic chg_iqc_bank_t model_bank(bit [11:0] base);
    chg_iqc_bank_t bank;
    bank = '0;
    for (int f = 0; f < NF; f++) bank = bank_with(bank, f, C'(model_field(base, f)));
    return bank;
  endfunction

  // ==========================================================================
  // Sampled ports and internal state
  // ==========================================================================

  // Every value is taken at the rising edge before the block's flops update,
  // so inputs, outputs and internal registers all belong to the cycle that
  // the edge ends.
  logic                   s_rst_n;
  logic                   s_valid;
  logic [DATA_W-1:0]      s_data;
  logic [S-1:0]           s_user;
  logic                   s_psel;
  logic                   s_penable;
  logic                   s_pwrite;
  logic [APB_ADDR_W-1:0]  s_paddr;
  logic [31:0]            s_pwdata;
  logic [3:0]             s_pstrb;
  logic                   s_tvalid;
  logic [DATA_W-1:0]      s_tdata;
  logic [S-1:0]           s_tuser;
  logic [31:0]            s_prdata;
  logic                   s_pready;
  logic                   s_pslverr;
  logic                   s_irq;
  chg_iqc_bank_t          s_active;
  chg_iqc_econst_t        s_active_e;
  chg_iqc_bank_t          s_shadow;
  chg_iqc_bank_t          s_good;
  chg_iqc_snap_t          s_snap;
  chg_iqc_decision_t      s_decision;
  logic                   s_gear;

  function automatic void sample_ports();
    s_rst_n    = rst_n;
    s_valid    = s_axis_tvalid;
    s_data     = s_axis_tdata;
    s_user     = s_axis_tuser;
    s_psel     = psel;
    s_penable  = penable;
    s_pwrite   = pwrite;
    s_paddr    = paddr;
    s_pwdata   = pwdata;
    s_pstrb    = pstrb;
    s_tvalid   = m_axis_tvalid;
    s_tdata    = m_axis_tdata;
    s_tuser    = m_axis_tuser;
    s_prdata   = prdata;
    s_pready   = pready;
    s_pslverr  = pslverr;
    s_irq      = irq;
    s_active   = u_dut.active;
    s_active_e = u_dut.active_e;
    s_shadow   = u_dut.shadow;
    s_good     = u_dut.last_good;
    s_snap     = u_dut.snap;
    s_decision = u_dut.decision;
    s_gear     = u_dut.gear;
  endfunction

  function automatic int in_i(int s);
    logic signed [W-1:0] value;
    value = s_data[(2 * s) * SLOT +: W];
    return int'(value);
  endfunction

  function automatic int in_q(int s);
    logic signed [W-1:0] value;
    value = s_data[(2 * s + 1) * SLOT +: W];
    return int'(value);
  endfunction

  function automatic logic signed [63:0] out_slot(int slot);
    logic signed [SLOT-1:0] value;
    value = s_tdata[slot * SLOT +: SLOT];
    return 64'(value);
  endfunction

  // ==========================================================================
  // Reset and block timing
  // ==========================================================================

  typedef struct {
    int        n;
    bit [31:0] ctrl;
    bit [31:0] qual;
    bit [31:0] clip_limit;
    bit [31:0] gear [2][7];
  } blk_settings_t;

  blk_settings_t blk_settings;
  blk_settings_t pending_settings [$];
  bit            seq_ref_on = 1'b1;

  // clamps in force, from the staged clamps at each accepted commit
  longint        force_low [2];
  longint        force_high [2];

  // edges with rst_n high since it was last low
  int      sync_count;
  bit      reset_seen;
  bit      live;
  longint  live_since;

  // block tracker, in valid input beats
  bit      start_next;
  int      blk_index;
  int      blk_pos;
  int      blk_n;
  int      blk_len;
  longint  blk_start_cycle;
  bit      blk_gear;
  int      windows_aborted;
  int      results_done;

  // window ends with results still to come
  longint  pending_ends [$];

  // restart accepted in this cycle
  bit      restart_now;

  function automatic void tracker_reset();
    start_next      = 1'b1;
    blk_index       = -1;
    blk_pos         = 0;
    blk_n           = 0;
    blk_len         = 0;
    pending_ends.delete();
    restart_now     = 1'b0;
  endfunction

  function automatic bit in_window();
    return blk_index >= 0 && blk_pos > LEAD && blk_pos < LEAD + (1 << blk_n);
  endfunction

  // ==========================================================================
  // Stream reference
  // ==========================================================================

  typedef struct {
    bit                  valid;
    bit                  start;
    bit                  acc;
    bit                  win_first;
    bit                  win_last;
    bit [S-1:0]          ovr;
    int                  x_i [SPAN];
    int                  x_q [SPAN];
    bit                  known;
    longint              z_i [S];
    longint              z_q [S];
    bit [S-1:0]          sat;
  } beat_record_t;

  beat_record_t ring [RING];
  longint    ring_cycle [RING];

  // last T - 1 valid inputs, oldest first
  int        hist_i [$];
  int        hist_q [$];

  // last T valid outputs, newest first
  longint    zhist_i [$];
  longint    zhist_q [$];

  // window sums from the output stream
  longint    sum_si;
  longint    sum_sq;
  longint    sum_ii [T];
  longint    sum_qq [T];
  longint    sum_iq [T];
  longint    sum_qi [T];
  longint    sum_clip;
  longint    sum_sat;
  bit        sums_open;

  // snapshot expected from the stream
  typedef struct {
    longint  at;
    longint  si;
    longint  sq;
    longint  ii [T];
    longint  qq [T];
    longint  iq [T];
    longint  qi [T];
    longint  clip;
    longint  sat;
  } snap_expected_t;

  snap_expected_t snap_expected [$];
  snap_expected_t last_snap_expected;
  longint    ref_filter_beats;

  function automatic void stream_reset();
    hist_i.delete();
    hist_q.delete();
    zhist_i.delete();
    zhist_q.delete();
    for (int k = 0; k < T - 1; k++) begin
      hist_i.push_back(0);
      hist_q.push_back(0);
    end
    for (int k = 0; k < T; k++) begin
      zhist_i.push_back(0);
      zhist_q.push_back(0);
    end
    for (int r = 0; r < RING; r++) ring_cycle[r] = -1;
    sums_open = 1'b0;
    snap_expected.delete();
  endfunction

  // round half to even, saturate to W bits
  function automatic longint round_sat(longint acc, ref bit saturated);
    longint quotient;
    longint remainder;
    longint half;
    longint low;
    longint high;
    quotient  = acc >>> TF;
    remainder = acc - (quotient <<< TF);
    half      = longint'(1) <<< (TF - 1);
    if (remainder > half || (remainder == half && quotient[0])) quotient++;
    low  = -(longint'(1) <<< (W - 1));
    high = (longint'(1) <<< (W - 1)) - 1;
    if (quotient > high) begin
      saturated = 1'b1;
      return high;
    end
    if (quotient < low) begin
      saturated = 1'b1;
      return low;
    end
    return quotient;
  endfunction

  // correction filter
  function automatic void reference_filter(ref beat_record_t record, input chg_iqc_bank_t bank);
    longint e_i;
    longint e_q;
    longint acc_i;
    longint acc_q;
    longint wr;
    longint wi;
    longint y_i;
    longint y_q;
    bit     saturated;
    econst_of(bank, e_i, e_q);
    for (int s = 0; s < S; s++) begin
      acc_i = longint'(record.x_i[T - 1 + s]) <<< TF;
      acc_q = longint'(record.x_q[T - 1 + s]) <<< TF;
      for (int m = 0; m < T; m++) begin
        wr    = longint'(bank.w[m].re);
        wi    = longint'(bank.w[m].im);
        y_i   = longint'(record.x_i[T - 1 + s - m]);
        y_q   = longint'(record.x_q[T - 1 + s - m]);
        acc_i += wr * y_i + wi * y_q;
        acc_q += wi * y_i - wr * y_q;
      end
      acc_i -= e_i;
      acc_q -= e_q;
      saturated  = 1'b0;
      record.z_i[s] = round_sat(acc_i, saturated);
      record.z_q[s] = round_sat(acc_q, saturated);
      record.sat[s] = saturated;
    end
    record.known = 1'b1;
  endfunction

  function automatic void stream_input();
    int        index;
    beat_record_t record;
    index              = int'(cycle % RING);
    ring_cycle[index]  = cycle;
    record.valid          = s_valid === 1'b1;
    record.known          = 1'b0;
    record.start          = 1'b0;
    record.acc            = 1'b0;
    record.win_first      = 1'b0;
    record.win_last       = 1'b0;
    record.ovr            = '0;
    if (record.valid) begin
      record.ovr = s_user;
      for (int k = 0; k < T - 1; k++) begin
        record.x_i[k] = hist_i[k];
        record.x_q[k] = hist_q[k];
      end
      for (int s = 0; s < S; s++) begin
        record.x_i[T - 1 + s] = in_i(s);
        record.x_q[T - 1 + s] = in_q(s);
      end
      for (int s = 0; s < S; s++) begin
        hist_i.push_back(in_i(s));
        hist_q.push_back(in_q(s));
      end
      while (hist_i.size() > T - 1) begin
        void'(hist_i.pop_front());
        void'(hist_q.pop_front());
      end
    end
    ring[index] = record;
  endfunction

  // R2 reads the bank for the beat presented two cycles ago
  function automatic void stream_bank();
    int index;
    index = int'((cycle - 2) % RING);
    if (cycle < 2 || ring_cycle[index] != cycle - 2 || !ring[index].valid) return;
    reference_filter(ring[index], s_active);
  endfunction

  function automatic void stream_output();
    int        index;
    beat_record_t record;
    longint    z_i;
    longint    z_q;
    index = int'((cycle - LATENCY) % RING);
    if (cycle < LATENCY || ring_cycle[index] != cycle - LATENCY) begin
      compare(CHECK_SPEC, "m_axis_tvalid with no beat presented 7 cycles before", 0,
              64'(s_tvalid));
      return;
    end
    record = ring[index];
    compare(CHECK_SPEC, "m_axis_tvalid against the beat presented 7 cycles before",
            64'(record.valid), 64'(s_tvalid));
    if (!record.valid) begin
      compare(CHECK_SPEC, "m_axis_tdata of an idle beat", 0, 64'(s_tdata != '0));
      compare(CHECK_SPEC, "m_axis_tuser of an idle beat", 0, 64'(s_tuser), 1'b1);
      return;
    end
    if (!record.known) return;
    ref_filter_beats++;
    for (int s = 0; s < S; s++) begin
      compare(CHECK_SPEC, $sformatf("m_axis_tdata I%0d (specification filter)", s), record.z_i[s],
              out_slot(2 * s));
      compare(CHECK_SPEC, $sformatf("m_axis_tdata Q%0d (specification filter)", s), record.z_q[s],
              out_slot(2 * s + 1));
    end
    compare(CHECK_SPEC, "m_axis_tuser (specification filter)", 64'(record.ovr | record.sat),
            64'(s_tuser), 1'b1);

    // window sums
    if (record.win_first) begin
      sum_si   = 0;
      sum_sq   = 0;
      sum_clip = 0;
      sum_sat  = 0;
      for (int k = 0; k < T; k++) begin
        sum_ii[k] = 0;
        sum_qq[k] = 0;
        sum_iq[k] = 0;
        sum_qi[k] = 0;
      end
      sums_open = 1'b1;
    end
    for (int s = 0; s < S; s++) begin
      z_i = out_slot(2 * s);
      z_q = out_slot(2 * s + 1);
      zhist_i.push_front(z_i);
      zhist_q.push_front(z_q);
      void'(zhist_i.pop_back());
      void'(zhist_q.pop_back());
      if (record.acc && sums_open) begin
        sum_si += z_i;
        sum_sq += z_q;
        for (int k = 0; k < T; k++) begin
          sum_ii[k] += z_i * zhist_i[k];
          sum_qq[k] += z_q * zhist_q[k];
          sum_iq[k] += z_i * zhist_q[k];
          sum_qi[k] += z_q * zhist_i[k];
        end
        sum_clip += longint'(record.ovr[s]);
        sum_sat  += longint'(record.sat[s]);
      end
    end
    if (record.win_last && sums_open) begin
      snap_expected_t snap;
      snap.at   = cycle - LATENCY + SNAP_DELAY;
      snap.si   = sum_si;
      snap.sq   = sum_sq;
      snap.ii   = sum_ii;
      snap.qq   = sum_qq;
      snap.iq   = sum_iq;
      snap.qi   = sum_qi;
      snap.clip = sum_clip;
      snap.sat  = sum_sat;
      snap_expected.push_back(snap);
      last_snap_expected = snap;
      sums_open     = 1'b0;
    end
  endfunction

  // ==========================================================================
  // Block checks
  // ==========================================================================

  longint  block_checks;
  longint  clamp_before_low [2];
  longint  clamp_before_high [2];
  bit      decision_seen;
  chg_iqc_decision_t decision_last;
  longint  swaps_model;
  bit      shadow_dirty;

`include "chg_iqc_sequence.svh"

  function automatic void check_snap_model(string when);
    logic signed [63:0] value;
    bit [11:0]          lag;
    value = s_snap.sum_i;
    compare(CHECK_BLOCK, {"snapshot SI ", when}, model_read64(ADDR_STAT_BLOCK), value);
    value = s_snap.sum_q;
    compare(CHECK_BLOCK, {"snapshot SQ ", when}, model_read64(ADDR_STAT_BLOCK + 12'd8), value);
    compare(CHECK_BLOCK, {"snapshot clip count ", when}, 64'(model_read(ADDR_STAT_BLOCK + 12'd16)),
            64'(s_snap.clip_count));
    compare(CHECK_BLOCK, {"snapshot sat count ", when}, 64'(model_read(ADDR_STAT_BLOCK + 12'd20)),
            64'(s_snap.sat_count));
    for (int k = 0; k < T; k++) begin
      lag   = ADDR_STAT_LAG + 12'(32 * k);
      value = s_snap.lag[k].ii;
      compare(CHECK_BLOCK, $sformatf("snapshot II(%0d) %s", k, when), model_read64(lag), value);
      value = s_snap.lag[k].qq;
      compare(CHECK_BLOCK, $sformatf("snapshot QQ(%0d) %s", k, when), model_read64(lag + 12'd8),
              value);
      value = s_snap.lag[k].iq;
      compare(CHECK_BLOCK, $sformatf("snapshot IQ(%0d) %s", k, when), model_read64(lag + 12'd16),
              value);
      value = s_snap.lag[k].qi;
      compare(CHECK_BLOCK, $sformatf("snapshot QI(%0d) %s", k, when), model_read64(lag + 12'd24),
              value);
    end
  endfunction

  function automatic void check_snap_stream(snap_expected_t snap);
    logic signed [63:0] value;
    value = s_snap.sum_i;
    compare(CHECK_SPEC, "snapshot SI against the output stream", snap.si, value);
    value = s_snap.sum_q;
    compare(CHECK_SPEC, "snapshot SQ against the output stream", snap.sq, value);
    compare(CHECK_SPEC, "snapshot clip count against the input stream", snap.clip,
            64'(s_snap.clip_count));
    compare(CHECK_SPEC, "snapshot sat count against the specification filter", snap.sat,
            64'(s_snap.sat_count));
    for (int k = 0; k < T; k++) begin
      value = s_snap.lag[k].ii;
      compare(CHECK_SPEC, $sformatf("snapshot II(%0d) against the output stream", k), snap.ii[k],
              value);
      value = s_snap.lag[k].qq;
      compare(CHECK_SPEC, $sformatf("snapshot QQ(%0d) against the output stream", k), snap.qq[k],
              value);
      value = s_snap.lag[k].iq;
      compare(CHECK_SPEC, $sformatf("snapshot IQ(%0d) against the output stream", k), snap.iq[k],
              value);
      value = s_snap.lag[k].qi;
      compare(CHECK_SPEC, $sformatf("snapshot QI(%0d) against the output stream", k), snap.qi[k],
              value);
    end
  endfunction

  function automatic void clamps_in_force(output longint low[2], output longint high[2]);
    for (int cls = 0; cls < 2; cls++) begin
      low[cls]  = longint'($signed(model_read(ADDR_CLAMP_FORCE + 12'(8 * cls))));
      high[cls] = longint'($signed(model_read(ADDR_CLAMP_FORCE + 12'(8 * cls + 4))));
    end
  endfunction

  function automatic bit staged_crossed();
    for (int cls = 0; cls < 2; cls++) begin
      if ($signed(model_read(ADDR_CLAMP + 12'(8 * cls))) >
          $signed(model_read(ADDR_CLAMP + 12'(8 * cls + 4)))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // From a commit to its swap the active bank keeps to the clamps that were
  // in force before the commit.
  function automatic void check_bank(string name, bit [11:0] base, chg_iqc_bank_t seen,
                                     bit clamp_check);
    longint value;
    longint low [2];
    longint high [2];
    int     cls;
    bit     before_commit;
    clamps_in_force(low, high);
    before_commit = base == ADDR_BANK_ACTIVE && model_read(ADDR_STATUS) [STATUS_COMMIT_PENDING];
    if (before_commit) begin
      low  = clamp_before_low;
      high = clamp_before_high;
    end
    for (int f = 0; f < NF; f++) begin
      value = longint'(bank_field(seen, f));
      compare(CHECK_BLOCK, $sformatf("%s bank %s", name, field_name(f)), model_field(base, f),
              value);
      if (clamp_check) begin
        cls  = field_class(f);
        checks[CHECK_SPEC]++;
        if (value < low[cls] || value > high[cls]) begin
          report($sformatf("%s bank %s = %0d lies outside the clamps %0d .. %0d%s", name,
                           field_name(f), value, low[cls], high[cls],
                           before_commit ? " in force before the pending commit" : " in force"));
        end
      end
    end
  endfunction

  function automatic void check_active();
    longint e_i;
    longint e_q;
    check_bank("active", ADDR_BANK_ACTIVE, s_active, 1'b1);
    compare(CHECK_BLOCK, "active e (I)", model_read64(ADDR_ECONST), 64'(s_active_e.i));
    compare(CHECK_BLOCK, "active e (Q)", model_read64(ADDR_ECONST + 12'd8), 64'(s_active_e.q));
    econst_of(s_active, e_i, e_q);
    compare(CHECK_SPEC, "active e (I) against the active bank", e_i, 64'(s_active_e.i));
    compare(CHECK_SPEC, "active e (Q) against the active bank", e_q, 64'(s_active_e.q));
  endfunction

  function automatic void check_decision();
    bit [31:0] verdict;
    bit [31:0] status;
    verdict = model_read(ADDR_VERDICT);
    status  = model_read(ADDR_STATUS);
    require(decision_seen, "no valid guard decision during the block's sequence");
    if (!decision_seen) return;
    compare(CHECK_BLOCK, "decision taps", 64'(verdict[VERDICT_TAPS]), 64'(decision_last.taps));
    compare(CHECK_BLOCK, "decision offsets", 64'(verdict[VERDICT_OFFSETS]),
            64'(decision_last.offsets));
    compare(CHECK_BLOCK, "decision good", 64'(verdict[VERDICT_GOOD]), 64'(decision_last.good));
    compare(CHECK_BLOCK, "decision revert", 64'(verdict[VERDICT_REVERT]),
            64'(decision_last.revert));
    compare(CHECK_BLOCK, "decision gear", 64'(verdict[VERDICT_GEAR]), 64'(decision_last.gear));
    compare(CHECK_BLOCK, "decision new gear", 64'(status[STATUS_GEAR]),
            64'(decision_last.new_gear));
  endfunction

  // state of this cycle, before the model takes the edge
  function automatic void block_events(bit [31:0] status);
    longint end_cycle;
    longint swaps;

    // active bank at every swap
    swaps = longint'(model_read(ADDR_COUNTERS + 12'(4 * COUNT_SWAPS)));
    if (swaps != swaps_model) check_active();
    swaps_model = swaps;

    foreach (pending_ends[p]) begin
      if (cycle == pending_ends[p] + 1) decision_seen = 1'b0;
    end
    if (s_decision.valid === 1'b1) begin
      decision_last = s_decision;
      decision_seen = 1'b1;
    end

    foreach (pending_ends[p]) begin
      end_cycle = pending_ends[p];
      if (cycle > end_cycle && cycle < end_cycle + DONE_DELAY) begin
        compare(CHECK_SPEC, "model SEQ_BUSY during a block's sequence", 1,
                64'(status[STATUS_SEQ_BUSY]));
      end
      if (cycle == end_cycle + SNAP_DELAY - 1) check_snap_model("before the window's snapshot");
      if (cycle == end_cycle + SNAP_DELAY) check_snap_model("at the window's snapshot");
      if (cycle == end_cycle + DONE_DELAY - 1) begin
        check_bank("active", ADDR_BANK_ACTIVE, s_active, 1'b1);
        check_bank("last-good", ADDR_BANK_GOOD, s_good, 1'b1);
        compare(CHECK_BLOCK, "gear before the block's results", 64'(status[STATUS_GEAR]),
                64'(s_gear));
      end
      if (cycle == end_cycle + DONE_DELAY) begin
        check_active();
        check_bank("shadow", ADDR_BANK_SHADOW, s_shadow, !shadow_dirty);
        check_bank("last-good", ADDR_BANK_GOOD, s_good, 1'b1);
        compare(CHECK_BLOCK, "gear at the block's results", 64'(status[STATUS_GEAR]), 64'(s_gear));
        compare(CHECK_SPEC, "model SEQ_BUSY at the block's results", 0,
                64'(status[STATUS_SEQ_BUSY]));
        check_decision();
        seq_check();
        block_checks++;
        if (trace || trace_blocks) begin
          note($sformatf("results of the window ending at %0d: METRIC 0x%08h VERDICT 0x%04h %s",
                         end_cycle, model_read(ADDR_METRIC), model_read(ADDR_VERDICT),
                         $sformatf("STATUS 0x%08h", status)));
        end
        results_done++;
      end
    end
    while (pending_ends.size() > 0 && cycle >= pending_ends[0] + DONE_DELAY) begin
      void'(pending_ends.pop_front());
      void'(pending_settings.pop_front());
    end

    while (snap_expected.size() > 0 && cycle >= snap_expected[0].at) begin
      if (cycle == snap_expected[0].at) begin
        check_snap_stream(snap_expected[0]);
        foreach (pending_ends[p]) begin
          if (pending_ends[p] + SNAP_DELAY == cycle && seq_ref_on) begin
            seq_predict(snap_expected[0], pending_settings[p], pending_settings[p].n,
                        model_read(ADDR_STAT_BLOCK + 12'd24), s_active, s_good, force_low,
                        force_high);
          end
        end
      end
      void'(snap_expected.pop_front());
    end
  endfunction

  function automatic void force_reset();
    for (int cls = 0; cls < 2; cls++) begin
      force_low[cls]  = field_min();
      force_high[cls] = field_max();
    end
  endfunction

  // ==========================================================================
  // Block tracker
  // ==========================================================================

  // settings in force in the cycle of the beat
  function automatic void track_beat(bit [31:0] status);
    int index;
    int window_first;
    int window_last;
    if (s_valid !== 1'b1) return;
    index = int'(cycle % RING);
    if (start_next) begin
      blk_index++;
      blk_pos         = 0;
      start_next      = 1'b0;
      blk_gear        = status[STATUS_GEAR];
      blk_n           = int'(model_read(blk_gear ? ADDR_GEAR_TRK : ADDR_GEAR_ACQ) & 32'h1f);
      blk_len         = LEAD + (1 << blk_n) + GUARD_BEATS;
      blk_start_cycle = cycle;
      blk_settings    = settings_now();
      blk_settings.n  = blk_n;
      ring[index].start = 1'b1;
      if (trace) note($sformatf("block %0d starts, n %0d, gear %0d", blk_index, blk_n, blk_gear));
    end
    window_first = LEAD;
    window_last  = LEAD + (1 << blk_n) - 1;
    if (blk_pos >= window_first && blk_pos <= window_last) ring[index].acc = 1'b1;
    if (blk_pos == window_first) ring[index].win_first = 1'b1;
    if (blk_pos == window_last) begin
      ring[index].win_last = 1'b1;
      pending_ends.push_back(cycle);
      pending_settings.push_back(blk_settings);
    end
    blk_pos++;
    if (blk_pos == blk_len) start_next = 1'b1;
  endfunction

  function automatic void track_restart();
    if (!restart_now) return;
    restart_now = 1'b0;
    if (in_window()) begin
      windows_aborted++;
      if (trace) note($sformatf("restart aborts the window of block %0d", blk_index));
    end
    start_next = 1'b1;
  endfunction

  // ==========================================================================
  // Latency
  // ==========================================================================

  typedef struct {
    longint at;
    longint value [2 * S];
  } latency_record_t;

  latency_record_t latency_queue [$];
  int       latency_low = 1 << 30;
  int       latency_high = -1;
  longint   latency_matched;
  bit       identity_check;

  // oldest input beat against each output beat
  function automatic void track_latency();
    latency_record_t record;
    int       measured;
    if (s_valid === 1'b1) begin
      record.at = cycle;
      for (int s = 0; s < S; s++) begin
        record.value[2 * s]     = in_i(s);
        record.value[2 * s + 1] = in_q(s);
      end
      latency_queue.push_back(record);
    end
    if (s_tvalid !== 1'b1) return;
    if (latency_queue.size() == 0) begin
      report("output beat with no input beat before it");
      return;
    end
    record      = latency_queue.pop_front();
    measured = int'(cycle - record.at);
    if (measured < latency_low) latency_low = measured;
    if (measured > latency_high) latency_high = measured;
    latency_matched++;
    if (!identity_check) return;
    for (int slot = 0; slot < 2 * S; slot++) begin
      compare(CHECK_SPEC, $sformatf("output slot %0d against its input beat (reset bank)", slot),
              record.value[slot], out_slot(slot));
    end
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  // settings as written by accepted transfers
  bit [31:0]  mirror [bit [11:0]];

  function automatic bit mirrored(bit [11:0] addr);
    reg_kind_e kind;
    kind = reg_kind(addr);
    return kind == REG_RW || kind == REG_CTRL || (kind == REG_OWNED && addr < ADDR_BANK_SHADOW);
  endfunction

  function automatic bit [31:0] mirror_value(bit [11:0] addr);
    bit [31:0] value;
    if (mirror.exists(addr)) return mirror[addr];
    void'(reset_value(addr, value));
    return value;
  endfunction

  int         access_cycles;
  bit         read_in_sequence;
  bit [31:0]  read_expected;
  longint     apb_completions;
  longint     apb_errors_seen;

  function automatic void check_reset_outputs();
    compare(CHECK_SPEC, "m_axis_tvalid in reset", 0, 64'(s_tvalid));
    compare(CHECK_SPEC, "m_axis_tdata in reset", 0, 64'(s_tdata != '0));
    compare(CHECK_SPEC, "m_axis_tuser in reset", 0, 64'(s_tuser));
    compare(CHECK_SPEC, "pready in reset", 0, 64'(s_pready));
    compare(CHECK_SPEC, "pslverr in reset", 0, 64'(s_pslverr));
    compare(CHECK_SPEC, "prdata in reset", 0, 64'(s_prdata), 1'b1);
    compare(CHECK_SPEC, "irq in reset", 0, 64'(s_irq));
  endfunction

  function automatic void live_cycle();
    bit [31:0] status;
    bit        completing;
    bit        refused;
    int        in_valid;
    int        in_i_arr [MODEL_SAMPLES];
    int        in_q_arr [MODEL_SAMPLES];
    int        out_valid;
    int        out_i_arr [MODEL_SAMPLES];
    int        out_q_arr [MODEL_SAMPLES];
    int        out_user;
    int        model_irq;
    int        model_err;

    status = model_read(ADDR_STATUS);

    // irq from the causes and enables
    compare(CHECK_SPEC, "irq against the causes and the written enables",
            64'(|(model_read(ADDR_IRQ_STATUS) & mirror_value(ADDR_IRQ_ENABLE) & 32'h7f)),
            64'(s_irq));

    // one wait state, read data of the first access cycle
    completing = 1'b0;
    if (s_psel === 1'b1 && s_penable === 1'b1) begin
      access_cycles++;
      if (access_cycles == 1) begin
        compare(CHECK_SPEC, "pready in the first cycle of the access phase", 0, 64'(s_pready));
        if (s_pwrite !== 1'b1) begin
          int data;
          void'(chg_iqc_dpi_read(model, int'(s_paddr), data));
          read_expected    = 32'(data);
          read_in_sequence = status[STATUS_SEQ_BUSY];
        end
      end
      if (access_cycles == 2) begin
        compare(CHECK_SPEC, "pready in the second cycle of the access phase", 1, 64'(s_pready));
      end
      completing = s_pready === 1'b1;
    end else begin
      access_cycles = 0;
    end

    stream_input();
    track_beat(status);
    block_events(status);

    // outcome of the write
    refused = 1'b0;
    if (completing && s_pwrite === 1'b1) begin
      refused = write_refused(s_paddr, s_pwdata, s_pstrb, status,
                              (s_paddr == ADDR_CTRL && s_pwdata[8]) ? staged_crossed() : 1'b0);
      if (!refused && s_paddr == ADDR_CTRL && s_pwdata[8]) begin
        clamps_in_force(clamp_before_low, clamp_before_high);
      end
    end

    in_valid = int'(s_valid === 1'b1);
    for (int s = 0; s < MODEL_SAMPLES; s++) begin
      in_i_arr[s] = (s < S) ? in_i(s) : 0;
      in_q_arr[s] = (s < S) ? in_q(s) : 0;
    end
    model_err = chg_iqc_dpi_cycle(model, in_valid, in_i_arr, in_q_arr, int'(s_user),
                                  int'(completing), int'(s_pwrite === 1'b1), int'(s_paddr),
                                  int'(s_pwdata), int'(s_pstrb), out_valid, out_i_arr, out_q_arr,
                                  out_user, model_irq);

    // outputs against the model
    compare(CHECK_MODEL, "m_axis_tvalid", 64'(out_valid), 64'(s_tvalid));
    for (int s = 0; s < S; s++) begin
      compare(CHECK_MODEL, $sformatf("m_axis_tdata I%0d", s), 64'(longint'(out_i_arr[s])),
              out_slot(2 * s));
      compare(CHECK_MODEL, $sformatf("m_axis_tdata Q%0d", s), 64'(longint'(out_q_arr[s])),
              out_slot(2 * s + 1));
    end
    compare(CHECK_MODEL, "m_axis_tuser", 64'(out_user & ((1 << S) - 1)), 64'(s_tuser), 1'b1);
    compare(CHECK_MODEL, "irq", 64'(model_irq), 64'(s_irq));
    if (out_valid != 0) beats_out++;

    if (completing) begin
      apb_completions++;
      compare(CHECK_MODEL, $sformatf("pslverr of %s 0x%03h", s_pwrite ? "write" : "read", s_paddr),
              64'(model_err), 64'(s_pslverr));
      if (s_pwrite === 1'b1) begin
        compare(CHECK_SPEC, $sformatf("pslverr of write 0x%03h <= 0x%08h strb %b (status 0x%0h)",
                                      s_paddr, s_pwdata, s_pstrb, status),
                64'(refused), 64'(s_pslverr));
        if (!refused && s_paddr == ADDR_CTRL && s_pwdata[9]) restart_now = 1'b1;
        if (!refused && mirrored(s_paddr)) mirror[s_paddr] = written_value(s_paddr, s_pwdata);
        if (!refused && s_paddr == ADDR_CTRL && s_pwdata[8]) begin
          shadow_dirty = 1'b0;
          seq_commit();
          for (int cls = 0; cls < 2; cls++) begin
            force_low[cls]  = longint'($signed(mirror_value(ADDR_CLAMP + 12'(8 * cls))));
            force_high[cls] = longint'($signed(mirror_value(ADDR_CLAMP + 12'(8 * cls + 4))));
          end
        end
        if (!refused && reg_kind(s_paddr) == REG_OWNED && s_paddr >= ADDR_BANK_SHADOW) begin
          shadow_dirty = 1'b1;
        end
      end else begin
        // the shadow bank may read old or new values while a sequence runs
        if (!read_in_sequence || reg_kind(s_paddr) != REG_OWNED || s_paddr < ADDR_BANK_SHADOW) begin
          compare(CHECK_MODEL, $sformatf("prdata of read 0x%03h", s_paddr), 64'(read_expected),
                  64'(s_prdata), 1'b1);
        end
        compare(CHECK_SPEC, $sformatf("pslverr of read 0x%03h", s_paddr),
                64'(reg_kind(s_paddr) == REG_NONE), 64'(s_pslverr));
        if (mirrored(s_paddr)) begin
          compare(CHECK_SPEC, $sformatf("read 0x%03h against the written settings", s_paddr),
                  64'(mirror_value(s_paddr)), 64'(s_prdata), 1'b1);
        end
      end
      if (s_pslverr === 1'b1) apb_errors_seen++;
      access_cycles = 0;
    end

    track_restart();
    track_latency();

    stream_bank();
    stream_output();
  endfunction

  // A reset pulse may fall between two rising edges, so its falling edge is
  // latched and the next rising edge is the synchronizer's first.
  always @(negedge rst_n) reset_seen = 1'b1;

  always @(posedge clk) begin : scoreboard
    cycle++;
    sample_ports();

    if (s_rst_n !== 1'b1) begin
      sync_count = 0;
      live       = 1'b0;
      reset_seen = 1'b0;
    end else if (reset_seen) begin
      sync_count = 1;
      live       = 1'b0;
      reset_seen = 1'b0;
    end else if (sync_count < 3) begin
      sync_count++;
    end

    if (!live) begin
      access_cycles = 0;
      if (checking) check_reset_outputs();
      if (sync_count == 2) begin
        chg_iqc_dpi_reset(model);
        tracker_reset();
        stream_reset();
        latency_queue.delete();
        mirror.delete();
        pending_settings.delete();
        seq_reset();
        force_reset();
        swaps_model  = 0;
        shadow_dirty = 1'b0;
        live         = 1'b1;
        live_since   = cycle + 1;
        if (trace) note("block leaves reset");
      end
    end else if (checking) begin
      live_cycle();
    end

    if (errors >= max_errors && !finishing) begin
      $display("FAIL: test %s build %s seed %s stopped after %0d errors", test_name, build_name(),
               seed_name, errors);
      $finish;
    end
    if (cycle > watchdog_limit && !finishing) begin
      report($sformatf("watchdog: test %s still running after %0d cycles", test_name,
                       watchdog_limit));
      $display("FAIL: test %s build %s seed %s hung", test_name, build_name(), seed_name);
      $finish;
    end
  end

  // ==========================================================================
  // Stream driver
  // ==========================================================================

  beat_source source;
  beat_t      beat_queue [$];
  int         idle_hold;
  bit         valid_hold;
  bit         valid_after_reset;
  int         idle_around_start;
  int         idles_left;
  int         idles_before_index = -2;
  int         idles_after_index = -2;
  bit         slot_garbage = 1'b1;

  // output capture, valid samples only
  bit         capture_on;
  real        capture_i [$];
  real        capture_q [$];

  always @(posedge clk) begin : output_capture
    if (capture_on && live && m_axis_tvalid === 1'b1) begin
      for (int s = 0; s < S; s++) begin
        logic signed [SLOT-1:0] value;
        value = m_axis_tdata[(2 * s) * SLOT +: SLOT];
        capture_i.push_back(real'(value));
        value = m_axis_tdata[(2 * s + 1) * SLOT +: SLOT];
        capture_q.push_back(real'(value));
      end
    end
  end

  function automatic void drive_beat(beat_t beat);
    logic [SLOT-1:0] slot;
    s_axis_tvalid = beat.valid;
    s_axis_tuser  = beat.ovr[S-1:0];
    for (int s = 0; s < S; s++) begin
      slot = SLOT'(beat.i[s]);
      if (slot_garbage && SLOT > W) slot[SLOT-1:W] = (SLOT - W)'($urandom);
      s_axis_tdata[(2 * s) * SLOT +: SLOT] = slot;
      slot = SLOT'(beat.q[s]);
      if (slot_garbage && SLOT > W) slot[SLOT-1:W] = (SLOT - W)'($urandom);
      s_axis_tdata[(2 * s + 1) * SLOT +: SLOT] = slot;
    end
  endfunction

  function automatic beat_t garbage_beat();
    beat_t beat;
    beat.valid = 1'b0;
    beat.ovr   = MAX_SAMPLES'($urandom);
    for (int s = 0; s < MAX_SAMPLES; s++) begin
      beat.i[s] = int'($urandom);
      beat.q[s] = int'($urandom);
    end
    return beat;
  endfunction

  function automatic beat_t random_valid_beat();
    beat_t beat;
    beat       = garbage_beat();
    beat.valid = 1'b1;
    beat.ovr   = '0;
    for (int s = 0; s < S; s++) begin
      beat.i[s] = int'($urandom_range((1 << W) - 1)) - (1 << (W - 1));
      beat.q[s] = int'($urandom_range((1 << W) - 1)) - (1 << (W - 1));
    end
    return beat;
  endfunction

  // Drivers act one time unit after the falling edge, after any test process
  // woken by that edge has queued its work.
  initial begin : stream_driver
    beat_t beat;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
    forever begin
      @(negedge clk);
      #1;
      beat = garbage_beat();

      // idle beats around block starts
      if (idle_around_start > 0 && live) begin
        if (start_next && idles_before_index != blk_index) begin
          idles_before_index = blk_index;
          idles_left         = $urandom_range(idle_around_start, 1);
        end else if (!start_next && idles_after_index != blk_index) begin
          idles_after_index = blk_index;
          idles_left        = $urandom_range(idle_around_start, 1);
        end
      end

      if (valid_after_reset && live && live_since == cycle + 1) begin
        beat = random_valid_beat();
      end else if (idle_hold > 0) begin
        idle_hold--;
      end else if (beat_queue.size() > 0) begin
        beat = beat_queue.pop_front();
      end else if (idles_left > 0) begin
        idles_left--;
      end else if (source != null) begin
        beat = source.next();
        while (valid_hold && !beat.valid) beat = source.next();
      end
      drive_beat(beat);
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================

  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_e;

  mailbox #(apb_txn) apb_requests  = new();
  mailbox #(apb_txn) apb_responses = new();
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

  // ends on the pready of the last rising edge
  function automatic void apb_tick();
    if (apb_phase == APB_ACCESS) begin
      if (!(live && s_pready === 1'b1 && s_psel === 1'b1 && s_penable === 1'b1)) return;
      apb_current.rdata     = s_prdata;
      apb_current.slverr    = s_pslverr;
      apb_current.end_cycle = cycle;
      if (trace) note($sformatf("%s -> 0x%08h%s", apb_current.image(), apb_current.rdata,
                                apb_current.slverr ? " PSLVERR" : ""));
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
    pstrb     = apb_current.write ? apb_current.strb : 4'h0;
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
                             bit expected_err = 1'b0, string what = "");
    bit [31:0] data;
    bit        err;
    reg_read(addr, data, err);
    compare(CHECK_SPEC, $sformatf("pslverr of read 0x%03h %s", addr, what), 64'(expected_err),
            64'(err));
    compare(CHECK_SPEC, $sformatf("read 0x%03h %s", addr, what), 64'(expected & mask),
            64'(data & mask), 1'b1);
  endtask

  task automatic expect_write(bit [11:0] addr, bit [31:0] data, bit expected_err,
                              bit [3:0] strb = 4'hf, string what = "");
    bit err;
    reg_write(addr, data, err, strb);
    compare(CHECK_SPEC, $sformatf("pslverr of write 0x%03h <= 0x%08h strb %b %s", addr, data,
                                  strb, what), 64'(expected_err), 64'(err));
  endtask

  task automatic read_reg(input bit [11:0] addr, output bit [31:0] data);
    bit err;
    reg_read(addr, data, err);
    compare(CHECK_SPEC, $sformatf("pslverr of read 0x%03h", addr), 0, 64'(err));
  endtask

  // transfer completing in a given cycle
  task automatic apb_at(apb_txn txn, longint done_cycle);
    if (cycle > done_cycle - 3) begin
      report($sformatf("test %s: transfer for cycle %0d issued too late", test_name, done_cycle));
    end
    while (cycle < done_cycle - 3) @(negedge clk);
    txn.idle = 0;
    apb_run(txn);
    compare(CHECK_SPEC, $sformatf("completing cycle of %s", txn.image()), done_cycle,
            txn.end_cycle);
  endtask

  // --------------------------------------------------------------------------
  // Cycle control for the tests
  // --------------------------------------------------------------------------

  // Waits end on a falling edge, once the scoreboard has taken the last
  // rising edge, so the block's state seen there is that of the next cycle.
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_live();
    do @(negedge clk); while (!live);
  endtask

  task automatic wait_block_start();
    int index;
    index = blk_index;
    do @(negedge clk); while (blk_index == index);
  endtask

  task automatic wait_results(int count = 1);
    int target;
    target = results_done + count;
    while (results_done < target) @(negedge clk);
  endtask

  // next block start when every beat from now on is valid
  function automatic longint next_start_cycle();
    if (start_next) return cycle + 1;
    return cycle + longint'(blk_len - blk_pos) + 1;
  endfunction

  task automatic reset_pulse(int cycles);
    @(posedge clk);
    #(1 + $urandom_range(HALF_PERIOD * 2 - 3));
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Interface assertions
  // ==========================================================================

  property idle_output_is_zero;
    @(posedge clk) disable iff (!checking)
      m_axis_tvalid !== 1'b1 |-> m_axis_tdata == '0 && m_axis_tuser == '0;
  endproperty

  property reset_outputs_low;
    @(posedge clk) disable iff (!checking)
      rst_n === 1'b0 |-> !m_axis_tvalid && !pready && !pslverr && !irq;
  endproperty

  property pready_waits_one_cycle;
    @(posedge clk) disable iff (!checking || !live)
      psel && penable && !pready |=> !(psel && penable) || pready || !live;
  endproperty

  a_idle_output_is_zero : assert property (idle_output_is_zero);
  a_reset_outputs_low   : assert property (reset_outputs_low);
  a_pready_one_wait     : assert property (pready_waits_one_cycle);

  // ==========================================================================
  // Tests
  // ==========================================================================

`include "chg_iqc_tests.svh"
`include "chg_iqc_conv_tests.svh"

  task automatic run_test(string name);
    case (name)
      "latency":       test_latency();
      "random":        test_random();
      "regmap":        test_regmap();
      "reset_mid":     test_reset_mid();
      "fg_bank":       test_fg_bank();
      "clamp":         test_clamp();
      "measure":       test_measure();
      "conv_noise":    test_conv_noise();
      "conv_tone":     test_conv_tone();
      "two_tones":     test_two_tones();
      "improper_real": test_improper_real();
      "improper_half": test_improper_half();
      "dc_tone":       test_dc_tone();
      "weak_offsets":  test_weak_offsets();
      "clipping":      test_clipping();
      "idle_swap":     test_idle_swap();
      "length_commit": test_length_commit();
      "restart":       test_restart();
      "restart_results": test_restart_results();
      "reset_conv":    test_reset_conv();
      "revert":        test_revert();
      "revert_repeat": test_revert_repeat();
      "revert_offsets":  test_revert_offsets();
      "sym_switch":    test_sym_switch();
      default:         report($sformatf("unknown test %s", name));
    endcase
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  task automatic finish_test();
    longint total;
    bit     passed;
    wait_cycles(LATENCY + 4);
    if (source_errors != 0) report($sformatf("test %s: %0d stimulus faults", test_name,
                                             source_errors));
    if (beats_out == 0 || checks[CHECK_MODEL] == 0) begin
      report($sformatf("test %s compared no output beat", test_name));
    end
    finishing = 1'b1;
    total  = checks[CHECK_MODEL] + checks[CHECK_BLOCK] + checks[CHECK_SPEC];
    passed = errors == 0;
    $display("%s: test %s build %s seed %s beats %0d blocks %0d checks %0d (model %0d block %0d specification %0d) errors %0d cycles %0d",
             passed ? "PASS" : "FAIL", test_name, build_name(), seed_name, beats_out,
             block_checks, total, checks[CHECK_MODEL], checks[CHECK_BLOCK], checks[CHECK_SPEC],
             errors, cycle);
    chg_iqc_dpi_free(model);
    $finish;
  endtask

  initial begin : run
    longint limit;
    cycle          = 0;
    max_errors     = 30;
    apb_idle_max   = 3;
    watchdog_limit = 200_000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "latency";
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "plain";
    void'($value$plusargs("max_errors=%d", max_errors));
    trace        = $test$plusargs("trace");
    trace_blocks = $test$plusargs("trace_blocks");
    if ($value$plusargs("watchdog=%d", limit)) watchdog_limit = limit;
    seed = seed_of(seed_name);
    process::self().srandom(seed);

    model = chg_iqc_dpi_new(S, W, T, C);
    tracker_reset();
    stream_reset();
    $display("test %s build %s seed %s (%0d)", test_name, build_name(), seed_name, seed);

    // Asserted with the clock running, from whatever the block starts with.
    // Checks start after the first edge because, from a random start state,
    // the block's reset may take effect only at that edge.
    #1 rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    checking = 1'b1;
    wait_cycles(2 + $urandom_range(6));
    #2 rst_n = 1'b1;

    run_test(test_name);
    finish_test();
  end

endmodule
