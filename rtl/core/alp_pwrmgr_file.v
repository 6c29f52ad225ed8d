// Bank power policy and state machines of one register file.
module alp_pwrmgr_file (
    clk,
    rst_n,
    al_bank_live,
    al_bank_awaiting,
    al_offer_bank,
    al_held_bank,
    al_short,
    al_group_cap,
    al_gate_cap,
    al_bank_spare,
    rn_alloc_valid,
    rn_alloc_tag,
    wb_acc_valid,
    wb_acc_tag,
    wb_wb1_valid,
    wb_wb1_tag,
    wb_bank_req,
    wb_wr_en,
    ra_rd_en,
    ra_bank_req,
    pw_switch_ack,
    cs_gate_en,
    cs_ret_en,
    cs_gate_headroom,
    cs_gate_delay,
    cs_ret_idle,
    cs_floor,
    cs_floor_lm,
    pm_stall,
    pw_switch_en,
    pw_iso,
    pw_ret,
    pm_bank_on,
    pm_bank_offer,
    pm_bank_waking,
    pm_bank_rd_ok,
    pm_bank_wr_ok,
    pm_bank_closing,
    pm_bank_state,
    pm_bank_clk_en,
    pm_ev_gated,
    pm_ev_ret,
    pm_ev_wake
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam BANK_REGS = IS_FP ? FP_BANK_REGS : INT_BANK_REGS;
  localparam LIVE_W = OCC_W + THREAD_W;  // live registers of all threads
  localparam FREE_W = TAG_W + 1;  // free registers of the whole file
  localparam ROOM_W = TAG_W + 2;  // headroom plus one bank
  localparam [ROOM_W-1:0] BANK_ROOM = BANK_REGS;
  localparam [LIVE_W-1:0] BANK_SIZE = BANK_REGS;
  localparam [LIVE_W-1:0] ROOMY_LIVE = BANK_REGS - 2;  // most live registers that leave two free
  localparam CAP_SUM_W = FLOOR_W + 2;  // a floor plus two per bank
  localparam RANK_W = BANK_W + 1;  // banks to bring back for a shortfall
  localparam THERM_W = 3 * NUM_BANKS;  // shares of every bank, three at most each
  localparam ALLOC_W = RN_CNT_W;  // allocations on rename's output register

  input clk;
  input rst_n;

  // ALLOCATOR
  input [NUM_BANKS*NUM_THREADS*OCC_W-1:0] al_bank_live;
  input [NUM_BANKS*OCC_W-1:0] al_bank_awaiting;
  input [NUM_BANKS-1:0] al_offer_bank;
  input [NUM_BANKS-1:0] al_held_bank;  // holds a candidate of a renamed group
  input [RN_CNT_W-1:0] al_short;  // registered need of the waiting group less its offer
  // The group capacity is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input [CAP_W-1:0] al_group_cap;
  /* verilator lint_on UNUSEDSIGNAL */
  input [CAP_W-1:0] al_gate_cap;  // capacity left after one more full offer
  input [2*NUM_BANKS-1:0] al_bank_spare;  // each bank's share of al_gate_cap

  // RENAME OUTPUT REGISTER
  input [RN_WIDTH-1:0] rn_alloc_valid;
  input [RN_WIDTH*TAG_W-1:0] rn_alloc_tag;

  // WRITEBACK AND READS
  input [WB_PORTS-1:0] wb_acc_valid;
  input [WB_PORTS*TAG_W-1:0] wb_acc_tag;
  input [WB_PORTS-1:0] wb_wb1_valid;
  input [WB_PORTS*TAG_W-1:0] wb_wb1_tag;
  input [NUM_BANKS-1:0] wb_bank_req;
  input [NUM_BANKS*WR_PORTS-1:0] wb_wr_en;
  input [NUM_BANKS*RD_PORTS-1:0] ra_rd_en;
  input [NUM_BANKS-1:0] ra_bank_req;

  // SWITCHES
  input [NUM_BANKS-1:0] pw_switch_ack;

  // POLICY
  input cs_gate_en;
  input cs_ret_en;
  input [TAG_W:0] cs_gate_headroom;
  input [15:0] cs_gate_delay;
  input [15:0] cs_ret_idle;  // registered threshold
  input [2*FLOOR_W-1:0] cs_floor;  // {wake, gate}
  input [2*FLOOR_W-1:0] cs_floor_lm;
  input [NUM_THREADS-1:0] pm_stall;  // registered long-miss stall

  // OUTPUTS
  output [NUM_BANKS-1:0] pw_switch_en;
  output [NUM_BANKS-1:0] pw_iso;
  output [NUM_BANKS-1:0] pw_ret;
  output [NUM_BANKS-1:0] pm_bank_on;
  output [NUM_BANKS-1:0] pm_bank_offer;
  output [NUM_BANKS-1:0] pm_bank_waking;
  output [NUM_BANKS-1:0] pm_bank_rd_ok;
  output [NUM_BANKS-1:0] pm_bank_wr_ok;
  output [NUM_BANKS-1:0] pm_bank_closing;
  output [NUM_BANKS*3-1:0] pm_bank_state;
  output [NUM_BANKS-1:0] pm_bank_clk_en;
  output reg [EV_W-1:0] pm_ev_gated;
  output reg [EV_W-1:0] pm_ev_ret;
  output reg [EV_W-1:0] pm_ev_wake;

  integer bank;
  integer thread;
  integer other;
  integer port;

  // ACKNOWLEDGE SYNCHRONIZER
  // Reset to high, so a bank never reads a low acknowledge before the
  // switch has really lowered it.
  wire [NUM_BANKS-1:0] ack_sync;

  alp_sync #(
      .WIDTH      (NUM_BANKS),
      .RESET_VALUE({NUM_BANKS{1'b1}})
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (pw_switch_ack),
      .q    (ack_sync)
  );

  // ARRAY WRITES
  // The register file writes its arrays a cycle after the write ports, from
  // a write register of its own. This copy marks the banks written in that
  // cycle, for the clock enables, the idle runs and retention entry.
  // The write enables end in flops of their own, one per port.
  reg  [NUM_BANKS*WR_PORTS-1:0] wr_en_q;
  wire [         NUM_BANKS-1:0] bank_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q <= {(NUM_BANKS * WR_PORTS) {1'b0}};
    end else begin
      wr_en_q <= wb_wr_en;
    end
  end

  genvar gw;
  generate
    for (gw = 0; gw < NUM_BANKS; gw = gw + 1) begin : g_write
      assign bank_write_q[gw] = |wr_en_q[gw*WR_PORTS+:WR_PORTS];
    end
  endgenerate

  // BANK OCCUPANCY
  reg [NUM_BANKS-1:0] bank_empty;
  reg [NUM_BANKS-1:0] bank_owned;  // one stalled thread alone holds live registers
  reg [NUM_BANKS-1:0] bank_access;
  reg [NUM_BANKS*LIVE_W-1:0] bank_total;
  reg thread_live;
  reg others_live;

  always @* begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      bank_empty[bank] = al_bank_awaiting[bank*OCC_W+:OCC_W] == {OCC_W{1'b0}};
      bank_owned[bank] = 1'b0;
      bank_total[bank*LIVE_W+:LIVE_W] = {LIVE_W{1'b0}};
      for (thread = 0; thread < NUM_THREADS; thread = thread + 1) begin
        thread_live = al_bank_live[(bank*NUM_THREADS+thread)*OCC_W+:OCC_W] != {OCC_W{1'b0}};
        bank_empty[bank] = bank_empty[bank] && !thread_live;
        bank_total[bank*LIVE_W+:LIVE_W] = bank_total[bank*LIVE_W+:LIVE_W] +
            {{(LIVE_W - OCC_W) {1'b0}}, al_bank_live[(bank*NUM_THREADS+thread)*OCC_W+:OCC_W]};
        others_live = 1'b0;
        for (other = 0; other < NUM_THREADS; other = other + 1) begin
          if (other != thread && al_bank_live[(bank*NUM_THREADS+other)*OCC_W+:OCC_W] != {OCC_W{1'b0}}) begin
            others_live = 1'b1;
          end
        end
        if (pm_stall[thread] && thread_live && !others_live) begin
          bank_owned[bank] = 1'b1;
        end
      end
      bank_access[bank] = (|ra_rd_en[bank*RD_PORTS+:RD_PORTS]) || bank_write_q[bank];
    end
  end

  // RESULTS IN FLIGHT
  // A result on the bus, in WB1, in the array write register or in the queue
  // holds off an entry. The zero register has a tag in the last bank's range
  // but belongs to no bank.
  reg [NUM_BANKS-1:0] bank_busy;
  reg [NUM_BANKS-1:0] bank_wb1;

  always @* begin
    bank_wb1 = {NUM_BANKS{1'b0}};
    for (port = 0; port < WB_PORTS; port = port + 1) begin
      if (wb_wb1_valid[port]) begin
        bank_wb1[wb_wb1_tag[port*TAG_W+ENTRY_W+:BANK_W]] = 1'b1;
      end
    end
  end

  // QUEUED RESULTS
  // The queue's bank requests end in a flop. The queue takes results only
  // from WB1, so the requests and the WB1 banks of the cycle before cover
  // every bank with a queued result now. A bank that is not writable, as
  // every gated or retained one, sees exactly its queued results.
  reg  [NUM_BANKS-1:0] queue_req_q;
  reg  [NUM_BANKS-1:0] wb1_bank_q;
  wire [NUM_BANKS-1:0] bank_queued = queue_req_q | wb1_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_req_q <= {NUM_BANKS{1'b0}};
      wb1_bank_q  <= {NUM_BANKS{1'b0}};
    end else begin
      queue_req_q <= wb_bank_req;
      wb1_bank_q  <= bank_wb1;
    end
  end

  always @* begin
    bank_busy = bank_queued | bank_wb1 | bank_write_q;
    for (port = 0; port < WB_PORTS; port = port + 1) begin
      if (wb_acc_valid[port] && wb_acc_tag[port*TAG_W+:TAG_W] != ZERO_TAG) begin
        bank_busy[wb_acc_tag[port*TAG_W+ENTRY_W+:BANK_W]] = 1'b1;
      end
    end
  end

  // FREE REGISTERS IN USABLE BANKS
  // Summed over the banks and registered, so the policy sees the free count
  // of the cycle before. A decision holds off the next cycle's gating and
  // ahead-of-demand wakes until the sum has caught up with it.
  // The allocator counts a group's registers live only a cycle after the
  // group is on rename's output register, so the allocations on that register
  // are taken off here.
  reg [FREE_W-1:0] free_sum;
  reg [FREE_W-1:0] free_sum_q;
  reg [ALLOC_W-1:0] alloc_new;
  wire [NUM_BANKS-1:0] bank_usable = pm_bank_offer | pm_bank_waking;
  wire [FREE_W-1:0] alloc_sum = {{(FREE_W - ALLOC_W) {1'b0}}, alloc_new};
  integer slot;

  always @* begin
    free_sum = {FREE_W{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (bank_usable[bank]) begin
        free_sum = free_sum + {{(FREE_W - LIVE_W) {1'b0}}, BANK_SIZE - bank_total[bank*LIVE_W+:LIVE_W]};
      end
    end

    alloc_new = {ALLOC_W{1'b0}};
    for (slot = 0; slot < RN_WIDTH; slot = slot + 1) begin
      if (rn_alloc_valid[slot] && bank_usable[rn_alloc_tag[slot*TAG_W+ENTRY_W+:BANK_W]]) begin
        alloc_new = alloc_new + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_sum_q <= {FREE_W{1'b0}};
    end else if (free_sum > alloc_sum) begin
      free_sum_q <= free_sum - alloc_sum;
    end else begin
      free_sum_q <= {FREE_W{1'b0}};
    end
  end

  // FLOORS IN FORCE
  // The long-miss pair holds while any thread's registered stall is high.
  // Both pairs come from flops of the control block and are selected into
  // flops here, so a switch or a write counts from the next decision.
  reg [FLOOR_W-1:0] floor_gate_q;
  reg [FLOOR_W-1:0] floor_wake_q;
  wire long_miss = |pm_stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_gate_q <= FLOOR_GATE_RESET;
      floor_wake_q <= FLOOR_WAKE_RESET;
    end else if (long_miss) begin
      floor_gate_q <= cs_floor_lm[FLOOR_W-1:0];
      floor_wake_q <= cs_floor_lm[2*FLOOR_W-1:FLOOR_W];
    end else begin
      floor_gate_q <= cs_floor[FLOOR_W-1:0];
      floor_wake_q <= cs_floor[2*FLOOR_W-1:FLOOR_W];
    end
  end

  // HEADROOM AND CAPACITY
  // room_ok[k] tells whether free registers and spare capacity both meet
  // their floors with k more empty banks, each adding a whole bank and two.
  // The threshold is taken a cycle after the register, so the wake decision
  // starts from flops only. The capacity is the one left after one more full
  // offer, because a bank woken now is offered only from the next cycle, to
  // the group after the one the allocator offers to now.
  reg [TAG_W:0] headroom_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headroom_q <= {(TAG_W + 1) {1'b0}};
    end else begin
      headroom_q <= cs_gate_headroom;
    end
  end

  wire [ROOM_W-1:0] free_room = {1'b0, free_sum_q};
  wire [ROOM_W-1:0] headroom = {1'b0, headroom_q};
  wire [CAP_SUM_W-1:0] spare = {{(CAP_SUM_W - CAP_W) {1'b0}}, al_gate_cap};
  wire [CAP_SUM_W-1:0] gate_floor = {2'b00, floor_gate_q};
  wire [CAP_SUM_W-1:0] wake_floor = {2'b00, floor_wake_q};
  wire free_to_gate = free_room >= headroom + BANK_ROOM;
  wire [NUM_BANKS-1:0] spare_to_gate;  // the spare capacity without the bank meets the gating floor
  wire [NUM_BANKS:0] room_ok;

  genvar gk;
  generate
    for (gk = 0; gk < NUM_BANKS; gk = gk + 1) begin : g_spare
      assign spare_to_gate[gk] = spare >= gate_floor + {{(CAP_SUM_W - 2) {1'b0}}, al_bank_spare[gk*2+:2]};
    end
    for (gk = 0; gk <= NUM_BANKS; gk = gk + 1) begin : g_room
      localparam [ROOM_W-1:0] ROOM_ADD = gk * BANK_REGS;
      localparam [CAP_SUM_W-1:0] CAP_ADD = gk * 2;
      assign room_ok[gk] = free_room + ROOM_ADD >= headroom && spare + CAP_ADD >= wake_floor;
    end
  endgenerate

  // SHORTFALL AND READ REQUESTS
  // A replayed read of a bank that is not on is kept until the bank is on,
  // because the issue side may not retry it before the bank's entry ends.
  reg short_served_q;  // a shortfall was answered in the cycle before
  reg [NUM_BANKS-1:0] read_req_q;
  reg hold_q;  // a decision was taken in the cycle before
  wire [NUM_BANKS-1:0] bank_req = read_req_q | ra_bank_req | bank_queued;
  wire short_wait = al_short != {RN_CNT_W{1'b0}};

  // The shortfall of the cycle after a wake was measured before the woken
  // banks were offered, so it is not served twice. Each bank brought back
  // covers two registers.
  wire short_serve = short_wait && !short_served_q;
  wire [RANK_W-1:0] short_banks = {{(RANK_W - RN_CNT_W + 1) {1'b0}}, al_short[RN_CNT_W-1:1]} +
      {{(RANK_W - 1) {1'b0}}, al_short[0]};

  // BANK STATUS
  wire [NUM_BANKS-1:0] gate_ready;
  wire [NUM_BANKS-1:0] ret_ready;
  wire [NUM_BANKS-1:0] bank_gating;
  wire [NUM_BANKS-1:0] bank_gated;
  wire [NUM_BANKS-1:0] bank_retained;
  wire [NUM_BANKS-1:0] bank_ret_closing;  // retention decided, ret not yet high
  wire [NUM_BANKS-1:0] bank_begin;

  // DECISIONS
  reg [NUM_BANKS-1:0] gate_cand;
  reg [NUM_BANKS-1:0] ret_cand;
  reg [NUM_BANKS-1:0] gate_go;
  reg [NUM_BANKS-1:0] ret_go;
  reg [NUM_BANKS-1:0] wake_go;
  reg [NUM_BANKS-1:0] exit_go;
  reg [NUM_BANKS-1:0] abandon;
  reg [NUM_BANKS-1:0] back_go;  // gating and gated banks brought back
  reg [NUM_BANKS-1:0] exit_pick;  // retained banks that cover the rest of a shortfall
  reg [NUM_BANKS-1:0] ret_back;  // banks closing for retention taken back
  reg [NUM_BANKS-1:0] bank_cand;  // retention candidates before the file-wide terms
  reg [NUM_BANKS*THERM_W-1:0] share_upto;  // shares of the candidates up to each bank
  wire [THERM_W-1:0] margin_at;  // one-hot spare capacity above the gating floor
  integer stride;
  wire floor_met = spare >= gate_floor;
  wire [CAP_SUM_W-1:0] ret_margin = spare - gate_floor;

  genvar gm;
  generate
    for (gm = 0; gm < THERM_W; gm = gm + 1) begin : g_margin
      localparam [CAP_SUM_W-1:0] LEVEL = gm;
      assign margin_at[gm] = ret_margin == LEVEL;
    end
  endgenerate
  reg found_gate;
  reg found_exit;
  wire [NUM_BANKS-1:0] bank_taken = al_offer_bank | al_held_bank;
  wire room_wake_en = !hold_q || short_serve;

  // NEEDS AS THERMOMETERS
  // Bit k-1 of a need is set when k banks or more are needed. room_ok only
  // rises with k, so its false entries already form the thermometer of the
  // banks needed ahead of demand. A shortfall needs ceil(s/2) banks.
  wire [NUM_BANKS-1:0] room_need;
  wire [NUM_BANKS-1:0] short_need;
  wire [NUM_BANKS-1:0] back_need = room_need | short_need;  // gating and gated banks to bring back

  genvar gn;
  generate
    for (gn = 0; gn < NUM_BANKS; gn = gn + 1) begin : g_need
      localparam [RANK_W-1:0] LEVEL = gn + 1;
      assign room_need[gn]  = room_wake_en && !room_ok[gn];
      assign short_need[gn] = short_serve && short_banks >= LEVEL;
    end
  endgenerate

  // Retained banks that can give two registers, or one, a cycle late. A
  // retained or closing bank takes no allocation, so its free count only
  // grows in the meantime. A bank closing for retention ranks as a retained
  // one. A full one has nothing to give and is left out of the wake order.
  reg  [NUM_BANKS-1:0] roomy_q;
  reg  [NUM_BANKS-1:0] roomy_next;
  reg  [NUM_BANKS-1:0] some_free_q;
  reg  [NUM_BANKS-1:0] some_free_next;
  wire [NUM_BANKS-1:0] bank_ret_kind = bank_retained | bank_ret_closing;
  wire [NUM_BANKS-1:0] bank_roomy = roomy_q & bank_ret_kind;
  wire [NUM_BANKS-1:0] bank_other = bank_ret_kind & ~roomy_q & some_free_q;

  always @* begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      roomy_next[bank] = bank_total[bank*LIVE_W+:LIVE_W] <= ROOMY_LIVE;
      some_free_next[bank] = bank_total[bank*LIVE_W+:LIVE_W] < BANK_SIZE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      roomy_q <= {NUM_BANKS{1'b0}};
      some_free_q <= {NUM_BANKS{1'b0}};
    end else begin
      roomy_q <= roomy_next;
      some_free_q <= some_free_next;
    end
  end

  // Banks of each kind and of the kinds before it in the wake order
  wire [NUM_BANKS-1:0] upto_gating = bank_gating;
  wire [NUM_BANKS-1:0] upto_gated = upto_gating | bank_gated;
  wire [NUM_BANKS-1:0] upto_roomy = upto_gated | bank_roomy;

  `include "alp_therm_add.vh"

  // Thermometer of the set bits: bit k-1 is set when k bits or more are set.
  // Built as a tree of pairwise merges, so no adder lies between the bank
  // states and the wake decisions.
  function [NUM_BANKS-1:0] at_least;
    input [NUM_BANKS-1:0] bits;
    reg [NUM_BANKS*NUM_BANKS-1:0] part;  // one thermometer per run of bits
    reg [NUM_BANKS-1:0] merged;
    integer run;
    integer span;
    integer k;
    integer i;
    begin
      part = {(NUM_BANKS * NUM_BANKS) {1'b0}};
      for (run = 0; run < NUM_BANKS; run = run + 1) begin
        part[run*NUM_BANKS] = bits[run];
      end

      for (span = 1; span < NUM_BANKS; span = span * 2) begin
        for (run = 0; run + span < NUM_BANKS; run = run + 2 * span) begin
          for (k = 0; k < NUM_BANKS; k = k + 1) begin
            merged[k] = part[run*NUM_BANKS+k] | part[(run+span)*NUM_BANKS+k];
            for (i = 0; i < k; i = i + 1) begin
              merged[k] = merged[k] | (part[run*NUM_BANKS+i] & part[(run+span)*NUM_BANKS+k-i-1]);
            end
          end
          part[run*NUM_BANKS+:NUM_BANKS] = merged;
        end
      end

      at_least = part[NUM_BANKS-1:0];
    end
  endfunction

  // WAKE ORDER
  // Banks in their gating handshake, then gated banks, then retained or
  // closing banks with two free registers or more, each in bank order. The
  // other retained or closing banks share the last rank, so a shortfall that
  // reaches them takes them all rather than one bank of one register or none
  // per decision. A bank comes back when fewer banks than needed are ahead of
  // it, the need being the shortfall alone for retained and closing banks
  // that have a free register.
  reg [NUM_BANKS-1:0] kind_upto;  // banks of the bank's kind or before it
  reg [NUM_BANKS-1:0] kind_before;  // banks of the kinds before it
  reg [NUM_BANKS-1:0] ahead;
  reg [NUM_BANKS-1:0] bank_need;
  reg [NUM_BANKS-1:0] order_pick;
  integer peer;

  always @* begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      kind_upto = ({NUM_BANKS{bank_gating[bank]}} & upto_gating) | ({NUM_BANKS{bank_gated[bank]}} & upto_gated) |
          ({NUM_BANKS{bank_roomy[bank]}} & upto_roomy) | ({NUM_BANKS{bank_other[bank]}} & upto_roomy);
      kind_before = ({NUM_BANKS{bank_gated[bank]}} & upto_gating) | ({NUM_BANKS{bank_roomy[bank]}} & upto_gated) |
          ({NUM_BANKS{bank_other[bank]}} & upto_roomy);
      for (peer = 0; peer < NUM_BANKS; peer = peer + 1) begin
        if (peer < bank) begin
          ahead[peer] = kind_upto[peer];
        end else if (peer > bank) begin
          ahead[peer] = kind_before[peer];
        end else begin
          ahead[peer] = 1'b0;
        end
      end

      bank_need = ({NUM_BANKS{bank_gating[bank] || bank_gated[bank]}} & back_need) |
          ({NUM_BANKS{bank_roomy[bank] || bank_other[bank]}} & short_need);
      order_pick[bank] = |(bank_need & ~at_least(ahead));
    end
  end

  always @* begin
    bank_cand = ret_ready & bank_owned & ~bank_taken & ~bank_busy & ~bank_req;
    ret_cand  = {NUM_BANKS{cs_ret_en && !short_wait && !hold_q}} & bank_cand;

    // A bank due for retention holds off gating, so the two entries never
    // share one cycle's spare capacity.
    gate_cand = {NUM_BANKS{cs_gate_en && free_to_gate && !short_wait && !hold_q && ret_cand == {NUM_BANKS{1'b0}}}} &
        gate_ready & spare_to_gate & ~bank_taken & ~bank_busy & ~bank_req;

    // Retention entries take the spare capacity in bank order. The shares
    // of the candidates up to each bank are summed as thermometers by a
    // prefix tree, so no adder lies between the candidates and the entries.
    // The file-wide terms of the candidates are applied after the sum, which
    // gives the same entries because without them no bank is a candidate.
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      share_upto[bank*THERM_W+:THERM_W] = {{(THERM_W - 3) {1'b0}}, al_bank_spare[bank*2+1] & al_bank_spare[bank*2],
                                           al_bank_spare[bank*2+1], |al_bank_spare[bank*2+:2]} &
          {THERM_W{bank_cand[bank]}};
    end

    for (stride = 1; stride < NUM_BANKS; stride = stride * 2) begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        if ((bank & stride) != 0) begin
          share_upto[bank*THERM_W+:THERM_W] = therm_add(share_upto[bank*THERM_W+:THERM_W],
                                                        share_upto[((bank&~(2*stride-1))+stride-1)*THERM_W+:THERM_W]);
        end
      end
    end

    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      ret_go[bank] = ret_cand[bank] && floor_met && !(|(share_upto[bank*THERM_W+:THERM_W] & margin_at));
    end

    gate_go = {NUM_BANKS{1'b0}};
    found_gate = 1'b0;
    found_exit = 1'b0;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (gate_cand[bank] && !found_gate) begin
        gate_go[bank] = 1'b1;
        found_gate = 1'b1;
      end
      if (bank_ret_kind[bank] && order_pick[bank]) begin
        found_exit = 1'b1;
      end
    end

    back_go   = (bank_gating | bank_gated) & order_pick;
    exit_pick = bank_retained & order_pick;
    ret_back  = bank_ret_closing & order_pick;

    wake_go   = (bank_gated & ({NUM_BANKS{!cs_gate_en}} | bank_req)) | back_go;

    exit_go   = bank_retained & ({NUM_BANKS{!cs_ret_en}} | ~bank_owned | bank_req | exit_pick);

    abandon   = ~bank_empty | al_held_bank | {NUM_BANKS{!cs_gate_en}} | bank_req;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_served_q <= 1'b0;
      read_req_q <= {NUM_BANKS{1'b0}};
      hold_q <= 1'b0;
    end else begin
      short_served_q <= short_serve && (|bank_gating || |bank_gated || found_exit);
      read_req_q <= (read_req_q | ra_bank_req) & ~pm_bank_offer;
      hold_q <= |(gate_go | ret_go | wake_go | exit_go | ret_back);
    end
  end

  // BANK STATE MACHINES
  genvar gb;
  generate
    for (gb = 0; gb < NUM_BANKS; gb = gb + 1) begin : g_bank
      alp_pwrmgr_bank u_bank (
          .clk            (clk),
          .rst_n          (rst_n),
          .pm_gate_go     (gate_go[gb]),
          .pm_ret_go      (ret_go[gb]),
          .pm_wake_go     (wake_go[gb]),
          .pm_exit_go     (exit_go[gb]),
          .pm_abandon     (abandon[gb]),
          .pm_ret_abandon (al_held_bank[gb]),
          .pm_ret_back    (ret_back[gb]),
          .pm_ack_sync    (ack_sync[gb]),
          .pm_empty       (bank_empty[gb]),
          .pm_access      (bank_access[gb]),
          .cs_gate_delay  (cs_gate_delay),
          .cs_ret_idle    (cs_ret_idle),
          .pm_switch_en   (pw_switch_en[gb]),
          .pm_iso         (pw_iso[gb]),
          .pm_ret         (pw_ret[gb]),
          .pm_bank_on     (pm_bank_on[gb]),
          .pm_bank_offer  (pm_bank_offer[gb]),
          .pm_bank_waking (pm_bank_waking[gb]),
          .pm_bank_rd_ok  (pm_bank_rd_ok[gb]),
          .pm_bank_wr_ok  (pm_bank_wr_ok[gb]),
          .pm_bank_closing(pm_bank_closing[gb]),
          .pm_bank_state  (pm_bank_state[gb*3+:3]),
          .pm_begin       (bank_begin[gb]),
          .pm_gate_ready  (gate_ready[gb]),
          .pm_ret_ready   (ret_ready[gb]),
          .pm_gating      (bank_gating[gb]),
          .pm_gated       (bank_gated[gb]),
          .pm_retained    (bank_retained[gb]),
          .pm_ret_closing (bank_ret_closing[gb])
      );
    end
  endgenerate

  // BANK CLOCKS
  // A bank is clocked exactly in the cycles its write register writes it.
  // Both terms are flops, so nothing runs from the writeback buffer through
  // this unit into the clock gates.
  assign pm_bank_clk_en = bank_write_q & pm_bank_on;

  // EVENTS
  always @* begin
    pm_ev_gated = {EV_W{1'b0}};
    pm_ev_ret   = {EV_W{1'b0}};
    pm_ev_wake  = {EV_W{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      pm_ev_gated = pm_ev_gated + {{(EV_W - 1) {1'b0}}, !pw_switch_en[bank]};
      pm_ev_ret   = pm_ev_ret + {{(EV_W - 1) {1'b0}}, pw_ret[bank]};
      pm_ev_wake  = pm_ev_wake + {{(EV_W - 1) {1'b0}}, bank_begin[bank]};
    end
  end

endmodule
