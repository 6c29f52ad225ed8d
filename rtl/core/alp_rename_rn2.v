// Rename RN2 registers, sharing, tag assignment and map writes
module alp_rename_rn2 (
    clk,
    rst_n,
    take,
    rn2_live,
    rn2_tid,
    rn1_slot_valid,
    rn1_dst_valid,
    rn1_dst_fp,
    rn1_dst_lreg,
    rn1_src_valid,
    rn1_src_fp,
    rn1_move,
    rn1_zero,
    rn1_branch,
    rn1_branches,
    rn1_src_prod,
    rn1_src_fwd,
    rn1_dst_prod,
    rn1_dst_fwd,
    rn1_root_ext,
    rn1_root_zero,
    rn1_root_alloc,
    rn1_root_sel,
    rn1_anc,
    rn1_imm_move,
    rn1_map_tag,
    rn1_root_tag,
    rn1_head_stored,
    rn1_head_kept,
    rn1_head_fwd,
    rn1_head_same,
    rn1_prior_count,
    rn1_branch_mask,
    rn1_slot_ckpt,
    al_int_held_tag,
    al_fp_held_tag,
    ck_avail_id,
    al_int_written,
    al_fp_written,
    wb_int_acc_valid,
    wb_int_acc_tag,
    wb_fp_acc_valid,
    wb_fp_acc_tag,
    rn2_dst_valid,
    rn2_dst_fp,
    rn2_dst_lreg,
    rn2_move,
    rn2_root_ext,
    rn2_read_tag,
    rn2_branches,
    rn2_ckpt_id,
    rn2_dst_tag,
    rn2_live_map,
    rn2_map_after,
    rn2_map_written,
    rn2_ck_write_map,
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
    rn_int_alloc_valid,
    rn_fp_alloc_valid,
    rn_int_share_valid,
    rn_fp_share_valid,
    rn_int_use_valid,
    rn_fp_use_valid,
    kept_tag,
    kept_int,
    kept_fp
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

  input clk;
  input rst_n;
  input take;  // group moves from RN1 into RN2
  input rn2_live;  // group in RN2, not killed
  input [THREAD_W-1:0] rn2_tid;

  // FROM RN1
  input [W-1:0] rn1_slot_valid;
  input [W-1:0] rn1_dst_valid;
  input [W-1:0] rn1_dst_fp;
  input [W*LREG_W-1:0] rn1_dst_lreg;
  input [SRCS-1:0] rn1_src_valid;
  input [SRCS-1:0] rn1_src_fp;
  input [W-1:0] rn1_move;
  input [W-1:0] rn1_zero;
  input [W-1:0] rn1_branch;
  input [BR_CNT_W-1:0] rn1_branches;
  input [SRCS*W-1:0] rn1_src_prod;
  input [SRCS*W-1:0] rn1_src_fwd;
  input [W*W-1:0] rn1_dst_prod;
  input [W*W-1:0] rn1_dst_fwd;
  input [W-1:0] rn1_root_ext;
  input [W-1:0] rn1_root_zero;
  input [W-1:0] rn1_root_alloc;
  input [W*W-1:0] rn1_root_sel;
  input [W*W-1:0] rn1_anc;
  input [W*W-1:0] rn1_imm_move;
  input [READS*TAG_W-1:0] rn1_map_tag;
  input [W*TAG_W-1:0] rn1_root_tag;
  input [W*COUNT_W-1:0] rn1_head_stored;
  input [W*KEPT_W-1:0] rn1_head_kept;
  input [W*W-1:0] rn1_head_fwd;
  input [W*W-1:0] rn1_head_same;
  input [W*COUNT_W-1:0] rn1_prior_count;
  input [CKPT_PER_GROUP*W-1:0] rn1_branch_mask;
  input [W*CKPT_W-1:0] rn1_slot_ckpt;
  input [W*TAG_W-1:0] al_int_held_tag;
  input [W*TAG_W-1:0] al_fp_held_tag;
  input [CKPT_PER_GROUP*CKPT_W-1:0] ck_avail_id;

  // RESULT STATE
  input [TAG_SPACE-1:0] al_int_written;
  input [TAG_SPACE-1:0] al_fp_written;
  input [INT_WB_PORTS-1:0] wb_int_acc_valid;
  input [INT_WB_PORTS*TAG_W-1:0] wb_int_acc_tag;
  input [FP_WB_PORTS-1:0] wb_fp_acc_valid;
  input [FP_WB_PORTS*TAG_W-1:0] wb_fp_acc_tag;

  // GROUP IN RN2
  output reg [W-1:0] rn2_dst_valid;
  output reg [W-1:0] rn2_dst_fp;
  output reg [W*LREG_W-1:0] rn2_dst_lreg;
  output reg [W-1:0] rn2_move;
  output reg [W-1:0] rn2_root_ext;
  output reg [W*TAG_W-1:0] rn2_read_tag;  // outside roots for RN1
  output reg [BR_CNT_W-1:0] rn2_branches;
  output reg [CKPT_PER_GROUP*CKPT_W-1:0] rn2_ckpt_id;
  output [W*TAG_W-1:0] rn2_dst_tag;  // final tags

  // MAPS
  input [MAP_BITS-1:0] rn2_live_map;
  output [MAP_BITS-1:0] rn2_map_after;
  output [MAP_ENTRIES-1:0] rn2_map_written;
  output [CKPT_PER_GROUP*MAP_BITS-1:0] rn2_ck_write_map;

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

  // EVENTS, TAGGED BY THE OUTPUT REGISTER
  output reg [W-1:0] rn_int_alloc_valid;
  output reg [W-1:0] rn_fp_alloc_valid;
  output reg [W-1:0] rn_int_share_valid;
  output reg [W-1:0] rn_fp_share_valid;
  output reg [SRCS-1:0] rn_int_use_valid;
  output reg [SRCS-1:0] rn_fp_use_valid;

  // INCREMENTS NOT IN THE STORED COUNTS
  output [2*W*TAG_W-1:0] kept_tag;
  output [2*W-1:0] kept_int;
  output [2*W-1:0] kept_fp;

  integer i;
  integer m;

  // RN2 REGISTERS
  reg [W-1:0] rn2_slot_valid;
  reg [W-1:0] rn2_branch;
  reg [W*CKPT_W-1:0] rn2_slot_ckpt;
  reg [SRCS-1:0] rn2_src_valid_q;
  reg [SRCS-1:0] rn2_src_fp_q;
  reg [W-1:0] rn2_zero_q;
  reg [SRCS*W-1:0] rn2_src_prod_q;
  reg [SRCS*W-1:0] rn2_src_fwd_q;
  reg [W*W-1:0] rn2_dst_prod_q;
  reg [W*W-1:0] rn2_dst_fwd_q;
  reg [W-1:0] rn2_root_zero_q;
  reg [W-1:0] rn2_root_alloc_q;
  reg [W*W-1:0] rn2_root_sel_q;
  reg [W*W-1:0] rn2_anc_q;
  reg [W*W-1:0] rn2_imm_move_q;
  reg [READS*TAG_W-1:0] rn2_map_tag_q;
  reg [CKPT_PER_GROUP*W-1:0] rn2_branch_mask_q;
  reg [W*TAG_W-1:0] rn2_root_tag;

  always @(posedge clk) begin
    if (take) begin
      rn2_slot_valid    <= rn1_slot_valid;
      rn2_dst_valid     <= rn1_dst_valid;
      rn2_dst_fp        <= rn1_dst_fp;
      rn2_dst_lreg      <= rn1_dst_lreg;
      rn2_src_valid_q   <= rn1_src_valid;
      rn2_src_fp_q      <= rn1_src_fp;
      rn2_move          <= rn1_move;
      rn2_zero_q        <= rn1_zero;
      rn2_branch        <= rn1_branch;
      rn2_branches      <= rn1_branches;
      rn2_src_prod_q    <= rn1_src_prod;
      rn2_src_fwd_q     <= rn1_src_fwd;
      rn2_dst_prod_q    <= rn1_dst_prod;
      rn2_dst_fwd_q     <= rn1_dst_fwd;
      rn2_root_ext      <= rn1_root_ext;
      rn2_root_zero_q   <= rn1_root_zero;
      rn2_root_alloc_q  <= rn1_root_alloc;
      rn2_root_sel_q    <= rn1_root_sel;
      rn2_anc_q         <= rn1_anc;
      rn2_imm_move_q    <= rn1_imm_move;
      rn2_map_tag_q     <= rn1_map_tag;
      rn2_root_tag      <= rn1_root_tag;
      rn2_branch_mask_q <= rn1_branch_mask;
      rn2_ckpt_id       <= ck_avail_id;
      rn2_slot_ckpt     <= rn1_slot_ckpt;
    end
  end

  // ROOT TAGS FOR RN1
  // RN1 takes its own copy of the outside root tags, with the zero tag on
  // every other slot, so the root tag flops that start the share compare do
  // not also drive the count select trees and the same-root compares of RN1.
  always @(posedge clk) begin
    if (take) begin
      for (i = 0; i < W; i = i + 1) begin
        rn2_read_tag[i*TAG_W+:TAG_W] <= rn1_root_ext[i] ? rn1_root_tag[i*TAG_W+:TAG_W] : ZERO_TAG;
      end
    end
  end

  // BASE COUNT
  // A head that the group in RN2 writes, or that is the outside root of one
  // of its moves, adds that group's increments on it. They go onto the RN1
  // sum of the same root, so releases are credited along a chain. A head
  // forwarded from a new register of that group starts from zero. The
  // selects from the group in RN2 are made on the way into RN2, so the base
  // add starts from flops and runs beside the same-root compare. A group in
  // RN2 that is killed kills the group behind it too, so a base taken from
  // it is never used.
  localparam BASE_W = KEPT_W + 1;  // stored count, kept and group increments
  localparam [BASE_W-1:0] BASE_LIMIT = {{(BASE_W - COUNT_W) {1'b0}}, COUNT_MAX};

  wire [W*COUNT_W-1:0] rn2_after;
  wire [W*COUNT_W-1:0] rn2_root_inc;
  wire [W-1:0] sh_on_root;
  reg [W*COUNT_W-1:0] rn2_head_stored_q;
  reg [W*KEPT_W-1:0] rn2_head_kept_q;
  reg [W-1:0] head_fwd_q;  // head written by the group ahead
  reg [W*COUNT_W-1:0] fwd_start_q;  // RN1 sum of the forwarded head's root
  reg [W*COUNT_W-1:0] ahead_inc_q;  // increments of the group ahead on the head
  reg [W*COUNT_W-1:0] fwd_start_next;
  reg [W*COUNT_W-1:0] ahead_inc_next;
  reg [W*COUNT_W-1:0] rn2_base;  // checked count of each outside root
  reg [COUNT_W-1:0] start_count;
  reg [KEPT_W-1:0] start_kept;
  reg [BASE_W-1:0] base_sum;
  reg [W*COUNT_W-1:0] head_base;

  // The forward select is one-hot, because a source forwards from the
  // newest RN2 writer only.
  reg [COUNT_W-1:0] same_inc;
  reg [COUNT_W-1:0] fwd_inc;

  always @* begin
    fwd_start_next = {W * COUNT_W{1'b0}};
    ahead_inc_next = {W * COUNT_W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      same_inc = {COUNT_W{1'b0}};
      fwd_inc  = {COUNT_W{1'b0}};
      for (m = 0; m < W; m = m + 1) begin
        if (rn1_head_same[i*W+m]) same_inc = rn2_root_inc[m*COUNT_W+:COUNT_W];
      end
      for (m = 0; m < W; m = m + 1) begin
        fwd_inc = fwd_inc | ({COUNT_W{rn1_head_fwd[i*W+m]}} & rn2_after[m*COUNT_W+:COUNT_W]);
        fwd_start_next[i*COUNT_W+:COUNT_W] = fwd_start_next[i*COUNT_W+:COUNT_W] |
            ({COUNT_W{rn1_head_fwd[i*W+m] & sh_on_root[m] & rn2_root_ext[m]}} &
             rn1_prior_count[m*COUNT_W+:COUNT_W]);
      end
      ahead_inc_next[i*COUNT_W+:COUNT_W] = (|rn1_head_fwd[i*W+:W]) ? fwd_inc : same_inc;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      rn2_head_stored_q <= rn1_head_stored;
      rn2_head_kept_q   <= rn1_head_kept;
      fwd_start_q       <= fwd_start_next;
      ahead_inc_q       <= ahead_inc_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_fwd_q <= {W{1'b0}};
    end else if (take) begin
      for (i = 0; i < W; i = i + 1) head_fwd_q[i] <= |rn1_head_fwd[i*W+:W];
    end
  end

  always @* begin
    for (i = 0; i < W; i = i + 1) begin
      start_count = head_fwd_q[i] ? fwd_start_q[i*COUNT_W+:COUNT_W] :
                                    rn2_head_stored_q[i*COUNT_W+:COUNT_W];
      start_kept = head_fwd_q[i] ? {KEPT_W{1'b0}} : rn2_head_kept_q[i*KEPT_W+:KEPT_W];
      base_sum = {{(BASE_W - COUNT_W) {1'b0}}, start_count} + {1'b0, start_kept} +
                 {{(BASE_W - COUNT_W) {1'b0}}, ahead_inc_q[i*COUNT_W+:COUNT_W]};
      head_base[i*COUNT_W+:COUNT_W] = (base_sum > BASE_LIMIT) ? COUNT_MAX : base_sum[COUNT_W-1:0];
    end
  end

  always @* begin
    rn2_base = {W * COUNT_W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      for (m = 0; m < W; m = m + 1) begin
        if (rn2_root_ext[i] && rn2_root_sel_q[i*W+m]) begin
          rn2_base[i*COUNT_W+:COUNT_W] = head_base[m*COUNT_W+:COUNT_W];
        end
      end
    end
  end

  // OUTSIDE VALUES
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

  // SHARING
  wire [  W-1:0] sh_elim;
  wire [  W-1:0] sh_on_zero;
  wire [W*W-1:0] sh_fail_sel;
  wire [  W-1:0] sh_share;

  alp_share u_share (
      .sh_move      (rn2_move),
      .sh_fp        (rn2_dst_fp),
      .sh_root_ext  (rn2_root_ext),
      .sh_root_zero (rn2_root_zero_q),
      .sh_root_alloc(rn2_root_alloc_q),
      .sh_root_sel  (rn2_root_sel_q),
      .sh_anc       (rn2_anc_q),
      .sh_imm_move  (rn2_imm_move_q),
      .sh_root_tag  (rn2_root_tag),
      .sh_count     (rn2_base),
      .sh_elim      (sh_elim),
      .sh_on_root   (sh_on_root),
      .sh_on_zero   (sh_on_zero),
      .sh_fail_sel  (sh_fail_sel),
      .sh_share     (sh_share),
      .sh_root_inc  (rn2_root_inc),
      .sh_after     (rn2_after)
  );

  // TAG ASSIGNMENT
  // The event tags equal the destination and source tags, so only the
  // valid bits are registered.
  wire [SRCS*TAG_W-1:0] rn2_src_tag;
  wire [SRCS-1:0] rn2_src_ready;
  wire [W*TAG_W-1:0] rn2_prev_tag;
  wire [W-1:0] rn2_elim;
  wire [W-1:0] rn2_int_alloc_valid;
  wire [W-1:0] rn2_fp_alloc_valid;
  wire [W-1:0] rn2_int_share_valid;
  wire [W-1:0] rn2_fp_share_valid;
  wire [SRCS-1:0] rn2_int_use_valid;
  wire [SRCS-1:0] rn2_fp_use_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [W*TAG_W-1:0] int_alloc_tag;
  wire [W*TAG_W-1:0] fp_alloc_tag;
  wire [W*TAG_W-1:0] int_share_tag;
  wire [W*TAG_W-1:0] fp_share_tag;
  wire [SRCS*TAG_W-1:0] int_use_tag;
  wire [SRCS*TAG_W-1:0] fp_use_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  alp_rename_assign u_assign (
      .as_valid          (rn2_live),
      .as_dst_valid      (rn2_dst_valid),
      .as_dst_fp         (rn2_dst_fp),
      .as_src_valid      (rn2_src_valid_q),
      .as_src_fp         (rn2_src_fp_q),
      .as_zero           (rn2_zero_q),
      .as_move           (rn2_move),
      .as_src_prod       (rn2_src_prod_q),
      .as_dst_prod       (rn2_dst_prod_q),
      .as_src_ext_tag    (rn2_src_ext_tag),
      .as_src_ext_ready  (rn2_src_ext_ready),
      .as_dst_ext_tag    (rn2_dst_ext_tag),
      .as_root_ext       (rn2_root_ext),
      .as_root_sel       (rn2_root_sel_q),
      .as_root_tag       (rn2_root_tag),
      .as_root_ready     (rn2_root_ready),
      .sh_elim           (sh_elim),
      .sh_on_root        (sh_on_root),
      .sh_on_zero        (sh_on_zero),
      .sh_fail_sel       (sh_fail_sel),
      .sh_share          (sh_share),
      .as_int_cand_tag   (al_int_held_tag),
      .as_fp_cand_tag    (al_fp_held_tag),
      .as_dst_tag        (rn2_dst_tag),
      .as_src_tag        (rn2_src_tag),
      .as_src_ready      (rn2_src_ready),
      .as_prev_tag       (rn2_prev_tag),
      .as_elim           (rn2_elim),
      .as_int_alloc_valid(rn2_int_alloc_valid),
      .as_int_alloc_tag  (int_alloc_tag),
      .as_fp_alloc_valid (rn2_fp_alloc_valid),
      .as_fp_alloc_tag   (fp_alloc_tag),
      .as_int_share_valid(rn2_int_share_valid),
      .as_int_share_tag  (int_share_tag),
      .as_fp_share_valid (rn2_fp_share_valid),
      .as_fp_share_tag   (fp_share_tag),
      .as_int_use_valid  (rn2_int_use_valid),
      .as_int_use_tag    (int_use_tag),
      .as_fp_use_valid   (rn2_fp_use_valid),
      .as_fp_use_tag     (fp_use_tag)
  );

  // MAP WRITE AND CHECKPOINT MAPS
  reg [W*MAP_IDX_W-1:0] rn2_dst_index;

  always @* begin
    for (i = 0; i < W; i = i + 1) begin
      rn2_dst_index[i*MAP_IDX_W+:MAP_IDX_W] = {rn2_dst_fp[i], rn2_dst_lreg[i*LREG_W+:LREG_W]};
    end
  end

  alp_rename_ckmap u_group_map (
      .cm_live     (rn2_live_map),
      .cm_slot_mask({W{1'b1}}),
      .cm_dst_valid(rn2_dst_valid),
      .cm_dst_index(rn2_dst_index),
      .cm_dst_tag  (rn2_dst_tag),
      .cm_map      (rn2_map_after),
      .cm_written  (rn2_map_written)
  );

  genvar gc;
  generate
    for (gc = 0; gc < CKPT_PER_GROUP; gc = gc + 1) begin : g_ckpt_map
      wire [MAP_ENTRIES-1:0] unused_written;

      alp_rename_ckmap u_ckpt_map (
          .cm_live     (rn2_live_map),
          .cm_slot_mask(rn2_branch_mask_q[gc*W+:W]),
          .cm_dst_valid(rn2_dst_valid),
          .cm_dst_index(rn2_dst_index),
          .cm_dst_tag  (rn2_dst_tag),
          .cm_map      (rn2_ck_write_map[gc*MAP_BITS+:MAP_BITS]),
          .cm_written  (unused_written)
      );
    end
  endgenerate

  // OUTPUT REGISTER
  // Allocation, share and use events leave with the group. Their tags are
  // the group's destination and source tags.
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
        rn_out_tid        <= rn2_tid;
        rn_out_slot_valid <= rn2_slot_valid;
        rn_out_src_tag    <= rn2_src_tag;
        rn_out_src_ready  <= rn2_src_ready;
        rn_out_dst_valid  <= rn2_dst_valid;
        rn_out_dst_tag    <= rn2_dst_tag;
        rn_out_prev_tag   <= rn2_prev_tag;
        rn_out_elim       <= rn2_elim;
        rn_out_ckpt_valid <= rn2_branch;
        rn_out_ckpt_id    <= rn2_slot_ckpt;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rn_int_alloc_valid <= {W{1'b0}};
      rn_fp_alloc_valid  <= {W{1'b0}};
      rn_int_share_valid <= {W{1'b0}};
      rn_fp_share_valid  <= {W{1'b0}};
      rn_int_use_valid   <= {SRCS{1'b0}};
      rn_fp_use_valid    <= {SRCS{1'b0}};
    end else begin
      rn_int_alloc_valid <= rn2_int_alloc_valid;
      rn_fp_alloc_valid  <= rn2_fp_alloc_valid;
      rn_int_share_valid <= rn2_int_share_valid;
      rn_fp_share_valid  <= rn2_fp_share_valid;
      rn_int_use_valid   <= rn2_int_use_valid;
      rn_fp_use_valid    <= rn2_fp_use_valid;
    end
  end

  // KEPT INCREMENTS
  // A group's events reach the stored counts two cycles after the group is
  // on the output register, so RN1 adds those of the output register and of
  // the group before it.
  reg [W*TAG_W-1:0] before_tag_q;
  reg [W-1:0] before_int_q;
  reg [W-1:0] before_fp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      before_int_q <= {W{1'b0}};
      before_fp_q  <= {W{1'b0}};
    end else begin
      before_int_q <= rn_int_alloc_valid | rn_int_share_valid;
      before_fp_q  <= rn_fp_alloc_valid | rn_fp_share_valid;
    end
  end

  always @(posedge clk) begin
    before_tag_q <= rn_out_dst_tag;
  end

  assign kept_tag = {before_tag_q, rn_out_dst_tag};
  assign kept_int = {before_int_q, rn_int_alloc_valid | rn_int_share_valid};
  assign kept_fp  = {before_fp_q, rn_fp_alloc_valid | rn_fp_share_valid};

endmodule
