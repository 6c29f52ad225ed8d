// Proof wrapper of the writeback buffer with one tracked result.
module alp_wbuf_formal (
    clk,
    wb_valid,
    wb_tag,
    wb_data,
    ra_wq_tag,
    al_free_valid,
    al_free_tag,
    al_bank_awaiting,
    pm_bank_wr_ok,
    pm_bank_closing,
    track_arm
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam BANK_REGS = IS_FP ? FP_BANK_REGS : INT_BANK_REGS;
  localparam OPNDS = IS_FP ? FP_RD_SLOTS * FP_RD_OPS : INT_RD_SLOTS * INT_RD_OPS;
  localparam WR_SLOTS = NUM_BANKS * WR_PORTS;
  // The data path is a set of equal bit slices, so a slice of the value is
  // checked and the rest falls out of the proof.
  localparam CHECK_W = 4;

  input clk;
  input [WB_PORTS-1:0] wb_valid;
  input [WB_PORTS*TAG_W-1:0] wb_tag;
  input [WB_PORTS*DATA_W-1:0] wb_data;
  input [OPNDS*TAG_W-1:0] ra_wq_tag;
  input [RL_SLOTS-1:0] al_free_valid;
  input [RL_SLOTS*TAG_W-1:0] al_free_tag;
  input [NUM_BANKS*OCC_W-1:0] al_bank_awaiting;
  input [NUM_BANKS-1:0] pm_bank_wr_ok;
  input [NUM_BANKS-1:0] pm_bank_closing;
  input track_arm;  // the result accepted with this high is tracked

  // RESET
  // Reset is held in the first cycle only. Data flops of the unit start from
  // any value.
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  wire rst_n = !init;

  // UNIT
  wire wb_ready;
  wire [WB_PORTS-1:0] wb_wb1_valid;
  wire [WB_PORTS*TAG_W-1:0] wb_wb1_tag;
  wire [WB_PORTS*DATA_W-1:0] wb_wb1_data;
  wire [WR_SLOTS-1:0] wb_wr_en;
  wire [WR_SLOTS*ENTRY_W-1:0] wb_wr_entry;
  wire [WR_SLOTS*DATA_W-1:0] wb_wr_data;
  wire [OPNDS-1:0] wb_wq_hit;
  wire [OPNDS*DATA_W-1:0] wb_wq_data;
  wire [NUM_BANKS-1:0] wb_bank_req;

  alp_wbuf #(
      .IS_FP(IS_FP)
  ) u_wbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .wb_valid        (wb_valid),
      .wb_tag          (wb_tag),
      .wb_data         (wb_data),
      .wb_ready        (wb_ready),
      .wb_wb1_valid    (wb_wb1_valid),
      .wb_wb1_tag      (wb_wb1_tag),
      .wb_wb1_data     (wb_wb1_data),
      .wb_wr_en        (wb_wr_en),
      .wb_wr_entry     (wb_wr_entry),
      .wb_wr_data      (wb_wr_data),
      .ra_wq_tag       (ra_wq_tag),
      .wb_wq_hit       (wb_wq_hit),
      .wb_wq_data      (wb_wq_data),
      .al_free_valid   (al_free_valid),
      .al_free_tag     (al_free_tag),
      .al_bank_awaiting(al_bank_awaiting),
      .pm_bank_wr_ok   (pm_bank_wr_ok),
      .pm_bank_closing (pm_bank_closing),
      .wb_bank_req     (wb_bank_req)
  );

  // TRACKED TAG
  // A flop that keeps its value and has no reset holds an arbitrary constant
  logic [TAG_W-1:0] track_tag;

  always_ff @(posedge clk) track_tag <= track_tag;

  wire [BANK_W-1:0] track_bank = track_tag[TAG_W-1-:BANK_W];
  wire [ENTRY_W-1:0] track_entry = track_tag[ENTRY_W-1:0];

  always_comb begin
    assume (track_tag != ZERO_TAG);
    assume (int'(track_entry) < BANK_REGS);
  end

  // The tracked tag is looked up in the queue on the first lookup port
  always_comb assume (ra_wq_tag[TAG_W-1:0] == track_tag);

  // BUS, FREE AND POWER EVENTS
  logic track_freed;
  logic [WB_PORTS-1:0] track_on_bus;
  logic [WB_PORTS-1:0] accepted;
  logic [NUM_BANKS*4-1:0] accepted_per_bank;

  always_comb begin
    track_freed = 1'b0;
    for (int slot = 0; slot < RL_SLOTS; slot++) begin
      if (al_free_valid[slot] && al_free_tag[slot*TAG_W+:TAG_W] == track_tag) track_freed = 1'b1;
    end
    accepted_per_bank = '0;
    for (int lane = 0; lane < WB_PORTS; lane++) begin
      track_on_bus[lane] = wb_valid[lane] && wb_tag[lane*TAG_W+:TAG_W] == track_tag;
      accepted[lane] = wb_valid[lane] && wb_ready && wb_tag[lane*TAG_W+:TAG_W] != ZERO_TAG;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (accepted[lane] && int'(wb_tag[lane*TAG_W+ENTRY_W+:BANK_W]) == bank) begin
          accepted_per_bank[bank*4+:4] = accepted_per_bank[bank*4+:4] + 4'd1;
        end
      end
    end
  end

  // WRITES OF THE TRACKED REGISTER
  logic [1:0] track_writes;
  logic track_write_bad_data;
  logic [CHECK_W-1:0] track_data;

  always_comb begin
    track_writes = '0;
    track_write_bad_data = 1'b0;
    for (int slot = 0; slot < WR_SLOTS; slot++) begin
      if (wb_wr_en[slot] && slot / WR_PORTS == int'(track_bank) &&
          wb_wr_entry[slot*ENTRY_W+:ENTRY_W] == track_entry) begin
        track_writes = track_writes + 2'd1;
        if (wb_wr_data[slot*DATA_W+:CHECK_W] != track_data) track_write_bad_data = 1'b1;
      end
    end
  end

  // INPUT CONTRACT
  // One result per register and allocation: a lane never repeats a tag of
  // its batch, and the tracked tag gets no second result before it is freed.
  // A result is never presented after its register is released, and the free
  // follows the release, so a free never meets its result on the bus.
  logic track_outstanding;
  logic [NUM_BANKS*OCC_W-1:0] awaiting_prev;
  logic [NUM_BANKS-1:0] wr_ok_prev;
  logic [NUM_BANKS*2-1:0] closing_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_outstanding <= 1'b0;
      awaiting_prev <= '0;
      wr_ok_prev <= '0;
      closing_prev <= '0;
    end else begin
      track_outstanding <= (track_outstanding || (|(track_on_bus & accepted))) && !track_freed;
      awaiting_prev <= al_bank_awaiting;
      wr_ok_prev <= pm_bank_wr_ok;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        closing_prev[bank*2+:2] <= {closing_prev[bank*2], pm_bank_closing[bank]};
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < WB_PORTS; lane++) begin
      for (int other = 0; other < lane; other++) begin
        assume (!(wb_valid[lane] && wb_valid[other] && wb_tag[lane*TAG_W+:TAG_W] != ZERO_TAG &&
                  wb_tag[lane*TAG_W+:TAG_W] == wb_tag[other*TAG_W+:TAG_W]));
      end
    end
    assume (!(track_outstanding && (|track_on_bus)));
    assume (!(track_freed && (|(track_on_bus & accepted))));
  end

  // Results arrive only for registers counted as awaiting in the cycle
  // before, and the closing flag leads the fall of write enable by two cycles.
  always_comb begin
    if (rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        assume (int'(accepted_per_bank[bank*4+:4]) <= int'(awaiting_prev[bank*OCC_W+:OCC_W]));
        assume (!(wr_ok_prev[bank] && !pm_bank_wr_ok[bank]) || closing_prev[bank*2+:2] == 2'b11);
      end
    end
  end

  // TRACKER
  localparam [1:0] TRACK_IDLE = 2'd0;
  localparam [1:0] TRACK_WB1 = 2'd1;
  localparam [1:0] TRACK_HELD = 2'd2;
  localparam [1:0] TRACK_DONE = 2'd3;

  logic [1:0] track_state;
  logic track_start;

  always_comb track_start = track_arm && (|(track_on_bus & accepted));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_state <= TRACK_IDLE;
    end else begin
      case (track_state)
        TRACK_IDLE: if (track_start) track_state <= TRACK_WB1;
        TRACK_WB1, TRACK_HELD: begin
          if (track_freed) track_state <= TRACK_IDLE;
          else if (track_writes != 2'd0) track_state <= TRACK_DONE;
          else track_state <= TRACK_HELD;
        end
        default: if (track_freed) track_state <= TRACK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (track_state == TRACK_IDLE && track_start) begin
      for (int lane = 0; lane < WB_PORTS; lane++) begin
        if (track_on_bus[lane]) track_data <= wb_data[lane*DATA_W+:CHECK_W];
      end
    end
  end

  logic track_in_wb1;

  always_comb begin
    track_in_wb1 = 1'b0;
    for (int lane = 0; lane < WB_PORTS; lane++) begin
      if (wb_wb1_valid[lane] && wb_wb1_tag[lane*TAG_W+:TAG_W] == track_tag &&
          wb_wb1_data[lane*DATA_W+:CHECK_W] == track_data) begin
        track_in_wb1 = 1'b1;
      end
    end
  end

  logic freed_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) freed_prev <= 1'b0;
    else freed_prev <= track_freed && track_state != TRACK_IDLE;
  end

  // NOTHING LOST OR DUPLICATED
  // The accepted result sits in WB1 in the next cycle, and from then on it
  // is in the queue until one write port takes it to its bank, unless its
  // tag is freed first. A write in the cycle of the free still goes ahead.
  a_track_in_wb1 :
  assert property (@(posedge clk) !rst_n || track_state != TRACK_WB1 || track_in_wb1);

  a_track_in_queue :
  assert property (@(posedge clk) !rst_n || track_state != TRACK_HELD ||
                   (wb_wq_hit[0] && wb_wq_data[CHECK_W-1:0] == track_data));

  a_track_written_once :
  assert property (@(posedge clk) !rst_n || track_writes <= 2'd1);

  a_track_write_data :
  assert property (@(posedge clk) !rst_n || !(track_state == TRACK_WB1 || track_state == TRACK_HELD) ||
                   track_writes == 2'd0 || !track_write_bad_data);

  a_track_no_second_write :
  assert property (@(posedge clk) !rst_n || track_state != TRACK_DONE || track_writes == 2'd0);

  a_track_freed_not_written :
  assert property (@(posedge clk) !rst_n || !freed_prev || track_writes == 2'd0);

  a_track_freed_not_queued :
  assert property (@(posedge clk) !rst_n || !freed_prev || !wb_wq_hit[0]);

  // TRACKER CONSISTENCY
  // These hold the relation between the tracker and the unit state, which
  // makes the checks above inductive.
  logic [3:0] queue_track_entries;
  logic wb1_has_track;

  always_comb begin
    queue_track_entries = '0;
    for (int entry = 0; entry < WQ_ENTRIES; entry++) begin
      if (u_wbuf.q_valid[entry] && u_wbuf.q_tag[entry*TAG_W+:TAG_W] == track_tag) begin
        queue_track_entries = queue_track_entries + 4'd1;
      end
    end
    wb1_has_track = 1'b0;
    for (int lane = 0; lane < WB_PORTS; lane++) begin
      if (wb_wb1_valid[lane] && wb_wb1_tag[lane*TAG_W+:TAG_W] == track_tag) wb1_has_track = 1'b1;
    end
  end

  a_track_outstanding :
  assert property (@(posedge clk) !rst_n || track_state == TRACK_IDLE || track_outstanding);

  a_track_queue_unique :
  assert property (@(posedge clk) !rst_n || queue_track_entries <= 4'd1);

  a_track_gone_when_idle :
  assert property (@(posedge clk) !rst_n || track_outstanding || (queue_track_entries == 4'd0 && !wb1_has_track));

  a_track_gone_when_done :
  assert property (@(posedge clk) !rst_n || track_state != TRACK_DONE || (queue_track_entries == 4'd0 && !wb1_has_track));

  a_track_not_in_wb1_when_held :
  assert property (@(posedge clk) !rst_n || track_state != TRACK_HELD || !wb1_has_track);

  // QUEUE CAPACITY
  logic [3:0] enq_count;
  logic [3:0] empty_count;

  always_comb begin
    enq_count = '0;
    empty_count = '0;
    for (int lane = 0; lane < WB_PORTS; lane++) enq_count = enq_count + {3'd0, u_wbuf.enq_wb1[lane]};
    for (int entry = 0; entry < WQ_ENTRIES; entry++) empty_count = empty_count + {3'd0, !u_wbuf.q_valid[entry]};
  end

  a_queue_no_overflow :
  assert property (@(posedge clk) !rst_n || enq_count <= empty_count);

endmodule
