// SRAM macro model check
`timescale 1ns / 10ps

module tb_gate_ram;

  localparam integer DEPTH = 256;
  localparam integer WIDTH = 128;
  localparam integer ADDR_W = 8;

  reg clk = 1'b0;
  reg ce_in = 1'b0;
  reg we_in = 1'b0;
  reg [ADDR_W-1:0] addr_in = {ADDR_W{1'b0}};
  reg [WIDTH-1:0] wd_in = {WIDTH{1'b0}};
  wire [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] expected[0:DEPTH-1];
  integer checks = 0;
  integer failures = 0;
  integer address;

  fakeram_256x128 u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

  always #1.111 clk = !clk;

  // Compare the read port with a value, bit for bit including unknowns
  task check_output;
    input [WIDTH-1:0] value;
    input [8*40-1:0] what;
    begin
      checks = checks + 1;
      if (rd_out !== value) begin
        failures = failures + 1;
        $display("tb_gate_ram: %0s: read %h, expected %h", what, rd_out, value);
      end
    end
  endtask

  // Apply one operation at the next rising edge
  task operate;
    input enable;
    input write;
    input [ADDR_W-1:0] address_value;
    input [WIDTH-1:0] data;
    begin
      @(negedge clk);
      ce_in   = enable;
      we_in   = write;
      addr_in = address_value;
      wd_in   = data;
      @(posedge clk);
      #0.3;
    end
  endtask

  // One pattern word for an address and a pass
  function [WIDTH-1:0] pattern;
    input integer address_value;
    input integer pass;
    begin
      pattern = {4{address_value[7:0] ^ pass[7:0], 24'h5a_c3_0f ^ {3{pass[7:0]}}}};
    end
  endfunction

  initial begin
    // Write every word, then overwrite half of them with a second pattern
    $display("tb_gate_ram: writing %0d words", DEPTH);
    for (address = 0; address < DEPTH; address = address + 1) begin
      operate(1'b1, 1'b1, address, pattern(address, 1));
      expected[address] = pattern(address, 1);
      check_output({WIDTH{1'bx}}, "output after a write");
    end
    for (address = 0; address < DEPTH; address = address + 2) begin
      operate(1'b1, 1'b1, address, ~pattern(address, 1) & pattern(address, 2));
      expected[address] = ~pattern(address, 1) & pattern(address, 2);
    end

    // Read every word, one cycle after its clock edge, with an idle cycle between some
    $display("tb_gate_ram: reading %0d words", DEPTH);
    for (address = 0; address < DEPTH; address = address + 1) begin
      operate(1'b1, 1'b0, address, {WIDTH{1'b0}});
      check_output(expected[address], "read data one cycle after the edge");
      if (address % 16 == 0) begin
        operate(1'b0, 1'b0, address, {WIDTH{1'b0}});
        check_output({WIDTH{1'bx}}, "output after an idle cycle");
      end
    end

    // Check that read data changes only at the edge
    operate(1'b1, 1'b0, 8'd3, {WIDTH{1'b0}});
    @(negedge clk);
    addr_in = 8'd4;
    #0.5;
    check_output(expected[3], "output held until the next edge");

    // An unknown write enable makes the array unknown
    $display("tb_gate_ram: unknown write enable");
    operate(1'b1, 1'bx, 8'd7, {WIDTH{1'b0}});
    check_output({WIDTH{1'bx}}, "output after an unknown write enable");
    operate(1'b1, 1'b0, 8'd200, {WIDTH{1'b0}});
    check_output({WIDTH{1'bx}}, "word after an unknown write enable");

    $display("tb_gate_ram: %0d passed, %0d failed", checks - failures, failures);
    $finish;
  end

endmodule
