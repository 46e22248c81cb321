#!/usr/bin/env bash
# Unit synthesis and timing with the stock flow

set -uo pipefail
export TMPDIR=/tmp
root=$(pwd)
work=${SYNTH_WORK:-$root/build/syn}
jobs=${SYNTH_JOBS:-2}
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD-flow-scripts flow folder}"

# Units of spk_top: run name, module, top-level parameters
units=(
  "spk_decode_queue spk_decode_queue"
  "spk_rat spk_rat"
  "spk_freelist spk_freelist"
  "spk_share spk_share"
  "spk_live spk_live"
  "spk_ready spk_ready"
  "spk_arb spk_arb"
  "spk_prf_int spk_prf"
  "spk_prf_fp spk_prf FILE_CLASS RC_FP ENTRIES 192 WRITERS 4"
  "spk_dispatch spk_dispatch"
  "spk_iq_ia spk_iq QUEUE Q_IA"
  "spk_iq_ib spk_iq QUEUE Q_IB"
  "spk_iq_ld spk_iq QUEUE Q_LD"
  "spk_iq_fp spk_iq QUEUE Q_FP"
  "spk_iq_st spk_iq QUEUE Q_ST"
  "spk_bypass spk_bypass"
  "spk_rob spk_rob"
  "spk_recover spk_recover"
  "spk_perf spk_perf"
)

# Runs mapped with the flow's ABC area script (ABC_AREA=1). Its speed script
# repeats five rounds of restructuring over the whole flat netlist, and on a
# 32-entry queue with its operand values it had not finished after 95 min.
area_runs=" spk_iq_ia spk_iq_ib spk_iq_ld spk_iq_fp "

# Runs for unit figures only, which make sta takes inside a larger unit
# The room count runs take the parameters that spk_prf passes for each file.
# SELECT_LATENCIES of the integer file (48'h08080e020202) is written as a real,
# because a sized literal breaks the flow's quoting and slang takes no plain
# decimal wider than 32 bits.
extras=(
  "spk_prf_bank spk_prf_bank"
  "spk_prf_room_int spk_prf_room WRITERS 6 WQ_ENTRIES 8 SELECTS 9 VARIABLE_RANKS 56 SELECT_LATENCIES 8830687773186.0"
  "spk_prf_room_fp spk_prf_room WRITERS 4 WQ_ENTRIES 8 SELECTS 9 VARIABLE_RANKS 14 SELECT_LATENCIES 134746128"
)

# Pick the units named on the command line, or every unit
selected=()
if [ $# -eq 0 ]; then
  selected=("${units[@]}")
else
  for name in "$@"; do
    found=
    for unit in "${units[@]}" "${extras[@]}" "spk_top spk_top"; do
      if [ "${unit%% *}" = "$name" ]; then
        selected+=("$unit")
        found=1
      fi
    done
    if [ -z "$found" ]; then
      echo "synth: unknown unit $name"
      exit 2
    fi
  done
fi
# Each run of a 32-entry queue or the ROB holds up to 5 GB in ABC, so more
# than five at once do not fit in 24 GB
[ "$jobs" -ge 1 ] && [ "$jobs" -le 5 ] || jobs=2

# Synthesize one unit with the flow's Yosys script and time it with OpenSTA
run_unit() {
  local run=$1 design=$2
  shift 2
  local dir=$work/$run abc_area=0
  [[ $area_runs == *" $run "* ]] && abc_area=1
  local flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk"
    WORK_HOME="$dir" DESIGN_NAME="$design" FLOW_VARIANT=synth
    VERILOG_TOP_PARAMS="$*" ABC_AREA=$abc_area)
  rm -rf "$dir"
  rm -f "$work/netlists/$run.v" "$work/netlists/$run.commit"
  mkdir -p "$dir"
  local start=$SECONDS
  echo "synth: $run started (ABC_AREA=$abc_area)"
  if ! "${flow[@]}" synth >"$dir/flow.log" 2>&1; then
    echo "synth: $run FAILED in the flow after $((SECONDS - start)) s, see $dir/flow.log"
    return 1
  fi

  # Keep the netlist under the run's name for the stitched timing
  mkdir -p "$work/netlists"
  if ! python3 "$root/scripts/netlist_rename.py" "$dir/results/asap7/$design/synth/1_2_yosys.v" \
    "$design" "$run" "$work/netlists/$run.v.part"; then
    echo "synth: $run has no netlist to keep"
    return 1
  fi
  mv "$work/netlists/$run.v.part" "$work/netlists/$run.v"
  # A source snapshot names its commit in COMMIT
  if [ -f "$root/COMMIT" ]; then
    cp "$root/COMMIT" "$work/netlists/$run.commit"
  else
    git -C "$root" rev-parse HEAD >"$work/netlists/$run.commit"
  fi

  lib_files() { "${flow[@]}" --no-print-directory "print-$1" | sed -n "s/^$1: //p"; }
  WC_LIBS=$(lib_files WC_LIB_FILES) BC_LIBS=$(lib_files BC_LIB_FILES) \
    SUPPRESS=$FLOW_HOME/platforms/asap7/liberty_suppressions.tcl \
    NETLIST=$dir/results/asap7/$design/synth/1_2_yosys.v DESIGN=$design \
    SDC=$root/syn/constraints.sdc \
    sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$dir/sta.log" 2>&1
  local status=$?
  echo "$((SECONDS - start))" >"$dir/seconds"
  if [ $status -ne 0 ] || ! grep -q "^sta: end" "$dir/sta.log"; then
    echo "synth: $run FAILED in OpenSTA, see $dir/sta.log"
    return 1
  fi
  if grep -E -q "^(Error|\[ERROR)|module .* not found|port .* not found|black box" "$dir/sta.log"; then
    echo "synth: $run has an unlinked cell or port, see $dir/sta.log"
    return 1
  fi
  echo "synth: $run done in $((SECONDS - start)) s"
}

# Run the units, at most two at once
mkdir -p "$work"
echo "synth: ${#selected[@]} units with ORFS in $FLOW_HOME, $jobs at a time, results in $work"
start=$SECONDS
declare -A pids=()
failed=0
for unit in "${selected[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  read -r -a fields <<<"$unit"
  run_unit "${fields[@]}" &
  pids[${fields[0]}]=$!
done
for run in "${!pids[@]}"; do
  wait "${pids[$run]}" || failed=1
done

# Read one figure from a unit's timing log
figure() {
  sed -n "s/^sta: $2 //p" "$work/$1/sta.log" 2>/dev/null | head -1
}

# Read a unit's cell area in square microns from the flow's statistics
area() {
  sed -n "s/^ *Chip area for module .*: *//p" "$work/$1"/reports/asap7/*/synth/synth_stat.txt \
    2>/dev/null | tail -1
}

# Tabulate every unit and fail on any missing figure
summary=$work/summary.txt
{
  printf "%-18s %8s %10s %8s %12s %12s %12s %12s\n" unit cells area flops "WC setup" \
    "BC setup" "WC hold" "BC hold"
  for unit in "${selected[@]}"; do
    run=${unit%% *}
    values=()
    for key in cells area flops "WC setup slack" "BC setup slack" "WC hold slack" "BC hold slack"; do
      if [ "$key" = area ]; then
        value=$(area "$run")
      else
        value=$(figure "$run" "$key")
      fi
      values+=("${value:-missing}")
    done
    printf "%-18s %8s %10s %8s %12s %12s %12s %12s\n" "$run" "${values[@]}"
  done
  echo
  echo "Five worst setup paths of each unit at the slow corner (ps):"
  for unit in "${selected[@]}"; do
    run=${unit%% *}
    grep "^sta: path" "$work/$run/sta.log" 2>/dev/null | sed "s/^sta: /$run /"
  done
  echo
  echo "Five worst setup paths over all units at the slow corner (ps):"
  for unit in "${selected[@]}"; do
    run=${unit%% *}
    grep "^sta: path" "$work/$run/sta.log" 2>/dev/null | sed "s/^sta: path [0-9]* slack /$run /"
  done | sort -g -k2 | head -5
} | tee "$summary"

for unit in "${selected[@]}"; do
  run=${unit%% *}
  for key in cells area flops "WC setup slack" "BC setup slack" "WC hold slack" "BC hold slack"; do
    if [ "$key" = area ]; then
      value=$(area "$run")
    else
      value=$(figure "$run" "$key")
    fi
    if ! [[ $value =~ ^[-+]?[0-9]+(\.[0-9]+)?$ ]]; then
      echo "synth: $run has no $key figure (read '${value}')"
      failed=1
    fi
  done
  if ! grep -E -q "^sta: path [0-9]+ slack [-+]?[0-9]" "$work/$run/sta.log" 2>/dev/null; then
    echo "synth: $run has no worst paths"
    failed=1
  fi
done

echo "synth: finished in $((SECONDS - start)) s, table in $summary"
if [ $failed -ne 0 ]; then
  echo "synth: FAILED"
  exit 1
fi
