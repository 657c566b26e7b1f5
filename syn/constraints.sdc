# clock, 360 MHz
set clock_period 2780
create_clock -name clk -period $clock_period [get_ports clk]

# The whole block is told from a unit by its ports, because synthesis names
# the current design by a handle and not by its module name.
set whole_block [expr {[llength [get_ports -quiet apb_paddr_i*]] > 0 &&
                       [llength [get_ports -quiet host_pool_req_valid_i*]] > 0}]

# port budgets
if {$whole_block} {
  # Every port faces a block of the same clock that launches from and captures
  # into its own flops (host link, memory controller, APB bridge). Its flop and
  # wiring take at most 30% of the period, which leaves 70% to the logic here,
  # and at least 5%, which sets the hold checks at the ports.
  set input_delay_max [expr {0.30 * $clock_period}]
  set input_delay_min [expr {0.05 * $clock_period}]
  set output_delay_max [expr {0.30 * $clock_period}]
  set output_delay_min [expr {0.05 * $clock_period}]
} else {
  # A unit laid out on its own faces other units of the same clock at every
  # port. A path between two flops crosses the output logic of one unit,
  # sometimes a unit that passes it on without a flop, and the input logic of
  # the next. Each port gives the unit beside it 40% of the period, which
  # leaves 60% to the logic between a port and a flop here and 20% to a path
  # from port to port, the longest of which take about that in synthesis.
  # Data from another unit changes no earlier than 5% after the edge (a flop's
  # clock-to-output and a short wire), which sets the hold checks at the
  # inputs. An output takes no share of hold, because the clock-to-output of
  # the flop behind it covers the hold time of a flop in the next unit, and the
  # skew between units belongs to the clock tree of the joined build.
  set input_delay_max [expr {0.40 * $clock_period}]
  set input_delay_min [expr {0.05 * $clock_period}]
  set output_delay_max [expr {0.40 * $clock_period}]
  set output_delay_min [expr {0.00 * $clock_period}]
}

set_input_delay -max $input_delay_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# reset
if {$whole_block} {
  # rst_n drives only the clear pins of the two-flop reset synchronizer. Its
  # assertion is asynchronous by design and its release is retimed to clk by
  # the synchronizer, so no path from the port has a cycle to meet. The
  # synchronized reset to every other flop stays timed as recovery and removal
  # checks.
  set_false_path -from [get_ports rst_n]
} else {
  # A unit's rst_n is the synchronized reset, which reaches every flop of the
  # unit as one net. Until placement buffers that net its recovery and removal
  # checks mean nothing, so only data pins are timed before placement. The
  # layout takes this exception back before clock tree synthesis.
  set_false_path -from [get_ports rst_n]
}
