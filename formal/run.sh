#!/usr/bin/env bash
# Run every formal proof

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${FORMAL_BUILD:-$root/build/formal}
limit=${FORMAL_TIMEOUT:-2400}
jobs=${JOBS:-2}

mkdir -p "$build"

# Proof name, sby file and task, longest first
proofs=(
  "router_credit_order router/router.sby credit_order"
  "link_pair link/link.sby pair"
  "rob_order rob/rob.sby order"
  "router_cover router/router.sby cover"
  "rob_progress rob/rob.sby progress"
  "rob_bound rob/rob.sby bound"
  "rob_cover rob/rob.sby cover"
  "link_cover link/link.sby cover"
  "vca_fair router/allocators.sby vca_fair"
  "vca_wait router/allocators.sby vca_wait"
  "vc_release router/input.sby release"
  "vca_exclusive router/allocators.sby vca"
  "swa_wait router/allocators.sby swa_wait"
  "swa_exclusive router/allocators.sby swa"
)

# Run one proof and keep its verdict, with a reason, in a file
prove() {
  local name=$1 file=$2 task=$3
  local workdir="$build/$name"
  local start code seconds status reason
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
  elif [ "$status" = "PASS" ] && [ $code -eq 0 ]; then
    echo "PASS $name (${seconds} s)"
  else
    reason=$(grep -m1 -E 'Assert failed|Unreached cover|ERROR|error:' "$build/$name.log" | sed 's/^SBY [0-9:]* \[[^]]*\] //')
    echo "FAIL $name: ${status:-no status} ${reason:+($reason)}, log in $build/$name.log"
  fi > "$build/$name.verdict"
  echo "formal: finished $name in ${seconds} s"
}

# Run the proofs, a few at a time
selected=()
running=0
for entry in "${proofs[@]}"; do
  read -r name file task <<< "$entry"
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  selected+=("$name")
  rm -f "$build/$name.verdict"
  echo "formal: starting $name ($file $task)"
  prove "$name" "$file" "$task" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Report in table order
passed=0
failed=0
for name in "${selected[@]}"; do
  if [ -f "$build/$name.verdict" ]; then
    cat "$build/$name.verdict"
  else
    echo "FAIL $name: no verdict"
  fi
  if grep -q '^PASS ' "$build/$name.verdict" 2> /dev/null; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
if [ ${#selected[@]} -eq 0 ]; then
  echo "FAIL $*: no such proof"
  failed=1
fi

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
