// Coverage count writer bound into a unit testbench top.

module alp_cov_dump (
    input clk
);

  import "DPI-C" context function void alp_cov_tick();
  import "DPI-C" context function void alp_cov_final();

  always @(posedge clk) begin
    alp_cov_tick();
  end

  final begin
    alp_cov_final();
  end

endmodule

bind `ALP_COV_TOP alp_cov_dump u_cov_dump (.clk(clk));
