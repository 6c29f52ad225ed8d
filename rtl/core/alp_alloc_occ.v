// Bank occupancy per thread and the registered bank order of the picker
module alp_alloc_occ (
    clk,
    rst_n,
    al_stored_next,
    al_owner_next,
    al_written_next,
    al_alloc_valid,
    al_alloc_tag,
    al_alloc_tid,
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

  // REGISTER STATE AS STORED AT THE EDGE
  input [TAG_SPACE-1:0] al_stored_next;  // nonzero count
  input [TAG_SPACE*THREAD_W-1:0] al_owner_next;
  input [TAG_SPACE-1:0] al_written_next;

  // RN2 ALLOCATIONS
  input [RN_WIDTH-1:0] al_alloc_valid;
  input [RN_WIDTH*TAG_W-1:0] al_alloc_tag;
  input [THREAD_W-1:0] al_alloc_tid;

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
  // Entries past the bank size are zero and fold away, which leaves about
  // eight levels for a bank of 40. Sums are taken modulo 64, which is exact
  // up to the bank size.
  localparam SUM_BITS = OCC_W;

  function automatic [SUM_BITS-1:0] ones64;
    input [63:0] bits;
    reg [64*SUM_BITS-1:0] word64;
    reg [43*SUM_BITS-1:0] word43;
    reg [29*SUM_BITS-1:0] word29;
    reg [20*SUM_BITS-1:0] word20;
    reg [14*SUM_BITS-1:0] word14;
    reg [10*SUM_BITS-1:0] word10;
    reg [7*SUM_BITS-1:0] word7;
    reg [5*SUM_BITS-1:0] word5;
    reg [4*SUM_BITS-1:0] word4;
    reg [3*SUM_BITS-1:0] word3;
    reg [2*SUM_BITS-1:0] word2;
    reg [SUM_BITS-1:0] first;
    reg [SUM_BITS-1:0] second;
    reg [SUM_BITS-1:0] third;
    integer k;
    begin
      for (k = 0; k < 64; k = k + 1) begin
        word64[k*SUM_BITS+:SUM_BITS] = {{(SUM_BITS - 1) {1'b0}}, bits[k]};
      end
      // 64 to 43
      for (k = 0; k < 21; k = k + 1) begin
        first = word64[(3*k)*SUM_BITS+:SUM_BITS];
        second = word64[(3*k+1)*SUM_BITS+:SUM_BITS];
        third = word64[(3*k+2)*SUM_BITS+:SUM_BITS];
        word43[(2*k)*SUM_BITS+:SUM_BITS] = first ^ second ^ third;
        word43[(2*k+1)*SUM_BITS+:SUM_BITS] = ((first & second) | (first & third) | (second & third)) << 1;
      end
      word43[42*SUM_BITS+:SUM_BITS] = word64[63*SUM_BITS+:SUM_BITS];
      // 43 to 29
      for (k = 0; k < 14; k = k + 1) begin
        first = word43[(3*k)*SUM_BITS+:SUM_BITS];
        second = word43[(3*k+1)*SUM_BITS+:SUM_BITS];
        third = word43[(3*k+2)*SUM_BITS+:SUM_BITS];
        word29[(2*k)*SUM_BITS+:SUM_BITS] = first ^ second ^ third;
        word29[(2*k+1)*SUM_BITS+:SUM_BITS] = ((first & second) | (first & third) | (second & third)) << 1;
      end
      word29[28*SUM_BITS+:SUM_BITS] = word43[42*SUM_BITS+:SUM_BITS];
      // 29 to 20
      for (k = 0; k < 9; k = k + 1) begin
        first = word29[(3*k)*SUM_BITS+:SUM_BITS];
        second = word29[(3*k+1)*SUM_BITS+:SUM_BITS];
        third = word29[(3*k+2)*SUM_BITS+:SUM_BITS];
        word20[(2*k)*SUM_BITS+:SUM_BITS] = first ^ second ^ third;
        word20[(2*k+1)*SUM_BITS+:SUM_BITS] = ((first & second) | (first & third) | (second & third)) << 1;
      end
      word20[18*SUM_BITS+:SUM_BITS] = word29[27*SUM_BITS+:SUM_BITS];
      word20[19*SUM_BITS+:SUM_BITS] = word29[28*SUM_BITS+:SUM_BITS];
      // 20 to 14
      for (k = 0; k < 6; k = k + 1) begin
        first = word20[(3*k)*SUM_BITS+:SUM_BITS];
        second = word20[(3*k+1)*SUM_BITS+:SUM_BITS];
        third = word20[(3*k+2)*SUM_BITS+:SUM_BITS];
        word14[(2*k)*SUM_BITS+:SUM_BITS] = first ^ second ^ third;
        word14[(2*k+1)*SUM_BITS+:SUM_BITS] = ((first & second) | (first & third) | (second & third)) << 1;
      end
      word14[12*SUM_BITS+:SUM_BITS] = word20[18*SUM_BITS+:SUM_BITS];
      word14[13*SUM_BITS+:SUM_BITS] = word20[19*SUM_BITS+:SUM_BITS];
      // 14 to 10
      for (k = 0; k < 4; k = k + 1) begin
        first = word14[(3*k)*SUM_BITS+:SUM_BITS];
        second = word14[(3*k+1)*SUM_BITS+:SUM_BITS];
        third = word14[(3*k+2)*SUM_BITS+:SUM_BITS];
        word10[(2*k)*SUM_BITS+:SUM_BITS] = first ^ second ^ third;
        word10[(2*k+1)*SUM_BITS+:SUM_BITS] = ((first & second) | (first & third) | (second & third)) << 1;
      end
      word10[8*SUM_BITS+:SUM_BITS] = word14[12*SUM_BITS+:SUM_BITS];
      word10[9*SUM_BITS+:SUM_BITS] = word14[13*SUM_BITS+:SUM_BITS];
      // 10 to 7
      for (k = 0; k < 3; k = k + 1) begin
        first = word10[(3*k)*SUM_BITS+:SUM_BITS];
        second = word10[(3*k+1)*SUM_BITS+:SUM_BITS];
        third = word10[(3*k+2)*SUM_BITS+:SUM_BITS];
        word7[(2*k)*SUM_BITS+:SUM_BITS] = first ^ second ^ third;
        word7[(2*k+1)*SUM_BITS+:SUM_BITS] = ((first & second) | (first & third) | (second & third)) << 1;
      end
      word7[6*SUM_BITS+:SUM_BITS] = word10[9*SUM_BITS+:SUM_BITS];
      // 7 to 5
      for (k = 0; k < 2; k = k + 1) begin
        first = word7[(3*k)*SUM_BITS+:SUM_BITS];
        second = word7[(3*k+1)*SUM_BITS+:SUM_BITS];
        third = word7[(3*k+2)*SUM_BITS+:SUM_BITS];
        word5[(2*k)*SUM_BITS+:SUM_BITS] = first ^ second ^ third;
        word5[(2*k+1)*SUM_BITS+:SUM_BITS] = ((first & second) | (first & third) | (second & third)) << 1;
      end
      word5[4*SUM_BITS+:SUM_BITS] = word7[6*SUM_BITS+:SUM_BITS];
      // 5 to 4
      for (k = 0; k < 1; k = k + 1) begin
        first = word5[(3*k)*SUM_BITS+:SUM_BITS];
        second = word5[(3*k+1)*SUM_BITS+:SUM_BITS];
        third = word5[(3*k+2)*SUM_BITS+:SUM_BITS];
        word4[(2*k)*SUM_BITS+:SUM_BITS] = first ^ second ^ third;
        word4[(2*k+1)*SUM_BITS+:SUM_BITS] = ((first & second) | (first & third) | (second & third)) << 1;
      end
      word4[2*SUM_BITS+:SUM_BITS] = word5[3*SUM_BITS+:SUM_BITS];
      word4[3*SUM_BITS+:SUM_BITS] = word5[4*SUM_BITS+:SUM_BITS];
      // 4 to 3
      for (k = 0; k < 1; k = k + 1) begin
        first = word4[(3*k)*SUM_BITS+:SUM_BITS];
        second = word4[(3*k+1)*SUM_BITS+:SUM_BITS];
        third = word4[(3*k+2)*SUM_BITS+:SUM_BITS];
        word3[(2*k)*SUM_BITS+:SUM_BITS] = first ^ second ^ third;
        word3[(2*k+1)*SUM_BITS+:SUM_BITS] = ((first & second) | (first & third) | (second & third)) << 1;
      end
      word3[2*SUM_BITS+:SUM_BITS] = word4[3*SUM_BITS+:SUM_BITS];
      // 3 to 2
      for (k = 0; k < 1; k = k + 1) begin
        first = word3[(3*k)*SUM_BITS+:SUM_BITS];
        second = word3[(3*k+1)*SUM_BITS+:SUM_BITS];
        third = word3[(3*k+2)*SUM_BITS+:SUM_BITS];
        word2[(2*k)*SUM_BITS+:SUM_BITS] = first ^ second ^ third;
        word2[(2*k+1)*SUM_BITS+:SUM_BITS] = ((first & second) | (first & third) | (second & third)) << 1;
      end
      ones64 = word2[0+:SUM_BITS] + word2[SUM_BITS+:SUM_BITS];
    end
  endfunction

  // Bank of every allocation
  reg [RN_WIDTH*NUM_BANKS-1:0] alloc_bank;
  integer b;
  integer t;
  integer e;
  integer s;

  always @* begin
    for (s = 0; s < RN_WIDTH; s = s + 1) begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        alloc_bank[s*NUM_BANKS+b] = al_alloc_valid[s] &&
                                    (al_alloc_tag[s*TAG_W+ENTRY_W+:BANK_W] == b[BANK_W-1:0]);
      end
    end
  end

  // STORED COUNTS
  // Occupancy is counted a cycle ahead over the registers whose count will
  // be nonzero after the edge, and registered, so the outputs leave flops.
  // The allocations that will be pending after the edge go into the same
  // trees as extra terms past the bank size. A pending allocation names a
  // register with a zero stored count, and a pending share one with a
  // nonzero stored count or allocated by the same group (both asserted by
  // the checker), so the two parts never count a register twice and match
  // the live set of the cycle.
  reg [NUM_BANKS*NUM_THREADS*OCC_W-1:0] stored_live;
  reg [NUM_BANKS*OCC_W-1:0] stored_awaiting;
  reg [63:0] live_bits;
  reg [63:0] await_bits;

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      for (t = 0; t < NUM_THREADS; t = t + 1) begin
        live_bits = 64'd0;
        for (e = 0; e < BANK_REGS; e = e + 1) begin
          live_bits[e] = al_stored_next[b*BANK_STRIDE+e] &&
                         (al_owner_next[(b*BANK_STRIDE+e)*THREAD_W+:THREAD_W] == t[THREAD_W-1:0]);
        end
        for (s = 0; s < RN_WIDTH; s = s + 1) begin
          live_bits[BANK_REGS+s] = alloc_bank[s*NUM_BANKS+b] && (al_alloc_tid == t[THREAD_W-1:0]);
        end
        stored_live[(b*NUM_THREADS+t)*OCC_W+:OCC_W] = ones64(live_bits);
      end
      await_bits = 64'd0;
      for (e = 0; e < BANK_REGS; e = e + 1) begin
        await_bits[e] = al_stored_next[b*BANK_STRIDE+e] && !al_written_next[b*BANK_STRIDE+e];
      end
      for (s = 0; s < RN_WIDTH; s = s + 1) begin
        await_bits[BANK_REGS+s] = alloc_bank[s*NUM_BANKS+b];
      end
      stored_awaiting[b*OCC_W+:OCC_W] = ones64(await_bits);
    end
  end

  reg [NUM_BANKS*NUM_THREADS*OCC_W-1:0] al_bank_live_q;
  reg [NUM_BANKS*OCC_W-1:0] al_bank_awaiting_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_bank_live_q <= {(NUM_BANKS * NUM_THREADS * OCC_W) {1'b0}};
      al_bank_awaiting_q <= {(NUM_BANKS * OCC_W) {1'b0}};
    end else begin
      al_bank_live_q <= stored_live;
      al_bank_awaiting_q <= stored_awaiting;
    end
  end

  assign al_bank_live = al_bank_live_q;
  assign al_bank_awaiting = al_bank_awaiting_q;

  // LIVE COUNTS
  reg [TOTAL_W-1:0] bank_total[0:NUM_BANKS-1];
  reg [NUM_BANKS*NUM_THREADS-1:0] bank_owned;
  reg [OCC_W-1:0] live_count;

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      bank_total[b] = {TOTAL_W{1'b0}};
      for (t = 0; t < NUM_THREADS; t = t + 1) begin
        live_count = al_bank_live_q[(b*NUM_THREADS+t)*OCC_W+:OCC_W];
        bank_owned[b*NUM_THREADS+t] = (live_count != {OCC_W{1'b0}});
        bank_total[b] = bank_total[b] + {1'b0, live_count};
      end
    end
  end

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
  function automatic [NUM_BANKS*NUM_BANKS-1:0] index_order;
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
