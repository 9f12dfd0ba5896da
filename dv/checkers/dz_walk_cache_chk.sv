// Walk cache checker

`include "dz_defs.vh"

module dz_walk_cache_chk #(
    parameter integer ENTRIES = 32,
    parameter integer TAG_W   = 8
) (
    input wire clk,
    input wire rst,
    input wire [ENTRIES-1:0] valid_reg,
    input wire [ENTRIES-1:0] level_hits_0,
    input wire [ENTRIES-1:0] level_hits_1,
    input wire [ENTRIES-1:0] level_hits_2,
    input wire [ENTRIES-1:0] level_hits_3,
    input wire [ENTRIES-1:0] fill_hits,
    input wire [ENTRIES-1:0] fill_select,
    input wire s_fill_valid,
    input wire s_fill_cancel,
    input wire s_invalidate_valid,
    input wire [TAG_W-1:0] s_fill_tag,
    input wire [TAG_W-1:0] s_invalidate_mask,
    input wire [TAG_W-1:0] s_invalidate_tag
);

  // One entry per key, so a lookup meets at most one entry per level
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      level_hits_0
  ) && $onehot0(
      level_hits_1
  ) && $onehot0(
      level_hits_2
  ) && $onehot0(
      level_hits_3
  ))
  else $error("walk cache: two entries match one lookup at one level");

  // A fill key is held at most once, so its match line can select the slot
  assert property (@(posedge clk) disable iff (rst) $onehot0(fill_hits))
  else $error("walk cache: two entries match one fill key");

  // A fill writes exactly one slot
  assert property (@(posedge clk) disable iff (rst) s_fill_valid |-> $onehot(fill_select))
  else $error("walk cache: fill selects no slot or several");

  // A fill that the same cycle's invalidation covers leaves no valid entry behind
  assert property (@(posedge clk) disable iff (rst) s_fill_valid && s_invalidate_valid &&
                   ((s_fill_tag & s_invalidate_mask) == (s_invalidate_tag & s_invalidate_mask)) |=>
                   $stable(
      valid_reg
  ) || ((valid_reg & ~$past(
      valid_reg
  )) == '0))
  else $error("walk cache: fill survived a covering invalidation");

  // A cancelled fill leaves no valid entry behind
  assert property (@(posedge clk) disable iff (rst) s_fill_valid && s_fill_cancel |=>
                   ((valid_reg & ~$past(
      valid_reg
  )) == '0))
  else $error("walk cache: cancelled fill left a valid entry");

  assert property (@(posedge clk) !$isunknown(valid_reg) || rst)
  else $error("walk cache: unknown valid bits");

endmodule

bind dz_walk_cache dz_walk_cache_chk #(
    .ENTRIES(ENTRIES),
    .TAG_W  (TAG_W)
) walk_cache_chk (
    .clk               (clk),
    .rst               (rst),
    .valid_reg         (valid_reg),
    .level_hits_0      (level_hits[0]),
    .level_hits_1      (level_hits[1]),
    .level_hits_2      (level_hits[2]),
    .level_hits_3      (level_hits[3]),
    .fill_hits         (fill_hits),
    .fill_select       (fill_select),
    .s_fill_valid      (s_fill_valid),
    .s_fill_cancel     (s_fill_cancel),
    .s_invalidate_valid(s_invalidate_valid),
    .s_fill_tag        (s_fill_tag),
    .s_invalidate_mask (s_invalidate_mask),
    .s_invalidate_tag  (s_invalidate_tag)
);
