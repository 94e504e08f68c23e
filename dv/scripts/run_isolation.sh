#!/usr/bin/env bash
# Compare thread 0's partitioned-mode stream across runs with different thread 1 activity
set -euo pipefail

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 BUILD_DIR [HARNESS]" >&2
  echo "  HARNESS defaults to BUILD_DIR/harness/chj_harness; HARNESS_ARGS adds options (e.g. --model-only)" >&2
  exit 2
fi

script_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
test_list=${ISOLATION_TESTS:-$(cd "$script_dir/../tests" && pwd)/isolation_tests.txt}
mkdir -p "$1"
build_dir=$(cd "$1" && pwd)
harness=${2:-$build_dir/harness/chj_harness}
read -r -a extra_args <<<"${HARNESS_ARGS:-}"
cases_dir=$build_dir/cases
out_dir=$build_dir/isolation

if [ ! -x "$harness" ]; then
  echo "isolation: FAIL, harness $harness not found" >&2
  exit 1
fi
"$script_dir/build_cases.sh" "$cases_dir" >/dev/null
mkdir -p "$out_dir"

# Requests of a stream file, without the title and the end line
requests() { grep -c -E '^[0-9]+ [FP] ' "$1" || true; }
option_list() { tr ',' '\n' <<<"$1" | grep -v -E '^(t1_|pcl_junk=)' | sort | tr '\n' ','; }

reference=
ref_program=
ref_seed=
ref_options=
compared=0
runs=0
sets=0
failed=()
while read -r name programs options seed cycles; do
  case "$name" in '' | \#*) continue ;; esac
  first=${programs%%+*}
  # A line named reference starts a new set with thread 1 idle
  case "$name" in reference*) reference= ;; esac
  if [ -z "$reference" ]; then
    ref_program=$first
    ref_seed=$seed
    ref_options=$(option_list "$options")
  elif [ "$first" != "$ref_program" ] || [ "$seed" != "$ref_seed" ] ||
    [ "$(option_list "$options")" != "$ref_options" ]; then
    echo "isolation: $name: FAIL, thread 0 program, seed or options differ from the reference line"
    failed+=("$name")
    continue
  fi
  spec=
  for program in ${programs//+/ }; do
    spec+="${spec:+,}$cases_dir/$program.elf:$cases_dir/$program.log"
  done
  stream=$out_dir/$name.stream
  log=$out_dir/$name.log
  rm -f "$stream"
  echo "isolation: running $name ($programs, seed $seed)"
  rc=0
  "$harness" --test program --seed "$seed" --cycles "$cycles" --program "$spec" --core "$options" \
    --stream "$stream" "${extra_args[@]}" >"$log" 2>&1 </dev/null || rc=$?
  grep -E '^core: t1 context|^harness: stream' "$log" || true
  if [ $rc -ne 0 ] || [ ! -s "$stream" ]; then
    echo "isolation: $name: FAIL, the run failed: $(tail -n 1 "$log")"
    failed+=("$name")
    [ -z "$reference" ] && reference=none
    continue
  fi
  if [ "$reference" = none ]; then
    echo "isolation: $name: FAIL, the reference run of its set failed, so nothing is compared"
    failed+=("$name")
    continue
  fi
  if [ -z "$reference" ]; then
    reference=$stream
    sets=$((sets + 1))
    echo "isolation: $name: reference of $(requests "$stream") requests of thread 0"
    continue
  fi
  runs=$((runs + 1))
  if cmp -s "$reference" "$stream"; then
    count=$(requests "$stream")
    compared=$((compared + count))
    echo "isolation: $name: PASS, $count requests of thread 0 identical to the reference"
  else
    echo "isolation: $name: FAIL, thread 0's stream differs from the reference, first difference:"
    diff "$reference" "$stream" | head -n 6 || true
    failed+=("$name")
  fi
done <"$test_list"

if [ $sets -eq 0 ]; then
  echo "isolation: FAIL, no reference stream"
  exit 1
fi
if [ ${#failed[@]} -ne 0 ]; then
  echo "isolation: FAIL, ${#failed[@]} run(s) failed: ${failed[*]} ($compared requests matched in the others)"
  exit 1
fi
if [ $runs -eq 0 ]; then
  echo "isolation: FAIL, nothing compared with the reference"
  exit 1
fi
echo "isolation: PASS, $runs runs with thread 1 active against $sets references with thread 1 idle, $compared requests of thread 0 compared, all bit-identical"
