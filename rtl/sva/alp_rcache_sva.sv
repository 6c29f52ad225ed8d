// Checker for the register cache, bound into alp_rcache
module alp_rcache_sva (
    clk,
    rst_n,
    ra_rc_tag,
    rc_hit,
    al_free_valid,
    al_free_tag,
    rn_alloc_valid,
    rn_alloc_tag,
    rc_valid_q,
    rc_tag_q,
    rc_data_q,
    rc_rem_q,
    rc_write,
    rc_tag_d,
    rc_rem_d,
    rc_use_count,
    rc_served_count,
    rc_fill_valid_q,
    rc_fill_tag_q,
    rc_fill_data_q,
    rc_fill_take,
    rc_fill_tag_d,
    rc_fill_takeover,
    ra_fill_first,
    rc_err_fill,
    wb_tag,
    wb_wb1_valid,
    wb_wb1_tag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Assertions are disabled by the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  parameter IS_FP = 0;

  localparam OPNDS = IS_FP ? FP_RD_SLOTS * FP_RD_OPS : INT_RD_SLOTS * INT_RD_OPS;
  localparam RC_ENTRIES = IS_FP ? FP_RC_ENTRIES : INT_RC_ENTRIES;
  localparam FP_FILLS = FP_RD_SLOTS * RC_FILL_SLOT;
  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam [USE_W-1:0] USE_MAX = {USE_W{1'b1}};

  input clk;
  input rst_n;
  input [OPNDS*TAG_W-1:0] ra_rc_tag;
  input [OPNDS-1:0] rc_hit;
  input [RL_SLOTS-1:0] al_free_valid;
  input [RL_SLOTS*TAG_W-1:0] al_free_tag;
  input [RN_WIDTH-1:0] rn_alloc_valid;
  input [RN_WIDTH*TAG_W-1:0] rn_alloc_tag;
  input [RC_ENTRIES-1:0] rc_valid_q;
  input [RC_ENTRIES*TAG_W-1:0] rc_tag_q;
  input [RC_ENTRIES*DATA_W-1:0] rc_data_q;
  input [RC_ENTRIES*USE_W-1:0] rc_rem_q;
  input [RC_ENTRIES-1:0] rc_write;
  input [RC_ENTRIES*TAG_W-1:0] rc_tag_d;
  input [RC_ENTRIES*USE_W-1:0] rc_rem_d;
  input [RC_ENTRIES*USE_W-1:0] rc_use_count;  // renamed uses of the entry's tag
  input [RC_ENTRIES*USE_W-1:0] rc_served_count;  // served requests of the entry's tag
  input [FP_FILLS-1:0] rc_fill_valid_q;
  input [FP_FILLS*TAG_W-1:0] rc_fill_tag_q;
  input [FP_FILLS*DATA_W-1:0] rc_fill_data_q;
  input [FP_FILLS-1:0] rc_fill_take;
  input [FP_FILLS*TAG_W-1:0] rc_fill_tag_d;
  input [FP_RD_SLOTS-1:0] rc_fill_takeover;
  input [FP_RD_SLOTS-1:0] ra_fill_first;
  input rc_err_fill;
  input [WB_PORTS*TAG_W-1:0] wb_tag;
  input [WB_PORTS-1:0] wb_wb1_valid;
  input [WB_PORTS*TAG_W-1:0] wb_wb1_tag;

  // STALE TAGS
  // A tag is stale from its free until an entry, use-based or fill, is
  // written with it again.
  logic [TAG_SPACE-1:0] freed_now;
  logic [TAG_SPACE-1:0] written_now;
  logic [TAG_SPACE-1:0] stale_q;

  always_comb begin
    freed_now   = '0;
    written_now = '0;
    for (int f = 0; f < RL_SLOTS; f++) begin
      if (al_free_valid[f]) freed_now[al_free_tag[f*TAG_W+:TAG_W]] = 1'b1;
    end
    for (int i = 0; i < RC_ENTRIES; i++) begin
      if (rc_write[i]) written_now[rc_tag_d[i*TAG_W+:TAG_W]] = 1'b1;
    end
    for (int f = 0; f < FP_FILLS; f++) begin
      if (rc_fill_take[f]) written_now[rc_fill_tag_d[f*TAG_W+:TAG_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      stale_q <= freed_now | (stale_q & ~written_now);
    end
  end

  genvar o;
  generate
    for (o = 0; o < OPNDS; o++) begin : g_opnd
      a_no_stale_hit :
      assert property (@(posedge clk) disable iff (!rst_n)
          rc_hit[o] |-> !stale_q[ra_rc_tag[o*TAG_W+:TAG_W]] && !freed_now[ra_rc_tag[o*TAG_W+:TAG_W]])
      else $error("rcache: hit on a freed tag");
    end
  endgenerate

  a_no_freed_insert :
  assert property (@(posedge clk) disable iff (!rst_n) (freed_now & written_now) == '0)
  else $error("rcache: insert of a tag freed in the same cycle");

  // ALLOCATED TAGS
  // An allocation removes a leftover entry of its tag by the end of the next
  // cycle.
  logic [TAG_SPACE-1:0] alloc_now;
  logic [TAG_SPACE-1:0] alloc_q;

  always_comb begin
    alloc_now = '0;
    for (int k = 0; k < RN_WIDTH; k++) begin
      if (rn_alloc_valid[k]) alloc_now[rn_alloc_tag[k*TAG_W+:TAG_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
    end else begin
      alloc_q <= alloc_now;
    end
  end

  // ENTRIES
  genvar i;
  genvar j;
  generate
    for (i = 0; i < RC_ENTRIES; i++) begin : g_entry
      for (j = i + 1; j < RC_ENTRIES; j++) begin : g_pair
        a_unique_tag :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(rc_valid_q[i] && rc_valid_q[j] && rc_tag_q[i*TAG_W+:TAG_W] == rc_tag_q[j*TAG_W+:TAG_W]))
        else $error("rcache: two valid entries with one tag");
      end

      a_alloc_kill :
      assert property (@(posedge clk) disable iff (!rst_n)
          rc_valid_q[i] && alloc_q[rc_tag_q[i*TAG_W+:TAG_W]] |=> !rc_valid_q[i] || $past(
          rc_write[i]
      ))
      else $error("rcache: entry of an allocated tag kept");

      // Without a write, remaining uses move only by the renamed and served
      // uses of the entry's tag, so they never wrap.
      a_rem_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          !rc_write[i] |->
          ({1'b0, rc_rem_d[i*USE_W+:USE_W]} <=
           {1'b0, rc_rem_q[i*USE_W+:USE_W]} + {1'b0, rc_use_count[i*USE_W+:USE_W]}) &&
          ({1'b0, rc_rem_d[i*USE_W+:USE_W]} + {1'b0, rc_served_count[i*USE_W+:USE_W]} >=
           {1'b0, rc_rem_q[i*USE_W+:USE_W]}))
      else $error("rcache: remaining uses wrapped");

      // A saturated count is held until the entry is written.
      a_rem_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          !rc_write[i] && rc_rem_q[i*USE_W+:USE_W] == USE_MAX |-> rc_rem_d[i*USE_W+:USE_W] == USE_MAX)
      else $error("rcache: saturated remaining uses lowered");
    end
  endgenerate

  // FILL ENTRIES
  // A fill entry is taken only into a slot that keeps no fill or that a
  // first attempt takes over, is never written again while it is valid
  // otherwise (so use-based insertion never takes it), and never outlives a
  // free of its tag.
  generate
    for (i = 0; i < FP_FILLS; i++) begin : g_fill
      a_fill_not_replaced :
      assert property (@(posedge clk) disable iff (!rst_n)
          rc_fill_valid_q[i] && !rc_fill_takeover[i/RC_FILL_SLOT] |-> !rc_fill_take[i])
      else $error("rcache: fill entry overwritten");
      a_fill_slot_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          rc_fill_take[i] && !rc_fill_takeover[i/RC_FILL_SLOT] |->
          rc_fill_valid_q[(i/RC_FILL_SLOT)*RC_FILL_SLOT+:RC_FILL_SLOT] == '0)
      else $error("rcache: fill taken into a slot that keeps fills");
      a_fill_takeover_clears :
      assert property (@(posedge clk) disable iff (!rst_n)
          rc_fill_takeover[i/RC_FILL_SLOT] && !rc_fill_take[i] |=> !rc_fill_valid_q[i])
      else $error("rcache: fill entry kept past a take-over of its slot");
      a_fill_not_freed :
      assert property (@(posedge clk) disable iff (!rst_n)
          rc_fill_valid_q[i] |-> !stale_q[rc_fill_tag_q[i*TAG_W+:TAG_W]])
      else $error("rcache: fill entry holds a freed tag");
      a_fill_freed_dropped :
      assert property (@(posedge clk) disable iff (!rst_n)
          rc_fill_valid_q[i] && freed_now[rc_fill_tag_q[i*TAG_W+:TAG_W]] && !rc_fill_take[i] |=>
          !rc_fill_valid_q[i])
      else $error("rcache: fill entry kept after the free of its tag");
      for (j = 0; j < RC_ENTRIES; j++) begin : g_same
        a_fill_same_value :
        assert property (@(posedge clk) disable iff (!rst_n)
            (rc_fill_valid_q[i] && rc_valid_q[j] &&
             rc_fill_tag_q[i*TAG_W+:TAG_W] == rc_tag_q[j*TAG_W+:TAG_W]) |->
            rc_fill_data_q[i*DATA_W+:DATA_W] == rc_data_q[j*DATA_W+:DATA_W])
        else $error("rcache: fill and entry of one tag differ");
      end
    end
  endgenerate

  // SLOT RULE
  // A take-over happens exactly when a first attempt finds its slot keeping
  // fills, and it raises the error in the next cycle.
  generate
    for (i = 0; i < FP_RD_SLOTS; i++) begin : g_slot
      a_takeover_when_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          rc_fill_takeover[i] == (IS_FP != 0 && ra_fill_first[i] &&
          rc_fill_valid_q[i*RC_FILL_SLOT+:RC_FILL_SLOT] != '0))
      else $error("rcache: slot take-over does not match the slot rule");
    end
  endgenerate

  a_fill_error :
  assert property (@(posedge clk) disable iff (!rst_n) (rc_fill_takeover != '0) |=> rc_err_fill)
  else $error("rcache: slot take-over without an error");
  a_fill_error_cause :
  assert property (@(posedge clk) disable iff (!rst_n) rc_err_fill |-> $past(
      rc_fill_takeover != '0
  ))
  else $error("rcache: fill slot error without a take-over");

  // BUS TAGS
  // The in-place compare is made on the bus tags a cycle ahead of WB1.
  generate
    for (genvar p = 0; p < WB_PORTS; p++) begin : g_bus
      a_bus_tag :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && wb_wb1_valid[p] |-> wb_wb1_tag[p*TAG_W+:TAG_W] == $past(
          wb_tag[p*TAG_W+:TAG_W]
      ))
      else $error("rcache: WB1 tag differs from the bus tag of the cycle before");
    end
  endgenerate

  a_fill_fp_only :
  assert property (@(posedge clk) disable iff (!rst_n) IS_FP != 0 || rc_fill_valid_q == '0)
  else $error("rcache: fill entry in the integer cache");

endmodule
