// Replay fill entries of the FP register cache, two per FP read slot
module alp_rcache_fill (
    clk,
    rst_n,
    al_free_valid,
    al_free_tag,
    rc_alloc_valid_q,
    rc_alloc_tag_q,
    ra_served_valid,
    ra_served_tag,
    ra_fill_valid,
    ra_fill_tag,
    ra_fill_data,
    ra_fill_tid,
    ra_fill_first,
    redir_valid,
    rc_fill_valid_q,
    rc_fill_tag_q,
    rc_fill_data_q,
    rc_fill_freed_now,
    rc_err_fill
);

  // Build constants are shared by every unit, so not all are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam FP_OPNDS = FP_RD_SLOTS * FP_RD_OPS;
  localparam FP_FILLS = FP_RD_SLOTS * RC_FILL_SLOT;
  localparam REDIR_WINDOW = 2;  // cycles after a redirect that drop its fills

  input clk;
  input rst_n;

  // FREES AND ALLOCATIONS
  input [RL_SLOTS-1:0] al_free_valid;
  input [RL_SLOTS*TAG_W-1:0] al_free_tag;
  input [RN_WIDTH-1:0] rc_alloc_valid_q;  // allocation of the cycle before
  input [RN_WIDTH*TAG_W-1:0] rc_alloc_tag_q;

  // SERVED REQUESTS OF THE FP SLOTS
  input [FP_OPNDS-1:0] ra_served_valid;
  input [FP_OPNDS*TAG_W-1:0] ra_served_tag;

  // REPLAY FILLS
  input [FP_FILLS-1:0] ra_fill_valid;
  input [FP_FILLS*TAG_W-1:0] ra_fill_tag;
  input [FP_FILLS*DATA_W-1:0] ra_fill_data;
  input [FP_FILLS*THREAD_W-1:0] ra_fill_tid;
  input [FP_RD_SLOTS-1:0] ra_fill_first;
  input [NUM_THREADS-1:0] redir_valid;

  // FILL ENTRIES
  output reg [FP_FILLS-1:0] rc_fill_valid_q;
  output reg [FP_FILLS*TAG_W-1:0] rc_fill_tag_q;
  output reg [FP_FILLS*DATA_W-1:0] rc_fill_data_q;
  output reg [FP_FILLS-1:0] rc_fill_freed_now;  // stored tag freed in this cycle

  // ERRORS
  output rc_err_fill;

  integer f;
  integer d;
  integer s;
  integer t;

  // The integer instance never takes a fill, so its fill entries stay
  // invalid and are removed by synthesis.
  reg [FP_RD_SLOTS*THREAD_W-1:0] rc_fill_tid_q;  // thread of the slot's fills

  // STORED TAGS FREED NOW
  always @* begin
    for (f = 0; f < FP_FILLS; f = f + 1) begin
      rc_fill_freed_now[f] = 1'b0;
      for (d = 0; d < RL_SLOTS; d = d + 1) begin
        if (al_free_valid[d] && al_free_tag[d*TAG_W+:TAG_W] == rc_fill_tag_q[f*TAG_W+:TAG_W]) begin
          rc_fill_freed_now[f] = 1'b1;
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

endmodule
