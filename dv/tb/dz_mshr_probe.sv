// Live fence probe of one MSHR file

`timescale 1ns / 1ps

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
