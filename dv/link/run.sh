#!/usr/bin/env bash
# Build and run the mesh link pair testbench
set -u
set -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${LINK_BUILD:-${BUILD:-$root/build}/link}
mkdir -p "$out"
cd "$root" || exit 1

top=mar_link_pair_tb
log="$out/run.log"
: > "$log"

# Build the sender and receiver with their bound checkers
echo "link: building $top in $out/$top"
if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style ${TB_VFLAGS:-} \
  +incdir+rtl/include +incdir+dv/link rtl/common/mar_ecc_enc.v rtl/common/mar_ecc_dec.v \
  rtl/common/mar_ram_tp_model.v rtl/common/mar_ram_tp.v rtl/router/mar_rt_link_tx.v rtl/router/mar_rt_link_rx.v \
  dv/sva/mar_rt_link_tx_checker.sv dv/sva/mar_rt_link_rx_checker.sv dv/sva/mar_link_pair_checker.sv dv/link/$top.sv \
  --top-module $top -Mdir "$out/$top" > "$out/$top.build.log" 2>&1; then
  tail -40 "$out/$top.build.log"
  echo "FAIL $top: build failed, see $out/$top.build.log"
  exit 1
fi

# Run from random initial state, one test when LINK_TEST names it
echo "link: running $top"
plusargs=()
[ -n "${LINK_TEST:-}" ] && plusargs+=("+test=$LINK_TEST")
timeout 900 "$out/$top/V$top" +verilator+seed+1 +verilator+rand+reset+2 "${plusargs[@]}" 2>&1 | tee "$log"
sim_status=${PIPESTATUS[0]}

passed=$(grep -c '^PASS ' "$log")
failed=$(grep -c '^FAIL ' "$log")
if [ $((passed + failed)) -eq 0 ]; then
  echo "FAIL $top: no test ran"
  failed=1
fi

# An assertion, a crash or the time limit stops the run before its summary line
if [ "$sim_status" -ne 0 ] || ! grep -qE '^link: [0-9]+ passed, [0-9]+ failed$' "$log"; then
  echo "FAIL $top: simulation stopped early, exit status $sim_status"
  failed=$((failed + 1))
fi
echo "link: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
