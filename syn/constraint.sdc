# Chojnice-BPU timing constraints

current_design $::env(DESIGN_NAME)

# Core clock, 400 MHz
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# Port reference clock
# The logic on the far side of a port is clocked from the same top-level tree, so port delays
# are taken from a virtual clock that carries the tree's insertion delay. The core clock carries
# the same value as ideal latency until the flow propagates it through the built tree.
set clk_latency $::env(CHJ_CLOCK_LATENCY)
create_clock -name clk_io -period $clk_period
set_clock_latency $clk_latency [get_clocks {clk clk_io}]

# Boundary budget
# Logic on the far side of every port takes 40% of the cycle. Inputs change
# no earlier than 100 ps after the edge, and receivers hold outputs for 50 ps.
set io_max_delay [expr {0.4 * $clk_period}]
set input_min_delay 100
set output_min_delay -50

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk_io -max $io_max_delay $data_inputs
set_input_delay -clock clk_io -min $input_min_delay $data_inputs
set_output_delay -clock clk_io -max $io_max_delay [all_outputs]
set_output_delay -clock clk_io -min $output_min_delay [all_outputs]
