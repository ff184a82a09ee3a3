// ============================================================================
// chg_reset_sync.sv : two-flop reset release synchronizer
// ============================================================================

module chg_reset_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync    // asserts asynchronously, releases at the second rising edge
);

  logic release_stage;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      release_stage <= 1'b0;
      rst_n_sync    <= 1'b0;
    end else begin
      release_stage <= 1'b1;
      rst_n_sync    <= release_stage;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The checks start at the first edge that sees the reset input low, because
  // a random start state holds no reset values before that edge.
  /* verilator lint_off PROCASSINIT */
  logic       check_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [1:0] check_edges;
  logic       check_reset_low;
  logic       check_off;

  assign check_reset_low = !rst_n_async;
  assign check_off       = check_reset_low || !check_reset_seen;

  always @(posedge clk) begin
    if (check_reset_low) begin
      check_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      check_edges <= '0;
    end else if (check_edges != 2'd2) begin
      check_edges <= check_edges + 2'd1;
    end
  end

  a_first_stage :
  assert property (@(posedge clk) disable iff (check_off) release_stage == (check_edges != 2'd0))
  else $error("chg_reset_sync: first stage does not follow the reset input");

  // rst_n_sync clears registers asynchronously, so it is compared outside
  // the clocked checks, once every signal has settled.
  always_comb begin
    if (!check_off) begin
      a_release_at_second_edge :
      assert final (rst_n_sync == (check_edges == 2'd2))
      else $error("chg_reset_sync: release not at the second edge");
    end
  end
`endif

endmodule
