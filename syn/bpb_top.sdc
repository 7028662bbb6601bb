# Timing constraints of bpb_top

set clk_period 16.276
set io_max [expr {0.30 * $clk_period}]
set io_min 0.0

# One clock of 61.44 MHz
create_clock -name clk -period $clk_period [get_ports clk]

# Inputs from logic on the same clock, which takes up to 30 % of the period
set input_ports [get_ports -filter "direction == input" {s_axis_* m_axis_* p* rst_n}]
set_input_delay -clock clk -max $io_max $input_ports
set_input_delay -clock clk -min $io_min $input_ports

# Outputs to logic on the same clock, which keeps 30 % of the period for itself
set output_ports [get_ports -filter "direction == output" {s_axis_* m_axis_* p* irq}]
set_output_delay -clock clk -max $io_max $output_ports
set_output_delay -clock clk -min $io_min $output_ports
