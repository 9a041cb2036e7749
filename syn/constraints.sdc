# CLOCK
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
# Units meet at registers with little logic on either side, so each side of a unit boundary gets
# a fifth of the period (625 ps) for clock-to-output, wire and setup, and the logic between a port
# and its register keeps the other four fifths. The minimum delays, 2% of the period, stand for a
# neighbour clocked through a tree like ours, which launches that long after the edge and needs
# its inputs held as long.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.20 * $clock_period}] -clock clk $data_inputs
set_input_delay -min [expr {0.02 * $clock_period}] -clock clk $data_inputs
set_output_delay -max [expr {0.20 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min [expr {-0.02 * $clock_period}] -clock clk [all_outputs]

# Reset is synchronous, so rst_n and the registered reset copies end at data pins and are timed
# as data. No register has an asynchronous reset pin, so the checks before placement, while the
# reset nets carry no buffers yet, all fall on data pins.
