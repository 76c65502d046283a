#!/usr/bin/env bash
# Run every formal proof

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${FORMAL_BUILD:-$root/build/formal}
limit=${FORMAL_TIMEOUT:-1200}
passed=0
failed=0

mkdir -p "$build"

# Proof name, sby file and task
proofs=(
  "vca_exclusive router/allocators.sby vca"
  "swa_exclusive router/allocators.sby swa"
  "router_exclusive router/router.sby exclusive"
  "router_credit router/router.sby credit"
  "router_order router/router.sby order"
  "router_cover router/router.sby cover"
  "rob_order rob/rob.sby order"
  "rob_progress rob/rob.sby progress"
  "rob_cover rob/rob.sby cover"
  "rob_bound rob/rob.sby bound"
)

# Keep one proof to a status line and a reason
for entry in "${proofs[@]}"; do
  read -r name file task <<< "$entry"
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi

  workdir="$build/$name"
  echo "running $name ($file $task)"
  start=$(date +%s)
  (cd "$root/formal/$(dirname "$file")" &&
    timeout "$limit" sby -f -d "$workdir" "$(basename "$file")" "$task") > "$build/$name.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))

  status=""
  if [ -f "$workdir/status" ]; then
    status=$(awk '{print $1; exit}' "$workdir/status")
  fi

  # Report a timeout, an error or an undecided run as a failure
  if [ $code -eq 124 ]; then
    echo "FAIL $name: timed out after ${limit} s"
    failed=$((failed + 1))
  elif [ "$status" = "PASS" ] && [ $code -eq 0 ]; then
    echo "PASS $name (${seconds} s)"
    passed=$((passed + 1))
  else
    reason=$(grep -m1 -E 'Assert failed|Unreached cover|ERROR|error:' "$build/$name.log" | sed 's/^SBY [0-9:]* \[[^]]*\] //')
    echo "FAIL $name: ${status:-no status} ${reason:+($reason)}, log in $build/$name.log"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
