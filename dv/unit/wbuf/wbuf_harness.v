// Writeback buffer and register arrays of one class, wired as at the top level.
module wbuf_harness (
    clk,
    rst_n,
    wb_valid,
    wb_tag,
    wb_data,
    wb_ready,
    wb_wb1_valid,
    wb_wb1_tag,
    wb_wb1_data,
    ra_wq_tag,
    wb_wq_hit,
    wb_wq_data,
    al_free_valid,
    al_free_tag,
    al_bank_awaiting,
    pm_bank_wr_ok,
    pm_bank_closing,
    wb_bank_req,
    ra_rd_en,
    ra_rd_entry,
    ra_opnd_sel,
    rf_opnd_data,
    pm_bank_on,
    pm_switch_ack,
    pm_iso
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam OPNDS = IS_FP ? FP_RD_SLOTS * FP_RD_OPS : INT_RD_SLOTS * INT_RD_OPS;
  localparam PORT_SEL_W = BANK_W + 1;
  localparam FP_FILLS = FP_RD_SLOTS * RC_FILL_SLOT;

  input clk;
  input rst_n;
  input [WB_PORTS-1:0] wb_valid;
  input [WB_PORTS*TAG_W-1:0] wb_tag;
  input [WB_PORTS*DATA_W-1:0] wb_data;
  output wb_ready;
  output [WB_PORTS-1:0] wb_wb1_valid;
  output [WB_PORTS*TAG_W-1:0] wb_wb1_tag;
  output [WB_PORTS*DATA_W-1:0] wb_wb1_data;
  input [OPNDS*TAG_W-1:0] ra_wq_tag;
  output [OPNDS-1:0] wb_wq_hit;
  output [OPNDS*DATA_W-1:0] wb_wq_data;
  input [RL_SLOTS-1:0] al_free_valid;
  input [RL_SLOTS*TAG_W-1:0] al_free_tag;
  input [NUM_BANKS*OCC_W-1:0] al_bank_awaiting;
  input [NUM_BANKS-1:0] pm_bank_wr_ok;
  input [NUM_BANKS-1:0] pm_bank_closing;
  output [NUM_BANKS-1:0] wb_bank_req;
  input [NUM_BANKS*RD_PORTS-1:0] ra_rd_en;
  input [NUM_BANKS*RD_PORTS*ENTRY_W-1:0] ra_rd_entry;
  input [OPNDS*PORT_SEL_W-1:0] ra_opnd_sel;
  output [OPNDS*DATA_W-1:0] rf_opnd_data;
  input [NUM_BANKS-1:0] pm_bank_on;
  input [NUM_BANKS-1:0] pm_switch_ack;
  input [NUM_BANKS-1:0] pm_iso;

  wire [NUM_BANKS*WR_PORTS-1:0] wb_wr_en;
  wire [NUM_BANKS*WR_PORTS*ENTRY_W-1:0] wb_wr_entry;
  wire [NUM_BANKS*WR_PORTS*DATA_W-1:0] wb_wr_data;

  alp_wbuf #(
      .IS_FP(IS_FP)
  ) u_wbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .wb_valid        (wb_valid),
      .wb_tag          (wb_tag),
      .wb_data         (wb_data),
      .wb_ready        (wb_ready),
      .wb_wb1_valid    (wb_wb1_valid),
      .wb_wb1_tag      (wb_wb1_tag),
      .wb_wb1_data     (wb_wb1_data),
      .wb_wr_en        (wb_wr_en),
      .wb_wr_entry     (wb_wr_entry),
      .wb_wr_data      (wb_wr_data),
      .ra_wq_tag       (ra_wq_tag),
      .wb_wq_hit       (wb_wq_hit),
      .wb_wq_data      (wb_wq_data),
      .al_free_valid   (al_free_valid),
      .al_free_tag     (al_free_tag),
      .al_bank_awaiting(al_bank_awaiting),
      .pm_bank_wr_ok   (pm_bank_wr_ok),
      .pm_bank_closing (pm_bank_closing),
      .wb_bank_req     (wb_bank_req)
  );

  // Bank clock enables as the power manager drives them: a powered bank
  // whose write ports were used in the cycle before
  reg [NUM_BANKS-1:0] bank_write_q;
  wire [NUM_BANKS-1:0] pm_bank_clk_en = bank_write_q & pm_bank_on;
  integer bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_write_q <= {NUM_BANKS{1'b0}};
    end else begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        bank_write_q[bank] <= |wb_wr_en[bank*WR_PORTS+:WR_PORTS];
      end
    end
  end

  alp_regfile #(
      .IS_FP(IS_FP)
  ) u_regfile (
      .clk           (clk),
      .rst_n         (rst_n),
      .wb_wr_en      (wb_wr_en),
      .wb_wr_entry   (wb_wr_entry),
      .wb_wr_data    (wb_wr_data),
      .ra_rd_en      (ra_rd_en),
      .ra_rd_entry   (ra_rd_entry),
      .ra_opnd_sel   (ra_opnd_sel),
      .rf_opnd_data  (rf_opnd_data),
      .ra_fill_sel   ({(FP_FILLS * PORT_SEL_W) {1'b0}}),
      .rf_fill_data  (),
      .pm_bank_on    (pm_bank_on),
      .pm_bank_clk_en(pm_bank_clk_en),
      .pm_switch_ack (pm_switch_ack),
      .pm_iso        (pm_iso)
  );

endmodule
