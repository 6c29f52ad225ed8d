// Power state machine of one register bank.
module alp_pwrmgr_bank (
    clk,
    rst_n,
    pm_gate_go,
    pm_ret_go,
    pm_wake_go,
    pm_exit_go,
    pm_abandon,
    pm_ret_abandon,
    pm_ret_back,
    pm_ack_sync,
    pm_empty,
    pm_access,
    cs_gate_delay,
    cs_ret_idle,
    pm_switch_en,
    pm_iso,
    pm_ret,
    pm_bank_on,
    pm_bank_offer,
    pm_bank_waking,
    pm_bank_rd_ok,
    pm_bank_wr_ok,
    pm_bank_closing,
    pm_bank_state,
    pm_begin,
    pm_gate_ready,
    pm_ret_ready,
    pm_gating,
    pm_gated,
    pm_retained,
    pm_ret_closing
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RUN_W = 16;
  localparam WAKE_CNT_W = 2;
  localparam [WAKE_CNT_W-1:0] WAKE_LAST = 2'd3;  // fourth waking cycle
  localparam [RUN_W-1:0] RUN_MAX = {RUN_W{1'b1}};
  localparam SETTLE_W = 4;
  localparam [SETTLE_W-1:0] SETTLE_LAST = 4'd15;  // sixteenth cycle with the acknowledge low

  // STATES
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_ON = 4'd0;
  localparam [STATE_W-1:0] S_GATE_CLOSE1 = 4'd1;
  localparam [STATE_W-1:0] S_GATE_CLOSE2 = 4'd2;
  localparam [STATE_W-1:0] S_GATE_ISO = 4'd3;
  localparam [STATE_W-1:0] S_GATE_OFF = 4'd4;  // switch off, waiting for the acknowledge
  localparam [STATE_W-1:0] S_GATED = 4'd5;
  localparam [STATE_W-1:0] S_WAKING = 4'd6;
  localparam [STATE_W-1:0] S_RET_CLOSE1 = 4'd7;
  localparam [STATE_W-1:0] S_RET_CLOSE2 = 4'd8;
  localparam [STATE_W-1:0] S_RET_ISO = 4'd9;
  localparam [STATE_W-1:0] S_RETAINED = 4'd10;
  localparam [STATE_W-1:0] S_EXITING = 4'd11;
  localparam [STATE_W-1:0] S_WAKE_WAIT = 4'd12;  // switch off, waiting for a stale acknowledge to fall
  localparam [STATE_W-1:0] S_GATE_CLOSE3 = 4'd13;  // last array writes, no new ones
  localparam [STATE_W-1:0] S_RET_CLOSE3 = 4'd14;
  localparam [STATE_W-1:0] S_WAKE_BACK = 4'd15;  // taken back after the switch went off

  input clk;
  input rst_n;

  // DECISIONS
  input pm_gate_go;
  input pm_ret_go;
  input pm_wake_go;  // also takes back a bank in its gating handshake
  input pm_exit_go;
  input pm_abandon;
  input pm_ret_abandon;  // a held candidate reached the closing bank
  input pm_ret_back;  // a shortfall takes back the bank before it is retained

  // BANK STATUS
  input pm_ack_sync;
  input pm_empty;
  input pm_access;
  input [15:0] cs_gate_delay;
  input [15:0] cs_ret_idle;

  // SWITCH PORTS
  output reg pm_switch_en;
  output reg pm_iso;
  output reg pm_ret;

  // UNIT SIDE
  output reg pm_bank_on;
  output reg pm_bank_offer;
  output reg pm_bank_waking;
  output reg pm_bank_rd_ok;
  output reg pm_bank_wr_ok;
  output reg pm_bank_closing;
  output reg [2:0] pm_bank_state;
  output reg pm_begin;

  // POLICY STATUS
  output pm_gate_ready;
  output pm_ret_ready;
  output pm_gating;
  output pm_gated;
  output pm_retained;
  output pm_ret_closing;

  reg [STATE_W-1:0] state_q;
  reg [STATE_W-1:0] state_next;
  reg [WAKE_CNT_W-1:0] wake_cnt_q;
  reg [SETTLE_W-1:0] settle_q;
  reg [RUN_W-1:0] empty_run_q;
  reg [RUN_W-1:0] idle_run_q;

  // NEXT STATE
  // The next state is formed without the entry decisions first. An entry
  // leaves S_ON for a first closing cycle, in which the switch, isolation,
  // read and write outputs are those of S_ON, so the decisions reach only the
  // state, offer and closing flops.
  reg [STATE_W-1:0] state_stay;  // next state without an entry
  wire enter = state_q == S_ON && (pm_gate_go || pm_ret_go);

  always @* begin
    state_stay = state_q;
    case (state_q)
      S_ON: state_stay = S_ON;
      S_GATE_CLOSE1: state_stay = pm_abandon || pm_wake_go ? S_ON : S_GATE_CLOSE2;
      S_GATE_CLOSE2: state_stay = pm_abandon || pm_wake_go ? S_ON : S_GATE_CLOSE3;
      S_GATE_CLOSE3: state_stay = pm_abandon || pm_wake_go ? S_ON : S_GATE_ISO;
      S_GATE_ISO: state_stay = pm_wake_go ? S_WAKING : S_GATE_OFF;
      S_GATE_OFF: begin
        if (pm_wake_go) begin
          state_stay = pm_ack_sync ? S_WAKE_BACK : S_WAKING;
        end else if (!pm_ack_sync) begin
          state_stay = S_GATED;
        end
      end
      S_WAKE_BACK: begin
        if (!pm_ack_sync) begin
          state_stay = S_WAKING;
        end
      end
      S_GATED: begin
        if (pm_wake_go) begin
          state_stay = pm_ack_sync ? S_WAKE_WAIT : S_WAKING;
        end
      end
      S_WAKE_WAIT: begin
        if (!pm_ack_sync && settle_q == SETTLE_LAST) begin
          state_stay = S_WAKING;
        end
      end
      S_WAKING: begin
        if (pm_ack_sync && wake_cnt_q == WAKE_LAST) begin
          state_stay = S_ON;
        end
      end
      S_RET_CLOSE1: state_stay = pm_ret_abandon || pm_ret_back ? S_ON : S_RET_CLOSE2;
      S_RET_CLOSE2: state_stay = pm_ret_abandon || pm_ret_back ? S_ON : S_RET_CLOSE3;
      S_RET_CLOSE3: state_stay = pm_ret_abandon || pm_ret_back ? S_ON : S_RET_ISO;
      S_RET_ISO: state_stay = pm_ret_back ? S_ON : S_RETAINED;
      S_RETAINED: begin
        if (pm_exit_go) begin
          state_stay = S_EXITING;
        end
      end
      S_EXITING: begin
        if (pm_ack_sync) begin
          state_stay = S_ON;
        end
      end
      default: state_stay = S_ON;
    endcase

    if (enter) begin
      state_next = pm_gate_go ? S_GATE_CLOSE1 : S_RET_CLOSE1;
    end else begin
      state_next = state_stay;
    end
  end

  // STATE AND OUTPUT FLOPS
  // Every output is a flop of its own, so the switch controls never glitch.
  // Writes stop a cycle before isolation, because the register file takes
  // the last write of the second closing cycle into the array in the third.
  // Reset drops the switch enable and starts the power-up wake in
  // S_WAKE_WAIT, so an acknowledge still high from before the reset must
  // fall before the enable rises again. A bank taken back in S_GATE_ISO
  // keeps its enable and only waits out the wake, while one taken back after
  // the enable fell waits in S_WAKE_BACK for the acknowledge to read low.
  // A bank taken back before it is retained goes straight to on, even from
  // S_RET_ISO, because its switch never went off.
  wire stay_on = state_stay == S_ON;  // or a first closing cycle
  wire stay_close = state_stay == S_GATE_CLOSE1 || state_stay == S_GATE_CLOSE2 || state_stay == S_GATE_CLOSE3 ||
      state_stay == S_RET_CLOSE1 || state_stay == S_RET_CLOSE2 || state_stay == S_RET_CLOSE3;
  wire stay_close1 = state_stay == S_GATE_CLOSE1 || state_stay == S_RET_CLOSE1;
  wire stay_close2 = state_stay == S_GATE_CLOSE2 || state_stay == S_RET_CLOSE2;
  wire stay_off = state_stay == S_GATE_OFF || state_stay == S_GATED || state_stay == S_WAKE_WAIT ||
      state_stay == S_WAKE_BACK;
  wire stay_waking = state_stay == S_WAKING || state_stay == S_EXITING || state_stay == S_WAKE_BACK;
  wire stay_begin = (state_stay == S_WAKING || state_stay == S_EXITING) && state_stay != state_q;
  reg [2:0] stay_code;
  reg [2:0] next_code;

  always @* begin
    case (state_stay)
      S_ON: stay_code = BANK_ON;
      S_GATE_CLOSE1, S_GATE_CLOSE2, S_GATE_CLOSE3, S_GATE_ISO, S_GATE_OFF: stay_code = BANK_GATING;
      S_GATED, S_WAKE_WAIT: stay_code = BANK_GATED;
      S_WAKING, S_WAKE_BACK: stay_code = BANK_WAKING;
      S_EXITING: stay_code = BANK_EXITING;
      default: stay_code = BANK_RETAINED;
    endcase

    if (enter) begin
      next_code = pm_gate_go ? BANK_GATING : BANK_RETAINED;
    end else begin
      next_code = stay_code;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_WAKE_WAIT;
      pm_switch_en <= 1'b0;
      pm_iso <= 1'b1;
      pm_ret <= 1'b0;
      pm_bank_on <= 1'b0;
      pm_bank_offer <= 1'b0;
      pm_bank_waking <= 1'b0;
      pm_bank_rd_ok <= 1'b0;
      pm_bank_wr_ok <= 1'b0;
      pm_bank_closing <= 1'b0;
      pm_bank_state <= BANK_GATED;
      pm_begin <= 1'b0;
    end else begin
      state_q <= state_next;
      pm_switch_en <= !stay_off;
      pm_iso <= !(stay_on || stay_close);
      pm_ret <= state_stay == S_RETAINED;
      pm_bank_on <= stay_on || stay_close;
      pm_bank_offer <= stay_on && !enter;
      pm_bank_waking <= stay_waking;
      pm_bank_rd_ok <= (stay_on || stay_close1) && pm_ack_sync;
      pm_bank_wr_ok <= (stay_on || stay_close1 || stay_close2) && pm_ack_sync;
      pm_bank_closing <= stay_close || enter;
      pm_bank_state <= next_code;
      pm_begin <= stay_begin;
    end
  end

  // WAKE LENGTH
  // The bank stays isolated for at least four waking cycles, so a switch that
  // acknowledges at once still gives the four-cycle wake of the interface.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_cnt_q <= {WAKE_CNT_W{1'b0}};
    end else if (state_q != S_WAKING) begin
      wake_cnt_q <= {WAKE_CNT_W{1'b0}};
    end else if (wake_cnt_q != WAKE_LAST) begin
      wake_cnt_q <= wake_cnt_q + 1'b1;
    end
  end

  // SWITCH SETTLING
  // A reset can drop the enable while the switch is still carrying out an
  // earlier rise, whose acknowledge then pulses high after the reset. The
  // enable therefore waits for sixteen low cycles in a row, which covers any
  // switch that follows its enable within that time.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= {SETTLE_W{1'b0}};
    end else if (state_q != S_WAKE_WAIT || pm_ack_sync) begin
      settle_q <= {SETTLE_W{1'b0}};
    end else if (settle_q != SETTLE_LAST) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // EMPTY AND IDLE RUNS
  // Only cycles in the on state count, so every wake or exit starts the runs
  // again.
  wire state_on = state_q == S_ON;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_run_q <= {RUN_W{1'b0}};
      idle_run_q  <= {RUN_W{1'b0}};
    end else begin
      if (!state_on || !pm_empty) begin
        empty_run_q <= {RUN_W{1'b0}};
      end else if (empty_run_q != RUN_MAX) begin
        empty_run_q <= empty_run_q + 1'b1;
      end

      if (!state_on || pm_access) begin
        idle_run_q <= {RUN_W{1'b0}};
      end else if (idle_run_q != RUN_MAX) begin
        idle_run_q <= idle_run_q + 1'b1;
      end
    end
  end

  // POLICY STATUS
  assign pm_gate_ready = state_on && pm_empty && empty_run_q >= cs_gate_delay;
  assign pm_ret_ready = state_on && !pm_access && idle_run_q >= cs_ret_idle;
  assign pm_gating = state_q == S_GATE_CLOSE1 || state_q == S_GATE_CLOSE2 || state_q == S_GATE_CLOSE3 ||
      state_q == S_GATE_ISO || state_q == S_GATE_OFF;
  assign pm_gated = state_q == S_GATED;
  assign pm_retained = state_q == S_RETAINED;
  assign pm_ret_closing = state_q == S_RET_CLOSE1 || state_q == S_RET_CLOSE2 || state_q == S_RET_CLOSE3 ||
      state_q == S_RET_ISO;

endmodule
