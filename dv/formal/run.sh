#!/usr/bin/env bash
# Run the formal properties and their random Verilator run
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/formal"
all_props=(filter_safe reg_conserve fl_conserve arb_order room_equiv rob_age)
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

# Size the pool from the cores and the free memory. A task runs one solver,
# which stays under 300 MB on these harnesses, so 1 GB is kept for each.
cores=$(nproc)
mem_gb=$(awk '/^MemAvailable/ { print int($2 / 1048576) }' /proc/meminfo)
jobs=${FORMAL_JOBS:-$cores}
[ "$mem_gb" -lt "$jobs" ] && jobs=$mem_gb
[ "$jobs" -lt 1 ] && jobs=1
echo "formal: up to $jobs proofs at once ($cores cores, $mem_gb GB free)"

# Run the harnesses under random stimulus, where the same assertions are
# concurrent SVA. The build takes one place in the pool beside the proofs.
random_run() {
  local begin
  begin=$(date +%s)
  if ! ${VERILATOR:-verilator} --binary --timing -j 2 --assert -Wno-fatal -Wno-lint \
      -Wno-style -Wno-UNOPTFLAT -O2 -CFLAGS -O1 -f "$root/dv/formal/sim.f" \
      --top-module tb_formal --Mdir "$build/sim" -o sim > "$build/sim_build.log" 2>&1; then
    echo build > "$build/sim.code"
  else
    timeout "$limit" "$build/sim/sim" +SEED=${SEED:-1} +CYCLES=${CYCLES:-20000} \
        +verilator+rand+reset+2 +verilator+seed+${SEED:-1} > "$build/sim.log" 2>&1
    echo $? > "$build/sim.code"
  fi
  echo $(($(date +%s) - begin)) > "$build/sim.time"
}

# Describe one task from its resolved configuration
describe() {
  local cfg=$1
  local mode depth engine
  mode=$(awk '$1 == "mode" { print $2 }' "$cfg" | tail -n 1)
  depth=$(awk '$1 == "depth" { print $2 }' "$cfg" | tail -n 1)
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$cfg")
  case "$mode" in
    bmc) echo "bounded, depth $depth, $engine" ;;
    cover) echo "cover, depth $depth, $engine" ;;
    *) echo "unbounded, induction depth $depth, $engine" ;;
  esac
}

# List every task, the longest properties first, so that the pool drains evenly
runs=()
for prop in "${props[@]}"; do
  tasks=$(cd "$root/dv/formal" && sby --dumptasks "$prop.sby")
  [ -z "$tasks" ] && tasks="-"
  for task in $tasks; do
    name=$prop
    [ "$task" != "-" ] && name=${prop}_$task
    runs+=("$prop:$task:$name")
  done
done

# Start one task in the background and note its start time
launch() {
  local prop=$1 task=$2 name=$3
  local args=()
  [ "$task" != "-" ] && args=("$task")
  (cd "$root/dv/formal" && sby --dumpcfg "$prop.sby" "${args[@]}" > "$build/$name.cfg")
  echo "formal: $name started ($(describe "$build/$name.cfg"))"
  (
    begin=$(date +%s)
    cd "$root/dv/formal" && timeout "$limit" sby -f -d "$build/$name" "$prop.sby" "${args[@]}" \
        > "$build/$name.log" 2>&1
    echo $? > "$build/$name.code"
    echo $(($(date +%s) - begin)) > "$build/$name.time"
  ) &
}

# Prove the tasks with at most $jobs running
start=$(date +%s)
rm -f "$build/sim.code" "$build/sim.time" "$build/sim.log"
echo "formal: random run started (Verilator build of tb_formal, then ${CYCLES:-20000} cycles)"
random_run &
for run in "${runs[@]}"; do
  IFS=: read -r prop task name <<< "$run"
  rm -f "$build/$name.code" "$build/$name.time"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  launch "$prop" "$task" "$name"
done
wait

# Report the random run
grep -E "^tb_formal|TEST|Assertion|Error" "$build/sim.log" 2>/dev/null
sim_code=$(cat "$build/sim.code" 2>/dev/null || echo none)
sim_time=$(cat "$build/sim.time" 2>/dev/null || echo "?")
if [ "$sim_code" = "build" ]; then
  tail -n 20 "$build/sim_build.log"
  echo "formal: random run FAIL (build) in $sim_time s"
  failed=1
elif [ "$sim_code" = "0" ] && grep -q "^TEST PASSED" "$build/sim.log"; then
  echo "formal: random run PASS in $sim_time s"
else
  echo "formal: random run FAIL (see build/formal/sim.log) in $sim_time s"
  failed=1
fi

# Report each task, then each property
declare -A prop_ok
for prop in "${props[@]}"; do prop_ok[$prop]=1; done
passed=0
task_failed=0
for run in "${runs[@]}"; do
  IFS=: read -r prop task name <<< "$run"
  grep -E "Checking assertions in step|Trying induction in step|Assert failed|Reached cover|Unreached cover|DONE" \
      "$build/$name.log" | sed -e "s/^SBY *[0-9:]* \[[^]]*\] /  $name: /" -e "s/engine_0[^#]*## *[0-9:]* *//"
  code=$(cat "$build/$name.code" 2>/dev/null || echo 1)
  took=$(cat "$build/$name.time" 2>/dev/null || echo "?")
  status=$(awk '{ print $1 }' "$build/$name/status" 2>/dev/null)
  what=$(describe "$build/$name.cfg")
  if grep -q "^mode cover" "$build/$name.cfg"; then
    reached=$(grep -c "Reached cover statement" "$build/$name.log")
    unreached=$(grep -c "Unreached cover statement" "$build/$name.log")
    what="$what, $reached covers reached, $unreached unreached"
  fi
  if [ "$code" = "0" ] && [ "$status" = "PASS" ]; then
    echo "formal: $name PASS ($what) in $took s"
    passed=$((passed + 1))
  else
    [ "$code" = "124" ] && status="TIMEOUT"
    echo "formal: $name FAIL (${status:-ERROR}, $what, see build/formal/$name.log) in $took s"
    prop_ok[$prop]=0
    task_failed=$((task_failed + 1))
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
echo "formal: $passed tasks passed, $task_failed failed, proofs took $(($(date +%s) - start)) s" \
    "with up to $jobs at once"

exit $failed
