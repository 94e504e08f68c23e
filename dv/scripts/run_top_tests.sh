#!/usr/bin/env bash
# Run the top-level test list, several tests at a time
set -uo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 HARNESS TEST_LIST LOG_DIR [LOG_SUFFIX [HARNESS_OPTION...]]" >&2
  exit 2
fi
harness=$1
test_list=$2
log_dir=$3
suffix=${4:-}
shift $(($# < 4 ? $# : 4))
extra_args=("$@")
jobs=${HARNESS_TEST_JOBS:-$(nproc 2>/dev/null || echo 2)}

if [ ! -x "$harness" ]; then
  echo "harness: $harness not found" >&2
  exit 1
fi
mkdir -p "$log_dir"

# Start every line of the list, at most $jobs at once
tests=()
while read -r name seed cycles; do
  case "$name" in '' | \#*) continue ;; esac
  tests+=("$name $seed $cycles")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  echo "harness: running $name seed $seed$suffix"
  "$harness" --test "$name" --seed "$seed" --cycles "$cycles" "${extra_args[@]}" \
    >"$log_dir/$name.$seed$suffix.log" 2>&1 </dev/null &
done <"$test_list"
wait

# Report in list order from each test's last line
passed=0
failed=0
for entry in "${tests[@]}"; do
  read -r name seed _ <<<"$entry"
  last=$(tail -n 1 "$log_dir/$name.$seed$suffix.log")
  echo "$last"
  if [[ $last == "PASS $name seed $seed,"* ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "harness: $name seed $seed$suffix failed, see $log_dir/$name.$seed$suffix.log"
  fi
done
if [ $((passed + failed)) -eq 0 ]; then
  echo "harness: no test in $test_list" >&2
  exit 1
fi
echo "harness: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
