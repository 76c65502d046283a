#!/usr/bin/env bash
# Build and run the SECDED code testbench
set -u
set -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${BUILD:-$root/build}/ecc
mkdir -p "$out"
cd "$root" || exit 1

top=mar_ecc_tb
log="$out/run.log"
: > "$log"

# Build the encoder and decoder with the testbench
echo "ecc: building $top in $out/$top"
if ! timeout 900 verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style ${TB_VFLAGS:-} \
  rtl/common/mar_ecc_enc.v rtl/common/mar_ecc_dec.v dv/ecc/mar_ecc_code_tb.sv dv/ecc/$top.sv \
  --top-module $top -Mdir "$out/$top" > "$out/$top.build.log" 2>&1; then
  tail -40 "$out/$top.build.log"
  echo "FAIL $top: build failed, see $out/$top.build.log"
  exit 1
fi

# Run with a fixed seed
echo "ecc: running $top"
timeout 600 "$out/$top/V$top" +verilator+seed+1 ${TB_PLUSARGS:-} 2>&1 | tee "$log"
sim_status=${PIPESTATUS[0]}

passed=$(grep -c '^PASS ' "$log")
failed=$(grep -c '^FAIL ' "$log")
if [ $((passed + failed)) -eq 0 ]; then
  echo "FAIL $top: no test ran"
  failed=1
fi

# A crash or the time limit stops the run before its summary line
if [ "$sim_status" -ne 0 ] || ! grep -qE '^ecc: [0-9]+ passed, [0-9]+ failed$' "$log"; then
  echo "FAIL $top: simulation stopped early, exit status $sim_status"
  failed=$((failed + 1))
fi
echo "ecc: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
