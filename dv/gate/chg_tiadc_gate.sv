// ============================================================================
// chg_tiadc_gate.sv : netlist wrapper with reset X checks
// ============================================================================

// Takes the place of the RTL top in the top-level testbench. The netlist's
// own module is renamed chg_tiadc_netlist when it is copied into the build.
module chg_tiadc #(
    parameter chg_pkg::chg_cfg_t CFG = chg_pkg::CFG_SELECTED
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      adc_valid,
    input  logic [           CFG.lanes*CFG.width-1:0] adc_data,
    input  logic [                     CFG.lanes-1:0] adc_ovr,
    output logic                                      m_axis_tvalid,
    output logic [CFG.lanes*chg_pkg::slot_w(CFG)-1:0] m_axis_tdata,
    output logic [                     CFG.lanes-1:0] m_axis_tuser,
    input  logic                                      psel,
    input  logic                                      penable,
    input  logic                                      pwrite,
    input  logic [           chg_pkg::APB_ADDR_W-1:0] paddr,
    input  logic [                              31:0] pwdata,
    input  logic [                               3:0] pstrb,
    input  logic [                               2:0] pprot,
    output logic [                              31:0] prdata,
    output logic                                      pready,
    output logic                                      pslverr,
    output logic                                      irq
);

  chg_tiadc_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_data     (adc_data),
      .adc_ovr      (adc_ovr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // ==========================================================================
  // Control outputs out of reset
  // ==========================================================================

  // The netlist starts from X. Once rst_n has been low over one rising edge,
  // every control output must be known, in reset and after its release.
  logic [CFG.lanes+3:0] control;
  bit                   reset_taken;
  bit                   released;
  int                   samples;
  int                   unknown;

  assign control = {m_axis_tvalid, m_axis_tuser, pready, pslverr, irq};

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_taken <= 1'b1;
  end

  always @(posedge rst_n) begin
    if (reset_taken) released = 1'b1;
  end

  always @(negedge clk) begin
    if (reset_taken) begin
      samples++;
      if ($isunknown(control)) begin
        unknown++;
        if (unknown <= 10) begin
          $error("control outputs unknown %s reset: tvalid %b tuser %b pready %b pslverr %b irq %b",
                 released ? "after" : "in", m_axis_tvalid, m_axis_tuser, pready, pslverr, irq);
        end
      end
    end
  end

  final begin
    if (!released) $error("reset was never released, so the control outputs went unchecked");
    $display("control outputs known: %0d of %0d cycles from reset on", samples - unknown, samples);
  end

endmodule
