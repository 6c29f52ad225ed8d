module m26_lemmas (
    input clk
);
  `include "alp_cfg.vh"
  localparam W = RN_WIDTH;
  localparam SRCS = W * NUM_SRCS;

  wire [SRCS*W-1:0] gold_prod;
  wire [SRCS*W-1:0] gate_prod;
  wire [SRCS*W-1:0] gold_fwd;
  wire [SRCS*W-1:0] gate_fwd;
  wire [W-1:0] gold_ext;
  wire [W-1:0] gate_ext;
  wire [W*W-1:0] gold_sel;
  wire [W*W-1:0] gate_sel;
  wire [W*W-1:0] gold_head_fwd;
  wire [W*W-1:0] gate_head_fwd;
  wire [W*W-1:0] gold_head_same;
  wire [W*W-1:0] gate_head_same;

  miter u_miter (
      .in_clk               (clk),
      .\gold.u_rn2.rn2_src_prod_q  (gold_prod),
      .\gate.u_rn2.rn2_src_prod_q  (gate_prod),
      .\gold.u_rn2.rn2_src_fwd_q   (gold_fwd),
      .\gate.u_rn2.rn2_src_fwd_q   (gate_fwd),
      .\gold.u_rn2.rn2_root_ext    (gold_ext),
      .\gate.u_rn2.rn2_root_ext    (gate_ext),
      .\gold.u_rn2.rn2_root_sel_q  (gold_sel),
      .\gate.u_rn2.rn2_root_sel_q  (gate_sel),
      .\gold.u_rn2.rn2_head_fwd_q  (gold_head_fwd),
      .\gate.u_rn2.rn2_head_fwd_q  (gate_head_fwd),
      .\gold.u_rn2.rn2_head_same_q (gold_head_same),
      .\gate.u_rn2.rn2_head_same_q (gate_head_same)
  );

`ifndef LEMMAS_ASSUMED
  // START
  // The kept registers have no reset. They start free, with the same value
  // in both copies.
  reg first_q = 1'b1;
  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) begin
      assume (gold_prod == gate_prod);
      assume (gold_fwd == gate_fwd);
      assume (gold_ext == gate_ext);
      assume (gold_sel == gate_sel);
      assume (gold_head_fwd == gate_head_fwd);
      assume (gold_head_same == gate_head_same);
    end
  end
`endif

  // LEMMAS
  // A source with a producer in its own group may forward differently in
  // the two copies, and a root outside the group reads its ready from a
  // source whose forwards agree. Every other kept register is equal.
  reg [SRCS-1:0] src_ok;
  reg [W*W-1:0] root_ok;
  reg [W-1:0] head_ok;
  integer s;
  integer i;
  integer j;

  always @* begin
    for (s = 0; s < SRCS; s = s + 1) begin
      src_ok[s] = (gold_fwd[s*W+:W] == gate_fwd[s*W+:W]) ||
          ((|gold_prod[s*W+:W]) && (gold_fwd[s*W+:W] == {W{1'b0}}) && (gate_fwd[s*W+:W] == {W{1'b1}}));
    end
    for (i = 0; i < W; i = i + 1) begin
      head_ok[i] = ((gold_head_fwd[i*W+:W] == gate_head_fwd[i*W+:W]) &&
                    (gold_head_same[i*W+:W] == gate_head_same[i*W+:W])) ||
          ((|gold_prod[(i*NUM_SRCS)*W+:W]) && (gold_head_fwd[i*W+:W] == {W{1'b0}}) &&
           (gate_head_fwd[i*W+:W] == {W{1'b1}}) && (gate_head_same[i*W+:W] == {W{1'b0}}));
      for (j = 0; j < W; j = j + 1) begin
        root_ok[i*W+j] = !(gold_ext[i] && gold_sel[i*W+j] && (|gold_prod[(j*NUM_SRCS)*W+:W])) ||
            ((gold_fwd[(j*NUM_SRCS)*W+:W] == gate_fwd[(j*NUM_SRCS)*W+:W]) &&
             (gold_head_fwd[j*W+:W] == gate_head_fwd[j*W+:W]) &&
             (gold_head_same[j*W+:W] == gate_head_same[j*W+:W]));
      end
    end
  end

  wire lemmas = (gold_prod == gate_prod) && (gold_ext == gate_ext) && (gold_sel == gate_sel) &&
      (&src_ok) && (&root_ok) && (&head_ok);

`ifdef LEMMAS_ASSUMED
  always @* assume (lemmas);
`else
  always @* assert (lemmas);
`endif
endmodule
