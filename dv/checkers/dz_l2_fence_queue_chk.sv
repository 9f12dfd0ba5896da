// L2 fence queue checker

`include "dz_defs.vh"

module dz_l2_fence_queue_chk #(
    parameter integer DEPTH   = 8,
    parameter integer DEPTH_W = 3
) (
    input logic             clk,
    input logic             rst,
    input logic             s_fence_valid,
    input logic [DEPTH_W:0] head_reg,
    input logic [DEPTH_W:0] tail_reg,
    input logic             step_valid_reg,
    input logic             step_side_reg,
    input logic             step_read_reg,
    input logic             step_range_reg,
    input logic             step_flush_all_reg,
    input logic             step_sweep_reg,
    input logic             m_step_ready
);

  // Never more descriptors than entries
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) s_fence_valid |->
      (tail_reg - head_reg) != (DEPTH_W + 1)'(DEPTH));
  a_occupancy :
  assert property (@(posedge clk) disable iff (rst) (tail_reg - head_reg) <= (DEPTH_W + 1)'(DEPTH));

  // A side step is a single page read nowhere, never a range, sweep or flush
  a_side_step_kind :
  assert property (@(posedge clk) disable iff (rst) step_valid_reg && step_side_reg |->
      !step_read_reg && !step_range_reg && !step_flush_all_reg && !step_sweep_reg);

  // A side step never waits
  a_side_step_ready :
  assert property (@(posedge clk) disable iff (rst) step_valid_reg && step_side_reg |->
      m_step_ready);

endmodule

bind dz_l2_fence_queue dz_l2_fence_queue_chk #(
    .DEPTH  (DEPTH),
    .DEPTH_W(DEPTH_W)
) u_l2_fence_queue_chk (.*);
