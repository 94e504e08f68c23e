#!/usr/bin/env bash
# Run the FTQ unit tests on their fixed seeds
set -uo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 TESTBENCH LOG_DIR [TEST...]" >&2
  exit 2
fi
bin=$1
log_dir=$2
shift 2
mkdir -p "$log_dir"

# Name, seed and extra simulator arguments of each run
runs=(
  "basic 1"
  "full_and_empty 2"
  "squash 3"
  "replay 4"
  "start_any_state 5"
  "two_retires_two_redirects 6"
  "mode_switch 7"
  "errors 8"
  "reset_mid 9"
  "random_init 10 +verilator+seed+10 +verilator+rand+reset+2"
  "random_init 11 +verilator+seed+11 +verilator+rand+reset+2"
  "random_init 12 +verilator+seed+12 +verilator+rand+reset+2"
  "corners 14"
  "repair 15"
  "soak 13"
)

passed=0
failed=0
failures=()
for run in "${runs[@]}"; do
  read -r name seed extra <<<"$run"
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  log="$log_dir/${name}_${seed}.log"
  echo "ftq: running $name seed $seed"
  # shellcheck disable=SC2086
  if timeout 600 "$bin" +test="$name" +seed="$seed" $extra >"$log" 2>&1; then
    grep -E "^ftq: $name seed" "$log" || true
    echo "ftq: $name seed $seed PASS"
    passed=$((passed + 1))
  else
    grep -E "^ftq: (FAIL|$name seed)|^  cycle|%Error|Assertion" "$log" | head -20
    echo "ftq: $name seed $seed FAIL (log $log)"
    failed=$((failed + 1))
    failures+=("$name/$seed")
  fi
done

echo "ftq: $passed passed, $failed failed"
if [ $failed -ne 0 ]; then
  echo "ftq: failing runs: ${failures[*]}"
  exit 1
fi
