// Rename RN1 dependency compare within the group and against RN2
module alp_rename_dep (
    dep_dst_valid,
    dep_dst_fp,
    dep_dst_lreg,
    dep_src_valid,
    dep_src_fp,
    dep_src_lreg,
    dep_move,
    dep_zero,
    dep_prior_valid,
    dep_prior_dst_valid,
    dep_prior_dst_fp,
    dep_prior_dst_lreg,
    dep_src_prod,
    dep_src_fwd,
    dep_dst_prod,
    dep_dst_fwd,
    dep_root_ext,
    dep_root_zero,
    dep_root_alloc,
    dep_root_sel,
    dep_anc,
    dep_imm_move
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = RN_WIDTH;
  localparam SRCS = RN_WIDTH * NUM_SRCS;

  // GROUP IN RN1
  input [W-1:0] dep_dst_valid;
  input [W-1:0] dep_dst_fp;
  input [W*LREG_W-1:0] dep_dst_lreg;
  input [SRCS-1:0] dep_src_valid;
  input [SRCS-1:0] dep_src_fp;
  input [SRCS*LREG_W-1:0] dep_src_lreg;
  input [W-1:0] dep_move;  // eligible move
  input [W-1:0] dep_zero;  // enabled zero idiom

  // SAME-THREAD GROUP IN RN2
  input dep_prior_valid;
  input [W-1:0] dep_prior_dst_valid;
  input [W-1:0] dep_prior_dst_fp;
  input [W*LREG_W-1:0] dep_prior_dst_lreg;

  // PRODUCERS, ONE-HOT OVER SLOTS
  output reg [SRCS*W-1:0] dep_src_prod;
  output reg [SRCS*W-1:0] dep_src_fwd;
  output reg [W*W-1:0] dep_dst_prod;
  output reg [W*W-1:0] dep_dst_fwd;

  // MOVE CHAINS
  output reg [W-1:0] dep_root_ext;
  output reg [W-1:0] dep_root_zero;
  output reg [W-1:0] dep_root_alloc;
  output reg [W*W-1:0] dep_root_sel;
  output reg [W*W-1:0] dep_anc;
  output reg [W*W-1:0] dep_imm_move;

  integer i;
  integer j;
  integer s;
  integer k;

  // MAP INDICES
  reg [MAP_IDX_W-1:0] dst_index[0:W-1];
  reg [MAP_IDX_W-1:0] prior_index[0:W-1];
  reg [MAP_IDX_W-1:0] src_index[0:SRCS-1];

  always @* begin
    for (i = 0; i < W; i = i + 1) begin
      dst_index[i]   = {dep_dst_fp[i], dep_dst_lreg[i*LREG_W+:LREG_W]};
      prior_index[i] = {dep_prior_dst_fp[i], dep_prior_dst_lreg[i*LREG_W+:LREG_W]};
    end
    for (s = 0; s < SRCS; s = s + 1) begin
      src_index[s] = {dep_src_fp[s], dep_src_lreg[s*LREG_W+:LREG_W]};
    end
  end

  // SOURCE PRODUCERS
  // The newest match wins, so later slots overwrite earlier ones in the loop.
  reg [W-1:0] src_hit;
  reg [W-1:0] src_fwd_hit;

  always @* begin
    dep_src_prod = {SRCS * W{1'b0}};
    dep_src_fwd  = {SRCS * W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      for (k = 0; k < NUM_SRCS; k = k + 1) begin
        s = i * NUM_SRCS + k;
        src_hit = {W{1'b0}};
        src_fwd_hit = {W{1'b0}};
        for (j = 0; j < W; j = j + 1) begin
          if ((j < i) && dep_dst_valid[j] && (dst_index[j] == src_index[s])) begin
            src_hit = {W{1'b0}};
            src_hit[j] = 1'b1;
          end
          if (dep_prior_valid && dep_prior_dst_valid[j] && (prior_index[j] == src_index[s])) begin
            src_fwd_hit = {W{1'b0}};
            src_fwd_hit[j] = 1'b1;
          end
        end
        if (dep_src_valid[s]) begin
          dep_src_prod[s*W+:W] = src_hit;
          dep_src_fwd[s*W+:W]  = (|src_hit) ? {W{1'b0}} : src_fwd_hit;
        end
      end
    end
  end

  // PREVIOUS MAPPING PRODUCERS
  reg [W-1:0] dst_hit;
  reg [W-1:0] dst_fwd_hit;

  always @* begin
    dep_dst_prod = {W * W{1'b0}};
    dep_dst_fwd  = {W * W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      dst_hit = {W{1'b0}};
      dst_fwd_hit = {W{1'b0}};
      for (j = 0; j < W; j = j + 1) begin
        if ((j < i) && dep_dst_valid[j] && (dst_index[j] == dst_index[i])) begin
          dst_hit = {W{1'b0}};
          dst_hit[j] = 1'b1;
        end
        if (dep_prior_valid && dep_prior_dst_valid[j] && (prior_index[j] == dst_index[i])) begin
          dst_fwd_hit = {W{1'b0}};
          dst_fwd_hit[j] = 1'b1;
        end
      end
      if (dep_dst_valid[i]) begin
        dep_dst_prod[i*W+:W] = dst_hit;
        dep_dst_fwd[i*W+:W]  = (|dst_hit) ? {W{1'b0}} : dst_fwd_hit;
      end
    end
  end

  // MOVE CHAIN ROOTS
  // Chains are followed as if every move were eliminated. The share logic in
  // RN2 then moves a saturated move's dependants onto its new register.
  reg [W-1:0] producer;

  always @* begin
    dep_root_ext   = {W{1'b0}};
    dep_root_zero  = {W{1'b0}};
    dep_root_alloc = {W{1'b0}};
    dep_root_sel   = {W * W{1'b0}};
    dep_anc        = {W * W{1'b0}};
    dep_imm_move   = {W * W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      producer = dep_src_prod[(i*NUM_SRCS)*W+:W];
      if (dep_move[i]) begin
        if (!(|producer)) begin
          dep_root_ext[i] = 1'b1;
          dep_root_sel[i*W+i] = 1'b1;
        end
        for (j = 0; j < W; j = j + 1) begin
          if ((j < i) && producer[j]) begin
            if (dep_move[j]) begin
              dep_root_ext[i] = dep_root_ext[j];
              dep_root_zero[i] = dep_root_zero[j];
              dep_root_alloc[i] = dep_root_alloc[j];
              dep_root_sel[i*W+:W] = dep_root_sel[j*W+:W];
              dep_anc[i*W+:W] = dep_anc[j*W+:W];
              dep_anc[i*W+j] = 1'b1;
              dep_imm_move[i*W+j] = 1'b1;
            end else if (dep_zero[j]) begin
              dep_root_zero[i] = 1'b1;
            end else begin
              dep_root_alloc[i]   = 1'b1;
              dep_root_sel[i*W+j] = 1'b1;
            end
          end
        end
      end
    end
  end

endmodule
