// Operand read-port arbiter of one register class.
module alp_rdarb (
    clk,
    rst_n,
    op_valid,
    op_tid,
    op_retry,
    op_opnd_valid,
    op_tag,
    op_hint,
    op_replay,
    op_data_valid,
    op_data,
    wb_valid,
    wb_ready,
    wb_acc_tag,
    wb_wb1_valid,
    wb_wb1_tag,
    wb_wb1_data,
    ra_rc_tag,
    rc_hit,
    rc_data,
    ra_served_valid,
    ra_served_tag,
    ra_served_cache,
    ra_wq_tag,
    wb_wq_hit,
    wb_wq_data,
    ra_rd_en,
    ra_rd_entry,
    ra_opnd_sel,
    rf_opnd_data,
    pm_bank_rd_ok,
    ra_bank_req,
    ra_fill_valid,
    ra_fill_tag,
    ra_fill_sel,
    ra_fill_tid,
    ra_fill_first,
    redir_valid,
    redir_kind,
    redir_ckpt,
    ck_thread_live,
    al_free_valid,
    al_free_tag,
    al_written,
    ra_ev_req,
    ra_ev_array,
    ra_ev_bypass,
    ra_ev_cache,
    ra_ev_queue,
    ra_ev_replay,
    ra_err_novalue
);

  // Build constants are shared by every unit, so most go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IS_FP = 0;

  localparam SLOTS = IS_FP ? FP_RD_SLOTS : INT_RD_SLOTS;
  localparam OPS = IS_FP ? FP_RD_OPS : INT_RD_OPS;
  localparam OPNDS = SLOTS * OPS;
  localparam WB_PORTS = IS_FP ? FP_WB_PORTS : INT_WB_PORTS;
  localparam PORTS = NUM_BANKS * RD_PORTS;
  localparam PORT_SEL_W = BANK_W + 1;
  localparam CLASS_W = 2;
  localparam FILLS_PER_SLOT = RC_FILL_SLOT;
  localparam FP_FILLS = FP_RD_SLOTS * FILLS_PER_SLOT;

  // Rotation over an odd number of positions, so that a micro-op retried
  // every second cycle in one slot meets every position of the pointer.
  localparam ROT_STEPS = SLOTS | 1;
  localparam [SLOTS-1:0] ROT_FIRST = {SLOTS{1'b1}};
  localparam [SLOTS-1:0] ROT_LAST = (ROT_STEPS == SLOTS) ? ROT_FIRST << (SLOTS - 1) : {SLOTS{1'b0}};

  input clk;
  /* verilator lint_off SYNCASYNCNET */
  // The bound checker also samples the reset, in its disable clauses.
  input rst_n;
  /* verilator lint_on SYNCASYNCNET */

  // OPERAND REQUESTS
  input [SLOTS-1:0] op_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The thread goes only with FP fills; the integer instance ignores it.
  input [SLOTS*THREAD_W-1:0] op_tid;
  /* verilator lint_on UNUSEDSIGNAL */
  input [SLOTS-1:0] op_retry;
  input [OPNDS-1:0] op_opnd_valid;
  input [OPNDS*TAG_W-1:0] op_tag;
  input [OPNDS*2-1:0] op_hint;
  output [SLOTS-1:0] op_replay;
  output [OPNDS-1:0] op_data_valid;
  output [OPNDS*DATA_W-1:0] op_data;

  // WRITEBACK
  input [WB_PORTS-1:0] wb_valid;
  input wb_ready;  // writeback buffer flop
  input [WB_PORTS*TAG_W-1:0] wb_acc_tag;
  input [WB_PORTS-1:0] wb_wb1_valid;
  input [WB_PORTS*TAG_W-1:0] wb_wb1_tag;
  input [WB_PORTS*DATA_W-1:0] wb_wb1_data;

  // REGISTER CACHE
  output [OPNDS*TAG_W-1:0] ra_rc_tag;
  input [OPNDS-1:0] rc_hit;
  input [OPNDS*DATA_W-1:0] rc_data;
  output [OPNDS-1:0] ra_served_valid;
  output [OPNDS*TAG_W-1:0] ra_served_tag;
  output [OPNDS-1:0] ra_served_cache;

  // DELAYED-WRITE QUEUE
  output [OPNDS*TAG_W-1:0] ra_wq_tag;
  input [OPNDS-1:0] wb_wq_hit;
  input [OPNDS*DATA_W-1:0] wb_wq_data;

  // BANK READS
  output [PORTS-1:0] ra_rd_en;
  output [PORTS*ENTRY_W-1:0] ra_rd_entry;
  output [OPNDS*PORT_SEL_W-1:0] ra_opnd_sel;  // R1, read port of each operand
  input [OPNDS*DATA_W-1:0] rf_opnd_data;  // R1, bank value of each operand
  input [NUM_BANKS-1:0] pm_bank_rd_ok;
  output [NUM_BANKS-1:0] ra_bank_req;

  // FP CACHE FILLS
  output [FP_FILLS-1:0] ra_fill_valid;
  output [FP_FILLS*TAG_W-1:0] ra_fill_tag;
  output [FP_FILLS*PORT_SEL_W-1:0] ra_fill_sel;  // R1, read port of each fill
  output [FP_FILLS*THREAD_W-1:0] ra_fill_tid;
  output [FP_RD_SLOTS-1:0] ra_fill_first;  // R1, first attempts of three-source slots

  // REDIRECTS
  input [NUM_THREADS-1:0] redir_valid;
  input [NUM_THREADS*2-1:0] redir_kind;
  input [NUM_THREADS*CKPT_W-1:0] redir_ckpt;
  input [NUM_THREADS*NUM_CKPTS-1:0] ck_thread_live;  // checkpoint unit flops

  // ALLOCATOR
  /* verilator lint_off UNUSEDSIGNAL */
  // Frees only cancel FP fills; the integer instance ignores them.
  input [RL_SLOTS-1:0] al_free_valid;
  input [RL_SLOTS*TAG_W-1:0] al_free_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input [TAG_SPACE-1:0] al_written;

  // EVENTS AND ERRORS
  output [EV_W-1:0] ra_ev_req;
  output [EV_W-1:0] ra_ev_array;
  output [EV_W-1:0] ra_ev_bypass;
  output [EV_W-1:0] ra_ev_cache;
  output [EV_W-1:0] ra_ev_queue;
  output [EV_W-1:0] ra_ev_replay;
  output ra_err_novalue;

  // ACCEPTED WRITEBACKS
  wire [WB_PORTS-1:0] wb_acc_valid = wb_valid & {WB_PORTS{wb_ready}};

  // REDIRECTS THAT ACT
  // Only the bound checker reads them, to restart its retry counts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_THREADS-1:0] redir_act;
  /* verilator lint_on UNUSEDSIGNAL */

  alp_redir_act u_redir_act (
      .redir_valid   (redir_valid),
      .redir_kind    (redir_kind),
      .redir_ckpt    (redir_ckpt),
      .ck_thread_live(ck_thread_live),
      .redir_act     (redir_act)
  );

  // ROTATION STATE
  reg [SLOTS-1:0] ra_rot_q;  // slots at or after the pointer

  // R1 STATE
  reg [SLOTS-1:0] ra_replay_r1_q;
  reg [OPNDS-1:0] ra_deliver_r1_q;
  reg [OPNDS-1:0] ra_from_bank_r1_q;
  reg [OPNDS-1:0] ra_from_bus_r1_q;
  reg [OPNDS*DATA_W-1:0] ra_early_r1_q;
  reg [OPNDS*PORT_SEL_W-1:0] ra_port_sel_r1_q;
  reg [OPNDS*TAG_W-1:0] ra_tag_r1_q;
  reg [OPNDS-1:0] ra_served_r1_q;
  reg [OPNDS-1:0] ra_req_r1_q;
  reg [OPNDS-1:0] ra_bypass_r1_q;
  reg [OPNDS-1:0] ra_cache_r1_q;
  reg [OPNDS-1:0] ra_queue_r1_q;
  reg [PORTS-1:0] ra_rd_en_r1_q;
  reg [PORTS*ENTRY_W-1:0] ra_rd_entry_r1_q;
  reg [NUM_BANKS-1:0] ra_bank_req_r1_q;
  reg ra_err_r1_q;

  // R2 STATE
  reg [OPNDS-1:0] ra_data_valid_r2_q;
  reg [OPNDS-1:0] ra_from_bank_r2_q;
  reg [OPNDS*DATA_W-1:0] ra_data_r2_q;
  reg [OPNDS*DATA_W-1:0] ra_bank_data_r2_q;
  reg [EV_W-1:0] ra_ev_req_r2_q;
  reg [EV_W-1:0] ra_ev_array_r2_q;
  reg [EV_W-1:0] ra_ev_bypass_r2_q;
  reg [EV_W-1:0] ra_ev_cache_r2_q;
  reg [EV_W-1:0] ra_ev_queue_r2_q;
  reg [EV_W-1:0] ra_ev_replay_r2_q;

  // R0 SOURCES
  reg [OPNDS-1:0] opnd_req;
  reg [OPNDS-1:0] zero_tag;
  reg [OPNDS-1:0] src_exec;
  reg [OPNDS-1:0] src_zero;
  reg [OPNDS-1:0] src_bus;
  reg [OPNDS-1:0] plain;
  reg [OPNDS-1:0] wb1_hit;
  reg [OPNDS-1:0] bus_hit;
  reg [OPNDS-1:0] need_port;
  reg [OPNDS-1:0] bank_ok;
  reg [OPNDS-1:0] port_req;
  reg [OPNDS-1:0] no_value;
  reg [OPNDS*DATA_W-1:0] early_data;
  reg [NUM_BANKS-1:0] bank_req;

  // R0 DECISION
  wire [OPNDS-1:0] got_port;
  wire [OPNDS*PORT_SEL_W-1:0] port_sel;
  wire [PORTS-1:0] rd_en;
  wire [PORTS*ENTRY_W-1:0] rd_entry;
  reg [SLOTS*CLASS_W-1:0] slot_class;
  reg [SLOTS-1:0] slot_replay;
  reg [OPNDS-1:0] opnd_go;  // operand of a slot that is not replayed

  // R1 DATA
  wire [OPNDS*DATA_W-1:0] data_r1;

  function automatic [EV_W-1:0] ones;
    input [31:0] vector;
    integer k;
    begin
      ones = {EV_W{1'b0}};
      for (k = 0; k < 32; k = k + 1) begin
        ones = ones + {{(EV_W - 1) {1'b0}}, vector[k]};
      end
    end
  endfunction

  // LOOKUP TAGS
  // Every operand tag goes to the cache and the queue; the answer is used
  // only for requests that reach that step of the source order.
  assign ra_rc_tag = op_tag;
  assign ra_wq_tag = op_tag;

  // SOURCE ORDER
  always @* begin : b_source
    integer s;
    integer o;
    integer i;
    integer k;
    reg [TAG_W-1:0] tag;
    reg [1:0] hint;
    reg [DATA_W-1:0] wb1_data;
    for (s = 0; s < SLOTS; s = s + 1) begin
      for (o = 0; o < OPS; o = o + 1) begin
        i = s * OPS + o;
        tag = op_tag[i*TAG_W+:TAG_W];
        hint = op_hint[i*2+:2];

        // bus and WB1 match
        bus_hit[i] = 1'b0;
        wb1_hit[i] = 1'b0;
        wb1_data = {DATA_W{1'b0}};
        for (k = 0; k < WB_PORTS; k = k + 1) begin
          if (wb_acc_valid[k] && (wb_acc_tag[k*TAG_W+:TAG_W] == tag)) begin
            bus_hit[i] = 1'b1;
          end
          if (wb_wb1_valid[k] && (wb_wb1_tag[k*TAG_W+:TAG_W] == tag)) begin
            wb1_hit[i] = 1'b1;
            wb1_data   = wb1_data | wb_wb1_data[k*DATA_W+:DATA_W];
          end
        end

        // classify
        opnd_req[i] = op_valid[s] & op_opnd_valid[i];
        zero_tag[i] = (tag == ZERO_TAG);
        src_exec[i] = opnd_req[i] & (hint == HINT_EXEC);
        src_zero[i] = opnd_req[i] & (hint != HINT_EXEC) & (tag == ZERO_TAG);
        src_bus[i] = opnd_req[i] & (hint == HINT_BUS) & (tag != ZERO_TAG);
        plain[i] = opnd_req[i] & (hint != HINT_EXEC) & (hint != HINT_BUS) & (tag != ZERO_TAG);
        need_port[i] = plain[i] & ~wb1_hit[i] & ~rc_hit[i] & ~wb_wq_hit[i];
        bank_ok[i] = pm_bank_rd_ok[tag[ENTRY_W+:BANK_W]];
        port_req[i] = need_port[i] & bank_ok[i];
        no_value[i] = plain[i] & ~wb1_hit[i] & ~al_written[tag];

        // value captured in R0
        if (src_zero[i]) begin
          early_data[i*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        end else if (wb1_hit[i]) begin
          early_data[i*DATA_W+:DATA_W] = wb1_data;
        end else if (rc_hit[i]) begin
          early_data[i*DATA_W+:DATA_W] = rc_data[i*DATA_W+:DATA_W];
        end else begin
          early_data[i*DATA_W+:DATA_W] = wb_wq_data[i*DATA_W+:DATA_W];
        end
      end
    end
  end

  // BANK WAKE REQUESTS
  always @* begin : b_bank_req
    integer i;
    bank_req = {NUM_BANKS{1'b0}};
    for (i = 0; i < OPNDS; i = i + 1) begin
      if (need_port[i] && !bank_ok[i]) begin
        bank_req[op_tag[i*TAG_W+ENTRY_W+:BANK_W]] = 1'b1;
      end
    end
  end

  // SLOT CLASS
  always @* begin : b_class
    integer s;
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_class[s*CLASS_W+:CLASS_W] = {op_retry[s], ra_rot_q[s]};
    end
  end

  // PORT GRANT
  alp_rdarb_grant #(
      .IS_FP(IS_FP)
  ) u_grant (
      .ra_port_req_r0(port_req),
      .ra_tag_r0     (op_tag),
      .ra_class_r0   (slot_class),
      .ra_got_port_r0(got_port),
      .ra_port_sel_r0(port_sel),
      .ra_rd_en_r0   (rd_en),
      .ra_rd_entry_r0(rd_entry)
  );

  // SLOT REPLAY
  // A slot goes back when an operand has no port, names a bank that cannot
  // be read, or has a bus hint with no accepted result.
  always @* begin : b_replay
    integer s;
    integer o;
    reg miss;
    for (s = 0; s < SLOTS; s = s + 1) begin
      miss = 1'b0;
      for (o = 0; o < OPS; o = o + 1) begin
        miss = miss | (need_port[s*OPS+o] & ~got_port[s*OPS+o]) |
            (src_bus[s*OPS+o] & ~bus_hit[s*OPS+o]);
      end
      slot_replay[s] = op_valid[s] & miss;
      for (o = 0; o < OPS; o = o + 1) begin
        opnd_go[s*OPS+o] = opnd_req[s*OPS+o] & ~miss;
      end
    end
  end

  // ROTATION
  wire [SLOTS-1:0] rot_step;

  generate
    if (SLOTS > 1) begin : g_rot_shift
      assign rot_step = {ra_rot_q[SLOTS-2:0], 1'b0};
    end else begin : g_rot_single
      assign rot_step = ROT_FIRST;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_rot_q <= ROT_FIRST;
    end else if (ra_rot_q == ROT_LAST) begin
      ra_rot_q <= ROT_FIRST;
    end else begin
      ra_rot_q <= rot_step;
    end
  end

  // R0 TO R1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_replay_r1_q <= {SLOTS{1'b0}};
      ra_deliver_r1_q <= {OPNDS{1'b0}};
      ra_from_bank_r1_q <= {OPNDS{1'b0}};
      ra_from_bus_r1_q <= {OPNDS{1'b0}};
      ra_port_sel_r1_q <= {(OPNDS * PORT_SEL_W) {1'b0}};
      ra_tag_r1_q <= {(OPNDS * TAG_W) {1'b0}};
      ra_served_r1_q <= {OPNDS{1'b0}};
      ra_req_r1_q <= {OPNDS{1'b0}};
      ra_bypass_r1_q <= {OPNDS{1'b0}};
      ra_cache_r1_q <= {OPNDS{1'b0}};
      ra_queue_r1_q <= {OPNDS{1'b0}};
      ra_rd_en_r1_q <= {PORTS{1'b0}};
      ra_rd_entry_r1_q <= {(PORTS * ENTRY_W) {1'b0}};
      ra_bank_req_r1_q <= {NUM_BANKS{1'b0}};
      ra_err_r1_q <= 1'b0;
    end else begin
      ra_replay_r1_q <= slot_replay;
      ra_deliver_r1_q <= opnd_go & ~src_exec;
      ra_from_bank_r1_q <= got_port;
      ra_from_bus_r1_q <= src_bus;
      ra_port_sel_r1_q <= port_sel;
      ra_tag_r1_q <= op_tag;
      ra_served_r1_q <= opnd_go & ~zero_tag;
      ra_req_r1_q <= opnd_req;
      ra_bypass_r1_q <= opnd_go & ~zero_tag & (src_exec | src_bus | (plain & wb1_hit));
      ra_cache_r1_q <= opnd_go & plain & ~wb1_hit & rc_hit;
      ra_queue_r1_q <= opnd_go & plain & ~wb1_hit & ~rc_hit & wb_wq_hit;
      ra_rd_en_r1_q <= rd_en;
      ra_rd_entry_r1_q <= rd_entry;
      ra_bank_req_r1_q <= bank_req;
      ra_err_r1_q <= |no_value;
    end
  end

  // Payload only, used as the R1 and R2 selects below decide
  always @(posedge clk) begin
    ra_early_r1_q <= early_data;
  end

  // R1 OPERAND SELECT
  // The register file selects the bank value of each operand on the port
  // registered here, and that value is registered apart from the others,
  // so the bank read ends in these flops.
  alp_rdarb_select #(
      .IS_FP(IS_FP)
  ) u_select (
      .ra_from_bus_r1(ra_from_bus_r1_q),
      .ra_early_r1   (ra_early_r1_q),
      .ra_tag_r1     (ra_tag_r1_q),
      .wb_wb1_valid  (wb_wb1_valid),
      .wb_wb1_tag    (wb_wb1_tag),
      .wb_wb1_data   (wb_wb1_data),
      .ra_data_r1    (data_r1)
  );

  // R1 TO R2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_data_valid_r2_q <= {OPNDS{1'b0}};
      ra_from_bank_r2_q <= {OPNDS{1'b0}};
      ra_ev_req_r2_q <= {EV_W{1'b0}};
      ra_ev_array_r2_q <= {EV_W{1'b0}};
      ra_ev_bypass_r2_q <= {EV_W{1'b0}};
      ra_ev_cache_r2_q <= {EV_W{1'b0}};
      ra_ev_queue_r2_q <= {EV_W{1'b0}};
      ra_ev_replay_r2_q <= {EV_W{1'b0}};
    end else begin
      ra_data_valid_r2_q <= ra_deliver_r1_q;
      ra_from_bank_r2_q <= ra_from_bank_r1_q;
      ra_ev_req_r2_q <= ones({{(32 - OPNDS) {1'b0}}, ra_req_r1_q});
      ra_ev_array_r2_q <= ones({{(32 - PORTS) {1'b0}}, ra_rd_en_r1_q});
      ra_ev_bypass_r2_q <= ones({{(32 - OPNDS) {1'b0}}, ra_bypass_r1_q});
      ra_ev_cache_r2_q <= ones({{(32 - OPNDS) {1'b0}}, ra_cache_r1_q});
      ra_ev_queue_r2_q <= ones({{(32 - OPNDS) {1'b0}}, ra_queue_r1_q});
      ra_ev_replay_r2_q <= ones({{(32 - SLOTS) {1'b0}}, ra_replay_r1_q});
    end
  end

  always @(posedge clk) begin
    ra_data_r2_q <= data_r1;
    ra_bank_data_r2_q <= rf_opnd_data;
  end

  // R2 OPERAND DATA
  reg [OPNDS*DATA_W-1:0] data_r2;

  always @* begin : b_data_r2
    integer i;
    for (i = 0; i < OPNDS; i = i + 1) begin
      data_r2[i*DATA_W+:DATA_W] = ra_from_bank_r2_q[i] ? ra_bank_data_r2_q[i*DATA_W+:DATA_W] :
          ra_data_r2_q[i*DATA_W+:DATA_W];
    end
  end

  // FP CACHE FILLS
  // A three-source slot with every source in one bank can take at most two
  // ports, so the values it does read go into the cache for its retry.
  generate
    if (IS_FP != 0) begin : g_fill
      reg [FP_FILLS-1:0] fill_valid;
      reg [OPNDS-1:0] opnd_freed;
      reg [FP_FILLS*TAG_W-1:0] fill_tag;
      reg [FP_FILLS*PORT_SEL_W-1:0] fill_sel;
      reg [FP_FILLS*THREAD_W-1:0] fill_tid;
      reg [FP_FILLS-1:0] ra_fill_valid_r1_q;
      reg [FP_FILLS*TAG_W-1:0] ra_fill_tag_r1_q;
      reg [FP_FILLS*PORT_SEL_W-1:0] ra_fill_sel_r1_q;
      reg [FP_FILLS*THREAD_W-1:0] ra_fill_tid_r1_q;
      reg [FP_RD_SLOTS-1:0] ra_fill_first_r1_q;
      reg [FP_RD_SLOTS-1:0] fill_first;

      // pick the granted sources of split slots
      always @* begin : b_fill_pick
        integer s;
        integer k;
        integer f;
        reg split;
        reg [FP_RD_OPS-1:0] granted;
        reg [TAG_W-1:0] tag0;
        reg [TAG_W-1:0] tag1;
        reg [TAG_W-1:0] tag2;
        for (s = 0; s < FP_RD_SLOTS; s = s + 1) begin
          tag0 = op_tag[(s*FP_RD_OPS+0)*TAG_W+:TAG_W];
          tag1 = op_tag[(s*FP_RD_OPS+1)*TAG_W+:TAG_W];
          tag2 = op_tag[(s*FP_RD_OPS+2)*TAG_W+:TAG_W];
          split = (&port_req[s*FP_RD_OPS+:FP_RD_OPS]) &&
              (tag0[ENTRY_W+:BANK_W] == tag1[ENTRY_W+:BANK_W]) &&
              (tag0[ENTRY_W+:BANK_W] == tag2[ENTRY_W+:BANK_W]) &&
              (tag0 != tag1) && (tag0 != tag2) && (tag1 != tag2);
          granted = got_port[s*FP_RD_OPS+:FP_RD_OPS] & {FP_RD_OPS{split}};

          // first fill: lowest granted source
          f = s * FILLS_PER_SLOT;
          if (granted[0]) begin
            k = 0;
          end else if (granted[1]) begin
            k = 1;
          end else begin
            k = 2;
          end
          fill_valid[f] = (|granted) & ~opnd_freed[s*FP_RD_OPS+k];
          fill_tag[f*TAG_W+:TAG_W] = op_tag[(s*FP_RD_OPS+k)*TAG_W+:TAG_W];
          fill_sel[f*PORT_SEL_W+:PORT_SEL_W] = port_sel[(s*FP_RD_OPS+k)*PORT_SEL_W+:PORT_SEL_W];

          // second fill: the other granted source
          f = s * FILLS_PER_SLOT + 1;
          if (granted[0] && granted[1]) begin
            k = 1;
          end else begin
            k = 2;
          end
          fill_valid[f] = ((granted[0] & granted[1]) | (granted[0] & granted[2]) |
              (granted[1] & granted[2])) & ~opnd_freed[s*FP_RD_OPS+k];
          fill_tag[f*TAG_W+:TAG_W] = op_tag[(s*FP_RD_OPS+k)*TAG_W+:TAG_W];
          fill_sel[f*PORT_SEL_W+:PORT_SEL_W] = port_sel[(s*FP_RD_OPS+k)*PORT_SEL_W+:PORT_SEL_W];

          fill_tid[s*FILLS_PER_SLOT*THREAD_W+:THREAD_W] = op_tid[s*THREAD_W+:THREAD_W];
          fill_tid[(s*FILLS_PER_SLOT+1)*THREAD_W+:THREAD_W] = op_tid[s*THREAD_W+:THREAD_W];
        end
      end

      // The cache checks the slot rule against these in R1.
      always @* begin : b_fill_first
        integer s;
        for (s = 0; s < FP_RD_SLOTS; s = s + 1) begin
          fill_first[s] = op_valid[s] & ~op_retry[s] & (&op_opnd_valid[s*FP_RD_OPS+:FP_RD_OPS]);
        end
      end

      // Drop a fill whose register is freed in R0; the cache drops one freed
      // in R1 itself, so a fill never brings back a freed tag. Every source
      // is compared, so the compare runs beside the grant rather than after it.
      always @* begin : b_fill_free
        integer i;
        integer r;
        for (i = 0; i < OPNDS; i = i + 1) begin
          opnd_freed[i] = 1'b0;
          for (r = 0; r < RL_SLOTS; r = r + 1) begin
            if (al_free_valid[r] && (al_free_tag[r*TAG_W+:TAG_W] == op_tag[i*TAG_W+:TAG_W])) begin
              opnd_freed[i] = 1'b1;
            end
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ra_fill_valid_r1_q <= {FP_FILLS{1'b0}};
          ra_fill_tag_r1_q   <= {(FP_FILLS * TAG_W) {1'b0}};
          ra_fill_sel_r1_q   <= {(FP_FILLS * PORT_SEL_W) {1'b0}};
          ra_fill_tid_r1_q   <= {(FP_FILLS * THREAD_W) {1'b0}};
          ra_fill_first_r1_q <= {FP_RD_SLOTS{1'b0}};
        end else begin
          ra_fill_valid_r1_q <= fill_valid;
          ra_fill_tag_r1_q   <= fill_tag;
          ra_fill_sel_r1_q   <= fill_sel;
          ra_fill_tid_r1_q   <= fill_tid;
          ra_fill_first_r1_q <= fill_first;
        end
      end

      assign ra_fill_valid = ra_fill_valid_r1_q;
      assign ra_fill_tag   = ra_fill_tag_r1_q;
      assign ra_fill_sel   = ra_fill_sel_r1_q;
      assign ra_fill_tid   = ra_fill_tid_r1_q;
      assign ra_fill_first = ra_fill_first_r1_q;
    end else begin : g_no_fill
      assign ra_fill_valid = {FP_FILLS{1'b0}};
      assign ra_fill_tag   = {(FP_FILLS * TAG_W) {1'b0}};
      assign ra_fill_sel   = {(FP_FILLS * PORT_SEL_W) {1'b0}};
      assign ra_fill_tid   = {(FP_FILLS * THREAD_W) {1'b0}};
      assign ra_fill_first = {FP_RD_SLOTS{1'b0}};
    end
  endgenerate

  // OUTPUTS
  assign op_replay = ra_replay_r1_q;
  assign op_data_valid = ra_data_valid_r2_q;
  assign op_data = data_r2;
  assign ra_served_valid = ra_served_r1_q;
  assign ra_served_tag = ra_tag_r1_q;
  assign ra_served_cache = ra_cache_r1_q;
  assign ra_rd_en = ra_rd_en_r1_q;
  assign ra_rd_entry = ra_rd_entry_r1_q;
  assign ra_opnd_sel = ra_port_sel_r1_q;
  assign ra_bank_req = ra_bank_req_r1_q;
  assign ra_ev_req = ra_ev_req_r2_q;
  assign ra_ev_array = ra_ev_array_r2_q;
  assign ra_ev_bypass = ra_ev_bypass_r2_q;
  assign ra_ev_cache = ra_ev_cache_r2_q;
  assign ra_ev_queue = ra_ev_queue_r2_q;
  assign ra_ev_replay = ra_ev_replay_r2_q;
  assign ra_err_novalue = ra_err_r1_q;

endmodule
