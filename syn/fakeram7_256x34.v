// ASAP7 fakeram7_256x34 model for netlist simulation

module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output reg  [33:0] rd_out
);

  localparam integer DEPTH = 256;

  reg [33:0] mem[0:DEPTH-1];

  // Write or read one word. The outputs are unknown after a write or an idle cycle.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {34{1'bx}};
    end else if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {34{1'bx}};
    end
  end

`ifndef VERILATOR
  // Make the whole array unknown when an unknown enable, write enable or address may
  // write it, as the platform's own model does. Only a four-state simulator sees this.
  integer word;

  always @(posedge clk) begin
    if (ce_in !== 1'b0 && we_in !== 1'b0 && ^{ce_in, we_in, addr_in} === 1'bx) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem[word] <= {34{1'bx}};
      end
    end
  end
`endif

endmodule
