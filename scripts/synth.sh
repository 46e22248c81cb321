#!/usr/bin/env bash
# Whole-block synthesis and timing with the stock flow

set -euo pipefail
export TMPDIR=/tmp
design=${1:-spk_top}
root=$(pwd)
work=$root/build/syn
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD-flow-scripts flow folder}"
flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  DESIGN_NAME="$design" FLOW_VARIANT=synth)
mkdir -p "$work"

# Synthesize with the flow's Yosys script
echo "synth: $design with ORFS in $FLOW_HOME, log in $work/logs"
start=$SECONDS
"${flow[@]}" synth >"$work/flow.log" 2>&1 || {
  tail -30 "$work/flow.log"
  echo "synth: FAILED"
  exit 1
}
echo "synth: synthesized in $((SECONDS - start)) s"

# Time the netlist at both corners with OpenSTA
lib_files() { "${flow[@]}" --no-print-directory "print-$1" | sed -n "s/^$1: //p"; }
WC_LIBS=$(lib_files WC_LIB_FILES) BC_LIBS=$(lib_files BC_LIB_FILES) \
  SUPPRESS=$FLOW_HOME/platforms/asap7/liberty_suppressions.tcl \
  NETLIST=$work/results/asap7/$design/synth/1_2_yosys.v DESIGN=$design \
  SDC=$root/syn/constraints.sdc \
  sta -no_init -exit "$root/syn/sta.tcl" | tee "$work/sta.log"
echo "synth: done in $((SECONDS - start)) s, timing in $work/sta.log"
