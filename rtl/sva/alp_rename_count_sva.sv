// Checker of the rename count path against the allocators' counts
module alp_rename_count_sva (
    clk,
    rst_n,
    rn2_valid,
    rn2_move,
    rn2_root_ext,
    rn2_dst_fp,
    rn2_root_tag,
    rn2_base,
    al_int_count,
    al_fp_count,
    al_int_pend_valid,
    al_int_pend_tag,
    al_fp_pend_valid,
    al_fp_pend_tag,
    rn_out_dst_tag,
    rn_int_alloc_valid,
    rn_int_share_valid,
    rn_fp_alloc_valid,
    rn_fp_share_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = RN_WIDTH;
  localparam INC_EVENTS = 2 * RN_WIDTH;
  localparam SUM_W = COUNT_W + 5;

  input clk;
  input rst_n;
  input rn2_valid;
  input [W-1:0] rn2_move;
  input [W-1:0] rn2_root_ext;
  input [W-1:0] rn2_dst_fp;
  input [W*TAG_W-1:0] rn2_root_tag;
  input [W*COUNT_W-1:0] rn2_base;
  input [TAG_SPACE*COUNT_W-1:0] al_int_count;
  input [TAG_SPACE*COUNT_W-1:0] al_fp_count;
  input [INC_EVENTS-1:0] al_int_pend_valid;
  input [INC_EVENTS*TAG_W-1:0] al_int_pend_tag;
  input [INC_EVENTS-1:0] al_fp_pend_valid;
  input [INC_EVENTS*TAG_W-1:0] al_fp_pend_tag;
  input [W*TAG_W-1:0] rn_out_dst_tag;
  input [W-1:0] rn_int_alloc_valid;
  input [W-1:0] rn_int_share_valid;
  input [W-1:0] rn_fp_alloc_valid;
  input [W-1:0] rn_fp_share_valid;

  // LOWEST COUNT EACH CHECK MAY USE
  // The allocator's stored count of the root, its pending increments and the
  // increments of the group on rename's output register. Releases are left
  // out, so the bound is capped at the count limit.
  logic [W-1:0] below;
  logic [W*SUM_W-1:0] bound;

  always_comb begin
    below = '0;
    bound = '0;
    for (int i = 0; i < W; i++) begin
      logic [TAG_W-1:0] root;
      logic [SUM_W-1:0] sum;
      root = rn2_root_tag[i*TAG_W+:TAG_W];
      sum = SUM_W'(rn2_dst_fp[i] ? al_fp_count[root*COUNT_W+:COUNT_W] : al_int_count[root*COUNT_W+:COUNT_W]);
      for (int e = 0; e < INC_EVENTS; e++) begin
        if (rn2_dst_fp[i] ? (al_fp_pend_valid[e] && al_fp_pend_tag[e*TAG_W+:TAG_W] == root) :
                            (al_int_pend_valid[e] && al_int_pend_tag[e*TAG_W+:TAG_W] == root))
          sum = sum + 1'b1;
      end
      for (int j = 0; j < W; j++) begin
        if (rn2_dst_fp[i] ? (rn_fp_alloc_valid[j] || rn_fp_share_valid[j]) :
                            (rn_int_alloc_valid[j] || rn_int_share_valid[j]))
          if (rn_out_dst_tag[j*TAG_W+:TAG_W] == root) sum = sum + 1'b1;
      end
      if (sum > SUM_W'(COUNT_MAX)) sum = SUM_W'(COUNT_MAX);
      bound[i*SUM_W+:SUM_W] = sum;
      if (rn2_valid && rn2_move[i] && rn2_root_ext[i] && root != ZERO_TAG &&
          SUM_W'(rn2_base[i*COUNT_W+:COUNT_W]) < sum)
        below[i] = 1'b1;
    end
  end

  // PROPERTIES
  for (genvar i = 0; i < W; i++) begin : g_slot
    a_count_covered :
    assert property (@(posedge clk) disable iff (!rst_n) !below[i])
    else
      $error(
          "RN2 slot %0d checks root %0d from count %0d, the allocator holds %0d",
          i,
          rn2_root_tag[i*TAG_W+:TAG_W],
          rn2_base[i*COUNT_W+:COUNT_W],
          bound[i*SUM_W+:SUM_W]
      );
  end

endmodule
