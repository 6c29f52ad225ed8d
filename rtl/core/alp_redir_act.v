// Redirects that act, one bit per thread
module alp_redir_act (
    redir_valid,
    redir_kind,
    redir_ckpt,
    ck_thread_live,
    redir_act
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input [NUM_THREADS-1:0] redir_valid;
  input [NUM_THREADS*2-1:0] redir_kind;
  input [NUM_THREADS*CKPT_W-1:0] redir_ckpt;
  input [NUM_THREADS*NUM_CKPTS-1:0] ck_thread_live;  // per thread
  output [NUM_THREADS-1:0] redir_act;

  // Kind 3 is reserved and ignored. A mispredict acts only on a checkpoint
  // that its thread holds, and any other one only sets the checkpoint error.
  genvar gt;
  generate
    for (gt = 0; gt < NUM_THREADS; gt = gt + 1) begin : g_thread
      wire [1:0] kind = redir_kind[gt*2+:2];
      wire [NUM_CKPTS-1:0] live = ck_thread_live[gt*NUM_CKPTS+:NUM_CKPTS];
      wire ckpt_live = live[redir_ckpt[gt*CKPT_W+:CKPT_W]];

      assign redir_act[gt] = redir_valid[gt] && (kind != 2'd3) &&
                             ((kind != REDIR_MISPREDICT) || ckpt_live);
    end
  endgenerate

endmodule
