[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 14

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
prove: read_slang --top edg_ownership_harness -GWATCH=0 edg_pkg.sv edg_ram_1r1w.sv edg_filter_victims.sv edg_filter_walk.sv edg_filter.sv edg_ownership_watch.sv edg_ownership_harness.sv
~prove: read_slang --top edg_ownership_harness -GSMALL_LINES=1 edg_pkg.sv edg_ram_1r1w.sv edg_filter_victims.sv edg_filter_walk.sv edg_filter.sv edg_ownership_watch.sv edg_ownership_harness.sv
prep -top edg_ownership_harness
memory_map
opt -fast

[files]
src/rtl/edg_pkg.sv
src/rtl/common/edg_ram_1r1w.sv
src/rtl/edg_filter_victims.sv
src/rtl/edg_filter_walk.sv
src/rtl/edg_filter.sv
src/dv/formal/ownership/edg_ownership_watch.sv
src/dv/formal/ownership/edg_ownership_harness.sv
