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
    al_int_cand_tag,
    al_fp_cand_valid,
    al_fp_cand_tag,
    rn_alloc_tid,
    rn_int_alloc_valid,
    rn_int_alloc_tag,
    rn_fp_alloc_valid,
    rn_fp_alloc_tag,
    rn_int_share_valid,
    rn_int_share_tag,
    rn_fp_share_valid,
    rn_fp_share_tag,
    rn_int_cnt_tag,
    al_int_cnt,
    rn_fp_cnt_tag,
    al_fp_cnt,
    al_int_written,
    al_fp_written,
    wb_int_acc_valid,
    wb_int_acc_tag,
    wb_fp_acc_valid,
    wb_fp_acc_tag,
    ck_avail_valid,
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
  localparam RETRY_W = 3;  // a checkpoint-blocked thread retries every 8 cycles
  localparam [RETRY_W-1:0] RETRY_DUE = {RETRY_W{1'b1}};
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
  output reg rn_out_valid;
  output reg [THREAD_W-1:0] rn_out_tid;
  output reg [W-1:0] rn_out_slot_valid;
  output reg [SRCS*TAG_W-1:0] rn_out_src_tag;
  output reg [SRCS-1:0] rn_out_src_ready;
  output reg [W-1:0] rn_out_dst_valid;
  output reg [W*TAG_W-1:0] rn_out_dst_tag;
  output reg [W*TAG_W-1:0] rn_out_prev_tag;
  output reg [W-1:0] rn_out_elim;
  output reg [W-1:0] rn_out_ckpt_valid;
  output reg [W*CKPT_W-1:0] rn_out_ckpt_id;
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
  input [W*TAG_W-1:0] al_int_cand_tag;
  input [W-1:0] al_fp_cand_valid;
  input [W*TAG_W-1:0] al_fp_cand_tag;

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
  output [W*TAG_W-1:0] rn_int_cnt_tag;
  input [W*COUNT_W-1:0] al_int_cnt;
  output [W*TAG_W-1:0] rn_fp_cnt_tag;
  input [W*COUNT_W-1:0] al_fp_cnt;

  // RESULT STATE
  input [TAG_SPACE-1:0] al_int_written;
  input [TAG_SPACE-1:0] al_fp_written;
  input [INT_WB_PORTS-1:0] wb_int_acc_valid;
  input [INT_WB_PORTS*TAG_W-1:0] wb_int_acc_tag;
  input [FP_WB_PORTS-1:0] wb_fp_acc_valid;
  input [FP_WB_PORTS*TAG_W-1:0] wb_fp_acc_tag;

  // CHECKPOINTS
  input [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_valid;  // per thread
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
  reg [NUM_THREADS-1:0] blocked_q;
  reg [NUM_THREADS*RETRY_W-1:0] retry_q;
  reg [THREAD_W-1:0] last_pick_q;

  wire take;
  wire ckpt_short;

  // GROUP IN RN2
  reg rn2_valid_q;
  reg [THREAD_W-1:0] rn2_tid_q;
  reg [W-1:0] rn2_dst_valid_q;
  reg [W-1:0] rn2_dst_fp_q;
  reg [W*LREG_W-1:0] rn2_dst_lreg_q;

  // Thread choice uses registered state only, so the pickers see it early.
  reg [NUM_THREADS-1:0] eligible;
  reg [THREAD_W-1:0] pick_tid;

  always @* begin
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      eligible[t] = rn1_valid_q[t] & ~(blocked_q[t] & (retry_q[t*RETRY_W+:RETRY_W] != RETRY_DUE));
    end
    if (!(|eligible)) eligible = rn1_valid_q;
    pick_tid = {THREAD_W{1'b0}};
    if (NUM_THREADS > 1) begin
      if (eligible[0] && (eligible == {NUM_THREADS{1'b1}})) begin
        pick_tid = ~last_pick_q;
      end else if (!eligible[0]) begin
        pick_tid = {THREAD_W{1'b1}};
      end
    end
  end

  reg [GROUP_BITS-1:0] pick_group;

  always @* begin
    pick_group = rn1_group_q[0];
    for (t = 1; t < NUM_THREADS; t = t + 1) begin
      if (pick_tid == t[THREAD_W-1:0]) pick_group = rn1_group_q[t];
    end
  end

  wire pick_valid = |rn1_valid_q;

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

  // POLICY AT RN1
  // The enables are applied in the cycle a group leaves RN1, so a change
  // reaches the first group that enters RN2 after it, and the need below
  // always matches the classification made in RN2.
  wire [W-1:0] rn1_zero = pick_group[F_ZERO+:W] & {W{cs_zero_en}};
  wire [W-1:0] rn1_move = pick_group[F_MOVE+:W] & {W{cs_move_en}} & ~rn1_zero;
  reg [RN_CNT_W-1:0] rn1_need_int;
  reg [RN_CNT_W-1:0] rn1_need_fp;

  always @* begin
    rn1_need_int = {RN_CNT_W{1'b0}};
    rn1_need_fp  = {RN_CNT_W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      if (rn1_dst_valid[i] && !rn1_zero[i] && !rn1_dst_fp[i]) rn1_need_int = rn1_need_int + 1'b1;
      if (rn1_dst_valid[i] && !rn1_zero[i] && rn1_dst_fp[i]) rn1_need_fp = rn1_need_fp + 1'b1;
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
      if (pick_tid == t[THREAD_W-1:0]) pick_killed = redir_valid[t] | ck_walk_busy[t];
      if (rn_in_tid == t[THREAD_W-1:0]) in_open = ready_q[t] & ~redir_valid[t];
      if (rn2_tid_q == t[THREAD_W-1:0]) rn2_kill = redir_valid[t];
    end
  end

  assign take = pick_valid & int_ok & fp_ok & ck_ok & credit_ok & ~pick_killed;
  assign ckpt_short = pick_valid & ~ck_ok & ~pick_killed;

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
                     (redir_valid[t] & (redir_kind[t*2+:2] != REDIR_MISPREDICT) & rn_started_q);
    end
  end

  genvar gt;
  generate
    for (gt = 0; gt < NUM_THREADS; gt = gt + 1) begin : g_hold
      localparam [THREAD_W-1:0] TID = gt;
      wire kill = redir_valid[gt];
      wire advance = take & (pick_tid == TID);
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

      // Back off a thread that waits for checkpoints, with a retry every
      // few cycles, so the other thread gets most RN1 cycles.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          blocked_q[gt] <= 1'b0;
          retry_q[gt*RETRY_W+:RETRY_W] <= {RETRY_W{1'b0}};
        end else begin
          if (kill || advance) begin
            blocked_q[gt] <= 1'b0;
          end else if (ckpt_short && (pick_tid == TID)) begin
            blocked_q[gt] <= 1'b1;
          end
          if (pick_valid && (pick_tid == TID)) begin
            retry_q[gt*RETRY_W+:RETRY_W] <= {RETRY_W{1'b0}};
          end else if (blocked_q[gt] && (retry_q[gt*RETRY_W+:RETRY_W] != RETRY_DUE)) begin
            retry_q[gt*RETRY_W+:RETRY_W] <= retry_q[gt*RETRY_W+:RETRY_W] + 1'b1;
          end
        end
      end
    end
  endgenerate

  assign rn_in_ready = ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pick_q <= {THREAD_W{1'b0}};
    end else if (pick_valid) begin
      last_pick_q <= pick_tid;
    end
  end

  // RN1 MAP READ AND COMPARE

  reg [READS*MAP_IDX_W-1:0] rn1_read_index;

  always @* begin
    for (i = 0; i < SRCS; i = i + 1) begin
      rn1_read_index[i*MAP_IDX_W+:MAP_IDX_W] = {rn1_src_fp[i], rn1_src_lreg[i*LREG_W+:LREG_W]};
    end
    for (i = 0; i < W; i = i + 1) begin
      rn1_read_index[(SRCS+i)*MAP_IDX_W+:MAP_IDX_W] = {
        rn1_dst_fp[i], rn1_dst_lreg[i*LREG_W+:LREG_W]
      };
    end
  end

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
  wire rn1_prior_valid = rn2_valid_q & (rn2_tid_q == pick_tid);

  alp_rename_dep u_dep (
      .dep_dst_valid      (rn1_dst_valid),
      .dep_dst_fp         (rn1_dst_fp),
      .dep_dst_lreg       (rn1_dst_lreg),
      .dep_src_valid      (rn1_src_valid),
      .dep_src_fp         (rn1_src_fp),
      .dep_src_lreg       (rn1_src_lreg),
      .dep_move           (rn1_move),
      .dep_zero           (rn1_zero),
      .dep_prior_valid    (rn1_prior_valid),
      .dep_prior_dst_valid(rn2_dst_valid_q),
      .dep_prior_dst_fp   (rn2_dst_fp_q),
      .dep_prior_dst_lreg (rn2_dst_lreg_q),
      .dep_src_prod       (rn1_src_prod),
      .dep_src_fwd        (rn1_src_fwd),
      .dep_dst_prod       (rn1_dst_prod),
      .dep_dst_fwd        (rn1_dst_fwd),
      .dep_root_ext       (rn1_root_ext),
      .dep_root_zero      (rn1_root_zero),
      .dep_root_alloc     (rn1_root_alloc),
      .dep_root_sel       (rn1_root_sel),
      .dep_anc            (rn1_anc),
      .dep_imm_move       (rn1_imm_move)
  );

  // COUNT READ ADDRESS
  // The root tag of each move is settled here and registered, so the count
  // read in RN2 starts from a flop. A root written by the group in RN2 takes
  // that group's final tag on its way into the register.
  wire [W*TAG_W-1:0] rn2_dst_tag;
  reg [W*TAG_W-1:0] rn1_root_tag;
  reg [TAG_W-1:0] head_tag;
  integer m;

  always @* begin
    rn1_root_tag = {W * TAG_W{1'b0}};
    head_tag = ZERO_TAG;
    for (i = 0; i < W; i = i + 1) begin
      for (k = 0; k < W; k = k + 1) begin
        if (rn1_root_ext[i] && rn1_root_sel[i*W+k]) begin
          head_tag = rn1_map_tag[(k*NUM_SRCS)*TAG_W+:TAG_W];
          for (m = 0; m < W; m = m + 1) begin
            if (rn1_src_fwd[(k*NUM_SRCS)*W+m]) head_tag = rn2_dst_tag[m*TAG_W+:TAG_W];
          end
          rn1_root_tag[i*TAG_W+:TAG_W] = head_tag;
        end
      end
    end
  end

  // BRANCH ORDER
  reg [CKPT_PER_GROUP*W-1:0] rn1_branch_mask;  // slots up to each branch
  reg [W*CKPT_W-1:0] rn1_slot_ckpt;
  reg [BR_CNT_W-1:0] branch_rank;

  always @* begin
    rn1_branch_mask = {CKPT_PER_GROUP * W{1'b0}};
    rn1_slot_ckpt = {W * CKPT_W{1'b0}};
    branch_rank = {BR_CNT_W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      for (k = 0; k < CKPT_PER_GROUP; k = k + 1) begin
        if (branch_rank <= k[BR_CNT_W-1:0]) rn1_branch_mask[k*W+i] = 1'b1;
        if (rn1_branch[i] && (branch_rank == k[BR_CNT_W-1:0])) begin
          rn1_slot_ckpt[i*CKPT_W+:CKPT_W] = ck_avail_id[k*CKPT_W+:CKPT_W];
        end
      end
      if (rn1_branch[i]) branch_rank = branch_rank + 1'b1;
    end
  end

  // RN2 REGISTERS
  reg [W-1:0] rn2_slot_valid_q;
  reg [SRCS-1:0] rn2_src_valid_q;
  reg [SRCS-1:0] rn2_src_fp_q;
  reg [W-1:0] rn2_move_q;
  reg [W-1:0] rn2_zero_q;
  reg [W-1:0] rn2_branch_q;
  reg [BR_CNT_W-1:0] rn2_branches_q;
  reg [SRCS*W-1:0] rn2_src_prod_q;
  reg [SRCS*W-1:0] rn2_src_fwd_q;
  reg [W*W-1:0] rn2_dst_prod_q;
  reg [W*W-1:0] rn2_dst_fwd_q;
  reg [W-1:0] rn2_root_ext_q;
  reg [W-1:0] rn2_root_zero_q;
  reg [W-1:0] rn2_root_alloc_q;
  reg [W*W-1:0] rn2_root_sel_q;
  reg [W*W-1:0] rn2_anc_q;
  reg [W*W-1:0] rn2_imm_move_q;
  reg [READS*TAG_W-1:0] rn2_map_tag_q;
  reg [W*TAG_W-1:0] rn2_root_tag_q;
  reg [W*TAG_W-1:0] rn2_int_cand_q;
  reg [W*TAG_W-1:0] rn2_fp_cand_q;
  reg [CKPT_PER_GROUP*W-1:0] rn2_branch_mask_q;
  reg [CKPT_PER_GROUP*CKPT_W-1:0] rn2_ckpt_id_q;
  reg [W*CKPT_W-1:0] rn2_slot_ckpt_q;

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

  always @(posedge clk) begin
    if (take) begin
      rn2_slot_valid_q  <= rn1_slot_valid;
      rn2_dst_valid_q   <= rn1_dst_valid;
      rn2_dst_fp_q      <= rn1_dst_fp;
      rn2_dst_lreg_q    <= rn1_dst_lreg;
      rn2_src_valid_q   <= rn1_src_valid;
      rn2_src_fp_q      <= rn1_src_fp;
      rn2_move_q        <= rn1_move;
      rn2_zero_q        <= rn1_zero;
      rn2_branch_q      <= rn1_branch;
      rn2_branches_q    <= rn1_branches;
      rn2_src_prod_q    <= rn1_src_prod;
      rn2_src_fwd_q     <= rn1_src_fwd;
      rn2_dst_prod_q    <= rn1_dst_prod;
      rn2_dst_fwd_q     <= rn1_dst_fwd;
      rn2_root_ext_q    <= rn1_root_ext;
      rn2_root_zero_q   <= rn1_root_zero;
      rn2_root_alloc_q  <= rn1_root_alloc;
      rn2_root_sel_q    <= rn1_root_sel;
      rn2_anc_q         <= rn1_anc;
      rn2_imm_move_q    <= rn1_imm_move;
      rn2_map_tag_q     <= rn1_map_tag;
      rn2_root_tag_q    <= rn1_root_tag;
      rn2_int_cand_q    <= al_int_cand_tag;
      rn2_fp_cand_q     <= al_fp_cand_tag;
      rn2_branch_mask_q <= rn1_branch_mask;
      rn2_ckpt_id_q     <= ck_avail_id;
      rn2_slot_ckpt_q   <= rn1_slot_ckpt;
    end
  end

  // RN2 OUTSIDE VALUES
  // A register written by the group just ahead comes from the output
  // register, because the map table got that write only at this edge.
  wire [SRCS*TAG_W-1:0] rn2_src_ext_tag;
  wire [SRCS-1:0] rn2_src_ext_ready;
  wire [W*TAG_W-1:0] rn2_dst_ext_tag;
  wire [W-1:0] rn2_root_ready;

  alp_rename_ext u_ext (
      .ex_src_valid    (rn2_src_valid_q),
      .ex_src_fp       (rn2_src_fp_q),
      .ex_map_tag      (rn2_map_tag_q),
      .ex_src_fwd      (rn2_src_fwd_q),
      .ex_dst_fwd      (rn2_dst_fwd_q),
      .ex_root_sel     (rn2_root_sel_q),
      .ex_prior_dst_tag(rn_out_dst_tag),
      .ex_prior_new    (rn_out_dst_valid & ~rn_out_elim),
      .al_int_written  (al_int_written),
      .al_fp_written   (al_fp_written),
      .wb_int_acc_valid(wb_int_acc_valid),
      .wb_int_acc_tag  (wb_int_acc_tag),
      .wb_fp_acc_valid (wb_fp_acc_valid),
      .wb_fp_acc_tag   (wb_fp_acc_tag),
      .ex_src_ext_tag  (rn2_src_ext_tag),
      .ex_src_ext_ready(rn2_src_ext_ready),
      .ex_dst_ext_tag  (rn2_dst_ext_tag),
      .ex_root_ready   (rn2_root_ready)
  );

  // COUNT READ
  reg [W*COUNT_W-1:0] rn2_count;

  always @* begin
    for (i = 0; i < W; i = i + 1) begin
      rn2_count[i*COUNT_W+:COUNT_W] = rn2_dst_fp_q[i] ? al_fp_cnt[i*COUNT_W+:COUNT_W] :
                                                         al_int_cnt[i*COUNT_W+:COUNT_W];
    end
  end

  assign rn_int_cnt_tag = rn2_root_tag_q;
  assign rn_fp_cnt_tag  = rn2_root_tag_q;

  // RN2 SHARING AND ASSIGNMENT
  wire [  W-1:0] sh_elim;
  wire [  W-1:0] sh_on_root;
  wire [  W-1:0] sh_on_zero;
  wire [W*W-1:0] sh_fail_sel;
  wire [  W-1:0] sh_share;

  alp_share u_share (
      .sh_move      (rn2_move_q),
      .sh_fp        (rn2_dst_fp_q),
      .sh_root_ext  (rn2_root_ext_q),
      .sh_root_zero (rn2_root_zero_q),
      .sh_root_alloc(rn2_root_alloc_q),
      .sh_root_sel  (rn2_root_sel_q),
      .sh_anc       (rn2_anc_q),
      .sh_imm_move  (rn2_imm_move_q),
      .sh_root_tag  (rn2_root_tag_q),
      .sh_count     (rn2_count),
      .sh_elim      (sh_elim),
      .sh_on_root   (sh_on_root),
      .sh_on_zero   (sh_on_zero),
      .sh_fail_sel  (sh_fail_sel),
      .sh_share     (sh_share)
  );

  wire [SRCS*TAG_W-1:0] rn2_src_tag;
  wire [SRCS-1:0] rn2_src_ready;
  wire [W*TAG_W-1:0] rn2_prev_tag;
  wire [W-1:0] rn2_elim;

  alp_rename_assign u_assign (
      .as_valid          (rn2_live),
      .as_dst_valid      (rn2_dst_valid_q),
      .as_dst_fp         (rn2_dst_fp_q),
      .as_src_valid      (rn2_src_valid_q),
      .as_src_fp         (rn2_src_fp_q),
      .as_zero           (rn2_zero_q),
      .as_move           (rn2_move_q),
      .as_src_prod       (rn2_src_prod_q),
      .as_dst_prod       (rn2_dst_prod_q),
      .as_src_ext_tag    (rn2_src_ext_tag),
      .as_src_ext_ready  (rn2_src_ext_ready),
      .as_dst_ext_tag    (rn2_dst_ext_tag),
      .as_root_ext       (rn2_root_ext_q),
      .as_root_sel       (rn2_root_sel_q),
      .as_root_tag       (rn2_root_tag_q),
      .as_root_ready     (rn2_root_ready),
      .sh_elim           (sh_elim),
      .sh_on_root        (sh_on_root),
      .sh_on_zero        (sh_on_zero),
      .sh_fail_sel       (sh_fail_sel),
      .sh_share          (sh_share),
      .as_int_cand_tag   (rn2_int_cand_q),
      .as_fp_cand_tag    (rn2_fp_cand_q),
      .as_dst_tag        (rn2_dst_tag),
      .as_src_tag        (rn2_src_tag),
      .as_src_ready      (rn2_src_ready),
      .as_prev_tag       (rn2_prev_tag),
      .as_elim           (rn2_elim),
      .as_int_alloc_valid(rn_int_alloc_valid),
      .as_int_alloc_tag  (rn_int_alloc_tag),
      .as_fp_alloc_valid (rn_fp_alloc_valid),
      .as_fp_alloc_tag   (rn_fp_alloc_tag),
      .as_int_share_valid(rn_int_share_valid),
      .as_int_share_tag  (rn_int_share_tag),
      .as_fp_share_valid (rn_fp_share_valid),
      .as_fp_share_tag   (rn_fp_share_tag),
      .as_int_use_valid  (rn_int_use_valid),
      .as_int_use_tag    (rn_int_use_tag),
      .as_fp_use_valid   (rn_fp_use_valid),
      .as_fp_use_tag     (rn_fp_use_tag)
  );

  assign rn_alloc_tid = rn2_tid_q;

  // MAP WRITE AND CHECKPOINT MAPS
  reg [W*MAP_IDX_W-1:0] rn2_dst_index;

  always @* begin
    for (i = 0; i < W; i = i + 1) begin
      rn2_dst_index[i*MAP_IDX_W+:MAP_IDX_W] = {rn2_dst_fp_q[i], rn2_dst_lreg_q[i*LREG_W+:LREG_W]};
    end
  end

  alp_rename_ckmap u_group_map (
      .cm_live     (rn2_live_map),
      .cm_slot_mask({W{1'b1}}),
      .cm_dst_valid(rn2_dst_valid_q),
      .cm_dst_index(rn2_dst_index),
      .cm_dst_tag  (rn2_dst_tag),
      .cm_map      (rn2_map_after),
      .cm_written  (rn2_map_written)
  );

  generate
    for (gc = 0; gc < CKPT_PER_GROUP; gc = gc + 1) begin : g_ckpt_map
      wire [MAP_ENTRIES-1:0] unused_written;

      alp_rename_ckmap u_ckpt_map (
          .cm_live     (rn2_live_map),
          .cm_slot_mask(rn2_branch_mask_q[gc*W+:W]),
          .cm_dst_valid(rn2_dst_valid_q),
          .cm_dst_index(rn2_dst_index),
          .cm_dst_tag  (rn2_dst_tag),
          .cm_map      (rn_ck_write_map[gc*MAP_BITS+:MAP_BITS]),
          .cm_written  (unused_written)
      );

      assign rn_ck_write[gc] = rn2_live & (rn2_branches_q > gc);
    end
  endgenerate

  assign rn_ck_write_id  = rn2_ckpt_id_q;
  assign rn_ck_write_tid = rn2_tid_q;

  // OUTPUT REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rn_out_valid      <= 1'b0;
      rn_out_tid        <= {THREAD_W{1'b0}};
      rn_out_slot_valid <= {W{1'b0}};
      rn_out_src_tag    <= {SRCS{ZERO_TAG}};
      rn_out_src_ready  <= {SRCS{1'b1}};
      rn_out_dst_valid  <= {W{1'b0}};
      rn_out_dst_tag    <= {W{ZERO_TAG}};
      rn_out_prev_tag   <= {W{ZERO_TAG}};
      rn_out_elim       <= {W{1'b0}};
      rn_out_ckpt_valid <= {W{1'b0}};
      rn_out_ckpt_id    <= {W * CKPT_W{1'b0}};
    end else begin
      rn_out_valid <= rn2_live;
      if (rn2_live) begin
        rn_out_tid        <= rn2_tid_q;
        rn_out_slot_valid <= rn2_slot_valid_q;
        rn_out_src_tag    <= rn2_src_tag;
        rn_out_src_ready  <= rn2_src_ready;
        rn_out_dst_valid  <= rn2_dst_valid_q;
        rn_out_dst_tag    <= rn2_dst_tag;
        rn_out_prev_tag   <= rn2_prev_tag;
        rn_out_elim       <= rn2_elim;
        rn_out_ckpt_valid <= rn2_branch_q;
        rn_out_ckpt_id    <= rn2_slot_ckpt_q;
      end
    end
  end

  always @* begin
    rn_ev_uops = {RN_CNT_W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      if (rn_out_valid && rn_out_slot_valid[i]) rn_ev_uops = rn_ev_uops + 1'b1;
    end
  end

  // OUTPUT CREDIT
  // A killed RN2 group gives its credit back.
  localparam [RN_CREDIT_W:0] CREDIT_LIMIT = RN_CREDIT_MAX;
  wire [RN_CREDIT_W:0] credit_sum = {1'b0, credit_q} + {{RN_CREDIT_W{1'b0}}, rn_out_credit} +
                                    {{RN_CREDIT_W{1'b0}}, rn2_valid_q & rn2_kill} -
                                    {{RN_CREDIT_W{1'b0}}, take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q      <= {RN_CREDIT_W{1'b0}};
      rn_err_credit <= 1'b0;
      rn_err_proto  <= 1'b0;
    end else begin
      rn_err_credit <= (credit_sum > CREDIT_LIMIT);
      credit_q      <= (credit_sum > CREDIT_LIMIT) ? CREDIT_LIMIT[RN_CREDIT_W-1:0] :
                                                     credit_sum[RN_CREDIT_W-1:0];
      rn_err_proto <= in_accept & in_proto_err;
    end
  end

endmodule
