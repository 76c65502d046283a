#!/usr/bin/env bash
# Build and run the clock-crossing testbenches
set -u
set -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}/cdc
mkdir -p "$build/coverage"
cd "$root" || exit 2

status=0
rtl="rtl/common/mar_sync_cell.v rtl/common/mar_rst_sync.v rtl/common/mar_fifo.v rtl/cdc/mar_cdc_side.v rtl/cdc/mar_cdc_fifo.v rtl/cdc/mar_cdc_mgr.v rtl/cdc/mar_cdc.v"
checkers="dv/sva/mar_cdc_fifo_checker.sv dv/sva/mar_cdc_checker.sv"

# Build and run one testbench
run_bench() {
  local top=$1
  local source=$2
  echo "cdc: building $top"
  if ! timeout 900 verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style ${TB_VFLAGS:-} \
      --x-initial unique --x-assign unique -Irtl/include --top-module "$top" -Mdir "$build/obj_$top" \
      $rtl $checkers "$source" > "$build/$top.build.log" 2>&1; then
    echo "FAIL $top.build: verilator build failed, see $build/$top.build.log"
    status=1
    return
  fi
  # Start every flop from a random value, with a fixed seed
  echo "cdc: running $top"
  timeout 600 "$build/obj_$top/V$top" +verilator+rand+reset+2 +verilator+seed+1 \
    +verilator+coverage+file+"$build/coverage/$top.dat" | tee "$build/$top.log"
  if [ "${PIPESTATUS[0]}" -ne 0 ]; then
    status=1
  fi

  # An assertion stops the simulation before its summary, so report that as a failure
  if ! grep -qE '^[0-9]+ passed, [0-9]+ failed$' "$build/$top.log"; then
    echo "FAIL $top.summary: simulation stopped before its summary line"
    status=1
  elif ! grep -qE '^[0-9]+ passed, 0 failed$' "$build/$top.log"; then
    status=1
  fi
}

# Run both testbenches, or only those named on the command line
wanted=${*:-mar_cdc_fifo_tb mar_cdc_tb}
[[ " $wanted " == *" mar_cdc_fifo_tb "* ]] && run_bench mar_cdc_fifo_tb dv/cdc/mar_cdc_fifo_tb.sv
[[ " $wanted " == *" mar_cdc_tb "* ]] && run_bench mar_cdc_tb dv/cdc/mar_cdc_tb.sv
exit $status
