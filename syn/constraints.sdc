# Ulundi-TSN timing constraints, 390.625 MHz, times in ps as the ASAP7 libraries use

set clock_period 2560
set clock_port   clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
# Hold gets its own small uncertainty, because the routed clock tree is propagated and
# the same edge launches and captures. The 50 ps of setup then applied to hold as well
# and asked for hold buffers on nearly every register-to-register path of the block.
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 10 [get_clocks core_clk]

# Ports are registered on the far side: give them a fifth of the period each way
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set_input_delay  -max 512 -clock core_clk $data_inputs
set_input_delay  -min 0   -clock core_clk $data_inputs
set_output_delay -max 512 -clock core_clk [all_outputs]
set_output_delay -min 0   -clock core_clk [all_outputs]

# The reset is synchronous and unbuffered until placement, so it is timed like data
set_load 2 [all_outputs]
