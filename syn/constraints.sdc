# Ulundi-TSN timing constraints, 390.625 MHz, times in ps as the ASAP7 libraries use

set clock_period 2560
set clock_port   clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
# Hold gets its own small uncertainty, because the routed clock tree is propagated and
# the same edge launches and captures. The 50 ps of setup then applied to hold as well
# and asked for hold buffers on nearly every register-to-register path of the block.
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 10 [get_clocks core_clk]

# The far-side register sits on the top-level tree, balanced with this unit's own
# registers, so its edge comes one insertion delay of this unit after the clock port,
# at each corner. Give every port delay against the clock pin of one of the unit's
# own flip-flops, which follows that delay once the tree is built and adds nothing
# while the clock is ideal, so a port check against one of the unit's registers sees
# no insertion delay. RAM macros are left out, because the tree reaches their clock
# pins far earlier than the registers.
set reference_flops [get_cells -quiet -filter "is_memory == false" [all_registers -edge_triggered]]
set reference_pin [get_pins -of_objects [lindex $reference_flops 0] -filter "is_clock"]

# Give the far side a fifth of the period each way, counted from its own clock edge.
# The reset is synchronous and unbuffered until placement, so it is timed like data.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set_input_delay  -max 512 -reference_pin $reference_pin -clock core_clk $data_inputs
set_output_delay -max 512 -reference_pin $reference_pin -clock core_clk [all_outputs]

# Let inputs change at the far-side edge and outputs hold only until it. The far
# register's clock-to-output is left as margin for the skew between units, and its
# hold time is met by the input check of the unit it sits in.
set_input_delay  -min 0 -reference_pin $reference_pin -clock core_clk $data_inputs
set_output_delay -min 0 -reference_pin $reference_pin -clock core_clk [all_outputs]

# Output load
set_load 2 [all_outputs]
