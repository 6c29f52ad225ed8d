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
    redir_kind,
    redir_ckpt,
    ck_thread_live,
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
  localparam FP_OPNDS = FP_RD_SLOTS * FP_RD_OPS;
  localparam [USE_W-1:0] USE_MAX = {USE_W{1'b1}};
  localparam EVENT_SLOTS = 32;  // power of two, at least USES
  localparam TAG_GROUPS = (TAG_W + 2) / 3;  // three-bit fields of a tag
  localparam TAG_LINES = TAG_GROUPS * 8;  // one-hot code of the fields
  localparam TAG_PAIRS = (TAG_W + 1) / 2;  // two-bit fields of a tag
  localparam PAIR_LINES = TAG_PAIRS * 4;  // one-hot code of the pairs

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
  input [FP_FILLS-1:0] ra_fill_valid;
  input [FP_FILLS*TAG_W-1:0] ra_fill_tag;
  input [FP_FILLS*DATA_W-1:0] ra_fill_data;
  input [FP_FILLS*THREAD_W-1:0] ra_fill_tid;
  input [FP_RD_SLOTS-1:0] ra_fill_first;

  // REDIRECTS
  input [NUM_THREADS-1:0] redir_valid;
  input [NUM_THREADS*2-1:0] redir_kind;
  input [NUM_THREADS*CKPT_W-1:0] redir_ckpt;
  input [NUM_THREADS*NUM_CKPTS-1:0] ck_thread_live;  // checkpoint unit flops

  // ERRORS
  output rc_err_fill;

  // REDIRECTS THAT ACT
  wire [NUM_THREADS-1:0] redir_act;

  alp_redir_act u_redir_act (
      .redir_valid   (redir_valid),
      .redir_kind    (redir_kind),
      .redir_ckpt    (redir_ckpt),
      .ck_thread_live(ck_thread_live),
      .redir_act     (redir_act)
  );

  integer i;
  integer o;
  integer f;
  integer c;

  // ENTRY STATE
  reg [RC_ENTRIES-1:0] rc_valid_q;
  reg [RC_ENTRIES*TAG_W-1:0] rc_tag_q;
  reg [RC_ENTRIES*DATA_W-1:0] rc_data_q;
  reg [RC_ENTRIES*USE_W-1:0] rc_rem_q;
  reg [RC_ENTRIES*TAG_LINES-1:0] rc_tag_lines_q;  // rc_tag_q decoded, for the FP select
  reg [RC_ENTRIES*PAIR_LINES-1:0] rc_tag_pairs_q;  // rc_tag_q decoded, for the FP compare

  // FILL ENTRIES
  wire [FP_FILLS-1:0] rc_fill_valid_q;
  wire [FP_FILLS*TAG_W-1:0] rc_fill_tag_q;
  wire [FP_FILLS*DATA_W-1:0] rc_fill_data_q;
  wire [FP_FILLS-1:0] rc_fill_freed_now;

  // STORED TAGS FREED NOW
  reg [RC_ENTRIES-1:0] rc_freed_now;

  always @* begin
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      rc_freed_now[i] = 1'b0;
      for (f = 0; f < RL_SLOTS; f = f + 1) begin
        if (al_free_valid[f] && al_free_tag[f*TAG_W+:TAG_W] == rc_tag_q[i*TAG_W+:TAG_W]) begin
          rc_freed_now[i] = 1'b1;
        end
      end
    end
  end

  // LOOKUP R0
  reg [OPNDS*TAG_LINES-1:0] rc_req_lines;
  reg [OPNDS*PAIR_LINES-1:0] rc_req_pairs;

  always @* begin
    for (o = 0; o < OPNDS; o = o + 1) begin
      rc_req_lines[o*TAG_LINES+:TAG_LINES] = tag_lines(ra_rc_tag[o*TAG_W+:TAG_W]);
      rc_req_pairs[o*PAIR_LINES+:PAIR_LINES] = tag_pairs(ra_rc_tag[o*TAG_W+:TAG_W]);
    end
  end

  alp_rcache_lookup #(
      .IS_FP     (IS_FP),
      .TAG_LINES (TAG_LINES),
      .PAIR_LINES(PAIR_LINES)
  ) u_lookup (
      .cs_rc_en         (cs_rc_en),
      .ra_rc_tag        (ra_rc_tag),
      .rc_req_lines     (rc_req_lines),
      .rc_req_pairs     (rc_req_pairs),
      .rc_valid_q       (rc_valid_q),
      .rc_tag_q         (rc_tag_q),
      .rc_tag_lines_q   (rc_tag_lines_q),
      .rc_tag_pairs_q   (rc_tag_pairs_q),
      .rc_data_q        (rc_data_q),
      .rc_freed_now     (rc_freed_now),
      .rc_fill_valid_q  (rc_fill_valid_q),
      .rc_fill_tag_q    (rc_fill_tag_q),
      .rc_fill_data_q   (rc_fill_data_q),
      .rc_fill_freed_now(rc_fill_freed_now),
      .rc_hit           (rc_hit),
      .rc_data          (rc_data)
  );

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
      .IS_FP    (IS_FP),
      .NUM_READS(NUM_CANDS)
  ) u_use (
      .clk              (clk),
      .rst_n            (rst_n),
      .rn_use_valid     (rn_use_valid),
      .rn_use_tag       (rn_use_tag),
      .rn_alloc_valid   (rn_alloc_valid),
      .rn_alloc_tag     (rn_alloc_tag),
      .ra_served_valid  (ra_served_valid),
      .ra_served_tag    (ra_served_tag),
      .rc_rd_tag        (wb_tag),
      .rc_rd_count      (rc_cand_count_wb1),
      .rc_alloc_valid_q (rc_alloc_valid_q),
      .rc_alloc_tag_q   (rc_alloc_tag_q)
  );

  // STALE ENTRIES
  // The entry of a tag freed in this cycle or allocated in the previous
  // cycle is invalidated. Allocation only finds an entry after a result was
  // written for a free register, a protocol error, and the new value is read
  // no earlier than three cycles later.
  reg [RC_ENTRIES-1:0] rc_kill;

  always @* begin
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      rc_kill[i] = rc_freed_now[i];
      for (f = 0; f < RN_WIDTH; f = f + 1) begin
        if (rc_alloc_valid_q[f] && rc_alloc_tag_q[f*TAG_W+:TAG_W] == rc_tag_q[i*TAG_W+:TAG_W]) begin
          rc_kill[i] = 1'b1;
        end
      end
    end
  end

  // FILLS R1
  alp_rcache_fill #(
      .IS_FP(IS_FP)
  ) u_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .al_free_valid    (al_free_valid),
      .al_free_tag      (al_free_tag),
      .rc_alloc_valid_q (rc_alloc_valid_q),
      .rc_alloc_tag_q   (rc_alloc_tag_q),
      .ra_served_valid  (ra_served_valid[FP_OPNDS-1:0]),
      .ra_served_tag    (ra_served_tag[FP_OPNDS*TAG_W-1:0]),
      .ra_fill_valid    (ra_fill_valid),
      .ra_fill_tag      (ra_fill_tag),
      .ra_fill_data     (ra_fill_data),
      .ra_fill_tid      (ra_fill_tid),
      .ra_fill_first    (ra_fill_first),
      .redir_valid      (redir_act),
      .rc_fill_valid_q  (rc_fill_valid_q),
      .rc_fill_tag_q    (rc_fill_tag_q),
      .rc_fill_data_q   (rc_fill_data_q),
      .rc_fill_freed_now(rc_fill_freed_now),
      .rc_err_fill      (rc_err_fill)
  );

  // INSERT WB1
  wire [LIST_LEN-1:0] rc_list_good;
  wire [LIST_LEN*RC_ENTRIES-1:0] rc_list_entry;
  wire [NUM_CANDS-1:0] rc_write_wb1;
  wire [NUM_CANDS*RC_ENTRIES-1:0] rc_target_wb1;
  wire [RC_ENTRIES-1:0] rc_inplace_write;
  wire [LIST_LEN-1:0] rc_slot_written;
  reg [RC_ENTRIES*NUM_CANDS-1:0] rc_wrote;  // entry written by request
  reg [RC_ENTRIES-1:0] rc_write;

  alp_rcache_insert #(
      .IS_FP(IS_FP)
  ) u_insert (
      .clk              (clk),
      .rst_n            (rst_n),
      .cs_rc_en         (cs_rc_en),
      .wb_tag           (wb_tag),
      .rc_cand_valid_wb1(rc_cand_valid_wb1),
      .rc_cand_tag_wb1  (rc_cand_tag_wb1),
      .rc_cand_count_wb1(rc_cand_count_wb1),
      .al_free_valid    (al_free_valid),
      .al_free_tag      (al_free_tag),
      .rc_alloc_valid_q (rc_alloc_valid_q),
      .rc_alloc_tag_q   (rc_alloc_tag_q),
      .rc_valid_q       (rc_valid_q),
      .rc_tag_q         (rc_tag_q),
      .rc_wrote         (rc_wrote),
      .rc_write         (rc_write),
      .rc_list_good     (rc_list_good),
      .rc_list_entry    (rc_list_entry),
      .rc_write_wb1     (rc_write_wb1),
      .rc_target_wb1    (rc_target_wb1),
      .rc_inplace_write (rc_inplace_write),
      .rc_slot_written  (rc_slot_written)
  );

  // SERVED HITS
  // A hit makes its entry the most recently used.
  reg [RC_ENTRIES-1:0] rc_served_hit;

  always @* begin
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      rc_served_hit[i] = 1'b0;
      for (o = 0; o < OPNDS; o = o + 1) begin
        if (ra_served_valid[o] && ra_served_cache[o] && rc_valid_q[i] &&
            rc_tag_q[i*TAG_W+:TAG_W] == ra_served_tag[o*TAG_W+:TAG_W]) begin
          rc_served_hit[i] = 1'b1;
        end
      end
    end
  end

  // REMAINING USES
  // Entries follow the use table, a cycle after the events arrive. Sources
  // renamed after the result was inserted add to an entry, and every served
  // request of its tag takes one off, whatever source served it. A count at
  // USE_MAX is kept until the entry is written again.
  //
  // The events are counted in the cycle they arrive, against the entry tags
  // and against the WB1 tags that may replace them at the edge, and the
  // counts are registered. An entry written at the edge then takes the
  // counts of the request that wrote it. This keeps the event compares and
  // the adder trees off the path into the count flops.
  reg [RC_ENTRIES*USE_W-1:0] rc_entry_inc;
  reg [RC_ENTRIES*USE_W-1:0] rc_entry_dec;
  reg [NUM_CANDS*USE_W-1:0] rc_cand_inc;
  reg [NUM_CANDS*USE_W-1:0] rc_cand_dec;
  reg [EVENT_SLOTS-1:0] rc_event_match;

  always @* begin
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      rc_event_match = {EVENT_SLOTS{1'b0}};
      for (o = 0; o < USES; o = o + 1) begin
        rc_event_match[o] = rn_use_valid[o] && rc_tag_q[i*TAG_W+:TAG_W] == rn_use_tag[o*TAG_W+:TAG_W];
      end
      rc_entry_inc[i*USE_W+:USE_W] = sat_count(rc_event_match);

      rc_event_match = {EVENT_SLOTS{1'b0}};
      for (o = 0; o < OPNDS; o = o + 1) begin
        rc_event_match[o] = ra_served_valid[o] &&
            rc_tag_q[i*TAG_W+:TAG_W] == ra_served_tag[o*TAG_W+:TAG_W];
      end
      rc_entry_dec[i*USE_W+:USE_W] = sat_count(rc_event_match);
    end

    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      rc_event_match = {EVENT_SLOTS{1'b0}};
      for (o = 0; o < USES; o = o + 1) begin
        rc_event_match[o] = rn_use_valid[o] &&
            rc_cand_tag_wb1[c*TAG_W+:TAG_W] == rn_use_tag[o*TAG_W+:TAG_W];
      end
      rc_cand_inc[c*USE_W+:USE_W] = sat_count(rc_event_match);

      rc_event_match = {EVENT_SLOTS{1'b0}};
      for (o = 0; o < OPNDS; o = o + 1) begin
        rc_event_match[o] = ra_served_valid[o] &&
            rc_cand_tag_wb1[c*TAG_W+:TAG_W] == ra_served_tag[o*TAG_W+:TAG_W];
      end
      rc_cand_dec[c*USE_W+:USE_W] = sat_count(rc_event_match);
    end
  end

  reg [RC_ENTRIES*USE_W-1:0] rc_entry_inc_q;
  reg [RC_ENTRIES*USE_W-1:0] rc_entry_dec_q;
  reg [NUM_CANDS*USE_W-1:0] rc_cand_inc_q;
  reg [NUM_CANDS*USE_W-1:0] rc_cand_dec_q;
  reg [RC_ENTRIES*NUM_CANDS-1:0] rc_wrote_q;
  reg [RC_ENTRIES-1:0] rc_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_entry_inc_q <= {RC_ENTRIES * USE_W{1'b0}};
      rc_entry_dec_q <= {RC_ENTRIES * USE_W{1'b0}};
      rc_cand_inc_q  <= {NUM_CANDS * USE_W{1'b0}};
      rc_cand_dec_q  <= {NUM_CANDS * USE_W{1'b0}};
      rc_wrote_q     <= {RC_ENTRIES * NUM_CANDS{1'b0}};
      rc_write_q     <= {RC_ENTRIES{1'b0}};
    end else begin
      rc_entry_inc_q <= rc_entry_inc;
      rc_entry_dec_q <= rc_entry_dec;
      rc_cand_inc_q  <= rc_cand_inc;
      rc_cand_dec_q  <= rc_cand_dec;
      rc_wrote_q     <= rc_wrote;
      rc_write_q     <= rc_write;
    end
  end

  // COUNT UPDATE
  reg [RC_ENTRIES*USE_W-1:0] rc_use_count;
  reg [RC_ENTRIES*USE_W-1:0] rc_served_count;
  reg [RC_ENTRIES*USE_W-1:0] rc_rem_next;

  always @* begin
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      if (rc_write_q[i]) begin
        rc_use_count[i*USE_W+:USE_W] = {USE_W{1'b0}};
        rc_served_count[i*USE_W+:USE_W] = {USE_W{1'b0}};
        for (c = 0; c < NUM_CANDS; c = c + 1) begin
          if (rc_wrote_q[i*NUM_CANDS+c]) begin
            rc_use_count[i*USE_W+:USE_W] = rc_use_count[i*USE_W+:USE_W] |
                rc_cand_inc_q[c*USE_W+:USE_W];
            rc_served_count[i*USE_W+:USE_W] = rc_served_count[i*USE_W+:USE_W] |
                rc_cand_dec_q[c*USE_W+:USE_W];
          end
        end
      end else begin
        rc_use_count[i*USE_W+:USE_W] = rc_entry_inc_q[i*USE_W+:USE_W];
        rc_served_count[i*USE_W+:USE_W] = rc_entry_dec_q[i*USE_W+:USE_W];
      end

      rc_rem_next[i*USE_W+:USE_W] = sat_sub(
          sat_add(rc_rem_q[i*USE_W+:USE_W], rc_use_count[i*USE_W+:USE_W]),
          rc_served_count[i*USE_W+:USE_W]
      );
    end
  end

  // ENTRY UPDATE
  reg [RC_ENTRIES-1:0] rc_valid_d;
  reg [RC_ENTRIES*TAG_W-1:0] rc_tag_d;
  reg [RC_ENTRIES*DATA_W-1:0] rc_data_d;
  reg [RC_ENTRIES*USE_W-1:0] rc_rem_d;
  reg [RC_ENTRIES*TAG_LINES-1:0] rc_tag_lines_d;
  reg [RC_ENTRIES*PAIR_LINES-1:0] rc_tag_pairs_d;
  reg [NUM_CANDS*TAG_LINES-1:0] rc_cand_lines;
  reg [NUM_CANDS*PAIR_LINES-1:0] rc_cand_pairs;
  reg [TAG_LINES-1:0] rc_new_lines;
  reg [PAIR_LINES-1:0] rc_new_pairs;
  reg [TAG_W-1:0] rc_new_tag;
  reg [DATA_W-1:0] rc_new_data;
  reg [USE_W-1:0] rc_new_rem;

  always @* begin
    for (c = 0; c < NUM_CANDS; c = c + 1) begin
      rc_cand_lines[c*TAG_LINES+:TAG_LINES] = tag_lines(rc_cand_tag_wb1[c*TAG_W+:TAG_W]);
      rc_cand_pairs[c*PAIR_LINES+:PAIR_LINES] = tag_pairs(rc_cand_tag_wb1[c*TAG_W+:TAG_W]);
    end

    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      rc_write[i] = 1'b0;
      rc_new_lines = {TAG_LINES{1'b0}};
      rc_new_pairs = {PAIR_LINES{1'b0}};
      rc_new_tag  = {TAG_W{1'b0}};
      rc_new_data = {DATA_W{1'b0}};
      rc_new_rem  = {USE_W{1'b0}};
      for (c = 0; c < NUM_CANDS; c = c + 1) begin
        rc_wrote[i*NUM_CANDS+c] = rc_write_wb1[c] && rc_target_wb1[c*RC_ENTRIES+i];
        if (rc_wrote[i*NUM_CANDS+c]) begin
          rc_write[i] = 1'b1;
          rc_new_tag  = rc_new_tag | rc_cand_tag_wb1[c*TAG_W+:TAG_W];
          rc_new_lines = rc_new_lines | rc_cand_lines[c*TAG_LINES+:TAG_LINES];
          rc_new_pairs = rc_new_pairs | rc_cand_pairs[c*PAIR_LINES+:PAIR_LINES];
          rc_new_data = rc_new_data | rc_cand_data_wb1[c*DATA_W+:DATA_W];
          rc_new_rem  = rc_new_rem | rc_cand_count_wb1[c*USE_W+:USE_W];
        end
      end

      // An insert overwrites whatever the entry held, the kill and the
      // use events of its old tag included.
      if (rc_write[i]) begin
        rc_valid_d[i] = 1'b1;
        rc_tag_d[i*TAG_W+:TAG_W] = rc_new_tag;
        rc_tag_lines_d[i*TAG_LINES+:TAG_LINES] = rc_new_lines;
        rc_tag_pairs_d[i*PAIR_LINES+:PAIR_LINES] = rc_new_pairs;
        rc_data_d[i*DATA_W+:DATA_W] = rc_new_data;
        rc_rem_d[i*USE_W+:USE_W] = rc_new_rem;
      end else begin
        rc_valid_d[i] = rc_valid_q[i] && !rc_kill[i] && cs_rc_en;
        rc_tag_d[i*TAG_W+:TAG_W] = rc_tag_q[i*TAG_W+:TAG_W];
        rc_tag_lines_d[i*TAG_LINES+:TAG_LINES] = rc_tag_lines_q[i*TAG_LINES+:TAG_LINES];
        rc_tag_pairs_d[i*PAIR_LINES+:PAIR_LINES] = rc_tag_pairs_q[i*PAIR_LINES+:PAIR_LINES];
        rc_data_d[i*DATA_W+:DATA_W] = rc_data_q[i*DATA_W+:DATA_W];
        rc_rem_d[i*USE_W+:USE_W] = rc_rem_next[i*USE_W+:USE_W];
      end
    end
  end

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
    rc_tag_q <= rc_tag_d;
    rc_tag_lines_q <= rc_tag_lines_d;
    rc_tag_pairs_q <= rc_tag_pairs_d;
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

  // SATURATING COUNT
  `include "alp_sat_count.vh"

  // TAG LINES
  // Each three-bit field of a tag as eight one-hot lines, the top field
  // padded with zeros
  function automatic [TAG_LINES-1:0] tag_lines;
    input [TAG_W-1:0] tag;
    reg [TAG_GROUPS*3-1:0] padded;
    integer g;
    integer k;
    begin
      padded = {{(TAG_GROUPS * 3 - TAG_W) {1'b0}}, tag};
      for (g = 0; g < TAG_GROUPS; g = g + 1) begin
        for (k = 0; k < 8; k = k + 1) begin
          tag_lines[g*8+k] = padded[g*3+:3] == k[2:0];
        end
      end
    end
  endfunction

  // TAG PAIRS
  // Each two-bit field of a tag as four one-hot lines, the top field padded
  // with zeros
  function automatic [PAIR_LINES-1:0] tag_pairs;
    input [TAG_W-1:0] tag;
    reg [TAG_PAIRS*2-1:0] padded;
    integer g;
    integer k;
    begin
      padded = {{(TAG_PAIRS * 2 - TAG_W) {1'b0}}, tag};
      for (g = 0; g < TAG_PAIRS; g = g + 1) begin
        for (k = 0; k < 4; k = k + 1) begin
          tag_pairs[g*4+k] = padded[g*2+:2] == k[1:0];
        end
      end
    end
  endfunction

endmodule
