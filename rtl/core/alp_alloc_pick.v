// Candidate picker, two free registers per bank taken in bank order
module alp_alloc_pick (
    clk,
    rst_n,
    al_free_kept,
    al_free_killed,
    rn_pick_valid,
    rn_pick_tid,
    rn_pick_need,
    al_held_valid,
    al_held_tag,
    al_held_one,
    al_held_two,
    al_held_free,
    al_search_kill,
    pm_bank_on,
    pm_bank_waking,
    al_occ_owned,
    al_occ_before,
    al_cand_valid,
    al_cand_tag,
    al_pick_bank,
    al_take_one,
    al_take_two,
    al_need_take_one,
    al_need_take_two,
    al_pick_total,
    al_cap_base,
    al_cap_reserve
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_STRIDE = 1 << ENTRY_W;
  localparam NODES = 2 * BANK_STRIDE - 1;  // merge tree over one bank
  localparam KEEP = 4;  // entries kept per bank
  localparam START_W = BANK_W + 2;  // first slot of a bank, up to 2 * (NUM_BANKS - 1)
  localparam NUM_W = 2;  // free registers found in a bank, 0 to 2
  localparam FREE_LEVELS = 6;  // free count limit, KEEP plus two held
  localparam THERM_W = FREE_LEVELS;
  localparam SEARCHES = 2;  // RN2 group kept, RN2 group killed

  // BANK CLASSES IN OFFER ORDER, ONE-HOT
  localparam CLASSES = 4;
  localparam CLS_OWN = 0;  // owned by the thread, or mixed
  localparam CLS_EMPTY = 1;
  localparam CLS_WAKING = 2;
  localparam CLS_OTHER = 3;  // owned by the other thread

  input clk;
  input rst_n;
  input [TAG_SPACE-1:0] al_free_kept;  // next-cycle free set, RN2 group kept
  input [TAG_SPACE-1:0] al_free_killed;  // the same with the RN2 group killed
  input rn_pick_valid;
  input [THREAD_W-1:0] rn_pick_tid;
  input [RN_CNT_W-1:0] rn_pick_need;
  input [RN_WIDTH-1:0] al_held_valid;
  input [RN_WIDTH*TAG_W-1:0] al_held_tag;
  input [NUM_BANKS-1:0] al_held_one;  // at least one register of the bank held
  input [NUM_BANKS-1:0] al_held_two;  // two held
  input [NUM_BANKS-1:0] al_held_free;  // held group of the bank killed in RN2, by its counts
  input [NUM_BANKS-1:0] al_search_kill;  // the same by its tags

  // BANK STATE
  input [NUM_BANKS-1:0] pm_bank_on;
  input [NUM_BANKS-1:0] pm_bank_waking;
  input [NUM_BANKS*NUM_THREADS-1:0] al_occ_owned;
  input [NUM_BANKS*NUM_BANKS-1:0] al_occ_before;

  // OFFER
  output [RN_WIDTH-1:0] al_cand_valid;
  output [RN_WIDTH*TAG_W-1:0] al_cand_tag;
  output [NUM_BANKS-1:0] al_pick_bank;
  output [NUM_BANKS-1:0] al_take_one;  // one register taken by the need
  output [NUM_BANKS-1:0] al_take_two;  // two taken
  output [(RN_WIDTH+1)*NUM_BANKS-1:0] al_need_take_one;  // the same for each need
  output [(RN_WIDTH+1)*NUM_BANKS-1:0] al_need_take_two;
  output [START_W-1:0] al_pick_total;
  output [CAP_W-1:0] al_cap_base;  // capacity before the take
  output [2*NUM_BANKS-1:0] al_cap_reserve;  // reserve registers taken

  // KEPT ENTRIES PER BANK
  // The search over a bank runs a cycle ahead on the counts as they will be
  // stored, and keeps the first four entries. Two of them may be held by RN2
  // in the pick cycle, which leaves two to offer. The same tree counts the
  // free entries up to six, so the count less the held ones is still exact
  // up to four. Counts are thermometer coded (bit j set for more than j
  // entries), which keeps every tree level to an AND-OR.
  //
  // The kill of the RN2 group comes late from the redirect ports and frees
  // its held registers. The search runs on the free set both with and
  // without them, and the kill only selects the result for the flops,
  // because a kill that entered the free set would not fit in the cycle.
  `include "alp_therm_add.vh"

  reg [FREE_LEVELS-1:0] node_num[0:NODES-1];
  reg [ENTRY_W-1:0] node_idx[0:NODES*KEEP-1];
  reg [FREE_LEVELS-1:0] keep_num[0:SEARCHES*NUM_BANKS-1];
  reg [ENTRY_W-1:0] keep_idx[0:SEARCHES*NUM_BANKS*KEEP-1];
  reg [FREE_LEVELS:0] left_num;
  reg [ENTRY_W-1:0] node_pick;
  reg [TAG_SPACE-1:0] al_next_free;  // free set of one search
  reg left_exact;
  integer search;
  integer b;
  integer n;
  integer p;
  integer q;

  always @* begin
    for (search = 0; search < SEARCHES; search = search + 1) begin
      al_next_free = (search == 0) ? al_free_kept : al_free_killed;
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        for (n = 0; n < BANK_STRIDE; n = n + 1) begin
          node_num[BANK_STRIDE-1+n] = {{(FREE_LEVELS - 1) {1'b0}}, al_next_free[b*BANK_STRIDE+n]};
          for (p = 0; p < KEEP; p = p + 1) begin
            node_idx[(BANK_STRIDE-1+n)*KEEP+p] = n[ENTRY_W-1:0];
          end
        end
        for (n = BANK_STRIDE - 2; n >= 0; n = n - 1) begin
          node_num[n] = therm_add(node_num[2*n+1], node_num[2*n+2]);

          // Bit 0 stands for at least zero entries
          left_num = {node_num[2*n+1], 1'b1};
          for (p = 0; p < KEEP; p = p + 1) begin
            node_pick = {ENTRY_W{left_num[p+1]}} & node_idx[(2*n+1)*KEEP+p];
            for (q = 0; q <= p; q = q + 1) begin
              left_exact = left_num[p-q] & ~left_num[p-q+1];
              node_pick  = node_pick | ({ENTRY_W{left_exact}} & node_idx[(2*n+2)*KEEP+q]);
            end
            node_idx[n*KEEP+p] = node_pick;
          end
        end
        keep_num[search*NUM_BANKS+b] = node_num[0];
        for (p = 0; p < KEEP; p = p + 1) begin
          keep_idx[(search*NUM_BANKS+b)*KEEP+p] = node_idx[p];
        end
      end
    end
  end

  // After reset every register is free, so the kept entries are the first four
  reg [FREE_LEVELS-1:0] al_keep_num_q[0:NUM_BANKS-1];
  reg [ENTRY_W-1:0] al_keep_idx_q[0:NUM_BANKS*KEEP-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        al_keep_num_q[b] <= {FREE_LEVELS{1'b1}};
        for (p = 0; p < KEEP; p = p + 1) begin
          al_keep_idx_q[b*KEEP+p] <= p[ENTRY_W-1:0];
        end
      end
    end else begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        al_keep_num_q[b] <= al_search_kill[b] ? keep_num[NUM_BANKS+b] : keep_num[b];
        for (p = 0; p < KEEP; p = p + 1) begin
          al_keep_idx_q[b*KEEP+p] <= al_search_kill[b] ? keep_idx[(NUM_BANKS+b)*KEEP+p] :
              keep_idx[b*KEEP+p];
        end
      end
    end
  end

  // HELD BY RN2
  // Every register RN2 holds was counted free a cycle ago, so the free count
  // of a bank is its kept count less its held registers. A kept entry is
  // still free unless RN2 holds it.
  reg [KEEP-1:0] kept_held[0:NUM_BANKS-1];
  reg [TAG_W-1:0] held_tag;
  integer h;

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      kept_held[b] = {KEEP{1'b0}};
      for (h = 0; h < RN_WIDTH; h = h + 1) begin
        held_tag = al_held_tag[h*TAG_W+:TAG_W];
        for (p = 0; p < KEEP; p = p + 1) begin
          if (al_held_valid[h] && (held_tag == {b[BANK_W-1:0], al_keep_idx_q[b*KEEP+p]})) begin
            kept_held[b][p] = 1'b1;
          end
        end
      end
    end
  end

  // FREE REGISTERS PER BANK
  // Registers past the last two free ones of a bank are offered first, and
  // the last two are its reserve.
  reg [FREE_LEVELS-1:0] kept_num;
  reg [KEEP-1:0] free_num;  // thermometer, held registers taken off
  reg [NUM_W-1:0] bank_num[0:NUM_BANKS-1];  // offered in all
  reg [NUM_W-1:0] bank_extra[0:NUM_BANKS-1];  // beyond the reserve
  reg [NUM_W-1:0] bank_spare[0:NUM_BANKS-1];  // from the reserve

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      kept_num = al_keep_num_q[b];
      if (al_held_two[b]) begin
        free_num = kept_num[KEEP+1:2];
      end else if (al_held_one[b]) begin
        free_num = kept_num[KEEP:1];
      end else begin
        free_num = kept_num[KEEP-1:0];
      end
      bank_num[b]   = {free_num[1], free_num[0] & ~free_num[1]};
      bank_extra[b] = {free_num[3], free_num[2] & ~free_num[3]};
      bank_spare[b] = bank_num[b] - bank_extra[b];
    end
  end

  // FIRST TWO FREE PER BANK
  reg [ENTRY_W-1:0] bank_first [0:NUM_BANKS-1];
  reg [ENTRY_W-1:0] bank_second[0:NUM_BANKS-1];
  reg [  NUM_W-1:0] found;

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      found          = 2'd0;
      bank_first[b]  = al_keep_idx_q[b*KEEP];
      bank_second[b] = al_keep_idx_q[b*KEEP+1];
      for (p = 0; p < KEEP; p = p + 1) begin
        if (al_keep_num_q[b][p] && !kept_held[b][p]) begin
          if (found == 2'd0) begin
            bank_first[b] = al_keep_idx_q[b*KEEP+p];
            found = 2'd1;
          end else if (found == 2'd1) begin
            bank_second[b] = al_keep_idx_q[b*KEEP+p];
            found = 2'd2;
          end
        end
      end
    end
  end

  // BANK CLASS FOR EACH THREAD
  // Classes and the slot sums below are worked out for every thread, and
  // the picked thread selects the sums at the end. The thread choice comes
  // late from rename, so it only passes the final select.
  reg [CLASSES-1:0] bank_cls[0:NUM_THREADS*NUM_BANKS-1];
  reg [NUM_BANKS-1:0] bank_ok;
  reg [NUM_THREADS-1:0] owners;
  reg own;
  integer t;

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      owners = al_occ_owned[b*NUM_THREADS+:NUM_THREADS];
      bank_ok[b] = pm_bank_on[b] || pm_bank_waking[b];
      for (t = 0; t < NUM_THREADS; t = t + 1) begin
        own = owners[t];
        bank_cls[t*NUM_BANKS+b] = {CLASSES{1'b0}};
        bank_cls[t*NUM_BANKS+b][CLS_OWN] = pm_bank_on[b] & own;
        bank_cls[t*NUM_BANKS+b][CLS_EMPTY] = pm_bank_on[b] & (owners == {NUM_THREADS{1'b0}});
        bank_cls[t*NUM_BANKS+b][CLS_WAKING] = ~pm_bank_on[b] & pm_bank_waking[b];
        bank_cls[t*NUM_BANKS+b][CLS_OTHER] = pm_bank_on[b] & ~own & (owners != {NUM_THREADS{1'b0}});
      end
    end
  end

  // FIRST SLOTS OF EACH BANK
  // Within a class the registers beyond the reserve of every bank come
  // first, then the reserves, each in bank order. Slot numbers are
  // thermometer coded (bit j set for a slot past j) and summed in a balanced
  // tree, because a chain of binary adders misses the clock here.
  localparam LEAVES_W = NUM_BANKS * RN_WIDTH;  // one code per bank ahead

  function automatic [RN_WIDTH-1:0] therm_of;
    input [NUM_W-1:0] num;
    begin
      therm_of = {RN_WIDTH{1'b0}};
      therm_of[0] = (num != 2'd0);
      therm_of[1] = num[1];
    end
  endfunction

  reg [NUM_THREADS*NUM_BANKS*LEAVES_W-1:0] extra_leaves;
  reg [NUM_THREADS*NUM_BANKS*LEAVES_W-1:0] spare_leaves;
  wire [NUM_THREADS*NUM_BANKS*RN_WIDTH-1:0] thread_extra_start;
  wire [NUM_THREADS*NUM_BANKS*RN_WIDTH-1:0] thread_spare_start;
  reg [NUM_W-1:0] extra_ahead;
  reg [NUM_W-1:0] spare_ahead;
  reg earlier_class;
  reg same_class;
  reg ranked;
  integer a;
  integer c;
  integer d;

  always @* begin
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        for (a = 0; a < NUM_BANKS; a = a + 1) begin
          earlier_class = 1'b0;
          same_class = 1'b0;
          for (c = 0; c < CLASSES; c = c + 1) begin
            same_class = same_class | (bank_cls[t*NUM_BANKS+a][c] & bank_cls[t*NUM_BANKS+b][c]);
            for (d = c + 1; d < CLASSES; d = d + 1) begin
              earlier_class = earlier_class | (bank_cls[t*NUM_BANKS+a][c] & bank_cls[t*NUM_BANKS+b][d]);
            end
          end
          ranked = (a != b) && al_occ_before[a*NUM_BANKS+b];
          if (earlier_class) begin
            extra_ahead = bank_num[a];
            spare_ahead = bank_num[a];
          end else if (same_class && ranked) begin
            extra_ahead = bank_extra[a];
            spare_ahead = bank_num[a];
          end else if (same_class) begin
            extra_ahead = 2'd0;
            spare_ahead = bank_extra[a];
          end else begin
            extra_ahead = 2'd0;
            spare_ahead = 2'd0;
          end
          extra_leaves[(t*NUM_BANKS+b)*LEAVES_W+a*RN_WIDTH+:RN_WIDTH] = therm_of(extra_ahead);
          spare_leaves[(t*NUM_BANKS+b)*LEAVES_W+a*RN_WIDTH+:RN_WIDTH] = therm_of(spare_ahead);
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_THREADS * NUM_BANKS; g = g + 1) begin : g_start
      alp_alloc_therm #(
          .WIDTH(RN_WIDTH),
          .TERMS(NUM_BANKS)
      ) u_extra (
          .al_terms(extra_leaves[g*LEAVES_W+:LEAVES_W]),
          .al_sum  (thread_extra_start[g*RN_WIDTH+:RN_WIDTH])
      );

      alp_alloc_therm #(
          .WIDTH(RN_WIDTH),
          .TERMS(NUM_BANKS)
      ) u_spare (
          .al_terms(spare_leaves[g*LEAVES_W+:LEAVES_W]),
          .al_sum  (thread_spare_start[g*RN_WIDTH+:RN_WIDTH])
      );
    end
  endgenerate

  // Thread select
  reg [RN_WIDTH-1:0] extra_start[0:NUM_BANKS-1];
  reg [RN_WIDTH-1:0] spare_start[0:NUM_BANKS-1];

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      extra_start[b] = thread_extra_start[b*RN_WIDTH+:RN_WIDTH];
      spare_start[b] = thread_spare_start[b*RN_WIDTH+:RN_WIDTH];
      for (t = 1; t < NUM_THREADS; t = t + 1) begin
        if (rn_pick_tid == t[THREAD_W-1:0]) begin
          extra_start[b] = thread_extra_start[(t*NUM_BANKS+b)*RN_WIDTH+:RN_WIDTH];
          spare_start[b] = thread_spare_start[(t*NUM_BANKS+b)*RN_WIDTH+:RN_WIDTH];
        end
      end
    end
  end

  // OFFER SIZE
  // Summed apart from the slot select. The valid bits come from a
  // thermometer sum, the wake request and the capacity from a binary one.
  // The power states arrive late from the power manager, so each half of
  // the banks has its sum ready for every pattern of usable banks, and the
  // states only select a sum per half before the last add.
  localparam HALF_BANKS = NUM_BANKS / 2;
  localparam PATTERNS = 1 << HALF_BANKS;

  localparam HALF_W = HALF_BANKS * RN_WIDTH;

  reg [2*PATTERNS*HALF_W-1:0] half_leaves;
  wire [2*PATTERNS*RN_WIDTH-1:0] half_sum;
  reg [2*RN_WIDTH-1:0] half_total;
  wire [RN_WIDTH-1:0] offer_num;
  reg [START_W-1:0] pick_total;
  integer half;
  integer pattern;
  integer member;

  always @* begin
    for (half = 0; half < 2; half = half + 1) begin
      for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
        for (member = 0; member < HALF_BANKS; member = member + 1) begin
          half_leaves[(half*PATTERNS+pattern)*HALF_W+member*RN_WIDTH+:RN_WIDTH] =
              pattern[member] ? therm_of(bank_num[half*HALF_BANKS+member]) : {RN_WIDTH{1'b0}};
        end
      end
    end
  end

  generate
    for (g = 0; g < 2 * PATTERNS; g = g + 1) begin : g_half
      alp_alloc_therm #(
          .WIDTH(RN_WIDTH),
          .TERMS(HALF_BANKS)
      ) u_half (
          .al_terms(half_leaves[g*HALF_W+:HALF_W]),
          .al_sum  (half_sum[g*RN_WIDTH+:RN_WIDTH])
      );
    end
  endgenerate

  // Pattern select
  // The states are decoded a pair of banks at a time to keep the load on
  // each late state bit small. With eight banks the pick valid also joins
  // the decode, so that no pick matches no pattern and the offer is zero
  // without a gate after the add. With four banks the select is short and
  // the pick valid, which arrives after the states, gates the sum instead.
  localparam VALID_IN_DECODE = (NUM_BANKS > 4);
  localparam PAIR_CODES = 4;
  localparam HALF_PAIRS = HALF_BANKS / 2;

  reg [2*HALF_PAIRS*PAIR_CODES-1:0] pair_hit;  // one-hot usable states per pair of banks
  reg [2*PATTERNS-1:0] pattern_hit;
  integer pair;
  integer code;

  always @* begin
    for (half = 0; half < 2; half = half + 1) begin
      for (pair = 0; pair < HALF_PAIRS; pair = pair + 1) begin
        for (code = 0; code < PAIR_CODES; code = code + 1) begin
          pair_hit[(half*HALF_PAIRS+pair)*PAIR_CODES+code] =
              (bank_ok[half*HALF_BANKS+2*pair] == code[0]) &&
              (bank_ok[half*HALF_BANKS+2*pair+1] == code[1]);
        end
      end
      for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
        pattern_hit[half*PATTERNS+pattern] = VALID_IN_DECODE ? rn_pick_valid : 1'b1;
        for (pair = 0; pair < HALF_PAIRS; pair = pair + 1) begin
          pattern_hit[half*PATTERNS+pattern] = pattern_hit[half*PATTERNS+pattern] &
              pair_hit[(half*HALF_PAIRS+pair)*PAIR_CODES+(pattern>>(2*pair))%PAIR_CODES];
        end
        // A bank left over from the pairs
        if (HALF_BANKS % 2 == 1) begin
          pattern_hit[half*PATTERNS+pattern] = pattern_hit[half*PATTERNS+pattern] &
              (bank_ok[half*HALF_BANKS+HALF_BANKS-1] == ((pattern >> (HALF_BANKS - 1)) % 2 == 1));
        end
      end
    end
  end

  always @* begin
    for (half = 0; half < 2; half = half + 1) begin
      half_total[half*RN_WIDTH+:RN_WIDTH] = {RN_WIDTH{1'b0}};
      for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
        half_total[half*RN_WIDTH+:RN_WIDTH] = half_total[half*RN_WIDTH+:RN_WIDTH] |
            ({RN_WIDTH{pattern_hit[half*PATTERNS+pattern]}} &
             half_sum[(half*PATTERNS+pattern)*RN_WIDTH+:RN_WIDTH]);
      end
    end
  end

  alp_alloc_therm #(
      .WIDTH(RN_WIDTH),
      .TERMS(2)
  ) u_offer (
      .al_terms(half_total),
      .al_sum  (offer_num)
  );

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
  // Banks fill the slots from 0 with no gap, so the valid bits follow from
  // the offer size alone and rename's count check skips the slot select.
  reg [RN_WIDTH-1:0] cand_valid;
  reg [RN_WIDTH*TAG_W-1:0] cand_tag;
  reg [NUM_BANKS-1:0] pick_bank;
  reg [RN_WIDTH:0] extra_at;  // bit j set for a start at or past slot j
  reg [RN_WIDTH:0] spare_at;
  reg [RN_WIDTH:0] first_at;
  reg [NUM_BANKS-1:0] take_one;
  reg [NUM_BANKS-1:0] take_two;
  reg [RN_WIDTH-1:0] need_mask;
  reg take_first;
  reg take_second;
  reg bank_live;
  integer k;

  always @* begin
    for (k = 0; k < RN_WIDTH; k = k + 1) begin
      need_mask[k] = (rn_pick_need > k[RN_CNT_W-1:0]);
    end
  end

  always @* begin
    cand_valid = VALID_IN_DECODE ? offer_num : {RN_WIDTH{rn_pick_valid}} & offer_num;
  end

  always @* begin
    cand_tag  = {(RN_WIDTH * TAG_W) {1'b0}};
    pick_bank = {NUM_BANKS{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      extra_at = {extra_start[b], 1'b1};
      spare_at = {spare_start[b], 1'b1};
      first_at = (bank_extra[b] != 2'd0) ? extra_at : spare_at;
      bank_live = rn_pick_valid && bank_ok[b];
      pick_bank[b] = bank_live && (bank_num[b] != 2'd0) && !first_at[RN_WIDTH];
      for (k = 0; k < RN_WIDTH; k = k + 1) begin
        take_first  = first_at[k] && !first_at[k+1];
        take_second = (spare_at[k] && !spare_at[k+1] && (bank_extra[b] == 2'd1));
        if (k > 0) begin
          take_second = take_second ||
                        (extra_at[k-1] && !extra_at[k] && (bank_extra[b] == 2'd2)) ||
                        (spare_at[k-1] && !spare_at[k] && (bank_spare[b] == 2'd2));
        end
        take_first = bank_live && (bank_num[b] != 2'd0) && take_first;
        take_second = bank_live && take_second;
        cand_tag[k*TAG_W+:TAG_W] = cand_tag[k*TAG_W+:TAG_W] |
                                   ({TAG_W{take_first}} & {b[BANK_W-1:0], bank_first[b]}) |
                                   ({TAG_W{take_second}} & {b[BANK_W-1:0], bank_second[b]});
      end
    end
  end

  // TAKE PER BANK
  // A bank's first and second registers are taken when their slots lie
  // below the need. Each test compares the slot's start code with the need
  // directly, so the take skips the per-slot decode of the select above.
  function automatic [1:0] take_of;  // second and first register taken
    input [RN_WIDTH-1:0] below;  // bit j set for a need above j
    input [RN_WIDTH-1:0] extra_code;
    input [RN_WIDTH-1:0] spare_code;
    input [NUM_W-1:0] extra;
    input [NUM_W-1:0] spare;
    input [NUM_W-1:0] num;
    input live;
    reg [RN_WIDTH-1:0] next_below;  // bit j set for a need above j + 1
    reg first_below;
    reg extra_below;
    reg spare_below;
    reg extra_next_below;
    reg spare_next_below;
    begin
      next_below = {1'b0, below[RN_WIDTH-1:1]};
      extra_below = |(below & ~extra_code);
      spare_below = |(below & ~spare_code);
      extra_next_below = |(next_below & ~extra_code);
      spare_next_below = |(next_below & ~spare_code);
      first_below = (extra != 2'd0) ? extra_below : spare_below;
      take_of[0] = live && (num != 2'd0) && first_below;
      take_of[1] = live && (((extra == 2'd1) && spare_below) ||
                            ((extra == 2'd2) && extra_next_below) ||
                            ((spare == 2'd2) && spare_next_below));
    end
  endfunction

  reg [1:0] take_pair;

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      take_pair = take_of(
        need_mask,
        extra_start[b],
        spare_start[b],
        bank_extra[b],
        bank_spare[b],
        bank_num[b],
        rn_pick_valid && bank_ok[b]
      );
      take_one[b] = take_pair[0];
      take_two[b] = take_pair[1];
    end
  end

  // Take for every need
  // The need arrives late from rename, so the allocator can form the spare
  // capacity for each need value from these takes and select by the need.
  localparam NEEDS = RN_WIDTH + 1;

  reg [NEEDS*NUM_BANKS-1:0] need_take_one;
  reg [NEEDS*NUM_BANKS-1:0] need_take_two;
  reg [RN_WIDTH-1:0] fixed_mask;
  reg [1:0] fixed_pair;
  integer u;

  always @* begin
    for (u = 0; u < NEEDS; u = u + 1) begin
      for (k = 0; k < RN_WIDTH; k = k + 1) begin
        fixed_mask[k] = (u > k);
      end
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        fixed_pair = take_of(
          fixed_mask,
          extra_start[b],
          spare_start[b],
          bank_extra[b],
          bank_spare[b],
          bank_num[b],
          rn_pick_valid && bank_ok[b]
        );
        need_take_one[u*NUM_BANKS+b] = fixed_pair[0];
        need_take_two[u*NUM_BANKS+b] = fixed_pair[1];
      end
    end
  end

  assign al_cand_valid = cand_valid;
  assign al_cand_tag = cand_tag;
  assign al_pick_bank = pick_bank;
  assign al_take_one = take_one;
  assign al_take_two = take_two;
  assign al_need_take_one = need_take_one;
  assign al_need_take_two = need_take_two;

  // GROUP CAPACITY
  // Each bank gives its free registers less the held ones and less what the
  // group in RN1 takes of this offer, capped at two. A killed RN2 group
  // holds nothing. The capped sum before the take is ready early, and the
  // late take only marks each reserve register it takes, because a register
  // taken from beyond the reserve leaves the capped figure as it was.
  reg [FREE_LEVELS-1:0] cap_kept;
  reg [KEEP-1:0] cap_free;  // thermometer
  reg [2*NUM_BANKS-1:0] reserve_taken;  // first and second register of a bank
  reg [CAP_W-1:0] cap_base;

  always @* begin
    cap_base = {CAP_W{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      cap_kept = al_keep_num_q[b];
      if (al_held_two[b] && !al_held_free[b]) begin
        cap_free = cap_kept[KEEP+1:2];
      end else if (al_held_one[b] && !al_held_free[b]) begin
        cap_free = cap_kept[KEEP:1];
      end else begin
        cap_free = cap_kept[KEEP-1:0];
      end
      reserve_taken[2*b]   = bank_ok[b] & take_one[b] & ~cap_free[2];
      reserve_taken[2*b+1] = bank_ok[b] & take_two[b] & ~cap_free[3];
      if (bank_ok[b]) begin
        cap_base = cap_base + {{(CAP_W - NUM_W) {1'b0}}, cap_free[1], cap_free[0] & ~cap_free[1]};
      end
    end
  end

  assign al_cap_base = cap_base;
  assign al_cap_reserve = reserve_taken;

endmodule
