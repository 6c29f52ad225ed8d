// Rename RN2 values from the map read, forwarding and result state
module alp_rename_ext (
    ex_src_valid,
    ex_src_fp,
    ex_map_tag,
    ex_src_fwd,
    ex_dst_fwd,
    ex_root_sel,
    ex_prior_dst_tag,
    ex_prior_new,
    al_int_written,
    al_fp_written,
    wb_int_acc_valid,
    wb_int_acc_tag,
    wb_fp_acc_valid,
    wb_fp_acc_tag,
    ex_src_ext_tag,
    ex_src_ext_ready,
    ex_dst_ext_tag,
    ex_root_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = RN_WIDTH;
  localparam SRCS = RN_WIDTH * NUM_SRCS;
  localparam READS = RN_WIDTH * (NUM_SRCS + 1);

  input [SRCS-1:0] ex_src_valid;
  input [SRCS-1:0] ex_src_fp;
  input [READS*TAG_W-1:0] ex_map_tag;  // sources, then destinations
  input [SRCS*W-1:0] ex_src_fwd;
  input [W*W-1:0] ex_dst_fwd;
  input [W*W-1:0] ex_root_sel;
  input [W*TAG_W-1:0] ex_prior_dst_tag;
  input [W-1:0] ex_prior_new;  // allocated by the group ahead
  input [TAG_SPACE-1:0] al_int_written;
  input [TAG_SPACE-1:0] al_fp_written;
  input [INT_WB_PORTS-1:0] wb_int_acc_valid;
  input [INT_WB_PORTS*TAG_W-1:0] wb_int_acc_tag;
  input [FP_WB_PORTS-1:0] wb_fp_acc_valid;
  input [FP_WB_PORTS*TAG_W-1:0] wb_fp_acc_tag;
  output reg [SRCS*TAG_W-1:0] ex_src_ext_tag;
  output reg [SRCS-1:0] ex_src_ext_ready;
  output reg [W*TAG_W-1:0] ex_dst_ext_tag;
  output reg [W-1:0] ex_root_ready;

  integer s;
  integer j;
  integer p;

  // FORWARDING
  reg [SRCS-1:0] prior_new;

  always @* begin
    for (s = 0; s < SRCS; s = s + 1) begin
      ex_src_ext_tag[s*TAG_W+:TAG_W] = ex_map_tag[s*TAG_W+:TAG_W];
      prior_new[s] = 1'b0;
      for (j = 0; j < W; j = j + 1) begin
        if (ex_src_fwd[s*W+j]) begin
          ex_src_ext_tag[s*TAG_W+:TAG_W] = ex_prior_dst_tag[j*TAG_W+:TAG_W];
          prior_new[s] = ex_prior_new[j];
        end
      end
    end
    for (s = 0; s < W; s = s + 1) begin
      ex_dst_ext_tag[s*TAG_W+:TAG_W] = ex_map_tag[(SRCS+s)*TAG_W+:TAG_W];
      for (j = 0; j < W; j = j + 1) begin
        if (ex_dst_fwd[s*W+j]) ex_dst_ext_tag[s*TAG_W+:TAG_W] = ex_prior_dst_tag[j*TAG_W+:TAG_W];
      end
    end
  end

  // READY LOOKUP
  // Results written up to the last cycle come from the written vector, and
  // results on the bus in this cycle are matched here.
  reg [TAG_W-1:0] tag;
  reg on_bus;

  always @* begin
    for (s = 0; s < SRCS; s = s + 1) begin
      tag = ex_src_ext_tag[s*TAG_W+:TAG_W];
      on_bus = 1'b0;
      if (ex_src_fp[s]) begin
        for (p = 0; p < FP_WB_PORTS; p = p + 1) begin
          if (wb_fp_acc_valid[p] && (wb_fp_acc_tag[p*TAG_W+:TAG_W] == tag)) on_bus = 1'b1;
        end
        ex_src_ext_ready[s] = (al_fp_written[tag] | on_bus) & ~prior_new[s];
      end else begin
        for (p = 0; p < INT_WB_PORTS; p = p + 1) begin
          if (wb_int_acc_valid[p] && (wb_int_acc_tag[p*TAG_W+:TAG_W] == tag)) on_bus = 1'b1;
        end
        ex_src_ext_ready[s] = (al_int_written[tag] | on_bus) & ~prior_new[s];
      end
      if ((tag == ZERO_TAG) || !ex_src_valid[s]) ex_src_ext_ready[s] = 1'b1;
    end
  end

  // MOVE ROOTS
  always @* begin
    ex_root_ready = {W{1'b0}};
    for (s = 0; s < W; s = s + 1) begin
      for (j = 0; j < W; j = j + 1) begin
        if (ex_root_sel[s*W+j]) ex_root_ready[s] = ex_src_ext_ready[j*NUM_SRCS];
      end
    end
  end

endmodule
