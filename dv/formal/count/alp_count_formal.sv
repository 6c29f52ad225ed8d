// Proof wrapper of rename's count check with one tracked register
module alp_count_formal (
    clk,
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
    rn_out_credit,
    cs_move_en,
    cs_zero_en,
    al_int_cand_valid,
    al_int_cand_tag,
    al_fp_cand_valid,
    al_fp_cand_tag,
    al_int_count,
    al_fp_count,
    al_int_written,
    al_fp_written,
    wb_int_acc_valid,
    wb_int_acc_tag,
    wb_fp_acc_valid,
    wb_fp_acc_tag,
    ck_avail_valid,
    ck_avail_more,
    ck_avail_id,
    ck_restore_valid,
    ck_restore_map,
    ck_walk_busy,
    ck_walk_valid,
    ck_walk_step,
    ck_walk_tag,
    redir_valid,
    redir_kind
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = RN_WIDTH;
  localparam SRCS = RN_WIDTH * NUM_SRCS;
  localparam READS = RN_WIDTH * (NUM_SRCS + 1);
  localparam MAP_BITS = MAP_ENTRIES * TAG_W;
  localparam EVENT_W = 5;  // events of two cycles on one tag
  localparam GROUP_BITS = 6 * W + W * LREG_W + 2 * SRCS + SRCS * LREG_W + 2;

  input clk;
  input rn_in_valid;
  input [THREAD_W-1:0] rn_in_tid;
  input [W-1:0] rn_in_slot_valid;
  input [W-1:0] rn_in_dst_valid;
  input [W-1:0] rn_in_dst_fp;
  input [W*LREG_W-1:0] rn_in_dst_lreg;
  input [SRCS-1:0] rn_in_src_valid;
  input [SRCS-1:0] rn_in_src_fp;
  input [SRCS*LREG_W-1:0] rn_in_src_lreg;
  input [W-1:0] rn_in_move;
  input [W-1:0] rn_in_zero;
  input [W-1:0] rn_in_branch;
  input rn_out_credit;
  input cs_move_en;
  input cs_zero_en;
  input [W-1:0] al_int_cand_valid;
  input [W*TAG_W-1:0] al_int_cand_tag;
  input [W-1:0] al_fp_cand_valid;
  input [W*TAG_W-1:0] al_fp_cand_tag;
  input [TAG_SPACE*COUNT_W-1:0] al_int_count;
  input [TAG_SPACE*COUNT_W-1:0] al_fp_count;
  input [TAG_SPACE-1:0] al_int_written;
  input [TAG_SPACE-1:0] al_fp_written;
  input [INT_WB_PORTS-1:0] wb_int_acc_valid;
  input [INT_WB_PORTS*TAG_W-1:0] wb_int_acc_tag;
  input [FP_WB_PORTS-1:0] wb_fp_acc_valid;
  input [FP_WB_PORTS*TAG_W-1:0] wb_fp_acc_tag;
  input [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_valid;
  input [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_more;
  input [CKPT_PER_GROUP*CKPT_W-1:0] ck_avail_id;
  input [NUM_THREADS-1:0] ck_restore_valid;
  input [NUM_THREADS*MAP_BITS-1:0] ck_restore_map;
  input [NUM_THREADS-1:0] ck_walk_busy;
  input [NUM_THREADS-1:0] ck_walk_valid;
  input [NUM_THREADS*WALK_STEP_W-1:0] ck_walk_step;
  input [NUM_THREADS*WALK_RATE*TAG_W-1:0] ck_walk_tag;
  input [NUM_THREADS-1:0] redir_valid;
  input [NUM_THREADS*2-1:0] redir_kind;

  // RESET
  // Reset is held in the first cycle only. Data flops of the unit start from
  // any value.
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  wire rst_n = !init;

  // ALLOCATOR HOLD REGISTERS
  // Each allocator loads its offer's tags in every cycle, with no enable and
  // no reset, and rename reads this copy in the cycle after the offer.
  logic [W*TAG_W-1:0] int_held_tag;
  logic [W*TAG_W-1:0] fp_held_tag;

  always_ff @(posedge clk) begin
    int_held_tag <= al_int_cand_tag;
    fp_held_tag  <= al_fp_cand_tag;
  end

  // UNIT
  wire [NUM_THREADS-1:0] rn_in_ready;
  wire rn_out_valid;
  wire [THREAD_W-1:0] rn_out_tid;
  wire [W-1:0] rn_out_slot_valid;
  wire [SRCS*TAG_W-1:0] rn_out_src_tag;
  wire [SRCS-1:0] rn_out_src_ready;
  wire [W-1:0] rn_out_dst_valid;
  wire [W*TAG_W-1:0] rn_out_dst_tag;
  wire [W*TAG_W-1:0] rn_out_prev_tag;
  wire [W-1:0] rn_out_elim;
  wire [W-1:0] rn_out_ckpt_valid;
  wire [W*CKPT_W-1:0] rn_out_ckpt_id;
  wire rn_pick_valid;
  wire [THREAD_W-1:0] rn_pick_tid;
  wire rn_pick_take;
  wire [RN_CNT_W-1:0] rn_pick_int_need;
  wire [RN_CNT_W-1:0] rn_pick_fp_need;
  wire [THREAD_W-1:0] rn_alloc_tid;
  wire [W-1:0] rn_int_alloc_valid;
  wire [W*TAG_W-1:0] rn_int_alloc_tag;
  wire [W-1:0] rn_fp_alloc_valid;
  wire [W*TAG_W-1:0] rn_fp_alloc_tag;
  wire [W-1:0] rn_int_share_valid;
  wire [W*TAG_W-1:0] rn_int_share_tag;
  wire [W-1:0] rn_fp_share_valid;
  wire [W*TAG_W-1:0] rn_fp_share_tag;
  wire [CKPT_PER_GROUP-1:0] rn_ck_reserve;
  wire [CKPT_PER_GROUP-1:0] rn_ck_write;
  wire [CKPT_PER_GROUP*CKPT_W-1:0] rn_ck_write_id;
  wire [THREAD_W-1:0] rn_ck_write_tid;
  wire [CKPT_PER_GROUP*MAP_BITS-1:0] rn_ck_write_map;
  wire [SRCS-1:0] rn_int_use_valid;
  wire [SRCS*TAG_W-1:0] rn_int_use_tag;
  wire [SRCS-1:0] rn_fp_use_valid;
  wire [SRCS*TAG_W-1:0] rn_fp_use_tag;
  wire [RN_CNT_W-1:0] rn_ev_uops;
  wire rn_ev_stall;
  wire rn_err_credit;
  wire rn_err_proto;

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
      .al_int_held_tag   (int_held_tag),
      .al_fp_cand_valid  (al_fp_cand_valid),
      .al_fp_held_tag    (fp_held_tag),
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
      .wb_int_valid      (wb_int_acc_valid),
      .wb_int_ready      (1'b1),
      .wb_int_acc_tag    (wb_int_acc_tag),
      .wb_fp_valid       (wb_fp_acc_valid),
      .wb_fp_ready       (1'b1),
      .wb_fp_acc_tag     (wb_fp_acc_tag),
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
      .redir_ckpt        ({(NUM_THREADS * CKPT_W) {1'b0}}),
      .ck_thread_live    ({(NUM_THREADS * NUM_CKPTS) {1'b1}}),
      .rn_int_use_valid  (rn_int_use_valid),
      .rn_int_use_tag    (rn_int_use_tag),
      .rn_fp_use_valid   (rn_fp_use_valid),
      .rn_fp_use_tag     (rn_fp_use_tag),
      .rn_ev_uops        (rn_ev_uops),
      .rn_ev_stall       (rn_ev_stall),
      .rn_err_credit     (rn_err_credit),
      .rn_err_proto      (rn_err_proto)
  );

  // PROBES
  // Connected to the unit's flops and nets by the proof script once the
  // design is flattened.
  wire probe_rn2_valid;
  wire [W-1:0] probe_rn2_move;
  wire [W-1:0] probe_rn2_root_ext;
  wire [W-1:0] probe_rn2_dst_fp;
  wire [W*TAG_W-1:0] probe_rn2_root_tag;
  wire [W*COUNT_W-1:0] probe_rn2_base;
  wire [READS*MAP_IDX_W-1:0] probe_read_index;
  wire [READS*TAG_W-1:0] probe_map_tag;
  wire probe_rn1_valid;
  wire probe_skid_valid;
  wire [GROUP_BITS-1:0] probe_rn1_group;
  wire [GROUP_BITS-1:0] probe_skid_group;

  // TRACKED REGISTER
  // Left undriven here. The proof script makes the tag and class arbitrary
  // constants of the run.
  wire [TAG_W-1:0] track_tag;
  wire track_fp;

  always_comb assume (track_tag != ZERO_TAG);

  wire [W-1:0] cand_valid = track_fp ? al_fp_cand_valid : al_int_cand_valid;
  wire [W*TAG_W-1:0] cand_tag = track_fp ? al_fp_cand_tag : al_int_cand_tag;
  wire [RN_CNT_W-1:0] need = track_fp ? rn_pick_fp_need : rn_pick_int_need;
  wire [W-1:0] alloc_valid = track_fp ? rn_fp_alloc_valid : rn_int_alloc_valid;
  wire [W*TAG_W-1:0] alloc_tag = track_fp ? rn_fp_alloc_tag : rn_int_alloc_tag;
  wire [W-1:0] share_valid = track_fp ? rn_fp_share_valid : rn_int_share_valid;
  wire [W*TAG_W-1:0] share_tag = track_fp ? rn_fp_share_tag : rn_int_share_tag;
  wire [COUNT_W-1:0] stored = track_fp ? al_fp_count[track_tag*COUNT_W+:COUNT_W] :
                                         al_int_count[track_tag*COUNT_W+:COUNT_W];

  // PENDING INCREMENTS
  // The allocators' pending registers hold rename's allocations and shares
  // of the cycle before.
  logic [2*W-1:0] int_pend_valid;
  logic [2*W*TAG_W-1:0] int_pend_tag;
  logic [2*W-1:0] fp_pend_valid;
  logic [2*W*TAG_W-1:0] fp_pend_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_pend_valid <= '0;
      fp_pend_valid  <= '0;
    end else begin
      int_pend_valid <= {rn_int_share_valid, rn_int_alloc_valid};
      fp_pend_valid  <= {rn_fp_share_valid, rn_fp_alloc_valid};
    end
    int_pend_tag <= {rn_int_share_tag, rn_int_alloc_tag};
    fp_pend_tag  <= {rn_fp_share_tag, rn_fp_alloc_tag};
  end

  wire [2*W-1:0] pend_valid = track_fp ? fp_pend_valid : int_pend_valid;
  wire [2*W*TAG_W-1:0] pend_tag = track_fp ? fp_pend_tag : int_pend_tag;

  // EVENTS ON THE TRACKED REGISTER
  logic [EVENT_W-1:0] pend_on;
  logic [EVENT_W-1:0] out_on;
  logic out_alloc_on;
  logic out_share_on;

  always_comb begin
    pend_on = '0;
    out_on = '0;
    out_alloc_on = 1'b0;
    out_share_on = 1'b0;
    for (int e = 0; e < 2 * W; e++) begin
      if (pend_valid[e] && pend_tag[e*TAG_W+:TAG_W] == track_tag) pend_on = pend_on + 1'b1;
    end
    for (int j = 0; j < W; j++) begin
      if (alloc_valid[j] && alloc_tag[j*TAG_W+:TAG_W] == track_tag) begin
        out_on = out_on + 1'b1;
        out_alloc_on = 1'b1;
      end
      if (share_valid[j] && share_tag[j*TAG_W+:TAG_W] == track_tag) begin
        out_on = out_on + 1'b1;
        out_share_on = 1'b1;
      end
    end
  end

  wire [EVENT_W:0] stored_up = {{(EVENT_W + 1 - COUNT_W) {1'b0}}, stored} + {1'b0, pend_on};
  wire [EVENT_W+1:0] refs = {1'b0, stored_up} + {2'b00, out_on};

  // ALLOCATOR CONTRACT
  // The stored count rises only by its pending increments, and releases may
  // lower it at any time. The tracked register is offered in one slot at
  // most, and only with a zero count, no pending increment, no increment on
  // rename's output register and while no taken offer holds it. A taken
  // offer is held while its group is in RN2 and on rename's output register,
  // unless a redirect kills the group in RN2.
  logic [EVENT_W:0] stored_up_q;
  logic [W-1:0] held_valid;
  wire [W*TAG_W-1:0] held_tag = track_fp ? fp_held_tag : int_held_tag;
  logic [W-1:0] out_valid;
  logic [W*TAG_W-1:0] out_tag;
  logic [W-1:0] need_mask;
  logic [THREAD_W-1:0] held_tid;
  logic took;
  wire held_kill = took && redir_valid[held_tid];

  always_comb begin
    for (int k = 0; k < W; k++) need_mask[k] = need > k;
  end

  always_ff @(posedge clk) begin
    stored_up_q <= stored_up;
    if (!rst_n) held_valid <= '0;
    else held_valid <= (rn_pick_valid && rn_pick_take) ? (cand_valid & need_mask) : '0;
    if (!rst_n) took <= 1'b0;
    else took <= rn_pick_valid && rn_pick_take;
    if (!rst_n) out_valid <= '0;
    else out_valid <= held_kill ? '0 : held_valid;
    out_tag <= held_tag;
    if (rn_pick_valid && rn_pick_take) held_tid <= rn_pick_tid;
  end

  logic [2:0] offered;
  logic held_now;

  always_comb begin
    offered  = '0;
    held_now = 1'b0;
    for (int k = 0; k < W; k++) begin
      if (cand_valid[k] && cand_tag[k*TAG_W+:TAG_W] == track_tag) offered = offered + 1'b1;
      if (held_valid[k] && held_tag[k*TAG_W+:TAG_W] == track_tag) held_now = 1'b1;
      if (out_valid[k] && out_tag[k*TAG_W+:TAG_W] == track_tag) held_now = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ({{(EVENT_W + 1 - COUNT_W) {1'b0}}, stored} <= stored_up_q);
      assume (offered <= 3'd1);
      if (offered != '0) assume (stored == '0 && pend_on == '0 && out_on == '0 && !held_now);
    end
  end

  // RELEASE CONTRACT
  // A register keeps a reference while rename holds it, so it is not freed
  // while the map maps it. A map read of the tracked register's class that
  // a taken group uses returns it only while its stored count, pending
  // increments and output-register increments hold a reference, and a share
  // on it reaches the allocator only while the stored count and pending
  // increments hold one or the same group allocates it.
  logic read_on;

  always_comb begin
    read_on = 1'b0;
    for (int p = 0; p < READS; p++) begin
      if (probe_read_index[p*MAP_IDX_W+MAP_IDX_W-1] == track_fp &&
          probe_map_tag[p*TAG_W+:TAG_W] == track_tag)
        read_on = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (rn_pick_take && read_on) assume (refs != '0);
      if (out_share_on) assume (stored_up != '0 || out_alloc_on);
    end
  end

  // HELD GROUPS
  // A group held in RN1 or in the skid register keeps the fields of the
  // input decode.
  function automatic logic group_ok(input logic [GROUP_BITS-1:0] group);
    logic [W-1:0] slot_valid;
    logic [W-1:0] dst_valid;
    logic [W-1:0] dst_fp;
    logic [W*LREG_W-1:0] dst_lreg;
    logic [SRCS-1:0] src_valid;
    logic [SRCS-1:0] src_fp;
    logic [W-1:0] move;
    logic [W-1:0] zero;
    logic ok;
    {zero, move} = group[3*W+W*LREG_W+2*SRCS+SRCS*LREG_W+:2*W];
    {src_fp, src_valid} = group[3*W+W*LREG_W+:2*SRCS];
    dst_lreg = group[3*W+:W*LREG_W];
    {dst_fp, dst_valid, slot_valid} = group[0+:3*W];
    ok = 1'b1;
    for (int i = 0; i < W; i++) begin
      if (dst_valid[i] && (!slot_valid[i] || (!dst_fp[i] && dst_lreg[i*LREG_W+:LREG_W] == '0))) ok = 1'b0;
      if (zero[i] && !dst_valid[i]) ok = 1'b0;
      if (move[i] && !(dst_valid[i] && src_valid[i*NUM_SRCS] && src_fp[i*NUM_SRCS] == dst_fp[i])) ok = 1'b0;
      for (int k = 0; k < NUM_SRCS; k++) begin
        if (src_valid[i*NUM_SRCS+k] && !slot_valid[i]) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  a_rn1_group :
  assert property (@(posedge clk) !rst_n || !probe_rn1_valid || group_ok(probe_rn1_group));

  a_skid_group :
  assert property (@(posedge clk) !rst_n || !probe_skid_valid || group_ok(probe_skid_group));

  // CHECKER
  // The bound checker of the top level, shown the RN2 slots whose root is
  // the tracked register. Its count inputs are those that rename reads.
  logic [W-1:0] track_slot;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      track_slot[i] = probe_rn2_move[i] && probe_rn2_dst_fp[i] == track_fp &&
                      probe_rn2_root_tag[i*TAG_W+:TAG_W] == track_tag;
    end
  end

  alp_rename_count_sva u_count_sva (
      .clk               (clk),
      .rst_n             (rst_n),
      .rn2_valid         (probe_rn2_valid),
      .rn2_move          (track_slot),
      .rn2_root_ext      (probe_rn2_root_ext),
      .rn2_dst_fp        (probe_rn2_dst_fp),
      .rn2_root_tag      (probe_rn2_root_tag),
      .rn2_base          (probe_rn2_base),
      .al_int_count      (al_int_count),
      .al_fp_count       (al_fp_count),
      .al_int_pend_valid (int_pend_valid),
      .al_int_pend_tag   (int_pend_tag),
      .al_fp_pend_valid  (fp_pend_valid),
      .al_fp_pend_tag    (fp_pend_tag),
      .rn_out_dst_tag    (rn_out_dst_tag),
      .rn_int_alloc_valid(rn_int_alloc_valid),
      .rn_int_share_valid(rn_int_share_valid),
      .rn_fp_alloc_valid (rn_fp_alloc_valid),
      .rn_fp_share_valid (rn_fp_share_valid)
  );

  // REACHABILITY
  // Run in cover mode, so that an over-constrained contract shows up as an
  // unreached cover rather than as an empty proof.
  wire checked = rst_n && probe_rn2_valid && |(track_slot & probe_rn2_root_ext);

  c_checked : cover property (@(posedge clk) checked);
  c_checked_shared : cover property (@(posedge clk) checked && refs >= 2);

endmodule
