// ============================================================================
// chg_iqc_input.sv : I/Q corrector input register, history and block tags
// ============================================================================

module chg_iqc_input #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG    = chg_iqc_pkg::CFG_SELECTED,
    parameter type                       beat_t = logic,
    parameter type                       win_t  = logic
) (
    input logic clk,
    input logic rst_n,
    // AXI4-Stream slave
    input logic s_axis_tvalid,
    input logic [chg_iqc_pkg::data_w(CFG)-1:0] s_axis_tdata,
    input logic [CFG.samples-1:0] s_axis_tuser,
    // settings and bank state
    input logic enable,
    input logic magnitude,
    input logic gear,
    input chg_iqc_pkg::gear_cfg_t [1:0] gears,
    input chg_iqc_pkg::qual_cfg_t qual,
    input logic restart,  // accepted RESTART write, this cycle
    input logic commit,  // accepted commit, this cycle
    input logic swap_pending,
    input logic swap_ready,  // pending and settled
    // pipeline
    output beat_t beat,  // R0
    output win_t win,  // R1
    output logic swap_load,  // load the active bank at this edge
    // block state
    output chg_iqc_pkg::blk_cfg_t blk_cfg,  // current block
    output chg_iqc_pkg::blk_cfg_t win_cfg,  // block of the snapshot, from E + SNAP_DELAY
    output logic seq_busy,  // E + 1 .. E + DONE_DELAY - 1
    output logic seq_enabled,  // seq_busy for an enabled block
    output logic aborted  // a restart cut an open window, this edge
);

  import chg_iqc_pkg::*;

  `include "chg_iqc_types.svh"

  localparam int S = CFG.samples;
  localparam int W = CFG.width;
  localparam int SLOT = slot_w(CFG);
  localparam int SPAN = span(CFG);
  localparam int LEAD = lead_beats(CFG);
  localparam int POSITION_W = BLOCK_LOG2_MAX;
  localparam int WAIT_W = $clog2(DONE_DELAY);

  localparam logic [POSITION_W-1:0] LEAD_LAST = POSITION_W'(LEAD - 1);
  localparam logic [POSITION_W-1:0] GUARD_LAST = POSITION_W'(GUARD_BEATS - 1);
  localparam logic [WAIT_W-1:0] WAIT_START = WAIT_W'(DONE_DELAY - 1);
  localparam logic [WAIT_W-1:0] WAIT_SNAP = WAIT_W'(DONE_DELAY - SNAP_DELAY + 1);

  typedef enum logic [1:0] {
    PHASE_LEAD,
    PHASE_WINDOW,
    PHASE_GUARD
  } phase_t;

  // ==========================================================================
  // Unpacking
  // ==========================================================================

  logic        [2*S-1:0][SLOT-1:0] slots;
  chg_iqc_iq_t [  S-1:0]           samples_in;

  assign slots = s_axis_tdata;

  always_comb begin
    for (int s = 0; s < S; s++) begin
      samples_in[s].i = slots[2*s][W-1:0];
      samples_in[s].q = slots[2*s+1][W-1:0];
    end
  end

  // the slot bits above the sample are padding
  if (SLOT > W) begin : g_padding
    logic [2*S-1:0][SLOT-W-1:0] padding;
    logic                       unused_padding;

    for (genvar slot = 0; slot < 2 * S; slot++) begin : g_slot
      assign padding[slot] = slots[slot][SLOT-1:W];
    end

    assign unused_padding = ^padding;
  end

  // ==========================================================================
  // Block sequencer
  // ==========================================================================

  // The sequencer state describes the beat on the slave port, which the next
  // edge loads into R0. Only valid beats move it.
  phase_t                         phase;
  phase_t                         phase_next;
  logic          [POSITION_W-1:0] position;
  logic          [POSITION_W-1:0] position_next;
  logic          [POSITION_W-1:0] window_last;
  logic                           at_start;
  logic                           at_start_next;
  logic          [   SHIFT_W-1:0] block_log2;
  chg_iqc_tags_t                  tags_in;
  logic                           start_now;
  logic                           window_end_now;

  assign block_log2        = gears[gear].block_log2;

  assign tags_in.blk_start = at_start;
  assign tags_in.acc       = (phase == PHASE_WINDOW);
  assign tags_in.win_first = (phase == PHASE_WINDOW) && (position == '0);
  assign tags_in.win_last  = (phase == PHASE_WINDOW) && (position == window_last);

  assign start_now         = s_axis_tvalid && at_start;
  assign window_end_now    = s_axis_tvalid && tags_in.win_last;

  always_comb begin
    phase_next    = phase;
    position_next = position;
    if (s_axis_tvalid) begin
      unique case (phase)
        PHASE_LEAD: begin
          if (position == LEAD_LAST) begin
            phase_next    = PHASE_WINDOW;
            position_next = '0;
          end else begin
            position_next = position + POSITION_W'(1);
          end
        end
        PHASE_WINDOW: begin
          if (position == window_last) begin
            phase_next    = PHASE_GUARD;
            position_next = '0;
          end else begin
            position_next = position + POSITION_W'(1);
          end
        end
        default: begin
          if (position == GUARD_LAST) begin
            phase_next    = PHASE_LEAD;
            position_next = '0;
          end else begin
            position_next = position + POSITION_W'(1);
          end
        end
      endcase
    end

    // A restart lets the beat of its own cycle finish in the current block.
    if (restart) begin
      phase_next    = PHASE_LEAD;
      position_next = '0;
    end

    at_start_next = (phase_next == PHASE_LEAD) && (position_next == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase    <= PHASE_LEAD;
      position <= '0;
      at_start <= 1'b1;
    end else begin
      phase    <= phase_next;
      position <= position_next;
      at_start <= at_start_next;
    end
  end

  // ==========================================================================
  // Block settings and swap decision
  // ==========================================================================

  // A restart in the deciding cycle gives a second block start in the next
  // cycle, while the swap is still pending, so that start may not decide it
  // again.
  logic swap_decided;

  assign swap_decided = swap_ready && !swap_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_cfg     <= '0;
      window_last <= '0;
    end else if (start_now) begin
      blk_cfg.enabled   <= enable && !commit && !(swap_pending && !swap_decided) && !seq_busy;
      blk_cfg.magnitude <= magnitude;
      blk_cfg.gear      <= gear;
      blk_cfg.gears     <= gears;
      blk_cfg.qual      <= qual;
      window_last       <= ~({POSITION_W{1'b1}} << block_log2);
    end
  end

  // decided with the first beat, loaded as that beat leaves R0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_load <= 1'b0;
    end else begin
      swap_load <= start_now && swap_decided;
    end
  end

  // ==========================================================================
  // Aborted windows
  // ==========================================================================

  logic window_open;
  logic window_open_next;
  logic abort_pending;

  always_comb begin
    window_open_next = window_open;
    if (s_axis_tvalid && tags_in.win_first) begin
      window_open_next = 1'b1;
    end else if (window_end_now) begin
      window_open_next = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open   <= 1'b0;
      abort_pending <= 1'b0;
    end else begin
      window_open   <= window_open_next && !restart;
      abort_pending <= (abort_pending && !start_now) || (restart && window_open_next);
    end
  end

  assign aborted = abort_pending && start_now;

  // ==========================================================================
  // Sequence timing
  // ==========================================================================

  chg_iqc_pkg::blk_cfg_t              ended_cfg;
  logic                  [WAIT_W-1:0] done_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wait <= '0;
    end else if (window_end_now) begin
      done_wait <= WAIT_START;
    end else if (done_wait != '0) begin
      done_wait <= done_wait - WAIT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_cfg <= '0;
    end else if (window_end_now) begin
      ended_cfg <= blk_cfg;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_cfg <= '0;
    end else if (done_wait == WAIT_SNAP) begin
      win_cfg <= ended_cfg;
    end
  end

  assign seq_busy    = (done_wait != '0);
  assign seq_enabled = seq_busy && ended_cfg.enabled;

  // ==========================================================================
  // R0 input register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
    end else begin
      beat.valid <= s_axis_tvalid;
      beat.tags  <= s_axis_tvalid ? tags_in : '0;
      beat.ovr   <= s_axis_tvalid ? s_axis_tuser : '0;
      beat.x     <= s_axis_tvalid ? samples_in : '0;
    end
  end

  // ==========================================================================
  // R1 window register
  // ==========================================================================

  // Only valid beats shift the history, so an idle beat in R1 leaves the
  // window of the last valid beat in place.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win <= '0;
    end else begin
      win.valid <= beat.valid;
      win.tags  <= beat.tags;
      win.swap  <= swap_load;
      win.ovr   <= beat.ovr;
      if (beat.valid) begin
        win.x <= {beat.x, win.x[SPAN-1:S]};
      end
    end
  end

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

  // $past would reach back before reset for the first beats
  logic [1:0] check_edges;
  logic       check_settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_edges <= '0;
    end else if (!check_settled) begin
      check_edges <= check_edges + 2'd1;
    end
  end

  assign check_settled = (check_edges == 2'd2);

  // tags
  a_idle_quiet :
  assert property (!beat.valid |-> beat.tags == '0 && beat.ovr == '0 && beat.x == '0)
  else $error("chg_iqc_input: idle beat carries tags or data");

  a_start_before_window :
  assert property (beat.tags.blk_start |-> !beat.tags.acc)
  else $error("chg_iqc_input: block start inside the window");

  a_window_ends_in_window :
  assert property (beat.tags.win_first || beat.tags.win_last |-> beat.tags.acc)
  else $error("chg_iqc_input: window edge outside the window");

  a_window_edges_apart :
  assert property (!(beat.tags.win_first && beat.tags.win_last))
  else $error("chg_iqc_input: window of one beat");

  a_start_state :
  assert property (at_start == (phase == PHASE_LEAD && position == '0))
  else $error("chg_iqc_input: start flag differs from the sequencer state");

  a_block_log2_range :
  assert property (start_now |-> block_log2 >= SHIFT_W'(BLOCK_LOG2_MIN)
                                 && block_log2 <= SHIFT_W'(BLOCK_LOG2_MAX))
  else $error("chg_iqc_input: block length outside 2^8 .. 2^24");

  // Reference counts of valid beats in the lead-in, window and guard. A
  // restart cuts the guard, so the guard is only compared until a restart.
  logic [POSITION_W:0] check_lead;
  logic [POSITION_W:0] check_window;
  logic [POSITION_W:0] check_guard;
  logic                check_in_guard;
  logic                check_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_lead     <= '0;
      check_window   <= '0;
      check_guard    <= '0;
      check_in_guard <= 1'b0;
      check_cut      <= 1'b0;
    end else begin
      if (start_now) begin
        check_lead <= (POSITION_W + 1)'(1);
      end else if (s_axis_tvalid && !tags_in.acc && check_window == '0) begin
        check_lead <= check_lead + (POSITION_W + 1)'(1);
      end

      if (start_now) begin
        check_window <= '0;
      end else if (s_axis_tvalid && tags_in.acc) begin
        check_window <= check_window + (POSITION_W + 1)'(1);
      end

      if (window_end_now) begin
        check_guard <= '0;
      end else if (s_axis_tvalid) begin
        check_guard <= check_guard + (POSITION_W + 1)'(1);
      end

      if (restart || start_now) begin
        check_in_guard <= 1'b0;
      end else if (window_end_now) begin
        check_in_guard <= 1'b1;
      end

      if (restart) begin
        check_cut <= 1'b1;
      end else if (start_now) begin
        check_cut <= 1'b0;
      end
    end
  end

  a_lead_length :
  assert property (s_axis_tvalid && tags_in.win_first |-> check_lead == (POSITION_W + 1)'(LEAD))
  else $error("chg_iqc_input: lead-in is not LEAD beats");

  a_window_length :
  assert property (window_end_now
                   |-> check_window + (POSITION_W + 1)'(1)
                       == (POSITION_W + 1)'(1) << blk_cfg.gears[blk_cfg.gear].block_log2)
  else $error("chg_iqc_input: window is not 2^n beats");

  a_guard_length :
  assert property (s_axis_tvalid && check_in_guard
                   |-> start_now == (check_guard == (POSITION_W + 1)'(GUARD_BEATS)))
  else $error("chg_iqc_input: guard is not GUARD_BEATS beats");

  a_settings_at_start :
  assert property (!$stable(blk_cfg) |-> $past(start_now))
  else $error("chg_iqc_input: block settings changed inside a block");

  // swap
  a_swap_at_start :
  assert property (swap_load |-> beat.valid && beat.tags.blk_start)
  else $error("chg_iqc_input: bank load away from a block start");

  a_swap_marked :
  assert property (check_settled |-> win.swap == $past(swap_load))
  else $error("chg_iqc_input: swap mark not on the first beat of the bank");

  // window
  localparam int T = CFG.taps;

  a_history_held :
  assert property (!beat.valid |=> $stable(win.x))
  else $error("chg_iqc_input: idle beat moved the history");

  a_history_shift :
  assert property (beat.valid |=> win.x[T-2:0] == $past(
      win.x[SPAN-1:S]
  ) && win.x[SPAN-1:T-1] == $past(
      beat.x
  ))
  else $error("chg_iqc_input: window is not the beat and its T - 1 valid samples before");

  a_window_tags :
  assert property (check_settled |-> win.valid == $past(
      beat.valid
  ) && win.tags == $past(
      beat.tags
  ) && win.ovr == $past(
      beat.ovr
  ))
  else $error("chg_iqc_input: R1 tags differ from R0");

  // abort and sequence
  a_abort_at_start :
  assert property (aborted |-> start_now && check_cut)
  else $error("chg_iqc_input: abort away from the block start after a restart");

  a_windows_apart :
  assert property (window_end_now |-> !seq_busy)
  else $error("chg_iqc_input: window ended while the sequence runs");

  a_busy_from_end :
  assert property (window_end_now |=> seq_busy [* (DONE_DELAY - 1)] ##1 !seq_busy)
  else $error("chg_iqc_input: sequence not busy for DONE_DELAY - 1 cycles");

  chg_iqc_pkg::blk_cfg_t check_ended_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_ended_cfg <= '0;
    end else if (window_end_now) begin
      check_ended_cfg <= blk_cfg;
    end
  end

  a_snapshot_settings :
  assert property (window_end_now |-> ##SNAP_DELAY win_cfg == check_ended_cfg)
  else $error("chg_iqc_input: snapshot settings are not those of the ended block");

  a_snapshot_held :
  assert property (!$stable(win_cfg) |-> $past(done_wait == WAIT_SNAP))
  else $error("chg_iqc_input: snapshot settings moved outside E + SNAP_DELAY");
`endif

endmodule
