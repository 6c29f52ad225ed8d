// Latch-based clock gate behind the clock gate wrapper.
module alp_clkgate (
    clk,
    en,
    test_en,
    clk_gated
);

  input clk;
  input en;
  input test_en;
  output clk_gated;

`ifdef ALP_CLKGATE_CELL
  // Synthesis defines ALP_CLKGATE_CELL once the library is read, so the
  // gate maps to its integrated cell and is never rebuilt from a latch.
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(clk_gated)
  );
`else
  reg en_latched;

  // LOW-PHASE LATCH
  /* verilator lint_off LATCH */
  // The latch is the gate itself: it holds the enable while the clock is high.
  always @(clk or en or test_en) begin
    if (!clk) begin
      en_latched = en | test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign clk_gated = clk & en_latched;
`endif

endmodule
