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
  set_input_delay -max $input_delay_max -clock clk [all_inputs -no_clocks]
  set_input_delay -min $input_delay_min -clock clk [all_inputs -no_clocks]
  set_output_delay -max $output_delay_max -clock clk [all_outputs]
  set_output_delay -min $output_delay_min -clock clk [all_outputs]
} else {
  # A unit laid out alone takes the budgets of its ports from pnr/budgets.tcl,
  # as shares of the period used outside each port. At every connection of
  # edg_top the output's and the input's share add up to at least the period,
  # so a path from a flop of one unit to a flop of the next fits the period,
  # also through a unit that passes it on without a flop.
  #
  # For hold, an output that another unit reads must not change before 5% of
  # the period after the edge (139 ps), and an input from another unit assumes
  # no earlier change. The clock trees of the units with macros take about
  # that long at the fast corner, so their inputs need few hold buffers, and a
  # unit with a shallow tree delays its outputs in hold repair instead, where
  # setup has room. rst_n comes from a flop of the top's synchronizer,
  # which no unit holds to the promise, so it assumes only 1% (27.8 ps, below
  # the fast corner's clock-to-output of a flop).
  #
  # The flow reads a copy of this file from its results folder, so the table
  # is found through SDC_FILE there.
  if {[info exists ::env(SDC_FILE)]} {
    set constraints_dir [file dirname $::env(SDC_FILE)]
  } else {
    set constraints_dir [file dirname [info script]]
  }
  source [file join $constraints_dir pnr budgets.tcl]

  # the unit whose ports are all in the design
  set unit ""
  dict for {module rows} $unit_budgets {
    set found 1
    foreach port [dict keys $rows] {
      if {[llength [get_ports -quiet $port]] == 0} {
        set found 0
        break
      }
    }
    if {$found} {
      if {$unit ne ""} {
        error "the ports fit both $unit and $module in pnr/budgets.tcl"
      }
      set unit $module
    }
  }
  if {$unit eq ""} {
    error "no unit of pnr/budgets.tcl has these ports; rerun make pnr-budgets"
  }

  set budgeted 0
  dict for {port row} [dict get $unit_budgets $unit] {
    lassign $row direction max_share min_share
    set bits [get_ports $port]
    incr budgeted [llength $bits]
    if {$direction eq "input"} {
      set_input_delay -max [expr {$max_share * $clock_period}] -clock clk $bits
      set_input_delay -min [expr {$min_share * $clock_period}] -clock clk $bits
    } else {
      set_output_delay -max [expr {$max_share * $clock_period}] -clock clk $bits
      set_output_delay -min [expr {$min_share * $clock_period}] -clock clk $bits
    }
  }
  set port_count [expr {[llength [all_inputs -no_clocks]] + [llength [all_outputs]]}]
  if {$budgeted != $port_count} {
    error "$unit has $port_count port bits, pnr/budgets.tcl budgets $budgeted; rerun make pnr-budgets"
  }
}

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
