// Proof wrapper of the checkpoint unit with one tracked checkpoint.
module alp_ckpt_formal (
    clk,
    rn_ck_tid,
    rn_ck_reserve,
    rn_ck_write,
    rn_ck_write_id,
    rn_ck_write_tid,
    redir_valid,
    redir_kind,
    redir_ckpt,
    br_valid,
    br_ckpt,
    rl_valid,
    rl_commit,
    rl_tid,
    rl_fp,
    rl_lreg,
    rl_tag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MAP_BITS = MAP_ENTRIES * TAG_W;
  localparam CNT_W = CKPT_W + 1;

  input clk;
  input [THREAD_W-1:0] rn_ck_tid;
  input [CKPT_PER_GROUP-1:0] rn_ck_reserve;
  input [CKPT_PER_GROUP-1:0] rn_ck_write;
  input [CKPT_PER_GROUP*CKPT_W-1:0] rn_ck_write_id;
  input [THREAD_W-1:0] rn_ck_write_tid;
  input [NUM_THREADS-1:0] redir_valid;
  input [NUM_THREADS*2-1:0] redir_kind;
  input [NUM_THREADS*CKPT_W-1:0] redir_ckpt;
  input [BR_RESOLVE-1:0] br_valid;
  input [BR_RESOLVE*CKPT_W-1:0] br_ckpt;
  input [RL_SLOTS-1:0] rl_valid;
  input [RL_SLOTS-1:0] rl_commit;
  input [RL_SLOTS*THREAD_W-1:0] rl_tid;
  input [RL_SLOTS-1:0] rl_fp;
  input [RL_SLOTS*LREG_W-1:0] rl_lreg;
  input [RL_SLOTS*TAG_W-1:0] rl_tag;

  // RESET
  // Reset is held in the first cycle only. Data flops of the unit start from
  // any value.
  reg init = 1'b1;

  always @(posedge clk) init <= 1'b0;

  wire rst_n = !init;

  // UNIT
  // Map contents play no part in ownership, so the checkpoint maps written
  // are left open and fall out of the proof.
  wire [CKPT_PER_GROUP*MAP_BITS-1:0] rn_ck_write_map;
  wire [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_ok;
  wire [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_more;  // rename's, unused here
  wire [CKPT_PER_GROUP-1:0] ck_avail_valid;
  wire [CKPT_PER_GROUP*CKPT_W-1:0] ck_avail_id;
  wire [NUM_THREADS-1:0] ck_restore_valid;
  wire [NUM_THREADS*MAP_BITS-1:0] ck_restore_map;
  wire [NUM_THREADS-1:0] ck_walk_busy;
  wire [NUM_THREADS-1:0] ck_walk_valid;
  wire [NUM_THREADS*WALK_STEP_W-1:0] ck_walk_step;
  wire [NUM_THREADS*WALK_RATE*TAG_W-1:0] ck_walk_tag;
  wire [CNT_W-1:0] ck_free_count;
  wire [NUM_THREADS*NUM_CKPTS-1:0] ck_thread_live;
  wire ck_err;

  assign rn_ck_write_map = '0;
  // Offer of the reserving thread
  logic [CKPT_PER_GROUP-1:0] avail_of_tid;

  always @* begin
    avail_of_tid = ck_avail_ok[0+:CKPT_PER_GROUP];
    for (int t = 1; t < NUM_THREADS; t++) begin
      if (rn_ck_tid == t[THREAD_W-1:0]) avail_of_tid = ck_avail_ok[t*CKPT_PER_GROUP+:CKPT_PER_GROUP];
    end
  end

  assign ck_avail_valid = avail_of_tid;

  alp_ckpt u_ckpt (
      .clk             (clk),
      .rst_n           (rst_n),
      .rn_ck_tid       (rn_ck_tid),
      .ck_avail_valid  (ck_avail_ok),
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

  // RENAME CONTRACT
  // Rename reserves only offered ids and names a thread of the build.
  always @* begin
    assume (rn_ck_tid < NUM_THREADS);
    assume ((rn_ck_reserve & ~ck_avail_valid) == '0);
  end

  // TRACKED CHECKPOINT
  // A flop that keeps its value and has no reset holds an arbitrary constant
  reg [CKPT_W-1:0] track_id;

  always @(posedge clk) track_id <= track_id;

  // Redirects that act on the reserving thread and on the owner of the
  // tracked checkpoint (kind 3 is ignored). A mispredict of the reserving
  // thread acts only on a checkpoint that the unit's thread-live flops show
  // held by it. This proof reads those flops, and the bound checker holds
  // them equal to the owned vector in simulation (a_thread_live).
  reg [THREAD_W-1:0] track_owner;
  reg reserve_redirected;
  reg owner_flush;
  reg owner_mispredict;
  reg [CKPT_W-1:0] mispredict_id;
  integer t;

  always @* begin
    reserve_redirected = 1'b0;
    owner_flush = 1'b0;
    owner_mispredict = 1'b0;
    mispredict_id = '0;
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      if (rn_ck_tid == t && redir_valid[t] && (redir_kind[t*2+:2] == 2'd1 || redir_kind[t*2+:2] == 2'd2 ||
          (redir_kind[t*2+:2] == 2'd0 && ck_thread_live[t*NUM_CKPTS+redir_ckpt[t*CKPT_W+:CKPT_W]]))) begin
        reserve_redirected = 1'b1;
      end
      if (track_owner == t) begin
        owner_flush = redir_valid[t] && (redir_kind[t*2+:2] == 2'd1 || redir_kind[t*2+:2] == 2'd2);
        owner_mispredict = redir_valid[t] && redir_kind[t*2+:2] == 2'd0;
        mispredict_id = redir_ckpt[t*CKPT_W+:CKPT_W];
      end
    end
  end

  // Reservation of the tracked id that takes effect
  reg track_reserved;
  integer slot;

  always @* begin
    track_reserved = 1'b0;
    for (slot = 0; slot < CKPT_PER_GROUP; slot = slot + 1) begin
      if (rn_ck_reserve[slot] && ck_avail_id[slot*CKPT_W+:CKPT_W] == track_id && !reserve_redirected) begin
        track_reserved = 1'b1;
      end
    end
  end

  // The tracker holds the tracked checkpoint as live from its reservation
  // until an event that the specification says frees it. The ids that its
  // owner reserves after it are younger, and a mispredict on one of them, or
  // on an id the owner does not hold, leaves it live. A mispredict on any
  // other id may be on an older checkpoint, so the tracker lets go there, and
  // every check below is one the rules decide.
  reg track_live;
  reg [NUM_CKPTS-1:0] younger;
  reg track_freed;
  reg track_lost;
  reg [NUM_CKPTS-1:0] younger_new;

  always @* begin
    track_freed = 1'b0;
    track_lost = 1'b0;
    younger_new = '0;
    for (slot = 0; slot < BR_RESOLVE; slot = slot + 1) begin
      if (br_valid[slot] && br_ckpt[slot*CKPT_W+:CKPT_W] == track_id) track_freed = 1'b1;
    end
    if (owner_flush) begin
      track_freed = 1'b1;
    end else if (owner_mispredict) begin
      if (mispredict_id == track_id) track_freed = 1'b1;
      else if (!younger[mispredict_id]) track_lost = 1'b1;
    end
    if (rn_ck_tid == track_owner && !reserve_redirected) begin
      for (slot = 0; slot < CKPT_PER_GROUP; slot = slot + 1) begin
        if (rn_ck_reserve[slot]) younger_new[ck_avail_id[slot*CKPT_W+:CKPT_W]] = 1'b1;
      end
    end
  end

  // An id freed after it was reserved stays marked younger. A mispredict on
  // it is then an error of the owner, or names a later reservation, and
  // either way leaves the tracked checkpoint live.
  always @(posedge clk) begin
    if (!rst_n) begin
      track_live <= 1'b0;
      younger <= '0;
    end else if (!track_live) begin
      track_live <= track_reserved;
      track_owner <= rn_ck_tid;
      younger <= '0;
    end else if (track_freed || track_lost) begin
      track_live <= 1'b0;
    end else begin
      younger <= younger | younger_new;
    end
  end

  // EXCLUSIVE OWNERSHIP
  // A live checkpoint is never offered, so no group can reserve it again.
  reg track_offered;
  reg offer_twice;

  always @* begin
    track_offered = 1'b0;
    for (slot = 0; slot < CKPT_PER_GROUP; slot = slot + 1) begin
      if (ck_avail_valid[slot] && ck_avail_id[slot*CKPT_W+:CKPT_W] == track_id) track_offered = 1'b1;
    end
    offer_twice = ck_avail_valid[0] && ck_avail_valid[1] && ck_avail_id[0+:CKPT_W] == ck_avail_id[CKPT_W+:CKPT_W];
  end

  a_live_not_offered :
  assert property (!rst_n || !track_live || !track_offered);

  a_offer_distinct :
  assert property (!rst_n || !offer_twice);

endmodule
