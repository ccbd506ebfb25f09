# Ulundi-TSN timing constraints, 390.625 MHz, times in ps as the ASAP7 libraries use

set clock_period 2560
set clock_port   clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
# Hold gets its own small uncertainty, because the routed clock tree is propagated and
# the same edge launches and captures. The 50 ps of setup then applied to hold as well
# and asked for hold buffers on nearly every register-to-register path of the block.
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 10 [get_clocks core_clk]

# Ports are registered on the far side: give them a fifth of the period each way.
# The reset is synchronous and unbuffered until placement, so it is timed like data.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set_input_delay  -max 512 -clock core_clk $data_inputs
set_output_delay -max 512 -clock core_clk [all_outputs]

# The far-side register hangs on the same clock tree as this unit at the top level,
# so its edge comes one insertion delay after the clock port. Give the minimum delays
# that delay, 120 ps, below what the unit trees reach at the fast corner: inputs
# change that much later and outputs must hold that much longer. With 0 at the inputs,
# hold repair chained thousands of buffers behind the input ports, ran into its
# buffer limit and took setup slack from the port paths.
set far_clock_latency 120
set_input_delay  -min $far_clock_latency -clock core_clk $data_inputs
set_output_delay -min [expr { -$far_clock_latency }] -clock core_clk [all_outputs]

# Output load
set_load 2 [all_outputs]
