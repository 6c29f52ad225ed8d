// Insert decision of the register cache, from WB1 requests to entry targets
module alp_rcache_insert (
    clk,
    rst_n,
    cs_rc_en,
    wb_tag,
    rc_cand_valid_wb1,
    rc_cand_tag_wb1,
    rc_cand_count_wb1,
    al_free_valid,
    al_free_tag,
    rc_alloc_valid_q,
    rc_alloc_tag_q,
    rc_valid_q,
    rc_tag_q,
    rc_wrote,
    rc_write,
    rc_list_good,
    rc_list_entry,
    rc_write_wb1,
    rc_target_wb1,
    rc_inplace_write,
    rc_slot_written
);

  // Build constants are shared by every unit, so not all are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam RC_ENTRIES = IS_FP ? FP_RC_ENTRIES : INT_RC_ENTRIES;
  localparam NUM_CANDS = WB_PORTS;
  localparam LIST_LEN = 2 * NUM_CANDS;

  input clk;
  input rst_n;
  input cs_rc_en;

  // INSERT REQUESTS
  input [WB_PORTS*TAG_W-1:0] wb_tag;  // bus tags, a cycle ahead of WB1
  input [NUM_CANDS-1:0] rc_cand_valid_wb1;
  input [NUM_CANDS*TAG_W-1:0] rc_cand_tag_wb1;
  input [NUM_CANDS*USE_W-1:0] rc_cand_count_wb1;

  // FREES AND ALLOCATIONS
  input [RL_SLOTS-1:0] al_free_valid;
  input [RL_SLOTS*TAG_W-1:0] al_free_tag;
  input [RN_WIDTH-1:0] rc_alloc_valid_q;  // allocation of the cycle before
  input [RN_WIDTH*TAG_W-1:0] rc_alloc_tag_q;

  // ENTRIES
  input [RC_ENTRIES-1:0] rc_valid_q;
  input [RC_ENTRIES*TAG_W-1:0] rc_tag_q;
  input [RC_ENTRIES*NUM_CANDS-1:0] rc_wrote;  // entry written by request
  input [RC_ENTRIES-1:0] rc_write;

  // VICTIM LIST
  input [LIST_LEN-1:0] rc_list_good;
  input [LIST_LEN*RC_ENTRIES-1:0] rc_list_entry;

  // WRITES
  output reg [NUM_CANDS-1:0] rc_write_wb1;
  output reg [NUM_CANDS*RC_ENTRIES-1:0] rc_target_wb1;  // one-hot entry per request
  output reg [RC_ENTRIES-1:0] rc_inplace_write;
  output reg [LIST_LEN-1:0] rc_slot_written;  // slot taken by a written victim

  integer i;
  integer f;
  integer c;
  integer d;
  integer s;

  // STALE REQUESTS
  // A tag freed in this cycle or allocated in the previous cycle must not be
  // inserted.
  reg [NUM_CANDS-1:0] rc_cand_stale_wb1;

  always @* begin
    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      rc_cand_stale_wb1[c] = 1'b0;
      for (f = 0; f < RL_SLOTS; f = f + 1) begin
        if (al_free_valid[f] && al_free_tag[f*TAG_W+:TAG_W] == rc_cand_tag_wb1[c*TAG_W+:TAG_W]) begin
          rc_cand_stale_wb1[c] = 1'b1;
        end
      end
      for (f = 0; f < RN_WIDTH; f = f + 1) begin
        if (rc_alloc_valid_q[f] &&
            rc_alloc_tag_q[f*TAG_W+:TAG_W] == rc_cand_tag_wb1[c*TAG_W+:TAG_W]) begin
          rc_cand_stale_wb1[c] = 1'b1;
        end
      end
    end
  end

  // IN-PLACE COMPARE, A CYCLE EARLY
  // The bus tags are compared with the entry tags in the cycle before WB1,
  // which takes the in-place compare off the insert path. An entry written
  // in that cycle takes its new tag from a WB1 request of the cycle, so the
  // bus tags are also compared with the WB1 tags, and the writer of each entry
  // is kept. A WB1 tag equals the bus tag of its port in the cycle before
  // whenever the port is valid.
  reg [NUM_CANDS*RC_ENTRIES-1:0] rc_early_match;
  reg [NUM_CANDS*NUM_CANDS-1:0] rc_pair;  // bus tag against WB1 tag
  reg [NUM_CANDS*RC_ENTRIES-1:0] rc_early_match_q;
  reg [NUM_CANDS*NUM_CANDS-1:0] rc_pair_q;
  reg [RC_ENTRIES*NUM_CANDS-1:0] rc_wrote_q;
  reg [RC_ENTRIES-1:0] rc_written_q;

  always @* begin
    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      for (i = 0; i < RC_ENTRIES; i = i + 1) begin
        rc_early_match[c*RC_ENTRIES+i] = rc_tag_q[i*TAG_W+:TAG_W] == wb_tag[c*TAG_W+:TAG_W];
      end
      for (d = 0; d < NUM_CANDS; d = d + 1) begin
        rc_pair[c*NUM_CANDS+d] = wb_tag[c*TAG_W+:TAG_W] == rc_cand_tag_wb1[d*TAG_W+:TAG_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_wrote_q   <= {RC_ENTRIES * NUM_CANDS{1'b0}};
      rc_written_q <= {RC_ENTRIES{1'b0}};
    end else begin
      rc_wrote_q   <= rc_wrote;
      rc_written_q <= rc_write;
    end
  end

  // The compares are read only under an entry's valid bit.
  always @(posedge clk) begin
    rc_early_match_q <= rc_early_match;
    rc_pair_q <= rc_pair;
  end

  // INSERT QUALIFY WB1
  // A request is dropped for a repeated tag, a stale tag or the zero tag, and
  // is taken only while the cache is enabled and its tag has uses left.
  reg [NUM_CANDS-1:0] rc_take_wb1;
  reg [NUM_CANDS-1:0] rc_inplace_wb1;
  reg [NUM_CANDS-1:0] rc_seek_wb1;
  reg [NUM_CANDS*RC_ENTRIES-1:0] rc_match_wb1;
  reg [NUM_CANDS*NUM_CANDS-1:0] rc_need_rank_wb1;  // one-hot
  reg [LIST_LEN*NUM_CANDS-1:0] rc_need_ahead;
  reg [RC_ENTRIES-1:0] rc_inplace_mask_wb1;
  reg rc_cand_ok;
  reg rc_cand_useful;

  always @* begin
    rc_inplace_mask_wb1 = {RC_ENTRIES{1'b0}};
    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      rc_cand_ok = rc_cand_valid_wb1[c] && rc_cand_tag_wb1[c*TAG_W+:TAG_W] != ZERO_TAG;
      for (d = 0; d < NUM_CANDS; d = d + 1) begin
        if (d < c && rc_cand_valid_wb1[d] &&
            rc_cand_tag_wb1[d*TAG_W+:TAG_W] == rc_cand_tag_wb1[c*TAG_W+:TAG_W]) begin
          rc_cand_ok = 1'b0;
        end
      end
      if (rc_cand_stale_wb1[c]) begin
        rc_cand_ok = 1'b0;
      end

      rc_cand_useful = cs_rc_en && rc_cand_count_wb1[c*USE_W+:USE_W] != {USE_W{1'b0}};
      rc_take_wb1[c] = rc_cand_ok && rc_cand_useful;

      for (i = 0; i < RC_ENTRIES; i = i + 1) begin
        rc_match_wb1[c*RC_ENTRIES+i] = rc_valid_q[i] && (rc_written_q[i] ?
            |(rc_wrote_q[i*NUM_CANDS+:NUM_CANDS] & rc_pair_q[c*NUM_CANDS+:NUM_CANDS]) :
            rc_early_match_q[c*RC_ENTRIES+i]);
      end
      rc_inplace_wb1[c] = |rc_match_wb1[c*RC_ENTRIES+:RC_ENTRIES];
      if (rc_cand_valid_wb1[c]) begin
        rc_inplace_mask_wb1 = rc_inplace_mask_wb1 | rc_match_wb1[c*RC_ENTRIES+:RC_ENTRIES];
      end

      // Every valid request reserves a victim, before its use count and tag
      // compares are known, which keeps the use-table read off the victim
      // choice.
      rc_seek_wb1[c] = rc_cand_valid_wb1[c];
    end

    rc_need_ahead = ahead_code({{(LIST_LEN - NUM_CANDS) {1'b0}}, rc_seek_wb1});
    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      rc_need_rank_wb1[c*NUM_CANDS+:NUM_CANDS] = exact_count(rc_need_ahead[c*NUM_CANDS+:NUM_CANDS]);
    end
  end

  // VICTIM ASSIGN WB1
  // The list was ranked from the previous cycle's state. Entries written in
  // that cycle were marked unusable as the list was registered, and the
  // usable slots are reserved in request order. A victim that an insert
  // request of this cycle names is not taken, because that request may update
  // it in place, and its reserving request is dropped.
  reg [LIST_LEN*NUM_CANDS-1:0] rc_list_ahead;
  reg [LIST_LEN*NUM_CANDS-1:0] rc_list_rank;  // one-hot, zero past the last request
  reg [LIST_LEN-1:0] rc_list_named;  // entry named by an insert request
  reg rc_victim_named;
  reg rc_victim_found;
  reg [RC_ENTRIES-1:0] rc_victim_entry;
  reg [LIST_LEN*NUM_CANDS-1:0] rc_slot_take;  // slot reserved by request

  always @* begin
    rc_list_ahead = ahead_code(rc_list_good);
    for (s = 0; s < LIST_LEN; s = s + 1) begin
      rc_list_rank[s*NUM_CANDS+:NUM_CANDS] = exact_count(rc_list_ahead[s*NUM_CANDS+:NUM_CANDS]);
      rc_list_named[s] = |(rc_list_entry[s*RC_ENTRIES+:RC_ENTRIES] & rc_inplace_mask_wb1);
    end

    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      rc_victim_found = 1'b0;
      rc_victim_named = 1'b0;
      rc_victim_entry = {RC_ENTRIES{1'b0}};
      for (s = 0; s < LIST_LEN; s = s + 1) begin
        rc_slot_take[s*NUM_CANDS+c] = rc_list_good[s] &&
            |(rc_list_rank[s*NUM_CANDS+:NUM_CANDS] & rc_need_rank_wb1[c*NUM_CANDS+:NUM_CANDS]);
        if (rc_slot_take[s*NUM_CANDS+c]) begin
          rc_victim_found = 1'b1;
          rc_victim_named = rc_victim_named | rc_list_named[s];
          rc_victim_entry = rc_victim_entry | rc_list_entry[s*RC_ENTRIES+:RC_ENTRIES];
        end
      end
      rc_write_wb1[c] = rc_take_wb1[c] && (rc_inplace_wb1[c] ||
          (rc_victim_found && !rc_victim_named));
      if (rc_inplace_wb1[c]) begin
        rc_target_wb1[c*RC_ENTRIES+:RC_ENTRIES] = rc_match_wb1[c*RC_ENTRIES+:RC_ENTRIES];
      end else begin
        rc_target_wb1[c*RC_ENTRIES+:RC_ENTRIES] = rc_victim_entry;
      end
    end

    // The same writes split by kind, for the victim list
    rc_inplace_write = {RC_ENTRIES{1'b0}};
    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      if (rc_write_wb1[c] && rc_inplace_wb1[c]) begin
        rc_inplace_write = rc_inplace_write | rc_match_wb1[c*RC_ENTRIES+:RC_ENTRIES];
      end
    end
    for (s = 0; s < LIST_LEN; s = s + 1) begin
      rc_slot_written[s] = 1'b0;
      for (c = 0; c < NUM_CANDS; c = c + 1) begin
        if (rc_slot_take[s*NUM_CANDS+c] && rc_write_wb1[c] && !rc_inplace_wb1[c]) begin
          rc_slot_written[s] = 1'b1;
        end
      end
    end
  end

  // AHEAD CODES
  // Bit k of a position's code is set when at least k+1 set bits lie below
  // it. The codes are merged in a log-depth prefix rather than a ripple,
  // because the victim slots are matched to requests by them.
  function automatic [LIST_LEN*NUM_CANDS-1:0] ahead_code;
    input [LIST_LEN-1:0] bits;
    reg [LIST_LEN*NUM_CANDS-1:0] code;
    reg [NUM_CANDS-1:0] low;
    reg [NUM_CANDS-1:0] high;
    reg [NUM_CANDS-1:0] sum;
    integer n;
    integer span;
    integer k;
    integer j;
    begin
      for (n = 0; n < LIST_LEN; n = n + 1) begin
        code[n*NUM_CANDS+:NUM_CANDS] = {{(NUM_CANDS - 1) {1'b0}}, bits[n]};
      end
      for (span = 1; span < LIST_LEN; span = span * 2) begin
        for (n = LIST_LEN - 1; n >= span; n = n - 1) begin
          low  = code[(n-span)*NUM_CANDS+:NUM_CANDS];
          high = code[n*NUM_CANDS+:NUM_CANDS];
          for (k = 0; k < NUM_CANDS; k = k + 1) begin
            sum[k] = low[k] | high[k];
            for (j = 0; j < k; j = j + 1) begin
              sum[k] = sum[k] | (low[j] & high[k-1-j]);
            end
          end
          code[n*NUM_CANDS+:NUM_CANDS] = sum;
        end
      end
      ahead_code = {code[0+:(LIST_LEN-1)*NUM_CANDS], {NUM_CANDS{1'b0}}};
    end
  endfunction

  // One-hot count of an ahead code, zero from NUM_CANDS on
  function automatic [NUM_CANDS-1:0] exact_count;
    input [NUM_CANDS-1:0] code;
    integer k;
    begin
      exact_count[0] = !code[0];
      for (k = 1; k < NUM_CANDS; k = k + 1) begin
        exact_count[k] = code[k-1] && !code[k];
      end
    end
  endfunction

endmodule
