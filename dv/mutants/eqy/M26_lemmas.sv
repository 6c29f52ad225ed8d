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
  wire [W-1:0] gold_head_fwd;
  wire [W-1:0] gate_head_fwd;
  wire [W*COUNT_W-1:0] gold_fwd_start;
  wire [W*COUNT_W-1:0] gate_fwd_start;
  wire [W*COUNT_W-1:0] gold_ahead_inc;
  wire [W*COUNT_W-1:0] gate_ahead_inc;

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
      .\gold.u_rn2.head_fwd_q     (gold_head_fwd),
      .\gate.u_rn2.head_fwd_q     (gate_head_fwd),
      .\gold.u_rn2.fwd_start_q    (gold_fwd_start),
      .\gate.u_rn2.fwd_start_q    (gate_fwd_start),
      .\gold.u_rn2.ahead_inc_q    (gold_ahead_inc),
      .\gate.u_rn2.ahead_inc_q    (gate_ahead_inc)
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
      assume (gold_fwd_start == gate_fwd_start);
      assume (gold_ahead_inc == gate_ahead_inc);
    end
  end
`endif

  // LEMMAS
  // A source with a producer in its own group may forward differently in
  // the two copies, and so may the base count terms of a slot whose first
  // source has one. A root outside the group reads its ready and its base
  // count from a slot whose first source forwards alike in both copies.
  // Every other kept register is equal.
  reg [SRCS-1:0] src_ok;
  reg [W*W-1:0] root_ok;
  reg [W-1:0] head_ok;
  reg [W-1:0] head_same;
  integer s;
  integer i;
  integer j;

  always @* begin
    for (s = 0; s < SRCS; s = s + 1) begin
      src_ok[s] = (gold_fwd[s*W+:W] == gate_fwd[s*W+:W]) ||
          ((|gold_prod[s*W+:W]) && (gold_fwd[s*W+:W] == {W{1'b0}}) && (gate_fwd[s*W+:W] == {W{1'b1}}));
    end
    for (i = 0; i < W; i = i + 1) begin
      head_same[i] = (gold_head_fwd[i] == gate_head_fwd[i]) &&
          (gold_fwd_start[i*COUNT_W+:COUNT_W] == gate_fwd_start[i*COUNT_W+:COUNT_W]) &&
          (gold_ahead_inc[i*COUNT_W+:COUNT_W] == gate_ahead_inc[i*COUNT_W+:COUNT_W]);
      head_ok[i] = head_same[i] || (|gold_prod[(i*NUM_SRCS)*W+:W]);
      for (j = 0; j < W; j = j + 1) begin
        root_ok[i*W+j] = !(gold_ext[i] && gold_sel[i*W+j] && (|gold_prod[(j*NUM_SRCS)*W+:W])) ||
            ((gold_fwd[(j*NUM_SRCS)*W+:W] == gate_fwd[(j*NUM_SRCS)*W+:W]) && head_same[j]);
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
