// Proof wrapper of the read-port arbiter with one tracked micro-op.
module alp_rdarb_formal (
    clk,
    op_valid,
    op_tid,
    op_retry,
    op_opnd_valid,
    op_tag,
    op_hint,
    wb_acc_valid,
    wb_acc_tag,
    wb_wb1_valid,
    wb_wb1_tag,
    wb_wb1_data,
    rc_hit,
    rc_data,
    wb_wq_hit,
    wb_wq_data,
    rf_opnd_data,
    pm_bank_rd_ok,
    al_free_valid,
    al_free_tag,
    al_written,
    track_arm
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam SLOTS = IS_FP ? FP_RD_SLOTS : INT_RD_SLOTS;
  localparam OPS = IS_FP ? FP_RD_OPS : INT_RD_OPS;
  localparam OPNDS = SLOTS * OPS;
  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam PORTS = NUM_BANKS * RD_PORTS;
  localparam FP_FILLS = FP_RD_SLOTS * 2;
  localparam PORT_SEL_W = BANK_W + 1;
  localparam SLOT_W = SLOTS > 1 ? $clog2(SLOTS) : 1;
  localparam ROT_STEPS = SLOTS | 1;
  // Attempts at most, the first included, from the interface bounds
  localparam ATTEMPT_BOUND = IS_FP ? 2 * ROT_STEPS + 1 : ROT_STEPS + 1;

  input clk;
  input [SLOTS-1:0] op_valid;
  input [SLOTS*THREAD_W-1:0] op_tid;
  input [SLOTS-1:0] op_retry;
  input [OPNDS-1:0] op_opnd_valid;
  input [OPNDS*TAG_W-1:0] op_tag;
  input [OPNDS*2-1:0] op_hint;
  input [WB_PORTS-1:0] wb_acc_valid;
  input [WB_PORTS*TAG_W-1:0] wb_acc_tag;
  input [WB_PORTS-1:0] wb_wb1_valid;
  input [WB_PORTS*TAG_W-1:0] wb_wb1_tag;
  input [WB_PORTS*DATA_W-1:0] wb_wb1_data;
  input [OPNDS-1:0] rc_hit;
  input [OPNDS*DATA_W-1:0] rc_data;
  input [OPNDS-1:0] wb_wq_hit;
  input [OPNDS*DATA_W-1:0] wb_wq_data;
  input [OPNDS*DATA_W-1:0] rf_opnd_data;
  input [NUM_BANKS-1:0] pm_bank_rd_ok;
  input [RL_SLOTS-1:0] al_free_valid;
  input [RL_SLOTS*TAG_W-1:0] al_free_tag;
  input [TAG_SPACE-1:0] al_written;
  input track_arm;  // a first attempt with this high is tracked

  // RESET
  // Reset is held in the first cycle only. Data flops of the unit start from
  // any value.
  reg init = 1'b1;

  always @(posedge clk) init <= 1'b0;

  wire rst_n = !init;

  // UNIT
  wire [SLOTS-1:0] op_replay;
  wire [OPNDS-1:0] op_data_valid;
  wire [OPNDS*DATA_W-1:0] op_data;
  wire [OPNDS*TAG_W-1:0] ra_rc_tag;
  wire [OPNDS-1:0] ra_served_valid;
  wire [OPNDS*TAG_W-1:0] ra_served_tag;
  wire [OPNDS-1:0] ra_served_cache;
  wire [OPNDS*TAG_W-1:0] ra_wq_tag;
  wire [PORTS-1:0] ra_rd_en;
  wire [PORTS*ENTRY_W-1:0] ra_rd_entry;
  wire [OPNDS*PORT_SEL_W-1:0] ra_opnd_sel;
  wire [NUM_BANKS-1:0] ra_bank_req;
  wire [FP_FILLS-1:0] ra_fill_valid;
  wire [FP_FILLS*TAG_W-1:0] ra_fill_tag;
  wire [FP_FILLS*PORT_SEL_W-1:0] ra_fill_sel;
  wire [FP_FILLS*THREAD_W-1:0] ra_fill_tid;
  wire [FP_RD_SLOTS-1:0] ra_fill_first;
  wire [EV_W-1:0] ra_ev_req;
  wire [EV_W-1:0] ra_ev_array;
  wire [EV_W-1:0] ra_ev_bypass;
  wire [EV_W-1:0] ra_ev_cache;
  wire [EV_W-1:0] ra_ev_queue;
  wire [EV_W-1:0] ra_ev_replay;
  wire ra_err_novalue;

  alp_rdarb #(
      .IS_FP(IS_FP)
  ) u_rdarb (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_valid       (op_valid),
      .op_tid         (op_tid),
      .op_retry       (op_retry),
      .op_opnd_valid  (op_opnd_valid),
      .op_tag         (op_tag),
      .op_hint        (op_hint),
      .op_replay      (op_replay),
      .op_data_valid  (op_data_valid),
      .op_data        (op_data),
      .wb_valid       (wb_acc_valid),
      .wb_ready       (1'b1),
      .wb_acc_tag     (wb_acc_tag),
      .wb_wb1_valid   (wb_wb1_valid),
      .wb_wb1_tag     (wb_wb1_tag),
      .wb_wb1_data    (wb_wb1_data),
      .ra_rc_tag      (ra_rc_tag),
      .rc_hit         (rc_hit),
      .rc_data        (rc_data),
      .ra_served_valid(ra_served_valid),
      .ra_served_tag  (ra_served_tag),
      .ra_served_cache(ra_served_cache),
      .ra_wq_tag      (ra_wq_tag),
      .wb_wq_hit      (wb_wq_hit),
      .wb_wq_data     (wb_wq_data),
      .ra_rd_en       (ra_rd_en),
      .ra_rd_entry    (ra_rd_entry),
      .ra_opnd_sel    (ra_opnd_sel),
      .rf_opnd_data   (rf_opnd_data),
      .pm_bank_rd_ok  (pm_bank_rd_ok),
      .ra_bank_req    (ra_bank_req),
      .ra_fill_valid  (ra_fill_valid),
      .ra_fill_tag    (ra_fill_tag),
      .ra_fill_sel    (ra_fill_sel),
      .ra_fill_tid    (ra_fill_tid),
      .ra_fill_first  (ra_fill_first),
      .redir_valid    ({NUM_THREADS{1'b0}}),
      .redir_kind     ({(NUM_THREADS * 2) {1'b0}}),
      .redir_ckpt     ({(NUM_THREADS * CKPT_W) {1'b0}}),
      .ck_thread_live ({(NUM_THREADS * NUM_CKPTS) {1'b0}}),
      .al_free_valid  (al_free_valid),
      .al_free_tag    (al_free_tag),
      .al_written     (al_written),
      .ra_ev_req      (ra_ev_req),
      .ra_ev_array    (ra_ev_array),
      .ra_ev_bypass   (ra_ev_bypass),
      .ra_ev_cache    (ra_ev_cache),
      .ra_ev_queue    (ra_ev_queue),
      .ra_ev_replay   (ra_ev_replay),
      .ra_err_novalue (ra_err_novalue)
  );

  // TRACKED SLOT
  // A flop that keeps its value and has no reset holds an arbitrary constant
  reg [SLOT_W-1:0] track_slot;

  always @(posedge clk) track_slot <= track_slot;

  always @* assume (track_slot < SLOTS);

  // Slot view of the inputs
  reg slot_valid;
  reg slot_retry;
  reg [OPS-1:0] slot_opnd;
  reg [OPS*TAG_W-1:0] slot_tag;
  reg [OPS*2-1:0] slot_hint;
  reg slot_replay;
  integer s;

  always @* begin
    slot_valid = 1'b0;
    slot_retry = 1'b0;
    slot_opnd = '0;
    slot_tag = '0;
    slot_hint = '0;
    slot_replay = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (track_slot == s) begin
        slot_valid = op_valid[s];
        slot_retry = op_retry[s];
        slot_opnd = op_opnd_valid[s*OPS+:OPS];
        slot_tag = op_tag[s*OPS*TAG_W+:OPS*TAG_W];
        slot_hint = op_hint[s*OPS*2+:OPS*2];
        slot_replay = op_replay[s];
      end
    end
  end

  // TRACKER
  // The tracked micro-op is presented in cycles a, a+2, a+4 and so on until
  // it is not replayed. Its attempt count is kept here.
  reg [3:0] attempts;
  reg [1:0] phase;  // 1: attempt in R0, 2: its R1, 0: idle
  reg [OPS-1:0] track_opnd;
  reg [OPS*TAG_W-1:0] track_tag;
  reg [OPS*2-1:0] track_hint;
  reg [OPS-1:0] filled;  // operands filled into the cache by the last attempt

  wire start = phase == 2'd0 && track_arm && slot_valid && !slot_retry;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= 2'd0;
      attempts <= 4'd0;
    end else if (start) begin
      phase <= 2'd2;
      attempts <= 4'd1;
      track_opnd <= slot_opnd;
      track_tag <= slot_tag;
      track_hint <= slot_hint;
    end else if (phase == 2'd2) begin
      phase <= slot_replay ? 2'd1 : 2'd0;
    end else if (phase == 2'd1) begin
      phase <= 2'd2;
      attempts <= attempts + 4'd1;
    end
  end

  // Fills of the tracked slot in the R1 of an attempt, by operand
  reg [OPS-1:0] fill_now;
  integer lane;
  integer kl;

  always @* begin
    fill_now = '0;
    for (lane = 0; lane < FP_FILLS; lane = lane + 1) begin
      for (kl = 0; kl < OPS; kl = kl + 1) begin
        if (ra_fill_valid[lane] && lane / 2 == track_slot && track_opnd[kl] &&
            ra_fill_tag[lane*TAG_W+:TAG_W] == track_tag[kl*TAG_W+:TAG_W]) begin
          fill_now[kl] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) filled <= '0;
    else if (phase == 2'd2) filled <= fill_now;
  end

  // ISSUE AND UNIT CONTRACT
  // A first attempt names no bus hint and no reserved hint. Each retry is
  // the same micro-op in the same slot, with its banks readable and none of
  // its registers freed in its R0 or R1. The FP cache keeps the fills of the
  // attempt before until the retry.
  reg [NUM_BANKS-1:0] track_banks;
  reg track_freed;
  integer k;
  integer r;

  always @* begin
    track_banks = '0;
    track_freed = 1'b0;
    for (k = 0; k < OPS; k = k + 1) begin
      if (track_opnd[k] && track_hint[k*2+:2] != 2'd2 && track_tag[k*TAG_W+:TAG_W] != ZERO_TAG) begin
        track_banks[track_tag[k*TAG_W+ENTRY_W+:BANK_W]] = 1'b1;
      end
      for (r = 0; r < RL_SLOTS; r = r + 1) begin
        if (al_free_valid[r] && track_opnd[k] && al_free_tag[r*TAG_W+:TAG_W] == track_tag[k*TAG_W+:TAG_W]) begin
          track_freed = 1'b1;
        end
      end
    end
  end

  integer kc;
  integer sc;

  always @* begin
    kc = 0;
    sc = 0;
    if (rst_n && start) begin
      for (kc = 0; kc < OPS; kc = kc + 1) begin
        assume (!slot_opnd[kc] || (slot_hint[kc*2+:2] != 2'd1 && slot_hint[kc*2+:2] != 2'd3));
      end
    end
    if (rst_n && phase == 2'd1) begin
      assume (slot_valid && slot_retry);
      assume (slot_opnd == track_opnd);
      assume (slot_tag == track_tag);
      assume (slot_hint == track_hint);
    end
    if (rst_n && phase != 2'd0) begin
      assume ((track_banks & ~pm_bank_rd_ok) == '0 || phase == 2'd2);
      assume (!track_freed);
    end
    if (rst_n && phase == 2'd1) begin
      for (sc = 0; sc < SLOTS; sc = sc + 1) begin
        for (kc = 0; kc < OPS; kc = kc + 1) begin
          if (track_slot == sc && filled[kc]) assume (rc_hit[sc*OPS+kc]);
        end
      end
    end
  end

  // The first attempt also needs its banks readable
  integer kf;
  integer rf;

  always @* begin
    kf = 0;
    rf = 0;
    if (rst_n && start) begin
      for (kf = 0; kf < OPS; kf = kf + 1) begin
        if (slot_opnd[kf] && slot_hint[kf*2+:2] != 2'd2 && slot_tag[kf*TAG_W+:TAG_W] != ZERO_TAG) begin
          assume (pm_bank_rd_ok[slot_tag[kf*TAG_W+ENTRY_W+:BANK_W]]);
        end
        for (rf = 0; rf < RL_SLOTS; rf = rf + 1) begin
          assume (!(al_free_valid[rf] && slot_opnd[kf] && al_free_tag[rf*TAG_W+:TAG_W] == slot_tag[kf*TAG_W+:TAG_W]));
        end
      end
    end
  end

  // BOUNDED RETRY
  // The attempt at the bound is never replayed.
  always @* begin
    if (rst_n) a_retry_bounded: assert (phase != 2'd2 || attempts < ATTEMPT_BOUND || !slot_replay);
  end

endmodule
