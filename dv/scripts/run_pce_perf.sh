#!/usr/bin/env bash
# Indirect mispredictions with pre-computation enabled and disabled by CTRL.pce_en, same build
set -euo pipefail

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 BUILD_DIR [HARNESS]" >&2
  echo "  HARNESS_ARGS adds options (e.g. --model-only)" >&2
  exit 2
fi

script_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
mkdir -p "$1"
build_dir=$(cd "$1" && pwd)
harness=${2:-$build_dir/harness/chj_harness}
read -r -a extra_args <<<"${HARNESS_ARGS:-}"
cases_dir=$build_dir/cases
log_dir=$build_dir/pce_perf
programs=${PCE_PERF_PROGRAMS:-vcall_array_random vcall_list_random vcall_array_shuffled vcall_list_shuffled}
dispatch=${PCE_RET_PROGRAMS:-vcall_array_sorted vcall_array_random vcall_array_interleaved vcall_array_shuffled \
vcall_list_sorted vcall_list_random vcall_list_interleaved vcall_list_shuffled vcall_list_long}
ret_bound=10
lost_bound=1
causes="jump unpredicted no_entry no_result fsn wait_limit low_conf wrong"

[ -x "$harness" ] || { echo "run_pce_perf: harness $harness not found" >&2; exit 1; }
"$script_dir/build_cases.sh" "$cases_dir" >/dev/null
mkdir -p "$log_dir"

# Run one program with pce_en set as asked. Print the indirect mispredictions and retired
# indirect jumps, the eight causes, the learning requests, the filtered and the dropped ones,
# then the return mispredictions and retired returns.
run_one() {
  local program=$1 enable=$2 log=$log_dir/$1_pce$2.log
  if ! "$harness" --test program --seed 47 --cycles 2000000 --program "$cases_dir/$program.elf:$cases_dir/$program.log" \
    --core "ready=1,perf=mispredicts,pce_en=$enable" "${extra_args[@]}" >"$log" 2>&1 </dev/null; then
    echo "run_pce_perf: $program with pce_en=$enable failed, see $log" >&2
    return 1
  fi
  local misses causes_line learning requests returns
  misses=$(sed -n 's/^perf: .* ind_mispredict \([0-9]*\) of \([0-9]*\) .*/\1 \2/p' "$log")
  causes_line=$(sed -n 's/^perf: .* ind_causes jump \([0-9]*\) unpredicted \([0-9]*\) no_entry \([0-9]*\) no_result \([0-9]*\) fsn \([0-9]*\) wait_limit \([0-9]*\) low_conf \([0-9]*\) wrong \([0-9]*\) sum [0-9]* of [0-9]* PASS$/\1 \2 \3 \4 \5 \6 \7 \8/p' "$log")
  learning=$(sed -n 's/^perf: .* learning filtered \([0-9]*\) dropped \([0-9]*\) .*/\1 \2/p' "$log")
  requests=$(sed -n 's/^harness: cover: .* learn_requests \([0-9]*\) .*/\1/p' "$log")
  returns=$(sed -n 's/^perf: .* ret_mispredict \([0-9]*\) of \([0-9]*\) .*/\1 \2/p' "$log")
  if [ -z "$misses" ] || [ -z "$learning" ] || [ -z "$requests" ] || [ -z "$returns" ]; then
    echo "run_pce_perf: $program with pce_en=$enable printed no misprediction or learning line, see $log" >&2
    return 1
  fi
  if [ -z "$causes_line" ]; then
    echo "run_pce_perf: $program with pce_en=$enable: the causes do not add up to ind_mispredict, see $log" >&2
    grep '^perf: .* ind_causes' "$log" >&2 || true
    return 1
  fi
  echo "$misses $causes_line $requests $learning $returns"
}

# Split by cause and learning for every run, then the cut per program
status=0
lost_failed=0
declare -A result
printf '%-22s %3s %7s' program pce ind_miss
for cause in $causes; do printf ' %11s' "$cause"; done
printf ' %9s %9s %8s %6s\n' requests filtered dropped lost
all_programs=$(printf '%s\n' $programs $dispatch | awk '!seen[$0]++')
for program in $all_programs; do
  for enable in 0 1; do
    echo "run_pce_perf: running $program with pce_en=$enable" >&2
    line=$(run_one "$program" "$enable") || { status=1; continue; }
    result[$program,$enable]=$line
    read -r miss count c1 c2 c3 c4 c5 c6 c7 c8 requests filtered dropped _ <<<"$line"
    lost=$(awk -v d="$dropped" -v r="$requests" 'BEGIN { if (r > 0) printf "%.1f%%", 100 * d / r; else print "-" }')
    printf '%-22s %3s %7s %11s %11s %11s %11s %11s %11s %11s %11s %9s %9s %8s %6s\n' "$program" "$enable" "$miss" \
      "$c1" "$c2" "$c3" "$c4" "$c5" "$c6" "$c7" "$c8" "$requests" "$filtered" "$dropped" "$lost"
    # Fail a program that loses more than the allowed share of its learning requests
    if [ "$requests" -eq 0 ] || [ $((dropped * 100)) -gt $((requests * lost_bound)) ]; then
      echo "run_pce_perf: $program with pce_en=$enable dropped $dropped of $requests learning requests, above $lost_bound%" >&2
      lost_failed=1
    fi
  done
done

echo
printf '%-24s %10s %14s %14s %8s\n' program indirect "pce_en=0" "pce_en=1" cut
total_off=0
total_on=0
for program in $programs; do
  [ -n "${result[$program,0]:-}" ] && [ -n "${result[$program,1]:-}" ] || continue
  read -r off count _ <<<"${result[$program,0]}"
  read -r on _ <<<"${result[$program,1]}"
  cut=$(awk -v a="$off" -v b="$on" 'BEGIN { if (a > 0) printf "%.1f%%", 100 * (a - b) / a; else print "-" }')
  printf '%-24s %10s %14s %14s %8s\n' "$program" "$count" "$off" "$on" "$cut"
  total_off=$((total_off + off))
  total_on=$((total_on + on))
done
# Pass at a cut of at least a third, compared in integers: 3 * (off - on) >= off
verdict=$(awk -v a="$total_off" -v b="$total_on" \
  'BEGIN { c = a > 0 ? 100 * (a - b) / a : 0; printf "%.1f%% (target one third) %s", c, (a > 0 && 3 * (a - b) >= a ? "PASS" : "FAIL") }')
printf '%-24s %10s %14s %14s\n' all "" "$total_off" "$total_on"
echo "perf: pce indirect misprediction cut $verdict"

# Return mispredictions of every dispatch program, which pre-computation must leave alone
echo
printf '%-24s %10s %14s %14s %8s\n' program returns "pce_en=0" "pce_en=1" verdict
ret_failed=0
for program in $dispatch; do
  if [ -z "${result[$program,0]:-}" ] || [ -z "${result[$program,1]:-}" ]; then
    printf '%-24s %10s %14s %14s %8s\n' "$program" - - - FAIL
    ret_failed=1
    continue
  fi
  read -r -a off_fields <<<"${result[$program,0]}"
  read -r -a on_fields <<<"${result[$program,1]}"
  ret_off=${off_fields[13]}
  ret_on=${on_fields[13]}
  verdict_ret=PASS
  if [ $((ret_on - ret_off)) -gt $ret_bound ]; then
    verdict_ret=FAIL
    ret_failed=1
  fi
  printf '%-24s %10s %14s %14s %8s\n' "$program" "${off_fields[14]}" "$ret_off" "$ret_on" "$verdict_ret"
done
if [ $ret_failed -eq 0 ]; then
  echo "perf: pce return mispredictions within $ret_bound of pce_en=0 in every dispatch program PASS"
else
  echo "perf: pce return mispredictions within $ret_bound of pce_en=0 in every dispatch program FAIL"
fi
if [ $lost_failed -eq 0 ]; then
  echo "perf: learning requests dropped at most $lost_bound% in every program PASS"
else
  echo "perf: learning requests dropped at most $lost_bound% in every program FAIL"
fi
if [ $status -ne 0 ] || [[ $verdict == *FAIL ]] || [ $ret_failed -ne 0 ] || [ $lost_failed -ne 0 ]; then
  exit 1
fi
