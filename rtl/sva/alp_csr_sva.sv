// Checker for the APB4 port of the control registers, bound into alp_csr
module alp_csr_sva (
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
    cs_err_set,
    cs_err_status_q,
    cs_int_floor,
    cs_fp_floor,
    cs_int_floor_lm,
    cs_fp_floor_lm
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Assertions are disabled by the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  input clk;
  input rst_n;
  input PSEL;
  input PENABLE;
  input PWRITE;
  input [APB_ADDR_W-1:0] PADDR;
  input [31:0] PWDATA;
  input [3:0] PSTRB;
  input [2:0] PPROT;
  input [31:0] PRDATA;
  input PREADY;
  input PSLVERR;
  input [NUM_ERRS-1:0] cs_err_set;
  input [NUM_ERRS-1:0] cs_err_status_q;
  input [2*FLOOR_W-1:0] cs_int_floor;
  input [2*FLOOR_W-1:0] cs_fp_floor;
  input [2*FLOOR_W-1:0] cs_int_floor_lm;
  input [2*FLOOR_W-1:0] cs_fp_floor_lm;

  // MASTER PROTOCOL
  // An access phase follows a setup phase or a waited access phase
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) PSEL && !PENABLE |=> PSEL && PENABLE);

  a_enable_needs_setup :
  assert property (@(posedge clk) disable iff (!rst_n) !PSEL |=> !PENABLE);

  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) PENABLE |-> PSEL);

  // verilog_format: off
  // The formatter breaks local variables apart, so this is laid out by hand
  property p_access_stable;
    logic [APB_ADDR_W-1:0] addr;
    logic write;
    logic [2:0] prot;
    logic [31:0] data;
    logic [3:0] strobe;
    @(posedge clk) disable iff (!rst_n)
        (PSEL && !(PENABLE && PREADY), addr = PADDR, write = PWRITE,
         prot = PPROT, data = PWDATA, strobe = PSTRB)
        |=> (PADDR == addr) && (PWRITE == write) && (PPROT == prot) &&
            (!write || ((PWDATA == data) && (PSTRB == strobe)));
  endproperty
  // verilog_format: on

  a_access_stable :
  assert property (p_access_stable);

  // A completed access is followed by an idle or a setup phase
  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) PSEL && PENABLE && PREADY |=> !PENABLE);

  // SLAVE
  // Reset is checked while asserted, so this one has no disable
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !PREADY);

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) PSEL && PENABLE |-> PREADY);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) PSLVERR |-> PSEL && PENABLE && PREADY);

  a_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(PSEL && PENABLE && !PWRITE) |-> PRDATA == '0);

  // A set from the block is never lost to a clear in the same cycle
  // verilog_format: off
  property p_err_sticky;
    logic [NUM_ERRS-1:0] set;
    @(posedge clk) disable iff (!rst_n)
        (|cs_err_set, set = cs_err_set) |=> (cs_err_status_q & set) == set;
  endproperty
  // verilog_format: on

  a_err_sticky :
  assert property (p_err_sticky);

  // CAPACITY FLOORS
  localparam int FloorOffset = 'h030;  // FLOOR_INT, then FLOOR_FP, FLOOR_INT_LM, FLOOR_FP_LM
  localparam logic [FLOOR_W:0] MinGap = 2;

  logic [2*FLOOR_W-1:0] floors[4];
  wire [8*FLOOR_W-1:0] all_floors = {cs_int_floor, cs_fp_floor, cs_int_floor_lm, cs_fp_floor_lm};
  logic [2*FLOOR_W-1:0] addressed;
  logic floor_write;
  logic [FLOOR_W:0] gate_new;
  logic [FLOOR_W:0] wake_new;
  logic floor_gap_broken;
  logic floors_legal;

  always_comb begin
    floors[0] = cs_int_floor;
    floors[1] = cs_fp_floor;
    floors[2] = cs_int_floor_lm;
    floors[3] = cs_fp_floor_lm;
    floor_write = PSEL && PENABLE && PREADY && PWRITE &&
        (PADDR[APB_ADDR_W-1:4] == FloorOffset[APB_ADDR_W-1:4]);
    addressed = floors[PADDR[3:2]];
    gate_new = {1'b0, PSTRB[0] ? PWDATA[FLOOR_W-1:0] : addressed[FLOOR_W-1:0]};
    wake_new = {1'b0, PSTRB[1] ? PWDATA[8+:FLOOR_W] : addressed[FLOOR_W+:FLOOR_W]};
    floor_gap_broken = gate_new < wake_new + MinGap;
    floors_legal = 1'b1;
    for (int f = 0; f < 4; f++) begin
      if ({1'b0, floors[f][FLOOR_W-1:0]} < {1'b0, floors[f][FLOOR_W+:FLOOR_W]} + MinGap) begin
        floors_legal = 1'b0;
      end
    end
  end

  // A write that leaves a pair less than two apart is refused
  a_floor_refused :
  assert property (@(posedge clk) disable iff (!rst_n) floor_write && floor_gap_broken |-> PSLVERR);

  // A refused write, of a floor or not, leaves every floor as it was
  a_floor_refused_kept :
  assert property (@(posedge clk) disable iff (!rst_n) PSLVERR |=> $stable(all_floors));

  // Only a completed write of a floor register changes the floors
  a_floor_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) !(floor_write && !PSLVERR) |=> $stable(
      all_floors
  ));

  a_floor_gap :
  assert property (@(posedge clk) disable iff (!rst_n) floors_legal);

endmodule
