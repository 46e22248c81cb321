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
  "spk_iq PORT==PORT_I0 spk_iq_i0"
  "spk_iq PORT==PORT_I1 spk_iq_i1"
  "spk_iq PORT==PORT_I2 spk_iq_i2"
  "spk_iq PORT==PORT_I3 spk_iq_i3"
  "spk_iq PORT==PORT_L0 spk_iq_l0"
  "spk_iq PORT==PORT_L1 spk_iq_l1"
  "spk_iq PORT==PORT_S0 spk_iq_s0"
  "spk_iq PORT==PORT_F0 spk_iq_f0"
  "spk_iq PORT==PORT_F1 spk_iq_f1"
  "spk_bypass 1 spk_bypass"
  "spk_rob 1 spk_rob"
  "spk_recover 1 spk_recover"
)
all_units="spk_decode_queue spk_rat spk_freelist spk_live spk_ready spk_arb spk_prf spk_dispatch
  spk_iq spk_bypass spk_rob spk_recover"
read -r -a units <<<"$(echo ${NETSIM_UNITS:-$all_units})"
full=0
[ ${#units[@]} -eq 12 ] && full=1

# Internal nets of spk_rat that the testbench reads for its account of lost rename slots
rat_probes=(
  "logic rn1_open_rn1"
  "logic [DEC_WIDTH-1:0] head_load_rn1"
  "logic [DEC_WIDTH-1:0] head_store_rn1"
  "logic [DEC_WIDTH-1:0] head_need_rn1"
  "logic [2:0] ckpt_limit_rn1"
)

rm -rf "$out/gates"
mkdir -p "$out/gates" "$out/top" "$out/reset"
start=$SECONDS
echo "netsim: units from their netlists: ${units[*]}"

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
    sed "s/^module $run(/module ${run}_gates(/" "$work/netlists/$run.v" >"$out/gates/$run.v"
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
echo "netsim: $cell_count cell instances in the unit netlists"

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
  ls "$cells"/*RVT*.v "$cells/empty.v"
  cat dv/top/tb.f
} >"$out/top/files.f"

# Build the top-level testbench around them
echo "netsim: verilator build of tb_top, log in $out/top/build.log"
build_start=$SECONDS
if ! /usr/bin/time -v -o "$out/top/build.time" $VERILATOR $VFLAGS -Wno-MULTIDRIVEN -f "$out/top/files.f" \
  --top-module tb_top --Mdir "$out/top" -o sim >"$out/top/build.log" 2>&1; then
  grep -m5 "%Error" "$out/top/build.log"
  echo "netsim: verilator build FAILED after $((SECONDS - build_start)) s"
  exit 1
fi
memory=$(awk '/Maximum resident/ { printf "%.0f", $NF / 1024 }' "$out/top/build.time")
echo "netsim: built in $((SECONDS - build_start)) s, peak memory $memory MB for the largest step"

# Run one top-level test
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

# Check that every control output leaves reset known, starting from X, in Icarus
# This needs the whole block as a netlist, from make sta.
if [ $full -eq 1 ]; then
  glue=$root/build/sta/spk_top_glue.v
  if [ ! -s "$glue" ]; then
    echo "netsim: no glue netlist, run make sta first"
    exit 1
  fi
  top=spk_top
  netlists=("$glue")
  for run in "${runs[@]}"; do
    netlists+=("$work/netlists/$run.v")
  done
  checks=(spk_dec_ready_dq spk_exe_valid_ex spk_exe_int_room_wb spk_exe_fp_room_wb
    spk_lsu_commit_valid_rt spk_lsu_commit_rt spk_fe_flush_rs:msb spk_fe_trap_rs:msb
    spk_lsu_precise_rt spk_exe_kill_ex spk_csr_perf_rsp)
else
  [ ${#units[@]} -eq 1 ] || { echo "netsim: the reset check takes the whole block or one unit"; exit 1; }
  top=${runs[0]}
  netlists=("$work/netlists/$top.v")
  checks=()
fi
echo "netsim: icarus reset-from-X check of $top"
check_args=()
for check in "${checks[@]}"; do
  check_args+=(--check "$check")
done
python3 scripts/netsim_reset.py "${netlists[0]}" "$top" "$out/reset/tb_reset_x.v" "${check_args[@]}" ||
  exit 1
reset_start=$SECONDS
if ! /usr/bin/time -v -o "$out/reset/build.time" iverilog -o "$out/reset/sim.vvp" -s tb_reset_x \
  "$out/reset/tb_reset_x.v" "${netlists[@]}" "$cells"/*RVT*.v "$cells/empty.v" \
  >"$out/reset/build.log" 2>&1; then
  grep -v "sorry: ifnone" "$out/reset/build.log" | head -5
  echo "netsim: icarus build FAILED"
  exit 1
fi
memory=$(awk '/Maximum resident/ { printf "%.0f", $NF / 1024 }' "$out/reset/build.time")
echo "netsim: icarus compiled in $((SECONDS - reset_start)) s, peak memory $memory MB"
/usr/bin/time -v -o "$out/reset/run.time" vvp -n "$out/reset/sim.vvp" >"$out/reset/run.log" 2>&1
grep "^reset_x" "$out/reset/run.log" | head -20
memory=$(awk '/Maximum resident/ { printf "%.0f", $NF / 1024 }' "$out/reset/run.time")
if ! grep -q "^TEST PASSED" "$out/reset/run.log"; then
  echo "netsim: reset check FAILED, see $out/reset/run.log"
  failed=1
else
  echo "netsim: reset check passed, peak memory $memory MB"
fi

echo "netsim: finished in $((SECONDS - start)) s"
if [ $failed -ne 0 ]; then
  echo "netsim: FAILED"
  exit 1
fi
