// Saturating use counts of the register cache and its use table

// The including module declares USE_MAX and EVENT_SLOTS ahead of this file.

function automatic [USE_W-1:0] sat_add;
  input [USE_W-1:0] left;
  input [USE_W-1:0] right;
  reg [USE_W:0] sum;
  begin
    sum = {1'b0, left} + {1'b0, right};
    sat_add = sum > {1'b0, USE_MAX} ? USE_MAX : sum[USE_W-1:0];
  end
endfunction

// Takes right off left, stopping at zero. A left at USE_MAX is a count of
// at least USE_MAX and is kept, so a saturated count never undercounts.
function automatic [USE_W-1:0] sat_sub;
  input [USE_W-1:0] left;
  input [USE_W-1:0] right;
  begin
    if (left == USE_MAX) begin
      sat_sub = USE_MAX;
    end else if (left > right) begin
      sat_sub = left - right;
    end else begin
      sat_sub = {USE_W{1'b0}};
    end
  end
endfunction

// Adds the bits in a balanced tree of saturating adders, node n taking
// nodes 2n and 2n+1, so the depth grows with the log of the event count.
function automatic [USE_W-1:0] sat_count;
  input [EVENT_SLOTS-1:0] bits;
  reg [2*EVENT_SLOTS*USE_W-1:0] node;
  integer n;
  begin
    node = {2 * EVENT_SLOTS * USE_W{1'b0}};
    for (n = 0; n < EVENT_SLOTS; n = n + 1) begin
      node[(EVENT_SLOTS+n)*USE_W+:USE_W] = {{(USE_W - 1) {1'b0}}, bits[n]};
    end
    for (n = EVENT_SLOTS - 1; n >= 1; n = n - 1) begin
      node[n*USE_W+:USE_W] = sat_add(node[2*n*USE_W+:USE_W], node[(2*n+1)*USE_W+:USE_W]);
    end
    sat_count = node[USE_W+:USE_W];
  end
endfunction
