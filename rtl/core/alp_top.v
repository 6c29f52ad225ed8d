// Register renaming and physical register file subsystem, top level
module alp_top (
    clk,
    rst_n,
    rn_in_valid,
    rn_in_tid,
    rn_in_slot_valid,
    rn_in_dst_valid,
    rn_in_dst_fp,
    rn_in_dst_lreg,
    rn_in_src_valid,
    rn_in_src_fp,
    rn_in_src_lreg,
    rn_in_move,
    rn_in_zero,
    rn_in_branch,
    rn_in_ready,
    rn_out_valid,
    rn_out_tid,
    rn_out_slot_valid,
    rn_out_src_tag,
    rn_out_src_ready,
    rn_out_dst_valid,
    rn_out_dst_tag,
    rn_out_prev_tag,
    rn_out_elim,
    rn_out_ckpt_valid,
    rn_out_ckpt_id,
    rn_out_credit,
    op_int_valid,
    op_int_tid,
    op_int_retry,
    op_int_opnd_valid,
    op_int_tag,
    op_int_hint,
    op_int_replay,
    op_int_data_valid,
    op_int_data,
    op_fp_valid,
    op_fp_tid,
    op_fp_retry,
    op_fp_opnd_valid,
    op_fp_tag,
    op_fp_hint,
    op_fp_replay,
    op_fp_data_valid,
    op_fp_data,
    wb_int_valid,
    wb_int_tag,
    wb_int_data,
    wb_int_ready,
    wb_fp_valid,
    wb_fp_tag,
    wb_fp_data,
    wb_fp_ready,
    rl_valid,
    rl_commit,
    rl_tid,
    rl_fp,
    rl_lreg,
    rl_tag,
    rl_prev_tag,
    redir_valid,
    redir_kind,
    redir_ckpt,
    br_valid,
    br_ckpt,
    lm_stall,
    pw_int_switch_en,
    pw_int_switch_ack,
    pw_int_iso,
    pw_int_ret,
    pw_fp_switch_en,
    pw_fp_switch_ack,
    pw_fp_iso,
    pw_fp_ret,
    PSEL,
    PENABLE,
    PWRITE,
    PADDR,
    PWDATA,
    PSTRB,
    PPROT,
    PRDATA,
    PREADY,
    PSLVERR,
    irq
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam INT_OPNDS = INT_RD_SLOTS * INT_RD_OPS;
  localparam FP_OPNDS = FP_RD_SLOTS * FP_RD_OPS;
  localparam FP_FILLS = FP_RD_SLOTS * 2;
  localparam PORT_SEL_W = BANK_W + 1;  // {bank, port} of a read port
  localparam MAP_BITS = MAP_ENTRIES * TAG_W;

  input clk;
  input rst_n;

  // RENAME BUS
  input rn_in_valid;
  input [THREAD_W-1:0] rn_in_tid;
  input [RN_WIDTH-1:0] rn_in_slot_valid;
  input [RN_WIDTH-1:0] rn_in_dst_valid;
  input [RN_WIDTH-1:0] rn_in_dst_fp;
  input [RN_WIDTH*LREG_W-1:0] rn_in_dst_lreg;
  input [RN_WIDTH*NUM_SRCS-1:0] rn_in_src_valid;
  input [RN_WIDTH*NUM_SRCS-1:0] rn_in_src_fp;
  input [RN_WIDTH*NUM_SRCS*LREG_W-1:0] rn_in_src_lreg;
  input [RN_WIDTH-1:0] rn_in_move;
  input [RN_WIDTH-1:0] rn_in_zero;
  input [RN_WIDTH-1:0] rn_in_branch;
  output [NUM_THREADS-1:0] rn_in_ready;

  // RENAMED GROUPS
  output rn_out_valid;
  output [THREAD_W-1:0] rn_out_tid;
  output [RN_WIDTH-1:0] rn_out_slot_valid;
  output [RN_WIDTH*NUM_SRCS*TAG_W-1:0] rn_out_src_tag;
  output [RN_WIDTH*NUM_SRCS-1:0] rn_out_src_ready;
  output [RN_WIDTH-1:0] rn_out_dst_valid;
  output [RN_WIDTH*TAG_W-1:0] rn_out_dst_tag;
  output [RN_WIDTH*TAG_W-1:0] rn_out_prev_tag;
  output [RN_WIDTH-1:0] rn_out_elim;
  output [RN_WIDTH-1:0] rn_out_ckpt_valid;
  output [RN_WIDTH*CKPT_W-1:0] rn_out_ckpt_id;
  input rn_out_credit;

  // INTEGER OPERANDS
  input [INT_RD_SLOTS-1:0] op_int_valid;
  input [INT_RD_SLOTS*THREAD_W-1:0] op_int_tid;
  input [INT_RD_SLOTS-1:0] op_int_retry;
  input [INT_OPNDS-1:0] op_int_opnd_valid;
  input [INT_OPNDS*TAG_W-1:0] op_int_tag;
  input [INT_OPNDS*2-1:0] op_int_hint;
  output [INT_RD_SLOTS-1:0] op_int_replay;
  output [INT_OPNDS-1:0] op_int_data_valid;
  output [INT_OPNDS*DATA_W-1:0] op_int_data;

  // FP OPERANDS
  input [FP_RD_SLOTS-1:0] op_fp_valid;
  input [FP_RD_SLOTS*THREAD_W-1:0] op_fp_tid;
  input [FP_RD_SLOTS-1:0] op_fp_retry;
  input [FP_OPNDS-1:0] op_fp_opnd_valid;
  input [FP_OPNDS*TAG_W-1:0] op_fp_tag;
  input [FP_OPNDS*2-1:0] op_fp_hint;
  output [FP_RD_SLOTS-1:0] op_fp_replay;
  output [FP_OPNDS-1:0] op_fp_data_valid;
  output [FP_OPNDS*DATA_W-1:0] op_fp_data;

  // WRITEBACK BUS
  input [INT_WB_PORTS-1:0] wb_int_valid;
  input [INT_WB_PORTS*TAG_W-1:0] wb_int_tag;
  input [INT_WB_PORTS*DATA_W-1:0] wb_int_data;
  output wb_int_ready;
  input [FP_WB_PORTS-1:0] wb_fp_valid;
  input [FP_WB_PORTS*TAG_W-1:0] wb_fp_tag;
  input [FP_WB_PORTS*DATA_W-1:0] wb_fp_data;
  output wb_fp_ready;

  // RELEASE BUS
  input [RL_SLOTS-1:0] rl_valid;
  input [RL_SLOTS-1:0] rl_commit;
  input [RL_SLOTS*THREAD_W-1:0] rl_tid;
  input [RL_SLOTS-1:0] rl_fp;
  input [RL_SLOTS*LREG_W-1:0] rl_lreg;
  input [RL_SLOTS*TAG_W-1:0] rl_tag;
  input [RL_SLOTS*TAG_W-1:0] rl_prev_tag;

  // REDIRECT AND RESOLUTION
  input [NUM_THREADS-1:0] redir_valid;
  input [NUM_THREADS*2-1:0] redir_kind;
  input [NUM_THREADS*CKPT_W-1:0] redir_ckpt;
  input [BR_RESOLVE-1:0] br_valid;
  input [BR_RESOLVE*CKPT_W-1:0] br_ckpt;
  input [NUM_THREADS-1:0] lm_stall;

  // BANK POWER
  output [NUM_BANKS-1:0] pw_int_switch_en;
  input [NUM_BANKS-1:0] pw_int_switch_ack;
  output [NUM_BANKS-1:0] pw_int_iso;
  output [NUM_BANKS-1:0] pw_int_ret;
  output [NUM_BANKS-1:0] pw_fp_switch_en;
  input [NUM_BANKS-1:0] pw_fp_switch_ack;
  output [NUM_BANKS-1:0] pw_fp_iso;
  output [NUM_BANKS-1:0] pw_fp_ret;

  // APB4
  input PSEL;
  input PENABLE;
  input PWRITE;
  input [APB_ADDR_W-1:0] PADDR;
  input [31:0] PWDATA;
  input [3:0] PSTRB;
  input [2:0] PPROT;
  output [31:0] PRDATA;
  output PREADY;
  output PSLVERR;
  output irq;

  // POLICY
  wire cs_move_en;
  wire cs_zero_en;
  wire cs_rc_int_en;
  wire cs_rc_fp_en;
  wire cs_gate_en;
  wire cs_ret_en;
  wire [TAG_W:0] cs_gate_headroom;
  wire [15:0] cs_gate_delay;
  wire [15:0] cs_ret_idle;
  wire [2*FLOOR_W-1:0] cs_int_floor;
  wire [2*FLOOR_W-1:0] cs_fp_floor;
  wire [2*FLOOR_W-1:0] cs_int_floor_lm;
  wire [2*FLOOR_W-1:0] cs_fp_floor_lm;

  // RENAME TO ALLOCATORS
  wire rn_pick_valid;
  wire [THREAD_W-1:0] rn_pick_tid;
  wire rn_pick_take;
  wire [RN_CNT_W-1:0] rn_pick_int_need;
  wire [RN_CNT_W-1:0] rn_pick_fp_need;
  wire [RN_WIDTH-1:0] al_int_cand_valid;
  wire [RN_WIDTH*TAG_W-1:0] al_int_held_tag;
  wire [RN_WIDTH-1:0] al_fp_cand_valid;
  wire [RN_WIDTH*TAG_W-1:0] al_fp_held_tag;
  wire [THREAD_W-1:0] rn_alloc_tid;
  wire [RN_WIDTH-1:0] rn_int_alloc_valid;
  wire [RN_WIDTH*TAG_W-1:0] rn_int_alloc_tag;
  wire [RN_WIDTH-1:0] rn_fp_alloc_valid;
  wire [RN_WIDTH*TAG_W-1:0] rn_fp_alloc_tag;
  wire [RN_WIDTH-1:0] rn_int_share_valid;
  wire [RN_WIDTH*TAG_W-1:0] rn_int_share_tag;
  wire [RN_WIDTH-1:0] rn_fp_share_valid;
  wire [RN_WIDTH*TAG_W-1:0] rn_fp_share_tag;
  wire [RN_WIDTH*NUM_SRCS-1:0] rn_int_use_valid;
  wire [RN_WIDTH*NUM_SRCS*TAG_W-1:0] rn_int_use_tag;
  wire [RN_WIDTH*NUM_SRCS-1:0] rn_fp_use_valid;
  wire [RN_WIDTH*NUM_SRCS*TAG_W-1:0] rn_fp_use_tag;
  wire [RN_CNT_W-1:0] rn_ev_uops;
  wire rn_ev_stall;
  wire rn_err_credit;
  wire rn_err_proto;

  // ALLOCATOR OUTPUTS
  wire [TAG_SPACE*COUNT_W-1:0] al_int_count;
  wire [TAG_SPACE*COUNT_W-1:0] al_fp_count;
  wire [RL_SLOTS-1:0] al_int_free_valid;
  wire [RL_SLOTS*TAG_W-1:0] al_int_free_tag;
  wire [RL_SLOTS-1:0] al_fp_free_valid;
  wire [RL_SLOTS*TAG_W-1:0] al_fp_free_tag;
  wire [TAG_SPACE-1:0] al_int_written;
  wire [TAG_SPACE-1:0] al_fp_written;
  wire [RN_CNT_W-1:0] al_int_short;
  wire [RN_CNT_W-1:0] al_fp_short;
  wire [2*NUM_BANKS-1:0] al_int_bank_spare;
  wire [2*NUM_BANKS-1:0] al_fp_bank_spare;
  wire [CAP_W-1:0] al_int_group_cap;
  wire [CAP_W-1:0] al_fp_group_cap;
  wire [CAP_W-1:0] al_int_gate_cap;
  wire [CAP_W-1:0] al_fp_gate_cap;
  wire [NUM_BANKS-1:0] al_int_held_bank;
  wire [NUM_BANKS-1:0] al_fp_held_bank;
  wire [NUM_BANKS*NUM_THREADS*OCC_W-1:0] al_int_bank_live;
  wire [NUM_BANKS*NUM_THREADS*OCC_W-1:0] al_fp_bank_live;
  wire [NUM_BANKS*OCC_W-1:0] al_int_bank_awaiting;
  wire [NUM_BANKS*OCC_W-1:0] al_fp_bank_awaiting;
  wire [NUM_BANKS-1:0] al_int_offer_bank;
  wire [NUM_BANKS-1:0] al_fp_offer_bank;
  wire al_int_err_underflow;
  wire al_fp_err_underflow;
  wire al_int_err_wfree;
  wire al_fp_err_wfree;

  // CHECKPOINTS
  wire [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_valid;
  wire [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_more;
  wire [CKPT_PER_GROUP*CKPT_W-1:0] ck_avail_id;
  wire [CKPT_PER_GROUP-1:0] rn_ck_reserve;
  wire [CKPT_PER_GROUP-1:0] rn_ck_write;
  wire [CKPT_PER_GROUP*CKPT_W-1:0] rn_ck_write_id;
  wire [THREAD_W-1:0] rn_ck_write_tid;
  wire [CKPT_PER_GROUP*MAP_BITS-1:0] rn_ck_write_map;
  wire [NUM_THREADS-1:0] ck_restore_valid;
  wire [NUM_THREADS*MAP_BITS-1:0] ck_restore_map;
  wire [NUM_THREADS-1:0] ck_walk_busy;
  wire [NUM_THREADS-1:0] ck_walk_valid;
  wire [NUM_THREADS*WALK_STEP_W-1:0] ck_walk_step;
  wire [NUM_THREADS*WALK_RATE*TAG_W-1:0] ck_walk_tag;
  wire [CKPT_W:0] ck_free_count;
  wire [NUM_THREADS*NUM_CKPTS-1:0] ck_thread_live;
  wire ck_err;

  // BANK POWER STATE
  wire [NUM_BANKS-1:0] pm_int_bank_on;
  wire [NUM_BANKS-1:0] pm_fp_bank_on;
  wire [NUM_BANKS-1:0] pm_int_bank_offer;
  wire [NUM_BANKS-1:0] pm_fp_bank_offer;
  wire [NUM_BANKS-1:0] pm_int_bank_clk_en;
  wire [NUM_BANKS-1:0] pm_fp_bank_clk_en;
  wire [NUM_BANKS-1:0] pm_int_bank_waking;
  wire [NUM_BANKS-1:0] pm_fp_bank_waking;
  wire [NUM_BANKS-1:0] pm_int_bank_rd_ok;
  wire [NUM_BANKS-1:0] pm_fp_bank_rd_ok;
  wire [NUM_BANKS-1:0] pm_int_bank_wr_ok;
  wire [NUM_BANKS-1:0] pm_fp_bank_wr_ok;
  wire [NUM_BANKS-1:0] pm_int_bank_closing;
  wire [NUM_BANKS-1:0] pm_fp_bank_closing;
  wire [NUM_BANKS*3-1:0] pm_int_bank_state;
  wire [NUM_BANKS*3-1:0] pm_fp_bank_state;
  wire [EV_W-1:0] pm_ev_gated_int;
  wire [EV_W-1:0] pm_ev_gated_fp;
  wire [EV_W-1:0] pm_ev_ret_int;
  wire [EV_W-1:0] pm_ev_ret_fp;
  wire [EV_W-1:0] pm_ev_wake;


  // OPERAND PATH, INTEGER
  wire [INT_WB_PORTS-1:0] wb_int_wb1_valid;
  wire [INT_WB_PORTS*TAG_W-1:0] wb_int_wb1_tag;
  wire [INT_WB_PORTS*DATA_W-1:0] wb_int_wb1_data;
  wire [NUM_BANKS*WR_PORTS-1:0] wb_int_wr_en;
  wire [NUM_BANKS*WR_PORTS*ENTRY_W-1:0] wb_int_wr_entry;
  wire [NUM_BANKS*WR_PORTS*DATA_W-1:0] wb_int_wr_data;
  wire [INT_OPNDS*TAG_W-1:0] ra_int_wq_tag;
  wire [INT_OPNDS-1:0] wb_int_wq_hit;
  wire [INT_OPNDS*DATA_W-1:0] wb_int_wq_data;
  wire [NUM_BANKS-1:0] wb_int_bank_req;
  wire [INT_OPNDS*TAG_W-1:0] ra_int_rc_tag;
  wire [INT_OPNDS-1:0] rc_int_hit;
  wire [INT_OPNDS*DATA_W-1:0] rc_int_data;
  wire [INT_OPNDS-1:0] ra_int_served_valid;
  wire [INT_OPNDS*TAG_W-1:0] ra_int_served_tag;
  wire [INT_OPNDS-1:0] ra_int_served_cache;
  wire [NUM_BANKS*RD_PORTS-1:0] ra_int_rd_en;
  wire [NUM_BANKS*RD_PORTS*ENTRY_W-1:0] ra_int_rd_entry;
  wire [INT_OPNDS*PORT_SEL_W-1:0] ra_int_opnd_sel;
  wire [INT_OPNDS*DATA_W-1:0] rf_int_opnd_data;
  wire [NUM_BANKS-1:0] ra_int_bank_req;
  wire [FP_FILLS-1:0] ra_int_fill_valid;
  wire [FP_FILLS*TAG_W-1:0] ra_int_fill_tag;
  wire [FP_FILLS*PORT_SEL_W-1:0] ra_int_fill_sel;
  wire [FP_FILLS*DATA_W-1:0] rf_int_fill_data;
  wire [FP_FILLS*THREAD_W-1:0] ra_int_fill_tid;
  wire [FP_RD_SLOTS-1:0] ra_int_fill_first;
  wire rc_int_err_fill;
  wire [EV_W-1:0] ra_int_ev_req;
  wire [EV_W-1:0] ra_int_ev_array;
  wire [EV_W-1:0] ra_int_ev_bypass;
  wire [EV_W-1:0] ra_int_ev_cache;
  wire [EV_W-1:0] ra_int_ev_queue;
  wire [EV_W-1:0] ra_int_ev_replay;
  wire ra_int_err_novalue;

  // OPERAND PATH, FP
  wire [FP_WB_PORTS-1:0] wb_fp_wb1_valid;
  wire [FP_WB_PORTS*TAG_W-1:0] wb_fp_wb1_tag;
  wire [FP_WB_PORTS*DATA_W-1:0] wb_fp_wb1_data;
  wire [NUM_BANKS*WR_PORTS-1:0] wb_fp_wr_en;
  wire [NUM_BANKS*WR_PORTS*ENTRY_W-1:0] wb_fp_wr_entry;
  wire [NUM_BANKS*WR_PORTS*DATA_W-1:0] wb_fp_wr_data;
  wire [FP_OPNDS*TAG_W-1:0] ra_fp_wq_tag;
  wire [FP_OPNDS-1:0] wb_fp_wq_hit;
  wire [FP_OPNDS*DATA_W-1:0] wb_fp_wq_data;
  wire [NUM_BANKS-1:0] wb_fp_bank_req;
  wire [FP_OPNDS*TAG_W-1:0] ra_fp_rc_tag;
  wire [FP_OPNDS-1:0] rc_fp_hit;
  wire [FP_OPNDS*DATA_W-1:0] rc_fp_data;
  wire [FP_OPNDS-1:0] ra_fp_served_valid;
  wire [FP_OPNDS*TAG_W-1:0] ra_fp_served_tag;
  wire [FP_OPNDS-1:0] ra_fp_served_cache;
  wire [NUM_BANKS*RD_PORTS-1:0] ra_fp_rd_en;
  wire [NUM_BANKS*RD_PORTS*ENTRY_W-1:0] ra_fp_rd_entry;
  wire [FP_OPNDS*PORT_SEL_W-1:0] ra_fp_opnd_sel;
  wire [FP_OPNDS*DATA_W-1:0] rf_fp_opnd_data;
  wire [NUM_BANKS-1:0] ra_fp_bank_req;
  wire [FP_FILLS-1:0] ra_fp_fill_valid;
  wire [FP_FILLS*TAG_W-1:0] ra_fp_fill_tag;
  wire [FP_FILLS*PORT_SEL_W-1:0] ra_fp_fill_sel;
  wire [FP_FILLS*DATA_W-1:0] rf_fp_fill_data;
  wire [FP_FILLS*THREAD_W-1:0] ra_fp_fill_tid;
  wire [FP_RD_SLOTS-1:0] ra_fp_fill_first;
  wire rc_fp_err_fill;
  wire [EV_W-1:0] ra_fp_ev_req;
  wire [EV_W-1:0] ra_fp_ev_array;
  wire [EV_W-1:0] ra_fp_ev_bypass;
  wire [EV_W-1:0] ra_fp_ev_cache;
  wire [EV_W-1:0] ra_fp_ev_queue;
  wire [EV_W-1:0] ra_fp_ev_replay;
  wire ra_fp_err_novalue;

  // COUNTERS AND ERRORS
  wire [NUM_EVENTS*EV_W-1:0] cs_ev_count;
  wire [NUM_ERRS-2:0] cs_err_set;  // FILL_SLOT comes from the caches

  // RENAME
  alp_rename u_rename (
      .clk               (clk),
      .rst_n             (rst_n),
      .rn_in_valid       (rn_in_valid),
      .rn_in_tid         (rn_in_tid),
      .rn_in_slot_valid  (rn_in_slot_valid),
      .rn_in_dst_valid   (rn_in_dst_valid),
      .rn_in_dst_fp      (rn_in_dst_fp),
      .rn_in_dst_lreg    (rn_in_dst_lreg),
      .rn_in_src_valid   (rn_in_src_valid),
      .rn_in_src_fp      (rn_in_src_fp),
      .rn_in_src_lreg    (rn_in_src_lreg),
      .rn_in_move        (rn_in_move),
      .rn_in_zero        (rn_in_zero),
      .rn_in_branch      (rn_in_branch),
      .rn_in_ready       (rn_in_ready),
      .rn_out_valid      (rn_out_valid),
      .rn_out_tid        (rn_out_tid),
      .rn_out_slot_valid (rn_out_slot_valid),
      .rn_out_src_tag    (rn_out_src_tag),
      .rn_out_src_ready  (rn_out_src_ready),
      .rn_out_dst_valid  (rn_out_dst_valid),
      .rn_out_dst_tag    (rn_out_dst_tag),
      .rn_out_prev_tag   (rn_out_prev_tag),
      .rn_out_elim       (rn_out_elim),
      .rn_out_ckpt_valid (rn_out_ckpt_valid),
      .rn_out_ckpt_id    (rn_out_ckpt_id),
      .rn_out_credit     (rn_out_credit),
      .cs_move_en        (cs_move_en),
      .cs_zero_en        (cs_zero_en),
      .rn_pick_valid     (rn_pick_valid),
      .rn_pick_tid       (rn_pick_tid),
      .rn_pick_take      (rn_pick_take),
      .rn_pick_int_need  (rn_pick_int_need),
      .rn_pick_fp_need   (rn_pick_fp_need),
      .al_int_cand_valid (al_int_cand_valid),
      .al_int_held_tag   (al_int_held_tag),
      .al_fp_cand_valid  (al_fp_cand_valid),
      .al_fp_held_tag    (al_fp_held_tag),
      .rn_alloc_tid      (rn_alloc_tid),
      .rn_int_alloc_valid(rn_int_alloc_valid),
      .rn_int_alloc_tag  (rn_int_alloc_tag),
      .rn_fp_alloc_valid (rn_fp_alloc_valid),
      .rn_fp_alloc_tag   (rn_fp_alloc_tag),
      .rn_int_share_valid(rn_int_share_valid),
      .rn_int_share_tag  (rn_int_share_tag),
      .rn_fp_share_valid (rn_fp_share_valid),
      .rn_fp_share_tag   (rn_fp_share_tag),
      .al_int_count      (al_int_count),
      .al_fp_count       (al_fp_count),
      .al_int_written    (al_int_written),
      .al_fp_written     (al_fp_written),
      .wb_int_valid      (wb_int_valid),
      .wb_int_ready      (wb_int_ready),
      .wb_int_acc_tag    (wb_int_tag),
      .wb_fp_valid       (wb_fp_valid),
      .wb_fp_ready       (wb_fp_ready),
      .wb_fp_acc_tag     (wb_fp_tag),
      .ck_avail_valid    (ck_avail_valid),
      .ck_avail_more     (ck_avail_more),
      .ck_avail_id       (ck_avail_id),
      .rn_ck_reserve     (rn_ck_reserve),
      .rn_ck_write       (rn_ck_write),
      .rn_ck_write_id    (rn_ck_write_id),
      .rn_ck_write_tid   (rn_ck_write_tid),
      .rn_ck_write_map   (rn_ck_write_map),
      .ck_restore_valid  (ck_restore_valid),
      .ck_restore_map    (ck_restore_map),
      .ck_walk_busy      (ck_walk_busy),
      .ck_walk_valid     (ck_walk_valid),
      .ck_walk_step      (ck_walk_step),
      .ck_walk_tag       (ck_walk_tag),
      .redir_valid       (redir_valid),
      .redir_kind        (redir_kind),
      .redir_ckpt        (redir_ckpt),
      .ck_thread_live    (ck_thread_live),
      .rn_int_use_valid  (rn_int_use_valid),
      .rn_int_use_tag    (rn_int_use_tag),
      .rn_fp_use_valid   (rn_fp_use_valid),
      .rn_fp_use_tag     (rn_fp_use_tag),
      .rn_ev_uops        (rn_ev_uops),
      .rn_ev_stall       (rn_ev_stall),
      .rn_err_credit     (rn_err_credit),
      .rn_err_proto      (rn_err_proto)
  );

  // CHECKPOINTS AND COMMIT MAPS
  alp_ckpt u_ckpt (
      .clk             (clk),
      .rst_n           (rst_n),
      .rn_ck_tid       (rn_pick_tid),
      .ck_avail_valid  (ck_avail_valid),
      .ck_avail_more   (ck_avail_more),
      .ck_avail_id     (ck_avail_id),
      .rn_ck_reserve   (rn_ck_reserve),
      .rn_ck_write     (rn_ck_write),
      .rn_ck_write_id  (rn_ck_write_id),
      .rn_ck_write_tid (rn_ck_write_tid),
      .rn_ck_write_map (rn_ck_write_map),
      .redir_valid     (redir_valid),
      .redir_kind      (redir_kind),
      .redir_ckpt      (redir_ckpt),
      .br_valid        (br_valid),
      .br_ckpt         (br_ckpt),
      .rl_valid        (rl_valid),
      .rl_commit       (rl_commit),
      .rl_tid          (rl_tid),
      .rl_fp           (rl_fp),
      .rl_lreg         (rl_lreg),
      .rl_tag          (rl_tag),
      .ck_restore_valid(ck_restore_valid),
      .ck_restore_map  (ck_restore_map),
      .ck_walk_busy    (ck_walk_busy),
      .ck_walk_valid   (ck_walk_valid),
      .ck_walk_step    (ck_walk_step),
      .ck_walk_tag     (ck_walk_tag),
      .ck_free_count   (ck_free_count),
      .ck_thread_live  (ck_thread_live),
      .ck_err          (ck_err)
  );

  // ALLOCATORS
  alp_alloc #(
      .IS_FP(0)
  ) u_alloc_int (
      .clk             (clk),
      .rst_n           (rst_n),
      .rn_pick_valid   (rn_pick_valid),
      .rn_pick_tid     (rn_pick_tid),
      .rn_pick_need    (rn_pick_int_need),
      .rn_pick_take    (rn_pick_take),
      .al_cand_valid   (al_int_cand_valid),
      .al_cand_tag     (),
      .al_held_tag     (al_int_held_tag),
      .rn_alloc_tid    (rn_alloc_tid),
      .rn_alloc_valid  (rn_int_alloc_valid),
      .rn_alloc_tag    (rn_int_alloc_tag),
      .rn_share_valid  (rn_int_share_valid),
      .rn_share_tag    (rn_int_share_tag),
      .redir_valid     (redir_valid),
      .redir_kind      (redir_kind),
      .redir_ckpt      (redir_ckpt),
      .ck_thread_live  (ck_thread_live),
      .rl_valid        (rl_valid),
      .rl_commit       (rl_commit),
      .rl_fp           (rl_fp),
      .rl_tag          (rl_tag),
      .rl_prev_tag     (rl_prev_tag),
      .wb_valid        (wb_int_valid),
      .wb_ready        (wb_int_ready),
      .wb_acc_tag      (wb_int_tag),
      .pm_bank_on      (pm_int_bank_offer),
      .pm_bank_waking  (pm_int_bank_waking),
      .al_count        (al_int_count),
      .al_free_valid   (al_int_free_valid),
      .al_free_tag     (al_int_free_tag),
      .al_written      (al_int_written),
      .al_short        (al_int_short),
      .al_group_cap    (al_int_group_cap),
      .al_gate_cap     (al_int_gate_cap),
      .al_bank_spare   (al_int_bank_spare),
      .al_held_bank    (al_int_held_bank),
      .al_bank_live    (al_int_bank_live),
      .al_bank_awaiting(al_int_bank_awaiting),
      .al_offer_bank   (al_int_offer_bank),
      .al_err_underflow(al_int_err_underflow),
      .al_err_wfree    (al_int_err_wfree)
  );

  alp_alloc #(
      .IS_FP(1)
  ) u_alloc_fp (
      .clk             (clk),
      .rst_n           (rst_n),
      .rn_pick_valid   (rn_pick_valid),
      .rn_pick_tid     (rn_pick_tid),
      .rn_pick_need    (rn_pick_fp_need),
      .rn_pick_take    (rn_pick_take),
      .al_cand_valid   (al_fp_cand_valid),
      .al_cand_tag     (),
      .al_held_tag     (al_fp_held_tag),
      .rn_alloc_tid    (rn_alloc_tid),
      .rn_alloc_valid  (rn_fp_alloc_valid),
      .rn_alloc_tag    (rn_fp_alloc_tag),
      .rn_share_valid  (rn_fp_share_valid),
      .rn_share_tag    (rn_fp_share_tag),
      .redir_valid     (redir_valid),
      .redir_kind      (redir_kind),
      .redir_ckpt      (redir_ckpt),
      .ck_thread_live  (ck_thread_live),
      .rl_valid        (rl_valid),
      .rl_commit       (rl_commit),
      .rl_fp           (rl_fp),
      .rl_tag          (rl_tag),
      .rl_prev_tag     (rl_prev_tag),
      .wb_valid        (wb_fp_valid),
      .wb_ready        (wb_fp_ready),
      .wb_acc_tag      (wb_fp_tag),
      .pm_bank_on      (pm_fp_bank_offer),
      .pm_bank_waking  (pm_fp_bank_waking),
      .al_count        (al_fp_count),
      .al_free_valid   (al_fp_free_valid),
      .al_free_tag     (al_fp_free_tag),
      .al_written      (al_fp_written),
      .al_short        (al_fp_short),
      .al_group_cap    (al_fp_group_cap),
      .al_gate_cap     (al_fp_gate_cap),
      .al_bank_spare   (al_fp_bank_spare),
      .al_held_bank    (al_fp_held_bank),
      .al_bank_live    (al_fp_bank_live),
      .al_bank_awaiting(al_fp_bank_awaiting),
      .al_offer_bank   (al_fp_offer_bank),
      .al_err_underflow(al_fp_err_underflow),
      .al_err_wfree    (al_fp_err_wfree)
  );

  // WRITEBACK BUFFERS
  alp_wbuf #(
      .IS_FP(0)
  ) u_wbuf_int (
      .clk             (clk),
      .rst_n           (rst_n),
      .wb_valid        (wb_int_valid),
      .wb_tag          (wb_int_tag),
      .wb_data         (wb_int_data),
      .wb_ready        (wb_int_ready),
      .wb_wb1_valid    (wb_int_wb1_valid),
      .wb_wb1_tag      (wb_int_wb1_tag),
      .wb_wb1_data     (wb_int_wb1_data),
      .wb_wr_en        (wb_int_wr_en),
      .wb_wr_entry     (wb_int_wr_entry),
      .wb_wr_data      (wb_int_wr_data),
      .ra_wq_tag       (ra_int_wq_tag),
      .wb_wq_hit       (wb_int_wq_hit),
      .wb_wq_data      (wb_int_wq_data),
      .al_free_valid   (al_int_free_valid),
      .al_free_tag     (al_int_free_tag),
      .al_bank_awaiting(al_int_bank_awaiting),
      .pm_bank_wr_ok   (pm_int_bank_wr_ok),
      .pm_bank_closing (pm_int_bank_closing),
      .wb_bank_req     (wb_int_bank_req)
  );

  alp_wbuf #(
      .IS_FP(1)
  ) u_wbuf_fp (
      .clk             (clk),
      .rst_n           (rst_n),
      .wb_valid        (wb_fp_valid),
      .wb_tag          (wb_fp_tag),
      .wb_data         (wb_fp_data),
      .wb_ready        (wb_fp_ready),
      .wb_wb1_valid    (wb_fp_wb1_valid),
      .wb_wb1_tag      (wb_fp_wb1_tag),
      .wb_wb1_data     (wb_fp_wb1_data),
      .wb_wr_en        (wb_fp_wr_en),
      .wb_wr_entry     (wb_fp_wr_entry),
      .wb_wr_data      (wb_fp_wr_data),
      .ra_wq_tag       (ra_fp_wq_tag),
      .wb_wq_hit       (wb_fp_wq_hit),
      .wb_wq_data      (wb_fp_wq_data),
      .al_free_valid   (al_fp_free_valid),
      .al_free_tag     (al_fp_free_tag),
      .al_bank_awaiting(al_fp_bank_awaiting),
      .pm_bank_wr_ok   (pm_fp_bank_wr_ok),
      .pm_bank_closing (pm_fp_bank_closing),
      .wb_bank_req     (wb_fp_bank_req)
  );

  // REGISTER ARRAYS
  alp_regfile #(
      .IS_FP(0)
  ) u_regfile_int (
      .clk           (clk),
      .rst_n         (rst_n),
      .wb_wr_en      (wb_int_wr_en),
      .wb_wr_entry   (wb_int_wr_entry),
      .wb_wr_data    (wb_int_wr_data),
      .ra_rd_en      (ra_int_rd_en),
      .ra_rd_entry   (ra_int_rd_entry),
      .ra_opnd_sel   (ra_int_opnd_sel),
      .rf_opnd_data  (rf_int_opnd_data),
      .ra_fill_sel   (ra_int_fill_sel),
      .rf_fill_data  (rf_int_fill_data),
      .pm_bank_on    (pm_int_bank_on),
      .pm_bank_clk_en(pm_int_bank_clk_en),
      .pm_switch_ack (pw_int_switch_ack),
      .pm_iso        (pw_int_iso)
  );

  alp_regfile #(
      .IS_FP(1)
  ) u_regfile_fp (
      .clk           (clk),
      .rst_n         (rst_n),
      .wb_wr_en      (wb_fp_wr_en),
      .wb_wr_entry   (wb_fp_wr_entry),
      .wb_wr_data    (wb_fp_wr_data),
      .ra_rd_en      (ra_fp_rd_en),
      .ra_rd_entry   (ra_fp_rd_entry),
      .ra_opnd_sel   (ra_fp_opnd_sel),
      .rf_opnd_data  (rf_fp_opnd_data),
      .ra_fill_sel   (ra_fp_fill_sel),
      .rf_fill_data  (rf_fp_fill_data),
      .pm_bank_on    (pm_fp_bank_on),
      .pm_bank_clk_en(pm_fp_bank_clk_en),
      .pm_switch_ack (pw_fp_switch_ack),
      .pm_iso        (pw_fp_iso)
  );

  // REGISTER CACHES
  alp_rcache #(
      .IS_FP(0)
  ) u_rcache_int (
      .clk            (clk),
      .rst_n          (rst_n),
      .cs_rc_en       (cs_rc_int_en),
      .ra_rc_tag      (ra_int_rc_tag),
      .rc_hit         (rc_int_hit),
      .rc_data        (rc_int_data),
      .ra_served_valid(ra_int_served_valid),
      .ra_served_tag  (ra_int_served_tag),
      .ra_served_cache(ra_int_served_cache),
      .wb_tag         (wb_int_tag),
      .wb_wb1_valid   (wb_int_wb1_valid),
      .wb_wb1_tag     (wb_int_wb1_tag),
      .wb_wb1_data    (wb_int_wb1_data),
      .rn_use_valid   (rn_int_use_valid),
      .rn_use_tag     (rn_int_use_tag),
      .rn_alloc_valid (rn_int_alloc_valid),
      .rn_alloc_tag   (rn_int_alloc_tag),
      .al_free_valid  (al_int_free_valid),
      .al_free_tag    (al_int_free_tag),
      .ra_fill_valid  (ra_int_fill_valid),
      .ra_fill_tag    (ra_int_fill_tag),
      .ra_fill_data   (rf_int_fill_data),
      .ra_fill_tid    (ra_int_fill_tid),
      .ra_fill_first  (ra_int_fill_first),
      .redir_valid    (redir_valid),
      .redir_kind     (redir_kind),
      .redir_ckpt     (redir_ckpt),
      .ck_thread_live (ck_thread_live),
      .rc_err_fill    (rc_int_err_fill)
  );

  alp_rcache #(
      .IS_FP(1)
  ) u_rcache_fp (
      .clk            (clk),
      .rst_n          (rst_n),
      .cs_rc_en       (cs_rc_fp_en),
      .ra_rc_tag      (ra_fp_rc_tag),
      .rc_hit         (rc_fp_hit),
      .rc_data        (rc_fp_data),
      .ra_served_valid(ra_fp_served_valid),
      .ra_served_tag  (ra_fp_served_tag),
      .ra_served_cache(ra_fp_served_cache),
      .wb_tag         (wb_fp_tag),
      .wb_wb1_valid   (wb_fp_wb1_valid),
      .wb_wb1_tag     (wb_fp_wb1_tag),
      .wb_wb1_data    (wb_fp_wb1_data),
      .rn_use_valid   (rn_fp_use_valid),
      .rn_use_tag     (rn_fp_use_tag),
      .rn_alloc_valid (rn_fp_alloc_valid),
      .rn_alloc_tag   (rn_fp_alloc_tag),
      .al_free_valid  (al_fp_free_valid),
      .al_free_tag    (al_fp_free_tag),
      .ra_fill_valid  (ra_fp_fill_valid),
      .ra_fill_tag    (ra_fp_fill_tag),
      .ra_fill_data   (rf_fp_fill_data),
      .ra_fill_tid    (ra_fp_fill_tid),
      .ra_fill_first  (ra_fp_fill_first),
      .redir_valid    (redir_valid),
      .redir_kind     (redir_kind),
      .redir_ckpt     (redir_ckpt),
      .ck_thread_live (ck_thread_live),
      .rc_err_fill    (rc_fp_err_fill)
  );

  // READ-PORT ARBITERS
  alp_rdarb #(
      .IS_FP(0)
  ) u_rdarb_int (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_valid       (op_int_valid),
      .op_tid         (op_int_tid),
      .op_retry       (op_int_retry),
      .op_opnd_valid  (op_int_opnd_valid),
      .op_tag         (op_int_tag),
      .op_hint        (op_int_hint),
      .op_replay      (op_int_replay),
      .op_data_valid  (op_int_data_valid),
      .op_data        (op_int_data),
      .wb_valid       (wb_int_valid),
      .wb_ready       (wb_int_ready),
      .wb_acc_tag     (wb_int_tag),
      .wb_wb1_valid   (wb_int_wb1_valid),
      .wb_wb1_tag     (wb_int_wb1_tag),
      .wb_wb1_data    (wb_int_wb1_data),
      .ra_rc_tag      (ra_int_rc_tag),
      .rc_hit         (rc_int_hit),
      .rc_data        (rc_int_data),
      .ra_served_valid(ra_int_served_valid),
      .ra_served_tag  (ra_int_served_tag),
      .ra_served_cache(ra_int_served_cache),
      .ra_wq_tag      (ra_int_wq_tag),
      .wb_wq_hit      (wb_int_wq_hit),
      .wb_wq_data     (wb_int_wq_data),
      .ra_rd_en       (ra_int_rd_en),
      .ra_rd_entry    (ra_int_rd_entry),
      .ra_opnd_sel    (ra_int_opnd_sel),
      .rf_opnd_data   (rf_int_opnd_data),
      .pm_bank_rd_ok  (pm_int_bank_rd_ok),
      .ra_bank_req    (ra_int_bank_req),
      .ra_fill_valid  (ra_int_fill_valid),
      .ra_fill_tag    (ra_int_fill_tag),
      .ra_fill_sel    (ra_int_fill_sel),
      .ra_fill_tid    (ra_int_fill_tid),
      .ra_fill_first  (ra_int_fill_first),
      .redir_valid    (redir_valid),
      .redir_kind     (redir_kind),
      .redir_ckpt     (redir_ckpt),
      .ck_thread_live (ck_thread_live),
      .al_free_valid  (al_int_free_valid),
      .al_free_tag    (al_int_free_tag),
      .al_written     (al_int_written),
      .ra_ev_req      (ra_int_ev_req),
      .ra_ev_array    (ra_int_ev_array),
      .ra_ev_bypass   (ra_int_ev_bypass),
      .ra_ev_cache    (ra_int_ev_cache),
      .ra_ev_queue    (ra_int_ev_queue),
      .ra_ev_replay   (ra_int_ev_replay),
      .ra_err_novalue (ra_int_err_novalue)
  );

  alp_rdarb #(
      .IS_FP(1)
  ) u_rdarb_fp (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_valid       (op_fp_valid),
      .op_tid         (op_fp_tid),
      .op_retry       (op_fp_retry),
      .op_opnd_valid  (op_fp_opnd_valid),
      .op_tag         (op_fp_tag),
      .op_hint        (op_fp_hint),
      .op_replay      (op_fp_replay),
      .op_data_valid  (op_fp_data_valid),
      .op_data        (op_fp_data),
      .wb_valid       (wb_fp_valid),
      .wb_ready       (wb_fp_ready),
      .wb_acc_tag     (wb_fp_tag),
      .wb_wb1_valid   (wb_fp_wb1_valid),
      .wb_wb1_tag     (wb_fp_wb1_tag),
      .wb_wb1_data    (wb_fp_wb1_data),
      .ra_rc_tag      (ra_fp_rc_tag),
      .rc_hit         (rc_fp_hit),
      .rc_data        (rc_fp_data),
      .ra_served_valid(ra_fp_served_valid),
      .ra_served_tag  (ra_fp_served_tag),
      .ra_served_cache(ra_fp_served_cache),
      .ra_wq_tag      (ra_fp_wq_tag),
      .wb_wq_hit      (wb_fp_wq_hit),
      .wb_wq_data     (wb_fp_wq_data),
      .ra_rd_en       (ra_fp_rd_en),
      .ra_rd_entry    (ra_fp_rd_entry),
      .ra_opnd_sel    (ra_fp_opnd_sel),
      .rf_opnd_data   (rf_fp_opnd_data),
      .pm_bank_rd_ok  (pm_fp_bank_rd_ok),
      .ra_bank_req    (ra_fp_bank_req),
      .ra_fill_valid  (ra_fp_fill_valid),
      .ra_fill_tag    (ra_fp_fill_tag),
      .ra_fill_sel    (ra_fp_fill_sel),
      .ra_fill_tid    (ra_fp_fill_tid),
      .ra_fill_first  (ra_fp_fill_first),
      .redir_valid    (redir_valid),
      .redir_kind     (redir_kind),
      .redir_ckpt     (redir_ckpt),
      .ck_thread_live (ck_thread_live),
      .al_free_valid  (al_fp_free_valid),
      .al_free_tag    (al_fp_free_tag),
      .al_written     (al_fp_written),
      .ra_ev_req      (ra_fp_ev_req),
      .ra_ev_array    (ra_fp_ev_array),
      .ra_ev_bypass   (ra_fp_ev_bypass),
      .ra_ev_cache    (ra_fp_ev_cache),
      .ra_ev_queue    (ra_fp_ev_queue),
      .ra_ev_replay   (ra_fp_ev_replay),
      .ra_err_novalue (ra_fp_err_novalue)
  );

  // BANK POWER
  alp_pwrmgr u_pwrmgr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .al_int_bank_live    (al_int_bank_live),
      .al_int_bank_awaiting(al_int_bank_awaiting),
      .al_int_offer_bank   (al_int_offer_bank),
      .al_int_short        (al_int_short),
      .al_int_group_cap    (al_int_group_cap),
      .al_int_held_bank    (al_int_held_bank),
      .al_int_gate_cap     (al_int_gate_cap),
      .al_int_bank_spare   (al_int_bank_spare),
      .rn_int_alloc_valid  (rn_int_alloc_valid),
      .rn_int_alloc_tag    (rn_int_alloc_tag),
      .wb_int_valid        (wb_int_valid),
      .wb_int_ready        (wb_int_ready),
      .wb_int_tag          (wb_int_tag),
      .wb_int_wb1_valid    (wb_int_wb1_valid),
      .wb_int_wb1_tag      (wb_int_wb1_tag),
      .wb_int_bank_req     (wb_int_bank_req),
      .wb_int_wr_en        (wb_int_wr_en),
      .ra_int_rd_en        (ra_int_rd_en),
      .ra_int_bank_req     (ra_int_bank_req),
      .pw_int_switch_ack   (pw_int_switch_ack),
      .al_fp_bank_live     (al_fp_bank_live),
      .al_fp_bank_awaiting (al_fp_bank_awaiting),
      .al_fp_offer_bank    (al_fp_offer_bank),
      .al_fp_short         (al_fp_short),
      .al_fp_group_cap     (al_fp_group_cap),
      .al_fp_held_bank     (al_fp_held_bank),
      .al_fp_gate_cap      (al_fp_gate_cap),
      .al_fp_bank_spare    (al_fp_bank_spare),
      .rn_fp_alloc_valid   (rn_fp_alloc_valid),
      .rn_fp_alloc_tag     (rn_fp_alloc_tag),
      .wb_fp_valid         (wb_fp_valid),
      .wb_fp_ready         (wb_fp_ready),
      .wb_fp_tag           (wb_fp_tag),
      .wb_fp_wb1_valid     (wb_fp_wb1_valid),
      .wb_fp_wb1_tag       (wb_fp_wb1_tag),
      .wb_fp_bank_req      (wb_fp_bank_req),
      .wb_fp_wr_en         (wb_fp_wr_en),
      .ra_fp_rd_en         (ra_fp_rd_en),
      .ra_fp_bank_req      (ra_fp_bank_req),
      .pw_fp_switch_ack    (pw_fp_switch_ack),
      .cs_gate_en          (cs_gate_en),
      .cs_ret_en           (cs_ret_en),
      .cs_gate_headroom    (cs_gate_headroom),
      .cs_gate_delay       (cs_gate_delay),
      .cs_ret_idle         (cs_ret_idle),
      .cs_int_floor        (cs_int_floor),
      .cs_fp_floor         (cs_fp_floor),
      .cs_int_floor_lm     (cs_int_floor_lm),
      .cs_fp_floor_lm      (cs_fp_floor_lm),
      .lm_stall            (lm_stall),
      .pw_int_switch_en    (pw_int_switch_en),
      .pw_int_iso          (pw_int_iso),
      .pw_int_ret          (pw_int_ret),
      .pm_int_bank_on      (pm_int_bank_on),
      .pm_int_bank_offer   (pm_int_bank_offer),
      .pm_int_bank_waking  (pm_int_bank_waking),
      .pm_int_bank_rd_ok   (pm_int_bank_rd_ok),
      .pm_int_bank_wr_ok   (pm_int_bank_wr_ok),
      .pm_int_bank_closing (pm_int_bank_closing),
      .pm_int_bank_state   (pm_int_bank_state),
      .pm_int_bank_clk_en  (pm_int_bank_clk_en),
      .pw_fp_switch_en     (pw_fp_switch_en),
      .pw_fp_iso           (pw_fp_iso),
      .pw_fp_ret           (pw_fp_ret),
      .pm_fp_bank_on       (pm_fp_bank_on),
      .pm_fp_bank_offer    (pm_fp_bank_offer),
      .pm_fp_bank_waking   (pm_fp_bank_waking),
      .pm_fp_bank_rd_ok    (pm_fp_bank_rd_ok),
      .pm_fp_bank_wr_ok    (pm_fp_bank_wr_ok),
      .pm_fp_bank_closing  (pm_fp_bank_closing),
      .pm_fp_bank_state    (pm_fp_bank_state),
      .pm_fp_bank_clk_en   (pm_fp_bank_clk_en),
      .pm_ev_gated_int     (pm_ev_gated_int),
      .pm_ev_gated_fp      (pm_ev_gated_fp),
      .pm_ev_ret_int       (pm_ev_ret_int),
      .pm_ev_ret_fp        (pm_ev_ret_fp),
      .pm_ev_wake          (pm_ev_wake)
  );

  // EVENT AND ERROR COLLECTION
  assign cs_ev_count[EV_RENAMED*EV_W+:EV_W] = {{(EV_W - RN_CNT_W) {1'b0}}, rn_ev_uops};
  assign cs_ev_count[EV_RN_STALL*EV_W+:EV_W] = {{(EV_W - 1) {1'b0}}, rn_ev_stall};
  assign cs_ev_count[EV_REQ_INT*EV_W+:EV_W] = ra_int_ev_req;
  assign cs_ev_count[EV_REQ_FP*EV_W+:EV_W] = ra_fp_ev_req;
  assign cs_ev_count[EV_ARRAY_INT*EV_W+:EV_W] = ra_int_ev_array;
  assign cs_ev_count[EV_ARRAY_FP*EV_W+:EV_W] = ra_fp_ev_array;
  assign cs_ev_count[EV_BYPASS_INT*EV_W+:EV_W] = ra_int_ev_bypass;
  assign cs_ev_count[EV_BYPASS_FP*EV_W+:EV_W] = ra_fp_ev_bypass;
  assign cs_ev_count[EV_CACHE_INT*EV_W+:EV_W] = ra_int_ev_cache;
  assign cs_ev_count[EV_CACHE_FP*EV_W+:EV_W] = ra_fp_ev_cache;
  assign cs_ev_count[EV_QUEUE_INT*EV_W+:EV_W] = ra_int_ev_queue;
  assign cs_ev_count[EV_QUEUE_FP*EV_W+:EV_W] = ra_fp_ev_queue;
  assign cs_ev_count[EV_REPLAY_INT*EV_W+:EV_W] = ra_int_ev_replay;
  assign cs_ev_count[EV_REPLAY_FP*EV_W+:EV_W] = ra_fp_ev_replay;
  assign cs_ev_count[EV_GATED_INT*EV_W+:EV_W] = pm_ev_gated_int;
  assign cs_ev_count[EV_GATED_FP*EV_W+:EV_W] = pm_ev_gated_fp;
  assign cs_ev_count[EV_RET_INT*EV_W+:EV_W] = pm_ev_ret_int;
  assign cs_ev_count[EV_RET_FP*EV_W+:EV_W] = pm_ev_ret_fp;
  assign cs_ev_count[EV_WAKE*EV_W+:EV_W] = pm_ev_wake;

  assign cs_err_set[ERR_UNDERFLOW_INT] = al_int_err_underflow;
  assign cs_err_set[ERR_UNDERFLOW_FP] = al_fp_err_underflow;
  assign cs_err_set[ERR_WFREE_INT] = al_int_err_wfree;
  assign cs_err_set[ERR_WFREE_FP] = al_fp_err_wfree;
  assign cs_err_set[ERR_NOVALUE_INT] = ra_int_err_novalue;
  assign cs_err_set[ERR_NOVALUE_FP] = ra_fp_err_novalue;
  assign cs_err_set[ERR_CKPT] = ck_err;
  assign cs_err_set[ERR_CREDIT] = rn_err_credit;
  assign cs_err_set[ERR_RENAME] = rn_err_proto;

  // CONTROL AND COUNTERS
  alp_csr u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .PSEL             (PSEL),
      .PENABLE          (PENABLE),
      .PWRITE           (PWRITE),
      .PADDR            (PADDR),
      .PWDATA           (PWDATA),
      .PSTRB            (PSTRB),
      .PPROT            (PPROT),
      .PRDATA           (PRDATA),
      .PREADY           (PREADY),
      .PSLVERR          (PSLVERR),
      .cs_move_en       (cs_move_en),
      .cs_zero_en       (cs_zero_en),
      .cs_rc_int_en     (cs_rc_int_en),
      .cs_rc_fp_en      (cs_rc_fp_en),
      .cs_gate_en       (cs_gate_en),
      .cs_ret_en        (cs_ret_en),
      .cs_gate_headroom (cs_gate_headroom),
      .cs_gate_delay    (cs_gate_delay),
      .cs_ret_idle      (cs_ret_idle),
      .cs_int_floor     (cs_int_floor),
      .cs_fp_floor      (cs_fp_floor),
      .cs_int_floor_lm  (cs_int_floor_lm),
      .cs_fp_floor_lm   (cs_fp_floor_lm),
      .pm_int_bank_state(pm_int_bank_state),
      .pm_fp_bank_state (pm_fp_bank_state),
      .ck_free_count    (ck_free_count),
      .cs_ev_count      (cs_ev_count),
      .cs_err_set       (cs_err_set),
      .rc_int_err_fill  (rc_int_err_fill),
      .rc_fp_err_fill   (rc_fp_err_fill),
      .irq              (irq)
  );

endmodule
