// Checker for the register allocator, bound into alp_alloc
module alp_alloc_sva (
    clk,
    rst_n,
    rn_pick_valid,
    rn_pick_tid,
    rn_pick_take,
    rn_pick_need,
    al_cand_valid,
    al_cand_tag,
    rn_alloc_valid,
    rn_alloc_tag,
    rn_share_valid,
    rn_share_tag,
    redir_valid,
    rl_valid,
    rl_commit,
    rl_fp,
    rl_tag,
    rl_prev_tag,
    wb_acc_valid,
    wb_acc_tag,
    pm_bank_on,
    pm_bank_waking,
    al_free_valid,
    al_free_tag,
    al_err_underflow,
    al_err_wfree,
    al_group_cap,
    al_gate_cap,
    al_bank_spare,
    al_short,
    al_written,
    al_held_bank,
    al_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Assertions are disabled by the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  parameter IS_FP = 0;

  localparam BANK_REGS = IS_FP ? FP_BANK_REGS : INT_BANK_REGS;
  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;

  input clk;
  input rst_n;
  input rn_pick_valid;
  input [THREAD_W-1:0] rn_pick_tid;
  input rn_pick_take;
  input [RN_CNT_W-1:0] rn_pick_need;
  input [RN_WIDTH-1:0] al_cand_valid;
  input [RN_WIDTH*TAG_W-1:0] al_cand_tag;
  input [RN_WIDTH-1:0] rn_alloc_valid;
  input [RN_WIDTH*TAG_W-1:0] rn_alloc_tag;
  input [RN_WIDTH-1:0] rn_share_valid;
  input [RN_WIDTH*TAG_W-1:0] rn_share_tag;
  input [NUM_THREADS-1:0] redir_valid;
  input [RL_SLOTS-1:0] rl_valid;
  input [RL_SLOTS-1:0] rl_commit;
  input [RL_SLOTS-1:0] rl_fp;
  input [RL_SLOTS*TAG_W-1:0] rl_tag;
  input [RL_SLOTS*TAG_W-1:0] rl_prev_tag;
  input [WB_PORTS-1:0] wb_acc_valid;
  input [WB_PORTS*TAG_W-1:0] wb_acc_tag;
  input [NUM_BANKS-1:0] pm_bank_on;
  input [NUM_BANKS-1:0] pm_bank_waking;
  input [RL_SLOTS-1:0] al_free_valid;
  input [RL_SLOTS*TAG_W-1:0] al_free_tag;
  input al_err_underflow;
  input al_err_wfree;
  input [CAP_W-1:0] al_group_cap;
  input [CAP_W-1:0] al_gate_cap;
  input [2*NUM_BANKS-1:0] al_bank_spare;
  input [RN_CNT_W-1:0] al_short;
  input [TAG_SPACE-1:0] al_written;
  input [NUM_BANKS-1:0] al_held_bank;
  input [TAG_SPACE*COUNT_W-1:0] al_count;

  // SHADOW OF THE PENDING UPDATE
  // Kept here from the ports, so the checks do not lean on the unit's own copy.
  logic [TAG_SPACE-1:0][4:0] inc_now;
  logic [TAG_SPACE-1:0][4:0] dec_now;
  logic [TAG_SPACE-1:0][4:0] inc_q;
  logic [TAG_SPACE-1:0][4:0] dec_q;
  // A taken offer is held while its group is in RN2 (held) and while the
  // group is on rename's output register (out).
  logic [RN_WIDTH-1:0] held_valid_q;
  logic [RN_WIDTH*TAG_W-1:0] held_tag_q;
  logic [RN_WIDTH-1:0] out_valid_q;
  logic [RN_WIDTH*TAG_W-1:0] out_tag_q;
  logic [THREAD_W-1:0] held_tid_q;
  logic held_kill;  // held group killed in RN2
  logic took_q;
  logic [RN_WIDTH-1:0] need_mask;

  // RN2 uses at most the first need candidates of a taken offer
  always_comb begin
    for (int k = 0; k < RN_WIDTH; k++) need_mask[k] = int'(rn_pick_need) > k;
  end

  always_comb begin
    logic [TAG_W-1:0] drop;
    inc_now = '0;
    dec_now = '0;
    for (int i = 0; i < RN_WIDTH; i++) begin
      if (rn_alloc_valid[i]) inc_now[rn_alloc_tag[i*TAG_W+:TAG_W]]++;
      if (rn_share_valid[i]) inc_now[rn_share_tag[i*TAG_W+:TAG_W]]++;
    end
    for (int i = 0; i < RL_SLOTS; i++) begin
      drop = rl_commit[i] ? rl_prev_tag[i*TAG_W+:TAG_W] : rl_tag[i*TAG_W+:TAG_W];
      if (rl_valid[i] && (rl_fp[i] == IS_FP[0]) && (drop != ZERO_TAG)) dec_now[drop]++;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q <= '0;
      dec_q <= '0;
      held_valid_q <= '0;
      held_tag_q <= '0;
      out_valid_q <= '0;
      out_tag_q <= '0;
      held_tid_q <= '0;
      took_q <= 1'b0;
    end else begin
      out_valid_q <= held_kill ? '0 : held_valid_q;
      out_tag_q <= held_tag_q;
      took_q <= rn_pick_valid && rn_pick_take;
      if (rn_pick_valid && rn_pick_take) held_tid_q <= rn_pick_tid;
      inc_q <= inc_now;
      dec_q <= dec_now;
      held_valid_q <= (rn_pick_valid && rn_pick_take) ? (al_cand_valid & need_mask) : '0;
      held_tag_q <= al_cand_tag;
    end
  end

  assign held_kill = took_q && redir_valid[held_tid_q];

  // A group killed in RN2 never reaches the output register, so the next
  // cycle's events allocate nothing
  a_kill_no_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) held_kill |=> (rn_alloc_valid == '0));

  function automatic logic [COUNT_W-1:0] stored(input logic [TAG_W-1:0] tag);
    return al_count[tag*COUNT_W+:COUNT_W];
  endfunction

  function automatic logic is_reg(input logic [TAG_W-1:0] tag);
    return (tag[ENTRY_W-1:0] < BANK_REGS) && (tag != ZERO_TAG);
  endfunction

  // CANDIDATES
  logic cand_bad_tag;
  logic cand_busy;
  logic cand_twice;
  logic cand_crowded;
  logic cand_bank_off;

  always_comb begin
    logic [TAG_W-1:0] tag;
    logic [BANK_W-1:0] bank;
    int per_bank[NUM_BANKS];
    cand_bad_tag = 1'b0;
    cand_busy = 1'b0;
    cand_twice = 1'b0;
    cand_crowded = 1'b0;
    cand_bank_off = 1'b0;
    tag = '0;
    bank = '0;
    for (int b = 0; b < NUM_BANKS; b++) per_bank[b] = 0;
    for (int k = 0; k < RN_WIDTH; k++) begin
      if (al_cand_valid[k]) begin
        tag  = al_cand_tag[k*TAG_W+:TAG_W];
        bank = tag[TAG_W-1-:BANK_W];
        per_bank[bank]++;
        if (!is_reg(tag)) cand_bad_tag = 1'b1;
        if ((stored(tag) != '0) || (inc_q[tag] != '0)) cand_busy = 1'b1;
        if (!pm_bank_on[bank] && !pm_bank_waking[bank]) cand_bank_off = 1'b1;
        for (int m = 0; m < k; m++) begin
          if (al_cand_valid[m] && (al_cand_tag[m*TAG_W+:TAG_W] == tag)) cand_twice = 1'b1;
        end
        for (int h = 0; h < RN_WIDTH; h++) begin
          if (held_valid_q[h] && (held_tag_q[h*TAG_W+:TAG_W] == tag)) cand_twice = 1'b1;
          if (out_valid_q[h] && (out_tag_q[h*TAG_W+:TAG_W] == tag)) cand_twice = 1'b1;
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (per_bank[b] > 2) cand_crowded = 1'b1;
    end
  end

  a_cand_therm :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((al_cand_valid & (al_cand_valid + 1'b1)) == '0));

  a_cand_reg :
  assert property (@(posedge clk) disable iff (!rst_n) !cand_bad_tag);

  a_cand_free :
  assert property (@(posedge clk) disable iff (!rst_n) !cand_busy);

  a_cand_once :
  assert property (@(posedge clk) disable iff (!rst_n) !cand_twice);

  a_cand_two_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !cand_crowded);

  a_cand_bank_powered :
  assert property (@(posedge clk) disable iff (!rst_n) !cand_bank_off);

  // ALLOCATIONS
  logic alloc_busy;
  logic alloc_not_held;
  logic alloc_twice;

  always_comb begin
    logic [TAG_W-1:0] tag;
    logic found;
    alloc_busy = 1'b0;
    alloc_not_held = 1'b0;
    alloc_twice = 1'b0;
    for (int i = 0; i < RN_WIDTH; i++) begin
      tag = rn_alloc_tag[i*TAG_W+:TAG_W];
      for (int m = 0; m < i; m++) begin
        if (rn_alloc_valid[i] && rn_alloc_valid[m] && (rn_alloc_tag[m*TAG_W+:TAG_W] == tag))
          alloc_twice = 1'b1;
      end
      if (rn_alloc_valid[i] && (!is_reg(tag) || (stored(tag) != '0) || (inc_q[tag] != '0)))
        alloc_busy = 1'b1;
      found = 1'b0;
      for (int h = 0; h < RN_WIDTH; h++) begin
        if (out_valid_q[h] && (out_tag_q[h*TAG_W+:TAG_W] == tag)) found = 1'b1;
      end
      if (rn_alloc_valid[i] && !found) alloc_not_held = 1'b1;
    end
  end

  a_alloc_was_free :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_busy);

  // Events come from the output register and allocate only that group's
  // held candidates. Candidates past the need went back on offer.
  a_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_not_held);

  // The occupancy counts add each pending allocation as one new register
  a_alloc_once :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_twice);

  // COUNTS
  // The net change of a cycle must keep every count inside three bits. An
  // underflow is the one overrun the unit takes, by holding zero.
  logic any_over;
  logic any_under;
  logic [TAG_SPACE-1:0] went_zero;
  logic [TAG_SPACE-1:0][COUNT_W-1:0] next_count;

  always_comb begin
    int sum;
    any_over  = 1'b0;
    any_under = 1'b0;
    went_zero = '0;
    for (int t = 0; t < TAG_SPACE; t++) begin
      sum = int'(stored(t[TAG_W-1:0])) + int'(inc_q[t]) - int'(dec_q[t]);
      if (sum > int'(COUNT_MAX)) any_over = 1'b1;
      if (sum < 0) any_under = 1'b1;
      next_count[t] = (sum < 0) ? '0 : (sum > int'(COUNT_MAX)) ? COUNT_MAX : sum[COUNT_W-1:0];
      went_zero[t]  = (stored(t[TAG_W-1:0]) != '0) && (sum <= 0);
    end
  end

  a_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) !any_over);

  // The exported counts are the stored counts, the net of the events
  // pending in the cycle before
  a_count_update :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (al_count == $past(next_count)));

  a_underflow_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) any_under |=> al_err_underflow);

  a_underflow_real :
  assert property (@(posedge clk) disable iff (!rst_n) !any_under |=> !al_err_underflow);

  // The picker reads the stored count with the pending update
  logic cand_counted;

  always_comb begin
    cand_counted = 1'b0;
    for (int k = 0; k < RN_WIDTH; k++) begin
      if (al_cand_valid[k] && (next_count[al_cand_tag[k*TAG_W+:TAG_W]] != '0)) cand_counted = 1'b1;
    end
  end

  a_cand_eff_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !cand_counted);

  // GROUP AND SPARE CAPACITY
  // Free here means a zero stored count, no pending increment, and held by
  // neither stage, with a group killed in RN2 holding nothing. Candidates of
  // the group whose events are pending are held no longer, so those it left
  // unused count as free, as they are on offer again. Both figures also
  // leave out the candidates the RN1 group takes of this offer.
  // The spare figure of a bank is what is left after one more offer of two.
  logic [CAP_W-1:0] cap_now;
  logic [NUM_BANKS-1:0][1:0] spare_now;
  logic [CAP_W-1:0] cap_q;
  logic [NUM_BANKS-1:0][1:0] spare_q;
  logic [CAP_W-1:0] gate_sum;
  logic [NUM_BANKS-1:0] held_banks;

  always_comb begin
    logic [TAG_W-1:0] tag;
    int free_in_bank;
    int taken_in_bank;
    int left;
    logic held_any;
    cap_now = '0;
    spare_now = '0;
    held_banks = '0;
    for (int h = 0; h < RN_WIDTH; h++) begin
      if (held_valid_q[h]) held_banks[held_tag_q[h*TAG_W+ENTRY_W+:BANK_W]] = 1'b1;
      if (out_valid_q[h]) held_banks[out_tag_q[h*TAG_W+ENTRY_W+:BANK_W]] = 1'b1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      free_in_bank  = 0;
      taken_in_bank = 0;
      for (int k = 0; k < RN_WIDTH; k++) begin
        if (al_cand_valid[k] && need_mask[k] && (int'(al_cand_tag[k*TAG_W+ENTRY_W+:BANK_W]) == b))
          taken_in_bank++;
      end
      for (int e = 0; e < BANK_REGS; e++) begin
        tag = TAG_W'(b * (1 << ENTRY_W) + e);
        held_any = 1'b0;
        for (int h = 0; h < RN_WIDTH; h++) begin
          if (held_valid_q[h] && !held_kill && (held_tag_q[h*TAG_W+:TAG_W] == tag)) held_any = 1'b1;
          if (out_valid_q[h] && (out_tag_q[h*TAG_W+:TAG_W] == tag)) held_any = 1'b1;
        end
        if ((stored(tag) == '0) && (inc_q[tag] == '0) && !held_any) free_in_bank++;
      end
      left = free_in_bank - taken_in_bank;
      if (pm_bank_on[b] || pm_bank_waking[b]) begin
        cap_now = cap_now + CAP_W'((left > 2) ? 2 : left);
        spare_now[b] = 2'((left > 4) ? 2 : (left < 2) ? 0 : left - 2);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q   <= '0;
      spare_q <= '0;
    end else begin
      cap_q   <= cap_now;
      spare_q <= spare_now;
    end
  end

  always_comb begin
    gate_sum = '0;
    for (int b = 0; b < NUM_BANKS; b++) gate_sum = gate_sum + CAP_W'(al_bank_spare[2*b+:2]);
  end

  a_group_cap :
  assert property (@(posedge clk) disable iff (!rst_n) al_group_cap == cap_q);

  a_bank_spare :
  assert property (@(posedge clk) disable iff (!rst_n) al_bank_spare == spare_q);

  // The power manager takes the total and the bank figures of one cycle
  a_gate_cap :
  assert property (@(posedge clk) disable iff (!rst_n) al_gate_cap == gate_sum);

  // A bank counts as holding a candidate in the kill cycle too
  a_held_bank :
  assert property (@(posedge clk) disable iff (!rst_n) al_held_bank == held_banks);

  // SHORTFALL
  logic [RN_CNT_W-1:0] short_now;
  logic [RN_CNT_W-1:0] short_q;

  always_comb begin
    int offered;
    offered = 0;
    for (int k = 0; k < RN_WIDTH; k++) offered += int'(al_cand_valid[k]);
    short_now = (rn_pick_valid && (int'(rn_pick_need) > offered)) ? RN_CNT_W'(int'(rn_pick_need) - offered) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_q <= '0;
    end else begin
      short_q <= short_now;
    end
  end

  // Registered in the allocator, a cycle after its pick
  a_short :
  assert property (@(posedge clk) disable iff (!rst_n) al_short == short_q);

  // WRITTEN BITS
  // The bit falls from the cycle after the group is on rename's output
  // register, and rises in the cycle after a result for the tag is accepted
  // unless the same cycle allocated it.
  logic [TAG_SPACE-1:0] alloc_now;
  logic [TAG_SPACE-1:0] result_now;

  always_comb begin
    alloc_now  = '0;
    result_now = '0;
    for (int i = 0; i < RN_WIDTH; i++) begin
      if (rn_alloc_valid[i]) alloc_now[rn_alloc_tag[i*TAG_W+:TAG_W]] = 1'b1;
    end
    for (int w = 0; w < WB_PORTS; w++) begin
      if (wb_acc_valid[w] && is_reg(wb_acc_tag[w*TAG_W+:TAG_W]))
        result_now[wb_acc_tag[w*TAG_W+:TAG_W]] = 1'b1;
    end
  end

  a_written_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ((al_written & $past(
      alloc_now
  )) == '0));

  a_written_result :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (($past(
      result_now & ~alloc_now
  ) & ~al_written) == '0));

  // A share names a counted register or one allocated by the same group, so
  // a register free by its count and not held has no pending share, and the
  // picker need not look for one
  logic share_free;

  always_comb begin
    logic [TAG_W-1:0] tag;
    logic same_group;
    share_free = 1'b0;
    for (int i = 0; i < RN_WIDTH; i++) begin
      tag = rn_share_tag[i*TAG_W+:TAG_W];
      same_group = 1'b0;
      for (int j = 0; j < RN_WIDTH; j++) begin
        if (rn_alloc_valid[j] && (rn_alloc_tag[j*TAG_W+:TAG_W] == tag)) same_group = 1'b1;
      end
      if (rn_share_valid[i] && is_reg(tag) && (next_count[tag] == '0) && !same_group)
        share_free = 1'b1;
    end
  end

  a_share_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !share_free);

  // FREE BROADCAST
  logic [TAG_SPACE-1:0] sent;
  logic free_twice;

  always_comb begin
    sent = '0;
    free_twice = 1'b0;
    for (int i = 0; i < RL_SLOTS; i++) begin
      if (al_free_valid[i]) begin
        if (sent[al_free_tag[i*TAG_W+:TAG_W]]) free_twice = 1'b1;
        sent[al_free_tag[i*TAG_W+:TAG_W]] = 1'b1;
      end
    end
  end

  // The free leaves a flop a cycle after the count reaches zero
  a_free_only_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ((sent & ~$past(went_zero)) == '0));

  a_free_every_zero :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (($past(went_zero) & ~sent) == '0));

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) !free_twice);

  // RESULTS FOR FREE REGISTERS
  logic write_free;

  always_comb begin
    logic [TAG_W-1:0] tag;
    write_free = 1'b0;
    for (int w = 0; w < WB_PORTS; w++) begin
      tag = wb_acc_tag[w*TAG_W+:TAG_W];
      if (wb_acc_valid[w] && (tag != ZERO_TAG) && (next_count[tag] == '0)) write_free = 1'b1;
    end
  end

  a_wfree_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) write_free |=> al_err_wfree);

  a_wfree_real :
  assert property (@(posedge clk) disable iff (!rst_n) !write_free |=> !al_err_wfree);

  // PROOF INVARIANTS
  // Concurrent form of a strengthening invariant of the allocator proof. A
  // held candidate still has a zero count and no pending increment.
  logic held_busy;

  always_comb begin
    logic [TAG_W-1:0] tag;
    held_busy = 1'b0;
    for (int h = 0; h < RN_WIDTH; h++) begin
      tag = held_tag_q[h*TAG_W+:TAG_W];
      if (held_valid_q[h] && ((stored(tag) != '0) || (inc_q[tag] != '0))) held_busy = 1'b1;
      tag = out_tag_q[h*TAG_W+:TAG_W];
      if (out_valid_q[h] && ((stored(tag) != '0) || (inc_q[tag] != '0))) held_busy = 1'b1;
    end
  end

  a_held_free :
  assert property (@(posedge clk) disable iff (!rst_n) !held_busy);

endmodule
