#!/usr/bin/env bash
# Run the tests of one unit testbench on their fixed seeds
set -uo pipefail

if [ $# -lt 4 ]; then
  echo "usage: $0 UNIT TESTBENCH LOG_DIR TEST_LIST [TEST...]" >&2
  exit 2
fi
unit=$1
bin=$2
log_dir=$3
list=$4
shift 4
mkdir -p "$log_dir"

passed=0
failed=0
failures=()
while read -r name seed extra; do
  [ -z "$name" ] && continue
  [[ "$name" == \#* ]] && continue
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  log="$log_dir/${name}_${seed}.log"
  echo "$unit: running $name seed $seed"
  # shellcheck disable=SC2086
  if timeout 600 "$bin" +test="$name" +seed="$seed" $extra >"$log" 2>&1 </dev/null; then
    grep -E "^$unit: $name seed [0-9]+ cycles" "$log" || true
    echo "$unit: $name seed $seed PASS"
    passed=$((passed + 1))
  else
    grep -E "^$unit: (FAIL|$name seed [0-9]+ cycles)|^  c[0-9]|%Error|Assertion" "$log" | head -20
    echo "$unit: $name seed $seed FAIL (log $log)"
    failed=$((failed + 1))
    failures+=("$name/$seed")
  fi
done <"$list"

echo "$unit: $passed passed, $failed failed"
if [ $passed -eq 0 ] && [ $failed -eq 0 ]; then
  echo "$unit: no test ran"
  exit 1
fi
if [ $failed -ne 0 ]; then
  echo "$unit: failing runs: ${failures[*]}"
  exit 1
fi
