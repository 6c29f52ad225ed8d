// Rename RN2 tag assignment and source resolution
module alp_rename_assign (
    as_valid,
    as_dst_valid,
    as_dst_fp,
    as_src_valid,
    as_src_fp,
    as_zero,
    as_move,
    as_src_prod,
    as_dst_prod,
    as_src_ext_tag,
    as_src_ext_ready,
    as_dst_ext_tag,
    as_root_ext,
    as_root_sel,
    as_root_tag,
    as_root_ready,
    sh_elim,
    sh_on_root,
    sh_on_zero,
    sh_fail_sel,
    sh_share,
    as_int_cand_tag,
    as_fp_cand_tag,
    as_dst_tag,
    as_src_tag,
    as_src_ready,
    as_prev_tag,
    as_elim,
    as_int_alloc_valid,
    as_int_alloc_tag,
    as_fp_alloc_valid,
    as_fp_alloc_tag,
    as_int_share_valid,
    as_int_share_tag,
    as_fp_share_valid,
    as_fp_share_tag,
    as_int_use_valid,
    as_int_use_tag,
    as_fp_use_valid,
    as_fp_use_tag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = RN_WIDTH;
  localparam SRCS = RN_WIDTH * NUM_SRCS;
  localparam SLOT_W = RN_CNT_W - 1;

  input as_valid;  // live group, not killed

  // GROUP IN RN2
  input [W-1:0] as_dst_valid;
  input [W-1:0] as_dst_fp;
  input [SRCS-1:0] as_src_valid;
  input [SRCS-1:0] as_src_fp;
  input [W-1:0] as_zero;
  input [W-1:0] as_move;
  input [SRCS*W-1:0] as_src_prod;
  input [W*W-1:0] as_dst_prod;

  // VALUES FROM OUTSIDE THE GROUP
  input [SRCS*TAG_W-1:0] as_src_ext_tag;
  input [SRCS-1:0] as_src_ext_ready;
  input [W*TAG_W-1:0] as_dst_ext_tag;
  input [W-1:0] as_root_ext;
  input [W*W-1:0] as_root_sel;
  input [W*TAG_W-1:0] as_root_tag;
  input [W-1:0] as_root_ready;

  // SHARING DECISION
  input [W-1:0] sh_elim;
  input [W-1:0] sh_on_root;
  input [W-1:0] sh_on_zero;
  input [W*W-1:0] sh_fail_sel;
  input [W-1:0] sh_share;

  // HELD CANDIDATES
  input [W*TAG_W-1:0] as_int_cand_tag;
  input [W*TAG_W-1:0] as_fp_cand_tag;

  // RESULTS
  output reg [W*TAG_W-1:0] as_dst_tag;
  output reg [SRCS*TAG_W-1:0] as_src_tag;
  output reg [SRCS-1:0] as_src_ready;
  output reg [W*TAG_W-1:0] as_prev_tag;
  output reg [W-1:0] as_elim;

  // ALLOCATOR AND USE UPDATES
  output reg [W-1:0] as_int_alloc_valid;
  output reg [W*TAG_W-1:0] as_int_alloc_tag;
  output reg [W-1:0] as_fp_alloc_valid;
  output reg [W*TAG_W-1:0] as_fp_alloc_tag;
  output reg [W-1:0] as_int_share_valid;
  output reg [W*TAG_W-1:0] as_int_share_tag;
  output reg [W-1:0] as_fp_share_valid;
  output reg [W*TAG_W-1:0] as_fp_share_tag;
  output reg [SRCS-1:0] as_int_use_valid;
  output reg [SRCS*TAG_W-1:0] as_int_use_tag;
  output reg [SRCS-1:0] as_fp_use_valid;
  output reg [SRCS*TAG_W-1:0] as_fp_use_tag;

  integer i;
  integer j;
  integer s;

  // CANDIDATES IN SLOT ORDER
  reg [W-1:0] alloc;
  reg [W*TAG_W-1:0] new_tag;
  reg [SLOT_W:0] int_rank;
  reg [SLOT_W:0] fp_rank;

  always @* begin
    int_rank = {(SLOT_W + 1) {1'b0}};
    fp_rank  = {(SLOT_W + 1) {1'b0}};
    new_tag  = {W * TAG_W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      alloc[i] = as_dst_valid[i] & ~as_zero[i] & ~(as_move[i] & sh_elim[i]);
      new_tag[i*TAG_W+:TAG_W] = as_dst_fp[i] ? as_fp_cand_tag[fp_rank[SLOT_W-1:0]*TAG_W+:TAG_W] :
                                               as_int_cand_tag[int_rank[SLOT_W-1:0]*TAG_W+:TAG_W];
      if (alloc[i] && as_dst_fp[i]) fp_rank = fp_rank + 1'b1;
      if (alloc[i] && !as_dst_fp[i]) int_rank = int_rank + 1'b1;
    end
  end

  // DESTINATIONS
  reg [W-1:0] dst_ready;
  reg [TAG_W-1:0] root_value;
  reg [TAG_W-1:0] fail_value;

  always @* begin
    as_dst_tag = {W{ZERO_TAG}};
    dst_ready  = {W{1'b1}};
    as_elim    = {W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      root_value = as_root_ext[i] ? as_root_tag[i*TAG_W+:TAG_W] : {TAG_W{1'b0}};
      fail_value = {TAG_W{1'b0}};
      for (j = 0; j < W; j = j + 1) begin
        if (!as_root_ext[i] && as_root_sel[i*W+j]) root_value = new_tag[j*TAG_W+:TAG_W];
        if (sh_fail_sel[i*W+j]) fail_value = new_tag[j*TAG_W+:TAG_W];
      end
      if (as_dst_valid[i]) begin
        as_elim[i] = as_zero[i] | (as_move[i] & sh_elim[i]);
        if (as_zero[i] || (as_move[i] && sh_on_zero[i])) begin
          as_dst_tag[i*TAG_W+:TAG_W] = ZERO_TAG;
          dst_ready[i] = 1'b1;
        end else if (as_move[i] && sh_on_root[i]) begin
          as_dst_tag[i*TAG_W+:TAG_W] = root_value;
          dst_ready[i] = as_root_ext[i] & as_root_ready[i];
        end else if (as_move[i] && sh_elim[i]) begin
          as_dst_tag[i*TAG_W+:TAG_W] = fail_value;
          dst_ready[i] = 1'b0;
        end else begin
          as_dst_tag[i*TAG_W+:TAG_W] = new_tag[i*TAG_W+:TAG_W];
          dst_ready[i] = 1'b0;
        end
      end
    end
  end

  // SOURCES AND PREVIOUS MAPPINGS
  always @* begin
    for (s = 0; s < SRCS; s = s + 1) begin
      as_src_tag[s*TAG_W+:TAG_W] = as_src_ext_tag[s*TAG_W+:TAG_W];
      as_src_ready[s] = as_src_ext_ready[s];
      for (j = 0; j < W; j = j + 1) begin
        if (as_src_prod[s*W+j]) begin
          as_src_tag[s*TAG_W+:TAG_W] = as_dst_tag[j*TAG_W+:TAG_W];
          as_src_ready[s] = dst_ready[j];
        end
      end
      if (!as_src_valid[s]) begin
        as_src_tag[s*TAG_W+:TAG_W] = ZERO_TAG;
        as_src_ready[s] = 1'b1;
      end
    end
    for (i = 0; i < W; i = i + 1) begin
      as_prev_tag[i*TAG_W+:TAG_W] = as_dst_ext_tag[i*TAG_W+:TAG_W];
      for (j = 0; j < W; j = j + 1) begin
        if (as_dst_prod[i*W+j]) as_prev_tag[i*TAG_W+:TAG_W] = as_dst_tag[j*TAG_W+:TAG_W];
      end
      if (!as_dst_valid[i]) as_prev_tag[i*TAG_W+:TAG_W] = ZERO_TAG;
    end
  end

  // ALLOCATOR UPDATES
  always @* begin
    for (i = 0; i < W; i = i + 1) begin
      as_int_alloc_valid[i] = as_valid & alloc[i] & ~as_dst_fp[i];
      as_fp_alloc_valid[i]  = as_valid & alloc[i] & as_dst_fp[i];
      as_int_share_valid[i] = as_valid & as_move[i] & sh_share[i] & ~as_dst_fp[i];
      as_fp_share_valid[i]  = as_valid & as_move[i] & sh_share[i] & as_dst_fp[i];
    end
    as_int_alloc_tag = as_dst_tag;
    as_fp_alloc_tag  = as_dst_tag;
    as_int_share_tag = as_dst_tag;
    as_fp_share_tag  = as_dst_tag;
    for (s = 0; s < SRCS; s = s + 1) begin
      as_int_use_valid[s] = as_valid & as_src_valid[s] & ~as_src_fp[s] &
                            (as_src_tag[s*TAG_W+:TAG_W] != ZERO_TAG);
      as_fp_use_valid[s] = as_valid & as_src_valid[s] & as_src_fp[s] &
                           (as_src_tag[s*TAG_W+:TAG_W] != ZERO_TAG);
    end
    as_int_use_tag = as_src_tag;
    as_fp_use_tag  = as_src_tag;
  end

endmodule
