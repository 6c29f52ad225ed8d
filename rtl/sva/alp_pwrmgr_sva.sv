// Bound checker of the bank power manager, one per register file.
module alp_pwrmgr_sva (
    clk,
    rst_n,
    al_bank_live,
    al_offer_bank,
    al_held_bank,
    al_group_cap,
    al_gate_cap,
    al_bank_spare,
    pw_switch_ack,
    cs_gate_en,
    cs_ret_en,
    pw_switch_en,
    pw_iso,
    pw_ret,
    pm_bank_on,
    pm_bank_offer,
    pm_bank_waking,
    pm_bank_rd_ok,
    pm_bank_wr_ok,
    pm_bank_closing,
    pm_bank_state,
    ack_sync,
    short_serve,
    short_banks,
    floor_gate_q,
    hold_q,
    room_ok,
    bank_req,
    bank_owned,
    bank_gating,
    bank_gated,
    bank_retained,
    bank_ret_closing,
    some_free_q,
    roomy_q,
    ret_back,
    gate_go,
    ret_go,
    wb_wr_en,
    pm_bank_clk_en
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Assertions are disabled by the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  input clk;
  input rst_n;
  input [NUM_BANKS*NUM_THREADS*OCC_W-1:0] al_bank_live;
  input [NUM_BANKS-1:0] al_offer_bank;
  input [NUM_BANKS-1:0] al_held_bank;
  input [CAP_W-1:0] al_group_cap;
  input [CAP_W-1:0] al_gate_cap;
  input [2*NUM_BANKS-1:0] al_bank_spare;
  input [NUM_BANKS-1:0] pw_switch_ack;
  input cs_gate_en;
  input cs_ret_en;
  input [NUM_BANKS-1:0] pw_switch_en;
  input [NUM_BANKS-1:0] pw_iso;
  input [NUM_BANKS-1:0] pw_ret;
  input [NUM_BANKS-1:0] pm_bank_on;
  input [NUM_BANKS-1:0] pm_bank_offer;
  input [NUM_BANKS-1:0] pm_bank_waking;
  input [NUM_BANKS-1:0] pm_bank_rd_ok;
  input [NUM_BANKS-1:0] pm_bank_wr_ok;
  input [NUM_BANKS-1:0] pm_bank_closing;
  input [NUM_BANKS*3-1:0] pm_bank_state;
  input [NUM_BANKS-1:0] ack_sync;
  input short_serve;
  input [BANK_W:0] short_banks;
  input [FLOOR_W-1:0] floor_gate_q;
  input hold_q;
  input [NUM_BANKS:0] room_ok;
  input [NUM_BANKS-1:0] bank_req;
  input [NUM_BANKS-1:0] bank_owned;
  input [NUM_BANKS-1:0] bank_gating;
  input [NUM_BANKS-1:0] bank_gated;
  input [NUM_BANKS-1:0] bank_retained;
  input [NUM_BANKS-1:0] bank_ret_closing;
  input [NUM_BANKS-1:0] some_free_q;
  input [NUM_BANKS-1:0] roomy_q;
  input [NUM_BANKS-1:0] ret_back;
  input [NUM_BANKS-1:0] gate_go;
  input [NUM_BANKS-1:0] ret_go;
  input [NUM_BANKS*WR_PORTS-1:0] wb_wr_en;
  input [NUM_BANKS-1:0] pm_bank_clk_en;

  // ONE DECISION AT A TIME
  a_one_gate_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gate_go));

  // GATING AND RETENTION TESTS
  // The gated bank is neither offered nor holding a candidate, and the
  // capacity left after one more full offer stays at the gating floor in
  // force without it. Retention entries of one cycle keep the floor together.
  function automatic int spare_of(input logic [NUM_BANKS-1:0] banks,
                                  input logic [2*NUM_BANKS-1:0] share);
    int sum;
    sum = 0;
    for (int i = 0; i < NUM_BANKS; i++) begin
      if (banks[i]) sum += int'(share[i*2+:2]);
    end
    return sum;
  endfunction

  a_gate_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (gate_go & (al_offer_bank | al_held_bank)) == '0);

  a_gate_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_go != '0 |-> int'(al_gate_cap) >= int'(floor_gate_q) + spare_of(
      gate_go, al_bank_spare
  ));

  a_ret_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_go != '0 |-> int'(al_gate_cap) >= int'(floor_gate_q) + spare_of(
      ret_go, al_bank_spare
  ));

  a_gate_ret_apart :
  assert property (@(posedge clk) disable iff (!rst_n) gate_go == '0 || ret_go == '0);

  // A full offer takes at least as much as the group that was offered to
  a_spare_within_group :
  assert property (@(posedge clk) disable iff (!rst_n) al_gate_cap <= al_group_cap);

  // SHORTFALL WAKES
  // One decision brings back banks to cover the shortfall at two registers
  // each, settling cycle or not: banks in their gating handshake, gated banks
  // whose acknowledge reads low, and retained banks or banks closing for
  // retention that have a free register, as far as there are any. Each is
  // offered or waking in the next cycle.
  logic [NUM_BANKS-1:0] back_cand;
  assign back_cand = bank_gating | (bank_gated & ~ack_sync) | ((bank_retained | bank_ret_closing) & some_free_q);

  a_shortfall_covered :
  assert property (@(posedge clk) disable iff (!rst_n) short_serve |=> $countones(
      $past(back_cand) & (pm_bank_offer | pm_bank_waking)
  ) >= (int'($past(
      short_banks
  )) < $countones(
      $past(back_cand)
  ) ? int'($past(
      short_banks
  )) : $countones(
      $past(back_cand)
  )));

  // Retained and closing banks with one free register share the last rank,
  // so a shortfall that passes the banks ranked ahead of them brings every
  // one of them back at once. A full one takes no rank.
  logic [NUM_BANKS-1:0] ret_kind;
  logic [NUM_BANKS-1:0] ranked_ahead;  // gating, gated and two-free retained or closing banks
  assign ret_kind = bank_retained | bank_ret_closing;
  assign ranked_ahead = bank_gating | bank_gated | (ret_kind & roomy_q);

  a_shortfall_last_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
      short_serve && int'(short_banks) > $countones(
      ranked_ahead
  ) |=> ($past(
      ret_kind & ~roomy_q & some_free_q
  ) & ~(pm_bank_offer | pm_bank_waking)) == '0);

  // CAPACITY WAKES
  // Outside a settling cycle a capacity or headroom shortfall brings back at
  // once at least the fewest gating and gated banks that restore both floors,
  // or all of them.
  function automatic int wake_need(input logic [NUM_BANKS:0] ok, input int gated);
    int k;
    k = gated;
    for (int i = NUM_BANKS; i >= 0; i--) begin
      if (ok[i] && i < k) k = i;
    end
    return k;
  endfunction

  logic [NUM_BANKS-1:0] bank_back;
  assign bank_back = bank_gating | bank_gated;

  a_shortfall_wakes_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hold_q && cs_gate_en && bank_req == '0 && bank_back != '0 && !room_ok[0] |=>
      $countones(
      $past(bank_back) & (pm_bank_offer | pm_bank_waking)
  ) >= wake_need(
      $past(room_ok), $countones($past(bank_back))
  ));

  a_no_wake_without_need :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_gate_en && bank_req == '0 && !short_serve && room_ok[0] |=>
      ($past(
      bank_gated
  ) & pw_switch_en) == '0 && ($past(
      bank_gating
  ) & pm_bank_waking) == '0);

  // FOUR-PHASE HANDSHAKE
  // ack_low_seen marks a low synchronized acknowledge since the enable rose.
  logic [NUM_BANKS-1:0] ack_low_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_low_seen <= '0;
    end else begin
      ack_low_seen <= pw_switch_en & (ack_low_seen | ~ack_sync);
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      // RESET
      a_reset_off :
      assert property (@(posedge clk) !rst_n |-> !pw_switch_en[bank] && pw_iso[bank] && !pw_ret[bank] &&
                                                   pm_bank_state[bank*3+:3] == BANK_GATED &&
                                                   !pm_bank_offer[bank] && !pm_bank_waking[bank] &&
                                                   !pm_bank_rd_ok[bank] && !pm_bank_wr_ok[bank]);

      // HANDSHAKE ORDER
      a_enable_after_ack_low :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          pw_switch_en[bank]
      ) |-> $past(
          !ack_sync[bank]
      ));

      a_on_after_ack_rise :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          pw_iso[bank]
      ) |-> $past(
          ack_low_seen[bank] && ack_sync[bank]
      ));

      a_gated_after_ack_low :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_state[bank*3+:3] == BANK_GATED && $past(
          pm_bank_state[bank*3+:3] == BANK_GATING
      ) |-> $past(
          !ack_sync[bank] && !pw_switch_en[bank]
      ));

      // SWITCH AND ISOLATION ORDER
      a_iso_while_off :
      assert property (@(posedge clk) disable iff (!rst_n) !pw_switch_en[bank] |-> pw_iso[bank]);

      a_iso_before_off :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          pw_switch_en[bank]
      ) |-> $past(
          pw_iso[bank]
      ));

      a_iso_release_acked :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          pw_iso[bank]
      ) |-> pw_switch_en[bank] && $past(
          ack_sync[bank]
      ) && pw_switch_ack[bank]);

      a_ret_inside_iso :
      assert property (@(posedge clk) disable iff (!rst_n) pw_ret[bank] |-> pw_iso[bank] && pw_switch_en[bank]);

      a_ret_after_iso :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          pw_ret[bank]
      ) |-> $past(
          pw_iso[bank]
      ));

      a_ret_before_iso_release :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          pw_iso[bank]
      ) |-> !$past(
          pw_ret[bank]
      ));

      // A GATED BANK HOLDS NO LIVE VALUE
      // A bank taken back after its switch went off is offered while it
      // waits for the acknowledge to fall, so its new registers may be live
      // before the switch is on again. They take no write until it is on.
      a_off_not_live :
      assert property (@(posedge clk) disable iff (!rst_n)
          !pw_switch_en[bank] && !pm_bank_waking[bank] |-> al_bank_live[bank*NUM_THREADS*OCC_W+:NUM_THREADS*OCC_W] == '0);

      // TAKE-BACK ORDER
      // A bank offered as waking with its switch still off raises the
      // enable only in the cycle after its acknowledge reads low.
      a_take_back_waits :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_waking[bank] && !pw_switch_en[bank] && ack_sync[bank] |=> !pw_switch_en[bank]);

      a_take_back_rises :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_waking[bank] && !pw_switch_en[bank] && !ack_sync[bank] |=> pw_switch_en[bank]);

      // UNIT-SIDE TIMING
      a_closing_before_write_stop :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          pm_bank_wr_ok[bank]
      ) |-> $past(
          pm_bank_closing[bank]
      ) && $past(
          pm_bank_closing[bank], 2
      ));

      a_reads_stop_before_iso :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          pw_iso[bank]
      ) |-> !$past(
          pm_bank_rd_ok[bank]
      ));

      a_read_granted_powered :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_rd_ok[bank] |=> pm_bank_on[bank] && !pw_iso[bank]);

      a_write_powered :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_wr_ok[bank] |-> pm_bank_on[bank] && pw_switch_en[bank] && !pw_iso[bank] && ack_sync[bank]);

      a_on_not_isolated :
      assert property (@(posedge clk) disable iff (!rst_n) pm_bank_on[bank] |-> pw_switch_en[bank] && !pw_iso[bank] && !pw_ret[bank]);

      a_offer_only_on :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_offer[bank] |-> pm_bank_state[bank*3+:3] == BANK_ON && pm_bank_on[bank] && !pm_bank_closing[bank]);

      a_on_state_offered :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_state[bank*3+:3] == BANK_ON |-> pm_bank_offer[bank] && pm_bank_rd_ok[bank] == pm_bank_wr_ok[bank]);

      a_waking_powered :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_waking[bank] |-> (pw_switch_en[bank] || pm_bank_state[bank*3+:3] == BANK_WAKING) &&
          pw_iso[bank] && !pw_ret[bank] && !pm_bank_offer[bank] && !pm_bank_on[bank]);

      a_state_code :
      assert property (@(posedge clk) disable iff (!rst_n) pm_bank_state[bank*3+:3] <= BANK_EXITING);

      // ENTRIES
      a_held_abandons :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_closing[bank] && pm_bank_state[bank*3+:3] == BANK_GATING && al_held_bank[bank] |=>
          pm_bank_offer[bank]);

      a_entry_not_offered :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          pm_bank_closing[bank]
      ) |-> !$past(
          al_offer_bank[bank]
      ));

      a_closing_two_cycles :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          pm_bank_closing[bank]
      ) |=> pm_bank_closing[bank] || pm_bank_offer[bank]);

      a_closing_ends :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          pm_bank_closing[bank]
      ) |-> pw_iso[bank] || pm_bank_offer[bank]);

      a_closing_before_iso :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          pw_iso[bank]
      ) && $past(
          pm_bank_on[bank]
      ) |-> $past(
          pm_bank_closing[bank]
      ) && $past(
          pm_bank_closing[bank], 2
      ));

      a_switch_off_after_iso :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          pw_iso[bank]
      ) && pm_bank_state[bank*3+:3] == BANK_GATING |=> !pw_switch_en[bank] || pm_bank_waking[bank]);

      a_ret_after_entry :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          pw_iso[bank]
      ) && pm_bank_state[bank*3+:3] == BANK_RETAINED && !ret_back[bank] |=> pw_ret[bank]);

      // A shortfall takes back a bank closing for retention in one cycle
      a_ret_back_on :
      assert property (@(posedge clk) disable iff (!rst_n)
          ret_back[bank] |=> pm_bank_state[bank*3+:3] == BANK_ON && pm_bank_offer[bank] && pm_bank_on[bank] &&
          !pw_iso[bank] && !pw_ret[bank]);

      a_ret_back_closing :
      assert property (@(posedge clk) disable iff (!rst_n)
          ret_back[bank] |-> bank_ret_closing[bank] && pm_bank_state[bank*3+:3] == BANK_RETAINED && !pw_ret[bank]);

      // An abandoned entry never raises ret, and ret rises only from the
      // isolated last step of an entry
      a_abandon_no_ret :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_state[bank*3+:3] == BANK_RETAINED && !pw_ret[bank] ##1 pm_bank_state[bank*3+:3] == BANK_ON |->
          !pw_ret[bank] && !pw_iso[bank] && pm_bank_offer[bank]);

      a_ret_rise_from_iso :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          pw_ret[bank]
      ) |-> $past(
          pw_iso[bank] && pm_bank_state[bank*3+:3] == BANK_RETAINED
      ));

      a_gated_on_ack :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_state[bank*3+:3] == BANK_GATING && !pw_switch_en[bank] && !ack_sync[bank] |=>
          pm_bank_state[bank*3+:3] == BANK_GATED || pm_bank_waking[bank]);

      // WAKES AND EXITS
      a_wake_served :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_gated[bank] && (!cs_gate_en || bank_req[bank]) |=> pw_switch_en[bank] && pm_bank_state[bank*3+:3] == BANK_WAKING);

      a_wake_length :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_state[bank*3+:3] == BANK_WAKING && pw_switch_en[bank] && ack_sync[bank] && $past(
          pm_bank_state[bank*3+:3] == BANK_WAKING && pw_switch_en[bank], 3
      ) |=> pm_bank_state[bank*3+:3] == BANK_ON);

      a_wake_not_early :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          pw_switch_en[bank]
      ) |-> ##1 !pm_bank_on[bank] [* 3]);

      a_exit_served :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_retained[bank] && (!cs_ret_en || !bank_owned[bank] || bank_req[bank]) |=>
          !pw_ret[bank] && pm_bank_state[bank*3+:3] == BANK_EXITING);

      // CLOCK ENABLES
      // The register file writes a bank from its write register in the
      // cycle after the write ports, and only then is the bank clocked.
      a_write_clocked :
      assert property (@(posedge clk) disable iff (!rst_n)
          |wb_wr_en[bank*WR_PORTS+:WR_PORTS] |=> pm_bank_clk_en[bank]);

      a_clock_only_for_writes :
      assert property (@(posedge clk) disable iff (!rst_n) pm_bank_clk_en[bank] |-> $past(
          |wb_wr_en[bank*WR_PORTS+:WR_PORTS]
      ));

      a_clock_powered :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_clk_en[bank] |-> pm_bank_on[bank] && pw_switch_en[bank] && !pw_iso[bank]);

      a_exit_length :
      assert property (@(posedge clk) disable iff (!rst_n)
          pm_bank_state[bank*3+:3] == BANK_EXITING && ack_sync[bank] |=> pm_bank_state[bank*3+:3] == BANK_ON);
    end
  endgenerate

endmodule
