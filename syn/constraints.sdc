# clock, 360 MHz
set clock_period 2780
create_clock -name clk -period $clock_period [get_ports clk]

# port budgets
# Every port faces a block of the same clock that launches from and captures
# into its own flops (host link, memory controller, APB bridge). Its flop and
# wiring take at most 30% of the period, which leaves 70% to the logic here,
# and at least 5%, which sets the hold checks at the ports.
set port_delay_max [expr {0.30 * $clock_period}]
set port_delay_min [expr {0.05 * $clock_period}]

set_input_delay -max $port_delay_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $port_delay_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $port_delay_max -clock clk [all_outputs]
set_output_delay -min $port_delay_min -clock clk [all_outputs]

# asynchronous reset
# rst_n drives only the clear pins of the two-flop reset synchronizer. Its
# assertion is asynchronous by design and its release is retimed to clk by the
# synchronizer, so no path from the port has a cycle to meet. The synchronized
# reset to every other flop stays timed as recovery and removal checks.
set_false_path -from [get_ports rst_n]
