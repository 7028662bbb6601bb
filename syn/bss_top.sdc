# Timing constraints of bss_top

set clk_period 16.276
set io_max [expr {0.30 * $clk_period}]
set io_min 0.0

# One clock of 61.44 MHz
create_clock -name clk -period $clk_period [get_ports clk]

# We keep 0.25 ns of setup margin for the jitter of the reference clock, which
# the block does not filter, and 0.10 ns of hold margin for the clock skew
# that extraction may still add after the tree is built.
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# Ports
set input_ports [get_ports -filter "direction == input" {s_axis_* m_axis_* p* rst_n}]
set output_ports [get_ports -filter "direction == output" {s_axis_* m_axis_* p* irq}]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $input_ports
set_load 0.010 $output_ports

# Inputs from logic on the same clock, which takes up to 30 % of the period
set_input_delay -clock clk -max $io_max $input_ports
set_input_delay -clock clk -min $io_min $input_ports

# Outputs to logic on the same clock, which keeps 30 % of the period for itself
set_output_delay -clock clk -max $io_max $output_ports
set_output_delay -clock clk -min $io_min $output_ports

# The synchronous reset reaches every register and gets its buffer tree only at
# placement, so until then it is left out of timing and only data pins are
# timed. The layout's floorplan hook removes this exception again, and from
# placement on rst_n is timed like any other input.
set_false_path -from [get_ports rst_n]
