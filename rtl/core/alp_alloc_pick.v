// Candidate picker, two free registers per bank taken in bank order
module alp_alloc_pick (
    clk,
    rst_n,
    al_next_free,
    rn_pick_valid,
    rn_pick_tid,
    al_pick_free,
    pm_bank_on,
    pm_bank_waking,
    al_occ_owned,
    al_occ_before,
    al_cand_valid,
    al_cand_tag,
    al_pick_bank,
    al_pick_total
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_STRIDE = 1 << ENTRY_W;
  localparam NODES = 2 * BANK_STRIDE - 1;  // merge tree over one bank
  localparam KEEP = 4;  // entries kept per bank
  localparam NODE_NUM_W = 3;  // entries found under a node, 0 to KEEP
  localparam START_W = BANK_W + 2;  // first slot of a bank, up to 2 * (NUM_BANKS - 1)
  localparam NUM_W = 2;  // free registers found in a bank, 0 to 2

  // BANK CLASSES IN OFFER ORDER
  localparam [1:0] CAT_OWN = 2'd0;  // owned by the thread, or mixed
  localparam [1:0] CAT_EMPTY = 2'd1;
  localparam [1:0] CAT_WAKING = 2'd2;
  localparam [1:0] CAT_OTHER = 2'd3;  // owned by the other thread

  input clk;
  input rst_n;
  input [TAG_SPACE-1:0] al_next_free;
  input rn_pick_valid;
  input [THREAD_W-1:0] rn_pick_tid;
  input [TAG_SPACE-1:0] al_pick_free;

  // BANK STATE
  input [NUM_BANKS-1:0] pm_bank_on;
  input [NUM_BANKS-1:0] pm_bank_waking;
  input [NUM_BANKS*NUM_THREADS-1:0] al_occ_owned;
  input [NUM_BANKS*NUM_BANKS-1:0] al_occ_before;

  // OFFER
  output [RN_WIDTH-1:0] al_cand_valid;
  output [RN_WIDTH*TAG_W-1:0] al_cand_tag;
  output [NUM_BANKS-1:0] al_pick_bank;
  output [START_W-1:0] al_pick_total;

  // KEPT ENTRIES PER BANK
  // The search over a bank runs a cycle ahead on the counts as they will be
  // stored, and keeps the first four entries. Two of them may be held by RN2
  // in the pick cycle, which leaves two to offer.
  reg [NODE_NUM_W-1:0] node_num[0:NODES-1];
  reg [ENTRY_W-1:0] node_idx[0:NODES*KEEP-1];
  reg [NODE_NUM_W-1:0] keep_num[0:NUM_BANKS-1];
  reg [ENTRY_W-1:0] keep_idx[0:NUM_BANKS*KEEP-1];
  reg [NODE_NUM_W:0] node_sum;
  reg [ENTRY_W-1:0] node_pick;
  integer b;
  integer n;
  integer p;
  integer q;
  reg [NODE_NUM_W-1:0] node_gap;

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      for (n = 0; n < BANK_STRIDE; n = n + 1) begin
        node_num[BANK_STRIDE-1+n] = {{(NODE_NUM_W - 1) {1'b0}}, al_next_free[b*BANK_STRIDE+n]};
        for (p = 0; p < KEEP; p = p + 1) begin
          node_idx[(BANK_STRIDE-1+n)*KEEP+p] = n[ENTRY_W-1:0];
        end
      end
      for (n = BANK_STRIDE - 2; n >= 0; n = n - 1) begin
        node_sum = {1'b0, node_num[2*n+1]} + {1'b0, node_num[2*n+2]};
        node_num[n] = (node_sum > KEEP) ? KEEP[NODE_NUM_W-1:0] : node_sum[NODE_NUM_W-1:0];
        for (p = 0; p < KEEP; p = p + 1) begin
          node_pick = node_idx[(2*n+2)*KEEP];
          for (q = 0; q <= p; q = q + 1) begin
            node_gap = p[NODE_NUM_W-1:0] - q[NODE_NUM_W-1:0];
            if (node_num[2*n+1] == node_gap) begin
              node_pick = node_idx[(2*n+2)*KEEP+q];
            end
          end
          if (node_num[2*n+1] > p[NODE_NUM_W-1:0]) begin
            node_pick = node_idx[(2*n+1)*KEEP+p];
          end
          node_idx[n*KEEP+p] = node_pick;
        end
      end
      keep_num[b] = node_num[0];
      for (p = 0; p < KEEP; p = p + 1) begin
        keep_idx[b*KEEP+p] = node_idx[p];
      end
    end
  end

  // After reset every register is free, so the kept entries are the first four
  reg [NODE_NUM_W-1:0] al_keep_num_q[0:NUM_BANKS-1];
  reg [ENTRY_W-1:0] al_keep_idx_q[0:NUM_BANKS*KEEP-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        al_keep_num_q[b] <= KEEP[NODE_NUM_W-1:0];
        for (p = 0; p < KEEP; p = p + 1) begin
          al_keep_idx_q[b*KEEP+p] <= p[ENTRY_W-1:0];
        end
      end
    end else begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        al_keep_num_q[b] <= keep_num[b];
        for (p = 0; p < KEEP; p = p + 1) begin
          al_keep_idx_q[b*KEEP+p] <= keep_idx[b*KEEP+p];
        end
      end
    end
  end

  // FIRST TWO FREE PER BANK
  reg [NUM_W-1:0] bank_num[0:NUM_BANKS-1];
  reg [ENTRY_W-1:0] bank_first[0:NUM_BANKS-1];
  reg [ENTRY_W-1:0] bank_second[0:NUM_BANKS-1];
  reg kept_free;

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      bank_num[b]    = 2'd0;
      bank_first[b]  = al_keep_idx_q[b*KEEP];
      bank_second[b] = al_keep_idx_q[b*KEEP+1];
      for (p = 0; p < KEEP; p = p + 1) begin
        kept_free = (al_keep_num_q[b] > p[NODE_NUM_W-1:0]) &&
                    al_pick_free[{b[BANK_W-1:0], al_keep_idx_q[b*KEEP+p]}];
        if (kept_free && (bank_num[b] == 2'd0)) begin
          bank_first[b] = al_keep_idx_q[b*KEEP+p];
          bank_num[b]   = 2'd1;
        end else if (kept_free && (bank_num[b] == 2'd1)) begin
          bank_second[b] = al_keep_idx_q[b*KEEP+p];
          bank_num[b]    = 2'd2;
        end
      end
    end
  end

  // BANK CLASS
  reg [1:0] bank_cat[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] bank_ok;
  reg [NUM_THREADS-1:0] owners;
  reg [NUM_THREADS-1:0] self_mask;
  integer t;

  always @* begin
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      self_mask[t] = (rn_pick_tid == t[THREAD_W-1:0]);
    end
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      owners = al_occ_owned[b*NUM_THREADS+:NUM_THREADS];
      bank_ok[b] = pm_bank_on[b] || pm_bank_waking[b];
      if (!pm_bank_on[b]) begin
        bank_cat[b] = CAT_WAKING;
      end else if ((owners & self_mask) != {NUM_THREADS{1'b0}}) begin
        bank_cat[b] = CAT_OWN;
      end else if (owners == {NUM_THREADS{1'b0}}) begin
        bank_cat[b] = CAT_EMPTY;
      end else begin
        bank_cat[b] = CAT_OTHER;
      end
    end
  end

  // FIRST SLOT OF EACH BANK
  reg [START_W-1:0] bank_start[0:NUM_BANKS-1];
  reg ahead;
  integer a;

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      bank_start[b] = {START_W{1'b0}};
      for (a = 0; a < NUM_BANKS; a = a + 1) begin
        ahead = (a != b) && bank_ok[a] &&
                ((bank_cat[a] < bank_cat[b]) ||
                 ((bank_cat[a] == bank_cat[b]) && al_occ_before[a*NUM_BANKS+b]));
        if (ahead) begin
          bank_start[b] = bank_start[b] + {{(START_W - NUM_W) {1'b0}}, bank_num[a]};
        end
      end
    end
  end

  // OFFER SIZE
  // Summed apart from the slot select, so the wake request skips that path
  reg [START_W-1:0] pick_total;

  always @* begin
    pick_total = {START_W{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (bank_ok[b]) begin
        pick_total = pick_total + {{(START_W - NUM_W) {1'b0}}, bank_num[b]};
      end
    end
  end

  assign al_pick_total = pick_total;

  // SLOT SELECT
  // Banks fill the slots from 0 in their strict order, so the valid bits
  // follow from the offer size alone and rename's count check skips the
  // slot select.
  reg [RN_WIDTH-1:0] cand_valid;
  reg [RN_WIDTH*TAG_W-1:0] cand_tag;
  reg [NUM_BANKS-1:0] pick_bank;
  reg take_first;
  reg take_second;
  integer k;

  always @* begin
    for (k = 0; k < RN_WIDTH; k = k + 1) begin
      cand_valid[k] = rn_pick_valid && (pick_total > k[START_W-1:0]);
    end
  end

  always @* begin
    cand_tag  = {(RN_WIDTH * TAG_W) {1'b0}};
    pick_bank = {NUM_BANKS{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      pick_bank[b] = rn_pick_valid && bank_ok[b] && (bank_num[b] != 2'd0) &&
                     (bank_start[b] < RN_WIDTH);
      for (k = 0; k < RN_WIDTH; k = k + 1) begin
        take_first = rn_pick_valid && bank_ok[b] && (bank_num[b] != 2'd0) &&
                     (bank_start[b] == k[START_W-1:0]);
        take_second = rn_pick_valid && bank_ok[b] && (bank_num[b] == 2'd2) &&
                      (bank_start[b] + 1'b1 == k[START_W-1:0]);
        cand_tag[k*TAG_W+:TAG_W] = cand_tag[k*TAG_W+:TAG_W] |
                                   ({TAG_W{take_first}} & {b[BANK_W-1:0], bank_first[b]}) |
                                   ({TAG_W{take_second}} & {b[BANK_W-1:0], bank_second[b]});
      end
    end
  end

  assign al_cand_valid = cand_valid;
  assign al_cand_tag   = cand_tag;
  assign al_pick_bank  = pick_bank;

endmodule
