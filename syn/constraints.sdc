# Desenzano-TLB timing constraints

# One clock at 450 MHz, times in picoseconds
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Pick the clock pin that the port delays are measured from
# The logic outside the ports is clocked from the same tree, so its flip-flops see the
# clock as late as the flip-flops inside do. Measure every port delay from the clock pin
# of one flip-flop, because its arrival is propagated at each corner once the tree is
# built, while a delay against the clock port alone starts about 300 ps (slow corner)
# or 250 ps (fast corner) ahead of the flip-flops on a block of 9,000 sinks. Before the
# tree exists the clock is ideal and the pin's arrival is zero, so nothing changes there.
# The pin is the first by name, which write_sdc then fixes for the later layout steps.
set reference_pins {}
foreach register [get_cells -hierarchical -filter "ref_name =~ DFF*"] {
  lappend reference_pins [get_full_name $register]/CLK
}
set reference_args {}
if { [llength $reference_pins] > 0 } {
  set reference_args [list -reference_pin [get_pins [lindex [lsort $reference_pins] 0]]]
}

# Budget the ports
# Late arrival and late required time: 30 percent of the period for the logic outside.
set io_max [expr {$clock_period * 0.3}]
# Early input arrival: below the fastest clock-to-output of an ASAP7 flip-flop (31 ps at
# the fast corner), leaving 11 ps for skew between the two trees.
set input_min 20
# Early output required time: the hold time of the flip-flop outside, 10 ps at the fast
# corner and 22 ps at the slow one, with 3 ps for skew.
set output_min -25
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk {*}$reference_args $data_inputs
set_input_delay -min $input_min -clock clk {*}$reference_args $data_inputs
set_output_delay -max $io_max -clock clk {*}$reference_args [all_outputs]
set_output_delay -min $output_min -clock clk {*}$reference_args [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
