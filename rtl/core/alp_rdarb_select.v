// Operand data select in the bank read stage.
module alp_rdarb_select (
    ra_from_bus_r1,
    ra_early_r1,
    ra_tag_r1,
    wb_wb1_valid,
    wb_wb1_tag,
    wb_wb1_data,
    ra_data_r1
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

  input [OPNDS-1:0] ra_from_bus_r1;
  input [OPNDS*DATA_W-1:0] ra_early_r1;  // zero, WB1, cache or queue
  input [OPNDS*TAG_W-1:0] ra_tag_r1;
  input [WB_PORTS-1:0] wb_wb1_valid;
  input [WB_PORTS*TAG_W-1:0] wb_wb1_tag;
  input [WB_PORTS*DATA_W-1:0] wb_wb1_data;
  output [OPNDS*DATA_W-1:0] ra_data_r1;

  reg [OPNDS*DATA_W-1:0] data;

  // BUS OR EARLY VALUE
  // A bus-hinted operand was matched on the bus in R0, so its result now sits
  // in WB1 under the same tag. Bank values are selected in the register file
  // and registered apart.
  always @* begin : b_select
    integer i;
    integer k;
    reg [DATA_W-1:0] bus_data;
    for (i = 0; i < OPNDS; i = i + 1) begin
      bus_data = {DATA_W{1'b0}};
      for (k = 0; k < WB_PORTS; k = k + 1) begin
        if (wb_wb1_valid[k] && (wb_wb1_tag[k*TAG_W+:TAG_W] == ra_tag_r1[i*TAG_W+:TAG_W])) begin
          bus_data = bus_data | wb_wb1_data[k*DATA_W+:DATA_W];
        end
      end
      if (ra_from_bus_r1[i]) begin
        data[i*DATA_W+:DATA_W] = bus_data;
      end else begin
        data[i*DATA_W+:DATA_W] = ra_early_r1[i*DATA_W+:DATA_W];
      end
    end
  end

  assign ra_data_r1 = data;

endmodule
