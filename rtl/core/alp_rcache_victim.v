// Age order of the register cache entries and the registered list of victims
module alp_rcache_victim (
    clk,
    rst_n,
    rc_valid,
    rc_rem_zero,
    rc_touch,
    rc_inplace_write,
    rc_slot_written,
    rc_list_good,
    rc_list_entry
);

  // Build constants are shared by every unit, so not all are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;
  parameter LIST_LEN = 2;

  localparam RC_ENTRIES = IS_FP ? FP_RC_ENTRIES : INT_RC_ENTRIES;
  localparam RANK_W = 6;  // holds 0..RC_ENTRIES
  localparam [1:0] CLASS_FREE = 2'd0;
  localparam [1:0] CLASS_SPENT = 2'd1;
  localparam [1:0] CLASS_LIVE = 2'd2;

  input clk;
  input rst_n;

  // ENTRY STATE
  input [RC_ENTRIES-1:0] rc_valid;
  input [RC_ENTRIES-1:0] rc_rem_zero;
  input [RC_ENTRIES-1:0] rc_touch;
  input [RC_ENTRIES-1:0] rc_inplace_write;  // entries updated in place
  input [LIST_LEN-1:0] rc_slot_written;  // list slots taken by a written victim

  // VICTIM LIST
  output reg [LIST_LEN-1:0] rc_list_good;  // valid and not written since ranked
  output reg [LIST_LEN*RC_ENTRIES-1:0] rc_list_entry;

  // AGE MATRIX
  // Bit i*RC_ENTRIES+j is set when entry i was used before entry j. Only
  // i < j is stored, the lower half is its complement. The touches are
  // registered first and folded in here, which keeps the insert decision
  // away from the matrix without making the order late.
  wire [RC_ENTRIES*RC_ENTRIES-1:0] rc_older_q;
  reg [RC_ENTRIES*RC_ENTRIES-1:0] rc_older;
  reg [RC_ENTRIES-1:0] rc_touch_q;

  integer i;
  integer j;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_touch_q <= {RC_ENTRIES{1'b0}};
    end else begin
      rc_touch_q <= rc_touch;
    end
  end

  // Touched entries move behind every untouched one and keep their order
  // among themselves, so the matrix stays a total order.
  always @* begin
    rc_older = {RC_ENTRIES * RC_ENTRIES{1'b0}};
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      for (j = 0; j < RC_ENTRIES; j = j + 1) begin
        if (i < j) begin
          if (rc_touch_q[i] && !rc_touch_q[j]) begin
            rc_older[i*RC_ENTRIES+j] = 1'b0;
          end else if (rc_touch_q[j] && !rc_touch_q[i]) begin
            rc_older[i*RC_ENTRIES+j] = 1'b1;
          end else begin
            rc_older[i*RC_ENTRIES+j] = rc_older_q[i*RC_ENTRIES+j];
          end
        end
      end
    end
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      for (j = 0; j < RC_ENTRIES; j = j + 1) begin
        if (i > j) begin
          rc_older[i*RC_ENTRIES+j] = !rc_older[j*RC_ENTRIES+i];
        end
      end
    end
  end

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < RC_ENTRIES; gi = gi + 1) begin : g_row
      for (gj = 0; gj < RC_ENTRIES; gj = gj + 1) begin : g_col
        if (gi < gj) begin : g_pair
          reg older_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              older_q <= 1'b1;
            end else begin
              older_q <= rc_older[gi*RC_ENTRIES+gj];
            end
          end

          assign rc_older_q[gi*RC_ENTRIES+gj] = older_q;
        end else begin : g_none
          assign rc_older_q[gi*RC_ENTRIES+gj] = 1'b0;
        end
      end
    end
  endgenerate

  // VICTIM CLASSES
  reg [RC_ENTRIES*2-1:0] rc_class;

  always @* begin
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      if (!rc_valid[i]) begin
        rc_class[i*2+:2] = CLASS_FREE;
      end else if (rc_rem_zero[i]) begin
        rc_class[i*2+:2] = CLASS_SPENT;
      end else begin
        rc_class[i*2+:2] = CLASS_LIVE;
      end
    end
  end

  // RANKS
  // An entry's rank is the number of replaceable entries ahead of it, by
  // class first and age second.
  reg [RC_ENTRIES*RANK_W-1:0] rc_rank;
  reg [RC_ENTRIES-1:0] rc_ahead;

  always @* begin
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      for (j = 0; j < RC_ENTRIES; j = j + 1) begin
        rc_ahead[j] = (j != i) &&
            ((rc_class[j*2+:2] < rc_class[i*2+:2]) ||
             (rc_class[j*2+:2] == rc_class[i*2+:2] && rc_older[j*RC_ENTRIES+i]));
      end
      rc_rank[i*RANK_W+:RANK_W] = count_ones(rc_ahead);
    end
  end

  // LIST STAGE
  // A slot whose entry is written in the cycle the list is ranked is marked
  // unusable as it is registered. The insert path then starts from flops
  // instead of matching the list against the previous cycle's writes. The
  // written entries are rebuilt from the in-place writes and the list slots
  // taken by written victims, which keeps the wide fan-out of the entry write
  // enables off this path.
  reg [RC_ENTRIES-1:0] rc_written;
  reg [LIST_LEN-1:0] rc_list_good_d;
  reg [LIST_LEN*RC_ENTRIES-1:0] rc_list_entry_d;
  integer s;

  always @* begin
    rc_written = rc_inplace_write;
    for (s = 0; s < LIST_LEN; s = s + 1) begin
      if (rc_slot_written[s]) begin
        rc_written = rc_written | rc_list_entry[s*RC_ENTRIES+:RC_ENTRIES];
      end
    end

    for (s = 0; s < LIST_LEN; s = s + 1) begin
      for (i = 0; i < RC_ENTRIES; i = i + 1) begin
        rc_list_entry_d[s*RC_ENTRIES+i] = rc_rank[i*RANK_W+:RANK_W] == s[RANK_W-1:0];
      end
      rc_list_good_d[s] = |(rc_list_entry_d[s*RC_ENTRIES+:RC_ENTRIES] & ~rc_written);
    end
  end

  // The reset list is the ranking of the reset state, so inserts work in
  // the first cycle after reset.
  reg [LIST_LEN-1:0] rc_list_good_init;
  reg [LIST_LEN*RC_ENTRIES-1:0] rc_list_entry_init;

  always @* begin
    rc_list_good_init  = {LIST_LEN{1'b0}};
    rc_list_entry_init = {LIST_LEN * RC_ENTRIES{1'b0}};
    for (s = 0; s < LIST_LEN; s = s + 1) begin
      if (s < RC_ENTRIES) begin
        rc_list_good_init[s] = 1'b1;
        rc_list_entry_init[s*RC_ENTRIES+s] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_list_good  <= rc_list_good_init;
      rc_list_entry <= rc_list_entry_init;
    end else begin
      rc_list_good  <= rc_list_good_d;
      rc_list_entry <= rc_list_entry_d;
    end
  end

  // POPULATION COUNT
  // Sums groups of four first to keep the adder chain short.
  function automatic [RANK_W-1:0] count_ones;
    input [RC_ENTRIES-1:0] bits;
    integer g;
    integer b;
    reg [2:0] group_sum;
    begin
      count_ones = {RANK_W{1'b0}};
      for (g = 0; g < RC_ENTRIES; g = g + 4) begin
        group_sum = 3'd0;
        for (b = g; b < g + 4 && b < RC_ENTRIES; b = b + 1) begin
          group_sum = group_sum + {2'b00, bits[b]};
        end
        count_ones = count_ones + {{(RANK_W - 3) {1'b0}}, group_sum};
      end
    end
  endfunction

endmodule
