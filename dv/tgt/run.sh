#!/usr/bin/env bash
# Build and run the target write table testbench
set -u
set -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${TGT_BUILD:-${BUILD:-$root/build}/tgt}
mkdir -p "$out"
cd "$root" || exit 1

top=mar_ni_tgt_wtab_tb
log="$out/run.log"
: > "$log"

# Build with the table's own sources
echo "tgt: building $top in $out/$top"
if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style ${TB_VFLAGS:-} \
  +incdir+rtl/include rtl/common/mar_fifo.v rtl/common/mar_rr_arb.v rtl/common/mar_ram_tp_model.v \
  rtl/common/mar_ram_tp.v rtl/ni/mar_ni_tgt_fetch.v rtl/ni/mar_ni_tgt_worder.v rtl/ni/mar_ni_tgt_wtab.v \
  dv/sva/mar_ni_tgt_wtab_checker.sv dv/tgt/$top.sv \
  --top-module $top -Mdir "$out/$top" > "$out/$top.build.log" 2>&1; then
  tail -40 "$out/$top.build.log"
  echo "FAIL $top: build failed, see $out/$top.build.log"
  exit 1
fi

# Run from random initial state
echo "tgt: running $top"
timeout 600 "$out/$top/V$top" +verilator+seed+1 +verilator+rand+reset+2 2>&1 | tee "$log"
sim_status=${PIPESTATUS[0]}

passed=$(grep -c '^PASS ' "$log")
failed=$(grep -c '^FAIL ' "$log")
if [ $((passed + failed)) -eq 0 ]; then
  echo "FAIL $top: no test ran"
  failed=1
fi

# An assertion, a crash or the time limit stops the run before its summary line
if [ "$sim_status" -ne 0 ] || ! grep -qE '^wtab: [0-9]+ passed, [0-9]+ failed$' "$log"; then
  echo "FAIL $top: simulation stopped early, exit status $sim_status"
  failed=$((failed + 1))
fi
echo "tgt: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
