// Operand lookup of the register cache, tag compare through hit and value
module alp_rcache_lookup (
    cs_rc_en,
    ra_rc_tag,
    rc_req_lines,
    rc_req_pairs,
    rc_valid_q,
    rc_tag_q,
    rc_tag_lines_q,
    rc_tag_pairs_q,
    rc_data_q,
    rc_freed_now,
    rc_fill_valid_q,
    rc_fill_tag_q,
    rc_fill_data_q,
    rc_fill_freed_now,
    rc_hit,
    rc_data
);

  // Build constants are shared by every unit, so not all are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;
  parameter TAG_LINES = 24;
  parameter PAIR_LINES = 20;

  localparam OPNDS = IS_FP ? FP_RD_SLOTS * FP_RD_OPS : INT_RD_SLOTS * INT_RD_OPS;
  localparam RC_ENTRIES = IS_FP ? FP_RC_ENTRIES : INT_RC_ENTRIES;
  localparam FP_FILLS = FP_RD_SLOTS * RC_FILL_SLOT;
  localparam FILL_CODE_W = $clog2(FP_FILLS + 1);
  localparam TAG_PAIRS = PAIR_LINES / 4;

  input cs_rc_en;

  // REQUESTS
  input [OPNDS*TAG_W-1:0] ra_rc_tag;
  // The three-bit lines are read by the FP select only.
  /* verilator lint_off UNUSEDSIGNAL */
  input [OPNDS*TAG_LINES-1:0] rc_req_lines;  // ra_rc_tag decoded
  /* verilator lint_on UNUSEDSIGNAL */
  // The pair lines are read by the FP compare only.
  /* verilator lint_off UNUSEDSIGNAL */
  input [OPNDS*PAIR_LINES-1:0] rc_req_pairs;  // ra_rc_tag decoded by pairs
  /* verilator lint_on UNUSEDSIGNAL */

  // ENTRIES
  input [RC_ENTRIES-1:0] rc_valid_q;
  input [RC_ENTRIES*TAG_W-1:0] rc_tag_q;
  /* verilator lint_off UNUSEDSIGNAL */
  input [RC_ENTRIES*TAG_LINES-1:0] rc_tag_lines_q;  // rc_tag_q decoded
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  input [RC_ENTRIES*PAIR_LINES-1:0] rc_tag_pairs_q;  // rc_tag_q decoded by pairs
  /* verilator lint_on UNUSEDSIGNAL */
  input [RC_ENTRIES*DATA_W-1:0] rc_data_q;
  input [RC_ENTRIES-1:0] rc_freed_now;  // stored tag freed in this cycle

  // FILL ENTRIES
  input [FP_FILLS-1:0] rc_fill_valid_q;
  input [FP_FILLS*TAG_W-1:0] rc_fill_tag_q;
  input [FP_FILLS*DATA_W-1:0] rc_fill_data_q;
  input [FP_FILLS-1:0] rc_fill_freed_now;

  // ANSWERS
  output [OPNDS-1:0] rc_hit;
  output [OPNDS*DATA_W-1:0] rc_data;

  integer i;
  integer o;
  integer g;

  // TAG COMPARE R0
  // The FP cache compares on the one-hot lines of the two-bit tag fields,
  // which each entry keeps beside its tag, and an entry matches when it
  // shares a line with the request in every field. A request bit then drives
  // a few decode gates, where an equality loads it in both polarities at
  // every entry. The integer cache compares the tags, the entry field and
  // the bank field apart, which gave it the better hit path in synthesis of
  // the unit. The few fill entries compare the tags.
  reg [OPNDS*RC_ENTRIES-1:0] rc_match_r0;
  reg [OPNDS*FP_FILLS-1:0] rc_fill_match_r0;

  always @* begin
    for (o = 0; o < OPNDS; o = o + 1) begin
      for (i = 0; i < RC_ENTRIES; i = i + 1) begin
        if (IS_FP != 0) begin
          rc_match_r0[o*RC_ENTRIES+i] = 1'b1;
          for (g = 0; g < TAG_PAIRS; g = g + 1) begin
            if ((rc_tag_pairs_q[i*PAIR_LINES+g*4+:4] &
                 rc_req_pairs[o*PAIR_LINES+g*4+:4]) == 4'd0) begin
              rc_match_r0[o*RC_ENTRIES+i] = 1'b0;
            end
          end
        end else begin
          rc_match_r0[o*RC_ENTRIES+i] =
              rc_tag_q[i*TAG_W+:ENTRY_W] == ra_rc_tag[o*TAG_W+:ENTRY_W] &&
              rc_tag_q[i*TAG_W+ENTRY_W+:BANK_W] == ra_rc_tag[o*TAG_W+ENTRY_W+:BANK_W];
        end
      end
      for (i = 0; i < FP_FILLS; i = i + 1) begin
        rc_fill_match_r0[o*FP_FILLS+i] = rc_fill_tag_q[i*TAG_W+:TAG_W] == ra_rc_tag[o*TAG_W+:TAG_W];
      end
    end
  end

  // HIT R0
  // An entry whose stored tag is freed in this cycle counts as invalid, so a
  // request of a tag freed now misses. The free compares sit on the stored
  // tags, which come from flops, and they leave the request tags unloaded.
  // The enable joins after the tree, and fill entries answer whether or not
  // the cache is enabled.
  reg [OPNDS-1:0] rc_hit_r0;
  reg [RC_ENTRIES-1:0] rc_live;
  reg [FP_FILLS-1:0] rc_fill_live;

  always @* begin
    rc_live = rc_valid_q & ~rc_freed_now;
    rc_fill_live = rc_fill_valid_q & ~rc_fill_freed_now;

    for (o = 0; o < OPNDS; o = o + 1) begin
      rc_hit_r0[o] = (cs_rc_en && |(rc_match_r0[o*RC_ENTRIES+:RC_ENTRIES] & rc_live)) ||
          |(rc_fill_match_r0[o*FP_FILLS+:FP_FILLS] & rc_fill_live);
    end
  end

  assign rc_hit = rc_hit_r0;

  // DATA SELECT R0
  // Each request picks the valid entry that holds its tag, and at most one
  // does, so the values of the picked entries are ORed. Several fills can
  // hold one tag, so the first matching fill gives a code, the index plus one
  // (zero for none), and the fill value is selected by it. A fill and a
  // use-based entry of one tag hold the same value, so the two are ORed.
  reg [OPNDS*RC_ENTRIES-1:0] rc_pick_r0;
  reg [OPNDS*FILL_CODE_W-1:0] rc_fill_code_r0;
  reg [OPNDS*DATA_W-1:0] rc_data_r0;
  reg [FILL_CODE_W-1:0] rc_fill_code;
  reg [FILL_CODE_W-1:0] rc_fill_code_of;  // code of the fill in the loop
  reg [DATA_W-1:0] rc_lookup_data;

  // The FP cache picks on the three-bit lines that each entry also keeps,
  // so the match bits of the hit tree drive nothing else. Lines of one field
  // are ANDed with the request's lines and ORed, and the fields are ANDed.
  // The integer cache encodes the matching entry as its index plus one and
  // picks by that code, which loads the match bits with a few code gates
  // only. Synthesis of the unit gave the better hit path to each of the two
  // on its own class.
  localparam TAG_GROUPS = TAG_LINES / 8;
  localparam RC_CODE_W = $clog2(RC_ENTRIES + 1);

  generate
    if (IS_FP != 0) begin : g_pick_lines
      integer po;
      integer pi;
      integer pg;

      always @* begin
        for (po = 0; po < OPNDS; po = po + 1) begin
          for (pi = 0; pi < RC_ENTRIES; pi = pi + 1) begin
            rc_pick_r0[po*RC_ENTRIES+pi] = rc_valid_q[pi];
            for (pg = 0; pg < TAG_GROUPS; pg = pg + 1) begin
              if ((rc_tag_lines_q[pi*TAG_LINES+pg*8+:8] &
                   rc_req_lines[po*TAG_LINES+pg*8+:8]) == 8'd0) begin
                rc_pick_r0[po*RC_ENTRIES+pi] = 1'b0;
              end
            end
          end
        end
      end
    end else begin : g_pick_code
      reg [RC_CODE_W-1:0] code;
      reg [RC_CODE_W-1:0] code_of;  // code of the entry in the loop
      integer po;
      integer pi;

      always @* begin
        for (po = 0; po < OPNDS; po = po + 1) begin
          code = {RC_CODE_W{1'b0}};
          code_of = {RC_CODE_W{1'b0}};
          for (pi = 0; pi < RC_ENTRIES; pi = pi + 1) begin
            code_of = code_of + 1'b1;
            if (rc_valid_q[pi] && rc_match_r0[po*RC_ENTRIES+pi]) begin
              code = code | code_of;
            end
          end
          code_of = {RC_CODE_W{1'b0}};
          for (pi = 0; pi < RC_ENTRIES; pi = pi + 1) begin
            code_of = code_of + 1'b1;
            rc_pick_r0[po*RC_ENTRIES+pi] = code == code_of;
          end
        end
      end
    end
  endgenerate

  always @* begin
    for (o = 0; o < OPNDS; o = o + 1) begin
      rc_fill_code = {FILL_CODE_W{1'b0}};
      rc_fill_code_of = {FILL_CODE_W{1'b0}};
      for (i = 0; i < FP_FILLS; i = i + 1) begin
        rc_fill_code_of = rc_fill_code_of + 1'b1;
        if (rc_fill_valid_q[i] && rc_fill_match_r0[o*FP_FILLS+i] &&
            rc_fill_code == {FILL_CODE_W{1'b0}}) begin
          rc_fill_code = rc_fill_code_of;
        end
      end
      rc_fill_code_r0[o*FILL_CODE_W+:FILL_CODE_W] = rc_fill_code;
    end

    for (o = 0; o < OPNDS; o = o + 1) begin
      rc_lookup_data = {DATA_W{1'b0}};
      for (i = 0; i < RC_ENTRIES; i = i + 1) begin
        if (rc_pick_r0[o*RC_ENTRIES+i]) begin
          rc_lookup_data = rc_lookup_data | rc_data_q[i*DATA_W+:DATA_W];
        end
      end
      rc_fill_code_of = {FILL_CODE_W{1'b0}};
      for (i = 0; i < FP_FILLS; i = i + 1) begin
        rc_fill_code_of = rc_fill_code_of + 1'b1;
        if (rc_fill_code_r0[o*FILL_CODE_W+:FILL_CODE_W] == rc_fill_code_of) begin
          rc_lookup_data = rc_lookup_data | rc_fill_data_q[i*DATA_W+:DATA_W];
        end
      end
      rc_data_r0[o*DATA_W+:DATA_W] = rc_lookup_data;
    end
  end

  assign rc_data = rc_data_r0;

endmodule
