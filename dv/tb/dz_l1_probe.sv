// Live fence probe of one L1

`timescale 1ns / 1ps

module dz_l1_probe #(
    parameter int NUM_SLOTS = 4,
    parameter int COUNT_W = 4
) (
    input logic               clk,
    input logic               rst,
    input logic [        1:0] slot_state_reg[NUM_SLOTS],
    input logic [COUNT_W-1:0] slot_count_reg[NUM_SLOTS],
    input logic [NUM_SLOTS-1:0] slot_fenced_reg,
    input logic               fence_valid,
    input logic               starve_reg
);

  import dz_live_probe_pkg::*;

  longint unsigned stamp = 0;
  int age[NUM_SLOTS];
  bit told[NUM_SLOTS];
  logic [1:0] state_before[NUM_SLOTS];

  // Track slot ages and restarts, a return from sent or returned to waiting
  always @(posedge clk) begin
    stamp <= stamp + 1;
    foreach (state_before[k]) state_before[k] <= slot_state_reg[k];
    if (rst || get_period() == 0) begin
      foreach (age[k]) begin
        age[k]  <= 0;
        told[k] <= 1'b0;
      end
    end else begin
      if (starve_reg) starve_cycles++;
      foreach (age[k]) begin
        if (slot_state_reg[k] == 2'd0) begin
          age[k]  <= 0;
          told[k] <= 1'b0;
        end else begin
          age[k] <= age[k] + 1;
          if (slot_state_reg[k] == 2'd1 && state_before[k] >= 2'd2) slot_restarts++;
          if (age[k] >= stuck_age && !told[k]) begin
            told[k] <= 1'b1;
            $display("[%0d] probe %m: slot %0d open %0d cycles, state %0d restarts %0d fenced %0d",
                     stamp, k, age[k], slot_state_reg[k], slot_count_reg[k], slot_fenced_reg[k]);
          end
        end
      end
      if (period > 0 && stamp % period == 0) begin
        string line;
        line = "";
        foreach (age[k]) line = {line, $sformatf(" %0d/%0d/%0d", slot_state_reg[k], slot_count_reg[k], age[k])};
        $display("[%0d] probe %m: slots state/restarts/age%s starve %0d", stamp, line, starve_reg);
      end
    end
  end

endmodule

bind dz_l1_slots dz_l1_probe #(
    .NUM_SLOTS(NUM_SLOTS),
    .COUNT_W  (COUNT_W)
) u_live_probe (
    .clk(clk),
    .rst(rst),
    .slot_state_reg(slot_state_reg),
    .slot_count_reg(slot_count_reg),
    .slot_fenced_reg(fences.slot_fenced_reg),
    .fence_valid(fence_valid),
    .starve_reg(starve_reg)
);
