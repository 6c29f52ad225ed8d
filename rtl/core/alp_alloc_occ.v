// Bank occupancy per thread and the registered bank order of the picker
module alp_alloc_occ (
    clk,
    rst_n,
    al_live,
    al_owner,
    al_written,
    al_bank_live,
    al_bank_awaiting,
    al_occ_owned,
    al_occ_before
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam BANK_REGS = IS_FP ? FP_BANK_REGS : INT_BANK_REGS;
  localparam BANK_STRIDE = 1 << ENTRY_W;
  localparam TOTAL_W = OCC_W + 1;  // live registers of a bank, both threads

  input clk;
  input rst_n;

  // REGISTER STATE
  input [TAG_SPACE-1:0] al_live;
  input [TAG_SPACE*THREAD_W-1:0] al_owner;
  input [TAG_SPACE-1:0] al_written;

  // OCCUPANCY
  output [NUM_BANKS*NUM_THREADS*OCC_W-1:0] al_bank_live;
  output [NUM_BANKS*OCC_W-1:0] al_bank_awaiting;

  // REGISTERED ORDER
  output [NUM_BANKS*NUM_THREADS-1:0] al_occ_owned;
  output [NUM_BANKS*NUM_BANKS-1:0] al_occ_before;

  // Population count over the entries of a bank as a carry-save tree, so
  // that each level is one full adder deep and only the last add carries.
  // The counts feed the write buffer's ready and the power manager in the
  // same cycle, where a chain or a tree of ripple adders does not fit.
  localparam SUM_BITS = OCC_W;  // sums modulo 64 are exact up to the bank size
  localparam TREE_LEVELS = 10;  // three words to two per level, 64 down to 2

  function [SUM_BITS-1:0] ones64;
    input [63:0] bits;
    reg [64*SUM_BITS-1:0] word;
    reg [64*SUM_BITS-1:0] next;
    reg [SUM_BITS-1:0] first;
    reg [SUM_BITS-1:0] second;
    reg [SUM_BITS-1:0] third;
    integer words;
    integer groups;
    integer level;
    integer k;
    begin
      word = {(64 * SUM_BITS) {1'b0}};
      for (k = 0; k < 64; k = k + 1) begin
        word[k*SUM_BITS] = bits[k];
      end
      words = BANK_REGS;
      for (level = 0; level < TREE_LEVELS; level = level + 1) begin
        next   = {(64 * SUM_BITS) {1'b0}};
        groups = 0;
        for (k = 0; k < 21; k = k + 1) begin
          if (3 * k + 2 < words) groups = k + 1;
        end
        for (k = 0; k < 21; k = k + 1) begin
          if (k < groups) begin
            first = word[(3*k)*SUM_BITS+:SUM_BITS];
            second = word[(3*k+1)*SUM_BITS+:SUM_BITS];
            third = word[(3*k+2)*SUM_BITS+:SUM_BITS];
            next[(2*k)*SUM_BITS+:SUM_BITS] = first ^ second ^ third;
            next[(2*k+1)*SUM_BITS+:SUM_BITS] = ((first & second) | (first & third) | (second & third)) << 1;
          end
        end
        for (k = 0; k < 64; k = k + 1) begin
          if ((k >= 3 * groups) && (k < words)) begin
            next[(k-groups)*SUM_BITS+:SUM_BITS] = word[k*SUM_BITS+:SUM_BITS];
          end
        end
        words = words - groups;
        word  = next;
      end
      ones64 = word[0+:SUM_BITS] + word[SUM_BITS+:SUM_BITS];
    end
  endfunction

  // LIVE COUNTS
  reg [NUM_BANKS*NUM_THREADS*OCC_W-1:0] bank_live;
  reg [NUM_BANKS*OCC_W-1:0] bank_awaiting;
  reg [TOTAL_W-1:0] bank_total[0:NUM_BANKS-1];
  reg [NUM_BANKS*NUM_THREADS-1:0] bank_owned;
  reg [OCC_W-1:0] live_count;
  reg [63:0] live_bits;
  reg [63:0] await_bits;
  integer b;
  integer t;
  integer e;

  always @* begin
    bank_live     = {(NUM_BANKS * NUM_THREADS * OCC_W) {1'b0}};
    bank_awaiting = {(NUM_BANKS * OCC_W) {1'b0}};
    bank_owned    = {(NUM_BANKS * NUM_THREADS) {1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      bank_total[b] = {TOTAL_W{1'b0}};
      for (t = 0; t < NUM_THREADS; t = t + 1) begin
        live_bits = 64'd0;
        for (e = 0; e < BANK_REGS; e = e + 1) begin
          live_bits[e] = al_live[b*BANK_STRIDE+e] &&
                         (al_owner[(b*BANK_STRIDE+e)*THREAD_W+:THREAD_W] == t[THREAD_W-1:0]);
        end
        live_count = ones64(live_bits);
        bank_live[(b*NUM_THREADS+t)*OCC_W+:OCC_W] = live_count;
        bank_owned[b*NUM_THREADS+t] = (live_count != {OCC_W{1'b0}});
        bank_total[b] = bank_total[b] + {1'b0, live_count};
      end
      await_bits = 64'd0;
      for (e = 0; e < BANK_REGS; e = e + 1) begin
        await_bits[e] = al_live[b*BANK_STRIDE+e] && !al_written[b*BANK_STRIDE+e];
      end
      bank_awaiting[b*OCC_W+:OCC_W] = ones64(await_bits);
    end
  end

  assign al_bank_live = bank_live;
  assign al_bank_awaiting = bank_awaiting;

  // ORDER FOR THE NEXT CYCLE
  // The picker ranks banks by the occupancy of the cycle before, which takes
  // the population counts off its path. Ties go to the lower bank.
  reg [NUM_BANKS*NUM_BANKS-1:0] rank_ahead;
  integer a;

  always @* begin
    for (a = 0; a < NUM_BANKS; a = a + 1) begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        rank_ahead[a*NUM_BANKS+b] = (bank_total[a] > bank_total[b]) ||
                                ((bank_total[a] == bank_total[b]) && (a < b));
      end
    end
  end

  // Reset order is plain bank index, as every bank is empty
  function [NUM_BANKS*NUM_BANKS-1:0] index_order;
    input integer banks;
    integer i;
    integer j;
    begin
      for (i = 0; i < banks; i = i + 1) begin
        for (j = 0; j < banks; j = j + 1) begin
          index_order[i*banks+j] = (i < j);
        end
      end
    end
  endfunction

  localparam [NUM_BANKS*NUM_BANKS-1:0] INDEX_ORDER = index_order(NUM_BANKS);

  reg [NUM_BANKS*NUM_THREADS-1:0] al_occ_owned_q;
  reg [  NUM_BANKS*NUM_BANKS-1:0] al_occ_before_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_occ_owned_q  <= {(NUM_BANKS * NUM_THREADS) {1'b0}};
      al_occ_before_q <= INDEX_ORDER;
    end else begin
      al_occ_owned_q  <= bank_owned;
      al_occ_before_q <= rank_ahead;
    end
  end

  assign al_occ_owned  = al_occ_owned_q;
  assign al_occ_before = al_occ_before_q;

endmodule
