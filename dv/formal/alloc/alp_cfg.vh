// Build constants of the allocator proofs, two banks and two rename slots

// BUILD
localparam NUM_THREADS     = 1;
localparam THREAD_W        = 1;
localparam RN_WIDTH        = 2;     // slots per rename group
localparam RN_CNT_W        = 2;     // holds 0..RN_WIDTH

// TAGS AND BANKS
localparam TAG_W           = 5;
localparam BANK_W          = 1;
localparam ENTRY_W         = 4;
localparam NUM_BANKS       = 2;
localparam INT_BANK_REGS   = 3;
localparam FP_BANK_REGS    = 2;
localparam TAG_SPACE       = 32;    // 2**TAG_W
localparam [TAG_W-1:0] ZERO_TAG = {TAG_W{1'b1}};
localparam OCC_W           = 2;     // live registers of one bank
localparam CAP_W           = 3;     // group capacity, 0..2 * NUM_BANKS
localparam COUNT_W         = 3;     // reference count
localparam [COUNT_W-1:0] COUNT_MAX = 3'd7;

// WRITEBACK AND RELEASE
localparam INT_WB_PORTS    = 2;
localparam FP_WB_PORTS     = 1;
localparam RL_SLOTS        = 2;

// REDIRECTS
localparam NUM_CKPTS       = 2;
localparam CKPT_W          = 1;
localparam [1:0] REDIR_MISPREDICT = 2'd0;
localparam [1:0] REDIR_EXCEPTION = 2'd1;
localparam [1:0] REDIR_FLUSH = 2'd2;
