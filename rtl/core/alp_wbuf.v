// Writeback buffer of one register class.
module alp_wbuf (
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
    ra_wq_tag,
    wb_wq_hit,
    wb_wq_data,
    al_free_valid,
    al_free_tag,
    al_bank_awaiting,
    pm_bank_wr_ok,
    pm_bank_closing,
    wb_bank_req
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam OPNDS = IS_FP ? FP_RD_SLOTS * FP_RD_OPS : INT_RD_SLOTS * INT_RD_OPS;
  localparam RANK_W = $clog2(WB_PORTS + 1);  // results of one batch
  localparam SLOT_W = $clog2(WQ_ENTRIES);  // queue entries of one bank
  localparam AWAIT_W = OCC_W + BANK_W;  // sum over all banks
  localparam NEED_W = WQ_CNT_W + 2;  // queue plus two batches
  localparam [RANK_W-1:0] PORT_LIMIT = WR_PORTS[RANK_W-1:0];
  localparam [RANK_W-1:0] BATCH_OVER_MIN = WB_PORTS[RANK_W-1:0] - PORT_LIMIT;
  localparam [AWAIT_W-1:0] AWAIT_MIN = {{(AWAIT_W - RANK_W) {1'b0}}, BATCH_OVER_MIN};
  localparam [NEED_W-1:0] QUEUE_SIZE = WQ_ENTRIES;
  localparam OVER_STEPS = WB_PORTS - BATCH_OVER_MIN;  // steps of the worst overflow above its least

  input clk;
  input rst_n;

  // WRITEBACK BUS
  input [WB_PORTS-1:0] wb_valid;
  input [WB_PORTS*TAG_W-1:0] wb_tag;
  input [WB_PORTS*DATA_W-1:0] wb_data;
  output reg wb_ready;

  // WB1 STAGE
  output reg [WB_PORTS-1:0] wb_wb1_valid;
  output reg [WB_PORTS*TAG_W-1:0] wb_wb1_tag;
  output reg [WB_PORTS*DATA_W-1:0] wb_wb1_data;

  // BANK WRITE PORTS
  output reg [NUM_BANKS*WR_PORTS-1:0] wb_wr_en;
  output reg [NUM_BANKS*WR_PORTS*ENTRY_W-1:0] wb_wr_entry;
  output reg [NUM_BANKS*WR_PORTS*DATA_W-1:0] wb_wr_data;

  // QUEUE READ LOOKUP
  input [OPNDS*TAG_W-1:0] ra_wq_tag;
  output [OPNDS-1:0] wb_wq_hit;
  output [OPNDS*DATA_W-1:0] wb_wq_data;

  // ALLOCATOR AND POWER
  input [RL_SLOTS-1:0] al_free_valid;
  input [RL_SLOTS*TAG_W-1:0] al_free_tag;
  input [NUM_BANKS*OCC_W-1:0] al_bank_awaiting;
  input [NUM_BANKS-1:0] pm_bank_wr_ok;
  input [NUM_BANKS-1:0] pm_bank_closing;
  output reg [NUM_BANKS-1:0] wb_bank_req;

  integer result;
  integer other;
  integer entry;
  integer bank;
  integer port;
  integer step;

  // ACCEPT
  // The zero register has no bank, so a result for it is taken off the bus
  // and dropped.
  reg [WB_PORTS-1:0] acc_valid;

  always @* begin
    for (result = 0; result < WB_PORTS; result = result + 1) begin
      acc_valid[result] = wb_valid[result] && wb_ready && wb_tag[result*TAG_W+:TAG_W] != ZERO_TAG;
    end
  end

  // BUS RANKS
  // Rank of each accepted result among the earlier results of its bank, for
  // the ready rule and for the write port it takes in WB1
  reg [WB_PORTS*RANK_W-1:0] acc_rank;
  reg [WB_PORTS*NUM_BANKS*WR_PORTS-1:0] acc_port;  // one-hot bank port of each result
  reg [NUM_BANKS*WR_PORTS-1:0] acc_used;

  always @* begin
    for (result = 0; result < WB_PORTS; result = result + 1) begin
      acc_rank[result*RANK_W+:RANK_W] = {RANK_W{1'b0}};
      for (other = 0; other < result; other = other + 1) begin
        if (acc_valid[other] &&
            wb_tag[other*TAG_W+ENTRY_W+:BANK_W] == wb_tag[result*TAG_W+ENTRY_W+:BANK_W]) begin
          acc_rank[result*RANK_W+:RANK_W] = acc_rank[result*RANK_W+:RANK_W] + 1'b1;
        end
      end
    end

    acc_used = {NUM_BANKS * WR_PORTS{1'b0}};
    for (result = 0; result < WB_PORTS; result = result + 1) begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        for (port = 0; port < WR_PORTS; port = port + 1) begin
          acc_port[(result*NUM_BANKS+bank)*WR_PORTS+port] = acc_valid[result] &&
              wb_tag[result*TAG_W+ENTRY_W+:BANK_W] == bank[BANK_W-1:0] &&
              acc_rank[result*RANK_W+:RANK_W] == port[RANK_W-1:0];
          acc_used[bank*WR_PORTS+port] = acc_used[bank*WR_PORTS+port] ||
              acc_port[(result*NUM_BANKS+bank)*WR_PORTS+port];
        end
      end
    end
  end

  // WB1 REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_wb1_valid <= {WB_PORTS{1'b0}};
    end else begin
      wb_wb1_valid <= acc_valid;
    end
  end

  always @(posedge clk) begin
    for (result = 0; result < WB_PORTS; result = result + 1) begin
      if (acc_valid[result]) begin
        wb_wb1_tag[result*TAG_W+:TAG_W] <= wb_tag[result*TAG_W+:TAG_W];
        wb_wb1_data[result*DATA_W+:DATA_W] <= wb_data[result*DATA_W+:DATA_W];
      end
    end
  end

  // PORT ASSIGNMENT
  // New results take the write ports of their bank in port order, and queue
  // drains take what is left. A batch then overflows by the same amount
  // whatever the queue holds, which the ready rule relies on. The port of
  // each result is decided from the bus ranks of the ready rule and
  // registered with WB1, so WB1 only meets it with the bank write enables.
  // A free does not cancel a write: the freed register is reallocated no
  // earlier than two cycles later and written by its new producer later
  // still.
  reg [WB_PORTS*NUM_BANKS*WR_PORTS-1:0] wb_port_wb1_q;
  reg [NUM_BANKS*WR_PORTS-1:0] wb_used_wb1_q;  // ports taken by new results, in port order

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_port_wb1_q <= {WB_PORTS * NUM_BANKS * WR_PORTS{1'b0}};
      wb_used_wb1_q <= {NUM_BANKS * WR_PORTS{1'b0}};
    end else begin
      wb_port_wb1_q <= acc_port;
      wb_used_wb1_q <= acc_used;
    end
  end

  reg [WB_PORTS-1:0] write_wb1;
  reg [WB_PORTS-1:0] enq_wb1;
  reg [NUM_BANKS*WR_PORTS-1:0] used_wb1;
  reg [NUM_BANKS*WR_PORTS-1:0] port_ok;  // bank of the port can be written

  always @* begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      for (port = 0; port < WR_PORTS; port = port + 1) begin
        port_ok[bank*WR_PORTS+port] = pm_bank_wr_ok[bank];
      end
    end

    for (result = 0; result < WB_PORTS; result = result + 1) begin
      write_wb1[result] = |(wb_port_wb1_q[result*NUM_BANKS*WR_PORTS+:NUM_BANKS*WR_PORTS] & port_ok);
      enq_wb1[result] = wb_wb1_valid[result] && !write_wb1[result];
    end

    used_wb1 = wb_used_wb1_q & port_ok;
  end

  // QUEUE
  wire [WQ_ENTRIES-1:0] q_valid;
  wire [WQ_ENTRIES*TAG_W-1:0] q_tag;
  wire [WQ_ENTRIES*DATA_W-1:0] q_data;
  wire [WQ_ENTRIES-1:0] q_drop;
  wire [WQ_CNT_W-1:0] q_count_next;
  reg [WQ_ENTRIES-1:0] q_drain;

  alp_wbuf_queue #(
      .IS_FP(IS_FP)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .wb_new_valid   (wb_wb1_valid),
      .wb_new_tag     (wb_wb1_tag),
      .wb_new_data    (wb_wb1_data),
      .wb_enq         (enq_wb1),
      .wb_drain       (q_drain),
      .al_free_valid  (al_free_valid),
      .al_free_tag    (al_free_tag),
      .ra_wq_tag      (ra_wq_tag),
      .wb_wq_hit      (wb_wq_hit),
      .wb_wq_data     (wb_wq_data),
      .wb_q_valid     (q_valid),
      .wb_q_tag       (q_tag),
      .wb_q_data      (q_data),
      .wb_q_drop      (q_drop),
      .wb_q_count_next(q_count_next)
  );

  // QUEUE DRAIN
  // The k-th ready entry of a bank takes port k plus the ports used by new
  // results. The used ports form a prefix, so each port choice is a match of
  // the entry's rank against one prefix length, with no adder in the way.
  reg [WQ_ENTRIES*BANK_W-1:0] q_bank;
  reg [WQ_ENTRIES-1:0] q_ready;  // may drain this cycle
  reg [WQ_ENTRIES*SLOT_W-1:0] q_rank;
  reg [WQ_ENTRIES*WR_PORTS-1:0] q_sel;  // drains through this port
  reg [WR_PORTS+1:0] used_ext;  // used ports with a used port below and a free one above
  reg [WR_PORTS:0] used_len;  // one-hot count of used ports

  always @* begin
    for (entry = 0; entry < WQ_ENTRIES; entry = entry + 1) begin
      q_bank[entry*BANK_W+:BANK_W] = q_tag[entry*TAG_W+ENTRY_W+:BANK_W];
      q_ready[entry] = q_valid[entry] && !q_drop[entry] && pm_bank_wr_ok[q_bank[entry*BANK_W+:BANK_W]];
    end

    for (entry = 0; entry < WQ_ENTRIES; entry = entry + 1) begin
      q_rank[entry*SLOT_W+:SLOT_W] = {SLOT_W{1'b0}};
      for (other = 0; other < entry; other = other + 1) begin
        if (q_ready[other] && q_bank[other*BANK_W+:BANK_W] == q_bank[entry*BANK_W+:BANK_W]) begin
          q_rank[entry*SLOT_W+:SLOT_W] = q_rank[entry*SLOT_W+:SLOT_W] + 1'b1;
        end
      end

      used_ext = {1'b0, used_wb1[q_bank[entry*BANK_W+:BANK_W]*WR_PORTS+:WR_PORTS], 1'b1};
      for (port = 0; port <= WR_PORTS; port = port + 1) begin
        used_len[port] = used_ext[port] && !used_ext[port+1];
      end

      q_drain[entry] = 1'b0;
      for (port = 0; port < WR_PORTS; port = port + 1) begin
        q_sel[entry*WR_PORTS+port] = 1'b0;
        for (other = 0; other <= port; other = other + 1) begin
          if (used_len[other] && q_rank[entry*SLOT_W+:SLOT_W] == port[SLOT_W-1:0] - other[SLOT_W-1:0]) begin
            q_sel[entry*WR_PORTS+port] = q_ready[entry];
          end
        end
        q_drain[entry] = q_drain[entry] || q_sel[entry*WR_PORTS+port];
      end
    end
  end

  // BANK WRITE PORTS
  // The entry and data of a new result do not wait for the bank write
  // enable, which only gates the port enable. A bank that cannot be written
  // takes no drain either, so its ports carry nothing else.
  always @* begin
    wb_wr_en = used_wb1;
    wb_wr_entry = {NUM_BANKS * WR_PORTS * ENTRY_W{1'b0}};
    wb_wr_data = {NUM_BANKS * WR_PORTS * DATA_W{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      for (port = 0; port < WR_PORTS; port = port + 1) begin
        for (result = 0; result < WB_PORTS; result = result + 1) begin
          if (wb_port_wb1_q[(result*NUM_BANKS+bank)*WR_PORTS+port]) begin
            wb_wr_entry[(bank*WR_PORTS+port)*ENTRY_W+:ENTRY_W] =
                wb_wr_entry[(bank*WR_PORTS+port)*ENTRY_W+:ENTRY_W] |
                wb_wb1_tag[result*TAG_W+:ENTRY_W];
            wb_wr_data[(bank*WR_PORTS+port)*DATA_W+:DATA_W] =
                wb_wr_data[(bank*WR_PORTS+port)*DATA_W+:DATA_W] |
                wb_wb1_data[result*DATA_W+:DATA_W];
          end
        end
        for (entry = 0; entry < WQ_ENTRIES; entry = entry + 1) begin
          if (q_sel[entry*WR_PORTS+port] && q_bank[entry*BANK_W+:BANK_W] == bank[BANK_W-1:0]) begin
            wb_wr_en[bank*WR_PORTS+port] = 1'b1;
            wb_wr_entry[(bank*WR_PORTS+port)*ENTRY_W+:ENTRY_W] =
                wb_wr_entry[(bank*WR_PORTS+port)*ENTRY_W+:ENTRY_W] |
                q_tag[entry*TAG_W+:ENTRY_W];
            wb_wr_data[(bank*WR_PORTS+port)*DATA_W+:DATA_W] =
                wb_wr_data[(bank*WR_PORTS+port)*DATA_W+:DATA_W] |
                q_data[entry*DATA_W+:DATA_W];
          end
        end
      end
    end
  end

  // BANK REQUESTS
  always @* begin
    wb_bank_req = {NUM_BANKS{1'b0}};
    for (entry = 0; entry < WQ_ENTRIES; entry = entry + 1) begin
      if (q_valid[entry]) begin
        wb_bank_req[q_bank[entry*BANK_W+:BANK_W]] = 1'b1;
      end
    end
  end

  // READY RULE
  // A bank that is closing may stop taking writes before the batches now in
  // flight reach WB1, so it counts as unwritable here.
  wire [NUM_BANKS-1:0] bank_safe = pm_bank_wr_ok & ~pm_bank_closing;
  reg [RANK_W-1:0] acc_over;  // exact overflow of this batch
  reg [AWAIT_W-1:0] await_unsafe;
  reg [NEED_W-1:0] step_need;  // overflow of this batch and the next, at one step
  reg [NEED_W-1:0] step_room;
  reg step_fits;
  reg ready_next;

  always @* begin
    acc_over = {RANK_W{1'b0}};
    for (result = 0; result < WB_PORTS; result = result + 1) begin
      if (acc_valid[result] && (!bank_safe[wb_tag[result*TAG_W+ENTRY_W+:BANK_W]] ||
                                acc_rank[result*RANK_W+:RANK_W] >= PORT_LIMIT)) begin
        acc_over = acc_over + 1'b1;
      end
    end

    await_unsafe = {AWAIT_W{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (!bank_safe[bank]) begin
        await_unsafe = await_unsafe + {{(AWAIT_W - OCC_W) {1'b0}}, al_bank_awaiting[bank*OCC_W+:OCC_W]};
      end
    end

    // The worst overflow of a full batch runs from BATCH_OVER_MIN to
    // WB_PORTS, so the rule is evaluated for each of those steps and the
    // awaiting sum only picks the steps that apply. The queue count settles
    // last, after the frees and the port assignment, so each step takes the
    // batches off the queue size first and the count meets one comparator.
    ready_next = 1'b1;
    for (step = 0; step <= OVER_STEPS; step = step + 1) begin
      step_need = {{(NEED_W - RANK_W) {1'b0}}, acc_over} + {{(NEED_W - RANK_W) {1'b0}}, BATCH_OVER_MIN} +
          step[NEED_W-1:0];
      step_room = QUEUE_SIZE - step_need;
      step_fits = step_need <= QUEUE_SIZE && {{(NEED_W - WQ_CNT_W) {1'b0}}, q_count_next} <= step_room;
      if (step == 0 || await_unsafe >= AWAIT_MIN + step[AWAIT_W-1:0]) begin
        ready_next = ready_next && step_fits;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_ready <= 1'b0;
    end else begin
      wb_ready <= ready_next;
    end
  end

endmodule
