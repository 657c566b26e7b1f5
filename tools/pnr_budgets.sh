#!/usr/bin/env bash
# usage: tools/pnr_budgets.sh OUT_DIR THREADS               writes syn/pnr/budgets.tcl
#        tools/pnr_budgets.sh --check OUT_DIR THREADS UNIT..  compares it with the units' netlists
#                                                            of make pnr-units in OUT_DIR
set -u -o pipefail

check=0
if [ "${1:-}" = "--check" ]; then
  check=1
  shift
fi
out=$1
threads=$2
shift 2
mkdir -p "$out"
table=syn/pnr/budgets.tcl
library_dir="$FLOW_HOME/platforms/asap7/lib/NLDM"
seq_lib="$library_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
cell_libs=$(for library in "$library_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz "$seq_lib"; do
  printf -- '--lib %s ' "$library"; done)
units_value() {
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -s -f syn/pnr/units.mk -f - print <<MAKE
print: ; @echo \$($1)
MAKE
}

# netlist to JSON, macros as cells
to_json() {
  local netlist=$1 top=$2
  local macros
  macros=$(grep -ohE '^ *fake(ram|regfile)[0-9a-z_]+ ' "$netlist" | sort -u | \
    sed "s|^ *\(.*\) $|--macro-lib $library_dir/\1.lib|")
  gatesyn json $cell_libs $macros --top "$top" -o "${netlist%.v}.json" "$netlist"
}

units=$(units_value PNR_UNITS)
boxes=$(for unit in $units; do printf -- '-blackbox=%s ' "$(units_value PNR_TOP.$unit)"; done)
small=$(sed -n 's/^SMALL_PARAMS := //p' Makefile)
if [ -z "$small" ]; then
  echo "budgets: no SMALL_PARAMS in the Makefile"
  exit 1
fi

# the top of the small build, units as boxes
mkdir -p "$out/top"
if ! gatesyn tools/pnr_ports.tcl "$out/top" "$threads" edg_top $small $boxes > "$out/top/synth.log" 2>&1 ||
   ! to_json "$out/top/netlist.v" edg_top >> "$out/top/synth.log" 2>&1; then
  echo "budgets: the top was not synthesized (see $out/top/synth.log)"
  exit 1
fi

if [ $check -eq 1 ]; then
  arguments=()
  for unit in "$@"; do
    netlist="$out/$unit/synth/netlist.v"
    if [ ! -s "$netlist" ] || ! to_json "$netlist" "$(units_value PNR_TOP.$unit)" > "$out/$unit/budgets.log" 2>&1; then
      echo "budgets: no netlist of $unit to check (see $out/$unit)"
      exit 1
    fi
    arguments+=(--unit "$unit=${netlist%.v}.json")
  done
  python3 syn/pnr/budgets.py --check --units-mk syn/pnr/units.mk --seq-lib "$seq_lib" \
    --top "$out/top/netlist.json" --table "$table" "${arguments[@]}"
  exit $?
fi

# every unit at the small build's parameters
arguments=()
failed=0
for unit in $units; do
  top=$(units_value PNR_TOP.$unit)
  mkdir -p "$out/$unit"
  if gatesyn tools/pnr_ports.tcl "$out/$unit" "$threads" "$top" $(units_value PNR_PARAMETERS.$unit) \
       > "$out/$unit/synth.log" 2>&1 && to_json "$out/$unit/netlist.v" "$top" >> "$out/$unit/synth.log" 2>&1; then
    arguments+=(--unit "$unit=$out/$unit/netlist.json")
  else
    echo "budgets: $unit was not synthesized (see $out/$unit/synth.log)"
    failed=1
  fi
done
[ $failed -eq 0 ] || exit 1
python3 syn/pnr/budgets.py --units-mk syn/pnr/units.mk --seq-lib "$seq_lib" \
  --top "$out/top/netlist.json" --table "$table" "${arguments[@]}"
