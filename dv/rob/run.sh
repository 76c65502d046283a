#!/usr/bin/env bash
# Build and run the reorder buffer and request side testbenches
set -u
set -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${ROB_BUILD:-${BUILD:-$root/build/reqside}/rob}
mkdir -p "$out/coverage"
cd "$root" || exit 1

common=(
  +incdir+rtl/include
  rtl/common/mar_fifo.v
  rtl/common/mar_rr_arb.v
  rtl/common/mar_ram_sp_model.v
  rtl/common/mar_ram_sp.v
  rtl/common/mar_ram_tp_model.v
  rtl/common/mar_ram_tp.v
  rtl/common/mar_route_set.v
  rtl/ni/mar_ni_rob_order.v
  rtl/ni/mar_ni_rob_alloc.v
  rtl/ni/mar_ni_rob_unpack.v
  rtl/ni/mar_ni_rob.v
  dv/sva/mar_ni_rob_checker.sv
  dv/sva/mar_ni_rob_order_checker.sv
  dv/sva/mar_ni_rob_alloc_checker.sv
)
request=(
  rtl/ni/mar_ni_req_decode.v
  rtl/ni/mar_ni_req_accept.v
  rtl/ni/mar_ni_req_split.v
  rtl/ni/mar_ni_req_buffer.v
  rtl/ni/mar_ni_req_pack.v
  rtl/ni/mar_ni_req_group.v
  rtl/ni/mar_ni_req_table.v
  rtl/ni/mar_ni_req_rd.v
  rtl/ni/mar_ni_req_wr.v
  rtl/ni/mar_ni_req.v
  dv/sva/mar_ni_req_checker.sv
  dv/sva/mar_ni_req_group_checker.sv
)
status=0

# Compile the C++ without optimization, since each run takes about a second and the build minutes
make_flags="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Build one testbench with its bound checkers
build() {
  local top=$1
  shift
  echo "rob: building $top in $out/$top"
  if ! verilator --binary --timing --assert -j 2 -MAKEFLAGS "$make_flags" -Wno-fatal -Wno-lint -Wno-style ${TB_VFLAGS:-} \
    "$@" --top-module "$top" -Mdir "$out/$top" > "$out/$top.build.log" 2>&1; then
    tail -40 "$out/$top.build.log"
    echo "FAIL $top: build failed, see $out/$top.build.log" | tee -a "$log"
    return 1
  fi
}

# Run on a fixed seed (ROB_SEED, 1 by default) from random initial state
run() {
  local top=$1
  echo "rob: running $top"
  timeout 600 "$out/$top/V$top" +verilator+seed+"${ROB_SEED:-1}" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$out/coverage/$top.dat" ${TB_PLUSARGS:-} || {
    echo "FAIL $top: simulation stopped early, exit status $?"
    return 1
  }
}

log="$out/run.log"
: > "$log"

# Run both testbenches, or only those named on the command line
wanted=${*:-mar_ni_rob_tb mar_ni_reqrob_tb}

if [[ " $wanted " == *" mar_ni_rob_tb "* ]]; then
  if build mar_ni_rob_tb "${common[@]}" dv/rob/mar_ni_rob_tb.sv; then
    run mar_ni_rob_tb 2>&1 | tee -a "$log" || status=1
  else
    status=1
  fi
fi

if [[ " $wanted " == *" mar_ni_reqrob_tb "* ]]; then
  if build mar_ni_reqrob_tb "${common[@]}" "${request[@]}" dv/rob/mar_ni_reqrob_tb.sv; then
    run mar_ni_reqrob_tb 2>&1 | tee -a "$log" || status=1
  else
    status=1
  fi
fi

# Sum both testbenches
passed=$(grep -c '^PASS ' "$log")
failed=$(grep -c '^FAIL ' "$log")
if [ $((passed + failed)) -eq 0 ]; then
  echo "FAIL $wanted: no test ran"
  failed=1
fi
echo "rob: $passed passed, $failed failed"
[ "$failed" -eq 0 ] || status=1
exit $status
