#!/usr/bin/env bash
# Stitched timing of the whole block from its unit netlists

set -uo pipefail
export TMPDIR=/tmp
root=$(pwd)
work=${SYNTH_WORK:-$root/build/syn}
out=${STA_OUT:-$root/build/sta}
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD-flow-scripts flow folder}"

# Unit instances of spk_top and the run that each one takes
instances=(
  "u_decode_queue spk_decode_queue"
  "u_rat spk_rat"
  "u_freelist spk_freelist"
  "u_share spk_share"
  "u_live spk_live"
  "u_ready spk_ready"
  "u_arb spk_arb"
  "u_prf_int spk_prf_int"
  "u_prf_fp spk_prf_fp"
  "u_dispatch spk_dispatch"
  "g_iq[0].u_iq spk_iq_ia"
  "g_iq[1].u_iq spk_iq_ib"
  "g_iq[2].u_iq spk_iq_ld"
  "g_iq[3].u_iq spk_iq_fp"
  "g_iq[4].u_iq spk_iq_st"
  "u_bypass spk_bypass"
  "u_rob spk_rob"
  "u_recover spk_recover"
  "u_perf spk_perf"
)

# A partial timing (STA_PARTIAL=1) stands in for each missing netlist with the ports
# alone, and always fails the target.
partial=${STA_PARTIAL:-0}

mkdir -p "$out"
start=$SECONDS
echo "sta: stitching spk_top from the unit netlists in $work/netlists"

# Check that every run has its netlist and collect the commits
runs=()
map=()
stand_ins=()
failed=0
for entry in "${instances[@]}"; do
  read -r instance run <<<"$entry"
  if [ ! -s "$work/netlists/$run.v" ]; then
    if [ "$partial" != 1 ]; then
      echo "sta: no netlist for $run, run make synth UNIT=$run"
      failed=1
    else
      echo "sta: PARTIAL, $instance is stood in for by the ports of $run alone"
      [[ " ${stand_ins[*]} " == *" $run "* ]] || stand_ins+=("$run")
      map+=("$instance" "$run")
      continue
    fi
  fi
  map+=("$instance" "$run")
  [[ " ${runs[*]} " == *" $run "* ]] || runs+=("$run")
done
[ $failed -eq 0 ] || { echo "sta: FAILED"; exit 1; }

# Note each netlist whose commit holds other design files than the worktree, and name them
for run in "${runs[@]}"; do
  commit=$(cat "$work/netlists/$run.commit" 2>/dev/null)
  note=
  if [ -z "$commit" ]; then
    note=", no commit recorded"
  else
    changed=$(git diff --name-only "$commit" -- rtl ':!rtl/check' 2>/dev/null | xargs -r -n1 basename | xargs)
    [ -n "$changed" ] && note=", the worktree differs in $changed"
  fi
  printf "sta: netlist %-18s commit %s%s\n" "$run" "${commit:0:12}" "$note"
done

# Write the ports of each missing run from its RTL, two at a time, for a partial timing
# Keep them by the hash of rtl/, because each one takes minutes on a loaded machine.
tree=$(git rev-parse HEAD:rtl 2>/dev/null || echo none)
[ -n "$(git status --porcelain rtl 2>/dev/null)" ] && tree=none
write_ports() {
  local run=$1 design params
  read -r _ design params < <(sed -n "s/^  \"\($run .*\)\"$/\1/p" scripts/synth.sh)
  set -- $params
  local overrides=()
  while [ $# -ge 2 ]; do
    overrides+=(-G "$1=$2")
    shift 2
  done
  yosys -q -p "read_slang -f rtl/spk.f --top $design --unroll-limit 1000000 ${overrides[*]};
    hierarchy -top $design; rename $design $run; select $run;
    write_verilog -noattr -selected $out/$run.rtl.v" >"$out/$run.rtl.log" 2>&1 &&
    echo "$tree" >"$out/$run.rtl.tree"
}
for run in "${stand_ins[@]}"; do
  [ "$tree" != none ] && [ "$(cat "$out/$run.rtl.tree" 2>/dev/null)" = "$tree" ] && continue
  rm -f "$out/$run.rtl.tree"
  while [ "$(jobs -rp | wc -l)" -ge 2 ]; do
    wait -n
  done
  echo "sta: writing the ports of $run from its RTL"
  write_ports "$run" &
done
wait
for run in "${stand_ins[@]}"; do
  [ -f "$out/$run.rtl.tree" ] || { echo "sta: no ports for $run, see $out/$run.rtl.log"; exit 1; }
done

# Cut a netlist down to the ports of one module
ports_of() {
  awk -v name="$2" '
    $1 == "module" { inside = (index($2, name "(") == 1 || $2 == name) }
    inside && /^module / { header = 1 }
    header { print; if (/;/) header = 0; next }
    inside && /^  (input|output|inout) / { print }
    inside && /^endmodule/ { print; exit }' "$1"
}

# Give the glue the ports of every unit
stubs=$out/unit_ports.v
{
  for run in "${runs[@]}"; do
    ports_of "$work/netlists/$run.v" "$run"
  done
  for run in "${stand_ins[@]}"; do
    ports_of "$out/$run.rtl.v" "$run" | tee "$out/$run.ports.v"
  done
} >"$stubs"

# Read the library lists of the flow
flow=(make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk")
lib_files() { "${flow[@]}" "print-$1" | sed -n "s/^$1: //p"; }
WC_LIBS=$(lib_files WC_LIB_FILES)
BC_LIBS=$(lib_files BC_LIB_FILES)
[ -n "$WC_LIBS" ] && [ -n "$BC_LIBS" ] || { echo "sta: no library list from the flow"; exit 1; }
export WC_LIBS BC_LIBS

# Map the glue of spk_top with every unit instance renamed to its run
echo "sta: mapping the glue of spk_top"
glue_start=$SECONDS
if ! GLUE_MAP="${map[*]}" GLUE_STUBS=$stubs GLUE_OUT=$out/spk_top_glue.v GLUE_LIBS="$WC_LIBS" \
  GLUE_DFF_LIB=$(tr ' ' '\n' <<<"$WC_LIBS" | grep _SEQ_) \
  yosys -q -l "$out/glue.log" -c "$root/syn/glue.tcl" >/dev/null 2>&1; then
  echo "sta: glue FAILED, see $out/glue.log"
  tail -5 "$out/glue.log"
  exit 1
fi
echo "sta: glue mapped in $((SECONDS - glue_start)) s, $(awk '/cells$/ { print $1; exit }' "$out/spk_top_glue.v.stat") cells"

# Time the whole block at both corners
echo "sta: timing the whole block at the slow and fast corners"
netlists="$out/spk_top_glue.v"
for run in "${runs[@]}"; do
  netlists="$netlists $work/netlists/$run.v"
done
for run in "${stand_ins[@]}"; do
  netlists="$netlists $out/$run.ports.v"
done
sta_start=$SECONDS
NETLIST=$netlists DESIGN=spk_top SDC=$root/syn/constraints.sdc PATH_COUNT=10 PATH_UNITS=1 \
  NAMED_PATHS=$root/syn/paths.tcl \
  SUPPRESS=$FLOW_HOME/platforms/asap7/liberty_suppressions.tcl \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$out/sta.log" 2>&1
status=$?
echo "sta: OpenSTA finished in $((SECONDS - sta_start)) s with status $status"

# Fail on an unlinked cell or port, an error or a missing figure
# OpenSTA only warns on an instance port that its module lacks, and leaves the pin
# unconnected, so that warning fails the target too.
unlinked="^(Error|\[ERROR)|module .* not found|port .* not found|black box|No network"
if [ $status -ne 0 ] || grep -E -q "$unlinked" "$out/sta.log"; then
  grep -E -m5 "$unlinked" "$out/sta.log"
  echo "sta: FAILED, see $out/sta.log"
  exit 1
fi
number='^[-+]?[0-9]+(\.[0-9]+)?$'
for key in "cells" "flops" "WC setup slack" "BC setup slack" "WC hold slack" "BC hold slack"; do
  value=$(sed -n "s/^sta: $key //p" "$out/sta.log" | head -1)
  if ! [[ $value =~ $number ]]; then
    echo "sta: no $key figure in $out/sta.log (read '${value}')"
    failed=1
  fi
done
for rank in $(seq 1 10); do
  value=$(sed -n "s/^sta: path $rank slack \(\S*\) from .* to .*/\1/p" "$out/sta.log" | head -1)
  if ! [[ $value =~ $number ]] || ! grep -q "^sta: path $rank units " "$out/sta.log"; then
    echo "sta: path $rank missing from $out/sta.log"
    failed=1
  fi
done
named=$(grep -c "^sta: named \S* slack " "$out/sta.log")
[ "$named" -ge 1 ] || { echo "sta: no named path in $out/sta.log"; failed=1; }
while read -r name value; do
  if ! [[ $value =~ $number ]]; then
    echo "sta: named path $name has no slack"
    failed=1
  fi
done < <(sed -n "s/^sta: named \(\S*\) slack \([^ ,]*\).*/\1 \2/p" "$out/sta.log")
grep -q "^sta: end" "$out/sta.log" || { echo "sta: $out/sta.log has no end line"; failed=1; }
expected=$(grep -c "^  [a-z_]* {$" syn/paths.tcl)
[ "$named" -eq "$expected" ] || { echo "sta: $named of the $expected named paths reported"; failed=1; }

# Fail on negative slack anywhere, and in any named path
while read -r what value; do
  if [[ $value =~ $number ]] && awk -v v="$value" 'BEGIN { exit !(v < 0) }'; then
    echo "sta: negative slack $value ps in $what"
    failed=1
  fi
done < <(sed -n -e "s/^sta: \(WC\|BC\) \(setup\|hold\) slack \(\S*\)$/\1_\2 \3/p" \
  -e "s/^sta: named \(\S*\) slack \([^ ,]*\).*/\1 \2/p" "$out/sta.log")

# Print the figures
grep "^sta: \(cells\|flops\|WC\|BC\|path\|named\)" "$out/sta.log" | tee "$out/summary.txt"
echo "sta: finished in $((SECONDS - start)) s"
if [ "$partial" = 1 ]; then
  echo "sta: PARTIAL timing, ${#stand_ins[@]} runs stood in for by their ports, so the target FAILED"
  exit 1
fi
if [ $failed -ne 0 ]; then
  echo "sta: FAILED"
  exit 1
fi
