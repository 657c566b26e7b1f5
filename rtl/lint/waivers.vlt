`verilator_config
// the package holds the widths of every build, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*/edg_pkg.sv"
// the macro shapes are used only by the ASAP7 wrappers, which lint does not read
lint_off -rule UNUSEDPARAM -file "*/edg_ram_asap7_pkg.sv"
// the synchronizer's last stage is the reset of the whole block, so it is both data and reset
lint_off -rule SYNCASYNCNET -file "*/edg_reset_sync.sv"
