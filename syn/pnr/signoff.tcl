# figures of the routed unit, one name and value a line, for report.py
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set physical_only [find_physical_only_masters]

set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

# a signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set report [open $::env(REPORTS_DIR)/signoff.txt w]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]
puts $report [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]
foreach corner $::env(CORNERS) {
  puts $report [format "setup_%s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold_%s %.1f" $corner [worst_slack -min -corner $corner]]
}
puts $report "unrouted $unrouted"
close $report

# worst setup and hold path of each corner
set paths $::env(REPORTS_DIR)/signoff_paths.txt
file delete $paths
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner >> $paths
  report_checks -path_delay min -corner $corner >> $paths
}

# worst paths by kind at each corner, against the port budgets
set kinds $::env(REPORTS_DIR)/signoff_kinds.txt
file delete $kinds
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set launch [all_registers -clock_pins]
set capture [all_registers -data_pins]
foreach corner $::env(CORNERS) {
  foreach {kind from to} [list "input to output" $inputs $outputs "input to register" $inputs $capture \
      "register to output" $launch $outputs "register to register" $launch $capture] {
    foreach delay {max min} {
      set file [open $kinds a]
      puts $file "$corner $delay, $kind"
      close $file
      report_checks -path_delay $delay -corner $corner -from $from -to $to -format summary \
          -group_path_count 3 >> $kinds
    }
  }
}
