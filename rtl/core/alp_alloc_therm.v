// Balanced sum of thermometer codes, saturating at the code width
module alp_alloc_therm (
    al_terms,
    al_sum
);

  parameter WIDTH = 8;  // bit j of a code is set for a value above j
  parameter TERMS = 2;

  localparam NODES = 2 * TERMS - 1;
  localparam THERM_W = WIDTH;

  input [TERMS*WIDTH-1:0] al_terms;
  output [WIDTH-1:0] al_sum;

  `include "alp_therm_add.vh"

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
