# CLOCK
# 2352 ps is one picosecond inside the 425 MHz period, so the constraint errs on the fast side.
set clock_period 2352
create_clock -name clk -period $clock_period [get_ports clk_i]

# The port delays refer to a virtual clock that stands for the clock at the
# neighbours' flops. Layout gives it the insertion delay of this block's tree, so
# that hold at the inputs does not have to cover the whole tree.
create_clock -name clk_ports -period $clock_period

# PORT DELAYS
# Neighbouring blocks launch and capture from flops on the same clock. The
# maximum leaves them a fifth of the period. The minimum is a clock-to-output
# time at the inputs and a capture hold time at the outputs.
set io_max [expr {0.2 * $clock_period}]
set input_min 50
set output_min -50

set inputs [get_ports -filter {direction == input && name != clk_i} *]
set outputs [all_outputs]

set_input_delay -max $io_max -clock clk_ports $inputs
set_input_delay -min $input_min -clock clk_ports $inputs
set_output_delay -max $io_max -clock clk_ports $outputs
set_output_delay -min $output_min -clock clk_ports $outputs

# RESET
# rst_ni is asserted asynchronously and released through the two-flop
# synchronizer at the top, so the port has no timed relation to clk. It keeps
# the port delays above only so that every port is constrained. Recovery and
# removal are still checked from the synchronizer output.
set_false_path -from [get_ports rst_ni]
