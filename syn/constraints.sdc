# Desenzano-TLB timing constraints

# One clock at 450 MHz, times in picoseconds
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]

# Leave 50 ps of setup margin for jitter and residual skew, and 10 ps of hold margin for skew
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Pick the clock pin that the port delays are measured from
# The logic outside is clocked from the same tree, so its flip-flops see the clock
# as late as the ones inside. Measure every port delay from one flip-flop's clock
# pin, whose arrival is propagated at each corner once the tree exists and is zero
# before. Against the clock port, a 9,000-sink unit saw its flip-flops clocked 350
# to 400 ps later at the slow corner and 240 to 270 ps later at the fast corner,
# and a virtual clock's latency can match only one of the two. The pin is the first
# by name, and write_sdc fixes it for the later layout steps.
set reference_pins {}
foreach register [get_cells -hierarchical -filter "ref_name =~ DFF*"] {
  lappend reference_pins [get_full_name $register]/CLK
}
set reference_args {}
if { [llength $reference_pins] > 0 } {
  set reference_args [list -reference_pin [get_pins [lindex [lsort $reference_pins] 0]]]
}

# Give the logic outside 30 percent of the period on every port
set io_max [expr {$clock_period * 0.3}]

# Let inputs change 20 ps after the clock, below the 31 ps fast-corner clock-to-output of an ASAP7 flip-flop
set input_min 20

# Hold outputs 25 ps after the clock, above the 10 to 22 ps hold time of an ASAP7 flip-flop
set output_min -25

# Constrain every data port at both bounds
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk {*}$reference_args $data_inputs
set_input_delay -min $input_min -clock clk {*}$reference_args $data_inputs
set_output_delay -max $io_max -clock clk {*}$reference_args [all_outputs]
set_output_delay -min $output_min -clock clk {*}$reference_args [all_outputs]

# Drive inputs from a small buffer and load outputs with a short wire and a few gate inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
