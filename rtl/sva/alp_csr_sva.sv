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
    cs_err_status_q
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

endmodule
