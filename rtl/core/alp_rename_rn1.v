// Rename RN1 map compare, move roots and the base count of each root
module alp_rename_rn1 (
    rn1_dst_valid,
    rn1_dst_fp,
    rn1_dst_lreg,
    rn1_src_valid,
    rn1_src_fp,
    rn1_src_lreg,
    rn1_move,
    rn1_zero,
    rn1_branch,
    ck_avail_id,
    rn1_read_index,
    rn1_map_tag,
    rn2_prior_valid,
    rn2_dst_valid,
    rn2_dst_fp,
    rn2_dst_lreg,
    rn2_dst_tag,
    rn2_move,
    rn2_root_ext,
    rn2_read_tag,
    al_int_count,
    al_fp_count,
    kept_tag,
    kept_int,
    kept_fp,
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
    rn1_root_tag,
    rn1_head_stored,
    rn1_head_kept,
    rn1_head_fwd,
    rn1_head_same,
    rn1_prior_count,
    rn1_branch_mask,
    rn1_slot_ckpt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = RN_WIDTH;
  localparam SRCS = RN_WIDTH * NUM_SRCS;
  localparam READS = RN_WIDTH * (NUM_SRCS + 1);
  localparam BR_CNT_W = 2;  // holds 0..CKPT_PER_GROUP
  localparam KEPT = 2 * RN_WIDTH;  // output register group and the one before it
  localparam SUM_W = COUNT_W + 3;  // stored count plus every kept increment
  localparam KEPT_W = 5;  // holds KEPT
  localparam [SUM_W-1:0] SUM_LIMIT = {3'd0, COUNT_MAX};

  // GROUP IN RN1
  input [W-1:0] rn1_dst_valid;
  input [W-1:0] rn1_dst_fp;
  input [W*LREG_W-1:0] rn1_dst_lreg;
  input [SRCS-1:0] rn1_src_valid;
  input [SRCS-1:0] rn1_src_fp;
  input [SRCS*LREG_W-1:0] rn1_src_lreg;
  input [W-1:0] rn1_move;
  input [W-1:0] rn1_zero;
  input [W-1:0] rn1_branch;
  input [CKPT_PER_GROUP*CKPT_W-1:0] ck_avail_id;

  // MAP READ
  output reg [READS*MAP_IDX_W-1:0] rn1_read_index;
  input [READS*TAG_W-1:0] rn1_map_tag;

  // SAME-THREAD GROUP IN RN2
  input rn2_prior_valid;
  input [W-1:0] rn2_dst_valid;
  input [W-1:0] rn2_dst_fp;
  input [W*LREG_W-1:0] rn2_dst_lreg;
  input [W*TAG_W-1:0] rn2_dst_tag;  // final tags, late in the cycle
  input [W-1:0] rn2_move;
  input [W-1:0] rn2_root_ext;
  input [W*TAG_W-1:0] rn2_read_tag;  // outside roots, zero tag elsewhere

  // STORED COUNTS AND RENAME'S OWN INCREMENTS
  input [TAG_SPACE*COUNT_W-1:0] al_int_count;
  input [TAG_SPACE*COUNT_W-1:0] al_fp_count;
  input [KEPT*TAG_W-1:0] kept_tag;
  input [KEPT-1:0] kept_int;
  input [KEPT-1:0] kept_fp;

  // DEPENDENCIES AND MOVE CHAINS
  output [SRCS*W-1:0] rn1_src_prod;
  output [SRCS*W-1:0] rn1_src_fwd;
  output [W*W-1:0] rn1_dst_prod;
  output [W*W-1:0] rn1_dst_fwd;
  output [W-1:0] rn1_root_ext;
  output [W-1:0] rn1_root_zero;
  output [W-1:0] rn1_root_alloc;
  output [W*W-1:0] rn1_root_sel;
  output [W*W-1:0] rn1_anc;
  output [W*W-1:0] rn1_imm_move;
  output reg [W*TAG_W-1:0] rn1_root_tag;

  // COUNT OF THE SOURCE OF EACH SLOT THAT CAN HEAD A CHAIN
  output reg [W*COUNT_W-1:0] rn1_head_stored;  // stored count
  output reg [W*KEPT_W-1:0] rn1_head_kept;  // kept increments on it
  output [W*W-1:0] rn1_head_fwd;  // source written by this RN2 slot
  output reg [W*W-1:0] rn1_head_same;  // source is the root of this RN2 move
  output reg [W*COUNT_W-1:0] rn1_prior_count;  // count of each RN2 slot's root

  // BRANCH ORDER
  output reg [CKPT_PER_GROUP*W-1:0] rn1_branch_mask;  // slots up to each branch
  output reg [W*CKPT_W-1:0] rn1_slot_ckpt;

  integer i;
  integer k;
  integer m;

  // Balanced population count of the kept increments
  function automatic [4:0] count_ones;
    input [15:0] bits;
    reg [15:0] pair;
    reg [11:0] quad;
    reg [7:0] oct;
    integer n;
    begin
      for (n = 0; n < 8; n = n + 1) begin
        pair[2*n+:2] = {1'b0, bits[2*n]} + {1'b0, bits[2*n+1]};
      end
      for (n = 0; n < 4; n = n + 1) begin
        quad[3*n+:3] = {1'b0, pair[4*n+:2]} + {1'b0, pair[4*n+2+:2]};
      end
      for (n = 0; n < 2; n = n + 1) begin
        oct[4*n+:4] = {1'b0, quad[6*n+:3]} + {1'b0, quad[6*n+3+:3]};
      end
      count_ones = {1'b0, oct[3:0]} + {1'b0, oct[7:4]};
    end
  endfunction

  // MAP READ INDEX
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

  // DEPENDENCY COMPARE
  alp_rename_dep u_dep (
      .dep_dst_valid      (rn1_dst_valid),
      .dep_dst_fp         (rn1_dst_fp),
      .dep_dst_lreg       (rn1_dst_lreg),
      .dep_src_valid      (rn1_src_valid),
      .dep_src_fp         (rn1_src_fp),
      .dep_src_lreg       (rn1_src_lreg),
      .dep_move           (rn1_move),
      .dep_zero           (rn1_zero),
      .dep_prior_valid    (rn2_prior_valid),
      .dep_prior_dst_valid(rn2_dst_valid),
      .dep_prior_dst_fp   (rn2_dst_fp),
      .dep_prior_dst_lreg (rn2_dst_lreg),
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

  // ROOT TAG
  // The root tag of each move is settled here and registered. A root written
  // by the group in RN2 takes that group's final tag on its way into the
  // register.
  reg [TAG_W-1:0] head_tag;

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

  // COUNT OF EACH CHAIN HEAD
  // The count is selected by the map tag only, never by a forwarded tag, so
  // the select starts at the map read. The groups on the output register and
  // behind it are not in the stored counts yet and are counted by tag
  // compare. RN2 adds the two, because the select ends late. Each slot's own
  // source 0 is counted, and RN2 maps the heads to the moves of each chain.
  reg [TAG_W-1:0] map_tag;
  reg head_fp;
  reg [15:0] kept_hit;

  always @* begin
    rn1_head_stored = {W * COUNT_W{1'b0}};
    rn1_head_kept   = {W * KEPT_W{1'b0}};
    rn1_head_same   = {W * W{1'b0}};
    for (k = 0; k < W; k = k + 1) begin
      map_tag = rn1_map_tag[(k*NUM_SRCS)*TAG_W+:TAG_W];
      head_fp = rn1_src_fp[k*NUM_SRCS];
      rn1_head_stored[k*COUNT_W+:COUNT_W] = head_fp ? al_fp_count[map_tag*COUNT_W+:COUNT_W] :
                                                      al_int_count[map_tag*COUNT_W+:COUNT_W];
      kept_hit = 16'd0;
      for (m = 0; m < KEPT; m = m + 1) begin
        kept_hit[m] = (head_fp ? kept_fp[m] : kept_int[m]) & (kept_tag[m*TAG_W+:TAG_W] == map_tag);
      end
      rn1_head_kept[k*KEPT_W+:KEPT_W] = count_ones(kept_hit);

      // Same root as an RN2 move that reads it from outside its group. The
      // RN2 group's shares on that root are in no count yet.
      for (m = 0; m < W; m = m + 1) begin
        rn1_head_same[k*W+m] = rn2_prior_valid & rn2_move[m] & rn2_root_ext[m] &
                           (rn2_dst_fp[m] == head_fp) & (map_tag != ZERO_TAG) &
                           (rn2_read_tag[m*TAG_W+:TAG_W] == map_tag) &
                           ~(|rn1_src_fwd[(k*NUM_SRCS)*W+:W]);
      end
    end
  end

  // COUNT OF EACH RN2 ROOT
  // A head forwarded from an RN2 move that was eliminated onto an older root
  // holds that root's tag, which is known here only late. The RN2 root tags
  // are flops, so the same sum is taken for each of them instead.
  reg [TAG_W-1:0] prior_tag;
  reg prior_fp;
  reg [COUNT_W-1:0] prior_stored;
  reg [15:0] prior_hit;
  reg [SUM_W-1:0] prior_sum;

  always @* begin
    rn1_prior_count = {W * COUNT_W{1'b0}};
    for (m = 0; m < W; m = m + 1) begin
      prior_tag = rn2_read_tag[m*TAG_W+:TAG_W];
      prior_fp = rn2_dst_fp[m];
      prior_stored = prior_fp ? al_fp_count[prior_tag*COUNT_W+:COUNT_W] :
                                al_int_count[prior_tag*COUNT_W+:COUNT_W];
      prior_hit = 16'd0;
      for (k = 0; k < KEPT; k = k + 1) begin
        prior_hit[k] = (prior_fp ? kept_fp[k] : kept_int[k]) &
                       (kept_tag[k*TAG_W+:TAG_W] == prior_tag);
      end
      prior_sum = {3'd0, prior_stored} + {1'b0, count_ones(prior_hit)};
      rn1_prior_count[m*COUNT_W+:COUNT_W] = (prior_sum > SUM_LIMIT) ? COUNT_MAX : prior_sum[COUNT_W-1:0];
    end
  end

  genvar gk;
  generate
    for (gk = 0; gk < W; gk = gk + 1) begin : g_head_fwd
      assign rn1_head_fwd[gk*W+:W] = rn1_src_fwd[(gk*NUM_SRCS)*W+:W];
    end
  endgenerate

  // BRANCH ORDER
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

endmodule
