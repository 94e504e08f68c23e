#!/usr/bin/env bash
# Run the program tests through the top-level harness
set -euo pipefail

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 BUILD_DIR [HARNESS]" >&2
  echo "  HARNESS defaults to BUILD_DIR/harness/chj_harness; HARNESS_ARGS adds options (e.g. --model-only)" >&2
  exit 2
fi

script_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
test_list=${PROGRAM_TESTS:-$(cd "$script_dir/../tests" && pwd)/program_tests.txt}
mkdir -p "$1"
build_dir=$(cd "$1" && pwd)
harness=${2:-$build_dir/harness/chj_harness}
read -r -a extra_args <<<"${HARNESS_ARGS:-}"
cases_dir=$build_dir/cases
log_dir=$build_dir/program_tests

if [ ! -x "$harness" ]; then
  echo "run_program_tests: harness $harness not found" >&2
  exit 1
fi

# Build the programs and their commit logs
"$script_dir/build_cases.sh" "$cases_dir"
mkdir -p "$log_dir"

# Start every line, at most PROGRAM_TEST_JOBS at once
jobs=${PROGRAM_TEST_JOBS:-$(nproc 2>/dev/null || echo 2)}
rm -f "$log_dir"/*.rc
names=()
covers=()
while read -r name programs options seed cycles; do
  case "$name" in '' | \#*) continue ;; esac
  spec=
  for program in ${programs//+/ }; do
    spec+="${spec:+,}$cases_dir/$program.elf:$cases_dir/$program.log"
  done
  # Hand the cover_ options to the harness and the rest to the core model
  core=
  cover=
  for item in ${options//,/ }; do
    case "$item" in
      cover_*) cover+="${cover:+,}${item#cover_}" ;;
      *) core+="${core:+,}$item" ;;
    esac
  done
  cover_args=()
  [ -n "$cover" ] && cover_args=(--cover "$cover")
  names+=("$name")
  covers+=("$cover")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  echo "run_program_tests: $name ($programs, seed $seed)"
  (
    rc=0
    "$harness" --test program --seed "$seed" --cycles "$cycles" --program "$spec" \
      --core "${core:--}" "${cover_args[@]}" "${extra_args[@]}" >"$log_dir/$name.log" 2>&1 \
      </dev/null || rc=$?
    echo "$rc" >"$log_dir/$name.rc"
  ) &
done <"$test_list"
wait

# Report in list order, collecting the failures
passed=0
failed=()
for i in "${!names[@]}"; do
  name=${names[$i]}
  log=$log_dir/$name.log
  rc=$(cat "$log_dir/$name.rc" 2>/dev/null || echo missing)
  grep '^perf: ' "$log" || true
  [ -n "${covers[$i]}" ] && { grep '^harness: cover:' "$log" || true; }
  tail -n 1 "$log"
  if [ "$rc" != 0 ] || grep -q '^perf: .* FAIL$' "$log"; then
    failed+=("$name")
  else
    passed=$((passed + 1))
  fi
done

total=$((passed + ${#failed[@]}))
if [ $total -eq 0 ]; then
  echo "run_program_tests: no tests in $test_list" >&2
  exit 1
fi
echo "run_program_tests: $passed of $total passed, logs in $log_dir"
if [ ${#failed[@]} -ne 0 ]; then
  echo "run_program_tests: failed: ${failed[*]}"
  exit 1
fi
