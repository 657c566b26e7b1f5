#!/usr/bin/env bash
# usage: tools/pnr_unit.sh UNIT TOP OUT_DIR THREADS NAME=VALUE..
# Each step leaves its exit status in OUT_DIR, which syn/pnr/report.py reads.
set -u -o pipefail

unit=$1
top=$2
out=$3
threads=$4
shift 4
root=$(pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/synth" "$out/flow" "$out/eq" "$out"/*.status "$out"/*.log "$out/seconds"
mkdir -p "$out/synth"
start=$(date +%s)

# synthesis; a negative report slack is left to the layout, which times the wires
gatesyn tools/synth.tcl small "$out/synth" "$threads" -top "$top" -stages "$out/synth/stages" "$@" \
  > "$out/synth.log" 2>&1
echo $? > "$out/synth.status"
if [ ! -s "$out/synth/netlist.v" ] || [ ! -s "$out/synth/reference.v" ]; then
  echo "pnr: $unit synthesis wrote no netlist (see $out/synth.log)"
  exit 1
fi

# layout; make variables of the calling make must not reach the flow
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
  PNR_UNIT="$unit" PNR_NETLIST="$out/synth/netlist.v" WORK_HOME="$out/flow" \
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$threads" finish \
  > "$out/flow.log" 2>&1
echo $? > "$out/flow.status"
results="$out/flow/results/asap7/$unit/base"
if [ ! -s "$results/6_final.v" ]; then
  echo "pnr: $unit layout wrote no routed netlist (see $out/flow.log)"
  echo $(( $(date +%s) - start )) > "$out/seconds"
  exit 1
fi

# equivalence of the routed netlist to the RTL, macros compared at their pins;
# eqcheck wants its inputs one folder below the folder it runs in
mkdir -p "$out/eq/in"
cp "$out/synth/reference.v" "$out/synth/reference.v.boxes" "$results/6_final.v" "$out/eq/in/"
cp -r "$out/synth/stages" "$out/eq/in/stages"
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$out/synth/reference_findings.txt"; then
  golden_x=dont_care
fi
libraries=$(for library in \
  "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz \
  "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(grep -ohE '^ *fake(ram|regfile)[0-9a-z_]+ ' "$results/6_final.v" | sort -u | \
    sed "s|^ *\(.*\) $|$FLOW_HOME/platforms/asap7/lib/NLDM/\1.lib|"); do
  printf "'%s', " "$library"; done)
cat > "$out/eq/job.yaml" <<JOB
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/6_final.v', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libraries%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: 3600
report_json: report.json
log_file: eqcheck.log
JOB
(cd "$out/eq" && eqcheck --config job.yaml > run.log 2>&1)
echo $? > "$out/eq.status"
echo $(( $(date +%s) - start )) > "$out/seconds"
