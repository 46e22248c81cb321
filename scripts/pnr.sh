#!/usr/bin/env bash
# Place and route one unit with the stock flow

set -euo pipefail
export TMPDIR=/tmp
unit=${1:?usage: pnr.sh <unit>}
root=$(pwd)
work=$root/build/pnr_$unit
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD-flow-scripts flow folder}"
flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  DESIGN_NAME="$unit" FLOW_VARIANT=pnr)
results=$work/results/asap7/$unit/pnr
reports=$work/reports/asap7/$unit/pnr
mkdir -p "$work"

# Run the flow from synthesis to the final report
echo "pnr: $unit with ORFS in $FLOW_HOME, log in $work/flow.log"
start=$SECONDS
status=0
"${flow[@]}" >"$work/flow.log" 2>&1 || status=$?
echo "pnr: flow finished with status $status after $((SECONDS - start)) s"
if [ "$status" -ne 0 ] || [ ! -f "$results/6_final.odb" ]; then
  tail -30 "$work/flow.log"
  echo "pnr: FAILED before the final database"
  exit 1
fi

# Report routing, DRC and slack at both corners
lib_files() { "${flow[@]}" --no-print-directory "print-$1" | sed -n "s/^$1: //p"; }
WC_LIBS=$(lib_files WC_LIB_FILES) BC_LIBS=$(lib_files BC_LIB_FILES) \
  SUPPRESS=$FLOW_HOME/platforms/asap7/liberty_suppressions.tcl \
  ODB=$results/6_final.odb SDC=$results/6_final.sdc SPEF=$results/6_final.spef \
  DRC=$reports/5_route_drc.rpt \
  openroad -no_init -no_splash -exit "$root/syn/pnr_report.tcl" 2>&1 | tee "$work/pnr_report.log"
grep -q "^pnr: PASS" "$work/pnr_report.log"
