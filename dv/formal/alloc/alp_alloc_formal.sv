// Proof wrapper of the register allocator with one tracked register.
module alp_alloc_formal (
    clk,
    rn_pick_valid,
    rn_pick_tid,
    rn_pick_need,
    rn_pick_take,
    rn_alloc_tid,
    rn_alloc_valid,
    rn_alloc_tag,
    rn_share_valid,
    rn_share_tag,
    redir_valid,
    rl_valid,
    rl_commit,
    rl_fp,
    rl_tag,
    rl_prev_tag,
    wb_acc_valid,
    wb_acc_tag,
    pm_bank_on,
    pm_bank_waking
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam BANK_REGS = IS_FP ? FP_BANK_REGS : INT_BANK_REGS;
  localparam EVENT_W = 5;  // events of one cycle on one tag

  input clk;
  input rn_pick_valid;
  input [THREAD_W-1:0] rn_pick_tid;
  input [RN_CNT_W-1:0] rn_pick_need;
  input rn_pick_take;
  input [THREAD_W-1:0] rn_alloc_tid;
  input [RN_WIDTH-1:0] rn_alloc_valid;
  input [RN_WIDTH*TAG_W-1:0] rn_alloc_tag;
  input [RN_WIDTH-1:0] rn_share_valid;
  input [RN_WIDTH*TAG_W-1:0] rn_share_tag;
  input [NUM_THREADS-1:0] redir_valid;
  input [RL_SLOTS-1:0] rl_valid;
  input [RL_SLOTS-1:0] rl_commit;
  input [RL_SLOTS-1:0] rl_fp;
  input [RL_SLOTS*TAG_W-1:0] rl_tag;
  input [RL_SLOTS*TAG_W-1:0] rl_prev_tag;
  input [WB_PORTS-1:0] wb_acc_valid;
  input [WB_PORTS*TAG_W-1:0] wb_acc_tag;
  input [NUM_BANKS-1:0] pm_bank_on;
  input [NUM_BANKS-1:0] pm_bank_waking;

  // RESET
  // Reset is held in the first cycle only. Data flops of the unit start from
  // any value.
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  wire rst_n = !init;

  // UNIT
  wire [RN_WIDTH-1:0] al_cand_valid;
  wire [RN_WIDTH*TAG_W-1:0] al_cand_tag;
  wire [TAG_SPACE*COUNT_W-1:0] al_count;
  wire [RL_SLOTS-1:0] al_free_valid;
  wire [RL_SLOTS*TAG_W-1:0] al_free_tag;
  wire [TAG_SPACE-1:0] al_written;
  wire [RN_CNT_W-1:0] al_short;
  wire [NUM_BANKS*NUM_THREADS*OCC_W-1:0] al_bank_live;
  wire [NUM_BANKS*OCC_W-1:0] al_bank_awaiting;
  wire [NUM_BANKS-1:0] al_offer_bank;
  wire [CAP_W-1:0] al_group_cap;
  wire [CAP_W-1:0] al_gate_cap;
  wire [2*NUM_BANKS-1:0] al_bank_spare;
  wire [NUM_BANKS-1:0] al_held_bank;
  wire al_err_underflow;
  wire al_err_wfree;

  alp_alloc #(
      .IS_FP(IS_FP)
  ) u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .rn_pick_valid   (rn_pick_valid),
      .rn_pick_tid     (rn_pick_tid),
      .rn_pick_need    (rn_pick_need),
      .rn_pick_take    (rn_pick_take),
      .al_cand_valid   (al_cand_valid),
      .al_cand_tag     (al_cand_tag),
      .rn_alloc_tid    (rn_alloc_tid),
      .rn_alloc_valid  (rn_alloc_valid),
      .rn_alloc_tag    (rn_alloc_tag),
      .rn_share_valid  (rn_share_valid),
      .rn_share_tag    (rn_share_tag),
      .redir_valid     (redir_valid),
      .redir_kind      ({NUM_THREADS{REDIR_EXCEPTION}}),
      .redir_ckpt      ({(NUM_THREADS * CKPT_W) {1'b0}}),
      .ck_thread_live  ({(NUM_THREADS * NUM_CKPTS) {1'b0}}),
      .rl_valid        (rl_valid),
      .rl_commit       (rl_commit),
      .rl_fp           (rl_fp),
      .rl_tag          (rl_tag),
      .rl_prev_tag     (rl_prev_tag),
      .wb_valid        (wb_acc_valid),
      .wb_ready        (1'b1),
      .wb_acc_tag      (wb_acc_tag),
      .pm_bank_on      (pm_bank_on),
      .pm_bank_waking  (pm_bank_waking),
      .al_count        (al_count),
      .al_free_valid   (al_free_valid),
      .al_free_tag     (al_free_tag),
      .al_written      (al_written),
      .al_short        (al_short),
      .al_bank_live    (al_bank_live),
      .al_bank_awaiting(al_bank_awaiting),
      .al_offer_bank   (al_offer_bank),
      .al_group_cap    (al_group_cap),
      .al_gate_cap     (al_gate_cap),
      .al_bank_spare   (al_bank_spare),
      .al_held_bank    (al_held_bank),
      .al_err_underflow(al_err_underflow),
      .al_err_wfree    (al_err_wfree)
  );

  // TRACKED REGISTER
  // A flop that keeps its value and has no reset holds an arbitrary constant
  logic [TAG_W-1:0] track_tag;

  always_ff @(posedge clk) track_tag <= track_tag;

  always_comb begin
    assume (track_tag != ZERO_TAG);
    assume (track_tag[ENTRY_W-1:0] < BANK_REGS);
  end

  // TAKEN OFFER
  // Kept here from the ports. A taken offer is held while its group is in
  // RN2 (held) and on rename's output register (out), and the events of the
  // output register allocate only from the first need candidates of it. A
  // redirect of the RN2 group's thread kills the group, which then never
  // reaches the output register.
  logic [RN_WIDTH-1:0] held_valid;
  logic [RN_WIDTH*TAG_W-1:0] held_tag;
  logic [RN_WIDTH-1:0] out_valid;
  logic [RN_WIDTH*TAG_W-1:0] out_tag;
  logic [RN_WIDTH-1:0] need_mask;
  logic [THREAD_W-1:0] held_tid;
  logic took;
  wire held_kill = took && redir_valid[held_tid];

  always_comb begin
    for (int k = 0; k < RN_WIDTH; k++) need_mask[k] = rn_pick_need > k;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) held_valid <= '0;
    else held_valid <= (rn_pick_valid && rn_pick_take) ? (al_cand_valid & need_mask) : '0;
    if (!rst_n) took <= 1'b0;
    else took <= rn_pick_valid && rn_pick_take;
    if (!rst_n) out_valid <= '0;
    else out_valid <= held_kill ? '0 : held_valid;
    held_tag <= al_cand_tag;
    out_tag <= held_tag;
    if (rn_pick_valid && rn_pick_take) held_tid <= rn_pick_tid;
  end

  // RENAME CONTRACT
  // Allocations name distinct candidates of the output stage. A share is
  // made only when its root is live or allocated by the same group, and the
  // root's stored count with the pending increments, the group's earlier
  // allocations and shares of it and the share itself stays at COUNT_MAX or
  // below. Rename never subtracts releases, so its check is never below the
  // true count.
  logic [2*RN_WIDTH-1:0] prev_inc_valid;
  logic [2*RN_WIDTH*TAG_W-1:0] prev_inc_tag;
  logic [RL_SLOTS-1:0] prev_dec_valid;
  logic [RL_SLOTS*TAG_W-1:0] prev_dec_tag;
  logic [RL_SLOTS-1:0] dec_valid;
  logic [RL_SLOTS*TAG_W-1:0] dec_tag;

  always_comb begin
    for (int i = 0; i < RL_SLOTS; i++) begin
      dec_tag[i*TAG_W+:TAG_W] = rl_commit[i] ? rl_prev_tag[i*TAG_W+:TAG_W] : rl_tag[i*TAG_W+:TAG_W];
      dec_valid[i] = rl_valid[i] && rl_fp[i] == IS_FP[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) prev_inc_valid <= '0;
    else prev_inc_valid <= {rn_share_valid, rn_alloc_valid};
    prev_inc_tag <= {rn_share_tag, rn_alloc_tag};
    if (!rst_n) prev_dec_valid <= '0;
    else prev_dec_valid <= dec_valid;
    prev_dec_tag <= dec_tag;
  end

  logic [RN_WIDTH-1:0] alloc_held;
  logic [RN_WIDTH-1:0] alloc_repeat;
  logic [RN_WIDTH-1:0] share_allocated;
  logic [RN_WIDTH*EVENT_W-1:0] share_count;  // count after the share
  logic [RN_WIDTH*EVENT_W-1:0] share_drop;  // pending releases of the root
  logic [RN_WIDTH-1:0] share_live;

  always_comb begin
    alloc_held = '0;
    alloc_repeat = '0;
    share_allocated = '0;
    for (int i = 0; i < RN_WIDTH; i++) begin
      share_count[i*EVENT_W+:EVENT_W] =
          {{(EVENT_W - COUNT_W) {1'b0}}, al_count[rn_share_tag[i*TAG_W+:TAG_W]*COUNT_W+:COUNT_W]} + 1'b1;
      share_drop[i*EVENT_W+:EVENT_W] = '0;
      for (int j = 0; j < 2 * RN_WIDTH; j++) begin
        if (prev_inc_valid[j] && prev_inc_tag[j*TAG_W+:TAG_W] == rn_share_tag[i*TAG_W+:TAG_W]) begin
          share_count[i*EVENT_W+:EVENT_W] = share_count[i*EVENT_W+:EVENT_W] + 1'b1;
        end
      end
      for (int j = 0; j < RL_SLOTS; j++) begin
        if (prev_dec_valid[j] && prev_dec_tag[j*TAG_W+:TAG_W] == rn_share_tag[i*TAG_W+:TAG_W]) begin
          share_drop[i*EVENT_W+:EVENT_W] = share_drop[i*EVENT_W+:EVENT_W] + 1'b1;
        end
      end
      // Live by the stored count and the pending events, before this group
      share_live[i] = share_count[i*EVENT_W+:EVENT_W] > share_drop[i*EVENT_W+:EVENT_W] + 1'b1;
      for (int j = 0; j < RN_WIDTH; j++) begin
        if (out_valid[j] && out_tag[j*TAG_W+:TAG_W] == rn_alloc_tag[i*TAG_W+:TAG_W]) alloc_held[i] = 1'b1;
        if (j < i && rn_alloc_valid[j] && rn_alloc_tag[j*TAG_W+:TAG_W] == rn_alloc_tag[i*TAG_W+:TAG_W]) begin
          alloc_repeat[i] = 1'b1;
        end
        if (rn_alloc_valid[j] && rn_alloc_tag[j*TAG_W+:TAG_W] == rn_share_tag[i*TAG_W+:TAG_W]) begin
          share_allocated[i] = 1'b1;
        end
        if (j < i && rn_share_valid[j] && rn_share_tag[j*TAG_W+:TAG_W] == rn_share_tag[i*TAG_W+:TAG_W]) begin
          share_count[i*EVENT_W+:EVENT_W] = share_count[i*EVENT_W+:EVENT_W] + 1'b1;
        end
      end
      share_count[i*EVENT_W+:EVENT_W] = share_count[i*EVENT_W+:EVENT_W] + share_allocated[i];
    end
  end

  always_comb begin
    assume (rn_pick_need <= RN_WIDTH);
    if (rst_n) begin
      for (int i = 0; i < RN_WIDTH; i++) begin
        if (rn_alloc_valid[i]) begin
          assume (alloc_held[i]);
          assume (!alloc_repeat[i]);
        end
        if (rn_share_valid[i]) begin
          assume (rn_share_tag[i*TAG_W+:TAG_W] != ZERO_TAG);
          assume (share_live[i] || share_allocated[i]);
          assume (share_count[i*EVENT_W+:EVENT_W] <= COUNT_MAX);
        end
      end
    end
  end

  // REFERENCE COUNT OF THE TRACKED REGISTER
  // Kept here from the ports by the rules of the count note, with no clamp.
  // Events of a cycle are pending in the next cycle and applied at its end.
  logic [EVENT_W-1:0] inc_now;
  logic [EVENT_W-1:0] dec_now;
  logic [EVENT_W-1:0] inc_pending;
  logic [EVENT_W-1:0] dec_pending;
  logic [EVENT_W-1:0] model_count;

  always_comb begin
    inc_now = '0;
    dec_now = '0;
    for (int i = 0; i < RN_WIDTH; i++) begin
      if (rn_alloc_valid[i] && rn_alloc_tag[i*TAG_W+:TAG_W] == track_tag) inc_now = inc_now + 1'b1;
      if (rn_share_valid[i] && rn_share_tag[i*TAG_W+:TAG_W] == track_tag) inc_now = inc_now + 1'b1;
    end
    for (int i = 0; i < RL_SLOTS; i++) begin
      if (rl_valid[i] && rl_fp[i] == IS_FP[0] &&
          (rl_commit[i] ? rl_prev_tag[i*TAG_W+:TAG_W] : rl_tag[i*TAG_W+:TAG_W]) == track_tag) begin
        dec_now = dec_now + 1'b1;
      end
    end
  end

  wire [EVENT_W+1:0] model_up = {2'b00, model_count} + {2'b00, inc_pending};
  wire [EVENT_W+1:0] model_net = model_up < {2'b00, dec_pending} ? '0 : model_up - {2'b00, dec_pending};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_pending <= '0;
      dec_pending <= '0;
      model_count <= '0;
    end else begin
      inc_pending <= inc_now;
      dec_pending <= dec_now;
      model_count <= model_net[EVENT_W-1:0];
    end
  end

  // COUNT NEVER WRAPS
  // Under the rename contract the count with its pending update never passes
  // COUNT_MAX.
  a_count_no_wrap :
  assert property (!rst_n || model_net <= {{(EVENT_W + 2 - COUNT_W) {1'b0}}, COUNT_MAX});

  // The exported count is the stored one
  a_count_export :
  assert property (!rst_n || model_count == {{(EVENT_W - COUNT_W) {1'b0}}, al_count[track_tag*COUNT_W+:COUNT_W]});

  // NEVER OFFERED OR ALLOCATED WHILE LIVE
  logic offered;
  logic allocated_now;
  logic held_now;

  always_comb begin
    offered = 1'b0;
    allocated_now = 1'b0;
    held_now = 1'b0;
    for (int k = 0; k < RN_WIDTH; k++) begin
      if (al_cand_valid[k] && al_cand_tag[k*TAG_W+:TAG_W] == track_tag) offered = 1'b1;
      if (rn_alloc_valid[k] && rn_alloc_tag[k*TAG_W+:TAG_W] == track_tag) allocated_now = 1'b1;
      if (held_valid[k] && held_tag[k*TAG_W+:TAG_W] == track_tag) held_now = 1'b1;
      if (out_valid[k] && out_tag[k*TAG_W+:TAG_W] == track_tag) held_now = 1'b1;
    end
  end

  a_offer_not_live :
  assert property (!rst_n || !offered || (model_count == '0 && inc_pending == '0));

  a_offer_not_held :
  assert property (!rst_n || !offered || !held_now);

  a_alloc_was_free :
  assert property (!rst_n || !allocated_now || (model_count == '0 && inc_pending == '0));

  // FREE BROADCAST
  // The tracked register is broadcast in exactly the cycle after its count
  // goes to zero, and in one slot only.
  logic [2:0] sent;

  always_comb begin
    sent = '0;
    for (int slot = 0; slot < RL_SLOTS; slot++) begin
      if (al_free_valid[slot] && al_free_tag[slot*TAG_W+:TAG_W] == track_tag) sent = sent + 1'b1;
    end
  end

  wire went_zero = model_count != '0 && model_net == '0;
  logic went_zero_q;

  always_ff @(posedge clk) begin
    if (!rst_n) went_zero_q <= 1'b0;
    else went_zero_q <= went_zero;
  end

  a_free_once :
  assert property (!rst_n || sent <= 3'd1);

  a_free_when_zero :
  assert property (!rst_n || (sent != 3'd0) == went_zero_q);

  // STRENGTHENING
  // Relations between the model above and the unit's own flops, which make
  // the checks inductive. The proof script connects the probes to the flops
  // once the design is flattened.
  localparam SUM_W = COUNT_W + RN_CNT_W;  // stored count plus every increment

  wire [2*RN_WIDTH-1:0] probe_inc_valid;
  wire [2*RN_WIDTH*TAG_W-1:0] probe_inc_tag;
  wire [RL_SLOTS-1:0] probe_dec_valid;
  wire [RL_SLOTS*TAG_W-1:0] probe_dec_tag;
  wire [RL_SLOTS*COUNT_W-1:0] probe_rel_count;
  wire [RL_SLOTS*SUM_W-1:0] probe_rel_dec;
  wire [RL_SLOTS-1:0] probe_rel_first;
  wire [RN_WIDTH-1:0] probe_held_valid;
  wire [RN_WIDTH*TAG_W-1:0] probe_held_tag;

  logic [EVENT_W-1:0] unit_inc;
  logic [EVENT_W-1:0] unit_dec;
  logic slot_wrong;
  logic held_wrong;
  logic [COUNT_W-1:0] unit_count;

  always_comb begin
    unit_count = al_count[track_tag*COUNT_W+:COUNT_W];
    unit_inc = '0;
    unit_dec = '0;
    for (int i = 0; i < 2 * RN_WIDTH; i++) begin
      if (probe_inc_valid[i] && probe_inc_tag[i*TAG_W+:TAG_W] == track_tag) unit_inc = unit_inc + 1'b1;
    end
    slot_wrong = 1'b0;
    for (int slot = 0; slot < RL_SLOTS; slot++) begin
      if (probe_dec_valid[slot] && probe_dec_tag[slot*TAG_W+:TAG_W] == track_tag) begin
        if (probe_rel_first[slot] != (unit_dec == '0)) slot_wrong = 1'b1;
        unit_dec = unit_dec + 1'b1;
      end
    end
    for (int slot = 0; slot < RL_SLOTS; slot++) begin
      if (probe_dec_valid[slot] && probe_dec_tag[slot*TAG_W+:TAG_W] == track_tag) begin
        if ({{(EVENT_W - COUNT_W) {1'b0}}, probe_rel_count[slot*COUNT_W+:COUNT_W]} != model_count) slot_wrong = 1'b1;
        if (probe_rel_dec[slot*SUM_W+:SUM_W] != dec_pending) slot_wrong = 1'b1;
      end
    end
    held_wrong = 1'b0;
    for (int k = 0; k < RN_WIDTH; k++) begin
      if (probe_held_valid[k] != held_valid[k]) held_wrong = 1'b1;
      if (held_valid[k] && probe_held_tag[k*TAG_W+:TAG_W] != held_tag[k*TAG_W+:TAG_W]) held_wrong = 1'b1;
    end
  end

  a_model_stored :
  assert property (!rst_n || model_count == {{(EVENT_W - COUNT_W) {1'b0}}, unit_count});

  a_model_pending :
  assert property (!rst_n || (inc_pending == unit_inc && dec_pending == unit_dec));

  a_model_bounded :
  assert property (!rst_n || model_up <= {{(EVENT_W + 2 - COUNT_W) {1'b0}}, COUNT_MAX});

  a_release_slots :
  assert property (!rst_n || !slot_wrong);

  a_held_copy :
  assert property (!rst_n || !held_wrong);

  a_held_free :
  assert property (!rst_n || !held_now || (model_count == '0 && inc_pending == '0));

  // REACHABILITY
  // Run in cover mode, so that an over-constrained contract shows up as an
  // unreached cover rather than as an empty proof.
  logic shared_live;

  always_comb begin
    shared_live = 1'b0;
    for (int i = 0; i < RN_WIDTH; i++) begin
      if (rn_share_valid[i] && rn_share_tag[i*TAG_W+:TAG_W] == track_tag && model_count != '0) shared_live = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_offered : cover (offered);
      c_allocated : cover (allocated_now);
      c_shared_live : cover (shared_live);
      c_taken : cover (offered && rn_pick_take && rn_pick_valid);
      c_killed : cover (held_kill && held_now);
      c_count_max : cover (model_count == {{(EVENT_W - COUNT_W) {1'b0}}, COUNT_MAX});
      c_freed : cover (sent != 3'd0);
      c_freed_with_shares : cover (sent != 3'd0 && dec_pending > 5'd1);
    end
  end

endmodule
