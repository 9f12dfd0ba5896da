// Superpage array checker

`include "dz_defs.vh"

module dz_sp_array_chk #(
    parameter integer ENTRIES = 32
) (
    input logic clk,
    input logic rst,

    input logic [ENTRIES-1:0] hit_match,
    input logic [ENTRIES-1:0] overlap,
    input logic [ENTRIES-1:0] fill_select,
    input logic               fill_valid,
    input logic               fence_valid
);

  // No two valid entries match any address
  a_one_entry_hits :
  assert property (@(posedge clk) disable iff (rst) $onehot0(hit_match));

  // A fill writes exactly one slot
  a_one_fill_slot :
  assert property (@(posedge clk) disable iff (rst) fill_valid |-> $onehot(fill_select));

  // A fill never meets a fence in one cycle
  a_fill_or_fence :
  assert property (@(posedge clk) disable iff (rst) !(fill_valid && fence_valid));

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^overlap;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind dz_sp_array dz_sp_array_chk #(.ENTRIES(ENTRIES)) u_sp_array_chk (.*);
