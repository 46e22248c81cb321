#!/usr/bin/env bash
# Run the formal properties and their random Verilator run
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/formal"
all_props=(reg_conserve filter_safe arb_order fl_conserve)
props=("$@")
[ ${#props[@]} -eq 0 ] && props=("${all_props[@]}")
limit=${FORMAL_TIMEOUT:-600}
failed=0
mkdir -p "$build"
cd "$root"

# Check the names first, so that a typing error fails at once
for prop in "${props[@]}"; do
  if [ ! -f "$root/dv/formal/$prop.sby" ]; then
    echo "formal: $prop FAIL (no dv/formal/$prop.sby)"
    exit 1
  fi
done

# Run the harnesses under random stimulus, where the same assertions are concurrent SVA
echo "formal: building the harnesses in Verilator"
if ! ${VERILATOR:-verilator} --binary --timing -j 4 --assert -Wno-fatal -Wno-lint -Wno-style \
    -Wno-UNOPTFLAT -O2 -CFLAGS -O1 -f "$root/dv/formal/sim.f" --top-module tb_formal \
    --Mdir "$build/sim" -o sim > "$build/sim_build.log" 2>&1; then
  tail -n 20 "$build/sim_build.log"
  echo "formal: random run FAIL (build)"
  exit 1
fi
timeout "$limit" "$build/sim/sim" +SEED=${SEED:-1} +CYCLES=${CYCLES:-20000} \
    +verilator+rand+reset+2 +verilator+seed+${SEED:-1} > "$build/sim.log" 2>&1
grep -E "^tb_formal|TEST|Assertion|Error" "$build/sim.log"
if grep -q "^TEST PASSED" "$build/sim.log"; then
  echo "formal: random run PASS"
else
  echo "formal: random run FAIL"
  failed=1
fi

# List the tasks of a property, or "-" when it has none
tasks_of() {
  local list
  list=$(awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $1 }' \
      "$root/dv/formal/$1.sby")
  echo "${list:--}"
}

# Describe one task from its .sby file
describe() {
  local sby_file="$root/dv/formal/$1.sby"
  local task=$2
  local mode depth engine
  mode=$(awk -v t="$task:" '$1 == "mode" { print $2 } $1 == t && $2 == "mode" { print $3 }' \
      "$sby_file" | tail -n 1)
  depth=$(awk -v t="$task:" '$1 == "depth" { print $2 } $1 == t && $2 == "depth" { print $3 }' \
      "$sby_file" | tail -n 1)
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$sby_file")
  if [ "$mode" = "bmc" ]; then
    echo "bounded, depth $depth, $engine"
  else
    echo "unbounded, induction depth $depth, $engine"
  fi
}

# Prove every task of the properties with SymbiYosys, one process each, in parallel
start=$(date +%s)
runs=()
for prop in "${props[@]}"; do
  for task in $(tasks_of "$prop"); do
    name=$prop
    args=()
    if [ "$task" != "-" ]; then
      name=${prop}_$task
      args=("$task")
    fi
    runs+=("$prop:$task:$name")
    echo "formal: $name started ($(describe "$prop" "$task"))"
    (cd "$root/dv/formal" && timeout "$limit" sby -f -d "$build/$name" "$prop.sby" "${args[@]}" \
        > "$build/$name.log" 2>&1; echo $? > "$build/$name.code") &
  done
done
wait

# Report each task, then each property
declare -A prop_ok
for prop in "${props[@]}"; do prop_ok[$prop]=1; done
for run in "${runs[@]}"; do
  IFS=: read -r prop task name <<< "$run"
  grep -E "Checking assertions in step|Trying induction in step|Assert failed|DONE" \
      "$build/$name.log" | sed -e "s/^SBY [0-9:]* \[[^]]*\] /  $name: /"
  code=$(cat "$build/$name.code" 2>/dev/null || echo 1)
  status=$(awk '{ print $1 }' "$build/$name/status" 2>/dev/null)
  if [ "$code" = "0" ] && [ "$status" = "PASS" ]; then
    echo "formal: $name PASS ($(describe "$prop" "$task"))"
  else
    [ "$code" = "124" ] && status="TIMEOUT"
    echo "formal: $name FAIL (${status:-ERROR}, see build/formal/$name.log)"
    prop_ok[$prop]=0
  fi
done
for prop in "${props[@]}"; do
  if [ "${prop_ok[$prop]}" = "1" ]; then
    echo "formal: $prop PASS"
  else
    echo "formal: $prop FAIL"
    failed=1
  fi
done
echo "formal: proofs took $(($(date +%s) - start)) s"

exit $failed
