// Reset from unknown state on the synthesized small-build netlist.
`timescale 1ns / 1ps
module alp_gate_reset_tb;

  localparam RESET_CYCLES = 8;
  localparam CHECK_CYCLES = 32;

  `include "alp_cfg.vh"

  localparam REG_WORDS = 16;  // 0x000 to 0x03C
  localparam [APB_ADDR_W-1:0] COUNTER_BASE = 'h100;

  localparam INT_OPNDS = INT_RD_SLOTS * INT_RD_OPS;
  localparam FP_OPNDS = FP_RD_SLOTS * FP_RD_OPS;

  reg clk;
  reg rst_n;
  integer cycle;
  integer errors;
  integer checks;
  integer reads;
  integer word;
  reg skip_reset;
  reg apb_sel;
  reg apb_enable;
  reg [APB_ADDR_W-1:0] apb_addr;

  // OUTPUTS
  wire [NUM_THREADS-1:0] rn_in_ready;
  wire rn_out_valid;
  wire [RN_WIDTH-1:0] rn_out_slot_valid;
  wire [RN_WIDTH-1:0] rn_out_dst_valid;
  wire [RN_WIDTH-1:0] rn_out_ckpt_valid;
  wire [INT_RD_SLOTS-1:0] op_int_replay;
  wire [INT_OPNDS-1:0] op_int_data_valid;
  wire [FP_RD_SLOTS-1:0] op_fp_replay;
  wire [FP_OPNDS-1:0] op_fp_data_valid;
  wire wb_int_ready;
  wire wb_fp_ready;
  wire [NUM_BANKS-1:0] pw_int_switch_en;
  wire [NUM_BANKS-1:0] pw_int_iso;
  wire [NUM_BANKS-1:0] pw_int_ret;
  wire [NUM_BANKS-1:0] pw_fp_switch_en;
  wire [NUM_BANKS-1:0] pw_fp_iso;
  wire [NUM_BANKS-1:0] pw_fp_ret;
  wire [31:0] PRDATA;
  wire PREADY;
  wire PSLVERR;
  wire irq;

  // Every input but the clock and reset is held low, and the power switch
  // acknowledges follow the enables as a switch that settles at once.
  alp_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rn_in_valid(1'b0),
      .rn_in_tid({THREAD_W{1'b0}}),
      .rn_in_slot_valid({RN_WIDTH{1'b0}}),
      .rn_in_dst_valid({RN_WIDTH{1'b0}}),
      .rn_in_dst_fp({RN_WIDTH{1'b0}}),
      .rn_in_dst_lreg({RN_WIDTH * LREG_W{1'b0}}),
      .rn_in_src_valid({RN_WIDTH * NUM_SRCS{1'b0}}),
      .rn_in_src_fp({RN_WIDTH * NUM_SRCS{1'b0}}),
      .rn_in_src_lreg({RN_WIDTH * NUM_SRCS * LREG_W{1'b0}}),
      .rn_in_move({RN_WIDTH{1'b0}}),
      .rn_in_zero({RN_WIDTH{1'b0}}),
      .rn_in_branch({RN_WIDTH{1'b0}}),
      .rn_out_credit(1'b0),
      .op_int_valid({INT_RD_SLOTS{1'b0}}),
      .op_int_tid({INT_RD_SLOTS * THREAD_W{1'b0}}),
      .op_int_retry({INT_RD_SLOTS{1'b0}}),
      .op_int_opnd_valid({INT_OPNDS{1'b0}}),
      .op_int_tag({INT_OPNDS * TAG_W{1'b0}}),
      .op_int_hint({INT_OPNDS * 2{1'b0}}),
      .op_fp_valid({FP_RD_SLOTS{1'b0}}),
      .op_fp_tid({FP_RD_SLOTS * THREAD_W{1'b0}}),
      .op_fp_retry({FP_RD_SLOTS{1'b0}}),
      .op_fp_opnd_valid({FP_OPNDS{1'b0}}),
      .op_fp_tag({FP_OPNDS * TAG_W{1'b0}}),
      .op_fp_hint({FP_OPNDS * 2{1'b0}}),
      .wb_int_valid({INT_WB_PORTS{1'b0}}),
      .wb_int_tag({INT_WB_PORTS * TAG_W{1'b0}}),
      .wb_int_data({INT_WB_PORTS * DATA_W{1'b0}}),
      .wb_fp_valid({FP_WB_PORTS{1'b0}}),
      .wb_fp_tag({FP_WB_PORTS * TAG_W{1'b0}}),
      .wb_fp_data({FP_WB_PORTS * DATA_W{1'b0}}),
      .rl_valid({RL_SLOTS{1'b0}}),
      .rl_commit({RL_SLOTS{1'b0}}),
      .rl_tid({RL_SLOTS * THREAD_W{1'b0}}),
      .rl_fp({RL_SLOTS{1'b0}}),
      .rl_lreg({RL_SLOTS * LREG_W{1'b0}}),
      .rl_tag({RL_SLOTS * TAG_W{1'b0}}),
      .rl_prev_tag({RL_SLOTS * TAG_W{1'b0}}),
      .redir_valid({NUM_THREADS{1'b0}}),
      .redir_kind({NUM_THREADS * 2{1'b0}}),
      .redir_ckpt({NUM_THREADS * CKPT_W{1'b0}}),
      .br_valid({BR_RESOLVE{1'b0}}),
      .br_ckpt({BR_RESOLVE * CKPT_W{1'b0}}),
      .lm_stall({NUM_THREADS{1'b0}}),
      .pw_int_switch_ack(pw_int_switch_en),
      .pw_fp_switch_ack(pw_fp_switch_en),
      .PSEL(apb_sel),
      .PENABLE(apb_enable),
      .PWRITE(1'b0),
      .PADDR(apb_addr),
      .PWDATA({32{1'b0}}),
      .PSTRB({4{1'b0}}),
      .PPROT({3{1'b0}}),
      .rn_in_ready(rn_in_ready),
      .rn_out_valid(rn_out_valid),
      .rn_out_slot_valid(rn_out_slot_valid),
      .rn_out_dst_valid(rn_out_dst_valid),
      .rn_out_ckpt_valid(rn_out_ckpt_valid),
      .op_int_replay(op_int_replay),
      .op_int_data_valid(op_int_data_valid),
      .op_fp_replay(op_fp_replay),
      .op_fp_data_valid(op_fp_data_valid),
      .wb_int_ready(wb_int_ready),
      .wb_fp_ready(wb_fp_ready),
      .pw_int_switch_en(pw_int_switch_en),
      .pw_int_iso(pw_int_iso),
      .pw_int_ret(pw_int_ret),
      .pw_fp_switch_en(pw_fp_switch_en),
      .pw_fp_iso(pw_fp_iso),
      .pw_fp_ret(pw_fp_ret),
      .PRDATA(PRDATA),
      .PREADY(PREADY),
      .PSLVERR(PSLVERR),
      .irq(irq)
  );

  // CLOCK
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // CHECK
  task check_known;
    input [8*24-1:0] name;
    input known;
    begin
      checks = checks + 1;
      if (!known) begin
        $display("ERROR cycle %0d: %0s is unknown", cycle, name);
        errors = errors + 1;
      end
    end
  endtask

  // One read, setup phase then access phase. A register that keeps an
  // unknown value from before reset shows only here when it steers no
  // output within the check cycles (a floor, an enable or a threshold).
  task read_register;
    input [APB_ADDR_W-1:0] address;
    begin
      apb_addr = address;
      apb_sel = 1'b1;
      apb_enable = 1'b0;
      @(negedge clk);
      apb_enable = 1'b1;
      #0.1;
      reads  = reads + 1;
      checks = checks + 1;
      if ((^PRDATA === 1'bx) || (^{PREADY, PSLVERR} === 1'bx)) begin
        $display("ERROR read of 0x%03h: PRDATA 0x%08h, PREADY %b, PSLVERR %b", address, PRDATA,
                 PREADY, PSLVERR);
        errors = errors + 1;
      end
      @(negedge clk);
      apb_sel = 1'b0;
      apb_enable = 1'b0;
    end
  endtask

  // +no_reset keeps reset released from the start, so the same checks must
  // fail on a netlist whose state is still unknown.
  initial begin
    errors = 0;
    checks = 0;
    reads = 0;
    apb_sel = 1'b0;
    apb_enable = 1'b0;
    apb_addr = {APB_ADDR_W{1'b0}};
    skip_reset = $test$plusargs("no_reset");
    rst_n = skip_reset;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("rn_in_ready", ^rn_in_ready !== 1'bx);
      check_known("rn_out_valid", ^rn_out_valid !== 1'bx);
      check_known("rn_out_slot_valid", ^rn_out_slot_valid !== 1'bx);
      check_known("rn_out_dst_valid", ^rn_out_dst_valid !== 1'bx);
      check_known("rn_out_ckpt_valid", ^rn_out_ckpt_valid !== 1'bx);
      check_known("op_int_replay", ^op_int_replay !== 1'bx);
      check_known("op_int_data_valid", ^op_int_data_valid !== 1'bx);
      check_known("op_fp_replay", ^op_fp_replay !== 1'bx);
      check_known("op_fp_data_valid", ^op_fp_data_valid !== 1'bx);
      check_known("wb_int_ready", ^wb_int_ready !== 1'bx);
      check_known("wb_fp_ready", ^wb_fp_ready !== 1'bx);
      check_known("pw_int_switch_en", ^pw_int_switch_en !== 1'bx);
      check_known("pw_int_iso", ^pw_int_iso !== 1'bx);
      check_known("pw_int_ret", ^pw_int_ret !== 1'bx);
      check_known("pw_fp_switch_en", ^pw_fp_switch_en !== 1'bx);
      check_known("pw_fp_iso", ^pw_fp_iso !== 1'bx);
      check_known("pw_fp_ret", ^pw_fp_ret !== 1'bx);
      check_known("PREADY", ^PREADY !== 1'bx);
      check_known("PSLVERR", ^PSLVERR !== 1'bx);
      check_known("irq", ^irq !== 1'bx);
    end

    // REGISTER READS
    for (word = 0; word < REG_WORDS; word = word + 1) read_register(word * 4);
    for (word = 0; word < NUM_EVENTS; word = word + 1) read_register(COUNTER_BASE + word * 4);

    if (errors == 0) begin
      $display(
          "PASS gate_reset_small: %0d output checks known over %0d cycles and %0d register reads",
          checks, CHECK_CYCLES, reads);
    end else begin
      $error("FAIL gate_reset_small: %0d of %0d output checks unknown%0s", errors, checks,
             skip_reset ? " without reset" : "");
    end
    $finish;
  end

endmodule
