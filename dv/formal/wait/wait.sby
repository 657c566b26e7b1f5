[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
# a ninth owed grant in a row is counted in step 11 after reset, and the whole bound with a
# weighted other requester is first reached in step 19
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 22

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
# the search for counterexamples runs on weights of at most 3, the proof on every weight
~bmc: read_slang --top edg_wait_harness edg_pkg.sv edg_rr_arbiter.sv edg_arbiter_inflight.sv edg_arbiter_capture.sv edg_arbiter_dwrr.sv edg_arbiter.sv edg_wait_harness.sv edg_wait_bound.sv
bmc: read_slang --top edg_wait_harness -GWEIGHT_LIMIT=3 edg_pkg.sv edg_rr_arbiter.sv edg_arbiter_inflight.sv edg_arbiter_capture.sv edg_arbiter_dwrr.sv edg_arbiter.sv edg_wait_harness.sv edg_wait_bound.sv

# the capture rule only takes candidates away and the bound is stated per candidate, so its
# outputs are left free
select -assert-min 100 c:*u_arbiter.u_capture.*
cutpoint c:*u_arbiter.u_capture.*

# the owed flags are left free, so that the bound holds for any share account
select -assert-count 1 w:u_arbiter.level_owed
cutpoint w:u_arbiter.level_owed

prep -top edg_wait_harness

[files]
src/rtl/edg_pkg.sv
src/rtl/common/edg_rr_arbiter.sv
src/rtl/edg_arbiter_inflight.sv
src/rtl/edg_arbiter_capture.sv
src/rtl/edg_arbiter_dwrr.sv
src/rtl/edg_arbiter.sv
src/dv/formal/wait/edg_wait_harness.sv
src/dv/formal/wait/edg_wait_bound.sv
