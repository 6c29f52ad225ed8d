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
  alp_rcache_lookup #(
      .IS_FP(IS_FP)
  ) u_lookup (
      .cs_rc_en         (cs_rc_en),
      .ra_rc_tag        (ra_rc_tag),
      .al_free_valid    (al_free_valid),
      .al_free_tag      (al_free_tag),
      .rc_valid_q       (rc_valid_q),
      .rc_tag_q         (rc_tag_q),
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
  wire [USES-1:0] rc_use_valid_q;
  wire [USES*TAG_W-1:0] rc_use_tag_q;
  wire [OPNDS-1:0] rc_served_valid_q;
  wire [OPNDS*TAG_W-1:0] rc_served_tag_q;

  alp_rcache_use #(
      .IS_FP     (IS_FP),
      .NUM_READS (NUM_CANDS),
      .EARLY_READ(IS_FP == 0)
  ) u_use (
      .clk              (clk),
      .rst_n            (rst_n),
      .rn_use_valid     (rn_use_valid),
      .rn_use_tag       (rn_use_tag),
      .rn_alloc_valid   (rn_alloc_valid),
      .rn_alloc_tag     (rn_alloc_tag),
      .ra_served_valid  (ra_served_valid),
      .ra_served_tag    (ra_served_tag),
      .rc_rd_tag        (IS_FP != 0 ? rc_cand_tag_wb1 : wb_tag),
      .rc_rd_count      (rc_cand_count_wb1),
      .rc_alloc_valid_q (rc_alloc_valid_q),
      .rc_alloc_tag_q   (rc_alloc_tag_q),
      .rc_use_valid_q   (rc_use_valid_q),
      .rc_use_tag_q     (rc_use_tag_q),
      .rc_served_valid_q(rc_served_valid_q),
      .rc_served_tag_q  (rc_served_tag_q)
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
  // Entries follow the use table from its event stage, a cycle late. Sources
  // renamed after the result was inserted add to an entry, and every served
  // request of its tag takes one off, whatever source served it.
  reg [RC_ENTRIES*USE_W-1:0] rc_served_count;
  reg [RC_ENTRIES*USE_W-1:0] rc_use_count;
  reg [RC_ENTRIES*USE_W-1:0] rc_rem_next;
  reg [EVENT_SLOTS-1:0] rc_use_match;
  reg [USE_W:0] rc_rem_sum;

  always @* begin
    for (i = 0; i < RC_ENTRIES; i = i + 1) begin
      rc_served_count[i*USE_W+:USE_W] = {USE_W{1'b0}};
      for (o = 0; o < OPNDS; o = o + 1) begin
        if (rc_served_valid_q[o] && rc_tag_q[i*TAG_W+:TAG_W] == rc_served_tag_q[o*TAG_W+:TAG_W]) begin
          if (rc_served_count[i*USE_W+:USE_W] != USE_MAX) begin
            rc_served_count[i*USE_W+:USE_W] = rc_served_count[i*USE_W+:USE_W] + 1'b1;
          end
        end
      end

      rc_use_match = {EVENT_SLOTS{1'b0}};
      for (o = 0; o < USES; o = o + 1) begin
        rc_use_match[o] = rc_use_valid_q[o] && rc_tag_q[i*TAG_W+:TAG_W] == rc_use_tag_q[o*TAG_W+:TAG_W];
      end
      rc_use_count[i*USE_W+:USE_W] = sat_count(rc_use_match);

      rc_rem_sum = {1'b0, sat_add(rc_rem_q[i*USE_W+:USE_W], rc_use_count[i*USE_W+:USE_W])};
      if (rc_rem_sum > {1'b0, rc_served_count[i*USE_W+:USE_W]}) begin
        rc_rem_sum = rc_rem_sum - {1'b0, rc_served_count[i*USE_W+:USE_W]};
      end else begin
        rc_rem_sum = {(USE_W + 1) {1'b0}};
      end
      rc_rem_next[i*USE_W+:USE_W] = rc_rem_sum[USE_W-1:0];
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
      // use events of its old tag included.
      if (rc_write[i]) begin
        rc_valid_d[i] = 1'b1;
        rc_tag_d[i*TAG_W+:TAG_W] = rc_new_tag;
        rc_data_d[i*DATA_W+:DATA_W] = rc_new_data;
        rc_rem_d[i*USE_W+:USE_W] = rc_new_rem;
      end else begin
        rc_valid_d[i] = rc_valid_q[i] && !rc_kill[i] && cs_rc_en;
        rc_tag_d[i*TAG_W+:TAG_W] = rc_tag_q[i*TAG_W+:TAG_W];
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

  // SATURATING COUNT
  `include "alp_sat_count.vh"

endmodule
