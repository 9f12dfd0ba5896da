// Live fence probes

`timescale 1ns / 1ps

`include "dz_defs.vh"

package dz_live_probe_pkg;

  // Report period in cycles, zero when off (+live_probe=N)
  int period = 0;
  bit period_read = 1'b0;

  // Age at which an open slot, MSHR or walk is reported once
  int stuck_age = 4000;

  // Event counts over the whole run
  longint unsigned walk_starts = 0;
  longint unsigned walk_nofill_starts = 0;
  longint unsigned walk_marked_ends = 0;
  longint unsigned slot_restarts = 0;
  longint unsigned starve_cycles = 0;

  function automatic int get_period();
    if (!period_read) begin
      period_read = 1'b1;
      if (!$value$plusargs("live_probe=%d", period)) period = 0;
      if (!$value$plusargs("live_probe_age=%d", stuck_age)) stuck_age = 4000;
    end
    return period;
  endfunction

endpackage

// Miss slots of one L1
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

// MSHR states of one slice
module dz_mshr_probe #(
    parameter int MSHR_ENTRIES = 16
) (
    input logic       clk,
    input logic       rst,
    input logic [2:0] state_reg   [MSHR_ENTRIES],
    input logic       nofill_reg  [MSHR_ENTRIES],
    input logic       finish_valid,
    input logic       finish_marked
);

  import dz_live_probe_pkg::*;

  longint unsigned stamp = 0;
  int age[MSHR_ENTRIES];
  bit told[MSHR_ENTRIES];

  always @(posedge clk) begin
    stamp <= stamp + 1;
    if (rst || get_period() == 0) begin
      foreach (age[k]) begin
        age[k]  <= 0;
        told[k] <= 1'b0;
      end
    end else begin
      if (finish_valid && finish_marked) walk_marked_ends++;
      foreach (age[k]) begin
        if (state_reg[k] == 3'd0) begin
          age[k]  <= 0;
          told[k] <= 1'b0;
        end else begin
          age[k] <= age[k] + 1;
          if (age[k] >= stuck_age && !told[k]) begin
            told[k] <= 1'b1;
            $display("[%0d] probe %m: entry %0d busy %0d cycles, state %0d nofill %0d", stamp, k,
                     age[k], state_reg[k], nofill_reg[k]);
          end
        end
      end
      if (period > 0 && stamp % period == 0) begin
        int count[8];
        int nofill;
        nofill = 0;
        foreach (count[s]) count[s] = 0;
        foreach (state_reg[k]) begin
          count[state_reg[k]]++;
          if (state_reg[k] != 3'd0 && nofill_reg[k]) nofill++;
        end
        $display(
            "[%0d] probe %m: free %0d pending %0d walking %0d waiter %0d replay %0d replaying %0d, nofill %0d",
            stamp, count[0], count[1], count[2], count[3], count[4], count[5], nofill);
      end
    end
  end

endmodule

// Walk contexts of one slice
module dz_walk_probe #(
    parameter int CONTEXTS = 4
) (
    input logic       clk,
    input logic       rst,
    input logic [2:0] phase_reg [0:CONTEXTS-1],
    input logic       marked_reg[0:CONTEXTS-1],
    input logic       nofill_reg[0:CONTEXTS-1],
    input logic       start_fire,
    input logic       start_nofill
);

  import dz_live_probe_pkg::*;

  longint unsigned stamp = 0;

  always @(posedge clk) begin
    stamp <= stamp + 1;
    if (!rst && get_period() != 0) begin
      if (start_fire) begin
        walk_starts++;
        if (start_nofill) walk_nofill_starts++;
      end
      if (period > 0 && stamp % period == 0) begin
        string line;
        line = "";
        for (int i = 0; i < CONTEXTS; i++)
          line = {line, $sformatf(" %0d%s%s", phase_reg[i], marked_reg[i] ? "m" : "",
                                  nofill_reg[i] ? "n" : "")};
        $display("[%0d] probe %m: phases%s, walks %0d nofill %0d marked ends %0d restarts %0d starve cycles %0d",
                 stamp, line, walk_starts, walk_nofill_starts, walk_marked_ends, slot_restarts,
                 starve_cycles);
      end
    end
  end

endmodule

// Sequencer stream position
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

bind dz_mshr dz_mshr_probe #(
    .MSHR_ENTRIES(MSHR_ENTRIES)
) u_live_probe (
    .clk(clk),
    .rst(rst),
    .state_reg(state_reg),
    .nofill_reg(nofill_reg),
    .finish_valid(finish_valid),
    .finish_marked(finish_marked)
);

bind dz_walk_context dz_walk_probe #(
    .CONTEXTS(CONTEXTS)
) u_live_probe (
    .clk(clk),
    .rst(rst),
    .phase_reg(phase_reg),
    .marked_reg(marked_reg),
    .nofill_reg(nofill_reg),
    .start_fire(start_fire),
    .start_nofill(start_nofill)
);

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
