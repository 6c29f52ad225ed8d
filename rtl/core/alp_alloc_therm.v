// Balanced sum of thermometer codes, saturating at the code width
module alp_alloc_therm (
    al_terms,
    al_sum
);

  parameter WIDTH = 8;  // bit j of a code is set for a value above j
  parameter TERMS = 2;

  localparam NODES = 2 * TERMS - 1;

  input [TERMS*WIDTH-1:0] al_terms;
  output [WIDTH-1:0] al_sum;

  // Each output bit is an AND-OR over the split points of the two inputs,
  // which keeps a tree level two gates deep where a binary adder carries
  function automatic [WIDTH-1:0] therm_add;
    input [WIDTH-1:0] left;
    input [WIDTH-1:0] right;
    reg [WIDTH:0] left_at;
    reg [WIDTH:0] right_at;
    integer i;
    integer u;
    begin
      left_at  = {left, 1'b1};
      right_at = {right, 1'b1};
      for (i = 1; i <= WIDTH; i = i + 1) begin
        therm_add[i-1] = 1'b0;
        for (u = 0; u <= i; u = u + 1) begin
          therm_add[i-1] = therm_add[i-1] | (left_at[u] & right_at[i-u]);
        end
      end
    end
  endfunction

  // TREE
  // Leaves sit at the top of the node array, node n adds nodes 2n+1 and 2n+2
  reg [WIDTH-1:0] node[0:NODES-1];
  integer n;

  always @* begin
    for (n = 0; n < TERMS; n = n + 1) begin
      node[TERMS-1+n] = al_terms[n*WIDTH+:WIDTH];
    end
    for (n = TERMS - 2; n >= 0; n = n - 1) begin
      node[n] = therm_add(node[2*n+1], node[2*n+2]);
    end
  end

  assign al_sum = node[0];

endmodule
