// Checker bound into the rename unit
module alp_rename_sva (
    clk,
    rst_n,
    take,
    credit_q,
    rn_out_credit,
    rn_out_valid,
    rn_out_tid,
    redir_act,
    rn_in_ready,
    ck_walk_busy,
    rn_pick_valid,
    rn_pick_tid,
    rn_pick_take,
    rn1_valid_q,
    rn1_branches_q,
    ck_avail_valid,
    ck_avail_more,
    ck_turn_q,
    ck_ok,
    pick_killed,
    al_int_cand_valid,
    al_int_held_tag,
    al_fp_cand_valid,
    al_fp_held_tag,
    rn_int_alloc_valid,
    rn_int_alloc_tag,
    rn_fp_alloc_valid,
    rn_fp_alloc_tag,
    rn_ck_reserve,
    ck_avail_id,
    rn2_live,
    rn2_branches_q,
    rn2_ckpt_id_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = RN_WIDTH;
  localparam SHADOW_W = 8;

  input clk;
  input rst_n;
  input take;
  input [RN_CREDIT_W-1:0] credit_q;
  input rn_out_credit;
  input rn_out_valid;
  input [THREAD_W-1:0] rn_out_tid;
  input [NUM_THREADS-1:0] redir_act;
  input [NUM_THREADS-1:0] rn_in_ready;
  input [NUM_THREADS-1:0] ck_walk_busy;
  input rn_pick_valid;
  input [THREAD_W-1:0] rn_pick_tid;
  input rn_pick_take;
  input [NUM_THREADS-1:0] rn1_valid_q;
  input [NUM_THREADS*2-1:0] rn1_branches_q;
  input [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_valid;
  input [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_more;
  input [THREAD_W-1:0] ck_turn_q;
  input ck_ok;
  input pick_killed;
  input [W-1:0] al_int_cand_valid;
  input [W*TAG_W-1:0] al_int_held_tag;
  input [W-1:0] al_fp_cand_valid;
  input [W*TAG_W-1:0] al_fp_held_tag;
  input [W-1:0] rn_int_alloc_valid;
  input [W*TAG_W-1:0] rn_int_alloc_tag;
  input [W-1:0] rn_fp_alloc_valid;
  input [W*TAG_W-1:0] rn_fp_alloc_tag;
  input [CKPT_PER_GROUP-1:0] rn_ck_reserve;
  input [CKPT_PER_GROUP*CKPT_W-1:0] ck_avail_id;
  input rn2_live;
  input [1:0] rn2_branches_q;
  input [CKPT_PER_GROUP*CKPT_W-1:0] rn2_ckpt_id_q;

  // HELD OFFER
  // The offer taken into RN2, and a cycle later that of the group on the
  // output register, whose allocation events are on the ports.
  logic [W-1:0] rn2_int_valid;
  logic [W*TAG_W-1:0] rn2_int_tag;
  logic [W-1:0] rn2_fp_valid;
  logic [W*TAG_W-1:0] rn2_fp_tag;
  logic [W-1:0] held_int_valid;
  logic [W*TAG_W-1:0] held_int_tag;
  logic [W-1:0] held_fp_valid;
  logic [W*TAG_W-1:0] held_fp_tag;

  // The allocator shows the offer's tags a cycle late, in the RN2 cycle
  logic take_q;
  logic [W*TAG_W-1:0] rn2_int_tag_q;
  logic [W*TAG_W-1:0] rn2_fp_tag_q;

  assign rn2_int_tag = take_q ? al_int_held_tag : rn2_int_tag_q;
  assign rn2_fp_tag  = take_q ? al_fp_held_tag : rn2_fp_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q         <= 1'b0;
      rn2_int_valid  <= '0;
      rn2_fp_valid   <= '0;
      held_int_valid <= '0;
      held_fp_valid  <= '0;
    end else begin
      take_q <= take;
      if (take) begin
        rn2_int_valid <= al_int_cand_valid;
        rn2_fp_valid  <= al_fp_cand_valid;
      end
      held_int_valid <= rn2_int_valid;
      held_fp_valid  <= rn2_fp_valid;
    end
  end

  always_ff @(posedge clk) begin
    rn2_int_tag_q <= rn2_int_tag;
    rn2_fp_tag_q  <= rn2_fp_tag;
    held_int_tag  <= rn2_int_tag;
    held_fp_tag   <= rn2_fp_tag;
  end

  // ALLOCATION CHECKS
  logic dup_alloc;
  logic foreign_alloc;

  always_comb begin
    dup_alloc = 1'b0;
    foreign_alloc = 1'b0;
    for (int i = 0; i < W; i++) begin
      logic int_found;
      logic fp_found;
      int_found = 1'b0;
      fp_found  = 1'b0;
      for (int j = 0; j < W; j++) begin
        if (j > i && rn_int_alloc_valid[i] && rn_int_alloc_valid[j] &&
            rn_int_alloc_tag[i*TAG_W+:TAG_W] == rn_int_alloc_tag[j*TAG_W+:TAG_W])
          dup_alloc = 1'b1;
        if (j > i && rn_fp_alloc_valid[i] && rn_fp_alloc_valid[j] &&
            rn_fp_alloc_tag[i*TAG_W+:TAG_W] == rn_fp_alloc_tag[j*TAG_W+:TAG_W])
          dup_alloc = 1'b1;
        if (held_int_valid[j] && held_int_tag[j*TAG_W+:TAG_W] == rn_int_alloc_tag[i*TAG_W+:TAG_W])
          int_found = 1'b1;
        if (held_fp_valid[j] && held_fp_tag[j*TAG_W+:TAG_W] == rn_fp_alloc_tag[i*TAG_W+:TAG_W])
          fp_found = 1'b1;
      end
      if (rn_int_alloc_valid[i] && !int_found) foreign_alloc = 1'b1;
      if (rn_fp_alloc_valid[i] && !fp_found) foreign_alloc = 1'b1;
    end
  end

  // CHECKPOINT RESERVATION
  logic ckpt_twice;

  always_comb begin
    ckpt_twice = 1'b0;
    for (int c = 0; c < CKPT_PER_GROUP; c++) begin
      for (int d = 0; d < CKPT_PER_GROUP; d++) begin
        if (d > c && rn_ck_reserve[c] && rn_ck_reserve[d] &&
            ck_avail_id[c*CKPT_W+:CKPT_W] == ck_avail_id[d*CKPT_W+:CKPT_W])
          ckpt_twice = 1'b1;
        if (rn_ck_reserve[c] && rn2_live && (rn2_branches_q > 2'(d)) &&
            ck_avail_id[c*CKPT_W+:CKPT_W] == rn2_ckpt_id_q[d*CKPT_W+:CKPT_W])
          ckpt_twice = 1'b1;
      end
    end
  end

  // CREDIT SHADOW
  // Credits granted less groups sent, kept apart from the unit's own counter.
  logic [SHADOW_W-1:0] shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow <= '0;
    else shadow <= shadow + SHADOW_W'(rn_out_credit) - SHADOW_W'(rn_out_valid);
  end

  // REDIRECT HISTORY
  logic [NUM_THREADS-1:0] redir_1;
  logic [NUM_THREADS-1:0] redir_2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      redir_1 <= '0;
      redir_2 <= '0;
    end else begin
      redir_1 <= redir_act;
      redir_2 <= redir_1;
    end
  end

  // CHECKPOINT COVER
  // Groups in RN1 that the checkpoint unit's offer of this cycle covers, and
  // a contest, in which the offer to the thread that holds the turn covers
  // its group but not both groups
  localparam DEPTH = 2 * CKPT_PER_GROUP;

  logic [NUM_THREADS-1:0] covered;
  logic contest;

  always_comb begin
    logic [DEPTH-1:0] depth;
    int open;
    int own;
    int other;
    contest = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      depth = {
        ck_avail_more[t*CKPT_PER_GROUP+:CKPT_PER_GROUP],
        ck_avail_valid[t*CKPT_PER_GROUP+:CKPT_PER_GROUP]
      };
      open = 0;
      for (int c = 0; c < DEPTH; c++) begin
        if (depth[c]) open = c + 1;
      end
      own = int'(rn1_branches_q[t*2+:2]);
      covered[t] = rn1_valid_q[t] && !redir_act[t] && (own <= open);
      for (int u = 0; u < NUM_THREADS; u++) begin
        other = int'(rn1_branches_q[u*2+:2]);
        if ((u != t) && (ck_turn_q == t[THREAD_W-1:0]) && rn1_valid_q[t] && rn1_valid_q[u] &&
            !redir_act[t] && !redir_act[u] && (own > 0) && (other > 0) && (own <= open) &&
            (own + other > open)) begin
          contest = 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  a_alloc_once :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_alloc);
  a_alloc_from_offer :
  assert property (@(posedge clk) disable iff (!rst_n) !foreign_alloc);
  a_ckpt_once :
  assert property (@(posedge clk) disable iff (!rst_n) !ckpt_twice);
  a_credit_max :
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= RN_CREDIT_MAX);
  a_credit_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> credit_q != '0);
  a_output_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rn_out_valid |-> shadow != '0);
  a_killed_no_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      rn_out_valid |-> !(redir_1[rn_out_tid] | redir_2[rn_out_tid]));
  a_events_with_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|{rn_int_alloc_valid, rn_fp_alloc_valid}) |-> rn_out_valid);
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rn_pick_take |-> rn_pick_valid);

  a_pick_holds_group :
  assert property (@(posedge clk) disable iff (!rst_n) rn_pick_valid |-> rn1_valid_q[rn_pick_tid]);
  a_covered_considered :
  assert property (@(posedge clk) disable iff (!rst_n) (|covered) && !pick_killed |-> ck_ok);
  a_contest_turn :
  assert property (@(posedge clk) disable iff (!rst_n) contest |-> rn_pick_tid == ck_turn_q);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_walk_not_ready :
    assert property (@(posedge clk) disable iff (!rst_n) ck_walk_busy[t] && !redir_act[t] |-> !rn_in_ready[t]);
    a_walk_no_group :
    assert property (@(posedge clk) disable iff (!rst_n) rn1_valid_q[t] |-> !ck_walk_busy[t]);
  end

  // BUILD CONSTANTS
  // The share unit counts a failed move's register from the ancestor bits,
  // which holds only while a group cannot cut a chain twice.
  initial begin
    a_share_chain_width : assert (RN_WIDTH <= int'(COUNT_MAX) + 1);
  end

endmodule
