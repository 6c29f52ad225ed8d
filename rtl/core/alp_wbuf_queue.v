// Delayed-write queue of the writeback buffer.
module alp_wbuf_queue (
    clk,
    rst_n,
    wb_new_valid,
    wb_new_tag,
    wb_new_data,
    wb_enq,
    wb_drain,
    al_free_valid,
    al_free_tag,
    ra_wq_tag,
    wb_wq_hit,
    wb_wq_data,
    wb_q_valid,
    wb_q_tag,
    wb_q_data,
    wb_q_drop,
    wb_q_count_next
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam OPNDS = IS_FP ? FP_RD_SLOTS * FP_RD_OPS : INT_RD_SLOTS * INT_RD_OPS;

  input clk;
  input rst_n;

  // WB1 RESULTS
  input [WB_PORTS-1:0] wb_new_valid;
  input [WB_PORTS*TAG_W-1:0] wb_new_tag;
  input [WB_PORTS*DATA_W-1:0] wb_new_data;
  input [WB_PORTS-1:0] wb_enq;  // results without a write port
  input [WQ_ENTRIES-1:0] wb_drain;  // entries written to a bank

  // FREES
  input [RL_SLOTS-1:0] al_free_valid;
  input [RL_SLOTS*TAG_W-1:0] al_free_tag;

  // READ LOOKUP
  input [OPNDS*TAG_W-1:0] ra_wq_tag;
  output reg [OPNDS-1:0] wb_wq_hit;
  output reg [OPNDS*DATA_W-1:0] wb_wq_data;

  // QUEUE STATE
  output reg [WQ_ENTRIES-1:0] wb_q_valid;
  output reg [WQ_ENTRIES*TAG_W-1:0] wb_q_tag;
  output reg [WQ_ENTRIES*DATA_W-1:0] wb_q_data;
  output reg [WQ_ENTRIES-1:0] wb_q_drop;
  output reg [WQ_CNT_W-1:0] wb_q_count_next;

  integer entry;
  integer result;
  integer slot;
  integer operand;

  // DROP ON NEWER RESULT
  // A newer result for a queued tag only follows a protocol error, but the
  // queue then keeps the newer value and still holds one entry per tag.
  always @* begin
    for (entry = 0; entry < WQ_ENTRIES; entry = entry + 1) begin
      wb_q_drop[entry] = 1'b0;
      for (result = 0; result < WB_PORTS; result = result + 1) begin
        if (wb_new_valid[result] && wb_new_tag[result*TAG_W+:TAG_W] == wb_q_tag[entry*TAG_W+:TAG_W]) begin
          wb_q_drop[entry] = 1'b1;
        end
      end
      wb_q_drop[entry] = wb_q_drop[entry] & wb_q_valid[entry];
    end
  end

  // DROP ON FREE
  // Entries and WB1 results of a freed tag are dropped at the end of the
  // free's cycle. An entry may still drain in that cycle, which is harmless
  // because the tag reaches its next producer much later, and keeps the free
  // out of the drain path.
  reg [WQ_ENTRIES-1:0] freed_entry;
  reg [  WB_PORTS-1:0] freed_new;

  always @* begin
    for (entry = 0; entry < WQ_ENTRIES; entry = entry + 1) begin
      freed_entry[entry] = 1'b0;
      for (slot = 0; slot < RL_SLOTS; slot = slot + 1) begin
        if (al_free_valid[slot] && al_free_tag[slot*TAG_W+:TAG_W] == wb_q_tag[entry*TAG_W+:TAG_W]) begin
          freed_entry[entry] = 1'b1;
        end
      end
    end

    for (result = 0; result < WB_PORTS; result = result + 1) begin
      freed_new[result] = 1'b0;
      for (slot = 0; slot < RL_SLOTS; slot = slot + 1) begin
        if (al_free_valid[slot] && al_free_tag[slot*TAG_W+:TAG_W] == wb_new_tag[result*TAG_W+:TAG_W]) begin
          freed_new[result] = 1'b1;
        end
      end
    end
  end

  // FREE ENTRY MATCH
  // The n-th enqueued result goes to the n-th entry that was empty at the
  // start of the cycle, so every pairing is decided in parallel.
  reg [WB_PORTS*WQ_ENTRIES-1:0] enq_rank;  // one-hot
  reg [WQ_ENTRIES-1:0] lane_rank;
  reg [WQ_ENTRIES*WQ_ENTRIES-1:0] free_rank;  // one-hot
  reg [WQ_ENTRIES-1:0] wq_load;
  reg [WQ_ENTRIES-1:0] wq_load_keep;  // loaded and not freed
  reg [WQ_ENTRIES*TAG_W-1:0] wq_load_tag;
  reg [WQ_ENTRIES*DATA_W-1:0] wq_load_data;

  always @* begin
    // Both ranks are one-hot, built by a shift per earlier result or
    // entry, and a pairing is a match of two one-hot codes. A binary count
    // of the empty entries would put an adder chain after the valid flops.
    enq_rank[0+:WQ_ENTRIES] = {{(WQ_ENTRIES - 1) {1'b0}}, 1'b1};
    for (result = 1; result < WB_PORTS; result = result + 1) begin
      enq_rank[result*WQ_ENTRIES+:WQ_ENTRIES] = wb_enq[result-1] ?
          {enq_rank[(result-1)*WQ_ENTRIES+:WQ_ENTRIES-1], 1'b0} : enq_rank[(result-1)*WQ_ENTRIES+:WQ_ENTRIES];
    end

    free_rank[0+:WQ_ENTRIES] = {{(WQ_ENTRIES - 1) {1'b0}}, 1'b1};
    for (entry = 1; entry < WQ_ENTRIES; entry = entry + 1) begin
      free_rank[entry*WQ_ENTRIES+:WQ_ENTRIES] = !wb_q_valid[entry-1] ?
          {free_rank[(entry-1)*WQ_ENTRIES+:WQ_ENTRIES-1], 1'b0} : free_rank[(entry-1)*WQ_ENTRIES+:WQ_ENTRIES];
    end

    wq_load = {WQ_ENTRIES{1'b0}};
    wq_load_keep = {WQ_ENTRIES{1'b0}};
    wq_load_tag = {WQ_ENTRIES * TAG_W{1'b0}};
    wq_load_data = {WQ_ENTRIES * DATA_W{1'b0}};
    for (entry = 0; entry < WQ_ENTRIES; entry = entry + 1) begin
      for (result = 0; result < WB_PORTS; result = result + 1) begin
        lane_rank = enq_rank[result*WQ_ENTRIES+:WQ_ENTRIES];
        if (!wb_q_valid[entry] && wb_enq[result] && |(lane_rank & free_rank[entry*WQ_ENTRIES+:WQ_ENTRIES])) begin
          wq_load[entry] = 1'b1;
          wq_load_keep[entry] = !freed_new[result];
          wq_load_tag[entry*TAG_W+:TAG_W] = wq_load_tag[entry*TAG_W+:TAG_W] | wb_new_tag[result*TAG_W+:TAG_W];
          wq_load_data[entry*DATA_W+:DATA_W] = wq_load_data[entry*DATA_W+:DATA_W] |
              wb_new_data[result*DATA_W+:DATA_W];
        end
      end
    end
  end

  // NEXT STATE
  wire [WQ_ENTRIES-1:0] wq_valid_next = (wb_q_valid & ~wb_drain & ~wb_q_drop & ~freed_entry) | wq_load_keep;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_q_valid <= {WQ_ENTRIES{1'b0}};
    end else begin
      wb_q_valid <= wq_valid_next;
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < WQ_ENTRIES; entry = entry + 1) begin
      if (wq_load[entry]) begin
        wb_q_tag[entry*TAG_W+:TAG_W] <= wq_load_tag[entry*TAG_W+:TAG_W];
        wb_q_data[entry*DATA_W+:DATA_W] <= wq_load_data[entry*DATA_W+:DATA_W];
      end
    end
  end

  // OCCUPANCY AFTER THIS CYCLE
  // Counted from the enqueued results rather than from the loaded entries,
  // which keeps the entry pairing off the path into the ready flop. The two
  // agree because every enqueued result finds an empty entry.
  wire [WQ_ENTRIES-1:0] wq_kept = wb_q_valid & ~wb_drain & ~wb_q_drop & ~freed_entry;
  wire [  WB_PORTS-1:0] wq_added = wb_enq & ~freed_new;

  always @* begin
    wb_q_count_next = {WQ_CNT_W{1'b0}};
    for (entry = 0; entry < WQ_ENTRIES; entry = entry + 1) begin
      wb_q_count_next = wb_q_count_next + {{(WQ_CNT_W - 1) {1'b0}}, wq_kept[entry]};
    end
    for (result = 0; result < WB_PORTS; result = result + 1) begin
      wb_q_count_next = wb_q_count_next + {{(WQ_CNT_W - 1) {1'b0}}, wq_added[result]};
    end
  end

  // READ LOOKUP
  always @* begin
    wb_wq_hit  = {OPNDS{1'b0}};
    wb_wq_data = {OPNDS * DATA_W{1'b0}};
    for (operand = 0; operand < OPNDS; operand = operand + 1) begin
      for (entry = 0; entry < WQ_ENTRIES; entry = entry + 1) begin
        if (wb_q_valid[entry] && wb_q_tag[entry*TAG_W+:TAG_W] == ra_wq_tag[operand*TAG_W+:TAG_W]) begin
          wb_wq_hit[operand] = 1'b1;
          wb_wq_data[operand*DATA_W+:DATA_W] = wb_wq_data[operand*DATA_W+:DATA_W] |
              wb_q_data[entry*DATA_W+:DATA_W];
        end
      end
    end
  end

endmodule
