// Reference counts of one register class with the one-cycle-late update
module alp_alloc_count (
    clk,
    rst_n,
    al_inc_valid,
    al_inc_tag,
    al_dec_valid,
    al_dec_tag,
    al_count,
    al_count_eff,
    al_pend_alloc,
    al_free_valid,
    al_free_tag,
    al_underflow
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam BANK_REGS = IS_FP ? FP_BANK_REGS : INT_BANK_REGS;
  localparam BANK_STRIDE = 1 << ENTRY_W;
  localparam INC_EVENTS = 2 * RN_WIDTH;  // allocations, then shares
  localparam SUM_W = COUNT_W + RN_CNT_W;  // stored count plus every increment

  input clk;
  input rst_n;

  // COUNT EVENTS
  input [INC_EVENTS-1:0] al_inc_valid;
  input [INC_EVENTS*TAG_W-1:0] al_inc_tag;
  input [RL_SLOTS-1:0] al_dec_valid;
  input [RL_SLOTS*TAG_W-1:0] al_dec_tag;

  // COUNT STATE
  output [TAG_SPACE*COUNT_W-1:0] al_count;
  output [TAG_SPACE*COUNT_W-1:0] al_count_eff;
  output [TAG_SPACE-1:0] al_pend_alloc;  // allocated by the pending events

  // FREES AND ERRORS
  output [RL_SLOTS-1:0] al_free_valid;
  output [RL_SLOTS*TAG_W-1:0] al_free_tag;
  output al_underflow;

  // Balanced population count, so the count update is not a ripple of adders
  function automatic [4:0] ones16;
    input [15:0] bits;
    reg [15:0] pair;
    reg [11:0] quad;
    reg [7:0] oct;
    integer i;
    begin
      for (i = 0; i < 8; i = i + 1) begin
        pair[2*i+:2] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      end
      for (i = 0; i < 4; i = i + 1) begin
        quad[3*i+:3] = {1'b0, pair[4*i+:2]} + {1'b0, pair[4*i+2+:2]};
      end
      for (i = 0; i < 2; i = i + 1) begin
        oct[4*i+:4] = {1'b0, quad[6*i+:3]} + {1'b0, quad[6*i+3+:3]};
      end
      ones16 = {1'b0, oct[3:0]} + {1'b0, oct[7:4]};
    end
  endfunction

  // PENDING UPDATE
  reg [INC_EVENTS-1:0] al_pend_inc_valid_q;
  reg [INC_EVENTS*TAG_W-1:0] al_pend_inc_tag_q;
  reg [RL_SLOTS-1:0] al_pend_dec_valid_q;
  reg [RL_SLOTS*TAG_W-1:0] al_pend_dec_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_pend_inc_valid_q <= {INC_EVENTS{1'b0}};
      al_pend_dec_valid_q <= {RL_SLOTS{1'b0}};
    end else begin
      al_pend_inc_valid_q <= al_inc_valid;
      al_pend_dec_valid_q <= al_dec_valid;
    end
  end

  always @(posedge clk) begin
    al_pend_inc_tag_q <= al_inc_tag;
    al_pend_dec_tag_q <= al_dec_tag;
  end

  // PREDECODED EVENT TAGS
  // The per-register match reads the tags split into three one-hot fields,
  // with the valid bit folded into the bank field. Each field bit then fans
  // out to a slice of the array instead of every register, which takes the
  // buffer tree off the count update. Entries of fewer than four bits split
  // below the top bit, so both fields keep a bit.
  localparam LO_W = (ENTRY_W > 3) ? 3 : ENTRY_W - 1;
  localparam HI_W = ENTRY_W - LO_W;
  localparam LO_NUM = 1 << LO_W;
  localparam HI_NUM = 1 << HI_W;

  reg [INC_EVENTS*NUM_BANKS-1:0] al_inc_bank_q;
  reg [INC_EVENTS*HI_NUM-1:0] al_inc_hi_q;
  reg [INC_EVENTS*LO_NUM-1:0] al_inc_lo_q;
  reg [RL_SLOTS*NUM_BANKS-1:0] al_dec_bank_q;
  reg [RL_SLOTS*HI_NUM-1:0] al_dec_hi_q;
  reg [RL_SLOTS*LO_NUM-1:0] al_dec_lo_q;
  reg [INC_EVENTS*NUM_BANKS-1:0] inc_bank;
  reg [INC_EVENTS*HI_NUM-1:0] inc_hi;
  reg [INC_EVENTS*LO_NUM-1:0] inc_lo;
  reg [RL_SLOTS*NUM_BANKS-1:0] dec_bank;
  reg [RL_SLOTS*HI_NUM-1:0] dec_hi;
  reg [RL_SLOTS*LO_NUM-1:0] dec_lo;
  integer v;
  integer f;

  always @* begin
    for (v = 0; v < INC_EVENTS; v = v + 1) begin
      for (f = 0; f < NUM_BANKS; f = f + 1) begin
        inc_bank[v*NUM_BANKS+f] = al_inc_valid[v] && (al_inc_tag[v*TAG_W+ENTRY_W+:BANK_W] == f[BANK_W-1:0]);
      end
      for (f = 0; f < HI_NUM; f = f + 1) begin
        inc_hi[v*HI_NUM+f] = (al_inc_tag[v*TAG_W+LO_W+:HI_W] == f[HI_W-1:0]);
      end
      for (f = 0; f < LO_NUM; f = f + 1) begin
        inc_lo[v*LO_NUM+f] = (al_inc_tag[v*TAG_W+:LO_W] == f[LO_W-1:0]);
      end
    end
    for (v = 0; v < RL_SLOTS; v = v + 1) begin
      for (f = 0; f < NUM_BANKS; f = f + 1) begin
        dec_bank[v*NUM_BANKS+f] = al_dec_valid[v] && (al_dec_tag[v*TAG_W+ENTRY_W+:BANK_W] == f[BANK_W-1:0]);
      end
      for (f = 0; f < HI_NUM; f = f + 1) begin
        dec_hi[v*HI_NUM+f] = (al_dec_tag[v*TAG_W+LO_W+:HI_W] == f[HI_W-1:0]);
      end
      for (f = 0; f < LO_NUM; f = f + 1) begin
        dec_lo[v*LO_NUM+f] = (al_dec_tag[v*TAG_W+:LO_W] == f[LO_W-1:0]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_inc_bank_q <= {(INC_EVENTS * NUM_BANKS) {1'b0}};
      al_dec_bank_q <= {(RL_SLOTS * NUM_BANKS) {1'b0}};
    end else begin
      al_inc_bank_q <= inc_bank;
      al_dec_bank_q <= dec_bank;
    end
  end

  always @(posedge clk) begin
    al_inc_hi_q <= inc_hi;
    al_inc_lo_q <= inc_lo;
    al_dec_hi_q <= dec_hi;
    al_dec_lo_q <= dec_lo;
  end

  // PER-REGISTER COUNTS
  wire [COUNT_W-1:0] eff_word[0:TAG_SPACE-1];

  genvar b;
  genvar e;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      for (e = 0; e < BANK_STRIDE; e = e + 1) begin : g_entry
        localparam [TAG_W-1:0] TAG = b * BANK_STRIDE + e;

        if (e < BANK_REGS) begin : g_reg
          reg [COUNT_W-1:0] count_q;
          reg [INC_EVENTS-1:0] inc_hit;
          reg [RL_SLOTS-1:0] dec_hit;
          reg [15:0] inc_bits;
          reg [15:0] dec_bits;
          reg [SUM_W-1:0] inc;
          reg [SUM_W-1:0] dec;
          reg [SUM_W-1:0] total;
          reg [COUNT_W-1:0] eff;
          integer i;

          // Net of every event of the cycle
          always @* begin
            for (i = 0; i < INC_EVENTS; i = i + 1) begin
              inc_hit[i] = al_inc_bank_q[i*NUM_BANKS+b] && al_inc_hi_q[i*HI_NUM+(e>>LO_W)] &&
                           al_inc_lo_q[i*LO_NUM+(e%LO_NUM)];
            end
            for (i = 0; i < RL_SLOTS; i = i + 1) begin
              dec_hit[i] = al_dec_bank_q[i*NUM_BANKS+b] && al_dec_hi_q[i*HI_NUM+(e>>LO_W)] &&
                           al_dec_lo_q[i*LO_NUM+(e%LO_NUM)];
            end
            inc_bits = 16'd0;
            inc_bits[INC_EVENTS-1:0] = inc_hit;
            dec_bits = 16'd0;
            dec_bits[RL_SLOTS-1:0] = dec_hit;
            inc = {{(SUM_W - 5) {1'b0}}, ones16(inc_bits)};
            dec = {{(SUM_W - 5) {1'b0}}, ones16(dec_bits)};
            total = {{(SUM_W - COUNT_W) {1'b0}}, count_q} + inc;
            if (total < dec) begin
              eff = {COUNT_W{1'b0}};
            end else if (total - dec > {{(SUM_W - COUNT_W) {1'b0}}, COUNT_MAX}) begin
              eff = COUNT_MAX;
            end else begin
              eff = total[COUNT_W-1:0] - dec[COUNT_W-1:0];
            end
          end

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              count_q <= {COUNT_W{1'b0}};
            end else begin
              count_q <= eff;
            end
          end

          assign eff_word[TAG] = eff;
          assign al_count[TAG*COUNT_W+:COUNT_W] = count_q;
          assign al_count_eff[TAG*COUNT_W+:COUNT_W] = eff;
          assign al_pend_alloc[TAG] = |inc_hit[RN_WIDTH-1:0];
        end else begin : g_hole
          assign eff_word[TAG] = {COUNT_W{1'b0}};
          assign al_count[TAG*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
          assign al_count_eff[TAG*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
          assign al_pend_alloc[TAG] = 1'b0;
        end
      end
    end
  endgenerate

  // FREE BROADCAST
  // Each release slot checks its own tag, so the broadcast needs no search of
  // the count array. A tag named by several slots is sent by the lowest one.
  // The stored count of each released tag and the release totals are taken
  // a cycle early, from the count being written and the release bus, so the
  // free test starts from flops and only adds this cycle's increments.
  reg [RL_SLOTS*COUNT_W-1:0] rel_count;
  reg [RL_SLOTS*SUM_W-1:0] rel_dec;
  reg [RL_SLOTS-1:0] rel_first;
  integer s;
  integer j;

  always @* begin
    for (s = 0; s < RL_SLOTS; s = s + 1) begin
      rel_count[s*COUNT_W+:COUNT_W] = eff_word[al_dec_tag[s*TAG_W+:TAG_W]];
      rel_dec[s*SUM_W+:SUM_W] = {SUM_W{1'b0}};
      rel_first[s] = 1'b1;
      for (j = 0; j < RL_SLOTS; j = j + 1) begin
        if (al_dec_valid[j] && (al_dec_tag[j*TAG_W+:TAG_W] == al_dec_tag[s*TAG_W+:TAG_W])) begin
          rel_dec[s*SUM_W+:SUM_W] = rel_dec[s*SUM_W+:SUM_W] + {{(SUM_W - 1) {1'b0}}, 1'b1};
          if (j < s) begin
            rel_first[s] = 1'b0;
          end
        end
      end
    end
  end

  reg [RL_SLOTS*COUNT_W-1:0] al_rel_count_q;
  reg [RL_SLOTS*SUM_W-1:0] al_rel_dec_q;
  reg [RL_SLOTS-1:0] al_rel_first_q;
  reg [RL_SLOTS*TAG_W-1:0] al_rel_tag_q;  // copy of the pending tags for the free test

  always @(posedge clk) begin
    al_rel_count_q <= rel_count;
    al_rel_dec_q   <= rel_dec;
    al_rel_first_q <= rel_first;
    al_rel_tag_q   <= al_dec_tag;
  end

  // The free test compares the pending shares of a released tag with the
  // room its stored count leaves below the release total, both thermometer
  // coded. A sum would put a ripple of adders ahead of every unit that drops
  // a freed register in the same cycle. Pending allocations are left out,
  // because only a register with a zero count is allocated and such a
  // register is never freed. The tags compared are a private copy, which
  // keeps the fan-out of the broadcast tags off this path.
  reg [RL_SLOTS*RN_WIDTH*RL_SLOTS-1:0] share_terms;
  wire [RL_SLOTS*RL_SLOTS-1:0] share_num;  // bit j set for more than j

  always @* begin
    for (s = 0; s < RL_SLOTS; s = s + 1) begin
      for (j = 0; j < RN_WIDTH; j = j + 1) begin
        share_terms[(s*RN_WIDTH+j)*RL_SLOTS+:RL_SLOTS] = {
          {(RL_SLOTS - 1) {1'b0}},
          al_pend_inc_valid_q[RN_WIDTH+j] &&
              (al_pend_inc_tag_q[(RN_WIDTH+j)*TAG_W+:TAG_W] == al_rel_tag_q[s*TAG_W+:TAG_W])
        };
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < RL_SLOTS; g = g + 1) begin : g_share
      alp_alloc_therm #(
          .WIDTH(RL_SLOTS),
          .TERMS(RN_WIDTH)
      ) u_share_num (
          .al_terms(share_terms[g*RN_WIDTH*RL_SLOTS+:RN_WIDTH*RL_SLOTS]),
          .al_sum  (share_num[g*RL_SLOTS+:RL_SLOTS])
      );
    end
  endgenerate

  reg [RL_SLOTS-1:0] free_valid;
  reg [RL_SLOTS-1:0] slot_under;
  reg [15:0] slot_match_bits;
  reg [RL_SLOTS:0] slot_room;  // bit j set while j increments still free it
  reg slot_fits;
  reg [COUNT_W-1:0] slot_count;
  reg [SUM_W-1:0] slot_total;
  reg [SUM_W-1:0] slot_dec;

  always @* begin
    for (s = 0; s < RL_SLOTS; s = s + 1) begin
      slot_count = al_rel_count_q[s*COUNT_W+:COUNT_W];
      slot_dec   = al_rel_dec_q[s*SUM_W+:SUM_W];
      slot_room  = {(RL_SLOTS + 1) {1'b0}};
      for (j = 0; j < RL_SLOTS; j = j + 1) begin
        slot_room[j] = (slot_count != {COUNT_W{1'b0}}) &&
                       ({{(SUM_W - COUNT_W) {1'b0}}, slot_count} + j[SUM_W-1:0] <= slot_dec);
      end
      slot_fits = slot_room[0];
      for (j = 0; j < RL_SLOTS; j = j + 1) begin
        slot_fits = slot_fits & (~share_num[s*RL_SLOTS+j] | slot_room[j+1]);
      end
      free_valid[s]   = al_pend_dec_valid_q[s] && al_rel_first_q[s] && slot_fits;

      // Underflow goes to an error flop, so a plain sum over every event serves
      slot_match_bits = 16'd0;
      for (j = 0; j < INC_EVENTS; j = j + 1) begin
        slot_match_bits[j] = al_pend_inc_valid_q[j] &&
                             (al_pend_inc_tag_q[j*TAG_W+:TAG_W] == al_pend_dec_tag_q[s*TAG_W+:TAG_W]);
      end
      slot_total = {{(SUM_W - COUNT_W) {1'b0}}, slot_count} +
          {{(SUM_W - 5) {1'b0}}, ones16(slot_match_bits)};
      slot_under[s] = al_pend_dec_valid_q[s] && (slot_total < slot_dec);
    end
  end

  // Registered, so the cache, the queue and the arbiter take the free from
  // a flop, a cycle after the count reaches zero
  reg [RL_SLOTS-1:0] al_free_valid_q;
  reg [RL_SLOTS*TAG_W-1:0] al_free_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_free_valid_q <= {RL_SLOTS{1'b0}};
    end else begin
      al_free_valid_q <= free_valid;
    end
  end

  always @(posedge clk) begin
    al_free_tag_q <= al_pend_dec_tag_q;
  end

  assign al_free_valid = al_free_valid_q;
  assign al_free_tag   = al_free_tag_q;
  assign al_underflow  = |slot_under;

endmodule
