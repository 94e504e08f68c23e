#!/usr/bin/env bash
# Mutant table runner
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
top_tests=$root/dv/tests/top_tests.txt
out=${BUILD:-$root/build}/mutants
jobs=$(nproc 2>/dev/null || echo 2)
limit=900
baseline=1
keep=0
seed_objects=

usage() {
  echo "usage: $0 [-j JOBS] [-t SECONDS] [-o DIR] [-f TABLE] [-s HARNESS_BUILD] [--no-baseline]" \
    "[--keep] [UNIT|ID...]" >&2
  exit 2
}

while [ $# -gt 0 ]; do
  case $1 in
    -j) jobs=$2; shift 2 ;;
    -t) limit=$2; shift 2 ;;
    -o) out=$2; shift 2 ;;
    -f) table=$2; shift 2 ;;
    -s) seed_objects=$2; shift 2 ;;
    --no-baseline) baseline=0; shift ;;
    --keep) keep=1; shift ;;
    -h|--help) usage ;;
    -*) usage ;;
    *) break ;;
  esac
done
selected=" $* "
case $out in
  /*) ;;
  *) out=$PWD/$out ;;
esac

# Pick the rows: all, or those whose id or unit is named
rows=()
while IFS=$'\t' read -r id unit file line kind operator old new test notes; do
  case $id in ''|'#'*|id) continue ;; esac
  if [ "$selected" = "  " ] || [[ $selected == *" $id "* ]] || [[ $selected == *" $unit "* ]]; then
    rows+=("$id")
  fi
done < "$table"
if [ ${#rows[@]} -eq 0 ]; then
  echo "mutants: no row of $table matches:$selected" >&2
  exit 2
fi

# Snapshot the repository files once, so that every row starts from the same tree
# Times are kept so that a row's build reuses the seeded harness objects of unchanged sources.
mkdir -p "$out"
rm -rf "$out/source"
mkdir -p "$out/source"
(cd "$root" && git ls-files -z --cached --others --exclude-standard \
  | xargs -0 cp -p --parents -t "$out/source") \
  || { echo "mutants: cannot copy the repository" >&2; exit 2; }

# Share the cores between the rows that build at the same time
build_jobs=$(( $(nproc 2>/dev/null || echo 2) / jobs ))
[ "$build_jobs" -ge 1 ] || build_jobs=1
echo "mutants: ${#rows[@]} rows of $table, copies in $out, $jobs jobs of $build_jobs cores," \
  "time-out ${limit}s"

field() {
  awk -F'\t' -v id="$1" -v column="$2" '$1 == id { print $column }' "$table"
}

# Print "test seed verdict" for every test the target started (seed "-" for primitives); a test
# that stopped without a verdict line (an assertion abort) failed. Top-level tests run several at a
# time, so their start and verdict lines interleave and each test is matched by name and seed.
verdicts() {
  awk '
    function start(key) { if (!(key in state)) order[++count] = key; state[key] = "" }
    /^(harness|ftq): running [^ ]+ seed [0-9]+/ { start($3 " " $5) }
    /^prims: running / { start($3 " -"); prim = $3 " -" }
    /^(PASS|FAIL) [^ ]+ seed [0-9]+/ { seed = $4; sub(/,$/, "", seed); start($2 " " seed); state[$2 " " seed] = $1 }
    /^ftq: [^ ]+ seed [0-9]+ (PASS|FAIL)/ { start($2 " " $4); state[$2 " " $4] = $5 }
    /^tb_[a-z_0-9]+: PASS/ { if (prim != "") state[prim] = "PASS" }
    END { for (i = 1; i <= count; i++) print order[i], (state[order[i]] == "" ? "FAIL" : state[order[i]]) }' "$1"
}

# True when the last step that ran was a build, so no test ran after it
build_failed() {
  awk '/(building|verilating)/ { built = NR } /running/ { ran = NR } END { exit !(built > ran) }' "$1"
}

# A test field is a make target, or one test of a suite that make test runs as a whole, which
# is then its baseline: "top NAME SEED CYCLES" (a line of the top-level test list), "prims CASE"
# or "ftq NAME" (every seed of that FTQ testbench run)
is_top() {
  [ "${1%% *}" = top ]
}

is_spec() {
  case ${1%% *} in
    top|prims|ftq) return 0 ;;
    *) return 1 ;;
  esac
}

top_listed() {
  local name seed cycles
  read -r _ name seed cycles <<< "$1"
  awk -v name="$name" -v seed="$seed" -v cycles="$cycles" \
    '$1 == name && $2 == seed && $3 == cycles { found = 1 } END { exit !found }' "$top_tests"
}

# Build what the specs need in a copy and run them, one spec per argument
spec_script() {
  cat <<'EOF'
set -u
build=$1
jobs=$2
seed_dir=$3
shift 3
status=0
built=
for spec in "$@"; do
  read -r suite name seed cycles <<< "$spec"
  case $suite in
    top)
      if [ -z "$built" ]; then
        make --no-print-directory BUILD="$build" HARNESS_JOBS="$jobs" HARNESS_SEED="$seed_dir" harness || exit 2
        built=1
      fi
      echo "harness: running $name seed $seed"
      "$build/harness/chj_harness" --test "$name" --seed "$seed" --cycles "$cycles" | tail -n 1
      [ "${PIPESTATUS[0]}" -eq 0 ] || status=1
      ;;
    prims)
      make --no-print-directory -C dv/unit/prims BUILD_DIR="$build/prims" "$name" || status=1
      ;;
    ftq)
      make --no-print-directory BUILD="$build" build-ftq || exit 2
      dv/unit/ftq/run_tests.sh "$build/ftq/obj/Vtb_ftq" "$build/ftq" "$name" || status=1
      ;;
  esac
done
exit $status
EOF
}

run_target() {
  local dir=$1 target=$2 status seed_dir=-
  local start=$SECONDS
  shift 2
  if is_spec "$target"; then
    if is_top "$target" && [ -n "$seed_objects" ] && [ -d "$seed_objects/obj" ]; then
      mkdir -p "$dir/repo/build"
      cp -a "$seed_objects" "$dir/repo/build/harness"
      rm -f "$dir/repo/build/harness/chj_harness"
      seed_dir=$seed_objects/obj
    fi
    (cd "$dir/repo" && timeout --kill-after=30 "$limit" \
      bash -c "$(spec_script)" spec "$dir/repo/build" "$build_jobs" "$seed_dir" "$target" "$@") \
      > "$dir/make.log" 2>&1
  else
    (cd "$dir/repo" && timeout --kill-after=30 "$limit" \
      make --no-print-directory BUILD="$dir/repo/build" "$target") > "$dir/make.log" 2>&1
  fi
  status=$?
  echo "$status $((SECONDS - start))" > "$dir/status"
  verdicts "$dir/make.log" > "$dir/verdicts"
  if [ $keep -eq 0 ]; then
    rm -rf "$dir/repo/build"
  fi
}

# One baseline per make target, and one copy that runs every spec
run_baseline() {
  local target=$1 dir specs=() status seconds build_jobs
  build_jobs=$(nproc 2>/dev/null || echo 2)
  if [ "$target" = spec ]; then
    mapfile -t specs < <(for id in "${rows[@]}"; do field "$id" 9; done | sort -u \
      | while read -r spec; do is_spec "$spec" && echo "$spec"; done)
    dir=$out/baseline_spec
    rm -rf "$dir"
    mkdir -p "$dir"
    cp -a "$out/source" "$dir/repo"
    run_target "$dir" "${specs[0]}" "${specs[@]:1}"
  else
    dir=$out/baseline_$target
    rm -rf "$dir"
    mkdir -p "$dir"
    cp -a "$out/source" "$dir/repo"
    run_target "$dir" "$target"
  fi
  read -r status seconds < "$dir/status"
  echo "mutants: baseline $target exit $status, $(grep -c ' PASS$' "$dir/verdicts") passed," \
    "$(grep -c ' FAIL$' "$dir/verdicts") failed, ${seconds}s"
}

# True when every test of the spec passed in the baseline verdicts
spec_passed() {
  local suite name seed
  read -r suite name seed _ <<< "$1"
  case $suite in
    top) grep -qx "$name $seed PASS" "$2" ;;
    prims) grep -qx "$name - PASS" "$2" ;;
    ftq) grep -q "^$name " "$2" && ! grep -q "^$name .* FAIL$" "$2" ;;
  esac
}

judge() {
  local id=$1 dir=$2 target=$3 notes=$4 status seconds base lost name seed
  read -r status seconds < "$dir/status"
  if is_spec "$target"; then
    base=$out/baseline_spec
  else
    base=$out/baseline_$target
  fi
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo "timeout"
  elif [ "$status" -ne 0 ] && build_failed "$dir/make.log"; then
    echo "no build"
  elif [ $baseline -eq 0 ] || { is_spec "$target" && spec_passed "$target" "$base/verdicts"; } \
      || { ! is_spec "$target" && [ "$(cut -d' ' -f1 "$base/status")" -eq 0 ]; }; then
    if [ "$status" -ne 0 ]; then
      lost=$(awk '$3 == "FAIL" { print $1 ($2 == "-" ? "" : "/" $2) }' "$dir/verdicts" \
        | paste -sd, -)
      echo "killed by ${lost:-make exit $status}"
    else
      echo "survived${notes:+ (${notes%%:*})}"
    fi
  elif is_spec "$target" || [ ! -s "$base/verdicts" ] || ! grep -q ' PASS$' "$base/verdicts"; then
    echo "baseline fails"
  else
    # Baseline partly failing: only a test that passed there can kill
    lost=$(grep ' PASS$' "$base/verdicts" | cut -d' ' -f1,2 | while read -r name seed; do
      grep -qx "$name $seed PASS" "$dir/verdicts" || echo "$name/$seed"
    done | paste -sd, -)
    if [ -n "$lost" ]; then
      echo "killed by $lost (baseline partly failing)"
    else
      echo "survived${notes:+ (${notes%%:*})} (baseline partly failing)"
    fi
  fi
}

run_row() {
  local id=$1 dir=$out/row_$1
  local file line old new target notes text number indent matches result seconds
  file=$(field "$id" 3)
  line=$(field "$id" 4)
  old=$(field "$id" 7)
  new=$(field "$id" 8)
  target=$(field "$id" 9)
  notes=$(field "$id" 10)
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -a "$out/source" "$dir/repo"

  # Find the line: in place, or moved when its text is unique in the file
  number=
  text=$(sed -n "${line}p" "$dir/repo/$file" 2>/dev/null)
  if [ "$(echo "$text" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')" = "$old" ]; then
    number=$line
  elif [ -f "$dir/repo/$file" ]; then
    matches=$(awk -v old="$old" '{ t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t) } t == old { print NR }' \
      "$dir/repo/$file")
    if [ "$(echo "$matches" | grep -c .)" -eq 1 ]; then
      number=$matches
    fi
  fi
  if is_top "$target" && ! top_listed "$target"; then
    echo "0 0" > "$dir/status"
    result="test not listed in $(basename "$top_tests")"
  elif [ -z "$number" ]; then
    echo "0 0" > "$dir/status"
    result="line gone"
  else
    # Apply the fault with the line's own indentation
    indent=$(sed -n "${number}p" "$dir/repo/$file" | grep -o '^[[:space:]]*')
    NEW="$indent$new" awk -v n="$number" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
      "$dir/repo/$file" > "$dir/mutated" && mv "$dir/mutated" "$dir/repo/$file"
    diff "$out/source/$file" "$dir/repo/$file" > "$dir/fault.diff"
    run_target "$dir" "$target"
    result=$(judge "$id" "$dir" "$target" "$notes")
  fi
  seconds=$(cut -d' ' -f2 "$dir/status")
  echo "$result" > "$dir/result"
  printf 'mutants: row %s %s %s:%s %s, %ss\n' "$id" "$target" "$file" "${number:-$line}" "$result" \
    "$seconds"
}

# Run the unmutated targets first, then the rows, at most $jobs at a time
run_parallel() {
  local function=$1 running=0 item
  shift
  for item in "$@"; do
    "$function" "$item" &
    running=$((running + 1))
    if [ $running -ge "$jobs" ]; then
      wait -n
      running=$((running - 1))
    fi
  done
  wait
}

started=$SECONDS
if [ $baseline -eq 1 ]; then
  mapfile -t targets < <(for id in "${rows[@]}"; do
    target=$(field "$id" 9)
    if is_spec "$target"; then echo spec; else echo "$target"; fi
  done | sort -u)
  run_parallel run_baseline "${targets[@]}"
fi

# Start the rows with the longest builds first, so that the short ones fill the tail. A unit
# testbench is built from scratch, while a top-level row compiles only what its fault changed.
mapfile -t ordered < <(for id in "${rows[@]}"; do
  target=$(field "$id" 9)
  case ${target%% *} in
    top) echo "1 $id" ;;
    prims) echo "2 $id" ;;
    *) echo "0 $id" ;;
  esac
done | sort -s -k1,1n | cut -d' ' -f2)
run_parallel run_row "${ordered[@]}"

# Summarize: a survivor fails the run unless waived or proved equivalent
failed=0
declare -A counts=()
for id in "${rows[@]}"; do
  result=$(cat "$out/row_$id/result")
  case $result in
    killed*) class=killed ;;
    "survived (waived)"*|"survived (equivalent)"*) class=accepted ;;
    survived*) class=survived; failed=1 ;;
    "test not listed"*) class="test not listed"; failed=1 ;;
    *) class=$result; failed=1 ;;
  esac
  counts[$class]=$((${counts[$class]:-0} + 1))
done
summary=
for class in killed accepted survived "no build" "line gone" timeout "baseline fails" \
  "test not listed"; do
  summary+="${summary:+, }${counts[$class]:-0} $class"
done
echo "mutants: ${#rows[@]} rows: $summary, $((SECONDS - started))s"
exit $failed
