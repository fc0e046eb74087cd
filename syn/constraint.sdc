# Penstemon-TLB timing constraints (ASAP7, units of ps)

set clock_period 2222
set io_max 600
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays, maximum for setup and minimum for hold
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset is asynchronous at the flops, and its release is timed as a data input.
set_input_delay -max $io_max -clock clk [get_ports rst_n]
set_input_delay -min $io_min -clock clk [get_ports rst_n]
