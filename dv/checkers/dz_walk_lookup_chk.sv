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
    input wire [`DZ_VPN_W-1:4] s_mark_first,
    input wire [`DZ_VPN_W-1:4] s_mark_last,
    input wire invalidate_valid_reg,
    input wire [`DZ_FENCE_TYPE_W-1:0] invalidate_type_reg,
    input wire invalidate_address_reg,
    input wire [`DZ_VPN_W-1:4] invalidate_first_reg,
    input wire [`DZ_VPN_W-1:4] invalidate_last_reg,
    input wire s1_invalidate,
    input wire g_invalidate
);

  wire wide = invalidate_valid_reg && !invalidate_address_reg;
  wire address = invalidate_valid_reg && invalidate_address_reg;

  // The caches apply each fence mark in the next cycle, with its own address
  assert property (@(posedge clk) disable iff (rst) s_mark_valid |=> invalidate_valid_reg &&
                   (invalidate_type_reg == $past(
      s_mark_type
  )) && (invalidate_address_reg == $past(
      s_mark_address
  )) && (invalidate_first_reg == $past(
      s_mark_first
  )) && (invalidate_last_reg == $past(
      s_mark_last
  )))
  else $error("walk lookup: fence mark not applied in the next cycle");

  assert property (@(posedge clk) disable iff (rst) !s_mark_valid |=> !invalidate_valid_reg)
  else $error("walk lookup: invalidation without a fence mark");

  // An address fence orders only leaf PTEs, so it keeps every non-leaf entry
  assert property (@(posedge clk) disable iff (rst) address |-> !s1_invalidate && !g_invalidate)
  else $error("walk lookup: an address fence cleared non-leaf entries");

  // A wide fence clears the non-leaf entries of its stage
  assert property (@(posedge clk) disable iff (rst)
                   wide && (invalidate_type_reg == `DZ_FENCE_SFENCE) |-> s1_invalidate)
  else $error("walk lookup: a wide SFENCE.VMA left the stage-1 cache");

  assert property (@(posedge clk) disable iff (rst) wide && (HYP_EN != 0) &&
                   (invalidate_type_reg == `DZ_FENCE_HVVMA) |-> s1_invalidate && !g_invalidate)
  else $error("walk lookup: a wide HFENCE.VVMA cleared the wrong caches");

  assert property (@(posedge clk) disable iff (rst) wide && (HYP_EN != 0) &&
                   (invalidate_type_reg == `DZ_FENCE_HGVMA) |-> s1_invalidate && g_invalidate)
  else $error("walk lookup: a wide HFENCE.GVMA left non-leaf entries");

  assert property (@(posedge clk) disable iff (rst) g_invalidate |->
                   (invalidate_type_reg == `DZ_FENCE_HGVMA))
  else $error("walk lookup: G-stage cache cleared by a fence other than HFENCE.GVMA");

endmodule

bind dz_walk_lookup dz_walk_lookup_chk #(
    .HYP_EN(HYP_EN)
) walk_lookup_chk (
    .clk                   (clk),
    .rst                   (rst),
    .s_mark_valid          (s_mark_valid),
    .s_mark_type           (s_mark_type),
    .s_mark_address        (s_mark_address),
    .s_mark_first          (s_mark_first),
    .s_mark_last           (s_mark_last),
    .invalidate_valid_reg  (invalidate_valid_reg),
    .invalidate_type_reg   (invalidate_type_reg),
    .invalidate_address_reg(invalidate_address_reg),
    .invalidate_first_reg  (invalidate_first_reg),
    .invalidate_last_reg   (invalidate_last_reg),
    .s1_invalidate         (s1_invalidate),
    .g_invalidate          (g_invalidate)
);
