// Thread map as it stands after a chosen set of group slots
module alp_rename_ckmap (
    cm_live,
    cm_slot_mask,
    cm_dst_valid,
    cm_dst_index,
    cm_dst_tag,
    cm_map,
    cm_written
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = RN_WIDTH;
  localparam MAP_BITS = MAP_ENTRIES * TAG_W;

  input [MAP_BITS-1:0] cm_live;
  input [W-1:0] cm_slot_mask;
  input [W-1:0] cm_dst_valid;
  input [W*MAP_IDX_W-1:0] cm_dst_index;
  input [W*TAG_W-1:0] cm_dst_tag;
  output reg [MAP_BITS-1:0] cm_map;
  output reg [MAP_ENTRIES-1:0] cm_written;

  integer e;
  integer j;

  // NEWEST WRITER PER ENTRY
  reg [W-1:0] writer;

  always @* begin
    cm_map = cm_live;
    cm_written = {MAP_ENTRIES{1'b0}};
    for (e = 0; e < MAP_ENTRIES; e = e + 1) begin
      for (j = 0; j < W; j = j + 1) begin
        writer[j] = cm_slot_mask[j] & cm_dst_valid[j] &
                    (cm_dst_index[j*MAP_IDX_W+:MAP_IDX_W] == e[MAP_IDX_W-1:0]);
      end
      for (j = 0; j < W; j = j + 1) begin
        if (writer[j]) begin
          cm_map[e*TAG_W+:TAG_W] = cm_dst_tag[j*TAG_W+:TAG_W];
          cm_written[e] = 1'b1;
        end
      end
    end
  end

endmodule
