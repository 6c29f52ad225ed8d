// Move elimination with the reference count check, decided in RN2
module alp_share (
    sh_move,
    sh_fp,
    sh_root_ext,
    sh_root_zero,
    sh_root_alloc,
    sh_root_sel,
    sh_anc,
    sh_imm_move,
    sh_root_tag,
    sh_count,
    sh_elim,
    sh_on_root,
    sh_on_zero,
    sh_fail_sel,
    sh_share,
    sh_root_inc,
    sh_after
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alp_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = RN_WIDTH;
  localparam POS_W = COUNT_W + 1;  // holds RN_WIDTH and COUNT_MAX
  localparam [POS_W-1:0] ONE = 1;
  localparam [POS_W-1:0] LIMIT = {1'b0, COUNT_MAX};
  localparam AFTER_W = POS_W + 1;  // one plus every move of the group
  localparam [AFTER_W-1:0] AFTER_LIMIT = {2'd0, COUNT_MAX};

  input [W-1:0] sh_move;  // eligible move
  input [W-1:0] sh_fp;  // class of the move
  input [W-1:0] sh_root_ext;
  input [W-1:0] sh_root_zero;
  input [W-1:0] sh_root_alloc;
  input [W*W-1:0] sh_root_sel;
  input [W*W-1:0] sh_anc;
  input [W*W-1:0] sh_imm_move;
  input [W*TAG_W-1:0] sh_root_tag;  // tag of an outside root
  input [W*COUNT_W-1:0] sh_count;  // count of an outside root before this group

  output reg [W-1:0] sh_elim;
  output reg [W-1:0] sh_on_root;  // takes the root tag
  output reg [W-1:0] sh_on_zero;  // takes the zero register
  output reg [W*W-1:0] sh_fail_sel;  // takes the new tag of this slot
  output reg [W-1:0] sh_share;
  output reg [W*COUNT_W-1:0] sh_root_inc;  // eliminations onto the slot's outside root
  output reg [W*COUNT_W-1:0] sh_after;  // increments of the group on the slot's destination

  integer i;
  integer j;
  integer m;

  // ROOT CLASSES
  reg [W-1:0] zero_root;
  reg [W-1:0] counted;

  always @* begin
    for (i = 0; i < W; i = i + 1) begin
      zero_root[i] = sh_root_zero[i] | (sh_root_ext[i] & (sh_root_tag[i*TAG_W+:TAG_W] == ZERO_TAG));
      counted[i] = sh_move[i] & ~zero_root[i];
    end
  end

  // SAME ROOT
  // Both files use the same tag numbers, so a root is a tag and a class.
  reg [W*W-1:0] same_any;  // every slot of the group
  reg [W*W-1:0] same;  // this slot and the slots before it

  always @* begin
    same_any = {W * W{1'b0}};
    same = {W * W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      for (m = 0; m < W; m = m + 1) begin
        if (counted[i] && counted[m] && (sh_fp[i] == sh_fp[m])) begin
          same_any[i*W+m] = (sh_root_ext[i] & sh_root_ext[m] &
                             (sh_root_tag[i*TAG_W+:TAG_W] == sh_root_tag[m*TAG_W+:TAG_W])) |
                            (sh_root_alloc[i] & sh_root_alloc[m] &
                             (sh_root_sel[i*W+:W] == sh_root_sel[m*W+:W]));
        end
        if (m <= i) same[i*W+m] = same_any[i*W+m];
      end
    end
  end

  // COUNT CHECK
  // Elimination number n onto a root succeeds while base + n stays within
  // COUNT_MAX. A failed move does not add, so every later attempt on the same
  // root fails as well, and only the first COUNT_MAX - base attempts pass.
  reg [POS_W-1:0] position;
  reg [POS_W-1:0] base;
  reg [W-1:0] beyond;

  always @* begin
    beyond = {W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      position = {POS_W{1'b0}};
      for (m = 0; m < W; m = m + 1) begin
        position = position + {{(POS_W - 1) {1'b0}}, same[i*W+m]};
      end
      base = sh_root_ext[i] ? {1'b0, sh_count[i*COUNT_W+:COUNT_W]} : ONE;
      beyond[i] = counted[i] & ({1'b0, position} + {1'b0, base} > {1'b0, LIMIT});
    end
  end

  // FULL CHAINS
  // Every earlier descendant of a failed move is eliminated onto its new
  // register, so the ancestor bits alone count that register, and the count
  // check stays out of this term. Exact while RN_WIDTH <= COUNT_MAX + 1.
  reg [POS_W-1:0] depth;
  reg [  W*W-1:0] full_chain;  // the slot would be reference COUNT_MAX + 1

  always @* begin
    full_chain = {W * W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      for (m = 0; m < W; m = m + 1) begin
        depth = ONE;
        for (j = 0; j < W; j = j + 1) begin
          if (j < i) depth = depth + {{(POS_W - 1) {1'b0}}, sh_anc[j*W+m]};
        end
        full_chain[i*W+m] = sh_anc[i*W+m] & (depth >= LIMIT);
      end
    end
  end

  // DECISION
  // A move past the limit whose own producer also went past it sits on the
  // new register of the first failed move of its chain, which starts at one,
  // unless that register is full. The move then copies like any failed move.
  reg [W-1:0] ok;
  reg [W-1:0] chained;
  reg [W-1:0] over;
  reg [W-1:0] failed_anc;
  reg [W-1:0] first_failed;
  reg found;

  always @* begin
    sh_elim = {W{1'b0}};
    sh_on_root = {W{1'b0}};
    sh_on_zero = {W{1'b0}};
    sh_fail_sel = {W * W{1'b0}};
    sh_share = {W{1'b0}};
    ok = {W{1'b0}};
    chained = {W{1'b0}};
    over = {W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      failed_anc = sh_anc[i*W+:W] & beyond;
      first_failed = {W{1'b0}};
      found = 1'b0;
      for (m = 0; m < W; m = m + 1) begin
        if (failed_anc[m] && !found) begin
          first_failed[m] = 1'b1;
          found = 1'b1;
        end
      end
      chained[i] = beyond[i] & (|(sh_imm_move[i*W+:W] & beyond));
      over[i] = |(first_failed & full_chain[i*W+:W]);
      ok[i] = ~beyond[i] | (chained[i] & ~over[i]);
      sh_elim[i] = sh_move[i] & (zero_root[i] | ok[i]);
      sh_on_zero[i] = sh_move[i] & zero_root[i];
      sh_on_root[i] = counted[i] & ~beyond[i];
      sh_share[i] = counted[i] & ok[i];
      sh_fail_sel[i*W+:W] = first_failed & {W{beyond[i] & ok[i]}};
    end
  end

  // INCREMENTS OF THE GROUP
  // These go out with the group, so a root that the next group takes from it
  // starts from a base that credits releases, plus these. An outside root
  // gets the group's eliminations onto it. A new register gets its
  // allocation and the eliminations onto it, which is its whole count, and
  // the checks above keep it within COUNT_MAX.
  reg [  AFTER_W-1:0] total;
  reg [  AFTER_W-1:0] onto;
  reg [  AFTER_W-1:0] shared;
  reg [W*COUNT_W-1:0] root_after;
  reg [W*COUNT_W-1:0] new_after;

  always @* begin
    sh_root_inc = {W * COUNT_W{1'b0}};
    root_after  = {W * COUNT_W{1'b0}};
    new_after   = {W * COUNT_W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      total  = {{(AFTER_W - 1) {1'b0}}, 1'b1};
      onto   = {{(AFTER_W - 1) {1'b0}}, 1'b1};
      shared = {AFTER_W{1'b0}};
      for (m = 0; m < W; m = m + 1) begin
        total = total + {{(AFTER_W - 1) {1'b0}}, same_any[i*W+m]};
        onto = onto + {{(AFTER_W - 1) {1'b0}}, (counted[m] & ~beyond[m] & sh_root_alloc[m] &
                                                sh_root_sel[m*W+i]) | sh_fail_sel[m*W+i]};
        shared = shared + {{(AFTER_W - 1) {1'b0}}, same_any[i*W+m] & sh_on_root[m]};
      end
      if (counted[i] && sh_root_ext[i]) begin
        sh_root_inc[i*COUNT_W+:COUNT_W] = (shared > AFTER_LIMIT) ? COUNT_MAX : shared[COUNT_W-1:0];
      end
      root_after[i*COUNT_W+:COUNT_W] = (total > AFTER_LIMIT) ? COUNT_MAX : total[COUNT_W-1:0];
      new_after[i*COUNT_W+:COUNT_W]  = (onto > AFTER_LIMIT) ? COUNT_MAX : onto[COUNT_W-1:0];
    end
  end

  always @* begin
    for (i = 0; i < W; i = i + 1) begin
      sh_after[i*COUNT_W+:COUNT_W] = new_after[i*COUNT_W+:COUNT_W];
      for (m = 0; m < W; m = m + 1) begin
        if (sh_fail_sel[i*W+m]) sh_after[i*COUNT_W+:COUNT_W] = new_after[m*COUNT_W+:COUNT_W];
      end
      if (sh_on_root[i]) begin
        sh_after[i*COUNT_W+:COUNT_W] = sh_root_ext[i] ? sh_root_inc[i*COUNT_W+:COUNT_W] :
                                                        root_after[i*COUNT_W+:COUNT_W];
      end
    end
  end

endmodule
