// Speculative map tables, one per thread, with RN1 read ports
module alp_rename_map (
    clk,
    rst_n,
    map_rd_tid,
    map_rd_index,
    map_rd_tag,
    map_live_tid,
    map_live,
    map_wr_valid,
    map_wr_tid,
    map_wr_mask,
    map_wr_map,
    ck_walk_valid,
    ck_walk_step,
    ck_walk_tag,
    ck_restore_valid,
    ck_restore_map
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MAP_BITS = MAP_ENTRIES * TAG_W;
  localparam READS = RN_WIDTH * (NUM_SRCS + 1);
  localparam WALK_RATE_W = MAP_IDX_W - WALK_STEP_W;

  input clk;
  input rst_n;

  // RN1 READS
  input [THREAD_W-1:0] map_rd_tid;
  input [READS*MAP_IDX_W-1:0] map_rd_index;
  output reg [READS*TAG_W-1:0] map_rd_tag;

  // WHOLE MAP FOR CHECKPOINTS
  input [THREAD_W-1:0] map_live_tid;
  output reg [MAP_BITS-1:0] map_live;

  // Entry 0 of each map is the constant x0 entry, so the write data and the
  // restore map of that entry go unused.
  /* verilator lint_off UNUSEDSIGNAL */

  // RN2 WRITES
  input map_wr_valid;
  input [THREAD_W-1:0] map_wr_tid;
  input [MAP_ENTRIES-1:0] map_wr_mask;
  input [MAP_BITS-1:0] map_wr_map;

  // RECOVERY
  input [NUM_THREADS-1:0] ck_walk_valid;
  input [NUM_THREADS*WALK_STEP_W-1:0] ck_walk_step;
  input [NUM_THREADS*WALK_RATE*TAG_W-1:0] ck_walk_tag;
  input [NUM_THREADS-1:0] ck_restore_valid;
  input [NUM_THREADS*MAP_BITS-1:0] ck_restore_map;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [NUM_THREADS*MAP_BITS-1:0] map_q;

  integer r;
  integer t;

  // READ PORTS
  reg [MAP_BITS-1:0] read_map;
  reg [MAP_IDX_W-1:0] read_index;

  always @* begin
    read_map = map_q[MAP_BITS-1:0];
    map_live = map_q[MAP_BITS-1:0];
    for (t = 1; t < NUM_THREADS; t = t + 1) begin
      if (map_rd_tid == t[THREAD_W-1:0]) read_map = map_q[t*MAP_BITS+:MAP_BITS];
      if (map_live_tid == t[THREAD_W-1:0]) map_live = map_q[t*MAP_BITS+:MAP_BITS];
    end
    for (r = 0; r < READS; r = r + 1) begin
      read_index = map_rd_index[r*MAP_IDX_W+:MAP_IDX_W];
      map_rd_tag[r*TAG_W+:TAG_W] = read_map[read_index*TAG_W+:TAG_W];
    end
  end

  // TABLE UPDATE
  // Integer x0 is never written, so entry 0 keeps ZERO_TAG from reset on.
  genvar gt;
  genvar ge;
  generate
    for (gt = 0; gt < NUM_THREADS; gt = gt + 1) begin : g_thread
      wire [WALK_STEP_W-1:0] walk_step = ck_walk_step[gt*WALK_STEP_W+:WALK_STEP_W];
      wire group_write = map_wr_valid & (map_wr_tid == gt[THREAD_W-1:0]);

      assign map_q[gt*MAP_BITS+:TAG_W] = ZERO_TAG;

      for (ge = 1; ge < MAP_ENTRIES; ge = ge + 1) begin : g_entry
        localparam [MAP_IDX_W-1:0] INDEX = ge;
        localparam [WALK_STEP_W-1:0] STEP = INDEX[MAP_IDX_W-1:WALK_RATE_W];
        localparam integer LANE = ge & (WALK_RATE - 1);
        wire walk_hit = ck_walk_valid[gt] & (walk_step == STEP);
        reg [TAG_W-1:0] entry_q;

        assign map_q[gt*MAP_BITS+ge*TAG_W+:TAG_W] = entry_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            entry_q <= ZERO_TAG;
          end else if (ck_restore_valid[gt]) begin
            entry_q <= ck_restore_map[gt*MAP_BITS+ge*TAG_W+:TAG_W];
          end else if (walk_hit) begin
            entry_q <= ck_walk_tag[(gt*WALK_RATE+LANE)*TAG_W+:TAG_W];
          end else if (group_write && map_wr_mask[ge]) begin
            entry_q <= map_wr_map[ge*TAG_W+:TAG_W];
          end
        end
      end
    end
  endgenerate

endmodule
