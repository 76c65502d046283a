#!/bin/bash
# Router test runner

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${RTV_BUILD:-${BUILD:-$root/build}/rtv}
binary=$build/obj/Vmar_router_tb
mkdir -p "$build/logs" "$build/coverage"
passed=0
failed=0
failures=()
selected="$*"

# Build the bench with the current RTL
echo "building the router testbench in $build"
if ! make -s -C "$root/dv/router" build RTV_BUILD="$build"; then
  echo "FAIL build: see $build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run one test and count its result
run() {
  local name=$1
  shift
  local log="$build/logs/$name.log"
  local reason
  # Run only the tests named on the command line, if any
  if [ -n "$selected" ] && [[ " $selected " != *" $name "* ]]; then
    return
  fi
  echo "running $name"
  timeout 600 "$binary" "$@" +verilator+rand+reset+2 +verilator+coverage+file+"$build/coverage/$name.dat" \
    ${TB_PLUSARGS:-} > "$log" 2>&1
  local status=$?
  if [ $status -eq 0 ] && grep -q "^RESULT PASS" "$log"; then
    passed=$((passed + 1))
    echo "PASS $name: $(grep -m 1 '^RESULT' "$log" | cut -d' ' -f3-)"
  else
    failed=$((failed + 1))
    failures+=("$name")
    reason=$(grep -m 1 "ERROR\|Assertion\|%Error" "$log" | cut -c1-160)
    echo "FAIL $name: ${reason:-exit status $status}"
    grep -m 5 "ERROR\|Assertion\|%Error" "$log" | sed 's/^/  /'
  fi
}

# Directed tests
run latency_centre +TEST=latency +X=2 +Y=2 +SEED=1 +verilator+seed+1
run latency_corner +TEST=latency +X=5 +Y=5 +SEED=2 +verilator+seed+2
run stream_even +TEST=stream +X=2 +Y=3 +SEED=3 +verilator+seed+3
run stream_odd +TEST=stream +X=3 +Y=0 +SEED=4 +verilator+seed+4
run stream_single +TEST=stream_single +X=4 +Y=2 +SEED=22 +verilator+seed+22
run aging +TEST=aging +X=2 +Y=2 +SEED=5 +verilator+seed+5
run aging_long +TEST=aging_long +X=3 +Y=3 +SEED=17 +verilator+seed+17
run aging_prio_old_centre +TEST=aging_prio_old +X=2 +Y=2 +SEED=31 +verilator+seed+31
run aging_prio_old_odd +TEST=aging_prio_old +X=3 +Y=1 +SEED=32 +verilator+seed+32
run vca_oldest_first_centre +TEST=vca_oldest_first +X=2 +Y=2 +SEED=46 +verilator+seed+46
run vca_oldest_first_odd +TEST=vca_oldest_first +X=3 +Y=1 +SEED=47 +verilator+seed+47
run merge_fairness_centre +TEST=merge_fairness +X=2 +Y=2 +SEED=25 +verilator+seed+25
run merge_fairness_odd +TEST=merge_fairness +X=3 +Y=1 +SEED=26 +verilator+seed+26
run local_injection_centre +TEST=local_injection +X=2 +Y=3 +SEED=27 +verilator+seed+27
run local_injection_edge +TEST=local_injection +X=0 +Y=2 +SEED=28 +verilator+seed+28
run local_lanes_centre +TEST=local_lanes +X=2 +Y=3 +SEED=41 +verilator+seed+41
run local_lanes_corner +TEST=local_lanes +X=0 +Y=0 +SEED=42 +verilator+seed+42
run fallback_saturated_even +TEST=fallback_saturated +X=2 +Y=1 +SEED=29 +verilator+seed+29
run fallback_saturated_odd +TEST=fallback_saturated +X=3 +Y=2 +SEED=30 +verilator+seed+30
run no_fallback_at_threshold_zero +TEST=fallback_threshold +THRESH=0 +X=2 +Y=2 +SEED=41 +verilator+seed+41
run fallback_below_threshold_eight +TEST=fallback_threshold +THRESH=8 +X=3 +Y=2 +SEED=42 +verilator+seed+42
run fallback_below_threshold_twelve +TEST=fallback_threshold +THRESH=12 +X=2 +Y=3 +SEED=43 +verilator+seed+43
run fallback_dp_odd +TEST=fallback_dp +X=3 +Y=2 +SEED=6 +verilator+seed+6
run fallback_dp_edge +TEST=fallback_dp +X=0 +Y=1 +SEED=7 +verilator+seed+7
run fallback_parked_odd +TEST=fallback_parked +X=3 +Y=2 +SEED=20 +verilator+seed+20
run fallback_parked_even +TEST=fallback_parked +X=2 +Y=1 +SEED=21 +verilator+seed+21
run fallback_parked_other_odd +TEST=fallback_parked_other +X=3 +Y=2 +SEED=23 +verilator+seed+23
run fallback_parked_other_even +TEST=fallback_parked_other +X=2 +Y=3 +SEED=24 +verilator+seed+24
run held_flits_behind_tail +TEST=held_flits_behind_tail +X=2 +Y=1 +SEED=62 +verilator+seed+62
run held_flits_behind_tail_odd +TEST=held_flits_behind_tail +X=3 +Y=2 +SEED=63 +verilator+seed+63
run fallback_oe_even +TEST=fallback_oe +X=2 +Y=4 +SEED=8 +verilator+seed+8
run fallback_oe_odd +TEST=fallback_oe +X=1 +Y=1 +SEED=9 +verilator+seed+9
run fallback_remote_even +TEST=fallback_remote +X=2 +Y=1 +SEED=33 +verilator+seed+33
run fallback_remote_odd +TEST=fallback_remote +X=3 +Y=4 +SEED=34 +verilator+seed+34
run fallback_remote_local_even +TEST=fallback_remote_local +X=4 +Y=2 +SEED=35 +verilator+seed+35
run fallback_remote_local_odd +TEST=fallback_remote_local +X=1 +Y=3 +SEED=36 +verilator+seed+36
run fallback_straight_even +TEST=fallback_straight +X=2 +Y=1 +SEED=39 +verilator+seed+39
run fallback_straight_edge +TEST=fallback_straight +X=4 +Y=3 +SEED=40 +verilator+seed+40
run congestion_report_centre +TEST=congestion_report +X=2 +Y=3 +SEED=37 +verilator+seed+37
run congestion_report_corner +TEST=congestion_report +X=5 +Y=0 +SEED=38 +verilator+seed+38
run same_column_centre +TEST=same_column +X=2 +Y=2 +SEED=10 +verilator+seed+10
run same_column_edge +TEST=same_column +X=5 +Y=3 +SEED=11 +verilator+seed+11
run route_table_corner_sw +TEST=route_table +X=0 +Y=0 +SEED=12 +verilator+seed+12
run route_table_corner_ne +TEST=route_table +X=5 +Y=5 +SEED=13 +verilator+seed+13
run route_table_edge +TEST=route_table +X=0 +Y=3 +SEED=14 +verilator+seed+14
run route_table_even +TEST=route_table +X=2 +Y=3 +SEED=15 +verilator+seed+15
run route_table_odd +TEST=route_table +X=3 +Y=2 +SEED=16 +verilator+seed+16
run age_key_table +TEST=age_key_table +X=2 +Y=2 +SEED=50 +verilator+seed+50
run headless_source_column +TEST=headless_source_column +X=1 +Y=0 +SEED=51 +verilator+seed+51
run headless_passthrough_centre +TEST=headless_passthrough +X=2 +Y=3 +SEED=52 +verilator+seed+52
run headless_passthrough_odd +TEST=headless_passthrough +X=3 +Y=1 +SEED=53 +verilator+seed+53
run class_isolation_even +TEST=class_isolation +X=2 +Y=3 +SEED=54 +verilator+seed+54
run class_isolation_odd +TEST=class_isolation +X=3 +Y=4 +SEED=55 +verilator+seed+55
run nonspeculative_first_centre +TEST=nonspeculative_first +X=2 +Y=2 +SEED=56 +verilator+seed+56
run nonspeculative_first_odd +TEST=nonspeculative_first +X=3 +Y=1 +SEED=57 +verilator+seed+57
run credit_reuse_edge +TEST=credit_reuse +X=0 +Y=2 +SEED=58 +verilator+seed+58
run credit_reuse_odd +TEST=credit_reuse +X=3 +Y=5 +SEED=59 +verilator+seed+59
run loose_free_lane_even +TEST=loose_free_lane +X=2 +Y=1 +SEED=60 +verilator+seed+60
run loose_free_lane_odd +TEST=loose_free_lane +X=3 +Y=3 +SEED=61 +verilator+seed+61

# Reset under load
run reset_mid_traffic_centre +TEST=reset_mid_traffic +X=2 +Y=3 +SEED=18 +PACKETS=100 \
  +verilator+seed+18
run reset_mid_traffic_edge +TEST=reset_mid_traffic +X=5 +Y=0 +SEED=19 +PACKETS=100 \
  +verilator+seed+19

# Random traffic at corner, edge, centre, odd and even columns
seed=100
for node in "0 0" "5 5" "0 3" "5 2" "2 2" "3 3" "1 4" "4 1"; do
  set -- $node
  for round in 1 2 3; do
    seed=$((seed + 1))
    run "random_${1}${2}_$seed" +TEST=random +X=$1 +Y=$2 +SEED=$seed +PACKETS=300 \
      +verilator+seed+$seed
  done
done

# Saturating random traffic with no idle cycles on the inputs
for node in "0 5" "2 2" "3 4" "5 1"; do
  set -- $node
  seed=$((seed + 1))
  run "random_full_${1}${2}_$seed" +TEST=random +X=$1 +Y=$2 +SEED=$seed +PACKETS=400 +MAX_IDLE=0 \
    +verilator+seed+$seed
done

# One long run
run random_long_23 +TEST=random +X=2 +Y=3 +SEED=200 +PACKETS=2000 +verilator+seed+200

if [ -n "$selected" ] && [ $((passed + failed)) -eq 0 ]; then
  echo "FAIL $selected: no such test"
  failed=1
fi
if [ $failed -gt 0 ]; then
  echo "failed: ${failures[*]}"
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
