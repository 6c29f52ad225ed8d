// Use table of the register cache, a saturating count of unserved sources per register
module alp_rcache_use (
    clk,
    rst_n,
    rn_use_valid,
    rn_use_tag,
    rn_alloc_valid,
    rn_alloc_tag,
    ra_served_valid,
    ra_served_tag,
    rc_rd_tag,
    rc_rd_count,
    rc_alloc_valid_q,
    rc_alloc_tag_q
);

  // Build constants are shared by every unit, so not all are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;
  parameter NUM_READS = 1;

  localparam OPNDS = IS_FP ? FP_RD_SLOTS * FP_RD_OPS : INT_RD_SLOTS * INT_RD_OPS;
  localparam BANK_REGS = IS_FP ? FP_BANK_REGS : INT_BANK_REGS;
  localparam USES = RN_WIDTH * NUM_SRCS;
  localparam [USE_W-1:0] USE_MAX = {USE_W{1'b1}};
  localparam EVENT_SLOTS = 32;  // power of two, at least USES and OPNDS

  input clk;
  input rst_n;

  // COUNT EVENTS
  input [USES-1:0] rn_use_valid;
  input [USES*TAG_W-1:0] rn_use_tag;
  input [RN_WIDTH-1:0] rn_alloc_valid;
  input [RN_WIDTH*TAG_W-1:0] rn_alloc_tag;
  input [OPNDS-1:0] ra_served_valid;
  input [OPNDS*TAG_W-1:0] ra_served_tag;

  // COUNT READS
  input [NUM_READS*TAG_W-1:0] rc_rd_tag;
  output [NUM_READS*USE_W-1:0] rc_rd_count;

  // ALLOCATIONS OF THE PREVIOUS CYCLE
  output reg [RN_WIDTH-1:0] rc_alloc_valid_q;
  output reg [RN_WIDTH*TAG_W-1:0] rc_alloc_tag_q;

  // EVENT STAGE
  // Events are applied one cycle after they arrive, so the wide decode has a
  // cycle of its own. The count only steers insertion, which allows the delay.
  reg [USES-1:0] rc_use_valid_q;
  reg [USES*TAG_W-1:0] rc_use_tag_q;
  reg [OPNDS-1:0] rc_served_valid_q;
  reg [OPNDS*TAG_W-1:0] rc_served_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_use_valid_q <= {USES{1'b0}};
      rc_alloc_valid_q <= {RN_WIDTH{1'b0}};
      rc_served_valid_q <= {OPNDS{1'b0}};
    end else begin
      rc_use_valid_q <= rn_use_valid;
      rc_alloc_valid_q <= rn_alloc_valid;
      rc_served_valid_q <= ra_served_valid;
    end
  end

  always @(posedge clk) begin
    rc_use_tag_q <= rn_use_tag;
    rc_alloc_tag_q <= rn_alloc_tag;
    rc_served_tag_q <= ra_served_tag;
  end

  // COUNT TABLE
  wire [TAG_SPACE*USE_W-1:0] rc_count_next;

  genvar t;
  generate
    for (t = 0; t < TAG_SPACE; t = t + 1) begin : g_tag
      if ((t & ((1 << ENTRY_W) - 1)) < BANK_REGS) begin : g_reg
        reg [USE_W-1:0] count_q;
        reg [USE_W-1:0] count_inc;
        reg [USE_W-1:0] count_dec;
        reg [EVENT_SLOTS-1:0] use_hit;
        reg [EVENT_SLOTS-1:0] served_hit;
        reg count_clear;
        reg [USE_W-1:0] count_d;
        integer k;

        // Increments saturate first, then decrements floor at zero. A count
        // that reaches USE_MAX stays there until the register is allocated
        // again, because the sources it no longer counts are still to be
        // served. An allocation clears the count and drops decrements of the
        // same cycle, which belong to the register's previous life, while
        // increments of that cycle come from sources of the new value.
        always @* begin
          use_hit = {EVENT_SLOTS{1'b0}};
          for (k = 0; k < USES; k = k + 1) begin
            use_hit[k] = rc_use_valid_q[k] && rc_use_tag_q[k*TAG_W+:TAG_W] == t;
          end
          count_inc  = sat_count(use_hit);

          served_hit = {EVENT_SLOTS{1'b0}};
          for (k = 0; k < OPNDS; k = k + 1) begin
            served_hit[k] = rc_served_valid_q[k] && rc_served_tag_q[k*TAG_W+:TAG_W] == t;
          end
          count_dec   = sat_count(served_hit);

          count_clear = 1'b0;
          for (k = 0; k < RN_WIDTH; k = k + 1) begin
            if (rc_alloc_valid_q[k] && rc_alloc_tag_q[k*TAG_W+:TAG_W] == t) begin
              count_clear = 1'b1;
            end
          end

          count_d = count_clear ? count_inc : sat_sub(sat_add(count_q, count_inc), count_dec);
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q <= {USE_W{1'b0}};
          end else begin
            count_q <= count_d;
          end
        end

        assign rc_count_next[t*USE_W+:USE_W] = count_d;
      end else begin : g_hole
        assign rc_count_next[t*USE_W+:USE_W] = {USE_W{1'b0}};
      end
    end
  endgenerate

  // COUNT READS
  // The read is made a cycle ahead on the next counts, by the bus tags, so
  // the count of a tag leaves a flop in WB1 and equals the stored count then.
  // The read register resets with the table.
  reg [NUM_READS*USE_W-1:0] rc_rd_count_q;
  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_rd_count_q <= {NUM_READS * USE_W{1'b0}};
    end else begin
      for (r = 0; r < NUM_READS; r = r + 1) begin
        rc_rd_count_q[r*USE_W+:USE_W] <= rc_count_next[rc_rd_tag[r*TAG_W+:TAG_W]*USE_W+:USE_W];
      end
    end
  end

  // BUS CYCLE EVENTS
  // The events of the bus cycle reach the table only in WB1, after the read,
  // and the entry counts events from WB1 on. They are matched against the bus
  // tags as they arrive and applied to the read in WB1, as the table applies
  // them, so every event is counted once.
  reg [NUM_READS*USE_W-1:0] rc_bus_inc;
  reg [NUM_READS*USE_W-1:0] rc_bus_dec;
  reg [NUM_READS-1:0] rc_bus_clear;
  reg [EVENT_SLOTS-1:0] rc_bus_match;
  integer b;
  integer e;

  always @* begin
    for (b = 0; b < NUM_READS; b = b + 1) begin
      rc_bus_match = {EVENT_SLOTS{1'b0}};
      for (e = 0; e < USES; e = e + 1) begin
        rc_bus_match[e] = rn_use_valid[e] &&
            rn_use_tag[e*TAG_W+:TAG_W] == rc_rd_tag[b*TAG_W+:TAG_W];
      end
      rc_bus_inc[b*USE_W+:USE_W] = sat_count(rc_bus_match);

      rc_bus_match = {EVENT_SLOTS{1'b0}};
      for (e = 0; e < OPNDS; e = e + 1) begin
        rc_bus_match[e] = ra_served_valid[e] &&
            ra_served_tag[e*TAG_W+:TAG_W] == rc_rd_tag[b*TAG_W+:TAG_W];
      end
      rc_bus_dec[b*USE_W+:USE_W] = sat_count(rc_bus_match);

      rc_bus_clear[b] = 1'b0;
      for (e = 0; e < RN_WIDTH; e = e + 1) begin
        if (rn_alloc_valid[e] && rn_alloc_tag[e*TAG_W+:TAG_W] == rc_rd_tag[b*TAG_W+:TAG_W]) begin
          rc_bus_clear[b] = 1'b1;
        end
      end
    end
  end

  reg [NUM_READS*USE_W-1:0] rc_bus_inc_q;
  reg [NUM_READS*USE_W-1:0] rc_bus_dec_q;
  reg [NUM_READS-1:0] rc_bus_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_bus_inc_q   <= {NUM_READS * USE_W{1'b0}};
      rc_bus_dec_q   <= {NUM_READS * USE_W{1'b0}};
      rc_bus_clear_q <= {NUM_READS{1'b0}};
    end else begin
      rc_bus_inc_q   <= rc_bus_inc;
      rc_bus_dec_q   <= rc_bus_dec;
      rc_bus_clear_q <= rc_bus_clear;
    end
  end

  // READ COUNT WB1
  reg [NUM_READS*USE_W-1:0] rc_rd_count_wb1;
  integer w;

  always @* begin
    for (w = 0; w < NUM_READS; w = w + 1) begin
      if (rc_bus_clear_q[w]) begin
        rc_rd_count_wb1[w*USE_W+:USE_W] = rc_bus_inc_q[w*USE_W+:USE_W];
      end else begin
        rc_rd_count_wb1[w*USE_W+:USE_W] = sat_sub(
          sat_add(
            rc_rd_count_q[w*USE_W+:USE_W], rc_bus_inc_q[w*USE_W+:USE_W]
          ),
          rc_bus_dec_q[w*USE_W+:USE_W]
        );
      end
    end
  end

  assign rc_rd_count = rc_rd_count_wb1;

  // SATURATING COUNT
  `include "alp_sat_count.vh"

endmodule
