# Liberty functions against the platform's cell models

# Prove that every cell type of the netlist does in its Liberty function what the
# platform's Verilog model of the cell does, so that the netlist converted to logic
# simulates the cells as the reset run in Icarus does. The flip-flop models are
# user-defined primitives, which Yosys cannot read, so each flip-flop is compared
# with a plain positive-edge register instead.
yosys -import
set cells [split [string trim [read [open $::env(DZ_GATE_USED)]]] "\n"]
set flops [split [string trim [read [open $::env(DZ_GATE_FLOPS)]]] "\n"]

# Read each cell model under its own name
read_verilog $::env(DZ_GATE_MODELS)
set reference [open $::env(DZ_GATE_WORK)/flop_reference.v w]
foreach cell $flops {
  puts $reference "module $cell (output reg Q, input D, input CLK);"
  puts $reference "  always @(posedge CLK) Q <= D;"
  puts $reference "endmodule"
}
close $reference
read_verilog $::env(DZ_GATE_WORK)/flop_reference.v
yosys proc
foreach cell $cells {
  yosys rename $cell model_$cell
}

# Read the Liberty functions under the cells' names
foreach lib $::env(DZ_GATE_LIBS) {
  read_liberty -ignore_miss_func -ignore_miss_dir $lib
}

# Compare each used cell, outputs equal from a common zero state
set compared 0
foreach cell $cells {
  miter -equiv -flatten -make_assert model_$cell $cell miter_$cell
  sat -verify -prove-asserts -tempinduct -set-init-zero -seq 1 miter_$cell
  incr compared
  log -stdout "check_cells: $cell matches its model"
}
log -stdout "check_cells: $compared cell types, 0 differ"
