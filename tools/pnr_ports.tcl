lassign $argv out_dir threads top
set parameters [lrange $argv 3 end]
if {$out_dir eq "" || $threads eq "" || $top eq ""} {
  error "usage: gatesyn tools/pnr_ports.tcl OUT_DIR THREADS TOP NAME=VALUE|-blackbox=MODULE.."
}
if {![info exists env(FLOW_HOME)]} {
  error "FLOW_HOME is not set, so the ASAP7 libraries cannot be found"
}

# asap7 slow corner, rvt
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_libs {}
foreach macro {fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_64x256
    fakeregfile_32x46 fakeregfile_64x64} {
  lappend macro_libs $lib_dir/$macro.lib
}
set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} [concat $cell_libs $macro_libs]

# sources, relative to the repository root
set sources {}
set list_file [open rtl/edg.f]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} continue
  lappend sources $line
}
close $list_file
lappend sources rtl/common/edg_ram_1rw_asap7.sv rtl/common/edg_ram_1r1w_asap7.sv

# The top keeps every unit of the layout as a box, so that its netlist holds
# the units' pins and the logic between them.
set rtl_options [list -top $top -define EDG_ASAP7_MACROS]
foreach parameter $parameters {
  if {[string match "-blackbox=*" $parameter]} {
    lappend rtl_options -blackbox [string range $parameter 10 end]
  } else {
    lappend rtl_options -parameter $parameter
  }
}
read_rtl {*}$rtl_options {*}$sources

# Paths through a unit are a matter of logic alone, so no constraint is read.
set_memory_limit 4096
set_reset_inputs rst_n
set_design_rules -same_polarity
synthesize -effort low
write_netlist $out_dir/netlist.v
