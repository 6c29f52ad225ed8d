// Banked physical register array of one register class.
module alp_regfile (
    clk,
    rst_n,
    wb_wr_en,
    wb_wr_entry,
    wb_wr_data,
    ra_rd_en,
    ra_rd_entry,
    ra_opnd_sel,
    rf_opnd_data,
    ra_fill_sel,
    rf_fill_data,
    pm_bank_on,
    pm_bank_clk_en,
    pm_switch_ack,
    pm_iso
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam BANK_REGS = IS_FP ? FP_BANK_REGS : INT_BANK_REGS;
  localparam OPNDS = IS_FP ? FP_RD_SLOTS * FP_RD_OPS : INT_RD_SLOTS * INT_RD_OPS;
  localparam PORTS = NUM_BANKS * RD_PORTS;
  localparam PORT_SEL_W = BANK_W + 1;  // {bank, port} of a read port
  localparam FP_FILLS = FP_RD_SLOTS * RC_FILL_SLOT;

  input clk;
  input rst_n;

  // WRITE PORTS
  input [NUM_BANKS*WR_PORTS-1:0] wb_wr_en;
  input [NUM_BANKS*WR_PORTS*ENTRY_W-1:0] wb_wr_entry;
  input [NUM_BANKS*WR_PORTS*DATA_W-1:0] wb_wr_data;

  // READ PORTS
  input [PORTS-1:0] ra_rd_en;
  input [PORTS*ENTRY_W-1:0] ra_rd_entry;

  // OPERAND AND FILL SELECT
  input [OPNDS*PORT_SEL_W-1:0] ra_opnd_sel;
  output [OPNDS*DATA_W-1:0] rf_opnd_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the FP arrays feed cache fills; the integer instance ignores them.
  input [FP_FILLS*PORT_SEL_W-1:0] ra_fill_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  output [FP_FILLS*DATA_W-1:0] rf_fill_data;

  // BANK POWER
  /* verilator lint_off UNUSEDSIGNAL */
  // Powered and not isolated, read by the bound checker only
  input [NUM_BANKS-1:0] pm_bank_on;
  /* verilator lint_on UNUSEDSIGNAL */
  input [NUM_BANKS-1:0] pm_bank_clk_en;
  input [NUM_BANKS-1:0] pm_switch_ack;
  input [NUM_BANKS-1:0] pm_iso;

  wire [NUM_BANKS-1:0] rf_bank_clk_en;
  wire [NUM_BANKS-1:0] rf_bank_clk;
  wire [PORTS*DATA_W-1:0] read_data;

  // WRITE REGISTER
  // The array is written from these flops in the cycle after the writeback
  // buffer drives its ports, so the write decode and data start from flops.
  // A read in that cycle still sees the old value, which the read sources
  // allow for: a result is in the bank from the third cycle after the bus.
  reg [NUM_BANKS*WR_PORTS-1:0] rf_wr_en_q;
  reg [NUM_BANKS*WR_PORTS*ENTRY_W-1:0] rf_wr_entry_q;
  reg [NUM_BANKS*WR_PORTS*DATA_W-1:0] rf_wr_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_wr_en_q <= {NUM_BANKS * WR_PORTS{1'b0}};
    end else begin
      rf_wr_en_q <= wb_wr_en;
    end
  end

  // The entry and data flops load in every cycle. An enable would put the
  // late write enable in front of every one of them, and the array ignores
  // them while the enable flop is low.
  always @(posedge clk) begin
    rf_wr_entry_q <= wb_wr_entry;
    rf_wr_data_q  <= wb_wr_data;
  end

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      // BANK CLOCK
      assign rf_bank_clk_en[bank] = pm_bank_clk_en[bank];

      alp_clkgate u_clkgate (
          .clk      (clk),
          .en       (rf_bank_clk_en[bank]),
          .test_en  (1'b0),
          .clk_gated(rf_bank_clk[bank])
      );

      // BANK ARRAY
      alp_ram_2r2w #(
          .DEPTH (BANK_REGS),
          .WIDTH (DATA_W),
          .ADDR_W(ENTRY_W)
      ) u_ram (
          .clk    (rf_bank_clk[bank]),
          .wr_en  (rf_wr_en_q[bank*WR_PORTS+:WR_PORTS]),
          .wr_addr(rf_wr_entry_q[bank*WR_PORTS*ENTRY_W+:WR_PORTS*ENTRY_W]),
          .wr_data(rf_wr_data_q[bank*WR_PORTS*DATA_W+:WR_PORTS*DATA_W]),
          .rd_en  (ra_rd_en[bank*RD_PORTS+:RD_PORTS]),
          .rd_addr(ra_rd_entry[bank*RD_PORTS*ENTRY_W+:RD_PORTS*ENTRY_W]),
          .rd_data(read_data[bank*RD_PORTS*DATA_W+:RD_PORTS*DATA_W]),
          .pwr_ack(pm_switch_ack[bank]),
          .iso    (pm_iso[bank])
      );
    end
  endgenerate

  // OPERAND SELECT
  // The read arbiter registers the port of every operand with its grant,
  // so each operand takes its port's data here and the result goes straight
  // into the arbiter's operand registers.
  reg [OPNDS*DATA_W-1:0] opnd_data;
  integer operand;

  always @* begin
    for (operand = 0; operand < OPNDS; operand = operand + 1) begin
      opnd_data[operand*DATA_W+:DATA_W] = read_data[ra_opnd_sel[operand*PORT_SEL_W+:PORT_SEL_W]*DATA_W+:DATA_W];
    end
  end

  assign rf_opnd_data = opnd_data;

  // FILL SELECT
  generate
    if (IS_FP != 0) begin : g_fill
      reg [FP_FILLS*DATA_W-1:0] fill_data;
      integer fill;

      always @* begin
        for (fill = 0; fill < FP_FILLS; fill = fill + 1) begin
          fill_data[fill*DATA_W+:DATA_W] = read_data[ra_fill_sel[fill*PORT_SEL_W+:PORT_SEL_W]*DATA_W+:DATA_W];
        end
      end

      assign rf_fill_data = fill_data;
    end else begin : g_no_fill
      assign rf_fill_data = {(FP_FILLS * DATA_W) {1'b0}};
    end
  endgenerate

endmodule
