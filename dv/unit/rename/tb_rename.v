// Rename unit with the checkpoint unit, allocator ports left to the harness
module tb_rename (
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
    wb_int_acc_valid,
    wb_int_acc_tag,
    wb_fp_acc_valid,
    wb_fp_acc_tag,
    redir_valid,
    redir_kind,
    redir_ckpt,
    br_valid,
    br_ckpt,
    rl_valid,
    rl_commit,
    rl_tid,
    rl_fp,
    rl_lreg,
    rl_tag,
    ck_avail_valid,
    ck_avail_id,
    rn_ck_reserve,
    ck_walk_busy,
    ck_free_count,
    ck_err,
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
  localparam MAP_BITS = MAP_ENTRIES * TAG_W;

  input clk;
  input rst_n;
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
  input cs_move_en;
  input cs_zero_en;
  output rn_pick_valid;
  output [THREAD_W-1:0] rn_pick_tid;
  output rn_pick_take;
  output [RN_CNT_W-1:0] rn_pick_int_need;
  output [RN_CNT_W-1:0] rn_pick_fp_need;
  input [W-1:0] al_int_cand_valid;
  input [W*TAG_W-1:0] al_int_held_tag;
  input [W-1:0] al_fp_cand_valid;
  input [W*TAG_W-1:0] al_fp_held_tag;
  output [THREAD_W-1:0] rn_alloc_tid;
  output [W-1:0] rn_int_alloc_valid;
  output [W*TAG_W-1:0] rn_int_alloc_tag;
  output [W-1:0] rn_fp_alloc_valid;
  output [W*TAG_W-1:0] rn_fp_alloc_tag;
  output [W-1:0] rn_int_share_valid;
  output [W*TAG_W-1:0] rn_int_share_tag;
  output [W-1:0] rn_fp_share_valid;
  output [W*TAG_W-1:0] rn_fp_share_tag;
  input [TAG_SPACE*COUNT_W-1:0] al_int_count;
  input [TAG_SPACE*COUNT_W-1:0] al_fp_count;
  input [TAG_SPACE-1:0] al_int_written;
  input [TAG_SPACE-1:0] al_fp_written;
  input [INT_WB_PORTS-1:0] wb_int_acc_valid;
  input [INT_WB_PORTS*TAG_W-1:0] wb_int_acc_tag;
  input [FP_WB_PORTS-1:0] wb_fp_acc_valid;
  input [FP_WB_PORTS*TAG_W-1:0] wb_fp_acc_tag;
  input [NUM_THREADS-1:0] redir_valid;
  input [NUM_THREADS*2-1:0] redir_kind;
  input [NUM_THREADS*CKPT_W-1:0] redir_ckpt;
  input [BR_RESOLVE-1:0] br_valid;
  input [BR_RESOLVE*CKPT_W-1:0] br_ckpt;
  input [RL_SLOTS-1:0] rl_valid;
  input [RL_SLOTS-1:0] rl_commit;
  input [RL_SLOTS*THREAD_W-1:0] rl_tid;
  input [RL_SLOTS-1:0] rl_fp;
  input [RL_SLOTS*LREG_W-1:0] rl_lreg;
  input [RL_SLOTS*TAG_W-1:0] rl_tag;
  output [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_valid;
  output [CKPT_PER_GROUP*CKPT_W-1:0] ck_avail_id;
  wire [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_more;
  output [CKPT_PER_GROUP-1:0] rn_ck_reserve;
  output [NUM_THREADS-1:0] ck_walk_busy;
  output [CKPT_W:0] ck_free_count;
  output ck_err;
  output [SRCS-1:0] rn_int_use_valid;
  output [SRCS*TAG_W-1:0] rn_int_use_tag;
  output [SRCS-1:0] rn_fp_use_valid;
  output [SRCS*TAG_W-1:0] rn_fp_use_tag;
  output [RN_CNT_W-1:0] rn_ev_uops;
  output rn_ev_stall;
  output rn_err_credit;
  output rn_err_proto;

  wire [CKPT_PER_GROUP-1:0] rn_ck_write;
  wire [CKPT_PER_GROUP*CKPT_W-1:0] rn_ck_write_id;
  wire [THREAD_W-1:0] rn_ck_write_tid;
  wire [CKPT_PER_GROUP*MAP_BITS-1:0] rn_ck_write_map;
  wire [NUM_THREADS-1:0] ck_restore_valid;
  wire [NUM_THREADS*MAP_BITS-1:0] ck_restore_map;
  wire [NUM_THREADS-1:0] ck_walk_valid;
  wire [NUM_THREADS*WALK_STEP_W-1:0] ck_walk_step;
  wire [NUM_THREADS*WALK_RATE*TAG_W-1:0] ck_walk_tag;

  wire [NUM_THREADS*NUM_CKPTS-1:0] ck_thread_live;

  alp_rename u_rename (
      .clk               (clk),
      .rst_n             (rst_n),
      .rn_in_valid       (rn_in_valid),
      .rn_in_tid         (rn_in_tid),
      .rn_in_slot_valid  (rn_in_slot_valid),
      .rn_in_dst_valid   (rn_in_dst_valid),
      .rn_in_dst_fp      (rn_in_dst_fp),
      .rn_in_dst_lreg    (rn_in_dst_lreg),
      .rn_in_src_valid   (rn_in_src_valid),
      .rn_in_src_fp      (rn_in_src_fp),
      .rn_in_src_lreg    (rn_in_src_lreg),
      .rn_in_move        (rn_in_move),
      .rn_in_zero        (rn_in_zero),
      .rn_in_branch      (rn_in_branch),
      .rn_in_ready       (rn_in_ready),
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
      .rn_out_credit     (rn_out_credit),
      .cs_move_en        (cs_move_en),
      .cs_zero_en        (cs_zero_en),
      .rn_pick_valid     (rn_pick_valid),
      .rn_pick_tid       (rn_pick_tid),
      .rn_pick_take      (rn_pick_take),
      .rn_pick_int_need  (rn_pick_int_need),
      .rn_pick_fp_need   (rn_pick_fp_need),
      .al_int_cand_valid (al_int_cand_valid),
      .al_int_held_tag   (al_int_held_tag),
      .al_fp_cand_valid  (al_fp_cand_valid),
      .al_fp_held_tag    (al_fp_held_tag),
      .rn_alloc_tid      (rn_alloc_tid),
      .rn_int_alloc_valid(rn_int_alloc_valid),
      .rn_int_alloc_tag  (rn_int_alloc_tag),
      .rn_fp_alloc_valid (rn_fp_alloc_valid),
      .rn_fp_alloc_tag   (rn_fp_alloc_tag),
      .rn_int_share_valid(rn_int_share_valid),
      .rn_int_share_tag  (rn_int_share_tag),
      .rn_fp_share_valid (rn_fp_share_valid),
      .rn_fp_share_tag   (rn_fp_share_tag),
      .al_int_count      (al_int_count),
      .al_fp_count       (al_fp_count),
      .al_int_written    (al_int_written),
      .al_fp_written     (al_fp_written),
      .wb_int_valid      (wb_int_acc_valid),
      .wb_int_ready      (1'b1),
      .wb_int_acc_tag    (wb_int_acc_tag),
      .wb_fp_valid       (wb_fp_acc_valid),
      .wb_fp_ready       (1'b1),
      .wb_fp_acc_tag     (wb_fp_acc_tag),
      .ck_avail_valid    (ck_avail_valid),
      .ck_avail_more     (ck_avail_more),
      .ck_avail_id       (ck_avail_id),
      .rn_ck_reserve     (rn_ck_reserve),
      .rn_ck_write       (rn_ck_write),
      .rn_ck_write_id    (rn_ck_write_id),
      .rn_ck_write_tid   (rn_ck_write_tid),
      .rn_ck_write_map   (rn_ck_write_map),
      .ck_restore_valid  (ck_restore_valid),
      .ck_restore_map    (ck_restore_map),
      .ck_walk_busy      (ck_walk_busy),
      .ck_walk_valid     (ck_walk_valid),
      .ck_walk_step      (ck_walk_step),
      .ck_walk_tag       (ck_walk_tag),
      .redir_valid       (redir_valid),
      .redir_kind        (redir_kind),
      .redir_ckpt        (redir_ckpt),
      .ck_thread_live    (ck_thread_live),
      .rn_int_use_valid  (rn_int_use_valid),
      .rn_int_use_tag    (rn_int_use_tag),
      .rn_fp_use_valid   (rn_fp_use_valid),
      .rn_fp_use_tag     (rn_fp_use_tag),
      .rn_ev_uops        (rn_ev_uops),
      .rn_ev_stall       (rn_ev_stall),
      .rn_err_credit     (rn_err_credit),
      .rn_err_proto      (rn_err_proto)
  );

  alp_ckpt u_ckpt (
      .clk             (clk),
      .rst_n           (rst_n),
      .rn_ck_tid       (rn_pick_tid),
      .ck_avail_valid  (ck_avail_valid),
      .ck_avail_more   (ck_avail_more),
      .ck_avail_id     (ck_avail_id),
      .rn_ck_reserve   (rn_ck_reserve),
      .rn_ck_write     (rn_ck_write),
      .rn_ck_write_id  (rn_ck_write_id),
      .rn_ck_write_tid (rn_ck_write_tid),
      .rn_ck_write_map (rn_ck_write_map),
      .redir_valid     (redir_valid),
      .redir_kind      (redir_kind),
      .redir_ckpt      (redir_ckpt),
      .br_valid        (br_valid),
      .br_ckpt         (br_ckpt),
      .rl_valid        (rl_valid),
      .rl_commit       (rl_commit),
      .rl_tid          (rl_tid),
      .rl_fp           (rl_fp),
      .rl_lreg         (rl_lreg),
      .rl_tag          (rl_tag),
      .ck_restore_valid(ck_restore_valid),
      .ck_restore_map  (ck_restore_map),
      .ck_walk_busy    (ck_walk_busy),
      .ck_walk_valid   (ck_walk_valid),
      .ck_walk_step    (ck_walk_step),
      .ck_walk_tag     (ck_walk_tag),
      .ck_free_count   (ck_free_count),
      .ck_thread_live  (ck_thread_live),
      .ck_err          (ck_err)
  );

endmodule
