// Branch checkpoints, commit maps and the commit-map walk
module alp_ckpt (
    clk,
    rst_n,
    rn_ck_tid,
    ck_avail_valid,
    ck_avail_more,
    ck_avail_id,
    rn_ck_reserve,
    rn_ck_write,
    rn_ck_write_id,
    rn_ck_write_tid,
    rn_ck_write_map,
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
    rl_tag,
    ck_restore_valid,
    ck_restore_map,
    ck_walk_busy,
    ck_walk_valid,
    ck_walk_step,
    ck_walk_tag,
    ck_free_count,
    ck_thread_live,
    ck_err
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MAP_BITS = MAP_ENTRIES * TAG_W;
  localparam CNT_W = CKPT_W + 1;
  localparam [CNT_W-1:0] ALL_CKPTS = NUM_CKPTS;
  localparam [CNT_W-1:0] RESERVE = CKPT_RESERVE;
  localparam WALK_RATE_W = MAP_IDX_W - WALK_STEP_W;
  localparam integer LAST_STEP_NUM = WALK_STEPS - 1;
  localparam [WALK_STEP_W-1:0] LAST_STEP = LAST_STEP_NUM[WALK_STEP_W-1:0];
  localparam [MAP_IDX_W-1:0] X0_INDEX = 0;

  // Offer after reset, with every other thread still owed its reserve
  localparam RESET_SPARE = NUM_CKPTS - (NUM_THREADS - 1) * CKPT_RESERVE;
  localparam RESET_OFFER = (RESET_SPARE < CKPT_PER_GROUP) ? RESET_SPARE : CKPT_PER_GROUP;
  localparam [CKPT_PER_GROUP-1:0] RESET_AVAIL = (1 << RESET_OFFER) - 1;
  localparam RESET_BEYOND = (RESET_SPARE < CKPT_PER_GROUP) ? 0 : RESET_SPARE - CKPT_PER_GROUP;
  localparam RESET_DEEP = (RESET_BEYOND < CKPT_PER_GROUP) ? RESET_BEYOND : CKPT_PER_GROUP;
  localparam [CKPT_PER_GROUP-1:0] RESET_MORE = (1 << RESET_DEEP) - 1;

  input clk;
  input rst_n;

  // RESERVATION
  input [THREAD_W-1:0] rn_ck_tid;
  output [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_valid;  // per thread
  output [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_avail_more;  // beyond the offer
  output [CKPT_PER_GROUP*CKPT_W-1:0] ck_avail_id;
  input [CKPT_PER_GROUP-1:0] rn_ck_reserve;

  // CHECKPOINT WRITE
  input [CKPT_PER_GROUP-1:0] rn_ck_write;
  input [CKPT_PER_GROUP*CKPT_W-1:0] rn_ck_write_id;
  input [THREAD_W-1:0] rn_ck_write_tid;
  input [CKPT_PER_GROUP*MAP_BITS-1:0] rn_ck_write_map;

  // REDIRECT AND RESOLUTION
  input [NUM_THREADS-1:0] redir_valid;
  input [NUM_THREADS*2-1:0] redir_kind;
  input [NUM_THREADS*CKPT_W-1:0] redir_ckpt;
  input [BR_RESOLVE-1:0] br_valid;
  input [BR_RESOLVE*CKPT_W-1:0] br_ckpt;

  // COMMITS
  input [RL_SLOTS-1:0] rl_valid;
  input [RL_SLOTS-1:0] rl_commit;
  input [RL_SLOTS*THREAD_W-1:0] rl_tid;
  input [RL_SLOTS-1:0] rl_fp;
  input [RL_SLOTS*LREG_W-1:0] rl_lreg;
  input [RL_SLOTS*TAG_W-1:0] rl_tag;

  // RESTORE AND WALK
  output [NUM_THREADS-1:0] ck_restore_valid;
  output [NUM_THREADS*MAP_BITS-1:0] ck_restore_map;
  output [NUM_THREADS-1:0] ck_walk_busy;
  output [NUM_THREADS-1:0] ck_walk_valid;
  output [NUM_THREADS*WALK_STEP_W-1:0] ck_walk_step;
  output [NUM_THREADS*WALK_RATE*TAG_W-1:0] ck_walk_tag;

  // STATUS
  output [CNT_W-1:0] ck_free_count;
  output [NUM_THREADS*NUM_CKPTS-1:0] ck_thread_live;  // per thread
  output ck_err;

  // REDIRECT QUALIFICATION
  // Every unit forms the same act bits from the thread-live flops below.
  // The mispredict check still sees a redirect whose checkpoint is not held,
  // because it sets the error.
  reg [NUM_THREADS*NUM_CKPTS-1:0] ck_thread_live_q;
  reg [NUM_THREADS-1:0] redir_seen;  // kind 3 is reserved and ignored
  wire [NUM_THREADS-1:0] redir_act;

  always @* begin : b_redirect_kind
    integer t;
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      redir_seen[t] = redir_valid[t] && (redir_kind[t*2+:2] != 2'd3);
    end
  end

  alp_redir_act u_redir_act (
      .redir_valid   (redir_valid),
      .redir_kind    (redir_kind),
      .redir_ckpt    (redir_ckpt),
      .ck_thread_live(ck_thread_live_q),
      .redir_act     (redir_act)
  );

  // FIRST CYCLE AFTER RESET
  // The speculative maps still equal the commit maps in that cycle, so an
  // exception or flush starts no walk and rename is ready from the next cycle.
  reg ck_started_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_started_q <= 1'b0;
    end else begin
      ck_started_q <= 1'b1;
    end
  end

  // CHECKPOINT STATE
  reg [NUM_CKPTS-1:0] ck_live_q;  // reserved or written
  reg [NUM_CKPTS*THREAD_W-1:0] ck_owner_q;
  reg [NUM_CKPTS*NUM_CKPTS-1:0] ck_older_q;  // bit c*N+d: c older than d
  reg [NUM_CKPTS*MAP_BITS-1:0] ck_map_q;

  // Checkpoints freed in the cycle before are still live here and leave the
  // live vector at the next edge. The checks read the owned vector, so a
  // checkpoint that is being released is neither owned nor offered.
  reg [NUM_CKPTS-1:0] ck_release_q;
  wire [NUM_CKPTS-1:0] owned = ck_live_q & ~ck_release_q;

  // Offer state, registered from the next live vector
  reg [CNT_W-1:0] ck_free_q;
  reg [CKPT_PER_GROUP*CKPT_W-1:0] ck_offer_id_q;
  reg [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_offer_ok_q;
  reg [NUM_THREADS*CKPT_PER_GROUP-1:0] ck_more_ok_q;

  // COMMIT MAPS AND WALK STATE
  reg [NUM_THREADS*MAP_BITS-1:0] ck_commit_q;
  reg [NUM_THREADS-1:0] ck_walk_active_q;
  reg [NUM_THREADS*WALK_STEP_W-1:0] ck_walk_step_q;
  reg [NUM_THREADS*WALK_RATE*TAG_W-1:0] ck_walk_tag_q;

  // RESTORE REGISTERS
  reg [NUM_THREADS-1:0] ck_restore_valid_q;
  reg [NUM_THREADS*MAP_BITS-1:0] ck_restore_map_q;

  // NEXT STATE
  reg [CKPT_PER_GROUP-1:0] avail_valid;
  reg tid_redirect;
  reg [CKPT_PER_GROUP-1:0] res_take;
  reg [NUM_CKPTS-1:0] res_mask;
  reg [NUM_CKPTS-1:0] owner_match;
  reg [NUM_CKPTS-1:0] release_next;
  reg [NUM_CKPTS-1:0] br_free;
  reg br_bad;
  reg mis_bad;
  reg [NUM_THREADS-1:0] restore_valid;
  reg [NUM_THREADS-1:0] walk_start;
  reg [NUM_CKPTS-1:0] live_next;
  reg [NUM_CKPTS*THREAD_W-1:0] owner_next;
  reg [NUM_CKPTS*NUM_CKPTS-1:0] older_next;
  reg [NUM_THREADS*NUM_CKPTS-1:0] thread_live_next;
  reg [CNT_W-1:0] free_next;
  reg [CKPT_PER_GROUP*CKPT_W-1:0] offer_id_next;
  reg [NUM_THREADS*CKPT_PER_GROUP-1:0] offer_ok_next;
  reg [NUM_THREADS*CKPT_PER_GROUP-1:0] more_ok_next;
  reg [NUM_CKPTS*CKPT_PER_GROUP-1:0] store_slot;
  reg [NUM_CKPTS-1:0] store_we;
  reg [NUM_THREADS*MAP_BITS-1:0] commit_next;
  reg [NUM_THREADS-1:0] walk_active_next;
  reg [NUM_THREADS*WALK_STEP_W-1:0] walk_step_next;
  reg [NUM_THREADS*WALK_RATE*TAG_W-1:0] walk_tag_next;

  // OFFER SELECT
  always @* begin : b_offer_select
    integer t;
    avail_valid  = {CKPT_PER_GROUP{1'b0}};
    tid_redirect = 1'b0;
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      if (rn_ck_tid == t[THREAD_W-1:0]) begin
        avail_valid  = ck_offer_ok_q[t*CKPT_PER_GROUP+:CKPT_PER_GROUP];
        tid_redirect = redir_act[t];
      end
    end
  end

  // RESERVATION
  // A thread redirected in this cycle has its group in RN1 killed, so its
  // reservation is dropped rather than left behind as a leak. The reserve
  // bits arrive late (the offer and take exception), so the slot that would
  // take each checkpoint is decoded from flops and a reserve bit only
  // qualifies it.
  reg [NUM_CKPTS*CKPT_PER_GROUP-1:0] slot_takes;  // bit c*slots+s: slot s would take c

  always @* begin : b_reserve
    integer s;
    integer c;
    res_take = rn_ck_reserve & avail_valid & {CKPT_PER_GROUP{~tid_redirect}};
    for (c = 0; c < NUM_CKPTS; c = c + 1) begin
      for (s = 0; s < CKPT_PER_GROUP; s = s + 1) begin
        slot_takes[c*CKPT_PER_GROUP+s] = avail_valid[s] && !tid_redirect &&
                                         (ck_offer_id_q[s*CKPT_W+:CKPT_W] == c[CKPT_W-1:0]);
      end
      res_mask[c] = |(rn_ck_reserve & slot_takes[c*CKPT_PER_GROUP+:CKPT_PER_GROUP]);
    end
  end

  // RESOLUTION
  always @* begin : b_resolve
    integer s;
    reg [CKPT_W-1:0] id;
    br_free = {NUM_CKPTS{1'b0}};
    br_bad  = 1'b0;
    for (s = 0; s < BR_RESOLVE; s = s + 1) begin
      id = br_ckpt[s*CKPT_W+:CKPT_W];
      if (br_valid[s]) begin
        if (!owned[id]) begin
          br_bad = 1'b1;
        end else begin
          br_free[id] = 1'b1;
        end
      end
    end
  end

  // REDIRECTS
  always @* begin : b_redirect
    integer t;
    integer c;
    reg [CKPT_W-1:0] id;
    release_next = br_free;
    mis_bad = 1'b0;
    restore_valid = {NUM_THREADS{1'b0}};
    walk_start = {NUM_THREADS{1'b0}};
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      for (c = 0; c < NUM_CKPTS; c = c + 1) begin
        owner_match[c] = owned[c] && (ck_owner_q[c*THREAD_W+:THREAD_W] == t[THREAD_W-1:0]);
      end
      id = redir_ckpt[t*CKPT_W+:CKPT_W];

      // mispredict
      if (redir_seen[t] && (redir_kind[t*2+:2] == REDIR_MISPREDICT)) begin
        if (owner_match[id]) begin
          restore_valid[t] = 1'b1;
          release_next[id] = 1'b1;
          release_next = release_next | (ck_older_q[id*NUM_CKPTS+:NUM_CKPTS] & owner_match);
        end else begin
          mis_bad = 1'b1;
        end
      end

      // exception or flush
      if (redir_act[t] && (redir_kind[t*2+:2] != REDIR_MISPREDICT)) begin
        walk_start[t] = ck_started_q;
        release_next  = release_next | owner_match;
      end
    end
  end

  // LIVE, OWNER AND AGE
  always @* begin : b_age
    integer c;
    integer d;
    integer s;
    integer k;
    live_next  = owned | res_mask;
    owner_next = ck_owner_q;
    older_next = ck_older_q;
    for (c = 0; c < NUM_CKPTS; c = c + 1) begin
      if (res_mask[c]) begin
        owner_next[c*THREAD_W+:THREAD_W] = rn_ck_tid;
      end
    end

    // A new checkpoint is younger than every live one of its thread and than
    // an earlier slot reserved at the same edge. The row and column of every
    // offered checkpoint are written whether or not it is reserved, to keep
    // the late reserve bits off the age matrix. An offered checkpoint is not
    // live, and a row is only read through the owned vector, so the entries
    // written for one that is not taken are never used.
    for (c = 0; c < NUM_CKPTS; c = c + 1) begin
      for (d = 0; d < NUM_CKPTS; d = d + 1) begin
        if (|slot_takes[d*CKPT_PER_GROUP+:CKPT_PER_GROUP]) begin
          older_next[c*NUM_CKPTS+d] = owned[c] && (ck_owner_q[c*THREAD_W+:THREAD_W] == rn_ck_tid);
        end else if (|slot_takes[c*CKPT_PER_GROUP+:CKPT_PER_GROUP]) begin
          older_next[c*NUM_CKPTS+d] = 1'b0;
        end
      end
    end
    for (s = 1; s < CKPT_PER_GROUP; s = s + 1) begin
      for (k = 0; k < s; k = k + 1) begin
        if (avail_valid[s] && avail_valid[k] && !tid_redirect) begin
          older_next[ck_offer_id_q[k*CKPT_W+:CKPT_W]*NUM_CKPTS+ck_offer_id_q[s*CKPT_W+:CKPT_W]] = 1'b1;
        end
      end
    end
  end

  // THREAD-LIVE VECTORS
  // The owned vector of the next cycle split by owner, so the other units
  // read it from flops. Each bit is formed for a checkpoint kept and for one
  // taken by the reservation, and the reservation selects at the end.
  reg [NUM_THREADS*NUM_CKPTS-1:0] live_if_kept;
  reg [NUM_THREADS*NUM_CKPTS-1:0] live_if_taken;

  always @* begin : b_thread_live
    integer t;
    integer c;
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      for (c = 0; c < NUM_CKPTS; c = c + 1) begin
        live_if_kept[t*NUM_CKPTS+c] = owned[c] && !release_next[c] &&
            (ck_owner_q[c*THREAD_W+:THREAD_W] == t[THREAD_W-1:0]);
        live_if_taken[t*NUM_CKPTS+c] = !release_next[c] && (rn_ck_tid == t[THREAD_W-1:0]);
        thread_live_next[t*NUM_CKPTS+c] = res_mask[c] ? live_if_taken[t*NUM_CKPTS+c] :
                                                        live_if_kept[t*NUM_CKPTS+c];
      end
    end
  end

  // OFFER FOR THE NEXT CYCLE
  // The reservation arrives late, behind rename's advance decision, so the
  // offer is worked out for every set of reserved slots and the set taken
  // selects it at the end. The releases of this cycle still count as live
  // until the edge after, so no redirect or resolution port is on this path.
  localparam RES_CASES = 1 << CKPT_PER_GROUP;
  localparam OFFER_BITS = CNT_W + CKPT_PER_GROUP * CKPT_W + 2 * NUM_THREADS * CKPT_PER_GROUP;

  // Lowest free ids, each found with a prefix OR, so that no running count
  // sits on the search
  function automatic [CKPT_PER_GROUP*CKPT_W-1:0] lowest_free;
    input [NUM_CKPTS-1:0] free;
    integer s;
    integer c;
    reg [NUM_CKPTS-1:0] left;
    reg [NUM_CKPTS-1:0] first;
    reg below;
    reg [CKPT_W-1:0] id;
    begin
      left = free;
      lowest_free = {(CKPT_PER_GROUP * CKPT_W) {1'b0}};
      for (s = 0; s < CKPT_PER_GROUP; s = s + 1) begin
        below = 1'b0;
        id = {CKPT_W{1'b0}};
        for (c = 0; c < NUM_CKPTS; c = c + 1) begin
          first[c] = left[c] && !below;
          below = below || left[c];
          if (first[c]) begin
            id = id | c[CKPT_W-1:0];
          end
        end
        left = left & ~first;
        lowest_free[s*CKPT_W+:CKPT_W] = id;
      end
    end
  endfunction

  // BASE FIGURES
  // Counted once from flops. A case only takes its own ids out of them.
  reg [CNT_W-1:0] base_free;
  reg [NUM_THREADS*CNT_W-1:0] base_held;

  always @* begin : b_offer_base
    integer c;
    integer t;
    base_free = {CNT_W{1'b0}};
    base_held = {(NUM_THREADS * CNT_W) {1'b0}};
    for (c = 0; c < NUM_CKPTS; c = c + 1) begin
      base_free = base_free + {{(CNT_W - 1) {1'b0}}, !owned[c]};
      for (t = 0; t < NUM_THREADS; t = t + 1) begin
        base_held[t*CNT_W+:CNT_W] = base_held[t*CNT_W+:CNT_W] +
            {{(CNT_W - 1) {1'b0}}, owned[c] && (ck_owner_q[c*THREAD_W+:THREAD_W] == t[THREAD_W-1:0])};
      end
    end
  end

  reg [OFFER_BITS-1:0] offer_case[0:RES_CASES-1];

  // Thread t may take a checkpoint only while the free count after taking it
  // covers the reserve still owed to every other thread. The further
  // thermometer gives how many more than one group's worth the thread could
  // take, and only rename's bound checker reads it.
  always @* begin : b_offer_cases
    integer r;
    integer s;
    integer t;
    integer u;
    reg [NUM_CKPTS-1:0] case_mask;
    reg [CNT_W-1:0] taken;
    reg [CNT_W-1:0] free;
    reg [CNT_W-1:0] held;
    reg [CNT_W:0] shortfall;
    reg [CNT_W+1:0] owed;
    reg [NUM_THREADS*CKPT_PER_GROUP-1:0] offer_ok;
    reg [NUM_THREADS*CKPT_PER_GROUP-1:0] more_ok;
    for (r = 0; r < RES_CASES; r = r + 1) begin
      case_mask = {NUM_CKPTS{1'b0}};
      taken = {CNT_W{1'b0}};
      for (s = 0; s < CKPT_PER_GROUP; s = s + 1) begin
        if (r[s]) begin
          case_mask[ck_offer_id_q[s*CKPT_W+:CKPT_W]] = 1'b1;
          taken = taken + 1'b1;
        end
      end
      free = base_free - taken;
      for (t = 0; t < NUM_THREADS; t = t + 1) begin
        owed = {(CNT_W + 2) {1'b0}};
        for (u = 0; u < NUM_THREADS; u = u + 1) begin
          held = base_held[u*CNT_W+:CNT_W];
          if (rn_ck_tid == u[THREAD_W-1:0]) begin
            held = held + taken;
          end
          shortfall = {1'b0, RESERVE} - {1'b0, held};
          if ((u != t) && !shortfall[CNT_W]) begin
            owed = owed + {1'b0, shortfall};
          end
        end
        for (s = 0; s < CKPT_PER_GROUP; s = s + 1) begin
          offer_ok[t*CKPT_PER_GROUP+s] = ({2'b00, free} > owed + s[CNT_W+1:0]);
          more_ok[t*CKPT_PER_GROUP+s] = ({2'b00, free} > owed + s[CNT_W+1:0] + CKPT_PER_GROUP[CNT_W+1:0]);
        end
      end
      offer_case[r] = {free, lowest_free(~(owned | case_mask)), offer_ok, more_ok};
    end
  end

  always @* begin : b_offer
    {free_next, offer_id_next, offer_ok_next, more_ok_next} = offer_case[res_take];
  end

  // CHECKPOINT STORE WRITE
  // A write is checked against the owner in the cycle it arrives and lands
  // in the store one cycle later. The maps come out of RN2 late in the
  // cycle and the store select fans out to every checkpoint, so the two are
  // kept in separate cycles. Only a checkpoint that its writer's thread
  // holds is written. Rename sends the write from its flops, so a group
  // killed by a redirect of its thread in this cycle is dropped here.
  reg [CKPT_PER_GROUP-1:0] write_ok;
  reg write_killed;
  reg [CKPT_PER_GROUP-1:0] ck_wr_valid_q;
  reg [CKPT_PER_GROUP*CKPT_W-1:0] ck_wr_id_q;
  reg [CKPT_PER_GROUP*MAP_BITS-1:0] ck_wr_map_q;

  always @* begin : b_write_check
    integer s;
    integer t;
    reg [CKPT_W-1:0] id;
    write_killed = 1'b0;
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      if (rn_ck_write_tid == t[THREAD_W-1:0]) write_killed = redir_act[t];
    end
    for (s = 0; s < CKPT_PER_GROUP; s = s + 1) begin
      id = rn_ck_write_id[s*CKPT_W+:CKPT_W];
      write_ok[s] = rn_ck_write[s] && !write_killed && owned[id] &&
                    (ck_owner_q[id*THREAD_W+:THREAD_W] == rn_ck_write_tid);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_wr_valid_q <= {CKPT_PER_GROUP{1'b0}};
    end else begin
      ck_wr_valid_q <= write_ok;
    end
  end

  always @(posedge clk) begin
    ck_wr_id_q  <= rn_ck_write_id;
    ck_wr_map_q <= rn_ck_write_map;
  end

  always @* begin : b_store_write
    integer s;
    reg [CKPT_W-1:0] id;
    store_we   = {NUM_CKPTS{1'b0}};
    store_slot = {(NUM_CKPTS * CKPT_PER_GROUP) {1'b0}};
    for (s = 0; s < CKPT_PER_GROUP; s = s + 1) begin
      id = ck_wr_id_q[s*CKPT_W+:CKPT_W];
      if (ck_wr_valid_q[s]) begin
        store_we[id] = 1'b1;
        store_slot[id*CKPT_PER_GROUP+:CKPT_PER_GROUP] = {CKPT_PER_GROUP{1'b0}};
        store_slot[id*CKPT_PER_GROUP+s] = 1'b1;
      end
    end
  end

  // COMMIT MAP UPDATE
  // Slots are taken in order, so the youngest commit to an entry wins.
  // Integer x0 stays on the zero register.
  always @* begin : b_commit
    integer t;
    integer s;
    reg [MAP_IDX_W-1:0] map_index;
    commit_next = ck_commit_q;
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      for (s = 0; s < RL_SLOTS; s = s + 1) begin
        map_index = {rl_fp[s], rl_lreg[s*LREG_W+:LREG_W]};
        if (rl_valid[s] && rl_commit[s] && (rl_tid[s*THREAD_W+:THREAD_W] == t[THREAD_W-1:0]) &&
            (map_index != X0_INDEX)) begin
          commit_next[t*MAP_BITS+map_index*TAG_W+:TAG_W] = rl_tag[s*TAG_W+:TAG_W];
        end
      end
    end
  end

  // WALK STEP
  // A flush during a walk starts it again from step 0
  always @* begin : b_walk_step
    integer t;
    reg [WALK_STEP_W-1:0] step;
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      step = ck_walk_step_q[t*WALK_STEP_W+:WALK_STEP_W];
      walk_active_next[t] = ck_walk_active_q[t];
      walk_step_next[t*WALK_STEP_W+:WALK_STEP_W] = step;
      if (walk_start[t]) begin
        walk_active_next[t] = 1'b1;
        walk_step_next[t*WALK_STEP_W+:WALK_STEP_W] = {WALK_STEP_W{1'b0}};
      end else if (ck_walk_active_q[t]) begin
        if (step == LAST_STEP) begin
          walk_active_next[t] = 1'b0;
          walk_step_next[t*WALK_STEP_W+:WALK_STEP_W] = {WALK_STEP_W{1'b0}};
        end else begin
          walk_step_next[t*WALK_STEP_W+:WALK_STEP_W] = step + 1'b1;
        end
      end
    end
  end

  // WALK READ
  // The entries of the next step are read from the commit map as it will
  // stand after this edge, so the walk tags leave flops and still carry the
  // commits of the cycle before.
  always @* begin : b_walk_read
    integer t;
    integer k;
    reg [MAP_IDX_W-1:0] walk_index;
    for (t = 0; t < NUM_THREADS; t = t + 1) begin
      for (k = 0; k < WALK_RATE; k = k + 1) begin
        walk_index = {walk_step_next[t*WALK_STEP_W+:WALK_STEP_W], k[WALK_RATE_W-1:0]};
        walk_tag_next[(t*WALK_RATE+k)*TAG_W+:TAG_W] = commit_next[t*MAP_BITS+walk_index*TAG_W+:TAG_W];
      end
    end
  end

  // CONTROL REGISTERS
  // The error leaves a flop because the control block sets its sticky bit
  // from it, so the status bit is set a cycle after the bad request.
  reg ck_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_err_q <= 1'b0;
      ck_release_q <= {NUM_CKPTS{1'b0}};
      ck_restore_valid_q <= {NUM_THREADS{1'b0}};
      ck_live_q <= {NUM_CKPTS{1'b0}};
      ck_owner_q <= {(NUM_CKPTS * THREAD_W) {1'b0}};
      ck_thread_live_q <= {(NUM_THREADS * NUM_CKPTS) {1'b0}};
      ck_older_q <= {(NUM_CKPTS * NUM_CKPTS) {1'b0}};
      ck_free_q <= ALL_CKPTS;
      ck_offer_ok_q <= {NUM_THREADS{RESET_AVAIL}};
      ck_more_ok_q <= {NUM_THREADS{RESET_MORE}};
    end else begin
      ck_err_q <= br_bad | mis_bad;
      ck_release_q <= release_next;
      ck_restore_valid_q <= restore_valid;
      ck_live_q <= live_next;
      ck_owner_q <= owner_next;
      ck_thread_live_q <= thread_live_next;
      ck_older_q <= older_next;
      ck_free_q <= free_next;
      ck_offer_ok_q <= offer_ok_next;
      ck_more_ok_q <= more_ok_next;
    end
  end

  genvar gs;
  generate
    for (gs = 0; gs < CKPT_PER_GROUP; gs = gs + 1) begin : g_offer_id
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ck_offer_id_q[gs*CKPT_W+:CKPT_W] <= gs[CKPT_W-1:0];
        end else begin
          ck_offer_id_q[gs*CKPT_W+:CKPT_W] <= offer_id_next[gs*CKPT_W+:CKPT_W];
        end
      end
    end
  endgenerate

  // CHECKPOINT STORE
  genvar gc;
  generate
    for (gc = 0; gc < NUM_CKPTS; gc = gc + 1) begin : g_store
      reg [MAP_BITS-1:0] store_data;
      integer gk;
      always @* begin
        store_data = ck_wr_map_q[0+:MAP_BITS];
        for (gk = 0; gk < CKPT_PER_GROUP; gk = gk + 1) begin
          if (store_slot[gc*CKPT_PER_GROUP+gk]) begin
            store_data = ck_wr_map_q[gk*MAP_BITS+:MAP_BITS];
          end
        end
      end

      always @(posedge clk) begin
        if (store_we[gc]) begin
          ck_map_q[gc*MAP_BITS+:MAP_BITS] <= store_data;
        end
      end
    end
  endgenerate

  // COMMIT MAPS AND WALK
  genvar gt;
  generate
    for (gt = 0; gt < NUM_THREADS; gt = gt + 1) begin : g_thread
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ck_commit_q[gt*MAP_BITS+:MAP_BITS] <= {MAP_ENTRIES{ZERO_TAG}};
        end else begin
          ck_commit_q[gt*MAP_BITS+:MAP_BITS] <= commit_next[gt*MAP_BITS+:MAP_BITS];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ck_walk_active_q[gt] <= 1'b0;
          ck_walk_step_q[gt*WALK_STEP_W+:WALK_STEP_W] <= {WALK_STEP_W{1'b0}};
        end else begin
          ck_walk_active_q[gt] <= walk_active_next[gt];
          ck_walk_step_q[gt*WALK_STEP_W+:WALK_STEP_W] <= walk_step_next[gt*WALK_STEP_W+:WALK_STEP_W];
        end
      end

      always @(posedge clk) begin
        if (walk_active_next[gt]) begin
          ck_walk_tag_q[gt*WALK_RATE*TAG_W+:WALK_RATE*TAG_W] <=
              walk_tag_next[gt*WALK_RATE*TAG_W+:WALK_RATE*TAG_W];
        end
      end

      // The restore map is registered and rename loads it a cycle after the
      // mispredict. A restore in the cycle before the store write takes the
      // map from the write register.
      reg [MAP_BITS-1:0] restore_map;
      integer gw;

      always @* begin
        restore_map = ck_map_q[redir_ckpt[gt*CKPT_W+:CKPT_W]*MAP_BITS+:MAP_BITS];
        for (gw = 0; gw < CKPT_PER_GROUP; gw = gw + 1) begin
          if (ck_wr_valid_q[gw] && (ck_wr_id_q[gw*CKPT_W+:CKPT_W] == redir_ckpt[gt*CKPT_W+:CKPT_W])) begin
            restore_map = ck_wr_map_q[gw*MAP_BITS+:MAP_BITS];
          end
        end
      end

      always @(posedge clk) begin
        if (restore_valid[gt]) begin
          ck_restore_map_q[gt*MAP_BITS+:MAP_BITS] <= restore_map;
        end
      end
    end
  endgenerate

  // OUTPUTS
  assign ck_avail_valid = ck_offer_ok_q;
  assign ck_avail_more = ck_more_ok_q;
  assign ck_avail_id = ck_offer_id_q;
  assign ck_restore_valid = ck_restore_valid_q;
  assign ck_restore_map = ck_restore_map_q;
  assign ck_walk_busy = ck_walk_active_q;
  assign ck_walk_valid = ck_walk_active_q;
  assign ck_walk_step = ck_walk_step_q;
  assign ck_walk_tag = ck_walk_tag_q;
  assign ck_free_count = ck_free_q;
  assign ck_thread_live = ck_thread_live_q;
  assign ck_err = ck_err_q;

endmodule
