// Build constants of the large build, eight wide with two threads

// BUILD
localparam CFG_LARGE = 1;
localparam NUM_THREADS = 2;
localparam THREAD_W = 1;
localparam RN_WIDTH = 8;  // slots per rename group
localparam RN_CNT_W = 4;  // holds 0..RN_WIDTH
localparam NUM_SRCS = 3;
localparam LREG_W = 5;
localparam MAP_ENTRIES = 64;  // {class, logical register}
localparam MAP_IDX_W = 6;
localparam DATA_W = 64;

// TAGS AND BANKS
localparam TAG_W = 9;
localparam BANK_W = 3;
localparam ENTRY_W = 6;
localparam NUM_BANKS = 8;
localparam INT_BANK_REGS = 36;
localparam FP_BANK_REGS = 32;
localparam INT_REGS = 288;
localparam FP_REGS = 256;
localparam TAG_SPACE = 512;  // 2**TAG_W
localparam [TAG_W-1:0] ZERO_TAG = {TAG_W{1'b1}};
localparam OCC_W = 6;  // live registers of one bank
localparam CAP_W = 5;  // group capacity, 0..2 * NUM_BANKS
localparam COUNT_W = 3;  // reference count
localparam [COUNT_W-1:0] COUNT_MAX = 3'd7;

// OPERAND READS
localparam INT_RD_SLOTS = 6;
localparam INT_RD_OPS = 2;
localparam FP_RD_SLOTS = 2;
localparam FP_RD_OPS = 3;
localparam RD_PORTS = 2;  // read ports per bank
localparam [1:0] HINT_NONE = 2'd0;
localparam [1:0] HINT_BUS = 2'd1;
localparam [1:0] HINT_EXEC = 2'd2;

// WRITEBACK
localparam INT_WB_PORTS = 6;
localparam FP_WB_PORTS = 3;
localparam WR_PORTS = 2;  // write ports per bank
localparam WQ_ENTRIES = 8;
localparam WQ_CNT_W = 4;

// RELEASE AND RECOVERY
localparam RL_SLOTS = 8;
localparam NUM_CKPTS = 16;
localparam CKPT_W = 4;
localparam CKPT_PER_GROUP = 2;
localparam CKPT_RESERVE = 2;  // kept free for each thread
localparam WALK_RATE = 8;  // map entries per cycle
localparam WALK_STEPS = 8;  // MAP_ENTRIES / WALK_RATE
localparam WALK_STEP_W = 3;
localparam [1:0] REDIR_MISPREDICT = 2'd0;
localparam [1:0] REDIR_EXCEPTION = 2'd1;
localparam [1:0] REDIR_FLUSH = 2'd2;
localparam BR_RESOLVE = 2;
localparam RN_CREDIT_MAX = 15;
localparam RN_CREDIT_W = 4;

// REGISTER CACHE
localparam INT_RC_ENTRIES = 32;
localparam FP_RC_ENTRIES = 16;
localparam USE_W = 4;
localparam RC_FILL_SLOT = 2;  // FP replay fill entries per read slot

// CAPACITY FLOORS
// Reset values of the gating and wake floors, for the normal pair and for the
// pair in force during a long-miss stall
localparam FLOOR_W = 5;
localparam [FLOOR_W-1:0] FLOOR_GATE_RESET = 5'd10;
localparam [FLOOR_W-1:0] FLOOR_WAKE_RESET = 5'd8;
localparam [FLOOR_W-1:0] FLOOR_LM_GATE_RESET = 5'd4;
localparam [FLOOR_W-1:0] FLOOR_LM_WAKE_RESET = 5'd2;

// BANK STATES
localparam [2:0] BANK_ON = 3'd0;
localparam [2:0] BANK_GATING = 3'd1;
localparam [2:0] BANK_GATED = 3'd2;
localparam [2:0] BANK_WAKING = 3'd3;
localparam [2:0] BANK_RETAINED = 3'd4;
localparam [2:0] BANK_EXITING = 3'd5;

// EVENT COUNT WIDTHS
localparam EV_W = 5;  // per-cycle event count

// APB
localparam APB_ADDR_W = 12;

// COUNTER EVENTS
localparam EV_RENAMED = 0;
localparam EV_RN_STALL = 1;
localparam EV_REQ_INT = 2;
localparam EV_REQ_FP = 3;
localparam EV_ARRAY_INT = 4;
localparam EV_ARRAY_FP = 5;
localparam EV_BYPASS_INT = 6;
localparam EV_BYPASS_FP = 7;
localparam EV_CACHE_INT = 8;
localparam EV_CACHE_FP = 9;
localparam EV_QUEUE_INT = 10;
localparam EV_QUEUE_FP = 11;
localparam EV_REPLAY_INT = 12;
localparam EV_REPLAY_FP = 13;
localparam EV_GATED_INT = 14;
localparam EV_GATED_FP = 15;
localparam EV_RET_INT = 16;
localparam EV_RET_FP = 17;
localparam EV_WAKE = 18;
localparam NUM_EVENTS = 19;

// ERROR STATUS BITS
localparam ERR_UNDERFLOW_INT = 0;
localparam ERR_UNDERFLOW_FP = 1;
localparam ERR_WFREE_INT = 2;
localparam ERR_WFREE_FP = 3;
localparam ERR_NOVALUE_INT = 4;
localparam ERR_NOVALUE_FP = 5;
localparam ERR_CKPT = 6;
localparam ERR_CREDIT = 7;
localparam ERR_RENAME = 8;
localparam ERR_FILL_SLOT = 9;
localparam NUM_ERRS = 10;
