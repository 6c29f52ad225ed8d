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
    PSLVERR,
    pw_int_switch_en,
    pw_int_switch_ack,
    pw_int_iso,
    pw_fp_switch_en,
    pw_fp_switch_ack,
    pw_fp_iso,
    al_int_bank_live,
    al_fp_bank_live,
    pm_int_bank_on,
    pm_fp_bank_on,
    pm_int_bank_waking,
    pm_fp_bank_waking,
    pm_int_bank_clk_en,
    pm_fp_bank_clk_en,
    wb_int_wr_en,
    wb_fp_wr_en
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
  input logic [NUM_BANKS-1:0] pw_int_switch_en;
  input logic [NUM_BANKS-1:0] pw_int_switch_ack;
  input logic [NUM_BANKS-1:0] pw_int_iso;
  input logic [NUM_BANKS-1:0] pw_fp_switch_en;
  input logic [NUM_BANKS-1:0] pw_fp_switch_ack;
  input logic [NUM_BANKS-1:0] pw_fp_iso;
  input logic [NUM_BANKS*NUM_THREADS*OCC_W-1:0] al_int_bank_live;
  input logic [NUM_BANKS*NUM_THREADS*OCC_W-1:0] al_fp_bank_live;
  input logic [NUM_BANKS-1:0] pm_int_bank_on;
  input logic [NUM_BANKS-1:0] pm_fp_bank_on;
  input logic [NUM_BANKS-1:0] pm_int_bank_waking;
  input logic [NUM_BANKS-1:0] pm_fp_bank_waking;
  input logic [NUM_BANKS-1:0] pm_int_bank_clk_en;
  input logic [NUM_BANKS-1:0] pm_fp_bank_clk_en;
  input logic [NUM_BANKS*WR_PORTS-1:0] wb_int_wr_en;
  input logic [NUM_BANKS*WR_PORTS-1:0] wb_fp_wr_en;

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
  logic [INT_OPNDS-1:0] int_asked;
  logic [FP_OPNDS-1:0] fp_asked;
  logic [INT_OPNDS-1:0] int_asked_r1;
  logic [INT_OPNDS-1:0] int_asked_r2;
  logic [FP_OPNDS-1:0] fp_asked_r1;
  logic [FP_OPNDS-1:0] fp_asked_r2;
  logic [INT_RD_SLOTS-1:0] int_valid_r1;
  logic [FP_RD_SLOTS-1:0] fp_valid_r1;
  logic [INT_OPNDS-1:0] int_replay_r2;
  logic [FP_OPNDS-1:0] fp_replay_r2;

  // Requests that expect data two cycles later unless their slot is replayed
  always_comb begin
    for (int n = 0; n < INT_OPNDS; n++)
    int_asked[n] = op_int_valid[n/INT_RD_OPS] && op_int_opnd_valid[n]
          && op_int_hint[2*n+:2] != HINT_EXEC;
    for (int n = 0; n < FP_OPNDS; n++)
    fp_asked[n] = op_fp_valid[n/FP_RD_OPS] && op_fp_opnd_valid[n] && op_fp_hint[2*n+:2] != HINT_EXEC;
  end

  always_ff @(posedge clk) begin
    int_asked_r1 <= int_asked;
    int_asked_r2 <= int_asked_r1;
    fp_asked_r1  <= fp_asked;
    fp_asked_r2  <= fp_asked_r1;
    int_valid_r1 <= op_int_valid;
    fp_valid_r1  <= op_fp_valid;
    for (int n = 0; n < INT_OPNDS; n++) int_replay_r2[n] <= op_int_replay[n/INT_RD_OPS];
    for (int n = 0; n < FP_OPNDS; n++) fp_replay_r2[n] <= op_fp_replay[n/FP_RD_OPS];
  end

  a_int_replay_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_int_replay & ~int_valid_r1) == '0 || !settled);

  a_fp_replay_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_fp_replay & ~fp_valid_r1) == '0 || !settled);

  a_int_data_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> op_int_data_valid == (int_asked_r2 & ~int_replay_r2));

  a_fp_data_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> op_fp_data_valid == (fp_asked_r2 & ~fp_replay_r2));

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

  // SWITCH HANDSHAKE
  // The acknowledge reaches the manager through two flops, so an enable
  // that rises in cycle t was decided on the acknowledge of t-3, and an
  // isolation that falls in t on the acknowledge of t-3.
  localparam SYNC_LAG = 3;
  logic [2*NUM_BANKS-1:0] sw_en;
  logic [2*NUM_BANKS-1:0] sw_ack;
  logic [2*NUM_BANKS-1:0] sw_iso;
  assign sw_en  = {pw_fp_switch_en, pw_int_switch_en};
  assign sw_ack = {pw_fp_switch_ack, pw_int_switch_ack};
  assign sw_iso = {pw_fp_iso, pw_int_iso};

  a_reset_switches_off :
  assert property (@(posedge clk) !rst_n |-> sw_en == '0 && sw_iso == '1);

  genvar sb;
  generate
    for (sb = 0; sb < 2 * NUM_BANKS; sb = sb + 1) begin : g_switch
      a_enable_after_ack_low :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          sw_en[sb]
      ) |-> $past(
          !sw_ack[sb], SYNC_LAG
      ));

      a_on_after_ack_rise :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          sw_iso[sb]
      ) |-> sw_en[sb] && $past(
          sw_ack[sb] && sw_en[sb], SYNC_LAG
      ));
    end

    // A bank whose switch is off holds no live register, reset included,
    // unless it was taken back from gating and waits for its acknowledge to
    // fall. It is offered as waking then and takes no write until it is on.
    for (sb = 0; sb < NUM_BANKS; sb = sb + 1) begin : g_live
      a_int_off_not_live :
      assert property (@(posedge clk)
          !pw_int_switch_en[sb] && !pm_int_bank_waking[sb] |->
          al_int_bank_live[sb*NUM_THREADS*OCC_W+:NUM_THREADS*OCC_W] == '0);

      a_fp_off_not_live :
      assert property (@(posedge clk)
          !pw_fp_switch_en[sb] && !pm_fp_bank_waking[sb] |->
          al_fp_bank_live[sb*NUM_THREADS*OCC_W+:NUM_THREADS*OCC_W] == '0);

      // CLOCK ENABLES
      // The register file writes a bank a cycle after its write ports
      a_int_clock_on_write :
      assert property (@(posedge clk) disable iff (!rst_n) (!$past(
          |wb_int_wr_en[sb*WR_PORTS+:WR_PORTS]
      ) || pm_int_bank_clk_en[sb]) && (!pm_int_bank_clk_en[sb] || pm_int_bank_on[sb] &&
                                       pw_int_switch_en[sb] && !pw_int_iso[sb]));

      a_fp_clock_on_write :
      assert property (@(posedge clk) disable iff (!rst_n) (!$past(
          |wb_fp_wr_en[sb*WR_PORTS+:WR_PORTS]
      ) || pm_fp_bank_clk_en[sb]) &&
          (!pm_fp_bank_clk_en[sb] || pm_fp_bank_on[sb] && pw_fp_switch_en[sb] && !pw_fp_iso[sb]));
    end
  endgenerate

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
