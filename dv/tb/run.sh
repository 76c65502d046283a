#!/usr/bin/env bash
# Mesh testbench runner
set -u
set -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}/tbv
jobs=${JOBS:-2}

# Shift every test's seed by SEED_OFFSET, and keep those logs apart from the fixed-seed ones
seed_offset=${SEED_OFFSET:-0}
log_suffix=${SEED_OFFSET:+-offset$SEED_OFFSET}
mkdir -p "$build/logs" "$build/coverage"
build=$(cd "$build" && pwd)

# Tests as name, mesh size, test task and extra plusargs
quick_tests=(
  "smoke_rw 3 smoke_rw"
  "registers 3 registers"
  "apb_write_rules 3 apb_write_rules"
  "error_log_clear_irq 3 error_log_clear_irq"
  "counter_clear 3 counter_clear"
  "regulator_refill 3 regulator_refill"
  "regulator_new_depth 3 regulator_new_depth"
  "apb_held_in_mesh_reset 3 apb_held_in_mesh_reset"
  "apb_write_at_reset_end 3 apb_write_at_reset_end"
  "regulator_live_changes 3 regulator_live_changes"
  "apb_in_both_resets 3 apb_in_both_resets"
  "apb_access_at_reset_end 3 apb_access_at_reset_end"
  "mesh_reset_window_ports 3 mesh_reset_window_ports"
  "tile_reset_ports 3 tile_reset_ports"
  "burst_kinds 3 burst_kinds"
  "narrow_sparse 3 narrow_sparse"
  "random_local 3 random_local"
  "random_dp 3 random_dp"
  "random_oe 3 random_oe"
  "random_xy 3 random_xy"
  "random_slow_tiles 3 random_ratio +TILE_RATIO=1.7"
  "random_fast_tiles 3 random_ratio +TILE_RATIO=0.6"
  "same_column 3 same_column"
  "split_last_first 3 split_last_first"
  "group_flip 3 group_flip"
  "group_flip_landing 3 group_flip_landing"
  "fallback_hotspot 3 fallback_hotspot"
  "tile_reset_reads 3 tile_reset_reads"
  "exclusive_pairs 3 exclusive_pairs"
  "stalled_write_responses 3 stalled_write_responses"
  "mode_change_mid_burst 3 mode_change_mid_burst"
  "tile_reset_mid_write 3 tile_reset_mid_write"
  "mesh_reset_mid_burst 3 mesh_reset_mid_burst"
  "own_write_then_decerr 3 own_write_then_decerr"
  "target_mode_change 3 target_mode_change"
  "mesh_reset_alone 3 mesh_reset_alone"
  "tile_reset_alone 3 tile_reset_alone"
  "mesh_reset_hold 3 mesh_reset_hold"
  "mesh_reset_aw_held 3 mesh_reset_aw_held"
  "mesh_reset_rvalid_held 3 mesh_reset_rvalid_held"
  "reset_short_pulses 3 reset_short_pulses"
  "mesh_reset_early_w 3 mesh_reset_early_w"
  "response_lane_stall 3 response_lane_stall"
  "isolation_edge 3 isolation_edge +TILE_RATIO=1.7"
  "tile_reset_lengths 3 tile_reset_lengths"
  "tile_reset_lengths_slow 3 tile_reset_lengths +TILE_RATIO=1.7"
  "slow_target_network_time 3 tile_reset_lengths +TILE_RATIO=1.7"
  "tile_reset_lengths_fast 3 tile_reset_lengths +TILE_RATIO=0.6"
  "slow_target_writes 3 slow_target_writes"
  "single_beat_rate 3 single_beat_rate"
  "rob_fast_group 3 rob_fast_group"
  "decerr_read_in_group 3 decerr_read_in_group"
  "error_log_severity 3 error_log_severity"
  "same_id_b_order 3 same_id_b_order"
  "same_id_read_at_rlast 3 same_id_read_at_rlast"
  "split_read_rready_low 3 split_read_rready_low"
  "same_id_same_address 3 same_id_same_address"
  "decerr_then_own_write 3 decerr_then_own_write"
  "two_id_same_address 3 two_id_same_address"
  "interleave 3 interleave"
  "error_log 3 error_log"
  "counters 3 counters"
  "regulator 3 regulator"
  "target_lane_turns 3 target_lane_turns"
  "split_write_b_back_to_back 3 split_write_b_back_to_back"
  "split_read_r_back_to_back 3 split_read_r_back_to_back"
  "target_r_and_b_same_edge 3 target_r_and_b_same_edge"
  "group_reopen_other_lane 3 group_reopen_other_lane"
  "thresh_zero_no_fallback 3 thresh_zero_no_fallback"
  "target_limits_under_load 3 target_limits_under_load"
  "group_lane_reopen 3 group_lane_reopen"
  "qos_sideband 3 qos_sideband"
  "requester_limits 3 requester_limits"
  "isolated_tile_slverr 3 isolated_tile_slverr"
  "both_resets_mid_traffic 3 both_resets_mid_traffic"
  "address_map_windows 3 address_map_windows"
  "error_beat_in_packet 3 error_beat_in_packet"
  "exclusive_lost 3 exclusive_lost"
  "read_interleave_boundaries 3 read_interleave_boundaries"
  "mixed_read_sizes 3 mixed_read_sizes"
  "headless_route_every_hop 3 headless_route_every_hop"
  "reset_headless_half_ejected 3 reset_headless_half_ejected"
  "target_store_full_ejection 3 target_store_full_ejection"
  "remap_full_table 3 remap_full_table"
  "path_split 3 path_split"
  "same_id_two_targets 3 same_id_two_targets"
  "exclusive_shapes 3 exclusive_shapes"
  "split_boundary_sweep 3 split_boundary_sweep"
  "crossing_read_bursts 3 crossing_read_bursts"
  "lane_order_decerr_and_memory_b 3 lane_order_decerr_and_memory_b"
  "slow_memory_read_stamp 3 slow_memory_read_stamp"
  "link_errors_random_3x3 3 link_errors_random +LINK_ERROR_RATE=1000 +LINK_REVERSE_RATE=1000"
  "link_inject_apb 3 link_inject_apb"
  "link_failure_irq 3 link_failure_irq"
  "link_failure_thresh_one 3 link_failure_thresh_one"
  "link_log_order_same_cycle 3 link_log_order_same_cycle"
  "link_failure_later_word 3 link_failure_later_word"
  "link_log_order_axi_and_link 3 link_log_order_axi_and_link"
  "link_errors_mesh_reset 3 link_errors_mesh_reset +LINK_ERROR_RATE=1000 +LINK_REVERSE_RATE=1000"
  "link_capture_order 3 link_capture_order"
  "zero_load_latency_3x3 3 perf_latency"
)
full_tests=(
  "smoke_rw_6x6 6 smoke_rw"
  "random_full_6x6 6 random_full"
  "link_errors_random_6x6 6 link_errors_random_full +LINK_ERROR_RATE=1000 +LINK_REVERSE_RATE=1000"
)
perf_tests=(
  "perf_latency 6 perf_latency"
  "perf_transpose 6 perf_transpose"
  "perf_transpose_oe 6 perf_transpose_oe"
  "perf_transpose_xy 6 perf_transpose_xy"
  "perf_thresh_0 6 perf_transpose +THRESH=0 +WARMUP=2000 +WINDOW=5000"
  "perf_thresh_4 6 perf_transpose +THRESH=4 +WARMUP=2000 +WINDOW=5000"
  "perf_thresh_8 6 perf_transpose +THRESH=8 +WARMUP=2000 +WINDOW=5000"
  "perf_thresh_10 6 perf_transpose +THRESH=10 +WARMUP=2000 +WINDOW=5000"
  "perf_thresh_12 6 perf_transpose +THRESH=12 +WARMUP=2000 +WINDOW=5000"
  "perf_thresh_14 6 perf_transpose +THRESH=14 +WARMUP=2000 +WINDOW=5000"
  "perf_thresh_16 6 perf_transpose +THRESH=16 +WARMUP=2000 +WINDOW=5000"
  "perf_uniform 6 perf_uniform"
  "perf_uniform_oe 6 perf_uniform_oe"
  "perf_uniform_xy 6 perf_uniform_xy"
  "perf_uniform_16ids 6 perf_uniform +WRITE_IDS=16"
  "perf_uniform_xy_16ids 6 perf_uniform_xy +WRITE_IDS=16"
  "perf_uniform_3x3 3 perf_uniform +WARMUP=2000 +WINDOW=4000"
)

# Gate-level mesh, built by dv/gates/run.sh with TB_SOURCES and TB_TAG set
gate_tests=(
  "gates_burst_kinds 2 burst_kinds"
)

# The three targets on a short window, and one full-size random run, for make test
target_tests=(
  "random_full_6x6 6 random_full"
  "target_transpose_6x6 6 perf_transpose +WARMUP=2000 +WINDOW=3000"
  "target_uniform_6x6 6 perf_uniform +WARMUP=2000 +WINDOW=3000"
  "target_latency_6x6 6 perf_latency"
)

# Keep the seeds these tests had before they were renamed, so that their recorded results still apply
declare -A fixed_seeds=(
  [exclusive_pairs]=25696
  [stalled_write_responses]=44300
  [mode_change_mid_burst]=67530
  [tile_reset_mid_write]=74344
  [mesh_reset_mid_burst]=6169
  [own_write_then_decerr]=87219
  [target_mode_change]=12860
  [response_lane_stall]=69701
  [isolation_edge]=70206
  [same_id_b_order]=6307
  [same_id_read_at_rlast]=62546
  [split_read_rready_low]=47246
  [same_id_same_address]=22776
  [decerr_then_own_write]=60876
  [slow_target_network_time]=41273
)


# Units compiled once into a library of their own, with the checkers bound inside
# them. Verilator otherwise emits the logic of every instance
# apart, so a 6x6 build compiled 36 copies of each. A library must not contain a
# checker that imports the testbench package, because the library keeps its own
# copy of the package, where the test never sees the counts or errors.
library_units=(
  "mar_ni_rob|dv/sva/mar_ni_rob_checker.sv dv/sva/mar_ni_rob_order_checker.sv dv/sva/mar_ni_rob_alloc_checker.sv"
  "mar_cdc|dv/sva/mar_cdc_checker.sv dv/sva/mar_cdc_fifo_checker.sv"
  "mar_router|dv/sva/mar_router_checker.sv dv/sva/mar_rt_link_tx_checker.sv dv/sva/mar_rt_link_rx_checker.sv dv/sva/mar_rt_route_cover_checker.sv dv/sva/mar_rt_in_checker.sv dv/sva/mar_rt_vca_checker.sv dv/sva/mar_rt_swa_checker.sv dv/sva/mar_rt_swa_cover_checker.sv"
)

# Leave the units out of libraries with TB_LIBRARIES=0, and always in a gate-level build
use_libraries() {
  [ -z "${TB_SOURCES:-}" ] && [ "${TB_LIBRARIES:-1}" != 0 ]
}

library_checkers() {
  local entry
  use_libraries || return 0
  for entry in "${library_units[@]}"; do
    echo "${entry##*|}"
  done | tr '\n' ' '
}

# Design sources of one mesh size: the shipped file list with the library units
# and the link channel left out, or the gate-level sources given in TB_SOURCES.
# The testbench compiles its own corrupting link channel in place of the product one.
rtl_sources() {
  local size=$1
  local entry module file
  local -a skipped=(mar_link_channel.v)
  if [ -n "${TB_SOURCES:-}" ]; then
    echo "$TB_SOURCES"
    return
  fi
  if use_libraries; then
    for entry in "${library_units[@]}"; do
      skipped+=("${entry%%|*}.v")
    done
  fi
  while read -r file; do
    [[ " ${skipped[*]} " == *" $(basename "$file") "* ]] || echo "$file"
  done < <(grep -v -e '^#' -e '^$' "$root/rtl/mesh.f")
  use_libraries || return 0
  for entry in "${library_units[@]}"; do
    module=${entry%%|*}
    echo "$(library_folder "$size")/$module/${module}_shim.sv $(library_folder "$size")/$module/lib${module}_lib.a"
  done
}

# The corrupting link channel, which a gate-level build leaves out because its sources
# hold the product channel
link_channel() {
  [ -n "${TB_SOURCES:-}" ] || echo "dv/tb/mar_link_channel_fault.sv"
}

# Probes bound inside the interface, which a gate-level build leaves out
internal_probes() {
  [ -n "${TB_SOURCES:-}" ] && return
  echo "dv/tb/mar_write_probe.sv dv/tb/mar_isolation_probe.sv dv/tb/mar_trip_probe.sv dv/tb/mar_crossing_probe.sv dv/tb/mar_target_lane_probe.sv"

  # The slot and allocation probes reach inside the reorder buffer and the router, which a
  # library build keeps apart
  use_libraries || echo "dv/tb/mar_rob_probe.sv dv/tb/mar_alloc_probe.sv"
}

# Unit checkers carry their own bind statements. A gate-level build leaves them
# out because they reach inside the blocks; the port-level binds stay.
unit_checkers() {
  local checker
  [ -n "${TB_SOURCES:-}" ] && return
  for checker in $(cd "$root" && ls dv/sva/*_checker.sv | grep -v -e mar_route_checker -e mar_link_checker -e mar_link_pair_checker); do
    [[ " $(library_checkers) " == *" $checker "* ]] || echo -n "$checker "
  done
}

# Split the generated C++ into files of about 40,000 statements so they compile
# in parallel. Verilator otherwise concatenates its output into one file per job,
# which at 6x6 made a single compiler process run for over 20 minutes. Smaller
# files cost more in all, because each loads the precompiled header of the whole
# model (156 MB at 6x6, about 1.4 s per file).
build_flags=(
  --output-groups 0
  --output-split 40000
  --output-split-cfuncs 1000
)

# Compile the rarely run code (constructors, initial blocks) without optimization
make_flags="OPT_FAST=${TB_OPT:--O1} OPT_GLOBAL=${TB_OPT:--O1} OPT_SLOW=-O0"
if command -v ccache > /dev/null; then
  make_flags+=" OBJCACHE=ccache"

  # Let ccache take files compiled against Verilator's precompiled header
  export CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros,include_file_mtime,include_file_ctime}
fi

# Leave the coverage options out of the sizes named in TB_PLAIN_SIZES
build_options() {
  local size=$1
  if [[ " ${TB_PLAIN_SIZES:-} " == *" $size "* ]]; then
    echo " ${TB_VFLAGS:-} " | sed -E 's/ --coverage[^ ]*//g'
  else
    echo "${TB_VFLAGS:-}"
  fi
}

build_dir() {
  echo "$build/mesh$1${TB_TAG:+-$TB_TAG}"
}

# Libraries do not depend on the mesh size, so the sizes built with the same options share them
library_folder() {
  if [[ "$(build_options "$1")" == *--coverage* ]]; then
    echo "$build/lib-coverage"
  else
    echo "$build/lib"
  fi
}

# Compile one unit with its checkers into a library, and give the library's
# wrapper the unit's name. The library holds the default parameters, so an instance
# that sets one fails to build.
build_library() {
  local size=$1 entry=$2
  local module=${entry%%|*}
  local checkers=${entry#*|}
  local dir
  dir=$(library_folder "$size")/$module
  echo "tbv: compiling $module into a library in $dir"
  rm -rf "$dir"
  mkdir -p "$dir"
  # shellcheck disable=SC2046,SC2086
  (cd "$root" && timed timeout "${BUILD_TIMEOUT:-3600}" verilator --cc --build --lib-create "${module}_lib" --assert \
    -j "$jobs" "${build_flags[@]}" -MAKEFLAGS "$make_flags" \
    --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    -Wno-MULTIDRIVEN -Wno-TIMESCALEMOD $(build_options "$size") \
    -f rtl/mesh.f $checkers --top-module "$module" -Mdir "$dir") > "$dir.log" 2>&1
  local status=$?
  if [ $status -ne 0 ]; then
    grep -E '%Error' "$dir.log" | head -20
    echo "tbv: library of $module failed (log in $dir.log)"
    return $status
  fi
  sed "s/^module ${module}_lib (\$/module $module (/" "$dir/${module}_lib.sv" > "$dir/${module}_shim.sv"
  if ! grep -q "^module $module ($" "$dir/${module}_shim.sv"; then
    echo "tbv: could not give the $module library its unit name"
    return 1
  fi
  echo "tbv: compiled the $module library ($(tail -1 "$dir.log"))"
}

# Build the libraries of one size, side by side only when more than two jobs are allowed,
# each with the job count of the mesh build
build_libraries() {
  local size=$1
  local entry
  local status=0
  local -a pids=()
  use_libraries || return 0
  if [ "$jobs" -le 2 ]; then
    for entry in "${library_units[@]}"; do
      build_library "$size" "$entry" || status=1
    done
    return $status
  fi
  for entry in "${library_units[@]}"; do
    build_library "$size" "$entry" &
    pids+=($!)
  done
  for entry in "${pids[@]}"; do
    wait "$entry" || status=1
  done
  return $status
}

# Append the wall and CPU time of a command, its children included, to its output
timed() {
  local TIMEFORMAT="%R s wall, %U s user, %S s sys"
  time "$@"
}

build_mesh() {
  local size=$1
  local dir
  local started
  dir=$(build_dir "$size")
  if [ -n "${SKIP_BUILD:-}" ] && [ -x "$dir/mar_tb" ]; then
    echo "tbv: using the existing ${size}x${size} testbench in $dir"
    return 0
  fi
  if [ -z "${libraries_built[$(library_folder "$size")]:-}" ]; then
    build_libraries "$size" || {
      echo "tbv: build of the ${size}x${size} testbench failed, since a library did not build"
      return 1
    }
    libraries_built[$(library_folder "$size")]=1
  fi
  echo "tbv: building the ${size}x${size} testbench in $dir"
  started=$(date +%s)
  # shellcheck disable=SC2046,SC2086
  (cd "$root" && timed timeout "${BUILD_TIMEOUT:-3600}" verilator --binary --timing --assert -j "$jobs" \
    "${build_flags[@]}" -MAKEFLAGS "$make_flags" \
    --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    -Wno-MULTIDRIVEN -Wno-TIMESCALEMOD $(build_options "$size") \
    +incdir+rtl/include -GMESH_X="$size" -GMESH_Y="$size" \
    --top-module mar_tb_top -Mdir "$dir" -o mar_tb \
    $(rtl_sources "$size") \
    dv/tb/mar_axi_if.sv dv/tb/mar_apb_if.sv dv/tb/mar_reset_if.sv dv/tb/mar_tb_pkg.sv $(link_channel) \
    dv/sva/mar_route_checker.sv dv/sva/mar_link_checker.sv dv/tb/mar_link_word_view.sv \
    dv/tb/mar_link_reverse_view.sv dv/tb/mar_perf_probe.sv dv/tb/mar_router_view.sv dv/tb/mar_binds.sv \
    dv/tb/mar_lane_probe.sv $(internal_probes) \
    $(unit_checkers) \
    dv/tb/mar_tb_top.sv +incdir+dv/tb) > "$build/logs/build$size${TB_TAG:+-$TB_TAG}.log" 2>&1
  local status=$?
  if [ $status -ne 0 ]; then
    grep -E '%Error' "$build/logs/build$size${TB_TAG:+-$TB_TAG}.log" | head -20
    echo "tbv: build of the ${size}x${size} testbench failed (log in $build/logs/build$size${TB_TAG:+-$TB_TAG}.log)"
  else
    echo "tbv: built the ${size}x${size} testbench in $(( $(date +%s) - started )) s ($(tail -1 "$build/logs/build$size${TB_TAG:+-$TB_TAG}.log"))"
  fi
  return $status
}

declare -A libraries_built

# Run one test and write its summary, ending with the verdict line
run_one() {
  local name=$1 size=$2 task=$3
  shift 3
  local seed
  local log="$build/logs/$name$log_suffix.log"
  local summary="$build/logs/$name$log_suffix.summary"
  local started
  seed=${fixed_seeds[$name]:-$(( $(echo -n "$name" | cksum | cut -d' ' -f1) % 100000 + 1 ))}
  seed=$(( (seed - 1 + seed_offset) % 100000 + 1 ))
  started=$(date +%s)
  {
    echo "tbv: running $name (${size}x${size}, seed $seed)"
    # Flush every line, so that a run cut off by the time limit still shows the checks that fired
    (cd "$build" && timeout "${TEST_TIMEOUT:-900}" stdbuf -oL "$(build_dir "$size")/mar_tb" +TEST="$task" +LABEL="$name" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+coverage+file+"$build/coverage/$name$log_suffix.dat" \
      "$@" ${TB_PLUSARGS:-}) > "$log" 2>&1
    echo "  run time $(( $(date +%s) - started )) s"
    grep -E "^\\[|^\\|| rate | latency|transpose|uniform|^$name: " "$log" | grep -v 'ERROR' | sed 's/^/  /' | head -600
    grep -E 'ERROR' "$log" | head -5 | sed 's/^/  /'
    if grep -qE "^PASS $name\$" "$log"; then
      echo "PASS $name"
    else
      local reason
      reason=$(grep -E "^FAIL " "$log" | head -1 | sed -E 's/^FAIL [^:]*: //')
      [ -z "$reason" ] && reason="no verdict, exit status or crash (log in $log)"
      echo "FAIL $name: $reason"
    fi
  } > "$summary"
  echo "tbv: $(tail -1 "$summary" | cut -c1-100)" | sed -E 's/^tbv: (PASS|FAIL) /tbv: finished /'
}

select_tests() {
  local wanted=$1
  local entry
  for entry in "${quick_tests[@]}" "${full_tests[@]}" "${perf_tests[@]}" "${target_tests[@]}" "${gate_tests[@]}"; do
    [ "${entry%% *}" = "$wanted" ] && echo "$entry"
  done
}

failed=0
case "${1:-quick}" in
  quick) selected=("${quick_tests[@]}") ;;
  test) selected=("${target_tests[@]}" "${quick_tests[@]}") ;;
  perf) selected=("${perf_tests[@]}") ;;
  full) selected=("${full_tests[@]}") ;;
  all) selected=("${quick_tests[@]}" "${full_tests[@]}" "${perf_tests[@]}" "${target_tests[@]}") ;;
  *)
    selected=()
    for wanted in "$@"; do
      entry=$(select_tests "$wanted")
      if [ -z "$entry" ]; then
        echo "FAIL $wanted: no such test"
        failed=$((failed + 1))
      else
        selected+=("$entry")
      fi
    done
    ;;
esac

# Build each mesh size once, in the order the tests need them, and start the
# tests of a size while the next one builds. Each build leaves its status in a file.
sizes=()
for entry in "${selected[@]}"; do
  read -r name size _ <<< "$entry"
  [[ " ${sizes[*]} " == *" $size "* ]] || sizes+=("$size")
done
status_file() {
  echo "$build/logs/build$1${TB_TAG:+-$TB_TAG}.status"
}
for size in "${sizes[@]}"; do
  rm -f "$(status_file "$size")"
done
(
  for size in "${sizes[@]}"; do
    build_mesh "$size"
    echo $? > "$(status_file "$size")"
  done
) &
builder=$!

# Stop after the builds when only they were asked for
if [ -n "${BUILD_ONLY:-}" ]; then
  wait $builder
  for size in "${sizes[@]}"; do
    [ "$(cat "$(status_file "$size")" 2> /dev/null)" = 0 ] || exit 1
  done
  exit 0
fi

running_tests() {
  local count=0 pid
  for pid in $(jobs -pr); do
    [ "$pid" != "$builder" ] && count=$((count + 1))
  done
  echo $count
}

# Run the tests, two at a time by default
for entry in "${selected[@]}"; do
  read -r name size _ <<< "$entry"
  while [ ! -f "$(status_file "$size")" ] && kill -0 $builder 2> /dev/null; do
    sleep 2
  done
  if [ "$(cat "$(status_file "$size")" 2> /dev/null)" != 0 ]; then
    echo "FAIL $name: the ${size}x${size} testbench did not build" > "$build/logs/$name$log_suffix.summary"
    continue
  fi
  rm -f "$build/logs/$name$log_suffix.summary"
  echo "tbv: starting $name"
  # shellcheck disable=SC2086
  run_one $entry &
  while [ "$(running_tests)" -ge "$jobs" ]; do
    sleep 1
  done
done
wait

# Report in test order
passed=0
for entry in "${selected[@]}"; do
  read -r name _ <<< "$entry"
  cat "$build/logs/$name$log_suffix.summary"
  if tail -1 "$build/logs/$name$log_suffix.summary" | grep -qE '^PASS '; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
