// Bound checker of the writeback buffer.
module alp_wbuf_sva (
    clk,
    rst_n,
    wb_valid,
    wb_tag,
    wb_data,
    wb_ready,
    wb_wb1_valid,
    wb_wb1_tag,
    wb_wb1_data,
    wb_wr_en,
    wb_wr_entry,
    wb_wr_data,
    al_free_valid,
    al_free_tag,
    pm_bank_wr_ok,
    pm_bank_closing,
    write_wb1,
    enq_wb1,
    q_valid,
    q_tag,
    q_data,
    q_drain,
    q_count_next,
    ra_wq_tag,
    wb_wq_hit,
    wb_wq_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Assertions are disabled by the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  parameter IS_FP = 0;

  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam WR_SLOTS = NUM_BANKS * WR_PORTS;

  input clk;
  input rst_n;
  input [WB_PORTS-1:0] wb_valid;
  input [WB_PORTS*TAG_W-1:0] wb_tag;
  input [WB_PORTS*DATA_W-1:0] wb_data;
  input wb_ready;
  input [WB_PORTS-1:0] wb_wb1_valid;
  input [WB_PORTS*TAG_W-1:0] wb_wb1_tag;
  input [WB_PORTS*DATA_W-1:0] wb_wb1_data;
  input [WR_SLOTS-1:0] wb_wr_en;
  input [WR_SLOTS*ENTRY_W-1:0] wb_wr_entry;
  input [WR_SLOTS*DATA_W-1:0] wb_wr_data;
  input [RL_SLOTS-1:0] al_free_valid;
  input [RL_SLOTS*TAG_W-1:0] al_free_tag;
  input [NUM_BANKS-1:0] pm_bank_wr_ok;
  input [NUM_BANKS-1:0] pm_bank_closing;
  input [WB_PORTS-1:0] write_wb1;
  input [WB_PORTS-1:0] enq_wb1;
  input [WQ_ENTRIES-1:0] q_valid;
  input [WQ_ENTRIES*TAG_W-1:0] q_tag;
  input [WQ_ENTRIES*DATA_W-1:0] q_data;
  input [WQ_ENTRIES-1:0] q_drain;
  input [WQ_CNT_W-1:0] q_count_next;

  function automatic logic tag_freed(input logic [TAG_W-1:0] tag);
    tag_freed = 1'b0;
    for (int slot = 0; slot < RL_SLOTS; slot++) begin
      if (al_free_valid[slot] && al_free_tag[slot*TAG_W+:TAG_W] == tag) tag_freed = 1'b1;
    end
  endfunction

  // A bank write port carries this tag and value
  function automatic logic port_writes(input logic [TAG_W-1:0] tag, input logic [DATA_W-1:0] data);
    port_writes = 1'b0;
    for (int slot = 0; slot < WR_SLOTS; slot++) begin
      if (wb_wr_en[slot] && slot / WR_PORTS == int'(tag[TAG_W-1-:BANK_W]) &&
          wb_wr_entry[slot*ENTRY_W+:ENTRY_W] == tag[ENTRY_W-1:0] &&
          wb_wr_data[slot*DATA_W+:DATA_W] == data) begin
        port_writes = 1'b1;
      end
    end
  endfunction

  function automatic logic queue_holds(input logic [TAG_W-1:0] tag, input logic [DATA_W-1:0] data);
    queue_holds = 1'b0;
    for (int entry = 0; entry < WQ_ENTRIES; entry++) begin
      if (q_valid[entry] && q_tag[entry*TAG_W+:TAG_W] == tag && q_data[entry*DATA_W+:DATA_W] == data) begin
        queue_holds = 1'b1;
      end
    end
  endfunction

  function automatic logic queue_names(input logic [TAG_W-1:0] tag);
    queue_names = 1'b0;
    for (int entry = 0; entry < WQ_ENTRIES; entry++) begin
      if (q_valid[entry] && q_tag[entry*TAG_W+:TAG_W] == tag) queue_names = 1'b1;
    end
  endfunction

  // HANDSHAKE
  // Values of the cycle before are kept in flops of this checker, which
  // the simulator samples at the same edge as the flops of the design.
  logic ready_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_prev <= 1'b0;
    else ready_prev <= wb_ready;
  end

  a_no_accept_when_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !ready_prev |-> wb_wb1_valid == '0);

  // QUEUE CAPACITY
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(enq_wb1) <= $countones(~q_valid));

  // The ready rule takes the occupancy from the enqueued results
  a_count_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> $countones(
      q_valid
  ) == $past(
      q_count_next
  ));

  // ONE ENTRY PER TAG
  genvar first, second;
  generate
    for (first = 0; first < WQ_ENTRIES; first++) begin : g_pair
      for (second = first + 1; second < WQ_ENTRIES; second++) begin : g_other
        a_queue_tag_unique :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(q_valid[first] && q_valid[second] &&
              q_tag[first*TAG_W+:TAG_W] == q_tag[second*TAG_W+:TAG_W]));
      end
    end
  endgenerate

  // BANK WRITES
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      logic [3:0] writes;

      // Count the sources that claim this bank, before the port muxes
      always_comb begin
        writes = '0;
        for (int result = 0; result < WB_PORTS; result++) begin
          if (write_wb1[result] && wb_wb1_tag[result*TAG_W+TAG_W-1-:BANK_W] == bank) writes++;
        end
        for (int entry = 0; entry < WQ_ENTRIES; entry++) begin
          if (q_drain[entry] && q_tag[entry*TAG_W+TAG_W-1-:BANK_W] == bank) writes++;
        end
      end

      a_two_writes_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n) writes <= WR_PORTS);

      a_write_needs_wr_ok :
      assert property (@(posedge clk) disable iff (!rst_n)
          (|wb_wr_en[bank*WR_PORTS+:WR_PORTS]) |-> pm_bank_wr_ok[bank]);

      a_ports_distinct_entries :
      assert property (@(posedge clk) disable iff (!rst_n)
          wb_wr_en[bank*WR_PORTS] && wb_wr_en[bank*WR_PORTS+1] |->
          wb_wr_entry[bank*WR_PORTS*ENTRY_W+:ENTRY_W] !=
          wb_wr_entry[(bank*WR_PORTS+1)*ENTRY_W+:ENTRY_W]);

      // The ready rule holds a closing bank as unwritable for two cycles
      logic [1:0] closing_prev;
      logic wr_ok_prev;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          closing_prev <= 2'b00;
          wr_ok_prev   <= 1'b0;
        end else begin
          closing_prev <= {closing_prev[0], pm_bank_closing[bank]};
          wr_ok_prev   <= pm_bank_wr_ok[bank];
        end
      end

      a_closing_before_wr_ok_falls :
      assume property (@(posedge clk) disable iff (!rst_n)
          wr_ok_prev && !pm_bank_wr_ok[bank] |-> closing_prev == 2'b11);
    end
  endgenerate

  // NOTHING LOST
  // Function results are computed in always_comb first, which also sees the
  // signals that a function reads outside its arguments, and every
  // assertion below works on values sampled at the clock edge.
  genvar lane;
  generate
    for (lane = 0; lane < WB_PORTS; lane++) begin : g_result
      wire [TAG_W-1:0] tag_bus = wb_tag[lane*TAG_W+:TAG_W];
      wire [TAG_W-1:0] tag_wb1 = wb_wb1_tag[lane*TAG_W+:TAG_W];
      wire [DATA_W-1:0] data_wb1 = wb_wb1_data[lane*DATA_W+:DATA_W];
      logic freed_wb1;
      always_comb freed_wb1 = tag_freed(tag_wb1);
      wire  live_wb1 = wb_wb1_valid[lane] && !freed_wb1;
      logic written_wb1;
      always_comb written_wb1 = port_writes(tag_wb1, data_wb1);
      logic [TAG_W-1:0] tag_prev;
      logic [DATA_W-1:0] data_prev;
      logic held_prev;
      always_comb held_prev = queue_holds(tag_prev, data_prev);
      logic named_prev;
      always_comb named_prev = queue_names(tag_prev);

      always_ff @(posedge clk) begin
        tag_prev  <= tag_wb1;
        data_prev <= data_wb1;
      end

      logic accept_prev;
      logic [TAG_W-1:0] tag_bus_prev;
      logic [DATA_W-1:0] data_bus_prev;
      logic lost_prev;
      logic freed_wb1_prev;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          accept_prev <= 1'b0;
          lost_prev <= 1'b0;
          freed_wb1_prev <= 1'b0;
        end else begin
          accept_prev <= wb_valid[lane] && wb_ready && tag_bus != ZERO_TAG;
          lost_prev <= live_wb1 && !written_wb1;
          freed_wb1_prev <= wb_wb1_valid[lane] && freed_wb1;
        end
      end

      always_ff @(posedge clk) begin
        tag_bus_prev  <= tag_bus;
        data_bus_prev <= wb_data[lane*DATA_W+:DATA_W];
      end

      a_accept_reaches_wb1 :
      assert property (@(posedge clk) disable iff (!rst_n)
          accept_prev |-> wb_wb1_valid[lane] && tag_wb1 == tag_bus_prev && data_wb1 == data_bus_prev);

      a_wb1_never_zero_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
          wb_wb1_valid[lane] |-> tag_wb1 != ZERO_TAG);

      a_wb1_in_bank_or_queue :
      assert property (@(posedge clk) disable iff (!rst_n) lost_prev |-> held_prev);

      a_freed_wb1_not_queued :
      assert property (@(posedge clk) disable iff (!rst_n) freed_wb1_prev |-> !named_prev);

      // A result written from WB1 is not also queued, so it reaches its bank
      // once. A second lane with the same tag is a protocol error and is left out.
      logic sole_wb1;

      always_comb begin
        sole_wb1 = 1'b1;
        for (int other = 0; other < WB_PORTS; other++) begin
          if (other != lane && wb_wb1_valid[other] && wb_wb1_tag[other*TAG_W+:TAG_W] == tag_wb1)
            sole_wb1 = 1'b0;
        end
      end

      logic written_prev;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) written_prev <= 1'b0;
        else written_prev <= write_wb1[lane] && sole_wb1;
      end

      a_written_not_queued :
      assert property (@(posedge clk) disable iff (!rst_n) written_prev |-> !named_prev);
    end
  endgenerate

  genvar slot;
  generate
    for (slot = 0; slot < WQ_ENTRIES; slot++) begin : g_entry
      wire [TAG_W-1:0] tag_q = q_tag[slot*TAG_W+:TAG_W];
      wire [DATA_W-1:0] data_q = q_data[slot*DATA_W+:DATA_W];
      logic freed_q;
      always_comb freed_q = tag_freed(tag_q);
      logic written_q;
      always_comb written_q = port_writes(tag_q, data_q);
      logic newer;

      always_comb begin
        newer = 1'b0;
        for (int result = 0; result < WB_PORTS; result++) begin
          if (wb_wb1_valid[result] && wb_wb1_tag[result*TAG_W+:TAG_W] == tag_q) newer = 1'b1;
        end
      end

      logic kept_prev;
      logic [TAG_W-1:0] tag_q_prev;
      logic [DATA_W-1:0] data_q_prev;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) kept_prev <= 1'b0;
        else kept_prev <= q_valid[slot] && !freed_q && !newer && !written_q;
      end

      always_ff @(posedge clk) begin
        tag_q_prev  <= tag_q;
        data_q_prev <= data_q;
      end

      a_queue_entry_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          kept_prev |-> q_valid[slot] && tag_q == tag_q_prev && data_q == data_q_prev);

      // A free lets a drain of its own cycle go ahead and then drops the entry
      a_queue_entry_freed :
      assert property (@(posedge clk) disable iff (!rst_n) q_valid[slot] && freed_q |=> !q_valid[slot]);

      // A drained entry leaves the queue, so it is written once
      a_drained_entry_leaves :
      assert property (@(posedge clk) disable iff (!rst_n) q_drain[slot] |=> !q_valid[slot]);
    end
  endgenerate

  // QUEUE LOOKUP
  // Concurrent forms of the queue lookup checks of the writeback proof. A
  // lookup hits exactly when the queue holds the tag, returns that entry's
  // value, and misses a tag freed in the cycle before.
  localparam OPNDS = IS_FP ? FP_RD_SLOTS * FP_RD_OPS : INT_RD_SLOTS * INT_RD_OPS;

  input [OPNDS*TAG_W-1:0] ra_wq_tag;
  input [OPNDS-1:0] wb_wq_hit;
  input [OPNDS*DATA_W-1:0] wb_wq_data;

  logic [TAG_SPACE-1:0] freed_set;
  logic [TAG_SPACE-1:0] freed_set_prev;

  always_comb begin
    freed_set = '0;
    for (int rl = 0; rl < RL_SLOTS; rl++) begin
      if (al_free_valid[rl]) freed_set[al_free_tag[rl*TAG_W+:TAG_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) freed_set_prev <= '0;
    else freed_set_prev <= freed_set;
  end

  genvar operand;
  generate
    for (operand = 0; operand < OPNDS; operand++) begin : g_lookup
      wire [TAG_W-1:0] tag_rd = ra_wq_tag[operand*TAG_W+:TAG_W];
      logic named_rd;
      always_comb named_rd = queue_names(tag_rd);
      logic held_rd;
      always_comb held_rd = queue_holds(tag_rd, wb_wq_data[operand*DATA_W+:DATA_W]);

      a_lookup_hit :
      assert property (@(posedge clk) disable iff (!rst_n) wb_wq_hit[operand] == named_rd);

      a_lookup_data :
      assert property (@(posedge clk) disable iff (!rst_n) wb_wq_hit[operand] |-> held_rd);

      a_lookup_freed_miss :
      assert property (@(posedge clk) disable iff (!rst_n) freed_set_prev[tag_rd] |-> !wb_wq_hit[operand]);
    end
  endgenerate

endmodule
