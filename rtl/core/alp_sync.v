// Two-flop synchronizer behind the synchronizer wrapper.
module alp_sync (
    clk,
    rst_n,
    d,
    q
);

  parameter WIDTH = 1;
  parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}};

  input clk;
  input rst_n;
  input [WIDTH-1:0] d;
  output [WIDTH-1:0] q;

  reg [WIDTH-1:0] stage1;
  reg [WIDTH-1:0] stage2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1 <= RESET_VALUE;
      stage2 <= RESET_VALUE;
    end else begin
      stage1 <= d;
      stage2 <= stage1;
    end
  end

  assign q = stage2;

endmodule
