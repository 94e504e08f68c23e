#!/usr/bin/env bash
# Indirect mispredictions with pre-computation enabled and disabled by CTRL.pce_en, same build
set -euo pipefail

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 BUILD_DIR [HARNESS]" >&2
  exit 2
fi

script_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
mkdir -p "$1"
build_dir=$(cd "$1" && pwd)
harness=${2:-$build_dir/harness/chj_harness}
cases_dir=$build_dir/cases
log_dir=$build_dir/pce_perf
programs=${PCE_PERF_PROGRAMS:-vcall_array_random vcall_list_random vcall_array_shuffled vcall_list_shuffled}
target=33.3

[ -x "$harness" ] || { echo "run_pce_perf: harness $harness not found" >&2; exit 1; }
"$script_dir/build_cases.sh" "$cases_dir" >/dev/null
mkdir -p "$log_dir"

# Run one program with pce_en set as asked and print its indirect misprediction count
run_one() {
  local program=$1 enable=$2 log=$log_dir/$1_pce$2.log
  if ! "$harness" --test program --seed 47 --cycles 2000000 --program "$cases_dir/$program.elf:$cases_dir/$program.log" \
    --core "ready=1,perf=mispredicts,pce_en=$enable" >"$log" 2>&1 </dev/null; then
    echo "run_pce_perf: $program with pce_en=$enable failed, see $log" >&2
    return 1
  fi
  sed -n 's/^perf: .* ind_mispredict \([0-9]*\) of \([0-9]*\) .*/\1 \2/p' "$log"
}

printf '%-24s %10s %14s %14s %8s\n' program indirect "pce_en=0" "pce_en=1" cut
total_off=0
total_on=0
status=0
for program in $programs; do
  echo "run_pce_perf: running $program" >&2
  read -r off count < <(run_one "$program" 0) || { status=1; continue; }
  read -r on _ < <(run_one "$program" 1) || { status=1; continue; }
  cut=$(awk -v a="$off" -v b="$on" 'BEGIN { if (a > 0) printf "%.1f%%", 100 * (a - b) / a; else print "-" }')
  printf '%-24s %10s %14s %14s %8s\n' "$program" "$count" "$off" "$on" "$cut"
  total_off=$((total_off + off))
  total_on=$((total_on + on))
done
verdict=$(awk -v a="$total_off" -v b="$total_on" -v t="$target" \
  'BEGIN { c = a > 0 ? 100 * (a - b) / a : 0; printf "%.1f%% (target %.1f%%) %s", c, t, (c >= t ? "PASS" : "FAIL") }')
printf '%-24s %10s %14s %14s\n' all "" "$total_off" "$total_on"
echo "perf: pce indirect misprediction cut $verdict"
if [ $status -ne 0 ] || [[ $verdict == *FAIL ]]; then
  exit 1
fi
