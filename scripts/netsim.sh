#!/usr/bin/env bash
# Netlist simulation of the Spantik-PRF units

set -uo pipefail
root=$(pwd)
work=${SYNTH_WORK:-$root/build/syn}
out=$root/build/netsim
read -r -a tests <<<"${TEST:-b2b_alu}"
seed=${SEED:-11}
limit=${NETSIM_LIMIT:-2700}
jobs=${BUILD_JOBS:-2}
memory=${NETSIM_MEMORY:-15}
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD-flow-scripts flow folder}"
models=("$FLOW_HOME"/platforms/asap7/verilog/stdcell/*RVT*.v)

# Runs of each unit: module, parameter condition, run and instance in spk_top
table="spk_decode_queue 1 spk_decode_queue u_decode_queue
spk_rat 1 spk_rat u_rat
spk_freelist 1 spk_freelist u_freelist
spk_live 1 spk_live u_live
spk_ready 1 spk_ready u_ready
spk_arb 1 spk_arb u_arb
spk_prf FILE_CLASS==RC_INT spk_prf_int u_prf_int
spk_prf FILE_CLASS==RC_FP spk_prf_fp u_prf_fp
spk_dispatch 1 spk_dispatch u_dispatch
spk_iq QUEUE==Q_IA spk_iq_ia g_iq[0].u_iq
spk_iq QUEUE==Q_IB spk_iq_ib g_iq[1].u_iq
spk_iq QUEUE==Q_LD spk_iq_ld g_iq[2].u_iq
spk_iq QUEUE==Q_FP spk_iq_fp g_iq[3].u_iq
spk_iq QUEUE==Q_ST spk_iq_st g_iq[4].u_iq
spk_bypass 1 spk_bypass u_bypass
spk_rob 1 spk_rob u_rob
spk_recover 1 spk_recover u_recover
spk_perf 1 spk_perf u_perf"

# Outputs checked from X where the others carry payload from flops without reset
# A payload output is checked on the valid bit of each element. prf_dsp_value_rr and
# byp_exe_uop_ex have no valid bit of their own and are left out.
iq_controls="iq_dsp_count_ds iq_wake_is iq_prf_select_is iq_byp_uop_pl:msb/2 iq_serial_issued_is"
declare -A controls=(
  [spk_rob]="rob_arb_id_rn2 rob_rat_free_rn1 rob_rat_close_req_rt rob_iq_drained_rt
    rob_all_scan_rt rob_all_head_rt rob_all_retire_rt:msb/6 rob_all_commit_rt:top=2
    rob_dsp_commit_rt rob_lsu_commit_valid_rt rob_lsu_commit_rt rob_rcv_exc_rt:msb/1
    rob_rcv_serial_rt rob_rcv_serial_slot_rt rob_rcv_serial_rob_rt rob_rcv_region_busy_rt
    rob_rcv_empty_rt rob_rcv_slot_rob_rs"
  [spk_iq_ia]=$iq_controls
  [spk_iq_ib]=$iq_controls
  [spk_iq_ld]=$iq_controls
  [spk_iq_fp]=$iq_controls
  [spk_iq_st]=${iq_controls/msb\/2/msb\/1}
  [spk_prf_int]="prf_all_room_wb"
  [spk_prf_fp]="prf_all_room_wb"
  [spk_arb]="arb_rat_stall_rn2 arb_all_adv_ar arb_perf_conflict_ar arb_prf_int_read_rr
    arb_prf_fp_read_rr arb_prf_route_rr:msb/18 arb_dsp_group_rr:msb/6"
  [spk_bypass]="byp_all_int_wb:msb/6 byp_all_fp_wb:msb/4 byp_exe_valid_ex byp_all_cancel_is
    byp_exe_kill_ex"
)
block_controls="spk_dec_ready_dq spk_exe_valid_ex spk_exe_int_room_wb spk_exe_fp_room_wb
  spk_lsu_commit_valid_rt spk_lsu_commit_rt spk_fe_flush_rs:msb/1 spk_fe_trap_rs:msb/1
  spk_lsu_precise_rt spk_exe_kill_ex spk_csr_perf_rsp"

# Run one step under the time limit, and report its time and peak memory
timed() {
  local name=$1 log=$2 begin=$SECONDS status
  shift 2
  timeout --kill-after=30 "$limit" /usr/bin/time -v -o "$log.time" "$@" >"$log" 2>&1
  status=$?
  local peak
  peak=$(awk '/Maximum resident/ { printf "%.0f", $NF / 1024 }' "$log.time" 2>/dev/null)
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "netsim: $name stopped at the limit of $limit s"
    return 124
  fi
  echo "netsim: $name took $((SECONDS - begin)) s, peak memory ${peak:-unknown} MB, status $status"
  return $status
}

# Find the runs of the named units, or of all 18
units=${UNIT:-$(cut -d" " -f1 <<<"$table" | uniq)}
whole=0
[ -z "${UNIT:-}" ] && whole=1
runs=()
for unit in $units; do
  found=$(awk -v unit="$unit" '$1 == unit { print $3 }' <<<"$table")
  [ -n "$found" ] || { echo "netsim: $unit is not a unit of spk_top"; exit 2; }
  runs+=($found)
done
echo "netsim: runs from their netlists: ${runs[*]}"

# Check the netlists and their commits
mkdir -p "$out"
failed=0
for run in "${runs[@]}"; do
  if [ ! -s "$work/netlists/$run.v" ]; then
    echo "netsim: FAILED, no netlist of $run in $work/netlists, run make synth UNIT=$run"
    exit 1
  fi
  commit=$(cut -c1-12 "$work/netlists/$run.commit" 2>/dev/null)
  echo "netsim: netlist of $run from commit ${commit:-unknown}"
  if ! git diff --quiet "$commit" -- rtl 2>/dev/null; then
    echo "netsim: WARNING, rtl/ of the work tree differs from commit ${commit:-unknown} of $run"
  fi
done
liberty=$(make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk" \
  print-WC_LIB_FILES | sed -n "s/^WC_LIB_FILES: //p")
[ -n "$liberty" ] || { echo "netsim: FAILED, no Liberty files from the flow"; exit 1; }

# Map the glue of spk_top with every unit as a black box, as make sta does
netlists=()
for run in "${runs[@]}"; do
  netlists+=("$work/netlists/$run.v")
done
if [ $whole -eq 1 ]; then
  mkdir -p "$out/glue"
  for run in "${runs[@]}"; do
    awk '/^module /, /\);$/ { print; next } /^  (input|output) / { print } /^endmodule/ { print; exit }' \
      "$work/netlists/$run.v"
  done >"$out/glue/unit_ports.v"
  if ! timed "glue mapping" "$out/glue/glue.log" env GLUE_OUT="$out/glue/spk_top.v" \
    GLUE_MAP="$(awk '{ print $4, $3 }' <<<"$table")" \
    GLUE_STUBS="$out/glue/unit_ports.v" GLUE_LIBS="$liberty" \
    GLUE_DFF_LIB="$(tr " " "\n" <<<"$liberty" | grep _SEQ_)" yosys -c syn/glue.tcl; then
    echo "netsim: FAILED, see $out/glue/glue.log"
    exit 1
  fi
  netlists+=("$out/glue/spk_top.v")
fi

# Write the combinational cells as assignments and UDPs, and check both forms
rm -rf "$out/cells"
mkdir -p "$out/cells"
python3 scripts/netsim_cells.py "$out/cells" "${netlists[@]}" --models "${models[@]}" \
  --liberty $liberty || exit 1

# Build each netlist as a Verilator library, kept while its netlist is unchanged
build_library() {
  local run=$1 key dir
  key=$(cat "$out/cells/verilator/$run.v" "$out/cells/verilator/cells.v" | sha1sum | cut -c1-16)
  dir=$out/lib/$run-$key
  if [ -f "$dir/built" ]; then
    echo "netsim: library of $run built earlier"
    return 0
  fi
  rm -rf "$out/lib/$run"-*
  mkdir -p "$dir"
  sed "s/^module $run(/module ${run}_gates(/" "$out/cells/verilator/$run.v" >"$dir/${run}_gates.v"
  timed "library build of $run" "$dir/build.log" $VERILATOR --cc --build -j 1 \
    --lib-create "${run}_gates" --top-module "${run}_gates" --Mdir "$dir" \
    -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT -CFLAGS -O0 \
    "$out/cells/verilator/cells.v" "$dir/${run}_gates.v" && touch "$dir/built"
}

# Wrap each named unit in its RTL interface and link the libraries into the top level
results=()
if [ "${tests[0]}" != none ]; then
  for run in "${runs[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    build_library "$run" &
  done
  wait
  top=$out/top
  rm -rf "$top"
  mkdir -p "$top"
  sources=()
  for run in "${runs[@]}"; do
    library=$(ls -d "$out/lib/$run"-*/built 2>/dev/null | xargs -r dirname)
    [ -n "$library" ] || { echo "netsim: FAILED, library of $run not built, see $out/lib"; exit 1; }
    sources+=("$library/${run}_gates.sv" "$library/lib${run}_gates.a")
  done
  for unit in $units; do
    wrap=()
    while read -r module condition run instance; do
      [ "$module" = "$unit" ] && wrap+=(--case "${condition//==/ == }" "$run" --instance "$instance")
    done <<<"$table"
    python3 scripts/netsim_wrap.py "rtl/$unit.sv" "$unit" "$top" "${wrap[@]}" || exit 1
  done
  grep -v "^#" rtl/spk.f | while read -r file; do
    [ -f "$top/$(basename "$file" .sv)_wrap.sv" ] || echo "$file"
  done >"$top/files.f"
  ls "$top"/*_rtl.sv "$top"/*_wrap.sv 2>/dev/null >>"$top/files.f"
  printf "%s\n" "${sources[@]}" >>"$top/files.f"
  cat dv/top/tb.f >>"$top/files.f"
  vflags=$(sed "s/-j [0-9]*/-j $jobs/" <<<"$VFLAGS")
  if ! timed "top-level build" "$top/build.log" $VERILATOR $vflags -f "$top/files.f" \
    --top-module tb_top --Mdir "$top" -o sim; then
    grep -m5 "%Error" "$top/build.log"
    echo "netsim: FAILED, top-level build, see $top/build.log"
    exit 1
  fi

  # Run each test with every named netlist in place
  for test in "${tests[@]}"; do
    log=$top/$test.log
    timed "$test, seed $seed" "$log" "$top/sim" +TEST="$test" +SEED="$seed" \
      +verilator+rand+reset+2 +verilator+seed+"$seed"
    status=$?
    for run in "${runs[@]}"; do
      grep -q "runs the netlist of $run\$" "$log" || { echo "netsim: $run not in use"; status=1; }
    done
    grep -E "^(TEST|RESULT)" "$log" | sed "s/^/netsim:   /"
    if [ $status -ne 0 ] || ! grep -q "^TEST PASSED" "$log"; then
      echo "netsim: $test FAILED, see $log"
      results+=("$test FAILED")
      failed=1
    else
      results+=("$test passed")
    fi
  done
fi

# Check from X in Icarus that the outputs leave reset known
# Each step runs under a virtual memory cap, so one that runs away fails by itself instead
# of drawing the OOM killer onto the other jobs of the machine.
reset_check() {
  local name=$1 checks=$2 dir=$out/reset/$1 arguments=()
  rm -rf "$dir"
  mkdir -p "$dir"
  for check in $checks; do
    arguments+=(--check "$check")
  done
  python3 scripts/netsim_reset.py "$out/cells/icarus/$name.v" "$name" "$dir/tb.v" "${arguments[@]}" &&
    timed "icarus compile of $name" "$dir/compile.log" bash -c "ulimit -v $((memory << 20)); exec \"\$@\"" \
      icarus iverilog -o "$dir/sim.vvp" -s tb_reset_x "$dir/tb.v" "$out/cells/icarus/cells.v" \
      "${@:3}" &&
    timed "icarus run of $name" "$dir/run.log" bash -c "ulimit -v $((memory << 20)); exec \"\$@\"" \
      icarus vvp -n "$dir/sim.vvp"
  grep "^reset_x" "$dir/run.log" 2>/dev/null | head -20 | sed "s/^/netsim:   /"
  if grep -q "^TEST PASSED" "$dir/run.log" 2>/dev/null; then
    results+=("reset from X of $name passed")
  else
    echo "netsim: reset from X of $name FAILED, see $dir"
    results+=("reset from X of $name FAILED")
    failed=1
  fi
}

if [ $whole -eq 1 ]; then
  reset_check spk_top "$block_controls" "$out/cells/icarus/spk_top.v" $(printf "$out/cells/icarus/%s.v " "${runs[@]}")
else
  for run in "${runs[@]}"; do
    reset_check "$run" "${controls[$run]:-}" "$out/cells/icarus/$run.v"
  done
fi

printf "netsim: %s\n" "${results[@]}"
[ $failed -eq 0 ] || { echo "netsim: FAILED"; exit 1; }
echo "netsim: passed"
