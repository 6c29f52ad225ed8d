// Saturating add of two thermometer codes of THERM_W bits

// The including module declares THERM_W ahead of this file. Bit j of a code
// is set for a value above j.

// Each output bit is an AND-OR over the split points of the two inputs,
// which keeps a tree level two gates deep where a binary adder carries.
function automatic [THERM_W-1:0] therm_add;
  input [THERM_W-1:0] left;
  input [THERM_W-1:0] right;
  reg [THERM_W:0] left_at;
  reg [THERM_W:0] right_at;
  integer i;
  integer u;
  begin
    left_at  = {left, 1'b1};
    right_at = {right, 1'b1};
    for (i = 1; i <= THERM_W; i = i + 1) begin
      therm_add[i-1] = 1'b0;
      for (u = 0; u <= i; u = u + 1) begin
        therm_add[i-1] = therm_add[i-1] | (left_at[u] & right_at[i-u]);
      end
    end
  end
endfunction
