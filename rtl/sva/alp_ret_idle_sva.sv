// Retention idle rule at the top level, on the real array enables.
module alp_ret_idle_sva (
    clk,
    rst_n,
    cs_ret_idle,
    ra_int_rd_en,
    ra_fp_rd_en,
    rf_int_wr_en,
    rf_fp_wr_en,
    pw_int_ret,
    pw_fp_ret
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Assertions are disabled by the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // An entry decided in cycle X raises ret in X+ENTRY_LAG, after three
  // closing cycles and one isolated cycle.
  localparam ENTRY_LAG = 5;
  localparam QUIET_W = 17;
  localparam [QUIET_W-1:0] QUIET_MAX = {QUIET_W{1'b1}};

  input clk;
  input rst_n;
  input [15:0] cs_ret_idle;
  input [NUM_BANKS*RD_PORTS-1:0] ra_int_rd_en;  // array reads, R1
  input [NUM_BANKS*RD_PORTS-1:0] ra_fp_rd_en;
  input [NUM_BANKS*WR_PORTS-1:0] rf_int_wr_en;  // array writes, write register
  input [NUM_BANKS*WR_PORTS-1:0] rf_fp_wr_en;
  input [NUM_BANKS-1:0] pw_int_ret;
  input [NUM_BANKS-1:0] pw_fp_ret;

  // Per bank of both files, integer banks first
  localparam FILE_BANKS = 2 * NUM_BANKS;

  logic [FILE_BANKS-1:0] access;
  logic [FILE_BANKS-1:0] ret;
  logic [15:0] ret_idle_q;  // RET_IDLE of the cycle before

  // The power manager takes the threshold a cycle after the register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ret_idle_q <= '1;
    else ret_idle_q <= cs_ret_idle;
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      access[bank] = (|ra_int_rd_en[bank*RD_PORTS+:RD_PORTS]) || (|rf_int_wr_en[bank*WR_PORTS+:WR_PORTS]);
      access[NUM_BANKS+bank] = (|ra_fp_rd_en[bank*RD_PORTS+:RD_PORTS]) || (|rf_fp_wr_en[bank*WR_PORTS+:WR_PORTS]);
      ret[bank] = pw_int_ret[bank];
      ret[NUM_BANKS+bank] = pw_fp_ret[bank];
    end
  end

  genvar fb;
  generate
    for (fb = 0; fb < FILE_BANKS; fb++) begin : g_bank
      // QUIET RUN
      // Cycles without an array access before the current one. The count
      // starts at zero after reset, which no bank can beat, since a bank
      // counts only cycles in which it is on.
      logic [QUIET_W-1:0] quiet_q;
      logic idle_ok;
      logic [ENTRY_LAG-1:0] idle_ok_hist;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) quiet_q <= '0;
        else if (access[fb]) quiet_q <= '0;
        else if (quiet_q != QUIET_MAX) quiet_q <= quiet_q + 1'b1;
      end

      // Decision cycle X: no access in X and in the RET_IDLE cycles before,
      // with RET_IDLE as it was in X-1
      always_comb idle_ok = !access[fb] && quiet_q >= {1'b0, ret_idle_q};

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) idle_ok_hist <= '0;
        else idle_ok_hist <= {idle_ok_hist[ENTRY_LAG-2:0], idle_ok};
      end

      a_ret_entry_idle :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          ret[fb]
      ) |-> idle_ok_hist[ENTRY_LAG-1]);

      c_ret_entry :
      cover property (@(posedge clk) disable iff (!rst_n) $rose(ret[fb]));
    end
  endgenerate

endmodule
