#!/usr/bin/env bash
# Netlist simulation of the Spantik-PRF units

set -uo pipefail
root=$(pwd)
work=${SYNTH_WORK:-$root/build/syn}
out=${NETSIM_OUT:-$root/build/netsim}
read -r -a tests <<<"${TEST:-b2b_alu}"
seed=${SEED:-11}
limit=${NETSIM_LIMIT:-2700}
memory=${NETSIM_MEMORY:-12}
jobs=${BUILD_JOBS:-2}
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD-flow-scripts flow folder}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/*RVT*.v "$cells/empty.v")
compiler=${NETSIM_CXX:-$(compgen -c clang++ | sort -V | tail -1)}

# Runs: run, module, parameter condition, instance in spk_top, RTL files below the module
table="spk_decode_queue spk_decode_queue 1 u_decode_queue
spk_rat spk_rat 1 u_rat spk_rat_ckpt
spk_freelist spk_freelist 1 u_freelist spk_freelist_file spk_live_ring spk_ckpt_pick
spk_share spk_share 1 u_share
spk_live spk_live 1 u_live spk_live_file spk_live_ring spk_ckpt_pick
spk_ready spk_ready 1 u_ready spk_ready_table spk_ready_snoop
spk_arb spk_arb 1 u_arb
spk_prf_int spk_prf FILE_CLASS==RC_INT u_prf_int spk_prf_bank spk_prf_room spk_ram_2r2w
spk_prf_fp spk_prf FILE_CLASS==RC_FP u_prf_fp spk_prf_bank spk_prf_room spk_ram_2r2w
spk_dispatch spk_dispatch 1 u_dispatch
spk_iq_ia spk_iq QUEUE==Q_IA g_iq[0].u_iq
spk_iq_ib spk_iq QUEUE==Q_IB g_iq[1].u_iq
spk_iq_ld spk_iq QUEUE==Q_LD g_iq[2].u_iq
spk_iq_fp spk_iq QUEUE==Q_FP g_iq[3].u_iq
spk_iq_st spk_iq QUEUE==Q_ST g_iq[4].u_iq
spk_bypass spk_bypass 1 u_bypass
spk_rob spk_rob 1 u_rob
spk_recover spk_recover 1 u_recover
spk_perf spk_perf 1 u_perf"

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
  local name=$1 log=$2 begin=$SECONDS status peak
  shift 2
  timeout --kill-after=30 "$limit" /usr/bin/time -v -o "$log.time" "$@" >"$log" 2>&1
  status=$?
  peak=$(awk '/Maximum resident/ { printf "%.0f", $NF / 1024 }' "$log.time" 2>/dev/null)
  # A kill before the limit is the kernel's, most often for want of memory
  if [ $status -eq 124 ] || { [ $status -eq 137 ] && [ $((SECONDS - begin)) -ge "$limit" ]; }; then
    echo "netsim: $name stopped at the limit of $limit s"
    return 124
  fi
  if [ $status -eq 137 ]; then
    echo "netsim: $name killed after $((SECONDS - begin)) s at a peak memory of ${peak:-unknown} MB"
    return 137
  fi
  echo "netsim: $name took $((SECONDS - begin)) s, peak memory ${peak:-unknown} MB, status $status"
  return $status
}

# Pick the named runs, a unit name standing for all of its runs, or all 18
whole=0
[ -z "${UNIT:-}" ] && whole=1
runs=()
for name in ${UNIT:-$(cut -d" " -f1 <<<"$table")}; do
  found=$(awk -v name="$name" '$1 == name || $2 == name { print $1 }' <<<"$table")
  [ -n "$found" ] || { echo "netsim: $name is not a unit of spk_top"; exit 2; }
  runs+=($found)
done
echo "netsim: runs from their netlists: ${runs[*]}"

# Require each netlist, synthesized from the RTL of this tree
for run in "${runs[@]}"; do
  read -r _ module _ _ below <<<"$(awk -v run="$run" '$1 == run' <<<"$table")"
  commit=$(cat "$work/netlists/$run.commit" 2>/dev/null)
  if [ ! -s "$work/netlists/$run.v" ] || [ -z "$commit" ]; then
    echo "netsim: FAILED, no netlist or commit of $run in $work/netlists"
    exit 1
  fi
  files=(rtl/spk_pkg.sv)
  for file in $module $below; do
    files+=("rtl/$file.sv")
  done
  if ! git diff --quiet "$commit" -- "${files[@]}"; then
    echo "netsim: FAILED, ${files[*]} differ from commit ${commit:0:12} of the $run netlist"
    exit 1
  fi
  echo "netsim: netlist of $run from commit ${commit:0:12}, same RTL"
done
liberty=$(make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk" \
  print-WC_LIB_FILES | sed -n "s/^WC_LIB_FILES: //p")
[ -n "$liberty" ] || { echo "netsim: FAILED, no Liberty files from the flow"; exit 1; }
mkdir -p "$out"

# The Icarus check of the whole block from X compiles at 10 to 12 kB per cell instance, about
# 26.5 GB for the 18 netlists, so it runs only where NETSIM_ICARUS_BLOCK=1 says the machine has
# that. The whole-block check from X that runs instead compares two Verilator runs below.
icarus_block=0
[ $whole -eq 1 ] && [ "${NETSIM_ICARUS_BLOCK:-0}" = 1 ] && [ "${NETSIM_ICARUS:-1}" != 0 ] &&
  icarus_block=1

# Map the glue of spk_top with every unit as a black box, as make sta does
if [ $icarus_block -eq 1 ]; then
  mkdir -p "$out/glue"
  for run in "${runs[@]}"; do
    awk '/^module /, /\);$/ { print; next } /^  (input|output) / { print } /^endmodule/ { print; exit }' \
      "$work/netlists/$run.v"
  done >"$out/glue/unit_ports.v"
  timed "glue mapping" "$out/glue/glue.log" env GLUE_OUT="$out/glue/spk_top.v" \
    GLUE_MAP="$(awk '{ print $4, $1 }' <<<"$table")" \
    GLUE_STUBS="$out/glue/unit_ports.v" GLUE_LIBS="$liberty" \
    GLUE_DFF_LIB="$(tr " " "\n" <<<"$liberty" | grep _SEQ_)" yosys -c syn/glue.tcl ||
    { echo "netsim: FAILED, see $out/glue/glue.log"; exit 1; }
fi

# Flatten a netlist to Yosys gates from the Liberty cell functions and build it as a library
# The library is compiled with clang where it is found, because gcc took 544 s and 4.5 GB on
# the spk_bypass library against 81 s and 0.6 GB for clang at -O0.
build_library() {
  local run=$1 key dir=$out/lib/$1 script=""
  key=$(sha1sum <"$work/netlists/$run.v" | cut -c1-16)
  if [ "$(cat "$dir/built" 2>/dev/null)" = "$key" ]; then
    echo "netsim: library of $run built earlier"
    return 0
  fi
  rm -rf "$dir"
  mkdir -p "$dir"
  for file in $liberty; do
    script+="read_liberty -ignore_miss_func $file; "
  done
  script+="read_verilog $work/netlists/$run.v; hierarchy -top $run; flatten; opt_clean; "
  script+="rename $run ${run}_gates; write_verilog -noattr $dir/${run}_gates.v"
  timed "gates of $run" "$dir/gates.log" yosys -q -p "$script" &&
    timed "library build of $run" "$dir/build.log" $VERILATOR --cc --build -j 1 \
      --lib-create "${run}_gates" --top-module "${run}_gates" --Mdir "$dir" \
      -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT -CFLAGS -O0 -MAKEFLAGS "CXX=${compiler:-c++}" \
      "$dir/${run}_gates.v" &&
    echo "$key" >"$dir/built"
}

# Build the library of each named run, also with TEST=none when NETSIM_LIBRARIES=1
failed=0
results=()
if [ "${tests[0]}" != none ] || [ "${NETSIM_LIBRARIES:-0}" = 1 ]; then
  for run in "${runs[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    build_library "$run" &
  done
  wait
  for run in "${runs[@]}"; do
    if [ -f "$out/lib/$run/built" ]; then
      results+=("library of $run built")
    else
      echo "netsim: library of $run FAILED, see $out/lib/$run"
      results+=("library of $run FAILED")
      failed=1
    fi
  done
fi

# Build the top-level testbench with the libraries behind the RTL interface of each unit
if [ "${tests[0]}" != none ] && [ $failed -eq 0 ]; then
  top=$out/top
  rm -rf "$top"
  mkdir -p "$top"
  sources=()
  for run in "${runs[@]}"; do
    sources+=("$out/lib/$run/${run}_gates.sv" "$out/lib/$run/lib${run}_gates.a")
  done
  for module in $(awk -v runs=" ${runs[*]} " 'index(runs, " " $1 " ") { print $2 }' <<<"$table" | uniq); do
    cases=()
    while read -r run name condition instance _; do
      [[ $name = "$module" && " ${runs[*]} " = *" $run "* ]] &&
        cases+=(--case "${condition//==/ == }" "$run" --instance "$instance")
    done <<<"$table"
    python3 scripts/netsim_wrap.py "rtl/$module.sv" "$module" "$top" "${cases[@]}" || exit 1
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

# With every unit from its netlist, run the first test twice, from two different random
# initial states of every flop, and require the same outputs at the top's ports in every cycle
# from the end of reset (the port trace of dv/top/tb_top.sv)
if [ $whole -eq 1 ]; then
  if [ "${tests[0]}" = none ] || [ $failed -ne 0 ]; then
    echo "netsim: whole-block initial-state comparison FAILED: not run, it needs a test and the top-level build"
    results+=("whole-block initial-state comparison FAILED (not run)")
    failed=1
  else
    test=${tests[0]}
    traces=()
    for state in 1 2; do
      log=$top/${test}_state$state.log
      timed "$test, seed $seed, initial state $state" "$log" "$top/sim" +TEST="$test" \
        +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+$((seed * 1000 + state)) \
        +PORT_TRACE="$top/${test}_state$state.trace"
      grep -q "^TEST PASSED" "$log" || { echo "netsim: $test from initial state $state FAILED, see $log"; failed=1; }
      traces+=("$top/${test}_state$state.trace")
    done
    lines=$(wc -l <"${traces[0]}" 2>/dev/null || echo 0)
    if [ "$lines" -gt 0 ] && cmp -s "${traces[@]}"; then
      echo "netsim: the two initial states give the same top-level outputs in all $lines cycles from the end of reset"
      results+=("whole-block initial-state comparison passed ($lines cycles)")
    else
      echo "netsim: the two initial states differ (or left no trace), first difference:"
      diff "${traces[@]}" 2>&1 | head -4 | cut -c1-200 | sed "s/^/netsim:   /"
      results+=("whole-block initial-state comparison FAILED")
      failed=1
    fi
  fi
fi

# Check from X in Icarus with the platform cell models that the outputs leave reset known
# Each step runs under a cap on its virtual memory, so one that runs away fails by itself
# instead of drawing the OOM killer onto the other jobs of the machine.
reset_check() {
  local name=$1 checks=$2 dir=$out/reset/$1 arguments=()
  shift 2
  rm -rf "$dir"
  mkdir -p "$dir"
  for check in $checks; do
    arguments+=(--check "$check")
  done
  python3 scripts/netsim_reset.py "$1" "$name" "$dir/tb.v" "${arguments[@]}" &&
    timed "icarus compile of $name" "$dir/compile.log" bash -c "ulimit -v $((memory << 20)); exec \"\$@\"" \
      icarus iverilog -o "$dir/sim.vvp" -s tb_reset_x "$dir/tb.v" "$@" "${models[@]}" &&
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

if [ $whole -eq 1 ] && [ $icarus_block -eq 0 ]; then
  echo "netsim: the Icarus check of the whole block from X is not run: its compile needs about 26.5 GB (set NETSIM_ICARUS_BLOCK=1 where the machine has it)"
  results+=("reset from X of spk_top in Icarus not run (about 26.5 GB), the initial-state comparison stands in")
fi
# Skip the Icarus checks only on request, which fails the run
if [ "${NETSIM_ICARUS:-1}" = 0 ]; then
  echo "netsim: the Icarus checks from X are not run (NETSIM_ICARUS=0), so this run fails"
  results+=("Icarus checks from X not run")
  failed=1
  runs_checked=()
else
  runs_checked=("${runs[@]}")
fi
if [ $icarus_block -eq 1 ]; then
  reset_check spk_top "$block_controls" "$out/glue/spk_top.v" $(printf "$work/netlists/%s.v " "${runs[@]}")
fi
for run in "${runs_checked[@]}"; do
  reset_check "$run" "${controls[$run]:-}" "$work/netlists/$run.v"
done

printf "netsim: %s\n" "${results[@]}"
[ $failed -eq 0 ] || { echo "netsim: FAILED"; exit 1; }
echo "netsim: passed"
