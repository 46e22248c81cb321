#!/usr/bin/env bash
# Yosys elaboration check
#
# read_slang elaborates spk_top with CFG_SERVER into one flat module, so the
# checks see nets across unit boundaries. Two read_slang habits shape them.
# An incomplete always_comb becomes a feedback path, which check reports as a
# combinational loop. A variable that nothing drives is tied to x through a
# buffer, which check does not report, so those buffers are listed here.
# The unroll limit is raised because read_slang counts every iteration of the
# nested loops over registers and slots against it, and its default of 4000
# stops the elaboration of the full-size design.

set -euo pipefail
export TMPDIR=/tmp
out=build/elab
mkdir -p "$out"
rm -f "$out"/*.txt "$out"/*.il

# Elaborate, list latch cells and undriven buffers, then check
echo "elab: yosys read_slang -f rtl/spk.f --top spk_top"
start=$SECONDS
status=0
yosys -l "$out/yosys.log" -q -p "
  read_slang -f rtl/spk.f --top spk_top --unroll-limit 1000000;
  hierarchy -check -top spk_top;
  proc;
  tee -q -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  select t:\$buf;
  write_rtlil -selected $out/buffers.il;
  select -clear;
  tee -q -o $out/stat.txt stat;
  check -assert
" >"$out/stdout.txt" 2>&1 || status=$?
grep -E -A8 "logic loop|conflicting drivers|no driver" "$out/yosys.log" | head -80 || true

# Fail on any latch
if grep -q "Latch inferred" "$out/yosys.log" || grep -q '\$' "$out/latches.txt" 2>/dev/null; then
  grep "Latch inferred" "$out/yosys.log" || true
  echo "elab: latch cells:"
  cat "$out/latches.txt"
  status=1
fi

# Fail on any net that read_slang tied to x because nothing drives it
if [ -f "$out/buffers.il" ]; then
  awk '
    /^ *cell \$buf/ { a = ""; y = "" }
    /^ *connect \\A / { a = $0 }
    /^ *connect \\Y / { y = $0; sub(/^ *connect \\Y /, "", y) }
    /^ *end$/ && a ~ /[0-9]+'"'"'[01z]*x/ { print "undriven: " y; a = "" }
  ' "$out/buffers.il" | sort -u >"$out/undriven.txt"
  if [ -s "$out/undriven.txt" ]; then
    head -40 "$out/undriven.txt"
    status=1
  fi
else
  status=1
fi

echo "elab: $((SECONDS - start)) s, log in $out/yosys.log"
if [ "$status" -ne 0 ]; then
  grep -E "^ERROR" "$out/yosys.log" | head -5 || tail -5 "$out/stdout.txt"
  echo "elab: FAILED"
  exit 1
fi
echo "elab: no latch, combinational loop, undriven or multiply driven net"
