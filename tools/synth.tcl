lassign $argv build out_dir threads
set top edg_top
set stages_dir ""
set parameters {}
set words [lrange $argv 3 end]
while {[llength $words] > 0} {
  set words [lassign $words word]
  switch -- $word {
    -top {set words [lassign $words top]}
    -stages {set words [lassign $words stages_dir]}
    default {lappend parameters $word}
  }
}
if {$build eq "" || $out_dir eq "" || $threads eq "" || $top eq "" || [llength $parameters] == 0} {
  error "usage: gatesyn tools/synth.tcl BUILD OUT_DIR THREADS \[-top MODULE\] \[-stages DIR\] NAME=VALUE.."
}
if {![info exists env(FLOW_HOME)]} {
  error "FLOW_HOME is not set, so the ASAP7 libraries cannot be found"
}
set failures {}

# asap7 slow corner, rvt
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set lef_dir $platform/lef
set cell_libs [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macros {fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_64x256
    fakeregfile_32x46 fakeregfile_64x64}

# The macro libraries are in ns and pF. They are read after the cells so that
# every time in this script and in the constraints stays in ps.
set macro_libs {}
set macro_lefs {}
foreach macro $macros {
  lappend macro_libs $lib_dir/$macro.lib
  lappend macro_lefs $lef_dir/$macro.lef
}

# the platform keeps the smallest drives, scan flops and clock gates out of layout
set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} [concat $cell_libs $macro_libs]
read_lef [concat $lef_dir/asap7_tech_1x_201209.lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef $macro_lefs]

# sources, relative to the repository root
set sources {}
set list_file [open rtl/edg.f]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} continue
  if {[string match "-*" $line] || [string match "+*" $line]} {
    error "rtl/edg.f: option lines are not read here: $line"
  }
  lappend sources $line
}
close $list_file
lappend sources rtl/common/edg_ram_1rw_asap7.sv rtl/common/edg_ram_1r1w_asap7.sv

set rtl_options [list -top $top -define EDG_ASAP7_MACROS]
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}$sources

# An array over 4096 bits in flops stops the run, because it belongs behind
# the RAM wrappers and the layout flow refuses it too. Registers keep the
# polarity of the source so that the equivalence check can pair them.
set_memory_limit 4096
set_reset_inputs rst_n
set_design_rules -same_polarity
read_sdc syn/constraints.sdc

# a unit for layout also gets the stages and the reference of its equivalence check
#
# The whole block is built for 90% of the period and timed at the full period.
# Synthesis spends the time that its estimate of the layout leaves over on area,
# and that estimate counts on layout to buffer the large fan-outs, which the
# report before layout leaves unbuffered, so the report needs the margin.
if {$stages_dir ne ""} {
  write_reference -findings $out_dir/reference_findings.txt $out_dir/reference.v
  synthesize -stages $stages_dir
} else {
  synthesize -period [expr {0.9 * [get_property [get_clocks clk] period]}]
}

# figures
set cell_count [llength [get_cells *]]
set area 0.0
foreach cell [get_cells *] {
  set area [expr {$area + [get_property $cell area]}]
}
set slack [worst_slack -max]
set negative_total [total_negative_slack -max]

set macro_lines {}
set macro_total 0
set macro_area 0.0
foreach macro $macros {
  set instances [get_cells -quiet -filter "ref_name == $macro" *]
  incr macro_total [llength $instances]
  foreach cell $instances {
    set macro_area [expr {$macro_area + [get_property $cell area]}]
  }
  lappend macro_lines [format "  %-20s %6d" $macro [llength $instances]]
}
set register_count [expr {[llength [all_registers -cells]] - $macro_total}]
if {$macro_total == 0 && $top eq "edg_top"} {
  lappend failures "no RAM macro was instantiated"
}

report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
write_netlist $out_dir/netlist.v

# Endpoints with up to half the period to spare are grouped too, so the 20
# worst path groups are listed also where fewer of them fail.
set near_margin [expr {0.5 * [get_property [get_clocks clk] period]}]
report_checks -path_count 1000000 -slack_max $near_margin -format end > $out_dir/near_ends.txt

# endpoints by unit and by register pair
proc unit_of {pin} {
  if {[string first . $pin] < 0} {
    return ports
  }
  foreach part [split $pin .] {
    if {[string match u_* $part]} {
      regsub -all {\[[0-9]+\]} [string range $part 2 end] {} part
      return $part
    }
  }
  return top
}

proc path_point {name} {
  if {[string first / $name] < 0} {
    return [get_ports $name]
  }
  return [get_pins $name]
}

proc register_of {pin} {
  regsub {/[A-Za-z0-9_]+$} $pin {} name
  regsub {\$.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

set units [dict create]
set groups [dict create]
set endpoint_count 0
set ends_file [open $out_dir/near_ends.txt]
foreach line [split [read $ends_file] "\n"] {
  if {[string trim $line] eq ""} continue
  if {$line eq "no path is found" && $slack >= $near_margin} continue
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end end_slack start]} {
    lappend failures "unparsed line in near_ends.txt: $line"
    continue
  }
  set failing [expr {$end_slack < 0 ? 1 : 0}]
  incr endpoint_count $failing
  set unit_key [list [unit_of $start] [unit_of $end]]
  if {![dict exists $units $unit_key]} {
    dict set units $unit_key [list $end_slack 0 0 0.0]
  }
  lassign [dict get $units $unit_key] worst near count total
  dict set units $unit_key [list [expr {min($worst, $end_slack)}] [incr near] \
      [expr {$count + $failing}] [expr {$total + min(0.0, $end_slack)}]]
  set group_key [list [register_of $start] [register_of $end]]
  if {![dict exists $groups $group_key]} {
    dict set groups $group_key [list $end_slack 0 0 $start $end]
  }
  lassign [dict get $groups $group_key] worst near count worst_start worst_end
  if {$end_slack < $worst} {
    set worst $end_slack
    set worst_start $start
    set worst_end $end
  }
  dict set groups $group_key [list $worst [incr near] [expr {$count + $failing}] $worst_start $worst_end]
}
close $ends_file

set unit_rows {}
dict for {key value} $units {
  lappend unit_rows [concat $value $key]
}
set group_rows {}
dict for {key value} $groups {
  lappend group_rows [concat $value $key]
}
set group_rows [lrange [lsort -real -index 0 $group_rows] 0 19]

set groups_file [open $out_dir/path_groups.txt w]
puts $groups_file [format "endpoints with setup slack below %.1f ps, by unit" $near_margin]
puts $groups_file [format "%10s %9s %9s %14s  %s" worst endpoints failing "failing total" \
    "start unit -> end unit"]
foreach row [lsort -real -index 0 $unit_rows] {
  lassign $row worst near count total start_unit end_unit
  puts $groups_file [format "%10.1f %9d %9d %14.1f  %s -> %s" $worst $near $count $total \
      $start_unit $end_unit]
}
puts $groups_file ""
puts $groups_file "20 worst path groups by start and end register"
puts $groups_file [format "%10s %9s %9s  %s" worst endpoints failing "start register -> end register"]
foreach row $group_rows {
  lassign $row worst near count worst_start worst_end start_register end_register
  puts $groups_file [format "%10.1f %9d %9d  %s -> %s" $worst $near $count $start_register \
      $end_register]
}
close $groups_file

# worst path of each group in full
set paths_file [open $out_dir/worst_paths.txt w]
close $paths_file
foreach row $group_rows {
  lassign $row worst near count worst_start worst_end
  if {[catch {report_checks -from [path_point $worst_start] -to [path_point $worst_end] \
      >> $out_dir/worst_paths.txt} message]} {
    lappend failures "path $worst_start to $worst_end could not be reported: $message"
  }
}

# summary
set summary [open $out_dir/summary.txt w]
puts $summary "build                 $build ([join $parameters {, }])"
puts $summary "cells                 $cell_count"
puts $summary "flip-flops            $register_count"
puts $summary [format "area                  %.1f um2, %.1f of it in macros" $area $macro_area]
puts $summary [format "worst setup slack     %.1f ps" $slack]
puts $summary [format "total negative slack  %.1f ps" $negative_total]
puts $summary "failing endpoints     $endpoint_count"
puts $summary "macros                $macro_total"
puts $summary [join $macro_lines "\n"]
foreach failure $failures {
  puts $summary "error: $failure"
}
close $summary

if {[llength $failures] > 0} {
  foreach failure $failures {
    puts stderr "error: $failure"
  }
  exit 2
}
if {$slack < 0} {
  puts stderr [format "error: %s build misses the clock, worst setup slack %.1f ps" $build $slack]
  exit 1
}
