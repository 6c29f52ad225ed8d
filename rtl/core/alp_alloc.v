// Reference-counted register allocator of one class
module alp_alloc (
    clk,
    rst_n,
    rn_pick_valid,
    rn_pick_tid,
    rn_pick_need,
    rn_pick_take,
    al_cand_valid,
    al_cand_tag,
    al_held_tag,
    rn_alloc_tid,
    rn_alloc_valid,
    rn_alloc_tag,
    rn_share_valid,
    rn_share_tag,
    redir_valid,
    redir_kind,
    redir_ckpt,
    ck_thread_live,
    rl_valid,
    rl_commit,
    rl_fp,
    rl_tag,
    rl_prev_tag,
    wb_valid,
    wb_ready,
    wb_acc_tag,
    pm_bank_on,
    pm_bank_waking,
    al_count,
    al_free_valid,
    al_free_tag,
    al_written,
    al_short,
    al_bank_live,
    al_bank_awaiting,
    al_offer_bank,
    al_group_cap,
    al_gate_cap,
    al_bank_spare,
    al_held_bank,
    al_err_underflow,
    al_err_wfree
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam BANK_REGS = IS_FP ? FP_BANK_REGS : INT_BANK_REGS;
  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam BANK_STRIDE = 1 << ENTRY_W;
  localparam START_W = BANK_W + 2;  // offer size before the slot limit

  input clk;
  input rst_n;

  // PICK
  input rn_pick_valid;
  input [THREAD_W-1:0] rn_pick_tid;
  input [RN_CNT_W-1:0] rn_pick_need;
  input rn_pick_take;
  output [RN_WIDTH-1:0] al_cand_valid;
  output [RN_WIDTH*TAG_W-1:0] al_cand_tag;
  output [RN_WIDTH*TAG_W-1:0] al_held_tag;  // the offer's tags, a cycle late

  // RENAME OUTPUT EVENTS
  input [THREAD_W-1:0] rn_alloc_tid;
  input [RN_WIDTH-1:0] rn_alloc_valid;
  input [RN_WIDTH*TAG_W-1:0] rn_alloc_tag;
  input [RN_WIDTH-1:0] rn_share_valid;
  input [RN_WIDTH*TAG_W-1:0] rn_share_tag;

  // REDIRECTS
  input [NUM_THREADS-1:0] redir_valid;
  input [NUM_THREADS*2-1:0] redir_kind;
  input [NUM_THREADS*CKPT_W-1:0] redir_ckpt;
  input [NUM_THREADS*NUM_CKPTS-1:0] ck_thread_live;  // checkpoint unit flops

  // RELEASE BUS
  input [RL_SLOTS-1:0] rl_valid;
  input [RL_SLOTS-1:0] rl_commit;
  input [RL_SLOTS-1:0] rl_fp;
  input [RL_SLOTS*TAG_W-1:0] rl_tag;
  input [RL_SLOTS*TAG_W-1:0] rl_prev_tag;

  // RESULTS
  input [WB_PORTS-1:0] wb_valid;
  input wb_ready;  // writeback buffer flop
  input [WB_PORTS*TAG_W-1:0] wb_acc_tag;

  // BANK POWER
  input [NUM_BANKS-1:0] pm_bank_on;
  input [NUM_BANKS-1:0] pm_bank_waking;

  // STATUS
  output [TAG_SPACE*COUNT_W-1:0] al_count;  // stored counts
  output [RL_SLOTS-1:0] al_free_valid;
  output [RL_SLOTS*TAG_W-1:0] al_free_tag;
  output [TAG_SPACE-1:0] al_written;
  output [RN_CNT_W-1:0] al_short;  // need less the offer of a valid pick, a cycle late
  output [NUM_BANKS*NUM_THREADS*OCC_W-1:0] al_bank_live;
  output [NUM_BANKS*OCC_W-1:0] al_bank_awaiting;
  output [NUM_BANKS-1:0] al_offer_bank;
  output [CAP_W-1:0] al_group_cap;
  output [CAP_W-1:0] al_gate_cap;  // left after one more full offer
  output [2*NUM_BANKS-1:0] al_bank_spare;  // the same per bank, 0 to 2
  output [NUM_BANKS-1:0] al_held_bank;
  output al_err_underflow;
  output al_err_wfree;

  // ACCEPTED RESULTS
  wire [WB_PORTS-1:0] wb_acc_valid = wb_valid & {WB_PORTS{wb_ready}};

  // REDIRECTS THAT ACT
  wire [NUM_THREADS-1:0] redir_act;

  alp_redir_act u_redir_act (
      .redir_valid   (redir_valid),
      .redir_kind    (redir_kind),
      .redir_ckpt    (redir_ckpt),
      .ck_thread_live(ck_thread_live),
      .redir_act     (redir_act)
  );

  // RELEASES OF THIS CLASS
  reg [RL_SLOTS-1:0] rel_valid;
  reg [RL_SLOTS*TAG_W-1:0] rel_tag;
  integer s;

  always @* begin
    for (s = 0; s < RL_SLOTS; s = s + 1) begin
      rel_tag[s*TAG_W+:TAG_W] = rl_commit[s] ? rl_prev_tag[s*TAG_W+:TAG_W] : rl_tag[s*TAG_W+:TAG_W];
      rel_valid[s] = rl_valid[s] && (rl_fp[s] == IS_FP[0]) && (rel_tag[s*TAG_W+:TAG_W] != ZERO_TAG);
    end
  end

  // COUNTS
  wire [TAG_SPACE*COUNT_W-1:0] al_count_eff;
  wire [TAG_SPACE-1:0] pend_alloc;
  wire al_underflow;

  alp_alloc_count #(
      .IS_FP(IS_FP)
  ) u_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .al_inc_valid ({rn_share_valid, rn_alloc_valid}),
      .al_inc_tag   ({rn_share_tag, rn_alloc_tag}),
      .al_dec_valid (rel_valid),
      .al_dec_tag   (rel_tag),
      .al_count     (al_count),
      .al_count_eff (al_count_eff),
      .al_pend_alloc(pend_alloc),
      .al_free_valid(al_free_valid),
      .al_free_tag  (al_free_tag),
      .al_underflow (al_underflow)
  );

  // EFFECTIVE COUNTS
  wire [COUNT_W-1:0] eff_word[0:TAG_SPACE-1];

  // ALLOCATIONS ON THE INPUTS, PREDECODED
  // The written bits and the picker's free set take rename's allocations in
  // the cycle they arrive, so each event tag is split into one-hot fields
  // here and every register ANDs three field bits, as the count update does
  // a cycle later.
  localparam LO_W = (ENTRY_W > 3) ? 3 : ENTRY_W - 1;
  localparam HI_W = ENTRY_W - LO_W;
  localparam LO_NUM = 1 << LO_W;
  localparam HI_NUM = 1 << HI_W;

  reg [RN_WIDTH*NUM_BANKS-1:0] new_bank;
  reg [RN_WIDTH*HI_NUM-1:0] new_hi;
  reg [RN_WIDTH*LO_NUM-1:0] new_lo;
  integer v;
  integer f;

  always @* begin
    for (v = 0; v < RN_WIDTH; v = v + 1) begin
      for (f = 0; f < NUM_BANKS; f = f + 1) begin
        new_bank[v*NUM_BANKS+f] = rn_alloc_valid[v] && (rn_alloc_tag[v*TAG_W+ENTRY_W+:BANK_W] == f[BANK_W-1:0]);
      end
      for (f = 0; f < HI_NUM; f = f + 1) begin
        new_hi[v*HI_NUM+f] = (rn_alloc_tag[v*TAG_W+LO_W+:HI_W] == f[HI_W-1:0]);
      end
      for (f = 0; f < LO_NUM; f = f + 1) begin
        new_lo[v*LO_NUM+f] = (rn_alloc_tag[v*TAG_W+:LO_W] == f[LO_W-1:0]);
      end
    end
  end

  // RESULTS, PREDECODED
  // The writeback ready leaves its flop later than the results arrive, so
  // it joins each port's valid and then passes the bank and upper entry
  // fields before the per-register AND. That keeps its own load to a few
  // gates instead of every register.
  reg [WB_PORTS*NUM_BANKS-1:0] result_bank;
  reg [WB_PORTS*NUM_BANKS*HI_NUM-1:0] result_row;
  reg [WB_PORTS*LO_NUM-1:0] result_lo;
  integer wv;
  integer wf;
  integer wg;

  always @* begin
    for (wv = 0; wv < WB_PORTS; wv = wv + 1) begin
      for (wf = 0; wf < NUM_BANKS; wf = wf + 1) begin
        result_bank[wv*NUM_BANKS+wf] = wb_acc_valid[wv] &&
            (wb_acc_tag[wv*TAG_W+ENTRY_W+:BANK_W] == wf[BANK_W-1:0]);
        for (wg = 0; wg < HI_NUM; wg = wg + 1) begin
          result_row[(wv*NUM_BANKS+wf)*HI_NUM+wg] = result_bank[wv*NUM_BANKS+wf] &&
              (wb_acc_tag[wv*TAG_W+LO_W+:HI_W] == wg[HI_W-1:0]);
        end
      end
      for (wf = 0; wf < LO_NUM; wf = wf + 1) begin
        result_lo[wv*LO_NUM+wf] = (wb_acc_tag[wv*TAG_W+:LO_W] == wf[LO_W-1:0]);
      end
    end
  end

  // OWNER AND WRITTEN BITS
  // The owner takes an allocation from the pending events, and a pending
  // allocation overrides the stored owner until the flop catches up.
  reg [THREAD_W-1:0] al_pend_tid_q;

  always @(posedge clk) begin
    al_pend_tid_q <= rn_alloc_tid;
  end

  wire [TAG_SPACE*THREAD_W-1:0] al_owner;
  wire [TAG_SPACE-1:0] alloc_new;  // allocated by the events on the inputs
  wire [TAG_SPACE-1:0] written;
  wire [TAG_SPACE-1:0] written_next;
  wire [TAG_SPACE-1:0] reg_valid;

  genvar b;
  genvar e;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      for (e = 0; e < BANK_STRIDE; e = e + 1) begin : g_entry
        localparam [TAG_W-1:0] TAG = b * BANK_STRIDE + e;

        assign eff_word[TAG] = al_count_eff[TAG*COUNT_W+:COUNT_W];

        if (e < BANK_REGS) begin : g_reg
          reg [THREAD_W-1:0] owner_q;
          reg written_q;
          reg result_hit;
          reg alloc_hit;
          integer i;

          always @* begin
            result_hit = 1'b0;
            for (i = 0; i < WB_PORTS; i = i + 1) begin
              result_hit = result_hit | (result_row[(i*NUM_BANKS+b)*HI_NUM+(e>>LO_W)] &
                                         result_lo[i*LO_NUM+(e%LO_NUM)]);
            end
            alloc_hit = 1'b0;
            for (i = 0; i < RN_WIDTH; i = i + 1) begin
              alloc_hit = alloc_hit | (new_bank[i*NUM_BANKS+b] & new_hi[i*HI_NUM+(e>>LO_W)] &
                                       new_lo[i*LO_NUM+(e%LO_NUM)]);
            end
          end

          always @(posedge clk) begin
            if (pend_alloc[TAG]) begin
              owner_q <= al_pend_tid_q;
            end
          end

          // An allocation clears the bit at the end of the cycle in which its
          // group is on rename's output register. A result in that same
          // cycle can only be for the free register, so the allocation wins.
          // A free register also drops its bit, because a source forwarded
          // from the allocating group's eliminated move can read the bit in
          // the output register's cycle, before the clear.
          wire stored_zero = (al_count[TAG*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}});

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              written_q <= 1'b0;
            end else if (alloc_hit) begin
              written_q <= 1'b0;
            end else if (result_hit) begin
              written_q <= 1'b1;
            end else if (stored_zero) begin
              written_q <= 1'b0;
            end
          end

          assign al_owner[TAG*THREAD_W+:THREAD_W] = pend_alloc[TAG] ? al_pend_tid_q : owner_q;
          assign alloc_new[TAG] = alloc_hit;
          assign written[TAG] = written_q;
          assign written_next[TAG] = result_hit | written_q;
          assign reg_valid[TAG] = 1'b1;
        end else begin : g_hole
          assign al_owner[TAG*THREAD_W+:THREAD_W] = {THREAD_W{1'b0}};
          assign alloc_new[TAG] = 1'b0;
          assign written[TAG] = 1'b0;
          assign written_next[TAG] = 1'b0;
          assign reg_valid[TAG] = 1'b0;
        end
      end
    end
  endgenerate

  assign al_written = written;

  // OCCUPANCY
  // The owner and written bits above are the values their flops take at
  // the edge, with the pending allocations applied.
  reg [TAG_SPACE-1:0] eff_zero;
  integer z;

  always @* begin
    for (z = 0; z < TAG_SPACE; z = z + 1) begin
      eff_zero[z] = (eff_word[z] == {COUNT_W{1'b0}});
    end
  end

  wire [TAG_SPACE-1:0] stored_next = reg_valid & ~eff_zero;

  wire [NUM_BANKS*NUM_THREADS-1:0] al_occ_owned;
  wire [NUM_BANKS*NUM_BANKS-1:0] al_occ_before;

  alp_alloc_occ #(
      .IS_FP(IS_FP)
  ) u_occ (
      .clk             (clk),
      .rst_n           (rst_n),
      .al_stored_next  (stored_next),
      .al_owner_next   (al_owner),
      .al_written_next (written_next),
      .al_alloc_valid  (rn_alloc_valid),
      .al_alloc_tag    (rn_alloc_tag),
      .al_alloc_tid    (rn_alloc_tid),
      .al_bank_live    (al_bank_live),
      .al_bank_awaiting(al_bank_awaiting),
      .al_occ_owned    (al_occ_owned),
      .al_occ_before   (al_occ_before)
  );

  // HELD CANDIDATES
  // A taken offer is held while its group is in RN2 and while the group is
  // on rename's output register with its events on the inputs. From the
  // cycle after, the events are pending and the counts cover them. RN2 takes
  // candidates in order and never more than the need, so only the first
  // need candidates are held and the rest stay on offer.
  wire pick_take = rn_pick_valid && rn_pick_take;
  wire [RN_WIDTH-1:0] cand_valid;
  wire [RN_WIDTH*TAG_W-1:0] cand_tag;
  reg [RN_WIDTH-1:0] need_mask;
  integer m;

  always @* begin
    for (m = 0; m < RN_WIDTH; m = m + 1) begin
      need_mask[m] = (rn_pick_need > m[RN_CNT_W-1:0]);
    end
  end

  // RN2 stage
  reg [RN_WIDTH-1:0] al_held_valid_q;
  reg [RN_WIDTH*TAG_W-1:0] al_held_tag_q;
  reg [THREAD_W-1:0] al_held_tid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_held_valid_q <= {RN_WIDTH{1'b0}};
    end else if (pick_take) begin
      al_held_valid_q <= cand_valid & need_mask;
    end else begin
      al_held_valid_q <= {RN_WIDTH{1'b0}};
    end
  end

  always @(posedge clk) begin
    al_held_tag_q <= cand_tag;
    al_held_tid_q <= rn_pick_tid;
  end

  // A redirect of the RN2 group's thread kills the group, so its candidates
  // are never allocated. They count as free in the capacity and go back to
  // the free set in the same cycle.
  reg held_kill;
  integer r;

  always @* begin
    held_kill = 1'b0;
    for (r = 0; r < NUM_THREADS; r = r + 1) begin
      held_kill = held_kill | (redir_act[r] & (al_held_tid_q == r[THREAD_W-1:0]));
    end
  end

  // Held registers per bank are counted from the offer, so the picker starts
  // the next cycle from flops
  wire [NUM_BANKS-1:0] take_one;
  wire [NUM_BANKS-1:0] take_two;
  wire [(RN_WIDTH+1)*NUM_BANKS-1:0] need_take_one;  // take of each need
  wire [(RN_WIDTH+1)*NUM_BANKS-1:0] need_take_two;
  reg [NUM_BANKS-1:0] al_held_one_q;
  reg [NUM_BANKS-1:0] al_held_two_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_held_one_q <= {NUM_BANKS{1'b0}};
      al_held_two_q <= {NUM_BANKS{1'b0}};
    end else if (pick_take) begin
      al_held_one_q <= take_one;
      al_held_two_q <= take_two;
    end else begin
      al_held_one_q <= {NUM_BANKS{1'b0}};
      al_held_two_q <= {NUM_BANKS{1'b0}};
    end
  end

  reg [TAG_SPACE-1:0] held;
  reg [NUM_BANKS-1:0] held_in_bank;
  integer h;

  always @* begin
    held = {TAG_SPACE{1'b0}};
    held_in_bank = {NUM_BANKS{1'b0}};
    for (h = 0; h < RN_WIDTH; h = h + 1) begin
      if (al_held_valid_q[h]) begin
        held[al_held_tag_q[h*TAG_W+:TAG_W]] = 1'b1;
        held_in_bank[al_held_tag_q[h*TAG_W+ENTRY_W+:BANK_W]] = 1'b1;
      end
    end
  end

  // Kill per bank
  // The kill comes late from the redirect ports and reaches every flop
  // that it steers through these per-bank terms, because the kill net alone
  // would drive too many gates. A bank that holds nothing is the same either way,
  // so each term also needs a held register of its bank. The hold counts
  // and the held tags each give one term.
  wire [NUM_BANKS-1:0] held_free = (al_held_one_q | al_held_two_q) & {NUM_BANKS{held_kill}};
  wire [NUM_BANKS-1:0] search_kill = held_in_bank & {NUM_BANKS{held_kill}};
  wire [NUM_BANKS-1:0] held_one_stay = al_held_one_q & ~held_free;
  wire [NUM_BANKS-1:0] held_two_stay = al_held_two_q & ~held_free;

  // Output register stage, counted per bank for the spare capacity
  reg  [NUM_BANKS-1:0] al_out_one_q;
  reg  [NUM_BANKS-1:0] al_out_two_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_out_one_q <= {NUM_BANKS{1'b0}};
      al_out_two_q <= {NUM_BANKS{1'b0}};
    end else begin
      al_out_one_q <= held_one_stay;
      al_out_two_q <= held_two_stay;
    end
  end

  // Banks holding a candidate of either stage, for the gating test
  reg [NUM_BANKS-1:0] al_held_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_held_bank_q <= {NUM_BANKS{1'b0}};
    end else begin
      al_held_bank_q <= (take_one & {NUM_BANKS{pick_take}}) | held_one_stay;
    end
  end

  assign al_held_bank = al_held_bank_q;

  // PICKER
  // The next-cycle free set leaves out the RN2 stage and the registers that
  // the output stage's events allocate, because those events only become
  // pending at the end of this cycle. Candidates that the output group left
  // unused are free again from the next cycle, as its hold ends there. A
  // share names only a register with a nonzero count or one allocated by its
  // own group, so a register free by the count and not newly allocated is
  // free of pending shares too.
  wire [TAG_SPACE-1:0] next_free;
  wire [TAG_SPACE-1:0] next_free_kill;  // the RN2 group killed
  wire [NUM_BANKS-1:0] pick_bank;
  wire [START_W-1:0] pick_total;
  wire [CAP_W-1:0] cap_base;
  wire [2*NUM_BANKS-1:0] cap_reserve;

  assign next_free = reg_valid & eff_zero & ~held & ~alloc_new;
  assign next_free_kill = reg_valid & eff_zero & ~alloc_new;

  alp_alloc_pick u_pick (
      .clk             (clk),
      .rst_n           (rst_n),
      .al_free_kept    (next_free),
      .al_free_killed  (next_free_kill),
      .rn_pick_valid   (rn_pick_valid),
      .rn_pick_tid     (rn_pick_tid),
      .rn_pick_need    (rn_pick_need),
      .al_held_valid   (al_held_valid_q),
      .al_held_tag     (al_held_tag_q),
      .al_held_one     (al_held_one_q),
      .al_held_two     (al_held_two_q),
      .al_held_free    (held_free),
      .al_search_kill  (search_kill),
      .pm_bank_on      (pm_bank_on),
      .pm_bank_waking  (pm_bank_waking),
      .al_occ_owned    (al_occ_owned),
      .al_occ_before   (al_occ_before),
      .al_cand_valid   (cand_valid),
      .al_cand_tag     (cand_tag),
      .al_pick_bank    (pick_bank),
      .al_take_one     (take_one),
      .al_take_two     (take_two),
      .al_need_take_one(need_take_one),
      .al_need_take_two(need_take_two),
      .al_pick_total   (pick_total),
      .al_cap_base     (cap_base),
      .al_cap_reserve  (cap_reserve)
  );

  assign al_cand_valid = cand_valid;
  assign al_cand_tag   = cand_tag;
  assign al_held_tag   = al_held_tag_q;

  // Banks of the offer, registered for the power manager. A bank it gates
  // on this figure may still be taken by the current offer, and the held
  // banks of the next cycle show that in time for the abandon check.
  reg [NUM_BANKS-1:0] al_offer_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_offer_bank_q <= {NUM_BANKS{1'b0}};
    end else begin
      al_offer_bank_q <= pick_bank;
    end
  end

  assign al_offer_bank = al_offer_bank_q;

  // GROUP CAPACITY
  // The group capacity is registered as its base and the reserve registers
  // that the offer takes, and the count is taken out after the flops. The
  // take comes late from the slot select, and its count does not fit ahead
  // of the flops. The power manager does not read the group capacity.
  localparam RESERVE_BITS = 2 * NUM_BANKS;
  localparam TAKEN_NODES = 2 * RESERVE_BITS - 1;

  reg [CAP_W-1:0] al_cap_base_q;
  reg [RESERVE_BITS-1:0] al_cap_reserve_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_cap_base_q <= {CAP_W{1'b0}};
      al_cap_reserve_q <= {RESERVE_BITS{1'b0}};
    end else begin
      al_cap_base_q <= cap_base;
      al_cap_reserve_q <= cap_reserve;
    end
  end

  reg [CAP_W-1:0] taken_node[0:TAKEN_NODES-1];
  integer n;

  always @* begin
    for (n = 0; n < RESERVE_BITS; n = n + 1) begin
      taken_node[RESERVE_BITS-1+n] = {{(CAP_W - 1) {1'b0}}, al_cap_reserve_q[n]};
    end
    for (n = RESERVE_BITS - 2; n >= 0; n = n - 1) begin
      taken_node[n] = taken_node[2*n+1] + taken_node[2*n+2];
    end
  end

  assign al_group_cap = al_cap_base_q - taken_node[0];

  // SPARE CAPACITY
  // A bank's free registers are counted from flops: the bank size less its
  // live registers and the candidates of both hold stages, with a group
  // killed in RN2 holding nothing. The take of the current offer comes late
  // from the slot select, so it only selects one of three figures per bank,
  // and the bank figures are summed in thermometer code and then counted in
  // binary.
  localparam FREE_W = OCC_W + 1;
  localparam SPARE_MAX = 2 * NUM_BANKS;
  localparam NEEDS = RN_WIDTH + 1;

  wire [NUM_BANKS-1:0] bank_usable = pm_bank_on | pm_bank_waking;
  reg [FREE_W-1:0] bank_used;
  reg [FREE_W-1:0] bank_left;
  reg [FREE_W-1:0] bank_held;
  reg [FREE_W-1:0] held_left;
  reg [3:0] free_above;  // the held group killed
  reg [3:0] held_above;  // the held group kept
  reg [4*NUM_BANKS-1:0] above;  // bit j set for more than j + 2 free registers
  integer sb;
  integer st;
  integer sj;

  always @* begin
    for (sb = 0; sb < NUM_BANKS; sb = sb + 1) begin
      bank_used = {{(FREE_W - 1) {1'b0}}, al_out_one_q[sb]} + {{(FREE_W - 1) {1'b0}}, al_out_two_q[sb]};
      for (st = 0; st < NUM_THREADS; st = st + 1) begin
        bank_used = bank_used + {1'b0, al_bank_live[(sb*NUM_THREADS+st)*OCC_W+:OCC_W]};
      end
      bank_held = bank_used + {{(FREE_W - 1) {1'b0}}, al_held_one_q[sb]} +
                  {{(FREE_W - 1) {1'b0}}, al_held_two_q[sb]};
      bank_left = BANK_REGS[FREE_W-1:0] - bank_used;
      held_left = BANK_REGS[FREE_W-1:0] - bank_held;
      for (sj = 0; sj < 4; sj = sj + 1) begin
        free_above[sj] = (bank_left > sj[FREE_W-1:0] + {{(FREE_W - 2) {1'b0}}, 2'd2});
        held_above[sj] = (held_left > sj[FREE_W-1:0] + {{(FREE_W - 2) {1'b0}}, 2'd2});
      end
      above[4*sb+:4] = {4{bank_usable[sb]}} & (held_free[sb] ? free_above : held_above);
    end
  end

  // Figures for each need
  // With four banks the need is the last input to settle, so the spare
  // figures are formed for every need and the need selects one after the
  // sum. With eight banks the power states reach the take later, through
  // the longer slot sums, so one figure is formed from the take of the need
  // itself.
  localparam NEED_SELECT = (NUM_BANKS <= 4);
  localparam FIGURES = NEED_SELECT ? NEEDS : 1;

  reg [1:0] spare_left;  // thermometer
  reg [FIGURES*2*NUM_BANKS-1:0] figure_spare_next;
  reg [FIGURES*NUM_BANKS*SPARE_MAX-1:0] spare_leaves;
  reg figure_one;
  reg figure_two;
  integer su;

  always @* begin
    for (su = 0; su < FIGURES; su = su + 1) begin
      for (sb = 0; sb < NUM_BANKS; sb = sb + 1) begin
        figure_one = NEED_SELECT ? need_take_one[su*NUM_BANKS+sb] : take_one[sb];
        figure_two = NEED_SELECT ? need_take_two[su*NUM_BANKS+sb] : take_two[sb];
        if (figure_two) begin
          spare_left = above[4*sb+2+:2];
        end else if (figure_one) begin
          spare_left = above[4*sb+1+:2];
        end else begin
          spare_left = above[4*sb+:2];
        end
        figure_spare_next[(su*NUM_BANKS+sb)*2+:2] = {spare_left[1], spare_left[0] & ~spare_left[1]};
        spare_leaves[(su*NUM_BANKS+sb)*SPARE_MAX+:SPARE_MAX] = {
          {(SPARE_MAX - 2) {1'b0}}, spare_left
        };
      end
    end
  end

  wire [FIGURES*SPARE_MAX-1:0] spare_code;  // thermometer

  genvar sg;
  generate
    for (sg = 0; sg < FIGURES; sg = sg + 1) begin : g_spare
      alp_alloc_therm #(
          .WIDTH(SPARE_MAX),
          .TERMS(NUM_BANKS)
      ) u_spare (
          .al_terms(spare_leaves[sg*NUM_BANKS*SPARE_MAX+:NUM_BANKS*SPARE_MAX]),
          .al_sum  (spare_code[sg*SPARE_MAX+:SPARE_MAX])
      );
    end
  endgenerate

  reg [FIGURES*CAP_W-1:0] figure_total;
  integer sm;

  always @* begin
    for (su = 0; su < FIGURES; su = su + 1) begin
      for (sj = 0; sj < CAP_W; sj = sj + 1) begin
        figure_total[su*CAP_W+sj] = 1'b0;
        for (sm = (1 << sj) - 1; sm < SPARE_MAX; sm = sm + (2 << sj)) begin
          if (sm + (1 << sj) < SPARE_MAX) begin
            figure_total[su*CAP_W+sj] = figure_total[su*CAP_W+sj] |
                (spare_code[su*SPARE_MAX+sm] & ~spare_code[su*SPARE_MAX+sm+(1<<sj)]);
          end else begin
            figure_total[su*CAP_W+sj] = figure_total[su*CAP_W+sj] | spare_code[su*SPARE_MAX+sm];
          end
        end
      end
    end
  end

  // Need select
  // A need past the slots takes as many as a need of every slot. Without a
  // group every figure is that of no take, and the figure of need zero is
  // taken, so the need flops, which have no reset, never reach the select.
  reg [FIGURES-1:0] need_hit;
  reg [2*NUM_BANKS-1:0] spare_next;
  reg [CAP_W-1:0] spare_total;

  always @* begin
    spare_next  = {(2 * NUM_BANKS) {1'b0}};
    spare_total = {CAP_W{1'b0}};
    for (su = 0; su < FIGURES; su = su + 1) begin
      if (!NEED_SELECT) begin
        need_hit[su] = 1'b1;
      end else if (su == 0) begin
        need_hit[su] = !rn_pick_valid || (rn_pick_need == su[RN_CNT_W-1:0]);
      end else if (su == RN_WIDTH) begin
        need_hit[su] = rn_pick_valid && (rn_pick_need >= su[RN_CNT_W-1:0]);
      end else begin
        need_hit[su] = rn_pick_valid && (rn_pick_need == su[RN_CNT_W-1:0]);
      end
      spare_next = spare_next | ({(2 * NUM_BANKS) {need_hit[su]}} &
                                 figure_spare_next[su*2*NUM_BANKS+:2*NUM_BANKS]);
      spare_total = spare_total | ({CAP_W{need_hit[su]}} & figure_total[su*CAP_W+:CAP_W]);
    end
  end

  reg [2*NUM_BANKS-1:0] al_bank_spare_q;
  reg [CAP_W-1:0] al_gate_cap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_bank_spare_q <= {(2 * NUM_BANKS) {1'b0}};
      al_gate_cap_q   <= {CAP_W{1'b0}};
    end else begin
      al_bank_spare_q <= spare_next;
      al_gate_cap_q   <= spare_total;
    end
  end

  assign al_bank_spare = al_bank_spare_q;
  assign al_gate_cap   = al_gate_cap_q;

  // SHORTFALL
  // An offer short of the need has fewer candidates than the slots, so the
  // offer size fits the width of the need
  wire need_short = (pick_total < {{(START_W - RN_CNT_W) {1'b0}}, rn_pick_need});
  wire [RN_CNT_W-1:0] short_num = rn_pick_need - pick_total[RN_CNT_W-1:0];

  reg [RN_CNT_W-1:0] al_short_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_short_q <= {RN_CNT_W{1'b0}};
    end else begin
      al_short_q <= (rn_pick_valid && need_short) ? short_num : {RN_CNT_W{1'b0}};
    end
  end

  assign al_short = al_short_q;

  // ERRORS
  reg wfree;
  integer w;

  always @* begin
    wfree = 1'b0;
    for (w = 0; w < WB_PORTS; w = w + 1) begin
      wfree = wfree || (wb_acc_valid[w] && (wb_acc_tag[w*TAG_W+:TAG_W] != ZERO_TAG) &&
                        (eff_word[wb_acc_tag[w*TAG_W+:TAG_W]] == {COUNT_W{1'b0}}));
    end
  end

  reg al_err_underflow_q;
  reg al_err_wfree_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_err_underflow_q <= 1'b0;
      al_err_wfree_q <= 1'b0;
    end else begin
      al_err_underflow_q <= al_underflow;
      al_err_wfree_q <= wfree;
    end
  end

  assign al_err_underflow = al_err_underflow_q;
  assign al_err_wfree = al_err_wfree_q;

endmodule
