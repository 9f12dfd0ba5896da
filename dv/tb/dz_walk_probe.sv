// Live fence probe of one walker

`timescale 1ns / 1ps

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
