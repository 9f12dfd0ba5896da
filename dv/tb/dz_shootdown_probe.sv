// Live fence probe of the sequencer

`timescale 1ns / 1ps

module dz_shootdown_probe #(
    parameter int NUM_CORES = 8,
    parameter int PTR_W = 4
) (
    input logic                 clk,
    input logic                 rst,
    input logic [NUM_CORES-1:0] held_reg,
    input logic [NUM_CORES-1:0] streamed_reg,
    input logic [    PTR_W-1:0] head_reg,
    input logic [    PTR_W-1:0] issue_reg,
    input logic [    PTR_W-1:0] l1_sent_reg,
    input logic [    PTR_W-1:0] drain_sent_reg,
    input logic [    PTR_W-1:0] drain_done_reg,
    input logic                 starve
);

  import dz_live_probe_pkg::*;

  longint unsigned stamp = 0;

  always @(posedge clk) begin
    stamp <= stamp + 1;
    if (!rst && get_period() > 0 && stamp % get_period() == 0) begin
      $display(
          "[%0d] probe %m: held %b streamed %b head %0d issue %0d l1 %0d drain sent %0d done %0d starve %0d",
          stamp, held_reg, streamed_reg, head_reg, issue_reg, l1_sent_reg, drain_sent_reg,
          drain_done_reg, starve);
    end
  end

endmodule

bind dz_shootdown dz_shootdown_probe #(
    .NUM_CORES(NUM_CORES),
    .PTR_W(PTR_W)
) u_live_probe (
    .clk(clk),
    .rst(rst),
    .held_reg(held_reg),
    .streamed_reg(streamed_reg),
    .head_reg(head_reg),
    .issue_reg(issue_reg),
    .l1_sent_reg(l1_sent_reg),
    .drain_sent_reg(drain_sent_reg),
    .drain_done_reg(drain_done_reg),
    .starve(starve)
);
