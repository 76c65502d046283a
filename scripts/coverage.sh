#!/usr/bin/env bash
# Coverage of the RTL over the unit and top-level tests
set -u
set -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
data=${COVERAGE_BUILD:-$root/build/cov}
out=$data/report
exclusions=$root/dv/coverage/exclusions.txt
minimum=90
passed=0
failed=0
cd "$root" || exit 2
rm -rf "$out"
mkdir -p "$out"

pass() {
  echo "PASS $1"
  passed=$((passed + 1))
}

fail() {
  echo "FAIL $1"
  failed=$((failed + 1))
}

finish() {
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
}

# Check the tools and the data of every suite
for tool in verilator_coverage lcov; do
  if ! command -v "$tool" > /dev/null; then
    fail "tools: $tool is not installed"
    finish
  fi
done
for suite in rtv rob cdc tbv; do
  count=$(find "$data" -path "*/$suite*/coverage/*.dat" 2> /dev/null | wc -l)
  echo "coverage: $count data files from $suite"
  if [ "$count" -eq 0 ]; then
    fail "data-$suite: no coverage data in $data (run the tests on coverage builds first)"
  fi
done
[ "$failed" -eq 0 ] || finish

# Merge every test's data and convert it for lcov
echo "coverage: merging"
find "$data" -path '*/coverage/*.dat' ! -path "$out/*" | sort > "$out/inputs.txt"
if ! xargs verilator_coverage --write "$out/merged.dat" < "$out/inputs.txt" > "$out/merge.log" 2>&1 ||
  ! verilator_coverage --write-info "$out/all.info" "$out/merged.dat" >> "$out/merge.log" 2>&1; then
  cat "$out/merge.log"
  fail "merge: verilator_coverage failed"
  finish
fi

# Keep the RTL and drop the listed exclusions
if [ ! -f "$exclusions" ]; then
  fail "exclusions: $exclusions is missing"
  finish
fi
lcov_options=(--quiet --rc branch_coverage=1 --ignore-errors unused,empty)
remove=()
while read -r kind pattern _; do
  case "$kind" in
    file) remove+=("$pattern") ;;
    '' | '#'*) ;;
    *)
      fail "exclusions: unknown kind '$kind' in $exclusions"
      finish
      ;;
  esac
done < <(grep -v '^#' "$exclusions")
echo "coverage: ${#remove[@]} files excluded, reasons in dv/coverage/exclusions.txt"
if [ ${#remove[@]} -eq 0 ]; then
  remove=('/nothing/excluded')
fi
if ! lcov "${lcov_options[@]}" --extract "$out/all.info" 'rtl/*' --output-file "$out/rtl.info" > "$out/lcov.log" 2>&1 ||
  ! lcov "${lcov_options[@]}" --remove "$out/rtl.info" "${remove[@]}" \
    --output-file "$out/kept.info" >> "$out/lcov.log" 2>&1; then
  cat "$out/lcov.log"
  fail "lcov: filtering failed"
  finish
fi

# Compare line and branch coverage with the minimum
lcov --rc branch_coverage=1 --summary "$out/kept.info" > "$out/summary.txt" 2>&1
sed 's/^/  /' "$out/summary.txt"
for measure in lines branches; do
  percent=$(sed -nE "s/^ *$measure\\.*: ([0-9.]+)%.*/\\1/p" "$out/summary.txt")
  if [ -z "$percent" ]; then
    fail "$measure: no $measure figure in the lcov summary"
  elif awk -v p="$percent" -v m="$minimum" 'BEGIN { exit !(p >= m) }'; then
    pass "$measure: $percent% (at least $minimum%)"
  else
    fail "$measure: $percent% is below $minimum%"
  fi
done
genhtml --quiet --branch-coverage --output-directory "$out/html" "$out/kept.info" > /dev/null 2>&1 &&
  echo "coverage: annotated sources in $out/html"

# Every cover property of the bound checkers must be hit
verilator_coverage --filter-type user --write-info "$out/user.info" "$out/merged.dat" > /dev/null 2>&1
covers=$(awk -F'[:,]' -v root="$root/" '/^SF:/ { file = $2; sub(root, "", file) } /^DA:/ { hits[file ":" $2] += $3 }
  END { for (point in hits) print point, hits[point] }' "$out/user.info" 2> /dev/null | sort -V)
if [ -z "$covers" ]; then
  fail "cover-properties: no cover property in the coverage data"
fi
while read -r point hits; do
  [ -z "$point" ] && continue
  if [ "$hits" -gt 0 ]; then
    pass "cover $point: $hits hits"
  else
    fail "cover $point: never hit"
  fi
done <<< "$covers"

# Every cover point that the top-level tests print must be hit in some test
logs=$(find "$data" -path '*/tbv*/logs/*.log' ! -name 'build*' 2> /dev/null)
points=$(cat $logs /dev/null | awk '$1 == "COVER" && NF == 3 && $3 ~ /^[0-9]+$/ { hits[$2] += $3 } END { for (p in hits) print p, hits[p] }' | sort)
if [ -z "$points" ]; then
  fail "cover-points: the top-level tests printed no COVER lines"
fi
while read -r point hits; do
  [ -z "$point" ] && continue
  if [ "$hits" -gt 0 ]; then
    pass "cover-point $point: $hits hits"
  else
    fail "cover-point $point: never hit"
  fi
done <<< "$points"

finish
