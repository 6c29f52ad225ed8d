// Bound checker of the register arrays.
module alp_regfile_sva (
    clk,
    rst_n,
    wb_wr_en,
    wb_wr_entry,
    rf_wr_en_q,
    rf_wr_entry_q,
    ra_rd_en,
    ra_rd_entry,
    pm_bank_on,
    pm_bank_clk_en,
    pm_switch_ack,
    pm_iso
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Assertions are disabled by the asynchronous reset on purpose, and the
  // switch acknowledge also clears the simulation power-off model directly.
  /* verilator lint_off SYNCASYNCNET */

  parameter IS_FP = 0;

  localparam BANK_REGS = IS_FP ? FP_BANK_REGS : INT_BANK_REGS;

  input clk;
  input rst_n;
  input [NUM_BANKS*WR_PORTS-1:0] wb_wr_en;
  input [NUM_BANKS*WR_PORTS*ENTRY_W-1:0] wb_wr_entry;
  input [NUM_BANKS*WR_PORTS-1:0] rf_wr_en_q;
  input [NUM_BANKS*WR_PORTS*ENTRY_W-1:0] rf_wr_entry_q;
  input [NUM_BANKS*RD_PORTS-1:0] ra_rd_en;
  input [NUM_BANKS*RD_PORTS*ENTRY_W-1:0] ra_rd_entry;
  input [NUM_BANKS-1:0] pm_bank_on;
  input [NUM_BANKS-1:0] pm_bank_clk_en;
  input [NUM_BANKS-1:0] pm_switch_ack;
  input [NUM_BANKS-1:0] pm_iso;

  // Two read and two write ports per bank are fixed by the port widths, so
  // only what the ports carry is checked here. The write checks apply to
  // the write register, which writes the array.
  genvar bank, port;
  generate
    for (bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      a_one_write_per_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          rf_wr_en_q[bank*WR_PORTS] && rf_wr_en_q[bank*WR_PORTS+1] |->
          rf_wr_entry_q[bank*WR_PORTS*ENTRY_W+:ENTRY_W] !=
          rf_wr_entry_q[(bank*WR_PORTS+1)*ENTRY_W+:ENTRY_W]);

      a_write_clocked :
      assert property (@(posedge clk) disable iff (!rst_n)
          (|rf_wr_en_q[bank*WR_PORTS+:WR_PORTS]) |-> pm_bank_clk_en[bank]);

      for (port = 0; port < WR_PORTS; port++) begin : g_write
        a_write_register_loaded :
        assert property (@(posedge clk) disable iff (!rst_n)
            wb_wr_en[bank*WR_PORTS+port] |=> rf_wr_en_q[bank*WR_PORTS+port] &&
            rf_wr_entry_q[(bank*WR_PORTS+port)*ENTRY_W+:ENTRY_W] == $past(
            wb_wr_entry[(bank*WR_PORTS+port)*ENTRY_W+:ENTRY_W]
        ));

        a_write_powered :
        assert property (@(posedge clk) disable iff (!rst_n)
            rf_wr_en_q[bank*WR_PORTS+port] |->
            pm_bank_on[bank] && pm_switch_ack[bank] && !pm_iso[bank]);

        a_write_in_range :
        assert property (@(posedge clk) disable iff (!rst_n)
            rf_wr_en_q[bank*WR_PORTS+port] |->
            rf_wr_entry_q[(bank*WR_PORTS+port)*ENTRY_W+:ENTRY_W] < BANK_REGS);
      end

      for (port = 0; port < RD_PORTS; port++) begin : g_read
        a_read_not_isolated :
        assert property (@(posedge clk) disable iff (!rst_n)
            ra_rd_en[bank*RD_PORTS+port] |-> pm_bank_on[bank] && !pm_iso[bank]);

        a_read_in_range :
        assert property (@(posedge clk) disable iff (!rst_n)
            ra_rd_en[bank*RD_PORTS+port] |->
            ra_rd_entry[(bank*RD_PORTS+port)*ENTRY_W+:ENTRY_W] < BANK_REGS);
      end
    end
  endgenerate

endmodule
