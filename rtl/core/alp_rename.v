// Register rename, two stages with per-thread holding at RN1
module alp_rename (
    clk,
    rst_n,
    rn_in_valid,
    rn_in_tid,
    rn_in_slot_valid,
    rn_in_dst_valid,
    rn_in_dst_fp,
    rn_in_dst_lreg,
    rn_in_src_valid,
    rn_in_src_fp,
    rn_in_src_lreg,
    rn_in_move,
    rn_in_zero,
    rn_in_branch,
    rn_in_ready,
    rn_out_valid,
    rn_out_tid,
    rn_out_slot_valid,
    rn_out_src_tag,
    rn_out_src_ready,
    rn_out_dst_valid,
    rn_out_dst_tag,
    rn_out_prev_tag,
    rn_out_elim,
    rn_out_ckpt_valid,
    rn_out_ckpt_id,
    rn_out_credit,
    cs_move_en,
    cs_zero_en,
    rn_pick_valid,
    rn_pick_tid,
    rn_pick_take,
    rn_pick_int_need,
    rn_pick_fp_need,
    al_int_cand_valid,
    al_int_held_tag,
    al_fp_cand_valid,
    al_fp_held_tag,
    rn_alloc_tid,
    rn_int_alloc_valid,
    rn_int_alloc_tag,
    rn_fp_alloc_valid,
    rn_fp_alloc_tag,
    rn_int_share_valid,
    rn_int_share_tag,
    rn_fp_share_valid,
    rn_fp_share_tag,
    al_int_count,
    al_fp_count,
    al_int_written,
    al_fp_written,
    wb_int_valid,
    wb_int_ready,
    wb_int_acc_tag,
    wb_fp_valid,
    wb_fp_ready,
    wb_fp_acc_tag,
    ck_avail_valid,
    ck_avail_more,
    ck_avail_id,
    rn_ck_reserve,
    rn_ck_write,
    rn_ck_write_id,
    rn_ck_write_tid,
    rn_ck_write_map,
    ck_restore_valid,
    ck_restore_map,
    ck_walk_busy,
    ck_walk_valid,
    ck_walk_step,
    ck_walk_tag,
    redir_valid,
    redir_kind,
    redir_ckpt,
    ck_thread_live,
    rn_int_use_valid,
    rn_int_use_tag,
    rn_fp_use_valid,
    rn_fp_use_tag,
    rn_ev_uops,
    rn_ev_stall,
    rn_err_credit,
    rn_err_proto
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = RN_WIDTH;
  localparam SRCS = RN_WIDTH * NUM_SRCS;
  localparam READS = RN_WIDTH * (NUM_SRCS + 1);
  localparam MAP_BITS = MAP_ENTRIES * TAG_W;
  localparam BR_CNT_W = 2;  // holds 0..CKPT_PER_GROUP
  localparam KEPT_W = 5;  // holds the increments of two groups
  localparam integer LAST_STEP = WALK_STEPS - 1;
  localparam [WALK_STEP_W-1:0] WALK_LAST = LAST_STEP[WALK_STEP_W-1:0];
  localparam [LREG_W-1:0] X0 = {LREG_W{1'b0}};

  // HELD GROUP FIELDS
  localparam F_SLOT = 0;
  localparam F_DSTV = F_SLOT + W;
  localparam F_DSTFP = F_DSTV + W;
  localparam F_DSTL = F_DSTFP + W;
  localparam F_SRCV = F_DSTL + W * LREG_W;
  localparam F_SRCFP = F_SRCV + SRCS;
  localparam F_SRCL = F_SRCFP + SRCS;
  localparam F_MOVE = F_SRCL + SRCS * LREG_W;
  localparam F_ZERO = F_MOVE + W;
  localparam F_BR = F_ZERO + W;
  localparam F_NBR = F_BR + W;
  localparam GROUP_BITS = F_NBR + BR_CNT_W;

  input clk;
  input rst_n;

  // RENAME BUS
  input rn_in_valid;
  input [THREAD_W-1:0] rn_in_tid;
  input [W-1:0] rn_in_slot_valid;
  input [W-1:0] rn_in_dst_valid;
  input [W-1:0] rn_in_dst_fp;
  input [W*LREG_W-1:0] rn_in_dst_lreg;
  input [SRCS-1:0] rn_in_src_valid;
  input [SRCS-1:0] rn_in_src_fp;
  input [SRCS*LREG_W-1:0] rn_in_src_lreg;
  input [W-1:0] rn_in_move;
  input [W-1:0] rn_in_zero;
  input [W-1:0] rn_in_branch;
  output [NUM_THREADS-1:0] rn_in_ready;

  // RENAMED GROUPS
  output rn_out_valid;
  output [THREAD_W-1:0] rn_out_tid;
  output [W-1:0] rn_out_slot_valid;
  output [SRCS*TAG_W-1:0] rn_out_src_tag;
  output [SRCS-1:0] rn_out_src_ready;
  output [W-1:0] rn_out_dst_valid;
  output [W*TAG_W-1:0] rn_out_dst_tag;
  output [W*TAG_W-1:0] rn_out_prev_tag;
  output [W-1:0] rn_out_elim;
  output [W-1:0] rn_out_ckpt_valid;
  output [W*CKPT_W-1:0] rn_out_ckpt_id;
  input rn_out_credit;

  // POLICY
  input cs_move_en;
  input cs_zero_en;

  // CANDIDATES
  output rn_pick_valid;
  output [THREAD_W-1:0] rn_pick_tid;
  output rn_pick_take;
  output [RN_CNT_W-1:0] rn_pick_int_need;
  output [RN_CNT_W-1:0] rn_pick_fp_need;
  input [W-1:0] al_int_cand_valid;
  input [W*TAG_W-1:0] al_int_held_tag;
  input [W-1:0] al_fp_cand_valid;
  input [W*TAG_W-1:0] al_fp_held_tag;

  // ALLOCATION AND SHARING
  output [THREAD_W-1:0] rn_alloc_tid;
  output [W-1:0] rn_int_alloc_valid;
  output [W*TAG_W-1:0] rn_int_alloc_tag;
  output [W-1:0] rn_fp_alloc_valid;
  output [W*TAG_W-1:0] rn_fp_alloc_tag;
  output [W-1:0] rn_int_share_valid;
  output [W*TAG_W-1:0] rn_int_share_tag;
  output [W-1:0] rn_fp_share_valid;
  output [W*TAG_W-1:0] rn_fp_share_tag;
  input [TAG_SPACE*COUNT_W-1:0] al_int_count;  // stored counts
  input [TAG_SPACE*COUNT_W-1:0] al_fp_count;

  // RESULT STATE
  input [TAG_SPACE-1:0] al_int_written;
  input [TAG_SPACE-1:0] al_fp_written;
  input [INT_WB_PORTS-1:0] wb_int_valid;
  input wb_int_ready;  // writeback buffer flop
  input [INT_WB_PORTS*TAG_W-1:0] wb_int_acc_tag;
  input [FP_WB_PORTS-1:0] wb_fp_valid;
  input wb_fp_ready;  // writeback buffer flop
  input [FP_WB_PORTS*TAG_W-1:0] wb_fp_acc_tag;

  // CHECKPOINTS
  input [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_valid;  // per thread
  input [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_more;  // beyond the offer, checker only
  input [CKPT_PER_GROUP*CKPT_W-1:0] ck_avail_id;
  output [CKPT_PER_GROUP-1:0] rn_ck_reserve;
  output [CKPT_PER_GROUP-1:0] rn_ck_write;
  output [CKPT_PER_GROUP*CKPT_W-1:0] rn_ck_write_id;
  output [THREAD_W-1:0] rn_ck_write_tid;
  output [CKPT_PER_GROUP*MAP_BITS-1:0] rn_ck_write_map;
  input [NUM_THREADS-1:0] ck_restore_valid;
  input [NUM_THREADS*MAP_BITS-1:0] ck_restore_map;
  input [NUM_THREADS-1:0] ck_walk_busy;
  input [NUM_THREADS-1:0] ck_walk_valid;
  input [NUM_THREADS*WALK_STEP_W-1:0] ck_walk_step;
  input [NUM_THREADS*WALK_RATE*TAG_W-1:0] ck_walk_tag;
  input [NUM_THREADS-1:0] redir_valid;
  input [NUM_THREADS*2-1:0] redir_kind;
  input [NUM_THREADS*CKPT_W-1:0] redir_ckpt;
  input [NUM_THREADS*NUM_CKPTS-1:0] ck_thread_live;  // checkpoint unit flops

  // USE COUNTS
  output [SRCS-1:0] rn_int_use_valid;
  output [SRCS*TAG_W-1:0] rn_int_use_tag;
  output [SRCS-1:0] rn_fp_use_valid;
  output [SRCS*TAG_W-1:0] rn_fp_use_tag;

  // EVENTS AND ERRORS
  output reg [RN_CNT_W-1:0] rn_ev_uops;
  output rn_ev_stall;
  output reg rn_err_credit;
  output reg rn_err_proto;

  integer i;
  integer k;
  integer t;

  // ACCEPTED WRITEBACKS
  wire [INT_WB_PORTS-1:0] wb_int_acc_valid = wb_int_valid & {INT_WB_PORTS{wb_int_ready}};
  wire [FP_WB_PORTS-1:0] wb_fp_acc_valid = wb_fp_valid & {FP_WB_PORTS{wb_fp_ready}};

  // REDIRECTS THAT ACT
  wire [NUM_THREADS-1:0] redir_act;

  alp_redir_act u_redir_act (
      .redir_valid   (redir_valid),
      .redir_kind    (redir_kind),
      .redir_ckpt    (redir_ckpt),
      .ck_thread_live(ck_thread_live),
      .redir_act     (redir_act)
  );

  // INPUT DECODE
  reg [W-1:0] in_dst_valid;
  reg [W-1:0] in_zero;
  reg [W-1:0] in_move;
  reg [W-1:0] in_branch;
  reg [BR_CNT_W-1:0] in_branches;
  reg in_proto_err;
  reg [SRCS-1:0] in_src_valid;

  always @* begin
    in_branches  = {BR_CNT_W{1'b0}};
    in_proto_err = 1'b0;
    in_branch    = {W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      for (k = 0; k < NUM_SRCS; k = k + 1) begin
        in_src_valid[i*NUM_SRCS+k] = rn_in_slot_valid[i] & rn_in_src_valid[i*NUM_SRCS+k];
      end
    end
    for (i = 0; i < W; i = i + 1) begin
      in_dst_valid[i] = rn_in_slot_valid[i] & rn_in_dst_valid[i] &
                        ~(~rn_in_dst_fp[i] & (rn_in_dst_lreg[i*LREG_W+:LREG_W] == X0));
      if (rn_in_slot_valid[i] && rn_in_dst_valid[i] && !in_dst_valid[i]) in_proto_err = 1'b1;
      in_zero[i] = in_dst_valid[i] & rn_in_zero[i];
      in_move[i] = in_dst_valid[i] & rn_in_move[i] & in_src_valid[i*NUM_SRCS] &
                   (rn_in_src_fp[i*NUM_SRCS] == rn_in_dst_fp[i]);
      if (rn_in_slot_valid[i] && rn_in_branch[i]) begin
        if (in_branches == CKPT_PER_GROUP[BR_CNT_W-1:0]) begin
          in_proto_err = 1'b1;
        end else begin
          in_branch[i] = 1'b1;
          in_branches  = in_branches + 1'b1;
        end
      end
    end
  end

  wire [GROUP_BITS-1:0] in_group = {
    in_branches,
    in_branch,
    in_zero,
    in_move,
    rn_in_src_lreg,
    rn_in_src_fp,
    in_src_valid,
    rn_in_dst_lreg,
    rn_in_dst_fp,
    in_dst_valid,
    rn_in_slot_valid
  };

  // RN1 HOLDING AND PICK
  // Each thread holds its RN1 group and one skid group, so a group that
  // waits for its own checkpoints never blocks the other thread, and the
  // registered ready still allows one group per cycle.
  reg [GROUP_BITS-1:0] rn1_group_q[0:NUM_THREADS-1];
  reg [GROUP_BITS-1:0] skid_group_q[0:NUM_THREADS-1];
  reg [NUM_THREADS-1:0] rn1_valid_q;
  reg [NUM_THREADS-1:0] skid_valid_q;
  reg [NUM_THREADS-1:0] ready_q;
  reg [THREAD_W-1:0] last_pick_q;
  reg [THREAD_W-1:0] ck_turn_q;  // thread first in a checkpoint contest

  wire take;

  // GROUP IN RN2
  reg rn2_valid_q;
  reg [THREAD_W-1:0] rn2_tid_q;
  wire [W-1:0] rn2_dst_valid_q;
  wire [W-1:0] rn2_dst_fp_q;
  wire [W*LREG_W-1:0] rn2_dst_lreg_q;

  // CHECKPOINT COVER
  // True when a thread's offer covers a group's branches after the ones
  // reserved ahead of it. The depth is a thermometer of how many checkpoints
  // the thread could take, worked out from the thread-live flops under NEXT
  // OFFER.
  localparam DEPTH = 2 * CKPT_PER_GROUP;
  localparam [BR_CNT_W-1:0] NO_BRANCHES = {BR_CNT_W{1'b0}};

  function automatic covers;
    input [DEPTH-1:0] depth;
    input [BR_CNT_W-1:0] branches;
    input [BR_CNT_W-1:0] reserved;
    integer c;
    reg [BR_CNT_W:0] need;
    begin
      need   = {1'b0, branches} + {1'b0, reserved};
      covers = 1'b1;
      for (c = 0; c < DEPTH; c = c + 1) begin
        if ((need > c[BR_CNT_W:0]) && !depth[c]) covers = 1'b0;
      end
      if (branches == {BR_CNT_W{1'b0}}) covers = 1'b1;
    end
  endfunction

  // True when a group is covered after the reserved branches but not with
  // the other group's branches as well
  function automatic contested;
    input [DEPTH-1:0] depth;
    input [BR_CNT_W-1:0] own;
    input [BR_CNT_W-1:0] reserved;
    input [BR_CNT_W-1:0] other;
    integer c;
    reg [BR_CNT_W+1:0] open;
    reg [BR_CNT_W+1:0] need_alone;
    begin
      open = {(BR_CNT_W + 2) {1'b0}};
      for (c = 0; c < DEPTH; c = c + 1) begin
        if (depth[c]) open = c[BR_CNT_W+1:0] + 1'b1;
      end
      need_alone = {2'b00, own} + {2'b00, reserved};
      contested = (own != NO_BRANCHES) && (other != NO_BRANCHES) && (need_alone <= open) &&
                  (need_alone + {2'b00, other} > open);
    end
  endfunction

  // NEXT OFFER
  // The checkpoint unit offers the next cycle what is not held at the end of
  // this one, and it counts a checkpoint resolved in the cycle before as held
  // in this cycle's offer. Its thread-live flops already leave that
  // checkpoint out, so the next offer is worked out from them here, for the
  // reservation of this cycle and for none, with the unit's reserve rule.
  localparam HELD_W = CKPT_W + 1;
  localparam SPARE_W = HELD_W + 2;
  localparam [SPARE_W-1:0] ALL_CKPTS = NUM_CKPTS;
  localparam [SPARE_W-1:0] RESERVE = CKPT_RESERVE;

  function automatic [HELD_W-1:0] live_count;
    input [NUM_CKPTS-1:0] live;
    integer c;
    begin
      live_count = {HELD_W{1'b0}};
      for (c = 0; c < NUM_CKPTS; c = c + 1) begin
        live_count = live_count + {{(HELD_W - 1) {1'b0}}, live[c]};
      end
    end
  endfunction

  function automatic [NUM_THREADS*DEPTH-1:0] offer_after;
    input [NUM_THREADS*SPARE_W-1:0] held;
    integer m;
    integer n;
    integer c;
    reg [SPARE_W-1:0] free;
    reg [SPARE_W-1:0] owed;
    reg [SPARE_W:0] shortfall;
    begin
      free = ALL_CKPTS;
      for (n = 0; n < NUM_THREADS; n = n + 1) begin
        free = free - held[n*SPARE_W+:SPARE_W];
      end
      for (m = 0; m < NUM_THREADS; m = m + 1) begin
        owed = {SPARE_W{1'b0}};
        for (n = 0; n < NUM_THREADS; n = n + 1) begin
          shortfall = {1'b0, RESERVE} - {1'b0, held[n*SPARE_W+:SPARE_W]};
          if ((n != m) && !shortfall[SPARE_W]) owed = owed + shortfall[SPARE_W-1:0];
        end
        for (c = 0; c < DEPTH; c = c + 1) begin
          offer_after[m*DEPTH+c] = (free > owed + c[SPARE_W-1:0]);
        end
      end
    end
  endfunction

  // THREAD CHOICE
  // The choice is registered, so the group select, the map read and the
  // pickers start from a flop. It is made for a take and for none, each from
  // the groups, the offer and the turn that the next cycle will hold, and the
  // take selects at the end. A group that its offer covers is chosen over
  // one that it does not. Where the offer covers either group but not both,
  // the group of the thread that holds the turn is chosen, and otherwise the
  // threads alternate.
  localparam [THREAD_W-1:0] PICK_RESET = (NUM_THREADS > 1) ? {THREAD_W{1'b1}} : {THREAD_W{1'b0}};

  function automatic [THREAD_W-1:0] choose;
    input [NUM_THREADS-1:0] valid;
    input [NUM_THREADS*BR_CNT_W-1:0] branches;
    input [NUM_THREADS*DEPTH-1:0] offer;
    input [THREAD_W-1:0] turn;
    input [THREAD_W-1:0] last;
    integer m;
    integer n;
    reg [NUM_THREADS-1:0] covered;
    reg [NUM_THREADS-1:0] lead;
    reg [NUM_THREADS-1:0] eligible;
    begin
      for (m = 0; m < NUM_THREADS; m = m + 1) begin
        covered[m] = valid[m] &
            covers(offer[m*DEPTH+:DEPTH], branches[m*BR_CNT_W+:BR_CNT_W], NO_BRANCHES);
        lead[m] = 1'b0;
        for (n = 0; n < NUM_THREADS; n = n + 1) begin
          if ((n != m) && (turn == m[THREAD_W-1:0]) && valid[m] && valid[n] && contested(
                  offer[m*DEPTH+:DEPTH],
                  branches[m*BR_CNT_W+:BR_CNT_W],
                  NO_BRANCHES,
                  branches[n*BR_CNT_W+:BR_CNT_W]
              )) begin
            lead[m] = 1'b1;
          end
        end
      end
      eligible = (|covered) ? covered : valid;
      choose   = {THREAD_W{1'b0}};
      if (NUM_THREADS > 1) begin
        if (eligible == {NUM_THREADS{1'b1}}) begin
          choose = ~last;
        end else if (!eligible[0]) begin
          choose = {THREAD_W{1'b1}};
        end
        for (m = 0; m < NUM_THREADS; m = m + 1) begin
          if (lead[m]) choose = m[THREAD_W-1:0];
        end
      end
    end
  endfunction

  wire [THREAD_W-1:0] last_pick_next;
  wire [NUM_THREADS-1:0] stay_group_valid;
  wire [NUM_THREADS-1:0] move_group_valid;
  wire [NUM_THREADS*BR_CNT_W-1:0] stay_group_branches;
  wire [NUM_THREADS*BR_CNT_W-1:0] move_group_branches;
  wire [NUM_THREADS*BR_CNT_W-1:0] rn1_branches_q;
  reg [THREAD_W-1:0] pick_tid;

  reg [GROUP_BITS-1:0] pick_group;

  always @* begin
    pick_group = rn1_group_q[0];
    for (t = 1; t < NUM_THREADS; t = t + 1) begin
      if (pick_tid == t[THREAD_W-1:0]) pick_group = rn1_group_q[t];
    end
  end

  wire pick_valid = |rn1_valid_q;

  // Branches reserved if the considered group advances
  wire [BR_CNT_W-1:0] pick_branches;

  // GROUP FIELDS IN RN1
  wire [W-1:0] rn1_slot_valid = pick_group[F_SLOT+:W];
  wire [W-1:0] rn1_dst_valid = pick_group[F_DSTV+:W];
  wire [W-1:0] rn1_dst_fp = pick_group[F_DSTFP+:W];
  wire [W*LREG_W-1:0] rn1_dst_lreg = pick_group[F_DSTL+:W*LREG_W];
  wire [SRCS-1:0] rn1_src_valid = pick_group[F_SRCV+:SRCS];
  wire [SRCS-1:0] rn1_src_fp = pick_group[F_SRCFP+:SRCS];
  wire [SRCS*LREG_W-1:0] rn1_src_lreg = pick_group[F_SRCL+:SRCS*LREG_W];
  wire [W-1:0] rn1_branch = pick_group[F_BR+:W];
  wire [BR_CNT_W-1:0] rn1_branches = pick_group[F_NBR+:BR_CNT_W];

  assign pick_branches = pick_valid ? rn1_branches : NO_BRANCHES;

  // POLICY AT RN1
  // The enables are applied in the cycle a group leaves RN1, so a change
  // reaches the first group that enters RN2 after it, and the need below
  // always matches the classification made in RN2.
  wire [W-1:0] rn1_zero_flag = pick_group[F_ZERO+:W];
  wire [W-1:0] rn1_zero = rn1_zero_flag & {W{cs_zero_en}};
  wire [W-1:0] rn1_move = pick_group[F_MOVE+:W] & {W{cs_move_en}} & ~rn1_zero;
  reg [RN_CNT_W-1:0] rn1_need_int;
  reg [RN_CNT_W-1:0] rn1_need_fp;

  // Both counts are formed from each thread's group flops, and the choice
  // and the zero idiom enable select at the end, because the choice flop
  // drives the whole of RN1 and the enable comes from the control block.
  reg [NUM_THREADS*RN_CNT_W-1:0] need_int_all;
  reg [NUM_THREADS*RN_CNT_W-1:0] need_fp_all;
  reg [NUM_THREADS*RN_CNT_W-1:0] need_int_nonzero;
  reg [NUM_THREADS*RN_CNT_W-1:0] need_fp_nonzero;
  reg [W-1:0] held_dst_valid;
  reg [W-1:0] held_dst_fp;
  reg [W-1:0] held_zero;

  always @* begin
    need_int_all = {(NUM_THREADS * RN_CNT_W) {1'b0}};
    need_fp_all = {(NUM_THREADS * RN_CNT_W) {1'b0}};
    need_int_nonzero = {(NUM_THREADS * RN_CNT_W) {1'b0}};
    need_fp_nonzero = {(NUM_THREADS * RN_CNT_W) {1'b0}};
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      held_dst_valid = rn1_group_q[t][F_DSTV+:W];
      held_dst_fp = rn1_group_q[t][F_DSTFP+:W];
      held_zero = rn1_group_q[t][F_ZERO+:W];
      for (i = 0; i < W; i = i + 1) begin
        if (held_dst_valid[i] && !held_dst_fp[i]) begin
          need_int_all[t*RN_CNT_W+:RN_CNT_W] = need_int_all[t*RN_CNT_W+:RN_CNT_W] + 1'b1;
        end
        if (held_dst_valid[i] && held_dst_fp[i]) begin
          need_fp_all[t*RN_CNT_W+:RN_CNT_W] = need_fp_all[t*RN_CNT_W+:RN_CNT_W] + 1'b1;
        end
        if (held_dst_valid[i] && !held_zero[i] && !held_dst_fp[i]) begin
          need_int_nonzero[t*RN_CNT_W+:RN_CNT_W] = need_int_nonzero[t*RN_CNT_W+:RN_CNT_W] + 1'b1;
        end
        if (held_dst_valid[i] && !held_zero[i] && held_dst_fp[i]) begin
          need_fp_nonzero[t*RN_CNT_W+:RN_CNT_W] = need_fp_nonzero[t*RN_CNT_W+:RN_CNT_W] + 1'b1;
        end
      end
    end
    rn1_need_int = cs_zero_en ? need_int_nonzero[0+:RN_CNT_W] : need_int_all[0+:RN_CNT_W];
    rn1_need_fp  = cs_zero_en ? need_fp_nonzero[0+:RN_CNT_W] : need_fp_all[0+:RN_CNT_W];
    for (t = 1; t < NUM_THREADS; t = t + 1) begin
      if (pick_tid == t[THREAD_W-1:0]) begin
        rn1_need_int = cs_zero_en ? need_int_nonzero[t*RN_CNT_W+:RN_CNT_W] : need_int_all[t*RN_CNT_W+:RN_CNT_W];
        rn1_need_fp  = cs_zero_en ? need_fp_nonzero[t*RN_CNT_W+:RN_CNT_W] : need_fp_all[t*RN_CNT_W+:RN_CNT_W];
      end
    end
  end

  // STALL CHECK
  // The candidate need is an upper bound, so no map or count read is on
  // this path. Offers and checkpoint ids are thermometer coded.
  reg [RN_CREDIT_W-1:0] credit_q;
  reg [CKPT_PER_GROUP-1:0] ck_avail;
  reg int_ok;
  reg fp_ok;
  reg ck_ok;

  always @* begin
    ck_avail = ck_avail_valid[0+:CKPT_PER_GROUP];
    for (t = 1; t < NUM_THREADS; t = t + 1) begin
      if (pick_tid == t[THREAD_W-1:0]) ck_avail = ck_avail_valid[t*CKPT_PER_GROUP+:CKPT_PER_GROUP];
    end
  end

  always @* begin
    int_ok = 1'b1;
    fp_ok  = 1'b1;
    ck_ok  = 1'b1;
    for (k = 0; k < W; k = k + 1) begin
      if ((rn1_need_int > k[RN_CNT_W-1:0]) && !al_int_cand_valid[k]) int_ok = 1'b0;
      if ((rn1_need_fp > k[RN_CNT_W-1:0]) && !al_fp_cand_valid[k]) fp_ok = 1'b0;
    end
    for (k = 0; k < CKPT_PER_GROUP; k = k + 1) begin
      if ((rn1_branches > k[BR_CNT_W-1:0]) && !ck_avail[k]) ck_ok = 1'b0;
    end
  end
  wire credit_ok = (credit_q != {RN_CREDIT_W{1'b0}});
  reg  pick_killed;
  reg  in_open;
  reg  rn2_kill;

  // PER-THREAD SELECTS
  always @* begin
    pick_killed = 1'b0;
    in_open = 1'b0;
    rn2_kill = 1'b0;
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      if (pick_tid == t[THREAD_W-1:0]) pick_killed = redir_act[t] | ck_walk_busy[t];
      if (rn_in_tid == t[THREAD_W-1:0]) in_open = ready_q[t] & ~redir_act[t];
      if (rn2_tid_q == t[THREAD_W-1:0]) rn2_kill = redir_act[t];
    end
  end

  assign take = pick_valid & int_ok & fp_ok & ck_ok & credit_ok & ~pick_killed;

  // NEXT CHOICE
  // The turn passes with every reservation, so two threads that contend for
  // the last checkpoints take them in turn. It also passes when the group of
  // the thread that holds it is considered and does not advance, for lack of
  // registers say, so the other thread waits at most once for it.
  // The take form is made for each thread that could be considered, and
  // pick_tid selects at the end, because the choice flop drives all of RN1
  // and would otherwise start the whole of this logic.
  reg [NUM_THREADS*SPARE_W-1:0] held_wait;
  reg [NUM_THREADS*SPARE_W-1:0] held_take;
  reg [NUM_THREADS-1:0] take_group_valid;
  reg [NUM_THREADS*BR_CNT_W-1:0] take_group_branches;
  reg [THREAD_W-1:0] turn_take;
  reg [NUM_THREADS*THREAD_W-1:0] pick_if_take_all;  // by considered thread
  reg [THREAD_W-1:0] pick_if_take;
  wire [THREAD_W-1:0] turn_if_wait = (pick_valid && (pick_tid == ck_turn_q)) ? ~ck_turn_q : ck_turn_q;
  wire [THREAD_W-1:0] turn_if_take = (pick_branches != NO_BRANCHES) ? ~pick_tid : ck_turn_q;
  integer p;

  always @* begin
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      held_wait[t*SPARE_W+:SPARE_W] = {2'b00, live_count(ck_thread_live[t*NUM_CKPTS+:NUM_CKPTS])};
    end
    for (p = 0; p < NUM_THREADS; p = p + 1) begin
      held_take = held_wait;
      take_group_valid = stay_group_valid;
      take_group_branches = stay_group_branches;
      held_take[p*SPARE_W+:SPARE_W] = held_wait[p*SPARE_W+:SPARE_W] +
                                      {{(SPARE_W - BR_CNT_W) {1'b0}}, rn1_branches_q[p*BR_CNT_W+:BR_CNT_W]};
      take_group_valid[p] = move_group_valid[p];
      take_group_branches[p*BR_CNT_W+:BR_CNT_W] = move_group_branches[p*BR_CNT_W+:BR_CNT_W];
      turn_take = (rn1_branches_q[p*BR_CNT_W+:BR_CNT_W] != NO_BRANCHES) ? ~p[THREAD_W-1:0] : ck_turn_q;
      pick_if_take_all[p*THREAD_W+:THREAD_W] =
          choose(take_group_valid, take_group_branches, offer_after(held_take), turn_take,
                 p[THREAD_W-1:0]);
    end
    pick_if_take = pick_if_take_all[0+:THREAD_W];
    for (p = 1; p < NUM_THREADS; p = p + 1) begin
      if (pick_tid == p[THREAD_W-1:0]) pick_if_take = pick_if_take_all[p*THREAD_W+:THREAD_W];
    end
  end

  wire [THREAD_W-1:0] pick_if_wait = choose(
      stay_group_valid, stay_group_branches, offer_after(held_wait), turn_if_wait, last_pick_next
  );
  wire [THREAD_W-1:0] pick_next = take ? pick_if_take : pick_if_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_tid <= PICK_RESET;
    end else begin
      pick_tid <= pick_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_turn_q <= {THREAD_W{1'b0}};
    end else if (NUM_THREADS > 1) begin
      ck_turn_q <= take ? turn_if_take : turn_if_wait;
    end
  end

  assign rn_pick_valid = pick_valid;
  assign rn_pick_tid = pick_tid;
  assign rn_pick_take = take;
  assign rn_pick_int_need = rn1_need_int;
  assign rn_pick_fp_need = rn1_need_fp;
  assign rn_ev_stall = pick_valid & ~take;

  genvar gc;
  generate
    for (gc = 0; gc < CKPT_PER_GROUP; gc = gc + 1) begin : g_reserve
      assign rn_ck_reserve[gc] = take & (rn1_branches > gc);
    end
  endgenerate

  // HOLDING UPDATE
  // An exception or flush in the first cycle after reset starts no walk,
  // because the maps still equal the commit maps, so ready rises on time.
  wire in_accept = rn_in_valid & in_open;
  reg [NUM_THREADS-1:0] walk_hold;
  reg rn_started_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rn_started_q <= 1'b0;
    end else begin
      rn_started_q <= 1'b1;
    end
  end

  always @* begin
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      walk_hold[t] = (ck_walk_busy[t] & ~(ck_walk_valid[t] &
                      (ck_walk_step[t*WALK_STEP_W+:WALK_STEP_W] == WALK_LAST))) |
                     (redir_act[t] & (redir_kind[t*2+:2] != REDIR_MISPREDICT) & rn_started_q);
    end
  end

  genvar gt;
  generate
    for (gt = 0; gt < NUM_THREADS; gt = gt + 1) begin : g_hold
      localparam [THREAD_W-1:0] TID = gt;
      wire kill = redir_act[gt];
      wire picked = (pick_tid == TID);
      wire advance = take & picked;
      wire accept = in_accept & (rn_in_tid == TID);
      wire rn1_keep = rn1_valid_q[gt] & ~advance;
      wire from_skid = advance & skid_valid_q[gt];
      wire rn1_next = ~kill & (rn1_keep | from_skid | accept);
      wire skid_next = ~kill & ((skid_valid_q[gt] & ~advance) | (accept & (rn1_keep | from_skid)));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rn1_valid_q[gt]  <= 1'b0;
          skid_valid_q[gt] <= 1'b0;
          ready_q[gt]      <= 1'b0;
        end else begin
          rn1_valid_q[gt]  <= rn1_next;
          skid_valid_q[gt] <= skid_next;
          ready_q[gt]      <= ~skid_next & ~walk_hold[gt];
        end
      end

      always @(posedge clk) begin
        if (from_skid) begin
          rn1_group_q[gt] <= skid_group_q[gt];
        end else if (accept && !rn1_keep) begin
          rn1_group_q[gt] <= in_group;
        end
        if (accept && (rn1_keep || from_skid)) begin
          skid_group_q[gt] <= in_group;
        end
      end

      // Group in RN1 next cycle, with the considered group staying and with
      // it moving on to RN2
      wire [BR_CNT_W-1:0] held_branches = rn1_group_q[gt][F_NBR+:BR_CNT_W];
      wire [BR_CNT_W-1:0] skid_branches = skid_group_q[gt][F_NBR+:BR_CNT_W];

      assign rn1_branches_q[gt*BR_CNT_W+:BR_CNT_W] = held_branches;
      assign stay_group_branches[gt*BR_CNT_W+:BR_CNT_W] =
          rn1_valid_q[gt] ? rn1_branches_q[gt*BR_CNT_W+:BR_CNT_W] : in_branches;
      assign move_group_branches[gt*BR_CNT_W+:BR_CNT_W] = skid_valid_q[gt] ? skid_branches : in_branches;
      assign stay_group_valid[gt] = ~kill & (rn1_valid_q[gt] | accept);
      assign move_group_valid[gt] = ~kill & (skid_valid_q[gt] | accept);
    end
  endgenerate

  assign rn_in_ready = ready_q;

  assign last_pick_next = pick_valid ? pick_tid : last_pick_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pick_q <= {THREAD_W{1'b0}};
    end else begin
      last_pick_q <= last_pick_next;
    end
  end

  // MAP TABLES
  wire [READS*MAP_IDX_W-1:0] rn1_read_index;
  wire [READS*TAG_W-1:0] rn1_map_tag;
  wire [MAP_BITS-1:0] rn2_live_map;
  wire rn2_live;
  wire [MAP_ENTRIES-1:0] rn2_map_written;
  wire [MAP_BITS-1:0] rn2_map_after;

  alp_rename_map u_map (
      .clk             (clk),
      .rst_n           (rst_n),
      .map_rd_tid      (pick_tid),
      .map_rd_index    (rn1_read_index),
      .map_rd_tag      (rn1_map_tag),
      .map_live_tid    (rn2_tid_q),
      .map_live        (rn2_live_map),
      .map_wr_valid    (rn2_live),
      .map_wr_tid      (rn2_tid_q),
      .map_wr_mask     (rn2_map_written),
      .map_wr_map      (rn2_map_after),
      .ck_walk_valid   (ck_walk_valid),
      .ck_walk_step    (ck_walk_step),
      .ck_walk_tag     (ck_walk_tag),
      .ck_restore_valid(ck_restore_valid),
      .ck_restore_map  (ck_restore_map)
  );

  // KEPT INCREMENTS
  wire [2*W*TAG_W-1:0] kept_tag;
  wire [2*W-1:0] kept_int;
  wire [2*W-1:0] kept_fp;

  // RN1
  wire [SRCS*W-1:0] rn1_src_prod;
  wire [SRCS*W-1:0] rn1_src_fwd;
  wire [W*W-1:0] rn1_dst_prod;
  wire [W*W-1:0] rn1_dst_fwd;
  wire [W-1:0] rn1_root_ext;
  wire [W-1:0] rn1_root_zero;
  wire [W-1:0] rn1_root_alloc;
  wire [W*W-1:0] rn1_root_sel;
  wire [W*W-1:0] rn1_anc;
  wire [W*W-1:0] rn1_imm_move;
  wire [W*TAG_W-1:0] rn1_root_tag;
  wire [W*COUNT_W-1:0] rn1_head_stored;
  wire [W*KEPT_W-1:0] rn1_head_kept;
  wire [W*W-1:0] rn1_head_fwd;
  wire [W*W-1:0] rn1_head_same;
  wire [W*COUNT_W-1:0] rn1_prior_count;
  wire [CKPT_PER_GROUP*W-1:0] rn1_branch_mask;
  wire [W*CKPT_W-1:0] rn1_slot_ckpt;
  wire rn1_prior_valid = rn2_valid_q & (rn2_tid_q == pick_tid);
  wire [W-1:0] rn2_move_q;
  wire [W-1:0] rn2_root_ext_q;
  wire [W*TAG_W-1:0] rn2_read_tag_q;
  wire [W*TAG_W-1:0] rn2_dst_tag;

  alp_rename_rn1 u_rn1 (
      .rn1_dst_valid  (rn1_dst_valid),
      .rn1_dst_fp     (rn1_dst_fp),
      .rn1_dst_lreg   (rn1_dst_lreg),
      .rn1_src_valid  (rn1_src_valid),
      .rn1_src_fp     (rn1_src_fp),
      .rn1_src_lreg   (rn1_src_lreg),
      .rn1_move       (rn1_move),
      .rn1_zero       (rn1_zero),
      .rn1_branch     (rn1_branch),
      .ck_avail_id    (ck_avail_id),
      .rn1_read_index (rn1_read_index),
      .rn1_map_tag    (rn1_map_tag),
      .rn2_prior_valid(rn1_prior_valid),
      .rn2_dst_valid  (rn2_dst_valid_q),
      .rn2_dst_fp     (rn2_dst_fp_q),
      .rn2_dst_lreg   (rn2_dst_lreg_q),
      .rn2_dst_tag    (rn2_dst_tag),
      .rn2_move       (rn2_move_q),
      .rn2_root_ext   (rn2_root_ext_q),
      .rn2_read_tag   (rn2_read_tag_q),
      .al_int_count   (al_int_count),
      .al_fp_count    (al_fp_count),
      .kept_tag       (kept_tag),
      .kept_int       (kept_int),
      .kept_fp        (kept_fp),
      .rn1_src_prod   (rn1_src_prod),
      .rn1_src_fwd    (rn1_src_fwd),
      .rn1_dst_prod   (rn1_dst_prod),
      .rn1_dst_fwd    (rn1_dst_fwd),
      .rn1_root_ext   (rn1_root_ext),
      .rn1_root_zero  (rn1_root_zero),
      .rn1_root_alloc (rn1_root_alloc),
      .rn1_root_sel   (rn1_root_sel),
      .rn1_anc        (rn1_anc),
      .rn1_imm_move   (rn1_imm_move),
      .rn1_root_tag   (rn1_root_tag),
      .rn1_head_stored(rn1_head_stored),
      .rn1_head_kept  (rn1_head_kept),
      .rn1_head_fwd   (rn1_head_fwd),
      .rn1_head_same  (rn1_head_same),
      .rn1_prior_count(rn1_prior_count),
      .rn1_branch_mask(rn1_branch_mask),
      .rn1_slot_ckpt  (rn1_slot_ckpt)
  );

  // RN2 AND OUTPUT REGISTER
  assign rn2_live = rn2_valid_q & ~rn2_kill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rn2_valid_q <= 1'b0;
      rn2_tid_q   <= {THREAD_W{1'b0}};
    end else begin
      rn2_valid_q <= take;
      if (take) rn2_tid_q <= pick_tid;
    end
  end

  // The checkpoint writes come from rename's own flops, so the branch count
  // of the second stage is read by nothing here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BR_CNT_W-1:0] rn2_branches_q;
  /* verilator lint_on UNUSEDSIGNAL */

  alp_rename_rn2 u_rn2 (
      .clk               (clk),
      .rst_n             (rst_n),
      .take              (take),
      .rn2_live          (rn2_live),
      .rn2_tid           (rn2_tid_q),
      .rn1_slot_valid    (rn1_slot_valid),
      .rn1_dst_valid     (rn1_dst_valid),
      .rn1_dst_fp        (rn1_dst_fp),
      .rn1_dst_lreg      (rn1_dst_lreg),
      .rn1_src_valid     (rn1_src_valid),
      .rn1_src_fp        (rn1_src_fp),
      .rn1_move          (rn1_move),
      .rn1_zero          (rn1_zero),
      .rn1_branch        (rn1_branch),
      .rn1_branches      (rn1_branches),
      .rn1_src_prod      (rn1_src_prod),
      .rn1_src_fwd       (rn1_src_fwd),
      .rn1_dst_prod      (rn1_dst_prod),
      .rn1_dst_fwd       (rn1_dst_fwd),
      .rn1_root_ext      (rn1_root_ext),
      .rn1_root_zero     (rn1_root_zero),
      .rn1_root_alloc    (rn1_root_alloc),
      .rn1_root_sel      (rn1_root_sel),
      .rn1_anc           (rn1_anc),
      .rn1_imm_move      (rn1_imm_move),
      .rn1_map_tag       (rn1_map_tag),
      .rn1_root_tag      (rn1_root_tag),
      .rn1_head_stored   (rn1_head_stored),
      .rn1_head_kept     (rn1_head_kept),
      .rn1_head_fwd      (rn1_head_fwd),
      .rn1_head_same     (rn1_head_same),
      .rn1_prior_count   (rn1_prior_count),
      .rn1_branch_mask   (rn1_branch_mask),
      .rn1_slot_ckpt     (rn1_slot_ckpt),
      .al_int_held_tag   (al_int_held_tag),
      .al_fp_held_tag    (al_fp_held_tag),
      .ck_avail_id       (ck_avail_id),
      .al_int_written    (al_int_written),
      .al_fp_written     (al_fp_written),
      .wb_int_acc_valid  (wb_int_acc_valid),
      .wb_int_acc_tag    (wb_int_acc_tag),
      .wb_fp_acc_valid   (wb_fp_acc_valid),
      .wb_fp_acc_tag     (wb_fp_acc_tag),
      .rn2_dst_valid     (rn2_dst_valid_q),
      .rn2_dst_fp        (rn2_dst_fp_q),
      .rn2_dst_lreg      (rn2_dst_lreg_q),
      .rn2_move          (rn2_move_q),
      .rn2_root_ext      (rn2_root_ext_q),
      .rn2_read_tag      (rn2_read_tag_q),
      .rn2_branches      (rn2_branches_q),
      .rn2_ckpt_id       (rn_ck_write_id),
      .rn2_dst_tag       (rn2_dst_tag),
      .rn2_live_map      (rn2_live_map),
      .rn2_map_after     (rn2_map_after),
      .rn2_map_written   (rn2_map_written),
      .rn2_ck_write_map  (rn_ck_write_map),
      .rn_out_valid      (rn_out_valid),
      .rn_out_tid        (rn_out_tid),
      .rn_out_slot_valid (rn_out_slot_valid),
      .rn_out_src_tag    (rn_out_src_tag),
      .rn_out_src_ready  (rn_out_src_ready),
      .rn_out_dst_valid  (rn_out_dst_valid),
      .rn_out_dst_tag    (rn_out_dst_tag),
      .rn_out_prev_tag   (rn_out_prev_tag),
      .rn_out_elim       (rn_out_elim),
      .rn_out_ckpt_valid (rn_out_ckpt_valid),
      .rn_out_ckpt_id    (rn_out_ckpt_id),
      .rn_int_alloc_valid(rn_int_alloc_valid),
      .rn_fp_alloc_valid (rn_fp_alloc_valid),
      .rn_int_share_valid(rn_int_share_valid),
      .rn_fp_share_valid (rn_fp_share_valid),
      .rn_int_use_valid  (rn_int_use_valid),
      .rn_fp_use_valid   (rn_fp_use_valid),
      .kept_tag          (kept_tag),
      .kept_int          (kept_int),
      .kept_fp           (kept_fp)
  );

  // CHECKPOINT WRITES
  // The writes leave flops, and the checkpoint unit drops those of a group
  // that a redirect kills in RN2.
  reg [CKPT_PER_GROUP-1:0] rn2_ck_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rn2_ck_write_q <= {CKPT_PER_GROUP{1'b0}};
    end else begin
      rn2_ck_write_q <= rn_ck_reserve;
    end
  end

  assign rn_ck_write      = rn2_ck_write_q;

  assign rn_ck_write_tid  = rn2_tid_q;
  assign rn_alloc_tid     = rn_out_tid;
  assign rn_int_alloc_tag = rn_out_dst_tag;
  assign rn_fp_alloc_tag  = rn_out_dst_tag;
  assign rn_int_share_tag = rn_out_dst_tag;
  assign rn_fp_share_tag  = rn_out_dst_tag;
  assign rn_int_use_tag   = rn_out_src_tag;
  assign rn_fp_use_tag    = rn_out_src_tag;

  always @* begin
    rn_ev_uops = {RN_CNT_W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      if (rn_out_valid && rn_out_slot_valid[i]) rn_ev_uops = rn_ev_uops + 1'b1;
    end
  end

  // OUTPUT CREDIT
  // A killed RN2 group gives its credit back. The next count is formed with
  // and without a take, and the take selects at the end, because it arrives
  // last, through the allocator handshake. A take needs a credit, so the
  // count with a take never falls below zero.
  localparam [RN_CREDIT_W:0] CREDIT_LIMIT = RN_CREDIT_MAX;
  wire [RN_CREDIT_W:0] credit_stay = {1'b0, credit_q} + {{RN_CREDIT_W{1'b0}}, rn_out_credit} +
                                     {{RN_CREDIT_W{1'b0}}, rn2_valid_q & rn2_kill};
  wire [RN_CREDIT_W:0] credit_taken = credit_stay - 1'b1;
  wire credit_over_stay = (credit_stay > CREDIT_LIMIT);
  wire credit_over_taken = (credit_taken > CREDIT_LIMIT);
  wire [RN_CREDIT_W-1:0] credit_next_stay = credit_over_stay ? CREDIT_LIMIT[RN_CREDIT_W-1:0] :
                                                               credit_stay[RN_CREDIT_W-1:0];
  wire [RN_CREDIT_W-1:0] credit_next_taken = credit_over_taken ? CREDIT_LIMIT[RN_CREDIT_W-1:0] :
                                                                 credit_taken[RN_CREDIT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q      <= {RN_CREDIT_W{1'b0}};
      rn_err_credit <= 1'b0;
      rn_err_proto  <= 1'b0;
    end else begin
      rn_err_credit <= take ? credit_over_taken : credit_over_stay;
      credit_q      <= take ? credit_next_taken : credit_next_stay;
      rn_err_proto <= in_accept & in_proto_err;
    end
  end

endmodule
