// Checker for the checkpoint unit, bound into alp_ckpt
module alp_ckpt_sva (
    clk,
    rst_n,
    rn_ck_tid,
    ck_avail_valid,
    ck_avail_id,
    rn_ck_reserve,
    rn_ck_write,
    rn_ck_write_id,
    rn_ck_write_tid,
    redir_valid,
    redir_kind,
    redir_ckpt,
    rl_valid,
    rl_commit,
    rl_tid,
    ck_restore_valid,
    ck_walk_busy,
    ck_walk_valid,
    ck_walk_step,
    ck_free_count,
    ck_thread_live,
    ck_live_q,
    ck_release_q,
    ck_owner_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Assertions are disabled by the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  localparam CNT_W = CKPT_W + 1;
  localparam integer LAST_STEP_NUM = WALK_STEPS - 1;
  localparam [WALK_STEP_W-1:0] LAST_STEP = LAST_STEP_NUM[WALK_STEP_W-1:0];

  input clk;
  input rst_n;
  input [THREAD_W-1:0] rn_ck_tid;
  input [CKPT_PER_GROUP-1:0] ck_avail_valid;
  input [CKPT_PER_GROUP*CKPT_W-1:0] ck_avail_id;
  input [CKPT_PER_GROUP-1:0] rn_ck_reserve;
  input [CKPT_PER_GROUP-1:0] rn_ck_write;
  input [CKPT_PER_GROUP*CKPT_W-1:0] rn_ck_write_id;
  input [THREAD_W-1:0] rn_ck_write_tid;
  input [NUM_THREADS-1:0] redir_valid;
  input [NUM_THREADS*2-1:0] redir_kind;
  input [NUM_THREADS*CKPT_W-1:0] redir_ckpt;
  input [RL_SLOTS-1:0] rl_valid;
  input [RL_SLOTS-1:0] rl_commit;
  input [RL_SLOTS*THREAD_W-1:0] rl_tid;
  input [NUM_THREADS-1:0] ck_restore_valid;
  input [NUM_THREADS-1:0] ck_walk_busy;
  input [NUM_THREADS-1:0] ck_walk_valid;
  input [NUM_THREADS*WALK_STEP_W-1:0] ck_walk_step;
  input [CNT_W-1:0] ck_free_count;
  input [NUM_THREADS*NUM_CKPTS-1:0] ck_thread_live;
  input [NUM_CKPTS-1:0] ck_live_q;
  input [NUM_CKPTS-1:0] ck_release_q;
  input [NUM_CKPTS*THREAD_W-1:0] ck_owner_q;

  // Checkpoints being released are live but no longer owned
  wire [NUM_CKPTS-1:0] owned = ck_live_q & ~ck_release_q;

  // HELD AND OWED COUNTS
  int held[NUM_THREADS];
  int owed_total;
  logic tid_redirect;
  logic [NUM_THREADS*NUM_CKPTS-1:0] thread_masks;
  logic [NUM_THREADS-1:0] walk_starts;
  logic [NUM_THREADS-1:0] restore_due;
  logic [NUM_THREADS-1:0] restore_due_q;
  logic [NUM_THREADS-1:0] redir_acts;
  logic write_killed;
  logic started_q;

  // No walk starts in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started_q <= 1'b0;
    else started_q <= 1'b1;
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      walk_starts[t] = redir_valid[t] && (redir_kind[t*2+:2] != REDIR_MISPREDICT) &&
                       (redir_kind[t*2+:2] != 2'd3) && started_q;
      for (int c = 0; c < NUM_CKPTS; c++) begin
        thread_masks[t*NUM_CKPTS+c] = owned[c] &&
            (ck_owner_q[c*THREAD_W+:THREAD_W] == t[THREAD_W-1:0]);
      end
      restore_due[t] = redir_valid[t] && (redir_kind[t*2+:2] == REDIR_MISPREDICT) &&
                       thread_masks[t*NUM_CKPTS+int'(redir_ckpt[t*CKPT_W+:CKPT_W])];
      redir_acts[t] = restore_due[t] ||
                      (redir_valid[t] && (redir_kind[t*2+:2] != REDIR_MISPREDICT) &&
                       (redir_kind[t*2+:2] != 2'd3));
    end
  end

  // A good mispredict restores in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) restore_due_q <= '0;
    else restore_due_q <= restore_due;
  end

  always_comb begin
    owed_total = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      held[t] = 0;
      for (int c = 0; c < NUM_CKPTS; c++) begin
        if (ck_live_q[c] && (ck_owner_q[c*THREAD_W+:THREAD_W] == t[THREAD_W-1:0])) begin
          held[t]++;
        end
      end
      if (held[t] < CKPT_RESERVE) begin
        owed_total += CKPT_RESERVE - held[t];
      end
    end
  end

  always_comb begin
    tid_redirect = 1'b0;
    write_killed = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (rn_ck_tid == t[THREAD_W-1:0]) tid_redirect = redir_acts[t];
      if (rn_ck_write_tid == t[THREAD_W-1:0]) write_killed = redir_acts[t];
    end
  end

  // verilog_format: off
  // The formatter breaks sampled-value calls and local variables apart, so
  // the properties below are laid out by hand.

  // FREE COUNT
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(ck_free_count) == NUM_CKPTS - $countones(ck_live_q));

  // The other units qualify mispredicts with this flop copy
  a_thread_live :
  assert property (@(posedge clk) disable iff (!rst_n) ck_thread_live == thread_masks);

  // Every thread can still reach its reserve
  a_reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(ck_free_count) >= owed_total);

  // PROPERTIES WITH SAVED VALUES
  // Local variables carry the values of the first cycle, because Verilator
  // 5.052 mixes up $past of nets local to generate iterations.
  function automatic logic [THREAD_W-1:0] owner_of(input logic [CKPT_W-1:0] id);
    owner_of = ck_owner_q[id*THREAD_W+:THREAD_W];
  endfunction

  property p_reserve_taken(int slot);
    logic [CKPT_W-1:0] id;
    logic [THREAD_W-1:0] tid;
    @(posedge clk) disable iff (!rst_n)
        (rn_ck_reserve[slot] && ck_avail_valid[slot] && !tid_redirect,
         id = ck_avail_id[slot*CKPT_W+:CKPT_W], tid = rn_ck_tid)
        |=> ck_live_q[id] && (owner_of(id) == tid);
  endproperty

  // A restored checkpoint is released in the next cycle and free after it
  property p_restore_frees(int thread);
    logic [CKPT_W-1:0] id;
    @(posedge clk) disable iff (!rst_n)
        (restore_due[thread], id = redir_ckpt[thread*CKPT_W+:CKPT_W])
        |=> !owned[id] ##1 !ck_live_q[id];
  endproperty

  property p_walk_next(int thread);
    logic [WALK_STEP_W-1:0] step;
    @(posedge clk) disable iff (!rst_n)
        (ck_walk_valid[thread] && !walk_starts[thread] &&
         (ck_walk_step[thread*WALK_STEP_W+:WALK_STEP_W] != LAST_STEP),
         step = ck_walk_step[thread*WALK_STEP_W+:WALK_STEP_W])
        |=> ck_walk_valid[thread] &&
            (ck_walk_step[thread*WALK_STEP_W+:WALK_STEP_W] == step + 1'b1);
  endproperty

  property p_walk_start(int thread);
    @(posedge clk) disable iff (!rst_n)
        walk_starts[thread]
        |=> ck_walk_valid[thread] && (ck_walk_step[thread*WALK_STEP_W+:WALK_STEP_W] == '0);
  endproperty

  property p_walk_end(int thread);
    @(posedge clk) disable iff (!rst_n)
        ck_walk_valid[thread] && !walk_starts[thread] &&
        (ck_walk_step[thread*WALK_STEP_W+:WALK_STEP_W] == LAST_STEP)
        |=> !ck_walk_busy[thread];
  endproperty

  property p_walk_frees_all(int thread);
    logic [NUM_CKPTS-1:0] mask;
    @(posedge clk) disable iff (!rst_n)
        (walk_starts[thread], mask = thread_masks[thread*NUM_CKPTS+:NUM_CKPTS])
        |=> (owned & mask) == '0;
  endproperty
  // verilog_format: on

  // OFFER AND RESERVATION
  genvar gs;
  generate
    for (gs = 0; gs < CKPT_PER_GROUP; gs++) begin : g_slot
      a_offer_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          ck_avail_valid[gs] |-> !ck_live_q[ck_avail_id[gs*CKPT_W+:CKPT_W]]);

      a_reserve_offered :
      assert property (@(posedge clk) disable iff (!rst_n)
          rn_ck_reserve[gs] |-> ck_avail_valid[gs]);

      a_reserve_not_live :
      assert property (@(posedge clk) disable iff (!rst_n)
          rn_ck_reserve[gs] |-> !ck_live_q[ck_avail_id[gs*CKPT_W+:CKPT_W]]);

      a_reserve_taken :
      assert property (p_reserve_taken(gs));

      // Rename writes from its flops, so a write of a killed group is
      // dropped here and is not checked.
      a_write_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          rn_ck_write[gs] && !write_killed |-> owned[rn_ck_write_id[gs*CKPT_W+:CKPT_W]] &&
          (ck_owner_q[rn_ck_write_id[gs*CKPT_W+:CKPT_W]*THREAD_W+:THREAD_W] == rn_ck_write_tid));

      if (gs > 0) begin : g_thermo
        a_avail_thermometer :
        assert property (@(posedge clk) disable iff (!rst_n)
            ck_avail_valid[gs] |-> ck_avail_valid[gs-1]);

        a_avail_distinct :
        assert property (@(posedge clk) disable iff (!rst_n)
            ck_avail_valid[gs] |->
            ck_avail_id[gs*CKPT_W+:CKPT_W] != ck_avail_id[(gs-1)*CKPT_W+:CKPT_W]);

        a_reserve_thermometer :
        assert property (@(posedge clk) disable iff (!rst_n)
            rn_ck_reserve[gs] |-> rn_ck_reserve[gs-1]);
      end
    end
  endgenerate

  a_no_walk_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !started_q |-> ck_walk_busy == '0);

  // A killed group reserves nothing
  a_reserve_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n) (rn_ck_reserve != '0) |-> !tid_redirect);

  // PER THREAD
  genvar gt;
  generate
    for (gt = 0; gt < NUM_THREADS; gt++) begin : g_thread
      wire  walk_start = walk_starts[gt];
      logic commit_seen;

      always_comb begin
        commit_seen = 1'b0;
        for (int s = 0; s < RL_SLOTS; s++) begin
          if (rl_valid[s] && rl_commit[s] &&
              (rl_tid[s*THREAD_W+:THREAD_W] == gt[THREAD_W-1:0])) begin
            commit_seen = 1'b1;
          end
        end
      end

      // restore
      a_restore_next :
      assert property (@(posedge clk) disable iff (!rst_n)
          ck_restore_valid[gt] == restore_due_q[gt]);

      a_restore_frees :
      assert property (p_restore_frees(gt));

      // walk steps
      a_walk_start :
      assert property (p_walk_start(gt));

      a_walk_next :
      assert property (p_walk_next(gt));

      a_walk_end :
      assert property (p_walk_end(gt));

      a_walk_valid_busy :
      assert property (@(posedge clk) disable iff (!rst_n) ck_walk_valid[gt] == ck_walk_busy[gt]);

      a_walk_frees_all :
      assert property (p_walk_frees_all(gt));

      // The reorder buffer commits nothing of a thread in its walk, but for
      // the cycle of a flush that restarts it
      a_walk_no_commit :
      assert property (@(posedge clk) disable iff (!rst_n)
          ck_walk_valid[gt] && !walk_start |-> !commit_seen);
    end
  endgenerate

endmodule
