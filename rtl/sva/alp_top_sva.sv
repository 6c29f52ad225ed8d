// Handshake checks at the ports of alp_top.
module alp_top_sva (
    clk,
    rst_n,
    rn_in_ready,
    rn_out_valid,
    rn_out_slot_valid,
    rn_out_dst_valid,
    rn_out_dst_tag,
    rn_out_elim,
    rn_out_ckpt_valid,
    rn_out_credit,
    op_int_valid,
    op_int_opnd_valid,
    op_int_hint,
    op_int_replay,
    op_int_data_valid,
    op_fp_valid,
    op_fp_opnd_valid,
    op_fp_hint,
    op_fp_replay,
    op_fp_data_valid,
    wb_int_ready,
    wb_fp_ready,
    PSEL,
    PENABLE,
    PWRITE,
    PADDR,
    PREADY,
    PSLVERR
);

  // verilator lint_off UNUSEDPARAM
  `include "alp_cfg.vh"
  // verilator lint_on UNUSEDPARAM

  input logic clk;
  // Checks sample the reset on the clock as well as the flops' asynchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [NUM_THREADS-1:0] rn_in_ready;
  input logic rn_out_valid;
  input logic [RN_WIDTH-1:0] rn_out_slot_valid;
  input logic [RN_WIDTH-1:0] rn_out_dst_valid;
  input logic [RN_WIDTH*TAG_W-1:0] rn_out_dst_tag;
  input logic [RN_WIDTH-1:0] rn_out_elim;
  input logic [RN_WIDTH-1:0] rn_out_ckpt_valid;
  input logic rn_out_credit;
  input logic [INT_RD_SLOTS-1:0] op_int_valid;
  input logic [INT_RD_SLOTS*INT_RD_OPS-1:0] op_int_opnd_valid;
  input logic [INT_RD_SLOTS*INT_RD_OPS*2-1:0] op_int_hint;
  input logic [INT_RD_SLOTS-1:0] op_int_replay;
  input logic [INT_RD_SLOTS*INT_RD_OPS-1:0] op_int_data_valid;
  input logic [FP_RD_SLOTS-1:0] op_fp_valid;
  input logic [FP_RD_SLOTS*FP_RD_OPS-1:0] op_fp_opnd_valid;
  input logic [FP_RD_SLOTS*FP_RD_OPS*2-1:0] op_fp_hint;
  input logic [FP_RD_SLOTS-1:0] op_fp_replay;
  input logic [FP_RD_SLOTS*FP_RD_OPS-1:0] op_fp_data_valid;
  input logic wb_int_ready;
  input logic wb_fp_ready;
  input logic PSEL;
  input logic PENABLE;
  input logic PWRITE;
  input logic [APB_ADDR_W-1:0] PADDR;
  input logic PREADY;
  input logic PSLVERR;

  localparam INT_OPNDS = INT_RD_SLOTS * INT_RD_OPS;
  localparam FP_OPNDS = FP_RD_SLOTS * FP_RD_OPS;

  // CYCLES SINCE RESET
  logic [1:0] since_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 2'd0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

  // Requests of the last reset cycle have no effect, so operand checks wait two cycles
  wire settled = since_reset == 2'd3;

  // RESET OUTPUTS
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> rn_in_ready == '0 && !wb_int_ready && !wb_fp_ready && !PREADY);

  a_ready_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset == 2'd0 |-> rn_in_ready == '0 && !wb_int_ready && !wb_fp_ready);

  a_ready_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset == 2'd1 |-> &rn_in_ready && wb_int_ready && wb_fp_ready);

  // OUTPUT CREDIT
  logic [RN_CREDIT_W:0] credit_held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_held <= '0;
    else if (rn_out_credit && !rn_out_valid && credit_held != RN_CREDIT_MAX)
      credit_held <= credit_held + 1'b1;
    else if (!rn_out_credit && rn_out_valid && credit_held != '0) credit_held <= credit_held - 1'b1;
  end

  a_group_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rn_out_valid |-> credit_held != '0);

  // RENAMED GROUP FIELDS
  a_group_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rn_out_valid |-> rn_out_slot_valid != '0);

  a_dst_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rn_out_valid |-> (rn_out_dst_valid & ~rn_out_slot_valid) == '0);

  a_elim_has_dst :
  assert property (@(posedge clk) disable iff (!rst_n)
      rn_out_valid |-> (rn_out_elim & ~rn_out_dst_valid) == '0);

  a_ckpt_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rn_out_valid |-> (rn_out_ckpt_valid & ~rn_out_slot_valid) == '0);

  genvar s;
  generate
    for (s = 0; s < RN_WIDTH; s = s + 1) begin : g_dst
      wire [TAG_W-1:0] tag = rn_out_dst_tag[s*TAG_W+:TAG_W];
      a_new_tag_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          rn_out_valid && rn_out_dst_valid[s] && !rn_out_elim[s]
          |-> tag != ZERO_TAG && tag[ENTRY_W-1:0] < INT_BANK_REGS);
    end
  endgenerate

  // OPERAND REPLAY AND DATA TIMING
  genvar i;
  generate
    for (i = 0; i < INT_RD_SLOTS; i = i + 1) begin : g_int_slot
      a_replay_after_issue :
      assert property (@(posedge clk) disable iff (!rst_n) op_int_replay[i] |-> settled && $past(
          op_int_valid[i]
      ));
    end
    for (i = 0; i < INT_OPNDS; i = i + 1) begin : g_int_opnd
      wire asked = op_int_valid[i/INT_RD_OPS] && op_int_opnd_valid[i]
          && op_int_hint[2*i+:2] != HINT_EXEC;
      a_data_only_when_asked :
      assert property (@(posedge clk) disable iff (!rst_n)
          op_int_data_valid[i] |-> settled && $past(
          asked, 2
      ) && !$past(
          op_int_replay[i/INT_RD_OPS]
      ));
      a_data_when_granted :
      assert property (@(posedge clk) disable iff (!rst_n) settled && $past(
          asked, 2
      ) && !$past(
          op_int_replay[i/INT_RD_OPS]
      ) |-> op_int_data_valid[i]);
    end
    for (i = 0; i < FP_RD_SLOTS; i = i + 1) begin : g_fp_slot
      a_replay_after_issue :
      assert property (@(posedge clk) disable iff (!rst_n) op_fp_replay[i] |-> settled && $past(
          op_fp_valid[i]
      ));
    end
    for (i = 0; i < FP_OPNDS; i = i + 1) begin : g_fp_opnd
      wire asked = op_fp_valid[i/FP_RD_OPS] && op_fp_opnd_valid[i]
          && op_fp_hint[2*i+:2] != HINT_EXEC;
      a_data_only_when_asked :
      assert property (@(posedge clk) disable iff (!rst_n) op_fp_data_valid[i] |-> settled && $past(
          asked, 2
      ) && !$past(
          op_fp_replay[i/FP_RD_OPS]
      ));
      a_data_when_granted :
      assert property (@(posedge clk) disable iff (!rst_n) settled && $past(
          asked, 2
      ) && !$past(
          op_fp_replay[i/FP_RD_OPS]
      ) |-> op_fp_data_valid[i]);
    end
  endgenerate

  // APB4
  a_apb_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) PSEL && PENABLE |-> PREADY);

  a_apb_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) PSLVERR |-> PSEL && PENABLE && PREADY);

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      PSEL && !PENABLE |=> PSEL && PENABLE && $stable(
      PADDR
  ) && $stable(
      PWRITE
  ));

  a_apb_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) PENABLE |-> PSEL);

  // COVER
  c_int_replay :
  cover property (@(posedge clk) disable iff (!rst_n) |op_int_replay);
  c_fp_replay :
  cover property (@(posedge clk) disable iff (!rst_n) |op_fp_replay);
  c_wb_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) settled && !wb_int_ready);
  c_full_group :
  cover property (@(posedge clk) disable iff (!rst_n) rn_out_valid && &rn_out_slot_valid);

endmodule
