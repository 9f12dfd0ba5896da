// ASAP7 flip-flop model for Verilator

// Model the one flip-flop cell that synthesis maps to, because the platform's model
// is a primitive table that Verilator does not read.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
