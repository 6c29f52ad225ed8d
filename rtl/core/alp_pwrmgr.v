// Bank power manager of both register files.
module alp_pwrmgr (
    clk,
    rst_n,
    al_int_bank_live,
    al_int_bank_awaiting,
    al_int_offer_bank,
    al_int_held_bank,
    al_int_short,
    al_int_group_cap,
    al_int_gate_cap,
    al_int_bank_spare,
    rn_int_alloc_valid,
    rn_int_alloc_tag,
    wb_int_valid,
    wb_int_ready,
    wb_int_tag,
    wb_int_wb1_valid,
    wb_int_wb1_tag,
    wb_int_bank_req,
    wb_int_wr_en,
    ra_int_rd_en,
    ra_int_bank_req,
    pw_int_switch_ack,
    al_fp_bank_live,
    al_fp_bank_awaiting,
    al_fp_offer_bank,
    al_fp_held_bank,
    al_fp_short,
    al_fp_group_cap,
    al_fp_gate_cap,
    al_fp_bank_spare,
    rn_fp_alloc_valid,
    rn_fp_alloc_tag,
    wb_fp_valid,
    wb_fp_ready,
    wb_fp_tag,
    wb_fp_wb1_valid,
    wb_fp_wb1_tag,
    wb_fp_bank_req,
    wb_fp_wr_en,
    ra_fp_rd_en,
    ra_fp_bank_req,
    pw_fp_switch_ack,
    cs_gate_en,
    cs_ret_en,
    cs_gate_headroom,
    cs_gate_delay,
    cs_ret_idle,
    cs_int_floor,
    cs_fp_floor,
    cs_int_floor_lm,
    cs_fp_floor_lm,
    lm_stall,
    pw_int_switch_en,
    pw_int_iso,
    pw_int_ret,
    pm_int_bank_on,
    pm_int_bank_offer,
    pm_int_bank_waking,
    pm_int_bank_rd_ok,
    pm_int_bank_wr_ok,
    pm_int_bank_closing,
    pm_int_bank_state,
    pm_int_bank_clk_en,
    pw_fp_switch_en,
    pw_fp_iso,
    pw_fp_ret,
    pm_fp_bank_on,
    pm_fp_bank_offer,
    pm_fp_bank_waking,
    pm_fp_bank_rd_ok,
    pm_fp_bank_wr_ok,
    pm_fp_bank_closing,
    pm_fp_bank_state,
    pm_fp_bank_clk_en,
    pm_ev_gated_int,
    pm_ev_gated_fp,
    pm_ev_ret_int,
    pm_ev_ret_fp,
    pm_ev_wake
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // INTEGER FILE INPUTS
  input [NUM_BANKS*NUM_THREADS*OCC_W-1:0] al_int_bank_live;
  input [NUM_BANKS*OCC_W-1:0] al_int_bank_awaiting;
  input [NUM_BANKS-1:0] al_int_offer_bank;
  input [NUM_BANKS-1:0] al_int_held_bank;
  input [RN_CNT_W-1:0] al_int_short;
  input [CAP_W-1:0] al_int_group_cap;
  input [CAP_W-1:0] al_int_gate_cap;
  input [2*NUM_BANKS-1:0] al_int_bank_spare;
  input [RN_WIDTH-1:0] rn_int_alloc_valid;
  input [RN_WIDTH*TAG_W-1:0] rn_int_alloc_tag;
  input [INT_WB_PORTS-1:0] wb_int_valid;
  input wb_int_ready;  // writeback buffer flop
  input [INT_WB_PORTS*TAG_W-1:0] wb_int_tag;
  input [INT_WB_PORTS-1:0] wb_int_wb1_valid;
  input [INT_WB_PORTS*TAG_W-1:0] wb_int_wb1_tag;
  input [NUM_BANKS-1:0] wb_int_bank_req;
  input [NUM_BANKS*WR_PORTS-1:0] wb_int_wr_en;
  input [NUM_BANKS*RD_PORTS-1:0] ra_int_rd_en;
  input [NUM_BANKS-1:0] ra_int_bank_req;
  input [NUM_BANKS-1:0] pw_int_switch_ack;

  // FP FILE INPUTS
  input [NUM_BANKS*NUM_THREADS*OCC_W-1:0] al_fp_bank_live;
  input [NUM_BANKS*OCC_W-1:0] al_fp_bank_awaiting;
  input [NUM_BANKS-1:0] al_fp_offer_bank;
  input [NUM_BANKS-1:0] al_fp_held_bank;
  input [RN_CNT_W-1:0] al_fp_short;
  input [CAP_W-1:0] al_fp_group_cap;
  input [CAP_W-1:0] al_fp_gate_cap;
  input [2*NUM_BANKS-1:0] al_fp_bank_spare;
  input [RN_WIDTH-1:0] rn_fp_alloc_valid;
  input [RN_WIDTH*TAG_W-1:0] rn_fp_alloc_tag;
  input [FP_WB_PORTS-1:0] wb_fp_valid;
  input wb_fp_ready;  // writeback buffer flop
  input [FP_WB_PORTS*TAG_W-1:0] wb_fp_tag;
  input [FP_WB_PORTS-1:0] wb_fp_wb1_valid;
  input [FP_WB_PORTS*TAG_W-1:0] wb_fp_wb1_tag;
  input [NUM_BANKS-1:0] wb_fp_bank_req;
  input [NUM_BANKS*WR_PORTS-1:0] wb_fp_wr_en;
  input [NUM_BANKS*RD_PORTS-1:0] ra_fp_rd_en;
  input [NUM_BANKS-1:0] ra_fp_bank_req;
  input [NUM_BANKS-1:0] pw_fp_switch_ack;

  // POLICY
  input cs_gate_en;
  input cs_ret_en;
  input [TAG_W:0] cs_gate_headroom;
  input [15:0] cs_gate_delay;
  input [15:0] cs_ret_idle;
  input [2*FLOOR_W-1:0] cs_int_floor;  // {wake, gate}
  input [2*FLOOR_W-1:0] cs_fp_floor;
  input [2*FLOOR_W-1:0] cs_int_floor_lm;
  input [2*FLOOR_W-1:0] cs_fp_floor_lm;
  input [NUM_THREADS-1:0] lm_stall;

  // INTEGER FILE OUTPUTS
  output [NUM_BANKS-1:0] pw_int_switch_en;
  output [NUM_BANKS-1:0] pw_int_iso;
  output [NUM_BANKS-1:0] pw_int_ret;
  output [NUM_BANKS-1:0] pm_int_bank_on;
  output [NUM_BANKS-1:0] pm_int_bank_offer;
  output [NUM_BANKS-1:0] pm_int_bank_waking;
  output [NUM_BANKS-1:0] pm_int_bank_rd_ok;
  output [NUM_BANKS-1:0] pm_int_bank_wr_ok;
  output [NUM_BANKS-1:0] pm_int_bank_closing;
  output [NUM_BANKS*3-1:0] pm_int_bank_state;
  output [NUM_BANKS-1:0] pm_int_bank_clk_en;

  // FP FILE OUTPUTS
  output [NUM_BANKS-1:0] pw_fp_switch_en;
  output [NUM_BANKS-1:0] pw_fp_iso;
  output [NUM_BANKS-1:0] pw_fp_ret;
  output [NUM_BANKS-1:0] pm_fp_bank_on;
  output [NUM_BANKS-1:0] pm_fp_bank_offer;
  output [NUM_BANKS-1:0] pm_fp_bank_waking;
  output [NUM_BANKS-1:0] pm_fp_bank_rd_ok;
  output [NUM_BANKS-1:0] pm_fp_bank_wr_ok;
  output [NUM_BANKS-1:0] pm_fp_bank_closing;
  output [NUM_BANKS*3-1:0] pm_fp_bank_state;
  output [NUM_BANKS-1:0] pm_fp_bank_clk_en;

  // EVENTS
  output [EV_W-1:0] pm_ev_gated_int;
  output [EV_W-1:0] pm_ev_gated_fp;
  output [EV_W-1:0] pm_ev_ret_int;
  output [EV_W-1:0] pm_ev_ret_fp;
  output [EV_W-1:0] pm_ev_wake;

  // ACCEPTED WRITEBACKS
  wire [INT_WB_PORTS-1:0] wb_int_acc_valid = wb_int_valid & {INT_WB_PORTS{wb_int_ready}};
  wire [FP_WB_PORTS-1:0] wb_fp_acc_valid = wb_fp_valid & {FP_WB_PORTS{wb_fp_ready}};

  // LONG-MISS STALL
  reg [NUM_THREADS-1:0] stall_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= {NUM_THREADS{1'b0}};
    end else begin
      stall_q <= lm_stall;
    end
  end

  // RETENTION IDLE THRESHOLD
  // Taken a cycle after the control register, so the idle compare and the
  // retention decision behind it start from flops. The reset value is never
  // seen, because no bank is on in the first cycles after reset.
  reg [15:0] ret_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_idle_q <= {16{1'b1}};
    end else begin
      ret_idle_q <= cs_ret_idle;
    end
  end

  wire [EV_W-1:0] wake_int;
  wire [EV_W-1:0] wake_fp;

  // INTEGER FILE
  alp_pwrmgr_file #(
      .IS_FP(0)
  ) u_file_int (
      .clk             (clk),
      .rst_n           (rst_n),
      .al_bank_live    (al_int_bank_live),
      .al_bank_awaiting(al_int_bank_awaiting),
      .al_offer_bank   (al_int_offer_bank),
      .al_held_bank    (al_int_held_bank),
      .al_short        (al_int_short),
      .al_group_cap    (al_int_group_cap),
      .al_gate_cap     (al_int_gate_cap),
      .al_bank_spare   (al_int_bank_spare),
      .rn_alloc_valid  (rn_int_alloc_valid),
      .rn_alloc_tag    (rn_int_alloc_tag),
      .wb_acc_valid    (wb_int_acc_valid),
      .wb_acc_tag      (wb_int_tag),
      .wb_wb1_valid    (wb_int_wb1_valid),
      .wb_wb1_tag      (wb_int_wb1_tag),
      .wb_bank_req     (wb_int_bank_req),
      .wb_wr_en        (wb_int_wr_en),
      .ra_rd_en        (ra_int_rd_en),
      .ra_bank_req     (ra_int_bank_req),
      .pw_switch_ack   (pw_int_switch_ack),
      .cs_gate_en      (cs_gate_en),
      .cs_ret_en       (cs_ret_en),
      .cs_gate_headroom(cs_gate_headroom),
      .cs_gate_delay   (cs_gate_delay),
      .cs_ret_idle     (ret_idle_q),
      .cs_floor        (cs_int_floor),
      .cs_floor_lm     (cs_int_floor_lm),
      .pm_stall        (stall_q),
      .pw_switch_en    (pw_int_switch_en),
      .pw_iso          (pw_int_iso),
      .pw_ret          (pw_int_ret),
      .pm_bank_on      (pm_int_bank_on),
      .pm_bank_offer   (pm_int_bank_offer),
      .pm_bank_waking  (pm_int_bank_waking),
      .pm_bank_rd_ok   (pm_int_bank_rd_ok),
      .pm_bank_wr_ok   (pm_int_bank_wr_ok),
      .pm_bank_closing (pm_int_bank_closing),
      .pm_bank_state   (pm_int_bank_state),
      .pm_bank_clk_en  (pm_int_bank_clk_en),
      .pm_ev_gated     (pm_ev_gated_int),
      .pm_ev_ret       (pm_ev_ret_int),
      .pm_ev_wake      (wake_int)
  );

  // FP FILE
  alp_pwrmgr_file #(
      .IS_FP(1)
  ) u_file_fp (
      .clk             (clk),
      .rst_n           (rst_n),
      .al_bank_live    (al_fp_bank_live),
      .al_bank_awaiting(al_fp_bank_awaiting),
      .al_offer_bank   (al_fp_offer_bank),
      .al_held_bank    (al_fp_held_bank),
      .al_short        (al_fp_short),
      .al_group_cap    (al_fp_group_cap),
      .al_gate_cap     (al_fp_gate_cap),
      .al_bank_spare   (al_fp_bank_spare),
      .rn_alloc_valid  (rn_fp_alloc_valid),
      .rn_alloc_tag    (rn_fp_alloc_tag),
      .wb_acc_valid    (wb_fp_acc_valid),
      .wb_acc_tag      (wb_fp_tag),
      .wb_wb1_valid    (wb_fp_wb1_valid),
      .wb_wb1_tag      (wb_fp_wb1_tag),
      .wb_bank_req     (wb_fp_bank_req),
      .wb_wr_en        (wb_fp_wr_en),
      .ra_rd_en        (ra_fp_rd_en),
      .ra_bank_req     (ra_fp_bank_req),
      .pw_switch_ack   (pw_fp_switch_ack),
      .cs_gate_en      (cs_gate_en),
      .cs_ret_en       (cs_ret_en),
      .cs_gate_headroom(cs_gate_headroom),
      .cs_gate_delay   (cs_gate_delay),
      .cs_ret_idle     (ret_idle_q),
      .cs_floor        (cs_fp_floor),
      .cs_floor_lm     (cs_fp_floor_lm),
      .pm_stall        (stall_q),
      .pw_switch_en    (pw_fp_switch_en),
      .pw_iso          (pw_fp_iso),
      .pw_ret          (pw_fp_ret),
      .pm_bank_on      (pm_fp_bank_on),
      .pm_bank_offer   (pm_fp_bank_offer),
      .pm_bank_waking  (pm_fp_bank_waking),
      .pm_bank_rd_ok   (pm_fp_bank_rd_ok),
      .pm_bank_wr_ok   (pm_fp_bank_wr_ok),
      .pm_bank_closing (pm_fp_bank_closing),
      .pm_bank_state   (pm_fp_bank_state),
      .pm_bank_clk_en  (pm_fp_bank_clk_en),
      .pm_ev_gated     (pm_ev_gated_fp),
      .pm_ev_ret       (pm_ev_ret_fp),
      .pm_ev_wake      (wake_fp)
  );

  assign pm_ev_wake = wake_int + wake_fp;

endmodule
