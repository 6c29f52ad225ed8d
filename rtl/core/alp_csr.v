// APB4 control and status registers with the event counters
module alp_csr (
    clk,
    rst_n,
    PSEL,
    PENABLE,
    PWRITE,
    PADDR,
    PWDATA,
    PSTRB,
    PPROT,
    PRDATA,
    PREADY,
    PSLVERR,
    cs_move_en,
    cs_zero_en,
    cs_rc_int_en,
    cs_rc_fp_en,
    cs_gate_en,
    cs_ret_en,
    cs_gate_headroom,
    cs_gate_delay,
    cs_ret_idle,
    cs_int_floor,
    cs_fp_floor,
    cs_int_floor_lm,
    cs_fp_floor_lm,
    pm_int_bank_state,
    pm_fp_bank_state,
    ck_free_count,
    cs_ev_count,
    cs_err_set,
    rc_int_err_fill,
    rc_fp_err_fill,
    irq
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = APB_ADDR_W - 2;
  localparam HEADROOM_W = TAG_W + 1;
  localparam CNT_W = 32;
  localparam STATE_W = NUM_BANKS * 3;
  localparam FREE_W = CKPT_W + 1;
  localparam CTRL_W = 6;
  localparam SET_ERRS = NUM_ERRS - 1;  // errors of cs_err_set, below FILL_SLOT
  localparam PAIR_W = 2 * FLOOR_W;  // {wake, gate}
  localparam NUM_FLOORS = 4;

  // REGISTER WORD OFFSETS
  localparam [WORD_W-1:0] REG_ID = 10'h000;
  localparam [WORD_W-1:0] REG_CONFIG = 10'h001;
  localparam [WORD_W-1:0] REG_CTRL = 10'h002;
  localparam [WORD_W-1:0] REG_GATE_HEADROOM = 10'h003;
  localparam [WORD_W-1:0] REG_GATE_DELAY = 10'h004;
  localparam [WORD_W-1:0] REG_RET_IDLE = 10'h005;
  localparam [WORD_W-1:0] REG_ERR_STATUS = 10'h006;
  localparam [WORD_W-1:0] REG_ERR_ENABLE = 10'h007;
  localparam [WORD_W-1:0] REG_BANK_STATE_INT = 10'h008;
  localparam [WORD_W-1:0] REG_BANK_STATE_FP = 10'h009;
  localparam [WORD_W-1:0] REG_CKPT_FREE = 10'h00A;
  localparam [WORD_W-1:0] REG_CNT_CTRL = 10'h00B;
  localparam [WORD_W-1:0] REG_FLOOR_INT = 10'h00C;
  localparam [WORD_W-1:0] REG_FLOOR_FP = 10'h00D;
  localparam [WORD_W-1:0] REG_FLOOR_INT_LM = 10'h00E;
  localparam [WORD_W-1:0] REG_FLOOR_FP_LM = 10'h00F;
  localparam [WORD_W-1:0] REG_COUNTER0 = 10'h040;  // byte offset 0x100

  // CTRL FIELDS
  localparam CTRL_MOVE = 0;
  localparam CTRL_ZERO = 1;
  localparam CTRL_RC_INT = 2;
  localparam CTRL_RC_FP = 3;
  localparam CTRL_GATE = 4;
  localparam CTRL_RET = 5;

  // CNT_CTRL FIELDS
  localparam CNT_FREEZE = 0;
  localparam CNT_CLEAR = 1;

  // FLOOR FIELDS
  localparam FLOOR_GATE_LSB = 0;
  localparam FLOOR_WAKE_LSB = 8;
  localparam FLOOR_MIN_GAP = 2;  // one bank's contribution to the spare capacity

  // FLOOR REGISTERS, in word order
  localparam FLOOR_INT = 0;
  localparam FLOOR_FP = 1;
  localparam FLOOR_INT_LM = 2;
  localparam FLOOR_FP_LM = 3;

  // RESET VALUES AND CONSTANTS
  localparam [31:0] ID_VALUE = 32'h414C_5001;
  localparam [CTRL_W-1:0] CTRL_RESET = 6'h3F;
  localparam [HEADROOM_W-1:0] HEADROOM_RESET = 16;
  localparam [15:0] GATE_DELAY_RESET = 16'd64;
  localparam [15:0] RET_IDLE_RESET = 16'd256;
  localparam [3:0] CFG_THREADS = NUM_THREADS;
  localparam [3:0] CFG_WIDTH = RN_WIDTH;
  localparam [3:0] CFG_BANKS = NUM_BANKS;
  localparam [9:0] CFG_INT_REGS = INT_REGS;
  localparam [9:0] CFG_FP_REGS = FP_REGS;
  localparam [31:0] CONFIG_VALUE = {CFG_FP_REGS, CFG_INT_REGS, CFG_BANKS, CFG_WIDTH, CFG_THREADS};
  localparam [PAIR_W-1:0] FLOOR_RESET = {FLOOR_WAKE_RESET, FLOOR_GATE_RESET};
  localparam [PAIR_W-1:0] FLOOR_LM_RESET = {FLOOR_LM_WAKE_RESET, FLOOR_LM_GATE_RESET};
  localparam [NUM_FLOORS*PAIR_W-1:0] FLOORS_RESET = {
    FLOOR_LM_RESET, FLOOR_LM_RESET, FLOOR_RESET, FLOOR_RESET
  };

  input clk;
  input rst_n;

  // APB4
  input PSEL;
  input PENABLE;
  input PWRITE;
  /* verilator lint_off UNUSEDSIGNAL */
  input [APB_ADDR_W-1:0] PADDR;  // bits 1:0 ignored
  /* verilator lint_on UNUSEDSIGNAL */
  // No writable field reaches past bit 15, so byte lanes 2 and 3 go unused
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] PWDATA;
  input [3:0] PSTRB;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  input [2:0] PPROT;  // ignored, every access is allowed
  /* verilator lint_on UNUSEDSIGNAL */
  output [31:0] PRDATA;
  output PREADY;
  output PSLVERR;

  // POLICY
  output cs_move_en;
  output cs_zero_en;
  output cs_rc_int_en;
  output cs_rc_fp_en;
  output cs_gate_en;
  output cs_ret_en;
  output [HEADROOM_W-1:0] cs_gate_headroom;
  output [15:0] cs_gate_delay;
  output [15:0] cs_ret_idle;
  output [PAIR_W-1:0] cs_int_floor;
  output [PAIR_W-1:0] cs_fp_floor;
  output [PAIR_W-1:0] cs_int_floor_lm;
  output [PAIR_W-1:0] cs_fp_floor_lm;

  // STATUS AND EVENTS
  input [STATE_W-1:0] pm_int_bank_state;
  input [STATE_W-1:0] pm_fp_bank_state;
  input [FREE_W-1:0] ck_free_count;
  input [NUM_EVENTS*EV_W-1:0] cs_ev_count;
  input [SET_ERRS-1:0] cs_err_set;
  input rc_int_err_fill;
  input rc_fp_err_fill;
  output irq;

  // REGISTERS
  reg cs_ready_q;
  reg [CTRL_W-1:0] cs_ctrl_q;
  reg [HEADROOM_W-1:0] cs_headroom_q;
  reg [15:0] cs_gate_delay_q;
  reg [15:0] cs_ret_idle_q;
  reg [NUM_FLOORS*PAIR_W-1:0] cs_floor_q;
  reg [NUM_ERRS-1:0] cs_err_status_q;
  reg [NUM_ERRS-1:0] cs_err_enable_q;
  reg cs_freeze_q;
  reg cs_irq_q;
  reg [NUM_EVENTS*EV_W-1:0] cs_ev_q;  // events of the previous cycle
  reg [NUM_EVENTS*CNT_W-1:0] cs_count_q;

  // Setup-phase decode, used in the access phase
  reg [31:0] cs_rdata_q;
  reg cs_err_q;
  reg cs_wr_ctrl_q;
  reg cs_wr_headroom_q;
  reg cs_wr_gate_delay_q;
  reg cs_wr_ret_idle_q;
  reg cs_wr_err_status_q;
  reg cs_wr_err_enable_q;
  reg cs_wr_cnt_ctrl_q;
  reg [NUM_FLOORS-1:0] cs_wr_floor_q;
  reg [PAIR_W-1:0] cs_floor_new_q;  // {wake, gate} after the write's strobes
  reg cs_clear_q;

  // DECODE
  reg [31:0] read_data;
  reg mapped;
  reg writable;
  reg floor_hit;
  reg [PAIR_W-1:0] floor_old;
  wire [WORD_W-1:0] word = PADDR[APB_ADDR_W-1:2];
  wire setup = PSEL && !PENABLE;
  wire access = PSEL && PENABLE && cs_ready_q;
  wire write_ok = access && PWRITE && !cs_err_q;
  wire [WORD_W-1:0] counter_word = word - REG_COUNTER0;
  wire [1:0] floor_index = word[1:0];  // the floors fill words 0x00C to 0x00F

  always @* begin : b_decode
    integer e;
    read_data = 32'd0;
    mapped = 1'b1;
    writable = 1'b1;
    floor_hit = 1'b0;
    floor_old = {PAIR_W{1'b0}};
    case (word)
      REG_ID: begin
        read_data = ID_VALUE;
        writable  = 1'b0;
      end
      REG_CONFIG: begin
        read_data = CONFIG_VALUE;
        writable  = 1'b0;
      end
      REG_CTRL: read_data[CTRL_W-1:0] = cs_ctrl_q;
      REG_GATE_HEADROOM: read_data[HEADROOM_W-1:0] = cs_headroom_q;
      REG_GATE_DELAY: read_data[15:0] = cs_gate_delay_q;
      REG_RET_IDLE: read_data[15:0] = cs_ret_idle_q;
      REG_ERR_STATUS: read_data[NUM_ERRS-1:0] = cs_err_status_q;
      REG_ERR_ENABLE: read_data[NUM_ERRS-1:0] = cs_err_enable_q;
      REG_BANK_STATE_INT: begin
        read_data[STATE_W-1:0] = pm_int_bank_state;
        writable = 1'b0;
      end
      REG_BANK_STATE_FP: begin
        read_data[STATE_W-1:0] = pm_fp_bank_state;
        writable = 1'b0;
      end
      REG_CKPT_FREE: begin
        read_data[FREE_W-1:0] = ck_free_count;
        writable = 1'b0;
      end
      REG_CNT_CTRL: read_data[CNT_FREEZE] = cs_freeze_q;
      REG_FLOOR_INT, REG_FLOOR_FP, REG_FLOOR_INT_LM, REG_FLOOR_FP_LM: begin
        floor_hit = 1'b1;
        floor_old = cs_floor_q[floor_index*PAIR_W+:PAIR_W];
        read_data[FLOOR_GATE_LSB+:FLOOR_W] = floor_old[0+:FLOOR_W];
        read_data[FLOOR_WAKE_LSB+:FLOOR_W] = floor_old[FLOOR_W+:FLOOR_W];
      end
      default: begin
        mapped   = 1'b0;
        writable = 1'b0;
      end
    endcase

    // counters
    for (e = 0; e < NUM_EVENTS; e = e + 1) begin
      if (counter_word == e[WORD_W-1:0]) begin
        read_data = cs_count_q[e*CNT_W+:CNT_W];
        mapped = 1'b1;
        writable = 1'b0;
      end
    end
  end

  // FLOOR PAIR CHECK
  // The new pair is merged in the setup phase, so that a write whose gating
  // floor would sit less than two above its wake floor is refused from a flop.
  // Only APB writes change the floors, so the old pair cannot move before the
  // access phase.
  wire [FLOOR_W-1:0] floor_gate_new = PSTRB[0] ? PWDATA[FLOOR_GATE_LSB+:FLOOR_W] :
      floor_old[0+:FLOOR_W];
  wire [FLOOR_W-1:0] floor_wake_new = PSTRB[1] ? PWDATA[FLOOR_WAKE_LSB+:FLOOR_W] :
      floor_old[FLOOR_W+:FLOOR_W];
  wire floor_refused = floor_hit &&
      ({1'b0, floor_gate_new} < {1'b0, floor_wake_new} + FLOOR_MIN_GAP[FLOOR_W:0]);
  wire [NUM_FLOORS-1:0] floor_select = {{(NUM_FLOORS - 1) {1'b0}}, 1'b1} << floor_index;

  // SETUP PHASE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_rdata_q <= 32'd0;
      cs_err_q <= 1'b0;
      cs_wr_ctrl_q <= 1'b0;
      cs_wr_headroom_q <= 1'b0;
      cs_wr_gate_delay_q <= 1'b0;
      cs_wr_ret_idle_q <= 1'b0;
      cs_wr_err_status_q <= 1'b0;
      cs_wr_err_enable_q <= 1'b0;
      cs_wr_cnt_ctrl_q <= 1'b0;
      cs_wr_floor_q <= {NUM_FLOORS{1'b0}};
      cs_floor_new_q <= {PAIR_W{1'b0}};
      cs_clear_q <= 1'b0;
    end else begin
      cs_rdata_q <= (setup && !PWRITE && mapped) ? read_data : 32'd0;
      cs_err_q <= setup && (!mapped || (PWRITE && (!writable || floor_refused)));
      cs_wr_ctrl_q <= setup && (word == REG_CTRL);
      cs_wr_headroom_q <= setup && (word == REG_GATE_HEADROOM);
      cs_wr_gate_delay_q <= setup && (word == REG_GATE_DELAY);
      cs_wr_ret_idle_q <= setup && (word == REG_RET_IDLE);
      cs_wr_err_status_q <= setup && (word == REG_ERR_STATUS);
      cs_wr_err_enable_q <= setup && (word == REG_ERR_ENABLE);
      cs_wr_cnt_ctrl_q <= setup && (word == REG_CNT_CTRL);
      cs_wr_floor_q <= {NUM_FLOORS{setup && floor_hit}} & floor_select;
      cs_floor_new_q <= {floor_wake_new, floor_gate_new};
      cs_clear_q <= setup && PWRITE && mapped && writable && (word == REG_CNT_CTRL) &&
          PSTRB[0] && PWDATA[CNT_CLEAR];
    end
  end

  // WRITE DATA
  wire [15:0] byte_mask = {{8{PSTRB[1]}}, {8{PSTRB[0]}}};
  wire [CTRL_W-1:0] ctrl_merge = (cs_ctrl_q & ~byte_mask[CTRL_W-1:0]) |
      (PWDATA[CTRL_W-1:0] & byte_mask[CTRL_W-1:0]);
  wire [HEADROOM_W-1:0] headroom_merge = (cs_headroom_q & ~byte_mask[HEADROOM_W-1:0]) |
      (PWDATA[HEADROOM_W-1:0] & byte_mask[HEADROOM_W-1:0]);
  wire [15:0] gate_delay_merge = (cs_gate_delay_q & ~byte_mask[15:0]) |
      (PWDATA[15:0] & byte_mask[15:0]);
  wire [15:0] ret_idle_merge = (cs_ret_idle_q & ~byte_mask[15:0]) |
      (PWDATA[15:0] & byte_mask[15:0]);
  wire [NUM_ERRS-1:0] err_enable_merge = (cs_err_enable_q & ~byte_mask[NUM_ERRS-1:0]) |
      (PWDATA[NUM_ERRS-1:0] & byte_mask[NUM_ERRS-1:0]);
  wire [NUM_ERRS-1:0] err_clear_ones = PWDATA[NUM_ERRS-1:0] & byte_mask[NUM_ERRS-1:0];

  wire wr_ctrl = write_ok && cs_wr_ctrl_q;
  wire wr_headroom = write_ok && cs_wr_headroom_q;
  wire wr_gate_delay = write_ok && cs_wr_gate_delay_q;
  wire wr_ret_idle = write_ok && cs_wr_ret_idle_q;
  wire wr_err_status = write_ok && cs_wr_err_status_q;
  wire wr_err_enable = write_ok && cs_wr_err_enable_q;
  wire wr_cnt_ctrl = write_ok && cs_wr_cnt_ctrl_q;
  wire [NUM_FLOORS-1:0] wr_floor = {NUM_FLOORS{write_ok}} & cs_wr_floor_q;

  // The clear is decoded in the setup phase. The access phase always follows
  // it and holds the same write data, so the counters see a flop rather than
  // the port inputs.
  wire counter_clear = cs_clear_q;

  // POLICY AND THRESHOLDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_ready_q <= 1'b0;
      cs_ctrl_q <= CTRL_RESET;
      cs_headroom_q <= HEADROOM_RESET;
      cs_gate_delay_q <= GATE_DELAY_RESET;
      cs_ret_idle_q <= RET_IDLE_RESET;
      cs_err_enable_q <= {NUM_ERRS{1'b0}};
      cs_freeze_q <= 1'b0;
    end else begin
      cs_ready_q <= 1'b1;
      if (wr_ctrl) begin
        cs_ctrl_q <= ctrl_merge;
      end
      if (wr_headroom) begin
        cs_headroom_q <= headroom_merge;
      end
      if (wr_gate_delay) begin
        cs_gate_delay_q <= gate_delay_merge;
      end
      if (wr_ret_idle) begin
        cs_ret_idle_q <= ret_idle_merge;
      end
      if (wr_err_enable) begin
        cs_err_enable_q <= err_enable_merge;
      end
      if (wr_cnt_ctrl && PSTRB[0]) begin
        cs_freeze_q <= PWDATA[CNT_FREEZE];
      end
    end
  end

  // CAPACITY FLOORS
  genvar gf;
  generate
    for (gf = 0; gf < NUM_FLOORS; gf = gf + 1) begin : g_floor
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cs_floor_q[gf*PAIR_W+:PAIR_W] <= FLOORS_RESET[gf*PAIR_W+:PAIR_W];
        end else if (wr_floor[gf]) begin
          cs_floor_q[gf*PAIR_W+:PAIR_W] <= cs_floor_new_q;
        end
      end
    end
  endgenerate

  // ERROR SET
  // Each cache sends its slot error from its own flop, and the two are ORed
  // here rather than between the units, so both nets end in these flops.
  // FILL_SLOT is the top error bit.
  wire [NUM_ERRS-1:0] error_set = {rc_int_err_fill | rc_fp_err_fill, cs_err_set};

  // ERROR STATUS
  // A set from the block wins over a write-one-to-clear of the same bit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_err_status_q <= {NUM_ERRS{1'b0}};
      cs_irq_q <= 1'b0;
    end else begin
      cs_err_status_q <= (cs_err_status_q &
          ~({NUM_ERRS{wr_err_status}} & err_clear_ones)) | error_set;
      cs_irq_q <= |(cs_err_status_q & cs_err_enable_q);
    end
  end

  // EVENT COUNTERS
  // Event counts are registered once before the add, because they arrive
  // late from the arbiters and the power manager.
  genvar ge;
  generate
    for (ge = 0; ge < NUM_EVENTS; ge = ge + 1) begin : g_counter
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cs_ev_q[ge*EV_W+:EV_W] <= {EV_W{1'b0}};
          cs_count_q[ge*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else begin
          cs_ev_q[ge*EV_W+:EV_W] <= cs_ev_count[ge*EV_W+:EV_W];
          if (counter_clear) begin
            cs_count_q[ge*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          end else if (!cs_freeze_q) begin
            cs_count_q[ge*CNT_W+:CNT_W] <= cs_count_q[ge*CNT_W+:CNT_W] +
                {{(CNT_W - EV_W) {1'b0}}, cs_ev_q[ge*EV_W+:EV_W]};
          end
        end
      end
    end
  endgenerate

  // OUTPUTS
  assign PRDATA = access ? cs_rdata_q : 32'd0;
  assign PREADY = cs_ready_q;
  assign PSLVERR = access && cs_err_q;
  assign cs_move_en = cs_ctrl_q[CTRL_MOVE];
  assign cs_zero_en = cs_ctrl_q[CTRL_ZERO];
  assign cs_rc_int_en = cs_ctrl_q[CTRL_RC_INT];
  assign cs_rc_fp_en = cs_ctrl_q[CTRL_RC_FP];
  assign cs_gate_en = cs_ctrl_q[CTRL_GATE];
  assign cs_ret_en = cs_ctrl_q[CTRL_RET];
  assign cs_gate_headroom = cs_headroom_q;
  assign cs_gate_delay = cs_gate_delay_q;
  assign cs_ret_idle = cs_ret_idle_q;
  assign cs_int_floor = cs_floor_q[FLOOR_INT*PAIR_W+:PAIR_W];
  assign cs_fp_floor = cs_floor_q[FLOOR_FP*PAIR_W+:PAIR_W];
  assign cs_int_floor_lm = cs_floor_q[FLOOR_INT_LM*PAIR_W+:PAIR_W];
  assign cs_fp_floor_lm = cs_floor_q[FLOOR_FP_LM*PAIR_W+:PAIR_W];
  assign irq = cs_irq_q;

endmodule
