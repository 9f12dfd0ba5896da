// Walk cache lookup checker

`include "dz_defs.vh"

module dz_walk_lookup_chk #(
    parameter integer HYP_EN = 1
) (
    input wire clk,
    input wire rst,
    input wire s_mark_valid,
    input wire [`DZ_FENCE_TYPE_W-1:0] s_mark_type,
    input wire s_mark_address,
    input wire s1_invalidate,
    input wire g_invalidate
);

  wire wide = s_mark_valid && !s_mark_address;
  wire address = s_mark_valid && s_mark_address;

  // Invalidate nothing without a fence mark
  assert property (@(posedge clk) disable iff (rst) !s_mark_valid |-> !s1_invalidate &&
                   !g_invalidate)
  else $error("walk lookup: invalidation without a fence mark");

  // An address fence orders only leaf PTEs, so it keeps every non-leaf entry
  assert property (@(posedge clk) disable iff (rst) address |-> !s1_invalidate && !g_invalidate)
  else $error("walk lookup: an address fence cleared non-leaf entries");

  // A wide fence clears the non-leaf entries of its stage
  assert property (@(posedge clk) disable iff (rst)
                   wide && (s_mark_type == `DZ_FENCE_SFENCE) |-> s1_invalidate)
  else $error("walk lookup: a wide SFENCE.VMA left the stage-1 cache");

  assert property (@(posedge clk) disable iff (rst) wide && (HYP_EN != 0) &&
                   (s_mark_type == `DZ_FENCE_HVVMA) |-> s1_invalidate && !g_invalidate)
  else $error("walk lookup: a wide HFENCE.VVMA cleared the wrong caches");

  assert property (@(posedge clk) disable iff (rst) wide && (HYP_EN != 0) &&
                   (s_mark_type == `DZ_FENCE_HGVMA) |-> s1_invalidate && g_invalidate)
  else $error("walk lookup: a wide HFENCE.GVMA left non-leaf entries");

  assert property (@(posedge clk) disable iff (rst) g_invalidate |->
                   (s_mark_type == `DZ_FENCE_HGVMA))
  else $error("walk lookup: G-stage cache cleared by a fence other than HFENCE.GVMA");

endmodule

bind dz_walk_lookup dz_walk_lookup_chk #(
    .HYP_EN(HYP_EN)
) walk_lookup_chk (
    .clk           (clk),
    .rst           (rst),
    .s_mark_valid  (s_mark_valid),
    .s_mark_type   (s_mark_type),
    .s_mark_address(s_mark_address),
    .s1_invalidate (s1_invalidate),
    .g_invalidate  (g_invalidate)
);
