# Desenzano-TLB timing constraints

# One clock at 450 MHz, times in picoseconds
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]

# Leave 50 ps of setup margin for jitter and residual skew, and 10 ps of hold margin for skew
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Count port delays from the clock at one flip-flop of the block
# The logic around the block sits on the same balanced clock tree as the block's own flip-flops,
# so its edges arrive with theirs and not at the clock port. Timed from the port, every input
# would look a whole insertion delay early for hold (about 300 ps after the clock tree), and hold
# repair would pad every input path. The pin sees the ideal clock before the tree is built, and
# its propagated arrival at each corner after that.
set reference_flop [lindex [get_cells -hierarchical -filter "ref_name =~ DFF*"] 0]
set reference_pin [get_pins -of_objects $reference_flop -filter "direction == input && name == CLK"]

# Give the neighbouring logic 30 percent of the period for late arrival
set io_max [expr {$clock_period * 0.3}]

# Expect no data before 20 ps, about the fastest clock-to-output and wire of a neighbouring flop
set io_min 20

# Delay every data port by both budgets
# An output must hold for io_min after the edge, which is the hold time it meets outside.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay -min $io_min -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max $io_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock clk -reference_pin $reference_pin [all_outputs]

# Drive inputs from a small buffer and load outputs with a short wire and a few gate inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
