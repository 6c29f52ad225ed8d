module m38_large (
    input clk
);
  `include "alp_cfg.vh"

  wire gold_served;
  wire gate_served;
  wire [NUM_BANKS-1:0] gating;
  wire [NUM_BANKS-1:0] gated;
  wire [NUM_BANKS-1:0] retained;
  wire [NUM_BANKS-1:0] closing;

  miter u_miter (
      .in_clk                 (clk),
      .\gold.short_served_q   (gold_served),
      .\gate.short_served_q   (gate_served),
      .\gold.bank_gating      (gating),
      .\gold.bank_gated       (gated),
      .\gold.bank_retained    (retained),
      .\gold.bank_ret_closing (closing)
  );

  // LEMMA
  // The miter already asserts every other register equal, so the bank
  // states of the gold copy stand for both.
  always @* assert ((gold_served == gate_served) || !(|{gating, gated, retained, closing}));
endmodule
