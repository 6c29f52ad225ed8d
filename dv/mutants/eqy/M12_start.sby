# The M12 proof (M12.eqy) starts the RN2 root registers rn2_root_ext_q and
# rn2_root_sel_q at zero, though they have no reset. Their power-up value
# never reaches a port. rn2_valid_q resets low, every take that sets it also
# loads both registers from RN1, and the output register loads only while
# the RN2 group is live. The loaded values, like the zero start, have a
# select bit for every root outside the group, which is what the equivalence
# of M12 rests on.
# This proof checks those facts on the mutated copy at the small build with
# 2-bit tags, from reset: reset is low in the first cycle, every register
# without reset starts free, and every input is free in every cycle, reset
# included after the first cycle. The map tables are removed, so their
# outputs are free inputs as well. The RN1 group store is mapped to
# registers, which start free like the others without reset. The arithmetic
# is mapped to gates before the checks, and the undefined bits that the
# mapping leaves become free inputs, which only widens the runs checked.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I gate/reduced --top alp_rename --blackboxed-module alp_rename_map --blackboxed-module alp_rename_ckmap gate/core/alp_rename.v gate/core/alp_rename_dep.v gate/core/alp_rename_ext.v gate/core/alp_rename_assign.v gate/core/alp_rename_map.v gate/core/alp_rename_ckmap.v gate/core/alp_share.v gate/core/alp_rename_rn1.v gate/core/alp_rename_rn2.v gate/core/alp_redir_act.v
prep -flatten -top alp_rename
memory_map
delete t:alp_rename_map t:alp_rename_ckmap
expose w:take w:rn1_root_ext w:rn1_root_sel w:rn2_valid_q w:rn2_live w:rn2_root_ext_q w:u_rn2.rn2_root_sel_q
read_verilog -formal -sv -I gate/reduced m12_start.sv
prep -flatten -top m12_start
setundef -undriven -anyseq
techmap
opt -fast
setundef -anyseq

[files]
gate

[file m12_start.sv]
module m12_start (
    input clk,
    input rst_n
);
  `include "alp_cfg.vh"
  localparam W = RN_WIDTH;
  localparam SRCS = W * NUM_SRCS;

  wire take;
  wire rn2_valid_q;
  wire rn2_live;
  wire [W-1:0] rn1_root_ext;
  wire [W*W-1:0] rn1_root_sel;
  wire [W-1:0] rn2_root_ext_q;
  wire [W*W-1:0] rn2_root_sel_q;
  wire [SRCS-1:0] rn_out_src_ready;

  alp_rename u_rename (
      .clk             (clk),
      .rst_n           (rst_n),
      .rn_out_src_ready(rn_out_src_ready),
      .take            (take),
      .rn1_root_ext    (rn1_root_ext),
      .rn1_root_sel    (rn1_root_sel),
      .rn2_valid_q     (rn2_valid_q),
      .rn2_live        (rn2_live),
      .rn2_root_ext_q  (rn2_root_ext_q),
      .\u_rn2.rn2_root_sel_q (rn2_root_sel_q)
  );

  // START FROM RESET
  reg first_q = 1'b1;
  always @(posedge clk) first_q <= 1'b0;
  always @* if (first_q) assume (!rst_n);

  // COPY OF THE LAST LOAD
  reg loaded_q = 1'b0;
  reg [W-1:0] ext_copy_q;
  reg [W*W-1:0] sel_copy_q;
  always @(posedge clk) begin
    if (take) begin
      loaded_q   <= 1'b1;
      ext_copy_q <= rn1_root_ext;
      sel_copy_q <= rn1_root_sel;
    end
  end

  reg live_q = 1'b0;
  reg rst_n_q = 1'b0;
  reg [SRCS-1:0] ready_q;
  always @(posedge clk) begin
    live_q  <= rn2_live;
    rst_n_q <= rst_n;
    ready_q <= rn_out_src_ready;
  end

  // CHECKS
  wire checked = !first_q && rst_n;

  always @* begin
    if (checked && rn2_valid_q) begin
      assert (loaded_q);
      assert (rn2_root_ext_q == ext_copy_q);
      assert (rn2_root_sel_q == sel_copy_q);
    end
    if (checked && rst_n_q && !live_q) assert (rn_out_src_ready == ready_q);
  end

  genvar slot;
  generate
    for (slot = 0; slot < W; slot = slot + 1) begin : g_slot
      always @* begin
        if (checked && rn2_valid_q) assert (!rn2_root_ext_q[slot] || (|rn2_root_sel_q[slot*W+:W]));
      end
    end
  endgenerate
endmodule
