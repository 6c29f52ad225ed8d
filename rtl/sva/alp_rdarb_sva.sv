// Bound checker of the read-port arbiter.
module alp_rdarb_sva (
    clk,
    rst_n,
    op_valid,
    op_tid,
    op_retry,
    op_opnd_valid,
    op_tag,
    op_hint,
    op_replay,
    op_data_valid,
    wb_acc_valid,
    wb_acc_tag,
    wb_wb1_valid,
    wb_wb1_tag,
    rc_hit,
    wb_wq_hit,
    ra_served_valid,
    ra_rd_en,
    ra_rd_entry,
    pm_bank_rd_ok,
    ra_fill_valid,
    ra_fill_tag,
    al_free_valid,
    al_free_tag,
    redir_valid
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam SLOTS = IS_FP ? FP_RD_SLOTS : INT_RD_SLOTS;
  localparam OPS = IS_FP ? FP_RD_OPS : INT_RD_OPS;
  localparam OPNDS = SLOTS * OPS;
  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam PORTS = NUM_BANKS * RD_PORTS;
  localparam FP_FILLS = FP_RD_SLOTS * RC_FILL_SLOT;

  // Attempt bound: a slot retried every second cycle reaches the head of the
  // rotation within ROT_STEPS retries, and a split FP slot needs two turns.
  localparam ROT_STEPS = SLOTS | 1;
  localparam ATTEMPT_BOUND = IS_FP ? 2 * ROT_STEPS + 1 : ROT_STEPS + 1;
  localparam CNT_W = 5;

  // A redirect does not name the micro-ops it squashes, so a waiting
  // three-source micro-op not retried in WAIT_LIMIT cycles is taken as squashed.
  localparam WAIT_LIMIT = 32;
  localparam WAIT_W = 6;

  input clk;
  input rst_n;
  input [SLOTS-1:0] op_valid;
  input [SLOTS*THREAD_W-1:0] op_tid;
  input [SLOTS-1:0] op_retry;
  input [OPNDS-1:0] op_opnd_valid;
  input [OPNDS*TAG_W-1:0] op_tag;
  input [OPNDS*2-1:0] op_hint;
  input [SLOTS-1:0] op_replay;
  input [OPNDS-1:0] op_data_valid;
  input [WB_PORTS-1:0] wb_acc_valid;
  input [WB_PORTS*TAG_W-1:0] wb_acc_tag;
  input [WB_PORTS-1:0] wb_wb1_valid;
  input [WB_PORTS*TAG_W-1:0] wb_wb1_tag;
  input [OPNDS-1:0] rc_hit;
  input [OPNDS-1:0] wb_wq_hit;
  input [OPNDS-1:0] ra_served_valid;
  input [PORTS-1:0] ra_rd_en;
  input [PORTS*ENTRY_W-1:0] ra_rd_entry;
  input [NUM_BANKS-1:0] pm_bank_rd_ok;
  input [FP_FILLS-1:0] ra_fill_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Fill tags are checked in the FP instance only.
  input [FP_FILLS*TAG_W-1:0] ra_fill_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input [RL_SLOTS-1:0] al_free_valid;
  input [RL_SLOTS*TAG_W-1:0] al_free_tag;
  input [NUM_THREADS-1:0] redir_valid;

  // R0 VIEW FROM THE PORTS
  logic [OPNDS-1:0] req;
  logic [OPNDS-1:0] hinted;  // bus or execution
  logic [OPNDS-1:0] exec;
  logic [OPNDS-1:0] bus;
  logic [OPNDS-1:0] port_need;  // needs a port of a readable bank
  logic [OPNDS-1:0] blocked;  // needs a port of a bank that cannot be read
  logic [SLOTS-1:0] clean;  // attempt that only ports can hold back
  logic [SLOTS-1:0] bus_miss;
  logic [SLOTS-1:0] freed_now;
  logic [SLOTS-1:0] freed_late;  // same for the attempt of the cycle prior
  logic [SLOTS-1:0] redir_now;  // thread redirected in this cycle or the one before
  logic [SLOTS-1:0] redir_late;  // thread of the attempt of the cycle prior redirected now

  // ATTEMPT HISTORY
  logic [SLOTS-1:0] att_valid_q1;
  logic [SLOTS-1:0] att_valid_q2;
  logic [SLOTS-1:0] att_clean_q1;
  logic [SLOTS-1:0] att_clean_q2;
  logic [OPNDS-1:0] att_opnd_q1;
  logic [OPNDS-1:0] att_opnd_q2;
  logic [OPNDS*TAG_W-1:0] att_tag_q1;
  logic [OPNDS*TAG_W-1:0] att_tag_q2;
  logic [SLOTS*THREAD_W-1:0] att_tid_q1;
  logic [NUM_THREADS-1:0] redir_q1;
  logic [SLOTS*CNT_W-1:0] att_cnt_q1;
  logic [SLOTS*CNT_W-1:0] att_cnt_q2;
  logic [SLOTS*CNT_W-1:0] att_cnt;

  always_comb begin
    for (int i = 0; i < OPNDS; i++) begin
      logic [TAG_W-1:0] tag;
      logic wb1;
      tag = op_tag[i*TAG_W+:TAG_W];
      wb1 = 1'b0;
      for (int k = 0; k < WB_PORTS; k++) begin
        wb1 = wb1 | (wb_wb1_valid[k] & (wb_wb1_tag[k*TAG_W+:TAG_W] == tag));
      end
      req[i] = op_valid[i/OPS] & op_opnd_valid[i];
      exec[i] = req[i] & (op_hint[i*2+:2] == HINT_EXEC);
      bus[i] = req[i] & (op_hint[i*2+:2] == HINT_BUS);
      hinted[i] = exec[i] | bus[i];
      port_need[i] = req[i] & ~hinted[i] & (tag != ZERO_TAG) & ~wb1 & ~rc_hit[i] & ~wb_wq_hit[i] &
          pm_bank_rd_ok[tag[ENTRY_W+:BANK_W]];
      blocked[i] = req[i] & ~hinted[i] & (tag != ZERO_TAG) & ~wb1 & ~rc_hit[i] & ~wb_wq_hit[i] &
          ~pm_bank_rd_ok[tag[ENTRY_W+:BANK_W]];
    end
    for (int s = 0; s < SLOTS; s++) begin
      clean[s] = ~|(bus[s*OPS+:OPS] | blocked[s*OPS+:OPS]);
      bus_miss[s] = 1'b0;
      for (int o = 0; o < OPS; o++) begin
        logic matched;
        matched = 1'b0;
        for (int k = 0; k < WB_PORTS; k++) begin
          matched = matched | (wb_acc_valid[k] &
              (wb_acc_tag[k*TAG_W+:TAG_W] == op_tag[(s*OPS+o)*TAG_W+:TAG_W]));
        end
        bus_miss[s] = bus_miss[s] | (bus[s*OPS+o] & ~matched &
            (op_tag[(s*OPS+o)*TAG_W+:TAG_W] != ZERO_TAG));
      end
      redir_now[s] = redir_valid[op_tid[s*THREAD_W+:THREAD_W]] |
          redir_q1[op_tid[s*THREAD_W+:THREAD_W]];
      redir_late[s] = redir_valid[att_tid_q1[s*THREAD_W+:THREAD_W]];
      freed_now[s] = 1'b0;
      freed_late[s] = 1'b0;
      for (int o = 0; o < OPS; o++) begin
        for (int r = 0; r < RL_SLOTS; r++) begin
          freed_now[s] = freed_now[s] | (al_free_valid[r] & op_opnd_valid[s*OPS+o] &
              (al_free_tag[r*TAG_W+:TAG_W] == op_tag[(s*OPS+o)*TAG_W+:TAG_W]));
          freed_late[s] = freed_late[s] | (al_free_valid[r] & att_opnd_q1[s*OPS+o] &
              (al_free_tag[r*TAG_W+:TAG_W] == att_tag_q1[(s*OPS+o)*TAG_W+:TAG_W]));
        end
      end
    end
  end

  // PIPELINE COPIES
  logic [SLOTS-1:0] valid_r1_q;
  logic [SLOTS-1:0] valid_r2_q;
  logic [SLOTS-1:0] replay_r2_q;
  logic [OPNDS-1:0] deliver_r1_q;  // requested and not execution-hinted
  logic [OPNDS-1:0] deliver_r2_q;
  logic [OPNDS-1:0] port_need_r1_q;
  logic [OPNDS*TAG_W-1:0] tag_r1_q;
  logic [RL_SLOTS-1:0] free_valid_r1_q;
  logic [RL_SLOTS*TAG_W-1:0] free_tag_r1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1_q <= '0;
      valid_r2_q <= '0;
      replay_r2_q <= '0;
      deliver_r1_q <= '0;
      deliver_r2_q <= '0;
      port_need_r1_q <= '0;
      tag_r1_q <= '0;
      free_valid_r1_q <= '0;
      free_tag_r1_q <= '0;
    end else begin
      valid_r1_q <= op_valid;
      valid_r2_q <= valid_r1_q;
      replay_r2_q <= op_replay;
      deliver_r1_q <= req & ~exec;
      deliver_r2_q <= deliver_r1_q;
      port_need_r1_q <= port_need;
      tag_r1_q <= op_tag;
      free_valid_r1_q <= al_free_valid;
      free_tag_r1_q <= al_free_tag;
    end
  end

  // PORT CHECKS IN R1
  function automatic logic port_reads(input logic [TAG_W-1:0] tag);
    logic found;
    found = 1'b0;
    for (int p = 0; p < RD_PORTS; p++) begin
      found = found | (ra_rd_en[tag[ENTRY_W+:BANK_W]*RD_PORTS+p] &
          (ra_rd_entry[(tag[ENTRY_W+:BANK_W]*RD_PORTS+p)*ENTRY_W+:ENTRY_W] == tag[ENTRY_W-1:0]));
    end
    return found;
  endfunction

  function automatic logic port_wanted(input logic [BANK_W-1:0] bank,
                                       input logic [ENTRY_W-1:0] entry);
    logic found;
    found = 1'b0;
    for (int i = 0; i < OPNDS; i++) begin
      found = found | (port_need_r1_q[i] &
          (tag_r1_q[i*TAG_W+ENTRY_W+:BANK_W] == bank) & (tag_r1_q[i*TAG_W+:ENTRY_W] == entry));
    end
    return found;
  endfunction

  // distinct tags of delivered port reads in one bank
  function automatic int bank_tags(input logic [BANK_W-1:0] bank);
    int count;
    count = 0;
    for (int i = 0; i < OPNDS; i++) begin
      logic first;
      first = port_need_r1_q[i] & ~op_replay[i/OPS] & (tag_r1_q[i*TAG_W+ENTRY_W+:BANK_W] == bank);
      for (int j = 0; j < i; j++) begin
        if (port_need_r1_q[j] && !op_replay[j/OPS] &&
            (tag_r1_q[j*TAG_W+:TAG_W] == tag_r1_q[i*TAG_W+:TAG_W])) begin
          first = 1'b0;
        end
      end
      count = count + int'(first);
    end
    return count;
  endfunction

  genvar g;
  generate
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : g_bank
      a_two_reads_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n) bank_tags(BANK_W'(g)) <= RD_PORTS);

      a_ports_differ :
      assert property (@(posedge clk) disable iff (!rst_n)
          (ra_rd_en[g*RD_PORTS] && ra_rd_en[g*RD_PORTS+1]) |->
          (ra_rd_entry[g*RD_PORTS*ENTRY_W+:ENTRY_W] != ra_rd_entry[(g*RD_PORTS+1)*ENTRY_W+:ENTRY_W]));

      // No port for a hinted, zero or otherwise served request
      a_port_only_when_needed_0 :
      assert property (@(posedge clk) disable iff (!rst_n) ra_rd_en[g*RD_PORTS] |-> port_wanted(
          BANK_W'(g), ra_rd_entry[g*RD_PORTS*ENTRY_W+:ENTRY_W]
      ));
      a_port_only_when_needed_1 :
      assert property (@(posedge clk) disable iff (!rst_n) ra_rd_en[g*RD_PORTS+1] |-> port_wanted(
          BANK_W'(g), ra_rd_entry[(g*RD_PORTS+1)*ENTRY_W+:ENTRY_W]
      ));
    end

    for (g = 0; g < OPNDS; g = g + 1) begin : g_opnd
      a_delivered_read_has_port :
      assert property (@(posedge clk) disable iff (!rst_n)
          (port_need_r1_q[g] && !op_replay[g/OPS]) |-> port_reads(
          tag_r1_q[g*TAG_W+:TAG_W]
      ));

      a_served_only_delivered :
      assert property (@(posedge clk) disable iff (!rst_n)
          ra_served_valid[g] |-> (valid_r1_q[g/OPS] && !op_replay[g/OPS]));
    end

    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      // Granted with data in R2, or replayed in R1
      a_granted_or_replayed :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_r2_q[g] |->
          (op_data_valid[g*OPS+:OPS] == (replay_r2_q[g] ? {OPS{1'b0}} : deliver_r2_q[g*OPS+:OPS])));

      a_no_data_on_replay :
      assert property (@(posedge clk) disable iff (!rst_n)
          replay_r2_q[g] |-> (op_data_valid[g*OPS+:OPS] == {OPS{1'b0}}));

      a_data_only_for_requests :
      assert property (@(posedge clk) disable iff (!rst_n)
          !valid_r2_q[g] |-> (op_data_valid[g*OPS+:OPS] == {OPS{1'b0}}));

      a_bus_miss_replayed :
      assert property (@(posedge clk) disable iff (!rst_n) bus_miss[g] |=> op_replay[g]);

      a_blocked_bank_replayed :
      assert property (@(posedge clk) disable iff (!rst_n)
          (op_valid[g] && |blocked[g*OPS+:OPS]) |=> op_replay[g]);

      a_replay_only_valid :
      assert property (@(posedge clk) disable iff (!rst_n) op_replay[g] |-> valid_r1_q[g]);
    end
  endgenerate

  // ISSUE RULE
  // A replayed three-source FP micro-op waits in its slot from the cycle its
  // replay is shown until it is presented again. A three-source micro-op
  // with other tags presented in the slot meanwhile breaks the issue rule,
  // and its attempts are not bounded.
  logic [SLOTS-1:0] three_src;
  logic [SLOTS-1:0] three_src_r1_q;
  logic [SLOTS-1:0] wait_q;
  logic [OPNDS*TAG_W-1:0] wait_tag_q;
  logic [SLOTS*WAIT_W-1:0] wait_age_q;
  logic [SLOTS-1:0] wait_now;
  logic [OPNDS*TAG_W-1:0] wait_tag_now;
  logic [SLOTS-1:0] breaks_rule;
  logic [SLOTS-1:0] wait_d;
  logic [SLOTS*WAIT_W-1:0] wait_age_d;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic same;
      three_src[s] = (IS_FP != 0) && op_valid[s] && (&op_opnd_valid[s*OPS+:OPS]);
      if (op_replay[s] && three_src_r1_q[s]) begin
        wait_now[s] = 1'b1;
        wait_tag_now[s*OPS*TAG_W+:OPS*TAG_W] = tag_r1_q[s*OPS*TAG_W+:OPS*TAG_W];
        wait_age_d[s*WAIT_W+:WAIT_W] = '0;
      end else begin
        wait_now[s] = wait_q[s];
        wait_tag_now[s*OPS*TAG_W+:OPS*TAG_W] = wait_tag_q[s*OPS*TAG_W+:OPS*TAG_W];
        wait_age_d[s*WAIT_W+:WAIT_W] = wait_age_q[s*WAIT_W+:WAIT_W] + 1'b1;
      end
      same = (op_tag[s*OPS*TAG_W+:OPS*TAG_W] == wait_tag_now[s*OPS*TAG_W+:OPS*TAG_W]);
      breaks_rule[s] = three_src[s] && wait_now[s] && !same;
      wait_d[s] = wait_now[s] && !(three_src[s] && same) &&
          (wait_age_d[s*WAIT_W+:WAIT_W] < WAIT_W'(WAIT_LIMIT));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      three_src_r1_q <= '0;
      wait_q <= '0;
      wait_tag_q <= '0;
      wait_age_q <= '0;
    end else begin
      three_src_r1_q <= three_src;
      wait_q <= wait_d;
      wait_tag_q <= wait_tag_now;
      wait_age_q <= wait_age_d;
    end
  end

  // BOUNDED RETRY
  // A micro-op is followed by its tag set, under the assumption that the
  // issue side presents it again in the same slot two cycles after each
  // attempt. Attempts held back by a bus hint, a bank that cannot be read or
  // a free of one of its registers start a new count. A redirect of the
  // thread in R0 or R1 of an attempt, or in the cycle before its R0, does
  // the same, because the cache drops the fills of those attempts. A
  // micro-op that broke the issue rule on any attempt, or whose slot was
  // taken over between two of its attempts, is followed but not bounded.
  logic [SLOTS-1:0] att_exempt;
  logic [SLOTS-1:0] att_exempt_q1;
  logic [SLOTS-1:0] att_exempt_q2;
  logic [SLOTS-1:0] breaks_rule_q1;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic chain;
      logic [CNT_W-1:0] prior;
      prior = att_cnt_q2[s*CNT_W+:CNT_W];
      chain = op_valid[s] & op_retry[s] & att_valid_q2[s] & att_clean_q2[s] & replay_r2_q[s] &
          (op_opnd_valid[s*OPS+:OPS] == att_opnd_q2[s*OPS+:OPS]) &
          (op_tag[s*OPS*TAG_W+:OPS*TAG_W] == att_tag_q2[s*OPS*TAG_W+:OPS*TAG_W]);
      att_exempt[s] = breaks_rule[s] || redir_now[s] ||
          (chain && (att_exempt_q2[s] || breaks_rule_q1[s]));
      if (!op_valid[s]) begin
        att_cnt[s*CNT_W+:CNT_W] = '0;
      end else if (chain && prior != {CNT_W{1'b1}}) begin
        att_cnt[s*CNT_W+:CNT_W] = prior + 1'b1;
      end else if (chain) begin
        att_cnt[s*CNT_W+:CNT_W] = prior;
      end else begin
        att_cnt[s*CNT_W+:CNT_W] = 1;
      end
    end
  end

  // An attempt is clean only if no free of its registers and no redirect of
  // its thread is seen in R0 or R1, which is when its fills are still on the
  // way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      att_valid_q1 <= '0;
      att_valid_q2 <= '0;
      att_clean_q1 <= '0;
      att_clean_q2 <= '0;
      att_opnd_q1 <= '0;
      att_opnd_q2 <= '0;
      att_tag_q1 <= '0;
      att_tag_q2 <= '0;
      att_cnt_q1 <= '0;
      att_cnt_q2 <= '0;
      att_exempt_q1 <= '0;
      att_exempt_q2 <= '0;
      att_tid_q1 <= '0;
      redir_q1 <= '0;
      breaks_rule_q1 <= '0;
    end else begin
      att_valid_q1 <= op_valid;
      att_valid_q2 <= att_valid_q1;
      att_clean_q1 <= clean & ~freed_now & ~redir_now;
      att_clean_q2 <= att_clean_q1 & ~freed_late & ~redir_late;
      att_opnd_q1 <= op_opnd_valid;
      att_opnd_q2 <= att_opnd_q1;
      att_tag_q1 <= op_tag;
      att_tag_q2 <= att_tag_q1;
      att_cnt_q1 <= att_cnt;
      att_cnt_q2 <= att_cnt_q1;
      att_exempt_q1 <= att_exempt;
      att_exempt_q2 <= att_exempt_q1;
      att_tid_q1 <= op_tid;
      redir_q1 <= redir_valid;
      breaks_rule_q1 <= breaks_rule;
    end
  end

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_bound
      a_retry_bounded :
      assert property (@(posedge clk) disable iff (!rst_n)
          att_exempt[g] || att_cnt[g*CNT_W+:CNT_W] <= ATTEMPT_BOUND)
      else $error("rdarb: slot %0d past %0d attempts", g, ATTEMPT_BOUND);
    end
  endgenerate

  // FILLS
  function automatic logic fill_freed(input logic [TAG_W-1:0] tag);
    logic hit;
    hit = 1'b0;
    for (int r = 0; r < RL_SLOTS; r++) begin
      hit = hit | (free_valid_r1_q[r] & (free_tag_r1_q[r*TAG_W+:TAG_W] == tag));
    end
    return hit;
  endfunction

  generate
    for (g = 0; g < FP_FILLS; g = g + 1) begin : g_fill
      if (IS_FP != 0) begin : g_fp
        a_fill_not_freed :
        assert property (@(posedge clk) disable iff (!rst_n) ra_fill_valid[g] |-> !fill_freed(
            ra_fill_tag[g*TAG_W+:TAG_W]
        ));

        a_fill_was_read :
        assert property (@(posedge clk) disable iff (!rst_n) ra_fill_valid[g] |-> port_reads(
            ra_fill_tag[g*TAG_W+:TAG_W]
        ));
      end else begin : g_int
        a_no_int_fill :
        assert property (@(posedge clk) disable iff (!rst_n) !ra_fill_valid[g]);
      end
    end
  endgenerate

endmodule
