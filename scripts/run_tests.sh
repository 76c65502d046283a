#!/usr/bin/env bash
# Run a test set and summarize: unit, top or perf
set -u
set -o pipefail

set_name=${1:?usage: run_tests.sh unit|top|perf}
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}
mkdir -p "$build/logs"
known="$root/dv/known_failures.txt"

# Each suite is a name and a command that prints "PASS test" or "FAIL test: reason" per test
declare -a suites
case "$set_name" in
  unit)
    suites=(
      "router|bash dv/router/run.sh"
      "rob|bash dv/rob/run.sh"
      "cdc|bash dv/cdc/run.sh"
      "tgt|bash dv/tgt/run.sh"
      "ecc|bash dv/ecc/run.sh"
      "link|bash dv/link/run.sh"
    )
    ;;
  top)
    suites=("top|bash dv/tb/run.sh test")
    ;;
  perf)
    # Build the units into the mesh, so that the probes inside the reorder buffer and router sample
    suites=("perf|env TB_LIBRARIES=0 TB_TAG=flat TEST_TIMEOUT=${TEST_TIMEOUT:-5400} bash dv/tb/run.sh perf")
    ;;
  *)
    echo "unknown test set: $set_name" >&2
    exit 2
    ;;
esac

passed=0
failed=0
known_failed=0
cd "$root" || exit 2

# Run each suite and count its results
for entry in "${suites[@]}"; do
  name=${entry%%|*}
  command=${entry#*|}
  log="$build/logs/$set_name-$name.log"
  echo "test: suite $name: $command"
  BUILD="$build" $command 2>&1 | tee "$log"
  status=${PIPESTATUS[0]}
  suite_pass=$(grep -cE '^PASS ' "$log")
  suite_fail=0
  while read -r line; do
    test_name=$(echo "$line" | sed -E 's/^FAIL ([^ :]+).*/\1/')
    if [ -f "$known" ] && grep -qE "^$name/$test_name( |$)" "$known"; then
      echo "test: known failure $name/$test_name (listed in dv/known_failures.txt)"
      known_failed=$((known_failed + 1))
    else
      suite_fail=$((suite_fail + 1))
    fi
  done < <(grep -E '^FAIL ' "$log")
  if [ "$status" -ne 0 ] && [ "$suite_fail" -eq 0 ] && [ "$((suite_pass + known_failed))" -eq 0 ]; then
    echo "test: suite $name exited with status $status and reported no test"
    suite_fail=1
  elif [ "$status" -ne 0 ] && [ "$suite_fail" -eq 0 ] && ! grep -qE '^FAIL ' "$log"; then
    echo "test: suite $name exited with status $status"
    suite_fail=1
  fi
  passed=$((passed + suite_pass))
  failed=$((failed + suite_fail))
done

echo "test: $set_name: $known_failed known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
