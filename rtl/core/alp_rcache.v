// Register cache of one register file, fully associative and keyed by tag
module alp_rcache (
    clk,
    rst_n,
    cs_rc_en,
    ra_rc_tag,
    rc_hit,
    rc_data,
    ra_served_valid,
    ra_served_tag,
    ra_served_cache,
    wb_tag,
    wb_wb1_valid,
    wb_wb1_tag,
    wb_wb1_data,
    rn_use_valid,
    rn_use_tag,
    rn_alloc_valid,
    rn_alloc_tag,
    al_free_valid,
    al_free_tag,
    ra_fill_valid,
    ra_fill_tag,
    ra_fill_data,
    ra_fill_tid,
    ra_fill_first,
    redir_valid,
    rc_err_fill
);

  // Build constants are shared by every unit, so not all are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam OPNDS = IS_FP ? FP_RD_SLOTS * FP_RD_OPS : INT_RD_SLOTS * INT_RD_OPS;
  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam RC_ENTRIES = IS_FP ? FP_RC_ENTRIES : INT_RC_ENTRIES;
  localparam FP_FILLS = FP_RD_SLOTS * RC_FILL_SLOT;
  localparam NUM_CANDS = WB_PORTS;
  localparam LIST_LEN = 2 * NUM_CANDS;
  localparam USES = RN_WIDTH * NUM_SRCS;
  localparam REDIR_WINDOW = 2;  // cycles after a redirect that drop its fills
  localparam [USE_W-1:0] USE_MAX = {USE_W{1'b1}};
  localparam RC_CODE_W = $clog2(RC_ENTRIES + 1);  // entry index plus one
  localparam FILL_CODE_W = $clog2(FP_FILLS + 1);

  input clk;
  input rst_n;
  input cs_rc_en;

  // LOOKUP
  input [OPNDS*TAG_W-1:0] ra_rc_tag;
  output [OPNDS-1:0] rc_hit;
  output [OPNDS*DATA_W-1:0] rc_data;

  // SERVED REQUESTS
  input [OPNDS-1:0] ra_served_valid;
  input [OPNDS*TAG_W-1:0] ra_served_tag;
  input [OPNDS-1:0] ra_served_cache;

  // WRITEBACK
  input [WB_PORTS*TAG_W-1:0] wb_tag;  // bus tags, a cycle ahead of WB1
  input [WB_PORTS-1:0] wb_wb1_valid;
  input [WB_PORTS*TAG_W-1:0] wb_wb1_tag;
  input [WB_PORTS*DATA_W-1:0] wb_wb1_data;

  // RENAME
  input [USES-1:0] rn_use_valid;
  input [USES*TAG_W-1:0] rn_use_tag;
  input [RN_WIDTH-1:0] rn_alloc_valid;
  input [RN_WIDTH*TAG_W-1:0] rn_alloc_tag;

  // FREES
  input [RL_SLOTS-1:0] al_free_valid;
  input [RL_SLOTS*TAG_W-1:0] al_free_tag;

  // REPLAY FILLS
  // The integer instance ignores the fills and redirects.
  /* verilator lint_off UNUSEDSIGNAL */
  input [FP_FILLS-1:0] ra_fill_valid;
  input [FP_FILLS*TAG_W-1:0] ra_fill_tag;
  input [FP_FILLS*DATA_W-1:0] ra_fill_data;
  input [FP_FILLS*THREAD_W-1:0] ra_fill_tid;
  input [FP_RD_SLOTS-1:0] ra_fill_first;
  input [NUM_THREADS-1:0] redir_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // ERRORS
  output rc_err_fill;

  integer i;
  integer o;
  integer f;
  integer c;
  integer d;
  integer s;
  integer t;

  // ENTRY STATE
  reg [RC_ENTRIES-1:0] rc_valid_q;
  reg [RC_ENTRIES*TAG_W-1:0] rc_tag_q;
  reg [RC_ENTRIES*DATA_W-1:0] rc_data_q;
  reg [RC_ENTRIES*USE_W-1:0] rc_rem_q;

  // FILL ENTRY STATE
  // Present in both classes; the integer instance never takes a fill, so its
  // fill entries stay invalid and are removed by synthesis.
  reg [FP_FILLS-1:0] rc_fill_valid_q;
  reg [FP_FILLS*TAG_W-1:0] rc_fill_tag_q;
  reg [FP_FILLS*DATA_W-1:0] rc_fill_data_q;
  reg [FP_RD_SLOTS*THREAD_W-1:0] rc_fill_tid_q;  // thread of the slot's fills

  // STORED TAGS FREED NOW
  reg [RC_ENTRIES-1:0] rc_freed_now;
  reg [FP_FILLS-1:0] rc_fill_freed_now;

  always @* begin
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      rc_freed_now[i] = 1'b0;
      for (f = 0; f < RL_SLOTS; f = f + 1) begin
        if (al_free_valid[f] && al_free_tag[f*TAG_W+:TAG_W] == rc_tag_q[i*TAG_W+:TAG_W]) begin
          rc_freed_now[i] = 1'b1;
        end
      end
    end

    for (i = 0; i < FP_FILLS; i = i + 1) begin
      rc_fill_freed_now[i] = 1'b0;
      for (f = 0; f < RL_SLOTS; f = f + 1) begin
        if (al_free_valid[f] && al_free_tag[f*TAG_W+:TAG_W] == rc_fill_tag_q[i*TAG_W+:TAG_W]) begin
          rc_fill_freed_now[i] = 1'b1;
        end
      end
    end
  end

  // TAG COMPARE R0
  // The low and high tag fields are compared apart and joined per entry.
  reg [OPNDS*RC_ENTRIES-1:0] rc_match_r0;
  reg [  OPNDS*FP_FILLS-1:0] rc_fill_match_r0;

  always @* begin
    for (o = 0; o < OPNDS; o = o + 1) begin
      for (i = 0; i < RC_ENTRIES; i = i + 1) begin
        rc_match_r0[o*RC_ENTRIES+i] =
            rc_tag_q[i*TAG_W+:ENTRY_W] == ra_rc_tag[o*TAG_W+:ENTRY_W] &&
            rc_tag_q[i*TAG_W+ENTRY_W+:BANK_W] == ra_rc_tag[o*TAG_W+ENTRY_W+:BANK_W];
      end
      for (i = 0; i < FP_FILLS; i = i + 1) begin
        rc_fill_match_r0[o*FP_FILLS+i] =
            rc_fill_tag_q[i*TAG_W+:ENTRY_W] == ra_rc_tag[o*TAG_W+:ENTRY_W] &&
            rc_fill_tag_q[i*TAG_W+ENTRY_W+:BANK_W] == ra_rc_tag[o*TAG_W+ENTRY_W+:BANK_W];
      end
    end
  end

  // HIT R0
  // A request whose tag is freed in this cycle misses. A request can only
  // match an entry of its own tag, so the free can be compared with the
  // stored tags or with the request tags. The integer cache compares the
  // stored tags, because its free tags already drive the invalidation
  // compares and a compare per request would load them further. The FP
  // cache, with half as many requests, compares the request tags, which takes
  // the free off the entry tree. The enable joins after the tree, and fill
  // entries answer whether or not the cache is enabled.
  reg [OPNDS-1:0] rc_hit_r0;
  reg [OPNDS-1:0] rc_req_freed;
  reg [RC_ENTRIES-1:0] rc_live;
  reg [FP_FILLS-1:0] rc_fill_live;

  always @* begin
    if (IS_FP != 0) begin
      rc_live = rc_valid_q;
      rc_fill_live = rc_fill_valid_q;
    end else begin
      rc_live = rc_valid_q & ~rc_freed_now;
      rc_fill_live = rc_fill_valid_q & ~rc_fill_freed_now;
    end

    for (o = 0; o < OPNDS; o = o + 1) begin
      rc_req_freed[o] = 1'b0;
      for (f = 0; f < RL_SLOTS; f = f + 1) begin
        if ((IS_FP != 0) && al_free_valid[f] &&
            al_free_tag[f*TAG_W+:TAG_W] == ra_rc_tag[o*TAG_W+:TAG_W]) begin
          rc_req_freed[o] = 1'b1;
        end
      end
      rc_hit_r0[o] = !rc_req_freed[o] &&
          ((cs_rc_en && |(rc_match_r0[o*RC_ENTRIES+:RC_ENTRIES] & rc_live)) ||
          |(rc_fill_match_r0[o*FP_FILLS+:FP_FILLS] & rc_fill_live));
    end
  end

  assign rc_hit = rc_hit_r0;

  // DATA SELECT R0
  // The matching entry is encoded as its index plus one, zero for none, and
  // the value is selected by that code. The match bits then load only the hit
  // tree and a few code gates, and the wide value select hangs off the code.
  // At most one valid entry holds a tag, but several fills can, so the first
  // matching fill gives the fill code. A fill and a use-based entry of one tag
  // hold the same value, so their values are ORed.
  reg [OPNDS*RC_CODE_W-1:0] rc_code_r0;
  reg [OPNDS*FILL_CODE_W-1:0] rc_fill_code_r0;
  reg [OPNDS*DATA_W-1:0] rc_data_r0;
  reg [RC_CODE_W-1:0] rc_code;
  reg [FILL_CODE_W-1:0] rc_fill_code;
  reg [RC_CODE_W-1:0] rc_code_of;  // code of the entry in the loop
  reg [FILL_CODE_W-1:0] rc_fill_code_of;
  reg [DATA_W-1:0] rc_lookup_data;

  always @* begin
    for (o = 0; o < OPNDS; o = o + 1) begin
      rc_code = {RC_CODE_W{1'b0}};
      rc_code_of = {RC_CODE_W{1'b0}};
      for (i = 0; i < RC_ENTRIES; i = i + 1) begin
        rc_code_of = rc_code_of + 1'b1;
        if (rc_valid_q[i] && rc_match_r0[o*RC_ENTRIES+i]) begin
          rc_code = rc_code | rc_code_of;
        end
      end
      rc_fill_code = {FILL_CODE_W{1'b0}};
      rc_fill_code_of = {FILL_CODE_W{1'b0}};
      for (i = 0; i < FP_FILLS; i = i + 1) begin
        rc_fill_code_of = rc_fill_code_of + 1'b1;
        if (rc_fill_valid_q[i] && rc_fill_match_r0[o*FP_FILLS+i] &&
            rc_fill_code == {FILL_CODE_W{1'b0}}) begin
          rc_fill_code = rc_fill_code_of;
        end
      end
      rc_code_r0[o*RC_CODE_W+:RC_CODE_W] = rc_code;
      rc_fill_code_r0[o*FILL_CODE_W+:FILL_CODE_W] = rc_fill_code;
    end

    for (o = 0; o < OPNDS; o = o + 1) begin
      rc_lookup_data = {DATA_W{1'b0}};
      rc_code_of = {RC_CODE_W{1'b0}};
      for (i = 0; i < RC_ENTRIES; i = i + 1) begin
        rc_code_of = rc_code_of + 1'b1;
        if (rc_code_r0[o*RC_CODE_W+:RC_CODE_W] == rc_code_of) begin
          rc_lookup_data = rc_lookup_data | rc_data_q[i*DATA_W+:DATA_W];
        end
      end
      rc_fill_code_of = {FILL_CODE_W{1'b0}};
      for (i = 0; i < FP_FILLS; i = i + 1) begin
        rc_fill_code_of = rc_fill_code_of + 1'b1;
        if (rc_fill_code_r0[o*FILL_CODE_W+:FILL_CODE_W] == rc_fill_code_of) begin
          rc_lookup_data = rc_lookup_data | rc_fill_data_q[i*DATA_W+:DATA_W];
        end
      end
      rc_data_r0[o*DATA_W+:DATA_W] = rc_lookup_data;
    end
  end

  assign rc_data = rc_data_r0;

  // INSERT REQUESTS WB1
  reg [NUM_CANDS-1:0] rc_cand_valid_wb1;
  reg [NUM_CANDS*TAG_W-1:0] rc_cand_tag_wb1;
  reg [NUM_CANDS*DATA_W-1:0] rc_cand_data_wb1;

  always @* begin
    rc_cand_valid_wb1 = wb_wb1_valid;
    rc_cand_tag_wb1   = wb_wb1_tag;
    rc_cand_data_wb1  = wb_wb1_data;
  end

  // USE TABLE
  wire [NUM_CANDS*USE_W-1:0] rc_cand_count_wb1;
  wire [RN_WIDTH-1:0] rc_alloc_valid_q;
  wire [RN_WIDTH*TAG_W-1:0] rc_alloc_tag_q;

  alp_rcache_use #(
      .IS_FP     (IS_FP),
      .NUM_READS (NUM_CANDS),
      .EARLY_READ(IS_FP == 0)
  ) u_use (
      .clk             (clk),
      .rst_n           (rst_n),
      .rn_use_valid    (rn_use_valid),
      .rn_use_tag      (rn_use_tag),
      .rn_alloc_valid  (rn_alloc_valid),
      .rn_alloc_tag    (rn_alloc_tag),
      .ra_served_valid (ra_served_valid),
      .ra_served_tag   (ra_served_tag),
      .rc_rd_tag       (IS_FP != 0 ? rc_cand_tag_wb1 : wb_tag),
      .rc_rd_count     (rc_cand_count_wb1),
      .rc_alloc_valid_q(rc_alloc_valid_q),
      .rc_alloc_tag_q  (rc_alloc_tag_q)
  );

  // STALE TAGS
  // A tag freed in this cycle or allocated in the previous cycle must not be
  // inserted, and its entry is invalidated. Allocation only finds an entry
  // after a result was written for a free register, a protocol error, and
  // the new value is read no earlier than three cycles later.
  reg [ NUM_CANDS-1:0] rc_cand_stale_wb1;
  reg [RC_ENTRIES-1:0] rc_kill;

  always @* begin
    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      rc_cand_stale_wb1[c] = 1'b0;
      for (f = 0; f < RL_SLOTS; f = f + 1) begin
        if (al_free_valid[f] && al_free_tag[f*TAG_W+:TAG_W] == rc_cand_tag_wb1[c*TAG_W+:TAG_W]) begin
          rc_cand_stale_wb1[c] = 1'b1;
        end
      end
      for (f = 0; f < RN_WIDTH; f = f + 1) begin
        if (rc_alloc_valid_q[f] &&
            rc_alloc_tag_q[f*TAG_W+:TAG_W] == rc_cand_tag_wb1[c*TAG_W+:TAG_W]) begin
          rc_cand_stale_wb1[c] = 1'b1;
        end
      end
    end

    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      rc_kill[i] = rc_freed_now[i];
      for (f = 0; f < RN_WIDTH; f = f + 1) begin
        if (rc_alloc_valid_q[f] && rc_alloc_tag_q[f*TAG_W+:TAG_W] == rc_tag_q[i*TAG_W+:TAG_W]) begin
          rc_kill[i] = 1'b1;
        end
      end
    end
  end

  // REDIRECT WINDOW
  // A fill reaches the cache a cycle after its grant, and the issue side may
  // still issue in the cycle after a redirect. Fills of a thread redirected
  // in this cycle or the REDIR_WINDOW cycles before are dropped, because
  // their micro-ops may never retry and would hold the slot's entries.
  reg [REDIR_WINDOW*NUM_THREADS-1:0] rc_redir_q;
  reg [NUM_THREADS-1:0] rc_redir_recent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_redir_q <= {REDIR_WINDOW * NUM_THREADS{1'b0}};
    end else if (IS_FP != 0) begin
      rc_redir_q <= {rc_redir_q[(REDIR_WINDOW-1)*NUM_THREADS-1:0], redir_valid};
    end
  end

  always @* begin
    rc_redir_recent = redir_valid;
    for (s = 0; s < REDIR_WINDOW; s = s + 1) begin
      rc_redir_recent = rc_redir_recent | rc_redir_q[s*NUM_THREADS+:NUM_THREADS];
    end
  end

  // SLOT RULE R1
  // A first attempt of a three-source micro-op in a slot that still keeps
  // fills breaks the issue rule. It takes the slot over, so its own fills
  // replace the kept ones and a slot is never blocked past one violation.
  reg [FP_RD_SLOTS-1:0] rc_fill_busy;
  reg [FP_RD_SLOTS-1:0] rc_fill_takeover;
  reg rc_err_fill_q;

  always @* begin
    for (s = 0; s < FP_RD_SLOTS; s = s + 1) begin
      rc_fill_busy[s] = |rc_fill_valid_q[s*RC_FILL_SLOT+:RC_FILL_SLOT];
      rc_fill_takeover[s] = (IS_FP != 0) && ra_fill_first[s] && rc_fill_busy[s];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_err_fill_q <= 1'b0;
    end else begin
      rc_err_fill_q <= |rc_fill_takeover;
    end
  end

  assign rc_err_fill = rc_err_fill_q;

  // FILL RELEASE R1
  // A slot's fills are released when all three operands of the slot are
  // served and the served tags cover every fill the slot keeps, which under
  // the issue rule is the retry of the micro-op that filled them, when that
  // micro-op's thread is redirected, or when the slot is taken over.
  reg [FP_RD_SLOTS-1:0] rc_fill_release;
  reg rc_fill_covered;
  reg rc_fill_seen;

  always @* begin
    for (s = 0; s < FP_RD_SLOTS; s = s + 1) begin
      rc_fill_covered = &ra_served_valid[s*FP_RD_OPS+:FP_RD_OPS];
      for (f = 0; f < RC_FILL_SLOT; f = f + 1) begin
        rc_fill_seen = 1'b0;
        for (d = 0; d < FP_RD_OPS; d = d + 1) begin
          if (ra_served_tag[(s*FP_RD_OPS+d)*TAG_W+:TAG_W] ==
              rc_fill_tag_q[(s*RC_FILL_SLOT+f)*TAG_W+:TAG_W]) begin
            rc_fill_seen = 1'b1;
          end
        end
        if (rc_fill_valid_q[s*RC_FILL_SLOT+f] && !rc_fill_seen) begin
          rc_fill_covered = 1'b0;
        end
      end

      rc_fill_release[s] = rc_fill_covered || rc_fill_takeover[s];
      for (t = 0; t < NUM_THREADS; t = t + 1) begin
        if (redir_valid[t] && rc_fill_tid_q[s*THREAD_W+:THREAD_W] == t[THREAD_W-1:0]) begin
          rc_fill_release[s] = 1'b1;
        end
      end
    end
  end

  // FILL TAKE R1
  // A fill is taken into a slot that kept no fill at the start of the cycle
  // or that its micro-op takes over. A retry that finds its slot still held
  // is replayed as usual, and its values are not kept.
  reg [FP_FILLS-1:0] rc_fill_take;
  reg [FP_FILLS-1:0] rc_fill_kill;
  reg rc_fill_stale;
  reg rc_fill_late;

  always @* begin
    for (f = 0; f < FP_FILLS; f = f + 1) begin
      rc_fill_stale   = 1'b0;
      rc_fill_kill[f] = rc_fill_freed_now[f];
      for (d = 0; d < RL_SLOTS; d = d + 1) begin
        if (al_free_valid[d] && al_free_tag[d*TAG_W+:TAG_W] == ra_fill_tag[f*TAG_W+:TAG_W]) begin
          rc_fill_stale = 1'b1;
        end
      end
      for (d = 0; d < RN_WIDTH; d = d + 1) begin
        if (rc_alloc_valid_q[d] && rc_alloc_tag_q[d*TAG_W+:TAG_W] == ra_fill_tag[f*TAG_W+:TAG_W]) begin
          rc_fill_stale = 1'b1;
        end
        if (rc_alloc_valid_q[d] &&
            rc_alloc_tag_q[d*TAG_W+:TAG_W] == rc_fill_tag_q[f*TAG_W+:TAG_W]) begin
          rc_fill_kill[f] = 1'b1;
        end
      end

      rc_fill_late = 1'b0;
      for (t = 0; t < NUM_THREADS; t = t + 1) begin
        if (rc_redir_recent[t] && ra_fill_tid[f*THREAD_W+:THREAD_W] == t[THREAD_W-1:0]) begin
          rc_fill_late = 1'b1;
        end
      end

      rc_fill_take[f] = (IS_FP != 0) && ra_fill_valid[f] &&
          (!rc_fill_busy[f/RC_FILL_SLOT] || rc_fill_takeover[f/RC_FILL_SLOT]) &&
          !rc_fill_stale && !rc_fill_late && ra_fill_tag[f*TAG_W+:TAG_W] != ZERO_TAG;
    end
  end

  // FILL UPDATE
  reg [FP_FILLS-1:0] rc_fill_valid_d;
  reg [FP_FILLS*TAG_W-1:0] rc_fill_tag_d;
  reg [FP_FILLS*DATA_W-1:0] rc_fill_data_d;
  reg [FP_RD_SLOTS*THREAD_W-1:0] rc_fill_tid_d;

  always @* begin
    for (f = 0; f < FP_FILLS; f = f + 1) begin
      if (rc_fill_take[f]) begin
        rc_fill_valid_d[f] = 1'b1;
        rc_fill_tag_d[f*TAG_W+:TAG_W] = ra_fill_tag[f*TAG_W+:TAG_W];
        rc_fill_data_d[f*DATA_W+:DATA_W] = ra_fill_data[f*DATA_W+:DATA_W];
      end else begin
        rc_fill_valid_d[f] = rc_fill_valid_q[f] && !rc_fill_release[f/RC_FILL_SLOT] &&
            !rc_fill_kill[f];
        rc_fill_tag_d[f*TAG_W+:TAG_W] = rc_fill_tag_q[f*TAG_W+:TAG_W];
        rc_fill_data_d[f*DATA_W+:DATA_W] = rc_fill_data_q[f*DATA_W+:DATA_W];
      end
    end

    for (s = 0; s < FP_RD_SLOTS; s = s + 1) begin
      rc_fill_tid_d[s*THREAD_W+:THREAD_W] = rc_fill_tid_q[s*THREAD_W+:THREAD_W];
      for (f = RC_FILL_SLOT - 1; f >= 0; f = f - 1) begin
        if (rc_fill_take[s*RC_FILL_SLOT+f]) begin
          rc_fill_tid_d[s*THREAD_W+:THREAD_W] = ra_fill_tid[(s*RC_FILL_SLOT+f)*THREAD_W+:THREAD_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_fill_valid_q <= {FP_FILLS{1'b0}};
      rc_fill_tid_q   <= {FP_RD_SLOTS * THREAD_W{1'b0}};
    end else begin
      rc_fill_valid_q <= rc_fill_valid_d;
      rc_fill_tid_q   <= rc_fill_tid_d;
    end
  end

  // Fill tags and values are qualified by rc_fill_valid_q and need no reset.
  always @(posedge clk) begin
    rc_fill_tag_q  <= rc_fill_tag_d;
    rc_fill_data_q <= rc_fill_data_d;
  end

  // IN-PLACE COMPARE, A CYCLE EARLY
  // The integer cache compares the bus tags with the entry tags in the cycle
  // before WB1, which takes the in-place compare off the insert path. The FP
  // cache, with half the requests, keeps the compare in WB1. An entry written
  // in that cycle takes its new tag from a WB1 request of the cycle, so the
  // bus tags are also compared with the WB1 tags, and the writer of each entry
  // is kept. A WB1 tag equals the bus tag of its port in the cycle before
  // whenever the port is valid.
  reg [NUM_CANDS*RC_ENTRIES-1:0] rc_early_match;
  reg [NUM_CANDS*NUM_CANDS-1:0] rc_pair;  // bus tag against WB1 tag
  reg [NUM_CANDS*RC_ENTRIES-1:0] rc_early_match_q;
  reg [NUM_CANDS*NUM_CANDS-1:0] rc_pair_q;
  reg [RC_ENTRIES*NUM_CANDS-1:0] rc_wrote;  // entry written by request
  reg [RC_ENTRIES*NUM_CANDS-1:0] rc_wrote_q;
  reg [RC_ENTRIES-1:0] rc_write;
  reg [RC_ENTRIES-1:0] rc_written_q;

  always @* begin
    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      for (i = 0; i < RC_ENTRIES; i = i + 1) begin
        rc_early_match[c*RC_ENTRIES+i] = rc_tag_q[i*TAG_W+:TAG_W] == wb_tag[c*TAG_W+:TAG_W];
      end
      for (d = 0; d < NUM_CANDS; d = d + 1) begin
        rc_pair[c*NUM_CANDS+d] = wb_tag[c*TAG_W+:TAG_W] == rc_cand_tag_wb1[d*TAG_W+:TAG_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_wrote_q   <= {RC_ENTRIES * NUM_CANDS{1'b0}};
      rc_written_q <= {RC_ENTRIES{1'b0}};
    end else begin
      rc_wrote_q   <= rc_wrote;
      rc_written_q <= rc_write;
    end
  end

  // The compares are read only under an entry's valid bit.
  always @(posedge clk) begin
    rc_early_match_q <= rc_early_match;
    rc_pair_q <= rc_pair;
  end

  // INSERT QUALIFY WB1
  // A request is dropped for a repeated tag, a stale tag or the zero tag, and
  // is taken only while the cache is enabled and its tag has uses left.
  reg [NUM_CANDS-1:0] rc_take_wb1;
  reg [NUM_CANDS-1:0] rc_inplace_wb1;
  reg [NUM_CANDS-1:0] rc_seek_wb1;
  reg [NUM_CANDS*RC_ENTRIES-1:0] rc_match_wb1;
  reg [NUM_CANDS*NUM_CANDS-1:0] rc_need_rank_wb1;  // one-hot
  reg [LIST_LEN*NUM_CANDS-1:0] rc_need_ahead;
  reg [RC_ENTRIES-1:0] rc_inplace_mask_wb1;
  reg rc_cand_ok;
  reg rc_cand_useful;

  always @* begin
    rc_inplace_mask_wb1 = {RC_ENTRIES{1'b0}};
    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      rc_cand_ok = rc_cand_valid_wb1[c] && rc_cand_tag_wb1[c*TAG_W+:TAG_W] != ZERO_TAG;
      for (d = 0; d < NUM_CANDS; d = d + 1) begin
        if (d < c && rc_cand_valid_wb1[d] &&
            rc_cand_tag_wb1[d*TAG_W+:TAG_W] == rc_cand_tag_wb1[c*TAG_W+:TAG_W]) begin
          rc_cand_ok = 1'b0;
        end
      end
      if (rc_cand_stale_wb1[c]) begin
        rc_cand_ok = 1'b0;
      end

      rc_cand_useful = cs_rc_en && rc_cand_count_wb1[c*USE_W+:USE_W] != {USE_W{1'b0}};
      rc_take_wb1[c] = rc_cand_ok && rc_cand_useful;

      for (i = 0; i < RC_ENTRIES; i = i + 1) begin
        if (IS_FP != 0) begin
          rc_match_wb1[c*RC_ENTRIES+i] = rc_valid_q[i] &&
              rc_tag_q[i*TAG_W+:TAG_W] == rc_cand_tag_wb1[c*TAG_W+:TAG_W];
        end else begin
          rc_match_wb1[c*RC_ENTRIES+i] = rc_valid_q[i] && (rc_written_q[i] ?
              |(rc_wrote_q[i*NUM_CANDS+:NUM_CANDS] & rc_pair_q[c*NUM_CANDS+:NUM_CANDS]) :
              rc_early_match_q[c*RC_ENTRIES+i]);
        end
      end
      rc_inplace_wb1[c] = |rc_match_wb1[c*RC_ENTRIES+:RC_ENTRIES];
      if (rc_cand_valid_wb1[c]) begin
        rc_inplace_mask_wb1 = rc_inplace_mask_wb1 | rc_match_wb1[c*RC_ENTRIES+:RC_ENTRIES];
      end

      // Every valid request reserves a victim, before its use count and tag
      // compares are known, which keeps the use-table read off the victim
      // choice.
      rc_seek_wb1[c] = rc_cand_valid_wb1[c];
    end

    rc_need_ahead = ahead_code({{(LIST_LEN - NUM_CANDS) {1'b0}}, rc_seek_wb1});
    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      rc_need_rank_wb1[c*NUM_CANDS+:NUM_CANDS] = exact_count(rc_need_ahead[c*NUM_CANDS+:NUM_CANDS]);
    end
  end

  // VICTIM ASSIGN WB1
  // The list was ranked from the previous cycle's state. Entries written in
  // that cycle were marked unusable as the list was registered, and the
  // usable slots are reserved in request order. A victim that an insert
  // request of this cycle names is not taken, because that request may update
  // it in place, and its reserving request is dropped.
  wire [LIST_LEN-1:0] rc_list_good;
  wire [LIST_LEN*RC_ENTRIES-1:0] rc_list_entry;
  reg [LIST_LEN*NUM_CANDS-1:0] rc_list_ahead;
  reg [LIST_LEN*NUM_CANDS-1:0] rc_list_rank;  // one-hot, zero past the last request
  reg [LIST_LEN-1:0] rc_list_named;  // entry named by an insert request
  reg rc_victim_named;
  reg [NUM_CANDS-1:0] rc_write_wb1;
  reg [NUM_CANDS*RC_ENTRIES-1:0] rc_target_wb1;
  reg rc_victim_found;
  reg [RC_ENTRIES-1:0] rc_victim_entry;
  reg [LIST_LEN*NUM_CANDS-1:0] rc_slot_take;  // slot reserved by request
  reg [LIST_LEN-1:0] rc_slot_written;  // slot taken by a written victim
  reg [RC_ENTRIES-1:0] rc_inplace_write;

  always @* begin
    rc_list_ahead = ahead_code(rc_list_good);
    for (s = 0; s < LIST_LEN; s = s + 1) begin
      rc_list_rank[s*NUM_CANDS+:NUM_CANDS] = exact_count(rc_list_ahead[s*NUM_CANDS+:NUM_CANDS]);
      rc_list_named[s] = |(rc_list_entry[s*RC_ENTRIES+:RC_ENTRIES] & rc_inplace_mask_wb1);
    end

    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      rc_victim_found = 1'b0;
      rc_victim_named = 1'b0;
      rc_victim_entry = {RC_ENTRIES{1'b0}};
      for (s = 0; s < LIST_LEN; s = s + 1) begin
        rc_slot_take[s*NUM_CANDS+c] = rc_list_good[s] &&
            |(rc_list_rank[s*NUM_CANDS+:NUM_CANDS] & rc_need_rank_wb1[c*NUM_CANDS+:NUM_CANDS]);
        if (rc_slot_take[s*NUM_CANDS+c]) begin
          rc_victim_found = 1'b1;
          rc_victim_named = rc_victim_named | rc_list_named[s];
          rc_victim_entry = rc_victim_entry | rc_list_entry[s*RC_ENTRIES+:RC_ENTRIES];
        end
      end
      rc_write_wb1[c] = rc_take_wb1[c] && (rc_inplace_wb1[c] ||
          (rc_victim_found && !rc_victim_named));
      if (rc_inplace_wb1[c]) begin
        rc_target_wb1[c*RC_ENTRIES+:RC_ENTRIES] = rc_match_wb1[c*RC_ENTRIES+:RC_ENTRIES];
      end else begin
        rc_target_wb1[c*RC_ENTRIES+:RC_ENTRIES] = rc_victim_entry;
      end
    end

    // The same writes split by kind, for the victim list
    rc_inplace_write = {RC_ENTRIES{1'b0}};
    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      if (rc_write_wb1[c] && rc_inplace_wb1[c]) begin
        rc_inplace_write = rc_inplace_write | rc_match_wb1[c*RC_ENTRIES+:RC_ENTRIES];
      end
    end
    for (s = 0; s < LIST_LEN; s = s + 1) begin
      rc_slot_written[s] = 1'b0;
      for (c = 0; c < NUM_CANDS; c = c + 1) begin
        if (rc_slot_take[s*NUM_CANDS+c] && rc_write_wb1[c] && !rc_inplace_wb1[c]) begin
          rc_slot_written[s] = 1'b1;
        end
      end
    end
  end

  // SERVED HITS
  reg [RC_ENTRIES-1:0] rc_served_hit;
  reg [RC_ENTRIES*USE_W-1:0] rc_served_count;

  always @* begin
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      rc_served_hit[i] = 1'b0;
      rc_served_count[i*USE_W+:USE_W] = {USE_W{1'b0}};
      for (o = 0; o < OPNDS; o = o + 1) begin
        if (ra_served_valid[o] && ra_served_cache[o] && rc_valid_q[i] &&
            rc_tag_q[i*TAG_W+:TAG_W] == ra_served_tag[o*TAG_W+:TAG_W]) begin
          rc_served_hit[i] = 1'b1;
          if (rc_served_count[i*USE_W+:USE_W] != USE_MAX) begin
            rc_served_count[i*USE_W+:USE_W] = rc_served_count[i*USE_W+:USE_W] + 1'b1;
          end
        end
      end
    end
  end

  // ENTRY UPDATE
  reg [RC_ENTRIES-1:0] rc_valid_d;
  reg [RC_ENTRIES*TAG_W-1:0] rc_tag_d;
  reg [RC_ENTRIES*DATA_W-1:0] rc_data_d;
  reg [RC_ENTRIES*USE_W-1:0] rc_rem_d;
  reg [TAG_W-1:0] rc_new_tag;
  reg [DATA_W-1:0] rc_new_data;
  reg [USE_W-1:0] rc_new_rem;

  always @* begin
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      rc_write[i] = 1'b0;
      rc_new_tag  = {TAG_W{1'b0}};
      rc_new_data = {DATA_W{1'b0}};
      rc_new_rem  = {USE_W{1'b0}};
      for (c = 0; c < NUM_CANDS; c = c + 1) begin
        rc_wrote[i*NUM_CANDS+c] = rc_write_wb1[c] && rc_target_wb1[c*RC_ENTRIES+i];
        if (rc_wrote[i*NUM_CANDS+c]) begin
          rc_write[i] = 1'b1;
          rc_new_tag  = rc_new_tag | rc_cand_tag_wb1[c*TAG_W+:TAG_W];
          rc_new_data = rc_new_data | rc_cand_data_wb1[c*DATA_W+:DATA_W];
          rc_new_rem  = rc_new_rem | rc_cand_count_wb1[c*USE_W+:USE_W];
        end
      end

      // An insert overwrites whatever the entry held, the kill and the
      // served decrement of its old tag included.
      if (rc_write[i]) begin
        rc_valid_d[i] = 1'b1;
        rc_tag_d[i*TAG_W+:TAG_W] = rc_new_tag;
        rc_data_d[i*DATA_W+:DATA_W] = rc_new_data;
        rc_rem_d[i*USE_W+:USE_W] = rc_new_rem;
      end else begin
        rc_valid_d[i] = rc_valid_q[i] && !rc_kill[i] && cs_rc_en;
        rc_tag_d[i*TAG_W+:TAG_W] = rc_tag_q[i*TAG_W+:TAG_W];
        rc_data_d[i*DATA_W+:DATA_W] = rc_data_q[i*DATA_W+:DATA_W];
        if (rc_rem_q[i*USE_W+:USE_W] > rc_served_count[i*USE_W+:USE_W]) begin
          rc_rem_d[i*USE_W+:USE_W] = rc_rem_q[i*USE_W+:USE_W] - rc_served_count[i*USE_W+:USE_W];
        end else begin
          rc_rem_d[i*USE_W+:USE_W] = {USE_W{1'b0}};
        end
      end
    end
  end

  // AHEAD CODES
  // Bit k of a position's code is set when at least k+1 set bits lie below
  // it. The codes are merged in a log-depth prefix rather than a ripple,
  // because the victim slots are matched to requests by them.
  function automatic [LIST_LEN*NUM_CANDS-1:0] ahead_code;
    input [LIST_LEN-1:0] bits;
    reg [LIST_LEN*NUM_CANDS-1:0] code;
    reg [NUM_CANDS-1:0] low;
    reg [NUM_CANDS-1:0] high;
    reg [NUM_CANDS-1:0] sum;
    integer n;
    integer span;
    integer k;
    integer j;
    begin
      for (n = 0; n < LIST_LEN; n = n + 1) begin
        code[n*NUM_CANDS+:NUM_CANDS] = {{(NUM_CANDS - 1) {1'b0}}, bits[n]};
      end
      for (span = 1; span < LIST_LEN; span = span * 2) begin
        for (n = LIST_LEN - 1; n >= span; n = n - 1) begin
          low  = code[(n-span)*NUM_CANDS+:NUM_CANDS];
          high = code[n*NUM_CANDS+:NUM_CANDS];
          for (k = 0; k < NUM_CANDS; k = k + 1) begin
            sum[k] = low[k] | high[k];
            for (j = 0; j < k; j = j + 1) begin
              sum[k] = sum[k] | (low[j] & high[k-1-j]);
            end
          end
          code[n*NUM_CANDS+:NUM_CANDS] = sum;
        end
      end
      ahead_code = {code[0+:(LIST_LEN-1)*NUM_CANDS], {NUM_CANDS{1'b0}}};
    end
  endfunction

  // One-hot count of an ahead code, zero from NUM_CANDS on
  function automatic [NUM_CANDS-1:0] exact_count;
    input [NUM_CANDS-1:0] code;
    integer k;
    begin
      exact_count[0] = !code[0];
      for (k = 1; k < NUM_CANDS; k = k + 1) begin
        exact_count[k] = code[k-1] && !code[k];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_valid_q <= {RC_ENTRIES{1'b0}};
      rc_rem_q   <= {RC_ENTRIES * USE_W{1'b0}};
    end else begin
      rc_valid_q <= rc_valid_d;
      rc_rem_q   <= rc_rem_d;
    end
  end

  // Tags and values are qualified by rc_valid_q and need no reset.
  always @(posedge clk) begin
    rc_tag_q  <= rc_tag_d;
    rc_data_q <= rc_data_d;
  end

  // VICTIM LIST
  wire [RC_ENTRIES-1:0] rc_touch = rc_write | rc_served_hit;
  reg  [RC_ENTRIES-1:0] rc_rem_zero;

  always @* begin
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      rc_rem_zero[i] = rc_rem_q[i*USE_W+:USE_W] == {USE_W{1'b0}};
    end
  end

  alp_rcache_victim #(
      .IS_FP   (IS_FP),
      .LIST_LEN(LIST_LEN)
  ) u_victim (
      .clk             (clk),
      .rst_n           (rst_n),
      .rc_valid        (rc_valid_q),
      .rc_rem_zero     (rc_rem_zero),
      .rc_touch        (rc_touch),
      .rc_inplace_write(rc_inplace_write),
      .rc_slot_written (rc_slot_written),
      .rc_list_good    (rc_list_good),
      .rc_list_entry   (rc_list_entry)
  );

endmodule
