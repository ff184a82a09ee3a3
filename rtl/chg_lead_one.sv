// ============================================================================
// chg_lead_one.sv : leading-one detector
// ============================================================================

module chg_lead_one #(
    parameter int WIDTH = 32
) (
    input  logic [        WIDTH-1:0] value,
    output logic                     found,    // value is nonzero
    output logic [$clog2(WIDTH)-1:0] position  // index of the most significant one
);

  localparam int POS_W = $clog2(WIDTH);

  assign found = |value;

  // highest set bit wins
  always_comb begin
    position = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (value[i]) position = POS_W'(i);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  always_comb begin
    if (found) begin
      assert (value[position])
      else $error("chg_lead_one: position does not hold a one");
      assert ((value >> position) == WIDTH'(1))
      else $error("chg_lead_one: a one lies above position");
    end else begin
      assert (position == '0)
      else $error("chg_lead_one: position nonzero for a zero value");
    end
  end
`endif

endmodule
