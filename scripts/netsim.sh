#!/usr/bin/env bash
# Gate-level simulation of the unit netlists in spk_top

set -uo pipefail
export TMPDIR=/tmp
root=$(pwd)
work=${SYNTH_WORK:-$root/build/syn}
out=$root/build/netsim
test=${TEST:-b2b_alu}
seed=${SEED:-1}
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD-flow-scripts flow folder}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

# Netlist of each unit by parameter set
gates=(
  "spk_decode_queue 1 spk_decode_queue"
  "spk_rat 1 spk_rat"
  "spk_freelist 1 spk_freelist"
  "spk_live 1 spk_live"
  "spk_ready 1 spk_ready"
  "spk_arb 1 spk_arb"
  "spk_prf FILE_CLASS==RC_INT spk_prf_int"
  "spk_prf FILE_CLASS==RC_FP spk_prf_fp"
  "spk_dispatch 1 spk_dispatch"
  "spk_iq QUEUE==Q_IA spk_iq_ia"
  "spk_iq QUEUE==Q_IB spk_iq_ib"
  "spk_iq QUEUE==Q_LD spk_iq_ld"
  "spk_iq QUEUE==Q_FP spk_iq_fp"
  "spk_iq QUEUE==Q_ST spk_iq_st"
  "spk_bypass 1 spk_bypass"
  "spk_rob 1 spk_rob"
  "spk_recover 1 spk_recover"
  "spk_perf 1 spk_perf"
)
all_units="spk_decode_queue spk_rat spk_freelist spk_live spk_ready spk_arb spk_prf spk_dispatch
  spk_iq spk_bypass spk_rob spk_recover spk_perf"
read -r -a units <<<"$(echo ${NETSIM_UNITS:-$all_units})"
full=0
[ ${#units[@]} -eq 13 ] && full=1

# Simulate Yosys gates built from the Liberty cell functions (flat), or the platform's
# cell models (cells), which Verilator reads far more slowly
method=${NETSIM_METHOD:-flat}
case $method in
  flat | cells) ;;
  *)
    echo "netsim: NETSIM_METHOD must be flat or cells"
    exit 2
    ;;
esac

# Internal nets of spk_rat that the testbench reads for its account of lost rename slots
rat_probes=(
  "logic rn1_open_rn1"
  "logic [DEC_WIDTH-1:0] head_load_rn1"
  "logic [DEC_WIDTH-1:0] head_store_rn1"
  "logic [DEC_WIDTH-1:0] head_need_rn1"
  "logic [2:0] ckpt_limit_rn1"
)

rm -rf "$out/gates"
mkdir -p "$out/gates" "$out/top" "$out/reset" "$out/flat"
start=$SECONDS
echo "netsim: units from their netlists: ${units[*]}, $method method"

# Read the cell functions from the slow-corner Liberty files of the flow
liberty=()
if [ "$method" = flat ]; then
  read -r -a liberty < <(make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk" \
    print-WC_LIB_FILES | sed -n "s/^WC_LIB_FILES: //p")
  [ ${#liberty[@]} -gt 0 ] || { echo "netsim: no Liberty files from the flow"; exit 1; }
fi

# Flatten one netlist to Yosys gates, and keep it while the netlist is unchanged
# A third argument names the flat file, and a fourth the ports of modules left as black boxes.
flat_netlist() {
  local netlist=$1 top=$2 name=${3:-$2} stubs=${4:-}
  local flat=$out/flat/$name.v
  local stamp
  stamp=$(cat "$netlist" $stubs | cksum)
  if [ -s "$flat" ] && [ "$(cat "$flat.stamp" 2>/dev/null)" = "$stamp" ]; then
    echo "netsim: $name flattened earlier" >&2
    echo "$flat"
    return 0
  fi
  local script=""
  for lib in "${liberty[@]}"; do
    script+="read_liberty -ignore_miss_func $lib; "
  done
  [ -n "$stubs" ] && script+="read_verilog -lib $stubs; "
  script+="read_verilog $netlist; hierarchy -top $top; flatten -noscopeinfo; opt_clean; "
  script+="write_verilog -noattr $flat.part"
  local begin=$SECONDS
  rm -f "$flat" "$flat.stamp"
  if ! /usr/bin/time -v -o "$out/flat/$name.time" yosys -q -l "$out/flat/$name.log" -p "$script" \
    >/dev/null 2>&1; then
    echo "netsim: yosys could not flatten $name, see $out/flat/$name.log" >&2
    return 1
  fi
  mv "$flat.part" "$flat"
  echo "$stamp" >"$flat.stamp"
  local memory
  memory=$(awk '/Maximum resident/ { printf "%.0f", $NF / 1024 }' "$out/flat/$name.time")
  echo "netsim: $name flattened to Yosys gates in $((SECONDS - begin)) s, peak memory $memory MB" >&2
  echo "$flat"
}

# Put each unit netlist behind its RTL interface
failed=0
gate_files=()
runs=()
for unit in "${units[@]}"; do
  cases=()
  for entry in "${gates[@]}"; do
    read -r module condition run <<<"$entry"
    [ "$module" = "$unit" ] || continue
    if [ ! -s "$work/netlists/$run.v" ]; then
      echo "netsim: no netlist for $run, run make synth UNIT=$run"
      failed=1
      continue
    fi
    netlist=$work/netlists/$run.v
    if [ "$method" = flat ]; then
      netlist=$(flat_netlist "$netlist" "$run") || { failed=1; continue; }
    fi
    sed "s/^module $run(/module ${run}_gates(/" "$netlist" >"$out/gates/$run.v"
    gate_files+=("$out/gates/$run.v")
    runs+=("$run")
    cases+=(--case "${condition//==/ == }" "${run}_gates")
  done
  [ ${#cases[@]} -gt 0 ] || { echo "netsim: $unit is not a unit of spk_top"; failed=1; continue; }
  zero=()
  if [ "$unit" = spk_rat ]; then
    for probe in "${rat_probes[@]}"; do
      zero+=(--zero "$probe")
    done
  fi
  python3 scripts/netsim_wrap.py "rtl/$unit.sv" "$unit" "$out/gates/${unit}_wrap.sv" \
    "${cases[@]}" "${zero[@]}" || failed=1
  gate_files+=("$out/gates/${unit}_wrap.sv")
done
[ $failed -eq 0 ] || { echo "netsim: FAILED"; exit 1; }
cell_count=$(cat "${gate_files[@]}" | grep -c "_ASAP7_75t_R ")
if [ "$method" = cells ]; then
  echo "netsim: $cell_count cell instances in the unit netlists"
fi

# List the sources: the RTL of spk_top and the units left as RTL, the netlists and the testbench
# The checkers are left out, because they bind to nets inside the units.
{
  for file in $(grep -v "^#" rtl/spk.f); do
    keep=1
    for unit in "${units[@]}"; do
      [ "$file" = "rtl/$unit.sv" ] && keep=0
    done
    [ $keep -eq 1 ] && echo "$file"
  done
  printf "%s\n" "${gate_files[@]}"
  [ "$method" = cells ] && ls "$cells"/*RVT*.v "$cells/empty.v"
  cat dv/top/tb.f
} >"$out/top/files.f"

# Build the top-level testbench around them and run one test, unless TEST is none
if [ "$test" != none ]; then
  echo "netsim: verilator build of tb_top, log in $out/top/build.log"
  build_start=$SECONDS
  if ! /usr/bin/time -v -o "$out/top/build.time" $VERILATOR $VFLAGS -Wno-MULTIDRIVEN \
    -f "$out/top/files.f" --top-module tb_top --Mdir "$out/top" -o sim >"$out/top/build.log" 2>&1; then
    grep -m5 "%Error" "$out/top/build.log"
    echo "netsim: verilator build FAILED after $((SECONDS - build_start)) s"
    exit 1
  fi
  memory=$(awk '/Maximum resident/ { printf "%.0f", $NF / 1024 }' "$out/top/build.time")
  echo "netsim: built in $((SECONDS - build_start)) s, peak memory $memory MB for the largest step"

  echo "netsim: running $test with seed $seed"
  run_start=$SECONDS
  "$out/top/sim" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    >"$out/top/$test.log" 2>&1
  status=$?
  tail -3 "$out/top/$test.log"
  if [ $status -ne 0 ] || ! grep -q "^TEST PASSED" "$out/top/$test.log"; then
    echo "netsim: $test FAILED after $((SECONDS - run_start)) s, see $out/top/$test.log"
    failed=1
  else
    echo "netsim: $test passed in $((SECONDS - run_start)) s"
  fi
fi

# Check that the outputs leave reset known, starting from X, in Icarus
# The whole block needs the glue netlist of make sta and is checked on its control
# outputs. Otherwise each unit netlist is checked alone on every output.
models=()
[ "$method" = cells ] && models=("$cells"/*RVT*.v "$cells/empty.v")
netlist_of() {
  if [ "$method" = flat ]; then
    echo "$out/flat/$1.v"
  else
    echo "$work/netlists/$1.v"
  fi
}

# Run one reset check: name, top module, outputs to check, then the netlists
reset_check() {
  local name=$1 top=$2 checks=$3
  shift 3
  local dir=$out/reset/$name
  mkdir -p "$dir"
  echo "netsim: icarus reset-from-X check of $name"
  local check_args=()
  for check in $checks; do
    check_args+=(--check "$check")
  done
  python3 scripts/netsim_reset.py "$1" "$top" "$dir/tb_reset_x.v" "${check_args[@]}" || return 1
  local begin=$SECONDS
  if ! /usr/bin/time -v -o "$dir/build.time" iverilog -o "$dir/sim.vvp" -s tb_reset_x \
    "$dir/tb_reset_x.v" "$@" "${models[@]}" >"$dir/build.log" 2>&1; then
    grep -v "sorry: ifnone" "$dir/build.log" | head -5
    echo "netsim: icarus build of $name FAILED"
    return 1
  fi
  local memory
  memory=$(awk '/Maximum resident/ { printf "%.0f", $NF / 1024 }' "$dir/build.time")
  echo "netsim: icarus compiled $name in $((SECONDS - begin)) s, peak memory $memory MB"
  begin=$SECONDS
  /usr/bin/time -v -o "$dir/run.time" vvp -n "$dir/sim.vvp" >"$dir/run.log" 2>&1
  grep "^reset_x" "$dir/run.log" | head -20
  memory=$(awk '/Maximum resident/ { printf "%.0f", $NF / 1024 }' "$dir/run.time")
  if ! grep -q "^TEST PASSED" "$dir/run.log"; then
    echo "netsim: reset check of $name FAILED after $((SECONDS - begin)) s, see $dir/run.log"
    return 1
  fi
  echo "netsim: reset check of $name passed in $((SECONDS - begin)) s, peak memory $memory MB"
}

# Control outputs of the units whose other outputs carry payload from flops without reset
declare -A controls=(
  [spk_rob]="rob_arb_id_rn2 rob_rat_free_rn1 rob_rat_close_req_rt rob_iq_drained_rt
    rob_all_scan_rt rob_all_head_rt rob_all_retire_rt:msb/6 rob_all_commit_rt:top=2
    rob_dsp_commit_rt rob_lsu_commit_valid_rt rob_rcv_exc_rt:msb rob_rcv_serial_rt
    rob_rcv_serial_slot_rt rob_rcv_serial_rob_rt rob_rcv_region_busy_rt rob_rcv_empty_rt
    rob_rcv_slot_rob_rs"
)

if [ $full -eq 1 ]; then
  glue=$root/build/sta/spk_top_glue.v
  if [ ! -s "$glue" ]; then
    echo "netsim: no glue netlist, run make sta first"
    exit 1
  fi
  netlists=("$glue")
  if [ "$method" = flat ]; then
    # Flatten the glue with the units as black boxes, each from its own flat netlist
    glue=$(flat_netlist "$glue" spk_top spk_top_glue "$root/build/sta/unit_ports.v") || exit 1
    netlists=("$glue")
  fi
  for run in "${runs[@]}"; do
    netlists+=("$(netlist_of "$run")")
  done
  checks="spk_dec_ready_dq spk_exe_valid_ex spk_exe_int_room_wb spk_exe_fp_room_wb
    spk_lsu_commit_valid_rt spk_lsu_commit_rt spk_fe_flush_rs:msb spk_fe_trap_rs:msb
    spk_lsu_precise_rt spk_exe_kill_ex spk_csr_perf_rsp"
  reset_check spk_top spk_top "$checks" "${netlists[@]}" || failed=1
else
  for run in "${runs[@]}"; do
    reset_check "$run" "$run" "${controls[$run]:-}" "$(netlist_of "$run")" || failed=1
  done
fi

echo "netsim: finished in $((SECONDS - start)) s"
if [ $failed -ne 0 ]; then
  echo "netsim: FAILED"
  exit 1
fi
