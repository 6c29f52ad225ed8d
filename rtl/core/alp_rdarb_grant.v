// Bank read port grant for one cycle of operand requests.
module alp_rdarb_grant (
    ra_port_req_r0,
    ra_tag_r0,
    ra_class_r0,
    ra_got_port_r0,
    ra_port_sel_r0,
    ra_rd_en_r0,
    ra_rd_entry_r0
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam SLOTS = IS_FP ? FP_RD_SLOTS : INT_RD_SLOTS;
  localparam OPS = IS_FP ? FP_RD_OPS : INT_RD_OPS;
  localparam OPNDS = SLOTS * OPS;
  localparam PORTS = NUM_BANKS * RD_PORTS;
  localparam PORT_SEL_W = BANK_W + 1;  // {bank, port} of two read ports
  localparam CLASS_W = 2;  // {retry, at or after the rotation pointer}

  input [OPNDS-1:0] ra_port_req_r0;
  input [OPNDS*TAG_W-1:0] ra_tag_r0;
  input [SLOTS*CLASS_W-1:0] ra_class_r0;
  output [OPNDS-1:0] ra_got_port_r0;
  output [OPNDS*PORT_SEL_W-1:0] ra_port_sel_r0;
  output [PORTS-1:0] ra_rd_en_r0;
  output [PORTS*ENTRY_W-1:0] ra_rd_entry_r0;

  reg [OPNDS*OPNDS-1:0] ahead;  // bit i*OPNDS+j: operand j is ahead of i
  reg [OPNDS*OPNDS-1:0] same_tag;  // self included
  reg [OPNDS*OPNDS-1:0] same_bank;  // self included
  reg [OPNDS-1:0] leader;
  reg [OPNDS-1:0] grant;
  reg [OPNDS-1:0] second;
  reg [OPNDS-1:0] got_port;
  reg [OPNDS*PORT_SEL_W-1:0] port_sel;
  reg [PORTS-1:0] rd_en;
  reg [PORTS*ENTRY_W-1:0] rd_entry;
  reg [OPNDS*RD_PORTS*ENTRY_W-1:0] port_entry;  // entry of a granted operand, by port index

  // Flat pairwise form keeps the depth at a few gates for any vector size.
  function automatic two_or_more;
    input [OPNDS-1:0] vector;
    integer a;
    integer b;
    begin
      two_or_more = 1'b0;
      for (a = 0; a < OPNDS; a = a + 1) begin
        for (b = a + 1; b < OPNDS; b = b + 1) begin
          two_or_more = two_or_more | (vector[a] & vector[b]);
        end
      end
    end
  endfunction

  // PRIORITY ORDER
  // Retried slots first, then slots at or after the rotation pointer, then
  // slot index, then operand index within the slot.
  always @* begin : b_order
    integer si;
    integer oi;
    integer sj;
    integer oj;
    reg [CLASS_W-1:0] class_i;
    reg [CLASS_W-1:0] class_j;
    for (si = 0; si < SLOTS; si = si + 1) begin
      for (oi = 0; oi < OPS; oi = oi + 1) begin
        for (sj = 0; sj < SLOTS; sj = sj + 1) begin
          for (oj = 0; oj < OPS; oj = oj + 1) begin
            class_i = ra_class_r0[si*CLASS_W+:CLASS_W];
            class_j = ra_class_r0[sj*CLASS_W+:CLASS_W];
            if (si == sj) begin
              ahead[(si*OPS+oi)*OPNDS+sj*OPS+oj] = (oj < oi);
            end else if (class_i != class_j) begin
              ahead[(si*OPS+oi)*OPNDS+sj*OPS+oj] = (class_j > class_i);
            end else begin
              ahead[(si*OPS+oi)*OPNDS+sj*OPS+oj] = (sj < si);
            end
          end
        end
      end
    end
  end

  // TAG AND BANK MATCH
  always @* begin : b_match
    integer i;
    integer j;
    for (i = 0; i < OPNDS; i = i + 1) begin
      for (j = 0; j < OPNDS; j = j + 1) begin
        same_tag[i*OPNDS+j] = (ra_tag_r0[i*TAG_W+:TAG_W] == ra_tag_r0[j*TAG_W+:TAG_W]);
        same_bank[i*OPNDS+j] = (ra_tag_r0[i*TAG_W+ENTRY_W+:BANK_W] ==
                                ra_tag_r0[j*TAG_W+ENTRY_W+:BANK_W]);
      end
    end
  end

  // SHARED READS
  // The first requester of a tag in priority order leads its group.
  always @* begin : b_leader
    integer i;
    for (i = 0; i < OPNDS; i = i + 1) begin
      leader[i] = ra_port_req_r0[i] &
          ~|(ra_port_req_r0 & same_tag[i*OPNDS+:OPNDS] & ahead[i*OPNDS+:OPNDS]);
    end
  end

  // PORT GRANT
  // A leader with no other leader of its bank ahead takes port 0, with one
  // ahead port 1, and with two or more none.
  always @* begin : b_grant
    integer i;
    reg [OPNDS-1:0] rivals;
    for (i = 0; i < OPNDS; i = i + 1) begin
      rivals    = leader & same_bank[i*OPNDS+:OPNDS] & ahead[i*OPNDS+:OPNDS];
      grant[i]  = leader[i] & ~two_or_more(rivals);
      second[i] = |rivals;
    end
  end

  // SHARERS
  always @* begin : b_share
    integer i;
    reg [OPNDS-1:0] group_grant;
    for (i = 0; i < OPNDS; i = i + 1) begin
      group_grant = same_tag[i*OPNDS+:OPNDS] & grant;
      got_port[i] = ra_port_req_r0[i] & (|group_grant);
      port_sel[i*PORT_SEL_W+:PORT_SEL_W] = {
        ra_tag_r0[i*TAG_W+ENTRY_W+:BANK_W], |(group_grant & second)
      };
    end
  end

  // GRANTED ENTRIES
  // Each operand's entry is masked by its grant once, ahead of the per-bank
  // select, so a tag bit drives two gates here and not one per port. The
  // tag also passes straight to the cache on a short budget, and its input
  // buffer carries all of these loads.
  always @* begin : b_port_entry
    integer i;
    integer port;
    for (i = 0; i < OPNDS; i = i + 1) begin
      for (port = 0; port < RD_PORTS; port = port + 1) begin
        port_entry[(i*RD_PORTS+port)*ENTRY_W+:ENTRY_W] = ra_tag_r0[i*TAG_W+:ENTRY_W] &
            {ENTRY_W{grant[i] & (second[i] == (port == 1))}};
      end
    end
  end

  // PORT ADDRESSES
  always @* begin : b_ports
    integer bank;
    integer port;
    integer i;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      for (port = 0; port < RD_PORTS; port = port + 1) begin
        rd_en[bank*RD_PORTS+port] = 1'b0;
        rd_entry[(bank*RD_PORTS+port)*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
        for (i = 0; i < OPNDS; i = i + 1) begin
          if (grant[i] && (ra_tag_r0[i*TAG_W+ENTRY_W+:BANK_W] == bank[BANK_W-1:0]) &&
              (second[i] == (port == 1))) begin
            rd_en[bank*RD_PORTS+port] = 1'b1;
          end
          if (ra_tag_r0[i*TAG_W+ENTRY_W+:BANK_W] == bank[BANK_W-1:0]) begin
            rd_entry[(bank*RD_PORTS+port)*ENTRY_W+:ENTRY_W] =
                rd_entry[(bank*RD_PORTS+port)*ENTRY_W+:ENTRY_W] |
                port_entry[(i*RD_PORTS+port)*ENTRY_W+:ENTRY_W];
          end
        end
      end
    end
  end

  assign ra_got_port_r0 = got_port;
  assign ra_port_sel_r0 = port_sel;
  assign ra_rd_en_r0 = rd_en;
  assign ra_rd_entry_r0 = rd_entry;

endmodule
